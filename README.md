# Hingham-SpMM

Hingham-SpMM is a sixteen-queue CSR sparse-times-dense gather and reduction engine
for embedding bags. For every CSR row of a job it gathers the table rows named by
the column indices, weights them by the values and reduces them into one output row
(weighted sum, mean or max). Every output element is a chain of binary32 fused
multiply-adds in CSR order, so the result bits never depend on memory return order
or on other queues' traffic. Gather bandwidth, return-buffer slots and accumulator
space are shared by weight and capped per queue.

```
  s_axil ──► regs ──► desc_fetch ──► csr_stream ──► fair_arb ──► gather_issue ──► m_gather AR
                          │               │                                            │
                          ▼               ▼                                    m_gather R
  m_mem ◄───────────── mem_port ◄──────────┘                                           │
    ▲                                                                                  ▼
    └──────────────── out_writer ◄── reduce ◄── align_conv ◄──────────────────── return_buf
  fault_mgr: abort, drain, queue reset and quiesce across every unit
```

One 480 MHz clock runs the engine and both AXI ports. The design is written once
and placed eight times, with a three-bit instance strap.

## Release 1.0

Release 1.0 contains every feature of the requirements, as listed under Features
below. The later work that the requirements name (FP8 and INT4 tables, a hot-row
cache, deduplication of repeated indices, a backward scatter-add and a translation
port to the system MMU) is not part of it.

A release is checked on one revision by the test command and by the sign-off runs
`make synth`, `make gls` and `make pnr`. This revision passes the test command
(`.ci/run`, every target). `make synth` (met 480 MHz at full size) and `make gls`
(in one call) passed on the revision just before the arbiter's credit scan began
to visit a written queue first, and `make pnr` does not yet pass, so release 1.0
is not yet signed off. The known issues say what remains.

You can find the figures under Measured results. Each row names the run that
measured it, and a figure from an older revision names the change that it
predates. The known issues at the end of this file are the missed figures and
weaknesses of the release.

## Features

- AXI4-Lite register port with sixteen queue pages, descriptor and completion rings,
  doorbells, weights, quanta, four caps and four table windows per queue, fault
  records, counters and a level interrupt. The C header is `sw/hgm_regs.h`.
- Descriptor fetch with ring wrap, field validation and two dispatched jobs per queue.
- CSR streamer with four row streams per queue, a shared pool of 8-nonzero chunks,
  index and row-pointer checks before issue, and address geometry formed before the
  grant. Every stream pushes its requests into offer registers of the arbiter.
- Deficit-weighted round robin in beats over the queues, one grant every cycle, with
  caps on outstanding beats, return-buffer slots, accumulator vectors and CSR chunks,
  and an accumulator allocator with a reserve per queue and a waiter queue.
- 512-bit gather port with bursts at any 4-byte start, split at 4 KB, gather IDs
  freed as soon as a burst's last beat lands, and a 512-beat return buffer that
  accepts IDs out of order and releases in CSR order.
- FP32, BF16, FP16 and row-wise INT8 tables (dedicated dequant lanes), 32 binary32 FMA
  lanes with round-to-nearest-even and subnormals, a 32 KB accumulator, and rows
  wider than 256 elements reduced in slices.
- Sum, mean (one multiply by the correctly rounded reciprocal) and max, FP32 or BF16
  output, canonical NaNs.
- Job-granular abort on bad descriptors, bad indices, SLVERR and DECERR, with resume,
  queue reset and global quiesce.

## Documents

The documents are in `doc/`, in reStructuredText.

| Document | Contents |
|---|---|
| Hingham-SpMM Interface | Ports, registers, descriptor and record layouts, numerics, faults and reset, enough to verify the block from |
| Hingham-SpMM Architecture | Microarchitecture, unit interfaces, resource and deadlock rules, budgets, and one section per unit (in `doc/arch/`) |
| Hingham-SpMM Verification Plan | Test plan, top-level tests, cover points, invariants, targets, coverage, mutants and CI |
| Design review | Cases found in the plan and during closure, their fixes and the tests that cover them |

## Build and test

The test command is

```
make lint test elab coverage formal mutants
```

`.ci/run` installs ccache and the Python reference packages (softfloatpy, ml-dtypes,
numpy) and runs the six targets, each timed, and fails at the end if any failed.
`make lint` and `make elab` need nothing from the tests, so they run in the
background beside `make test` and their output is printed after it. CI
needs Verilator 5, slang, Yosys with `read_slang`, SymbiYosys, g++ and Python 3.
Tests, coverage shortfalls and mutants listed in `dv/known_failures.txt` are
reported but do not fail a target.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full and the reduced build, with the checkers, and a limit of 600 lines of logic per module (declarations not counted) |
| `make test` | Every unit testbench, the top-level tests in both builds and the model cross-check, built and then run in parallel (`JOBS`, default the core count), ending with `N passed, N failed` |
| `make elab` | Yosys reads both builds and fails on a latch, a combinational loop, an initial value, or an undriven or multiply driven net. The reduced read also maps every memory to flops and fails on an undriven bit, which is what an array read with more index codes than entries leaves |
| `make coverage` | Line, branch and cover-point coverage merged over the runs of `make test`. It fails below 90% or on a cover point never hit |
| `make formal` | The SymbiYosys proofs under `formal/`, in parallel |
| `make mutants` | The mutant table `dv/mutants/mutants.tsv`, rows in parallel on copies, ending with `mutants: N killed, N waived, N survived, N gone` |
| `make unit-NAME` | One unit testbench from `dv/unit/NAME` |
| `make top-NAME` | One top-level test, `reduced_` prefix for the reduced build |
| `make cross-check` | The transaction-level model against softfloatpy, ml-dtypes and NumPy |
| `make model` | The Murphi protocol models (outside CI, installs the `rumur` package) |
| `make synth` | Full-size synthesis and timing on ASAP7 (outside CI) |
| `make pnr` | Reduced-build layout, unit by unit (outside CI) |
| `make gls` | Gate-level reset check from X in Icarus and one top-level test in Verilator, on a synthesized netlist of the reduced build (outside CI) |

The full build is `NUM_QUEUES=16 RB_SLOTS=512 NUM_TAGS=128 ACC_VECTORS=256
CSR_CHUNKS=64`. The reduced build is `4 64 16 64 16` from the same RTL, SDC and
`syn/config.mk`.

### CI time

`make test` builds every binary first and then starts the runs longest first, in
the order of the run times of the last full run, so that the long runs overlap the
short ones. The top-level model code is built at `-Os`. Start-up code is built at
`-O0`, as is the model code of the seven units whose runs stay within a few seconds
at `-O0`. The last `.ci/run` before these changes took 3,120 s on 8 cores shared
with two layout runs, of which `make test` took 2,139 s, `make elab` 271 s,
`make mutants` 543 s, `make formal` 108 s and `make lint` 54 s.

The figures below were measured with `JOBS=2` on 8 cores shared with other builds
(load average 10 to 18), one build at a time.

| Step | Before | After |
|---|---|---|
| Full build, C++ compile (CPU time) | 972 s | 683 s |
| Reduced build, C++ compile (CPU time) | 462 s | 403 s |
| All 15 unit builds with an empty cache (CPU time) | 1,871 s | 1,455 s |
| Nine reduced-build runs, old order against longest first | 221 s | 193 s |
| Nine paired top-level runs, model code at `-O2` against `-Os` (sum) | 649 s | 590 s |
| Four mutant rows (`MUTANT_ONLY='M14\|M19\|M22\|M27'`) | 118 s | 117 s |

Building the top-level start-up code at `-O0` left the run times and coverage files
unchanged (`formats` ran in 30.8 and 35.7 s before and in 28.2 and 35.0 s after).
The `-Os` model code compiles in the same time as `-O2` (678 and 683 s for the full
build). The paired runs covered `cap_mix`, `stream_short_churn`, `reset_traffic`,
`reduced_decerr_reuse` and `reduced_write_stall`, five of them with both binaries
running at the same time. `-Os` was faster in eight of the nine pairs, with the same
results and coverage files. The unit builds were measured with nine units at
`-O0`. `out_writer` and `reduce` went back to `-O1` because their runs grew from 2
to 13 s, which puts the unit builds at about 1,620 s. The mutant rows now start
with the slowest test first, which made no difference on four rows.

The first `.ci/run` with this schedule took 3,714 s on the same 8 cores, with
`make test` at 3,190 s for 124 tests, while a full-size synthesis and three layout
runs shared the machine, so it cannot be set against the figure before. On 2 cores
the test runs alone add up to about 4,700 s, so the present tests cannot fit the
half hour there.

## Measured results

Each figure below comes from the run named in its row. Where a target applies,
the testbench memory has the target latency (uniform 400 to 800 ns, that is 192 to
384 cycles). Top-level runs use `+verilator+rand+reset+2 +verilator+seed+7` and
unit runs `+verilator+rand+reset+2 +verilator+seed+1`. Unit timing figures come
from `syn/unit_timing.sh`, which no make target runs. It synthesizes one unit
before placement and times it at the ASAP7 slow corner and 2,083 ps, with data
pins only and 30% of the period as port delay.

| Item | Figure | Limit | Run |
|---|---|---|---|
| Target 1, gather utilisation, one queue BF16 dim 128 | 95.29% | at least 90% | `make top-target1_util` |
| Target 2, worst relative share error | 0.15% | under 5% | `make top-target2_fair` |
| Weighted shares, every queue backlogged at weights 1 to 4 | worst relative share error 3.04% full, 3.76% reduced | under 5% | `make top-trace_weighted_shares`, `make top-reduced_trace_weighted_shares` |
| Weight or quantum write to the queue's first burst on `m_gather` AR | 16 to 18 cycles full, 16 to 17 reduced | 20 cycles | `make top-trace_weight_latency`, `make top-reduced_trace_weight_latency` |
| Target 3, share change with one queue faulting | 0.09%, outputs bit-identical, 27 aborts, worst abort 408 cycles | under 2% | `make top-target3_isolation` |
| Target 4, loaded over unloaded latency | 1.81 (3,693 over 2,042 cycles) | at most 4 | `make top-target4_latency` |
| Abort, last gather beat to fault record B | 1,207 cycles worst in the full build, 1,003 in the reduced build | 2,000 cycles | `make top-abort_outstanding`, `make top-reduced_abort_outstanding` |
| Utilisation, one queue, one-beat rows: FP32 dim 16, BF16 dim 32 | 42.06%, 42.00% | full rate (bound about 43% by 128 IDs) | `make top-util_sweep` |
| Utilisation, one queue, two-beat rows: FP32 dim 16 at a 4-byte offset, FP32 dim 32, BF16 dim 64 | 80.24%, 81.42%, 80.04% | full rate (bound about 86% by 128 IDs) | `make top-util_sweep` |
| Utilisation, one queue, FP32 dim 32 at a 4-byte offset, 64 and 1,024 | 96.29%, 97.12%, 95.30% | full rate | `make top-util_sweep` |
| Utilisation, one queue, BF16 dim 64 at a 4-byte offset, 128 and 1,024 | 96.55%, 97.57%, 96.88% | full rate | `make top-util_sweep` |
| Utilisation, one queue, INT8 dim 128 and 1,024 | 74.42%, 65.69% | half rate | `make top-util_sweep` |
| Arbiter grant rate, one queue of one-beat requests | 1.000 per cycle | at least 0.95 | `make unit-fair_arb` |
| CSR offer supply, target 2 shape | 0.932 requests per cycle (27,953 in 30,000 cycles), longest take-to-offer gap 19 cycles | at least 0.473, at most 416 | `make unit-csr_stream_full` |
| CSR offer rate, one queue BF16 dim 128 | 0.587 per cycle full, 0.302 reduced | at least 0.25 | `make unit-csr_stream_full`, `make unit-csr_stream` |
| FMA lane against softfloatpy | about 1,063,000 vectors bit-exact | | `make unit-fma32` |
| Accumulate loop of a lane | 7 cycles | at most 8 | `make unit-reduce` (interlock and forwarding reached) |
| Model against references | 26,826 chains, 380,371 primitive queries, 0 disagreements | | `make cross-check` |
| Coverage | 99.5% of lines (4,337 of 4,358), 99.0% of branches (1,635 of 1,651), 109 of 109 cover points | 90%, every point | `make coverage` |
| Formal proofs | 10 of 10 passed: the bounded-grant proof, and nine return-buffer proofs bounded at 10 to 18 cycles | | `make formal` |
| Largest module | 598 lines of logic (`hgm_csr_stream`), none over 600 | 600 | `make lint-size` |
| Test command | 124 tests passed, `util_sweep` the only known failure, every target passed | | `.ci/run` (3,714 s on 8 cores shared with a full-size synthesis and three layout runs) |
| Mutants | 36 killed, 2 waived as equivalent, 0 survived, 5 rows retired because their lines are gone and replaced | | `make mutants` |
| Full-size synthesis, whole design (1,237,463 cells, 208,334 um2, 180 register files) | +157.2 ps before any driver is resized, none failing (worst in `hgm_fair_arb`) | 0 | `make synth` (258 min), before the credit scan marks of the arbiter |
| Reduced build, whole design (857,303 cells, 131,150 um2) | +277.7 ps, none failing (worst in `hgm_csr_stream`) | 0 | `syn/sta_synth.tcl` on the `make gls-netlist` netlist, same revision as `make synth` |
| Worst slack, `hgm_fair_arb` (71,467 cells, 11 register files) | +195.9 ps before any driver is resized | 0 | `syn/unit_timing.sh hgm_fair_arb rtl/arb.f` |
| Worst slack, `hgm_fair_arb`, reduced (29,796 cells, 3 register files) | +266.0 ps | 0 | the same with `HGM_BUILD=reduced`, before the arbiter's area rework |
| Worst slack, `hgm_csr_stream` (262,470 cells, 69 register files) | +119.7 ps before any driver is resized | 0 | `syn/unit_timing.sh hgm_csr_stream rtl/csr.f` |
| Worst slack, `hgm_csr_stream`, reduced (127,762 cells, 24 register files) | +161.4 ps | 0 | `HGM_BUILD=reduced syn/unit_timing.sh hgm_csr_stream rtl/csr.f`, before the stream queues moved into RAMs |
| Worst slack, `hgm_out_writer` (83,834 cells) | +187.8 ps | 0 | `syn/unit_timing.sh hgm_out_writer rtl/out.f` |
| Worst slack, `hgm_align_conv` (149,774 cells) | +240.7 ps | 0 | `syn/unit_timing.sh hgm_align_conv rtl/dp.f` |
| Worst slack, `hgm_desc_fetch` (45,548 cells) | +268.5 ps | 0 | `syn/unit_timing.sh hgm_desc_fetch rtl/front.f` |
| Worst slack, `hgm_fma32` (11,092 cells) | +582.6 ps | 0 | `syn/unit_timing.sh` |
| Worst slack, `hgm_reduce` (43,484 cells without lanes) | +510.1 ps | 0 | `syn/unit_timing.sh` |
| Worst slack, `hgm_return_buf` (78,122 cells, 44 register files) | +403.4 ps, +361.7 ps before the script resizes the drivers of its high-fanout nets | 0 | `syn/unit_timing.sh hgm_return_buf rtl/ret.f` |
| Worst slack, `hgm_gather_issue` (42,506 cells, 5,373 of them the ID pool) | +758.1 ps | 0 | `syn/unit_timing.sh hgm_gather_issue rtl/ret.f` |
| Worst slack, `hgm_mem_port` (17,673 cells) | +239.8 ps | 0 | `syn/unit_timing.sh hgm_mem_port rtl/front.f` |
| Worst slack, `hgm_regs` (87,910 cells) | +595.0 ps | 0 | `syn/unit_timing.sh hgm_regs rtl/front.f` |
| Worst slack, `hgm_fault_mgr` (35,075 cells) | +711.7 ps | 0 | `syn/unit_timing.sh hgm_fault_mgr rtl/out.f`, before the fault-count fix |
| Gate-level netlist, reduced build | 807,210 cells (313,218 in the top, 32 FMA lanes of 11,092, 32 dequant lanes of 3,333, 8 output multipliers of 4,049), 0 driver conflicts | | `make gls` (`gls-netlist` step, 4,138 s to map the top, 4.0 GB peak in the flat read), before the credit scan marks |
| Gate-level reset from X, reduced netlist | Handshakes and `irq` 0 in reset, every control output known for the 288 cycles after it, ID read correct in the first cycle | | `make gls` (`gls-reset` step, Icarus, 371 s and 7.5 GB to compile, 379 s to run), same netlist |
| Gate-level top-level test, reduced netlist | `formats` passes, 63,942 cycles, 42 records, each in the same cycle as `make top-reduced_formats` on the same RTL | | `make gls` (`gls-top` step, Verilator, 3,498 s in all with 3.7 GB peak, 1,524 s of it to run), same netlist. The whole `make gls` took 151 min |
| Layout, `hgm_fma32` (10,720 cells, 1,464.6 um2) | WC setup +500.5 ps, hold +65.2 ps, BC setup +1,017.2 ps, hold +38.3 ps, 0 DRC, 0 unrouted nets | 0, 0 DRC | `make pnr` (155 min, 3.6 GB, with other builds on the machine), before the 10 ps hold margin |
| Layout, `hgm_out_fmul` (3,933 cells, 513.2 um2) | WC setup +699.3 ps, hold +51.6 ps, BC setup +1,112.2 ps, hold +38.7 ps, 0 DRC, 0 unrouted nets | 0, 0 DRC | `make pnr` |
| Layout, `hgm_dequant` (3,427 cells, 405.3 um2) | WC setup +266.6 ps, hold +37.7 ps, BC setup +909.9 ps, hold +27.5 ps, 0 DRC, 0 unrouted nets | 0, 0 DRC | `make pnr` (34 min, 1.8 GB), before the 10 ps hold margin |
| Layout, `hgm_fault_mgr` (8,900 cells, 1,249.5 um2) | WC setup +352.7 ps, hold +12.5 ps, BC setup +939.7 ps, hold +13.4 ps, 0 DRC, 0 unrouted nets | 0, 0 DRC | `make pnr` (190 min, 5.7 GB, with other builds on the machine) |
| Layout, `hgm_fault_mgr`, before the 10 ps hold margin (8,887 cells, 1,246.6 um2) | WC setup +502.5 ps, hold -0.1 ps, BC setup +998.1 ps, hold +1.9 ps, 0 DRC, 0 unrouted nets | 0, 0 DRC | `make pnr` (113 min, 7.0 GB), failed on hold |
| Layout, `hgm_fault_mgr`, before the fault-count fix (8,740 cells, 1,245.2 um2) | WC setup +334.2 ps, hold +5.8 ps, BC setup +897.4 ps, hold +8.9 ps, 0 DRC, 0 unrouted nets | 0, 0 DRC | `make pnr` |
| Layout, `hgm_mem_port` (19,160 cells, 2,624.8 um2) | WC setup +80.9 ps, hold +43.9 ps, BC setup +460.8 ps, hold +25.4 ps, 0 DRC, 0 unrouted nets | 0, 0 DRC | `make pnr` (146 min, 8.3 GB), before the SDC took port delays from a flop of the unit |
| Layout, `hgm_gather_issue` (21,621 cells, 3,339.3 um2) | WC setup +487.9 ps, hold +17.5 ps, BC setup +725.6 ps, hold +14.1 ps, 0 DRC, 0 unrouted nets | 0, 0 DRC | `make pnr` (78 min, 7.8 GB), before the 10 ps hold margin |
| Layout, `hgm_regs` (24,645 cells, 3,290.3 um2) | WC setup +444.9 ps, hold +41.3 ps, BC setup +675.3 ps, hold +30.1 ps, 0 DRC, 0 unrouted nets | 0, 0 DRC | `make pnr` (231 min, 9.9 GB, with other builds on the machine), before the 10 ps hold margin |
| Layout, `hgm_csr_stream` lane part (1,087 cells, 143.7 um2, placed 16 times) | WC setup +212.2 ps, hold +45.4 ps, BC setup +562.6 ps, hold +32.9 ps, 0 DRC, 0 unrouted nets | 0, 0 DRC | `make pnr` (17 min, 1.2 GB) |
| Layout, `hgm_csr_stream` row-pointer part (2,815 cells, 357.0 um2, placed 4 times) | WC setup +580.6 ps, hold +43.4 ps, BC setup +716.3 ps, hold +30.1 ps, 0 DRC, 0 unrouted nets | 0, 0 DRC | `make pnr` (32 min, 1.8 GB) |
| Layout, `hgm_csr_stream` walker part (3,673 cells, 464.0 um2, placed 4 times) | WC setup +361.8 ps, hold +37.2 ps, BC setup +614.9 ps, hold +29.4 ps, 0 DRC, 0 unrouted nets | 0, 0 DRC | `make pnr` (34 min, 1.8 GB) |
| Layout, `hgm_csr_stream` segment store part (1,327 cells, 395.5 um2, placed 4 times) | WC setup +287.3 ps, hold +33.5 ps, BC setup +588.5 ps, hold +6.0 ps, 0 DRC, 0 unrouted nets | 0, 0 DRC | the flow with the settings of `make pnr`, started by hand after the core fix (10 min, 1.6 GB) |
| Layout, `hgm_csr_stream` refill part (8,725 cells, 2,042.1 um2) | WC setup +124.8 ps, hold +36.4 ps, BC setup +513.4 ps, hold +1.1 ps, 0 DRC, 0 unrouted nets | 0, 0 DRC | `make pnr` (60 min, 4.8 GB) |

The full-size run of `make synth` times the stitched netlist of the whole block
at the slow corner, before and after the same driver resizing as the unit runs.
The table below gives its units, from the revision named above. Resizing changed
only the slack of `hgm_reduce`.

| Unit | Cells | Area (um2) | Worst setup slack |
|---|---|---|---|
| `hgm_reduce` (with 32 FMA lanes) | 388,676 | 60,448.2 | +831.1 ps, +233.4 ps unresized |
| `hgm_csr_stream` | 261,485 | 50,355.5 | +253.1 ps |
| `hgm_align_conv` (with 32 dequant lanes) | 156,859 | 18,850.7 | +627.7 ps |
| `hgm_regs` | 89,561 | 12,206.1 | +472.7 ps |
| `hgm_out_writer` (with 8 output multipliers) | 84,691 | 17,366.2 | +291.7 ps |
| `hgm_return_buf` | 80,013 | 22,855.4 | +474.9 ps |
| `hgm_fair_arb` | 65,433 | 11,492.9 | +157.2 ps |
| `hgm_gather_issue` | 46,995 | 6,368.0 | +499.5 ps |
| `hgm_desc_fetch` | 24,670 | 3,356.8 | +256.2 ps |
| `hgm_fault_mgr` | 21,249 | 2,617.4 | +372.3 ps |
| `hgm_mem_port` | 17,380 | 2,356.0 | +987.4 ps |
| top-level glue | 451 | 61.0 | +410.6 ps |
| ports | | | +1,215.1 ps |

The run took 4 h 18 min on 8 cores shared with layout runs, the test command and
`make gls`, 3 h 52 min of it in the Yosys synthesis step (2 h 14 min in ABC, peak
4.4 GB). The run before it, on the revision before the fault-count fix, gave
1,399,585 cells, 222,423 um2 and +244.3 ps, and the first full-size run, before
the streamer and arbiter RAMs, the output multiplier cut and the per-tag landing
slot, gave 1,820,888 cells and -71.5 ps on 336 endpoints of `hgm_return_buf`.

## Known issues

Each line is a missed figure or a weakness of the release. A test that fails for
one of these reasons is listed in `dv/known_failures.txt` and does not fail
`make test`.

- `make top-util_sweep` fails on rows of one and two beats, which do not reach the
  full rate of the requirements. A gather ID is held from the grant until its
  burst's last beat lands, about 298 cycles at the target memory, and the
  requirements fix 128 bursts outstanding. One-beat rows are therefore bound near
  0.43 and two-beat rows near 0.86 beats per cycle. Aligned FP32 rows of
  dimension 16 and BF16 rows of dimension 32 take one beat. FP32 rows of
  dimension 32, BF16 rows of dimension 64 and FP32 rows of dimension 16 at a
  4-byte offset take two. Every shape of three or more beats passes.
- Area is far over the plan's estimate of about 300,000 cells. The last
  full-size run of `make synth`, made before the credit scan marks of the
  arbiter, gave 1,237,463 cells (208,334 um2). The 32 FMA lanes of `hgm_reduce`
  take about 355,000 of them, and two thirds of `hgm_align_conv` (156,859 cells)
  are the 32 dequant lanes that the INT8 rate needs. In that run the streamer
  has 261,485 cells against its budget of 200,000 and the arbiter 65,433
  against 60,000.
- The CSR streamer and the fair arbiter miss their full-size area budgets of
  200,000 and 60,000 cells after two attempts each. Unit synthesis gives 262,470
  cells for the streamer and 71,467 for the arbiter (70,114 before its credit
  scan began to visit a written queue first). The arbiter's 64 offer
  register pairs must stay flops because every stream can push in the same
  cycle, and one grant per cycle needs a compare for every stream and queue.
  Most of the streamer is the walker, row-pointer reader and two stores of each
  queue and the staged requests and sent entries of each stream, which all work
  at once. Meeting the budget would need one walker and one reader shared by the
  queues in turn, with their state in register files.
- The full-size timing of `make synth` is taken before placement, so no net is
  buffered and only drivers are resized. In the last run the resizer found 138
  slew and 96 capacitance violations and resized 24 drivers. In the run before
  it, 13,586 pins stayed above the library's 320 ps slew limit, nearly all on
  the fanout of the scale and control registers of `hgm_align_conv` and
  `hgm_reduce`, and their paths were timed with those slow edges. The head-slot and
  landing-slot registers of `hgm_return_buf` also drive more load than the
  library allows, so the layout must buffer them.
- `make elab` maps memories to flops only in its reduced-build read, so an array
  read with more index codes than entries is found only at the reduced size. An
  array that Yosys does not infer as a memory (one written in `always_comb`, or a
  packed array) reads X past its last entry instead of leaving undriven bits, and
  the check does not see it.
- `make gls` checks a netlist of the reduced build, because Icarus needs more
  than 18 GB to compile the full-size netlist. It passed in one call on the
  revision before the credit scan marks of the arbiter, and has not been run
  since that change.
- `make pnr` does not pass. The reduced build is laid out unit by unit (see
  Hingham-SpMM Architecture, Layout), because about 60,000 cells take 18 GB on
  ASAP7. On the RTL of this revision, `hgm_fma32`, `hgm_dequant`,
  `hgm_out_fmul`, `hgm_regs`, `hgm_gather_issue`, `hgm_fault_mgr` and the lane,
  row-pointer, walker, segment store and refill parts of `hgm_csr_stream` passed. The
  store part first stopped in macro placement, because its register file did not
  fit the core that its cells gave, and it passed with a larger core. The
  `hgm_mem_port` layout predates the SDC that takes port delays from a flop of
  the unit.
- `hgm_fair_arb` and `hgm_desc_fetch` have not been routed. Before their dies
  shrank, `hgm_fair_arb` (32,375 cells, 28% utilization) met setup (+0.4 ps)
  and hold (+0.6 ps) after global routing and was stopped for time in the second
  pass of detailed routing, with 8,491 violations after the first, and
  `hgm_desc_fetch` (25,307 cells, 18% utilization) had 6,120 violations after
  the first pass and was stopped at 12.5 GB by the build machine's memory
  limit. At 25% utilization with pins on M5 and M7, `hgm_desc_fetch` was
  stopped again at 10% of its first pass, to keep the machine from running out
  of memory while the test command ran beside it. Neither stop was a result of
  the flow, so neither counts as an attempt. The arbiter with the credit scan
  marks reached detailed routing at 35% utilization, ended the first pass with
  6,118 violations and was stopped in the second to free memory for the
  full-size timing. It has not finished a layout.
- `hgm_reduce` (34,232 cells with 32 lane macros) did not converge in global
  placement: its overflow went from 0.63 to 0.69 over 4,340 iterations in 90
  minutes, on a core of 333,666 um2 that its lane macros set. `hgm_align_conv`
  (49,251 cells), `hgm_out_writer` (51,400 cells) and `hgm_return_buf` (19,682
  cells) fit in one layout run each and have not been laid out on this
  revision. The chunk pool part of `hgm_csr_stream` (4,735 cells and 12 register files)
  ended global routing with 35 overflows at 40% utilization, on 26% of the
  routing resources up to M6, and with 81 at 30%, so the congestion does not
  come from the cell density. The glue run of 19,420 cells, which places all six
  parts, has not been laid out.
- Paths between units are checked only as two halves against the block's port
  budget, because the units are not assembled into one layout. The port delays
  hold only if the top-level clock tree clocks every unit's flops within 20 ps
  of each other.
- In the shape of target 2 the CSR streamer supplies 0.932 requests per cycle,
  where the design that kept its stream cursors in flops gave 0.937 on the same
  latency draws (0.930 against 0.934 on average over four draws). An idle stream
  waits for the chunk of its row's first nonzero before it starts the row, and a
  stream whose row store holds rows of two jobs spends a pick on loading the
  row. One-beat rows of dimension 32 in this shape would need 0.941 requests per
  cycle. The limit is the chunk pool, which holds about 15 of its 64 chunks as
  reserves.
- The wait of a queue's first request for shared accumulator space has no
  proved bound. The `waiters` case of `make unit-fair_arb` fails above 20,000
  cycles. Seed 1 once reached 20,619 cycles, 10,978 after only the waiting
  stream of the oldest waiter was allowed to take shared space, and 2,591 in the
  reduced build after the credit scan began to visit a written queue first.
  Over seeds 1 to 10 the longest waits (about 1,900 to 10,200 cycles) were the
  same under both waiter rules, so another seed may cross the bound again.
- Accumulator space is taken at grant, so a queue's share of it follows its
  weighted share of grants, with a cap and a reserve of 8 vectors per queue. A
  queue that waits for a block is served in arrival order, not by weight, so
  while blocks are short the space is not shared by weight. No test measures
  accumulator shares against weights.
- The bounded-grant proof covers `hgm_arb_drr` alone, at three queues of two
  streams. Caps, the allocator and the offer registers are covered by the
  checker and simulation only. The arbiter checker takes waiter membership from
  the design and keeps only the waiter order itself.
- BF16 output rows of one to three nonzeros are written at half the port's BF16
  rate, because the 8 output multipliers take two cycles for a 16-word beat.
  Before the gather-ID change, `make top-bf16_short_rows` measured 33.1 cycles
  for each BF16 output row of dimension 256 with one, two or three nonzeros,
  that is 0.48 write beats per cycle (7.7 elements per cycle against 16). FP32
  output rows of the same shape take the same 33.1 cycles, which is the port's
  rate. No target shape has such rows on average.
- The Murphi models run at 2 queues, 2 gather IDs and 3 return slots, with no
  request of more than two bursts, no burst of more than two beats and no stray
  beats. At 4 slots the message model was stopped after 13.7 million states with
  no error. The pipeline model also leaves out error responses and queue resets,
  and its liveness properties run only in `make model-liveness`. The
  protocol-model section of the Hingham-SpMM Architecture lists what each model
  leaves out.
- The return buffer's SymbiYosys proofs are bounded at 10 to 18 cycles from
  reset, at 2 queues, 8 slots and 4 IDs, because k-induction would need
  invariants on the buffer's internal registers. The progress bounds that they
  state are checked only within that depth.
- A job of a queue whose beat cap is below twice its largest request moves one
  request per memory round trip, as the caps section of the Hingham-SpMM
  Architecture states, and the jobs behind it in its ring wait for it. In
  `make top-random_s1` the longest job took 228,175 cycles from its doorbell,
  225,465 of them behind 63 older jobs of such a queue (beat cap 15 against
  requests of up to 14 beats at a mean latency of 824 cycles), and the run took
  602,007 cycles. The random tests bound every job's own time by the round
  trips that the caps in force allow, and the closest job came to 0.37 of its
  bound in that run and 0.84 in `make top-reduced_random_s9`. The bound is loose
  for queues with little credit, so it catches a hang or gross starvation but
  not a small slowdown. The random tests have a limit of 4,000,000 cycles.
- The random stall tests (`make top-random_stall_s4` and the others of that
  name) check the abort bound loosely. They subtract every cycle in which any
  request is held on `m_mem` AR, AW or W, not only the faulting queue's own,
  because the ports show whose request is held but not what waits behind it
  inside the block. The fault record's AW and W follow every burst ahead of
  them, and the queue's older job can have its CSR reads wait behind another
  queue's held read. The register stalls of these tests also slow the random
  loop, so one seed writes a cap once and resets no queue.
- `.ci/run` took 62 minutes (3,714 s) on 8 cores, from a fresh clone with an
  empty HOME, while a full-size synthesis and three layout runs shared the
  machine, and `make test` took 53 minutes of it (124 tests). That is over the
  half hour that CI aims at. The longest top-level runs take 400 to 1,200 s
  each, and coverage instrumentation, which is on in every test build, doubles
  the run time of the long ones.

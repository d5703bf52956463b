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
- 512-bit gather port with bursts at any 4-byte start, split at 4 KB, and a 512-beat
  return buffer that accepts IDs out of order and releases in CSR order.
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
numpy) and runs the six targets one after another, each timed, and fails at the end
if any failed. It needs Verilator 5, slang, Yosys with `read_slang`, SymbiYosys, g++
and Python 3. Tests, coverage shortfalls and mutants listed in
`dv/known_failures.txt` are reported but do not fail a target.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full and the reduced build, with the checkers, and a limit of 600 lines of logic per module (declarations not counted) |
| `make test` | Every unit testbench, the top-level tests in both builds and the model cross-check, built and run in parallel (`JOBS`, default the core count), ending with `N passed, N failed` |
| `make elab` | Yosys reads both builds and fails on a latch, a combinational loop, an initial value, or an undriven or multiply driven net |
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

## Measured results

Figures from the runs named in the table, with the target memory latency (uniform
400 to 800 ns, 192 to 384 cycles) where a target applies, and with
`+verilator+rand+reset+2 +verilator+seed+7`. Unit timing figures are from synthesis
of one unit at a time before placement, at the ASAP7 slow corner and 2,083 ps, with
data pins only and 30% of the period as port delay.

| Item | Figure | Limit | Run |
|---|---|---|---|
| Target 1, gather utilisation, one queue BF16 dim 128 | 91.73% | at least 90% | `make top-target1_util` |
| Target 2, worst relative share error | 0.39% | under 5% | `make top-target2_fair` |
| Target 3, share change with one queue faulting | 0.36%, outputs bit-identical, 24 aborts, worst abort 418 cycles | under 2% | `make top-target3_isolation` |
| Target 4, loaded over unloaded latency | 1.89 (3,940 over 2,083 cycles) | at most 4 | `make top-target4_latency` |
| Abort, last gather beat to fault record B | 1,072 cycles worst | 2,000 cycles | `make top-abort_outstanding`, `make top-reduced_abort_outstanding` |
| Utilisation, one queue, FP32 dim 64 and 1,024 | 97.74%, 96.58% | full rate | `make top-util_sweep` |
| Utilisation, one queue, BF16 dim 32, 128 and 1,024 | 32.88%, 96.67%, 96.72% | full rate | `make top-util_sweep` |
| Utilisation, one queue, INT8 dim 128 and 1,024 | 74.56%, 65.79% | half rate | `make top-util_sweep` |
| Arbiter grant rate, one queue of one-beat requests | 1.000 per cycle | | `make unit-fair_arb` |
| CSR offer supply, target 2 shape | 0.931 requests per cycle, longest take-to-offer gap 25 cycles | at least 0.473, at most 416 | `make unit-csr_stream_full` |
| CSR offer rate, one queue BF16 dim 128 | 0.584 per cycle full, 0.301 reduced | at least 0.25 | `make unit-csr_stream_full`, `make unit-csr_stream` |
| FMA lane against softfloatpy | about 1,063,000 vectors bit-exact | | `make unit-fma32` |
| Accumulate loop of a lane | 7 cycles | at most 8 | `make unit-reduce` (interlock and forwarding reached) |
| Model against references | 26,826 chains, 380,371 primitive queries, 0 disagreements | | `make cross-check` |
| Coverage | 99.3% of lines, 98.6% of branches, 109 of 109 cover points | 90%, every point | `make coverage` |
| Formal proofs | 5 of 5 proved | | `make formal` |
| Largest module | 571 lines of logic (`hgm_csr_stream`), none over 600 | 600 | `make lint-size` |
| Mutants | 29 killed, 1 waived as equivalent, 0 survived, 3 rows retired because their lines are gone and replaced | | `make mutants` |
| Full-size synthesis, whole design (1,820,888 cells, 270,378 um2, 102 register files) | -71.5 ps, 336 failing endpoints, all in `hgm_return_buf` | 0 | `make synth`, before the streamer and arbiter RAMs, the output multiplier cut and the landing-slot register |
| Reduced build, whole design (1,064,603 cells, 152,870 um2) | +277.0 ps, none failing | 0 | `syn/sta_synth.tcl` on the `make gls-netlist` netlist, same revision |
| Worst slack, `hgm_fair_arb` (116,578 cells, 6 register files) | +44.5 ps | 0 | `syn/unit_timing.sh hgm_fair_arb rtl/arb.f`, before the grant queue was cut to two entries |
| Worst slack, `hgm_fair_arb`, reduced (29,796 cells, 3 register files) | +266.0 ps | 0 | the same with `HGM_BUILD=reduced` |
| Worst slack, `hgm_csr_stream` (701,921 cells) | +215.2 ps | 0 | `syn/unit_timing.sh hgm_csr_stream rtl/csr.f`, before the stream queues moved into RAMs |
| Worst slack, `hgm_csr_stream`, reduced (127,762 cells, 24 register files) | +161.4 ps | 0 | `HGM_BUILD=reduced syn/unit_timing.sh hgm_csr_stream rtl/csr.f` |
| Worst slack, `hgm_out_writer` (83,834 cells) | +187.8 ps | 0 | `syn/unit_timing.sh hgm_out_writer rtl/out.f` |
| Worst slack, `hgm_align_conv` (149,774 cells) | +240.7 ps | 0 | `syn/unit_timing.sh hgm_align_conv rtl/dp.f` |
| Worst slack, `hgm_desc_fetch` (45,253 cells) | +253.8 ps | 0 | `syn/unit_timing.sh hgm_desc_fetch rtl/front.f` |
| Worst slack, `hgm_fma32` (11,092 cells) | +582.6 ps | 0 | `syn/unit_timing.sh` |
| Worst slack, `hgm_reduce` (43,484 cells without lanes) | +510.1 ps | 0 | `syn/unit_timing.sh` |
| Worst slack, `hgm_return_buf` (74,925 cells, 35 register files) | +546.2 ps, -499.9 ps before the script resizes the drivers of its high-fanout nets | 0 | `syn/unit_timing.sh hgm_return_buf rtl/ret.f` |
| Worst slack, `hgm_gather_issue` (37,914 cells) | +758.1 ps | 0 | `syn/unit_timing.sh hgm_gather_issue rtl/ret.f` |
| Worst slack, `hgm_mem_port` (17,673 cells) | +239.8 ps | 0 | `syn/unit_timing.sh hgm_mem_port rtl/front.f` |
| Worst slack, `hgm_regs` (87,910 cells) | +595.0 ps | 0 | `syn/unit_timing.sh hgm_regs rtl/front.f` |
| Worst slack, `hgm_fault_mgr` (35,075 cells) | +711.7 ps | 0 | `syn/unit_timing.sh hgm_fault_mgr rtl/out.f` |
| Gate-level netlist, reduced build | 1,064,603 cells, 538,219 of them in the top, 0 driver conflicts | | `make gls-netlist` |
| Gate-level reset from X, reduced netlist | Handshakes and `irq` 0 in reset, every control output known after it, ID read correct in the first cycle | | `make gls-reset` (Icarus, 146 s and 10.0 GB to compile, 229 s to run) |
| Layout, `hgm_fma32` (11,329 cells) | WC setup +554.0 ps, hold +48.3 ps, BC setup +1,057.9 ps, hold +26.3 ps, 0 DRC | 0, 0 DRC | `make pnr`, before the port reference flop |
| Layout, `hgm_dequant` (3,836 cells) | WC setup +406.3 ps, hold +3.8 ps, BC setup +985.9 ps, hold +5.9 ps, 0 DRC | 0, 0 DRC | `make pnr`, before the last dequant change and the port reference flop |
| Layout, `hgm_fault_mgr` (8,740 cells, 1,245.2 um2) | WC setup +334.2 ps, hold +5.8 ps, BC setup +897.4 ps, hold +8.9 ps, 0 DRC, 0 unrouted nets | 0, 0 DRC | `make pnr` |
| Layout, `hgm_gather_issue` (25,372 cells) | WC setup +318.5 ps, hold +72.2 ps, BC setup +632.9 ps, hold +32.2 ps, 0 DRC | 0, 0 DRC | `make pnr`, before the port reference flop and the page-select fix |
| Layout, `hgm_regs` (26,850 cells) | WC setup +331.9 ps, hold +109.9 ps, BC setup +599.3 ps, hold +52.4 ps, 0 DRC | 0, 0 DRC | `make pnr`, before the last register change and the port reference flop |

The full-size run of `make synth` times the stitched netlist of the whole block
at the slow corner after the same buffering as the unit runs. Its units, from the
revision named in the table above:

| Unit | Cells | Area (um2) | Worst setup slack |
|---|---|---|---|
| `hgm_csr_stream` | 678,393 | 95,255.5 | +239.7 ps |
| `hgm_reduce` (with 32 FMA lanes) | 388,580 | 60,441.7 | +831.1 ps |
| `hgm_fair_arb` | 187,791 | 25,588.5 | +223.7 ps |
| `hgm_align_conv` (with 32 dequant lanes) | 156,455 | 18,829.3 | +627.7 ps |
| `hgm_out_writer` (with 16 output multipliers) | 137,692 | 24,112.5 | +296.1 ps |
| `hgm_regs` | 91,671 | 12,402.9 | +524.9 ps |
| `hgm_return_buf` | 66,463 | 19,044.2 | -71.5 ps |
| `hgm_gather_issue` | 46,834 | 6,128.4 | +454.3 ps |
| `hgm_desc_fetch` | 24,277 | 3,325.8 | +249.1 ps |
| `hgm_fault_mgr` | 23,595 | 2,731.3 | +515.9 ps |
| `hgm_mem_port` | 18,671 | 2,455.9 | +974.2 ps |
| top-level glue | 466 | 62.3 | +463.0 ps |
| ports | | | +1,220.3 ps |

## Known issues

Each line is a failing test, a missed target, an unbuilt feature or a weakness, with
its reason. Tests that fail here are listed in `dv/known_failures.txt` and do not
fail `make test`.

- `util_sweep` fails on one shape. BF16 rows of dimension 32 are one beat each and
  reach 32.88% of gather-port cycles against the full rate of the requirements.
  Each of the 128 tags is held until its beat is released in ring order, behind the
  slowest beat of its window, about 395 cycles at the target latency, so one-beat
  rows are bound near 128 / 395 grants per cycle. The requirements also fix 128
  bursts outstanding, so freeing a tag when its beat lands (which needs the burst
  metadata kept per slot) would still stop near 0.44. Every other shape passes.
- Target 1 depends on how far the four streams of a queue drift apart. With two
  job slots, a job is dispatched about 310 cycles after the job two back has
  completed, and that job completes only when its slowest stream has finished
  its rows. A stream that runs ahead takes grants from the rows of the oldest
  job, so the next job can arrive after every stream has run dry, which is the
  likely cause of the loss below. When the stream queues moved into RAMs, each
  stream's front segment moved into a register beside the segment RAM, and a
  stream held 17 segments instead of 16. Target 1 fell from 92.52% to 92.02% on
  average over ten and twenty memory latency draws, run with a diagnostic
  reseeding of the testbench memory models that is not in the repository. A
  cycle trace of every job boundary found no added latency at a job start. The
  first row-pointer word still reaches the walker one or two cycles after its
  beat lands, and a stream still loads its next row one cycle after the last
  pick of the row before. At the stated seed the streams ran dry about 130
  cycles before the next dispatch, where they had run dry about 15 cycles after
  it. A segment RAM that accepts two entries fewer than it holds, 15 segments
  per stream with the front one, gave 92.96% on average over twelve draws
  (92.44% over twenty with one entry fewer) and 92.45% at the stated seed, with
  target 2 and `random_s1` passing. It is not in the repository, because with it
  `make unit-csr_stream_full` stops in its random phase with queue 15 making no
  progress for 20,000 cycles, and the cause of that hang was not found. Nothing
  bounds the drift itself. Target 2's worst share error at the stated seed
  ranged from 0.13% to 0.39% over six draws both before and after the RAM
  change.
- `random_stall_s4` fails at the end of its run with `gather AR: no stall of 200
  cycles reached the block` (the longest gather AR stall felt was 64 cycles). The
  test plans 18 stall epochs of 16,000 cycles in a 300,000-cycle run and starts
  each one only when the random loop next looks, after any quiesce or reset in
  progress. In this seed five quiesces took 4,050 to 22,544 cycles each, so 17
  epochs ran and the last one, which stalls gather AR alone, never began. Every
  check up to that point passes, including the chip reset at cycle 113,183 and the
  counters after the drain. The abort-time check that follows the stall check
  does not run.
- `reset_traffic` fails. A chip reset with `rst_n` low for one cycle, while a
  queue aborts its younger job and its older job still runs, makes the fault
  manager's checker (`a_jobs_held`) fire in the first cycles after the reset.
  In the test it fires at cycle 61,711, after queue 0 has aborted a job with a
  bad descriptor for 68 cycles. Resets of two cycles at the same points pass,
  and with the checkers allowed to continue (`+hgm_assert_continue`) every job
  set after the reset matches the model, so the fault lies in how a checker or
  a unit handles a one-cycle reset, and no wrong output was seen. The CSR
  streamer's checker (`a_data_follows_grant`) fired once in the same state. It
  is the state of queue 1 when `random_stall_s4` fails (ABORTING with fetch two
  ahead of head, and a reset of one cycle).
- Area is far over the plan's estimate of about 300,000 cells. The full-size run
  of `make synth` gave 1,820,888 cells before the cuts below. Unit synthesis gave
  `hgm_csr_stream` 701,921 cells at full size with its stream queues, staging and
  row-pointer buffers in flops. These now sit in register-file RAMs, and the
  reduced build fell from 252,696 to 127,762 cells, but the full size has not
  been synthesized since. `hgm_fair_arb` has 116,578 cells, down from 199,127,
  because its offer registers now hold only the arbitration fields and the rest
  of each request sits in register files. The FMA lanes are about 355,000,
  `hgm_out_writer` 83,834 and `hgm_align_conv` 149,774, two thirds of which are
  the 32 dequant lanes that the INT8 rate needs.
- `make synth` misses the clock at full size by 71.5 ps, on 336 endpoints of
  `hgm_return_buf`, in the one run that has completed (3 h 49 min on this
  machine, of which 2 h in ABC on 1.05 million gates, peak 6.0 GB in Yosys and
  12.5 GB in timing). The path runs from the sampled R tag through the tag table
  and the base-plus-count adder to a landing slot that drives the 32 data RAM
  write addresses and the slot flags. The landing slot is now read from a per-tag
  register of the next slot, which takes the adder off the path, and the unit
  run gives +546.2 ps after buffering (`make unit-return_buf`, the four
  return-buffer proofs, `make top-target1_util`, `make top-random_s1` and
  `make top-abort_outstanding` pass, and the checker asserts
  that the register equals base plus count). The full size has
  not been synthesized again since that change, nor since the streamer and
  arbiter moved their queues and payloads into RAMs and the output writer went
  to 8 multipliers, so the full-size cell count above is from before those cuts.
  The reduced build read whole met the clock by 277.0 ps on the same revision.
- `make elab` maps no memories, so it does not see an array read whose index has
  more codes than entries. The 718 undriven bits that the flat synthesis read
  reported came from two of them, `page_8` of the gather issuer and the output
  FIFO of the return buffer. Both now select their last entry for the unused
  code, and a Yosys read of each of the two units with memories mapped to flops
  finds no undriven bit. The full flat read has not been repeated, and no CI
  target checks for such reads.
- `make gls` has not passed. The checks run on a netlist of the reduced build
  (1,064,603 cells), because Icarus needs more than 18 GB to compile the
  full-size netlist. The reset check from X passes on it, but the top-level
  test in Verilator has not completed. Verilator held more than 11.4 GB for
  10 minutes without finishing its own part of the build, before any C++ was
  compiled, and the run was stopped for lack of memory.
- `make pnr` fails. The reduced build is laid out unit by unit (see the layout
  section of the Hingham-SpMM Architecture), and the runs in the results table
  have passed. The `hgm_dequant` and `hgm_regs` layouts predate their last RTL
  change, and the `hgm_fma32`, `hgm_dequant`, `hgm_gather_issue` and `hgm_regs`
  layouts predate the SDC that takes port delays from a flop of the unit.
  `hgm_mem_port` (16,400 cells after synthesis) met setup and hold through
  clock-tree synthesis with that SDC, but its detailed routing was stopped
  twice, once for lack of memory on the build machine and once for lack of
  time, each after about 50 minutes with 720 violations left in its second
  optimization pass.
  `hgm_reduce` and `hgm_align_conv` with their lane macros stopped at the power
  grid (PDN-0006), because the lane abstract blocked M7. The lanes now route up
  to M6 and the units' grid adds M7 straps above them, but neither unit has been
  laid out since. `hgm_csr_stream` (127,762 cells reduced in unit synthesis) and
  `hgm_out_writer` are over the 60,000-cell limit of one run and are split into
  part and glue runs, none of which has been laid out. `hgm_fair_arb`,
  `hgm_desc_fetch` and `hgm_return_buf` have not been laid out. Paths between
  units are checked only as two halves against the block's port budget, and the
  port delays hold only if the top-level tree clocks every unit's flops within
  20 ps of each other.
- The CSR streamer supplies 0.931 requests per cycle in target 2's shape. One-beat
  rows of dimension 32 in that shape would need 0.941, and the chunk pool, with
  about 15 of 64 chunks held as reserves, is the limit. The longest gap from a take
  to a queue's next offer depends on the jobs and on the memory latencies drawn.
  It was 25 cycles in `make unit-csr_stream_full` and 6 to 77 cycles over five
  latency draws of the same jobs outside the test, under the 416 cycles that
  target 2 allows.
- The arbiter meets unit timing by only +44.5 ps with 30% of the period on its
  ports, and its worst path ends in a chain of five fanout buffers before
  `req.take`. An earlier run of the same `req.take` logic, without the bypass of
  the grant queue, gave +125.7 ps (115,879 cells).
- The bounded-grant proof covers `hgm_arb_drr` alone at three queues of two
  streams. Caps, the allocator and the offer registers are covered by the checker
  and simulation only. The arbiter checker takes waiter membership from the
  design and only the waiter order from its own record.
- BF16 output rows of one to three nonzeros are written at half the port's BF16
  rate, because the 8 output multipliers take two cycles for a 16-word beat.
  `make top-bf16_short_rows` measures 33.1 cycles for each BF16 output row of
  dimension 256 with one, two or three nonzeros, that is 0.48 write beats per
  cycle (7.7 elements per cycle against 16). FP32 output rows of the same shape
  take the same 33.1 cycles, which is 0.97 beats per cycle and the port's rate.
  No target shape has such rows on average.
- `fault_count` fails. When a queue reset is written while the queue is ABORTING
  and the fault record's B returns during the reset, the record is written, but
  `CNT_FAULTS` does not count it and `FAULT_CODE`, `FAULT_ROW` and `FAULT_NNZ`
  keep the previous record. The Hingham-SpMM Interface requires both for every
  record written. In the test, queue 0 gets `RESET` at cycle 46,261 with its
  `DESC_MODE` record's B outstanding, the B returns at cycle 46,742, and
  `CNT_FAULTS` then reads 6 where 7 records were written. A trial arbiter with
  a three-entry grant queue once made `make top-random_s1`, which also resets
  queues, read 10 where the model expected 11, and this case may be the cause.
  Faults on eight queues at once, faults while quiescing, and register reads and
  writes in the cycle of a record's B count correctly in the same test.
- The gather issuer never selects its third address page for rows of up to 1,024
  elements (`make unit-gather_issue` counts bursts on pages 0 and 1 only), so that
  page's register and adder are unused logic that synthesis keeps.
- The Murphi release-pipeline model has no flag for an R beat that arrives before
  its AR is accepted, and its memory never sends one.
- The Murphi release-pipeline model runs at 2 tags in `make model`. At 3 tags it
  was stopped after 15 minutes and 6 million states with no error.
- The random stall tests (`make top-random_stall_s4` and the others of that name)
  check the abort bound loosely, because they subtract every cycle in which any
  request waits on the memory port, not only the faulting queue's. Their register
  stalls slow the random loop, so one seed writes a cap once and resets no queue.
- Coverage instrumentation is on in every test build, which doubles the run time
  of the long top-level tests.
- `.ci/run` took 26 minutes 18 seconds on a fresh clone on 8 cores, 20 minutes
  of it in `make test`, whose slowest run is `top-reduced_index_wrap` (644 s).
  It has not been timed on 2 cores, where it would be well over the half hour
  that CI aims at.
# Hingham-SpMM

Hingham-SpMM is a sixteen-queue CSR sparse-times-dense gather and reduction engine
for embedding bags. For every CSR row of a job it gathers the table rows named by
the column indices, weights them by the values and reduces them into one output row
(weighted sum, mean or max). Every output element is a chain of binary32 fused
multiply-adds in CSR order, so its bits never depend on memory return order or on
other queues. Gather bandwidth, return-buffer slots and accumulator space are shared by weight,
and every queue is capped in beats, slots, accumulator space and CSR chunks.

```
 s_axil ─► regs ─► desc_fetch ─► csr_stream ─► fair_arb ─► gather_issue ─► m_gather AR
                       │             │                                        │
 m_mem ◄──────── mem_port ◄──────────┘                                   m_gather R
   ▲                                                                          ▼
   └──────────── out_writer ◄── reduce ◄── align_conv ◄────────────── return_buf
 fault_mgr: abort, drain, queue reset and quiesce across every unit
```

One 480 MHz clock runs the engine and both AXI ports on ASAP7. The design is
written once and placed eight times, with a three-bit instance strap.

## Features

- AXI4-Lite registers (C header `sw/hgm_regs.h`) with per-queue rings, doorbells,
  weights, caps and four table windows, fault records, counters and an interrupt.
- Descriptor fetch with ring wrap and field validation, and a CSR streamer with four
  row streams per queue and index and row-pointer checks before issue.
- Deficit-weighted round robin in beats, one grant per cycle, with caps on beats,
  slots, accumulator vectors and CSR chunks, and eight accumulator vectors
  reserved per queue.
- 512-bit gather port with bursts at any 4-byte start, split at 4 KB, and a
  512-beat return buffer that accepts IDs out of order and releases in CSR order.
- FP32, BF16, FP16 and row-wise INT8 tables, 32 binary32 FMA lanes with
  round-to-nearest-even and subnormals, a 32 KB accumulator, and sum, mean or max
  into FP32 or BF16 rows.
- Job-granular abort on a bad descriptor, bad index, SLVERR or DECERR, with resume,
  queue reset and global quiesce.

Release 1.0 holds every feature above and none of the later work that the
requirements name. It needs `make lint test elab coverage formal mutants`,
`make synth`, `make gls` and `make pnr` to pass on one revision. `make pnr` does
not pass, and `make synth` and `make gls` have not been run on this revision,
so release 1.0 is not signed off.

## Documents

The documents are in reStructuredText under `doc/`. The Hingham-SpMM Interface
gives the ports, registers, memory layouts, numerics, faults and reset, enough to
verify the block from. The Hingham-SpMM Architecture describes the units, the
resource and deadlock rules and the budgets. The Hingham-SpMM Verification Plan
gives the tests, cover points, invariants, coverage, mutants, gate-level checks
and CI, and the Design review the cases found in the plan and their tests.

## Build and test

The test command is `make lint test elab coverage formal mutants`. CI runs it as
`.ci/run`, which installs ccache and the Python reference packages, runs the six
targets and fails at the end if any failed. On an 8-core machine, `.ci/run` from
a fresh copy with an empty HOME took 2,988 s on the revision before the
return-buffer slot share, with `make test` at 2,747 s (199 passed, 0 failed,
five known failures still failing), `make elab` 584 s,
`make formal` 83 s and `make mutants` 153 s. Two layout runs shared the machine
for all of that time, so on an idle machine it takes less. The slowest single
run is `make top-reduced_index_wrap`, at 776 s in that run and 585 s alone on a
lightly loaded machine (2,782,955 cycles). `make test` starts it as soon as the
reduced binary is built, beside the other builds.

The figures below were measured one at a time on the same 8 cores, with other
builds and layout runs beside them (load average 2 to 10), so they are upper
bounds for an idle machine.

| Step | Time | Measured by |
|---|---|---|
| Reduced top-level build, empty compiler cache, `JOBS=2` | 147 s (18 s of it in Verilator), 274 s of CPU time | `make build/top/reduced/Vhgm_top` |
| Full top-level build, empty compiler cache, `JOBS=2` | 233 s (37 s of it in Verilator), 428 s of CPU time | `make build/top/full/Vhgm_top` |
| All 16 unit builds, runtime objects cached, `JOBS=2` | 1,268 s of CPU time | `make build/unit/NAME/sim` |
| The next 26 runs of `LONG_RUNS`, one at a time | 4,260 s in all, the longest 364 s (`util_sweep_wide`) | `make build/logs/top-NAME.log` |

Failures listed in `dv/known_failures.txt` are reported but do not fail a target.

| Target | What it runs | Needs |
|---|---|---|
| `make lint` | Verilator `-Wall` and slang on the full and the reduced build with the checkers, and `make lint-size`, which holds every module under 600 lines of logic | Verilator 5, slang, Python 3 |
| `make test` | Every unit testbench, the top-level tests in both builds and the model cross-check, ending with `N passed, N failed` | Verilator 5, g++, Python 3 with softfloatpy, ml-dtypes and numpy |
| `make elab` | Yosys reads both builds and fails on a latch, a combinational loop, an initial value, or an undriven or multiply driven net | Yosys with `read_slang` |
| `make coverage` | Line, branch and cover-point coverage merged over the runs of `make test`, failing below 90% or on a cover point never hit | The tools of `make test` |
| `make formal` | The SymbiYosys proofs under `formal/` | SymbiYosys with bitwuzla and ABC |
| `make mutants` | The mutant table `dv/mutants/mutants.tsv`, each row on its own copy, ending with `mutants: N killed, N waived, N survived, N gone` | The tools of `make test` |
| `make unit-NAME`, `make top-NAME`, `make cross-check` | One unit testbench from `dv/unit/NAME`, one top-level test (`reduced_` prefix for the reduced build), or the model against softfloatpy, ml-dtypes and NumPy | As `make test` |
| `make model`, `make model-liveness` | The Murphi protocol models, outside CI | rumur (installed by the target), a C compiler |
| `make synth` | Full-size synthesis and timing at the slow corner, outside CI | OpenROAD flow in `$FLOW_HOME`, ASAP7 |
| `make pnr` | Reduced-build layout in the runs of `syn/pnr_plan.txt`, outside CI | OpenROAD flow, ASAP7, up to 11 GB for a run of 28,000 cells |
| `make pnr-check PNR_DIRS="..."` | Reads routed run folders into `syn/pnr_record.tsv` and checks every run of the plan | OpenROAD |
| `make gls` | Reset from X in Icarus and one top-level test in Verilator, on a synthesized netlist of the reduced build, outside CI | OpenROAD flow, ASAP7, Icarus Verilog, Verilator 5 |

The full build is `NUM_QUEUES=16 RB_SLOTS=512 NUM_TAGS=128 ACC_VECTORS=256
CSR_CHUNKS=64`, and the reduced build `4 64 16 64 16` from the same RTL, SDC and
`syn/config.mk`. `JOBS` sets the parallel jobs (default: the core count).

## Measured results

Target runs use the target memory latency (uniform 400 to 800 ns). Top-level runs
use `+verilator+rand+reset+2 +verilator+seed+7` and unit runs the same with seed 1.
Figures without a note come from the `.ci/run` named under Build and test, on
the revision before the return-buffer slot share. On this revision, the
top-level target tests and the tests of the slot share were run one at a time
with the same arguments, and gave the figures in the table (targets 1 to 3 as
before, target 4 at 1.29 against 1.31).

| Item | Result | Limit | Measured by |
|---|---|---|---|
| Target 1, gather utilisation, one queue BF16 dim 128 | 94.22% | at least 90% | `make top-target1_util` |
| Target 2, worst relative share error | 0.12% | under 5% | `make top-target2_fair` |
| Target 2 with two-nonzero bags on the dimension-32 queues, worst relative share error | 1.28% (queue 0 at 6.25%), 1.49% and 1.82% with `+hgm_memory_seed=1` and `2`, port busy 30.7% | under 5% | `make top-target2_short_bags`, measured outside a `.ci/run` |
| Target 3, share change and worst abort time with one queue faulting (25 aborts, outputs bit-identical) | 0.29%, 371 cycles | under 2%, 2,000 cycles | `make top-target3_isolation` |
| Target 4, loaded over unloaded latency (2,506 over 1,940 cycles) | 1.29 | at most 4 | `make top-target4_latency` |
| Abort with beats outstanding, last gather beat to fault record B | 1,112 cycles full, 1,062 reduced | 2,000 cycles | `make top-abort_outstanding`, `make top-reduced_abort_outstanding` |
| Second fault of one queue, worst fault to record B (1,000 fault records) | 305 cycles | 2,000 cycles | `make top-race_second_fault_pairs` |
| Weighted shares at weights 1 to 4, worst relative share error | 0.21% full, 0.18% reduced | under 5% | `make top-trace_weighted_shares`, `make top-reduced_trace_weighted_shares` |
| Long row at the floor of its beat cap (one request in flight) beside fifteen (three) backlogged queues, worst relative share error | 0.10% full, 0.05% reduced | under 5% | `make top-race_long_row_share`, `make top-reduced_race_long_row_share` |
| Weighted shares with bags of 1 to 80 nonzeros, worst relative share error | 0.94% full, 0.22% reduced | under 5% | `make top-weighted_shares_bags`, `make top-reduced_weighted_shares_bags` |
| Weighted shares with two-nonzero bags beside dimension-1,024 bags, weights 1 to 4, worst relative share error | 1.05% full, 0.24% reduced | under 5% | `make top-weighted_short_bags`, `make top-reduced_weighted_short_bags` |
| Beat shares with the accumulator space contended (the first phase of `acc_weighted_shares`), worst relative share error | 11.64% full, 3.52% reduced | under 5% | `make top-acc_beat_shares` (a known failure), `make top-reduced_acc_beat_shares` |
| Weight or quantum write to the start of the last turn at the old credit on `m_gather` AR | at most 16 cycles full, at most 20 reduced | 20 cycles | `make top-trace_weight_latency`, `make top-reduced_trace_weight_latency` |
| Beat shares in each 100,000-cycle window after WEIGHT or QUANTUM is written 0 on half of the queues, worst relative error | 1.91% full, 0.26% reduced | under 5% | `make top-race_weight_chunks`, `make top-reduced_race_weight_chunks` |
| Queue reset, last AXI transfer of the only busy queue to `RESET_DONE` (98 resets full, 120 reduced) | at most 499 cycles full, 83 reduced | 768 and 128 | `make top-race_reset_drain_bound`, `make top-reduced_race_reset_drain_bound` |
| Utilisation, one-beat rows: FP32 dim 16, BF16 dim 32 | 42.20%, 42.20% | 90% | `make top-util_sweep_short`, a known failure |
| Utilisation, two-beat rows: FP32 dim 16 at a 4-byte offset, FP32 dim 32, BF16 dim 64 | 80.95%, 81.07%, 80.59% | 90% | `make top-util_sweep_short`, a known failure |
| Utilisation, FP32 dim 32 at a 4-byte offset, 64 and 1,024, BF16 dim 64 at a 4-byte offset, 128 and 1,024 | 94.18%, 96.30%, 95.47%, 95.27%, 98.32%, 97.15% | 90% | `make top-util_sweep_wide` |
| Utilisation, INT8 dim 128 and 1,024 | 73.10%, 65.76% | 45% (90% of half rate) | `make top-util_sweep_wide` |
| Arbiter grant rate, one queue of one-beat requests | 1.000 per cycle | at least 0.95 | `make unit-fair_arb` |
| CSR offer supply (28,191 requests in 30,000 cycles) and longest gap from a take to the next offer, target 2 shape | 0.939 per cycle, 10 cycles | at least 0.473, at most 416 | `make unit-csr_stream_full` |
| CSR offer rate, one queue BF16 dim 128 | 0.579 per cycle full, 0.304 reduced | at least 0.25 | `make unit-csr_stream_full`, `make unit-csr_stream` |
| FMA lane against softfloatpy | about 1,063,000 vectors bit-exact | | `make unit-fma32` |
| Accumulate loop of a lane | 7 cycles | at most 8 | read from the RTL (`make unit-reduce` checks the forwarding around it but does not print the loop) |
| Model against references (26,826 chains, 380,371 primitive queries) | 0 disagreements | | `make cross-check` |
| Coverage of lines, branches and cover points | 99.6%, 99.3%, 109 of 109 | 90%, 90%, every point | `make coverage` |
| Formal proofs (bounded grant, and nine return-buffer proofs bounded at 10 to 18 cycles) | 10 of 10 passed | | `make formal` |
| Slot share proofs (limit, visits, one step and shares, unbounded) | 6 of 6 passed, one at a time by `make formal`'s rule on this revision's RTL | | `make formal` |
| Largest module (`hgm_fair_arb_chk`) | 600 lines of logic | 600 | `make lint-size` |
| Test command | 199 passed, 0 failed, with `util_sweep_short`, `acc_weighted_shares` (both builds), `acc_beat_shares` and `target2_short_bags` the known failures, on the revision before the slot share. On this revision `.ci/run` gave 214 passed and 1 failed in 3,826 s with a layout run beside it, the failure `reduced_acc_passed_over`, which is now on the known-failure list, with ten known failures still failing. Lint, elab, coverage (99.6% of lines, 99.2% of branches, 110 of 110 cover points), formal (16 of 16 in 180 s) and mutants (36 killed, 2 waived, 0 survived) passed, in 4,318 s in all | | `.ci/run` |
| Mutants (11 rows retired, because their lines are gone or, for two new draws, because they are equivalent by reading, each replaced) | 36 killed, 2 waived as equivalent, 0 survived | 0 survived, at most 2 waived | `make mutants` |
| Gate-level reset from X, reduced netlist of 807,210 cells | Handshakes and `irq` 0 in reset, every control output known for the 288 cycles after it, ID read correct in the first cycle | | `make gls`, on an earlier revision |
| Gate-level top-level test `formats`, reduced netlist | Passed, 42 records in 63,942 cycles | | `make gls`, on an earlier revision |

### Full-size synthesis

`make synth` synthesizes the full build and times it at the slow corner before
placement, before and after driver resizing, which changed only the slack of
`hgm_reduce`. These figures predate the credit scan marks.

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
| whole design (180 register files) | 1,237,463 | 208,334 | +157.2 ps |

### Full-size unit timing (syn/unit_timing.sh)

`syn/unit_timing.sh` synthesizes one unit of the full build and times it at the
slow corner under the unit port budgets of the SDC (625 ps to an output, 1,458
ps from an input), with `rst_n` buffered and timed. A unit that holds lanes is
timed with their netlists from the lane's own run. Every unit was run on the
revision at which its RTL is now, except `hgm_align_conv`, whose run preceded a
lint change that removed one unread flop bit of its skid, and `hgm_csr_stream`,
whose run preceded the last change to the chunk pool's count of idle queues
(one term of a registered sum).

| Unit | Cells | Worst setup slack | Failing outputs | Failing reset endpoints |
|---|---|---|---|---|
| `hgm_reduce` (with 32 FMA lanes) | 392,624 | +306.8 ps | none | 0 |
| `hgm_csr_stream` | 280,018 | +183.2 ps | none | 0 |
| `hgm_align_conv` (with 32 dequant lanes) | 159,799 | +350.0 ps | none | 0 |
| `hgm_regs` | 111,166 | +490.1 ps | none | 0 |
| `hgm_out_writer` (with 8 output multipliers) | 95,457 | +146.0 ps | none | 0 |
| `hgm_return_buf` | 78,453 | +230.9 ps | none | 0 |
| `hgm_fair_arb` | 86,157 | +59.3 ps | none | 0 |
| `hgm_gather_issue` | 42,531 | +167.3 ps | none | 0 |
| `hgm_fault_mgr` | 35,598 | +497.3 ps | none | 0 |
| `hgm_desc_fetch` | 25,544 | +204.4 ps | none | 0 |
| `hgm_mem_port` | 19,984 | +332.7 ps | none | 0 |
| `hgm_fma32` lane | 11,092 | +525.5 ps | none | 0 |
| `hgm_out_fmul` lane | 4,049 | +525.5 ps | none | no `rst_n` |
| `hgm_dequant` lane | 3,333 | +390.8 ps | none | 0 |

### Layout (syn/check_pnr.sh)

`make pnr` lays out the reduced build unit by unit, in the runs that
`syn/pnr_plan.txt` lists (see Hingham-SpMM Architecture, Layout). A run passes
with every net routed, no router DRC violation and no negative slack at either
corner. `make pnr-check PNR_DIRS="..."` reads routed run folders, records each
clean run with its RTL revision in `syn/pnr_record.tsv`, and counts a recorded run
only while the RTL and the SDC it was made from are unchanged apart from
comments.

The SDC gives every internal unit boundary budgets that add up to one period
(625 ps from a unit's clock to its output, 1,458 ps from its input to a flop,
and -20 ps of output minimum delay against the receiver's 20 ps), and a unit's
ports that are the block's own ports keep the block's 30%. A part run is timed
instead with port budgets that `syn/part_budget.tcl` takes from the timing of
its whole unit before layout. The glue run, which places the laid-out parts
from their abstracts and times every path across their ports as assembled, is
the sign-off of those paths. The runs below were
made on the revisions named in `syn/pnr_record.tsv` (clean runs) or on the
revision of the RTL now (failed runs), with two to four layouts and a CI run
sharing the machine, so their times are long.

| Run | Cells | Area (um2) | WC setup (ps) | WC hold (ps) | BC setup (ps) | BC hold (ps) | DRC | Layout time, peak memory | Result |
|---|---|---|---|---|---|---|---|---|---|
| hgm_fma32 | 10,716 | 1,464.7 | +492.1 | +74.0 | +563.7 | +34.8 | 0 | 16 min, 3.9 GB | clean |
| hgm_dequant | 3,427 | 405.3 | +266.6 | +37.7 | +560.8 | +27.5 | 0 | 10 min, 1.8 GB | clean |
| hgm_out_fmul | 3,932 | 511.5 | +490.7 | +46.8 | +563.0 | +35.5 | 0 | 9 min, 1.9 GB | clean |
| hgm_fault_mgr | 9,389 | 1,306.8 | +413.2 | +5.0 | +518.1 | +12.9 | 0 | 41 min, 6.6 GB | clean |
| hgm_mem_port | 21,060 | 2,966.8 | +251.7 | +49.3 | +453.7 | +29.0 | 0 | 50 min, 8.6 GB | clean |
| hgm_desc_fetch | 21,846 | 3,063.2 | +61.1 | +32.2 | +316.1 | +22.7 | 0 | 52 min, 8.1 GB | clean |
| hgm_gather_issue | 21,764 | 3,356.6 | +106.4 | +27.8 | +387.5 | +19.3 | 0 | 52 min, 7.3 GB | clean |
| hgm_return_buf | 22,958 | 5,893.9 | +31.0 | +8.5 | +291.6 | +8.5 | 0 | 53 min, 8.3 GB | clean |
| hgm_regs | 28,374 | 3,721.9 | +414.1 | +41.7 | +524.9 | +31.2 | 0 | 137 min, 10.5 GB | clean |
| hgm_align_conv_realign | 5,905 | 777.1 | +460.9 | +54.7 | +551.1 | +34.6 | 0 | 23 min, 3.8 GB | clean |
| hgm_out_writer_out_prep | 18,919 | 3,377.5 | +294.5 | +11.5 | +560.3 | +11.1 | 0 | 36 min, 6.6 GB | clean, with part budgets |
| hgm_out_writer_out_jobs | 10,883 | 1,567.1 | +291.7 | +34.2 | +528.3 | +19.3 | 0 | 21 min, 4.2 GB | clean, with part budgets (-132.7 ps from `abort_jobs` to `cpl_want` with unit budgets) |
| hgm_fair_arb_arb_drr (the former cut) | 4,672 | 482.5 | -920.9 | +74.5 | -418.0 | +41.7 | 0 | 30 min, 3.4 GB | fails, `fits` to `grant` |
| hgm_fair_arb | 25,356 | 4,766.5 | +38.8 | +46.0 | +314.5 | +29.4 | 0 | 51 min, 8.7 GB | clean, with a 30 ps hold margin, on the revision before the slot share |
| hgm_fair_arb with the slot share | 26,309 after synthesis | | | | | | | | not finished: detailed routing was still running when this revision was recorded, after placement, clock tree and global routing |
| hgm_reduce_reduce_group | 10,629 | 33,346.6 | +65.7 | +53.9 | +286.5 | +11.5 | 0 | 26 min, 9.6 GB | clean, with part budgets |
| hgm_reduce_glue | 8,269 after synthesis | | | | | | | | fails, see below |
| hgm_out_writer_glue | 32,558 after synthesis | | | | | | | | not routed: placed, clock tree and global routing pass (after global routing WC setup +120.2 ps, hold +10.5 ps), detailed routing stopped at 20.0 GB, 70% into its first pass |
| hgm_align_conv_glue | 29,505 after synthesis | | | | | | | | not routed: placed, clock tree and global routing pass, detailed routing stopped at 18.4 GB (3 threads) and 14.1 GB (1 thread), 30% and 10% into its first pass |
| hgm_csr_stream_csr_lane | 1,164 | 152.7 | +123.6 | +48.8 | +192.0 | +15.6 | 0 | 4 min, 1.3 GB | clean, with part budgets (-447.5 ps with unit budgets) |
| hgm_csr_stream_csr_rowptr | 2,789 | 353.0 | +97.3 | +53.9 | +226.9 | +28.1 | 0 | 6 min, 1.7 GB | clean, with part budgets |
| hgm_csr_stream_csr_walker | 3,578 | 452.3 | +3.8 | +49.7 | +60.4 | +7.0 | 0 | 7 min, 2.8 GB | clean, with part budgets |
| hgm_csr_stream_csr_store | 1,304 | 393.7 | +46.4 | +28.2 | +252.4 | +12.2 | 0 | 5 min, 2.8 GB | clean, with part budgets |
| hgm_csr_stream_csr_refill | 8,497 | 2,020.8 | +144.0 | +46.9 | +253.7 | +5.4 | 0 | 27 min, 6.5 GB | clean, with part budgets |
| hgm_csr_stream_csr_pool | 10,229 | 3,973.4 | +45.9 | +28.2 | +326.8 | +9.7 | 0 | 41 min, 6.0 GB | clean, with part budgets |

The unit runs of the table pass, except the arbiter's run with the slot share,
which had not finished, and every part run passes with part budgets.
The streamer's parts were laid out on the revision that shares its chunk pool
by weight, the pool part after its last change.

No glue run has passed, so no path across a part port is signed off.

- `hgm_reduce_glue` first stopped in its power grid (PDN-0233), because the
  lane groups carry their power pins on M7, where the glue's own straps are
  blocked. The glue now adds M8 straps over such macros. Global routing then
  overflowed 286 M3 cells, all on one net: an input placed on the bottom edge
  under a group, with its buffer in the gap between the rows, routed straight
  across the group. Keeping the top and bottom pins to the middle channel
  raised the overflow to 1,444, and wider channels (40 um, margins 20 um, rows
  30 um apart) stopped in hold repair at the buffer limit after 4,909 buffers.
  With those channels and the early macro clock below, hold repair finished
  with 229 buffers and global routing had no overflow, but setup repair after
  the clock tree left -278.5 ps on 209 endpoints at the lane groups' ports
  (`in_main_load`, `out_spare_load`), and the reroute after the repair of
  global routing stopped with GRT-0232 (congestion too high), after 78 minutes
  at 2.7 GB.
- `hgm_out_writer_glue` stopped in hold repair after clock tree synthesis,
  because the tree balanced only the mean arrival of its 52 macro clock pins
  (21 register files, 8 lanes and 2 parts), so the job table part was clocked
  111 ps after the reference register at the fast corner where its abstract
  needs it 104 ps before. `syn/pnr_macro_clock.tcl` now moves each laid-out
  macro onto an early tap of the tree, and the glue's ports keep off the
  stretch of the left edge beside the job table part, where global routing
  overflowed on 7,246 cells. Hold repair then finished with 9,549 buffers, close
  to the flow's limit, and global routing had no overflow, but detailed routing
  grew to 20.0 GB, 70% into its first pass with 7,027 violations, and was
  stopped, because the machine has 23 GB.
- `hgm_align_conv_glue` places its 32 lanes as an array of 4 rows of 8, with
  the realignment parts in one row in the middle and 20 um channels. Placement,
  clock tree and global routing pass, but detailed routing of its 47,767 um2
  core grew to 18.4 GB with 3 threads and 14.1 GB with 1 thread early in its
  first pass, and both runs were stopped. The glue needs a smaller die, for
  example groups of lanes laid out as parts.
- `hgm_csr_stream_glue` (20,578 cells after synthesis, 43 macros) placed and
  passed its clock tree with 6,563 hold buffers, but setup repair left
  -1,152.5 ps on 1,169 endpoints through the segment store parts' ports
  (`g_queue[3].u_segments/push`) and hold -51.7 ps, and global routing still
  had overflow after 21 of its 30 extra iterations, when the run was stopped.
  Its parts' budgets, taken from the unit's timing before layout, do not hold
  across the glue's wires.

`make pnr` does not pass.

## Known issues

- `make top-util_sweep_short` fails (rows of one and two beats, while
  `make top-util_sweep_wide` passes). A gather ID is held
  about 298 cycles at the target memory and the requirements fix 128 bursts
  outstanding, so these rows are bound near 0.43 and 0.86 beats per cycle.
- The full build is far over the estimate of about 300,000 cells. The largest part
  is the 32 FMA lanes and the 32 dequant lanes that the INT8 rate needs. The
  streamer and the arbiter miss their budgets of 200,000 and 60,000 cells, because
  their per-queue and per-stream state all works in the same cycle.
- `make synth` has not been run since the unit port budgets, the registered
  drain reports and the registered take, so the full-size table above is out of
  date. Each unit was instead synthesized at full size and timed with
  `syn/unit_timing.sh`, which buffers and times `rst_n` as `make synth` does,
  and none has a failing path (see Full-size unit timing).
- `make elab` finds an array read past its last entry only at the reduced size,
  and only in an array that Yosys infers as a memory.
- `make gls` checks a netlist of the reduced build, because Icarus needs more than
  18 GB for the full-size netlist. It has not been run since the credit scan marks.
- `make pnr` does not pass, a miss of the layout after two attempts (see
  Layout above). Every unit and part run laid out is clean with its budgets.
  No glue run has been routed: the reduction's glue fails global routing
  across its lane groups, and the output writer's and the aligner's glue runs
  pass global routing but their detailed routing needs more memory than the
  23 GB build machine leaves (20.0 GB and 18.4 GB early in the first pass).
  The reduction's and the streamer's glue runs miss setup across their part
  ports by 278.5 ps and 1,152.5 ps after the clock tree. No path across a part port is signed
  off.
- The units are not assembled into one layout. A path between two units is
  checked in the two unit runs against port budgets that add up to one period
  (625 ps to a unit's output, 1,458 ps from a unit's input), with the skew
  between units' clock trees and the wire between them left out.
- In the shape of target 2 the streamer supplies 0.932 requests per cycle, where
  one-beat rows of dimension 32 would need 0.941. The limit is the chunk pool,
  which holds about 15 of its 64 chunks as reserves.
- Accumulator space beyond each queue's eight reserved vectors is shared by
  weight, with waiter claims and a stated wait bound, but the time-averaged
  shares miss the 5% asked in `make top-acc_weighted_shares` (worst 86.01% full,
  37.65% reduced, in phase 1, 92.81% and 94.17% before the chunk pool was
  shared by weight, after two attempts), because a block stays with its row
  slice for the slice's whole life and weight-1 queues hold theirs about four
  times as long. A balance of held space against share reached 47.9% but failed
  the beat share and was not kept.
- The beat shares of the same mix miss 5% in the full build: queue 0 (weight 1)
  gets 6.90% less than its share in phase 1 of `make top-acc_weighted_shares`,
  and `make top-acc_beat_shares`, which runs that phase alone, measures 11.64%
  (the reduced build passes at 3.52%). `make top-gap_credit_shares` fails for
  the same reason at 15.58% (a weight-2 queue with jobs of one or two rows beside
  backlogged queues), and its reduced build passes at 1.58%. The weight-1 queues' jobs are one or two
  short rows, and both job slots of such a queue wait for completion records in
  up to 7.6% of the cycles, after which the next job still needs a descriptor,
  a row-pointer and a chunk read. Fetching a queue's next descriptor while its
  job slot drains would remove part of that gap, but it changes the Interface's
  dispatch rules (two job slots, a descriptor fetched only when one is free), so
  it was not built. The two attempts in the chunk pool (a share by weight, and
  room kept for jobs below two chunks) took the phase 1 miss from 5.77% to
  8.31%, 6.78% and, with the pool's idle-queue count cut to two chunks, 6.90%.
  A third attempt kept a queue's deficit, up to eight rounds of credit, while
  it had a job but no request or waited for shared space under its share. It
  brought `acc_beat_shares` to 6.35%, 7.60% and 7.51% on three memory seeds,
  the beat share of `acc_weighted_shares` to 3.03% and `gap_credit_shares` to
  2.54%, but a queue then took runs of up to 86 grants in
  `make top-gap_credit_bursts` and 82 to 106 right after a restart in
  `make top-gap_credit_restart`, over the 68 that the Interface's deficit rule
  allows, so it was not kept. A gap of a few rounds at a window's edge is
  still a few percent of a weight-1 share. This is a miss of the requirements'
  sharing by weight on a workload they allow.
- A queue reset ends only when the queue holds no resource, so `RESET_DONE`
  also waits for the return buffer to drop the queue's dead slots when the ring
  head reaches them. That part of the reset depends on the beats of other queues
  ahead in the ring and has no bound of its own (see Hingham-SpMM Interface,
  Queue reset). With no other queue's beats ahead, `make top-race_reset_drain_bound`
  measured at most 499 cycles (full) and 83 (reduced) from the queue's last AXI
  transfer to `RESET_DONE`, against the stated 768 and 128.
- `race_slice_chunks_s1` to `_s10` (two-slice rows at a `CAP_ACC` of one block)
  passed on the chunk pool before the rules were keyed on the row slice as well,
  because that pool already compared the slice. The test checks completion, but
  it has not been shown to catch the cycle it is written for.
- The per-queue watchdog of the top-level tests does not watch a disabled or
  quiesced queue, although the dispatched jobs of such a queue must now finish.
  The tests of the pause rules (`race_disable_waiters`, `quiesce`) check their
  jobs' completion themselves.
- A queue runs one long row at a time. Its next row starts only when the running
  row has about 120 nonzeros left, because the chunk pool gives the running row
  the chunks, so the four streams of a queue are not all busy on long rows. This
  was measured before the pool was shared by weight, which now holds the row
  slice that owns a block to its queue's share too, and has not been measured
  since.
- The bounded-grant proof covers `hgm_arb_drr` alone. Caps, the allocator and the
  offer registers are checked in simulation only, and the arbiter checker takes
  waiter membership from the design.
- BF16 output rows of one to three nonzeros are written at half the BF16 port
  rate, because the 8 output multipliers take two cycles for a 16-word beat. No
  target shape has such rows on average.
- The Murphi models run at 2 queues, 2 gather IDs and 3 return slots (see
  Hingham-SpMM Architecture, Protocol models), and their liveness run takes over
  five minutes. The return buffer's proofs are bounded at 10 to 18 cycles from
  reset, because k-induction would need invariants on the buffer's own registers.
- A queue whose beat cap is below twice its largest request moves one request per
  memory round trip, and its later jobs wait (225,465 cycles behind 63 older jobs
  in `make top-random_s1`). The random tests' per-job bound catches a hang or gross
  starvation but not a small slowdown.
- The `random_stall` tests check the abort bound loosely, because they subtract
  every cycle in which any request is held on `m_mem`, not only the faulting
  queue's own.
- `make top-target2_short_bags_fp32` fails, a miss of target 2 on a workload it
  allows: with FP32 rows of dimension 1,024 on queue 0 in place of BF16, queue 0
  gets 11.5% of the beats against 6.25% (83.65% off). Its slot share of 32 slots
  is below two of its 17-beat requests, so the slot limit stays off for every
  queue (see Hingham-SpMM Interface, Return-buffer slots), as in the weighted
  case below. One such queue turns the limit off for all, so any mix in which a
  queue's share is below two of its largest requests is shared by the slots
  each queue holds, not by weight.
- `make top-target2_short_bags_weighted` fails in the full build: at weights 1
  to 4 the dimension-1,024 queue (weight 1) gets 10.05% of the beats against
  2.50%, and the reduced build passes at 0.12%. Its slot share of 12.8 slots is
  below two of its 9-beat requests, so the slot limit stays off (see
  Hingham-SpMM Interface, Return-buffer slots), and the beat rates follow the
  slots each queue holds. A limit that acts on such a share rounds the queue's
  hold up to whole requests: it cut this miss to 34.03%, but moved
  `make top-reduced_acc_beat_shares` from 3.52% to 66.98%.
- The arbiter checker's test of a passed-over accumulator waiter
  (`a_passed_not_eligible`) takes `CAP_SLOTS` as the waiter's slot cap, not its
  slot limit, so it can call a waiter that the limit holds back surely
  eligible. With the limit allowed at shares of 1.75 requests (to pass target 2
  with FP32 dimension-1,024 rows), `make top-reduced_random_s3` tripped it, and
  a job of `make top-reduced_random_s2` took 4,338 cycles against its bound of
  3,885. Neither cause was traced further, and the limit stays at two requests.
- The slot share writes a queue's new share four cycles after it reads the
  old one, so it relies on `NUM_QUEUES` of at least 4 (both builds have 4 or
  16), and no elaboration check guards a smaller build. Its test for a zero
  weight sum can no longer be true, because the sum read is held at the
  queue's own weight, and was left in the laid-out RTL.
- `make top-reduced_acc_passed_over` fails because it no longer reaches its
  case: in six attempts queue 2 was never the first accumulator waiter when it
  was reset, since the return-buffer slot limit changed the timing of the
  waiters. The claim of a reset waiter is therefore not checked in that test
  until its setup is made to reach the case again.
- The return-buffer slot limit lowers the port's use where it acts. In
  `make top-target2_short_bags` the port is busy in 30.7% of cycles (29.9% and
  30.9% on memory seeds 1 and 2) against 34.6% without the limit, because the
  dimension-1,024 queue, whose long rows kept the port busy, now holds only its
  share of the slots. The limit is not work-conserving: it holds a queue to its
  share while the queues that wait for accumulator blocks cannot use the slots
  it leaves. `make top-slot_share_fast_queue` (both builds) and
  `make top-slot_share_fast_pair` (full build) fail for this reason. Target 1's
  rows on queue 0 beside slow queues whose rows wait for blocks move 88.71% of
  port cycles in the full build (94.63% with queue 0 alone, 92.39% with the
  limit kept off) against the 90% the test takes from target 1, and 9.38% fewer
  beats than alone in the reduced build against 5%. `slot_share_fast_pair`
  measures 85.56% (96.80% alone), but its slow queue costs port use with the
  limit off as well (82.43%).
- The streamer's fault collector holds one fault per job slot, 12,542 cells at
  full size against 6,785 for the per-queue collector it replaced.
- `.ci/run` took 50 minutes on 8 cores with two layout runs beside it, and 27 minutes on an earlier revision that it ran alone
  on, against the half hour it aims at. `make top-reduced_index_wrap` alone
  takes about 10 minutes on a lightly loaded machine, and no register lets a
  test start the ring index near its wrap.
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
  grant.
- Deficit-weighted round robin in beats over the queues, with caps on outstanding
  beats, return-buffer slots, accumulator vectors and CSR chunks, and an accumulator
  allocator with a reserve per queue and a waiter queue.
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

| Document | Contents |
|---|---|
| doc/interface.rst | Ports, registers, descriptor and record layouts, numerics, faults and reset, enough to verify the block from |
| doc/architecture.rst | Microarchitecture, unit interfaces, resource and deadlock rules, budgets, and one section per unit |
| doc/verification.rst | Test plan, cover points, invariants and targets |
| doc/design_review.rst | Cases found in the plan before design, their fixes and the tests that cover them |

## Build and test

The test command is

```
make lint test elab
```

`.ci/run` installs the Python reference packages (softfloatpy, ml-dtypes, numpy) and
runs it. It needs Verilator 5, slang, Yosys with `read_slang`, SymbiYosys, g++ and
Python 3. `make test` ends with a line `N passed, N failed`. A test listed in
`dv/known_failures.txt` is reported on the line before it and does not fail the run.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full and the reduced build, with the checkers |
| `make test` | Every unit testbench, the top-level tests in both builds, the model cross-check, the formal proofs and the mutant table |
| `make elab` | Yosys reads both builds and fails on a latch, a combinational loop, an initial value, or an undriven or multiply driven net |
| `make unit-NAME` | One unit testbench from `dv/unit/NAME` |
| `make top-NAME` | One top-level test, `reduced_` prefix for the reduced build |
| `make cross-check` | The transaction-level model against softfloatpy, ml-dtypes and NumPy |
| `make formal` | The SymbiYosys proofs under `formal/` |
| `make mutants` | The planted-fault table `dv/mutants/mutants.tsv` |
| `make model` | The Murphi protocol models (outside CI, installs the `rumur` package) |
| `make synth` | Full-size synthesis and timing on ASAP7 (outside CI) |
| `make pnr` | Reduced-build layout (outside CI) |
| `make gls` | Reset check of the synthesized netlist in Icarus (outside CI) |

The full build is `NUM_QUEUES=16 RB_SLOTS=512 NUM_TAGS=128 ACC_VECTORS=256
CSR_CHUNKS=64`. The reduced build is `4 64 16 64 16` from the same RTL, SDC and
`syn/config.mk`.

## Measured results

Figures from the runs named in the table, with the target memory latency (uniform
400 to 800 ns, 192 to 384 cycles) where a target applies. Timing figures are from
synthesis of one unit at a time before placement, at the ASAP7 slow corner and
2,083 ps, with data pins only. No full-size synthesis has completed.

| Item | Figure | Limit | Run |
|---|---|---|---|
| Target 1, gather utilisation, one queue BF16 dim 128 | 93.56% | at least 90% | `make top-target1_util` |
| Target 2, worst relative share error | 12.40% | under 5% | `make top-target2_fair` |
| Target 3, share change with one queue faulting | 9.61%, outputs bit-identical, 17 aborts, worst abort 484 cycles | under 2% | `make top-target3_isolation` |
| Target 4, loaded over unloaded latency | 2.74 (5,641 over 2,058 cycles) | at most 4 | `make top-target4_latency` |
| Abort, last gather beat to fault record B | 1,306 cycles worst | 2,000 cycles | `make top-abort_outstanding` |
| FMA lane against softfloatpy | about 1,063,000 vectors bit-exact | | `make unit-fma32` |
| Accumulate loop of a lane | 7 cycles | at most 8 | `make unit-reduce` (interlock and forwarding reached) |
| CSR offer rate, one queue BF16 dim 128 | 0.562 per cycle full, 0.305 reduced | at least 0.25 | `make unit-csr_stream_full`, `make unit-csr_stream` |
| Model against references | 26,826 chains, 380,371 primitive queries, 0 disagreements | | `make cross-check` |
| Formal proofs | 5 of 5 proved (4 unbounded, 1 cover run to depth 16) | | `make formal` |
| Mutants | 29 killed, 1 waived as equivalent, 0 survived | | `make mutants` |
| Worst slack, `hgm_fma32` (11,092 cells) | +582.6 ps | 0 | `syn/unit_timing.sh` |
| Worst slack, `hgm_reduce` (43,484 cells without lanes) | +510.1 ps | 0 | `syn/unit_timing.sh` |
| Worst slack, `hgm_align_conv` (155,097 cells) | +222.9 ps | 0 | `syn/unit_timing.sh` |
| Worst slack, `hgm_out_writer` (189,116 cells) | +181.7 ps | 0 | `syn/unit_timing.sh` |
| Worst slack, `hgm_return_buf` (72,907 cells, 35 register files) | +270.9 ps | 0 | `syn/unit_timing.sh` |
| Worst slack, `hgm_gather_issue` (37,749 cells) | +758.1 ps | 0 | `syn/unit_timing.sh` |
| Worst slack, `hgm_csr_stream`, reduced size | +1.3 ps | 0 | `syn/unit_timing.sh` with `HGM_BUILD=reduced` |
| Worst slack, `hgm_fair_arb` (63,993 cells) | -430.1 ps, input to take | 0 | `syn/unit_timing.sh` |


## Known issues

Each line is a failing test, a missed target, an unbuilt feature or a weakness, with
its reason. Tests that fail here are listed in `dv/known_failures.txt` and do not
fail `make test`.

- `target2_fair` fails. Target 2 is missed, with a worst share error of 12.40% against
  5%. The arbiter keeps a backlogged queue's credit across late offers and banks
  deficit, so it no longer favours the wide queue when the small queues run out of
  offers. But the fifteen dimension-32 queues still lack an offer on about a fifth
  of their turns, and the streamer is the limit. An earlier build, with the older
  streamer, measured 6.87%. This is the second attempt at the target.
- `target3_isolation` fails. Target 3 is missed, because the other queues' shares
  move by 9.61% against 2% while one queue faults repeatedly. The other queues'
  outputs stay bit-identical and every abort ends well inside 2,000 cycles. The
  share change has the same cause as the target 2 miss, the small queues' offers.
  This is the second attempt at the target.
- Coverage (`make coverage`, 90% of lines and branches and the cover points of the
  verification plan) is not built, so no coverage figure is claimed.
- `hgm_fair_arb` fails unit timing by 430 ps on the combinational path from the
  queue offers to `take`, and grants at most once every second cycle.
- Area is well over the plan's estimate of about 300,000 cells. The 32 FMA lanes
  alone are about 355,000 cells before placement, and the aligner, output writer and
  return buffer add about 420,000.
- `make synth` has not completed at full size. The first run stopped on an
  8,320-bit register bank, which is now kept in flops. A second run was still
  mapping the FMA lanes when it was stopped. So there is no full-size cell count or
  slack, and the gate-level reset check (`make gls`) has not run on a netlist. Only
  its register-file models have been tested.
- `make pnr` is not run. The reduced build keeps the 32 FMA lanes and the output
  writer, so it is several times the size that routes in this flow. `syn/pnr.sh`
  stops above 60,000 cells. As a check of the configuration and the SDC, the FMA
  lane alone routed with no DRC violation and positive setup and hold slack at both
  corners.
- The Murphi release-pipeline model runs at 2 tags in `make model`. At 3 tags it
  was stopped after 15 minutes and 6 million states with no error.
- The return buffer lands an R beat that arrives in the same cycle as the burst
  table write for its tag as if it were outstanding. Only a slave that answers
  before the AR can produce this, and AXI forbids that.
- The memory-port unit test never keeps two bursts on one ID. The per-ID counts
  are exercised only by the top-level tests.
- The deficit bound in the arbiter is one credit plus a bank of up to 127 beats,
  not the plan's one quantum plus the largest request.
- `.ci/run` took 26.5 minutes on 8 cores (92 CPU minutes), well over the ten-minute
  aim. The single-threaded C++ compile of the top-level model and the unit
  testbench builds take most of it.
- The top-level tests do not yet wrap the 16-bit ring indices (that takes 65,536
  jobs) or run tag-bound traffic with a stalled reduction.


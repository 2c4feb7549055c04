# illadopsis-ste

illadopsis-ste is a speckle-tracking displacement and strain engine for cardiac ultrasound. It matches blocks of a reference frame against a search frame by normalized cross-correlation, coarse to fine over up to three pyramid levels, refines each peak to 1/256 sample and 1/256 line with parabolic fits, and fits a least-squares axial strain. Frames and results move over a 128-bit AXI4 master, and software drives the engine through a 32-bit AXI4-Lite register slave and one interrupt.

Two builds come from one source: `ill_ste_rf` takes 16-bit signed RF and runs up to three levels, and `ill_ste_bmode` takes 8-bit log-compressed envelope and runs up to two.

## Block diagram

```
              AXI4-Lite                                          AXI4 (128 bit)
                 |                                                  ^   |
                 v                                                  |   v
  +--------------------------+   job    +-------------------+   +----------------+
  | registers, entry check,  |--------->| hierarchy         |-->| DMA: 2-D reads,|
  | 8-job queue, interrupt   |<---------| sequencer: levels,|   | realigner,     |
  +--------------------------+   done   | median centres,   |   | record writes  |
                                        | tile planner      |   +----------------+
                                        +-------------------+      |        ^
                                          |  fill / kernel         | samples| records
                                          v  descriptors           v        |
  +----------------+   words   +----------------------+   +----------------------+
  | ping-pong tile |<----------| pyramid filter:      |   | strain estimator,    |
  | buffers (SRAM) |           | half-band decimators |   | record former        |
  +----------------+           +----------------------+   +----------------------+
          | 3 + 2 words a cycle                                    ^
          v                                                        | finest level
  +-----------------------+  groups  +--------------------+  +--------------------+
  | correlation array:    |--------->| peak search, ring, |->| sub-sample fits    |--> field RAMs
  | 16 x 16 multipliers,  |          | rsqrt, NCC Q1.15   |  | (1/256)            |    (coarser levels)
  | energy lanes, 48 bit  |          +--------------------+  +--------------------+
  +-----------------------+
```

## Features

- An 8-entry job queue with shadowed job registers and an entry check that rejects an illegal job with one of twelve status codes before it runs.
- Frames up to 512 lines by 8,192 samples, kernels of 8 to 256 samples by 1 to 15 lines, searches up to +/-64 samples by +/-8 lines, decimation by 1, 2, 4 or 8 at each level in any order.
- Two-dimensional strided fetches with up to 16 reads outstanding, bursts that never cross 4 KB, unaligned line starts, and record writes with partial-beat strobes.
- A correlation array of 256 16-bit multipliers (16 lanes of 16) with sliding window energies and 48-bit accumulators, one pipeline with a single stall.
- An exact divider-free argmax of C|C|/E with the zero-energy rule and ties to the smaller lag, and NCC of the peak and its four neighbours through a pipelined reciprocal square root.
- Axial and lateral parabolic fits to 1/256, a 3x3 median of each coarse field before it seeds the next level, and a masked least-squares strain over a window of 3 to 31 kernels.
- An AXI error aborts the job with no byte written after the error, halts the queue and reports the failing address.

The ports, registers, job fields, entry rules and records are specified in [doc/interface.rst](doc/interface.rst), every computed value bit for bit in [doc/specification.rst](doc/specification.rst), and the review of the architecture in [doc/design_review.rst](doc/design_review.rst). Software includes [sw/ill_ste_regs.h](sw/ill_ste_regs.h).

## Running the checks

The test command, which CI runs through `.ci/run`, is

```
make lint test elab mutants coverage formal
```

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make test` | The unit testbenches, every top-level test of `dv/tb/tests.list` against the C model, and the model's accuracy and tracking measurement with the double-path cross-check |
| `make elab` | Elaboration of both builds with no latch, combinational loop, undriven or multiply driven net |
| `make mutants` | The deliberate one-line faults of `dv/mutants.tsv`, each applied to a copy of the RTL and run against its tests |
| `make coverage` | Line and branch coverage of the RTL under Verilator, with the cover points |
| `make formal` | SymbiYosys proofs of the queue, FIFO and read-burst properties |
| `make synth` | Synthesis of both builds at the ASAP7 slow corner at 360 MHz, with a timing and area summary |

The team's own tools (simulator, synthesis, place and route, equivalence) are named only in [tools/](tools/README.rst), which gives their versions and which step each runs. The C model needs a C11 compiler, and the cross-check needs Python with numpy and scipy.

## Measured results

Each figure names the make target that measured it. Targets are the requirements' figures.

| Figure | Target | rf | bmode | Measured by |
|---|---|---|---|---|
| Cycles per frame pair, reference job | at most 2.4 M | 1,159,162 | 761,185 (two levels, for comparison) | `make test` (`reference_job`) |
| Correlation array busy, reference job | at least 70% | 99.3% | 99.2% | `make test` (`reference_job`) |
| Cycles of levels 0, 1 and 2 | | 519,270, 398,079, 241,661 | 519,272, 241,761 | `make test` (`reference_job`) |
| Displacement RMS against the double path | at most 0.02 sample | 0.00113 axial, 0.00110 lateral | 0.016 axial, 0.0011 lateral | `make test` (model check) |
| Peak NCC error against the double path | at most 2^-10 | 1.5e-5 | 0.0291 (MISS) | `make test` (model check) |
| Kernels within one sample of truth | at least 97% | 99.99%, and 100% in the six engine cases of `tracking_rtl` | 84.6% (MISS) | `make test` (model check, `tracking_rtl`) |
| Mean strain error | at most 0.1 percentage point | 0.0000, and 0.0002 to 0.0042 on the engine | 0.0022 | `make test` (model check, `tracking_rtl`) |
| Worst setup slack at 2.78 ns, slow corner, before layout | 0 or more | -44.0 ps (MISS, peak unit) | -20.9 ps (MISS, peak unit) | `make synth` |
| Cells and area | | 463,311 cells, 127,495 um2 | 462,186 cells, 113,811 um2 | `make synth` |
| Mutants caught | all, at most two waived | 28 of 30, 2 waived as equivalent | | `make mutants` |
| RTL line and branch coverage, both builds together | 90% | 99.7% of lines, 99.2% of branches, no exclusions | | `make coverage` |
| Cover points hit | | 18 of 20 | | `make coverage` |
| Formal proofs | | 9 tasks pass: FIFO (unbounded at depths 2, 4 and 8, bounded at depth 12 for the RAM-backed FIFO), job queue and read requests (unbounded) | | `make formal` |

The throughput figures come from a memory that answers reads after 40 cycles and write responses 20 cycles after the last beat, at one beat per cycle with no backpressure. Every record of every test matches the model bit for bit. In the model check, the double path uses the same geometry and integer peak search as the fixed-point path, with NCC and fits in double precision.

The array is synthesized at full size (16 lanes of 16 multipliers) with the real macros: 12 fakeram7_256x256 tile buffers, 8 fakeram7_2048x39 field RAMs (4 in bmode) and 10 register files. Place and route has not been run and has no make target yet, so no figure here comes from a layout, and no layout at a reduced multiplier count exists.

## Known issues

Each line gives the issue and its reason. Tests marked `# known:` in the test lists run in `make test` and are reported without failing it.

1. Timing: the peak unit misses 360 MHz before layout by 44.0 ps in rf and 20.9 ps in bmode (`make synth`), on its 32-bit mantissa multiplies (`u_prep` into `u_prep` and `u_cmp`). The mantissa was widened from 16 bits because smooth bmode data made nearly every comparison a near tie and slowed bmode jobs by up to 50 times. Two pipelining attempts made the slack worse, and the unit is left at its best figure.
2. Accuracy in the engine test: `accuracy_rtl` (seed 51) misses the accuracy target with 0.0805 sample axial RMS, 0.0279 line lateral RMS and a peak NCC error of 0.0747. Two of 12,288 kernels in the deepest row, whose true match runs past the end of the frame, land on different peaks in the fixed-point and double paths because their coarse centres differ. The engine's records match the fixed-point model exactly, and the model check's fixed seeds meet the target.
3. bmode tracking: on envelope data 84.6% of kernels land within one sample (target 97%), because the two motions with a fractional lateral shift (1.4 and -2.6 lines) track only about 54% of kernels. The bmode peak NCC error against the double path is 0.0291 (target 2^-10), from three low-NCC edge kernels whose coarse centres round differently.
4. bmode strain on short columns: in `strain_windows` on the bmode build (seed 370, listed as known) two jobs miss the 0.1-point mean strain target on their own, W 5 with columns of 3 kernels (0.112 points) and W 31 with columns of 8 (0.128 points). The records match the model exactly, and the error over all the test's kernels is 0.007 points.
5. Peak unit speed on near ties: the exact comparison takes about 20 cycles, so data on which nearly every pair of scores is a near tie runs at about 180 cycles per group instead of about 5. Results stay exact.
6. `write_error_presented` on the bmode build (seed 24) fails because its stimulus does not land an error while a write beat is presented. It is kept in the list as a known issue.
7. `read_error` reads the interrupt status before the completion register. When the abort lands between the two reads, the test misses the abort cause, which was seen once with a changed peak pipeline and not on the current design.
8. Layout, gate-level simulation from unknown state and equivalence of a routed netlist have not been run, and `make pnr` does not exist yet. The reset tree is not timed before layout.
9. The sequencer holds a 64-entry kernel queue (8.3 Kbit in register-file macros) beside the 64-entry descriptor FIFO, so planning can run two tiles ahead. The storage estimate of the architecture does not include it.
10. No test lands a write error while a later write burst is part sent or still owes beats, so the cover points `write_error_burst_part_sent` and `write_error_beats_owed` are missed. The no-write-after-error rule for that case is checked by the DMA's assertions in every test but never exercised.
11. The proof of the RAM-backed FIFO is bounded at depth 12, which leaves its drain-within-depth property vacuous at a depth of 64. Simulation checks that property on every FIFO instance. The read-request proof assumes lines of at most 16,384 bytes, the specification's limit, because a longer line would wrap the burst splitter's beat count.

## Repository

| Folder | Contents |
|---|---|
| `rtl/` | The RTL, the shared header `ill_ste_defs.vh`, the generated seed table and the file lists `ill_ste_rf.f` and `ill_ste_bmode.f` |
| `dv/` | Top-level testbench, unit testbenches, bound checkers, the C model and speckle generator, macro models, formal harnesses and the mutant table |
| `doc/` | Interface, specification and design review |
| `syn/` | Timing constraints |
| `sw/` | Register header |
| `scripts/` | Test runner, mutant script, seed-table generator and the double-path cross-check |
| `tools/` | Everything that names the team's tools |

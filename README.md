# illadopsis-ste

Release 1.0. The `VERSION` register reads 0x0100. Both builds are laid out at 360 MHz with no router violation and with setup and hold met at both corners. The bmode build misses its tracking target (known issue 1).

illadopsis-ste is a speckle-tracking displacement and strain engine for cardiac ultrasound. It matches blocks of a reference frame against a search frame by normalized cross-correlation, coarse to fine over up to three pyramid levels, refines each peak to 1/256 sample and 1/256 line with parabolic fits, and fits a least-squares axial strain. Frames and results move over a 128-bit AXI4 master, and software drives the engine through a 32-bit AXI4-Lite register slave and one interrupt.

Two builds come from one source: `ill_ste_rf` takes 16-bit signed RF and runs up to three levels, and `ill_ste_bmode` takes 8-bit log-compressed envelope and runs up to two.

The repository also holds the first companion block of the family, the plane-wave receive beamformer `ill_pwb_top` (see [Plane-wave beamformer](#plane-wave-beamformer)). It is usable alone and shares only the family cells (`ill_fifo`, `ill_skid`, `ill_ram_sp`, `ill_ram_1r1w`, `ill_dma_rd`, `ill_dma_realign`) with the engine. Its coverage, cover points and proofs run in CI beside the engine's. It is not released: its layout and the sign-off of its netlists have not been run.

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

- An 8-entry job queue with shadowed job registers, a `VERSION` register, and an entry check that rejects an illegal job with one of thirteen status codes before it runs.
- Frames up to 512 lines by 8,192 samples, kernels of 8 to 256 samples by 1 to 15 lines, searches up to +/-64 samples by +/-8 lines, decimation by 1, 2, 4 or 8 at each level in any order.
- Two-dimensional strided fetches with up to 16 reads outstanding, bursts that never cross 4 KB, unaligned line starts, and record writes with partial-beat strobes.
- In the bmode build, removal of the local envelope mean over a window of 16 to 256 samples set per job, with fetches widened so that every sample gets the same mean in every tile.
- A correlation array of 256 16-bit multipliers (16 lanes of 16) with sliding window energies and 48-bit accumulators, one pipeline with a single stall.
- An exact divider-free argmax of C|C|/E with the zero-energy rule and ties to the smaller lag, through a pipelined reduction tree, a running best once per group and a pipelined exact path for near ties, and NCC of the peak and its four neighbours through a pipelined reciprocal square root.
- Axial and lateral parabolic fits to 1/256, a 3x3 median of each coarse field before it seeds the next level, and a masked least-squares strain over a window of 3 to 31 kernels.
- An AXI error aborts the job with no byte written after the error, halts the queue and reports the failing address.

The ports, registers, job fields, entry rules and records are specified in [doc/interface.rst](doc/interface.rst), every computed value bit for bit in [doc/specification.rst](doc/specification.rst), the verification plan in [doc/verification.rst](doc/verification.rst), and the review of the architecture in [doc/design_review.rst](doc/design_review.rst). Software includes [sw/ill_ste_regs.h](sw/ill_ste_regs.h).

## Plane-wave beamformer

`ill_pwb_top` turns the channel data of up to 16 plane-wave transmits into one coherently compounded RF frame. For every angle, pixel and channel it forms the two-way delay in T/64 (the plane wave's transmit path plus the exact receive path from 129 receive generators), reads the channel sample with 6-bit linear interpolation, weights it by a 32-entry apodization table over a dynamic aperture of max(a_min, z/2F), and sums 128 channels. The sums of all angles are rounded, shifted and saturated to 16-bit signed RF, one output line per image column, in the frame layout that the engine's rf build reads. A job is a descriptor in memory whose address software writes to `SUBMIT_LO`.

```
            AXI4-Lite                                        AXI4 (128 bit)
               |                                               ^    |
               v                                               |    v
  +------------------------+  job   +----------------------+  +-------------------+
  | registers, 8-job queue,|------->| sequencer: descriptor|->| DMA: descriptor   |
  | completion FIFO, irq   |<-------| check, band planner, |  | and band reads,   |
  +------------------------+  done  | band/angle/pass order|  | output bursts     |
                                    +----------------------+  +-------------------+
                                       | passes       | halves     | words    ^ pixels
                                       v              v            v          |
  +---------------------------+ rows +------------------------+ +------------------+
  | delay generator: loader   |----->| tap array: 128 sample  | | channel buffer:  |
  | with integer square root, |      | windows, 256 interpola-|<| 2 x 128 channels |
  | 129 receive generators,   |      | tors and weights, two  | | x 512 samples    |
  | apodization, transmit     |      | 128-input adder trees  | | (32 macros)      |
  +---------------------------+      +------------------------+ +------------------+
                                                 | lane sums
                                                 v
                                     +-------------------------+
                                     | compounder: band        |--> pixels to the DMA
                                     | accumulator (24 macros),|
                                     | round, shift, saturate  |
                                     +-------------------------+
```

- 128 channels of 64 to 8,192 samples, 1 to 16 angles, pitch of 1 to 4 sample lengths in 1/16, columns on a grid of p or p/2 (up to 255 columns within the array span), up to 4,096 rows below row 8,192.
- Exact receive delays from 129 generators that test every step of 0 to 8 fine units a row and are loaded one pass ahead by a pipelined integer square root, rounded to T/64 from each generator's root and residual, and transmit terms carried with 16 fractional bits to T/64.
- A dynamic aperture max(a_min, z/2F) with an exact table index formed from a shared reciprocal per row and one correction per generator, with no divider per tap.
- Two pixels a cycle: 256 taps with per-channel sample windows refilled from a ping-pong channel buffer, and two pipelined 128-input adder trees.
- Coherent compounding in a band accumulator of 24-bit entries that each angle reads and writes in order, with rounding per angle, an output shift of 0 to 15, saturation and a saturated-pixel count.
- A band planner that picks the largest band that both the accumulator and one half of the channel buffer can hold, and reads only the recorded samples of each channel.
- An 8-entry job queue, an 8-entry completion FIFO (tag, code, saturation count, cycles), 12 entry rules with their own codes checked before anything is read, and the engine's abort rules on any AXI error.

The ports, registers, descriptor, entry rules and completion are specified in [doc/pwb_interface.rst](doc/pwb_interface.rst), every computed value in [doc/pwb_specification.rst](doc/pwb_specification.rst), the verification plan in [doc/pwb_verification.rst](doc/pwb_verification.rst), and the review of its plan in the beamformer rows of [doc/design_review.rst](doc/design_review.rst). Software includes [sw/ill_pwb_regs.h](sw/ill_pwb_regs.h).

## Running the checks

The test command, which CI runs through `.ci/run`, is

```
make lint test elab mutants coverage formal
```

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds and on the beamformer |
| `make test` | The unit testbenches, every top-level test of `dv/tb/tests.list` and `dv/pwb/tb/tests.list` against the C models, the engine model's accuracy and tracking measurement with the double-path cross-check, and the beamformer model's accuracy and point targets with its numpy cross-check. Every target figure is checked, and a miss fails the target unless it is listed in `dv/tb/known_targets.list` |
| `make elab` | Elaboration of both builds and of the beamformer with no latch, combinational loop, undriven or multiply driven net |
| `make mutants` | The deliberate one-line faults of `dv/mutants.tsv` (engine) and `dv/pwb/mutants.tsv` (beamformer), each applied to a copy of the RTL and run against its tests one at a time until one kills it, or proved equivalent with eqy |
| `make coverage` | Line and branch coverage of the engine's and the beamformer's RTL under Verilator, with each block's cover points, failing below 90% of lines or of branches for either block and on a cover point that is missed and not waived |
| `make formal` | SymbiYosys proofs of the engine's FIFO, job queue, job start, read requests, DMA abort, tile buffer ownership and record order, and of the beamformer's job queue with its completion records, DMA abort, channel buffer ownership and compounder angle order. It then runs `make formal-rx`, an exhaustive Verilator run of the beamformer's receive generator and its integer square root over every legal row and offset |
| `make synth` | Synthesis of both builds and of the beamformer at the ASAP7 slow corner at 360 MHz, with a timing and area summary |
| `make pnr` | Synthesis, then place and route of both builds on ASAP7 at 360 MHz with the stock OpenROAD flow scripts, keeping the units and the peak unit's parts as modules, and the layout figures. It runs outside CI |
| `make signoff` | After `make pnr`: equivalence of each synthesized and each routed netlist with its RTL, one job for each unit and for each part of the peak unit, and the smoke test on each routed and each synthesized netlist started from unknown values. It prints a table of every proof job with its verdict, cells and time, and fails on any job that is not equal |
| `make equiv-faults` | Deliberate faults in copies of the synthesized rf netlist, each of which its proof job must find unequal |

The team's own tools (simulator, synthesis, place and route, equivalence) are named only in [tools/](tools/README.rst), which gives their versions and which step each runs. The C models need a C11 compiler, and the cross-checks need Python with numpy and scipy, which `.ci/run` installs into a virtual environment under `build/` and `make test` then uses.

### CI time

`.ci/run` prints the time of each target. Two runs of the CI targets on a clean clone with an empty home folder were timed on the same eight-core machine while other work ran beside them. The first ran on the commit before the beamformer's coverage and proofs joined CI and before the runners were changed, limited to two cores (`taskset -c 0,1`, so `make` ran two jobs), with the targets called one by one as `.ci/run` now calls them. The second was `.ci/run` itself on the commit that added them, on all eight cores. The whole run has not been timed on two cores since the beamformer's coverage and proofs joined it (known issue 16).

| Target | Two cores, before | Eight cores, after |
|---|---|---|
| Python packages | 24 s | 25 s |
| `make lint` | 40 s | 42 s |
| `make test` | 2,131 s | 1,127 s |
| `make elab` | 3 s | 5 s |
| `make mutants` | 2,177 s | 225 s |
| `make coverage` | 2,422 s (engine only) | 1,895 s |
| `make formal` | 245 s (engine only) | 923 s |
| Whole run | 7,043 s | 4,242 s |

## Measured results

Each figure names the make target that measured it. Targets are the requirements' figures, and a MISS is listed under known issues.

| Figure | Target | rf | bmode | Measured by |
|---|---|---|---|---|
| Cycles per frame pair, reference job | at most 2.4 M | 1,166,568 | 769,140 (two levels, for comparison) | `make test` (`reference_job`) |
| Correlation array busy, reference job | at least 70% | 98.7% | 98.2% | `make test` (`reference_job`) |
| Cycles of levels 0, 1 and 2 | | 526,660, 398,089, 241,667 | 526,855, 242,133 | `make test` (`reference_job`) |
| Displacement RMS against the double path, inset grid, engine | at most 0.02 sample | 0.00114 axial, 0.00113 lateral | 0.00161 axial, 0.00269 lateral | `make test` (`accuracy_rtl`) |
| Displacement RMS, full grid, engine | (printed beside) | 0.00113 axial, 0.00377 lateral | 0.00156 axial, 0.00396 lateral | `make test` (`accuracy_rtl`) |
| Displacement RMS, model check, inset and full grid | at most 0.02 sample | 0.00114 and 0.00113 axial, 0.00113 and 0.00110 lateral | 0.00226 and 0.06075 (MISS, full grid) axial, 0.00112 and 0.00787 lateral | `make test` (model check) |
| Peak NCC error against the double path | at most 2^-10 | 1.5e-5 engine and model | 1.5e-5 engine and model inset, 0.0649 model full grid (MISS) | `make test` (`accuracy_rtl`, model check) |
| Kernels within one sample of truth | at least 97% | 100% in each of the six engine motions, 99.99% in the model check | 54.0% to 96.6% in the six engine motions, 84.99% in the model check, with 64 by 5 kernels (MISS) | `make test` (`tracking_rtl`, model check) |
| Kernels within one sample of truth, bmode kernels sized to the speckle (148 by 9, and 37 by 9 at D = 4) | at least 97% | | 99.75% to 99.89% in the four whole-line engine motions, 84.2% and 85.4% in the two with a fractional lateral shift, 95.54% in the model check (MISS) | `make test` (`tracking_rtl_sized`, model check) |
| Mean strain error | at most 0.1 percentage point | 0.0002 to 0.0042 on the engine, 0.0000 in the model check | up to 0.036 on the engine, 0.0045 in the model check | `make test` (`tracking_rtl`, model check) |
| Mean strain error, bmode kernels sized to the speckle | at most 0.1 percentage point | | up to 0.031 on the engine, 0.0042 in the model check | `make test` (`tracking_rtl_sized`, model check) |
| Peak unit on near ties, cycles per lag | the specification's worst case, 3.1 on full groups | 2.97 on full groups, 17.6 with one lag a row (peak unit span), 0.25 with no near tie | 2.18 on 8-line rows, 15.0 with one lag a row (peak unit span), 0.25 with no near tie | `make test` (`near_ties`) |
| Worst setup slack at 2.78 ns, slow corner, before layout, with the 60 ps setup uncertainty | 0 or more | -56.5 ps (correlation array energy lane sums), 21 failing endpoints (MISS) | +24.8 ps (correlation array lane products), 0 failing endpoints | `make synth` |
| Cells and area after synthesis, units and the peak unit's parts kept as modules | | 539,989 cells, 137,743 um2 (peak unit 180,247 cells, 26,750 um2) | 557,341 cells, 127,013 um2 (peak unit 180,405 cells, 26,776 um2) | `make synth` |
| Layout at 2.78 ns, WC and BC corners, full size: router DRC violations and unrouted nets | 0 | 0 and 0 | 0 and 0 | `make pnr` |
| Layout: worst setup and hold slack, WC corner | 0 or more | +264.8 ps and +13.3 ps | +424.8 ps and +17.9 ps | `make pnr` |
| Layout: worst setup and hold slack, BC corner | 0 or more | +1341.6 ps and +6.7 ps | +1402.2 ps and +5.9 ps | `make pnr` |
| Layout: area, utilization and cells after routing | | 142,189 um2, 51%, 579,028 cells and 30 macros | 130,715 um2, 51%, 591,046 cells and 26 macros | `make pnr` |
| Layout: hold buffers in the routed netlist | | 7,475 | 8,147 | `make pnr` |
| Layout: clock arrival at the ports' reference register on the worst port paths, WC (early) and BC (early to late) | | 572 ps and 325 to 338 ps | 522 ps and 307 to 321 ps | `make pnr` (sign-off report) |
| Synthesized netlist equal to its RTL, unit by unit and part by part | proved | 26 of 26 jobs equal (9 units and 17 parts of the peak unit, the largest the correlation array, 242,305 cells, in 389 s) | 26 of 26 jobs equal (the correlation array, 245,668 cells, in 346 s) | `make signoff` (`equiv-units-rf`, `equiv-units-bmode`) |
| Routed netlist equal to its RTL, unit by unit and part by part | proved | 26 of 26 jobs equal (the correlation array, 259,090 cells, in 303 s) | 26 of 26 jobs equal (the correlation array, 257,014 cells, in 784 s) | `make signoff` (`equiv-rf`, `equiv-bmode`) |
| Routed and synthesized netlists, smoke test from unknown values | passes, control outputs known after reset | PASS on both, outputs known on all 3,026 cycles after reset | PASS on both, outputs known on all 3,164 cycles after reset | `make signoff` (`gate-rf`, `gate-bmode`, `gate-synth-rf`, `gate-synth-bmode`) |
| Mutants caught | all, at most two waived | 28 of 30 killed by their tests, 2 proved equivalent with eqy (m06 and m14), 0 not killed | | `make mutants` |
| RTL line and branch coverage, both builds together | 90% | 99.8% of lines, 99.4% of branches, no exclusions | | `make coverage` |
| Cover points hit | all | 20 of 20 | | `make coverage` |
| Formal proofs | | 22 tasks of the engine pass: FIFO, job queue, job start, read requests, DMA abort and tile ownership unbounded, record order bounded to 22 and 15 cycles, and the RAM-backed FIFO at depth 64 bounded to 12 cycles | | `make formal` |

The throughput figures come from a memory that answers reads after 40 cycles and write responses 20 cycles after the last beat, at one beat per cycle with no backpressure. The bmode jobs use a mean window of 64 samples. Every record of every test matches the model bit for bit. In the model check, the double path uses the same geometry and integer peak search as the fixed-point path, with NCC and fits in double precision. Accuracy and tracking targets are judged on an inset grid on which every kernel's true match lies inside the frame, and the full-grid figures are printed beside them (doc/verification.rst, Targets). The accuracy, tracking and mean strain figures are measured on frames of 128 lines by 2,048 samples from the model's speckle generator: 0.5 scatterers per sample and line with Gaussian amplitudes, a carrier of 0.05 cycles per sample (20 samples a period) under a Gaussian envelope of sigma 10 samples, a lateral beam of Gaussian sigma 1 line, and white noise 20 dB below the RMS of frame A's echo. The rf frames hold that signal as 16-bit samples. The bmode frames hold the magnitude of the complex echo, whose real part is the rf echo and whose imaginary part carries the carrier's sine under the same envelope, with noise on each part, log-compressed over 50 dB into bytes. No other pulse, beam or density was measured, and no rf sampled more coarsely (4 or 8 samples a period, for example). A level at decimation D halves input content at 1/(2D) cycles per sample and removes most of it above 2/(3D) (doc/specification.rst, Decimation), so such rf needs levels whose decimation keeps its band.

The array is synthesized and laid out at full size (16 lanes of 16 multipliers) with the real macros: 12 fakeram7_256x256 tile buffers, 8 fakeram7_2048x39 field RAMs (4 in bmode) and 10 register files. Place and route runs at full size from the same config and SDC, so no layout at a reduced multiplier count exists. Two hooks of the layout config move each macro sideways by at most 24 nm, so that the pin column of every register file lies halfway between two M5 tracks, and keep M5 off the strip just inside each pin edge. Without them the router left 304 violations in rf and 849 in bmode at the pins of the peak unit's register files. The hold buffers of the table sit nearly all inside the units (236 in rf and 253 in bmode in the top level), and the macros' timing libraries have one view for both corners. Synthesis keeps each unit with the ports of its RTL, so the synthesized netlist can be proved unit by unit.

Synthesis and layout are timed with the same margins and port loads (`syn/ill_ste.sdc` and `syn/ill_ste_pnr.sdc`): a setup uncertainty of 60 ps, a hold uncertainty of 20 ps, a BUFx2 driving every input and 4 fF on every output. Every port has a budget of 500 ps at most, and at least 30 ps on an input and -25 ps on an output. The registers that drive and capture the ports hang on the engine's clock tree, so in layout the budgets count from the clock at the register slave's `ar_ready` register, which the tree reaches more than half a nanosecond after the `aclk` pin at WC (the table gives its arrival at both corners). Before the tree is built, and in synthesis, they count from the ideal edge at the registers. Every slack above includes these margins.

### Beamformer

The throughput figures come from a memory that answers reads after 40 cycles and write responses 20 cycles after the last beat, at one beat per cycle with no backpressure. The reference job is 128 channels of 2,048 samples, 5 angles at -8, -4, 0, 4 and 8 degrees, pitch 2 sample lengths, 128 columns under the elements, 2,048 rows from row 0, F = 1.5, a_min 2 pitches and a Hann table. Every output byte of every test matches the model bit for bit, and the accuracy and point-target figures compare the model's fixed-point path with its double path (same geometry, table and linear interpolation, exact delays, no rounding).

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Cycles per compounded frame, reference job | at most 800,000 | 684,533 | `make test` (`pwb_reference_job`) |
| Tap array busy, reference job | at least 85% | 95.7% | `make test` (`pwb_reference_job`) |
| Bands, cycles per band and angle, fill, pass-start and stall cycles, reference job | | 5 bands (466, 438, 438, 435 and 271 rows), 27,381, 187,800, 19,652 and 0 | `make test` (`pwb_reference_job`) |
| Error RMS below the output RMS on speckle: 1 angle and 5 angles, 4 and 8 samples per period | at least 40 dB | 48.4 and 57.6 dB (1 angle), 47.2 and 54.1 dB (5 angles) | `make test` (model check) |
| Point targets, 12 unsteered and 12 at 8 degrees: peak pixel and amplitude against the double path | same pixel, within 0.1 dB | 24 of 24 at the same pixel, at most 0.014 dB | `make test` (model check) |
| Double path against an independent numpy delay-and-sum, 2 angles, q = 2, 40 by 600 pixels | agree | PASS (also the fixed path bit for bit, the band plan and the receive rounding) | `make test` (`scripts/pwb_crosscheck.py`) |
| Worst setup slack at 2.78 ns, slow corner, before layout | 0 or more | +21.7 ps (sequencer's lane-1 segment address), 0 failing endpoints | `make synth` (`synth-pwb`), measured again after the planner's receive term and the generators' step bases moved into modules of their own |
| Cells and area after synthesis | | 1,311,578 cells, 354,731 um2 (tap array 811,364 cells and 116,754 um2, delay generator 435,103 cells and 59,003 um2; 32 channel-buffer and 24 accumulator macros and 6 register files) | `make synth` (`synth-pwb`) |
| Top-level tests and unit testbenches | all pass | 43 of 43 top-level runs and 7 of 7 unit testbench runs (delay generator, tap array, compounder) pass, none listed as known | `make test` |
| Mutants caught | all, at most two waived | 28 of 30 killed by their tests, b23 proved equivalent with eqy, b19 waived with its reason (the reset value of the channel buffer's read-half select, which every read loads before use; an eqy proof with the sample windows in scope needs about 45 minutes, three times the proof limit) | `make mutants` |
| RTL line and branch coverage | 90% | 99.4% of lines, 100% of branches, no exclusions | `make coverage` |
| Cover points hit | all | 43 of 43 | `make coverage` |
| Formal proofs | | 8 tasks pass: job queue with its completion records (k-induction, 4 s), DMA abort (abc pdr, 647 s against the runner's limit of 1,200 s), channel buffer ownership (abc pdr, 45 s) and compounder angle order (k-induction at depth 3, 106 s), all unbounded, each with a cover task that reaches its scenario | `make formal` |
| Receive generator and square root against exact integer arithmetic, every row 0 to 8,191 and every offset of 0 to 8,192 sixteenths | no mismatch | 67,117,056 points, 0 mismatches | `make formal` (`formal-rx`) |

## Known issues

Each line gives the issue and its reason. Tests marked `# known:` in the test lists, and target misses listed in `dv/tb/known_targets.list`, run in `make test` and are reported without failing it.

1. bmode tracking: with the 64 by 5 kernels of the reference levels, 54.0% to 96.6% of envelope kernels land within one sample in the six engine motions of `tracking_rtl`, and 84.99% in the model check (target 97%). The motions with a fractional lateral shift (1.4 and -2.6 lines) track about 55%, and the others miss by about 3.5% with axial errors just over one sample. The envelope carries no carrier, and its speckle cell measures 18.05 samples axially and 1.80 lines laterally (full width at half maximum of the autocorrelation on the tracking frames, `make test`, model check), so a 64 by 5 kernel holds only about ten cells. Kernels sized to 8 by 4 cells by the rule of doc/verification.rst (148 samples by 9 lines, and 37 by 9 at D = 4) raise the four whole-line motions to 99.75% to 99.89% in `tracking_rtl_sized` and the model check to 95.54% (`make test`), but the two motions with a fractional lateral shift still track 84.2% and 85.4%, and every one of their misses is axial. A sub-line lateral shift lowers the correlation to about 0.73 and lets the broad peak wander by 1 to 2 samples. The fixed-point and double paths miss the same kernels, mean windows from 16 to 256 samples change the figure by at most 2% above M = 32, and the generator's lateral beam and envelope statistics agree with theory, so the cause is the data and the kernel size, not the arithmetic. The generator's motion, compression and SNR are kept as the requirements state them.
2. bmode accuracy over the full reference grid in the model check: 0.06075 sample axial RMS and 0.0649 peak NCC error (targets 0.02 and 2^-10), from four kernels whose fine centres differ between the fixed-point and double paths. Three lie past the lateral edge of the frame, and one (case 0, kernel 2209) lies inside it, so on bmode the divergence is not confined to kernels whose true match leaves the frame. The inset-grid figures (0.00226 and 1.5e-5) and every engine figure meet the targets.
3. `strain_windows` on the bmode build (seed 370, listed as known) fails in 11 of its 15 jobs with a zeroed band, worst 1.36 points at W 31. The mean window spreads each zero band of frame A into the kernels beside it, which are then no longer near zero energy, pass the NCC mask and carry displacement errors of about 25 samples. Jobs without a band stay within 0.06 points, and every record matches the model.
4. Peak unit speed on near ties: a near tie holds the search for 8 cycles, so data on which nearly every comparison is a near tie runs at up to 3.1 cycles per lag on rows of full groups and up to 18 cycles per lag with one lag a row, against 0.25 with no near tie. In `near_ties` the one-lag-a-row rf job measures 17.6 cycles per lag over the peak unit's span and 18.16 by `JOB_CYCLES`, which also counts the first fill and the record writes. Rows of a single group stall for about 10 cycles each on the decision latency. Results stay exact.
5. bmode mean window of 256 samples: each fetched line spends 32 cycles in the mean stage before its first output, so at D = 1 the fills no longer hide behind compute (the bmode reference job at M = 256 took 791,693 cycles and 95.4% busy in a run before the last change to the mean stage). A fill also waits for the mean stage to be idle. The mean stage's 2,048-bit delay line is built from flip-flops.
6. Synthesis misses the clock in rf by 56.5 ps at 21 endpoints, most of them the correlation array's energy lane sums, once the 60 ps setup uncertainty is charged (`make synth`). Its timing before layout takes the clock as ideal and estimates wires by fan-out, and both layouts meet setup and hold at both corners with that uncertainty (`make pnr`). The smallest margin after layout is hold at the BC corner, a few picoseconds beyond the 20 ps hold uncertainty in both builds.
7. The record-order proofs are bounded (22 cycles for the strain estimator and 15 for the record writer, columns of up to 3 kernels), the RAM-backed FIFO with the real wrapper at a depth of 64 is proved for 12 cycles (unbounded at depths 4 and 8 with a model of the wrapper), the progress proof covers only the start of a job, and the tile ownership proof models the kernel descriptor stage and the pyramid writer by their rules. Simulation checks the same properties in every test.
8. The simulator and Verilator draw different random streams from one seed, so a seed does not reproduce the same case in both. `accuracy_rtl` draws the frames of its second and third cases after the first job completes, so its data changes when the engine's cycle counts change.
9. The DMA read splitter wraps above 16,384 bytes per line, the specification's limit, which the sequencer never exceeds.
10. The netlists are proved equal to their RTL job by job, not as a whole. Synthesis and layout keep the nine units of `ill_ste_top` and the peak unit's parts (tree, four operand stages, six comparators, running best, exact path, ring, neighbour and NCC stages, reciprocal square root) as modules, and each netlist is proved in 26 jobs, one for each unit with the other units as black boxes and one for each part (`make signoff`). Every job of both synthesized and both routed netlists is equal. In the jobs whose RTL leaves values unknown (default branches, and the exact path's unknown picks), those values may take any value, and the table marks these jobs. A claim for the whole netlist rests on combining the jobs, which the tool does not do. The exact path's output `accept` is read by nothing in the peak unit, so a timing repair after placement may remove its driver, and the exact path's job is then refused. It kept its driver in both current layouts. Holding the buffers on module-port nets through the whole flow, not only through global placement, should keep it in every layout, but no layout was made with that change.
11. The gate-level check runs the smoke test only, on the routed and the synthesized netlists, with a stand-in for the peak unit's checker.
12. The saturations of the record's displacements (`sat(u * D, 20)` and `sat(v, 14)`) cannot act on a legal job. The largest displacements reach about 398,000 and 6,800 in 1/256 units against limits of 524,287 and 8,191, so no test exercises those saturators.
13. The beamformer is not released. Its layout, the equivalence of its synthesized and routed netlists and its gate-level simulation have not been run.
14. The beamformer's largest column count is 255, not 256: with q = 2 the 256th column would lie half a pitch past the last element, and with q = 1 far beyond it, so the `COLUMNS` rule refuses it.
15. Synthesis meets the beamformer's clock by +21.7 ps (the sequencer's lane-1 segment address adder) but estimates only +8.0 ps after layout, on the delay generator's step loop, which feeds back every row (`make synth-pwb`). Its layout may need that loop restructured.
16. The whole of `.ci/run` has not been measured on two cores since the beamformer's coverage and proofs joined it, and from its stage times it would take well over the 90 minutes aimed at. Before these changes it took 7,043 s on two cores with the engine's coverage and proofs only (see [CI time](#ci-time)). Since then, a mutant row stops at the first test that kills it, so `make mutants` took 813 s on two cores where it took 2,177 s, and the test runner builds each testbench's C sources once, which saves about 5% of the test target's processor time. Coverage is now the largest stage. Under Verilator the beamformer's top-level testbench took 1,056 s to build on two jobs and its delay generator testbench 776 s on one, beside the engine's coverage, which took 2,422 s on two cores by itself.
17. The beamformer's proofs are unbounded, but each has a limited scope. The compounder's proof cuts the accumulator to 8 words a lane and holds the number of passes in a band and the lane-1 columns fixed within one run. The channel buffer's proof leaves the tap array's tracks, windows, taps and trees and its bank pointers free and models the DMA and the delay generator by their interface rules. The queue's proof assumes that the sequencer takes a job whenever none runs, as it does in the block, because the queue keeps a job that is offered but not yet taken across a FLUSH and the interface document does not state that case. Simulation checks the same rules in every test.
18. One deliberate fault of the DMA abort rule was found by neither its proof nor a test: a copy of the RTL in which RREADY after an error response waits for buffer room. The proof on that copy found no counterexample to 19 cycles and was undecided after 15 minutes, and the read error tests passed. The fault may not be reachable, but the abort proof is not shown to catch it.

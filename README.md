# Lupine-MUD

Lupine-MUD is a soft-output massive MU-MIMO-OFDM uplink detector IP block in
SystemVerilog. It detects up to 8 users (16 in the 16-layer build) on 64
antennas, equalizes 16
subcarriers in parallel with LMMSE matrices built at basepoints by a systolic
array and interpolated between them, and writes max-log LLRs for QPSK to
256-QAM. It has AXI4 and APB4 ports and one clock, and it targets ASAP7 at
450 MHz.

```
   APB4                       AXI4 read (1,024 bits)           AXI4 write (256 bits)
    |                                  |                                  ^
+---v-----------+  descriptors  +------v------+                    +-------+-----+
|  job engine   |<------------->|  read DMA   |                    |  write DMA  |
+---+-----------+               +------+------+                    +-------^-----+
    | irq                              | staging words, segments           | chunks
    v                           +------v------+                    +-------+-----+
                                | lane feeder |                    |  LLR unit   |
                                +------+------+                    +-------^-----+
                                       | 16 lanes                          |
                                +------v------+                    +-------+-----+
                                | spatial FFT |                    |  equalizer  |
                                | (FR2 only)  |                    | 16 x 8 MACs |
                                +--+-------+--+                    +-------^-----+
                          H frames |       | Y frames                      |
                   +---------------v--+  +-v-----------------------+       |
                   | 4 basepoint units|->| interpolator and matrix |-------+
                   | with bias engines|  | double buffer           |
                   +------------------+  +-------------------------+
```

## Features

- 64 receive antennas, up to 8 users (16 in the 16-layer build), 16
  subcarriers per group, jobs of 12 to 3,300 subcarriers and 1 to 13 data
  symbols
- four basepoint units, each a 36-PE triangular systolic array for the Gram,
  Cholesky (LUT-seeded Newton reciprocal square root, pivot floor), forward
  and back substitution phases, with a bias engine
- interpolation of the LMMSE matrices and LLR terms between basepoints at
  stride 5 or 15, in a double buffer that overlaps matrix building with
  equalization
- beamspace mode with a 64-point spatial FFT per lane and magnitude gating of
  the complex MACs (FR2 build)
- variable-point multiplier operands, max-log LLRs in NR bit order
- interference-rejection combining: a job may give up to Umax - U
  interference vectors at each basepoint (Umax is 8, or 16 in the 16-layer
  build), and the basepoint units then build the filter of the covariance
  N0 I + G G^H over the U + K columns while the lane path keeps the U users
  (architecture specification, Users and matrix columns)
- descriptor and completion rings, two jobs in flight, abort, watchdog,
  per-job statistics, level interrupt
- three builds from the same sources: FR2 (`lup_fr2`, with the FFT and
  gating) and FR1 (`lup_fr1`, without them) with the same ports, and the
  16-layer build (`lup_l16`), which has the FR1 build's options, 16 users,
  136-PE basepoint arrays, 256-byte descriptors, a 512-bit write manager and
  its H frames on a matrix port of their own (architecture, 16-layer build)

## Documents

| Document | Content |
| --- | --- |
| `doc/interface.rst` | ports, registers, descriptor and completion layouts, error outcomes |
| `doc/number_format.rst` | every width, rounding and saturation point |
| `doc/architecture.rst` | units, frames, slots and the contracts between units |
| `doc/design_review.rst` | findings of the plan's review and the tests that cover them |
| `doc/test_plan.rst` | testbench, tests and the requirement each covers |
| `sw/lup_regs.h` | register and memory layouts for software |

## Build and test

```
make check
```

runs `lint` (Verilator and slang on each build), `elab` (synthesis lint:
no latch, combinational loop, undriven or multiply driven net) and `test`
(every test of `dv/tests.mk` in the simulator: unit tests, reference model
checks and top-level tests of every build). `make test` ends with one line
`N passed, N failed`, and logs go to `build/test`. CI runs `.ci/run`, which
installs the Python packages and runs `make check`, `make mutants` (the
mutation check of `dv/mutants`) and `make formal` (the proofs of
`dv/formal`), with `make coverage` beside them, each side on every core.
`make coverage` runs the test list less the tests of `COVERAGE_FULL_ONLY` in
`dv/tests.mk` (the full carriers, most random seeds and the unit benches whose
lines the top-level tests reach), and `make coverage-full` runs every test.
Both fail below 90% of the lines or branches of the RTL and on a cover point
that no test hits (test plan, Coverage).

Other targets:

| Target | What it runs |
| --- | --- |
| `make study` | accuracy and gating study of the number format against the float detector, with and without interference vectors, about 40 minutes |
| `make synth-units` | synthesis of every unit that is laid out, each alone |
| `make synth` | synthesis of the FR2 and FR1 builds whole, about 20 minutes and 9 GB each |
| `make gls` | `top_e2e_small` on the synthesized FR2 netlist from unknown values, with a reset check |
| `make pnr` | layout of every unit, each alone, with an equivalence check of each routed netlist and a table of their figures, about two and a half hours; `make pnr-UNIT` runs one unit |
| `make test-verilator` | the test list in Verilator, each bench built once |
| `make coverage` | line, branch and cover-point coverage of CI's subset of the test list in Verilator, report in `build/coverage/report.txt` |
| `make coverage-full` | the same for every test of the list |

The simulator, synthesis, layout and equivalence tools, with their versions
and the steps they run, are described in [tools/README.rst](tools/README.rst).

## Measured results

Release 1.1, which adds the 16-layer build. The ID register reads 0x4C55_5011
(interface specification, Registers). The first table holds the results of
the FR2 and FR1 builds and of the checks that cover all three builds.

| Result | Value | Target | Make target |
| --- | --- | --- | --- |
| FR2 carrier, 792 subcarriers, 8 users at 256-QAM, 13 symbols, stride 5, antenna mode, doorbell to completion | 49,242 cycles | 52,000 | `make test` (`top_fr2_carrier`) |
| The same in beamspace mode | 49,242 cycles | 52,000 | `make test` (`top_fr2_carrier_beamspace`) |
| FR1 carrier, 3,276 subcarriers | 197,930 cycles | 212,000 | `make test` (`fr1_carrier`) |
| Basepoint unit, first H row to terms | 523 cycles | 600 (aim 500) | `make test` (`bpu_1`) |
| Tests of all three builds, among them 12 constrained-random seeds of the FR2 and FR1 builds and 10 of the 16-layer build (two of each with interference vectors) | 189 passed, 0 failed, and the known issue `top_irc_stride_backpressure` failing | all pass | `make test` |
| CI's coverage run: its subset of the test list in Verilator, with coverage counters | 96 passed, 0 failed | all pass | `make coverage` |
| Line / branch coverage of the RTL, three builds, in Verilator, CI's subset | 97.6% / 97.0% (1,388 of 1,422 lines, 1,837 of 1,894 branches) | 90% | `make coverage` |
| Cover points of the test plan hit, CI's subset | 151 of 151 | all | `make coverage` |
| Every test of the list with coverage counters, on the sources before interference vectors: tests, lines / branches, cover points | 154 passed, 0 failed; 97.9% / 97.4%; 144 of 144 (the subset of CI, 82 tests, 97.8% / 97.3% and 144 of 144 from the same run) | 90%, all | `make coverage-full` |
| Mutants | 45 of 45: 43 killed, 1 proved equivalent, 1 waived | at most 2 waived | `make mutants` |
| The test list in Verilator without coverage counters, release 1.1 sources | 165 passed, 0 failed (run in two parts: 21 tests whose builds or results a full disk had cut off were run again); not run on the present sources | all pass | `make test-verilator` |
| Formal proofs | 43 passed (31 unbounded, 2 bounded, 10 covers) | all pass | `make formal` |
| Worst negative slack of the whole FR2 / FR1 build at 2,220 ps, ASAP7 slow corner, unplaced, on the release 1.1 sources | 0 / 0 ps (worst slack +46.1 / +18.1 ps; 2,635,581 / 2,367,656 cells, 456,470.6 / 410,154.0 um2) | 0 ps | `make synth` |
| FR2 netlist of the release 1.1 sources: `top_e2e_small` and control outputs known after reset | passed, 3,470 cycles as in RTL | pass | `make gls` |
| Layout of every unit at 2,220 ps: setup and hold slack at the slow and fast corners, router DRC, routing, wiring, equivalence of the routed netlist with the RTL | all 11 pass (table below) | pass | `make pnr-UNIT` for each unit |
| Worst SINR difference to the float detector, 8 line-of-sight and 8 other sets, 30 dB, 8 users at 256-QAM, stride 5, antenna / beamspace mode | 0.157 / 0.238 dB | 0.3 dB | `make study` |
| The same at stride 15 | 0.258 / 0.241 dB | 0.3 dB | `make study` |
| Gating at the default thresholds (data 64, matrix 16), line-of-sight sets: worst SINR cost | 0.024 dB | 0.1 dB | `make study` |
| The same: least share of complex MACs gated | 0.2% | 40% (missed) | `make study` |
| CI, `.ci/run` on a clean clone with an empty HOME | 39.6 minutes of wall time and 203 minutes of CPU time on the 8 cores, every step passed; on 2 cores (`taskset -c 0,1`), before the last changes of the basepoint unit and of CI's coverage subset, 101.2 minutes and 189 minutes of CPU time, with the coverage step failing on one test since split out (see Known issues) | 120 minutes on 2 (aim 90), half an hour on 8 (aim) | `.ci/run` |

The whole block is far past what the layout flow takes in one piece, so it
is laid out unit by unit from one configuration (`pnr/common.mk`) and one
constraint file (`pnr/unit.sdc`), with separate minimum and maximum delays on
every port. The equalizer and the FFT are laid out as one lane each, and the
FR1 build's units are laid out only where they differ from the FR2 build's.
Each unit was run with `make pnr-UNIT` (2 or 3 threads); `make pnr` runs them
all in turn and prints the table that `pnr/summary.py` makes. The 16-layer
build's units are laid out where they differ from the FR1 build's, each
with `make pnr-UNIT` for its top module (such as `lup_llr_l16`). Its
basepoint unit of 1.6 million cells is too large for one layout on this
machine, and is laid out as its parts: a diagonal PE, an off-diagonal PE, the
reciprocal square root, the controller and the bias engine. The array's
wiring between them has no layout.

| Unit | Cells | Area (um2) | Setup slack WC / BC (ps) | Hold slack WC / BC (ps) | DRC, unrouted, wiring faults | Equivalence |
| --- | --- | --- | --- | --- | --- | --- |
| job engine | 42,663 | 5,179.1 | +605.9 / +928.8 | +18.9 / +8.7 | 0, 0, 0 | proved |
| job engine, FR1 | 41,141 | 5,114.2 | +576.4 / +927.0 | +31.4 / +6.7 | 0, 0, 0 | proved |
| read DMA | 25,523 | 2,896.4 | +206.7 / +912.0 | +30.2 / +8.1 | 0, 0, 0 | proved |
| lane feeder, 16 staging macros | 198,077 | 50,832.7 | +612.7 / +1,134.5 | +44.1 / +5.8 | 0, 0, 0 | proved |
| FFT lane | 24,666 | 3,469.2 | +385.2 / +1,020.0 | +40.7 / +8.7 | 0, 0, 0 | proved |
| basepoint unit | 617,374 | 78,031.6 | +406.3 / +880.7 | +49.2 / +6.7 | 0, 0, 0 | proved in two chained checks |
| interpolator | 253,015 | 42,297.8 | +368.4 / +1,004.2 | +53.7 / +2.2 | 0, 0, 0 | proved |
| equalizer lane | 34,684 | 4,033.9 | +518.9 / +1,138.7 | +30.2 / +9.2 | 0, 0, 0 | proved |
| equalizer lane, FR1 | 33,673 | 3,910.7 | +520.3 / +1,158.5 | +18.3 / +8.1 | 0, 0, 0 | proved |
| LLR unit, 2 queue macros | 132,319 | 18,060.3 | +368.4 / +1,050.0 | +61.4 / +2.3 | 0, 0, 0 | proved |
| write DMA | 41,688 | 4,852.9 | +437.4 / +863.4 | +15.3 / +8.6 | 0, 0, 0 | proved |
| job engine, 16-layer | 58,546 | 7,199.0 | +451.2 / +849.1 | +11.5 / +6.0 | 0, 0, 0 | proved |
| read DMA, 16-layer | 30,067 | 3,500.6 | +224.5 / +910.1 | +23.3 / +8.6 | 0, 0, 0 | proved |
| write DMA, 16-layer, 64 outstanding bursts | 55,472 | 6,442.3 | +464.1 / +884.4 | +22.6 / +7.0 | 0, 0, 0 | proved |
| LLR unit, 16-layer, 4 queue macros | 181,100 | 26,541.4 | +258.4 / +959.7 | +64.6 / +5.7 | 0, 0, 0 | proved |
| equalizer lane, 16-layer | 68,219 | 7,906.5 | +508.5 / +1,090.1 | +19.1 / +8.8 | 0, 0, 0 | proved |
| lane feeder, 16-layer, 24 staging macros | 405,704 | 88,784.1 | +270.0 / +854.2 | +34.6 / +6.4 | 0, 0, 0 | proved |
| interpolator, 16-layer, 16 macros (missed hold) | 518,099 | 84,504.5 | +236.6 / +824.5 | +23.1 / -2.0 | 0, 0, 0 | proved in two chained checks |
| basepoint unit, 16-layer: diagonal PE, release 1.1 sources | 13,506 | 1,626.9 | +363.1 / +1,008.0 | +26.4 / +7.7 | 0, 0, 0 | proved |
| basepoint unit, 16-layer: off-diagonal PE, with operand registers and Booth digits | 14,736 | 1,822.8 | +282.4 / +966.8 | +17.4 / +10.2 | 0, 0, 0 | proved |
| basepoint unit: reciprocal square root (all builds), release 1.1 sources | 6,035 | 756.3 | +496.2 / +1,352.0 | +21.7 / +9.8 | 0, 0, 0 | proved |
| basepoint unit, 16-layer: controller | 287 | 29.4 | +982.5 / +1,180.8 | +20.6 / +10.3 | 0, 0, 0 | proved |
| basepoint unit, 16-layer: bias engine, release 1.1 sources | 168,921 | 20,380.9 | +430.6 / +1,229.1 | +48.1 / +8.7 | 0, 0, 0 | proved |

The 8-user units whose RTL changed in the 16-layer work were laid out again
on the release 1.1 sources: the job engines of the FR2 and FR1 builds (ring
addresses in a module of their own), the read DMA and the lane feeder (a
burst splitter, segment credit and free-word return shared by the Y and H
streams), the LLR unit (the output queue in a module of its own) and the
write DMA, which gave the same figures as before. The 16-layer job engine and
read DMA were laid out again as well, since the ID register of every build
now reads release 1.1 and the read DMA shares the new modules. The basepoint
unit, whose RTL adds an input stage and command copies in the 16-layer build
alone, was laid out again as well. With hold repaired to 10 ps it missed hold at
the fast corner by 0.05 ps at one register of its row injection (`inj_q`),
where the release 1.0 layout had met it with 4.5 ps to spare, though every
other figure met its limit and the routed netlist was proved equal to the
RTL. Hold is now repaired to 20 ps in that unit, and its second layout, in
the table above, passes, with its routed netlist proved equal to the RTL.
The other layouts of the 8-user builds were measured on the release 1.0
sources, and their logic has not changed since release 1.1. `make synth` and
`make gls` of the table above ran on the release 1.1 sources.

Interference-rejection combining changed the RTL of the job engine, the read
DMA, the lane feeder, the basepoint unit and the equalizer in every build. The
equalizer lanes of all three builds were laid out again on those sources and
are in the table above. The job engines, read DMAs, lane feeders and the
8-user basepoint unit were synthesized alone on them (results below) but not
laid out again, and `make synth` and `make gls` were not rerun on them (see
Known issues). The 16-layer off-diagonal PE, which now registers its
operands, was laid out on the present sources. The diagonal PE, the
reciprocal square root and the bias engine, whose RTL changed as well, were
laid out only on a variant that the present sources do not keep
(`tools/README.rst`), so their rows are those of release 1.1.

### 16-layer build

| Result | Value | Target | Make target |
| --- | --- | --- | --- |
| FR1 carrier with 16 users at 256-QAM, 3,276 subcarriers, 13 symbols, stride 5, doorbell to completion | 177,096 cycles | 212,000 | `make test` (`l16_carrier`) |
| The same at stride 15 | 176,968 cycles | 212,000 | `make test` (`l16_carrier_stride15`) |
| Period per group of the stride-5 carrier, mean spacing of the first Y reads of successive groups / doorbell to completion over 205 groups | 855 / 864 cycles | 900 | `make test` (`l16_carrier`) |
| Basepoint unit, 136 PEs, first H row to terms / first row to the next frame's first row | 852 / 853 cycles | 880 / 900 | `make test` (`bpu_l16`) |
| Worst SINR difference to the float detector, 16 users at 256-QAM, 30 dB, 8 line-of-sight / 8 other sets, stride 5 | 0.188 / 0.089 dB | 0.3 dB | `make study` |
| The same at stride 15 | 0.129 / 0.011 dB | 0.3 dB | `make study` |
| Unit synthesis at 2,220 ps, ASAP7 slow corner, unplaced: job engine, read DMA, write DMA, LLR unit, lane feeder, equalizer lane, interpolator | worst negative slack 0 in each | 0 ps | `make synth-units` |
| Unit synthesis of the 136-PE basepoint unit, same conditions | -19.7 ps (missed, see Known issues; release 1.1 -162.8 ps) | 0 ps | `make synth-units` (`lup_bpu_l16`) |
| Unit synthesis of the 8-user basepoint unit, same conditions | worst negative slack 0 (worst slack +63.8 ps; release 1.1 +16.2 ps) | 0 ps | `make synth-units` (`lup_bpu`) |
| Layout of the 16-layer build's units that differ from the FR1 build's, the basepoint unit as its parts, as in the table above | all but the interpolator pass, which misses hold at the fast corner by 2.0 ps | pass | `make pnr-UNIT` for each unit |

The 16-layer unit synthesis figures are in the synthesis notes of
`tools/README.rst`. Whole-build synthesis of `lup_l16` was not run (see Known
issues), so the build is synthesized and timed unit by unit.

### Interference-rejection combining

A job gives K interference vectors at each basepoint (descriptor byte 0x06),
and BUILD bit 3 tells software that the block takes them (interface
specification, Interference vectors). A job with K = 0 gives the LLRs,
statistics, completion entries and cycle counts of release 1.1. Release 1.2,
which closes the feature with its mutants, proofs, layouts and whole-build
synthesis, is not cut yet, so the ID register still reads release 1.1.

| Result | Value | Target | Make target |
| --- | --- | --- | --- |
| FR2 carrier with 6 users at 256-QAM and 2 interference vectors, 792 subcarriers, 13 symbols, stride 5, antenna / beamspace mode, doorbell to completion | 49,231 / 49,231 cycles | 52,000 | `make test` (`top_irc_carrier`, `top_irc_carrier_beamspace`) |
| FR1 carrier with 6 users and 2 interference vectors, 3,276 subcarriers | 197,922 cycles | 212,000 | `make test` (`fr1_irc_carrier`) |
| 16-layer carrier with 12 users and 4 interference vectors, 3,276 subcarriers | 177,081 cycles | 212,000 | `make test` (`l16_irc_carrier`) |
| Top-level tests of interference vectors in every build: carriers, the limits of K, a vector equal to a user's channel with zero noise variance, an all-zero vector, K changing between jobs under write backpressure, a read error on a vector, two random seeds with K drawn | 22 of 23 pass (`top_irc_stride_backpressure` fails, see Known issues) | all pass | `make test` |
| Worst SINR difference to the float IRC detector, users at 256-QAM, each interferer at a user's mean power, 30 dB, 8 line-of-sight / 8 other sets, stride 5: 8 users (6 + 2) antenna mode, beamspace mode, 16 users (12 + 4) | 0.168 / 0.064, 0.171 / 0.077, 0.157 / 0.068 dB | 0.3 dB | `make study` |
| The same at stride 15 | 0.127 / 0.009, 0.198 / 0.009, 0.243 / 0.019 dB | 0.3 dB | `make study` |
| Least gain of a set's mean SINR over the same detector without interference vectors, on the same data, stride 5 / 15: 8 users, 16 users | 8.26 / 0.30, 10.90 / 1.69 dB | above 0 | `make study` |
| Unit synthesis at 2,220 ps of the units whose RTL changed: job engine (three builds), read DMA and lane feeder (two user counts), equalizer lane (three builds) | worst negative slack 0 in each | 0 ps | `make synth-units` |
| Layout of the equalizer lanes of the three builds | all pass, routed netlists proved | pass | `make pnr-UNIT` |

With each interferer 10 dB above a user's power, which has no target, the
Cholesky input clips the interferers' diagonals and IRC loses most of its
gain (number format specification, Strong interferers, and Known issues).

The SINR and gating figures come from the bit-accurate NumPy model of the
number format (`dv/py/lup_format.py`), which the reference model matches bit
for bit (`make test`, `model_cross`), and the RTL matches the reference model
bit for bit in every top-level test.

## Known issues

| Issue | Reason |
| --- | --- |
| Gating skips far fewer MACs than the 40% target | The line-of-sight users' beams fall between FFT bins, so each user leaks into every beam with a sidelobe amplitude that falls only as the inverse of the beam distance, and eight users leave almost no beam near the noise level. At a post-equalization SINR near 40 dB, 0.1 dB allows the gated terms about 56 dB less power than the signal, so at most 2.5% of MACs can be gated within that cost, and 40% costs 12 dB (number format specification, Accuracy). |
| CI on 2 cores is above its 90-minute aim | `.ci/run` took 101.2 minutes and 189 minutes of CPU time on 2 cores, within the 120-minute limit, on the sources with every test of interference-rejection combining. Its coverage step failed on `rd_dma_l16`, whose failing phase has since been split out, and CI's coverage has since left out the three wide-job random seeds (about 12 minutes of CPU time in the 16-layer build), so the present sources were not timed on 2 cores. The other cores of the machine were busy throughout, and a stray check ran on all eight for the first 14 minutes. On 8 cores the present sources took 39.6 minutes and 203 minutes of CPU time, every step passing, and the coverage run of `l16_random_1` (about 20 minutes of CPU time) set their length (test plan, CI and run times). |
| Parts of the block are not laid out | The FFT's stage control shared by the 16 lanes and the wiring of the top level between the units have no layout of their own, and `make pnr` was run unit by unit rather than in one call. The whole design is synthesized and timed by `make synth`. |
| Some branches are not counted | Verilator counts no branch that ends in `return` inside a function, which accounts for 21 of the coverage misses. |
| The basepoint unit takes 523 cycles | Within the 600-cycle budget, above the aim of 500. |
| Some proofs are bounded | The write DMA's order and length proofs are bounded to 20 and 12 cycles, and the read DMA's credit proof assumes a fact that its order proof states (proofs in `dv/formal`). |
| The 16-layer build's basepoint unit misses timing in unit synthesis | The 136-PE unit misses 2,220 ps by 19.7 ps (total -69.3 ps, 248,864 um2) in unit synthesis, at the high half of an off-diagonal product and the bias engine's SINR shift; release 1.1 missed by 162.8 ps in the off-diagonal PE's operand selects. Each off-diagonal PE of the 16-layer build now registers its operands in the cycle before the multiply, with an x copy for each multiplier and y as radix-4 Booth digits, and the array hands the operands over a cycle ahead, so the schedule keeps 852 cycles to the terms. A variant that also registered the Booth digits of the reciprocal square root and the bias engine, which every build shares, met the clock in the 16-layer unit (+15.3 ps) but made the 8-user unit miss by 72.7 ps, so it was not taken (`tools/README.rst`). Runs of nearly the same RTL spread by more than 100 ps, because synthesis times nets into register pins unbuffered. |
| The 16-layer build is not synthesized whole | From the unit figures it is about 7.1 million cells, some 25 GB at the FR1 build's memory per cell, beyond the machine's 24 GB. It is synthesized and timed unit by unit, and `make gls` has no 16-layer netlist to run. |
| The 16-layer interpolator misses hold, and the 16-layer basepoint unit is laid out only as its parts | The interpolator's layout misses hold at the fast corner by 2.0 ps on one path between two registers, with hold repaired to 10 ps, its best of four layouts. With hold repaired to 30 ps it missed by 43.5 ps on an output instead, which the global routing estimate had counted met, and with 20 ps by 5.4 ps on the same output (`out_o[11077]`), the one output port that hold repair left with neither a buffer nor a slew limit. A slew limit on the outputs was not tried. The basepoint unit (1.6 million cells) is past one layout on this machine, so its PEs, reciprocal square root, controller and bias engine are laid out alone, and the array's wiring between them has no layout. |
| A completion entry error at an odd ring entry of the 16-layer build has no directed test | The memory model now answers a write with an error by the bytes its strobes enable, so an error can hit either 32-byte entry of a 64-byte beat, and seeds 7 and 8 of the 16-layer random test inject such errors at any entry. The directed completion error tests still place the error at entry 0. |
| One cover point of the 16-layer build is hit in a single cycle | `l16_reset_bursts` hits `reset_write_open_c` in one cycle, so a small change of the write DMA's timing could lose it, and coverage would then fail. |
| The 8-user builds' whole synthesis and netlist test were not rerun on the sources with interference vectors | `make synth` and `make gls` ran on the release 1.1 sources (both builds meet 2,220 ps, the netlist passes). The job engine, read DMA, lane feeder, basepoint unit and equalizer have changed since, each synthesized alone on the present sources. |
| Thin hold margins at the fast corner | The LLR unit (+2.3 ps) and the interpolator (+2.2 ps) meet hold by little after layout. |
| The FR2 build's vector-count backpressure test fails its bit error check | `top_irc_stride_backpressure` gives the model's LLRs, statistics and completion entries, but its third job (3 users beside 5 interference vectors, 30 dB, a partial last group of 4 lanes) has 2 bit errors in 576 bits of a 256-QAM user, above the bench's limit of 1e-3. Both errors are on the last subcarrier, whose lane holds the last basepoint's matrix, and that matrix's nulls drift from the interferers' channels there. The float detector, which holds the matrix the same way, agrees with the model within 0.02 dB, so the test stays as written among the known issues (test plan, Known gaps). |
| Strong interferers overflow the Cholesky input | The array's Cholesky input clips at 8.0 in its own scale, 9 dB above a nominal user. An interferer received 10 dB above a user's power clips its diagonal at every basepoint, and about a quarter of it stays in the users' estimates: `make study` gives the users of the 8-user builds up to 34 dB below the float IRC detector, and the 16-layer line-of-sight sets floor pivots and fall below the same detector without interference vectors. The front end must keep every column, interference vectors included, within 6 dB of the nominal level (number format specification, Strong interferers). |
| Interference-rejection combining is not closed | Its mutant rows, the read DMA's segment proofs over U + K vectors, the layouts of the job engines, read DMAs, lane feeders and the 8-user basepoint unit on the present sources, and `make synth` and `make gls` on them were not run, so release 1.2 is not cut. |
| The 16-layer read DMA bench fails its random jobs with interference vectors in Verilator | Seed 1 of the phase (`rd_dma_l16_irc_random`, a known issue) fails the bench's H order check in Verilator after about 22,000 cycles, where an H segment of a job arrives while the bench expects the rest of another job's H segments, and it passes in the simulator, as do seeds 1 to 12 there and seed 2 in Verilator (`rd_dma_l16_2`). Whether the RTL or the bench's order model is at fault was not found. |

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
`dv/formal`), with `make coverage` beside them on every core and the others
on half of them. Coverage fails below 90% of the lines or branches of the RTL
and on a cover point that no test hits (test plan, Coverage).

Other targets:

| Target | What it runs |
| --- | --- |
| `make study` | accuracy and gating study of the number format against the float detector, about 8 minutes |
| `make synth-units` | synthesis of every unit that is laid out, each alone |
| `make synth` | synthesis of the FR2 and FR1 builds whole, about 20 minutes and 9 GB each |
| `make gls` | `top_e2e_small` on the synthesized FR2 netlist from unknown values, with a reset check |
| `make pnr` | layout of every unit, each alone, with an equivalence check of each routed netlist and a table of their figures, about two and a half hours; `make pnr-UNIT` runs one unit |
| `make test-verilator` | the test list in Verilator, each bench built once |
| `make coverage` | line, branch and cover-point coverage of the test list in Verilator, report in `build/coverage/report.txt` |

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
| Tests of all three builds, among them 10 constrained-random seeds of the FR2 and FR1 builds and 8 of the 16-layer build | 165 passed, 0 failed | all pass | `make test` |
| The same tests in Verilator, with coverage counters | 154 passed, 0 failed (the 11 reference model and bench tests hold no RTL) | all pass | `make coverage` |
| Line / branch coverage of the RTL, three builds, in Verilator | 97.9% / 97.4% | 90% | `make coverage` |
| Cover points of the test plan hit | 144 of 144 | all | `make coverage` |
| Mutants | 45 of 45: 43 killed, 1 proved equivalent, 1 waived | at most 2 waived | `make mutants` |
| The test list in Verilator without coverage counters | 165 passed, 0 failed (run in two parts: 21 tests whose builds or results a full disk had cut off were run again) | all pass | `make test-verilator` |
| Formal proofs | 43 passed (31 unbounded, 2 bounded, 10 covers) | all pass | `make formal` |
| Worst negative slack of the whole FR2 / FR1 build at 2,220 ps, ASAP7 slow corner, unplaced | 0 / 0 ps (worst slack +101.8 / +45.6 ps; 2,642,203 / 2,361,278 cells, 457,154 / 409,281 um2) | 0 ps | `make synth` |
| FR2 netlist: `top_e2e_small` and control outputs known after reset | passed, 3,470 cycles as in RTL | pass | `make gls` |
| Layout of every unit at 2,220 ps: setup and hold slack at the slow and fast corners, router DRC, routing, wiring, equivalence of the routed netlist with the RTL | all 11 pass (table below) | pass | `make pnr-UNIT` for each unit |
| Worst SINR difference to the float detector, 8 line-of-sight and 8 other sets, 30 dB, 8 users at 256-QAM, stride 5, antenna / beamspace mode | 0.157 / 0.238 dB | 0.3 dB | `make study` |
| The same at stride 15 | 0.258 / 0.241 dB | 0.3 dB | `make study` |
| Gating at the default thresholds (data 64, matrix 16), line-of-sight sets: worst SINR cost | 0.024 dB | 0.1 dB | `make study` |
| The same: least share of complex MACs gated | 0.2% | 40% (missed) | `make study` |
| CI, `.ci/run` on a clean clone with an empty HOME | 70.8 minutes of wall time and 259 minutes of CPU time on 6 of the 8 cores (`taskset -c 2-7`, beside layout runs on the same cores), every step passed; on 2 cores the run had not ended after 75 minutes (see Known issues) | half an hour on 8 cores (aim), 120 minutes on 2 | `.ci/run` |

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
| equalizer lane | 34,881 | 4,043.5 | +529.2 / +1,143.1 | +20.1 / +9.3 | 0, 0, 0 | proved |
| equalizer lane, FR1 | 34,642 | 3,996.0 | +525.8 / +1,139.6 | +24.7 / +8.1 | 0, 0, 0 | proved |
| LLR unit, 2 queue macros | 132,319 | 18,060.3 | +368.4 / +1,050.0 | +61.4 / +2.3 | 0, 0, 0 | proved |
| write DMA | 41,688 | 4,852.9 | +437.4 / +863.4 | +15.3 / +8.6 | 0, 0, 0 | proved |
| job engine, 16-layer | 58,546 | 7,199.0 | +451.2 / +849.1 | +11.5 / +6.0 | 0, 0, 0 | proved |
| read DMA, 16-layer | 30,067 | 3,500.6 | +224.5 / +910.1 | +23.3 / +8.6 | 0, 0, 0 | proved |
| write DMA, 16-layer, 64 outstanding bursts | 55,472 | 6,442.3 | +464.1 / +884.4 | +22.6 / +7.0 | 0, 0, 0 | proved |
| LLR unit, 16-layer, 4 queue macros | 181,100 | 26,541.4 | +258.4 / +959.7 | +64.6 / +5.7 | 0, 0, 0 | proved |
| equalizer lane, 16-layer | 69,053 | 7,954.0 | +510.5 / +1,071.4 | +6.6 / +7.7 | 0, 0, 0 | proved |
| lane feeder, 16-layer, 24 staging macros | 405,704 | 88,784.1 | +270.0 / +854.2 | +34.6 / +6.4 | 0, 0, 0 | proved |
| interpolator, 16-layer, 16 macros (missed hold) | 518,099 | 84,504.5 | +236.6 / +824.5 | +23.1 / -2.0 | 0, 0, 0 | proved in two chained checks |
| basepoint unit, 16-layer: diagonal PE | 13,506 | 1,626.9 | +363.1 / +1,008.0 | +26.4 / +7.7 | 0, 0, 0 | proved |
| basepoint unit, 16-layer: off-diagonal PE | 13,044 | 1,579.3 | +293.7 / +974.8 | +23.1 / +7.0 | 0, 0, 0 | proved |
| basepoint unit: reciprocal square root (all builds) | 6,035 | 756.3 | +496.2 / +1,352.0 | +21.7 / +9.8 | 0, 0, 0 | proved |
| basepoint unit, 16-layer: controller | 287 | 29.4 | +982.5 / +1,180.8 | +20.6 / +10.3 | 0, 0, 0 | proved |
| basepoint unit, 16-layer: bias engine | 168,921 | 20,380.9 | +430.6 / +1,229.1 | +48.1 / +8.7 | 0, 0, 0 | proved |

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
sources, and their logic has not changed since. The tests of the 8-user builds
give the same LLRs, statistics and cycle counts as before, but `make synth`
and `make gls` were not rerun on the present sources either.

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
| Unit synthesis of the 136-PE basepoint unit, same conditions | -162.8 ps (missed, see Known issues) | 0 ps | `make synth-units` (`lup_bpu_l16`) |
| Layout of the 16-layer build's units that differ from the FR1 build's, the basepoint unit as its parts, as in the table above | all but the interpolator pass, which misses hold at the fast corner by 2.0 ps | pass | `make pnr-UNIT` for each unit |

The 16-layer unit synthesis figures are in the synthesis notes of
`tools/README.rst`. Whole-build synthesis of `lup_l16` was not run (see Known
issues), so the build is synthesized and timed unit by unit.

The SINR and gating figures come from the bit-accurate NumPy model of the
number format (`dv/py/lup_format.py`), which the reference model matches bit
for bit (`make test`, `model_cross`), and the RTL matches the reference model
bit for bit in every top-level test.

## Known issues

| Issue | Reason |
| --- | --- |
| Gating skips far fewer MACs than the 40% target | The line-of-sight users' beams fall between FFT bins, so each user leaks into every beam with a sidelobe amplitude that falls only as the inverse of the beam distance, and eight users leave almost no beam near the noise level. At a post-equalization SINR near 40 dB, 0.1 dB allows the gated terms about 56 dB less power than the signal, so at most 2.5% of MACs can be gated within that cost, and 40% costs 12 dB (number format specification, Accuracy). |
| CI is too slow for 2 cores | The CI run of the present sources on 6 cores shared with layout runs took 70.8 minutes and 259 minutes of CPU time, which is more than 2 cores give in 120 minutes. A 2-core run of the previous sources (`taskset -c 0,1`) had not finished after 161 minutes, when a full disk stopped it, and a 2-core run of the present sources had finished every coverage build and 163 of the simulator's 167 batch rows after 75 minutes, with the mutants, proofs and every coverage run still to come. The simulator now compiles each bench once for all its tests, Verilator's run-time library is built once, the benches' own processes are compiled without optimization and the coverage universes are taken from the top-level runs (test plan, CI and run times). The 16-layer runs take most of the remaining time, in both simulators. The 8-core figure was not measured on an idle machine. |
| Parts of the block are not laid out | The FFT's stage control shared by the 16 lanes and the wiring of the top level between the units have no layout of their own, and `make pnr` was run unit by unit rather than in one call. The whole design is synthesized and timed by `make synth`. |
| Some branches are not counted | Verilator counts no branch that ends in `return` inside a function, which accounts for 21 of the coverage misses. |
| The basepoint unit takes 523 cycles | Within the 600-cycle budget, above the aim of 500. |
| Some proofs are bounded | The write DMA's order and length proofs are bounded to 20 and 12 cycles, and the read DMA's credit proof assumes a fact that its order proof states (proofs in `dv/formal`). |
| The 16-layer build's basepoint unit misses timing in unit synthesis | The 136-PE unit synthesizes to 1,628,468 cells (224,498 um2) in 7.7 GB and 29 minutes, with a worst negative slack of -162.8 ps (total -2,152.9 ps) on the unplaced netlist. Its first run had -436.8 ps, from a row's command decode driving about 90 registers, and the command is now copied for each group of up to four PEs. Two further attempts rewrote the PE, reciprocal square root and bias engine paths without adding cycles: one reached -64.7 ps, the other removed the bias engine's paths but read -142.3 ps (1,785,001 cells), with the worst paths moved into the off-diagonal PEs' new operand selects, and a run that differed from it in one connection met the clock. Runs of nearly the same RTL spread by about 150 ps, because synthesis times nets into register pins unbuffered and trades the slack it sees for area. The rewrites were not taken: they add 8% to the 8-user unit's area and cut its margin in unit synthesis from +16.2 to +3.0 ps without a dependable gain. The next step is a pipeline stage in the off-diagonal PE's product path in the 16-layer build only, whose schedule has 28 cycles left of its 880 (852 used). |
| The 16-layer build is not synthesized whole | From the unit figures it is about 7.1 million cells, some 25 GB at the FR1 build's memory per cell, beyond the machine's 24 GB. It is synthesized and timed unit by unit, and `make gls` has no 16-layer netlist to run. |
| The 16-layer interpolator misses hold, and the 16-layer basepoint unit is laid out only as its parts | The interpolator's layout misses hold at the fast corner by 2.0 ps on one path between two registers, with hold repaired to 10 ps. With hold repaired to 30 ps it missed by 43.5 ps on an output instead, which the global routing estimate had counted met. The basepoint unit (1.6 million cells) is past one layout on this machine, so its PEs, reciprocal square root, controller and bias engine are laid out alone, and the array's wiring between them has no layout. |
| A completion entry error at an odd ring entry of the 16-layer build has no directed test | The memory model now answers a write with an error by the bytes its strobes enable, so an error can hit either 32-byte entry of a 64-byte beat, and seeds 7 and 8 of the 16-layer random test inject such errors at any entry. The directed completion error tests still place the error at entry 0. |
| One cover point of the 16-layer build is hit in a single cycle | `l16_reset_bursts` hits `reset_write_open_c` in one cycle, so a small change of the write DMA's timing could lose it, and coverage would then fail. |
| The 8-user builds' whole synthesis and netlist test were not rerun on the release 1.1 sources | `make synth` and `make gls` were measured on the release 1.0 sources. The job engine, read DMA, lane feeder, LLR unit and write DMA have changed since (each laid out again on the present sources), so the whole-build figures above are those of release 1.0. |
| Thin hold margins at the fast corner | The LLR unit (+2.3 ps) and the interpolator (+2.2 ps) meet hold by little after layout. |

# Lupine-MUD

Lupine-MUD is a soft-output massive MU-MIMO-OFDM uplink detector IP block in
SystemVerilog. It detects up to 8 users (16 in the 16-layer build) on 64
antennas and equalizes 16 subcarriers in parallel with LMMSE matrices, which
a systolic array builds at basepoints and which are interpolated between
them. It writes max-log LLRs for QPSK to 256-QAM. It has AXI4 and APB4 ports
and one clock, and it targets ASAP7 at 450 MHz.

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
- four basepoint units, each a 36-PE triangular systolic array with a bias
  engine, for the Gram, Cholesky (LUT-seeded Newton reciprocal square root,
  pivot floor), forward and back substitution phases. The bias engine
  measures each user's filter gain on the other columns and gives a user
  that the format does not resolve a zero SINR term, or the largest noise
  term with soft input (number format specification, Unresolved users).
- interpolation of the LMMSE matrices and LLR terms between basepoints at
  stride 5 or 15, in a double buffer that overlaps matrix building with
  equalization
- beamspace mode with a 64-point spatial FFT per lane and magnitude gating of
  the complex MACs (FR2 build)
- variable-point multiplier operands, max-log LLRs in NR bit order
- interference-rejection combining: a job may give up to Umax - U
  interference vectors at each basepoint (Umax is 8, or 16 in the 16-layer
  build). The basepoint units then build the filter of the covariance
  N0 I + G G^H over the U + K columns, and the lane path keeps the U users
  (architecture specification, Users and matrix columns).
- per-symbol channel updates: a job may start a new channel set at any of
  its data symbols, up to 13 sets. Each symbol is detected with the matrices
  built from its own set's estimates, in group-segments whose H frames are
  read and staged in a separate stream and ring (architecture specification,
  Channel sets and group-segments).
- soft-input equalization: a job may give a-priori LLRs of its users' bits
  and a precision per user. The block loads each matrix column with its
  user's precision, cancels the other users' expected symbols from each
  estimate and writes extrinsic LLRs with a per-element SINR (architecture
  specification, Soft input).
- descriptor and completion rings, two jobs in flight, abort, watchdog,
  per-job statistics, level interrupt
- three builds from the same sources: FR2 (`lup_fr2`, with the FFT and
  gating) and FR1 (`lup_fr1`, without them) with the same ports, and the
  16-layer build (`lup_l16`). The 16-layer build has the FR1 build's options,
  16 users, 136-PE basepoint arrays, 256-byte descriptors, a 512-bit write
  manager and a separate matrix port for its H frames (architecture
  specification, 16-layer build).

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

runs three steps:

- `lint`: Verilator and slang on each build
- `elab`: synthesis lint (no latch, combinational loop, undriven or multiply
  driven net)
- `test`: the tests of `dv/tests.mk` in the simulator, which are unit tests,
  reference model checks and top-level tests of every build

`make test` leaves out the tests of `TEST_FULL_ONLY` in `dv/tests.mk`. These
are the random seeds beyond the first of each build with and without
interference vectors, the carriers that repeat a build and mode that another
carrier of the same target measures, and the FR2 carrier of two channel sets
at stride 5, which has no target. `make test-full` runs every test
of the list, and it is run at every closure and before every release. Both
end with one line `N passed, N failed` and write their logs to `build/test`
and `build/test-full`.

CI runs `.ci/run`, which installs the Python packages and runs `make check`,
`make mutants` (the mutation check of `dv/mutants`) and `make formal` (the
proofs of `dv/formal`) in turn, with `make coverage` alongside them. Both
sides use every core. `make coverage` runs the test list less the tests of
`COVERAGE_FULL_ONLY` in `dv/tests.mk` (most full carriers, most random seeds
and the unit benches whose lines the top-level tests reach), and
`make coverage-full` runs every test. Both fail below 90% of the lines or
branches of the RTL and on a cover point that no test hits (test plan,
Coverage).

Other targets:

| Target | What it runs |
| --- | --- |
| `make test-full` | every test of the list in the simulator |
| `make study` | accuracy and gating study of the number format against the float detector, without and with interference vectors, with channel sets on a moving channel, and with soft input at I_A of 0, 0.5 and 0.9. Its sixteen independent runs go `JOBS` at a time, each with its log and status in `build/study`. On a loaded machine the twelve runs without soft input take 32 minutes with `JOBS=3`, and each soft-input run takes 7 to 16 minutes. |
| `make synth-units` | synthesis of every unit of the layout table, each alone, and of the 16-layer basepoint and soft-input units whole |
| `make synth` | synthesis of the FR2 and FR1 builds whole, about 20 minutes and 10.5 GB each. `SYN_SEED=N` draws the order of the cells again, in a separate folder. |
| `make gls` | `top_e2e_small` on the synthesized FR2 netlist from unknown values, with a reset check |
| `make pnr` | layout of every unit alone, with an equivalence check of each routed netlist and a table of their figures, which takes several hours (the house tools notes give each unit's time). `make pnr-UNIT` runs one unit. |
| `make test-verilator` | the test list in Verilator, each bench built once |
| `make coverage` | line, branch and cover-point coverage of CI's subset of the test list in Verilator, with the report in `build/coverage/report.txt` |
| `make coverage-full` | the same for every test of the list |
| `make cpu-times` | each test of the list alone in the simulator, and a table of the CPU time of every test, coverage build and run, mutant row and proof. The table takes the other figures from the records of the last `make coverage`, `make mutants` and `make formal` (test plan, CI and run times). |

The simulator, synthesis, layout and equivalence tools, with their versions
and the steps they run, are described in [tools/README.rst](tools/README.rst).

## Measured results

The present sources are release 1.3 (interface specification, ID and BUILD)
with soft-input equalization and the bias engine's unresolved users added. Every figure is of the present sources
unless its row names older ones. The first table holds the results of the FR2
and FR1 builds and of the checks that cover all three builds.

| Result | Value | Target | Make target |
| --- | --- | --- | --- |
| FR2 carrier, 792 subcarriers, 8 users at 256-QAM, 13 symbols, stride 5, antenna mode, doorbell to completion | 49,273 cycles | 52,000 | `make test` (`top_fr2_carrier`) |
| The same in beamspace mode | 49,273 cycles | 52,000 | `make test` (`top_fr2_carrier_beamspace`) |
| FR1 carrier, 3,276 subcarriers | 197,959 cycles | 212,000 | `make test` (`fr1_carrier`) |
| Basepoint unit, first H row to terms | 523 cycles | 600 (aim 500) | `make test` (`bpu_1`) |
| Users that the format does not resolve, every build, without and with priors: U = 3, an equal pair beside an independent user at N0 of 0, 256 and 1016 (16-QAM, 30 dB), and a pair 1e-4 apart in sin(angle) at N0 of 83 (64-QAM, 35 dB, estimates 45 dB below the signal) | all pass: every LLR equal to the model's, no LLR of the pair at 100 or more, and the independent user within its bit error and LLR limits. Before the unresolved users the same tests failed on confident wrong LLRs. | at most 1% of each pair user's LLRs at 100 or more with the wrong bit | `make test` (`top_unresolved_pair`, `fr1_unresolved_pair`, `l16_unresolved_pair`, `top_soft_unresolved_pair`, `fr1_soft_unresolved_pair`, `l16_soft_unresolved_pair`) |
| Unresolved users in the study's sets, and the largest gain on the other columns of a resolved user | none in the plain and soft-input sets at 30 dB (largest gain 0.11 with 8 users and 0.31 with 16 on line-of-sight sets), one basepoint term in 19,968 and in 9,984 of the 16-user line-of-sight channel sets at strides 5 and 15 (largest gain 0.42), none with interferers at a user's power (0.34 with 12 users and 4 interferers), and 23 to 729 of 288 to 1,152 terms with interferers 10 dB above the users. No figure of the study with a target changed. | none | `make study` |
| Tests of CI's list in all three builds, among them the first constrained-random seed of each build with and without interference vectors, and one of each build drawing channel-set starts | 364 passed, 0 failed, and the known issue `top_irc_stride_backpressure` failing (in `.ci/run`). The known issue `l16_wdog_rule` passed. Against the logs of the sources before the unresolved users, 313 logs are the same and 48 differ: the unit benches and model tests with new cases, the LLR unit's saturation counts of jobs with floored or saturated matrices, whose unresolved users' LLRs are now zero, and the cycles of soft-input jobs, whose terms come 2 cycles later (`dv/compare_logs.py`) | all pass | `make test` |
| Every test of the list, among them 12 constrained-random seeds of the FR2 and FR1 builds and 10 of the 16-layer build (two of each with interference vectors) | 380 passed, 0 failed, and the known issue failing, in 51.9 minutes of CPU time. The run predates `fr1_reset_write_bursts`, the latest bench changes, the move of the walk of `lup_pic` into `lup_pic_walk`, which changes no register, and the unresolved users. | all pass | `make test-full` |
| CI's coverage run: its subset of the test list in Verilator, with coverage counters | 267 passed, 0 failed (in `.ci/run`) | all pass | `make coverage` |
| Line / branch coverage of the RTL, three builds, in Verilator, CI's subset | 98.0% / 97.1% (2,011 of 2,051 lines, 2,685 of 2,764 branches), in the run of the row above | 90% | `make coverage` |
| Cover points of the test plan hit in each build, CI's subset | 285 of 285 (FR2 100, FR1 93, 16-layer 92), with the 7 points that the FR1 build cannot reach excluded with their reasons (test plan, Coverage) | all | `make coverage` |
| Every test of the list with coverage counters: tests, lines / branches, cover points | Release 1.3 sources: 247 passed, 0 failed, 98.1% / 96.6% (1,446 of 1,474 lines, 1,931 of 1,998 branches), 164 of 164 cover points counted by user count. Two units fall below 90% alone, for which there is no target: the interpolator's lines (53 of 59 in each user count) and the 16-layer equalizer's branches (49 of 56), for the reasons under Known issues. | 90%, all | `make coverage-full` |
| Mutants | 90 of 90: 87 killed, m31 and m99 proved equivalent in every run, m41 waived | at most 2 waived | `make mutants` |
| The test list in Verilator without coverage counters | Not run on the present sources. Release 1.1 sources: 165 passed, 0 failed. CI's coverage run runs its subset in Verilator. | all pass | `make test-verilator` |
| Formal proofs | 58 passed (45 unbounded, 13 covers) | all pass | `make formal` |
| Worst negative slack of the whole FR2 / FR1 build at 2,220 ps, ASAP7 slow corner, unplaced, default draw of the cells' order | Sources before the unresolved users: -103.0 / -143.2 ps (total -1,297.9 / -1,290.8 ps), missed. Not run on the present sources. See Known issues. | 0 ps | `make synth` |
| The same with the second draw of the cells' order | -33.8 / -22.2 ps on the release 1.3 sources before the interpolator's split products (see Known issues). Not run on later sources. | 0 ps | `make synth SYN_SEED=1` |
| Unit synthesis of the whole FFT at 2,220 ps, ASAP7 slow corner, unplaced | -161.9 ps, total -791.6 ps. Its layout meets the clock (see Known issues). | 0 ps | `make synth-units` (`lup_fft`) |
| FR2 netlist of the default draw: `top_e2e_small` and control outputs known after reset | Release 1.3 sources: passed, 3,469 cycles as in RTL | pass | `make gls` |
| Layout of every unit at 2,220 ps: setup, hold, recovery and removal slack at the slow and fast corners, router DRC, routing, wiring, equivalence of the routed netlist with the RTL | every unit of the FR2 and FR1 builds passes with the reset timed (table below) | pass | `make pnr-UNIT` for each unit |
| Worst SINR difference to the float detector, 30 dB, 8 users at 256-QAM, stride 5, 8 line-of-sight / 8 other sets: antenna mode, beamspace mode | 0.157 / 0.043, 0.238 / 0.078 dB | 0.3 dB | `make study` |
| The same at stride 15 | 0.258 / 0.019, 0.241 / 0.018 dB | 0.3 dB | `make study` |
| Gating at the default thresholds (data 64, matrix 16), line-of-sight sets: worst SINR cost | 0.024 dB | 0.1 dB | `make study` |
| The same: least share of complex MACs gated | 0.2% | 40% (missed) | `make study` |
| CI, `.ci/run` on a clean clone with an empty HOME | Not measured whole on the present sources. On 2 cores (`taskset -c 0,1`), with other work on the remaining six, `make check` passed in 61 minutes of wall time and 64.9 CPU-minutes while `make coverage` shared the two cores, on the sources before `l16_wdog_rule` was listed as a known issue. The run was stopped before its coverage ended (see Known issues). | 75 minutes on 2 (limit 120), half an hour on 8 (aim) | `.ci/run` |

Carrier cycle counts run from the cycle in which the APB write of `SQ_TAIL`
completes to the first cycle in which `irq_o` is high, with
`IRQ_ENABLE.DONE` set, as the testbench measures them.

The whole block is far larger than the layout flow takes in one piece, so it
is laid out unit by unit from one configuration (`pnr/common.mk`) and one
constraint file (`pnr/unit.sdc`). Every port has separate minimum and maximum
delays, the reset included. The equalizer is laid out as one lane, and the FFT
both as one lane and whole (`lup_fft`, which only the FR2 build has). The FR1
build's units are laid out only where they differ from the FR2 build's, and
the 16-layer build's units are laid out where they differ
from the FR1 build's, each with `make pnr-UNIT` for its top module (such as
`lup_llr_l16`). Its basepoint unit and its soft-input unit are laid out as
parts (see Known issues). The basepoint unit's parts are its controller, its
own logic (`lup_bpu_feed_l16`), the array's own logic (`lup_bpu_buses_l16`),
one diagonal and one off-diagonal PE, the reciprocal square root and the bias
engine. The interpolator's parts are the store of one basepoint unit
(`lup_ipu_store_l16`), which stands for all four because they are one module
with the unit index as a port, the shared control (`lup_ipu_ctrl_l16`) and the
lane datapath (`lup_ipu_lane_l16`). The soft-input unit's parts are one lane
and the walk that feeds the lanes (`lup_pic_walk_l16`). Each unit's figures
come from `make pnr-UNIT` with 2 or 3 threads, and `make pnr` runs every unit
in turn and prints the table that `pnr/summary.py` makes.

| Unit | Cells | Area (um2) | Setup slack WC / BC (ps) | Hold slack WC / BC (ps) | Worst recovery / removal slack of both corners (ps) | DRC, unrouted, wiring faults | Equivalence |
| --- | --- | --- | --- | --- | --- | --- | --- |
| job engine | 53,393 | 6,575.7 | +492.6 / +853.7 | +19.5 / +8.7 | +972.3 / +47.7 | 0, 0, 0 | proved |
| job engine, FR1 | 53,130 | 6,565.5 | +434.4 / +849.3 | +24.9 / +7.8 | +1,346.6 / +56.3 | 0, 0, 0 | proved |
| read DMA | 34,923 | 4,041.4 | +237.2 / +907.0 | +27.1 / +6.9 | +1,389.5 / +76.3 | 0, 0, 0 | proved |
| lane feeder, 24 staging macros | 537,079 | 106,473.0 | +233.2 / +782.6 | +42.4 / +9.6 | +660.7 / +75.6 | 0, 0, 0 | proved |
| FFT lane | 24,853 | 3,472.0 | +416.0 / +1,084.1 | +38.2 / +8.2 | +1,539.3 / +47.7 | 0, 0, 0 | proved |
| whole FFT | 388,352 | 53,847.5 | +405.0 / +1,117.8 | +55.6 / +6.4 | +861.7 / +116.9 | 0, 0, 0 | proved |
| basepoint unit | 809,632 | 99,048.2 | +312.8 / +920.4 | +59.5 / +22.5 | +465.7 / +117.3 | 0, 0, 0 | proved in two chained checks |
| interpolator, pins on M4 to M7 | 590,820 | 77,646.9 | +32.1 / +753.9 | +17.0 / +30.2 | +549.5 / +76.4 | 0, 0, 0 | proved |
| equalizer lane | 35,449 | 4,073.6 | +513.7 / +1,145.0 | +23.0 / +6.7 | +1,460.3 / +42.7 | 0, 0, 0 | proved |
| equalizer lane, FR1 | 33,910 | 3,933.3 | +522.8 / +1,176.3 | +26.8 / +9.2 | +1,265.6 / +47.9 | 0, 0, 0 | proved |
| LLR unit, 4 queue macros | 326,513 | 42,813.7 | +281.4 / +859.8 | +43.2 / +9.9 | +1,046.9 / +61.9 | 0, 0, 0 | proved |
| soft-input unit `lup_pic`, hold repaired to 40 ps | 1,005,783 | 121,278.9 | +171.9 / +937.3 | +37.0 / +26.6 | +565.0 / +143.7 | 0, 0, 0 | proved |
| write DMA | 41,950 | 4,855.5 | +557.8 / +894.6 | +21.6 / +8.9 | +1,474.5 / +63.3 | 0, 0, 0 | proved |
| job engine, 16-layer | 81,560 | 9,813.7 | +422.8 / +830.3 | +20.0 / +7.0 | +797.9 / +47.3 | 0, 0, 0 | proved |
| read DMA, 16-layer | 35,016 | 4,066.5 | +251.7 / +921.0 | +12.3 / +9.0 | +1,389.2 / +40.2 | 0, 0, 0 | proved |
| write DMA, 16-layer, 64 outstanding bursts | 55,408 | 6,466.0 | +497.6 / +886.4 | +21.9 / +8.3 | +1,028.4 / +54.3 | 0, 0, 0 | proved |
| LLR unit, 16-layer, 4 queue macros | 445,482 | 57,205.3 | +184.4 / +702.3 | +49.5 / +8.1 | +948.9 / +67.2 | 0, 0, 0 | proved |
| soft-input unit, 16-layer: one lane with its soft mapper | 90,188 | 11,084.3 | +346.1 / +981.2 | +33.1 / +14.5 | +1,276.7 / +47.3 | 0, 0, 0 | proved |
| soft-input unit, 16-layer: gather, term banks and walk, ports timed in a mode of each corner | 414,246 | 49,124.4 | +437.6 / +1,091.3 | +70.8 / +9.1 | +1,359.7 / +37.2 | 0, 0, 0 | proved |
| equalizer lane, 16-layer | 68,857 | 7,907.1 | +527.8 / +1,097.6 | +6.2 / +8.3 | +1,466.9 / +44.8 | 0, 0, 0 | proved |
| lane feeder, 16-layer, 24 staging macros | 417,023 | 90,343.7 | +247.9 / +827.4 | +45.4 / +9.0 | +800.9 / +100.0 | 0, 0, 0 | proved |
| interpolator, 16-layer: store of one basepoint unit, 4 macros | 190,462 | 26,929.6 | +403.6 / +1,090.4 | +31.4 / +19.4 | +1,146.6 / +76.7 | 0, 0, 0 | proved |
| interpolator, 16-layer: shared control | 15,362 | 2,075.4 | +1,118.7 / +1,475.3 | +32.5 / +8.7 | +1,452.6 / +40.1 | 0, 0, 0 | proved |
| interpolator, 16-layer: lane datapath, which resets no register | 548,522 | 64,183.3 | +138.2 / +753.7 | +18.5 / +13.4 | none | 0, 0, 0 | proved |
| basepoint unit, 16-layer: diagonal PE | 18,295 | 2,179.9 | +380.3 / +1,013.7 | +28.9 / +8.7 | +1,566.8 / +41.9 | 0, 0, 0 | proved |
| basepoint unit, 16-layer: off-diagonal PE | 14,798 | 1,828.6 | +270.6 / +959.1 | +27.2 / +9.9 | +1,559.0 / +37.4 | 0, 0, 0 | proved |
| basepoint unit: reciprocal square root (all builds) | 6,230 | 786.9 | +439.4 / +1,327.7 | +33.9 / +7.5 | +1,581.7 / +47.3 | 0, 0, 0 | proved |
| basepoint unit, 16-layer: controller | 303 | 31.0 | +912.2 / +1,111.0 | +19.9 / +11.5 | +1,588.7 / +40.0 | 0, 0, 0 | proved |
| basepoint unit, 16-layer: bias engine | 384,078 | 45,368.5 | +355.4 / +954.7 | +36.7 / +1.5 | +926.0 / +100.1 | 0, 0, 0 | proved |
| basepoint unit, 16-layer: feed (H intake, RAMs, skew, injection, deskew, outputs), 6 RAM macros | 288,208 | 46,671.0 | +66.1 / +619.1 | +52.9 / +6.0 | +826.7 / +97.1 | 0, 0, 0 | proved |
| basepoint unit, 16-layer: array buses (command copies, operand stage, row buses, counts) | 58,587 | 5,933.0 | +230.1 / +708.4 | +43.4 / +9.8 | +929.7 / +62.6 | 0, 0, 0 | proved |

In each unit, `rst_ni` is the release launched by the last register of the
reset synchronizer, so the unit constraints give it the input delays of the
other inputs. Every layout times recovery and removal at both corners from a
reset tree that the layout's repair steps buffer, apart from the 16-layer
interpolator's lane datapath, which resets no register. Only the block's own reset
port keeps a false path. Every row with recovery and removal figures comes
from a layout of the present sources under these constraints, and each
passes, apart from the rows of units not laid out again on the present sources (see Known issues). The units with the widest ports have dies sized by their pins, and
the interpolators place pins on M6 and M7 as well. The synthesis and layout figures of each unit, with the sources each
comes from, are in the synthesis and layout notes of `tools/README.rst`.

### 16-layer build

| Result | Value | Target | Make target |
| --- | --- | --- | --- |
| FR1 carrier with 16 users at 256-QAM, 3,276 subcarriers, 13 symbols, stride 5, doorbell to completion | 177,131 cycles | 212,000 | `make test` (`l16_carrier`) |
| The same at stride 15 | 172,333 cycles | 212,000 | `make test-full` (`l16_carrier_stride15`) |
| Period per group of the stride-5 carrier, mean spacing of the first Y reads of successive groups / doorbell to completion over 205 groups | 855 / 864 cycles | 900 | `make test` (`l16_carrier`) |
| Basepoint unit, 136 PEs, first H row to terms / first row to the next frame's first row | 852 / 853 cycles | 880 / 900 | `make test` (`bpu_l16`) |
| Worst SINR difference to the float detector, 16 users at 256-QAM, 30 dB, 8 line-of-sight / 8 other sets, stride 5 | 0.188 / 0.089 dB | 0.3 dB | `make study` |
| The same at stride 15 | 0.129 / 0.011 dB | 0.3 dB | `make study` |
| Unit synthesis at 2,220 ps, ASAP7 slow corner, unplaced: job engine, read DMA, write DMA, LLR unit, lane feeder, equalizer lane | worst negative slack 0 in each | 0 ps | `make synth-units` |
| Unit synthesis of the interpolator, same conditions: whole, store, control, lane datapath | -2.3 ps (total -2.3 ps), +295.2 ps, +837.0 ps, -48.4 ps. The layouts of the parts meet the clock (see Known issues). | 0 ps | `make synth-units` (`lup_ipu_l16` and its parts) |
| Unit synthesis of the 136-PE basepoint unit, same conditions | Sources before the unit's own logic moved into `lup_bpu_feed` and the array's into `lup_bpu_buses`: worst negative slack 0 (worst slack +0.6 ps, 1,915,704 cells, 268,685.9 um2). Not run on later sources. | 0 ps | `make synth-units` (`lup_bpu_l16`) |
| Unit synthesis of the 16-layer bias engine alone, same conditions | worst negative slack 0 (worst slack +52.0 ps, reset timed) | 0 ps | synthesis step of `make pnr-lup_bias_engine_l16` |
| Unit synthesis of the 16-layer basepoint feed alone, same conditions | -122.8 ps, total -3,361.4 ps, at the row injection register `inj_q`. Its layout meets the clock (see Known issues). | 0 ps | synthesis step of `make pnr-lup_bpu_feed_l16` |
| Unit synthesis of the 16-layer array buses alone, same conditions | worst negative slack 0 (worst slack +753.8 ps) | 0 ps | synthesis step of `make pnr-lup_bpu_buses_l16` |
| Unit synthesis of the 8-user basepoint unit, same conditions | -55.5 ps (total -235.1 ps) at `inj_q` from `lane_shift_q`, 556,605 cells, 77,628.9 um2, missed. Its layout meets the clock (see Known issues). | 0 ps | synthesis step of `make pnr-lup_bpu`, which makes the netlist of `make synth-units` |
| Layout of the 16-layer build's units that differ from the FR1 build's, the basepoint unit and the interpolator as their parts, as in the table above | all pass with the reset timed | pass | `make pnr-UNIT` for each unit |

Each off-diagonal PE of the 16-layer build registers its operands in the
cycle before the multiply (an x copy for each multiplier, and y as radix-4
Booth digits). The bias engine registers its reciprocal seed as Booth digits
for its check products, rounds the inverse bias on its low 17 bits and takes
the SINR shift's constant part apart. Both are chosen at elaboration for the
16-user build alone (`lup_bpu_pkg`), so the 8-user builds keep their logic
and figures, and the 16-layer schedule keeps its cycles to the terms. The
`lup_l16` build is synthesized and timed unit by unit, because whole-build
synthesis does not fit the build machine (see Known issues).

### Interference-rejection combining

A job gives K interference vectors at each basepoint (descriptor byte 0x06),
and BUILD bit 3 tells software that the block takes them (interface
specification, Interference vectors). A job with K = 0 gives the LLRs,
statistics and completion entries of release 1.1.

| Result | Value | Target | Make target |
| --- | --- | --- | --- |
| FR2 carrier with 6 users at 256-QAM and 2 interference vectors, 792 subcarriers, 13 symbols, stride 5, antenna / beamspace mode, doorbell to completion | 49,263 / 49,263 cycles | 52,000 | `make test` (`top_irc_carrier`), `make test-full` (`top_irc_carrier_beamspace`) |
| FR1 carrier with 6 users and 2 interference vectors, 3,276 subcarriers | 197,949 cycles | 212,000 | `make test` (`fr1_irc_carrier`) |
| 16-layer carrier with 12 users and 4 interference vectors, 3,276 subcarriers | 177,113 cycles | 212,000 | `make test` (`l16_irc_carrier`) |
| Top-level tests of interference vectors in every build: carriers, the limits of K, the users check over the whole K byte, a vector equal to a user's channel with zero noise variance, an all-zero vector, the statistics of interference columns, the LLR unit's saturation count beside vectors, K changing between jobs under write backpressure, a read error on a vector, two random seeds with K drawn | 29 of 30 pass (`top_irc_stride_backpressure` fails, see Known issues) | all pass | `make test-full` (26 of them in `make test`) |
| Worst SINR difference to the float IRC detector, users at 256-QAM, each interferer at a user's mean power, 30 dB, 8 line-of-sight / 8 other sets, stride 5: 8 users (6 + 2) antenna mode, beamspace mode, 16 users (12 + 4) | 0.168 / 0.064, 0.171 / 0.077, 0.157 / 0.068 dB | 0.3 dB | `make study` |
| The same at stride 15 | 0.127 / 0.009, 0.198 / 0.009, 0.243 / 0.019 dB | 0.3 dB | `make study` |
| Least gain of a set's mean SINR over the same detector without interference vectors, on the same data, stride 5 / 15: 8 users, 16 users | 8.26 / 0.30, 10.90 / 1.69 dB | above 0 | `make study` |
| Mutant rows over the logic lines changed since release 1.1 (rounds 9 and 10 of the table) | 12 of 12 killed (m69, m71 and m77 retired) | every row killed or proved | `make mutants` |
| Proofs of the read DMA's H segments of U + K vectors, both walkers | 3 passed (2 unbounded, 1 cover) | all pass | `make formal` |

With each interferer 10 dB above a user's power, which has no target, the
Cholesky input clips the interferers' diagonals and IRC loses most of its
gain (number format specification, Strong interferers, and Known issues).

### Per-symbol channel updates

A job gives channel-set starts in the descriptor u16 at 0x38, and BUILD bit 4
tells software that the block takes them (interface specification, Channel
sets). A job whose starts field is zero gives the LLRs, statistics and
completion entries of release 1.2. In every build the read DMA walks H and Y
segments as two streams, each with its own staging ring, and the 8-user
builds put H frames on the lane path ahead of a waiting Y frame. Stride-15
group-segments alternate between the unit pairs {0, 3} and {1, 2}.

| Result | Value | Target | Make target |
| --- | --- | --- | --- |
| FR2 carrier with two sets (starts at symbols 0 and 7), 8 users at 256-QAM, 13 symbols, stride 15, antenna / beamspace mode, doorbell to completion | 49,341 / 49,341 cycles | 52,000 | `make test` (`top_cs_carrier`), `make test-full` (`top_cs_carrier_beamspace`) |
| FR1 carrier with two sets, 3,276 subcarriers | 197,966 cycles | 212,000 | `make test` (`fr1_cs_carrier`) |
| 16-layer carrier with two sets, 16 users | 177,002 cycles | 212,000 | `make test` (`l16_cs_carrier`) |
| FR2 carrier with two sets at stride 5 | 62,642 cycles | none | `make test-full` (`top_cs_carrier_stride5`) |
| 16-layer carrier with one set at stride 15, both unit pairs taking turns | given under 16-layer build | 212,000 | `make test-full` (`l16_carrier_stride15`) |
| Mean cycles per group-segment with 13 sets, stride 15 / stride 5: FR2, FR1, 16-layer | 310.1 / 611.4, 264.4 / 522.3, 435.6 / 855.0 | 353 / 706, 318 / 636, 498 / 996 | `make test` (`top_cs_segment_budget`, `fr1_cs_segment_budget`, `l16_cs_segment_budget`) |
| Top-level tests of channel sets in every build: carriers, group-segment budgets, descriptor checks, short sets, a partial last group on the pair {1, 2}, set counts and strides changing under write backpressure, a read error on a later set's H while the next job prefetches, an abort with a set's H in flight, interference vectors with sets, a rank-deficient set, a random seed drawing the starts, the region of D sets at its end below 2^48, 13 sets at stride 15 with a partial last group (FR1), and a watchdog kill followed by jobs of the same shape (FR2, 16-layer) | 41 of 41 pass | all pass | `make test`, `make test-full` |
| Worst SINR difference to the float detector with a set at every data symbol, f_max at 5% of the subcarrier spacing, 30 dB, 8 line-of-sight / 8 other sets, 8 users at 256-QAM: stride 5 antenna, stride 5 beamspace, stride 15 antenna, stride 15 beamspace | 0.071 / 0.021, 0.091 / 0.044, 0.081 / 0.004, 0.121 / 0.013 dB | 0.3 dB | `make study` |
| The same with 16 users, stride 5 / stride 15 | 0.128 / 0.028, 0.149 / 0.004 dB | 0.3 dB | `make study` |
| Least gain of a set's mean SINR with a set at every symbol over one set estimated at symbol 6, stride 5 / 15: 8 users, 16 users | 21.3 / 5.3, 22.1 / 6.6 dB | above 0 | `make study` |
| Unit synthesis at 2,220 ps of the job engine, FR2 / FR1 / 16-layer | Release 1.3 sources: +181.3 / +179.8 / +208.1 ps. The other units whose RTL changed for channel sets (read DMA, lane feeder, interpolator) are given under Soft-input equalization. | 0 ps | `make synth-units` |
| Layout of the same units, routed netlists proved | all pass with the reset timed (table above) | pass | `make pnr-UNIT` |

The channel of the study moves within the slot and is held within each
symbol, so it has no inter-carrier interference (test plan, Plant levels).

The SINR and gating figures come from the bit-accurate NumPy model of the
number format (`dv/py/lup_format.py`). The reference model matches it bit for
bit (`make test`, `model_cross`), and the RTL matches the reference model bit
for bit in every top-level test.

### Soft-input equalization

A job sets bit 0 of the options byte and gives `prior_base`, and BUILD bit 5
tells software that the block takes it (interface specification, Soft
input). The job engine reads the prior header after the descriptor's checks,
and the read DMA reads one prior block of U words after each Y segment. The
unit `lup_pic` maps the priors to soft symbols and gives the LLR unit the
cancellation term and interference power of every lane and user. Every frame
and end-of-job token reaches the LLR walk a fixed delay after the equalizer's
output, with or without soft input (architecture specification, Soft input).
A job without the option gives the LLRs, statistics and completion entries of
release 1.3. No channel set of the soft-input runs of `make study` floors a
pivot.

| Result | Value | Target | Make target |
| --- | --- | --- | --- |
| FR2 carrier with priors at I_A of 0.5, 8 users at 256-QAM, 13 symbols, stride 5, antenna / beamspace mode | 49,500 / 49,500 cycles, the beamspace figure on the sources before the unresolved users | 52,000 | `make test` (`top_soft_carrier`), `make test-full` (`top_soft_carrier_beamspace`) |
| FR1 carrier with priors | 198,189 cycles | 212,000 | `make test` (`fr1_soft_carrier`) |
| 16-layer carrier with priors, 16 users | 199,999 cycles | 212,000 | `make test` (`l16_soft_carrier`) |
| Read bursts per group period of the carriers with priors: FR2, FR1, 16-layer | 57.8 (4.0 H, 37.6 Y, 16.2 prior), 58.2, 65.5 | none (planned at 43 and 47) | `make test` |
| Carriers without priors: FR2, FR1, 16-layer | 30, 30 and 35 cycles above release 1.3 (49,243, 197,929 and 177,096 cycles), so the 16-layer carrier misses (see Known issues) | at most 32 cycles above release 1.3 | `make test` (`top_fr2_carrier`, `fr1_carrier`, `l16_carrier`) |
| Top-level soft-input tests in every build: carriers, job shapes (stride 15 on the pair {1, 2}, one user, mixed Q, zero and saturated priors, a block across 4 KB), limits (interference vectors, channel sets, a rank-deficient matrix), two users on one beam whose floored user gets LLRs near zero at a noise variance of 0 and 256, read errors on the header and a prior block, abort and watchdog, jobs with and without priors back to back under write backpressure, reset after a header burst, descriptor checks, and the random seeds drawing the option | all pass | all pass | `make test` |
| Unit benches of `lup_pic`, the soft mapper, the LLR unit's soft path and the per-element SINR against the reference model, and the two reference models against each other on soft-input cases | all pass | all pass | `make test` (`pic_1`, `pic_l16`, `pic_mapper_1`, `llr_1`, `llr_l16`, `llr_sinr_1`, `llr_sinr_l16`, `model_cross_soft`, `model_cross_l16_soft`) |
| Unit synthesis at 2,220 ps of the units that changed: read DMA and lane feeder (both user counts), LLR unit (both user counts), interpolator (both user counts), `lup_pic` (both user counts) | read DMA +63.6 / +26.5 ps, lane feeder +121.3 / +264.9 ps, LLR unit +129.4 / +56.6 ps, interpolator +131.6 ps (8 users, the 16-layer interpolator under 16-layer build), `lup_pic` -111.6 ps and the 16-layer lane laid out alone +46.3 ps (see Known issues) | 0 ps | `make synth-units` |
| Worst SINR difference to the float soft-input detector, I_A of 0, 0.5 and 0.9, every run | 0.249 dB | 0.3 dB | `make study` |
| Worst mutual-information difference of the output LLRs to the float detector, line-of-sight / other sets | 0.051 / 0.0196 bit | 0.02 bit | `make study` |
| Least rise of a set's mean SINR at I_A of 0.9 over the same job without priors | -0.03 dB | above 0 | `make study` |

## Known issues

| Issue | Reason |
| --- | --- |
| Gating skips far fewer MACs than its target | The users' beams fall between FFT bins, so each user leaks into every beam, and eight users leave almost no beam near the noise level. No pair of thresholds meets both the share and the cost target (number format specification, Gating thresholds). |
| Parts of the block are not laid out | The top-level wiring between the units has no layout. The whole design is synthesized and timed by `make synth`. The units were laid out one by one with `make pnr-UNIT`, and `make pnr` has not been run in one call. |
| Some lines and branches are not counted | Verilator counts no branch that ends in `return` inside a function, and no `case` item whose statement is a `return`. These account for 21 of the coverage misses and for the six interpolator lines of each user count that stay unhit (test plan, Coverage). The 16-layer equalizer also holds six branches of a gating function that this build never calls, because it has no gating. |
| The basepoint unit misses its cycle aim | It meets its budget from the first H row to the terms but not the aim (Measured results). |
| Some proofs rest on assumptions | The write DMA's order proof shows what an AW waiting at the port can wait for (older W beats in the packer or the outstanding limit), and that these clear without AWREADY is reasoning, not proof. The read DMA's credit proof assumes a fact that its order proof states. The read DMA's H stream proofs run on the H stream alone, and assume that the last group's lane mask marks 4, 8, 12 or 16 lanes and that the job context is held while the walker holds the slot. `job_engine_hold` proves the job engine's half of the second assumption in the 8-user build only, and the link to the read DMA's busy flag is argued, not proved. |
| The 16-layer build is not synthesized whole | From the unit figures it is about 7.1 million cells, which needs some 25 GB at the FR1 build's memory per cell, more than the 24 GB of the build machine. It is synthesized and timed unit by unit, and `make gls` has no 16-layer netlist to run. |
| The 16-layer basepoint, interpolator and soft-input units are laid out only as parts | The basepoint unit (1.8 million cells) and the soft-input unit (1.27 million) are too large for one layout on the build machine, and the interpolator's 92,600 ports need a die of about 800 um, on which a whole layout missed hold and the router's M8 rule (House tools, Interpolators). Each is laid out as the modules that make it up (layout paragraph above), so every line of their logic is in some layout. The wiring between the parts has no layout, and a path that crosses from one part to another is timed in each part against the port delays of the unit constraints (20% of the period on either side). |
| `make synth` misses the clock | Whole-build synthesis misses 2,220 ps in the FR1 build by 143.2 ps, at the soft-input lanes' noise products (`noise_prod3_q` from `weight2_q`), the LLR unit's SINR refinement (`refine_s6` from `seed_s5`) and the reciprocal square root of the diagonal PEs (`prod_q` from `a_q`). The FR2 build misses by 103.0 ps, at the FFT stages' twiddle products (`ir_hi_q`, `rr_hi_q` from `twiddle_q`) and the same noise products. Synthesis times its own netlist with ideal clocks and wires by fan-out, and the paths that miss move between unchanged units whenever any unit changes: on earlier sources of this release the same build missed by 169.1 ps at the soft mapper's normalization products, and by 43.5 to 84.5 ps at the basepoint PEs, the bias engine's injection and the mapper again after each of the mends. The soft mapper now registers its products of every constant and chooses among them a stage later, the PEs and FFT stages keep their select copies apart, and whole-build synthesis builds the buffer trees of nets over 16 loads (`set_max_fanout` in `syn/lup_top.sdc`). Every unit meets the clock after layout. The remaining paths need the same treatment in the RTL (House tools, Full-design synthesis). |
| Thin timing margins after layout | The thinnest margins of the layout table are the fast-corner hold slack of the 16-layer bias engine (+1.5 ps, at `mu_hold_q` from `mu_q`) and of the 16-layer basepoint feed, the slow-corner hold slack of the 16-layer equalizer lane (on `valid_i`) and the slow-corner setup slack of the 16-layer basepoint feed (from `floor_add_i` to `floored_o`). A small change could fail any of them. |
| The FR2 build's vector-count backpressure test fails its bit error check | `top_irc_stride_backpressure` gives the model's LLRs, statistics and completion entries. Its third job (3 users beside 5 interference vectors, 30 dB, a partial last group of 4 lanes) has 2 bit errors in 576 bits of a 256-QAM user, above the bench's limit of 1e-3. Both errors are on the last subcarrier, whose lane holds the last basepoint's matrix while the channel turns the user's gain by 6 degrees. The floating-point IRC detector, given the job's plant files and holding the matrix the same way, makes the same 2 errors, and the model's SINR of that user is within 0.01 dB of it. The errors are therefore those of the specified basepoints on this channel and not a fault of the block. The check and the stimulus are kept as they are (test plan, Interference vectors). |
| The bit error check applies at stride 5 only | The scoreboard compares every LLR byte with the reference model at both strides, but it bounds the hard-decision bit error rate (1e-3) only in jobs at stride 5. Nothing bounds it at stride 15. In `top_irc_stride_backpressure` a stride-15 job has users at up to 8.7e-3, which no check flags. The accuracy of stride 15 is bounded only by `make study`, against the float detector. |
| The soft-input study misses its rise and mutual-information targets | At I_A of 0.9, soft input does not raise every set's mean SINR (Soft-input equalization), and the float detector gains no more (at least 0.00 dB). With 64 antennas at 30 dB, the interference that the LMMSE filter leaves is far below what priors cannot remove. With the true channel at every lane the filter leaves about -51 dB on line-of-sight sets and -101 dB on the others, while the other users leak through the channel estimation error (about -24 and -35 dB) and through the interpolated filter. At 10 dB, 16 users gain in every set. The target needs a decision: a bound on the loss at 30 dB, or the rise asked in a scenario where interference dominates. The mutual information of every line-of-sight set is further from the float detector's than its limit allows, while their SINR agrees, and the cause is not established. The precision's largest value, 255.996, holds I_A of 1 to +0.44 dB on line-of-sight sets. |
| The 16-layer carrier misses the delay limit of soft input | The fixed delay of soft input allows every job at most 32 cycles more than in release 1.3, which the 16-layer carrier exceeds (Soft-input equalization). Its LLR unit puts out every chunk and the end-of-job token exactly 32 cycles later, and the other 3 cycles are spent in the write bursts and their responses. The bench's memory model draws each cycle's dropped ready signals, and the drop of each due write response, from one random sequence, so writes that come 32 cycles later meet other drops. With no drops a 16-layer carrier of 396 subcarriers takes exactly 32 cycles more (23,225 against 23,193). |
| The soft-input schedule of the basepoint unit is checked only in part | The architecture specification makes each substitution of a soft-input matrix C cycles longer, and the basepoint benches check that its first W row comes exactly C cycles after a plain matrix's. The terms also wait for the noise terms, whose delay the specification does not give. The benches take that delay from the first soft-input matrix of a run and check every later one against it. In `bpu_1` and `bpu_l16` the terms of soft-input matrices of 1 to 8 and 1 to 16 columns come 525 to 539 and 862 to 892 cycles after the first H row. |
| The soft and plain meeting points depend on the LLR unit's depth | The two points of a soft-input frame meeting a plain one in the LLR unit count a frame that arrives within the unit's 10-stage lane pipeline of the other kind's walk. The bind file repeats that depth as a constant. In each build the points are hit in CI's subset by `soft_back_to_back` (the 16-layer build with 2 cycles to spare), and in the FR1 build `plain_after_soft_c` also by `fr1_random_1`. In the FR1 build `write_error_c` and `cpl_write_error_c` are hit in CI's subset by `fr1_write_error_bursts` and `fr1_random_1`, and in the FR2 build `reset_write_open_c` by `top_reset_write_bursts` (four resets) and `top_reset_traffic` (one). |
| The 16-layer interpolator misses the clock in unit synthesis | `make synth-units` misses for `lup_ipu_l16` at a sample product of the lane datapath (`s3_prod_q`), which the same logic met before the unit was split into modules, because synthesis fills the spare time of these carry chains with area and the split changed its draw. It misses for the lane datapath alone (`lup_ipu_lane_l16`) from the input `s1_stride15_i` that selects the rows of every lane to the basepoint differences, because the unit constraints let that input arrive 444 ps into the cycle where in `lup_ipu` it leaves the control's register `s1_stride15_q`. The 16-layer build table gives both figures. The lane datapath's layout meets both paths (House tools, Unit synthesis and Interpolators). |
| Layouts not run again on the present sources | Layouts run before the count of untimed endpoints was added to the layout report have no such figure; `lup_pic`, `lup_pic_lane_l16`, `lup_bpu`, `lup_ipu` and `lup_bpu_ctrl_l16` were run with it and count 0. `make pnr` has not been run in one call. |
| `lup_pic` misses the clock in unit synthesis | With `rst_ni` timed, the synthesis step of `make pnr-lup_pic` misses 2,220 ps by 111.6 ps (total -1,574.2 ps over 42 endpoints, 644,411 cells, 89,353.3 um2), at the soft mappers' mean products (`mean_high_q` from `mean_q`) in the lanes, and its own estimate with placement misses by 105 ps. The layout meets every path, with +171.9 ps at the slow corner. The 16-layer lane meets by +46.3 ps. A run repeats its figures exactly on the same sources, but a change in one stage moves unchanged paths of other stages by up to 120 ps. |
| The 8-user basepoint unit misses the clock in unit synthesis | `lup_bpu` misses 2,220 ps by 55.5 ps at six bits of the row injection register `inj_q`, all from the back injection's shift bit `lane_shift_q`, which drives 34 to 37 loads through the smallest cells. It met with +57.9 ps before the bias engine gained its unresolved users, which changed no logic of the feed, and by its own placement estimate synthesis meets with 337 ps to spare. As in whole-build synthesis, the slack moves between unchanged paths when other logic changes. A second shift register or registered copies of the shift do not help, because each form missed elsewhere in this unit or made the 16-layer unit, which shares the line, miss at the same register (House tools, Basepoint units). The layout meets the clock with +312.8 ps at the slow corner. |
| The whole FFT misses the clock in unit synthesis | `make synth-units` misses for `lup_fft` (275,015 cells, 43,388.4 um2) at the butterfly outputs of the last stage of lane 5 (Measured results). Synthesis merges equal select and twiddle registers of different lanes, so one register drives logic in several lanes, and it leaves the buffers of those nets to layout. Keeping every register makes it miss by 399.2 ps. The layout meets the clock (House tools, Unit synthesis). |
| The 16-layer basepoint unit meets the clock by a small margin | Unit synthesis of the whole unit met only just on older sources (16-layer build table), with its worst path at the row injection register `inj_q`. The feed alone misses in unit synthesis by 122.8 ps on the same path, where a bit of the back injection's shift `lane_shift_q` drives 34 loads, and its layout meets the clock with +66.1 ps at the slow corner. The unit has no whole layout, so its timing rests on synthesis and on the layouts of its parts. |
| The tests of unresolved users leave some claims unbounded | The tests of the number format specification (Unresolved users) find a user whose filter row passes the other columns' symbols at more than a quarter of its own power. The SINR term of every other user still comes from its bias alone. With 16 users on line-of-sight channels at 30 dB the rounding of W leaves resolved users a gain of up to 0.31 on the other columns (`make study`), while their term can claim up to 48 dB. Two columns of opposite gain can cancel in the measured sum, and a lane between a basepoint where a user is unresolved and one where it is resolved takes the interpolated term of both. No test makes either of these two cases. |
| The bias engine exceeds the house module size and sums the columns in one stage | `lup_bias_engine` holds about 740 lines of logic, past the split at about 600 lines, and its sum of the other columns adds up to 16 parts of 20 bits in one stage. The synthesis step of `make pnr-lup_bias_engine_l16` meets the clock with its worst path elsewhere, and both layouts that hold the unit meet it. Moving the gain and its tests into a module of their own, and the sum into two stages, is left for a later release, because it needs both layouts again. |
| The configuration struct repeats package constants | Seven fields of the configuration struct (users, basepoint units, address and ID widths, staging sizes, write data width) repeat package constants, which the hardware reads instead. An elaboration check in `lup_top` stops a build whose configuration disagrees with them. |
| Strong interferers overflow the Cholesky input | An interferer received 10 dB above a user's power clips its diagonal at every basepoint, and part of it stays in the users' estimates. In `make study` the users of the 8-user builds fall far below the float IRC detector, and the 16-layer line-of-sight sets floor pivots and fall below the same detector without interference vectors (number format specification, Accuracy). The front end's gain control must therefore hold every column, interference vectors included, near the nominal level (number format specification, Strong interferers). |
| Job cycle counts of the FR2 and FR1 builds are not checked exactly | The specification gives no cycle bound for a single job of these builds, only the carriers' limits, which the carrier tests check. No test compares the cycle counts of their jobs with those of an earlier release. `l16_k0_budget` checks the 16-layer build's budgets on such jobs at both strides, with a bound about 1,150 cycles above the measured count. |
| H runs only a few segments ahead on jobs of small segments | With many small H segments (one user, 13 sets) the read DMA reaches its limit of H segments in flight while most of the H ring is free (architecture specification, Segment streams and staging). The rest follow at the pace of the basepoint units. The read DMA and lane feeder benches each check their own part and reach this state, and no bench sees the whole chain. `cs_read_error` therefore holds the read port to place its error after the next job's first H read. |
| The two read DMA streams share a set count only through the job context | The H walker counts `sets` and the Y walker reads `set_starts`. A simulation assertion checks that they agree at each job start, and the proofs assume it. |
| The channel-set RTL has maintenance items | A reading of the units that changed for per-symbol channel updates found no fault of data, handshake or progress. The following items are left for a later release, because each changes RTL that is laid out. The channel-set field is followed three ways: the H walker's set count, the Y walker's starts and the Y sequencer's own end of each set. The read DMA's H stream repeats the Y stream's retire path. The ports behind the cover point `h_issued_ahead_of_y_c` stay in the unit layouts, and that cover point counts H frames of later groups only, not of a later set in the same group. |
| The 16-layer stride-15 budget of a one-set job is not settled | A 16-layer job with one set at stride 15 takes about 855 cycles a group, against the 848 that the two-group-segment budget of the architecture specification gives for it. The budget test runs 13 sets, and the carrier `l16_carrier_stride15` is well within its target (16-layer build). |
| Bench edits can change the simulator's random draws | The simulator's random streams follow the order of module-level variables with an initial value, so adding such a variable to a bench changes its random stimulus (in the read DMA bench, from the first scenario on). Such a change passes silently. A bench edit is therefore checked by comparing the logs of its tests before and after with `dv/compare_logs.py BASE_DIR NEW_DIR`, which fails on a missing or unfinished log. |
| Repeated code remains | The repeated-code listing of the tree pairs the lane feeder's H and Y sequencers, the read DMA's H and Y walkers and their retire paths in the RTL, and the read DMA's H and Y stream property modules, whose queue-entry views differ in width and fields. The Makefile's check of file lists does not read the nested lists that the benches share, so a file missing from one is reported by the simulator's build instead. |
| The waiver of mutant row m41 is proved only in part | The row sets the lane feeder's output tag to all ones between frames in the 16-layer build. Inside the lane feeder this changes only the tag while `valid` is low, and the formal proof `eq_tag4` shows, with 4 users, that the equalizer never reads its input tag while `valid` is low. The basepoint units, whose lane input drives no logic in this build, and the interpolator, which carries the tag down its pipeline to the equalizer, are not proved. A proof on the cone of the lane feeder's output register fails on 15 tag bits, because the row does change the tag while `valid` is low. The row therefore keeps its waiver, the only one of the two that the requirements allow. |
| `l16_wdog_rule` has not run in Verilator | `wdog_rule` passes in the simulator in every build, and in Verilator from a random start (`+verilator+rand+reset+2`, seeds 1, 2, 3 and 16 in the FR2 build, 1 and 16 in the FR1 build). The 16-layer run in Verilator has not been made, so `l16_wdog_rule` stays listed as a known issue, which CI runs and reports without failing. Its FR2 failure in Verilator came from a falling clock edge at time 0, before reset, whose random handshake the test's counters kept. Other bench monitors that count on the falling edge were not checked for the same fault. |
| Some halt races are checked only at the job engine's ports | `wdog_rule` and `halt_cause_race` check the watchdog rule of the interface specification (Watchdog) in every build, with each expiry cycle taken from the handshakes and register writes at the block's ports. A restart by a frame on the lane path or the matrix port has no pulse at those ports, so the top-level tests hold a job's data from its first read, or let it finish before its responses are held, and only the job engine benches place such a restart around the expiry. A descriptor read error and a completion write error that arise within a few cycles of each other are also swept only in the job engine benches. At the top level `CTRL.ENABLE` is written around the end of a watchdog halt only where the last entry's response ends it, not a dropped fetch's last beat. |
| The completion hold is checked in part | Mutant rows m110 to m112 cover the write DMA's lines of the completion hold. The job engine's line that passes the full ring to the write DMA has no row, because the fault list has no fault for a bare name, and only `cq_hold_wdog` reaches it. No row removes the held entry from the write DMA's activity signal, which `wr_dma_hold` checks. The ports cannot show where a held entry waits, so `cq_hold_wdog` infers it from the delay from the freeing `CQ_HEAD` write to the entry's AW (2 or 4 cycles). In its case of an entry held behind a younger job's chunk, only that one chunk may issue its AW during the hold, and every later chunk must follow the entry in order. Whether that chunk waits ahead of the entry or behind it cannot be seen at the ports, so a fault that let this chunk alone pass the entry would not be caught (test plan, Known gaps). |
| CI on 2 cores is not confirmed within its limit | `.ci/run` of earlier sources took 70.5 of its 75 minutes on 2 cores on an otherwise idle machine, at 140.5 CPU-minutes. No 2-core run of the present sources was made. On 8 cores beside other work, `.ci/run` of the present sources passed in 22 minutes at 163 CPU-minutes: `make check` 46.3, `make mutants` 5.2, `make formal` 9.0 and `make coverage` 102.8. At that CPU time 2 cores need at least 82 minutes, above the 75 of the aim and within the 120 of CI. A change of the completion hold test had made Verilator keep the top-level bench as a class of its own, which put the bench's processes in files that the Makefile's list of slow code does not match, so every top-level coverage build was compiled with optimization (25.9 CPU-minutes for the FR2 bench instead of 10.8). That test now runs its bus watcher inside a fork and join, and the build is back to 10.8, but the Makefile's match still fails silently if such a class returns. `make coverage` is most of the CPU time. Hierarchical verilation of the 16-layer PEs, with a harness (`VERILATOR_HIER_BLOCKS`) that writes the coverage file before the blocks are freed, saves about 10 CPU-minutes of that build and a quarter to two fifths of its runs, but its line and branch counts differ from the flat build's at about 70 points of a run, so CI keeps the flat build (test plan, CI and run times). `.ci/run` prints the wall time of each step and leaves its CPU time in `build/ci-STEP.cpu`. |
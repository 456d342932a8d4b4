# Lupine-MUD

Lupine-MUD is a soft-output massive MU-MIMO-OFDM uplink detector IP block in
SystemVerilog. It detects up to 8 users on 64 antennas, equalizes 16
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

- 64 receive antennas, up to 8 users, 16 subcarriers per group, jobs of 12 to
  3,300 subcarriers and 1 to 13 data symbols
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
- two builds with the same ports: FR2 (`lup_fr2`, with the FFT and gating)
  and FR1 (`lup_fr1`, without them)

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

runs `lint` (Verilator and slang on both builds), `elab` (synthesis lint:
no latch, combinational loop, undriven or multiply driven net) and `test`
(every test of `dv/tests.mk` in the simulator: unit tests, reference model
checks and top-level tests of both builds). `make test` ends with one line
`N passed, N failed`, and logs go to `build/test`. CI runs `.ci/run`, which
installs the Python packages and runs `make check`, `make mutants` (the
mutation check of `dv/mutants`) and `make formal` (the proofs of
`dv/formal`), with `make coverage` beside them on half of the cores. Coverage
fails below 90% of the lines or branches of the RTL and on a cover point that
no test hits (test plan, Coverage).

Other targets:

| Target | What it runs |
| --- | --- |
| `make study` | accuracy and gating study of the number format against the float detector, about 8 minutes |
| `make synth-units` | synthesis of the units that set the clock, each alone |
| `make synth` | synthesis of both builds whole, about 20 minutes and 9 GB each |
| `make gls` | `top_e2e_small` on the synthesized FR2 netlist from unknown values, with a reset check |
| `make pnr` | layout of the units that set the clock, each alone, with an equivalence check of each routed netlist, about two and a half hours |
| `make test-verilator` | the test list in Verilator |
| `make coverage` | line, branch and cover-point coverage of the test list in Verilator, report in `build/coverage/report.txt` |

The simulator, synthesis, layout and equivalence tools, with their versions
and the steps they run, are described in [tools/README.rst](tools/README.rst).

## Measured results

| Result | Value | Target | Make target |
| --- | --- | --- | --- |
| FR2 carrier, 792 subcarriers, 8 users at 256-QAM, 13 symbols, stride 5, antenna mode, doorbell to completion | 49,238 cycles | 52,000 | `make test` (`top_fr2_carrier`) |
| The same in beamspace mode | 49,238 cycles | 52,000 | `make test` (`top_fr2_carrier_beamspace`) |
| FR1 carrier, 3,276 subcarriers | 197,925 cycles | 212,000 | `make test` (`fr1_carrier`) |
| Basepoint unit, first H row to terms | 523 cycles | 600 (aim 500) | `make test` (`bpu_1`) |
| Tests | 92 passed, 0 failed | all pass | `make test` |
| The same tests in Verilator | 88 passed, 0 failed | all pass | `make test-verilator` |
| Line / branch coverage of the RTL, both builds, in Verilator | 98.8% / 97.8% | 90% | `make coverage` |
| Cover points of the test plan hit | 75 of 75 | all | `make coverage` |
| Mutants | 30 of 30: 28 killed, 1 proved equivalent, 1 waived | at most 2 waived | `make mutants` |
| Formal proofs | 19 passed (12 unbounded, 2 bounded, 5 covers) | all pass | `make formal` |
| Worst negative slack at 2,220 ps, ASAP7 slow corner, unplaced netlist: basepoint unit, interpolator, one equalizer lane, one FFT lane | 0 ps each (areas 64,319, 28,847, 3,028 and 2,811 um2) | 0 ps | `make synth-units` |
| Worst negative slack of the whole FR2 / FR1 build, unplaced, LLR queue in registers | 0 / 0 ps (2,757,525 / 2,485,732 cells, 470,422 / 424,119 um2) | 0 ps | `make synth SYN_MEMORY_BITS=65536` |
| FR2 netlist: `top_e2e_small` and control outputs known after reset | passed, 3,468 cycles as in RTL | pass | `make gls` |
| Layout of one equalizer lane, one FFT lane and the interpolator: setup and hold slack at both corners, DRC, routing, equivalence | all pass (worst setup slack +368 ps, worst hold slack +2.2 ps) | pass | `make pnr` |
| Layout of the basepoint unit (598,802 cells) | routed, no DRC violation, setup +352.8 / +910.7 ps and hold +32.1 / +5.8 ps at the slow / fast corner; equivalence undecided | pass | `make pnr` |
| Worst SINR difference to the float detector, 8 line-of-sight and 8 other sets, 30 dB, 8 users at 256-QAM, stride 5, antenna / beamspace mode | 0.157 / 0.238 dB | 0.3 dB | `make study` |
| The same at stride 15 | 0.258 / 0.241 dB | 0.3 dB | `make study` |
| Gating at the default thresholds (data 64, matrix 16), line-of-sight sets: worst SINR cost | 0.024 dB | 0.1 dB | `make study` |
| The same: least share of complex MACs gated | 0.2% | 40% (missed) | `make study` |

The SINR and gating figures come from the bit-accurate NumPy model of the
number format (`dv/py/lup_format.py`), which the reference model matches bit
for bit (`make test`, `model_cross`), and the RTL matches the reference model
bit for bit in every top-level test.

## Known issues

| Issue | Reason |
| --- | --- |
| Gating skips far fewer MACs than the 40% target | The line-of-sight users' beams fall between FFT bins, so each user leaks into every beam with a sidelobe amplitude that falls only as the inverse of the beam distance, and eight users leave almost no beam near the noise level. At a post-equalization SINR near 40 dB, 0.1 dB allows the gated terms about 56 dB less power than the signal, so at most 2.5% of MACs can be gated within that cost, and 40% costs 12 dB (number format specification, Accuracy). |
| The LLR queue (32 words of 1,049 bits) is held in registers | Memories over 4,096 bits belong in macros behind the RAM wrapper. Until the queue moves, `make synth` stops at the memory limit unless `SYN_MEMORY_BITS=65536` is given, and `make gls` needs the same. |
| The equivalence check of the routed basepoint unit gives no answer | It ran out of its time budget. The unit's placement, routing and timing pass. |
| Only the clock-setting units are laid out | The job engine, the DMAs, the lane feeder, the LLR unit and the top have not been through layout, so the release's `make pnr` is incomplete. |
| CI takes about an hour, above the half-hour aim | `make coverage` runs beside the other checks and sets the time. On a machine shared with other work, `make coverage JOBS=3` took 35 minutes: about 22 for the Verilator builds, led by the two top-level benches, whose main process is one function of some 250,000 lines compiled without optimization, and then 14 for the FR1 carrier. One CI run, with the carriers started after most other runs, took 57 minutes. |
| Some branches are not counted | Verilator counts no branch that ends in `return` inside a function, which accounts for 21 of the coverage misses. |
| The basepoint unit takes 523 cycles | Within the 600-cycle budget, above the aim of 500. |
| The job engine holds about 630 lines of logic | Above the guide of about 600 lines per module; the watchdog is already split out. |
| Some proofs are bounded | The write DMA's order and length proofs are bounded to 20 and 12 cycles, and the read DMA's credit proof assumes a fact that its order proof states (proofs in `dv/formal`). |

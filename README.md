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
installs the Python packages and runs `make check` and `make mutants`.

Other targets: `make mutants` (the mutation check of `dv/mutants`),
`make study` (the accuracy study of the number format, about 15 minutes),
`make synth-units` (synthesis of the units that set the clock, each alone),
`make test-verilator`, `make coverage` and `make formal`. The simulator,
synthesis and the other house tools, with their versions and the steps they
run, are described in [tools/README.rst](tools/README.rst).

## Measured results

| Result | Value | Target | Make target |
| --- | --- | --- | --- |
| FR2 carrier, 792 subcarriers, 8 users at 256-QAM, 13 symbols, stride 5, antenna mode, doorbell to completion | 49,237 cycles | 52,000 | `make test` (`top_fr2_carrier`) |
| The same in beamspace mode | 49,237 cycles | 52,000 | `make test` (`top_fr2_carrier_beamspace`) |
| FR1 carrier, 3,276 subcarriers | 197,924 cycles | 212,000 | `make test` (`fr1_carrier`) |
| Basepoint unit, first H row to terms | 523 cycles | 600 (aim 500) | `make test` (`bpu_1`) |
| Worst negative slack at 2,220 ps, ASAP7 slow corner, unplaced netlist: basepoint unit, interpolator, one equalizer lane, one FFT lane | 0 ps each (areas 64,395, 29,090, 2,900 and 2,811 um2) | 0 ps | `make synth-units` |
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
| Gating skips far fewer MACs than the 40% target | In the line-of-sight sets the users' beams fall between FFT bins, so energy leaks into every beam and few MACs have both operands small. Thresholds that gate more cost more than 0.1 dB. |
| Timing is checked on unplaced netlists only | The clock-setting units meet 2,220 ps in synthesis alone, with synthesis aimed 15% below the period; layout has not been run, so wire delays and hold are not yet known. |
| The basepoint unit takes 523 cycles | Within the 600-cycle budget, above the aim of 500. |
| Layout, full-design synthesis, equivalence checks and gate-level simulation have not been run | They belong to a release (`make pnr`, `make synth`), not to this landing. |

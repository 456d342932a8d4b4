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

## Status

The RTL of every unit is present. The two builds pass synthesis lint
(`make elab`), and slang reads them without a warning. Verilator lint
(`make lint`) does not pass yet. The only tests in the test list are those of
the common wrappers (RAM, FIFO, skid buffer, reset synchronizer). No unit test
and no top-level test runs yet.

## Features

The design provides the following. None of it is verified yet.

- 64 receive antennas, up to 8 users, 16 subcarriers per group
- four basepoint units, each a 36-PE triangular systolic array for the Gram,
  Cholesky, forward and back substitution phases
- interpolation of the LMMSE matrices and LLR terms between basepoints at
  stride 5 or 15
- max-log LLRs for QPSK, 16-QAM, 64-QAM and 256-QAM
- descriptor rings, two job slots, abort, watchdog, statistics and a
  completion ring behind APB4
- two builds with the same ports: FR2 (with the beamspace FFT and gating)
  and FR1 (without them)

## Build and test

```
make check
```

runs `lint` (Verilator and slang on both builds), `elab` (synthesis lint) and
`test` (every test of `dv/tests.mk` in the simulator). `make test` ends with
one line `N passed, N failed`, and logs go to `build/test`.
`make test-verilator` runs the same tests in Verilator. CI runs `.ci/run`,
which installs the Python packages and then runs `make check`.

The simulator, synthesis and the other house tools, with their versions and
the steps they run, are described in [tools/README.rst](tools/README.rst).

## Measured results

| Result | Value | Make target |
| --- | --- | --- |
| | | |

No figure has been measured yet. Each figure will name the make target that
produces it.

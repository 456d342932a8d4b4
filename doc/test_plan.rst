Lupine-MUD test plan
====================

The block is verified at its ports. A SystemVerilog testbench drives the APB4
register file, serves both AXI4 managers from a behavioral memory, fills the
memory with radio slots drawn by a channel plant, and compares every LLR byte,
completion entry and interrupt with the transaction-level reference model. The
reference model and the tests are written from the specification without
reference to the RTL. Floating-point checks in Python read the files the plant
and the model write.

Testbench
---------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Component
     - Function
   * - ``tb`` (``dv/tb/tb.sv``)
     - Clock, reset, the build top (``lup_fr2``, ``lup_fr1`` with the
       define ``LUP_FR1``, or ``lup_l16`` with ``LUP_L16`` as well), the
       memory model, the APB host, test selection by ``+test=NAME`` and a
       cycle watchdog. A test prints ``TEST PASSED`` only when every check
       ran and passed, and ends with a fatal error otherwise, as does an
       unknown test name. Each test is a task ``test_NAME``, started by one
       line ``LUP_TB_TEST(NAME)`` in ``tb.sv`` (see Verilator builds). The
       tests that aim at single cycles are in ``dv/tb/tb_race_tests.svh``,
       those of the handover between back-to-back jobs in
       ``dv/tb/tb_overlap_tests.svh``, those of halts in
       ``dv/tb/tb_halt_tests.svh``, those of the 16-layer build in
       ``dv/tb/tb_l16_tests.svh``, those of interference vectors in
       ``dv/tb/tb_irc_tests.svh``, those of channel sets in
       ``dv/tb/tb_cs_tests.svh`` and ``dv/tb/tb_cs_edge_tests.svh``, and
       the random test in
       ``dv/tb/tb_random_test.svh``.
   * - Port monitors
     - Record at every falling clock edge the cycle of each APB completion,
       interrupt edge, descriptor read, completion entry address and response,
       error beat and first channel-estimate read of every job, and per job
       its Y reads, its first and last LLR write address and its last LLR
       write response with the state of the write port in that cycle. They
       also check the reset rules of the ports in every test (see Bus rules
       checked). A test can reset the block without the memory, and can hold
       the AW of completion entries by keeping AWREADY low for them.
   * - ``lup_axi_mem``
     - AXI4 memory on a sparse byte image, with the 1,024-bit read port and
       the 256-bit write port. Read latency (default 200 cycles) and write
       response latency are set per test. Every ready, and every response
       valid between beats, is dropped in one cycle out of ``drop_period``
       (default 8) from a seeded generator. Error responses are injected by
       address range, optionally for the first bursts of the range only, or by
       burst count. A read burst takes the error of a range that its beats
       span, and a write burst that of a range holding a byte its strobes
       enable, as a subordinate that answers for a region would. A write burst
       with an error response writes none of its bytes. Reads can be stalled on
       the address or the data channel, writes on AW and W, and write responses
       can be held back.
   * - Shadow map
     - The write regions a job may touch (its LLR buffers and its completion
       entry). A written byte outside every region, or written twice within
       its job, is an error. After the job, every byte of its LLR buffers must
       have been written. Where the regions of two jobs overlap, a byte may be
       written once by each, and the scoreboard skips the bytes whose value
       the interface specification leaves free.
   * - ``lup_apb_host``
     - APB4 write and read tasks with ``pslverr`` capture and a check that
       every transfer completes without wait states.
   * - ``lup_plant``
     - Draws user bits, maps them to the NR constellations (3GPP TS 38.211,
       section 5.1, unit average energy), builds seeded multipath channels
       over a 64-element half-wavelength uniform linear array, adds noise and
       channel-estimation error, and writes the slot in the memory layout of
       the interface specification. For a job with interference vectors it
       adds the interferers of a second cell and writes their channel
       estimates as the vectors. A moving channel has a Doppler shift per
       path, and a job with channel sets gets the estimates of each set.
   * - ``lup_scoreboard``
     - Runs the reference model on each job when it is submitted, then checks
       the completion entry, every LLR byte, the statistics, the write
       coverage of the buffers and the hard-decision bit error rate against
       the plant's bits.
   * - ``tb_selftest``
     - Checks the memory model, the shadow map, the descriptor packing, the
       constellation mapping, the plant levels and the scoreboard without the
       block. The scoreboard is fed a correct job and a corrupted one.
   * - ``tb_accuracy``
     - Draws one seeded slot (``+set=N``, ``+los=0|1``, ``+stride``,
       ``+mode``) and runs the reference model on it, without the block, for
       the accuracy check in Python.

Plant levels
~~~~~~~~~~~~

Each user's antenna-domain channel has an average entry power of 2^-12 of full
scale before a per-user gain drawn uniformly within plus or minus 3 dB. A line
of sight channel has one dominant path and two paths at most 13 dB below it.
A non-line-of-sight channel has six paths with random angles within 60
degrees of broadside, exponentially decaying powers and delays up to three
times the delay spread (30 ns for FR2 at 120 kHz spacing, 100 ns for FR1 at
30 kHz). The SNR is the nominal per-user received power per antenna (2^-12)
over the noise variance per antenna, and the descriptor's noise variance is
``round(N0 * 2^30)``. The channel-estimation error is complex Gaussian at the
same SNR unless a test sets another. Samples are rounded and saturated to
16 bits, and the plant counts its own saturations.

A job with K interference vectors gets K interferers of a second cell. Each
has a channel of its own, drawn like a user's (line of sight or six paths),
is received at a stated power relative to the nominal user power (0 dB
unless a test sets another, with no per-interferer spread) and sends random
symbols of a stated order (256-QAM unless a test sets another). Its signal
is added to the received vectors, and its channel estimate, with the users'
estimation error, is written as column U + j of every basepoint. The
interferers draw from a generator of their own, seeded from the slot's seed,
so a slot has the same users, symbols, estimation error and noise with or
without them, and a job with K = 0 draws the slot of a plant without
interferers. A test can give interferer 0 the channel of a user,
so that with exact estimates its vector equals that user's estimate, or can
write one vector as zeros while its interferer still transmits.

A moving channel gives every path of a user or interferer a Doppler shift of
f_max cos(phi), with phi drawn per path from a generator of the source's own.
Data symbol s sees the channel at time s x T, where T = (2048 + 144) / (2048
x spacing) is the OFDM symbol with the normal cyclic prefix (8.92 us at 120
kHz, 35.68 us at 30 kHz). Data symbols are taken as consecutive OFDM symbols,
so the reference-signal symbols between them and the longer first symbol of
each half-subframe are left out. The channel is held constant within a
symbol, so the plant models no inter-carrier interference. f_max is 0 unless
a test sets it, and a static channel gives the slot of a plant without
Doppler.

For a job with channel sets, set d's estimates are the channel at the middle
data symbol of the set (the lower one for an even count), with the
estimation error drawn per set. The first set draws its error from the
slot's generator in the order of a one-set job, and the later sets from
generators of their own, so the received vectors and the first set's
estimates do not depend on the set count. A descriptor's starts at or above
S and its reserved bits add no set, as in the descriptor check. A test can
keep a shared beam's users apart by their own Doppler shifts, so that their
channels are equal at data symbol 0 alone.

Priors
~~~~~~

For a job with soft input the plant draws the prior of every bit of the
slot from the consistent Gaussian model at a stated mutual information
``I_A`` per bit. A prior in nats is ``(1 - 2b) sigma^2 / 2 + sigma g``, with
``b`` the transmitted bit and ``g`` a standard Gaussian draw, and is written
as the byte ``clamp(floor(4 L + 0.5), -128, 127)`` in units of 1/4 nat.
``sigma`` is the inverse of the J-function in its usual approximation::

   J(sigma)    = (1 - 2^(-H1 sigma^(2 H2)))^H3
   J^-1(I_A)   = (-log2(1 - I_A^(1 / H3)) / H1)^(1 / (2 H2))

with ``H1`` = 0.3073, ``H2`` = 0.8935 and ``H3`` = 1.1064. ``I_A`` of 0 gives
zero priors and ``I_A`` of 1 gives 127 for a 0 bit and -128 for a 1 bit,
both without a draw.

The priors draw from a generator of their own, the plant's generator seeded
with the slot's seed XOR 0xa54f_f53a_5f1d_36f1, so a slot has the same
channels, symbols, estimates and noise with or without soft input. Each
Gaussian draw takes two uniform draws as the plant's ``gauss`` does
(``sqrt(-2 ln u1) cos(2 pi u2)``), and the draws run over users, data
symbols, subcarriers and bits in this order. The priors of a slot therefore
depend on its seed, ``I_A`` and its bits alone, and ``dv/py/lup_priors.py``
draws the same bytes from the seed and ``bits.txt``.

The precision of user u is ``r[u] = clamp(floor(256 / v[u] + 0.5), 256,
65535)``, and 65,535 when ``v[u]`` is zero. ``v[u]`` is the mean over the
job's symbols and subcarriers of the variance of user u's unit-energy symbol
given its prior bytes, in floating point, with each bit's sign ``1 - 2b``
taken as independent with mean ``tanh(byte / 8)``. The priors and the header
are written in the prior layout of the interface specification, Soft input,
with ``r[u]`` = 0 for the user slots from U on.

Plant files
~~~~~~~~~~~

With ``+dump=DIR/`` (the folder must exist) the first job of a test, or job
N with ``+dump_job=N`` (counted from 1 in the order the test builds them),
writes text files for the Python checks. Each line starts with its indices.

.. list-table::
   :header-rows: 1

   * - File
     - Line
   * - ``meta.txt``
     - one ``key value`` pair (geometry, noise variance, Q and gain per user)
   * - ``h_true.txt``
     - data symbol, subcarrier, column, 64 complex true channel values
       (users, then interferers at their received level). A static channel
       is written for symbol 0 alone and holds for every symbol
   * - ``h_est.txt``
     - channel set, basepoint, column, 64 complex estimates and interference
       vectors as written to memory (integers)
   * - ``y.txt``
     - symbol, subcarrier, 64 complex received samples (integers)
   * - ``x.txt``, ``bits.txt``
     - user, symbol, subcarrier, then the symbol or its Q bits
   * - ``z_model_J.txt``, ``llr_model_J.txt``
     - user, symbol, subcarrier, then the model's unbiased estimate or its
       LLRs for job J

Columns U to C-1 of ``h_true.txt`` and ``h_est.txt``, and the keys
``interferers``, ``interferer_qm``, ``interferer_level_db`` and
``interferer_gainJ`` of ``meta.txt``, are written only for a job with
interference vectors. ``meta.txt`` gives ``doppler_hz``, the symbol duration
``symbol_s``, the set count ``sets`` and, per set d, its first symbol
``set_firstD`` and the symbol of its estimate ``set_middleD``.

Python checks
~~~~~~~~~~~~~

``dv/py/lmmse_sinr.py`` is a floating-point LMMSE detector with the block's
basepoints, linear interpolation of the matrix and the bias between them, and
held values past the last basepoint of a partial group. Each group-segment
has the matrices of its own channel set, and each symbol's analytic SINR is
taken on the true channel of that symbol. It reports each
user's post-equalization SINR, analytic from the true channel and measured
from the unbiased estimates. Given ``--model-z`` it fails when the model's
measured SINR of any user differs from the floating-point one by more than
0.3 dB. With ``--bit-errors`` it also counts each user's hard-decision bit
errors of both detectors against the plant's bits, and gives the gain of the
unbiased estimate on the true channel at every subcarrier with an error.

``dv/py/check_nr_mapping.py`` checks against py3gpp 0.6.0 that the plant's
symbols equal ``nrSymbolModulate`` of their bits, that the LLR rule of the
number format specification gives every constellation point the sign of its
own bits (positive for a 0 bit, bit 2k on I and bit 2k+1 on Q), and that its
sign agrees with the exact max-log LLR over py3gpp's constellation and with
``nrSymbolDemodulate``. py3gpp 0.6.0 demodulates only QPSK and 16-QAM, so 64-
and 256-QAM are checked against the max-log LLR alone. Given the model's files,
it also checks that every model LLR of magnitude 2 or more has the max-log sign
of the model's own estimate.

Tests
-----

Every test below is in ``dv/tests.mk`` and runs in ``make test``. A top-level
test runs in the FR2 build from ``dv/tb/tb_fr2.f`` (name ``top_...``), in
the FR1 build from ``dv/tb/tb_fr1.f`` (name ``fr1_...``) or in the 16-layer
build from ``dv/tb/tb_l16.f`` (name ``l16_...``, see 16-layer build), with
``+test=NAME``.
The status is that of seed 1 on the current sources. Tests from
``reset_sweep`` on start from a random initial state of ``lup_top``.

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - Test
     - Stimulus and checks
     - Status
   * - ``e2e_small``
     - antenna mode, stride 5, 60 subcarriers (last group 12 lanes), 2
       symbols, 8 users at QPSK to 256-QAM, unaligned LLR buffers, 10 dB SNR so
       that most LLRs stay below saturation, LLRs bit-exact
     - passing in both builds
   * - ``fr2_carrier``
     - 792 subcarriers, 8 users at 256-QAM, 13 symbols, stride 5, 200-cycle
       read latency, one ready cycle in eight dropped; prints the cycles from
       the doorbell write to the completion interrupt and fails above 52,000;
       ``+mode=1`` runs it in beamspace mode (``top_fr2_carrier_beamspace``)
     - passing in both modes, cycles in the README (Measured results)
   * - ``fr1_carrier``
     - FR1 build, 3,276 subcarriers, 8 users at 256-QAM, 13 symbols; fails
       above 212,000 cycles
     - passing, cycles in the README (Measured results)
   * - ``one_rb``
     - one resource block, one user, one symbol; in the FR2 build from a
       random initial state of ``lup_top``
     - passing in both builds
   * - ``stride15_idle``
     - stride 15 from idle, antenna mode then beamspace mode (a descriptor
       error in the FR1 build)
     - passing in both builds
   * - ``beamspace_small``
     - beamspace mode, line of sight, 6 users, 36 subcarriers (last group 4
       lanes)
     - passing
   * - ``gating``
     - nonzero gating thresholds, gated count against the model
     - passing in both builds
   * - ``two_jobs``
     - stride 5 then stride 15 back to back, 300-cycle write responses, one
       ready in three dropped, from a random initial state
     - passing
   * - ``rank_deficient``
     - two users on one beam, zero noise variance, exact estimates, floored
       pivots against the model
     - passing
   * - ``desc_errors``
     - one descriptor failing each check 0x01 to 0x0C, then a good job; all
       complete in order
     - passing in both builds
   * - ``read_error``
     - read error on symbol 6 of group 1 of a 13-symbol job while the next
       job prefetches
     - passing
   * - ``write_error``
     - error response to one LLR write, then a good job
     - passing
   * - ``abort``
     - abort during the first channel-estimate reads, halt state, restart
     - passing
   * - ``reset_traffic``
     - reset of block and memory with bursts open, APB access right after
       release, ring state after reset, a new job
     - passing
   * - ``cq_full``
     - completion ring full for four watchdog limits, then freed
     - passing
   * - ``wdog_stall``
     - read data stalled until the watchdog expires, then resumed; timeout
       status, halt, restart
     - passing
   * - ``regs``
     - reset values, ``BUILD`` against the interface specification (bit 3,
       IRC, set), unmapped addresses, read-only and reserved bits, byte
       strobes, locked registers, abort while idle; also in the FR1 build
       (``fr1_regs``)
     - passing in both builds
   * - ``reset_sweep``
     - 24 resets, asserted between clock edges: of the block alone while idle
       with every register away from its reset value, and of block and memory
       with bursts open. An APB read or write is placed with its access phase
       from 3 cycles before to 2 cycles after the first cycle out of reset
       (the cycle RREADY rises) and must complete in the later of the two.
       Ports are checked right after the assertion, every register reads its
       reset value, and a job runs after the last reset
     - passing in both builds
   * - ``reset_hole``
     - APB transfers set up in reset, with the block alone reset while idle.
       A read of the hole at 0x05C, a write of all ones to it and reads of
       ``ID`` and ``BUILD`` are each set up in one cycle from the last before
       rst_ni rises to the first out of reset, and held in the access phase
       until PREADY, which must come in the later of the access cycle and the
       first cycle out of reset, three cycles after the cycle in which rst_ni
       rises. The hole must give PSLVERR and zero data and leave every
       register at its reset value, and ``ID`` and ``BUILD`` must give their
       values without PSLVERR. A job runs after the last reset
     - passing in the FR2, FR1 and 16-layer builds
   * - ``w1c_race``
     - irq one cycle after IRQ_STATUS and IRQ_ENABLE change; a W1C write of
       DONE swept over 8 cycles around the cycle DONE is set (taken from the
       rise of irq), with the write before, in and after that cycle
     - passing in both builds
   * - ``ring_full``
     - all 64 descriptors written and the tail put on the head (nothing
       fetched), then 63 (a full ring) and the last one with both indices
       wrapping; then 100 jobs with software refilling the ring to 63 entries
       whenever it looks
     - passing in both builds
   * - ``abort_idle``
     - abort without its byte strobe; aborts while enabled and idle, with
       both CTRL bits, while disabled with descriptors waiting and while a
       descriptor is being fetched (no entry, SQ_HEAD stays, the descriptor
       is fetched again after the restart); both CTRL bits during a job
     - passing in both builds
   * - ``abort_cpl``
     - a short job and a long one; abort while the short job's entry AW is
       held, while its response is held, and swept over 5 cycles around the
       cycle the response returns. The entry keeps status OK and exact LLRs,
       the long job is aborted, STOPPING is set and ENABLE = 1 is ignored
       while stopping
     - passing in both builds
   * - ``cpl_write_error``
     - error response to the first completion entry while the second job
       runs: ENABLE clears, CQ_TAIL, DONE and the last-job registers hold
       until the second entry takes ring index 0 with sequence 1; halt cause
       3; the first job's LLRs are still checked
     - passing in both builds
   * - ``cpl_error_fetch``
     - error response to the first completion entry while the next
       descriptor's read data is held: ENABLE clears, the descriptor is
       dropped with SQ_HEAD on it, no entry is written for it, CQ_TAIL holds,
       halt cause 3 with only IRQ_STATUS.HALT; the restart fetches it again
       and its entry takes ring index 0 with sequence 1
     - passing in the FR2, FR1 and 16-layer builds
   * - ``wdog_drop``
     - watchdog expiry (limit 400) while the next descriptor's read data is
       held, then, with the watchdog off, a job whose write responses are held
       and a limit of 1 written before the next doorbell, so that the
       watchdog's interrupt rises at most 8 cycles after that descriptor's last
       beat and before any read of its job. In both parts the descriptor is
       dropped with SQ_HEAD on it and no entry, the running job completes with
       status 0x05, halt cause 4 with IRQ_STATUS.WDOG and HALT, and the restart
       fetches the descriptor once more and runs it against the model
       (``+wdog_check_limit=N`` sets the second limit)
     - passing in the FR2, FR1 and 16-layer builds
   * - ``abort_idle_status``
     - an abort (``CTRL`` = 0x2) of an idle engine with its access phase in
       cycle a, then back-to-back STATUS reads set up from cycle a+1 and, in a
       second round, from a+2, so that the reads of both cover every cycle
       from a+1 to a+16. Every read must give 0x8 (HALTED, STOPPING never
       set), with HALT_CAUSE 1, IRQ_STATUS 0, irq low, SQ_HEAD, CQ_TAIL and
       the last-job registers unchanged, and no descriptor read or entry
       write. Run out of reset and after a completed job, each with ENABLE
       set and clear
     - passing in the FR2, FR1 and 16-layer builds
   * - ``desc_read_error``
     - error response to the second descriptor while the first job runs: the
       first completes, SQ_HEAD stays on the failing entry, halt cause 2, and
       the restart fetches it again
     - passing in both builds
   * - ``wdog_limits``
     - expiry between the limit after the last R beat and the limit plus 6
       cycles after the first data read; ENABLE = 1 ignored while hung; an
       abort while hung keeps halt cause 4 and status timeout; a larger limit
       written while the count runs takes effect only at the next restart; a
       limit of 0 disables the watchdog, and a nonzero limit written after it
       must wait for the next restart
     - passing in both builds
   * - ``stride_backpressure``
     - four back-to-back jobs at strides 5, 15, 5, 15 (the second in
       beamspace mode in the FR2 build); from the first H read of each next
       job, while the job before it still writes, AW and W are stalled 300
       cycles in every 360, six times
     - passing in both builds
   * - ``overlap_halves``
     - three back-to-back jobs: 13 symbols at stride 5 in antenna mode, 13
       symbols at stride 15 in beamspace mode (antenna mode in the FR1
       build), then 2 symbols at stride 5, so that each next job's first
       matrices are built while the last group of the job before is
       equalized and one unit's two halves hold different jobs. From the
       port events, each next job's first H read must precede the first Y
       read of the last group before it, and its first LLR write must follow
       the last write of the job before within the 600-cycle build budget
     - passing in both builds
   * - ``cpl_backpressure``
     - two jobs of 13 symbols with 400-cycle write responses; AW and W are
       held for 600 cycles from 16 cycles after the second job's first LLR
       write, so that the first job's completion entry waits for the write
       port behind the second job's chunks. The first job's last LLR
       response must return while the port is held with an AW of the second
       job waiting
     - passing in both builds
   * - ``aw_waits_w``
     - two jobs (4 users over 36 subcarriers at stride 5, then 2 users over
       48 subcarriers at stride 15) with a memory that raises AWREADY only in
       the cycle after it sees WVALID and takes W beats ahead of their AW.
       Both jobs must complete with their LLRs and entries exact within the
       cycle limit of 60,000 (``+timeout``)
     - passing in the FR2 build
   * - ``read_error_prefetch``
     - read error on symbol 6 of the last group of a 13-symbol job, after
       the next job's first H read (checked from the port events)
     - passing
   * - ``fft_full_scale``
     - beamspace mode, line of sight, input 24 dB above the nominal level; the
       model counts FFT saturations (667), and the completion must match
     - passing
   * - ``llr_overlap_jobs``
     - the LLR buffer of one job overlaps that of the job before; all other
       bytes exact
     - passing
   * - ``desc_bounds``
     - 31 descriptors at the limits of the checks: several failing checks at
       once, largest and smallest values, regions ending on the last byte below
       2^48 and one byte beyond, unaligned and adjacent LLR buffers, inactive
       users' fields, every reserved field, and 8 - U interference vectors. A
       passing case carries a nonzero reserved byte and must report 0x0C
     - passing in both builds
   * - ``write_error_all``
     - error response to one LLR write; the job still writes every byte of its
       buffers, and every byte outside the failed burst equals the model
     - passing
   * - ``write_error_bursts``
     - seven back-to-back jobs of 2 users at 16-QAM and 64-QAM, four of them
       with 2 symbols of 24 subcarriers (8 chunks) and an error response to one
       LLR chunk: the first chunk of a job, a middle one (group 0, symbol 1,
       user 1), the last one, and the first one of the next job in the other
       slot. The other three jobs have 1 symbol of 12 subcarriers. Write
       responses are held from the AW of the last-chunk error until the next
       job's failing AW is accepted, for at most 4,000 cycles, so that both
       slots hold an error at once. Without the hold, the next job's error
       response in the FR1 build comes after the entry of the job before it.
       The test fails unless every error job gets exactly one error response,
       on the burst of its chosen chunk at that place in the job's AW order,
       and the next job's error response comes before the entry of the job with
       the last-chunk error. Error jobs must complete with 0x03 and the model's
       LLRs and statistics outside the failed chunk, the other jobs exactly
     - passing in the FR2, FR1 and 16-layer builds
   * - ``regs_running``
     - address bits 1:0 and PPROT ignored; writes to unmapped and read-only
       addresses change no register; strobes of the W1C and ENABLE bits;
       locked and repositioning registers written while busy with ENABLE
       clear; ENABLE cleared in flight (started jobs finish, nothing more is
       fetched, no halt); the last-job registers read between two reads of
       LAST_SEQUENCE
     - passing in both builds
   * - ``ring_base_enable``
     - ``SQ_BASE`` and ``CQ_BASE`` and then ``CTRL.ENABLE`` written in
       back-to-back APB transfers, each setup phase in the cycle after the
       previous access, with a descriptor waiting; the first read after the
       enable must be the descriptor at the new ``SQ_BASE``, and the
       completion entry must go to the new ``CQ_BASE``. The old bases differ
       from the new ones in both halves. A second round after an idle abort
       writes ``CQ_BASE`` last (``top_``, ``fr1_``, ``l16_ring_base_enable``)
     - passing in every build, the first read 3 cycles after the enable write
   * - ``regs_fields``
     - every writable register written with each of the 16 strobe patterns
       and two data patterns while disabled and idle, then the locked
       registers (``SQ_BASE``, ``CQ_BASE``, ``SQ_HEAD``, ``CQ_TAIL``) while
       enabled with an empty ring and again after an idle abort; reserved
       bits of ``CTRL`` and ``IRQ_STATUS``; ``STATUS.CQ_FULL`` for all 64
       heads with ``CQ_TAIL`` at 0, 1, 62 and 63; a read and an all-ones
       write of each of the 1,001 word addresses from 0x05C to 0xFFC (with
       address bits 1:0 varied) must give PSLVERR and zero data and change
       no register; a job from the bases written last
     - passing in the FR2, FR1 and 16-layer builds
   * - ``cpl_reg_timing``
     - descriptor-error jobs with both rings placed at 60 so that they
       wrap. With the entry's B handshake in cycle c, ``CQ_TAIL``,
       ``IRQ_STATUS``, ``LAST_STATUS``, ``LAST_SEQUENCE`` and both cookie
       registers are each read back to back across the change, set up once
       in c+2 and once in c+3, and must give the old value before c+3 and
       the new one from c+3; irq must rise in c+4. ``LAST_SATURATIONS`` is
       read the same way across jobs with data, each after a descriptor
       error that reports none, against the model's count
     - passing in the FR2, FR1 and 16-layer builds
   * - ``sq_head_timing``
     - failing and passing descriptors with the ring wrapping from 63 to
       0. With the descriptor's last R beat in cycle r, ``SQ_HEAD`` is read
       back to back across r+40 (r+132 in the 16-layer build), set up once
       in the cycle before and once in that cycle, and must give the next
       index from that cycle on
     - passing in the FR2, FR1 and 16-layer builds
   * - ``irq_bits``
     - ``IRQ_STATUS`` = 0x7 built with ``IRQ_ENABLE`` clear (a watchdog
       expiry on a held descriptor, the halt, then the dropped descriptor's
       completion) and irq low throughout; 16 ``IRQ_ENABLE`` writes with irq
       checked in the two cycles after each; W1C of each bit under masks
       that hide and show it; writes of zeros, reserved bits and a clear
       bit set nothing
     - passing in the FR2, FR1 and 16-layer builds
   * - ``w1c_halt_race``
     - a descriptor that fails on every fetch, restarted eight times; a W1C
       of ``IRQ_STATUS.HALT`` swept over 7 cycles around the cycle the halt
       sets it, before, in and after that cycle
     - passing in the FR2, FR1 and 16-layer builds
   * - ``halt_cause_order``
     - an abort with a descriptor fetch held whose beat then fails, and an
       abort with a completion entry held whose write then fails (both
       HALT_CAUSE 1, no ``IRQ_STATUS.HALT``, ``SQ_HEAD`` or ``CQ_TAIL``
       held); a descriptor read error and a completion write error each
       followed by an abort while the other job runs (HALT_CAUSE 2 and 3
       kept, ``IRQ_STATUS.HALT`` set, the running job completes with status
       0x04, STOPPING set while it drains)
     - passing in the FR2, FR1 and 16-layer builds
   * - ``ctrl_timing``
     - ``CTRL`` writes each followed by back-to-back ``STATUS`` reads from
       the next cycle: ``ENABLE`` set and cleared while idle, ``ENABLE``
       set on a halted engine, ``ENABLE`` cleared in a job (the job
       finishes, no halt) and an abort in a job (STOPPING from the next
       cycle until HALTED)
     - passing in the FR2, FR1 and 16-layer builds
   * - ``doorbell_race``
     - ``CTRL.ENABLE`` cleared, and in a second sweep an abort written,
       from 2 to 9 cycles after a doorbell and around the descriptor's last
       beat and the end of its checks. A fetch begun when ENABLE clears must
       start its job and no later fetch may begin. After an abort, a fetch
       still waiting for data must show STOPPING, a descriptor without a
       slot is dropped with ``SQ_HEAD`` on it and no entry and runs after
       the restart, and one holding a slot writes its entry; HALT_CAUSE 1
       and no ``IRQ_STATUS.HALT``
     - passing in the FR2, FR1 and 16-layer builds
   * - ``halt_cause_race``
     - an abort written in each cycle from 2 before to 2 after the cycle in
       which a completion write error, a descriptor read error and a
       watchdog expiry arise (interface specification, HALT_CAUSE), with a
       job in the other slot that keeps the halt going, and in the 16-layer
       build a descriptor failing on its second beat alone from 1 before to
       1 after. ``HALT_CAUSE`` is read in every cycle around each error
       alone, from 1 after an abort of the halted engine. For the two errors
       ``STATUS`` is read in every cycle around the end of the halt and an
       abort is swept from the error's cycle to 1 after the end. Each round
       checks ``HALT_CAUSE``, ``IRQ_STATUS``, ``STATUS``, ``SQ_HEAD``,
       ``CQ_TAIL``, ``LAST_STATUS``, ``LAST_SEQUENCE`` and every completion
       entry against the rule, and ``HALT_CAUSE`` and ``STATUS`` in the reads
       after each abort. The expiry falls in the cycle that the job's
       descriptor beat gives (r + limit + 41, r + limit + 133 in the 16-layer
       build), because the job's data is held from its first read, and irq
       must rise two cycles after it
     - passing in the FR2, FR1 and 16-layer builds
   * - ``wdog_rule``
     - every case of the watchdog rule (interface specification, Watchdog),
       with each expiry cycle e taken from the handshakes and register
       writes at the ports, and irq (``IRQ_ENABLE`` = 0x4) rising in e+2. A
       descriptor fetch held from the ``SQ_TAIL`` or ``CTRL`` write that
       allows it (access cycle w, e = w + limit + 3) with limits 1, 2, 3, 40
       and 65,537: ``IRQ_STATUS``, ``CTRL``, ``STATUS`` and ``HALT_CAUSE``
       each read in every cycle from e-4 to e+5 (every other cycle for
       65,537), ``STATUS`` read around the end of the halt two cycles after
       the last beat, then ``HALT_CAUSE`` 4, ``IRQ_STATUS`` 0x6, ``SQ_HEAD``
       kept and no entry; a descriptor read error from e-2 to e+2 (in the
       16-layer build failing the first beat with the second held, and
       failing the second). A job whose data is held from its descriptor's
       last beat (limits 1, 2, 40 and 1,000), with an abort from e-2 to e+2
       and ``STATUS`` read after it, a data read error from e-3 to e, and an
       end of the halt h (the entry's B handshake + 3) with ``CTRL.ENABLE`` =
       1 written from h-2 to h+1 and ``STATUS``, ``CQ_TAIL`` and
       ``IRQ_STATUS`` read in every cycle from h-4 to h+3, irq
       (``IRQ_ENABLE`` = 0x2) rising in h+2. A job whose LLR responses are
       held and set e: its last response from e-4 to e-1 beside a younger
       job on held reads, a limit of 20 written from 1 before to 2 after a
       response, a limit of 0 from e-3 to e-1, a descriptor read error from
       e-2 to e+2, and a completion write error on its entry from e-2 to e+2
       while the younger job waits. Every entry is checked against the model
       or the status that the rule gives, and ``HALT_CAUSE``,
       ``IRQ_STATUS`` and ``SQ_HEAD`` after each halt
     - passing in the FR2, FR1 and 16-layer builds in the simulator, and in
       Verilator from a random start in the FR2 and FR1 builds. The 16-layer
       run in Verilator has not been made, so it is a known issue (README,
       Known issues)
   * - ``cq_full_race``
     - descriptor-error jobs, each with ``CQ_HEAD`` written to ``CQ_TAIL`` + 1
       (a full ring) with its access phase swept from 4 cycles before to 3
       cycles after the cycle the entry's AW would come. An AW may begin no
       later than the cycle after the write's access phase. A later entry
       must wait with ``CQ_FULL``, BUSY and one slot in ``STATUS`` and
       ``CQ_TAIL`` held, and is written once ``CQ_HEAD`` frees the ring
     - passing in the FR2, FR1 and 16-layer builds
   * - ``cq_hold_wdog``
     - ``WDOG_LIMIT`` of 60 and descriptor-error jobs, each with ``CQ_HEAD``
       written to ``CQ_TAIL`` + 1 with its access phase swept from 6 cycles
       before to 2 cycles after the cycle the entry's AW would come. An entry
       that is not written must wait 2,400 cycles (40 limits) with no
       interrupt, ``IRQ_STATUS`` and ``HALT_CAUSE`` 0, ``CQ_FULL``, BUSY,
       ``ENABLED`` and one slot in ``STATUS`` and neither HUNG nor STOPPING.
       Once a ``CQ_HEAD`` write frees the ring, its AW must follow, the
       interrupt must rise with only ``IRQ_STATUS.DONE``, ``CQ_TAIL`` must
       advance by one and the entry must match the model. Each step is
       classed by the delay from the freeing write's access cycle to the AW:
       at most 2 cycles for an entry held at the write side, and more for
       one the job engine had not yet composed. The sweep must reach all
       three cases (held in the job engine, held at the write side,
       written) in that order. Then an entry is held at the write side
       behind a chunk of a younger job. N is the number of write bursts that
       may be outstanding (32, and 64 in the 16-layer build). The younger job
       has one user, 13 symbols and 96 subcarriers, so each of its 78 Y
       segments gives one chunk. The memory returns the Y data of its first
       N + 1 segments only and holds every write response, and the ring is
       full from the start. The older job's responses are then returned,
       after which the younger job's chunks 0 to N - 1 must be on the bus
       in order and no entry AW may come. ``CQ_HEAD`` gives the ring room
       for 16 cycles, so that the older job's entry reaches the write DMA
       behind chunk N, and fills it again before a burst is free. All
       responses and Y data are then returned, and until the freeing write,
       16 frames and 40 limits after the younger job's last read, no AW
       other than one of chunk N may come. The checks of the sweep apply, with two slots in
       ``STATUS``. The watchdog is off again before the freeing write,
       because the younger job's frames then come 64 cycles apart. The
       entry's AW must come at most 2 cycles after the freeing write, and
       the chunks that waited behind it must follow in order, within 4
       cycles each. The idle state is checked at the end
     - passing in the FR2, FR1 and 16-layer builds, 3 steps held in the job
       engine (AW 4 cycles after the freeing write), 2 held at the write
       side (2 cycles) and 4 written, and chunk N written once during the
       hold
   * - ``status_fields``
     - ``STATUS`` read back to back while two jobs overlap, while an abort
       drains two jobs and while the watchdog holds two jobs hung. Every
       read must have its reserved bits clear, ``SLOTS`` at most 2, BUSY
       with any slot in use, BUSY and ``ENABLED`` clear with STOPPING or
       HUNG, and nothing but HALTED with HALTED. ``SLOTS`` must read both 1
       and 2 with two jobs
     - passing in the FR2, FR1 and 16-layer builds
   * - ``enable_at_halt``
     - a job aborted 200 cycles after its doorbell, 13 times. The first
       round finds from back-to-back ``STATUS`` reads the last cycle read
       STOPPING and the first read HALTED. The others write
       ``CTRL.ENABLE`` = 1 in each cycle from 6 before to 5 after that
       point, followed by back-to-back ``STATUS`` reads checked as in
       ``status_fields``. A write while STOPPING must be ignored and leave
       the engine halted, and a write once HALTED must restart it, with
       HALT_CAUSE 1 and the aborted entry either way
     - passing in the FR2, FR1 and 16-layer builds
   * - ``random``
     - constrained-random jobs, bus behavior, register traffic and faults
       drawn from the seed, see Random test; seeds 1 to 10 in each build
       (``top_fr2_random_N``, ``fr1_random_N``), 9 and 10 with a job of
       3,300 subcarriers and a forced reset; seeds 11 and 12 with
       interference vectors (see Interference-rejection combining)
     - passing in both builds

Unit and model tests
~~~~~~~~~~~~~~~~~~~~

Each unit bench drives one unit at its ports, and most first seeds start
the unit from a random state. Expected values come from the reference model
or, for the wrappers and data movers, from a scoreboard that the bench keeps
from the data and addresses it staged. The benches of the 16-layer build are
listed under 16-layer build.

.. list-table::
   :header-rows: 1
   :widths: 28 56 16

   * - Test
     - Stimulus and checks
     - Status
   * - ``common_fifo_1``, ``common_fifo_2``, ``common_skid_1``,
       ``common_skid_2``
     - the FIFO and the skid buffer against a scoreboard at random rates and
       at full rate on both sides, with flushes of the FIFO
     - passing
   * - ``common_ram_sp``
     - the single-port RAM wrapper in each shape it maps to (flops, a
       shallow macro row, a part-used macro, deep macros side by side, two
       deep banks); read data held until the next read
     - passing
   * - ``common_rst_sync``
     - the reset synchronizer with its input asserted and released anywhere
       in the cycle
     - passing
   * - ``rd_dma_1``, ``rd_dma_2``, ``rd_dma_exokay``
     - segments and staged data against the memory layout: a single job,
       back-to-back jobs with prefetch, read errors in the last group and
       in a prefetch, aborts, a slow memory, random jobs and jobs with
       interference vectors; H segments addressed on the read port and not
       yet taken by the lane feeder never above the read DMA's segment limit
       (architecture specification, Segment streams and staging), and a job
       of one user with 13 sets, whose segments the lane feeder holds back,
       reaching that limit with most of the H ring free;
       ``rd_dma_exokay`` see Corner cases
     - passing
   * - ``lane_feeder_1``, ``lane_feeder_2``
     - lane and H frames against the staged data, the halves and credit
       rules, kills and read errors; every H ring return equal to the words
       of the oldest H segment taken, the H segments taken and not returned
       never above the lane feeder's limit (architecture specification,
       Segment streams and staging), and that limit reached
     - passing
   * - ``wr_dma_1``, ``wr_dma_2``
     - every byte and strobe of the LLR chunks and completion entries,
       unaligned starts, 4 KB splits, write errors and kills. The
       subordinate takes W beats ahead of their AW, and the test fails when
       none was taken so
     - passing
   * - ``wr_dma_hold``
     - ``cpl_hold`` raised in the cycle after an entry is taken, for 400 and
       1,500 cycles, while the chunks of a large job in the other slot queue
       behind it. Neither an AW nor a W beat of the entry may appear while it
       is held, and ``act_o`` must be high in every held cycle without a
       pending AW. The
       chunks must be written in order, none taken after the entry may be
       written ahead of it, and some taken before ``cpl_hold`` fell must be
       written after it. A third entry is held once its AW waits on the bus
       with AWREADY low, and that AW must stay unchanged until it is taken
       while ``cpl_hold`` is still high. Every AW of the bench must stay
       unchanged until AWREADY
     - passing
   * - ``wr_dma_aw_waits_w``
     - eight jobs with buffers near 4 KB boundaries, against a
       subordinate that raises AWREADY only in the cycle after it sees AWVALID
       and WVALID together, and WREADY only once it holds an AW whose beats
       are still due. Every byte and strobe is checked as in ``wr_dma_1``,
       and the bench fails when an AW waits 2,000 cycles with no AW or W
       transfer
     - passing
   * - ``job_engine_1``, ``job_engine_2``, ``job_engine_fr1``
     - registers, descriptor fetches and checks, completion entries field
       by field, fetch and completion errors, in the FR2 build and in the
       FR1 build (``BUILD``, beamspace mode refused); the cycles from every
       checked descriptor's last beat to the advance of ``SQ_HEAD`` and to
       ``job_start`` against the check time of the architecture
       specification (Jobs and slots), over passed and failed descriptors,
       and from a soft-input job's header beat to its ``job_start`` against
       the 12 and 20 cycles of the architecture specification (Soft input);
       an abort of an idle engine read back to back, a watchdog expiry in
       the cycle after the last write response, STOPPING and HUNG only with
       BUSY in every cycle, and reads and writes of holes and registers set
       up in reset; ``HALT_CAUSE`` in every cycle against a model of the
       rule of the interface specification (HALT_CAUSE). An abort is swept
       from 2 cycles before to 3 after a descriptor read error and a
       completion write error, with the other slot idle or running a job
       that keeps the halt going. The watchdog rule is swept as well: the
       expiry cycle from a job's start for limits 1, 2, 3, 7, 40, 65,535,
       65,536 and 65,537, and for the limits below 1,000 from a held fetch
       and from a pulse on each activity input whose restart falls in the
       cycle before the expiry or in it; a limit written from 1 cycle before to 2 after a
       restart and a limit of 0 from 3 to 1 cycles before the expiry; an
       abort from 2 cycles before to 2 after the expiry; the end of the
       halt with ``CTRL.ENABLE`` = 1 written from 2 cycles before it to 1
       after; a descriptor read error and a completion write error from 2
       cycles before to 2 after the expiry, alone and beside a stalled job;
       and a job finishing and a read error from 1 cycle before to 1 after
       it beside a stalled job. At the engine's ports a
       descriptor read error arises in the cycle of its beat and a completion
       write error in the cycle of its response, because the read DMA
       registers the R beat once and the write DMA the B response twice.
       Every abort must fall in its cycle, and the sweeps must hit an abort
       one cycle first, one in the same cycle, one later in the halt, one in
       the cycle in which the halt ends and an error in the cycle of an
       expiry
     - passing
   * - ``fft_1``
     - FFT frames against the model, full-scale frames and their
       saturation count
     - passing
   * - ``bpu_1``
     - W rows, terms and statistics against the model for nominal channels,
       two users on one beam, full-scale and zero inputs, a pivot on the
       floor, interference vectors and soft-input matrices of 1 to 8
       columns; the schedule of every matrix (below) and at most 600 cycles
       to the terms
     - passing, 523 cycles, and 525 to 539 with soft input
   * - ``ipu_1``, ``ipu_2``
     - interpolated W rows and terms against the model, with interference
       columns, for group-segments of 1 to 3 or 13 channel sets at both
       strides. Stride-15 group-segments alternate between the unit pairs,
       and a partial last group is served by the pair {1, 2}. Halves are
       released by the last Y frame of their group-segment, by the
       end-of-job token, at once when a killed job's matrix turns READY, and
       by the token after a kill in the middle of a job. Every Y frame's
       ``soft_o`` is checked at its ``eof`` against the soft-input terms
       given to its halves and the bench's own lane blends, with jobs with
       and without soft input in turn, at both strides and pairs, in partial
       groups and from halves refilled after a killed job's matrix
     - passing
   * - ``eq_1``, ``eq_2``, ``llr_1``
     - equalizer outputs and LLR chunks against the model, with interference
       columns, which the interpolator carries and the equalizer drops
     - passing
   * - ``model_fft``, ``model_bpu``, ``model_llr``, ``model_job``,
       ``model_cross``, ``bench_parts``
     - the reference model's self-checks, among them the unresolved users
       against the bench's own tests (see Unresolved users), the model
       against the NumPy model bit for bit, and the plant, descriptor writer
       and scoreboard with the block stood in for
     - passing
   * - ``model_soft``, ``model_cross_soft``
     - the model's soft mapper, unit columns, cancellation, per-element SINR,
       the loading, ``T`` entries and noise terms of a floored column at a
       noise variance of 0 and of 256, the unresolved users of soft-input
       basepoints (see Unresolved users), and soft-input descriptor checks
       against properties of the specifications, and the model against the
       NumPy model bit for bit on soft-input cases (see Soft input)
     - passing
   * - ``formal_...``
     - the 20 tests of the formal proofs description (Formal proofs,
       Simulation), which run the proofs' properties as concurrent
       assertions in the unit benches
     - passing

The basepoint unit benches time every matrix from its first H row. A matrix
without soft input must give its terms exactly 523 cycles later (852 in the
16-layer build) whatever its user and column counts, and its first W row in
the same cycle as every other such matrix. When ``w_free`` comes late, the
terms must follow the first W row by as many cycles as in a matrix that did
not wait. A soft-input matrix of C columns must give its first W row
exactly C cycles later than a matrix without soft input, because its
forward substitution is C cycles longer. Its terms also wait for the noise
terms, which follow the last unit column by a delay that the architecture
specification does not give. The bench takes that delay from its first
soft-input matrix, which has every column active, and every later
soft-input matrix must give its terms at the later of the two.

Unresolved users
~~~~~~~~~~~~~~~~

The basepoint and soft-input benches of the reference model (``model_bpu``,
``model_soft`` and their 16-layer runs) form the gain ``x``, the soft-input
residual ``d`` and the tests of an unresolved user (number format
specification, Bias engine, Unresolved users) from the stored W, the H rows
and the unit columns, with their own variable-point conversion and
reciprocal. The model must mark the users that the bench finds and give them
a zero SINR term, or the largest noise term with soft input, and every other
user must keep the term of its formula. Each bench runs three draws of each
basepoint of the table, and each test must hold for some user of the run.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Basepoint
     - Expectation
   * - user 1 equal to user 0 beside an independent user 2, at N0 of 0 and
       256
     - user 1's pivot is floored, and user 1 is unresolved
   * - the same at N0 of 1016
     - no pivot is floored
   * - two line-of-sight users 1e-4 apart in sin(angle) beside two others,
       at N0 of 83 with an estimation error of the same variance
     - no pivot is floored
   * - a user in every slot at 30 dB, Rayleigh or line of sight with the
       users at least 1/64 apart in sin(angle), and in the soft-input bench
       with precisions of 1 to 16
     - no pivot is floored, and no user is unresolved

The cross-checks (``model_cross``, ``model_cross_soft`` and their 16-layer
runs) carry the same kinds of basepoints, drawn by
``dv/py/make_model_cases.py`` from a generator of their own, and compare the
unresolved flag of every slot. The generator stops when the NumPy model
breaks an expectation of the table.

16-layer build
~~~~~~~~~~~~~~

The tests below run in the 16-layer build. Several are tests of the other
builds run again in this build, with their user counts and limits taken from
the build where it differs. Every job is checked against the reference model
byte for byte, with the shadow map on.

.. list-table::
   :header-rows: 1
   :widths: 20 20 44 16

   * - Test
     - Requirement
     - Stimulus and checks
     - Status
   * - ``l16_e2e_small``, ``l16_e2e_all_users``
     - LLRs bit-exact, 8 and 16 users
     - ``e2e_small`` in this build, with 8 users and with ``+all_users``
       16; ``l16_read_exokay`` see Corner cases
     - passing
   * - ``l16_carrier``
     - FR1 carrier within 212,000 cycles, 16 users
     - 3,276 subcarriers, 16 users at 256-QAM, 13 symbols, stride 5,
       200-cycle reads, one ready cycle in eight dropped; fails above 212,000
       cycles from the doorbell write to the completion interrupt. The
       cycles per group are printed against the 900-cycle period budget in
       two ways: the doorbell-to-interrupt time over the group count, and
       the mean spacing of the first Y read of successive groups at the read
       port, from group 1 to the last group (the Y ring holds less than one
       group, so Y reads follow the lane path's pace). Cover points
       ``l16_h_read_ahead_of_y_c`` (bench, an H burst of a later group
       accepted while the Y reads of an earlier group are not done) and
       ``h_issued_ahead_of_y_c`` (lane feeder, an H frame issued while Y
       frames of an earlier group wait)
     - passing, cycles in the README (Measured results, 16-layer build)
   * - ``l16_carrier_stride15``
     - the same at stride 15
     - ``l16_carrier`` with ``+stride=15``
     - passing, 855 cycles per group between first Y reads and 863 from
       the doorbell, total cycles in the README (Measured results, 16-layer
       build)
   * - ``l16_users``
     - 1 to 16 users
     - back-to-back jobs of 1, 7, 8, 15 and 16 users at mixed Q, each with
       more Y frames than 64/U, the LLR queue's credit in frames
     - passing
   * - ``l16_ring_4k``
     - 256-byte descriptors, SQ_BASE alignment
     - SQ_BASE written with bit 7 set reads back with it clear; jobs from
       ring entries 15, 31, 47 and 63, each in the last 256 bytes below a
       4 KB boundary, then entry 0 after the wrap; every descriptor fetch is
       one burst of two beats at the entry's address, and the memory model
       fails any burst across 4 KB
     - passing
   * - ``l16_rank_deficient``
     - two users on one beam among 16
     - 16 users, users 0 and 1 on one beam, zero noise variance, exact
       estimates; floored pivots in the entry and ``LAST_FLOORS`` equal the
       model's
     - passing
   * - ``l16_one_rb``
     - one resource block
     - one resource block with 16 users, then with one user at stride 15
     - passing
   * - ``l16_read_error``
     - read error in mid-group while the next job prefetches
     - ``read_error_prefetch`` with 16 users: error on symbol 6 of the last
       group, after the next job's first H read; the second job is exact
     - passing
   * - ``l16_wr_backpressure_stride``
     - write backpressure while the stride changes
     - ``stride_backpressure`` with 16, 11, 9 and 14 users
     - passing
   * - ``l16_desc_errors``
     - descriptor checks of the 16-layer build
     - ``desc_errors``, then users 17, beamspace mode, Q of inactive user 12,
       Q of 3 for user 15, LLR buffers of users 3 and 14 overlapping by one
       byte, a nonzero byte at 0xC0 and at 0xFF, and a good job whose buffers
       of users 3 and 14 touch
     - passing
   * - ``l16_abort``, ``l16_abort_idle``
     - abort
     - ``abort_cpl`` and ``abort_idle``
     - passing
   * - ``l16_cpl_error_fetch``
     - completion entry error while a descriptor is fetched
     - ``cpl_error_fetch``
     - passing
   * - ``l16_wdog``
     - watchdog
     - ``wdog_limits`` with a limit of 1,200 cycles
     - passing
   * - ``l16_wdog_drop``
     - a descriptor dropped at a watchdog expiry
     - ``wdog_drop`` in this build, whose descriptor takes two beats
     - passing
   * - ``l16_wdog_matrix``
     - H frames on the matrix port restart the watchdog
     - a job of 4 users, 48 subcarriers, 13 symbols with a set at every
       symbol, stride 5. Reads and write responses are held once symbol 3 of
       group 0 is written. The gaps between the first LLR writes of symbols
       0 to 3 give the unit period, from P_min to P_max, and each must be
       within the segment budget of 996 cycles. The four H frames of a
       segment restart the count at most P_max - 187 cycles apart (three
       frames of 64 cycles, and ``act`` up to 5 cycles early), and a Y gap
       counts only above the limit plus 37 cycles. The limit is set in the
       middle of that window, which must be at least 100 cycles wide. At
       least two gaps between the first LLR writes of consecutive symbols,
       both later than the tail budget (800 cycles) after the last R beat and
       B response, must exceed the limit plus 37 cycles before the watchdog
       expires, no symbol is written after the expiry, and the job then
       completes with status 0x05 and halt cause 4 (``+wdog_limit=N`` sets
       the limit instead)
     - passing, a period of 855 cycles and a limit of 743, 75 cycles from
       either end of the window, and three gaps of 855 cycles on a quiet
       bus. With ``+wdog_limit=600`` it fails as it must, with the watchdog
       expiring between H frames
   * - ``l16_cpl_error_odd``
     - a completion entry error at an odd ring entry
     - an error range on the 32 bytes of entry 1 only: entry 0 shares its
       512-bit beat and is written without error, the second job's entry at
       index 1 fails, ENABLE clears with CQ_TAIL, DONE and the last-job
       registers holding, the third job's entry takes index 1 with sequence
       2, halt cause 3, entry 0 keeps its bytes, and a restart writes entry 2
     - passing
   * - ``l16_read_write_errors``
     - read and write errors
     - ``read_error``, ``write_error_all``, ``cpl_write_error`` and
       ``desc_read_error`` in turn, with block and memory reset between them
     - passing
   * - ``l16_regs``
     - registers of the 16-layer build
     - reset values, ``BUILD`` of 0x1040_1009 (USERS 16, VARIANT FR1, IRC, no
       FFT or gating), ``SQ_BASE_LO`` bits 7:0 reading zero, then a job from a
       base written with bit 7 set
     - passing
   * - ``l16_reset_traffic``
     - reset in mid-traffic, access after reset
     - ``reset_sweep``, with the memory reset with the block in traffic
     - passing
   * - ``l16_cpl_backpressure``
     - a completion entry waiting for the write port
     - ``cpl_backpressure`` in this build, which hits ``completion_stall_c``
     - passing
   * - ``l16_aw_waits_w``
     - a memory that holds AWREADY until it sees WVALID
     - ``aw_waits_w`` in this build
     - passing
   * - ``l16_reset_bursts``
     - reset with bursts open
     - ``reset_traffic`` in this build, which hits ``reset_write_open_c``
     - passing
   * - ``l16_reset_write_bursts``
     - reset with write bursts open at several points
     - four resets of block and memory, each with write responses held so
       that the accepted bursts stay open: at the first LLR burst, with 16
       bursts open, with the write DMA's whole window of 64 bursts open, and
       with the completion entry open (all LLRs written, ``CQ_TAIL`` still
       0). Before each reset every LLR byte written equals the model's, after
       it every register holds its reset value, and a job from the last reset
       completes with the model's LLRs. ``fr1_reset_write_bursts`` and
       ``top_reset_write_bursts`` run it in the FR1 and FR2 builds, whose
       window is 32 bursts, and hit ``reset_write_open_c`` there
     - passing in the FR2, FR1 and 16-layer builds
   * - ``l16_regs_fields``, ``l16_cpl_reg_timing``,
       ``l16_sq_head_timing``, ``l16_irq_bits``, ``l16_w1c_halt_race``,
       ``l16_halt_cause_order``, ``l16_ctrl_timing``, ``l16_doorbell_race``,
       ``l16_halt_cause_race``, ``l16_cq_full_race``, ``l16_status_fields``,
       ``l16_enable_at_halt``
     - register strobes, reserved bits and holes, register timing, interrupt
       bits and races, the order of halt causes, a ring made full as an
       entry starts, and the rules between the fields of ``STATUS``
     - the tests of the same names, with the 16-layer ``SQ_BASE`` mask and
       the check delay of 132 cycles
     - passing
   * - ``l16_cq_hold_wdog``
     - a completion entry held by a full ring for 40 watchdog limits
     - ``cq_hold_wdog``
     - passing
   * - ``l16_abort_idle_status``, ``l16_reset_hole``
     - an idle abort halts at once, and a transfer set up in reset waits for
       the end of reset and fails on a hole
     - ``abort_idle_status`` and ``reset_hole``
     - passing
   * - ``l16_gating``
     - gating thresholds ignored
     - ``gating`` in this build, which hits ``job_gating_c``; the gated count
       and the LLRs equal the model's, which gates nothing in this build
     - passing
   * - ``l16_random_1`` to ``l16_random_8``
     - random jobs of 1 to 16 users
     - the random test; seeds 3 and 7 with ``+wide_job`` and
       ``+reset_in_traffic``
     - passing, see Random test

Each changed unit also has a bench of its own in the 16-layer configuration,
built from a file list that sets the build's constants. Expected values come
from the reference model or, for the data movers, from an expectation that
the bench computes from the addresses and data it staged.

.. list-table::
   :header-rows: 1
   :widths: 28 56 16

   * - Test
     - Stimulus and checks
     - Status
   * - ``job_engine_l16``
     - two-beat descriptor fetches, job contexts of 16 users field by field,
       users 0 and 17, an overlap of users 3 and 14, the reserved tail,
       SQ_BASE bit 7 reading back clear, entries 15, 31, 47 and 63 below a
       4 KB boundary, fetch errors on either beat, the check time of this
       build, and the halt races of the 8-user bench with a failing first,
       second or both beats. In the watchdog sweeps of the 8-user bench the
       failing first beat is followed by the second in the next cycle, so a
       descriptor read error two cycles before the expiry beside a stalled
       job must expire in e + limit + 2, counted from the second beat's
       restart, with ``HALT_CAUSE`` 2
     - passing
   * - ``rd_dma_l16``, ``rd_dma_l16_2``, ``rd_dma_l16_irc_random``
     - both segment streams against the descriptor fields, both rings'
       reservations, H first on the port, H running ahead while Y is held,
       read errors on H and Y, kills, two jobs in flight, two-beat
       descriptor fetches, H segments of U + K vectors with the column count
       changing between jobs, and with ``+irc_random`` (seeds 1 and 2)
       random jobs with interference vectors; the H segment limit and the
       job of one user with 13 sets as in the 8-user bench;
       ``rd_dma_l16_exokay`` see Corner cases
     - passing
   * - ``lane_feeder_l16_1``, ``lane_feeder_l16_2``
     - every matrix-port row and lane sample against the staged data, zero
       rows of inactive users, the unit-busy, halves and credit rules, kills
       and read errors in both rings, an activity pulse at most five cycles
       before every lane frame and every H frame that the scoreboard matched
       on the matrix port (one pulse shared only by a lane frame and an H
       frame, and no pulse without a frame), the cover point
       ``h_issued_ahead_of_y_c``, the H ring returns and the H segment limit
       as in the 8-user bench
     - passing
   * - ``rd_dma_soft``, ``rd_dma_l16_soft``
     - soft-input jobs with ``+soft``: every prior burst against the bench's
       model of the layout (one burst of U beats for each group and symbol,
       split at 4 KB) and every staged prior word, with one user, every
       user and a partial last group, a block across 4 KB, soft and plain
       jobs back to back, a read error on a prior block while the next job
       prefetches, 12 random jobs of which half have soft input, and two
       one-beat header reads beside a descriptor, one with an error beat
     - passing
   * - ``lane_feeder_soft``, ``lane_feeder_l16_soft``
     - the lane feeder bench with soft-input jobs added by ``+soft``: every
       ``prior_o`` beat against the bench's model of the lane sequences (89
       cycles behind the lane output in the FR2 build, with it in the
       16-layer build), zero bytes outside the lane mask and past the
       sequence, plain Y frames without bytes, no beat for H frames and
       tokens; one user, every user at 256-QAM (every byte of the frame
       used), partial groups, kills, a read error, interference vectors and
       sets
     - passing
   * - ``bpu_l16``
     - frames on the matrix port with 16, 9, 1 and random user counts, two
       users on one beam with zero noise among 16 and among 9, full-scale
       inputs, soft-input matrices of 1 to 16 columns; every W row, term and
       statistic against the model; the schedule of every matrix as in
       ``bpu_1``, at most 880 cycles to the terms, and a period of at most
       900 cycles, 930 with soft input
     - passing, 852 cycles to the terms and a period of 853, and 862 to
       892 cycles and a period of 893 with soft input
   * - ``ipu_l16``, ``eq_l16``
     - interpolated W rows, terms and equalizer outputs of 16 users and
       fewer against the model, strides 5 and 15, partial groups, and in
       ``ipu_l16`` the channel-set, unit-pair and ``soft_o`` cases of
       ``ipu_1``
     - passing
   * - ``llr_l16``, ``llr_l16_2``
     - chunks of 16 users at mixed orders against the model at two LLRs per
       lane and cycle, backpressure that fills the 64-entry queue, one
       credit per entry, token order, reset in traffic
     - passing
   * - ``wr_dma_l16``, ``wr_dma_l16_2``
     - every byte and strobe of 512-bit beats, unaligned starts, 4 KB
       splits, 64 bursts outstanding, the completion entry as one beat with
       32 strobes, write errors and kills
     - passing
   * - ``wr_dma_l16_hold``
     - ``wr_dma_hold`` with 512-bit beats and 16 users
     - passing
   * - ``wr_dma_l16_aw_waits_w``
     - ``wr_dma_aw_waits_w`` with 512-bit beats and 16 users
     - passing
   * - ``model_bpu_l16``, ``model_llr_l16``, ``model_job_l16``,
       ``model_cross_l16``, ``bench_parts_l16``
     - the reference model's self-checks at 16 users, the model against the
       NumPy model bit for bit, and the bench parts over every user slot
     - passing
   * - ``model_soft_l16``, ``model_cross_l16_soft``
     - ``model_soft`` and ``model_cross_soft`` at 16 user slots
     - passing

A watchdog limit below about 900 cycles can kill a small job of this build
with a timeout. A job of one group-segment has no H frame left to send while
its basepoint units build for about that long after the last read, so
nothing restarts the count. The limits of ``l16_wdog`` (1,200) and
``l16_reset_traffic`` (7,777) are set above it for that reason.

Outside ``make test``, ``tb_selftest`` checks the bench components alone,
``check_nr_mapping.py`` checks the plant's constellations and the LLR bit
order against py3gpp, and ``tb_accuracy`` with ``lmmse_sinr.py`` compares the
model's SINR with floating point (16 slots, antenna mode, stride 5, worst
difference 0.05 dB). ``make study`` runs the NumPy study of the number format.

At 30 dB SNR nearly every LLR saturates (all 49,152 LLRs of each
``tb_accuracy`` slot), so a comparison at that SNR checks little more than
the signs. ``e2e_small`` runs at 10 dB for that reason.

Interference-rejection combining
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The tests below give jobs interference vectors (interface specification,
Interference vectors) in every build, with the build's prefix (``top_``,
``fr1_``, ``l16_``). Umax is the build's user count, 8 or 16. Every job that
completes OK has its LLRs, statistics and completion entry compared with the
reference model, which builds the matrix of the C = U + K columns, and every
test first checks that ``BUILD`` bit 3 (IRC) is set. The plant's
interferers are received at a user's nominal power unless stated.

.. list-table::
   :header-rows: 1
   :widths: 20 22 42 16

   * - Test
     - Requirement or finding
     - Stimulus and checks
     - Status
   * - ``irc_carrier``
     - carriers with interference vectors: FR2 within 52,000 cycles in both
       modes, FR1 and 16-layer within 212,000; review finding IRC.1
     - 13 symbols at 256-QAM, stride 5, 200-cycle reads, one ready cycle in
       eight dropped. FR2: 792 subcarriers, 6 users and 2 vectors, antenna
       mode (``top_irc_carrier``) and beamspace mode
       (``top_irc_carrier_beamspace``). FR1: 3,276 subcarriers, 6 users and
       2 vectors. 16-layer: 3,276 subcarriers, 12 users and 4 vectors.
       Prints the cycles from the doorbell write to the completion interrupt
       and fails above the limit
     - passing in every build and mode, cycles in the README (Measured
       results, Interference-rejection combining)
   * - ``irc_limits``
     - K = Umax - U; U + K = Umax + 1; an all-zero vector; the H region of
       P x C vectors
     - U = 1 with K = Umax - 1, and U = Umax/2 - 1 with K = Umax/2 + 1 at
       stride 15; descriptors with U = Umax/2 - 1 and K = Umax/2 + 2, with U
       = Umax and K = 1 and with U = 0 and K = 2 complete with error 0x01,
       and neither they nor the two region cases read an estimate or a
       received vector or write an LLR (from the bursts seen at the ports);
       with U = 2 and K = 3, an H region ending on the last byte below 2^48
       passes the check (a reserved byte then gives 0x0C), and one that
       holds only P x U vectors there fails with 0x07; an all-zero vector
       beside the vector of an interferer that transmits; a job without
       vectors behind them. The expected codes must equal the reference
       model's own descriptor checks
     - passing in every build
   * - ``irc_rank_deficient``
     - a vector equal to a user's channel with zero noise variance
     - 2 users and 2 vectors (6 users in the 16-layer build), interferer 0 on
       the channel of user 0, exact estimates, zero noise variance; the
       vector must equal the estimate of user 0 in memory and the model must
       floor pivots; floored pivots, LLRs and ``LAST_FLOORS`` against the
       model, and the job must complete
     - passing in every build
   * - ``irc_stride_backpressure``
     - back-to-back jobs whose K differs while the stride changes under
       write backpressure
     - four jobs with U and K of 6 and 2, 3 and 0, 3 and 5, 5 and 1 (12 and
       4, 9 and 0, 7 and 9, 14 and 2 in the 16-layer build) at strides 5,
       15, 5, 15, the third in beamspace mode in the FR2 build; writes are
       stalled as in ``stride_backpressure`` from the first H read of each
       next job, which must come before the job ahead has completed; from a
       random initial state of ``lup_top``
     - passing in the FR1 and 16-layer builds; failing in the FR2 build,
       see below
   * - ``irc_read_error``
     - a read error on an interference vector's burst while the next job
       prefetches
     - a job of 13 symbols, then a job whose last vector of basepoint 1
       answers with an error response, then a job with one user and one
       vector fewer at stride 15; the error beat must come before the first
       job's completion response; first and third job exact, the second
       with status 0x02; from a random initial state of ``lup_top``
     - passing in every build
   * - ``irc_desc_checks``
     - the users check on U + K over the whole K byte; the bits per symbol
       and LLR bases of the interference columns
     - descriptors with U and K of 2 and 15, 2 and 31, 2 and 255, and 1 and
       255 (sums that wrap in 4, 5 and 8 bits), 2 and 255 with byte 0x07
       set, and 3 and 14 with an H region beyond 2^48 complete with error
       0x01; 3 users and 2 vectors with a nonzero nibble of column 3 or of
       column 4 complete with 0x06; none of them reads an estimate or a
       received vector or writes an LLR; then a job of 2 users and 2
       vectors whose LLR bases of columns 2 and 3 are user 0's base and
       0xFFFF_FFFF_FFFF_FF00 must complete OK and exact, with no byte
       written outside the users' buffers. The expected codes must equal
       the reference model's own descriptor checks
     - passing in every build (``top_irc_desc_checks``,
       ``fr1_irc_desc_checks``, ``l16_irc_desc_checks``)
   * - ``irc_statistics``
     - the statistics of the interference columns (interface specification,
       Completion entry)
     - each job must give counts that a block counting the wrong columns
       would miss: two line-of-sight interferers 10 dB above a user beside
       2 users (6 in the 16-layer build), whose saturated Cholesky
       diagonals the bench counts from memory and requires (12); 3 users
       beside a vector written at 1/16 of its interferer's level and an
       all-zero vector, for which the model run with the vectors taken as
       users must count more equalizer saturations (33) and more basepoint
       unit saturations (6, the inverse bias of the all-zero vector) than
       the job. The FR2 build adds a job
       with both gating thresholds at 0xFFFF, whose gated count must be
       64 U N (4,608) in the model, and a beamspace job with a
       line-of-sight interferer 24 dB above a user, whose vector's H frames
       the model's FFT must saturate (6 events). Statistics and LLRs
       against the model
     - passing in every build
   * - ``irc_llr_saturations``
     - the LLR unit's saturations counted for the U users only (interface
       specification, Completion entry)
     - 4 users and 2 vectors (8 and 4 in the 16-layer build), 48
       subcarriers, 2 symbols, stride 5, users at QPSK and 256-QAM in turn,
       0 dB SNR, where the QPSK users' LLRs saturate and the 256-QAM users'
       mostly do not; the model must count no FFT, basepoint unit or
       equalizer saturation, so that the job's count is the LLR unit's
       alone, and must count more LLR unit saturations with the vectors
       taken as QPSK users (FR2: 389 against 722; 16-layer: 768 against
       1,381). The completion entry and ``LAST_SATURATIONS`` must equal the
       model's count over the U users. Then the same slot without vectors,
       whose count must equal the model's (392 in the FR2 build, 768 in
       the 16-layer build). FR2 and 16-layer builds
       (``top_irc_llr_saturations``, ``l16_irc_llr_saturations``)
     - passing in both builds
   * - ``l16_k0_budget``
     - the budgets of the 16-layer build (architecture specification,
       Budgets of the 16-layer build) for jobs without interference vectors
     - one job at stride 5, then one at stride 15, each of 16 users at
       256-QAM, 13 symbols and 96 subcarriers (6 groups), 200-cycle reads,
       one ready cycle in eight dropped; the cycles from the doorbell write
       to the completion interrupt must stay within the carrier's sum taken
       over the job's G groups, 2,000 + (G - 1) x 900 + 832 + 800 = 8,132,
       and the mean spacing of the first Y reads of groups 1 to G - 1
       within the 900-cycle period. The specification gives only these
       bounds, and none for the 8-user builds, so no exact cycle count is
       checked
     - passing, 6,977 and 6,851 cycles, 855.2 and 855.0 cycles per group
   * - ``random`` with ``+irc``
     - random jobs with interference vectors
     - seeds 11 and 12 of the FR2 and FR1 builds (``top_fr2_random_11``,
       ``fr1_random_11`` and so on) and seeds 9 and 10 of the 16-layer
       build, see Random test
     - passing

The reference model is checked with interference vectors against the
bit-accurate NumPy model of the number format, from the cases that
``dv/py/make_model_cases.py --irc`` writes to ``dv/tests/cases/irc`` and
``dv/tests/cases/l16_irc``.

.. list-table::
   :header-rows: 1
   :widths: 24 60 16

   * - Test
     - Stimulus and checks
     - Status
   * - ``model_cross_irc``, ``model_cross_l16_irc``
     - the basepoint unit's W, inverse bias, SINR terms, saturations,
       floors and unresolved users of 28 cases with C = U + K columns, bit
       for bit, at 8 and 16
       user slots: K = Umax - U and U + K = Umax at 0, 10 and 30 dB, a
       line-of-sight set, a vector equal to a user's column with zero and
       nonzero noise variance, all-zero vectors, and interferers 10 and
       20 dB above a user; and the FFT of 18 H frames that carry
       interference vectors
     - passing

The cover points of interference vectors are ``job_irc_antenna_c`` and
``job_irc_beamspace_c`` (a job with K above 0 starts in antenna mode or in
beamspace mode, the latter in the 8-user builds only), ``job_irc_all_columns_c``
(a job with K above 0 and U + K = Umax) and ``job_irc_change_c`` (a job
starts while the other slot holds a job with another K). ``irc_carrier``,
``irc_limits`` and ``irc_stride_backpressure`` hit them in every build.

Each rule of interference vectors in the interface specification is checked
at the ports as below. The last column says why a block that breaks the rule
fails the check.

.. list-table::
   :header-rows: 1
   :widths: 30 26 44

   * - Rule
     - Test
     - Why the check fails on a broken rule
   * - K is byte 0x06, 0 to Umax - U; byte 0x07 is reserved
     - ``irc_limits``, ``desc_bounds`` (K = 8 - U, and a case with byte
       0x07 set)
     - a job with U + K = Umax would complete with 0x01 or other LLRs, and
       byte 0x07 must give 0x0C
   * - users check 0x01 when U is 0 or U + K is above Umax
     - ``irc_limits`` (Umax + 1, U = Umax with K = 1, U = 0 with K = 2),
       ``irc_desc_checks`` (sums of 17, 33, 256 and 257)
     - a check that ignores K, or adds U and K in 4, 5 or 8 bits, lets one
       of the jobs run, which reads its buffers and reports status 0
   * - bits per symbol zero from user U on, whatever K
     - ``irc_desc_checks``
     - a check over the C columns takes the nibble of column 3 or 4 and
       reports 0 instead of 0x06
   * - LLR base and overlap checks, and the LLR buffers, for the U users only
     - ``irc_desc_checks``
     - a check over the C columns rejects the job with 0x0A or 0x0B, and an
       LLR written for column 2 or 3 lands in user 0's buffer (a byte
       written twice) or outside every region
   * - column c of basepoint p at ``h_base + (p*C + c)*256``, users first
     - every test of this section
     - the model reads the layout of the specification, so another layout
       gives other matrices and LLRs (``irc_rank_deficient`` also checks
       that the vector in memory equals user 0's estimate)
   * - ``h_base`` check 0x07 over P x C vectors
     - ``irc_limits``
     - a region of P x U vectors passes the job, and a larger one rejects the
       region that ends on the last byte below 2^48
   * - filter of the covariance ``N0 I + G G^H``, no LLR for a vector
     - every test of this section, against the model's C-column matrix
     - other W entries give other LLRs; the shadow map fails any byte
       written outside the users' buffers
   * - floored pivots counted for the C columns
     - ``irc_rank_deficient``, ``irc_limits`` (all-zero vector)
     - the model must floor a pivot of an interference column, which a
       count over the U users misses
   * - saturations of the basepoint unit's array counted for the C columns
     - ``irc_statistics``
     - 12 saturated diagonals of the vectors, counted by the bench from
       memory, must be in the model's count
   * - saturations of the FFT's H frames counted for the C columns
     - ``irc_statistics`` (FR2 build)
     - 6 saturations of the vector's H frames, counted by the model's FFT
   * - bias engine, equalizer and gating events for the U users only
     - ``irc_statistics``, ``irc_limits`` (all-zero vector)
     - with the vectors taken as users the model counts 6 more bias engine
       and 33 more equalizer saturations, and 64 x 2 x 24 more gated
       MACs in the FR2 build
   * - LLR unit saturations for the U users only
     - ``irc_llr_saturations``
     - the job's count is the LLR unit's alone, and with the vectors taken
       as users the model counts 333 more (613 more in the 16-layer build)
   * - ``BUILD`` bit 3 set, ``ID`` 0x4C55_5013
     - ``ID`` at the bring-up of every top-level test; ``BUILD`` whole in
       ``regs``, ``fr1_regs`` and ``l16_regs``, and bit 3 in every test of
       this section
     - a cleared bit 3 or another ID fails the comparison
   * - a job with K = 0 gives the results it gave before
     - every other test
     - LLRs and statistics against the model; cycle counts only against
       the limits of the carrier tests and, in the 16-layer build, the
       budgets of ``l16_k0_budget``, not exactly, because the specification
       gives no exact cycle count of a job
   * - back-to-back jobs with another K, and a read error on a vector
     - ``irc_stride_backpressure``, ``irc_read_error``
     - LLRs and statistics of every job against the model, status 0x02

``top_irc_stride_backpressure`` is a known issue. Every LLR, statistic and
completion entry of its four jobs equals the model's, but the scoreboard's
hard-decision check fails the third job (3 users and 5 vectors, 36
subcarriers, stride 5, beamspace mode, 30 dB). Its 256-QAM user makes 2 bit
errors in 576 (3.5e-3, above the check's 1e-3 at stride 5), one in each
symbol on subcarrier 35, the last lane of the 4-lane last group. That lane
holds the matrix of the basepoint on subcarrier 32, and over those three
subcarriers the channel turns the user's effective gain by 6 degrees, which
moves the outer 256-QAM points by more than half their spacing. The
floating-point IRC detector of the accuracy target (``lmmse_sinr.py --spec-weights
--bit-errors`` on the job's plant files and the model's estimates, written
with ``+dump=DIR/ +dump_job=3``) holds the matrix in the same way and makes
the same 2 bit errors on the same subcarrier. The
model's SINR of that user is 31.51 dB against 31.52 dB for the float
detector, well within the 0.3 dB of the accuracy target. The errors are
therefore those of the specified basepoints and held lanes on this channel,
not a loss of the number format and not a fault of the block. The accuracy
target bounds only the difference to the float detector, not the bit error
rate of such lanes, and here the bench's 1e-3 limit is stricter than the
specified algorithm. The check and the stimulus are kept as they are.

With ``+dump``, the plant files of ``top_irc_carrier`` give to
``lmmse_sinr.py`` a model SINR within 0.02 dB of the floating-point IRC
detector for each of the 6 users (36.4 to 40.9 dB), and those of the first
job of ``top_irc_limits`` (1 user beside 7 vectors) within 0.03 dB.

Channel sets
~~~~~~~~~~~~

The tests below give jobs channel sets (interface specification, Channel
sets) in every build, with the build's prefix (``top_``, ``fr1_``, ``l16_``).
Every job that completes OK has its LLRs, statistics and completion entry
compared with the reference model, which builds each group-segment's
matrices from its own set. Unless stated, the plant's channel moves with
f_max at 5% of the subcarrier spacing. The scoreboard's hard-decision check
is made on static channels only, because a moving channel detected with few
sets leaves errors that are those of the estimates and not of the block.

.. list-table::
   :header-rows: 1
   :widths: 20 22 42 16

   * - Test
     - Requirement or finding
     - Stimulus and checks
     - Status
   * - ``cs_carrier``
     - carriers with two sets at stride 15: FR2 within 52,000 cycles in both
       modes, FR1 and 16-layer within 212,000
     - sets from symbols 0 and 7, 13 symbols, 8 users at 256-QAM (16 in the
       16-layer build), 200-cycle reads, one ready cycle in eight dropped,
       the channel held over the slot so that the hard decisions are checked
       too. FR2: 792 subcarriers, antenna mode (``top_cs_carrier``) and
       beamspace mode (``top_cs_carrier_beamspace``). FR1 and 16-layer: 3,276
       subcarriers. Prints the cycles from the doorbell write to the
       completion interrupt and fails above the limit
     - passing
   * - ``top_cs_carrier_stride5``
     - the FR2 carrier with two sets at stride 5, reported without a target
     - as ``top_cs_carrier`` at stride 5 (``+stride=5``). In the full list only
     - passing
   * - ``cs_segment_budget``
     - the budgets of a group-segment at stride 5 and of two consecutive
       group-segments at stride 15 (architecture specification, Budgets with
       channel sets); review finding CU.1
     - a set at every symbol of 13, users at 256-QAM as in the carrier,
       200-cycle reads, one ready cycle in eight dropped. First 48
       subcarriers at stride 15, then 36 at stride 5, whose last group of 4
       lanes has a single H frame. Pb is 610 cycles in the FR2 build, 540 in
       FR1 and 900 in the 16-layer build, and every group-segment's lane time
       is below Pb + 64, so a budget is Pb + 96 cycles. The time from the
       doorbell to the completion interrupt must stay within 1,500 cycles
       (2,000 in the 16-layer build), the budgets of the job's
       group-segments (one per two at stride 15) and 800 cycles. The mean
       spacing of the first LLR writes of group-segments 1 to the last must
       stay within one budget at stride 5 and half of one at stride 15
     - passing
   * - ``cs_desc_checks``
     - bits 0 and 13 to 15 give 0x0C, before a start at or above S; a start
       at or above S gives 0x0D; the region check covers D sets, with D
       counted from the starts below S (review finding CU.4); ``BUILD`` bit 4
     - ``BUILD`` bit 4 (CSETS) set; each reserved bit beside a valid start
       and bit 15 beside a start at S (0x0C); starts at S = 4, at 12 with S
       = 2 and at 1 with S = 1 (0x0D); an ``h_base`` whose region holds one
       set and not two, with a start at S (0x0D) and with a start below S
       (0x07); a nonzero reserved byte (0x0C); then a job with two sets. Each
       expected code is also compared with the model's own check of the
       bytes in the ring, and no failing job reads an estimate of any set or
       a received vector or writes an LLR
     - passing
   * - ``cs_short_sets``
     - the last set a single symbol; S = 1
     - back to back: 13 symbols with a set from symbol 12 at stride 15; S =
       1 with the field at zero; S = 2 with a set from symbol 1; S = 5 with
       sets from symbols 2 and 4 at stride 15
     - passing
   * - ``cs_partial_pair``
     - a partial last group at stride 15 served by units 1 and 2
     - after reset, a one-set job of 24 subcarriers at stride 15, whose
       partial group is the second stride-15 group-segment and so takes
       pair 1, then three sets of the same shape, whose group-segments
       alternate between the pairs
     - passing
   * - ``cs_stride_backpressure``
     - back-to-back jobs whose set count and stride differ, under write
       backpressure
     - 13 sets at stride 5, 2 sets at stride 15, one set at stride 5 and 5
       sets at stride 15, with 300-cycle write responses and one ready cycle
       in three dropped
     - passing
   * - ``cs_read_error``
     - a read error on an H segment of a later set while the next job
       prefetches
     - a job of 12 subcarriers and 13 symbols at stride 5 with sets from
       symbols 3, 6 and 9, and 2 users (4 in the 16-layer build), with an
       error response on the last vector of its last H segment (set 3, last
       basepoint). Behind it is a job of two sets at stride 15. The read port
       takes no burst from the second descriptor fetch until ``SQ_HEAD``
       shows that the next job has its slot, so the H bursts of both jobs
       leave together. The H data of the first job and the first H segment
       of the next fit the H ring together, and the first job's H bursts are
       fewer than 16. The next job's first H read must come before the error
       beat, the first job must complete with status 0x02, and the next job
       must complete OK
     - passing in every build, with the next job's first H read 244 cycles
       before the error beat (288 in the 16-layer build)
   * - ``cs_abort``
     - an abort while a set's H frames are in flight
     - 13 sets at stride 5, 96 subcarriers; abort once the read latency and
       two frames have passed since the first read of set 1's H data; status
       0x04, ``HALT_CAUSE`` 1, then a restart with a two-set job
     - passing
   * - ``cs_irc``
     - interference vectors with several sets
     - 4 users and 2 vectors (8 and 4 in the 16-layer build), three sets in
       6 symbols, the interferers moving as the users do
     - passing
   * - ``cs_rank_deficient``
     - one set rank-deficient beside sets that are not
     - 2 users on one beam with their own Doppler shifts, zero noise
       variance and exact estimates, sets from symbols 0, 1 and 3. Set 0
       holds the channel at symbol 0, where the users are equal, so the
       model must floor pivots, and no more than the set's basepoints
     - passing
   * - ``cs_region_bound``
     - the ``h_base`` region of D x P x C x 256 bytes at its end below
       2^48 (check 0x07)
     - 13 sets of 3,300 subcarriers with C at the build's user count, at
       both strides: the region ending on the last byte below 2^48 passes
       on to a nonzero reserved byte (0x0C); one 128-byte step higher, with
       room for 12 sets only, and ending exactly at 2^64 it fails with
       0x07. Three sets of 36 subcarriers at stride 15 with two users and
       one vector: one step past the end gives 0x07, the exact fit with a
       start at S gives 0x0D. The failing jobs run first, with their codes
       compared with the model's and nothing of theirs read or written.
       Then the exact fit runs, its H segments across 4 KB pages and its
       last set's estimates read from the top of the address space
     - passing in every build
   * - ``fr1_cs_partial_sets``
     - 13 sets at stride 15 with a partial last group in the FR1 build
     - 5 users, a set at every symbol: 36 subcarriers (last group of 4
       lanes), then 60 (12 lanes), each last group with a single
       basepoint, so the second job starts on pair 1 after 39
       group-segments. Then the first shape with one set, and 13 sets of 36
       subcarriers at stride 5
     - passing
   * - ``cs_wdog_restart``
     - a watchdog kill while the matrices of later sets are built or
       staged, then jobs of the same shape
     - 13 sets at stride 15, 48 subcarriers, 4 users (8 in the 16-layer
       build), watchdog limit 3,000. The reads are held once symbol 3 of
       group 0 is written, and the job must time out (status 0x05,
       ``HALT_CAUSE`` 4) before group 0 is written whole. After the restart
       two jobs of the same shape, one in each slot, must give the model's
       results. FR2 (``top_cs_wdog_restart``) and 16-layer
       (``l16_cs_wdog_restart``)
     - passing; held with 10 of 13 symbols of group 0 written in the FR2
       build and 8 in the 16-layer build
   * - ``random`` with ``+cs``
     - random jobs with channel sets
     - the starts field is drawn after every other field of a job and only
       with ``+cs``, so the seeds drawn without it keep their jobs. Six jobs
       in ten draw each start below S with a chance of 40%, one in twenty a
       start at or above S (0x0D), and the channel moves with f_max of 0 to
       5% of the spacing. A read error on an estimate falls in any set. Seed
       13 (``top_cs_random``, ``fr1_cs_random``, ``l16_cs_random``)
     - passing

A one-set job is checked by every other test of the list against the model.
The seeds of the random test without ``+cs`` draw no starts field, so their
jobs do not depend on it.

With ``+dump``, the plant files of the first job
of ``top_cs_short_sets`` (two sets, the last a single symbol, stride 15) and
of ``top_cs_irc`` give to ``lmmse_sinr.py`` a model SINR within 0.01 dB of
the floating-point detector for every user. The float detector does not
apply to ``cs_rank_deficient``, whose set 0 has no LMMSE solution without
noise.

Soft input
~~~~~~~~~~

The tests below give jobs priors (interface specification, Soft input) in
every build, with the build's prefix (``top_``, ``fr1_``, ``l16_``). Umax is
the build's user count. The plant draws the priors as in Priors above, at
``I_A`` = 0.5 unless stated, and writes the header and the blocks in the prior
layout. Every job that completes OK has its LLRs, statistics and completion
entry compared with the reference model, which reads the job's priors from
memory. The directed jobs run at 3 dB, where most LLRs stay below
saturation, and the carriers at 30 dB with the hard decisions checked. The
expected code of every job with the option is also compared with the model's
own checks of its descriptor and header in memory.

Each test reads ``BUILD.SOFT``, and the bench's expected ``BUILD`` takes bit 5
from ``has_soft_input`` of the build's configuration. With ``BUILD.SOFT`` = 0
every job with the option must complete with 0x0C and read nothing past its
descriptor. The carriers' timing and the abort, watchdog kill and reset
during prior reads then cannot run, and each test says so in its log. Every
test below also passes in every build with ``BUILD.SOFT`` = 0.

.. list-table::
   :header-rows: 1
   :widths: 20 22 42 16

   * - Test
     - Requirement or finding
     - Stimulus and checks
     - Status
   * - ``soft_desc_checks``
     - checks 0x0C, 0x0E and 0x0F, the header read, a read error on a
       header
     - ``prior_base`` without the option (0x0E); options bit 1 with and
       without bit 0 (0x0C); a misaligned ``prior_base`` and a prior region
       past 2^48 (0x0E); a bad stride before a bad ``prior_base`` and header
       (0x04, no header read); a header with a precision below 256, with a
       precision in an inactive slot, and with a reserved byte set (0x0F,
       the header read and nothing else); an error response on the header
       (status 0x02, nothing else read or written); then a plain job
     - passing in every build with the option
   * - ``soft_small``
     - one small job with priors
     - 4 users at QPSK to 256-QAM, 2 symbols, 36 subcarriers, ``I_A`` = 0.6,
       then a plain job
     - passing in every build with the option
   * - ``soft_carrier``
     - carriers with priors: FR2 within 52,000 cycles in both modes, FR1
       and 16-layer within 212,000; review finding SI.1
     - 13 symbols at stride 5, one set, 8 users at 256-QAM (16 in the
       16-layer build), 200-cycle reads, one ready cycle in eight dropped.
       FR2: 792 subcarriers, antenna mode (``top_soft_carrier``) and
       beamspace mode (``top_soft_carrier_beamspace``, in the full list
       only). FR1 and 16-layer: 3,276 subcarriers. Prints the cycles from
       the doorbell write to the completion interrupt and fails above the
       limit, and prints the read port's bursts per group period (H, Y and
       prior blocks), which have no target
     - passing in every build and mode, cycles and read bursts in the README
       (Measured results, Soft-input equalization). Prior bursts per group
       period are 16.2 in the FR1 build and 19.5 in the 16-layer build
   * - ``soft_shapes``
     - a partial last group at stride 15 on units 1 and 2; U = 1; mixed Q;
       all priors zero; all priors saturated; a prior block across 4 KB
     - back to back from reset: 4 users and 24 subcarriers at stride 15,
       whose partial group is the second stride-15 group-segment and takes
       pair 1; one user at 256-QAM with ``I_A`` = 0.7; Umax users at QPSK
       to 256-QAM in beamspace mode (antenna mode in the FR1 and 16-layer
       builds); ``I_A`` = 0, every r at 256; ``I_A`` = 1, every r at 65,535;
       ``prior_base`` 3,712 bytes into a page, so that the first block of 4
       users spans the page boundary
     - passing in every build
   * - ``soft_limits``
     - priors beside interference vectors, U at its limit, channel sets and
       a rank-deficient matrix; review finding SI.4
     - U + K = Umax with K = 2; U = Umax at stride 15 with ``I_A`` = 0.3;
       three sets in 6 symbols with f_max at 5% of the spacing; two users on
       one beam with zero noise variance and exact estimates and priors on
       both, where the model must floor pivots
     - passing in every build
   * - ``soft_floored``
     - a soft-input user whose own pivot is floored takes the largest
       noise term; review finding SI.4
     - two users on one beam with exact estimates, 16-QAM, 1 symbol, 48
       subcarriers at stride 5, data at 30 dB, r = 256 for both, and priors
       of every bit with a mean of 8 and a standard deviation of 8 toward
       the sent bit, each checked to within 2 on the drawn priors. The same
       slot runs at a noise variance of 0 and of 256.
       Each job must floor one pivot per matrix (12). In the block's LLRs
       and in the model's, no LLR of 100 or more may have the wrong sign for
       either user. User 1 must have a mean LLR magnitude of at most 2 and
       no LLR above 5. Its noise term of 4.0 holds its SINR below
       ``mu^2 / 4``, so an LLR is at most 0.4 ``|t|``, and ``|t|`` is at
       most ``4 sqrt(10)`` where ``z`` saturates
     - passing in every build. User 1's mean LLR magnitude is 0.01 and 0.11
       in the FR2 build and 0.19 and 0.21 in the FR1 and 16-layer builds,
       and no LLR of user 1 is above 3
   * - ``soft_errors``
     - a read error on a prior block while the next job prefetches; a read
       error on a header
     - 72 subcarriers and 13 symbols, 2 users (16 in the 16-layer build),
       with an error response on the block of symbol 6 of the last group,
       then a job with priors at stride 15. The next job's first H read must
       come before the error beat, the first job must complete with status
       0x02 and the next one OK. Then a job whose header read gets an error
       (status 0x02, nothing read past the header), then a plain job
     - passing in every build
   * - ``soft_abort_wdog``
     - an abort and a watchdog kill while prior blocks are read
     - 96 subcarriers and 13 symbols, 2 users (8 in the 16-layer build),
       aborted half a read latency after its first prior burst (status
       0x04, ``HALT_CAUSE`` 1). Then a watchdog limit of 3,000 and a job of
       4 symbols whose read data are held from its first prior burst on
       (status 0x05, ``HALT_CAUSE`` 4). Then a job with priors after the
       restart
     - passing in every build
   * - ``soft_traffic``
     - jobs with and without priors back to back in both orders under
       write backpressure (review finding SI.2); a reset during a header
       read
     - five jobs, with, without, with, with and without priors, whose
       users, strides and, in the FR2 build, mode change, with 150-cycle
       write responses, one ready cycle in four dropped and the writes held
       four times for 300 cycles from the first H read of each next job.
       Each next job's H reads must start before the job before it
       completes. Then a job of 13 symbols with a second job behind it, and
       block and memory are reset in the cycle after the second job's
       header burst is accepted, with the first job's bursts open. After
       the reset, a job with priors
     - passing in every build
   * - ``soft_zero_npi``
     - a zero NPI, whose per-element SINR is clamped (number format
       specification, Per-element SINR)
     - no noise and exact estimates at stride 5, 2 symbols and 48
       subcarriers: one user at 16-QAM, then Umax/2 users at QPSK and
       16-QAM with ``I_A`` = 1, whose priors leave no variance. The model
       must floor no pivot, and every LLR of the block must be nonzero with
       the sign of its bit
     - passing in every build, every LLR at 127 or -128
   * - ``soft_back_to_back``
     - soft-input and plain frames in the LLR unit at once, in both orders
       (review finding SI.2)
     - three jobs of Umax users with, without and with priors, 13 symbols,
       48 subcarriers at stride 5. Each next job's first H read must come
       before the first Y read of the last group of the job before, and its
       first LLR write within 64 cycles of the last LLR write before
     - passing in every build, with 30 to 46 cycles between those writes
   * - ``soft_decoded_users``
     - precisions that differ by the largest ratio, extrinsic LLRs, a
       loading beyond the array's range
     - Umax/2 users at 15 dB, users 0 and 1 on one beam, odd users decoded
       (every prior at 127 or -128 toward its bit, ``r`` = 65,535) and even
       users without priors (``r`` = 256): 36 subcarriers at stride 5, the
       same slot again with user 0's own priors all wrong and the header
       unchanged, 60 subcarriers at stride 15 with user 2 at ``I_A`` = 0.5,
       and the first mix at a noise variance of 2^32 - 1. User 0's LLRs
       must be equal in the first two jobs and another user's must differ.
       The model's ``T[0][1]`` at the first basepoint must exceed 0.5, and
       at the largest noise variance a unit shift must be negative and the
       matrix must saturate
     - passing in every build, ``T[0][1]`` 0.94 to 0.95, no LLR of user 0
       changed and 349 to 364 of the other users' changed, unit shift -11
   * - ``soft_header_kill``
     - abort and watchdog expiry before ``job_start`` (architecture
       specification, Job engine), a kill before a failing header
     - the header beat of a 2-user job held from its AR: an abort 40 cycles
       later, with a header that passes and with one that fails check
       0x0F, then a watchdog limit of 3,000. While the beat is held
       ``SQ_HEAD`` must stand past the job, no entry may be written and the
       engine must not halt (and stay hung after the expiry). After the
       beat the job completes with 0x04 (``HALT_CAUSE`` 1) or 0x05
       (``HALT_CAUSE`` 4) having read its header alone, then a job with
       priors runs
     - passing in every build
   * - ``soft_check_edges``
     - checks 0x0E and 0x0F at their limits, the smallest code beside a
       bad ``prior_base``
     - the largest prior region (S = 13, N = 3,300, Umax users) ending on
       the last byte below 2^48 with the last header byte set (0x0F) and
       one step past it (0x0E); ``prior_base`` with bit 47 alone without
       the option (0x0E); a start at S, an LLR overlap and a reserved byte
       each beside a bad ``prior_base`` (0x0D, 0x0B, 0x0C); a precision of
       1.0 in the slot of the first interference vector and one below 1.0
       in slot Umax - 1 (0x0F). Then two jobs run, one whose first block
       follows a 2^31-byte boundary, where the region end carries into bit
       24 of its 128-byte units, and one whose region ends on the last byte
       below 2^48
     - passing in every build
   * - ``soft_every_symbol``
     - priors with a channel set at every symbol, beside gating and an
       interference vector
     - a moving channel at 3 dB. 13 symbols and 13 sets at stride 15 with a
       last group of 8 lanes (3 users, 6 in the 16-layer build), in
       beamspace mode with the thresholds of ``gating`` in the FR2 build,
       which must gate in the model. 7 symbols and 7 sets at stride 5 with
       a last group of 4 lanes, 3 users (5) and one interference vector
     - passing in every build, 4,545 gated MACs in the FR2 build
   * - ``soft_check_timing``
     - the check time of a descriptor with soft input (interface
       specification, Descriptor checks), the header read after it, the
       next descriptor after the header beat
     - a plain descriptor, a soft-input one, and soft-input ones failing
       0x0C, 0x0E and 0x0F, each twice from idle with reads of ``SQ_HEAD``
       whose setup phase is in cycle r+39 and r+40 (r+131 and r+132 in the
       16-layer build), which must give the old and the new index. A header
       AR must come after the advance. Then a soft-input job with a plain
       one behind it, whose descriptor must be read after the header beat
     - passing in every build, every header read in the cycle after the
       advance, and the next descriptor read 15 cycles (23 in the 16-layer
       build) after the header beat
   * - ``soft_cancel_saturation``
     - the saturation of ``xs`` and its count, lanes outside the mask
     - 4 users at 20 dB, users 1 and 2 on user 0's beam with their
       estimates scaled by 4, decoded with every prior wrong (``r`` =
       65,535), user 0 without priors, 4 symbols: 36 subcarriers at stride 5
       and 60 at stride 15, whose last groups have noise in their ignored
       prior bytes. The model's functions, run on the basepoint lanes, must
       saturate ``xs`` in at least a quarter of the elements (users times
       symbols) there. The scale of 4 comes from model runs over three plant
       draws of each job in every build: at 9/4 only 2 to 4 elements
       saturate, from 3 on 58% to 98% do, and at 4 from 88% to 97%
     - passing in every build, ``xs`` saturated in 132 of 144 and 107 of 112
       elements at the basepoint lanes (131 of 144 in the FR1 and
       16-layer builds)
   * - ``soft_header_race``
     - a read error on a header beside an abort (interface specification,
       Completion entry)
     - 60-cycle reads. A 2-user job whose header read gets an error gives
       the delay from the header's AR to its beat's R handshake r. Further
       such jobs each take an abort aimed, with the delay seen in the job
       before, at the first cycle from r-1 to r+2 that no abort has yet hit,
       until all four are hit (at most 12 jobs). The job must end with 0x04
       when the abort comes in cycle r or before and with 0x02 from r+1 on,
       where the error and the abort count in the same cycle, having read
       its header alone. Then a job with priors runs
     - passing in every build, the four cycles hit by the first four
       aborts
   * - ``random``
     - random jobs with priors
     - every seed, see Random test
     - seed 1 passing in the FR2 and FR1 builds, with 6 and 5 jobs with
       priors; the other seeds not yet run with the option

The reference model is checked against the bit-accurate NumPy model of the
number format from the cases that ``dv/py/make_model_cases.py --soft`` writes
to ``dv/tests/cases/soft`` and, with ``--users 16``, to
``dv/tests/cases/l16_soft``. A whole-job case gives
the descriptor's fields with the options word last, then Q and the precision
of every user slot (zero without soft input), the estimates and received
vectors as in the channel-set cases, and each user's priors in the order of
its LLRs, ``((s*N + k)*Q + q)``. The bench writes the priors to the prior
region at the addresses of the interface specification, Soft input, and
fills the bytes that the block ignores with a nonzero pattern.

.. list-table::
   :header-rows: 1
   :widths: 24 60 16

   * - Test
     - Stimulus and checks
     - Status
   * - ``model_cross_soft``, ``model_cross_l16_soft``
     - 108 soft-mapper cases (each Q with bytes of 0, plus or minus 1, 38, 39,
       41 and 42, 127, -128, random bytes and small random bytes); 40
       soft-input basepoints with precisions from 1.0 to 255.996, interference
       columns, zero noise variance, two equal columns, a zero vector, weak
       and strong channels (one with floored users whose noise term the formula
       also saturates) and the basepoints of unresolved users (see Unresolved
       users), whose W, inverse bias, ``mu``, ``T``, ``n``, saturations,
       floors and unresolved users are compared; and whole jobs, 29 at 8 user slots
       and 13 at 16: each Q, mixed Q, one user to every slot, interference
       vectors, zero and saturated priors, ``r`` = 1, rank-deficient estimates
       (two users on one beam with ``r`` = 1 at a noise variance of 0 and of
       256, where user 1's pivot is floored), partial groups of 4 and 12 lanes,
       beamspace mode with gating, the FR1 build with two sets, 0 to 10 dB SNR,
       and plain and soft-input jobs in turn on one slot. Every z, LLR and
       count is compared bit for bit
     - passing

At 30 dB SNR the cancellation term of most elements is below an LSB of the
equalizer output and nearly every LLR saturates, so the cases at 0 to 10 dB
carry most of the check of the cancellation and the per-element SINR.

The study's target that soft input raises each set's mean SINR fails (see
Requirements), and the float soft-input detector, with the same estimates,
basepoints and interpolation, gains no more. With 64 antennas and 8 or 16
users at 30 dB the interference that the LMMSE filter leaves is far below the
errors that priors cannot remove: the other users' symbols leaking through
the estimation error of their channels and, between basepoints, through the
interpolated filter. Neither is in ``T``, which is formed from the same
estimates at the basepoints.

Unresolved pairs
~~~~~~~~~~~~~~~~

The tests below give the block a pair of users that the number format does
not resolve beside an independent user (number format specification, Bias
engine, Unresolved users), in every build with the build's prefix. Each test
runs four jobs back to back from one bring-up. Every job has 3 users, 1
symbol and 48 subcarriers at stride 5 in antenna mode, with gating
thresholds of 0. Every user has a single path at delay 0 at the nominal
level, without gain spread, so the channel is the same on every subcarrier.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Job
     - Slot
   * - 0 (case 1)
     - 16-QAM. User 1 has exactly user 0's channel, and user 2 an
       independent one. Exact estimates, whose columns 0 and 1 are checked
       equal in every entry at every basepoint, data at 30 dB and a
       descriptor N0 of 0
   * - 1 and 2 (case 2)
     - the slot of job 0 at a descriptor N0 of 256 and of 1016
   * - 3 (case 3)
     - 64-QAM. The paths of users 0 and 1 are 1e-4 apart in sin(angle), each
       with a phase of its own. Data at 35 dB, whose N0 of 83 is checked, and
       estimates with an error 45 dB below the signal

Every job must complete with status 0, and the scoreboard compares its LLRs,
statistics and completion entry with the reference model. Users 0 and 1 may
give the wrong bit with an LLR magnitude of 100 or more for at most 1% of
their LLRs, which is 1 of 192 at 16-QAM and 2 of 288 at 64-QAM. User 2 must
stay resolved. Its hard decisions (an LLR of 0 counts as wrong) must stay
below a bit error rate of 1e-3, which allows none, and its mean LLR
magnitude must reach::

   L = (1 - exp(-SINR / (4 c^2))) min(127, 2 SINR / c^2)

Here SINR is user 2's unbiased LMMSE SINR at its worst subcarrier, formed by
the plant from the true channels with the larger of the data's noise
variance and the descriptor's N0, plus the estimation error variance of
every user, and ``c^2`` is 10 or 42. An LLR is ``16 SINR t / c^2`` in 1/4
nat and every constellation point has ``|t|`` of 1 or more in every bit, so
``L`` is the mean that a term 6 dB below the float SINR gives when every LLR
whose ``|t|`` the noise takes below 1/2 counts as zero. The exponential
bounds the share of those LLRs. A job whose user 2 has an SINR below 30 dB
fails as not exercised. The LLR checks are made on the model's LLRs and on
the block's, and the log gives every count with its pass condition.

.. list-table::
   :header-rows: 1
   :widths: 20 22 42 16

   * - Test
     - Requirement or finding
     - Stimulus and checks
     - Status
   * - ``unresolved_pair``
     - an unresolved user takes a zero SINR term, and a resolved user keeps
       its term (number format specification, Bias engine, Unresolved
       users)
     - the four jobs without priors
     - passing in every build. No LLR of users 0 and 1 reaches 100. User 2
       has no bit error and a mean LLR magnitude of 127.48 against an ``L``
       of 127.00 in every job, from SINRs of 48.1, 48.1, 42.2 and 51.9 dB.
       Before the rule user 0 gave 77, 78 and 77 wrong LLRs of 100 or more
       in jobs 0 to 2, and users 0 and 1 gave 108 and 46 in job 3
   * - ``soft_unresolved_pair``
     - an unresolved user of a soft-input job takes the largest noise term
       (number format specification, Soft input, Effective channel and
       noise term)
     - the four jobs with the option and a prior header, r = 256 for every
       user, and priors of every bit with a mean of 8 and a standard
       deviation of 8 toward the sent bit, each checked to within 2 on the
       drawn priors
     - passing in every build, with the counts and levels of
       ``unresolved_pair``. Before the rule user 0 gave 4 wrong LLRs of 100
       or more in job 1, and users 0 and 1 gave 16 and 7 in job 3

Random test
~~~~~~~~~~~

The random test draws a list of jobs, the behavior of the memory and of the
software, and the faults of a run from ``+seed``. Three generators are seeded
from it: one for the jobs and their faults, one for the software and one for
the memory stalls. The geometry and fault of every job are drawn before the
run, and the rest of each job (addresses, thresholds, plant) from the same
generator in job order, so that ``+jobs=N``, which keeps the first N jobs of
the list, gives a shorter run of the same jobs for a reproduction.
``+faults=0`` or ``+faults=1`` sets whether faults are drawn, which is
otherwise the case in two seeds out of three.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Descriptor field
     - Draw
   * - subcarriers N
     - whole resource blocks: 1 to 8 in 70% of the jobs, 9 to 40 otherwise,
       and in about half of the seeds one job of 41 to 275 (up to 3,300
       subcarriers)
   * - symbols S
     - 1 to 13, 1 to 6 above 8 resource blocks, 1 or 2 in the long job
   * - users U and Q
     - 1 to 8 users, 1 to 16 in the 16-layer build (1 to 4 in the long job),
       each with Q of 2, 4, 6 or 8
   * - stride and mode
     - stride 5 or 15; beamspace mode in 35% of the FR2 jobs, and in 10% of
       the FR1 jobs, which must complete with descriptor error 0x05
   * - gating thresholds
     - each zero in 45% of the jobs, else 1 to 2,048, or 0 to 65,535 in one
       case out of five
   * - noise variance
     - from the plant's SNR of 0 to 35 dB, zero in 10% of the jobs, or any
       u32 value in 20%
   * - ``h_base``, ``y_base``, ``y_pitch``
     - 128-byte steps above the job's region, the pitch padded by 0 to 3
       steps
   * - ``llr_base``
     - any byte offset, each user in an area of its own or, in 30% of the
       jobs, all users packed in a random order with gaps of 0 to 39 bytes
   * - failing checks
     - 5% of the descriptors fail one check from 0x01 to 0x0C; a reserved
       byte is drawn from 0x34 to 0x39, or in the 16-layer build from 0x07,
       0x38, 0x39 and 0xC0 to 0xFF (0x07 in two draws of 74, the two that
       named 0x06 and 0x07 before byte 0x06 held K)
   * - interference vectors K
     - with ``+irc`` only: 0 to Umax - U, drawn after every other field of
       the job; for half the jobs that fail the users check, U + K =
       Umax + 1 instead of U = 0
   * - soft input
     - from a generator of its own, after every other draw of the job: the
       option in 30% of the jobs (never the long job of ``+wide_job``),
       ``I_A`` of 0, 0.3, 0.5, 0.8 or 1, ``prior_base`` in 128-byte steps
       above the job's region, and check 0x0E or 0x0F failed by 8% of them
   * - cookie
     - 64 random bits

The plant draws line-of-sight or multipath channels, estimation SNRs of 5 to
40 dB, exact estimates in 5% of the jobs, input 20 dB above the nominal level
in 5% and two users on one beam in 4%. With ``+irc``, a job with vectors also
draws its interferers' order (QPSK to 256-QAM) and power (-10 to +10 dB
relative to a user), and a read fault on a channel estimate picks any of the
C columns. The option draws nothing for the seeds that run without it, whose
jobs are those of the table below, and a seed run with it fails unless a job
with vectors ran. Seeds 11 and 12 of the FR2 and FR1 builds and seeds 9 and
10 of the 16-layer build run with it.

The soft-input draws come from a generator seeded from ``+seed`` beside the
other three, so a job without the option does not depend on them. A read fault
of a job with priors falls on its header in one case out of ten and on a prior
block in three, and the expected code of every job with the option is compared
with the model's own checks. A job that fails an earlier check keeps its code,
and with ``BUILD.SOFT`` = 0 the option fails 0x0C. A seed of 20 jobs or more
fails unless it drew the option. Seed 1 drew it for 9 jobs in the FR2 build and
8 in the FR1 build.

The memory's read and write latencies are drawn below a maximum of 1 to 300
cycles per seed and drawn again from time to time. Every channel drops its
ready in one cycle out of 2 to 16, or never. Every 200 to 2,700 cycles one of
AR, R, AW and W together, or B is held for 20 to 400 cycles. Software writes
descriptors in batches of 1 to 6 and rings the doorbell once per batch or
after each descriptor, at random times, with repeated tail writes. Before
enabling the engine it places both rings through ``SQ_HEAD`` and
``CQ_TAIL``, so that both wrap within the first half of the jobs. It takes
the completions in order when irq rises or when it polls, leaves them for
500 to 6,000 cycles at times, and at times places ``CQ_HEAD`` so that the
completion ring is full after one to three more entries. Register traffic
runs meanwhile: reads of every register, writes to read-only, locked,
repositioning and unmapped addresses, strobed ``IRQ_ENABLE`` writes, and
ignored address bits and ``PPROT``. The watchdog limit is 0 in a quarter of
the seeds and 3,000 to 40,000 cycles otherwise.

In a seed with faults, 7% of the jobs get a read error on one channel
estimate or received vector, 7% a write error on 1 to 8 LLR bytes, and 4% each
a descriptor read error or a completion entry write error. Only one halt is
expected at a time. The seed aborts up to twice and lets the watchdog expire
up to once, with the reads and write responses held, at random times while
jobs run. In 40% of these seeds block and memory are reset together with
bursts open, once both rings have wrapped, and an APB access is placed in the
first cycle after reset.

Two options of the test list make sure of the widest job and of a reset in
every build. ``+wide_job`` widens the long job, or job 6 where the seed has
none, to 3,300 subcarriers, and fails unless it completes OK with its LLRs
checked. Its descriptor therefore never fails a check, and in the FR1 build
never asks for beamspace mode, although the draws for both are still made so
that the other jobs of the seed stay the same. Aborts, watchdog expiries and
chance resets wait while it runs. ``+reset_in_traffic`` resets block and
memory once half the jobs are done and the completion entry of the wide job
has been checked, with jobs pending and bursts open, and fails unless the
reset took place. Seeds 9 and 10 of the FR2 and FR1 builds and seeds 3 and 7
of the 16-layer build run with both.

The checks are these:

* a job that completes OK has every LLR byte, every entry field and the
  statistics of the model, and the shadow map sees no stray or repeated
  write;
* at an abort or a watchdog expiry, the jobs that can hold a slot (those
  whose entries are written and the two after them) may end with that status
  or their own, and a killed job (read error, abort, timeout) writes each LLR
  byte at most once and with the model's value, while its statistics are not
  checked;
* a job with a write error writes every byte once, and every byte outside
  the bursts that can hold the failed range (160 bytes either side) equals
  the model;
* every halt shows its cause in ``HALT_CAUSE`` and ``IRQ_STATUS``, a
  descriptor read error leaves ``SQ_HEAD`` on the failing entry, and the
  engine restarts;
* irq is high four cycles after each completion response without error while
  DONE is enabled, and irq in the access cycle of an ``IRQ_STATUS`` read or
  the cycle after it follows the value read and the enable;
* the last-job registers read between two equal reads of ``LAST_SEQUENCE``
  repeat the entry of that sequence, which must not be one that received an
  error response;
* ``SQ_HEAD`` never passes ``SQ_TAIL``, ``CQ_TAIL`` is never more entries
  ahead than jobs are pending, the reset checks of ``reset_sweep`` hold after
  the reset, and both rings wrap.

Each seed ends with one line that gives its jobs (completed and lost to
reset), groups, LLR bytes checked, the errors injected by kind and the
cycles.

The draw is sized by an estimate of the lane-path cycles: each group costs
64 cycles per symbol plus 128, at least 600 (the basepoint units), and each
job 1,500 more. Jobs are drawn until the estimate reaches 250,000 cycles,
with at least 12 and at most 60 jobs, which gives 100,000 to 220,000
simulated cycles. ``+budget=N`` sets another estimate.

The seeds of the test list draw these runs, each run alone from its entry in
the test list (the widest job in subcarriers). A reset
loses the jobs in flight (10 of 19 at seed 9 in both builds), and a
completion write error leaves one job without an entry.

.. list-table::
   :header-rows: 1
   :widths: 8 12 14 18 34 14

   * - Seed
     - Widest job
     - Jobs (FR2 / FR1)
     - LLR bytes checked (FR2 / FR1)
     - Faults injected (FR2 / FR1 where different)
     - Cycles (FR2 / FR1)
   * - 1
     - 1,308
     - 31 / 31
     - 327,616 / 299,448
     - 3 read, 2 write, 1 completion write, 1 abort / 3 read, 2 write, 1 completion write
     - 187,176 / 110,044
   * - 2
     - 456
     - 41 / 41
     - 470,280 / 441,768
     - none
     - 180,137 / 154,918
   * - 3
     - 1,080
     - 31 / 31
     - 346,440 / 344,280
     - none
     - 206,756 / 178,954
   * - 4
     - 2,904
     - 23 / 23
     - 212,704 / 204,752
     - 4 read, 1 write, 1 abort, 1 watchdog / 2 read, 1 write, 1 abort, 1 watchdog
     - 169,557 / 160,512
   * - 5
     - 2,880
     - 23 / 23
     - 311,912 / 245,104
     - 1 read, 2 descriptor read, 1 watchdog / 1 read, 1 descriptor read, 1 abort, 1 watchdog
     - 220,330 / 139,959
   * - 6
     - 732
     - 29 / 29
     - 239,544 / 238,488
     - 2 read, 2 write, 1 descriptor read, 2 abort
     - 168,974 / 143,858
   * - 7
     - 1,740
     - 27 / 27
     - 212,472 / 196,872
     - 1 completion write, 1 abort, 1 reset
     - 128,477 / 144,454
   * - 8
     - 432
     - 40 / 40
     - 459,040 / 314,736
     - 3 read, 4 write, 1 completion write, 2 abort / 3 read, 4 write, 1 completion write, 2 abort, 1 watchdog
     - 183,325 / 136,087
   * - 9
     - 3,300
     - 19 / 19
     - 155,880 / 155,160
     - 1 read, 1 write, 1 reset
     - 158,528 / 132,230
   * - 10
     - 3,300
     - 18 / 18
     - 86,088 / 81,768
     - 1 reset
     - 188,049 / 156,111

The seeds of the 16-layer build draw these runs. A job of this build costs
at least 900 cycles a group in the estimate, so the seeds hold fewer jobs. Its
completion entries of 32 bytes are written in 64-byte beats, two entries to a
beat. The memory model matches an entry error by the bytes that the beat's
strobes enable, so an error can be injected at any ring index without
touching the entry that shares its beat. Seeds 7 and 8 each draw one at an
odd index, and ``l16_read_write_errors`` tests the entry error of this build
at index 0.

.. list-table::
   :header-rows: 1
   :widths: 8 12 10 16 40 14

   * - Seed
     - Widest job
     - Jobs
     - LLR bytes checked
     - Faults injected
     - Cycles
   * - 1
     - 3,072
     - 12
     - 252,624
     - 2 write, 1 abort
     - 246,076
   * - 2
     - 468
     - 27
     - 673,152
     - none
     - 179,797
   * - 3
     - 3,300
     - 12
     - 262,584
     - 1 reset (6 jobs lost)
     - 243,684
   * - 4
     - 2,904
     - 12
     - 222,096
     - 1 read, 1 descriptor read, 1 watchdog
     - 228,637
   * - 5
     - 972
     - 20
     - 393,544
     - 1 write, 1 descriptor read, 1 abort
     - 161,949
   * - 6
     - 1,044
     - 21
     - 187,184
     - 2 read, 2 abort
     - 92,478
   * - 7
     - 3,300
     - 12
     - 82,152
     - 1 read, 1 completion write, 1 abort, 1 reset (4 jobs lost)
     - 214,040
   * - 8
     - 480
     - 28
     - 444,184
     - 3 read, 3 write, 1 completion write, 2 abort, 1 watchdog
     - 176,670

The seeds with ``+irc`` draw these runs.

.. list-table::
   :header-rows: 1
   :widths: 14 10 16 16 14 16 14

   * - Seed
     - Widest job
     - Jobs (with vectors)
     - LLR bytes checked
     - Faults injected
     - Cycles
     - Test
   * - FR2 11
     - 480
     - 48 (27)
     - 567,960
     - none
     - 181,519
     - ``top_fr2_random_11``
   * - FR2 12
     - 456
     - 39 (25)
     - 399,168
     - 5 read, 3 write, 1 descriptor read, 1 abort
     - 182,822
     - ``top_fr2_random_12``
   * - FR1 11
     - 480
     - 48 (25)
     - 450,408
     - none
     - 168,617
     - ``fr1_random_11``
   * - FR1 12
     - 456
     - 39 (24), 23 lost to reset
     - 166,704
     - 5 read, 2 write, 1 descriptor read, 1 reset
     - 83,952
     - ``fr1_random_12``
   * - 16-layer 9
     - 852
     - 24 (13), 18 lost to reset
     - 64,272
     - 1 write, 2 descriptor read, 1 reset
     - 93,125
     - ``l16_random_9``
   * - 16-layer 10
     - 1,044
     - 19 (13)
     - 344,664
     - none
     - 108,480
     - ``l16_random_10``

None of these seeds drew a descriptor with U + K = Umax + 1, which
``irc_limits`` tests in every build.

Every seed of the three builds passes. The write DMA registers the
completion response for its input timing, so irq rises four cycles after the
response, as the interface specification (Operation, Rings) gives.

Requirements
------------

.. list-table::
   :header-rows: 1
   :widths: 50 30 20

   * - Feature or invariant
     - Test
     - Status
   * - LLRs equal the model's, antenna mode, stride 5
     - ``e2e_small``, ``two_jobs``, ``one_rb``, the carrier tests
     - passing
   * - LLRs equal the model's, stride 15
     - ``stride15_idle``, ``two_jobs``
     - passing
   * - LLRs equal the model's, beamspace mode
     - ``beamspace_small``, ``stride15_idle``, ``fr2_carrier`` with
       ``+mode=1``
     - passing
   * - QPSK, 16-, 64- and 256-QAM in one job
     - ``e2e_small``
     - passing
   * - partial last group of 4, 8 and 12 lanes
     - ``beamspace_small`` (4), ``fr2_carrier`` (8), ``one_rb`` (12),
       ``stride15_idle`` (12)
     - passing
   * - unaligned LLR buffers
     - every job (offset 37u + 5)
     - passing
   * - every LLR byte written once, nothing outside the buffers
     - shadow map in every test
     - passing
   * - no lane uses a matrix of another group or job
     - LLR comparison of back-to-back jobs (``two_jobs``, ``read_error``,
       ``overlap_halves``)
     - passing
   * - positive Cholesky diagonal, every floored pivot counted
     - ``rank_deficient``, ``bpu_1``
     - passing
   * - zero thresholds gate nothing
     - gated count in every test with zero thresholds
     - passing
   * - statistics in the completion entry and last-job registers
     - every test with an OK job
     - passing
   * - FR2 carrier within 52,000 cycles, both modes
     - ``fr2_carrier``, ``fr2_carrier`` with ``+mode=1``
     - passing
   * - FR1 carrier within 212,000 cycles
     - ``fr1_carrier``
     - passing
   * - FR1 carrier within 212,000 cycles with 16 users, both strides
     - ``l16_carrier``, ``l16_carrier_stride15``
     - passing
   * - SINR within 0.3 dB of floating point, 8 line-of-sight and 8
       non-line-of-sight sets at 30 dB
     - ``make study`` (bit-accurate NumPy model of the number format, both
       modes, both strides); ``tb_accuracy`` with ``lmmse_sinr.py`` (the SV
       reference model, antenna mode, stride 5)
     - passing in ``make study``, figures in the README (Measured results)
   * - default gating costs at most 0.1 dB and skips 40% of MACs on
       line-of-sight sets
     - ``make study`` at the default thresholds
     - failing in ``make study``: the cost is met, and the share of gated
       MACs is far below 40% at either stride (README, Measured results)
   * - descriptor checks and their order
     - ``desc_errors``, ``desc_bounds``
     - passing
   * - read error, write error, abort, watchdog
     - ``read_error``, ``read_error_prefetch``, ``write_error``,
       ``write_error_all``, ``write_error_bursts``, ``abort``, ``abort_idle``,
       ``abort_cpl``, ``wdog_stall``
     - passing
   * - descriptor read error and completion write error
     - ``desc_read_error``, ``cpl_write_error``
     - passing
   * - watchdog timing, limit of 0 and new limits
     - ``wdog_limits``
     - passing
   * - a descriptor being fetched or checked at a watchdog expiry is dropped
       with SQ_HEAD on it
     - ``wdog_drop`` in every build
     - passing
   * - H frames on the matrix port restart the watchdog (16-layer build)
     - ``l16_wdog_matrix``, ``lane_feeder_l16_1``, ``lane_feeder_l16_2``
     - passing
   * - completion entry error at an odd ring entry (16-layer build)
     - ``l16_cpl_error_odd``
     - passing
   * - registers and APB4 rules
     - ``regs``, ``regs_running``, ``abort_idle``, APB host checks in every
       test
     - passing
   * - a transfer set up in reset waits for the block to leave reset, and
       one of a register hole then fails
     - ``reset_hole`` in every build
     - passing
   * - an abort while idle halts at once, with STATUS 0x8 from the next cycle
     - ``abort_idle_status`` in every build
     - passing
   * - interrupt one cycle after IRQ_STATUS and IRQ_ENABLE
     - ``w1c_race``
     - passing
   * - byte strobes and reserved bits of every register, every hole
     - ``regs_fields`` in every build
     - passing
   * - ``CQ_TAIL``, ``DONE`` and the last-job registers from cycle c+3,
       ``SQ_HEAD`` from r+40 (r+132), ``CTRL`` from the next cycle
     - ``cpl_reg_timing``, ``sq_head_timing``, ``ctrl_timing`` in every
       build
     - passing
   * - every interrupt bit under every mask, W1C of ``HALT`` in the cycle
       it is set
     - ``irq_bits``, ``w1c_halt_race`` in every build
     - passing
   * - the first cause of a halt is kept, and ``IRQ_STATUS.HALT`` follows it
     - ``halt_cause_order``, ``halt_cause_race`` and ``wdog_rule`` in every
       build, and the job engine benches
       against the cycles of the rule
     - passing
   * - ``ENABLE`` cleared or an abort written as a descriptor fetch begins
     - ``doorbell_race`` in every build
     - passing
   * - a ``CQ_HEAD`` write that fills the completion ring as an entry
       starts
     - ``cq_full_race`` in every build
     - passing
   * - a completion entry held by a full ring counts as write activity, so
       the watchdog does not expire, also while the other job waits behind
       it, and the entry is written once the ring has room
     - ``cq_hold_wdog`` in every build, ``wr_dma_hold``,
       ``wr_dma_l16_hold``
     - passing
   * - the fields of ``STATUS`` agree with each other in traffic, stops and
       hangs, and ``SLOTS`` reaches 2
     - ``status_fields`` in every build
     - passing
   * - ``CTRL.ENABLE`` = 1 in the cycles around the end of a stop
     - ``enable_at_halt`` in every build
     - passing
   * - ring indices, full ring, tail passing the head
     - ``ring_full``
     - passing
   * - AXI4 rules of the interface specification
     - memory model checks in every test
     - passing
   * - reset in mid-traffic and an access after reset
     - ``reset_traffic``, ``reset_sweep``
     - passing
   * - reset of the block alone, ports in reset, first cycle after reset
     - ``reset_sweep``, port monitors in every test
     - passing
   * - random descriptors, bus behavior, doorbells, ring wrap, register
       traffic and faults against the model
     - ``random``, 10 seeds in the FR2 and FR1 builds and 8 in the 16-layer
       build (``l16_random_N``)
     - passing
   * - random initial state of the block
     - ``one_rb``, ``two_jobs`` and every test from ``reset_sweep`` on, from
       a two-state random start of ``lup_top``; unit tests from a random
       start of their unit
     - passing
   * - LLRs and statistics of jobs with interference vectors equal the
       model's, every build and mode
     - every test of Interference-rejection combining
     - passing
   * - FR2 carrier with 6 users and 2 interference vectors within 52,000
       cycles, both modes
     - ``top_irc_carrier``, ``top_irc_carrier_beamspace``
     - passing
   * - FR1 and 16-layer carriers with interference vectors within 212,000
       cycles
     - ``fr1_irc_carrier``, ``l16_irc_carrier``
     - passing
   * - statistics of jobs with interference vectors: floors and the
       saturations of the FFT's H frames and of the array over the C
       columns, the other events over the U users
     - ``irc_statistics``, ``irc_rank_deficient``, ``irc_limits``
     - passing
   * - the users check on U + K over the whole K byte, and the bits per
       symbol and LLR bases of the interference columns
     - ``irc_desc_checks``
     - passing
   * - ``BUILD`` bit 3 (IRC) set in every build
     - ``regs``, ``fr1_regs``, ``l16_regs`` and every test of
       Interference-rejection combining
     - passing
   * - a job without interference vectors gives the results of release 1.1
     - every other test, whose plant draws are unchanged for K = 0
     - passing
   * - FR2 carrier with two sets at stride 15 within 52,000 cycles in both
       modes, FR1 and 16-layer within 212,000
     - ``top_cs_carrier``, ``top_cs_carrier_beamspace``, ``fr1_cs_carrier``,
       ``l16_cs_carrier``
     - passing
   * - budgets of a group-segment with 13 sets at both strides
     - ``cs_segment_budget`` in every build
     - passing, mean cycles per group-segment in the README (Measured
       results, Per-symbol channel updates)
   * - SINR within 0.3 dB of floating point with a set at every symbol, f_max
       at 5% of the spacing, 30 dB, 8 line-of-sight and 8 other sets, both
       strides, every build and mode; the sets raise each set's mean SINR
       over one set estimated at symbol 6
     - ``make study`` (``format_study.py --csets``, the NumPy model of the
       number format), which also reports D = 2 and D = 4
     - passing, figures in the README (Measured results, Per-symbol channel
       updates). D = 2 gains at least 3.1 dB and D = 4 at least 4.6 dB
   * - starts field checks (0x0C, 0x0D) and ``BUILD`` bit 4
     - ``cs_desc_checks`` in every build
     - passing
   * - the ``h_base`` region of D sets at its end below 2^48
     - ``cs_region_bound`` in every build
     - passing
   * - a job whose starts field is zero gives the results of release 1.2
     - every other test, whose plant draws are unchanged for a static
       channel, and the random seeds without ``+cs``
     - passing
   * - FR2 carrier with priors within 52,000 cycles in both modes, FR1 and
       16-layer within 212,000
     - ``top_soft_carrier``, ``top_soft_carrier_beamspace``,
       ``fr1_soft_carrier``, ``l16_soft_carrier``
     - passing
   * - LLRs, statistics and completion entries of jobs with priors equal the
       model's, with every other feature, in every build
     - ``soft_small``, ``soft_shapes``, ``soft_limits``, ``soft_errors``,
       ``soft_traffic``, the random seeds
     - passing in every build; random seed 1 of the FR2 build
   * - checks 0x0C, 0x0E and 0x0F, the header read, and ``BUILD`` bit 5
       equal to ``has_soft_input``
     - ``soft_desc_checks`` in every build, ``regs``, ``l16_regs``
     - passing in the FR2 build with the option, and ``l16_regs``
   * - a job without soft input gives the results of release 1.3
     - every other test, and the random seeds, whose jobs without the
       option do not depend on the soft-input draws
     - passing
   * - with soft input, SINR within 0.3 dB and the LLRs' mutual information
       within 0.02 bit of the float soft-input detector at I_A of 0, 0.5 and
       0.9, 8 line-of-sight and 8 other sets at 30 dB, both strides, every
       build and mode
     - ``make study`` (``format_study.py --soft``, the NumPy model of the
       number format)
     - failing in ``make study`` (README, Measured results). The SINR is met
       in every run (worst at 8 users, stride 15, beamspace mode). The mutual
       information is met on the other sets and missed on the line-of-sight
       sets: 8 users at stride 5 0.051 bit
       (antenna mode, I_A of 0) and 0.035 bit (beamspace mode, I_A of 0.5),
       at stride 15 0.039 and 0.033 bit; 16 users 0.036 bit at stride 5 and
       0.045 bit at stride 15. In the 8-user antenna-mode sets at stride 5
       and I_A of 0 the largest differences are those of users of low SINR
       (7 to 20 dB, users that share a direction), whose LLRs do not
       saturate and whose SINR agrees with the float detector within 0.1
       dB. The cause is not established
   * - soft input at I_A of 0.9 raises each set's mean SINR over the same
       job without soft input
     - ``make study``
     - failing in ``make study`` in every run: the least rise is -0.03 to
       -0.00 dB, and the float detector gains at least 0.00 dB (0.01 dB for
       16 users at stride 5 on line of sight), see Soft input

Corner cases
------------

.. list-table::
   :header-rows: 1
   :widths: 50 30 20

   * - Case
     - Test
     - Status
   * - two users on one beam with zero noise variance
     - ``rank_deficient``, ``l16_rank_deficient`` (among 16 users)
     - passing
   * - one resource block
     - ``one_rb``, ``l16_one_rb``
     - passing
   * - full-scale input that saturates the FFT
     - ``fft_full_scale``; ``fft_1`` (full-scale frames, saturation count
       against the model)
     - passing
   * - read error in mid-group while the next job prefetches
     - ``read_error_prefetch`` (error after the next job's first H read),
       ``read_error``, ``l16_read_error``
     - passing
   * - write backpressure while the stride changes between jobs
     - ``stride_backpressure`` (writes stalled from the next job's first H
       read), ``two_jobs``, ``l16_wr_backpressure_stride``
     - passing
   * - matrix halves of two jobs in one unit's double buffer
     - ``overlap_halves``
     - passing
   * - completion entry held behind the next job's chunks under write
       backpressure
     - ``cpl_backpressure``
     - passing
   * - K = Umax - U; U + K = Umax + 1 (error 0x01, nothing read or written);
       an all-zero interference vector
     - ``irc_limits`` in every build; U + K = Umax + 1 can also be drawn by
       the random seeds with ``+irc``
     - passing
   * - an interference vector equal to a user's channel with zero noise
       variance
     - ``irc_rank_deficient`` in every build
     - passing
   * - back-to-back jobs whose K differs while the stride changes under
       write backpressure
     - ``irc_stride_backpressure`` in every build
     - passing in the FR1 and 16-layer builds; the FR2 build's run fails
       the bench's bit error check only (known issue), see
       Interference-rejection combining
   * - a read error on an interference vector's burst while the next job
       prefetches
     - ``irc_read_error`` in every build
     - passing
   * - priors all zero (r = 256), all saturated (r = 65,535), one user,
       Umax users of mixed Q, a partial last group on units 1 and 2, a prior
       block across 4 KB
     - ``soft_shapes`` in every build
     - passing in every build
   * - priors on two users on one beam with zero noise variance
     - ``soft_limits`` in every build
     - passing in every build
   * - a soft-input user whose own pivot is floored takes the largest noise
       term, whose replacement is not a saturation event
     - ``soft_floored`` and ``soft_limits`` in every build, ``model_soft``,
       ``model_soft_l16``, ``model_cross_soft``, ``model_cross_l16_soft``
     - passing in every build
   * - a user that the format does not resolve takes a zero SINR term, or the
       largest noise term with soft input, and no user of an ordinary set is
       unresolved (see Unresolved users)
     - ``model_bpu``, ``model_bpu_l16``, ``model_soft``, ``model_soft_l16``,
       ``model_cross``, ``model_cross_l16``, ``model_cross_irc``,
       ``model_cross_l16_irc``, ``model_cross_soft``, ``model_cross_l16_soft``
     - passing
   * - a pair that the format does not resolve beside an independent user,
       without and with priors: equal channels at N0 of 0, 256 and 1016, and
       paths 1e-4 apart in sin(angle) at 35 dB
     - ``unresolved_pair`` and ``soft_unresolved_pair`` in every build (see
       Unresolved pairs)
     - passing in every build
   * - a read error on a header, and on a prior block while the next job
       prefetches
     - ``soft_errors`` in every build; ``soft_desc_checks``
     - passing in every build
   * - an abort, a watchdog kill and a reset while priors are read
     - ``soft_abort_wdog``, ``soft_traffic`` in every build
     - passing in every build
   * - jobs with and without priors back to back in both orders under
       write backpressure
     - ``soft_traffic`` in every build
     - passing in every build
   * - EXOKAY on R beats of descriptor fetches and of H and Y reads, which
       is no error
     - ``top_read_exokay``, ``l16_read_exokay`` (``e2e_small`` with
       ``+read_exokay_every=7``, EXOKAY on every seventh R beat from the
       first descriptor beat on, LLRs exact); ``rd_dma_exokay``,
       ``rd_dma_l16_exokay`` (one descriptor, H and Y beat each, no error
       flag or pulse, staged data exact)
     - passing

Concurrent requests
-------------------

Each row of the concurrent requests table of the interface specification is
checked as follows.

.. list-table::
   :header-rows: 1
   :widths: 40 40 20

   * - Requests
     - Test
     - Status
   * - W1C write to ``IRQ_STATUS`` in the cycle hardware sets the bit
     - ``w1c_race``
     - passing
   * - doorbell with the ring full, or a ``SQ_TAIL`` that passes the head
     - ``ring_full``
     - passing
   * - abort while idle
     - ``abort_idle``, ``regs``, ``abort_idle_status``
     - passing
   * - abort while a completion entry is being written
     - ``abort_cpl``
     - passing
   * - overlapping LLR regions in one job, of two jobs
     - ``desc_errors``, ``desc_bounds``; ``llr_overlap_jobs``
     - passing
   * - writes to locked and repositioning registers while enabled or busy
     - ``regs``, ``regs_running``
     - passing
   * - ``SQ_TAIL``, ``CQ_HEAD`` and ``IRQ_ENABLE`` written while jobs run
     - ``regs_running``, ``ring_full``, ``w1c_race``
     - passing
   * - ``WDOG_LIMIT`` written while jobs run
     - ``wdog_limits``
     - passing
   * - last-job registers read while a job completes
     - ``regs_running``
     - passing
   * - ``CTRL.ENABLE`` = 1 while stopping or hung
     - ``abort_cpl`` (stopping), ``wdog_limits`` (hung)
     - passing

Design review findings
----------------------

.. list-table::
   :header-rows: 1
   :widths: 50 30 20

   * - Finding
     - Test
     - Status
   * - second H frame into a running basepoint unit, stride 15 from idle
     - ``stride15_idle`` (both modes in the FR2 build); the basepoint unit's
       assertion that it receives no row while building
     - passing
   * - a killed job's buffer halves are never released
     - ``read_error`` (second job completes with exact LLRs), ``abort``
       (abort during the H-only period, restart)
     - passing
   * - reset with AXI bursts open
     - ``reset_traffic`` (memory reset with the block), ``wdog_stall``
       (memory stalls, then resumes)
     - passing
   * - full completion ring trips the watchdog
     - ``cq_full``
     - passing
   * - padded users' zero pivots inflate the statistics
     - ``rank_deficient`` (floors equal the model's, which counts active
       users only)
     - passing
   * - IRC.1, the number format keyed its basepoint rules on U instead of
       the column count C
     - the ``irc_carrier`` test of every build (LLRs and statistics against
       the model, which keys them on C), ``irc_rank_deficient`` (floors of
       an interference column)
     - passing

Bus rules checked
-----------------

The memory model fails the test on any of the following: an ID other than 0,
a read size other than 128 bytes or a write size other than 32 bytes (64 in
the 16-layer build), a burst type other than INCR, a read longer than 16
beats or a write longer than 5 (3 in the 16-layer build), an unaligned
address, a burst across a 4 KB boundary, a nonzero lock, cache, protection or
QoS field, more than 16 read or 32 write bursts outstanding (64 write bursts
in the 16-layer build), a WLAST that does not match the burst length, a valid
dropped or a payload changed before ready, RREADY or BREADY low while a
response is valid, and any valid or ready high while ``rst_ni`` is low. The APB host fails a transfer
that needs a wait state, and an assertion checks that ``pready`` is low in
reset.

The port monitors of ``tb`` take the block as in reset from the assertion of
``rst_ni`` until the first cycle in which RREADY is high after its release.
In that time ``pready``, every valid and both readies must be low. BREADY
must rise together with RREADY, both must stay high until the next reset, and
the block must leave reset within 64 cycles of the release. The resets of
``reset_sweep`` are asserted between clock edges, and the ports are checked
before the next edge.

The AMBA AXI protocol specification (Dependencies between channel handshake
signals) lets a subordinate wait for WVALID before it raises AWREADY, and
forbids a manager to wait for AWREADY before it raises WVALID. The memory
model of ``aw_waits_w`` and the subordinate of ``wr_dma_aw_waits_w`` take
that freedom, and a manager that held WVALID for AWREADY would hang there
with AWVALID high and WVALID low. The top-level memory model and the
subordinate of the write DMA unit bench take W beats ahead of their AW and
write them once the AW arrives.

Coverage
--------

``make coverage-full`` runs every test of ``dv/tests.mk`` whose file list holds
RTL in Verilator, with line and branch counters and the cover points of
``dv/coverage/lup_cover_bind.sv``, which is bound into ``lup_top`` of the
top-level benches. ``make coverage``, which CI runs, leaves out the tests that
``COVERAGE_FULL_ONLY`` of the test list names (see Tests left out of CI's
coverage below) and otherwise works the same way. The counts of every instance
and parameter set of a source line are added. The universe of each build of the
Makefile's ``BUILDS`` is the coverage file of the first test whose file list
names the build's list. Verilator writes every point of the model, reached or
not, and that bench holds the whole build, so the universe lists every point of
the build's RTL and a unit that no test reaches counts as missed. The lines and
branches of a build whose file list defines another user count (``LUP_USERS``)
are compiled and counted apart: each test counts against the universe of the
builds with its own user count, and the units of such a build are reported with
the count appended (``bpu_u16``). Cover points are counted for each build. A
test's hits count only in the build whose file list its own file list names, so
FR2, FR1 and 16-layer points are reported and required apart. The reference
model's tests hold no RTL and are not run. The report, with the tests that it
ran and those left out, every missed point and the annotated sources, is
written to ``build/coverage/report.txt`` and ``build/coverage/annotated`` by
both targets.

``make coverage`` and ``make coverage-full`` fail when any of the following
holds:

* the lines or the branches of the RTL of all builds together are below 90%;
* a cover point of a build is hit by none of that build's tests, unless it is
  excluded for that build;
* a cover point that is excluded for a build is hit by a test of that build;
* a test that holds RTL and that the target runs does not pass or leaves no
  coverage file, or its bench does not build;
* a name of ``COVERAGE_FULL_ONLY`` is not in the test list;
* a line of a coverage file, of the exclusions or of the summary of
  ``verilator_coverage`` cannot be read, or the summary differs from the
  points counted;
* an exclusion matches no point.

Points are left out only through ``dv/coverage/exclusions.txt``, each entry
with its reason. It holds the simulation models of the SRAM macros, which
synthesis replaces, the default arms of case statements that list every
state of their register, and the seven cover points that the FR1 build cannot
reach. A cover entry names the build's file list and the point, and the
report prints the points it excluded. The FR1 build rejects every beamspace
descriptor with check 0x05 and has neither FFT nor gating, so the points
below are excluded there.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Cover point
     - Why the FR1 build cannot hit it
   * - ``job_stride5_beamspace_c``, ``job_stride15_beamspace_c``,
       ``job_irc_beamspace_c``
     - no job in beamspace mode starts
   * - ``job_mode_change_c``
     - every job that starts is in antenna mode
   * - ``y_frame_beamspace_c``
     - no Y frame carries the beamspace tag
   * - ``stat_fft_saturation_c``
     - the FFT statistics increment is tied to zero (``has_fft`` is 0)
   * - ``stat_gated_c``
     - the equalizer gates no MAC (``has_gating`` is 0)

The 16-layer build needs no cover entry, because the bind file compiles the
points that it cannot reach into the 8-user builds only.

.. list-table::
   :header-rows: 1

   * - Measure
     - Required
   * - lines of the RTL
     - 90%
   * - branches of the RTL
     - 90%
   * - cover points hit
     - all, apart from the 7 excluded
   * - tests run
     - all pass

The README (Measured results) gives the figures of both targets. Its cover
points of ``make coverage`` were counted for each build: the FR2 and FR1
points from the coverage files of those builds' tests in CI's subset, with
``fr1_reset_write_bursts`` added, and the 16-layer points from the run
itself. ``make coverage-full`` has not been run on the present sources, and
its release 1.3 figure counted FR2 and FR1 hits together.

No unit has a target of its own. In a ``make coverage`` run of the present
sources only the 16-layer equalizer's branches stay below 90% alone (49 of 56),
and no stimulus can raise them or the interpolator's missed lines. Verilator
5.052 never counts a ``case`` item or an ``if`` arm whose statement is a
``return``, although the function is counted at every call. This leaves the
three items of each of the interpolator's weight functions (``weigh`` and
``weigh_term``) at zero in both user counts, six lines, although ``ipu_1``
calls ``weigh`` 3,621,120 times and ``split`` through those items 2,248,832
times. The same holds for the ``if`` arm of the equalizer's ``saturate``. The
other six missed branches of the 16-layer equalizer, and its one missed line,
are the three conditional operators of ``magnitude``. That build has no gating
(``has_gating`` is 0), and the gating condition tests the option before it
takes either magnitude, so ``magnitude`` is never called there. In ``eq_1`` the
FR2 instance calls it and the FR1 instance does not.

The cover points fall into the groups below. Most are hit by the tests of
their feature. Two need traffic of their own: ``completion_stall_c`` is hit
by ``cpl_backpressure`` and ``halves_two_slots_c`` by ``overlap_halves``.
Every cover point is required in every build. In the 16-layer build,
``completion_stall_c`` is hit by ``l16_cpl_backpressure`` (309 cycles of a
completion entry waiting) and ``reset_write_open_c`` by ``l16_reset_bursts``
and ``l16_reset_write_bursts``. A reset hits that point in its first cycle
only, when the bench's count of open bursts is cleared. The reset of
``l16_reset_bursts`` comes after the first write burst, so it hits the point
only while that burst's response is outstanding (1 cycle).
``l16_reset_write_bursts`` holds the write responses before each of its four
resets, so every reset hits the point whatever the write DMA's timing (4
cycles). No other test of that build hit ``completion_stall_c`` in the last
full coverage run. There ``job_gating_c`` is hit by ``l16_gating``, whose
thresholds the build ignores, and by random seeds. In the FR1 build
``reset_write_open_c`` is hit only by ``fr1_reset_write_bursts`` (4 cycles),
because CI's subset runs no other FR1 test that resets the block with a write
burst open. In that build ``write_error_c`` and ``cpl_write_error_c`` are hit
by ``fr1_write_error_bursts`` (2,887 cycles and 4 entries) and
``fr1_random_1`` (4,055 and 2). In the FR2 build ``reset_write_open_c`` is hit
by ``top_reset_write_bursts`` (4 resets) and ``top_reset_traffic`` (1).
``reset_write_bursts`` fails when a reset finds no write burst open, and
``write_error_bursts`` fails when a planned error response is not sent, a job
ends with another status or the two slots never hold an error at once, so
these points cannot be lost silently by a change of timing.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Group
     - Cover points
   * - job modes
     - both strides in both modes, 1 and 8 users, 1 and 13 symbols, a single
       group, gating thresholds, zero noise variance, unaligned LLR buffer
   * - back-to-back jobs
     - a job starting while the other slot is in use, with a change of
       stride or of mode
   * - LLR chunks
     - QPSK, 16-, 64- and 256-QAM written
   * - frames
     - Y frames of 4, 8, 12 and 16 lanes and in beamspace mode; H frames
       with one and two basepoints, at stride 15, and while a unit builds
   * - kills
     - a kill while the job reads, feeds, builds, holds matrix halves and
       writes, and while the other slot runs
   * - errors
     - descriptor fetch, read, write, completion write and APB errors, and a
       read error while the other slot runs
   * - completion entries
     - every status, and every descriptor check code
   * - reset
     - reset with read bursts and with write bursts open
   * - flow control
     - segment, chunk and completion entry waiting, AR, AW and W stalls, and
       a W stall while the jobs of both slots differ in stride
   * - matrix double buffer
     - both halves of a unit READY or IN USE, and holding two jobs
   * - statistics and interrupt
     - FFT and LLR saturations, floored pivots, gated MACs, the interrupt
   * - interference vectors
     - a job with vectors in antenna mode and, in the 8-user builds, in
       beamspace mode, a job with U + K = Umax, and a job starting while the
       other slot holds a job with another K
   * - channel sets
     - a job with one, two and 13 sets, a Y frame of a partial last group at
       stride 15 served by units 1 and 2, the H ring and the Y ring each
       without room for the next segment, and, in the 8-user builds, an H
       frame waiting behind a Y frame
   * - soft input
     - priors mapped at QPSK, 16-, 64- and 256-QAM and at another Q than
       the user before, a prior block split at 4 KB, a floored pivot and a
       zero NPI in a soft-input job, soft-input and plain frames in the LLR
       unit at once in both orders, checks 0x0E and 0x0F, and a read error
       on a prior header

The cover points of channel sets are given below with a test of
``make coverage`` that hits each in every build and the count of one run of
that test (cycles in which the condition held). The set counts are taken from
the job context when a job starts. ``y_frame_partial_pair1_c`` is the first
beat of a Y frame at stride 15 whose tag names pair 1 and whose lane mask is
not full. A ring is taken as full when the read DMA's walker of that ring holds
a job and its next segment needs more words than the ring has free.
``h_frame_behind_y_c`` holds when the lane feeder's next H frame is loaded and
its units are idle while a Y frame is on the lane path. The bind reaches the
walkers and the lane feeder through hierarchical names, because no port
carries these signals.

.. list-table::
   :header-rows: 1
   :widths: 26 26 16 16 16

   * - Cover point
     - Test
     - FR2
     - FR1
     - 16-layer
   * - ``job_one_set_c``
     - ``cs_stride_backpressure``
     - 1
     - 1
     - 1
   * - ``job_two_sets_c``
     - ``cs_stride_backpressure``
     - 1
     - 1
     - 1
   * - ``job_thirteen_sets_c``
     - ``cs_segment_budget``
     - 2
     - 2
     - 2
   * - ``y_frame_partial_pair1_c``
     - ``cs_partial_pair``
     - 5
     - 5
     - 5
   * - ``h_ring_full_c``
     - ``cs_segment_budget``
     - 29,318
     - 25,136
     - 44,895
   * - ``y_ring_full_c``
     - ``cs_segment_budget``
     - 23,359
     - 19,930
     - 32,472
   * - ``h_frame_behind_y_c``
     - ``cs_short_sets``
     - 58
     - 133
     - not in the build

A job with one set starts in nearly every other test as well. An H frame
waited behind a Y frame for a single cycle in ``cs_stride_backpressure`` and
never in ``cs_segment_budget``, whose group-segments are one symbol long. The
two-set jobs of ``cs_short_sets`` reach it in both 8-user builds.

The cover points of soft input are given below in the same way. Each point
of a Q counts the users whose prior bytes the soft mapper of ``lup_pic``
takes at that Q, and ``prior_mixed_qm_c`` a user mapped at another Q than
the user before it in the same frame. ``prior_block_page_split_c`` is a
burst of a prior block, in the read DMA's burst splitter, that ends at a 4
KB boundary before the block does. ``soft_floor_c`` is a basepoint unit's
statistics increment with floored pivots for a job with soft input, and
``soft_npi_zero_c`` a beat of ``lup_pic`` whose NPI is zero on a lane that
the LLR unit's soft path takes. ``plain_after_soft_c`` and
``soft_after_plain_c`` hold when the equalizer's result of a plain frame
(or of a soft-input frame) reaches the LLR unit while the unit walks a frame
of the other kind or still holds its last steps, which leave the LLR lanes
10 cycles after the walk. ``prior_header_read_error_c`` is the job engine's
error response on a prior header, and the points of checks 0x0E and 0x0F
count completion entries, as those of the other check codes do.

.. list-table::
   :header-rows: 1
   :widths: 26 26 16 16 16

   * - Cover point
     - Test
     - FR2
     - FR1
     - 16-layer
   * - ``prior_qpsk_c``
     - ``soft_shapes``
     - 18
     - 18
     - 30
   * - ``prior_16qam_c``
     - ``soft_shapes``
     - 42
     - 42
     - 54
   * - ``prior_64qam_c``
     - ``soft_shapes``
     - 42
     - 42
     - 54
   * - ``prior_256qam_c``
     - ``soft_shapes``
     - 72
     - 72
     - 84
   * - ``prior_mixed_qm_c``
     - ``soft_shapes``
     - 126
     - 126
     - 162
   * - ``prior_block_page_split_c``
     - ``soft_shapes``
     - 4
     - 4
     - 6
   * - ``soft_floor_c``
     - ``soft_floored``
     - 12
     - 12
     - 24
   * - ``soft_npi_zero_c``
     - ``soft_zero_npi``
     - 30
     - 30
     - 54
   * - ``plain_after_soft_c``
     - ``soft_back_to_back``
     - 1
     - 1
     - 1
   * - ``soft_after_plain_c``
     - ``soft_back_to_back``
     - 1
     - 1
     - 1
   * - ``desc_check_prior_base_c``
     - ``soft_desc_checks``
     - 3
     - 3
     - 3
   * - ``desc_check_prior_header_c``
     - ``soft_desc_checks``
     - 3
     - 3
     - 3
   * - ``prior_header_read_error_c``
     - ``soft_desc_checks``
     - 1
     - 1
     - 1

No other test reaches a zero NPI, because each of their soft-input jobs has
noise or a floored pivot. Of the other tests only ``fr1_random_1`` brings
the two kinds of frame together in the LLR unit (a plain frame during a
soft-input walk), and in the other soft-input tests at least 256 cycles
passed between the end of a walk and the arrival of a frame of the other
kind. In the simulator's runs of ``soft_back_to_back`` a plain frame
arrives during the walk of a soft-input frame, while a soft-input frame
arrives in the first cycle after the walk of a plain frame (FR2 and FR1) or
in the ninth (16-layer). In the FR2 run the lane feeder sent the first
soft-input frame of a job 33 cycles later than the frame period, so the
points count the walk's last steps as well.

Tests left out of CI's coverage
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make coverage`` leaves out the tests below, which add CPU time but few
lines and branches and no cover point, as the coverage file of every test of
a ``make coverage-full`` run shows. Each of them still runs
in ``make test`` (in CI) and in ``make test-verilator``, but a test left out
of ``make coverage`` counts as covered only by ``make coverage-full``. A new
test joins both targets unless ``COVERAGE_FULL_ONLY`` names it.

.. list-table::
   :header-rows: 1
   :widths: 24 38 38

   * - Group
     - Tests
     - Reason
   * - full carriers
     - ``top_fr2_carrier``, ``top_fr2_carrier_beamspace``, ``fr1_carrier``,
       ``l16_carrier``, ``l16_carrier_stride15``, ``fr1_irc_carrier``,
       ``l16_irc_carrier``
     - the longest runs of each build; no line, branch or cover point that
       the other tests miss
   * - random seeds
     - every seed but seed 1 of the FR1 build
     - long runs in every build; the seeds left out add no cover point and one
       line. The report of the same coverage files without the first seeds with
       a wide job (9 in the FR2 and FR1 builds, 3 in the 16-layer build) gives
       the same lines, branches and cover points. Seeds 1 and 9 of the 16-layer
       build add two branches of that build, the ``cond_then`` of line 311 of
       the basepoint unit and the ``else`` of line 178 of the job engine's
       registers, and their one cover point, ``job_gating_c`` of that build, is
       hit by ``l16_gating``. Seeds 1 and 11 of the FR2 build and seed 11 of
       the FR1 build add nothing
   * - directed top-level tests
     - ``top_irc_carrier``, ``l16_users``, ``l16_ring_4k``,
       ``l16_read_error``, ``l16_abort``, ``l16_wr_backpressure_stride``,
       ``l16_reset_traffic``, ``l16_irc_limits``, ``l16_irc_read_error``
     - every line, branch and cover point that they reach is reached by the
       tests kept
   * - unit benches
     - the skid buffer, RAM, reset synchronizer, lane feeder, write DMA,
       FFT, LLR, basepoint unit, interpolator and equalizer benches, and the
       job engine's FR1 bench
     - each a Verilator build of its own; the top-level tests reach all of
       their lines but 2 of the basepoint unit benches, and all of their
       branches but 2 of the other benches and 4 of the basepoint unit
       benches (from the coverage files of a 2-core CI run that still
       counted the basepoint unit and interpolator benches)
   * - formal property wrappers
     - every ``formal_...`` test
     - 11 Verilator builds of their own; no line or branch that the other
       tests miss

The FIFO, read DMA and job engine benches (the FR2 and 16-layer ones) stay
in ``make coverage``, because they reach 6 lines and 11 branches that no
top-level test reaches: the FIFO's flush, the read DMA's prefetch and abort
paths, and the job engine's descriptor handshake, strobed register writes and
counter saturation.

CI and run times
----------------

CI runs ``.ci/run`` on a clean clone. It installs the Python packages, then
runs ``make check``, ``make mutants`` and ``make formal`` in turn, and
``make coverage`` beside them. Both sides get every core, so the cores are
shared twice over and no core idles while one side waits for its last jobs
or has finished. ``nproc`` gives the core count, which is 2 under ``taskset
-c 0,1``. CI must pass within 120 minutes on 2 cores and is held to 75
minutes there, which leaves room for the tests of later features and for
slower machines. It aims at half an hour on 8 cores. On 2 cores every step
waits for a core, so the run takes about half of the CPU time of all steps,
and that total must stay below about 140 minutes.

``.ci/run`` prints the wall time of ``make check``, ``make mutants`` and
``make formal`` as each ends, and ``make coverage`` prints its own at the end
of ``build/coverage.log``. The CPU time (user and system) of each of the four
steps is left in ``build/ci-check.cpu``, ``build/ci-mutants.cpu``,
``build/ci-formal.cpu`` and ``build/ci-coverage.cpu``, in the form of the
records of single tests, so that a CI run gives the share of each step even
where a step keeps no records of its parts (lint and synthesis lint).

CI's ``make test`` leaves out the tests of ``TEST_FULL_ONLY`` in
``dv/tests.mk``, and ``make test-full`` runs every test of the list, in every
closure and before every release. The tests left out are the random seeds
beyond the first of each build with and without interference vectors, and
the carriers that repeat a build and mode that another carrier of the same
target measures: ``l16_carrier_stride15`` beside ``l16_carrier``, and the
beamspace carriers of interference vectors, channel sets and priors beside
their antenna-mode carriers, whose beamspace mode ``top_fr2_carrier_beamspace``
measures. The FR2 stride-5 carrier with two channel sets, which has no
target, runs in ``make test-full`` alone. Every unit bench, every directed
top-level test and one carrier for each throughput target stay in CI. The
seeds are left out because together they took over half of the CPU time of
``make test``.

CI's coverage leaves out the tests of Tests left out of CI's coverage (see
Coverage), which took most of the CPU time of coverage and added almost
nothing to it. The longest runs (``LONG_TESTS``) start first, in
``make test`` and in both coverage targets, ordered by length: the 16-layer
carriers and random seeds, the FR1 carriers, the FR2 and FR1 random seeds,
then the FR2 carriers. ``l16_read_write_errors``, the longest run of
``make coverage``, comes before the FR1 carriers. The Verilator builds of
their benches start first in the same order, so the 16-layer bench, the
longest build, starts before the others. ``make check`` lints the three
builds side by side, ``JOBS`` at a time, and prints the output of each
build in one piece.

make reads the coverage lists (the tests and the universes) only for the
goals that use them (``coverage``, ``coverage-full``, ``coverage-builds``,
``coverage-results``, ``cpu-times`` and targets under ``build/coverage``),
because the coverage script runs when the Makefile is read. ``make
mutants`` calls make once for each baseline and each mutant run (134 times
with the present table), and a call took 0.855 s of CPU time with the lists
against 0.065 s without them, the mean of ten calls of each.

Simulator runs
~~~~~~~~~~~~~~

``make test`` hands the whole list to the simulator as one batch, the
longest tests first (``LONG_TESTS``). The simulator compiles a bench once
for every test with the same compile options (file list, top, and the
module started from a random state with its seed) and runs ``JOBS`` tests at
a time. Each test still leaves its log and result in ``build/test``, with
the exit status at the end of the log, and passes on the same rule as a
single run. A single test (``make TEST_DIR=DIR DIR/NAME.result``) and the
mutants compile on their own.

The simulator threads its runs by default. One thread was measured as an
option, and it took less CPU time for ``l16_random_1`` and more for
``top_fr2_random_1`` with the same logs, so the default is kept.

Verilator builds
~~~~~~~~~~~~~~~~

Verilator builds each bench once, in ``make coverage`` and in ``make
test-verilator`` alike, and every test of the bench runs from that build.
Each setting below gave the same logs and coverage files as the one it
replaced. The CPU times were measured on the shared 8-core machine under the
load of other work, so they are upper bounds.

* The top-level benches (``dv/tb/tb_*.f``) are compiled with ``-O1`` and the
  unit benches without optimization.
* The files of a top-level bench that hold only the bench's own processes
  (its initial blocks, with the tasks they call) are moved to the slow list
  after verilation and compiled without optimization. The design's
  evaluation code and the classes of the model and the bench stay
  optimized. In the FR2 bench with coverage counters these 21 MB of C++
  took 486 s of CPU time at ``-O1`` and 250 s without optimization.
* Functions are split at 1,000 statements (``--output-split-cfuncs``) and
  files at 200,000 (``--output-split``). Every file loads the precompiled
  header of the model, which takes 0.4 s of CPU time in the 16-layer bench,
  so larger files save that cost many times over. At 40,000 the 16-layer
  bench was 401 files, 218 of them of the off-diagonal PE class, and at
  200,000 it is 150. The three top-level builds with coverage counters took
  1,949 s of CPU time instead of 2,115 s.
* Verilator's run-time library is compiled once for each folder, with
  ``-O1``, and copied into every build of it. This took the FIFO unit bench
  from 26.0 s to 7.9 s of CPU time.
* The job engine bench keeps its descriptor rules (the packing, the
  reference checks and the loadings) as static functions of a class in its
  own package. Verilator inlines a function of a module at every call, and
  with 72 inlined copies of the reference check the bench was 28 MB of C++.
  The class functions took its FR2 and 16-layer builds and its build
  without soft input from 248, 269 and 66 s of CPU time to 58, 64 and 32 s.

The top-level bench starts each test in an initial block of its own.
Verilator compiles every task that a process calls into the function of that
process. With all tests called from the main process, that function was a
coroutine of 210,891 lines of C++, which the compiler could optimize only in
far more than the test time limit. With a process per test, the largest
function is the random test's, with 21,445 lines. The macro
``LUP_TB_TEST(NAME)`` in ``tb.sv`` writes each such block: it enters the
name in the list of known tests, waits for the start bit that the main
process sets after reset, and calls ``test_NAME`` when ``+test`` names it.
A new test is its task and one ``LUP_TB_TEST`` line.

The benches and the model keep their coverage counters, although the report
reads only those of the RTL and the cover points. Without them the job
engine bench built in 9% less CPU time, with the same points of the RTL, but
Verilator's random start values then fell differently and the bench drew
other jobs (46 instead of 41 soft-input jobs in ``job_engine_1``), so the
tests would no longer check what they check now. A change of the bench's
structure can do the same: with the descriptor rules in a class declared
inside the bench module, Verilator no longer inlined the module, its
variables took other random start values, and ``job_engine_1`` failed at
time 0. In the bench package the variables keep their names and values.

The 16-layer bench is the largest item of ``make coverage``. A profile of
``l16_desc_errors`` (``perf``) puts 72.5% of the run in the clocked blocks
of the PEs, 16% in those of the rest of the design and under 0.1% in the
classes of the bench and the model. Every PE registers new Booth products at
every clock, whatever its command, and Verilator evaluates each of them.

The PEs take their position (row and column) as constant ports, so every
diagonal PE is one module and every off-diagonal PE another. Verilator still
emits code of its own for every PE instance, because it optimizes each
instance with the signals that drive its ports and its constant position and
writes the instance's name into each assertion message. With the position as
parameters the 16-layer bench with coverage counters was 364 C++ files and
took 1,101 s of CPU time to build, against 430 files and 1,252 s with ports,
with the same log of ``l16_desc_errors``. The settings below were measured on
the top-level benches with coverage counters, the 16-layer one unless
stated, and are not used.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Setting
     - Why it is not used
   * - hierarchical verilation of the two PE modules (a ``hier_block``
       for each, with ``--hierarchical``)
     - With files split at 40,000, the build took 711 s of CPU time and 1.0 GB
       instead of 1,198 s and 3.0 GB, and its runs about a quarter less CPU
       time, with the same LLRs, statistics, completion entries and cycle
       counts. Its coverage files are wrong, however. Each PE instance is a
       library model, which the library's wrapper deletes in its final block
       before Verilator writes the coverage file, so the counters are read from
       freed memory (line 297 of the diagonal PE, which no flat run reaches,
       reads 23,092,955,604). Every PE library also holds a copy of the bench's
       and the model's package counters with the same fault, each wrapper adds
       7 line points in a file of the build folder that the report cannot map
       to a unit, and the wrapper evaluates the PE's outputs more often, which
       raises the counts of the branches of ``lup_bpu`` that depend on them. A
       harness that writes the coverage file before the final blocks
       (``dv/coverage/coverage_main.cpp``, used when ``VERILATOR_HIER_BLOCKS``
       names the blocks) mends the freed counters. The counts still differ
       from the flat build's at 69 of 2,305 RTL points in ``l16_e2e_small``
       and 71 in ``l16_desc_errors`` (``coverage.py compare``), nearly all in
       the PEs' combinational blocks, which the wrapper evaluates at both
       clock edges and at every input change. No point is hit in one build
       and missed in the other, but the counts are not the same, so CI keeps
       the flat build.
   * - the PE modules kept apart (``no_inline``)
     - The PEs are already classes of their own in the flat build, and
       Verilator still writes each of their functions once for every
       instance (the FR2 off-diagonal PE files hold 584 functions named by
       instance), so their code is not shared.
   * - no comments in the C++ (``--decorations none``)
     - 263 MB of C++ and 1,258 s of CPU time with files split at 40,000, no
       less than with them
   * - clang 19 instead of GCC 12, measured on the FR2 bench
     - clang compiles the design's evaluation code faster (370.1 s against
       454.3 s at ``-O1``), but the coroutines of the bench's processes
       cost it half as much again without optimization (515.1 s against
       350.0 s), and all 103 compilations took 898.3 s against 828.9 s,
       with identical logs and coverage files

Measured runs
~~~~~~~~~~~~~

The README (Measured results and Known issues) gives the latest 2-core run
of ``.ci/run``, whose ``make check`` passed on the present sources while the
whole run was not finished. The last run that passed every step on 2 cores,
on a clean clone with an empty HOME under ``taskset -c 0,1``, took 70.5
minutes of wall time and 140.5 minutes of CPU time: ``make check`` 44.3,
``make coverage`` 82.7, ``make formal`` 9.1 and ``make mutants`` 4.4. On
all 8 cores, ``.ci/run`` of slightly older sources passed in 19.1 minutes,
with two other jobs on the machine.

CPU time of each check
~~~~~~~~~~~~~~~~~~~~~~

``make cpu-times`` runs every test of the list alone in the simulator, and
prints the CPU time (user and system) of each test as the table below,
together with that of every coverage build and run, mutant row and proof from
the records that the last ``make coverage``, ``make mutants`` and ``make
formal`` left beside their results. A test run alone compiles its bench
itself, while ``make test`` compiles each bench once for all of its tests, so
each simulator row holds a compilation of a few seconds that CI pays once a
bench. "In CI" says whether ``.ci/run`` runs it. The coverage, mutant and
proof rows are the records of a 2-core run of ``.ci/run``, and the tests ran
alone on another clone of the same sources, six at a time under ``taskset -c
2-7``. In CI's share, the simulator's tests took 41.2 minutes of CPU time
run alone (32.8 in the batch of the 2-core run), the coverage builds 42.0,
the coverage runs 24.3, the mutant rows and their baselines 4.2 and the
proofs 10.4, 122.1 minutes in all. The tests that only ``make test-full``
runs add 29.4 minutes. The table's rows are written by ``make cpu-times``
and are left as it wrote them.

The rows of ``top_wdog_drop``, ``fr1_wdog_drop``, ``l16_wdog_drop``,
``l16_cpl_error_odd`` and ``l16_wdog_matrix`` come from single runs of the
sources that added them (``make TEST_DIR=... NAME.result``, two at a time
under ``taskset -c 2-7``), and add 62 s to the sums above. Their coverage runs
were not measured yet.

The rows of ``top_unresolved_pair``, ``top_soft_unresolved_pair`` and their
FR1 and 16-layer runs come from single runs of the sources that added them,
one at a time without ``taskset`` on a machine shared with other runs, and
add 89.4 s. Their coverage runs were not measured yet.

.. list-table::
   :header-rows: 1

   * - Step
     - Run
     - CPU seconds
     - In CI
   * - simulator
     - ``l16_random_2``
     - 141.3
     - no
   * - simulator
     - ``l16_random_1``
     - 121.4
     - yes
   * - simulator
     - ``l16_random_7``
     - 117.6
     - no
   * - simulator
     - ``l16_random_4``
     - 116.6
     - no
   * - simulator
     - ``l16_random_3``
     - 106.9
     - no
   * - simulator
     - ``l16_random_8``
     - 104.8
     - no
   * - simulator
     - ``l16_carrier_stride15``
     - 92.6
     - no
   * - simulator
     - ``l16_irc_carrier``
     - 91.5
     - yes
   * - simulator
     - ``l16_carrier``
     - 89.1
     - yes
   * - simulator
     - ``l16_cs_carrier``
     - 88.5
     - yes
   * - simulator
     - ``l16_random_9``
     - 86.6
     - yes
   * - simulator
     - ``l16_cs_random``
     - 84.8
     - yes
   * - simulator
     - ``l16_random_10``
     - 82.4
     - no
   * - simulator
     - ``l16_random_6``
     - 80.3
     - no
   * - simulator
     - ``l16_random_5``
     - 77.3
     - no
   * - simulator
     - ``top_fr2_random_3``
     - 54.8
     - no
   * - simulator
     - ``top_fr2_random_11``
     - 50.6
     - yes
   * - simulator
     - ``top_fr2_random_6``
     - 50.0
     - no
   * - simulator
     - ``fr1_random_3``
     - 49.9
     - no
   * - simulator
     - ``top_fr2_random_1``
     - 48.5
     - yes
   * - simulator
     - ``fr1_irc_carrier``
     - 48.2
     - yes
   * - simulator
     - ``top_fr2_random_4``
     - 47.3
     - no
   * - simulator
     - ``l16_cs_segment_budget``
     - 46.9
     - yes
   * - simulator
     - ``top_fr2_random_5``
     - 46.0
     - no
   * - simulator
     - ``top_fr2_random_2``
     - 45.8
     - no
   * - simulator
     - ``fr1_carrier``
     - 45.3
     - yes
   * - simulator
     - ``top_fr2_random_10``
     - 44.9
     - no
   * - simulator
     - ``fr1_cs_carrier``
     - 42.9
     - yes
   * - simulator
     - ``fr1_random_2``
     - 42.4
     - no
   * - simulator
     - ``fr1_random_4``
     - 41.9
     - no
   * - simulator
     - ``top_fr2_random_7``
     - 41.3
     - no
   * - simulator
     - ``top_fr2_random_8``
     - 40.3
     - no
   * - simulator
     - ``fr1_random_5``
     - 40.1
     - no
   * - simulator
     - ``fr1_random_1``
     - 39.4
     - yes
   * - simulator
     - ``fr1_random_8``
     - 37.6
     - no
   * - simulator
     - ``fr1_random_11``
     - 37.5
     - yes
   * - simulator
     - ``l16_read_write_errors``
     - 37.4
     - yes
   * - simulator
     - ``fr1_random_7``
     - 36.9
     - no
   * - simulator
     - ``l16_cs_stride_backpressure``
     - 33.5
     - yes
   * - simulator
     - ``top_fr2_random_12``
     - 31.5
     - no
   * - simulator
     - ``l16_reset_traffic``
     - 30.7
     - yes
   * - simulator
     - ``top_fr2_carrier``
     - 30.1
     - yes
   * - simulator
     - ``l16_desc_errors``
     - 27.7
     - yes
   * - simulator
     - ``l16_users``
     - 27.7
     - yes
   * - simulator
     - ``top_fr2_random_9``
     - 27.5
     - no
   * - simulator
     - ``top_cs_random``
     - 27.5
     - yes
   * - simulator
     - ``fr1_random_6``
     - 27.4
     - no
   * - simulator
     - ``fr1_random_10``
     - 27.2
     - no
   * - simulator
     - ``l16_soft_unresolved_pair``
     - 26.2
     - yes
   * - simulator
     - ``top_cs_carrier``
     - 25.4
     - yes
   * - simulator
     - ``top_irc_carrier``
     - 25.3
     - yes
   * - simulator
     - ``fr1_random_12``
     - 24.6
     - no
   * - simulator
     - ``l16_unresolved_pair``
     - 24.6
     - yes
   * - simulator
     - ``top_cs_carrier_stride5``
     - 24.2
     - no
   * - simulator
     - ``top_irc_carrier_beamspace``
     - 23.6
     - no
   * - simulator
     - ``l16_ring_4k``
     - 23.6
     - yes
   * - simulator
     - ``top_cs_carrier_beamspace``
     - 23.4
     - no
   * - simulator
     - ``l16_cs_short_sets``
     - 23.0
     - yes
   * - simulator
     - ``top_fr2_carrier_beamspace``
     - 22.9
     - yes
   * - simulator
     - ``l16_cpl_backpressure``
     - 22.3
     - yes
   * - simulator
     - ``l16_irc_limits``
     - 21.0
     - yes
   * - simulator
     - ``l16_cs_desc_checks``
     - 21.0
     - yes
   * - simulator
     - ``l16_abort``
     - 20.8
     - yes
   * - simulator
     - ``fr1_cs_random``
     - 20.6
     - yes
   * - simulator
     - ``l16_wr_backpressure_stride``
     - 20.5
     - yes
   * - simulator
     - ``l16_cs_abort``
     - 19.5
     - yes
   * - simulator
     - ``l16_cs_irc``
     - 19.3
     - yes
   * - simulator
     - ``l16_wdog``
     - 19.2
     - yes
   * - simulator
     - ``l16_e2e_all_users``
     - 18.7
     - yes
   * - simulator
     - ``l16_irc_desc_checks``
     - 17.9
     - yes
   * - simulator
     - ``l16_k0_budget``
     - 17.7
     - yes
   * - simulator
     - ``fr1_random_9``
     - 17.2
     - no
   * - simulator
     - ``l16_cs_rank_deficient``
     - 16.9
     - yes
   * - simulator
     - ``l16_read_error``
     - 16.8
     - yes
   * - simulator
     - ``l16_wdog_matrix``
     - 16.5
     - yes
   * - simulator
     - ``l16_irc_llr_saturations``
     - 16.3
     - yes
   * - simulator
     - ``l16_reset_bursts``
     - 15.4
     - yes
   * - simulator
     - ``l16_irc_stride_backpressure``
     - 15.4
     - yes
   * - simulator
     - ``l16_gating``
     - 15.3
     - yes
   * - simulator
     - ``l16_cpl_error_odd``
     - 15.2
     - yes
   * - simulator
     - ``l16_ring_base_enable``
     - 14.9
     - yes
   * - simulator
     - ``top_cq_full``
     - 14.8
     - yes
   * - simulator
     - ``l16_wdog_drop``
     - 14.7
     - yes
   * - simulator
     - ``l16_cs_partial_pair``
     - 14.4
     - yes
   * - simulator
     - ``fr1_cs_stride_backpressure``
     - 14.3
     - yes
   * - simulator
     - ``l16_irc_read_error``
     - 14.1
     - yes
   * - simulator
     - ``l16_rank_deficient``
     - 14.0
     - yes
   * - simulator
     - ``fr1_cs_segment_budget``
     - 14.0
     - yes
   * - simulator
     - ``l16_regs``
     - 13.2
     - yes
   * - simulator
     - ``l16_read_exokay``
     - 12.9
     - yes
   * - simulator
     - ``l16_e2e_small``
     - 12.8
     - yes
   * - simulator
     - ``top_cs_stride_backpressure``
     - 12.7
     - yes
   * - simulator
     - ``top_cs_segment_budget``
     - 12.6
     - yes
   * - simulator
     - ``l16_cpl_error_fetch``
     - 12.0
     - yes
   * - simulator
     - ``top_regs_running``
     - 11.7
     - yes
   * - simulator
     - ``l16_cs_read_error``
     - 11.5
     - yes
   * - simulator
     - ``l16_one_rb``
     - 11.4
     - yes
   * - simulator
     - ``l16_abort_idle``
     - 11.3
     - yes
   * - simulator
     - ``top_reset_sweep``
     - 11.3
     - yes
   * - simulator
     - ``l16_irc_rank_deficient``
     - 11.3
     - yes
   * - simulator
     - ``top_read_error``
     - 11.0
     - yes
   * - simulator
     - ``l16_irc_statistics``
     - 10.7
     - yes
   * - simulator
     - ``top_stride15_idle``
     - 10.4
     - yes
   * - simulator
     - ``top_irc_limits``
     - 10.3
     - yes
   * - simulator
     - ``fr1_reset_sweep``
     - 10.3
     - yes
   * - simulator
     - ``top_soft_unresolved_pair``
     - 10.0
     - yes
   * - simulator
     - ``top_ring_full``
     - 9.9
     - yes
   * - simulator
     - ``top_wdog_stall``
     - 9.9
     - yes
   * - simulator
     - ``top_two_jobs``
     - 9.9
     - yes
   * - simulator
     - ``fr1_soft_unresolved_pair``
     - 9.8
     - yes
   * - simulator
     - ``top_cs_short_sets``
     - 9.7
     - yes
   * - simulator
     - ``top_read_exokay``
     - 9.7
     - yes
   * - simulator
     - ``top_cs_irc``
     - 9.7
     - yes
   * - simulator
     - ``top_unresolved_pair``
     - 9.6
     - yes
   * - simulator
     - ``fr1_ring_full``
     - 9.5
     - yes
   * - simulator
     - ``fr1_unresolved_pair``
     - 9.2
     - yes
   * - simulator
     - ``top_write_error``
     - 8.8
     - yes
   * - simulator
     - ``top_e2e_small``
     - 8.8
     - yes
   * - simulator
     - ``fr1_irc_limits``
     - 8.8
     - yes
   * - simulator
     - ``top_reset_traffic``
     - 8.7
     - yes
   * - simulator
     - ``top_desc_errors``
     - 8.6
     - yes
   * - simulator
     - ``top_cs_rank_deficient``
     - 8.6
     - yes
   * - simulator
     - ``top_irc_stride_backpressure``
     - 8.4
     - yes
   * - simulator
     - ``top_wdog_drop``
     - 8.4
     - yes
   * - simulator
     - ``top_read_error_prefetch``
     - 8.1
     - yes
   * - simulator
     - ``fr1_cs_short_sets``
     - 8.0
     - yes
   * - simulator
     - ``top_cs_desc_checks``
     - 7.9
     - yes
   * - simulator
     - ``top_rank_deficient``
     - 7.8
     - yes
   * - simulator
     - ``fr1_cs_rank_deficient``
     - 7.8
     - yes
   * - simulator
     - ``fr1_regs_running``
     - 7.7
     - yes
   * - simulator
     - ``top_ring_base_enable``
     - 7.7
     - yes
   * - simulator
     - ``top_wdog_limits``
     - 7.5
     - yes
   * - simulator
     - ``top_abort_cpl``
     - 7.5
     - yes
   * - simulator
     - ``top_overlap_halves``
     - 7.5
     - yes
   * - simulator
     - ``fr1_cs_partial_pair``
     - 7.5
     - yes
   * - simulator
     - ``top_irc_read_error``
     - 7.5
     - yes
   * - simulator
     - ``top_irc_statistics``
     - 7.5
     - yes
   * - simulator
     - ``fr1_ring_base_enable``
     - 7.4
     - yes
   * - simulator
     - ``top_desc_bounds``
     - 7.4
     - yes
   * - simulator
     - ``fr1_desc_errors``
     - 7.3
     - yes
   * - simulator
     - ``top_irc_desc_checks``
     - 7.3
     - yes
   * - simulator
     - ``top_cs_abort``
     - 7.2
     - yes
   * - simulator
     - ``top_irc_llr_saturations``
     - 7.1
     - yes
   * - simulator
     - ``top_abort``
     - 7.1
     - yes
   * - simulator
     - ``top_cpl_backpressure``
     - 7.1
     - yes
   * - simulator
     - ``top_stride_backpressure``
     - 7.1
     - yes
   * - simulator
     - ``fr1_wdog_drop``
     - 7.1
     - yes
   * - simulator
     - ``fr1_abort_cpl``
     - 7.0
     - yes
   * - simulator
     - ``top_cs_partial_pair``
     - 7.0
     - yes
   * - simulator
     - ``fr1_cs_irc``
     - 7.0
     - yes
   * - simulator
     - ``fr1_cs_desc_checks``
     - 7.0
     - yes
   * - simulator
     - ``top_beamspace_small``
     - 6.9
     - yes
   * - simulator
     - ``top_cs_read_error``
     - 6.8
     - yes
   * - simulator
     - ``fr1_stride_backpressure``
     - 6.8
     - yes
   * - simulator
     - ``fr1_irc_desc_checks``
     - 6.7
     - yes
   * - simulator
     - ``top_gating``
     - 6.5
     - yes
   * - simulator
     - ``top_desc_read_error``
     - 6.5
     - yes
   * - simulator
     - ``top_cpl_write_error``
     - 6.5
     - yes
   * - simulator
     - ``top_llr_overlap_jobs``
     - 6.4
     - yes
   * - simulator
     - ``fr1_irc_stride_backpressure``
     - 6.3
     - yes
   * - simulator
     - ``fr1_cpl_backpressure``
     - 6.2
     - yes
   * - simulator
     - ``fr1_desc_bounds``
     - 6.2
     - yes
   * - simulator
     - ``top_fft_full_scale``
     - 6.2
     - yes
   * - simulator
     - ``fr1_wdog_limits``
     - 6.2
     - yes
   * - simulator
     - ``fr1_irc_read_error``
     - 6.2
     - yes
   * - simulator
     - ``top_write_error_all``
     - 6.1
     - yes
   * - simulator
     - ``fr1_cs_read_error``
     - 6.0
     - yes
   * - simulator
     - ``fr1_e2e_small``
     - 6.0
     - yes
   * - simulator
     - ``fr1_gating``
     - 6.0
     - yes
   * - simulator
     - ``fr1_overlap_halves``
     - 5.9
     - yes
   * - simulator
     - ``fr1_desc_read_error``
     - 5.9
     - yes
   * - simulator
     - ``fr1_irc_rank_deficient``
     - 5.8
     - yes
   * - simulator
     - ``fr1_irc_statistics``
     - 5.7
     - yes
   * - simulator
     - ``fr1_cpl_write_error``
     - 5.7
     - yes
   * - simulator
     - ``fr1_cs_abort``
     - 5.7
     - yes
   * - simulator
     - ``top_abort_idle``
     - 5.5
     - yes
   * - simulator
     - ``top_cpl_error_fetch``
     - 5.4
     - yes
   * - simulator
     - ``fr1_stride15_idle``
     - 5.1
     - yes
   * - simulator
     - ``top_one_rb``
     - 5.0
     - yes
   * - simulator
     - ``fr1_abort_idle``
     - 4.9
     - yes
   * - simulator
     - ``bpu_l16``
     - 4.9
     - yes
   * - simulator
     - ``fr1_w1c_race``
     - 4.9
     - yes
   * - simulator
     - ``top_irc_rank_deficient``
     - 4.6
     - yes
   * - simulator
     - ``top_w1c_race``
     - 4.4
     - yes
   * - simulator
     - ``fr1_cpl_error_fetch``
     - 4.2
     - yes
   * - simulator
     - ``eq_1``
     - 3.9
     - yes
   * - simulator
     - ``eq_2``
     - 3.9
     - yes
   * - simulator
     - ``fr1_one_rb``
     - 3.7
     - yes
   * - simulator
     - ``eq_l16``
     - 2.7
     - yes
   * - simulator
     - ``top_regs``
     - 2.0
     - yes
   * - simulator
     - ``fr1_regs``
     - 1.7
     - yes
   * - simulator
     - ``bpu_1``
     - 1.6
     - yes
   * - simulator
     - ``fft_1``
     - 1.5
     - yes
   * - simulator
     - ``lane_feeder_l16_2``
     - 1.5
     - yes
   * - simulator
     - ``ipu_l16``
     - 1.4
     - yes
   * - simulator
     - ``ipu_1``
     - 1.4
     - yes
   * - simulator
     - ``formal_lane_feeder_hring_l16_2``
     - 1.3
     - yes
   * - simulator
     - ``lane_feeder_2``
     - 1.2
     - yes
   * - simulator
     - ``formal_wr_dma_1``
     - 1.0
     - yes
   * - simulator
     - ``formal_lane_feeder_2``
     - 1.0
     - yes
   * - simulator
     - ``formal_lane_feeder_1``
     - 1.0
     - yes
   * - simulator
     - ``wr_dma_l16``
     - 1.0
     - yes
   * - simulator
     - ``wr_dma_l16_2``
     - 1.0
     - yes
   * - simulator
     - ``formal_rd_dma_l16_2``
     - 0.9
     - yes
   * - simulator
     - ``formal_lane_feeder_hseq8``
     - 0.9
     - yes
   * - simulator
     - ``formal_llr_queue_l16_1``
     - 0.9
     - yes
   * - simulator
     - ``formal_rd_dma_l16_1``
     - 0.9
     - yes
   * - simulator
     - ``formal_lane_feeder_hring_l16_1``
     - 0.9
     - yes
   * - simulator
     - ``ipu_2``
     - 0.9
     - yes
   * - simulator
     - ``job_engine_l16``
     - 0.9
     - yes
   * - simulator
     - ``formal_lane_feeder_hseq``
     - 0.9
     - yes
   * - simulator
     - ``lane_feeder_l16_1``
     - 0.9
     - yes
   * - simulator
     - ``formal_lane_feeder_hring_2``
     - 0.9
     - yes
   * - simulator
     - ``lane_feeder_1``
     - 0.9
     - yes
   * - simulator
     - ``formal_lane_feeder_hring_1``
     - 0.9
     - yes
   * - simulator
     - ``formal_rd_dma_2``
     - 0.9
     - yes
   * - simulator
     - ``formal_rd_dma_1``
     - 0.8
     - yes
   * - simulator
     - ``formal_llr_queue_l16_2``
     - 0.8
     - yes
   * - simulator
     - ``formal_llr_queue_1``
     - 0.8
     - yes
   * - simulator
     - ``formal_job_engine_1``
     - 0.8
     - yes
   * - simulator
     - ``llr_l16_2``
     - 0.7
     - yes
   * - simulator
     - ``job_engine_2``
     - 0.7
     - yes
   * - simulator
     - ``llr_l16``
     - 0.7
     - yes
   * - simulator
     - ``formal_wr_dma_2``
     - 0.7
     - yes
   * - simulator
     - ``formal_ipu_2``
     - 0.6
     - yes
   * - simulator
     - ``formal_ipu_1``
     - 0.6
     - yes
   * - simulator
     - ``llr_1``
     - 0.6
     - yes
   * - simulator
     - ``wr_dma_1``
     - 0.6
     - yes
   * - simulator
     - ``rd_dma_l16``
     - 0.6
     - yes
   * - simulator
     - ``wr_dma_2``
     - 0.6
     - yes
   * - simulator
     - ``rd_dma_l16_2``
     - 0.6
     - yes
   * - simulator
     - ``rd_dma_l16_irc_random``
     - 0.6
     - yes
   * - simulator
     - ``job_engine_1``
     - 0.6
     - yes
   * - simulator
     - ``rd_dma_1``
     - 0.6
     - yes
   * - simulator
     - ``job_engine_fr1``
     - 0.6
     - yes
   * - simulator
     - ``rd_dma_2``
     - 0.6
     - yes
   * - simulator
     - ``formal_job_engine_2``
     - 0.6
     - yes
   * - simulator
     - ``model_cs_l16``
     - 0.3
     - yes
   * - simulator
     - ``model_job_l16``
     - 0.3
     - yes
   * - simulator
     - ``model_cross_cs``
     - 0.2
     - yes
   * - simulator
     - ``formal_fifo_1``
     - 0.2
     - yes
   * - simulator
     - ``model_cs``
     - 0.2
     - yes
   * - simulator
     - ``model_bpu_l16``
     - 0.2
     - yes
   * - simulator
     - ``model_cross_l16_cs``
     - 0.2
     - yes
   * - simulator
     - ``model_job``
     - 0.2
     - yes
   * - simulator
     - ``bench_parts_l16``
     - 0.2
     - yes
   * - simulator
     - ``rd_dma_exokay``
     - 0.2
     - yes
   * - simulator
     - ``rd_dma_l16_exokay``
     - 0.2
     - yes
   * - simulator
     - ``formal_fifo_2``
     - 0.2
     - yes
   * - simulator
     - ``model_bpu``
     - 0.2
     - yes
   * - simulator
     - ``model_fft``
     - 0.1
     - yes
   * - simulator
     - ``bench_parts``
     - 0.1
     - yes
   * - simulator
     - ``model_cross_l16``
     - 0.1
     - yes
   * - simulator
     - ``common_ram_sp``
     - 0.1
     - yes
   * - simulator
     - ``model_cross_l16_irc``
     - 0.1
     - yes
   * - simulator
     - ``model_cross``
     - 0.1
     - yes
   * - simulator
     - ``model_cross_irc``
     - 0.1
     - yes
   * - simulator
     - ``common_skid_1``
     - 0.1
     - yes
   * - simulator
     - ``common_fifo_1``
     - 0.1
     - yes
   * - simulator
     - ``common_fifo_2``
     - 0.1
     - yes
   * - simulator
     - ``common_skid_2``
     - 0.1
     - yes
   * - simulator
     - ``model_llr``
     - 0.1
     - yes
   * - simulator
     - ``model_llr_l16``
     - 0.1
     - yes
   * - simulator
     - ``common_rst_sync``
     - 0.0
     - yes
   * - coverage build
     - ``dv/tb/tb_l16.f (tb)``
     - 1,226.3
     - yes
   * - coverage build
     - ``dv/tb/tb_fr2.f (tb)``
     - 523.9
     - yes
   * - coverage build
     - ``dv/tb/tb_fr1.f (tb)``
     - 493.0
     - yes
   * - coverage build
     - ``dv/unit/job_engine/test_l16.f (tb_l16)``
     - 124.5
     - yes
   * - coverage build
     - ``dv/unit/job_engine/test.f (tb)``
     - 77.2
     - yes
   * - coverage build
     - ``dv/unit/rd_dma/test.f (tb)``
     - 30.3
     - yes
   * - coverage build
     - ``dv/unit/rd_dma/test_l16.f (tb_l16)``
     - 26.6
     - yes
   * - coverage build
     - ``run-time library``
     - 15.0
     - yes
   * - coverage build
     - ``dv/unit/common/fifo/test.f (tb)``
     - 3.6
     - yes
   * - coverage run
     - ``l16_cs_segment_budget``
     - 193.2
     - yes
   * - coverage run
     - ``l16_cs_stride_backpressure``
     - 153.0
     - yes
   * - coverage run
     - ``l16_read_write_errors``
     - 93.5
     - yes
   * - coverage run
     - ``l16_wdog``
     - 62.1
     - yes
   * - coverage run
     - ``l16_k0_budget``
     - 48.0
     - yes
   * - coverage run
     - ``l16_cs_short_sets``
     - 46.9
     - yes
   * - coverage run
     - ``l16_desc_errors``
     - 41.3
     - yes
   * - coverage run
     - ``fr1_random_1``
     - 37.9
     - yes
   * - coverage run
     - ``l16_irc_llr_saturations``
     - 34.9
     - yes
   * - coverage run
     - ``l16_irc_stride_backpressure``
     - 34.8
     - yes
   * - coverage run
     - ``l16_cpl_backpressure``
     - 34.3
     - yes
   * - coverage run
     - ``l16_cs_irc``
     - 27.7
     - yes
   * - coverage run
     - ``l16_cs_desc_checks``
     - 27.1
     - yes
   * - coverage run
     - ``l16_reset_bursts``
     - 26.6
     - yes
   * - coverage run
     - ``l16_cs_rank_deficient``
     - 25.3
     - yes
   * - coverage run
     - ``l16_irc_desc_checks``
     - 24.7
     - yes
   * - coverage run
     - ``l16_cs_partial_pair``
     - 23.2
     - yes
   * - coverage run
     - ``l16_ring_base_enable``
     - 22.9
     - yes
   * - coverage run
     - ``top_irc_carrier_beamspace``
     - 21.1
     - yes
   * - coverage run
     - ``l16_cs_read_error``
     - 18.9
     - yes
   * - coverage run
     - ``l16_read_exokay``
     - 18.4
     - yes
   * - coverage run
     - ``top_cs_segment_budget``
     - 17.7
     - yes
   * - coverage run
     - ``l16_e2e_all_users``
     - 17.7
     - yes
   * - coverage run
     - ``l16_irc_statistics``
     - 17.2
     - yes
   * - coverage run
     - ``l16_gating``
     - 15.9
     - yes
   * - coverage run
     - ``l16_cs_abort``
     - 15.4
     - yes
   * - coverage run
     - ``l16_e2e_small``
     - 14.7
     - yes
   * - coverage run
     - ``l16_abort_idle``
     - 14.4
     - yes
   * - coverage run
     - ``l16_one_rb``
     - 14.3
     - yes
   * - coverage run
     - ``top_cs_stride_backpressure``
     - 14.2
     - yes
   * - coverage run
     - ``fr1_cs_segment_budget``
     - 13.1
     - yes
   * - coverage run
     - ``l16_cpl_error_fetch``
     - 11.5
     - yes
   * - coverage run
     - ``top_ring_full``
     - 11.2
     - yes
   * - coverage run
     - ``fr1_cs_stride_backpressure``
     - 11.1
     - yes
   * - coverage run
     - ``l16_rank_deficient``
     - 10.8
     - yes
   * - coverage run
     - ``fr1_ring_full``
     - 10.1
     - yes
   * - coverage run
     - ``l16_irc_rank_deficient``
     - 9.3
     - yes
   * - coverage run
     - ``top_reset_sweep``
     - 8.2
     - yes
   * - coverage run
     - ``l16_regs``
     - 7.9
     - yes
   * - coverage run
     - ``fr1_reset_sweep``
     - 6.1
     - yes
   * - coverage run
     - ``top_cq_full``
     - 5.6
     - yes
   * - coverage run
     - ``top_regs_running``
     - 5.2
     - yes
   * - coverage run
     - ``fr1_regs_running``
     - 5.2
     - yes
   * - coverage run
     - ``top_irc_limits``
     - 5.0
     - yes
   * - coverage run
     - ``top_cs_short_sets``
     - 4.8
     - yes
   * - coverage run
     - ``top_abort_cpl``
     - 4.4
     - yes
   * - coverage run
     - ``fr1_cs_short_sets``
     - 4.2
     - yes
   * - coverage run
     - ``top_cs_irc``
     - 4.1
     - yes
   * - coverage run
     - ``top_two_jobs``
     - 4.0
     - yes
   * - coverage run
     - ``fr1_abort_cpl``
     - 3.7
     - yes
   * - coverage run
     - ``fr1_irc_limits``
     - 3.7
     - yes
   * - coverage run
     - ``top_desc_bounds``
     - 3.7
     - yes
   * - coverage run
     - ``top_cpl_backpressure``
     - 3.7
     - yes
   * - coverage run
     - ``fr1_cpl_backpressure``
     - 3.7
     - yes
   * - coverage run
     - ``top_irc_read_error``
     - 3.6
     - yes
   * - coverage run
     - ``fr1_desc_bounds``
     - 3.5
     - yes
   * - coverage run
     - ``top_stride_backpressure``
     - 3.5
     - yes
   * - coverage run
     - ``fr1_irc_stride_backpressure``
     - 3.5
     - yes
   * - coverage run
     - ``fr1_stride_backpressure``
     - 3.4
     - yes
   * - coverage run
     - ``top_overlap_halves``
     - 3.3
     - yes
   * - coverage run
     - ``fr1_overlap_halves``
     - 3.3
     - yes
   * - coverage run
     - ``fr1_irc_read_error``
     - 3.2
     - yes
   * - coverage run
     - ``top_desc_errors``
     - 3.0
     - yes
   * - coverage run
     - ``top_read_error``
     - 2.9
     - yes
   * - coverage run
     - ``top_ring_base_enable``
     - 2.8
     - yes
   * - coverage run
     - ``top_wdog_limits``
     - 2.8
     - yes
   * - coverage run
     - ``top_read_error_prefetch``
     - 2.7
     - yes
   * - coverage run
     - ``top_wdog_stall``
     - 2.6
     - yes
   * - coverage run
     - ``top_cs_desc_checks``
     - 2.6
     - yes
   * - coverage run
     - ``job_engine_l16``
     - 2.6
     - yes
   * - coverage run
     - ``top_cpl_write_error``
     - 2.6
     - yes
   * - coverage run
     - ``top_stride15_idle``
     - 2.6
     - yes
   * - coverage run
     - ``fr1_wdog_limits``
     - 2.5
     - yes
   * - coverage run
     - ``top_irc_statistics``
     - 2.5
     - yes
   * - coverage run
     - ``fr1_cs_irc``
     - 2.5
     - yes
   * - coverage run
     - ``fr1_cs_desc_checks``
     - 2.4
     - yes
   * - coverage run
     - ``top_irc_llr_saturations``
     - 2.4
     - yes
   * - coverage run
     - ``top_desc_read_error``
     - 2.3
     - yes
   * - coverage run
     - ``fr1_cpl_write_error``
     - 2.3
     - yes
   * - coverage run
     - ``top_cs_rank_deficient``
     - 2.1
     - yes
   * - coverage run
     - ``top_irc_desc_checks``
     - 2.1
     - yes
   * - coverage run
     - ``top_cs_abort``
     - 2.1
     - yes
   * - coverage run
     - ``top_cs_read_error``
     - 2.1
     - yes
   * - coverage run
     - ``fr1_ring_base_enable``
     - 2.1
     - yes
   * - coverage run
     - ``top_beamspace_small``
     - 2.0
     - yes
   * - coverage run
     - ``fr1_desc_read_error``
     - 2.0
     - yes
   * - coverage run
     - ``fr1_desc_errors``
     - 2.0
     - yes
   * - coverage run
     - ``top_read_exokay``
     - 2.0
     - yes
   * - coverage run
     - ``top_reset_traffic``
     - 2.0
     - yes
   * - coverage run
     - ``top_gating``
     - 2.0
     - yes
   * - coverage run
     - ``fr1_irc_desc_checks``
     - 1.9
     - yes
   * - coverage run
     - ``fr1_cs_rank_deficient``
     - 1.8
     - yes
   * - coverage run
     - ``top_write_error``
     - 1.8
     - yes
   * - coverage run
     - ``top_e2e_small``
     - 1.8
     - yes
   * - coverage run
     - ``fr1_cs_abort``
     - 1.7
     - yes
   * - coverage run
     - ``top_write_error_all``
     - 1.7
     - yes
   * - coverage run
     - ``top_llr_overlap_jobs``
     - 1.7
     - yes
   * - coverage run
     - ``fr1_e2e_small``
     - 1.7
     - yes
   * - coverage run
     - ``top_abort_idle``
     - 1.6
     - yes
   * - coverage run
     - ``top_cs_partial_pair``
     - 1.6
     - yes
   * - coverage run
     - ``top_rank_deficient``
     - 1.6
     - yes
   * - coverage run
     - ``fr1_cs_read_error``
     - 1.5
     - yes
   * - coverage run
     - ``fr1_irc_statistics``
     - 1.5
     - yes
   * - coverage run
     - ``fr1_cs_partial_pair``
     - 1.4
     - yes
   * - coverage run
     - ``fr1_abort_idle``
     - 1.4
     - yes
   * - coverage run
     - ``top_abort``
     - 1.3
     - yes
   * - coverage run
     - ``top_fft_full_scale``
     - 1.3
     - yes
   * - coverage run
     - ``top_one_rb``
     - 1.3
     - yes
   * - coverage run
     - ``top_cpl_error_fetch``
     - 1.2
     - yes
   * - coverage run
     - ``fr1_stride15_idle``
     - 1.2
     - yes
   * - coverage run
     - ``fr1_gating``
     - 1.2
     - yes
   * - coverage run
     - ``top_irc_rank_deficient``
     - 1.1
     - yes
   * - coverage run
     - ``fr1_cpl_error_fetch``
     - 1.0
     - yes
   * - coverage run
     - ``rd_dma_l16_2``
     - 1.0
     - yes
   * - coverage run
     - ``fr1_irc_rank_deficient``
     - 0.9
     - yes
   * - coverage run
     - ``rd_dma_l16_irc_random``
     - 0.9
     - yes
   * - coverage run
     - ``job_engine_2``
     - 0.9
     - yes
   * - coverage run
     - ``job_engine_1``
     - 0.9
     - yes
   * - coverage run
     - ``rd_dma_l16``
     - 0.8
     - yes
   * - coverage run
     - ``fr1_one_rb``
     - 0.8
     - yes
   * - coverage run
     - ``rd_dma_1``
     - 0.8
     - yes
   * - coverage run
     - ``top_w1c_race``
     - 0.7
     - yes
   * - coverage run
     - ``rd_dma_2``
     - 0.7
     - yes
   * - coverage run
     - ``fr1_w1c_race``
     - 0.7
     - yes
   * - coverage run
     - ``fr1_regs``
     - 0.5
     - yes
   * - coverage run
     - ``top_regs``
     - 0.3
     - yes
   * - coverage run
     - ``common_fifo_1``
     - 0.1
     - yes
   * - coverage run
     - ``common_fifo_2``
     - 0.1
     - yes
   * - coverage run
     - ``rd_dma_exokay``
     - 0.0
     - yes
   * - coverage run
     - ``rd_dma_l16_exokay``
     - 0.0
     - yes
   * - mutant baseline
     - ``bpu_l16``
     - 5.6
     - yes
   * - mutant baseline
     - ``eq_2``
     - 3.9
     - yes
   * - mutant baseline
     - ``eq_1``
     - 3.5
     - yes
   * - mutant baseline
     - ``eq_l16``
     - 2.7
     - yes
   * - mutant baseline
     - ``bpu_1``
     - 2.4
     - yes
   * - mutant baseline
     - ``fft_1``
     - 2.2
     - yes
   * - mutant baseline
     - ``job_engine_l16``
     - 1.8
     - yes
   * - mutant baseline
     - ``lane_feeder_1``
     - 1.8
     - yes
   * - mutant baseline
     - ``ipu_1``
     - 1.7
     - yes
   * - mutant baseline
     - ``ipu_l16``
     - 1.6
     - yes
   * - mutant baseline
     - ``lane_feeder_l16_2``
     - 1.6
     - yes
   * - mutant baseline
     - ``lane_feeder_l16_1``
     - 1.5
     - yes
   * - mutant baseline
     - ``lane_feeder_2``
     - 1.5
     - yes
   * - mutant baseline
     - ``rd_dma_l16_2``
     - 1.5
     - yes
   * - mutant baseline
     - ``job_engine_2``
     - 1.5
     - yes
   * - mutant baseline
     - ``rd_dma_l16_irc_random``
     - 1.5
     - yes
   * - mutant baseline
     - ``rd_dma_l16``
     - 1.5
     - yes
   * - mutant baseline
     - ``job_engine_1``
     - 1.4
     - yes
   * - mutant baseline
     - ``wr_dma_1``
     - 1.4
     - yes
   * - mutant baseline
     - ``job_engine_fr1``
     - 1.4
     - yes
   * - mutant baseline
     - ``rd_dma_2``
     - 1.4
     - yes
   * - mutant baseline
     - ``llr_l16_2``
     - 1.4
     - yes
   * - mutant baseline
     - ``rd_dma_1``
     - 1.3
     - yes
   * - mutant baseline
     - ``wr_dma_2``
     - 1.3
     - yes
   * - mutant baseline
     - ``llr_l16``
     - 1.2
     - yes
   * - mutant baseline
     - ``ipu_2``
     - 1.2
     - yes
   * - mutant baseline
     - ``llr_1``
     - 1.2
     - yes
   * - mutant baseline
     - ``rd_dma_exokay``
     - 0.9
     - yes
   * - mutant baseline
     - ``common_fifo_2``
     - 0.7
     - yes
   * - mutant baseline
     - ``common_fifo_1``
     - 0.6
     - yes
   * - mutant row
     - ``m72``
     - 10.0
     - yes
   * - mutant row
     - ``m45``
     - 8.6
     - yes
   * - mutant row
     - ``m73``
     - 8.0
     - yes
   * - mutant row
     - ``m74``
     - 7.8
     - yes
   * - mutant row
     - ``m56``
     - 5.9
     - yes
   * - mutant row
     - ``m49``
     - 5.3
     - yes
   * - mutant row
     - ``m57``
     - 5.2
     - yes
   * - mutant row
     - ``m38``
     - 4.6
     - yes
   * - mutant row
     - ``m66``
     - 4.5
     - yes
   * - mutant row
     - ``m20``
     - 4.4
     - yes
   * - mutant row
     - ``m04``
     - 4.3
     - yes
   * - mutant row
     - ``m37``
     - 4.2
     - yes
   * - mutant row
     - ``m36``
     - 3.6
     - yes
   * - mutant row
     - ``m64``
     - 3.2
     - yes
   * - mutant row
     - ``m46``
     - 3.1
     - yes
   * - mutant row
     - ``m40``
     - 3.1
     - yes
   * - mutant row
     - ``m41``
     - 3.0
     - yes
   * - mutant row
     - ``m65``
     - 2.8
     - yes
   * - mutant row
     - ``m75``
     - 2.8
     - yes
   * - mutant row
     - ``m47``
     - 2.8
     - yes
   * - mutant row
     - ``m33``
     - 2.6
     - yes
   * - mutant row
     - ``m16``
     - 2.6
     - yes
   * - mutant row
     - ``m55``
     - 2.6
     - yes
   * - mutant row
     - ``m31``
     - 2.6
     - yes
   * - mutant row
     - ``m63``
     - 2.5
     - yes
   * - mutant row
     - ``m32``
     - 2.3
     - yes
   * - mutant row
     - ``m17``
     - 2.3
     - yes
   * - mutant row
     - ``m12``
     - 2.3
     - yes
   * - mutant row
     - ``m87``
     - 2.3
     - yes
   * - mutant row
     - ``m68``
     - 2.2
     - yes
   * - mutant row
     - ``m52``
     - 2.2
     - yes
   * - mutant row
     - ``m50``
     - 2.2
     - yes
   * - mutant row
     - ``m70``
     - 2.2
     - yes
   * - mutant row
     - ``m51``
     - 2.1
     - yes
   * - mutant row
     - ``m80``
     - 2.1
     - yes
   * - mutant row
     - ``m13``
     - 2.1
     - yes
   * - mutant row
     - ``m39``
     - 2.1
     - yes
   * - mutant row
     - ``m34``
     - 1.9
     - yes
   * - mutant row
     - ``m95``
     - 1.9
     - yes
   * - mutant row
     - ``m83``
     - 1.9
     - yes
   * - mutant row
     - ``m78``
     - 1.9
     - yes
   * - mutant row
     - ``m93``
     - 1.9
     - yes
   * - mutant row
     - ``m43``
     - 1.8
     - yes
   * - mutant row
     - ``m84``
     - 1.8
     - yes
   * - mutant row
     - ``m82``
     - 1.8
     - yes
   * - mutant row
     - ``m35``
     - 1.7
     - yes
   * - mutant row
     - ``m81``
     - 1.7
     - yes
   * - mutant row
     - ``m85``
     - 1.7
     - yes
   * - mutant row
     - ``m86``
     - 1.7
     - yes
   * - mutant row
     - ``m62``
     - 1.7
     - yes
   * - mutant row
     - ``m90``
     - 1.7
     - yes
   * - mutant row
     - ``m59``
     - 1.7
     - yes
   * - mutant row
     - ``m18``
     - 1.7
     - yes
   * - mutant row
     - ``m53``
     - 1.7
     - yes
   * - mutant row
     - ``m89``
     - 1.7
     - yes
   * - mutant row
     - ``m61``
     - 1.7
     - yes
   * - mutant row
     - ``m60``
     - 1.7
     - yes
   * - mutant row
     - ``m54``
     - 1.6
     - yes
   * - mutant row
     - ``m23``
     - 1.6
     - yes
   * - mutant row
     - ``m94``
     - 1.6
     - yes
   * - mutant row
     - ``m44``
     - 1.6
     - yes
   * - mutant row
     - ``m25``
     - 1.6
     - yes
   * - mutant row
     - ``m67``
     - 1.6
     - yes
   * - mutant row
     - ``m79``
     - 1.5
     - yes
   * - mutant row
     - ``m58``
     - 1.5
     - yes
   * - mutant row
     - ``m76``
     - 1.4
     - yes
   * - mutant row
     - ``m21``
     - 1.4
     - yes
   * - mutant row
     - ``m24``
     - 1.4
     - yes
   * - mutant row
     - ``m88``
     - 1.4
     - yes
   * - mutant row
     - ``m30``
     - 1.3
     - yes
   * - mutant row
     - ``m91``
     - 1.3
     - yes
   * - mutant row
     - ``m26``
     - 1.3
     - yes
   * - mutant row
     - ``m92``
     - 1.2
     - yes
   * - mutant row
     - ``m01``
     - 1.1
     - yes
   * - proof
     - ``rd_dma_cover``
     - 71.7
     - yes
   * - proof
     - ``rd_dma_cover16``
     - 63.2
     - yes
   * - proof
     - ``rd_dma_order``
     - 30.5
     - yes
   * - proof
     - ``ipu_segment16``
     - 27.7
     - yes
   * - proof
     - ``ipu_ownership16``
     - 27.3
     - yes
   * - proof
     - ``rd_dma_limit16``
     - 26.5
     - yes
   * - proof
     - ``llr_queue_order``
     - 24.8
     - yes
   * - proof
     - ``rd_dma_order16``
     - 24.4
     - yes
   * - proof
     - ``llr_queue_credit16``
     - 24.1
     - yes
   * - proof
     - ``fifo_depth4``
     - 21.7
     - yes
   * - proof
     - ``lane_feeder_hring16``
     - 19.3
     - yes
   * - proof
     - ``rd_dma_hlayout``
     - 19.0
     - yes
   * - proof
     - ``rd_dma_limit``
     - 18.9
     - yes
   * - proof
     - ``lane_feeder_hring8``
     - 18.9
     - yes
   * - proof
     - ``ipu_ownership``
     - 14.4
     - yes
   * - proof
     - ``llr_queue_order16``
     - 14.2
     - yes
   * - proof
     - ``ipu_cover``
     - 14.0
     - yes
   * - proof
     - ``wr_dma_cover``
     - 12.6
     - yes
   * - proof
     - ``rd_dma_hlayout16``
     - 12.1
     - yes
   * - proof
     - ``ipu_segment``
     - 10.4
     - yes
   * - proof
     - ``rd_dma_horder``
     - 10.0
     - yes
   * - proof
     - ``rd_dma_hcover16``
     - 9.2
     - yes
   * - proof
     - ``wr_dma_order4``
     - 8.0
     - yes
   * - proof
     - ``rd_dma_horder16``
     - 7.2
     - yes
   * - proof
     - ``wr_dma_length4``
     - 7.0
     - yes
   * - proof
     - ``job_engine_sequence16``
     - 6.1
     - yes
   * - proof
     - ``llr_queue_credit``
     - 6.0
     - yes
   * - proof
     - ``rd_dma_hcover``
     - 5.8
     - yes
   * - proof
     - ``job_engine_sequence``
     - 5.7
     - yes
   * - proof
     - ``wr_dma_counts4``
     - 5.2
     - yes
   * - proof
     - ``rd_dma_staging``
     - 4.6
     - yes
   * - proof
     - ``rd_dma_credit``
     - 4.3
     - yes
   * - proof
     - ``job_engine_order16``
     - 4.2
     - yes
   * - proof
     - ``rd_dma_staging16``
     - 4.1
     - yes
   * - proof
     - ``fifo_depth3``
     - 3.7
     - yes
   * - proof
     - ``rd_dma_credit16``
     - 3.2
     - yes
   * - proof
     - ``job_engine_order``
     - 3.2
     - yes
   * - proof
     - ``wr_dma_route4``
     - 3.0
     - yes
   * - proof
     - ``llr_queue_data16_4``
     - 2.8
     - yes
   * - proof
     - ``rd_dma_hcredit16``
     - 2.8
     - yes
   * - proof
     - ``rd_dma_hwalk16``
     - 2.6
     - yes
   * - proof
     - ``rd_dma_ywalk16``
     - 2.5
     - yes
   * - proof
     - ``rd_dma_ywalk``
     - 2.3
     - yes
   * - proof
     - ``llr_queue_data4``
     - 2.2
     - yes
   * - proof
     - ``rd_dma_hwalk``
     - 2.0
     - yes
   * - proof
     - ``rd_dma_hcredit``
     - 1.9
     - yes
   * - proof
     - ``lane_feeder_hseq_cover8``
     - 1.7
     - yes
   * - proof
     - ``llr_queue_cover``
     - 1.4
     - yes
   * - proof
     - ``lane_feeder_cover``
     - 1.4
     - yes
   * - proof
     - ``lane_feeder_hseq_cover``
     - 1.3
     - yes
   * - proof
     - ``lane_feeder_hring_cover8``
     - 1.0
     - yes
   * - proof
     - ``fifo_cover``
     - 0.9
     - yes
   * - proof
     - ``lane_feeder_credit``
     - 0.9
     - yes
   * - proof
     - ``lane_feeder_hring_cover16``
     - 0.9
     - yes
   * - proof
     - ``lane_feeder_hseq8``
     - 0.8
     - yes
   * - proof
     - ``lane_feeder_hseq``
     - 0.8
     - yes


Formal proofs
-------------

``make formal`` proves with SymbiYosys, at small sizes, what simulation
misses most easily: ordering, exclusive ownership, nothing lost or
duplicated, and bounds on credits. Every property is also a concurrent
assertion in a simulation test of the test list (``formal_*``), so a bench
that reaches the property checks it as well, and each such test fails when
it reached none. The proofs, their methods and assumptions are described in
the formal proofs description (Formal proofs, Proofs and Assumptions).

.. list-table::
   :header-rows: 1
   :widths: 25 45 30

   * - Unit
     - Properties
     - Method
   * - read DMA, 8-user builds
     - segments leave in walk order, nothing lost or duplicated, for any
       column count C = U + K; at most 16 bursts on one ID; ARs fill each
       staging reservation in order; staging credit; H segments walked in
       group order, each of C vectors per basepoint and starting where the
       job's previous one ended
     - k-induction
   * - read DMA, 16-layer build
     - the same for the Y stream; Y segments walked in group and symbol
       order, the end-of-job marker right after the job's last Y segment;
       H segments leave in walk order, basepoint units rising within a group,
       each of the basepoint's C = U + K vectors and starting where the job's
       previous one ended; H ring reservations never above its free words
     - k-induction
   * - lane feeder, 16-layer build
     - H ring words returned in ring order, exactly the words of each
       segment taken, never more than the ring holds
     - k-induction
   * - LLR output queue, 8 and 16 users
     - chunks and end-of-job tokens leave in push order, nothing lost or
       duplicated; one credit per entry that leaves; a chunk read from its
       own data slot (4 entries)
     - k-induction
   * - write DMA, 32 outstanding writes
     - at most 32 bursts outstanding, counted exactly; each B response routed
       with its burst's slot and kind; AWs at the port in issue order; no W
       burst before its AW is issued, and W never held for AWREADY; W bursts
       in AW order, each of AWLEN + 1 beats
     - k-induction
   * - job engine, 8 users
     - a started job's context held until its slot is free; the slot kept in
       its run state while the read DMA is busy with it
     - k-induction
   * - job engine, lane feeder, interpolator, FIFO
     - as listed in the formal proofs description
     - PDR, k-induction

Mutants
-------

``make mutants`` checks that the unit tests catch deliberate one-line faults
in the RTL. Each row of the mutant table (``dv/mutants/mutants.tsv``) gives
the unit, file and line, whether the line is control logic or datapath, the
fault as old and new text, and the tests that must fail on it. The lines are
drawn with shuf from a byte stream fixed by the round number, so every draw
can be repeated. A round takes at most three rows per unit and class, half of
them in control logic where its lines allow. A row is committed before it is
run and leaves the table only when its mutant does not build or its line is
gone. A later draw only adds rows.

The number of a row that leaves the table goes for good to the list of
retired rows (``dv/mutants/retired.tsv``) with the reason it left. A draw
numbers its rows past the highest number of the table and of that list, so
no number is given twice. ``dv/mutants/run.sh`` fails when a number stands in
both files, or when a number below the highest stands in neither.

Each row is applied to its own copy of the RTL and run against its tests in
the order given. The runner takes the row's old text at its line, or
wherever it occurs exactly once in the file, because an edit above a line
only moves it. The row is killed when a test fails, which includes the
bench's cycle watchdog. A mutant that does not compile under the bench of its
first test, with that build's defines, is no kill, and neither is a run past
the time limit of 300 s. A surviving row gets a new check in its unit test or
is proved equivalent with ``dv/mutants/prove.sh``. At most two rows of the
table carry a waiver, each with its reason. A row with the status ``proved``
carries no waiver. The runner proves it again after its tests in every run,
with the arguments in the row's proof column and within the same time limit,
and the run fails when the proof does not pass.

``dv/mutants/prove.sh`` reads the unit with the defines of the row's first
test and with the parameters that the test's bench sets on the unit, given
as ``NAME=VALUE`` after the row number. It fails when the mutant's netlist
equals the unchanged one, because the line is then not elaborated in that
build and nothing is proved. With ``--cone SIGNAL`` it compares only the
flip-flops of that signal and the combinational logic that feeds them, with
the signals at the edge of that logic as inputs. This covers the whole unit
only when the row's line assigns that signal and nothing else, so the script
refuses a line that is not a nonblocking or continuous assignment to it. The
whole basepoint unit gives eqy more than 22,000 partitions, while the cone
of one register is proved in under a minute.

Rounds
~~~~~~

The table holds 90 rows, 52 in control logic and 38 in datapath. Rounds 9 to
14 drew from lists of candidate lines, given as file and line in
``dv/mutants/roundN_lines.txt``, which ``dv/mutants/draw.py --changed``
writes and ``--lines`` reads. A draw names only the tests of the unit whose
file lists compile the row's file. From round 14 on, a row's test list is
cut after its first run to the tests that kill it, because every listed test
adds a baseline run and a surviving row runs them all.

.. list-table::
   :header-rows: 1
   :widths: 10 22 68

   * - Round
     - Rows in the table
     - Lines drawn from
   * - 1 to 3
     - m01 to m44 (33)
     - logic lines across the units
   * - 4
     - m45 to m54 (9)
     - lines new or changed for the 16-layer build, five control and five
       datapath
   * - 5
     - m55 (1)
     - the LLR output queue, which round 4 missed
   * - 6 to 8
     - m57 to m62 (6)
     - the three modules that the read DMA's and lane feeder's two streams
       share, two rows each
   * - 9
     - m63 to m70 (7)
     - 11 control lines that interference-rejection combining added or
       changed, outside the bias engine, the basepoint unit's PEs and
       reciprocal square root and the read DMA
   * - 10
     - m72 to m76 (5)
     - 70 logic lines that interference-rejection combining and the 16-layer
       retiming changed in the modules that round 9 left out
   * - 11
     - m79 to m94 (12)
     - 95 logic lines that per-symbol channel updates added or changed in the
       job engine (18), lane feeder (52), read DMA (23) and interpolator (2)
   * - 12
     - m96, m97 (2)
     - the interpolator's two stride-15 select lines, after they moved to its
       lane datapath
   * - 13
     - m98 to m109 (12)
     - 242 logic lines of soft input, six control and six datapath rows:
       ``lup_pic`` and its soft mapper, the LLR unit's soft path, the job
       engine's prior checks, the read DMA's prior blocks, the bias engine's
       ``T`` and ``n``, and the basepoint unit's unit columns and loadings
   * - 14
     - m110 to m112 (3)
     - the 3 logic lines of the write DMA that the completion hold added or
       changed. The job engine's only new line passes ``cq_full`` to
       ``cpl_hold_o`` and has no operator that the fault list can change.

Results
~~~~~~~

The whole table (``make mutants JOBS=2``) gives 90 rows: 87 killed, m31 and
m99 proved, and m41 waived. No row survives. The run took 420 s of wall time
and 714 s of CPU time under ``taskset -c 0,1``, including the baselines of
the 39 tests that the rows name and the proofs of m31 and m99. The machine
carried a load of about 16 on its 8 cores, so both figures are upper bounds.
"Killed by" names the first of a row's tests that failed.

.. list-table::
   :header-rows: 1
   :widths: 8 34 10 18 18 12

   * - Row
     - Line
     - Class
     - Fault
     - Killed by
     - Result
   * - m01
     - FIFO, write pointer wrap
     - control
     - wrap value ``'0`` to ``'1``
     - ``common_fifo_1``
     - killed
   * - m04
     - basepoint control, last Gram row
     - control
     - ``&&`` to ``||``
     - ``bpu_1``
     - killed
   * - m07
     - equalizer, magnitude of the real part
     - datapath
     - branches swapped
     - ``eq_1``
     - killed
   * - m08
     - equalizer, magnitude of the imaginary part
     - datapath
     - branches swapped
     - ``eq_1``
     - killed
   * - m09
     - equalizer, W entry against the matrix threshold
     - datapath
     - ``1'b0`` to ``1'b1``
     - ``eq_1``
     - killed
   * - m10
     - equalizer, gated count of a frame
     - control
     - branches swapped
     - ``eq_1``
     - killed
   * - m12
     - FFT stage, rounding constant of a scaled stage
     - datapath
     - ``!=`` to ``==``
     - ``fft_1``
     - killed
   * - m13
     - FFT stage, imaginary shift of a scaled stage
     - datapath
     - ``+`` to ``-``
     - ``fft_1``
     - killed
   * - m16
     - descriptor check, second user of a pair
     - control
     - ``+`` to ``-``
     - ``job_engine_1``
     - killed
   * - m17
     - register file, byte strobe merge
     - datapath
     - branches swapped
     - ``job_engine_1``
     - killed
   * - m18
     - register file, interrupt status clear
     - control
     - ``&&`` to ``||``
     - ``job_engine_1``
     - killed
   * - m20
     - LLR unit, next user
     - control
     - count step 1 to 0
     - ``llr_1``
     - killed
   * - m21
     - LLR unit, modulation from the bit count
     - datapath
     - ``-`` to ``+``
     - ``llr_1``
     - killed
   * - m23
     - LLR lane, negative saturation
     - datapath
     - ``-`` to ``+`` in the exponent
     - ``llr_1``
     - killed
   * - m24
     - Y walker, last symbol
     - control
     - ``1`` to ``0``
     - ``rd_dma_1``
     - killed
   * - m25
     - Y walker, quads of the last group
     - control
     - ``2`` to ``3``
     - ``rd_dma_1``
     - killed
   * - m26
     - Y walker, start from idle
     - control
     - ``||`` to ``&&``
     - ``rd_dma_1``
     - killed
   * - m27
     - write DMA, chunk handoff after its AWs
     - control
     - ``!`` dropped
     - ``wr_dma_1``
     - killed
   * - m28
     - write DMA, first AW of a chunk
     - control
     - ``'0`` to ``'1``
     - ``wr_dma_1``
     - killed
   * - m29
     - write DMA, bursts in flight of a slot
     - control
     - ``-`` to ``+``
     - ``wr_dma_1``
     - killed
   * - m30
     - write DMA offsets, chunk stride
     - datapath
     - ``+`` to ``-``
     - ``wr_dma_1``
     - killed
   * - m31
     - bias engine, argument 2^16 - mu
     - datapath
     - ``1 <<`` to ``0 <<``
     - none
     - proved
   * - m33
     - diagonal PE, pivot floor
     - datapath
     - ``<`` to ``<=``
     - ``bpu_1``
     - killed
   * - m34
     - FFT stage, halved imaginary part
     - datapath
     - shift 1 to 0
     - ``fft_1``
     - killed
   * - m35
     - job statistics, sum of the halves
     - datapath
     - ``+`` to ``-``
     - ``job_engine_1``
     - killed
   * - m36
     - reciprocal square root, output shift
     - datapath
     - ``1`` to ``0``
     - ``bpu_1``
     - killed
   * - m37
     - equalizer, larger part of a magnitude
     - datapath
     - branches swapped
     - ``eq_1``
     - killed
   * - m38
     - equalizer, saturation of a result
     - datapath
     - ``!`` dropped
     - ``eq_1``
     - killed
   * - m39
     - FFT, beamspace flag of a frame
     - control
     - ``&`` to ``|``
     - ``fft_1``
     - killed
   * - m40
     - interpolator lane, rounding constant
     - datapath
     - ``- 1`` to ``- 0``
     - ``ipu_1``
     - killed
   * - m41
     - lane feeder, tag between frames
     - control
     - ``'0`` to ``'1``
     - none
     - waived
   * - m43
     - write DMA offsets, next group offset
     - control
     - ``+`` to ``-``
     - ``wr_dma_1``
     - killed
   * - m44
     - job statistics, high half saturation
     - control
     - ``1'b1`` to ``1'b0``
     - ``job_engine_1``
     - killed
   * - m45
     - basepoint unit, lane-path row select
     - datapath
     - ``take_hi_q`` held low
     - ``bpu_1``
     - killed
   * - m46
     - job engine, last descriptor beat
     - control
     - ``&&`` to ``||``
     - ``job_engine_l16``
     - killed
   * - m47
     - H sequencer, second word loaded
     - control
     - ``&&`` to ``||``
     - ``lane_feeder_l16_1``
     - killed
   * - m49
     - LLR unit, last walk step
     - control
     - ``==`` to ``!=``
     - ``llr_l16``
     - killed
   * - m50
     - LLR lane, magnitude of the real part
     - datapath
     - branches swapped
     - ``llr_l16``
     - killed
   * - m51
     - LLR lane, next level
     - datapath
     - ``-`` to ``+``
     - ``llr_l16``
     - killed
   * - m52
     - LLR lane, rounding constant
     - datapath
     - rounding constant halved
     - ``llr_l16``
     - killed
   * - m53
     - H segment stream, H beats received
     - datapath
     - count step 1 to 0
     - ``rd_dma_l16`` (slot watchdog)
     - killed
   * - m54
     - H walker, start of a slot
     - control
     - ``||`` to ``&&``
     - ``rd_dma_l16`` (slot watchdog)
     - killed
   * - m55
     - LLR output queue, byte placement
     - datapath
     - ``==`` to ``!=``
     - ``llr_l16``
     - killed
   * - m57
     - stream occupancy, free words returned
     - control
     - ``+`` to ``-``
     - ``lane_feeder_l16_1``
     - killed
   * - m58
     - stream occupancy, queued frames of a slot
     - control
     - ``+`` to ``-``
     - ``lane_feeder_l16_1``
     - killed
   * - m59
     - burst splitter, beats left in the page
     - control
     - ``-`` to ``+``
     - ``rd_dma_l16``
     - killed
   * - m60
     - burst splitter, input ready
     - control
     - ``||`` to ``&&``
     - ``rd_dma_l16``
     - killed
   * - m61
     - segment credit, count change
     - datapath
     - ``!=`` to ``==``
     - ``rd_dma_l16``
     - killed
   * - m62
     - segment credit, slot busy
     - control
     - ``'0`` to ``'1``
     - ``rd_dma_l16``
     - killed
   * - m63
     - basepoint unit, active users
     - control
     - held low
     - ``bpu_1``
     - killed
   * - m64
     - basepoint unit, saturation at the forward injection
     - control
     - ``!`` dropped
     - ``bpu_1``
     - killed
   * - m65
     - basepoint unit, injected sample at its minimum
     - control
     - ``==`` to ``!=``
     - ``bpu_1``
     - killed
   * - m66
     - equalizer, skip of a zero weight
     - control
     - ``==`` to ``!=``
     - ``eq_1``
     - killed
   * - m67
     - descriptor check, column count
     - control
     - ``+`` to ``-``
     - ``job_engine_1``
     - killed
   * - m68
     - descriptor check, user count fault
     - control
     - held high
     - ``job_engine_1``
     - killed
   * - m70
     - lane feeder load, offset of a high lane in H
     - control
     - ``1'b0`` to ``1'b1``
     - ``lane_feeder_1``
     - killed
   * - m72
     - off-diagonal PE, Booth digit complement
     - datapath
     - ``~`` dropped
     - ``bpu_l16``
     - killed
   * - m73
     - off-diagonal PE, Gram operand select
     - control
     - held low
     - ``bpu_l16``
     - killed
   * - m74
     - off-diagonal PE, registered x of an update
     - datapath
     - branches swapped
     - ``bpu_l16``
     - killed
   * - m75
     - off-diagonal PE, x of a scale or solve
     - datapath
     - branches swapped
     - ``bpu_1``
     - killed
   * - m76
     - H walker, beats of an H segment
     - control
     - ``-`` to ``+``
     - ``rd_dma_1``
     - killed
   * - m79
     - descriptor check, start below S
     - datapath
     - held high
     - ``job_engine_1``
     - killed
   * - m81
     - descriptor check, set start at symbol 0
     - datapath
     - ``1'b1`` to ``1'b0``
     - ``job_engine_fr1``
     - killed
   * - m82
     - descriptor check, low part of the H region's end
     - control
     - ``+`` to ``-``
     - ``job_engine_fr1``
     - killed
   * - m83
     - descriptor check, high part of the H region's end
     - control
     - ``+`` to ``-``
     - ``job_engine_l16``
     - killed
   * - m84
     - ring address, age of a moved pointer
     - datapath
     - ``-`` to ``+``
     - ``job_engine_fr1``
     - killed
   * - m85
     - lane feeder, activity output
     - datapath
     - ``|`` to ``&``
     - ``lane_feeder_1``
     - killed
   * - m86
     - H sequencer, frame wanted
     - control
     - ``&&`` to ``||``
     - ``lane_feeder_1``
     - killed
   * - m87
     - H sequencer, frame busy
     - control
     - held low
     - ``lane_feeder_1``
     - killed
   * - m91
     - H walker, group done at stride 5
     - control
     - ``!=`` to ``==``
     - ``rd_dma_exokay``
     - killed
   * - m92
     - H walker, two basepoints at stride 5
     - control
     - ``==`` to ``!=``
     - ``rd_dma_exokay``
     - killed
   * - m93
     - H walker, next channel set
     - datapath
     - ``+`` to ``-``
     - ``rd_dma_2``
     - killed
   * - m94
     - H walker, set pitch step
     - control
     - ``+`` to ``-``
     - ``rd_dma_2``
     - killed
   * - m96
     - interpolator lane, left basepoint at stride 15
     - control
     - branches swapped
     - ``ipu_1``
     - killed
   * - m97
     - interpolator lane, right basepoint at stride 15
     - control
     - branches swapped
     - ``ipu_1``
     - killed
   * - m98
     - basepoint unit, unit columns of a soft-input matrix
     - datapath
     - branches swapped
     - ``bpu_1``
     - killed
   * - m99
     - basepoint unit, saturation of a unit column's initial value
     - control
     - ``>`` to ``>=``
     - none
     - proved
   * - m100
     - basepoint unit, unit-column flag of a skewed position
     - control
     - held high
     - ``bpu_1``
     - killed
   * - m101
     - diagonal PE, imaginary part of an output
     - datapath
     - branches swapped
     - ``bpu_1``
     - killed
   * - m102
     - job engine, prior header passed
     - control
     - held high
     - ``job_engine_1``
     - killed
   * - m103
     - job engine, slot status at the header outcome
     - control
     - ``==`` to ``!=``
     - ``job_engine_1``
     - killed
   * - m104
     - per-element SINR, right shift of the NPI's normalization
     - datapath
     - ``- 1`` to ``- 2``
     - ``llr_1``
     - killed
   * - m105
     - per-element SINR, Newton step of the reciprocal
     - datapath
     - ``+`` to ``-``
     - ``llr_sinr_1``
     - killed
   * - m106
     - per-element SINR, saturation of a right-shifted value
     - datapath
     - ``'1`` to ``'0``
     - ``llr_1``
     - killed
   * - m107
     - ``lup_pic`` lane, rounding constant of the cancellation term
     - control
     - user 0 to 1
     - ``pic_1``
     - killed
   * - m108
     - ``lup_pic`` lane, second byte of the interference power
     - datapath
     - shift 8 to 7
     - ``pic_1``
     - killed
   * - m109
     - burst splitter, turn to the prior block after the Y part
     - control
     - ``&&`` to ``||``
     - ``rd_dma_1``
     - killed
   * - m110
     - write DMA, completion entry held before its AW
     - control
     - held low
     - ``wr_dma_hold``
     - killed
   * - m111
     - write DMA, AW of a held entry
     - control
     - ``!`` dropped
     - ``wr_dma_1``
     - killed
   * - m112
     - write DMA, write activity toward the watchdog
     - control
     - held high
     - ``wr_dma_1``
     - killed

m45 lies in the basepoint unit's lane-path input, which only the 8-user builds
use, and m72 to m74 in the off-diagonal PE's registered operand select, which
only the 16-layer build uses. m83 (the high part of the H region's end) is
caught by ``job_engine_l16`` alone, and m87, m91 and m92 by the 8-user tests
alone. m110 passes ``wr_dma_1``, ``wr_dma_2``, ``wr_dma_l16`` and
``wr_dma_l16_2``, which keep ``cpl_hold`` low. ``wr_dma_hold`` fails on it with
an AW of the entry while the entry is held and with ``act_o`` low during the
hold. m111 stops every AW, which hangs the first job of ``wr_dma_1``, and m112
fails that test's count of one ``act_o`` pulse for each write response.

Two rows pass every test and are proved equivalent in every run, each on the
cone of the register that its line assigns. m31 removes the ``1 << MuWidth``
term from the bias engine's second argument, which the ``MuWidth``-bit cast
drops anyway. The runner proves it with ``dv/mutants/prove.sh m31 --cone
arg_q``. m99 changes the comparison ``value > AccMax`` that selects a unit
column's forward initial value into ``value >= AccMax``. At ``value`` equal
to ``AccMax`` both branches give ``AccMax``. The runner proves it with
``dv/mutants/prove.sh m99 --cone unit_init_q``.

Two bench checks catch rows that would otherwise survive or time out. The
lane feeder benches require an activity pulse at most five cycles before
every lane frame, and in the 16-layer build before every H frame on the
matrix port as well, with no pulse that no frame takes. This kills m85. The
read DMA benches end a run with a fatal error when a job holds its slot for a
whole scenario's time limit (200,000 cycles in the 8-user bench, 400,000 in
the 16-layer bench), so a row that hangs a slot is killed before the runner's
time limit.

Waivers
~~~~~~~

m41 is the only waived row, and its waiver is argued and proved only in part.
The row sets the lane tag register to all ones between frames. Its line lies in
the branch of the lane feeder's 16-layer matrix port, so the row names the
16-layer lane feeder tests, which it passes. The same clocked block loads
``lane_q.valid`` from ``beat_valid`` under the same reset, so ``lane_o.tag``
differs only while ``lane_o.valid`` is low. No other logic of the unit reads
``lane_q``, and its assertions read the tag only with valid high. The row
changes the register and the unit's output, so it is equivalent neither on the
register's cone, as m31 and m99 are, nor at the ports, and
``dv/mutants/prove.sh`` cannot prove it. A check of the cone of ``lane_q``,
read as the 16-layer build, fails on the tag bits alone. In the 16-layer build
the lane feeder's output reaches the basepoint units, whose lane input drives
no logic there, and the interpolator, which carries the tag down its pipeline
to the equalizer. The proof ``eq_tag4`` (Formal proofs, Proofs) shows that the
equalizer never reads its input tag while valid is low. The basepoint units and
the interpolator are not proved.

Retired rows
~~~~~~~~~~~~

These numbers are not in the table and are never given again.

.. list-table::
   :header-rows: 1
   :widths: 8 16 76

   * - Row
     - Unit
     - Reason
   * - m02
     - not recorded
     - It left before the table was first committed, and its line and reason
       were not recorded.
   * - m03
     - not recorded
     - It left before the table was first committed, and its line and reason
       were not recorded.
   * - m05
     - not recorded
     - It left before the table was first committed, and its line and reason
       were not recorded.
   * - m06
     - not recorded
     - It left before the table was first committed, and its line and reason
       were not recorded.
   * - m11
     - not recorded
     - It left before the table was first committed, and its line and reason
       were not recorded.
   * - m14
     - interpolator
     - Its old text was already gone when the first rows of the table were
       run.
   * - m15
     - job engine
     - Its line moved to the completion writer.
   * - m19
     - lane feeder
     - The unit idle check of the Y sequencer went with the single-stream H
       sequencing.
   * - m22
     - LLR unit
     - Its line was joined with the next one.
   * - m32
     - basepoint unit
     - Its line went when the Z RAM's write enable left out the unit columns
       of soft input.
   * - m42
     - lane feeder
     - Its line went when the Y and H sequencers took their queue counts from
       the shared occupancy module.
   * - m48
     - lane feeder
     - Its line went when the Y and H sequencers took their free-word return
       from the shared occupancy module.
   * - m56
     - LLR unit
     - Its line went when the 8-user builds' LLR queue took four banks, one
       word of a chunk in each, as in the 16-layer build.
   * - m69
     - lane feeder
     - The H sequencer's column mask on the old context register went with the
       single-stream H sequencing.
   * - m71
     - lane feeder
     - The column mask of the Y sequencer went with the single-stream H
       sequencing.
   * - m77
     - read DMA
     - Its line went with the single-stream H walk of the 8-user builds. Round
       11 gave the number again, to the row retired as m95.
   * - m78
     - interpolator
     - The right-basepoint select at stride 15 moved to the interpolator's
       lane datapath, where it reads the units' rows from a port (drawn again
       as m97).
   * - m80
     - job engine
     - Its line went when the reserved check took in the options byte and the
       prior base left the reserved bytes.
   * - m88
     - lane feeder
     - The Y sequencer's literal units of a stride-15 pair went when the
       pair's units were written once in the package.
   * - m89
     - lane feeder
     - The Y sequencer's literal units of a stride-15 pair went when the
       pair's units were written once in the package.
   * - m90
     - lane feeder
     - Its line went when a soft-input Y frame's issue also waited for its
       prior words.
   * - m95
     - interpolator
     - The left-basepoint select at stride 15 moved to the interpolator's lane
       datapath, where it reads the units' rows from a port (drawn again as
       m96).

Known gaps
----------

* The gating requirement is measured by ``make study`` only, not by a
  top-level test.
* Two kills of one job in the same cycle (read error, timeout and abort) are
  not aimed at, because the cycle of a kill is not visible at the ports.
  ``wdog_limits`` checks that an abort after a timeout keeps the first kill.
* The counters of a killed job are not checked, because the specification
  leaves open how many events are counted before the job drains.
* The watchdog restart by frames on the lane path is not visible at the
  ports. ``wdog_limits`` stalls the data before the first frame, so that the
  expiry window follows from the R beats and reads alone. ``l16_wdog_matrix``
  sees the Y frames of the 16-layer build through the spacing of their first
  LLR writes and the H frames only through the expiry that they hold off.
* Where a held completion entry waits is not visible at the ports.
  ``cq_hold_wdog`` tells the write side from the job engine by the delay
  from the freeing ``CQ_HEAD`` write to the entry's AW, which is 2 cycles
  against 4 in every build. In the sweep only the two steps that fill the
  ring 1 and 2 cycles before the AW reach the write side, so the test also
  holds an entry there behind a chunk of a younger job. Whether the last
  chunk that the younger job has before the hold waits ahead of the entry
  or behind it is not visible, so that chunk may be written during the
  hold, and a fault that let it alone pass the entry would not be caught.
  A fault that let a later chunk pass would be.
* The time a descriptor spends in its checks is not visible at the ports.
  ``wdog_drop`` places the expiry in the check with the smallest limit, one
  cycle after the descriptor's last beat, which the check time of the
  architecture specification (Jobs and slots) allows, and the job engine's
  benches measure that time on every descriptor they check.
* A unit's two matrix halves holding different jobs, and a completion entry
  waiting for the write port, are not visible at the ports.
  ``overlap_halves`` and ``cpl_backpressure`` check the port events that lead
  to them, and the cover points ``halves_two_slots_c`` and
  ``completion_stall_c`` show in ``make coverage`` that they occur.
* The block starts no AXI4 transfer of its own after reset, so the first
  cycle after reset is checked on RREADY, BREADY and APB, and the first
  burst follows as soon as software has programmed the engine.
* With interference vectors, the lanes past the last basepoint of a partial
  group hold that basepoint's matrix, whose nulls and gains drift from the
  channels. The accuracy target bounds only the difference to the
  floating-point detector, which makes the same bit errors, and not the
  error rate of these lanes, so ``top_irc_stride_backpressure`` fails the
  scoreboard's bit error limit and is a known issue (see
  Interference-rejection combining).
* The unit pair that serves a stride-15 group-segment is not visible at the
  ports. ``cs_partial_pair`` gives the partial group to pair 1 by the count
  of stride-15 group-segments since reset, and only the LLRs against the
  model show that the pair's matrices were used.
* The per-group-segment budgets are checked at the ports through the
  spacing of each group-segment's first LLR write, which the write DMA's
  queue can smooth. ``cs_segment_budget`` checks the mean spacing and the
  whole job, not each group-segment alone.
* The plant holds the channel within a symbol and takes data symbols as
  consecutive OFDM symbols, so it models neither inter-carrier interference
  nor the time taken by reference-signal symbols.

Lupine-MUD interface
====================

Lupine-MUD is controlled through an APB4 register file and works on jobs that
software places in memory. Each job is described by a descriptor on a
submission ring. The block fetches descriptors in ring order, reads the channel
estimates and received vectors of the job through its AXI4 read manager, writes
the LLRs of every user through its AXI4 write manager and finally writes a
32-byte entry to a completion ring. Two jobs can be in flight at once. Jobs
start and complete in descriptor order.

Every multi-byte field in memory and in the registers is little-endian.
Addresses are 48 bits wide.

The block is built in three forms from the same sources. The FR2 build
(``lup_fr2``) and the FR1 build (``lup_fr1``), the 8-user builds, detect up
to 8 users. The 16-layer build (``lup_l16``) detects up to 16 users and has
the options of the FR1 build. Where the builds differ, this specification
gives the value of each. The 16-layer build differs from the FR1 build only in
the items below.

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Item
     - 8-user builds
     - 16-layer build
   * - users per job
     - 1 to 8
     - 1 to 16
   * - users and interference vectors per job
     - at most 8
     - at most 16
   * - descriptor
     - 128 bytes, one read beat
     - 256 bytes, one burst of two read beats
   * - ``SQ_BASE`` alignment
     - 128 bytes
     - 256 bytes
   * - write data width
     - 256 bits, 32 strobes
     - 512 bits, 64 strobes
   * - write bursts outstanding
     - at most 32
     - at most 64

Ports
-----

The block has one clock and one reset. The request and response structs are
type parameters of ``lup_top`` and default to the types of ``lup_pkg``. Their
field names follow the AXI4 and APB4 signal names in lower case without the
channel prefix (``ar.addr`` for ARADDR, ``r.last`` for RLAST, ``pready``).
Every build has the ports below, with the write data width that the table
above gives for it.

.. list-table::
   :header-rows: 1
   :widths: 18 8 22 52

   * - Port
     - Dir
     - Type
     - Function
   * - ``clk_i``
     - in
     - logic
     - clock, 450 MHz
   * - ``rst_ni``
     - in
     - logic
     - active-low asynchronous reset, release synchronized inside the block
   * - ``apb_req_i``
     - in
     - ``apb_req_t``
     - APB4 completer request: ``paddr`` (12 bits), ``pprot``, ``psel``,
       ``penable``, ``pwrite``, ``pwdata`` (32 bits), ``pstrb``
   * - ``apb_rsp_o``
     - out
     - ``apb_rsp_t``
     - APB4 completer response: ``pready``, ``prdata``, ``pslverr``
   * - ``axi_rd_req_o``
     - out
     - ``axi_rd_req_t``
     - AXI4 read manager, AR channel and RREADY
   * - ``axi_rd_rsp_i``
     - in
     - ``axi_rd_rsp_t``
     - AXI4 read manager, ARREADY and R channel (1,024-bit data)
   * - ``axi_wr_req_o``
     - out
     - ``axi_wr_req_t``
     - AXI4 write manager, AW and W channels and BREADY (256-bit data, 512-bit
       in the 16-layer build)
   * - ``axi_wr_rsp_i``
     - in
     - ``axi_wr_rsp_t``
     - AXI4 write manager, AWREADY, WREADY and B channel
   * - ``irq_o``
     - out
     - logic
     - level interrupt

APB4 completer
~~~~~~~~~~~~~~

The register file decodes ``paddr[11:2]``, and the two low address bits are
ignored. A transfer completes with ``pready`` high in its first access cycle
(no wait states), and a read returns the values the registers held in its
setup cycle. ``pprot`` is ignored. ``pstrb`` selects the bytes written in
every writable register, including the write-1 bits of ``CTRL`` and
``IRQ_STATUS``. A read or write of an address that holds no register completes
with ``pslverr`` high, reads zero and changes nothing. A write to a read-only
register or to a locked register completes without error and is ignored.

AXI4 read manager
~~~~~~~~~~~~~~~~~

The read manager issues only the AR channel and accepts R. Its properties:

* every burst uses ARID 0, so data return in request order
* ARSIZE is 7 (128 bytes), ARBURST is INCR, ARLEN is at most 15
* no burst crosses a 4 KB boundary, and every address is 128-byte aligned
* at most 16 bursts are outstanding
* ARLOCK, ARCACHE, ARPROT and ARQOS are zero
* RREADY is low in reset, rises in the first cycle after the block leaves
  reset and then stays high

A descriptor fetch is a single-beat burst in the 8-user builds and a two-beat
burst (ARLEN 1) in the 16-layer build. An R beat whose RRESP has bit 1 set
(SLVERR or DECERR) is an error, and a descriptor fetch with an error on
either beat fails as a whole. An EXOKAY beat is taken as OKAY.

AXI4 write manager
~~~~~~~~~~~~~~~~~~

The write manager issues AW and W and accepts B. Its properties:

* every burst uses AWID 0
* AWSIZE is 5 (32 bytes) in the 8-user builds and 6 (64 bytes) in the
  16-layer build, AWBURST is INCR, and a burst carries at most one LLR chunk
  (at most 5 beats in the 8-user builds, 3 in the 16-layer build)
* no burst crosses a 4 KB boundary, and every address is aligned to the beat
  size (32 bytes, 64 in the 16-layer build)
* WSTRB marks exactly the bytes the block writes, and bytes outside the LLR
  buffers and completion entries are never written
* at most 32 bursts are outstanding in the 8-user builds, and at most 64 in
  the 16-layer build
* AWLOCK, AWCACHE, AWPROT and AWQOS are zero
* BREADY is low in reset, rises in the first cycle after the block leaves
  reset and then stays high

W bursts follow the order of their AWs. WVALID never waits for AWREADY, so a
burst's W beats may be presented, and taken, before its AW is accepted, as
AXI4 permits. A B response whose BRESP has bit 1 set is an error.

Reset
~~~~~

``rst_ni`` is asserted asynchronously. The block leaves reset on the third
rising edge of ``clk_i`` after ``rst_ni`` rises, and RREADY, BREADY and
``pready`` are high from the cycle after that edge. While the block is in
reset, no port accepts or starts a transfer: ``pready`` is low, and no AXI
valid or ready is driven high. Reset returns every unit to idle, every
register to its reset value and both rings to empty (all ring indices zero).
Bursts that are open when reset is asserted are lost, so ``rst_ni`` must be
asserted together with the reset of the interconnect, or while ``STATUS.BUSY``
is low.

Interrupt
~~~~~~~~~

``irq_o`` is high while any bit of ``IRQ_STATUS & IRQ_ENABLE`` is set, and it
follows those registers one cycle later.

Registers
---------

.. list-table::
   :header-rows: 1
   :widths: 10 20 10 12 48

   * - Offset
     - Name
     - Access
     - Reset
     - Function
   * - 0x000
     - ``ID``
     - RO
     - 0x4C55_5013
     - block identifier and version
   * - 0x004
     - ``BUILD``
     - RO
     - build
     - build options and dimensions
   * - 0x008
     - ``CTRL``
     - RW
     - 0
     - enable and abort
   * - 0x00C
     - ``STATUS``
     - RO
     - 0
     - engine state
   * - 0x010
     - ``IRQ_STATUS``
     - W1C
     - 0
     - interrupt causes
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - 0
     - interrupt mask, 1 enables
   * - 0x018
     - ``HALT_CAUSE``
     - RO
     - 0
     - cause of the last halt
   * - 0x01C
     - ``WDOG_LIMIT``
     - RW
     - 0
     - bits 31:0, watchdog limit in cycles, 0 disables the watchdog (see
       Watchdog)
   * - 0x020
     - ``SQ_BASE_LO``
     - RW, locked
     - 0
     - submission ring base, bits 31:7 (bits 6:0 read zero), bits 31:8 in the
       16-layer build (bits 7:0 read zero)
   * - 0x024
     - ``SQ_BASE_HI``
     - RW, locked
     - 0
     - submission ring base, bits 47:32 in bits 15:0
   * - 0x028
     - ``SQ_TAIL``
     - RW
     - 0
     - bits 5:0, index of the next entry software will write (doorbell)
   * - 0x02C
     - ``SQ_HEAD``
     - RO, RW when idle
     - 0
     - bits 5:0, index of the next entry the block will fetch
   * - 0x030
     - ``CQ_BASE_LO``
     - RW, locked
     - 0
     - completion ring base, bits 31:5 (bits 4:0 read zero)
   * - 0x034
     - ``CQ_BASE_HI``
     - RW, locked
     - 0
     - completion ring base, bits 47:32 in bits 15:0
   * - 0x038
     - ``CQ_HEAD``
     - RW
     - 0
     - bits 5:0, index of the next entry software will read
   * - 0x03C
     - ``CQ_TAIL``
     - RO, RW when idle
     - 0
     - bits 5:0, index of the next entry the block will write
   * - 0x040
     - ``LAST_STATUS``
     - RO
     - 0
     - status word of the last completion entry written
   * - 0x044
     - ``LAST_SATURATIONS``
     - RO
     - 0
     - saturations of the last completed job
   * - 0x048
     - ``LAST_FLOORS``
     - RO
     - 0
     - floored pivots of the last completed job
   * - 0x04C
     - ``LAST_GATED``
     - RO
     - 0
     - gated complex MACs of the last completed job
   * - 0x050
     - ``LAST_SEQUENCE``
     - RO
     - 0
     - sequence number of the last completion entry written
   * - 0x054
     - ``LAST_COOKIE_LO``
     - RO
     - 0
     - cookie of the last completed job, bits 31:0
   * - 0x058
     - ``LAST_COOKIE_HI``
     - RO
     - 0
     - cookie of the last completed job, bits 63:32

Bits not listed in the field tables read zero and ignore writes. "Locked"
registers ignore writes while ``STATUS.ENABLED`` or ``STATUS.BUSY`` is set.
``SQ_HEAD`` and ``CQ_TAIL`` take writes only while both are clear, so that
software can reposition the rings of a disabled, idle engine, and ignore them
otherwise.

ID and BUILD
~~~~~~~~~~~~

``ID`` identifies the block and its version (release 1.3).

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Value
   * - 31:8
     - ``BLOCK``, the characters "LUP"
     - 0x4C5550
   * - 7:4
     - ``MAJOR``, major version
     - 1
   * - 3:0
     - ``MINOR``, minor version
     - 3

``BUILD`` gives the options and dimensions of the build.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - FR2 build
     - FR1 build
     - 16-layer build
   * - 0
     - ``VARIANT`` (0 FR2, 1 FR1)
     - 0
     - 1
     - 1
   * - 1
     - ``FFT``, beamspace mode available
     - 1
     - 0
     - 0
   * - 2
     - ``GATING``, magnitude gating available
     - 1
     - 0
     - 0
   * - 3
     - ``IRC``, jobs may carry interference vectors
     - 1
     - 1
     - 1
   * - 4
     - ``CSETS``, jobs may give channel sets
     - 1
     - 1
     - 1
   * - 5
     - ``SOFT``, jobs may give a-priori LLRs (soft input)
     - ``has_soft_input``
     - ``has_soft_input``
     - ``has_soft_input``
   * - 15:8
     - ``LANES``
     - 16
     - 16
     - 16
   * - 23:16
     - ``ANTENNAS``
     - 64
     - 64
     - 64
   * - 31:24
     - ``USERS``
     - 8
     - 8
     - 16

Software tells the 16-layer build by ``USERS``, because its ``VARIANT`` is
that of the FR1 build. ``SOFT`` is the ``has_soft_input`` field of the build's
configuration. A build that reads ``SOFT`` = 0 takes bit 0 of the options byte
as a reserved bit.

CTRL
~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Function
   * - 0
     - ``ENABLE``
     - RW
     - 1 lets the engine fetch descriptors. Clearing it stops further fetches,
       and jobs in flight run to completion.
   * - 1
     - ``ABORT``
     - W1, reads 0
     - kills the jobs in flight and halts the engine

A write of ``CTRL`` takes effect in the cycle after its access cycle. A write
of ``ENABLE`` = 1 is ignored while ``STATUS.STOPPING`` or
``STATUS.HUNG`` is set. Writing ``ENABLE`` = 1 clears ``STATUS.HALTED``. A
write with both bits set aborts, and ``ENABLE`` ends up clear. Hardware clears
``ENABLE`` on every halt.

STATUS
~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Function
   * - 0
     - ``ENABLED``
     - copy of ``CTRL.ENABLE``
   * - 1
     - ``BUSY``
     - a descriptor is being fetched or checked, or a slot is in use
   * - 2
     - ``STOPPING``
     - an abort or halt is in progress, and jobs still hold slots or a
       descriptor fetch is outstanding
   * - 3
     - ``HALTED``
     - the engine has halted, cleared by writing ``CTRL.ENABLE`` = 1
   * - 4
     - ``HUNG``
     - the watchdog has expired, and jobs still hold slots or a descriptor
       fetch is outstanding
   * - 5
     - ``CQ_FULL``
     - the completion ring is full
   * - 9:8
     - ``SLOTS``
     - number of job slots in use (0 to 2)

IRQ_STATUS and IRQ_ENABLE
~~~~~~~~~~~~~~~~~~~~~~~~~

Both registers have the same bits. A bit of ``IRQ_STATUS`` is cleared by
writing 1 to it. When hardware sets a bit in the same cycle as software clears
it, the bit ends up set.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Set when
   * - 0
     - ``DONE``
     - the write response of a completion entry returns without error
   * - 1
     - ``HALT``
     - the engine halts after a descriptor read error, a completion write
       error or a watchdog expiry (not after a halt that began with an abort,
       whatever follows)
   * - 2
     - ``WDOG``
     - the watchdog expires

HALT_CAUSE
~~~~~~~~~~

Bits 7:0 hold the cause of the latest halt and keep it until the next halt.
A halt begins in the cycle in which its first cause arises and ends in the
first later cycle in which ``STATUS.HALTED`` is set. The first cause is kept,
and ``HALT_CAUSE`` holds it from the next cycle. A cause that arises later in
the same halt has its other effects (Errors and stops) but changes neither
``HALT_CAUSE`` nor ``IRQ_STATUS.HALT``. A cause that arises in the cycle in
which a halt ends, or later, begins a new halt. Each cause arises in the cycle
that the table gives, in every build. Of causes that arise in the same cycle,
a watchdog expiry is kept first, then a descriptor read error, a completion
write error and an abort.

.. list-table::
   :header-rows: 1
   :widths: 10 40 50

   * - Value
     - Cause
     - Cycle in which it arises
   * - 0
     - none since reset
     -
   * - 1
     - abort
     - the access cycle of the ``CTRL`` write
   * - 2
     - read error on a descriptor fetch
     - the cycle after the R handshake of the first beat of the descriptor
       with an error response
   * - 3
     - error response to a completion entry write
     - two cycles after the B handshake of that response
   * - 4
     - watchdog expiry
     - the cycle in which the watchdog expires (Watchdog), one cycle before
       ``IRQ_STATUS.WDOG`` is set

Last-job registers
~~~~~~~~~~~~~~~~~~

``LAST_STATUS`` holds bytes 0x08 to 0x0A of the last completion entry written:
status in bits 7:0, detail in bits 15:8 and submission ring index in bits
23:16. Bit 31 is set once any entry has been written since reset. The other
last-job registers repeat the entry's cookie, counters and sequence number.
All of them change in the same cycle as ``CQ_TAIL`` advances, so a read returns
either the old or the new value of each register. Software that reads several
of them while jobs complete reads ``LAST_SEQUENCE`` before and after.

Descriptor
----------

A descriptor occupies 128 bytes of the submission ring in the 8-user builds
and 256 bytes in the 16-layer build, so entry i lies at ``SQ_BASE + 128*i``,
or at ``SQ_BASE + 256*i`` in the 16-layer build. The first 64 bytes have the
same layout in every build.

.. list-table::
   :header-rows: 1
   :widths: 12 8 24 56

   * - Offset
     - Type
     - Field
     - Values
   * - 0x00
     - u8
     - users U
     - 1 to 8, or 1 to 16 in the 16-layer build
   * - 0x01
     - u8
     - symbols S
     - 1 to 13
   * - 0x02
     - u8
     - basepoint stride
     - 5 or 15
   * - 0x03
     - u8
     - mode
     - 0 antenna, 1 beamspace (FR2 build only)
   * - 0x04
     - u16
     - subcarriers N
     - multiple of 12, 12 to 3,300
   * - 0x06
     - u8
     - interference vectors K
     - 0 to 8 - U, or 0 to 16 - U in the 16-layer build
   * - 0x07
     - u8
     - options
     - bit 0 soft input, bits 7:1 reserved, 0
   * - 0x08
     - u32
     - noise variance
     - unsigned, LSB 2^-30 in the Gram units of the number format
       specification
   * - 0x0C
     - u16
     - data gating threshold
     - see the number format specification, ignored by the FR1 build
   * - 0x0E
     - u16
     - matrix gating threshold
     - see the number format specification, ignored by the FR1 build
   * - 0x10
     - u64
     - ``h_base``
     - channel estimates, 128-byte aligned
   * - 0x18
     - u64
     - ``y_base``
     - received vectors, 128-byte aligned
   * - 0x20
     - u64
     - ``y_pitch``
     - distance between symbols, multiple of 128
   * - 0x28
     - u64
     - cookie
     - any value, returned in the completion entry
   * - 0x30
     - u32
     - bits per symbol Q of users 0 to 7
     - 4 bits per user, user u in bits 4u+3 to 4u: 2, 4, 6 or 8 for u < U, 0
       for u >= U
   * - 0x34
     - u32
     - bits per symbol Q of users 8 to 15
     - 16-layer build: user u in bits 4(u-8)+3 to 4(u-8), with the values of
       the field at 0x30. 8-user builds: reserved, 0
   * - 0x38
     - u16
     - channel-set starts
     - bit s set when a channel set starts at data symbol s, s from 1 to
       S-1. Bits 0 and 13 to 15 are reserved, 0
   * - 0x3A
     - u48
     - ``prior_base``
     - prior region, 128-byte aligned, with soft input. 0 without
   * - 0x40
     - 8 x u64
     - ``llr_base[0..7]``
     - LLR buffer of user u, any byte alignment, ignored for u >= U

In the 16-layer build the descriptor continues as below.

.. list-table::
   :header-rows: 1
   :widths: 12 8 24 56

   * - Offset
     - Type
     - Field
     - Values
   * - 0x80
     - 8 x u64
     - ``llr_base[8..15]``
     - LLR buffer of user u, any byte alignment, ignored for u >= U
   * - 0xC0
     - 64 bytes
     - reserved
     - 0

Q of 2, 4, 6 and 8 selects QPSK, 16-QAM, 64-QAM and 256-QAM. In the 16-layer
build the fields at 0x30 and 0x34 together form a u64 with user u in bits
4u+3 to 4u.

The users 0 to U-1 are the active users. The bits per symbol, the LLR
buffers and the LLR overlap check concern them alone. An interference vector
has no bits per symbol and no LLR buffer, so the nibbles from U on are zero
whatever K is.

Interference vectors
~~~~~~~~~~~~~~~~~~~~

A job may describe the interference it expects by K interference vectors at
each basepoint. Each is a vector of the 64 antennas in the format and scaling
of a channel estimate, and together they form a factor G of the interference
covariance, so that the job asks for the noise and interference covariance
``R = N0 I + G G^H``. For an interferer whose reference signal the front end
estimates (a user of a neighbouring cell), the vector is that interferer's
channel estimate at the basepoint. Software may instead pass the leading
eigenvectors of a measured covariance, each scaled by the square root of its
eigenvalue. The block then detects user u with row u of the
interference-rejection combining (IRC) filter ``H^H (H H^H + R)^-1``, and it
writes no LLRs for the interference vectors. With K = 0, R is ``N0 I`` and
the filter is the plain LMMSE filter.

The job's matrix has ``C = U + K`` columns. Columns 0 to U-1 are the users'
channel estimates and columns U to C-1 the interference vectors, in this order
at every basepoint.

Channel sets
~~~~~~~~~~~~

A job may give fresh channel estimates for later data symbols, so that a
channel that turns within the slot is followed. Its data symbols are then
split into D channel sets, runs of consecutive symbols that are each detected
with the matrices of their own channel estimates. Bit s of the channel-set
starts field is set when a set starts at data symbol s. Set 0 starts at
symbol 0, and each set runs up to the symbol before the next start, the last
one up to symbol S-1. For example, S = 13 with bits 4 and 9 set gives D = 3:
symbols 0 to 3 use set 0, symbols 4 to 8 set 1 and symbols 9 to 12 set 2.

D is 1 plus the number of set bits among bits 1 to S-1, so it is 1 to S and
at most 13. The sets share the job's users, interference vectors, C and noise
variance, and each has the basepoints and columns of a one-set job.

The front end decides what each set holds. For per-symbol updates it
interpolates its estimates in time to every data symbol and sets bits 1 to
S-1, so that D = S. With two or three reference-signal symbols in a slot it
usually gives one set for each of them.

A job whose field is zero has one set. It is detected exactly as on a block
without channel sets, with the same LLRs, statistics and completion entry.

Soft input
~~~~~~~~~~

In iterative detection the decoder's output of one pass is fed back as
a-priori LLRs (priors) of the users' bits, and the slot is detected again. A
job with bit 0 of the options byte set gives such priors in a prior region at
``prior_base``. The block then subtracts the other users' expected symbols
from each user's estimate (parallel interference cancellation), builds its
filter for the residual interference that the priors leave, and scales each
LLR by the SINR of its own resource element. A user's own priors never enter
its own LLRs, so the LLRs written are extrinsic. The number format
specification, Soft input, defines every value.

The prior region starts with a 128-byte header, followed by one block for
every group and data symbol of the job. The header gives one precision
``r[u]`` per user slot, a u16 at byte ``2u`` for u from 0 to 7 (0 to 15 in
the 16-layer build), and its other bytes are reserved.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Values
   * - ``r[u]``, u < U
     - ``1 / v[u]`` with 8 fraction bits, 256 to 65,535 (1.0 to 255.996),
       where ``v[u]`` is the mean variance that the priors leave on user u's
       symbols
   * - ``r[u]``, u >= U
     - 0
   * - reserved bytes
     - 0

Software sets ``r[u]`` to 256 for a user whose priors are all zero or
absent, and to a large value for a user whose codeword has decoded. The
precisions fit the filter to the priors on average over the job, while the
cancellation and the SINR of each resource element follow that element's own
priors. Interference vectors have no precision and no priors.

The block of symbol s and group g holds U words of 128 bytes, one for each
user. Word u holds user u's priors of the group's 16 subcarriers. The prior
of bit q of subcarrier ``16g + l`` is at byte ``l*Q[u] + q`` of the word, in
the format and bit order of the LLR output (a signed byte in units of 1/4 of
the natural-log likelihood ratio, positive favouring a 0 bit). The bytes from
``16*Q[u]`` on, and the bytes of subcarriers beyond N in the last group, are
ignored. A block is read as one burst of U beats, split at a 4 KB boundary.

A job with soft input may also carry interference vectors and channel sets.
Neither changes the prior region.

A job without soft input is detected exactly as on a block without soft
input, with the same LLRs, statistics and completion entry.

Memory layouts
~~~~~~~~~~~~~~

The subcarriers of a job are processed in groups of 16. A job has
G = ceil(N/16) groups, and the last one has V = N - 16(G-1) valid subcarriers
(4, 8, 12 or 16). The matrices are built at basepoint lanes of each group
(lanes 0, 5, 10 and 15 at stride 5, lanes 0 and 15 at stride 15), as far as the
group's valid lanes reach. The basepoints of a job are numbered p = 0, 1, ...
in frequency order across groups, so a job has P basepoints:

.. list-table::
   :header-rows: 1

   * - Stride
     - Basepoints of a full group
     - Basepoints of the last group
     - P
   * - 5
     - 4
     - V/4
     - 4(G-1) + V/4
   * - 15
     - 2
     - 2 if V = 16, else 1
     - 2(G-1) + (2 if V = 16, else 1)

Every channel estimate, interference vector and received vector is a
256-byte vector of the 64 antennas, antenna 0 first, each a 16-bit I sample
followed by a 16-bit Q sample (two's complement). The number format
specification gives their scaling.

.. list-table::
   :header-rows: 1

   * - Data
     - Address
     - Region read or written
   * - channel estimate (c < U) or interference vector (c >= U) of
       channel set d < D, basepoint p, column c < C
     - ``h_base + ((d*P + p)*C + c)*256``
     - ``D*P*C*256`` bytes from ``h_base``
   * - received vector of symbol s, subcarrier k
     - ``y_base + s*y_pitch + k*256``
     - ``N*256`` bytes from ``y_base + s*y_pitch``, for s < S
   * - LLR of bit q, user u, symbol s, subcarrier k
     - ``llr_base[u] + (s*N + k)*Q[u] + q``
     - ``S*N*Q[u]`` bytes from ``llr_base[u]``, for u < U
   * - prior header (soft input)
     - ``prior_base``
     - the 128 bytes of the header
   * - prior word of user u, symbol s, group g (soft input)
     - ``prior_base + 128 + ((s*G + g)*U + u)*128``
     - ``128 + S*G*U*128`` bytes from ``prior_base``

An LLR is a signed 8-bit value, and the bits of a symbol are in the order of
3GPP TS 38.211, section 5.1. The block writes every byte of each LLR region
and no other byte, apart from the completion entries. The regions of a job may
lie anywhere below 2^48 and may be read by other jobs. An LLR region of one job
must not overlap another region of the same job (the block checks overlaps
between users only). When LLR regions of two jobs overlap, the order of their
writes is free, and the overlapping bytes are undefined. The same holds for a
prior region that overlaps an LLR region of its own job or of the other job
in flight. The order of the prior reads and the LLR writes is free, so the
priors read there and every LLR that depends on them are undefined. Software
that feeds a pass's output back must therefore write the next pass's priors
to a region of their own, which is what the layout above requires anyway.

Descriptor checks
~~~~~~~~~~~~~~~~~

The block checks every descriptor before the job starts. A descriptor that
fails a check reads and writes no data. Its job completes in descriptor order
with status 0x01 and the code of the failing check in the detail byte. When
several checks fail, the smallest code is reported. A region "ends beyond
2^48" when the address of its last byte is at or above 2^48.

.. list-table::
   :header-rows: 1
   :widths: 10 18 72

   * - Code
     - Name
     - Fails when
   * - 0x01
     - users
     - U is 0, or U + K is above 8 (above 16 in the 16-layer build)
   * - 0x02
     - symbols
     - S is 0 or above 13
   * - 0x03
     - subcarriers
     - N is not a multiple of 12, or N is outside 12 to 3,300
   * - 0x04
     - stride
     - stride is neither 5 nor 15
   * - 0x05
     - mode
     - mode is above 1, or mode is 1 in the FR1 build
   * - 0x06
     - bits per symbol
     - a nibble of an active user is not 2, 4, 6 or 8, or a nibble of an
       inactive user is not 0 (users 0 to 7, or 0 to 15 in the 16-layer
       build)
   * - 0x07
     - ``h_base``
     - ``h_base`` is not 128-byte aligned, or its region ends beyond 2^48
   * - 0x08
     - ``y_base``
     - ``y_base`` is not 128-byte aligned, or the region of symbol 0 ends
       beyond 2^48
   * - 0x09
     - ``y_pitch``
     - ``y_pitch`` is not a multiple of 128, or the region of symbol S-1 ends
       beyond 2^48
   * - 0x0A
     - LLR base
     - the LLR region of an active user ends beyond 2^48
   * - 0x0B
     - LLR overlap
     - the LLR regions of two active users overlap (every pair of active
       users is checked, up to 120 pairs in the 16-layer build)
   * - 0x0C
     - reserved
     - a reserved field or bit is not zero: bits 7:1 of the options (and bit
       0 in a build whose ``BUILD.SOFT`` is 0), 0x34 to 0x37, bit 0 and bits
       13 to 15 of the channel-set starts in the 8-user builds, the same bits
       of the options and the channel-set starts and 0xC0 to 0xFF in the
       16-layer build
   * - 0x0D
     - channel-set starts
     - a set starts at or above S: bit s of the channel-set starts is set for
       some s from S to 12
   * - 0x0E
     - ``prior_base``
     - with soft input, ``prior_base`` is not 128-byte aligned or the prior
       region ends beyond 2^48. Without soft input, ``prior_base`` is not 0
   * - 0x0F
     - prior header
     - with soft input, the header read from ``prior_base`` gives a
       precision below 256 for an active user, a nonzero precision for an
       inactive user slot, or a nonzero reserved byte

Checks 0x01 to 0x0E concern the descriptor alone and are made together, so
the smallest failing code among them is reported. When the R handshake of a
descriptor's last beat falls in cycle r, its outcome takes effect in cycle
r+40 (r+132 in the 16-layer build), for a passing and a failing descriptor
alike, and ``SQ_HEAD`` holds the next index from then on. Only a descriptor
that passes all of them, with soft input, has its prior header read, as one
128-byte beat. A descriptor error therefore reads nothing beyond the
descriptor, whatever its options byte holds. Check 0x0F is made on the header
once it arrives. A job that fails it completes with status 0x01 and detail
0x0F, having read its header and nothing else. A read error on the header
completes the job with status 0x02, having read and written nothing else, and
the engine goes on with the next descriptor. A header read error is thus an
error of its job, unlike a descriptor read error, which halts the engine
because the ring position is then unknown.

The ``h_base`` region spans the D sets, and D counts only the starts below S.
A start at or above S therefore never changes the result of check 0x07. For
example, a job with S = 4, bit 4 set and an ``h_base`` whose region holds one
set but not two fails check 0x0D, not 0x07.

Completion entry
----------------

A completion entry occupies 32 bytes of the completion ring and is written as
one beat. Entry i lies at ``CQ_BASE + 32*i``. The entry keeps its size in
every build. In the 16-layer build its beat is 512 bits wide, and exactly the
32 strobes of the entry's bytes are set.

.. list-table::
   :header-rows: 1
   :widths: 12 8 80

   * - Offset
     - Type
     - Field
   * - 0x00
     - u64
     - cookie of the descriptor
   * - 0x08
     - u8
     - status
   * - 0x09
     - u8
     - detail: failing check code for status 0x01, otherwise 0
   * - 0x0A
     - u8
     - submission ring index of the descriptor
   * - 0x0B
     - u8
     - reserved, 0
   * - 0x0C
     - u32
     - saturations
   * - 0x10
     - u32
     - floored pivots
   * - 0x14
     - u32
     - gated complex MACs
   * - 0x18
     - u32
     - sequence number, counting every completion entry write since reset from
       0, including writes that receive an error response
   * - 0x1C
     - u32
     - reserved, 0

The three counters hold the events of the job and stop at 2^32-1. A job that
fails its descriptor checks reports zero. A killed job reports the events
counted until its units had drained it.

The number format specification defines every event. An interference vector
is counted like a user's channel estimate wherever the matrices are built:
floored pivots and the saturations of the beamspace FFT's H frames and of the
basepoint unit's array are counted for all C columns. The saturations of the
bias engine, the equalizer and the LLR unit, and the gated complex MACs, are
counted for the U users only. In a job with several channel sets, the
events of the matrices of every set are counted. In a job with soft input, the
saturations of its soft-input terms, cancellation and per-element SINR are
counted as the number format specification, Statistics, states.

.. list-table::
   :header-rows: 1

   * - Status
     - Name
     - Meaning
   * - 0x00
     - OK
     - every LLR of the job is written
   * - 0x01
     - descriptor error
     - the descriptor failed a check, nothing was read or written
   * - 0x02
     - read error
     - a data read of the job returned an error, and the job was killed
   * - 0x03
     - write error
     - an LLR write of the job returned an error
   * - 0x04
     - aborted
     - the job was killed by ``CTRL.ABORT``
   * - 0x05
     - timeout
     - the job was killed by the watchdog

When a job is killed, the LLRs it has written are undefined. A killed job
takes the status of the first kill, and when two kills arrive in the same
cycle, read error ranks before timeout and timeout before abort. For a prior
header, a read error counts in the cycle after the R handshake of its beat and
an abort in the access cycle of its ``CTRL`` write. Between a data read error
and an abort a few cycles apart, the order is free.

Operation
---------

Rings
~~~~~

Both rings have 64 entries, and their indices wrap from 63 to 0. The
descriptors of a ring are contiguous from ``SQ_BASE``, which is aligned to the
descriptor size, so no descriptor fetch crosses a 4 KB boundary. The
submission ring holds ``(SQ_TAIL - SQ_HEAD) mod 64`` descriptors, so it is
empty when the indices are equal and holds at most 63. Software writes
descriptors at ``SQ_TAIL`` and then advances ``SQ_TAIL``. The block does not
check the value written, and a tail that passes the head makes the block take
the ring as holding ``(SQ_TAIL - SQ_HEAD) mod 64`` descriptors. ``SQ_HEAD``
advances when the block has fetched and checked a descriptor and given it a
job slot.

The completion ring is full when ``(CQ_TAIL + 1) mod 64`` equals ``CQ_HEAD``.
The block writes an entry at ``CQ_TAIL`` and advances ``CQ_TAIL`` when the
entry's write response returns without error. When the handshake of that
response (BVALID and BREADY high) falls in cycle c, ``CQ_TAIL``, the last-job
registers and ``IRQ_STATUS.DONE`` hold their new values from cycle c+3.
Software reads entries from ``CQ_HEAD`` and advances ``CQ_HEAD`` to free them.
The block does not check that ``CQ_HEAD`` stays behind ``CQ_TAIL``.

Normal operation
~~~~~~~~~~~~~~~~

Software writes ``SQ_BASE``, ``CQ_BASE`` and ``WDOG_LIMIT``, sets
``IRQ_ENABLE`` and ``CTRL.ENABLE``, and then submits descriptors by advancing
``SQ_TAIL``. The job engine waits for newly written ring bases to settle
before its first fetch, so ``CTRL.ENABLE`` may be written in the APB transfer
that follows the last base write. While enabled, the block fetches the
descriptor at ``SQ_HEAD`` whenever the submission ring is not empty and the
next job slot is free. The slots are used alternately, so two jobs overlap,
and a descriptor is fetched only once the slot of the job two places before it
has been freed. A descriptor that is already being fetched or checked when
``CTRL.ENABLE`` is cleared still starts.

A job completes once all its reads, LLR writes and write responses are done.
The block then writes the completion entry and, when its write response
returns, advances ``CQ_TAIL``, updates the last-job registers and sets
``IRQ_STATUS.DONE``. When software sees an entry, all LLRs of its job are in
memory.

Errors and stops
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Event
     - Outcome
   * - descriptor check failure
     - The job completes in order with status 0x01 and the check code. Nothing
       else is affected.
   * - read error on a data burst, a prior block included
     - The job is killed and completes with status 0x02. The other job is
       unaffected.
   * - read error on a prior header
     - The job completes with status 0x02 and has read and written nothing
       else. The other job is unaffected, and the engine goes on.
   * - write error response on an LLR write
     - The job finishes all its writes and completes with status 0x03. A job
       that is killed before it finishes takes the status of the kill.
   * - read error on a descriptor fetch
     - ``CTRL.ENABLE`` is cleared and ``SQ_HEAD`` stays on the failing
       descriptor. The job in the other slot completes normally, and the
       engine then halts (``HALT_CAUSE`` 2, ``IRQ_STATUS.HALT``).
   * - error response on a completion entry write
     - ``CTRL.ENABLE`` is cleared, ``CQ_TAIL`` does not advance, and neither
       ``IRQ_STATUS.DONE`` nor the last-job registers change. The job in the
       other slot completes normally and its entry takes the same ring index.
       A descriptor being fetched or checked is dropped and ``SQ_HEAD`` stays
       on it. The engine then halts (``HALT_CAUSE`` 3, ``IRQ_STATUS.HALT``).
   * - abort
     - ``CTRL.ENABLE`` is cleared, and every job in flight that has not yet
       finished is killed and completes with status 0x04. A job that had
       finished keeps its own status, and a completion entry already being
       written is written unchanged. A descriptor being fetched or checked is
       dropped and ``SQ_HEAD`` stays on it. The engine then halts
       (``HALT_CAUSE`` 1, no interrupt). An abort while idle halts at once and
       writes no entry.
   * - watchdog expiry
     - ``CTRL.ENABLE`` is cleared, ``STATUS.HUNG`` and ``IRQ_STATUS.WDOG`` are
       set, every job in flight that has not yet finished is killed, and
       nothing new is issued. A job that had finished keeps its own status,
       and a completion entry already being written is written unchanged. A
       descriptor being fetched or checked is dropped and ``SQ_HEAD`` stays on
       it. W beats of bursts already addressed are still sent, and every
       response is accepted. When all reads and write responses arrive, the
       killed jobs complete with status 0x05, ``STATUS.HUNG`` clears and the
       engine halts (``HALT_CAUSE`` 4, ``IRQ_STATUS.HALT``). Otherwise the
       engine stays hung until reset.
   * - completion ring full
     - The finished job keeps its slot until software frees an entry, and the
       watchdog does not count meanwhile.

A stop that arises while another halt is in progress, such as an abort written
while the engine drains after a completion write error, has the effects the
table gives, and ``HALT_CAUSE`` keeps the cause that arose first (HALT_CAUSE).

While ``STATUS.STOPPING`` is set, the killed jobs drain and complete in order,
and a completion entry is still written for each of them. Once every slot is
free and no descriptor fetch is outstanding, ``STOPPING`` clears and
``HALTED`` is set. Software restarts a halted engine by writing
``CTRL.ENABLE`` = 1. Fetching resumes at ``SQ_HEAD``, unless software has first
repositioned the rings through ``SQ_HEAD`` and ``CQ_TAIL``.

Watchdog
~~~~~~~~

The watchdog counts clock cycles while something waits on the bus or the lane
path. Something waits while a descriptor or prior header fetch awaits its
data, while a started job has not finished and while a completion entry write
awaits its response. The checks of a descriptor and of a prior header are not
waits. The count restarts in the cycles that the first table gives. When the
last restart was in cycle t, the count reaches ``WDOG_LIMIT`` and the
watchdog expires in cycle e = t + ``WDOG_LIMIT`` + 2, the expiry cycle.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Restart
     - Cycle t
   * - nothing waits, or the oldest finished job waits for room in the
       completion ring
     - every such cycle
   * - R handshake of any beat in cycle a, with or without an error
     - a+2
   * - B handshake of any response in cycle b
     - b+2
   * - frame issued on the lane path, or in the 16-layer build on the matrix
       port
     - the cycle after the lane feeder's activity pulse (architecture
       specification, Matrix port)
   * - expiry
     - every cycle from the expiry cycle to the end of its halt

A handshake falls in the cycle whose rising clock edge samples both valid and
ready high. In the 16-layer build the H frames count because building a job's
matrices is progress of the job as much as detecting its symbols is. A
16-layer job whose Y frames are further apart than ``WDOG_LIMIT`` cycles, such
as a job with a channel set at every symbol, is therefore not killed as long
as its H frames fill those gaps.

.. list-table::
   :header-rows: 1
   :widths: 24 46 30

   * - Wait
     - First cycle
     - Last cycle
   * - descriptor or prior header fetch
     - the cycle in which the block requests it. When nothing else is in
       flight, that is cycle w+2 for the ``SQ_TAIL`` or ``CTRL`` write with
       access cycle w that allows it, and ARVALID of the fetch first appears
       at the ports one cycle later, in w+3
     - the cycle after the R handshake of its last beat
   * - job without soft input
     - the cycle in which its descriptor's outcome takes effect (Descriptor
       checks)
     - the third cycle after the B handshake of its last LLR write, for a
       job that is not killed
   * - job with soft input
     - the 13th cycle after the R handshake of its header beat (the 21st in
       the 16-layer build)
     - as above
   * - completion entry write
     - the cycle in which the block requests it, which is two cycles before
       AWVALID of the entry first appears at the ports when no other write
       is being issued
     - the second cycle after its B handshake

For example, when the R handshake of a descriptor's last beat falls in cycle r
on an otherwise idle engine and the data of its job are held, the job waits
from cycle r+40 and the last restart is in r+39, so the watchdog expires in
cycle r + ``WDOG_LIMIT`` + 41 (r + ``WDOG_LIMIT`` + 133 in the 16-layer build).
While something waits in every cycle, an R or B handshake in cycle a that is
the last restart gives an expiry in cycle a + ``WDOG_LIMIT`` + 4.

A job no longer waits while its statistics settle, from the end of its wait to
the request of its entry. When its entry is the next to be written and the
completion ring has room, the entry is requested in cycle b+12, where b is the
B handshake of the job's last LLR write, and AWVALID of the entry first appears
in b+14. With nothing else in flight the count therefore restarts in every
cycle from b+4 to b+11, and when the entry's response is held the watchdog
expires in cycle b + ``WDOG_LIMIT`` + 13, not in b + ``WDOG_LIMIT`` + 4. The
request cycle cannot be seen at the ports, so a test must take it from b or
from the entry's AWVALID.

A restart takes the limit that ``WDOG_LIMIT`` holds in its cycle, so a new
limit applies from the first restart after the access cycle of its write. A
limit of 0 written in access cycle c prevents every expiry from cycle c+2 on,
and an expiry in cycle c+1 can still take place.

In the expiry cycle every job in flight that has not finished is killed and
completes with status 0x05. A job that waits for its prior header is killed as
well, and so is one whose header check ends in the expiry cycle or later, even
when the header would fail check 0x0F. The header check ends in the 12th cycle
after the R handshake of the header beat (the 20th in the 16-layer build). A
job that was killed before keeps the status of that kill. A read error that
counts in the expiry cycle ranks first and gives status 0x02. A data read
error counts in the second cycle after the R handshake of its beat, and a
prior header read error in the cycle after it. A job that has finished keeps
its own status, and an entry already being written is written unchanged. A
descriptor whose outcome would take effect after the expiry cycle is dropped,
and ``SQ_HEAD`` stays on it. One whose outcome took effect in the expiry cycle
or before holds its slot, and a job that passed its checks is killed with the
others.

From the cycle after the expiry cycle, ``CTRL.ENABLE`` reads 0,
``IRQ_STATUS.WDOG`` is set, and ``STATUS.STOPPING`` and ``STATUS.HUNG`` are set
while anything is in flight. ``HALT_CAUSE`` reads 4 from then on unless
another halt is in progress (HALT_CAUSE). When nothing is in flight in the
expiry cycle, the engine halts at once, and ``STATUS.HALTED`` and
``IRQ_STATUS.HALT`` are set from the next cycle.

An abort or an error near the expiry cycle e gives the outcomes below.
``IRQ_STATUS.WDOG`` is set whenever the watchdog expires, and
``IRQ_STATUS.HALT`` is set at the end of every halt that did not begin with an
abort. An error whose R or B handshake restarts the count does not stop the
watchdog. When a job still waits after it, the watchdog expires
``WDOG_LIMIT`` + 2 cycles after that restart unless something restarts it
again, and it kills that job with status 0x05 while ``HALT_CAUSE`` keeps the
error's cause. Every beat of a failing descriptor restarts the count, the
beats after the failing one included. In the 16-layer build, when the first
of the two beats fails with its R handshake in e-3 and the second follows in
e-2, the count restarts in e-1 and e, so the watchdog expires in
e + ``WDOG_LIMIT`` + 2 and ``HALT_CAUSE`` reads 2.

.. list-table::
   :header-rows: 1
   :widths: 32 16 52

   * - Event
     - Cycle
     - Outcome
   * - abort, in the access cycle c of its ``CTRL`` write
     - c < e
     - The jobs that the abort kills complete with status 0x04,
       ``HALT_CAUSE`` reads 1 and ``IRQ_STATUS.HALT`` stays clear. The abort
       does not restart the count, so a killed job or a dropped fetch that
       still waits lets the watchdog expire in cycle e, which sets
       ``IRQ_STATUS.WDOG`` and ``STATUS.HUNG``.
   * -
     - c >= e
     - The jobs complete with status 0x05 and ``HALT_CAUSE`` reads 4. An abort
       in the cycle in which the halt ends, or later, begins a new halt.
   * - descriptor read error, in the cycle d after the R handshake of its
       failing beat
     - d <= e-2
     - The handshake restarts the count, so the watchdog does not expire in
       cycle e. ``HALT_CAUSE`` reads 2.
   * -
     - d = e-1
     - The watchdog expires in cycle e. When a job holds the other slot or a
       beat of the descriptor is still outstanding, ``HALT_CAUSE`` reads 2
       and that job completes with status 0x05. Otherwise the error's halt
       ends in cycle e, the expiry begins a new halt and ``HALT_CAUSE`` reads
       4.
   * -
     - d = e
     - ``HALT_CAUSE`` reads 4, because an expiry ranks before a descriptor
       read error.
   * -
     - d > e
     - The fetch was dropped in cycle e, so its error is no cause.
       ``HALT_CAUSE`` reads 4.
   * - completion write error, in the cycle x two cycles after its B
       handshake
     - x < e
     - The handshake restarts the count, so the watchdog does not expire in
       cycle e. ``HALT_CAUSE`` reads 3.
   * -
     - x >= e
     - ``HALT_CAUSE`` reads 4. The entry is lost as Errors and stops gives,
       and the next entry takes its ring index.

In every row ``SQ_HEAD`` stays on a failing or dropped descriptor, and
``CQ_TAIL`` advances only for entries whose response returns without error.

A watchdog halt ends in the first cycle h in which no slot is in use and no
fetch is outstanding. That is the third cycle after the B handshake of the
last completion entry of the halt, or the second cycle after the R handshake
of the last beat of a dropped fetch, whichever comes later. In cycle h
``STATUS.STOPPING`` and ``STATUS.HUNG`` clear and ``STATUS.HALTED`` is set,
and ``IRQ_STATUS.HALT`` is set from cycle h+1. ``CTRL.ENABLE`` stays 0. A
write of ``ENABLE`` = 1 whose access cycle falls before h is ignored. One whose
access cycle is h or later enables the engine and clears ``HALTED``, and
fetching resumes at ``SQ_HEAD``.

Concurrent requests
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests
     - Outcome
   * - W1C write to ``IRQ_STATUS`` in the cycle hardware sets the bit
     - the bit stays set
   * - doorbell with the ring full, or a ``SQ_TAIL`` that passes the head
     - not detected, see Rings
   * - abort while idle
     - ``ENABLE`` cleared, engine halted at once, no entry written
   * - abort while a completion entry is being written
     - the entry is written with its own status, the other job is killed
   * - abort, descriptor read error, completion write error or watchdog
       expiry within a few cycles of each other
     - ``HALT_CAUSE`` follows the cycle in which each arises, see HALT_CAUSE
       and Watchdog
   * - overlapping LLR regions in one job
     - descriptor error 0x0B
   * - overlapping LLR regions of two jobs
     - order of writes free, overlapping bytes undefined
   * - a prior region overlapping an LLR region of its own job or of the
       other job in flight
     - order of the prior reads and LLR writes free, the priors read there
       and the LLRs that depend on them undefined
   * - write to a locked register (``SQ_BASE``, ``CQ_BASE``) while enabled
       or busy
     - ignored
   * - write to ``SQ_HEAD`` or ``CQ_TAIL`` while enabled or busy
     - ignored
   * - write to ``SQ_TAIL``, ``CQ_HEAD`` or ``IRQ_ENABLE`` while jobs run
     - takes effect in the next cycle
   * - write to ``WDOG_LIMIT`` while jobs run
     - see Watchdog
   * - read of the last-job registers while a job completes
     - each register returns the old or the new value, see Last-job registers
   * - ``CTRL.ENABLE`` = 1 while stopping or hung
     - ignored

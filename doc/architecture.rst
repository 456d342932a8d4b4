Lupine-MUD microarchitecture
============================

Lupine-MUD detects 16 adjacent subcarriers, a group, at a time. Four basepoint
units turn the channel estimates at the group's basepoints into LMMSE matrices,
the interpolator derives the matrices of the other lanes on the fly, and 16
equalizer lanes apply them to the received vectors of the group's data symbols.
The LLR unit turns each lane's estimates into max-log LLRs, which the write DMA
packs per user into memory. A job may give several channel sets, and each
symbol is then detected with the matrices of its own set. While the lanes work
on one group-segment (a group with one channel set), the basepoint units build
the next one's matrices into the other half of a double buffer, so a job with
one or two sets is limited by the lanes alone.

The block has one clock and one active-low asynchronous reset. The reset
release is synchronized inside the block (``lup_rst_sync``), and every unit
runs in the same domain.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Instances
     - Function
   * - ``lup_job_engine``
     - 1
     - APB4 registers, descriptor ring fetch and checks, two job slots, abort,
       watchdog, statistics, completion ring, interrupt
   * - ``lup_rd_dma``
     - 1
     - 1,024-bit read manager, descriptor reads, gather of channel estimates
       and data into the staging RAM as an H and a Y segment stream in
       group-segment order
   * - ``lup_lane_feeder``
     - 1
     - H and Y staging rings, corner turn, frame sequencing with H frames
       ahead of Y frames, unit pairs at stride 15, frame-level backpressure
   * - ``lup_fft``
     - 1 (16 lanes)
     - 64-point streaming spatial FFT per lane, absent in the FR1 build
   * - ``lup_bpu``
     - 4
     - 36-PE triangular systolic array for the Gram, Cholesky, forward and
       back substitution phases, with its bias engine
   * - ``lup_bias_engine``
     - 4 (one in each basepoint unit)
     - inverse bias and SINR term of each user
   * - ``lup_ipu``
     - 1
     - matrix double buffer with halves tagged by group-segment, interpolation
       of W and of the terms
   * - ``lup_eq``
     - 1 (16 lanes x 8 complex MACs)
     - variable-point complex MACs with magnitude gating
   * - ``lup_llr``
     - 1 (16 lanes)
     - unbiasing, max-log LLRs, output chunk queue
   * - ``lup_wr_dma``
     - 1
     - 256-bit (512-bit with 16 users) write manager, unaligned per-user
       writes, completion entries

Shared wrappers live in ``rtl/common``: the single-port RAM (``lup_ram_sp``),
which maps arrays over 4,096 bits to ASAP7 macros and keeps smaller ones in
flops, the FIFO (``lup_fifo``), the skid buffer (``lup_skid``), a delay line
with a reset valid bit (``lup_delay``) and the reset synchronizer
(``lup_rst_sync``). The package ``lup_pkg`` holds the configuration struct
``cfg_t`` with its builds ``CfgFr2``, ``CfgFr1`` and ``CfgL16`` and every type
that crosses a unit boundary.

Jobs and slots
--------------

The job engine holds two job slots. A slot is allocated to a descriptor that
passed its checks, and ``job_start`` pulses for one cycle with the slot
number. From that cycle on, ``job_ctx[slot]`` holds the decoded descriptor and
stays constant until the slot is freed. Units keep per-slot state (counters,
flags) and clear it at ``job_start`` of that slot, and show the new job in
their status outputs from the cycle after the pulse. Descriptors take the two
slots in turn. A descriptor that fails its checks takes its turn without
starting, so two started jobs can use the same slot one after the other.
Every unit handles jobs in ``job_start`` order. A job whose
descriptor fails its checks never starts. It completes through the job engine
alone, after the job before it.

Every descriptor is checked in the same number of cycles, whatever its fields
hold. When its last beat arrives on ``desc_rsp`` in cycle c, the outcome takes
effect in cycle c+39 in the 8-user builds and in cycle c+131 in the 16-layer
build. ``SQ_HEAD`` holds the next index from that cycle on, and a descriptor
that passed pulses ``job_start`` in it, unless it has soft input and first
reads its prior header (Soft input). The time is set by the LLR overlap
check, which compares one user pair per cycle (28 pairs with 8 users, 120 with
16). A descriptor dropped by a stop during its check has no outcome. An expiry
can therefore fall inside the check, which the interface specification
(Watchdog) rules on.

``kill[slot]`` is a level. It is raised by an abort, by the watchdog or by a
read error of the slot's job, and it stays high until the slot is freed. A
read error always kills its job, because the group whose data is lost can
never get its matrices or its frames.

The job engine frees a slot only when all of the following hold: the read DMA
reports no burst or segment of the job (``rd_busy``), the lane feeder holds
none of its segments (``feeder_busy``), no basepoint unit is building for it
(``bpu_busy``), no matrix half is tagged with it (``ipu_busy``), its
end-of-job token has reached the write DMA (``wr_eoj``), and the write DMA has
no chunk of it and no response outstanding (``wr_idle``). It then writes the
completion entry through the write DMA and, after that write's response, sets
the interrupt status.

Users and matrix columns
------------------------

A job context holds two counts: the matrix columns ``C`` (``columns``, the
users and the interference vectors, U + K) and the output users ``U``
(``users``). The matrix units work on C columns and the lane path narrows back
to U users.

.. list-table::
   :header-rows: 1

   * - Unit
     - Uses C
     - Uses U
   * - read DMA
     - the H segment of a basepoint is C x 256 bytes
     -
   * - lane feeder
     - H frames carry columns 0 to C-1
     - a Y frame reserves U LLR queue entries
   * - basepoint unit and bias engine
     - the noise variance is added on the C active diagonals, columns at or
       above C are padded with the unit diagonal, and floored pivots and
       array saturations are counted for the C columns
     - inverse bias and SINR term, and their statistics, for the users below
       U only
   * - interpolator
     - neither count: every column of the build is interpolated
     -
   * - equalizer, LLR unit, write DMA
     -
     - W entries of columns at or above U are masked like those of padded
       users: no MAC, no gating statistic, no LLR, no chunk

The basepoint unit solves the joint LMMSE problem of the U users and the K
interference streams, each of unit power. With ``A = [H G]`` its matrix is
``W_all = (A^H A + N0 I)^-1 A^H``, and the first U rows of ``W_all`` equal
``H^H (H H^H + G G^H + N0 I)^-1``, the IRC filter for the covariance
``R = N0 I + G G^H``. The bias and SINR identities of the LMMSE detector hold
for these rows as well, so the bias engine forms the users' terms exactly as
without interference vectors. The rows of the interference streams are built
but never used. A job with K = 0 has C = U, and its LLRs, statistics and cycle
counts are those of the same job on a block without interference vectors.

The array schedule does not depend on C, because every matrix is already
padded to the build's user slots. The H read traffic grows with C but never
exceeds the 256 bytes per basepoint and user slot that the budgets assume,
and the write traffic follows U. The schedule, the cycle counts and every
budget of this document hold unchanged for any K.

Channel sets and group-segments
-------------------------------

A job context also holds the job's channel sets: ``set_starts``, with bit s
set when a set starts at data symbol s (bit 0 always set, no bit at or above
the job's symbol count), ``sets``, the set count D from 1 to 13, and
``set_pitch``, the distance of P x C x 256 bytes between the H data of two
consecutive sets. The job engine computes the pitch once per job, and the
product of its region check over D sets has a pipeline stage of its own.

The unit of matrix work is the group-segment (g, d): group g with channel set
d, covering the data symbols of set d. Groups run in frequency order and the
segments of a group in set order, so a job's Y frames, equalizer results and
LLR chunks keep the order of a one-set job. With D = 1 a group-segment is a
group. The set index d travels beside the slot and group in every tag that
crosses a unit boundary (``seg_t``, ``frame_tag_t``, ``mx_beat_t``,
``bpu_out_t`` and ``half_tag_t``).

.. list-table::
   :header-rows: 1

   * - Unit
     - Change for channel sets
   * - job engine
     - decodes and checks the field, fills ``set_starts``, ``sets`` and
       ``set_pitch``, and checks the ``h_base`` region of D sets
   * - read DMA
     - the H stream walks the group-segments, and the Y segments carry the
       set of their symbol
   * - lane feeder
     - frames carry the set, a Y frame waits for halves of its own
       group-segment, H frames go ahead of Y frames in the 8-user builds,
       and stride-15 group-segments alternate between two unit pairs
   * - basepoint units
     - none, each H frame gives one matrix and its tag passes through
   * - interpolator
     - halves are tagged with the slot, group and set and are released after
       the last Y frame of their group-segment, and at stride 15 the W rows
       are read from the pair named in the Y frame's tag
   * - equalizer, LLR unit, write DMA
     - none, tags pass through

A job with one set gives the LLRs and statistics of the same job on a block
without channel sets. Its cycle counts can move with the two segment streams
and the unit pairs, within the budgets of the section Budgets with channel
sets.

Segment streams and staging
---------------------------

The read DMA walks two segment streams, both in group-segment order, in every
build. The H stream carries the H segments on ``hseg`` into the H ring of
``HStagingWords`` words. The Y stream carries the Y segments, followed by the
job's end-of-job marker, on ``seg`` into the Y ring of ``StagingWords`` words.
The H ring is 16 KB and the Y ring 32 KB, both in RAM macros. The H ring holds
the H segments of two group-segments at stride 5 with eight columns (4 x 4 KB).

For each group the H stream walks the sets in order. The H segments of
group-segment (g, d) start at ``h_base + d * set_pitch`` plus the group's
offset, both kept with running adds. In the 8-user builds a group-segment
needs one H segment at stride 15 and two at stride 5, and in the 16-layer build
one for each basepoint, except that a partial last group needs fewer when its
basepoints fit in fewer. The Y stream gives the Y segments of each group for
symbols 0 to nsym-1, each tagged with the set that holds its symbol. When the H
stream has walked a job's last group-segment, it goes on with the next job as
soon as that job has started.

An H segment holds, in memory order, the C vectors of one basepoint (the
users' channel estimates, then the interference vectors), followed by those
of the next basepoint when the frame carries two. A Y segment holds the
received vectors of the group's valid lanes in subcarrier order. Every vector
takes two staging words. Word 0 holds antennas 0 to 31 and word 1 antennas 32
to 63, sample b in bits ``32*(b mod 32) +: 32`` with I in the low half.

Each ring holds 1,024-bit words, and the read DMA owns the allocation of both.
It reserves a segment's words in the segment's ring before it issues the
segment's first burst, writes every R beat of the segment to its reserved word
(``stg_wr_*``, with the ring in ``stg_wr_ring``), and pushes the segment to
the lane feeder (``hseg_*`` or ``seg_*``, a FIFO handshake each) once the
segment's last beat is written. When both streams have a burst ready, the H
burst goes first on the read port, so the H stream runs ahead of the Y stream
as far as its ring and its segment limit allow. A segment that received an
error response is pushed with ``err`` set. The lane feeder never issues such a
segment, and it returns the words of every segment it has read out or dropped,
through ``hstg_free_*`` for the H ring and ``stg_free_*`` for the Y ring. The
read DMA's free-word counts start at the ring sizes. Because the returns carry
a count only, they must come back in ring order. This holds because every
reserved segment is pushed (a killed or errored one with ``err`` set),
segments are contiguous in their ring, and an end-of-job marker has no
words.

The H segments in flight are limited in number as well as in words. The read
DMA reserves an H segment only while fewer than 16 of its H segments wait to
be taken by the lane feeder, counted from the reservation to the ``hseg``
handshake. The lane feeder holds at most 6 H segments whose words it has not
returned: 4 in its H segment queue, one as its next H frame and the frame on
its port, whose words return in the cycle after its second staging word is
loaded. At most 22 H segments are therefore in flight from the reservation of
their words to their return, in every build.

An H segment takes 2 x C words for each basepoint it holds, so 22 segments
fill the 128-word H ring only when each takes 6 words or more. A job of
smaller segments, such as one user with 13 sets at stride 5 (4 words a segment
in the 8-user builds and 2 in the 16-layer build), reaches the segment limit
with most of the ring free. Its H stream then stays within 22 segments of the
H frames issued, and H is read at the pace at which the basepoint units take
their frames, one segment for every H frame issued.

A read error or a kill stops both streams of the job. The lane feeder drops
the job's staged segments in both rings, and the end-of-job marker follows the
job's last Y segment.

Lane path and frames
--------------------

The lane path (lane feeder read-out, FFT, interpolator, equalizer, LLR unit)
moves in frames. A frame is 64 consecutive cycles with ``valid`` high, ``sof``
in the first and ``eof`` in the last, in which lane l carries sample b of its
vector in cycle b. The tag is constant for the whole frame. Invalid lanes carry
zeros. Gaps of any length may separate frames, and every unit of the lane path
advances its pipeline in every cycle, valid or not, so a gap never stalls a
frame already inside.

A Y frame carries one data symbol of a group. Its lane mask marks the group's
valid lanes (4, 8, 12 or 16 from lane 0), ``set`` names its channel set,
``pair`` names the unit pair of its group-segment at stride 15, and ``last``
marks the last symbol of its group-segment. An H frame carries the vectors of
one or two basepoints. Lanes 0 to 7 carry columns 0 to 7 of the basepoint
served by unit ``bpu_lo`` and lanes 8 to 15 those of the basepoint served by
unit ``bpu_hi``. At stride 5 the first H frame of a group-segment targets
units 0 and 1 and the second units 2 and 3. At stride 15 the single H frame
targets a unit pair, units 0 and 3 (pair 0) or units 1 and 2 (pair 1), with
the group's left basepoint on the pair's first unit and its right basepoint
on the second. Lanes of columns at or above C carry zeros and are not in the
lane mask.

The end-of-job token is a cycle with ``valid`` low and ``eoj`` high, carrying
the slot in ``eoj_slot``. The lane feeder issues it after the job's last frame,
and every unit passes it on behind the results of the frames before it, so it
reaches the write DMA after the job's last chunk even when no frame of the job
was issued.

The lane feeder issues a frame only when all of the following hold:

* its segment is staged, and its corner-turn data are ready
* for an H frame, the target units are idle (marked busy by the feeder at
  issue, idle again at the unit's ``done`` pulse)
* for a Y frame of group g, set d and slot j, every unit that serves a
  basepoint of the group has a half tagged (j, g, d) that is READY or IN USE
  (``half_ready``), and at stride 15 these are the units of the pair in its
  tag
* for a Y frame, the LLR queue has room for U chunks, where U is the job's
  user count, and for an end-of-job token room for one entry. The feeder keeps
  this credit, which starts at ``llr_queue_entries`` and is returned by the
  LLR unit (``credit_valid``, ``credit_entries``) as entries leave its queue.

Frame order
~~~~~~~~~~~

The lane feeder issues H frames in H-ring order and Y frames in Y-ring order,
so the H frames of later group-segments can pass Y frames that were read
earlier. In the 8-user builds both kinds share the lane path, and H frames
still pass through the FFT. When the lane path is free, the next H frame goes
first whenever it can be issued, even with a Y frame waiting, and otherwise a
Y frame that can be issued goes. Frames keep their 64 cycles, and the lane
feeder leaves no idle cycle on the lane path while a frame can be issued.

A Y frame that can be issued takes the free lane path even when the next H
frame's units will go idle a few cycles later, so an H frame can wait up to
64 cycles behind it. The budgets allow for this wait. A lookahead that holds
the lane path for such an H frame is allowed only if it leaves jobs with one
or two sets without idle lane cycles.

The 16-layer build keeps its H frames on the matrix port, so its Y frames
never wait for an H frame.

Unit pairs at stride 15
~~~~~~~~~~~~~~~~~~~~~~~

A stride-15 group-segment needs only two units. Consecutive stride-15
group-segments therefore use the two pairs in turn, so each pair has the time
of two group-segments for a matrix. The lane feeder sends the H frames of a
stride-15 group-segment to the pair that the previous stride-15 group-segment
did not use, and names that pair in the tag of the group-segment's Y frames.
The first stride-15 group-segment after reset uses pair 0. The pair changes
with every stride-15 group-segment whose H frames are issued, across jobs and
across the stride-5 group-segments between them. Jobs with one set alternate
as well, and their LLRs and statistics do not change. A stride-5
group-segment uses all four units, and its ``pair`` is 0.

Matrix path
-----------

A basepoint unit takes the rows of the H frames aimed at it (lanes 0 to 7 when
``bpu_lo`` equals its index, lanes 8 to 15 when ``bpu_hi`` does), one row
(all columns at one antenna) per cycle. It builds the matrix on a fixed
schedule, then waits for ``w_free`` before it emits the 64 W rows in arrival
order on ``out.row_valid``. About 20 cycles later it gives one cycle of
``out.terms_valid``. Rows and terms are tagged with the slot, group and set.
The schedule takes 523 cycles from the first H row to the terms, and the unit
pulses ``done`` once the terms are out. ``busy[slot]`` is high from the first
H row until ``done``.

The interpolator keeps two halves per basepoint unit, each FREE, FILLING,
READY or IN USE with the slot, group and set it was built for. ``w_free[k]``
is high while unit k has a FREE half. The first W row turns that half FILLING
and the terms turn it READY. The first row is written in the cycle that
claims the half. The half of group-segment (g, d) is IN USE from the
group-segment's first Y frame and returns to FREE after its frame with
``last`` set has been read, when the end-of-job token of its slot passes, or
at once when it turns READY while its slot is killed. ``half_ready`` shows
both halves of each unit. ``ipu_busy[slot]`` is registered. It is high in the
cycle after any half is tagged with the slot and is not FREE.

For each Y frame the interpolator reads the W rows in arrival order, in step
with the samples, and outputs per cycle the samples of all lanes and each
lane's interpolated W row. At stride 15 it reads every lane's left basepoint
from the first unit of the pair in the Y frame's tag and the right basepoint
from the second. In a partial group, whose only basepoint is lane 0, the
lanes past it hold the first unit's matrix. The interpolated terms of every
lane and user are valid with ``eof`` and held until the next ``eof``. They
come from the halves of the Y frame's group-segment, so the bias and SINR
terms follow the channel set.

Equalizer and LLR unit
----------------------

The equalizer accumulates the 64 products of every lane and user, and after a
frame's last sample pulses ``done`` with the rounded results, tag and terms,
which hold until its next ``done``. Frames arrive at least 64 cycles apart, so
the LLR unit has 64 cycles to read them. The equalizer passes end-of-job
tokens on behind the ``done`` of the frame before them.

Each complex MAC has its own operand registers (its copy of the lane's sample
and its W entry, in variable point) and product registers. The gating decision
is taken as the sample arrives and is their load enable. A gated MAC therefore
holds its operands and products, and its multipliers and adders do not toggle.
Its term is replaced by zero before the accumulator. A MAC whose W entry is
exactly zero is skipped in the same way, which leaves the sum unchanged and is
not counted as gated. It also keeps the eight operand copies of a lane apart
in synthesis, which would otherwise join equal copies into one register with
the fan-out of all eight multipliers. The FR1 build has no gating, so there
only zero W entries are skipped.

The LLR unit walks each frame's results user by user and puts one chunk per
active user (16 x Q bytes of valid lanes, in memory order) into its output
queue (``lup_llr_queue``), followed by any end-of-job token in order. In the
8-user builds every lane produces one LLR per cycle, so a user takes 8 cycles.
With 16 users every lane produces the I-axis and Q-axis LLRs of one bit pair
together, so a user takes 4 cycles and 16 users fit in the 64 cycles of a
frame. The queue feeds the write DMA through a valid-ready handshake, and each
entry that leaves returns one credit to the lane feeder.

The queue holds ``llr_queue_entries`` entries, 64 in every build. The credit
must cover every frame between the lane feeder's issue and the LLR walk, which
the fixed delay of soft input lengthens (Soft input, LLR unit).
Chunk data are kept in four single-port RAM banks of 64 words of 256 bits
(``lup_ram_sp``, one ASAP7 macro each), and chunk headers and end-of-job tokens
in a register FIFO (``lup_fifo``). Each chunk has a data slot of four words,
word j holds bits 2j and 2j+1 of all 16 lanes and is placed in bank j at the
slot's row. Lanes outside the lane mask are written as zeros. The words are
written as the lanes produce them.

.. list-table::
   :header-rows: 1

   * - Build
     - Word writes
     - Header enters the FIFO
   * - 8 users
     - at most one in every second cycle, the four banks in turn
     - one cycle after the chunk's last step leaves the lanes
   * - 16 users
     - one in every cycle, the four banks in turn
     - as the chunk's last step leaves the lanes, because the next chunk's
       first word follows at once

The output stage takes the entry at the head of the FIFO, reads the chunk's
Q/2 words and places their bytes in memory order in a 1,024-bit register. A
write always has priority on its bank because the walk cannot wait, and a
read of that bank waits one cycle. The walk never writes one bank in two
consecutive cycles, so the last word of a chunk is read at most 1 cycle after
its header is taken. Without such waits the entry is offered to the write DMA
2 cycles after it was taken, and 1 cycle after for a token. The entry
leaves the queue, and returns its credit, when the write DMA takes it. Its
data slot is freed once its last word has been read.

Write DMA
---------

The write DMA writes chunk (g, s, u) of a job to
``llr_base[u] + (s * Nsc + 16 * g) * Q[u]``, with the offsets kept
incrementally per user. It drops chunks of a killed job whose AW has not been
issued. ``eoj[slot]`` rises when the end-of-job token of the slot is taken,
``idle[slot]`` is high while no chunk of the slot is in process and no write
response is outstanding, and ``err[slot]`` records a write error response.
All three are cleared by ``job_start`` of the slot. A completion entry
(``cpl_req``, 32 bytes at a 32-byte aligned address) is written as one beat
with exactly its 32 strobes set, and its response returns on ``cpl_rsp``.
The job engine composes an entry only while the completion ring has room, but
a ``CQ_HEAD`` write can fill the ring while the entry is on its way. The write
DMA therefore takes the full test as ``cpl_hold`` and keeps an entry whose AW
has not been issued in its issue stage while ``cpl_hold`` is high, ahead of
any chunk. A held entry counts as write activity, so the watchdog restarts
while it waits.

With 16 users the write manager is wider (section 16-layer build), so a chunk
takes at most 3 beats, and ``wr_outstanding`` bursts may be outstanding. A
completion entry then fills one half of its beat.

Statistics
----------

Every unit that saturates, floors or gates reports increments tagged with the
job slot through ``stat_inc_t``. The job engine adds them into the slot's
counters. Every increment of a job arrives before its end-of-job token reaches
the write DMA.

16-layer build
--------------

The 16-layer build (``lup_l16``) detects up to 16 users with the FR1 build's
options: no FFT, no gating, and beamspace descriptors rejected. It is built
from the same sources. The user count and the write data width are set by the
build's file list (``LUP_USERS`` and ``LUP_WR_DATA_WIDTH``), and the package
derives every width from them, so the 16-user values leave the 8-user
builds unchanged. Its configuration ``CfgL16`` sets ``matrix_port`` and the
write bursts outstanding of the table below.

.. list-table::
   :header-rows: 1

   * - Item
     - 8-user builds
     - 16-layer build
   * - users, basepoint array
     - 8, 36 PEs
     - 16, 136 PEs
   * - descriptor
     - 128 bytes, one read beat
     - 256 bytes, one burst of two read beats
   * - write manager
     - 256 bits, 32 bursts outstanding
     - 512 bits, 64 bursts outstanding
   * - H frames
     - on the lane path, two basepoints a frame
     - on the matrix port, one basepoint a frame
   * - LLR unit
     - one LLR per lane and cycle
     - two LLRs per lane and cycle
   * - basepoint H and Z RAMs, matrix halves
     - 64 x 256 bits
     - 64 x 512 bits

Matrix port
~~~~~~~~~~~

With 16 users an H frame carries one basepoint, so stride 5 needs four H
frames a group. On the lane path they would make a period of 17 frames, which
the FR1 carrier cannot afford, so this build sends H frames to the basepoint
units on a port of their own (``mx``, type ``mx_beat_t``). A frame on the port
is 64 consecutive cycles with ``valid`` high, ``sof`` in the first and ``eof``
in the last, and in cycle b it carries row b of the basepoint's matrix:
element c is column c at antenna b, and columns at or above C carry zeros.
``bpu``, ``slot``, ``group`` and ``set`` are constant over the frame. Frames
go out one at a time, and a frame once started runs to its end. The lane path
then carries only Y frames and end-of-job tokens.

At stride 5 the H frame of basepoint unit k carries the basepoint at lane
5k, and a group-segment has one for every basepoint within its valid lanes, as
in the 8-user builds. At stride 15 the left basepoint's frame goes to the
first unit of the group-segment's pair and the right one's to the second. An
H segment holds columns 0 to C-1 of one basepoint, two staging words each.
Its ``index`` names the basepoint's unit at stride 5, and at stride 15 the unit
of pair 0 (0 left, 3 right), which the lane feeder maps onto the
group-segment's pair. The lane feeder issues an H frame when its
segment is staged, the port is free and the target unit is idle, and marks the
unit busy in the same cycle. The unit is idle again at its ``done`` pulse.

The lane feeder raises its activity output (``act``) for one cycle at most
five cycles before the first beat of every frame it issues, on the lane path
and on the matrix port alike, and the job engine restarts the watchdog's count
on it (interface specification, Watchdog). A lane frame and an H frame that
start in the same cycle share one pulse. An H frame counts as progress of its
job because the basepoint units work for the job while no Y frame can go. With
a set at every symbol the Y frames of a job are about a unit period apart
(section Budgets of the 16-layer build), and the H frames between them keep
the watchdog from expiring.

Descriptor fetch and completion
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The read DMA fetches a 256-byte descriptor as one burst of two beats and
returns both on ``desc_rsp``, the second with ``desc_rsp_last`` set. SQ_BASE is
256-byte aligned in this build, so the burst never crosses a 4 KB boundary.
The completion entry stays 32 bytes and is written as one 512-bit beat with
its 32 strobes.

Budgets of the 16-layer build
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Item
     - Budget
   * - basepoint unit period, first H row to the next frame's first row
     - at most 900 cycles, about 880 of them to the terms
   * - the same for a soft-input matrix of 16 unit columns
     - at most 930 cycles
   * - period, 16 users, 13 symbols, either stride
     - at most 900 cycles (13 Y frames take 832)
   * - doorbell to first Y frame
     - at most 2,000 cycles
   * - FR1 carrier, 16 users at 256-QAM, 13 symbols, stride 5
     - 2,000 + 204 x 900 + 832 + 800 = 187,232 cycles, against the
       212,000-cycle target
   * - read port
     - 16 KB of H and 53 KB of Y per 900 cycles, 77 bytes a cycle
   * - write port
     - 624 beats per 900 cycles, at most 3 beats a chunk

Budgets with channel sets
-------------------------

With many sets the basepoint units set the pace, not the lanes. A
group-segment of n symbols gives the lanes n Y frames, while a matrix holds its
units for the unit period Pb, from the issue of an H frame until its units are
idle and can take the next one. The budgets take Pb as 610 cycles in the FR2
build (80 cycles of FFT latency, 523 to the terms and the turnaround), 540 in
the FR1 build and 900 in the 16-layer build. The lane time of a group-segment
is 64 cycles for every frame it puts on the lane path: its H frames and Y
frames in the 8-user builds, its Y frames in the 16-layer build. The 64 cycles
added to Pb below cover an H frame that waits behind a Y frame (section Frame
order).

.. list-table::
   :header-rows: 1

   * - Item
     - Budget
   * - a group-segment at stride 5
     - at most max(its lane time, Pb + 64) + 32 cycles
   * - two consecutive group-segments at stride 15
     - at most max(their lane time, Pb + 64) + 32 cycles
   * - FR2 carrier, 8 users at 256-QAM, 13 symbols, stride 15, two sets
       starting at symbols 0 and 7, either mode
     - 1,500 + 50 x 960 + 800 = 50,300 cycles, a group being 2 H frames and
       13 Y frames, against the 52,000-cycle target
   * - FR1 carrier, the same
     - 1,500 + 205 x 960 + 800 = 199,100 cycles, against the 212,000-cycle
       target
   * - FR1 carrier with 16 users in the 16-layer build, the same
     - each pair has a group's 832 lane cycles for a matrix of at most 900
       cycles, so 2,000 + 205 x 900 + 800 = 187,300 cycles, against the
       212,000-cycle target
   * - FR2 carrier as above at stride 5
     - no target. Both segments of a group need all four units, so a group
       takes about 2 x Pb = 1,220 cycles and the carrier about 63,300 with
       the budgeted Pb, whose own schedule is a little shorter. It takes at
       most 66,500 when no H frame waits behind a Y frame, and
       the group-segment budget allows up to 72,900. This is above the
       56,250-cycle slot, so full-carrier jobs with channel sets use
       stride 15.
   * - a group of the FR2 build with 13 sets at stride 15
     - no target. About 6.5 x 670 = 4,360 cycles, so about 12 groups fit in a
       slot.
   * - the carriers with one set
     - their targets hold, and their cycle counts rise by at most 1% over
       release 1.2 (49,242 cycles in either FR2 mode, 197,930 in the FR1
       build, 177,096 in the 16-layer build)
   * - read port
     - D times the H bytes of a one-set job. With 13 sets at stride 5 that is
       104 KB of H per 7,900 cycles, less than the Y rate of a one-set carrier.

Soft input
----------

A job with soft input gives a-priori LLRs (priors) of its users' bits, and
the block cancels the other users' expected symbols from each estimate
(interface specification, Soft input). The matrices and the lane path keep
their shape. The basepoint units build the filter with a loading per column
instead of one noise variance and also derive the effective channel T and a
noise term per user. The interpolator keeps them in its halves, and a unit
beside the lane path, ``lup_pic``, turns each lane's priors into soft symbols
and feeds the LLR unit the cancellation term and interference power (NPI) of
every lane and user. The number format specification, Soft input, defines
every value.

.. list-table::
   :header-rows: 1

   * - Unit
     - Soft-input work
   * - ``lup_job_engine``
     - option and ``prior_base`` check, header read on the descriptor path,
       header check, loadings ``l[c]`` in the job context
   * - ``lup_rd_dma``
     - the prior block of each Y segment, one burst of U beats after the
       segment's Y words in the Y ring
   * - ``lup_lane_feeder``
     - the frame's U prior words read beside its Y words and sent on
       ``prior_o``, in step with the lane beats at the interpolator's input
   * - ``lup_bpu``, ``lup_bias_engine``
     - loading per column, unit columns after H^H in both substitutions, the
       T block and n per user, mu in the terms' second field
   * - ``lup_ipu``
     - T and n stored in each half beside the terms, and ``soft_o`` at the
       end of each Y frame
   * - ``lup_pic``
     - soft mapper, cancellation term and NPI per lane and user
   * - ``lup_llr``
     - cancellation subtracted, per-element SINR, and the fixed delay of every
       frame
   * - ``lup_eq``, ``lup_wr_dma``
     - unchanged

Every frame and end-of-job token reaches the LLR unit's walk a fixed
``PicDelay`` = 32 cycles after the equalizer's ``done``, with or without soft
input, and the walk reads the frame's sums from a second holding stage,
because the equalizer's own holding register takes the next frame's sums 64
cycles after the last. A delay for soft-input frames alone would let a plain
frame that follows a soft one into the LLR unit while the soft frame's walk
still runs. The delay changes no value, and a job takes at most 32 cycles more
than in release 1.3.

The tag of every frame carries the job's option (``soft_input``), so jobs
with and without soft input follow each other back to back. The
configuration field ``has_soft_input`` enables the option in a build and
sets ``BUILD.SOFT``.

Read DMA
~~~~~~~~

A header request (``desc_req_header`` with ``desc_req_valid``) reads one beat
(ARLEN 0) at the given address in every build, and the beat returns on
``desc_rsp`` with ``desc_rsp_last`` set and its error flag as for a
descriptor beat.

In a soft-input job, the Y stream follows each Y segment (group g, symbol s)
with the prior block of the same group and symbol, one burst of U beats at
``prior_base + 128 + (s*G + g)*U*128``, split at a 4 KB boundary like any
other burst. The block's beats are written to the Y ring right after the
segment's Y words, and the segment reserves, counts and returns both, so
``seg.beats`` is ``2*L + U`` for a group of L valid lanes. The burst splitter
issues the block as the segment's second part, and the segment closes after
its last prior beat, so the order queue, the error positions and the retire
path treat the priors as part of the segment. A read error on a prior block
kills the job like any other data read error.

Block addresses are kept with running adds. At job start the walker registers
the product G x U for the slot, and it keeps the address of the group's first
block and of the current block. A new symbol adds ``G*U*128`` and a new group
adds ``U*128`` to the group's address. The read port's outstanding limit and
the in-order tracker are those of a job without soft input, and such a job
reads the same bursts in the same order and cycles as on a block without soft
input.

Lane feeder
~~~~~~~~~~~

The lane feeder finds a soft-input Y frame's U prior words at the end of its
segment, from ``seg.base + seg.beats - U``. The load engine reads them, one a
cycle, into a field buffer of the next frame. For each lane and user it keeps
the 8 bytes from byte ``l*Q[u]`` of the user's word. The prior words are read
after the current frame's word-1 load and ahead of the next frame's word-0
load, because they need no free region of the turn buffer, and a soft-input
frame is issued only once its prior words are in the buffer. At its issue the
buffer is copied to the frame's own fields, which shift out user by user
while the frame leaves. A frame's staging words are returned after its word-1
load, when its prior words have been read, and a dropped frame's words after
the reads in progress end.

A frame thus reads 32 Y words and U prior words in 64 cycles, 48 at most in
the 16-layer build. The prior words are consecutive, so no two reads in
consecutive cycles fall in one bank, and a staging write that loses its bank
to a read still waits one cycle at most in the hold register.

Prior beats leave on ``prior_o`` (``prior_beat_t``) in step with the lane
beats as they leave the FFT: 89 cycles after the lane feeder's output in the
FR2 build, with it in the FR1 and 16-layer builds.

Job engine
~~~~~~~~~~

A descriptor with soft input is checked exactly as any other, in the same
number of cycles. Check 0x0E is made beside the H region check and with the
same staging: the product S x G, then its product with U, each in a pipeline
stage of its own, then the region end in 128-byte units split over two
stages at bit 24, then the compare with 2^48. A descriptor that fails any
check from 0x01 to 0x0E takes its slot in turn and completes with that code,
and its header is never read.

A descriptor that passes takes its slot, and ``SQ_HEAD`` advances, at the same
cycle as for a job without soft input. The slot then waits for the header
instead of starting. The job engine reads the 128 bytes at ``prior_base`` as
one beat on the descriptor request path (``desc_req_header`` high with the
request), and ``job_start`` pulses only after the header has passed check
0x0F and the loadings are in ``job_ctx``. The order is therefore: descriptor
beats, descriptor checks and ``SQ_HEAD``, header request, header beat, check
0x0F and loadings, ``job_start``. The descriptor path carries one request at a
time, so the next descriptor is fetched only after the header beat has been
taken and checked. Two jobs still overlap, because the header read of one
job overlaps the run of the job in the other slot.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Event
     - Timing or outcome
   * - header beat in cycle h, header passes
     - ``job_start`` in cycle h+12 in the 8-user builds and h+20 in the
       16-layer build
   * - header fails check 0x0F
     - the job completes with status 0x01 and detail 0x0F and never starts
   * - read error on the header beat
     - the job completes with status 0x02 and detail 0, and the engine goes
       on with the next descriptor
   * - abort before ``job_start``
     - the header read runs to its beat, and the job then completes with
       status 0x04. ``SQ_HEAD`` stays past it
   * - watchdog expiry before ``job_start``
     - as for an abort, with status 0x05. The engine stays hung until the
       header beat arrives
   * - error response on a completion write
     - the job is in flight and runs to completion

The watchdog counts while the header request waits and while the header beat
is outstanding, as for a descriptor fetch, and every accepted R beat restarts
it. When a read error and a kill arrive in the same cycle, the read error is
reported. A kill before the header check outcome takes precedence over a
failing header.

The loadings are made by one multiplier shared by the columns in turn, one
column a cycle, because they are needed once a job. Each column takes three
stages: the 32 x 16 product N0 x r[c], the rounding add of its low 24 bits,
and the carry into its high 24 bits. A column at or above U takes N0. A job
without soft input takes N0 in every column with no product.

Interpolator
~~~~~~~~~~~~

Each half keeps the soft-input terms of its basepoint beside its W rows and
terms, in flops, written with ``terms_valid``. Only the entries that exist
are kept: ``T[u][j]`` for every pair of user slots ``u != j`` and ``n[u]`` for
every user slot. The diagonal of ``T`` is not stored. Every build writes them,
so a plain job's half holds what its unit sent with the terms.

``soft_o`` is valid for one cycle, together with the ``eof`` of every Y frame
on ``out``, with or without soft input. It is low for H frames and end-of-job
tokens.

Basepoint unit and bias engine
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each diagonal PE adds the loading ``l[c]`` of its column from the job
context where it added ``N0``, in the same cycle of the schedule, so a job
without soft input keeps its values and its 523 cycles (852 in the 16-layer
build). The diagonal PE also keeps what the pivot floor added to its column.

In a soft-input matrix both substitutions stream ``C`` unit columns right
after the 64 antenna rows, one per cycle in increasing column order, so each
phase is ``C`` cycles longer. The unit's controller computes each column's
loading with the floor's addition, its shift and its forward initial value
once per matrix, one column a cycle from the start of the forward
substitution. The forward results of the unit columns are kept in a RAM of
``M`` rows of their own beside the Z RAM, and the back substitution reads
them after the antenna rows. The H RAM does not grow.

The back substitution's result of a unit column never leaves the unit as a W
row. Each diagonal PE rounds its entry to ``T`` and sends it on the W row's
path to the bias engine, and it sums the squares of its entries of the
interference columns. The bias engine stores the users' ``T`` block and sums
each user's entries of the other unit columns, those of the interference
columns included. After the last unit column it forms the noise term of one
user a cycle, from ``N0``, the sum of the squared W entries of the user and
the PE's sum. The walk starts 6 cycles after the last unit column, when the
PEs' sums are complete and the gain ``x`` below is known even for a matrix
of one column, so a soft-input matrix's terms come 892 cycles after its
first H row with 16 unit columns in the 16-layer build.

The bias engine also finds the unresolved users (number format
specification, Bias engine, Unresolved users). While the W rows pass, it
sums the active columns of each H row in one stage, with the padded columns
masked by the job's column count, subtracts each user's own entry in the
next, and converts the difference to variable point in two stages, as it
does W and h. Each user has four 12 x 12 multipliers of its own for the full
product with W's variable-point value, which waits two stages for them, and
two accumulators of 44 bits, so ``x`` is known one cycle after ``mu``. The
bias test is a compare at the register of ``mu``. The gain test of a job
without soft input takes four stages beside the reciprocals, as
``2^6 |x|^2 + min(q^2, 3 * 2^28) > 2^30`` with ``q = mu - 2^15``: the squares
of the parts of ``x`` and of ``|q|``, the sum of the two squares of ``x``,
the sum with ``q^2``, and the compare, joined with the flags of the floored
pivot and the bias. A flag of ``mu`` far from ``2^15`` stands for the
minimum. Only the low 14 bits of each part of ``x`` are squared, since a part
outside ``s14`` passes the test alone and sets a flag of its own. A plain
job's terms therefore keep their 523 cycles (852 in the 16-layer build), and
the flag sets the SINR term of an unresolved user to zero at the terms'
register.

The soft-input test shares the noise walk. In the cycle after a user's step
its ``x`` and its sum of ``T`` entries are chosen and subtracted, then the
low 15 bits of each part of ``d`` are squared, with a flag for a part outside
``s15``, and the squares are summed. The compare with ``2^4 n`` and ``2^22``
takes the formula's noise term at the noise term's register, where it joins
the registered flags of the floored pivot, set when the floor's addition of
the user's column is nonzero, and of the bias, and any of them selects the
largest value. For each user the bias engine holds about 670 more register
bits, four 12 x 12 multipliers, two 14 x 14 squares and one 15 x 15 square,
and the walk has two 15 x 15 squares more.

lup_pic
~~~~~~~

The soft mapper (``lup_pic_mapper``) turns the prior bytes of one lane and
user into the soft symbol, the mean ``xh`` and the variance ``e``. It takes a
user's Q bytes in one cycle and gives its soft symbol 14 cycles later, with a
new user in every cycle, so it keeps pace with the two prior bytes a cycle of
the 16-layer build even for QPSK. The sign mean and variance of each byte come
from two constant tables of 129 entries (``lup_pic_tables_pkg``, generated by
``lup_pic_tables.py``) and are read by the byte itself, with the sign folded
in. The levels of each axis are formed from the top bit down in three steps
of two stages each, a product in two parts by the bytes of the level and a
subtraction that joins them, and users of fewer than 4 bits per axis pass the
upper steps unchanged. Then follow, each in its own stage, the squares of the
levels, their rounding, the variance terms, their sum, the sum's
normalization product in two parts, and the join of the parts with the
rounding, ahead of the output register. The mean is formed beside the
squares, in two copies whose operands ``t_0`` and ``a_0`` are registered
apart from those of the squares. Its normalization product is formed in two
parts beside the rounding of the squares, and the parts are joined and
rounded beside the variance terms. Both normalization constants are shifted
left by ``3 - (m - 1)`` and ``6 - 2 (m - 1)`` bits, so that every modulation
rounds at the same bit (29 for the mean and 32 for the variance). Each part
is formed with all four constants, and the modulation chooses among the four
products at the stage's register. A register holding the chosen constant
would feed every partial product of the stage, and synthesis merges such
registers, so the product would wait for a net of high fanout.

Every lane has its own mapper. The unit collects the prior bytes of a
soft-input frame user by user, and each lane's mapper takes a user's Q bytes
in the cycle after the last of them, so the users of a frame leave the
mappers in order. The soft symbols of every lane and user are kept in flops
in two banks, one soft-input frame each in turn, because the next frame's
symbols arrive while the last users of a frame are still being computed. At
``soft_o`` of a soft-input frame the unit takes the T block (without its
diagonal) and n of all four units, the lanes' units and weights and the lane
mask into one of two banks of its own in the same order, since a frame's last
user is computed after the next frame's ``soft_o``. Frames without soft input
take no bank and leave no trace in the output. A symbol bank holds 48 bits a
lane and user, and a term bank ``4 * (U(U - 1) * 32 + U * 24)`` bits for
``U`` = 8 or 16 user slots.

The walk of a soft-input frame starts a fixed time after its ``done`` from
the equalizer and takes one user every ``WalkSteps`` cycles. A user's T row
is read in ``WalkSteps`` groups of ``Users / WalkSteps`` entries, one entry a
cycle in the 8-user builds and four in the 16-layer build. For each group all
16 lanes pass through the stages below, and an accumulator per lane adds the
group's sums to those of the user's earlier groups.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - the group's T entries and the user's n of each unit, from the frame's bank
   * - 2 to 4
     - interpolation of each part, ``V_b - V_a``, its product with ``c`` in
       two parts and the rounding add, and the read of the group's soft
       symbols
   * - 5 and 6
     - the four products of ``T_l[u][j] xh[j]``, each in three parts (the
       upper byte of ``xh[j]`` with each byte of ``T_l[u][j]``, from a copy
       of that byte for each, and the lower byte of ``xh[j]`` with the whole
       of ``T_l[u][j]``), then their sums, with the rounding constant of
       ``cancel`` added at the user's first group, and the squares of the
       parts of ``T_l[u][j]`` in three parts by its bytes
   * - 7 to 9
     - ``|T_l[u][j]|^2``, its product with ``e[j]`` as four 8 x 16 products
       of its bytes, then their sum, with ``2^16 n_l[u]`` added at the user's
       first group
   * - tree
     - the four entries of a group summed in two stages (16-layer build only)
   * - accumulator
     - running sums of the groups, and their values ahead of the user's
       first group
   * - output
     - the user's sums as the differences, ``cancel`` shifted by 13, lanes
       outside the mask set to zero

The user's own symbol and the symbols of padded users enter the products as
zero. The sums are exact. The beat of user u leaves in the cycle
``PicOutOffset + u * WalkSteps`` after the ``done``, with the values of the
number format specification, Soft input.

A symbol bank is written again two soft-input frames later. The margins below
hold for the top's latencies, with the equalizer's ``done`` 11 cycles after
the frame's last beat on ``prior_o``. A later ``done`` would add to the
first margin and take as much from the second. The 16-layer build holds its
prior bytes back 1 cycle on entry, which moves a cycle from the first margin
to the second, so that neither is below 3 cycles.

.. list-table::
   :header-rows: 1

   * - Margin, cycles
     - 8-user builds
     - 16-layer build
   * - last symbol write to the first read of the symbol, 64 prior bytes a lane (128 in the 16-layer build)
     - 7
     - 4
   * - last read of a symbol to its rewrite by the soft-input frame two later, frames back to back
     - 9
     - 3
   * - terms taken at ``soft_o`` to their first read
     - 7
     - 9

``lup_pic_walk`` holds the prior gather, the two term banks, the walk,
stage 1 and the tags of the symbols and beats. Each of the sixteen
``lup_pic_lane`` modules holds its lane's mapper, symbol banks and stages 2
to output. ``lup_pic`` only wires the walk to the lanes, so that each can be
laid out alone.

LLR unit
~~~~~~~~

The LLR unit passes the equalizer's ``done`` and every end-of-job token
through a delay line of ``PicDelay`` = 32 stages (``lup_delay``). As a frame
leaves it, the unit copies the equalizer's sums and terms into a holding
register of its own and latches the tag and the job's context, and the walk
starts in the next cycle. The equalizer's register still holds the frame then,
because its next ``done`` comes at least 64 cycles later. The walk reads only
the copy, so it may run until ``PicDelay`` + 64 cycles after the frame's
``done``. Tokens leave the delay line in order with the frames and wait behind
the walk of the frame before them. Concurrent assertions check that
a frame's walk never starts before the walk of the frame before it has ended
and that no ``done`` follows another within ``PicDelay`` cycles.

The delay lengthens the loop of the LLR queue's credit by 32 cycles. A
32-entry queue would then no longer cover four frames of 8 users behind the
FR2 build's FFT, and its credit would hold back the lane feeder until the FR2
carrier took about 52,550 cycles. This sets the queue's size in every build
(section Equalizer and LLR unit).

With a frame's ``done`` in cycle t and S = ``WalkSteps`` cycles a user, the
walk loads user u into the lanes in cycle t + 33 + u*S. lup_pic gives the
user's beat 13 cycles earlier, in cycle t + 20 + u*S, and ``lup_llr_soft``
aligns it to the walk:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Cycle
     - Step for user u of a soft-input frame
   * - t + 20 + u*S
     - beat arrives. Its cancellation terms and user number are registered,
       and each lane's ``lup_llr_sinr`` takes ``mu`` and the NPI
   * - t + 21 + u*S
     - each lane forms ``xs = sat_s(x - cancel, 16)`` and its two saturation
       flags into entry u mod R of a small register file
   * - t + 31 + u*S
     - the per-element SINR leaves its 11 stages into a hold register
   * - t + 33 + u*S
     - the walk loads xs and the SINR in place of x and the SINR term, and
       adds the saturation events of xs in the lanes of the lane mask to the
       user's count with its first step

R is 2 in the 8-user builds and 4 in the 16-layer build, the fewest entries
that keep a user's xs for the 12 cycles while the beats of the next users
arrive. The subtraction and the saturation take one stage, because their
inputs come from registers. The ``mu`` and x of the beat's user are taken from
the equalizer's register when they are read by cycle t + 32 (users 0 and 1,
or users 0 to 3 for ``mu`` and 0 to 2 for x in the 16-layer build) and from
the holding register for the others, because the equalizer's register may
take the next frame from cycle t + 64 and the copy is made in cycle t + 32.
``mu`` is the low 16 bits of the SINR term's field. The SINR unit of a lane
outside the lane mask takes no beat, so that lane's ``mu`` may be zero. A
frame without soft input takes x and the SINR term from the holding register.

The unit asserts that each user's beat of a soft-input frame arrives in its
cycle with its user number and the frame's slot, and that no beat arrives in
any other cycle, for a frame without soft input in particular.

The per-element SINR of a soft-input frame (``lup_llr_sinr``) is formed from
the lane's interpolated ``mu`` and the NPI in 11 stages: the leading one of
the NPI, the normalization, the table seed, the Newton step's product and
difference, its second product and rounding, and the two products with
``mu``, each with its rounding, ahead of the final shift and clamp. An NPI of
zero carries its own flag through the stages and gives the largest SINR term.

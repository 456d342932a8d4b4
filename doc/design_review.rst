Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and were given only the requirements and the plan. Each worked concrete cases
through it (ordinary operation, limits and errors, budgets) and reported only
faults that could be shown with a failing case. The plan was fixed as listed
below. The last column names the tests that cover each finding. The figures
that the README's Measured results give for these tests are not repeated
here.

Findings
--------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - A stride-15 job from idle: the H frame of group 1 is issued 64 cycles
       after that of group 0, while the FFT still delays group 0's first row,
       so the target units look idle and the second frame's rows are mixed
       into the first matrix.
     - high
     - The lane feeder marks the target units busy in the cycle it issues an
       H frame, and only the unit's done pulse, after its last W row and
       terms, clears the mark.
     - ``top_stride15_idle`` (FR2 build, antenna then beamspace mode, LLRs
       against the model) and ``fr1_stride15_idle``, passing. The basepoint
       unit's assertion against an H row while building is active in every
       test.
   * - A read error hits symbol 6 of a group whose half is IN USE while the
       next group's half is READY. The dropped symbols never bring the last Y
       frame, so the halves are never released and the next job waits
       forever. An abort during an H-only period hangs the same way.
     - high
     - Every job ends with a one-cycle end-of-job token in the lane path. The
       interpolator releases every half of the token's job, and a half that
       turns READY for a killed job is released at once.
     - ``top_read_error`` (read error on symbol 6 of group 1 while the next
       job prefetches, the next job's LLRs against the model) and ``top_abort``
       (abort during the first channel-estimate reads, then a restart),
       passing
   * - A reset with read bursts outstanding and a write burst half sent: the
       memory is not reset, so stale read beats and write responses are taken
       by the next job and the memory completes the old burst with new data.
     - high
     - The interface specification requires the reset to be asserted with the
       interconnect's reset or while the block is idle. The watchdog kills the
       jobs instead of asking for a reset, sends the W beats of bursts already
       addressed and completes the jobs with a timeout status when every
       response arrives.
     - ``top_reset_traffic`` (memory model reset with the block, then an APB
       access right after release and a new job) and ``top_wdog_stall`` (the
       memory stalls until the watchdog expires, then resumes), passing
   * - Software drains completions slowly and the completion ring is full.
       Finished jobs hold their slots, nothing moves on the bus, and the
       watchdog reports a hang that loses both completions.
     - medium
     - The watchdog counts only while a job waits on the bus or the lane
       path, never while a finished job waits for ring space.
     - ``top_cq_full`` (ring full for four watchdog limits, then freed),
       passing
   * - Two users on one beam with zero noise variance. Padded users 2 to 7
       have zero Gram diagonals, so their pivots are zero, their reciprocals
       saturate and are counted, and their zero W entries count as gated MACs.
     - medium
     - Unused users are padded with a unit diagonal, every pivot is floored,
       and floors, saturations and gated MACs are counted only for active
       users and valid lanes.
     - ``top_rank_deficient`` (floored-pivot count and LLRs against the model)
       and the rank-deficient case of ``bpu_1``, passing, and the basepoint
       unit's positive-pivot assertion
   * - The plan's carrier sum counted the first period's H frames twice.
     - low
     - Corrected to 49,980 cycles for the FR2 carrier.
     - ``top_fr2_carrier`` in ``make test``, passing

16-layer build
--------------

The plan of the 16-layer build was reviewed in the same way by a reviewer who
had no part in it, given the requirements, the plan and the documents of the
8-user builds.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - SQ_BASE = 0x1000_0080, allowed with 128-byte alignment. Entry 15 lies
       at 0x1000_0F80, so its two-beat burst crosses into the next 4 KB page,
       and an interconnect that decodes the start address returns the second
       beat from the wrong page (LLR bases of users 8 to 15 wrong, or a false
       reserved-field error). 4 of 64 entries are hit.
     - high
     - SQ_BASE is 256-byte aligned in the 16-layer build, its bits 7:0 read
       zero.
     - ``job_engine_l16`` (SQ_BASE bit 7 reads back clear, entries 15, 31, 47
       and 63 below a 4 KB boundary, assertion against a descriptor burst
       across 4 KB) and ``l16_ring_4k`` at the top level, passing, and the
       memory model's 4 KB assertions in every top-level test
   * - The plan let a Y frame reserve 16 LLR queue entries, while the LLR unit
       returns one per active user. With 8 users and a credit of 64, the
       eighth Y frame of the first group never issues and the job hangs until
       the watchdog.
     - high
     - A Y frame reserves U entries, U being the job's user count, as in the
       8-user builds.
     - ``lane_feeder_l16_1`` and ``lane_feeder_l16_2`` (credit rule),
       ``llr_l16`` (one credit per entry that leaves) and ``l16_users`` (1, 7,
       8, 15 and 16 users, each job longer than the credit in frames),
       passing
   * - Stride 5 with a unit period of about 860 cycles. With in-order frame
       issue, the next group's H frames wait behind the last two Y frames of
       the group before, and in one segment stream they are reserved only
       after the group's last Y segment, so the period grows to 960 cycles.
     - medium
     - H and Y are two streams in the read DMA, each reserving in its own
       staging ring with H first on the read port, and the lane feeder issues
       H frames and Y frames independently, each in its own ring order.
     - ``rd_dma_l16`` (H runs ahead while Y is held, H first on the port),
       the lane feeder's cover point ``h_issued_ahead_of_y_c``, and
       ``l16_carrier`` within the 900-cycle period, passing
   * - A basepoint unit that meets 900 cycles to its terms still adds the
       turnaround from ``done`` to the next frame's first row, so the period
       passes 900.
     - medium
     - The budget is the unit's period, first row to the next frame's first
       row, at most 900 cycles, about 880 of them to the terms.
     - ``bpu_l16``, which reports both figures at 16 users with back-to-back
       frames and fails above 880 or 900, passing
   * - 16 users at 256-QAM. The walk writes one 256-bit word every cycle and
       the output reads as many, so two single-port banks are fully used, and
       with writes first every chunk loses a read cycle, a group takes 1,040
       cycles and the queue fills.
     - medium
     - The LLR queue of the 16-layer build has four banks.
     - ``llr_l16`` with backpressure that fills the queue, and the queue's
       assertion ``read_delay_bounded_a`` (a chunk's last word is read at
       most 1 cycle after its header is taken), and
       ``l16_wr_backpressure_stride`` (write backpressure while the stride
       changes), passing

Interference-rejection combining
--------------------------------

The plan of interference vectors was reviewed in the same way, given the
requirements, the plan and the documents of release 1.1.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - IRC.1. An FR1 job with U = 6 and K = 2. The number format
       specification, from which the reference model is written, added the
       noise variance on the active users' diagonals only, replaced every
       row at or above U with a unit diagonal and counted floors and array
       saturations for users below U. A model written from it solves a plain
       6-user LMMSE problem while the block solves the 8-column IRC matrix,
       so every LLR and the floor and saturation counts of every job with
       interference vectors differ. The plan also reused the name M, which
       that specification gives to the build's user slots.
     - medium
     - The job's matrix column count is named C = U + K. The number format
       specification keys the regularization, the padding and the counted
       floors and saturations of the basepoint unit on column < C, and
       keeps U for the bias terms, the equalizer, the LLR unit and their
       statistics.
     - ``top_irc_carrier``, ``top_irc_carrier_beamspace``,
       ``fr1_irc_carrier`` and ``l16_irc_carrier`` (LLRs, floors and
       saturations against the model, which keys them on C),
       ``irc_rank_deficient`` in every build (floors of an interference
       column), and ``model_cross_irc`` and ``model_cross_l16_irc`` (the
       reference model against the bit-accurate NumPy model of the number
       format with interference vectors), passing

Per-symbol channel updates
--------------------------

The plan of channel sets was reviewed in the same way, given the requirements,
the plan and the documents of release 1.2. The reviewer found no case of wrong
data, a hang or a missed target: deadlock freedom, the freeing of slots, jobs
with one set and the two-set carriers at stride 15 held. The findings concern
budgets and the descriptor checks.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - CU.1. FR2 build, stride 15, 13 sets. The halves of one unit pair turn
       READY 603 cycles after its H frame, so a Y frame takes the idle lane
       path until cycle 667, while the pair goes idle at 610. The pair's next
       H frame waits until 667, and two consecutive group-segments take about
       667 cycles, not the 642 that the plan allowed. The group-segment budget
       with 13 sets would fail in the FR2 and FR1 builds, and so would a last
       group with one H frame at stride 5.
     - medium
     - The budgets allow Pb + 64 cycles for a matrix. A lookahead that lets
       the H frame go first is allowed only if it leaves jobs with one or two
       sets without idle lane cycles.
     - ``top_cs_segment_budget``, ``fr1_cs_segment_budget`` and
       ``l16_cs_segment_budget`` (13 sets at both strides on smaller jobs,
       and at stride 5 a last group with a single H frame), each within its
       limit of mean cycles per group-segment, passing in ``make test``
   * - CU.2. At stride 5 both segments of a group need all four units, so a
       group takes about 2 x Pb = 1,220 cycles and the two-set FR2 carrier
       about 63,300, not the 61,600 of the plan. With 13 sets at stride 15,
       the 14 groups that the plan fitted in a slot take 57,810 cycles, above
       the slot.
     - low
     - Both figures are restated (architecture specification, Budgets with
       channel sets). Neither has a target, and full-carrier jobs with
       channel sets use stride 15.
     - ``top_cs_carrier_stride5`` in ``make test-full``, which reports the
       stride-5 two-set FR2 carrier without a target
   * - CU.3. The 16-layer two-set carrier was summed with 880 cycles a group
       and no completion tail, while the unit period of that build is
       budgeted at 900 cycles.
     - low
     - Restated with the 900-cycle unit period and the completion tail,
       under the carrier's target (architecture specification, Budgets with
       channel sets).
     - ``l16_cs_carrier`` (two sets starting at symbols 0 and 7, stride 15)
       against 212,000 cycles, passing in ``make test``
   * - CU.4. S = 4 with a set start at symbol 4, and an ``h_base`` whose
       region holds one set but not two. Counting every set bit gives two sets
       and code 0x07, counting the valid starts gives one set and code 0x0D,
       so the block and the reference model could disagree. Bits 13 to 15
       would also raise the set count to 16.
     - low
     - D counts only the starts below S, so it is at most 13 and a bad start
       never changes the ``h_base`` check.
     - ``top_cs_desc_checks``, ``fr1_cs_desc_checks`` and
       ``l16_cs_desc_checks`` (that descriptor with code 0x0D, and one with
       bits 13 to 15 set with code 0x0C), passing in ``make test``

Soft-input equalization
-----------------------

One reviewer who had no part in the plan read the requirements and the whole
plan and worked cases through the soft-input section, in ordinary operation,
at limits, errors and mode changes, and against the budgets. Every build
enables the option (``BUILD.SOFT`` reads 1). The covering tests named below,
at the top level and in the unit benches, have run together with the
reference model's checks and the study, with the results given.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - SI.1. The FR2 carrier with priors in byte-granular buffers per user:
       each Y segment is followed by 8 one-beat bursts, 134 bursts a group.
       With 16 bursts of 200 cycles outstanding a group takes about 1,720
       cycles, and the carrier about 86,000 against 52,000.
     - high
     - Priors in the detector's own layout, one block of U words per
       group-symbol read as one burst, with the precisions in the region's
       header. A period then needs 43 bursts (47 in the 16-layer build)
       against about 73.
     - the three soft-input carriers ``top_soft_carrier``,
       ``fr1_soft_carrier`` and ``l16_soft_carrier`` within their targets,
       with the read port's bursts per period reported, passing. The Y
       segments take about 38 bursts a period where the plan counted 26, so
       a period needs more bursts than the fix states, but still fewer than
       the 73 that the outstanding bursts allow. The
       layout of the fix is checked at the read port by
       ``rd_dma_soft`` and ``rd_dma_l16_soft`` (one burst of U beats for
       each group and symbol, split at 4 KB), passing
   * - SI.2. With a fixed delay D for the cancellation term, a later LLR walk
       reads the next frame's sums from the equalizer's single holding
       register, and a delay for soft-input frames alone lets a plain frame
       into the LLR unit while a soft frame's walk still runs.
     - medium
     - Every frame and end-of-job token takes the same delay of 32 cycles,
       with a second holding stage for the sums.
     - soft-input and plain jobs back to back in both orders under write
       backpressure (``top_soft_traffic``, ``fr1_soft_traffic`` and
       ``l16_soft_traffic``), with the LLR unit's assertion that no frame
       starts before the previous walk ends, passing. ``llr_1`` and
       ``llr_l16`` run soft-input and plain frames back to back in both
       orders, passing.
   * - SI.3. The 16-layer unit period with 16 unit columns: 890 cycles to the
       last unit column plus T, n and the turnaround exceed 900.
     - low
     - The 16-layer soft-input unit period is budgeted at 930 cycles and the
       carrier at about 193,000 against 212,000.
     - ``bpu_l16`` measuring the soft-input period, passing with 893
       cycles from the first H row to the next frame's first row against
       the budget of 930, and ``l16_soft_carrier`` against 212,000 cycles,
       passing
   * - SI.4. Two users on one beam with zero noise variance and r = 1:
       T = I - A^-1 diag(l) gives T[0][1] = 0 and NPI = 0, while the real
       filter has W1 = 0, so user 1 gets confident LLRs from z = 0.
     - low
     - T = I - A_f^-1 diag(l + f) with the floor's additions f kept per
       column, and the stated clamp of the SINR for a zero NPI. A user whose
       own pivot is floored takes the largest noise term,
       ``n[u] = 2^24 - 1``, so that its per-element SINR stays below
       ``mu^2 / 4``. The replacement is not a saturation event.
     - ``top_soft_floored``, ``fr1_soft_floored`` and ``l16_soft_floored``
       (two users on one beam, exact estimates, priors on both, a noise
       variance of 0 and of 256) pass, with one floored pivot per matrix,
       no LLR of 100 or more with the wrong sign, and a mean LLR magnitude
       of user 1 between 0.01 and 0.21 with none above 3.
       ``top_soft_limits``, ``fr1_soft_limits`` and ``l16_soft_limits``
       (the rank-deficient job with zero noise variance) pass. On the
       models, ``model_soft`` and ``model_soft_l16`` (one floored pivot,
       loading ``l + 16 f`` on column 1, ``T[0][1]`` equal to its loading
       over the floored pivot, and ``n[1] = 2^24 - 1`` at a noise variance
       of 0 and of 256), ``bpu_1`` and ``bpu_l16`` (a pair on one beam at
       r = 1.0 and a noise variance of 0 and of 256 against the model) and
       ``model_cross_soft`` and ``model_cross_l16_soft`` (cases
       ``rank_deficient_r_one`` and ``rank_deficient_n256``) pass. In
       ``rank_deficient_r_one`` at 8 user slots the mean LLR magnitude of
       user 1 is 0.02
   * - SI.5. Zero priors match the plain detector only at basepoint lanes:
       between basepoints the plain path interpolates the SINR term while
       the soft path interpolates mu, T and n.
     - low
     - Agreement is claimed at basepoint lanes only, and the comparison is
       reported without a target.
     - the study's zero-prior comparison per lane position, reported by
       ``make study`` without a target. At 30 dB the two do not agree at
       the basepoint lanes either: 8 users at stride 5 give a mean
       difference of the SINR terms at basepoint lanes of 4.7 and 4.0 dB
       (antenna mode, line-of-sight and other sets) and 6.4 and 4.4 dB
       (beamspace mode), and 2.6 to 5.6 dB between them. The other runs
       give 3.8 to 6.5 dB at the basepoint lanes (8 users at stride 15, 16
       users at both strides). Most of the difference is the plain job's
       SINR term, formed from ``mu`` alone,
       whose error reaches several dB at the 43 to 49 dB that these users
       reach at the basepoints. In set 0 of both kinds (antenna mode) the
       zero-prior term stays within 0.03 dB of the float ``mu / (1 - mu)``
       at the basepoint lanes below its clamp, while the plain term departs
       by up to 7.6 dB. The LLR bytes are equal for 92.5 to 95.1% of the
       line-of-sight sets' elements and 97.9 to 100% of the others'.
   * - SI.6. Two users on one beam with zero noise variance: the floored
       user's partner, whose W entries the rounding dominates, gets a bias
       of 2.26 clamped to the largest SINR term, and a close pair with no
       floored pivot gets biases of 5.2 and -3.7. Both give LLRs of 100 or
       more with the wrong bit, with and without priors.
     - high
     - The bias engine measures each user's filter gain on the sum of the
       other columns and finds unresolved users by the four tests of the
       number format specification (Bias engine, Unresolved users). Such a
       user takes a zero SINR term, or the largest noise term with soft
       input.
     - ``top_unresolved_pair``, ``fr1_unresolved_pair``,
       ``l16_unresolved_pair`` and their ``soft`` forms (an equal pair at a
       noise variance of 0, 256 and 1016 and a pair 1e-4 apart in
       sin(angle)), failing before the change and passing with no LLR of
       the pair at 100 or more. ``bpu_1``, ``bpu_l16``, ``model_bpu``,
       ``model_soft`` and the model cross-checks with their cases of
       unresolved users, passing


Budget watch items
------------------

The budget reviewer recomputed every budget and found none that fails. These
margins are the thinnest and are watched by the tests named.

.. list-table::
   :header-rows: 1

   * - Item
     - Margin
     - Watched by
   * - Write bursts outstanding with 200-cycle responses
     - about 27 of 32
     - ``top_fr2_carrier`` in ``make test``: a peak of 12 bursts outstanding
   * - Basepoint unit, first H row to last W row and terms
     - about 580 of 600 cycles without overlapped Cholesky columns
     - ``bpu_1``, which fails over 600 cycles
   * - Staging RAM bank conflicts
     - 0.875 writes and 0.5 reads per cycle need at least two banks
     - ``top_fr2_carrier`` and ``top_fr2_carrier_beamspace`` in
       ``make test``, against the plan's 49,980 cycles
   * - LLR output queue written and read in the same cycles
     - 0.5 writes and, to keep up, 0.5 reads per cycle at 256-QAM need at
       least two banks
     - ``llr_1`` with random backpressure and the queue's assertions. The
       chunk data lie in four banks, one word of a chunk in each.

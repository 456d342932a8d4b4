Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and were given only the requirements and the plan. Each worked concrete cases
through it (ordinary operation, limits and errors, budgets) and reported only
faults that could be shown with a failing case. The plan was fixed as listed
below. The last column names the test or run that covers each finding and its
present result. A test marked planned does not exist yet.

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
     - ``stride15_idle`` (both modes, LLRs against the model), planned; the
       basepoint unit's assertion against an H row while building, in every
       test
   * - A read error hits symbol 6 of a group whose half is IN USE while the
       next group's half is READY. The dropped symbols never bring the last Y
       frame, so the halves are never released and the next job waits
       forever. An abort during an H-only period hangs the same way.
     - high
     - Every job ends with a one-cycle end-of-job token in the lane path. The
       interpolator releases every half of the token's job, and a half that
       turns READY for a killed job is released at once.
     - ``read_error_prefetch`` and ``abort_h_only``, planned
   * - A reset with read bursts outstanding and a write burst half sent: the
       memory is not reset, so stale read beats and write responses are taken
       by the next job and the memory completes the old burst with new data.
     - high
     - The interface specification requires the reset to be asserted with the
       interconnect's reset or while the block is idle. The watchdog kills the
       jobs instead of asking for a reset, sends the W beats of bursts already
       addressed and completes the jobs with a timeout status when every
       response arrives.
     - ``reset_mid_traffic`` (memory model reset with the block, then a job
       and an APB access in the first cycle after reset) and
       ``watchdog_resume``, planned
   * - Software drains completions slowly and the completion ring is full.
       Finished jobs hold their slots, nothing moves on the bus, and the
       watchdog reports a hang that loses both completions.
     - medium
     - The watchdog counts only while a job waits on the bus or the lane
       path, never while a finished job waits for ring space.
     - ``completion_ring_full``, planned
   * - Two users on one beam with zero noise variance. Padded users 2 to 7
       have zero Gram diagonals, so their pivots are zero, their reciprocals
       saturate and are counted, and their zero W entries count as gated MACs.
     - medium
     - Unused users are padded with a unit diagonal, every pivot is floored,
       and floors, saturations and gated MACs are counted only for active
       users and valid lanes.
     - ``rank_deficient`` (floored-pivot count against the model), planned;
       the basepoint unit's positive-pivot assertion and its unit test of the
       rank-deficient case
   * - The plan's carrier sum counted the first period's H frames twice.
     - low
     - Corrected to 49,980 cycles for the FR2 carrier.
     - ``fr2_carrier`` measures the figure, planned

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
     - ``fr2_carrier`` (the memory model reports the peak), planned
   * - Basepoint unit, first H row to last W row and terms
     - about 580 of 600 cycles without overlapped Cholesky columns
     - the basepoint unit's own test, which fails over 600 cycles
   * - Staging RAM bank conflicts
     - 0.875 writes and 0.5 reads per cycle need at least two banks
     - ``fr2_carrier`` (frame issue gaps), planned
   * - LLR output queue written and read in the same cycles
     - needs two banks or flops
     - the LLR unit's own test with backpressure

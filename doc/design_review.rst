Design review
=============

The architecture was reviewed before design work by reviewers who had no part in it.
They worked concrete cases through the plan and reported faults they could show. A
second reading of the plan against the requirements added cases R11 to R16, and R17
was found in the RTL when the macro models stopped holding their read data. R18 was
found by a top-level encode test and R19 by a top-level HARQ run. A review of the
reworked early-termination rule added R20 to R26. A review of the verdict that checks
the target and block t+1 in one pass added R27 to R29, and a review of the overlapped
job change added R30 to R39. The memories of the shared units outside the cores
were reorganised before any review, and the review made after their RTL added R40
and R41. A review of decision feedback and of completion records written at their
own ring positions, made before their RTL, added R42 to R46, and a review of the
stream input, made before its RTL, added R47 to R50. R51 was found by reading the
job manager's timing after a failed record write. R52 to R54 are design faults
found in top-level runs of release 1.3, and the review of their fixes, made before
the RTL, added R55 to R57. The review of the queue registers' write stage, made
before its RTL, added R58 to R63. The front end's registered load pick and
its held groups in a shift pair were reviewed only after their RTL had been
written, which added R64 to R66. The restructured record pick, dispatch pick,
slot access sum and queue register words were reviewed after their RTL had been
written, which added R67 to R71. Each row gives the failing case, its severity, the fix
now in the design, and the test or run that covers it. A test that is not written
yet says so.

.. list-table::
   :header-rows: 1
   :widths: 5 33 12 28 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A default upper call needs eight member windows and eight message windows a
       cycle from the code memory. One RAM port per core would stretch a 27-cycle call
       to about 350 cycles.
     - Throughput, infeasible
     - Code memory in register rings written one row a cycle at a write pointer, with
       each tap's read select a registered one-hot that rotates with it, steps before
       the call masked as known zeros, and depth for two calls in the pipeline.
     - ``make test-engine`` (back-to-back calls of two slots, default against k = 4,
       J = 6, m = 63); ``make synth SYNTH_TOPS=hnl_engine`` (240.8 ps in the timing
       report, with the window selects copied); ``make pnr PNR_TOPS=hnl_engine``
       (618.9 ps at WC after layout, with the copies)
   * - R2
     - With both calls writing ê, a bit whose two component votes disagree flips twice
       per exchange, and the no-change stop almost never fires.
     - Early termination target
     - Only the lower call writes the decision and raises the change flag, and it
       writes decisions of blocks t to t+w−1 only.
     - Model test ``test_disagreeing_votes_stop_on_no_change`` (``make test-model``);
       per-block call counts and status words with early termination in
       ``make test-core``; top-level case ``votes_no_change`` (``make test TESTS=top``)
   * - R3
     - Counting payload bits only, 8 × 384 bits × 425 MHz / 656 cycles gives
       1.990 Gb/s, and the window shift cost a store read.
     - Throughput
     - The target counts T bits per block, as the requirements' arithmetic does. The
       shift reads no store, because decisions are kept in the decision store.
       The throughput test reports both rates.
     - ``make test-throughput`` (steady state) and ``make test-turnover`` (job
       turnover), which report both rates. Their figures are in the README's results table.
   * - R4
     - A queue whose completion ring software does not drain keeps fetching until its
       records fill the shared completion buffer, and no other queue can fetch.
     - Hang
     - A queue fetches only while its ring has room for every record in flight. A
       halted queue drops and counts its records. Abort done follows the last record.
     - ``make test-ctrl`` (full ring on one queue while another completes)
   * - R5
     - A commit that starts while no copy runs can meet a copy that starts twenty rows
       later, which then takes a mixture of two permutations.
     - Data corruption
     - One arbiter per profile slot orders copies and commits.
     - ``make test-ctrl`` (commits racing about 1,000 copies, no copy mixing two
       profiles); top-level case ``commit_race`` (``make test TESTS=top``)
   * - R6
     - With CRC length 0 every block "passes" after one sweep. Commit also accepted
       T = 16 with a 32-bit CRC.
     - Data corruption
     - With C = 0 only the no-change rule applies and the status says "no CRC".
       Commit rejects C ≥ T and T < 16·(m_sc+1).
     - Model test with C = 0 (``make test-model``), core test with C = 0
       (``make test-core``), commit codes 8 and 13 (``make test-ctrl``)
   * - R7
     - A descriptor read that returned SLVERR only marked the job, so undefined fields
       could start a job that writes anywhere.
     - Writes outside a job's buffers
     - A descriptor that cannot be read is never dispatched. Its entry completes with
       ``DESC_ERROR`` after the jobs fetched before it, and the queue halts.
     - ``make test-ctrl`` (descriptor error with jobs in flight); top-level case
       ``desc_error_inflight`` (``make test TESTS=top``)
   * - R8
     - A window-wide no-change rule never fires, because sweep 1 always corrects bits
       of the newest column. Early stops in earlier windows also starve later blocks.
     - Early termination target
     - The change-window bit selects the target block or every decision of blocks t
       to t+w−1. The chosen profile watches the window, with the CRC of the target and
       block t+1 and a reverse first sweep, so the CRC rule stops most windows and the
       no-change rule still fires (2,990 of 96,000 windows). A profile field sets the
       minimum sweep count.
     - ``make study-et`` (model); per-block call counts, sweeps and stop reasons of the
       chosen profile on 50-block chains in both slots in ``make test-core``
   * - R9
     - The 1R1W macros are at most 128 rows deep, so the planned EXT and SYS arrays
       took 268 macros per core.
     - Area
     - Several entries per 64-bit word with the bit write mask, PAR as a wide one-port
       memory. 53 macros per core.
     - ``make synth`` macro count against the macro budget of :doc:`architecture`,
       which holds 58 macros per core, one more for PERM and four for the write
       addresses (``make synth SYNTH_TOPS=hnl_core``)
   * - R10
     - HARQ write-back needs about 9.5 outstanding writes at 2.0 Gb/s, against 8.
     - Throughput with HARQ
     - HARQ streams in full 16-beat bursts. The throughput target is measured without
       HARQ, as the requirements state it.
     - ``make test-harq-throughput``, with combining and storing on every job,
       reported beside the target run in the README's results table
   * - R11
     - With four rows of a bank in one word, a lower call reads one row of a word while
       its write-back writes another row of the same word. A 1R1W macro does not
       guarantee that read. SYS buffers shared a word at buffer ends in the same way.
     - Data corruption in silicon only
     - The RAM model returns X for any read of a word written in the same cycle, and
       an assertion flags it. E1 and E2 sit in separate memories (upper calls read E2
       and write E1, lower calls the reverse), buffers start on word boundaries, and
       the decisions moved to a register decision store.
     - ``make test TESTS=ram_sim`` (X on a same-word read); the same-word assertion of
       the RAM wrapper in every ``make test-core`` scenario
   * - R12
     - A descriptor read error halted the queue and dropped the records of healthy jobs
       fetched before it, or freed an entry while its job ran.
     - Lost completions
     - Jobs fetched before the error complete in ring order, then the error record is
       written, then the queue halts. Records are dropped only after a failed
       completion write.
     - ``make test-ctrl`` (descriptor error with jobs in flight)
   * - R13
     - A low-priority queue with one long job and many short ones held every
       completion-buffer entry, so a high-priority queue could not fetch.
     - Priority inversion
     - Each queue keeps a reserve of 4 of the 32 entries, so one queue holds at most
       20 and the others can always fetch (R52).
     - ``make test-ctrl`` (per-queue cap)
   * - R14
     - After an abort, descriptors posted but not fetched had no defined fate.
     - Writes into freed memory
     - Abort discards them. The head moves to the tail, and the first discarded index
       and the count are reported.
     - ``make test-ctrl`` (abort with posted descriptors)
   * - R15
     - Software could rewrite the shadow profile while a commit validated or copied it,
       so a slot received an unvalidated mixture.
     - Data corruption
     - The shadow is locked from the commit write until its result is posted. Writes
       in that time get SLVERR. ``COMMIT_STATUS.BUSY`` shows the lock.
     - ``make test-ctrl`` (shadow write during commit)
   * - R16
     - A HARQ job that stops early has combined part of its buffer in place, so a retry
       counts LLRs twice.
     - Wrong decisions under a good status
     - Separate HARQ input and output addresses. The input is never written.
     - ``make test-fe`` (combine and store with separate input and output buffers);
       top-level case ``harq_retry`` (``make test TESTS=top``)
   * - R17
     - The DMA's RAM FIFO left a read word at the RAM output while its output stage was
       full, and the front end's setup stage took a slot context after a stall. Both
       relied on the macro holding its read data, which the PDK's own macro model does
       not do.
     - Data corruption in silicon only
     - The FIFO takes every word into a two-entry output queue in the cycle after its
       read. The setup stage reads the slot context again in every cycle that it
       holds a load. The macro models and the wrappers' register views drive X after
       a cycle without a read.
     - ``make test TESTS='dma fe'`` (each failed in a run started before the fix);
       ``make test TESTS='ram_sim ram_sim_macros'`` (X after an idle cycle)
   * - R18
     - When the whole bytes of an encoder write request filled its last beat exactly
       (64 bytes in the middle of a 160-byte stream for k = 4, J = 6, T = 256, CRC-32,
       L = 2), the packer sent that beat before the column's end marker and left its
       last flag clear. The DMA write client's ``a_last_beat_marked`` assertion fired,
       although the bytes and WLAST were right.
     - Client protocol violation
     - The packer holds a full beat until a byte follows it or the column closes, and
       its accumulator is one byte wider to make room.
     - ``make test TESTS=enc`` (cases ``k4_j6_whole_beat_column``, 160 bytes at byte
       offset 13, and ``whole_beat_columns``, every request a whole number of beats;
       both failed before the fix); ``make test TESTS=top_encode_profiles``
   * - R19
     - A core held a load's end until no parity write was in its write slice or offered
       to it. The front end reports a HARQ storing load only after its write response,
       so the ends of two loads of one slot came two cycles apart while parity words of
       later loads kept streaming in. The second end was lost, and the slot waited for
       its transmission until the watchdog.
     - Hang
     - Each slot counts its waiting ends. An arriving end records how many parity words
       are still in the slice or offered, and the slot lets its ends go, one a cycle,
       once that many have been written.
     - ``make test-core`` (load ends held back and let out in bursts while one slot
       loads a punctured profile and the other starts its first call);
       ``make test TESTS=top_harq_punctured_seed39``
   * - R20
     - Lower calls that write decisions of every chain block in their column reach
       blocks t−1 and t−2 and the prefetched block t+w, which the ring of w+1 decision
       buffers cannot hold apart. With m_sc = 2 and w = 3 a write for block t−2 lands
       in block t+2's buffer and corrupts its CRC-next check.
     - Data corruption, call counts differ
     - Lower calls write decisions of blocks t to t+w−1 only, in the model and the
       design, and the window change flag watches those blocks. The loader reuses
       block t−1's buffer only after its drain. The study was run again and still
       meets its figures.
     - Model tests ``test_lower_calls_write_only_window_blocks`` and
       ``test_chosen_rule_at_chain_starts_and_ends``; core cases ``ring_a`` to
       ``ring_d`` (m_sc = 2 with w = 3 at T = 400 and 1,024, m_sc = 1 with w = 2 and 3)
       in ``make test-core``; ``make study-et``; top-level cases ``et_operating_point``
       and ``et_msc2`` (``make test TESTS='top_et_operating_point top_et_msc2'``)
   * - R21
     - The output unit drains block t−1 while window t's lower calls at column t
       rewrite that block's last sub-block, so a drain held up by the bus sends
       decisions the model never output.
     - Data corruption
     - Removed with R20, because window t never writes block t−1. The drain may run
       in any order against window t's calls.
     - Core cases with random write-ready in ``make test-core``; top-level case
       ``window_start_stall``, write-ready held low for 600 cycles from every window
       start with early termination off and on (``make test TESTS=top``)
   * - R22
     - The text placed the h-only positions of block t+1 at its last sub-block
       [S_msc, T) when w = m_sc+1, but lower calls write positions Pi(p).
     - Model and specification differ
     - The text names the positions Pi(p) for p in the last sub-block.
     - Model test ``test_next_block_crc_reads_h_at_last_subblock``
   * - R23
     - An abort or bus error that arrives during a verdict, or after the I_H-th sweep
       but before its verdict, has no defined outcome.
     - Ambiguous status and block count
     - A verdict in progress completes. A window that it stops, or whose I_H-th sweep
       has ended, is written out, and the job stops before its next call.
     - Core scenario "stops during the verdicts" in ``make test-core``. An abort or a
       bus error arrives in every cycle from the first sweep's last write until a call
       could follow the verdict, at block L−2 with both CRC states running and at block
       L−1 with the target alone, for T = 32 with C = 24 and T = 400 with C = 16. The
       blocks written, their status words and the calls are checked. Top-level case
       ``et_verdict_abort`` (queue aborts written 0 to 56 cycles after the sweep's last
       call on 24 jobs, ``make test TESTS=top``). At the top level a bus error during a
       verdict is not tested.
   * - R24
     - With CRC next the verdict reads two blocks one after the other and costs about
       twice the stated T/16 cycles, during which the slot issues no call.
     - Throughput with early termination on
     - Each slot's CRC checker holds a second CRC state and reads block t+1 on a second
       check port of the decision store in the same cycles as the target, so a verdict
       costs T/16 + 3 cycles for one block or two. The architecture guide gives the
       cost in flops and area, and the core still meets the clock
       (``make synth SYNTH_TOPS=hnl_core``).
     - ``make test-core`` times every verdict at T/16 + 3 cycles from the cycle after
       the sweep's last write. ``make test-et-throughput`` gives the rate, the calls
       a block and the engine's busy share (the README's results table). Verdicts
       that go on after reading both blocks idle the engine 27.5 cycles on average
       and 48 at most, against 39.8 and 76 with serial passes.
   * - R25
     - The first-sweep-reverse bit also changed jobs with early termination off, whose
       accuracy was measured with forward first sweeps only.
     - Unmeasured schedule
     - The bit applies only to jobs with early termination on, in the model and the
       design.
     - Model test ``test_first_reverse_needs_early_termination``; core case
       ``reverse_off`` in ``make test-core``; top-level case ``et_off_reverse``
       (``make test TESTS=top_et_off_reverse``)
   * - R26
     - R8 still gave the target-only no-change rule as the fix after the chosen profile
       moved to window-wide change flags.
     - Documents disagree
     - R8 now describes the profile bits and the chosen profile.
     - None (a document fix)
   * - R27
     - After the verdict was designed to read both blocks in one pass, R24 still said
       that variant was not built and R23's coverage still spoke of two CRC passes. No
       row held the review of the change.
     - Documents disagree
     - R23 and R24 describe the single pass, and R27 to R29 hold the review.
     - The reworked R23 scenario, which stops in every cycle of a verdict
       (``make test-core``)
   * - R28
     - The design did not say whether the CRC checker is per slot or per core. With one
       checker per core, a slot whose sweep ends during the other slot's pass waits up
       to T/16 + 3 more cycles, and slots with different profiles would share one row
       kind and polynomial.
     - Ambiguity, throughput with early termination on
     - Each slot has its own checker with both states. Per core the second states add
       146 flops, two row folds and two 32-bit compares.
     - Core scenario with T = 1,024 and CRC-32 on one slot beside T = 400 with CRC-16
       on the other, which fails unless their passes overlap, and the verdict timing
       check of every scenario (``make test-core``). ``make test-et-throughput`` gives
       the largest slot gap of each kind of verdict.
   * - R29
     - The text placed the channel decisions h in block t+1's last sub-block only at
       m_sc = 2 and among the chain-end cases, although every window has them when
       w = m_sc+1, also with m_sc = 1 and w = 2. It also said every verdict costs a CRC
       pass, which is false with C = 0.
     - Documents disagree
     - The text names w = m_sc+1 for both values of m_sc in every window, and gives the
       pass cost for C ≠ 0 only.
     - Model test ``test_next_block_crc_reads_h_at_last_subblock`` at m_sc = 1 and 2
       (``make test-model``). Core cases ``ring_b`` (m_sc = 1, w = 2) and ``ring_a``
       (m_sc = 2, w = 3) compare every window's stop reason and calls with the model
       (``make test-core``). No case is chosen so that block t+1 passes only because
       of the h positions.
   * - R30
     - With one profile head per slot, a next job's copy replaces the head of the job
       still running its last windows. A commit that changes the taps, offsets or CRC
       polynomial of the shared profile slot (but not w, m_sc, T or N) between the
       two copies makes the old job's last windows run with the new head, and it
       still completes OK.
     - Data corruption
     - The setup stage and the window stage each keep their own head and descriptor
       fields, and the window stage takes its copy at promotion.
     - Top-level case ``overlap_copy`` (a commit that changes the permutation, the
       min-sum offset and scale and the CRC polynomial while the old job runs its
       last windows; every call of both jobs against the model, and each job matched
       to the profile it copied) and ``commit_race``, in which six jobs joined running
       slots while the commit raced their copies (``make test TESTS=top``)
   * - R31
     - The guide did not say where the old job's output and status addresses and
       write bounds are kept once the next job starts. With one set per slot, the
       old job's last writes fall outside the registered bounds or into the next
       job's buffers.
     - Writes outside a job's buffers, or lost blocks
     - Bounds are registered per job number at dispatch, each finished block carries
       its job number and addresses into the output unit, and the window stage keeps
       the running job's pointers. The guide says so.
     - Top-level cases ``overlap_copy`` and ``overlap_stops`` (disjoint buffers of both
       jobs, writes outside them fail the memory model; the first phase of
       ``overlap_copy`` holds the memory at 200 cycles of latency and 60 % ready stalls
       around the old job's end)
   * - R32
     - The stops of a slot's two jobs are addressed by position, and the positions
       shift when the older job's completion is taken. A stop formed before the take
       and used after it would reach the other job.
     - Ordering
     - None needed in the design as built. Both stops are levels formed in every
       cycle from the job manager's registered list, and that list and the slot's
       records shift at the same edge. The job manager checks the job number of
       every completion against the head of its list (``a_done_job_id``). The guide
       and the specification state the rule.
     - Top-level case ``overlap_stops`` (abort of the old job's queue while the next
       job loads, and of the next job's queue while the old job runs) and
       ``make test TESTS=ctrl`` (an abort of jobs that wait behind running ones). An
       abort in exactly the cycle of a completion take is not placed by any test.
   * - R33
     - The specification still said that a sleeping core is woken only when no awake
       core has a free slot, and gave no order among slots that hold one job, no
       completion order across queues in one slot and no rows for aborts and commits
       that meet two jobs of one slot.
     - Documents disagree
     - The specification gives the three dispatch tiers, the per-slot completion
       order and three new rows of requests that meet.
     - Top-level cases ``overlap_copy`` and ``overlap_stops`` (a third job joins a
       running slot of core 0 and no other core wakes); cover point
       ``c_core_next_job``
   * - R34
     - A job bound to the lowest slot that can take a next job can wait about 3,400
       cycles behind three windows of the old job while another slot's only job is
       already retiring.
     - Throughput and latency
     - Dispatch prefers a slot whose one job has made its last call over other slots
       that hold one job. Among running jobs the lowest slot is still chosen, not the
       one with the fewest windows left.
     - Assertion ``a_retiring_slot_first`` of the job manager in every ctrl and
       top-level run. In ``make test-turnover-staggered`` (48 jobs of seven lengths
       on four queues) every next job was dispatched while the old job of its slot
       ran, and no slot stood free while a ready job waited elsewhere (no slot-cycle
       lost). Where one queue runs short of jobs
       (``make test-turnover-staggered-one-queue``), the choice cost 1,067
       slot-cycles, 0.05 % of the turnover interval.
   * - R35
     - One queue may hold 20 of the 32 completion-buffer entries, so with every job on
       one queue only four of 16 slots get a next job.
     - Throughput
     - Not changed: the buffer and the caps are part of R13. The guide states the
       limit, and the turnover runs spread their jobs over four queues.
     - ``make test-turnover-one-queue`` (2.102 Gb/s of T bits) and
       ``make test-turnover-short-one-queue`` (2.121 Gb/s) meet the target, with at
       most four slots holding a next job at once. With staggered lengths
       the rate falls to 1.575 Gb/s, because jobs that end behind a long one keep
       their entries (``make test-turnover-staggered-one-queue``, a known issue).
   * - R36
     - Transmission 2 of the next job waits for the drain of the old job's last block,
       not only for the end of its window, and the expected cost left the drain out
       and counted the normal call interval as a loss. With a reverse first sweep
       nothing of the first load is hidden.
     - Documents disagree
     - The guide gives the recounted cost for a forward first sweep, a reverse first
       sweep and m_sc = 2 with w = 3.
     - ``make test-turnover`` (the measured steps in the guide). A turnover run with
       the chosen early-termination profile is not written.
   * - R37
     - "Blocks not yet drained" had no meaning for an old job that stopped and will
       never hand over its last blocks, so the decision-store rule of the next job
       could wait until the old job left, or for ever.
     - Hang or delay
     - A block counts while the old window runs, or once it is handed over and not
       drained. A stopped job limits nothing once its window has ended and its
       handed blocks are drained.
     - Top-level case ``overlap_stops`` (abort of the old job while the next job
       loads). A core test with an abort and a bus error of the old job in window
       L−2 is not written.
   * - R38
     - The stage text let a short next job whose loads end before the old window ends
       leave every stage, so a third job could be accepted. It also gave w instead of
       w − m_sc + 1 windows and said that every copy writes a half.
     - Ambiguity
     - A job leaves the setup stage only once it is promoted and its loads have ended.
       The window count and the memory row are corrected.
     - Assertion ``a_two_jobs_at_most`` of the slot in every core and top-level run;
       ``overlap_copy`` runs a next job of one block behind a job of six
   * - R39
     - It was not stated whether a copy request that the profile store refuses under
       its half limit holds the arbiter of its profile slot, which would hold commits
       and other copies for up to about 3,500 cycles.
     - Ambiguity
     - None needed. A request that cannot be granted is not picked, so it is no copy
       in progress. The guide says so.
     - ``make test TESTS=ctrl`` (a half copy of a 64-group profile waits while another
       client copies the same profile and a commit to it ends)
   * - R40
     - The completion writer of the job manager copies the job's counts into its
       record in every cycle that its write request waits, so a request that waits
       more than one cycle takes the word that the counts memory (``u_job_mgr.u_counts``)
       holds after its read. That memory is the one user outside the cores that asks
       its wrapper for a held read, and the wrapper's register view then skips its X
       check, although the guide says that every user takes the word in the cycle
       after the read and that the register views drive X after it.
     - Documents disagree
     - The completion writer now reads the counts again in every cycle that its
       request waits, and the wrapper's held read is gone, so no memory of the
       design relies on held read data.
     - ``make test TESTS=ctrl``: the job testbench stalls the completion request in
       30 % of cycles, so records wait several cycles, and its record check now
       fails on unknown bits (it compared with ``!=``, which let them pass). With
       the repeated read removed in a copy, ``ctrl_jobs_sim`` fails on counts read
       as X.
   * - R41
     - The front end keeps each keep mask over 32 positions and extends it to 48
       through a table of the period. A lane reads past position 31 only in a group
       that starts at a phase of 17 or more, which periods 19, 21 to 23 and 25 to 31
       reach. The front-end cases drew their periods from 1, 2, 3, 5, 7, 8, 13, 16,
       17, 31 and 32, so only period 31 used the extension. An entry for period 19
       that is one too large, planted in a copy, passed every phase of ``fe``.
     - Test gap
     - None needed in the RTL. A new phase of ``fe`` gives the 32 jobs of two rounds
       every period once, with random masks, and passes. The planted entry fails
       that phase with 1,794 errors.
     - ``make test TESTS=fe`` (phase ``periods``)
   * - R42
     - Decision feedback decided the steps of a row one after another. Each link
       corrects four message signs, adds five 10-bit operands and takes the sign,
       about 1 ns, so four links take about 4 ns against the 2.35 ns clock.
     - Infeasible
     - The bits of a group of eight steps (one engine row) are decided together, and
       feedback runs across groups, with one loop a cycle through the feedback
       register, the sign correction, one vote sign and the register update.
       Feedback keeps eight steps a cycle.
     - ``make test TESTS="engine_fb engine_fb_sim"`` (14 feedback cases bit-exact,
       27.0 cycles a call back to back); ``make pnr PNR_TOPS=hnl_engine``
       (the feedback loop is the worst path: 182.3 ps in synthesis, 431.6 ps
       at WC after layout); the top-level feedback cases
       (``make test TESTS=top``, parts ``top_feedback_*``)
   * - R43
     - With rows issued every second cycle, the last half-row of slot A's feedback
       call reached the feedback stage in the cycle that slot B's first row did,
       whether B was definite or feedback.
     - Data corruption
     - Removed with R42, because feedback calls stream one row a cycle with the
       definite timing. The feedback register is clear at every call's first row,
       and each call's selects are loaded before its first vote row.
     - ``make test TESTS=engine_fb`` (cases ``fb_b2b_first``, ``fb_b2b_second``,
       ``fb_b2b_mixed`` and ``fb_b2b_stalls``: a feedback and a definite call of two
       slots back to back in both orders); top-level case ``feedback_mixed_core``
   * - R44
     - A queue with a long job at position 20 and a record written ahead at 21 took
       SLVERR on record 22 and halted. Its head stayed at 20, so an abort done that
       waited for the head to pass every record never came, also for an abort of an
       already halted queue.
     - Hang
     - Abort done comes once no job of the queue is in flight and every fetched
       position has been passed by the head or counted as dropped.
     - Top-level case ``cpl_abort_failed`` (``make test TESTS=top_cpl_abort_failed``)
   * - R45
     - With the head at 10, record 11 written and record 12 failed while job 10 ran,
       a head frozen at 10 never showed record 11 and never counted it, and a head
       that went on showed record 10 and counted it as dropped too.
     - Wrong result
     - The queue latches the lowest failed position p. Records below p are still
       written and passed, the head stops at p, HALTED shows when the head reaches
       p, and the dropped count is every fetched position from p up, final once no
       job of the queue is in flight.
     - Top-level cases ``cpl_fail_ahead`` and ``cpl_fail_far_ahead`` (records shown,
       dropped count, shown plus dropped equal to fetched)
   * - R46
     - A queue enabled again after a failed record write could hang or show a stale
       record. Allocation that went on past the dropped positions left the head
       waiting for a position nothing would write, and allocation that restarted at
       the head while an old job still ran let the old job's late record land where
       a new job's record belonged.
     - Hang, data corruption
     - The queue can be enabled again only when no job of it is in flight (SLVERR
       otherwise), and the next job then takes position p.
     - Top-level cases ``cpl_enable_running`` and ``cpl_stale_flag``
   * - R47
     - A packet that no job had asked for stalled the port for every channel. One
       queue held a 40-block job on channel 0 and 8-block jobs on channels 1 and 2,
       then the next job of each. The next jobs of channels 1 and 2 waited in ring
       order behind that of channel 0, which waited for channel 0 to free. A
       round-robin source sent the first transmissions of channels 1 and 2, they
       filled both packet buffers with no job to take them, and channel 0's next
       packet could not enter.
     - Deadlock
     - Flow control by request. Bit c of ``o_llr_request`` is high while the job of
       channel c has asked for a transmission whose packet has not started, the
       source sends only on requested channels, and an unrequested packet is dropped
       whole and counted in ``STREAM_DROPPED<c>``.
     - Top-level case ``top_stream_ring`` (that ring, a source that sends as soon as
       a request rises, and unrequested packets on idle channels, every chain checked
       against the model and the dropped counts).
   * - R48
     - After a job ended early, nothing told where the next chain began on its
       channel. A 20-block job took a bus error after nine transmissions and the next
       job of the channel was dispatched at once. The rest of the old chain still
       came from the source, every transmission t < L has the same length, and the
       record counts blocks, not transmissions, so a discard count set by software
       either let the old chain's tenth transmission become the new job's first or
       dropped one of the new chain's. A reset in mid-chain did the same.
     - Data corruption
     - ``i_llr_tuser[0]`` marks a chain's first transmission. A job's first request
       drops unmarked packets, counting them, until a marked one arrives, and a
       marked packet where a later transmission was asked for is a framing error.
       Software sets no discard count.
     - Top-level cases ``top_stream_framing``, ``top_stream_bus_error``,
       ``top_stream_abort`` and ``top_stream_reset`` (a framing error, a bus error,
       an abort and a reset in mid-chain, each followed by the rest of that chain and
       the next chain, which must decode bit-exact, and the dropped count)
   * - R49
     - A stream load with HARQ combine waited for its memory read while it held a
       packet buffer. With combine on every stream job, each packet held its buffer
       for about 320 cycles (the fill, a read of about 240 cycles and the drain), so
       two buffers carried about 5 bytes a cycle against 10.2, about 1.1 Gb/s, where
       the plan said that a stream load never waits for memory.
     - Throughput with HARQ, no target
     - The rule holds for loads without combine only. A combining stream load issues
       its HARQ read once its packet is complete, and the rate with combine on every
       stream job is measured and reported.
     - HARQ stream throughput run ``top_harq_throughput_stream`` (``make
       test-harq-throughput-stream``, 1.040 Gb/s), reported beside the memory HARQ
       run (1.278 Gb/s)
   * - R50
     - A transmission with no bytes hung its job. Keep masks that keep no parity
       step give a parity-only tail column of zero bytes, which AXI4-Stream cannot
       carry as a packet, so the job waited for it for ever and held its channel and
       its queue.
     - Hang
     - A transmission with no bytes takes no packet and raises no request, and it is
       loaded at once.
     - Top-level case ``top_stream_empty_tail`` (m_sc = 1 and keep masks of zero,
       decoded bit-exact through the stream)
   * - R51
     - After a failed record write at position p, the entries above p were marked a
       cycle after the queue showed the failure. A job staged at p + 1 and chosen for a
       slot that freed in that cycle still started, although its record was already
       certain to be dropped.
     - Wrong result (a job runs whose record is never shown)
     - Each entry is also compared with the failed response's own position, so no job
       at or above p is chosen for a slot from the cycle after the response. A job
       counts as started when its slot is chosen. One chosen in the response's own
       cycle reaches its slot four cycles later with its stop level high, and its
       record is dropped.
     - Control-test case ``ctrl_drop_mark`` (a slot freed in the response's cycle and
       the two after it) and the job manager's assertion that no job at or above a
       failed position is chosen after the response
   * - R52
     - A stream job in slot 0 waits for its packet, and its loader shows the load of
       its next transmission. The front end holds that load back, but the core kept
       showing it, so slot 1's memory job loaded nothing and made no call until the
       source sent the packet, and on the one-core build a stream job of another
       channel in slot 1 never raised its request.
     - Progress (a memory job waits for the stream source)
     - The front end raises a wait for a load that it holds back, and the core then
       shows the other slot's load. A loader still holds its own request until it
       is taken, so a slot's loads stay in order.
     - The ``core`` test's held-back loads (one slot held while the other's job runs,
       both ways, and both held until one is let go), the core's assertions on the
       wait, and the top-level cases ``stream_memory_beside_wait``,
       ``stream_memory_running_wait`` and ``stream_two_channels_wait``
   * - R53
     - A stream job on channel c named an empty profile slot and completed with
       ``PROFILE_EMPTY`` without a request. The next job of the channel asked for
       transmission 0, the source sent the old chain's marked first packet, and the
       job decoded the old chain with an ``OK`` record (with another profile it ended
       with ``STREAM_ERROR``). An abort while the request for transmission 0 was
       outstanding did the same, and so would ``LENGTH_ERROR`` or a job aborted or
       dropped before dispatch.
     - Data corruption
     - Each channel counts the chains to skip. A bound job that stops or is released
       before its chain start adds one, the job manager reports a stream job that it
       drops from its stage, and that report is held behind a bound job that still
       waits for its own chain start. While the count is above zero, a marked packet
       at a first request is dropped, and every dropped marked packet takes one off.
     - Stream unit phases ``chain skip`` and ``chain skip limit``, the job testbench's
       reports of dropped stream jobs, and the stream proofs with the count in their
       port model (``p_skip_kept``), and the top-level cases
       ``stream_skip_chain``, ``stream_skip_length``, ``stream_skip_abort``,
       ``stream_skip_two`` and ``stream_skip_abort_queued``
   * - R54
     - The cap of 20 per queue kept 4 entries for each other queue only while one
       queue was busy. With queue 0 at 20 and record writes answered late, queue 1
       took the other 12, and queue 2 read no descriptor for about 5,000 cycles, even
       as the high-priority queue.
     - Priority inversion
     - A fetch needs more free entries than the other queues lack of their reserves
       of 4, so a queue that holds fewer than 4 can always fetch. The fetch
       registers the check, and a grant reads it a cycle late. Grants are two cycles
       apart and the only other change is a freed entry, so the age can only delay
       a fetch. Two busy queues hold at most 24 entries while the other two hold none.
     - ``make test-ctrl`` (reserve phase, and the per-queue cap phase), proof
       ``job_reserve``, the fetch's assertions ``a_grant_reserve`` and
       ``a_reserve_kept``, and the top-level cases ``cpl_reserve``,
       ``cpl_reserve_high`` and ``cpl_reserve_four``
   * - R55
     - With the reserve rule of R54, queue 1 stops at 4 entries while queue 0 holds
       20, but the interface page gave only the cap of 20, so the model and the
       top-level case expected queue 1 to read descriptors 5 to 12. A reserve of
       "4 less the entries held" with no floor let a queue above 4 offset another's
       reserve. With 20, 4, 4 and 0 held, queue 2 would fetch and leave queue 3
       three entries.
     - Documentation, wrong expected values
     - Normal operation gives the rule, with each queue's shortfall counted as none
       once it holds 4 or more. The guide points to it and does not restate it.
     - Control-test reserve phase, the model's test of the kept entries, and the
       top-level cases ``queue_limits`` and ``cpl_reserve_four``
   * - R56
     - A job stop in the cycle of its marked first beat. The interface leaves it free
       whether the beat is dropped as unrequested or taken and cut. Taken, the start
       cleared nothing in the planned count, which still added the job's chain, so the
       next job would have dropped its own chain start and taken the chain after it.
     - Data corruption or hang
     - The count steps up only for a job that ends with no stored packet starting for
       it in that cycle. The withdrawal makes such a beat unrequested, and an
       assertion checks that a chain start and its job's end never meet.
     - Stream unit phase ``chain skip`` (a stop in the cycle of the first beat) and
       the table's assertion ``a_start_not_ending``
   * - R57
     - A reset with a count above zero. The interface promised recovery after any
       reset, but a reset clears the counts, so a chain left to skip became the next
       job's chain.
     - Documentation
     - The interface limits the promise to a reset in mid-chain, and says that the
       source must drop chains left to skip at a reset, or that you post jobs for them.
     - Stream unit phase ``reset`` (a count cleared by the reset)
   * - R58
     - Record p fails while the write of record p+1 is on the bus and is answered 100
       to 300 cycles later, and software enables the queue at the halt. Had a dropped
       entry been freed at once, as the guide put it, the enable would be taken before
       the late OKAY, which would then set the flag of a new job's position and show
       the stale record.
     - Data corruption, if the entry were freed
     - None needed in the RTL. A dropped record whose write was issued frees its entry
       at the write's response, so the queue is not idle and the enable is refused
       until then. The guide now says so.
     - Job testbench case ``late_response`` (part ``ctrl_jobs_late_sim``): enables
       retried from the halt, refused until the late response and taken after it,
       and six new jobs shown from p
   * - R59
     - The interface page let a job leave flight as soon as its position was counted
       in ``Q_DROPPED``, so by the page an enable or a base write would be taken while
       a dropped job still runs. The design refuses it.
     - Documentation
     - The page keeps a job at a dropped position in flight until it has stopped and
       any write of its record has been answered.
     - Job testbench case ``late_response`` (a dropped job still running at the halt)
   * - R60
     - Two register accesses less than three cycles apart, which only the job
       manager's proof harness drives: a read in the cycle after a write returns the
       old value, and a second doorbell merges with the tail before the first one.
     - None at the register port
     - None. The register block sends an access only once the one before it has been
       answered, at least three cycles apart. The proofs cut the tail and read no
       register value.
     - Assertions ``a_write_check_alone`` and ``a_tail_check_alone`` in every job
       testbench and top-level run
   * - R61
     - Reset in the cycle after a ``Q_CTRL`` write's request. An unreset stage would
       take the write after the reset, with no response.
     - Wrong state after reset
     - The staged flags, data and strobes are reset.
     - Job testbench case ``reset_in_write`` (part ``ctrl_jobs_reset_sim``): resets of
       one and three cycles swept over the first five cycles after the handshake of
       ``Q_CTRL``, ``Q_DESC_BASE_LO`` and ``Q_IRQ_COUNT`` writes
   * - R62
     - A ``Q_CTRL``, base or size write in the cycle of a halt, a failed record write
       response, a descriptor read error, the end of an abort or the last job leaving.
       The page gave no outcome.
     - Documentation
     - A row of Requests that meet: the order is free, and the answer matches the
       effect.
     - Job testbench case ``ctrl_races`` (part ``ctrl_jobs_races_sim``): a ``Q_CTRL``
       write at every offset from -6 to +6 cycles around ten kinds of event
   * - R63
     - The guide said that every ``Q_CTRL`` write is refused after a failed record
       write, where the page and the design refuse only one with ENABLE set and ABORT
       clear. The page did not say how a write that leaves out byte 0 is judged.
     - Documentation
     - The guide names the refused write. The page judges a partial write on its
       merged value.
     - Job testbench phases ``cpl_abort_failed`` (an abort taken after a failed write)
       and ``register writes`` (``Q_CTRL`` writes without byte 0)
   * - R64
     - A take of the last held group with no new group built loaded the first
       entry from the group under construction, and a picked load's context was
       read in cycles in which the setup pipeline could not take it. Both
       registers loaded with nothing to load, against the guide's rule for
       clock gating.
     - Power
     - The first entry loads only with a held or new group, and the picked
       context is read only when the pipeline moves.
     - Head check ``a_head_oldest`` in every front-end and top-level run, and
       mutant M072
   * - R65
     - With the arbiter gone, nothing checked that a core requesting without a
       break is taken, or that the held head is the oldest group emitted.
     - Verification gap
     - Assertions ``a_pick_fair`` (fewer passes than cores), ``a_pick_in_range``
       and ``a_head_oldest``, and the input share check of the front end's
       throughput phase.
     - ``fe_sim``, ``fe_verilator`` and every top-level run; mutant M070 was
       killed by the share check before its line was renamed
   * - R66
     - The take chose the last core taken before the round-robin search of the
       next pick ran, so the search sat behind the stream checks of the take.
     - Timing
     - The picks after the picked core and after the last core taken are both
       formed, and the take only selects between them.
     - ``make synth`` (full size), whose report read -61.9 ps into the pick
       before the change
   * - R67
     - The record pick's group stage assumes a group of a power of two at least as
       large as the number of groups. With 24 entries (groups of six) the picked
       entry is formed as the group's first entry ORed with the winner's place, so a
       lone done entry 9 is picked as entry 7, which is not done. Its record is never
       issued and the queue's head stops at it. With 8 entries (groups of two) the
       four group registers are padded into a vector of two, and the pick stays
       unknown in simulation while entry 5 waits. The previous tree picked entries 9
       and 5. The equivalence proof covered only the shipped 32 entries.
     - Hang, at sizes other than the shipped one
     - Each candidate carries its own entry number through the one-hot select.
       The writer refuses at elaboration a group size that is not a power of
       two and more groups than a group holds (``g_bad_pick_size``)
     - Elaboration check ``g_bad_pick_size``. No run at 8 or 24 entries
   * - R68
     - The dispatch pick selects the job from the one-hot grant, but the unit choice,
       the stream bind flag and the class's last grant still read the staged head
       through the encoded queue (``run_queue``). The path from a stage read pointer
       through the head's operation into the unit choice and the unit job registers
       keeps the encode and decode that the change took off the job register.
     - Timing
     - The unit choice and the stream bind flag take the operation from the
       selected job, and the class of the last grant comes from the one-hot
       grant and the priority flags
     - ``make synth`` (full size)
   * - R69
     - The dispatch ranking was compared with the class round robin for every
       request, priority and last grant with 2 to 8 queues, and the grants agreed in
       every case, also where the queue count is not a power of two. The comment
       above the ranking says the wrap holds only when NUM_QUEUES is 2**QUEUE_W,
       which is a stronger condition than the logic needs.
     - None in the design, the comment misleads
     - The comment no longer states the condition
     - Assertion ``a_pick_by_class`` in every job and top-level run
   * - R70
     - The access sum's carry select was checked for a count width that is not a
       multiple of 8, which stops elaboration with an error, and for synthesis
       undoing it. Synthesized alone at 32 bits, the carry select was kept, with
       1,463 ps from register to register against 2,045 ps for one adder.
     - None
     - None needed
     - Elaboration check ``g_bad_sum_parts`` and mutant M076
   * - R71
     - Each queue register word shared by the read multiplexer and the staged write
       merge was compared bit by bit with the old read field and merge term, with
       the unused bits of ``Q_CTRL``, the base high halves, the sizes and
       ``Q_IRQ_COUNT`` reading zero. A write sets at most one flag of a queue, so the
       AND-OR merge equals the old one.
     - None
     - None needed
     - Job testbench phase ``register writes``

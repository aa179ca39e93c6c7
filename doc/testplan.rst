Test plan
=========

The design is verified by self-checking testbenches that compare every result
with the reference model in ``dv/model`` or with the rules of
:doc:`interface`. Each unit with its own testbench runs in Verilator and in the
simulator, and the top-level testbench runs the whole subsystem against an
AXI4 memory model and an AXI4-Lite master. Cover points show that the tests
reached the cases of each feature. ``make list-tests`` prints the test names,
and ``make test TESTS=name`` runs one of them.

Coverage
--------

Every Verilator build of the tests carries line coverage and the cover points,
so each Verilator run is both a test and a coverage run, and writes its
database to ``build/coverage``. The top-level testbench is built once and runs
every case of the top-level test (``TOP_CASES`` in ``dv/top/test.mk``) with
the top-level checker, one part of ``top_verilator`` for each case.
``make coverage`` runs the Verilator parts alone, in parallel, and ``make ci``
takes the databases of its own test runs. The databases are
merged by Verilator's coverage tool, and ``dv/coverage/coverage_report.py``
writes ``build/coverage/report.txt`` and ``build/coverage/missed.txt``.

The report counts the RTL under ``rtl/`` only. Verilator places a line point on
each block of statements and a branch point on each arm of an ``if``, a
``case`` or a conditional operator. A point of a module counts as hit when any
instance of that module hit it. ``make coverage`` fails when:

- line or branch coverage of the RTL is below 90 %;
- a run fails, or leaves no database;
- a cover point listed in ``dv/coverage/cover_points.txt`` was not hit and is not
  listed in ``dv/known_issues.txt`` with its reason, or is missing from the data;
- the data holds a cover point that the list does not name;
- an exclusion matches no point.

Exclusions are kept in ``dv/coverage/exclusions.txt``, one a line, each with the
file, the source text or function it applies to, the kind of point and the
reason. Tests that run only in the simulator (random start states, the macro
view of the units and the throughput case) add nothing to these figures, because
the simulator counts no coverage. Top-level cases that run as tests of their own
(``TOP_SOLO_CASES``, kept apart while they failed so that each could be listed) are
left out too.

Cover points
~~~~~~~~~~~~

Cover points are covergroups and ``cover property`` statements in modules bound
into the design from ``dv/<unit>/*_cover.sv``. They read ports and registers of
the bound module and never drive it. ``hnl_feedback_cover`` also reads the
per-call monitor's state, as described under Decision feedback. The lists
``dv/ctrl/ctrl_cover.f``, ``dv/dma/dma_cover.f``, ``dv/core/core_cover.f`` and
``dv/top/top_cover.f`` add them to the coverage builds only, so the tests
themselves are built as before.
Because Verilator's ``get_coverage()`` returns 0, the counts are read from the
coverage database. Covergroups are named per module, since Verilator merges
instances of one covergroup type. A covergroup in a module with several
instances takes its values as ``sample()`` arguments, because Verilator reads
the module signals that a covergroup names from one instance only.

.. list-table::
   :header-rows: 1
   :widths: 24 22 54

   * - Module
     - Bound into
     - Cover points
   * - ``hnl_commit_cover``
     - ``hnl_profile_store``
     - ``commit_code_cg``: every commit result code. ``profile_commit_cg``:
       fields of accepted profiles at their limits.
   * - ``hnl_queue_cover``
     - ``hnl_job_queue_regs``
     - Abort with jobs in flight, abort done, abort that discards posted
       descriptors, both halt causes, ``Q_CTRL`` refused while stopping, enable
       after a stop, a full descriptor ring and a refused doorbell.
   * - ``hnl_fetch_cover``
     - ``hnl_job_fetch``
     - Fetch from each priority class, the high class winning over a ready low
       queue, round robin inside a class, and fetches held back by a full
       completion ring, the per-queue record limit or a full entry table.
   * - ``hnl_dispatch_cover``
     - ``hnl_job_mgr``
     - The same priority cases at dispatch, staged jobs flushed by an abort or a
       halt, and a sleeping core woken.
   * - ``hnl_completion_cover``
     - ``hnl_job_cpl_writer``
     - ``job_status_cg``: every status code and operation of written records.
   * - ``hnl_dma_cover``
     - ``hnl_dma``
     - Client requests that start or end inside a beat, are shorter than a beat,
       cross a 4 KB boundary or need several bursts; bursts that end on a 4 KB
       boundary or have 16 beats; partial write strobes; SLVERR and DECERR on
       reads and writes; a write refused by the bounds check.
   * - ``hnl_core_cover``
     - ``hnl_core``
     - ``profile_run_cg``: the profile limits in profiles that a slot copied
       for a decode job. Both slots busy, abort and bus-error stops of a running
       job at the core's stop port, a failed load, a held-back load while both
       slots ask (``c_core_load_wait_turn``). Three job-change points:
       ``c_core_next_job`` (a dispatch to a slot that still holds a job),
       ``c_core_abort_next_job`` (an abort of a slot's next job) and
       ``c_core_copy_beside_lower_call`` (a slot's permutation copy in a cycle
       in which a lower-component call of the same slot reads its
       permutation).
   * - ``hnl_slot_cover``
     - ``hnl_core_slot``
     - A bus error from a load or from a block output write that reaches a slot
       while its window runs the job that the error marks, the first error of
       that job.
   * - ``hnl_block_cover``
     - ``hnl_core_output``
     - ``block_status_cg``: every stop reason, one and eight sweeps, and each CRC
       length of finished target blocks.
   * - ``hnl_feedback_cover``
     - ``hnl_engine``
     - A call of one mode started after a call of the other
       (``c_fb_mode_to_feedback``, ``c_fb_mode_to_definite``), a feedback call
       in which feedback changed a decision (``c_fb_flip_changes_decision``) and
       a feedback call with a check of zero weight (``c_fb_zero_weight_check``).

Unknown values
--------------

The simulator keeps four states, and every unit test has a simulator run that
starts its unit from X: ``core_sim_four_state``, the second run of
``engine_sim``, the first two runs of ``enc_sim``, ``ctrl_jobs_sim``,
``ctrl_profile_sim``, ``ctrl_profile_sim_macros``, ``dma_sim_macros``,
``fe_sim_macros`` and every simulator case of ``top``. The checks of these runs
fail on an X or Z in a design output. They compare with ``!==`` or with
``HNL_DIFFERS`` of ``dv/common/hnl_tb_check.svh``, which fails on any unknown bit
of the output, and a flag that must be high or low is compared with ``!== 1'b1``
or ``!== 1'b0``. A field that the testbench uses as an index or a key, such as a
slot, an address or a ring index, must be known before it is used. The memory
models keep two states, so they refuse a strobed write byte with an unknown bit,
and the top-level checker refuses a record whose field holds a digit that is not
a number. Assertions fail on an unknown consequent by themselves, and the order
and power checks have assertions of their own that their handshakes and inputs
are known after reset. Verilator keeps two states, so none of this shows there.

``make test TESTS=xprobe`` plants X on four design outputs, each in a copy of
the sources, and passes only when each copy's test fails first at the check of
that output (``dv/xprobe/README.rst``). The planted unknowns are deliberate test
bugs.

Features
--------

The tests of each feature are named as ``make list-tests`` prints them. The top
level cases are those of ``top`` and ``top_verilator``.

Registers and profile commit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Register access with partial strobes, the shadow lock while a commit runs, the
commit checks in the order of their codes, derived values, and commits that meet
profile copies of the same slot.

- Tests: ``ctrl`` (profile testbench), top-level cases ``commit_errors``,
  ``commit_race`` and ``profile_corners``, and ``regs_header``, which compares
  every define of the C register header with the package.
- The job testbench of ``ctrl`` writes every writable queue register but the two
  tails, on every queue, with full strobes, each single byte lane and no lane,
  and reads each back as the next access. It checks that read-only registers
  refuse writes, that base and size writes are refused while a queue is
  enabled, has a job in flight or aborts, that every ``Q_CTRL`` write is refused
  during an abort, and that reads and writes at the port's fastest rate see
  every write taken before them.
- Cover points: ``commit_code_cg``, ``profile_commit_cg``,
  ``c_config_refused`` (``hnl_queue_cover``).

Profiles in use
~~~~~~~~~~~~~~~

Decoding and encoding with profiles at the limits of :doc:`interface`: k of 1
and 4, J of 4 and 6, m_sc of 1 and 2 with the smallest and largest window,
T from 16·(m_sc+1) to 1,024 with w·T of 4,096, I_V and I_H at both ends, and
each CRC length.

- Tests: ``core``, top-level cases ``profiles`` and ``profile_corners``. The
  second decodes with m = 7, T = 32, I_V = 4, I_H = 1 and a puncture period of
  32 in one profile, and with an extrinsic scale of 0 in another. The
  ``engine`` test also runs k = 4, J = 6, m = 63 with T = 1,024 and m_sc = 2
  profiles, which the cover points do not count because they watch the
  profile copies into the cores.
- Cover points: ``profile_run_cg``.

Queues and dispatch
~~~~~~~~~~~~~~~~~~~

Descriptor rings with doorbells, fetch within completion-ring room, two
priority classes with round robin inside each, dispatch to awake cores before
waking a sleeping one, records written at their own positions as jobs end, the
head passing them in ring order, and interrupt coalescing.

- Tests: ``ctrl`` (job testbench), top-level cases ``two_queues``,
  ``decode_default`` and ``power_waves``. The job testbench also checks the
  channels that the job manager reports for stream jobs that it ends without
  dispatch: two staged stream jobs dropped by an abort, a stream job staged behind
  a failed record write, and none for a refused stream descriptor (L = 0), a staged
  memory job or dispatched stream jobs.
- Cover points: ``hnl_fetch_cover`` and ``hnl_dispatch_cover`` priority points,
  ``c_dispatch_wake``.

Queue full
~~~~~~~~~~

A descriptor ring holding all its entries, a doorbell past it, a completion ring
with no room, the per-queue limit of the completion buffer, the reserve of every
queue, a queue 128 positions past its head and a full entry table.

- Tests: ``ctrl`` (job testbench), top-level cases ``two_queues`` and
  ``queue_limits``. In the job testbench the memory answers record writes 6,000
  cycles late, so that each job keeps its entry, and every job is a descriptor
  with no operation, which completes at once. Queue 0 posts 26 jobs, queue 1
  posts 26 after 300 cycles, and they must hold 20 and 4 entries. Queue 2, of
  the high priority class, posts one job 600 cycles later and must read its
  descriptor within 50 cycles of its doorbell write. Queues 3 and 2 then take 4
  entries each, which fills the buffer. The same testbench holds the
  completion port while queue 0 stops at 20, and queue 1 must then fetch 4 of
  its 6 posted jobs. The top-level case fills a ring of four entries while
  fetching is off and rings past it. The memory model then holds back the write responses
  of two completion rings, so every job of those queues keeps its entry after
  it ends. One queue stops at 20 entries with descriptors left, the other then
  fetches until only the 4 entries of each of the two other queues are left,
  and a third queue fetches two jobs into its own 4 while the responses are
  still held back.
- Cover points: ``c_desc_ring_full``, ``c_doorbell_refused``,
  ``c_fetch_cpl_ring_full``, ``c_fetch_queue_cap``, ``c_fetch_reserve``,
  ``c_fetch_flag_window``, ``c_fetch_entries_full``, ``c_record_ahead``.

Completion entries kept for each queue
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

One queue holds at most 20 of the 32 entries of the completion buffer, and each
queue keeps 4 entries that the others cannot take, so a queue with few jobs
fetches at once however busy the others are. Each case below runs as a test of
its own, ``top_<case>``, in the simulator. All four queues have rings of 32
descriptors and 32 records. The memory answers record writes (ID 8) 6,000
cycles late and every other transfer within 16 cycles, so every job keeps its
entry long after it ends. Each busy queue posts 26 descriptors of operation 3,
which end at once with ``BAD_DESCRIPTOR``, 300 cycles after the one before, and
the last queue posts one job 300 cycles after the last busy queue.

The checker counts the entries of each queue from its descriptor reads (ID 0)
to its record write responses. No queue may hold more than 20, and in no cycle
may the entries held, with each queue counted as holding at least 4, exceed
32. The first descriptor read of every queue must come within 300 cycles of its
doorbell, far below the record delay. 1,000 cycles after the last doorbell the
testbench reads every ``Q_DESC_HEAD`` against the model, and once the
responses have arrived it compares every record, ``Q_DESC_HEAD``,
``Q_CPL_HEAD`` and ``Q_STATUS``.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Case
     - What it checks
   * - ``cpl_reserve``
     - Queues 0 and 1 are busy and queue 2 posts one job. While the records
       wait, the descriptor heads read 20, 4 and 1.
   * - ``cpl_reserve_high``
     - The same with queue 2 of high priority and a one-block encode job on
       it. The checker also reports how long after the doorbell the job's
       input is first read.
   * - ``cpl_reserve_four``
     - Queues 0 to 2 are busy and queue 3 posts one job. While the records
       wait, the descriptor heads read 20, 4, 4 and 1.

Errors, aborts and halts
~~~~~~~~~~~~~~~~~~~~~~~~

Bus errors on reads and writes, descriptor read errors, completion write errors,
bad descriptors, short buffers, empty profile slots, abort with jobs running
and with descriptors posted, and reset in traffic.

- Tests: ``ctrl`` (job testbench), ``dma``, ``core``, top-level cases
  ``job_errors``, ``abort``, ``abort_window``, ``desc_error_inflight``,
  ``reset_traffic``, ``reset_activity``, ``harq_retry``, ``et_verdict_abort``,
  ``bus_error_running``, ``bus_error_input_read`` and
  ``bus_error_block_write``. ``bus_error_running`` stops two running decode
  jobs, one on an error in a status word write and one on an error in a HARQ
  store. The last two stop a chain in the middle, after four blocks, while the
  other slot of its core and a second core run jobs of their own (corner-case
  table below).
- At the top level a bus error of a running decode job reaches its slot from
  the core's own responses, a failed load (an input read or a HARQ store) or a
  failed block output write. ``c_slot_read_error_running_job`` and
  ``c_slot_write_error_running_job`` watch these. In their Verilator runs
  ``bus_error_running`` and ``job_errors`` hit both, ``bus_error_input_read``
  the first and ``bus_error_block_write`` the second, and the ``core`` test
  hits both as well.
  ``c_core_bus_error_running_job`` watches the core's stop port instead, and is
  hit in the ``core`` test, whose job manager sends a bus-error stop in the
  middle of a window. No top-level case has been seen to send a bus-error stop
  on that port.
- Cover points: ``job_status_cg``, ``hnl_queue_cover``, ``c_dispatch_flush``,
  ``c_core_abort_running_job``, ``c_core_bus_error_running_job``,
  ``c_slot_read_error_running_job``, ``c_slot_write_error_running_job``.

Records written ahead
~~~~~~~~~~~~~~~~~~~~~

A job's record is written at its own ring position as soon as the job ends, and
``Q_CPL_HEAD`` passes positions in ring order once their records have an OKAY
response. Each case below runs as a test of its own, ``top_<case>``, in the
simulator, and puts a long decode job at the head with one-block encode jobs
behind it, so that the encoder writes their records while the head waits.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Case
     - What it checks
   * - ``cpl_flags_fill``
     - An 80-block job and 150 one-block jobs on one queue with a ring of 256.
       Fetching stops with 128 positions fetched from the head and resumes once
       the long job ends, and every record is written once at its position.
   * - ``cpl_fail_ahead``
     - With the head at 10 and job 10 running, record 11 is written and the
       write of record 12 fails. Fetching stops at once, a later doorbell fetches
       nothing, the head passes 10 and 11 and halts at 12, ``Q_DROPPED`` is 3,
       and the records shown plus those dropped equal the 5 fetched. On a
       second queue record 3 fails first and record 1 later, and the head
       halts at 1 with 4 dropped.
   * - ``cpl_abort_failed``
     - An abort after a failed record write is refused while the job below the
       failed position runs, and reaches ABORT_DONE once the queue has halted.
       An abort of a queue that halted at its head also ends, and so does an
       abort whose stopped job then fails its record write above a record
       written ahead, and an abort with records written ahead and no failure.
       Each failed queue is enabled again and its next record takes the failed
       position.
   * - ``cpl_enable_running``
     - After a failed record write at 4, an enable is refused with SLVERR while
       job 3 runs, and taken once the queue has halted at 4 with no job in
       flight. The next two records take positions 4 and 5.
   * - ``cpl_desc_error_running``
     - A descriptor read error behind a running job. Neither HALTED nor the
       interrupt shows while the job runs, and the queue halts with cause 1 once
       the head has passed every record up to the error record.
   * - ``cpl_fail_far_ahead``
     - A 60-block job holds the head while 99 records are written ahead and
       the write of record 100 fails. The head catches up, halts at 100, and
       ``Q_DROPPED`` is 5.
   * - ``cpl_stale_flag``
     - Record 2 is written ahead and then dropped when the later write of
       record 1 fails. After the enable the next record takes 1, the head stops
       at 2 until a new record is written there.
   * - ``cpl_ring_wrap``
     - A completion ring of four with a long job and three records written
       ahead, which cannot be acknowledged before the head passes them. The
       fifth and sixth jobs are fetched only as you acknowledge records, and
       their records wrap over acknowledged slots.
   * - ``cpl_irq_ahead``
     - Records written ahead raise no interrupt by count (threshold 3, four
       records ahead) or by timeout (2,000 cycles, two records ahead, 2,500
       cycles waited). Both fire once the head passes the records.
   * - ``cpl_reset_ahead``
     - A reset while records are written ahead and a failed record write waits,
       an ID read and a queue register write each in the first cycle after a
       reset, and records that start at position 0 again.

``dv/top/hnl_cpl_ring_checks.sv`` is bound to the top level in every top-level
run and sees only its ports. It gives each descriptor read its queue's next
position, checks that each record write lands at base + (position mod 2^S) · 32
for the position of its descriptor, and checks at every read of ``Q_CPL_HEAD``
that each position the head passed has had an OKAY record response. It also
checks that no record lands on a slot whose last record you have not
acknowledged. After a
failed record write and an accepted enable it continues from the failed
position. A descriptor read that an abort meets may be discarded, so the
checker stops following that queue's positions until the next reset, and says
so in the log.

DMA
~~~

256-bit reads and writes at any byte address and length, splits at 4 KB and at
16 beats, write strobes, outstanding limits, bounds checks and error responses.

- Tests: ``dma``, ``fe``, top-level cases. The full buffers phase of ``dma`` stalls every
  bus channel while the HARQ and encoder output clients write runs that start and
  end inside a beat, checks that each hands over at least the 64 beats of its
  write buffer and then waits, and checks the memory once the bus drains them.
- The held response phases of ``dma`` make bus responses wait in a write client
  behind refused requests. The memory holds back the response of a client's first
  write while the client makes eight or more refused requests and then one-beat
  writes, up to 16 requests in all. The memory then gives the held responses one a
  cycle, and the writes issued after them are answered back to back. Every answer
  is checked in order against its request's own error and out-of-bounds flags, and
  a lost answer fails on a watchdog of 5,000 cycles. On the completion ring, HARQ
  and encoder output clients (the last with bus errors) more than
  ``AXI_MAX_WRITES`` bus responses must be taken and not yet answered at once. This
  count is taken at the ports, so it includes the DMA's own register stages. The
  core port and all clients at once are run with the same checks but without that
  depth. The core port train piled up seven responses, because the core write mux
  admits at most 16 requests at a time and the writes behind them arrive late.
- Cover points: ``hnl_dma_cover``.

Stream input
~~~~~~~~~~~~

The stream unit's own testbench (``stream``) drives the port from a source model
that answers requests after random delays with random TVALID gaps, and checks the
AXI4-Stream rules at the port, the request bits, the bound channels, every admitted
load's job, status, record and bytes, and the dropped counters against a scoreboard
written from :doc:`interface`. Its phases cover all 16 channels with back-to-back
chains, the largest packet (3,198 bytes in 200 beats), transmissions without bytes,
resynchronization and unrequested drops, each framing error kind, withdrawal by a
job stop before and in the middle of a packet, release in mid-chain followed by the
rest of the old chain and a new chain, both buffers full with the port stalled, a
reset in mid-packet and mid-chain with a beat in the first cycle after it, and the
rate of the port with the consumer at full speed.

The chain skip phase sends the whole chain of each job that ends before its chain
start ahead of the next job's chain, and checks that every packet of it is dropped
and counted and that the next job takes its own chain: a job released before it
asks for anything (as after ``PROFILE_EMPTY``), jobs stopped with their first
request open whose packet then comes unrequested or meets the next job's first
request, a job stopped in the cycle of its marked first beat, jobs reported as
ended without dispatch on a free channel and while the bound job still waits for
its chain start (which then takes its own chain, or is stopped so that both
chains go), two one-beat chains skipped back to back, and a chain start cut in
mid-packet, which adds nothing. A second phase fills a channel's count to its
limit of 255 and checks that 255 chains are skipped, and the reset phase checks
that a reset clears a count.

At the top level a stream source model in the testbench (``hnl_axis_source``)
holds the packets of each chain, cut from the same LLR bytes as memory input by the
model, and sends a packet of a channel only after it has seen the channel's request
bit, after a random delay and with random TVALID gaps. It can also send unrequested
packets, malformed packets and the rest of an old chain, and it checks the
AXI4-Stream rules and the quiet port in reset and in the first cycle after it. Every
call is compared with the model through the call monitor, every record with the
model's, and ``STREAM_STATUS`` and ``STREAM_DROPPED<c>`` are read at the end. A
check bound into the front end's record stage requires memory and stream records to
take turns while both can go.

A stream load that the front end holds back must not hold up the other slot of its
core. The ``core`` test holds back every load of one slot, as the front end does for
a stream job whose packet has not come, and requires the other slot's job to load,
decode bit-exact and complete within 30,000 cycles while the held slot makes no
call. It does so with the other job dispatched while the held load waits, with the
other job already decoding, and with both slots held until one of them is let go.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Stimulus and check
   * - ``stream_decode_default``
     - A stream decode on the default profile
   * - ``stream_largest``, ``stream_punctured``
     - Packets of 3,198 bytes (k = 1, T = 1,024, m = 63), and a punctured profile
   * - ``stream_harq``, ``stream_et``
     - HARQ combine and store on stream jobs, and early termination on a stream job
   * - ``stream_channels``
     - All 16 channels with back-to-back chains on each, memory ready stalls, and
       memory jobs on the same cores at once
   * - ``stream_ring``
     - The ring of review case R47 (one queue holding a 40-block job on channel 0 and
       8-block jobs on channels 1 and 2, then the next job of each) with a source
       that sends as soon as a request rises, and unrequested packets on idle
       channels, with the dropped counts
   * - ``stream_framing``
     - Each framing error kind (short, long, keep, a mark where t > 0, longer than a
       buffer), then the rest of each old chain and the next chain, decoded
       bit-exact, with the dropped counts
   * - ``stream_bus_error``, ``stream_abort``
     - Review case R48: a bus error on a HARQ read and an abort in mid-chain and
       mid-packet, then the rest of the old chain and the next chain
   * - ``stream_empty_tail``
     - Review case R50: m_sc = 1 with keep masks of zero, so the tail has no packet
   * - ``stream_encode_bad``
     - An encode descriptor with the stream bit completes with ``BAD_DESCRIPTOR``
   * - ``stream_reset``
     - A reset in mid-packet and mid-chain, then a beat and a request in the first
       cycle after the reset ends, and the next chain decoded bit-exact
   * - ``throughput_stream``
     - Every job on the stream, 16 channels, default profile, early termination
       off, 30 % source gaps (``make test-throughput-stream``, target 2.0 Gb/s)
   * - ``harq_throughput_stream``
     - The same with every job combining and storing (``make
       test-harq-throughput-stream``, reported without a target)

The cases below run as tests of their own, ``top_<case>``, in the simulator on
either build (``TOP_CORES=1`` or the default of eight cores). For them the source
can hold back the next packet of a channel until the channel's request has been
high for a given number of cycles, and report that the packet is still held. It
can also be told how many marked packets of a channel start chains that the
channel skips, so that the request check at the port leaves out those marks. A
wait for an event that does not come ends in a failed check after a stated number
of cycles, and the case goes on to its other checks.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Stimulus and check
   * - ``stream_memory_beside_wait``
     - A stream job on channel 7 in slot 0 of core 0, whose first packet the source
       holds for 10,000 cycles after the request rises, and three memory decodes of
       a small profile (T = 128, I_H = 2, L = 1 to 3) on queue 1, the first in slot
       1 of core 0. Within 6,000 cycles ``Q_CPL_HEAD`` of queue 1 reaches 3 and the
       three records and outputs are bit-exact, while the packet is still held and
       channel 7 still asks for it. The stream job then decodes bit-exact.
   * - ``stream_memory_running_wait``
     - A 6-block memory decode runs in slot 0 of core 0 when a stream job on
       channel 9 takes slot 1 and the source holds its first packet for 14,000
       cycles. The memory decode ends bit-exact within 10,000 cycles of the
       request, while the packet is still held.
   * - ``stream_two_channels_wait``
     - Stream jobs on channel 3 in slot 0, first packet held for 10,000 cycles,
       and on channel 12 in slot 1 from queue 1, whose packets the source holds
       ready. The source sends a packet of channel 12 within 3,000 cycles, which
       shows that its request rose, and the job of channel 12 ends bit-exact
       within 6,000 more, while channel 3 still waits.
   * - ``stream_skip_chain``
     - A job on channel 5 that names the empty profile slot 5, then the next job of
       the channel, L = 2 each. The source holds both chains in order and sends one
       packet for each request. The first job completes with ``PROFILE_EMPTY``, the
       second decodes its own chain bit-exact, and the three packets of the first
       chain, its marked first packet included, are dropped and counted in
       ``STREAM_DROPPED5``.
   * - ``stream_skip_length``
     - The same with ``LENGTH_ERROR`` (an output buffer one byte short)
   * - ``stream_skip_two``
     - ``PROFILE_EMPTY`` and ``LENGTH_ERROR`` in a row before the job that decodes,
       so two whole chains (six packets) are skipped
   * - ``stream_skip_abort``
     - An abort while the job's request for transmission 0 is high and no packet
       has started, then the next job of the channel with the aborted job's chain
       ahead of its own. The aborted chain is skipped whole.
   * - ``stream_skip_abort_queued``
     - An abort of a job that waits for transmission 0 and of the next job of its
       channel, which waits for the channel and is never dispatched. Both chains
       are skipped before the third job's chain loads.

The skip cases take their records, bytes and dropped counts from the model, which
owes a channel one whole chain for every stream job of the channel that ends before
the packet of its transmission 0 has started, whether or not the job was dispatched.

- Tests: ``stream`` (Verilator with coverage, the simulator from a random start
  state, the simulator with the macro models), the ``top_stream_*`` cases in
  both simulators, except the tests of their own above, which run in the simulator,
  and the held-back loads of ``core``.
- Cover points: ``hnl_stream_cover`` (``c_skip_drop`` is a marked packet dropped at a
  first request while its channel has chains to skip), ``hnl_axis_source``,
  ``hnl_stream_top_cover``, the front end's own points (a stream load admitted
  while a memory load waits for read data, both buffers full, a framing error) and
  ``c_core_load_wait_turn`` (a held-back load while both slots of the core ask).

Encoder
~~~~~~~

Coupled source matrix, permutation, both component encoders with termination
and puncturing, at 16 information bits a cycle.

- Tests: ``enc``, top-level case ``encode_default``, and ``top_encode_profiles``
  (encode jobs on eight profiles at the limits).
- Cover points: line and branch coverage of ``rtl/enc``.

Front end and HARQ
~~~~~~~~~~~~~~~~~~

Depuncturing, saturation on entry, HARQ combining and storing, and the loads
into the cores' stores.

- Tests: ``fe``, top-level cases ``harq_punctured``, ``harq_saturation`` and
  ``harq_retry``, ``top_harq_store_raw`` (store without combining, which writes
  the received bytes, −128 included) and ``top_harq_punctured_seed39``. The last
  phase of ``fe`` gives the 32 jobs of two rounds every puncture period from 1 to
  32 once, because each period repeats its stored keep mask in its own way. In
  its throughput phase, a core that shows a load must have been given an eighth
  of 10.2 bytes a cycle since the first take, less at most one load of 3,198
  bytes, so that the front end cannot serve some cores ahead of the others.
- Cover points: line and branch coverage of ``rtl/fe``.

Threshold engine and decoder core
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Bit-exact extrinsics of every call against the model, both slots interleaved,
the window schedule, noiseless codewords, zero-sum votes and CRC checks.

- Tests: ``engine``, ``engine_sim``, ``core``, top-level cases
  ``decode_default``, ``noiseless`` and ``votes_no_change``.
- Cover points: ``c_core_both_slots_busy``, ``c_core_load_error``.

Decision feedback
~~~~~~~~~~~~~~~~~

Feedback calls match the model in every extrinsic and decision on the default
profile, a k = 3 profile and k = 4, J = 6, m = 63. The vectors hold message
signs changed by flips from the row before and from m steps back, erased parity
that leaves checks with zero weight, votes of exactly zero after correction,
known zeros, short calls, and back-to-back calls of two slots with one in
feedback mode and the other definite, in both orders. The vector generator
counts each of these events and fails when one is missing. A decision counts
as changed by feedback when it differs from the definite decision of the same
inputs.

The top-level cases decode with the decision-feedback bit of ``SH_SCHED`` set,
alone and beside definite jobs, with early termination, with punctured parity,
under an abort, a reset and a commit, and on profiles at the limits. The
per-call monitor compares every extrinsic and decision of every call with the
model's feedback decode, and the checker compares every record, block status
word and payload. In each case the generator runs every feedback call of
the model again in both modes from its recorded inputs. It fails unless
feedback changes at least one decision, so that a definite engine cannot pass,
and it fails when the model's own call differs from its decode.

.. list-table::
   :header-rows: 1
   :widths: 24 46 30

   * - Case
     - Stimulus and check
     - Evidence in the log
   * - ``feedback_decode``
     - The default code with feedback in profile slot 0, read back from
       ``SH_SCHED``, on chains of 4 and 3 blocks at 3.0 and 3.5 dB, and a
       feedback profile that keeps parity at one step in eight, on 3 blocks at
       6.0 dB. The generator also fails unless a feedback call holds a check of
       zero weight. Each job's calls at the engine are counted against the
       model's record.
     - ``the model's calls hold N feedback calls ...``, ``check feedback
       decode, job ...``.
   * - ``feedback_mixed_core``
     - Three pairs of jobs, each a definite job (slot 0) and a feedback job
       (slot 1) on the same LLRs, posted together so that each pair shares one
       core, in both orders and once with early termination. The calls of the
       two slots interleave on the engine, so feedback and definite calls
       follow each other in both orders. The generator fails unless the two
       jobs of a pair differ in some extrinsic. The testbench fails unless a
       job starts beside a job of the other mode (three on three or more cores,
       one on one core).
     - The call monitor line (``N started beside another profile``).
   * - ``feedback_et``
     - The chosen early-termination profile with feedback (``SH_SCHED``
       ``0x0c01f141``), chains of 8, 6 and 8 blocks at 3.741 dB and 7 blocks at
       3.0 dB. Every block's status word, with its calls, sweeps and stop
       reason, must equal the model's, and so must each job's calls at the
       engine. The generator fails unless a block stops on the CRC and the
       blocks use at least two different call counts.
     - ``model: of N windows ...`` and ``check feedback with early
       termination, job ...``.
   * - ``feedback_abort_window``
     - A feedback chain of 8 blocks of the default code and one of m_sc = 2 at
       w = 3, aborted 1,800 cycles after both start, as in ``abort_window``.
       The checker fails unless the stop fell inside the window of a target
       that was not finished. A feedback and a definite job then run whole on
       the same slots.
     - ``check stop of job ... inside a window`` and ``check after the abort,
       job ...``.
   * - ``feedback_profiles``
     - The eight profiles of ``profiles`` (m_sc = 2 at w = 3, k = 1, k = 3,
       k = 4 with J = 6, T = 1,024, w = 6 with I_H = 8, I_V = 2 and punctured
       parity) with feedback, one job on each, posted in pairs so that two
       profiles share each core.
     - ``job ... (label): the model's calls hold ...`` and ``check feedback
       profiles, job ...``.
   * - ``feedback_commit_running``
     - A definite chain of 8 blocks on profile slot 0, a commit of the feedback
       profile to slot 0 about 2,000 cycles into it, and a chain of 2 blocks of
       slot 0 posted once the commit is done, then the same from feedback to
       definite. The harness fails unless the first job still runs after the
       commit, so that the second starts beside it on the other slot of the
       core. The first job must decode in its own mode to the end, and the
       second in the new one.
     - ``check commit under a running job, job ...``.
   * - ``feedback_next_job``
     - A definite chain of 6 blocks on slot 0 of core 0 and one of 10 blocks
       on slot 1, then a feedback chain of 3 blocks posted once the first is
       loaded, so that it joins slot 0 as its next job while the first still
       runs, as in ``overlap_copy``. The same follows with the modes swapped.
       The checker fails unless each next job was dispatched before its slot's
       last job completed.
     - ``check next job of the other mode joins a running slot``.
   * - ``feedback_reset``
     - A reset about 1,500 cycles after both slots of core 0 start feedback
       chains, then a feedback chain, a definite chain and a feedback chain
       with early termination from the reset state. The calls made before the
       reset are compared with the model up to the reset.
     - ``check after the reset, job ...``.
   * - ``feedback_corners``
     - The three profiles of ``profile_corners`` (k = 1 with m = 7 and T = 32,
       T = 64 with I_H = 8, an extrinsic scale of 0), an offset of 15 and a
       lower component with no parity kept, all with feedback.
     - ``job ... (label): the model's calls hold ...`` and ``check feedback
       corners, job ...``.
   * - ``feedback_random``
     - Eight feedback profiles drawn on a fixed seed: k of 1 to 4, J of 4 or 6
       (4 for k above 2), taps from the model's seeded search, m_sc, w, T up
       to 512, I_V, I_H, the minimum sweeps, offset, scale, CRC length, a
       puncture period up to 8 with random keep masks and the three
       early-termination bits. One chain of 1 to 3 blocks on each, at 2.5 to
       4.5 dB, with early termination on or off at random.
     - ``profile slot N: ...`` with the fields drawn, and ``check random
       feedback profiles, job ...``.
   * - ``top_feedback_random_init`` (a test of its own)
     - A feedback and a definite chain of 2 blocks from each random start
       state of the simulator, as ``random_init`` does, so that the feedback
       register is shown to be cleared by every call and not by the reset.
     - ``top feedback_random_init from state N: pass``.

``hnl_feedback_cover`` is bound into every engine. The two mode points watch
the feedback bit of the calls that the engine accepts. The generator writes
``feedback_marks.txt`` into the case folder with the job tag and call index of
every feedback call in which the model's feedback decision differs from the
definite one at a written position, and of every feedback call with a parity
LLR of 0, whose check then has zero weight. Half a cycle after a call's last
output beat, the module reads the slot's job and call count from the per-call
monitor, and hits the point of a marked call only when the engine started
the call in feedback mode and the monitor has found every beat of the job equal
to the model's.

- Tests: ``engine_fb``, ``engine_fb_sim`` and ``test_feedback.py`` of
  ``make test-model``, top-level cases ``feedback_decode``,
  ``feedback_mixed_core``, ``feedback_et``, ``feedback_abort_window``,
  ``feedback_profiles``, ``feedback_commit_running``, ``feedback_next_job``,
  ``feedback_reset``, ``feedback_corners`` and ``feedback_random``, the test
  ``top_feedback_random_init`` and ``make test-throughput-feedback``.
- Cover points: ``c_engine_fb_decision_changed``,
  ``c_engine_fb_zero_weight_check``, ``c_engine_fb_mode_change`` and
  ``hnl_feedback_cover``.

Job changes
~~~~~~~~~~~

A slot takes its next job while the last one ends: the permutation copy into the
half that the running window does not read, the store rings continued from the old
job, the promotion at the old window's end, completions in dispatch order, aborts of
either job, a bus error on the next job's first read and a reset between the two.

- Tests: ``ctrl`` (next jobs behind running ones, and half copies in the profile
  testbench), top-level cases ``overlap_copy``, ``overlap_stops``,
  ``overlap_reset`` and ``abort_job_change``, ``make test-turnover``,
  ``make test-turnover-short``, ``make test-turnover-staggered`` and the three
  one-queue turnover runs.
- Cover points: ``c_core_next_job``, ``c_core_abort_next_job``,
  ``c_core_copy_beside_lower_call``.

Early termination and output
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

CRC pass and no-change stops from the minimum sweep count, the stop reason and
sweep count of each block status word, and payload packing. The core test also
times every verdict. Each must take one CRC pass of T/16 + 3 cycles from its start
to its result, and it must read block t+1 beside the target exactly when the profile
has CRC next and block t+1 lies in the chain, and it must start in the cycle after
the sweep's last write. The test fails when no verdict of a slot read both blocks.
Two profiles (T = 1,024 with CRC-32 and T = 400 with CRC-16) run side by side, and
the test fails unless their passes overlap. Jobs are also stopped by an abort or a
bus error in every cycle from the first sweep's last write until a call could follow
the verdict, in the last two windows of a chain.

The top-level case ``et_verdict_abort`` writes the queue abort 0 to 56 cycles after
the same kinds of sweep end on 24 jobs, each beside a job on the other slot.
Its checker takes the calls that each slot had made when the stop reached it
and compares the record, the status words and the payloads with the model's
outcome for those calls. Outside a verdict it also allows the one call that a
slot may have issued before the stop reached it.

The output drain runs against held writes in the top-level case
``window_start_stall``. The memory model holds write-ready low for 600 cycles
from every window start, while two chains with early termination off and two
with it on decode on two cores. The decode results, every call's extrinsics and
the records must match the model, and every byte of the output and status
buffers must be written exactly once.

- Tests: ``core``, top-level cases ``decode_default``, ``noiseless``,
  ``votes_no_change``, ``et_verdict_abort``, ``window_start_stall`` and
  ``profile_corners`` (eight sweeps with early termination off), and
  ``top_et_operating_point``, ``top_et_msc2`` and ``top_et_off_reverse``.
- Cover points: ``block_status_cg``.

Throughput
~~~~~~~~~~

The throughput cases keep every slot of the eight cores busy against the memory
model with 200-cycle latency and 30 % random ready stalls. Each reports its rate
in T bits and in payload bits at 425 MHz over an interval in which every slot
is busy, and over the whole run from the first doorbell to the last block
status write.

.. list-table::
   :header-rows: 1
   :widths: 22 34 44

   * - Test
     - Stimulus
     - Reported
   * - ``top_throughput`` (``make test-throughput``)
     - one chain of 12 blocks on each slot, early termination off
     - Steady-state rate, judged against 2.0 Gb/s of T bits.
   * - ``top_throughput_feedback`` (``make test-throughput-feedback``)
     - the chains of ``top_throughput`` with the feedback profile
     - Steady-state rate, judged against 2.0 Gb/s of T bits, because feedback
       keeps the definite call timing. Its log lines begin with ``feedback``.
   * - ``top_turnover`` (``make test-turnover``)
     - 48 chains of 50 blocks, three on each slot, early termination off
     - Rate over the turnover interval, judged against 2.0 Gb/s of T bits,
       and where a slot's cycles go around a job change.
   * - ``top_turnover_short`` (``make test-turnover-short``)
     - 64 chains of 12 blocks, four on each slot, early termination off
     - The same.
   * - ``top_turnover_staggered`` (``make test-turnover-staggered``)
     - 48 chains of 50, 8, 36, 22, 43, 15 and 29 blocks in turn on the four
       queues, early termination off
     - Rate over the turnover interval, judged against 2.0 Gb/s of T bits,
       and the dispatch loss.
   * - ``top_turnover_one_queue`` (``make test-turnover-one-queue``)
     - 32 chains of 50 blocks, two on each slot, all on queue 0
     - The same.
   * - ``top_turnover_short_one_queue`` (``make test-turnover-short-one-queue``)
     - 48 chains of 12 blocks, three on each slot, all on queue 0
     - The same.
   * - ``top_turnover_staggered_one_queue``
       (``make test-turnover-staggered-one-queue``)
     - the chains of ``top_turnover_staggered``, all on queue 0
     - The same.
   * - ``top_harq_throughput`` (``make test-harq-throughput``)
     - 32 chains of 24 blocks with HARQ combining and storing
     - Rate over the turnover interval, without a target.
   * - ``top_et_throughput`` (``make test-et-throughput``)
     - 32 chains of 50 blocks, two on each slot, at 3.741 dB with the chosen
       early-termination profile
     - Rate without a target, calls per block, the engine's busy share, its
       idle cycles in each verdict and where the rest of its idle cycles fall,
       and the input read rate. Every call, every block's status word and
       payload and every completion record are compared with the model.

The turnover interval runs from the first block of the 16th job to start to the
first block of the last job, so that every slot holds a job or changes jobs inside
it. The check fails unless at least 16 jobs end inside the interval.

The runs with staggered lengths or one queue also report the dispatch loss. A
next job is ready once its first transmission is in the stores, and it waits while
the older job of its slot still has its window. A cycle in which another slot holds
no job at all could then have run the ready job, had dispatch chosen the slot that
frees first. The dispatch loss counts these slot-cycles, at most one for each free
slot and each waiting job, over the interval and over the whole run. It is an upper
bound, because the free slot may not yet have been able to take a job when the
waiting job was dispatched. The slot-cycles in which a slot holds no job and no job
waits are reported beside it.

In ``top_et_throughput`` the per-call monitor records the first and last output
beat of every call. A call holds its engine from its first beat to its last
plus the tail cycles, ceil(N/8) − T/16 (two for the default profile). The model
gives the call after which each verdict falls and whether it read the CRC of
block t+1. The gaps between two calls of a slot are sorted into gaps within a
sweep, verdicts that go on and verdicts that stop. A stop's gap also holds the
window change, so only its first cycles, as many as the median gap of the
verdicts that go on with the same reads, count as the verdict. Each idle engine
cycle is charged to the state of its core's two slots, a verdict first, then a
window change, then a slot with no call to run.

Common blocks
~~~~~~~~~~~~~

RAM wrappers in register and macro form, and the synchronous FIFO.

- Tests: ``ram_verilator``, ``ram_verilator_macros``, ``fifo_verilator`` and their
  simulator runs.
- Cover points: line and branch coverage of ``rtl/common``.

Corner cases and properties
---------------------------

The table gives the top-level case that reaches and checks each corner case and
correctness property of the design, and each job change of :doc:`interface`
(Requests that meet) that the overlapped slots brought. The test column gives
the name for ``make test TESTS=<name>``, which runs the case in the simulator,
and ``top_verilator_<case>`` runs it in Verilator. The last column names the
lines of the case's log (``build/top/<case>/sim.log``) that show the case was
reached and compared with the model.

A case that must reach a rare condition counts it and fails when the count is
zero. A condition of the model's calls is counted by the generator, which then
stops with an error and the test fails. A condition of the run is counted by
the checker or the testbench. The result is also compared with the model, or
with the rule of :doc:`fixed_point` that the condition tests.

.. list-table::
   :header-rows: 1
   :widths: 20 16 40 24

   * - Case or property
     - Test
     - Stimulus and check
     - Evidence in the log
   * - Chain ends with m_sc = 2 and the smallest window (w = 3)
     - ``top_chain_ends_msc2``, also ``top_profiles`` and
       ``top_abort_window``
     - Chains of 1, 2, 3 and 5 blocks at T = 48 (the smallest block for
       m_sc = 2) and of 1, 2 and 4 blocks at T = 192, all at w = 3, with early
       termination on and off. At w = 3 the last window of a chain holds its
       last block and both end columns, L and L + 1. Chains of 2 and 5 blocks
       at w = 6 add windows that narrow at the chain end. The generator counts
       the model's calls on both end columns of every job and fails when a job
       has none on either. It also takes the width of every window from the
       model's calls and compares it with min(w, L + m_sc − t). Every call at
       the engine is compared with the model, and the calls of each job are
       counted against the model's record. Chains of 1, 2 and 5 blocks at
       T = 48 are also encoded and compared with the model byte for byte.
     - ``the model's calls hold N and N calls on the end columns``, and
       ``check chain end, job ...`` with the calls compared, the window
       widths and the calls on each end column.
   * - Punctured parity that leaves a check with zero weight
     - ``top_punctured_zero_weight``, also ``top_feedback_decode`` in
       feedback mode
     - Parity kept at one step in eight, and a profile that keeps no parity of
       the lower component. The generator counts the model's checks whose
       parity bit was erased, so that their min1 is 0, and fails when there
       are none. It also fails unless every extrinsic of the lower component
       is 0 where no parity is kept. Every call at the engine is compared with
       the model, and the calls of each job are counted.
     - ``the model's calls hold N checks of zero weight`` and
       ``check zero-weight checks, job ...``.
   * - Votes that sum to exactly zero decide 0
     - ``top_profiles``
     - Ten jobs on eight profiles at the limits. The generator runs the
       model's calls again and counts the written positions whose vote is
       exactly 0. It fails when there are none, or when one of them decided an
       error, against the rule of :doc:`fixed_point`. The call monitor
       compares the decision and extrinsic of every position of every call
       with the model, and fails a job that the model runs whole and the
       engine does not.
     - ``the model's calls hold N written positions whose votes sum to zero``,
       and the call monitor line with every listed job whole.
   * - Two slots of one core with different profiles
     - ``top_profiles``, also ``top_feedback_mixed_core`` (a definite and a
       feedback profile)
     - Jobs posted in pairs of different profiles, so that each pair lands on
       one core. The testbench fails unless a job starts while the other slot
       of its core holds a job of another profile, and every call of both
       slots is compared with the model.
     - The call monitor line (``N started beside another profile``).
   * - Abort while a window holds unfinished target blocks
     - ``top_abort_window``, also ``top_overlap_stops``,
       ``top_et_verdict_abort`` and ``top_feedback_abort_window``
     - Two chains of eight blocks, one of m_sc = 2 at w = 3, aborted about
       1,800 cycles after both start. The checker takes the calls that each
       job had made when the stop reached its slot, and fails unless the stop
       fell inside the window of a target that was not finished: after a call
       of that window began and before its last call. The records, payloads
       and status words are judged against the model's outcome for the calls
       made.
     - ``check stop of job ... inside a window``: the calls made when the stop
       arrived and the target whose window it met.
   * - A noiseless codeword gives zero syndromes and decodes unchanged
     - ``top_noiseless_one_call``, also ``top_noiseless``
     - Noiseless chains of m_sc = 1 and 2. The generator fails unless every
       call of the model sees zero syndromes and changes no decision, so that
       the first call already holds the codeword. Every call at the engine is
       compared with the model. The payloads are compared with the source bits,
       not with the model, and a job with early termination must stop every
       block after one sweep with its CRC passed.
     - ``check noiseless job ... decodes its source`` and the per-job call
       counts.
   * - The permutation is a bijection, so each information bit appears once in
       each component stream
     - ``top_perm_once``, also ``top_commit_errors``
     - One-block encodes with CRC off on a permutation with its groups
       reordered, one for each of the 400 payload positions, each of a payload
       with a single 1 at that position. Each stream must hold one systematic 1
       and exactly J ones in the parity of each component, and it is compared
       with the model byte for byte. ``commit_errors`` refuses a permutation
       with a repeated entry with ``ERR_PERM_BIJECTION``.
     - ``check each information bit once per component``.
   * - Every job completes exactly once in queue order, and no write leaves a
       job's buffers
     - Every top-level case, and ``make formal``
     - The checker reads each completion ring in write order, and the
       testbench compares every record with the model's. The order checks
       bound into the job manager fail a record written twice, for no job,
       with another queue or ring index, ahead of an older job of its queue,
       or lost (``a_record_once``, ``a_record_fields``, ``a_record_order``,
       ``a_record_not_lost``). The DMA checks keep every burst inside its
       request and its 4 KB page. The memory model fails the run on any byte
       written outside the buffers that the case allows, and the guard bytes
       after every buffer are compared. ``job_once``, ``job_order``,
       ``dma_wr_bounds``, ``dma_wr_strobe`` and ``dma_wr_realign`` prove the
       same rules at the ports of the job manager and the DMA (:doc:`formal`).
     - ``check record order, queue ...``, ``completion records checked`` and
       ``bytes match``.
   * - Abort of the queue of one of the two jobs that share a slot
     - ``top_overlap_stops``
     - The old job's queue is aborted while the next job loads, and the next
       job's queue while the old job runs. The other job must run whole.
     - ``check job...: pass (status 4 ...)`` and the call monitor's whole jobs.
   * - Abort in the cycle in which a slot's older completion is taken
     - ``top_abort_job_change``
     - A slot holds an old job of six blocks and its next job of another
       queue. The old job's queue, or the next job's, is aborted in each cycle
       from 66 to 92 after the old job's last call, with the memory latency
       fixed at 20 cycles. No stop may reach the job of the other queue, and an
       aborted next job must complete with ``ABORTED``.
     - ``check abort of the older job ...`` with the offset of the abort from
       the take, and ``check aborts of the ... job around the take``, which
       fails unless every offset from −14 to +8 cycles was written.
   * - Commit to a profile slot between the copies of two jobs of one job slot
     - ``top_overlap_copy``
     - A commit to the old job's profile slot before its next job copies it.
       Each job must match the outcome of the profile it copied.
     - ``check profile of job...``.
   * - Bus error on a decode job's input read or block output write while its
       window runs in the middle of its chain
     - ``top_bus_error_input_read``, ``top_bus_error_block_write``, also
       ``top_bus_error_running`` and ``top_job_errors``
     - A chain of 10 blocks gets DECERR on the read of transmission 7, which the
       front end reads as the window of target 4 starts, and a chain of 8
       blocks gets SLVERR on the payload write of block 4, which is written
       while the window of target 5 runs. Each runs beside a chain of 7 blocks
       on the other slot of its core, and a chain of 8 blocks runs on a second
       core when there is one. The error must reach the core after three
       windows and before the last call, with the other slot and (with more
       than one core) another core busy. The record must say ``BUS_ERROR`` with
       the calls the engine had started when the error arrived or one more, the
       blocks whose windows ended within them (for the write, exactly the four
       before the failed block), their CRC passes, and no write of a later
       block. The other jobs must match the model block by block.
     - ``check bus-error stop of job ...`` with the cycle of the error at the
       bus and at the core, the calls and the jobs beside it.
   * - Abort or bus error while a window takes its early-termination verdict
     - ``top_et_verdict_abort`` for aborts
     - Aborts written 0 to 56 cycles after a sweep ends. A bus error during a
       verdict is tested only in the ``core`` test.
     - ``check aborts in a verdict, ...``.
   * - Ring indices across their 16-bit wrap
     - ``ctrl_jobs_wrap_sim`` and ``ctrl_jobs_wrap_verilator``, parts of
       ``ctrl``
     - The job testbench runs short jobs on all four queues at once, with rings
       of 16 descriptors and 8 records, until more than 65,536 descriptors have
       passed through each. Near its wrap each queue then takes a doorbell of 17
       descriptors, which must be refused, and four records against an
       interrupt count of 4, which must raise the line at the fourth and not
       before. An acknowledgement of two records must lower it, one past the
       head must be refused, and the rest follow. A failed record write two
       above a running job, with the record between them written ahead, must
       halt the queue at the failed position with ``Q_DROPPED`` at 3, and after
       the enable the next records must take that position. An abort with two
       jobs running and two descriptors left unfetched for want of ring room
       must give ``ABORTED`` records for the two, ``Q_ABORT_COUNT`` of 2 and
       ``Q_ABORT_FIRST`` at the first unfetched descriptor. The queues start
       these events 2, 6, 18 and 7 positions below the wrap, so every event
       crosses the wrap on at least one queue and lies within 20 positions of
       it on all. Every record's tag, status, ring index and address is
       compared with the testbench's reference, and ``Q_CPL_HEAD``,
       ``Q_DROPPED``, the interrupt line and the abort registers are read
       around each event. On the RTL from before ring distances were taken
       modulo 2^16, the case fails at the first doorbell across the wrap. The
       Verilator run reaches a line and a branch of ``hnl_job_queue_regs``
       that ``ctrl_jobs_verilator`` does not.
     - ``queue N: events from descriptor ...`` for each queue, and
       ``queue N: R records written, descriptor tail ...`` with R above
       65,536.
   * - No job at or above a failed record position starts after the failed
       response's cycle
     - ``ctrl_drop_mark``
     - An encode job's record write fails while a decode job one position
       above it waits at the head of its queue for a slot. Every slot is held
       not free, and core 0 is kept awake by a long job in slot 1. Slot 0 is
       let go in the failed response's own cycle, one cycle later and two
       cycles later, in three rounds. The decode job must not be dispatched,
       and the queue must halt at the failed position with ``Q_DROPPED`` at 2.
       Every dispatch of the job testbench, in ``ctrl`` as well, is checked
       against the same rule. The case is a known issue: a job picked in the
       failed response's own cycle writes its bounds in the next three cycles
       and is dispatched in the fourth.
     - ``slot freed N cycles after the failed response`` for N = 0, 1 and 2.
   * - ``Q_CTRL`` write in the cycle of a queue event (Requests that meet)
     - ``ctrl_jobs_races_sim``, a part of ``ctrl``
     - A ``Q_CTRL`` write is driven onto the register port so that it reaches
       the job manager at every offset from -6 to +6 cycles around ten kinds of
       event: a failed record write response, the head reaching a failed
       position, the last job above it leaving, a descriptor read error, the
       head passing the error record (enabled and disabled), the last job
       leaving an abort, the end of an abort, a descriptor read and a
       dispatch. Each run starts from a fresh reset. The answer and the
       registers read after it must show the write either before or after
       the event, never a mix, and both orders must appear in the window.
       The queue then runs one more job.
     - ``write first N, event first N, either N, mixed 0`` for each event.
   * - Enable after a failed record write while a dropped record's write or
       job is still outstanding
     - ``ctrl_jobs_late_sim``, a part of ``ctrl``
     - The write of record p+1 is on the bus when record p fails and is
       answered 100 to 300 cycles later, or a job above p is still running at
       the halt, or both. Software retries ``Q_CTRL`` ENABLE from the halt on.
       Every attempt before the last job has left must be refused with no
       effect, and the enable must be taken within 8 cycles after it. Six new
       jobs then run from p, and every record that ``Q_CPL_HEAD`` passes must
       be the new job's.
     - ``enable taken N cycles after the last job left, N attempts refused``
       and ``positions N to N shown with new records``.
   * - Reset inside a register write
     - ``ctrl_jobs_reset_sim``, a part of ``ctrl``
     - Resets of one and three cycles are swept over the cycles from the
       handshake of a ``Q_CTRL``, ``Q_DESC_BASE_LO`` or ``Q_IRQ_COUNT`` write
       to its response. After each, an access in the first cycle after the
       reset must be taken, every queue and global register must read its
       reset value, and no response or descriptor read may follow.
     - ``register 0xNN: N resets done``.

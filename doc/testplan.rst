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
the simulator counts no coverage. Top-level cases that run on their own because
they fail (``TOP_SOLO_CASES``) are left out too.

Cover points
~~~~~~~~~~~~

Cover points are covergroups and ``cover property`` statements in modules bound
into the design from ``dv/<unit>/*_cover.sv``. They read ports and registers of
the bound module and never drive it. The lists ``dv/ctrl/ctrl_cover.f``,
``dv/dma/dma_cover.f``, ``dv/core/core_cover.f`` and ``dv/top/top_cover.f`` add
them to the coverage builds only, so the tests themselves are built as before.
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
       job, a failed load.
   * - ``hnl_block_cover``
     - ``hnl_core_output``
     - ``block_status_cg``: every stop reason, one and eight sweeps, and each CRC
       length of finished target blocks.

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
  ``commit_race`` and ``profile_corners``.
- Cover points: ``commit_code_cg``, ``profile_commit_cg``.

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
waking a sleeping one, and completion in ring order with interrupt coalescing.

- Tests: ``ctrl`` (job testbench), top-level cases ``two_queues``,
  ``decode_default`` and ``power_waves``.
- Cover points: ``hnl_fetch_cover`` and ``hnl_dispatch_cover`` priority points,
  ``c_dispatch_wake``.

Queue full
~~~~~~~~~~

A descriptor ring holding all its entries, a doorbell past it, a completion ring
with no room, the per-queue limit of the completion buffer and a full entry
table.

- Tests: ``ctrl`` (job testbench), top-level cases ``two_queues`` and
  ``queue_limits``. The second fills a ring of four entries while fetching is
  off and rings past it, then holds all 32 entries with encode records that
  wait behind two long decode jobs, while a third queue has descriptors posted.
- Cover points: ``c_desc_ring_full``, ``c_doorbell_refused``,
  ``c_fetch_cpl_ring_full``, ``c_fetch_queue_cap``, ``c_fetch_entries_full``.

Errors, aborts and halts
~~~~~~~~~~~~~~~~~~~~~~~~

Bus errors on reads and writes, descriptor read errors, completion write errors,
bad descriptors, short buffers, empty profile slots, abort with jobs running
and with descriptors posted, and reset in traffic.

- Tests: ``ctrl`` (job testbench), ``dma``, ``core``, top-level cases
  ``job_errors``, ``abort``, ``abort_window``, ``desc_error_inflight``,
  ``reset_traffic``, ``reset_activity``, ``harq_retry``, ``et_verdict_abort``
  and ``bus_error_running``. The last stops two running decode jobs, one on an
  error in a status word write and one on an error in a HARQ store.
  ``c_core_bus_error_running_job`` is hit in the ``core`` test, whose job
  manager sends a bus-error stop in the middle of a window. No top-level case
  has yet been seen to send this stop to a busy slot.
- Cover points: ``job_status_cg``, ``hnl_queue_cover``, ``c_dispatch_flush``,
  ``c_core_abort_running_job``, ``c_core_bus_error_running_job``.

DMA
~~~

256-bit reads and writes at any byte address and length, splits at 4 KB and at
16 beats, write strobes, outstanding limits, bounds checks and error responses.

- Tests: ``dma``, ``fe``, top-level cases.
- Cover points: ``hnl_dma_cover``.

Encoder
~~~~~~~

Coupled source matrix, permutation, both component encoders with termination
and puncturing, at 16 information bits a cycle.

- Tests: ``enc``, top-level case ``encode_default``.
- Cover points: line and branch coverage of ``rtl/enc``.

Front end and HARQ
~~~~~~~~~~~~~~~~~~

Depuncturing, saturation on entry, HARQ combining and storing, and the loads
into the cores' stores.

- Tests: ``fe``, top-level cases ``harq_punctured``, ``harq_saturation`` and
  ``harq_retry``.
- Cover points: line and branch coverage of ``rtl/fe``.

Threshold engine and decoder core
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Bit-exact extrinsics of every call against the model, both slots interleaved,
the window schedule, noiseless codewords, zero-sum votes and CRC checks.

- Tests: ``engine``, ``engine_sim``, ``core``, top-level cases
  ``decode_default``, ``noiseless`` and ``votes_no_change``.
- Cover points: ``c_core_both_slots_busy``, ``c_core_load_error``.

Job changes
~~~~~~~~~~~

A slot takes its next job while the last one ends: the permutation copy into the
half that the running window does not read, the store rings continued from the old
job, the promotion at the old window's end, completions in dispatch order, aborts of
either job, a bus error on the next job's first read and a reset between the two.

- Tests: ``ctrl`` (next jobs behind running ones, and half copies in the profile
  testbench), top-level cases ``overlap_copy``, ``overlap_stops`` and
  ``overlap_reset``, ``make test-turnover`` and ``make test-turnover-short``.
- Cover points: ``c_core_next_job``, ``c_core_abort_next_job``,
  ``c_core_copy_beside_lower_call``. They are bound in every core but not yet in
  the coverage list, because ``make coverage`` has not run since they were added.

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
  ``profile_corners`` (eight sweeps with early termination off).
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
   * - ``top_turnover`` (``make test-turnover``)
     - 48 chains of 50 blocks, three on each slot, early termination off
     - Rate over the turnover interval, judged against 2.0 Gb/s of T bits,
       and where a slot's cycles go around a job change.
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

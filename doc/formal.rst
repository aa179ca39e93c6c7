Formal checks
=============

SymbiYosys proves the ordering rules of the job manager and of the DMA at
their own ports, with the environment free except for the protocol rules
listed below. Each property is also written as a concurrent assertion, bound
into the design in the top-level testbench, so that it runs in every
top-level test. ``make formal`` runs the proofs in parallel and prints one
line per proof with its result, whether it is unbounded or bounded (and then
its depth), its engine and its run time. A failed, undecided or timed-out
proof fails the target, unless it is listed in ``formal/known_issues.txt``
with its reason. CI runs ``make formal``.

Running the proofs
------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Command
     - What it does
   * - ``make formal``
     - Runs every proof, with ``FORMAL_JOBS`` (7) at a time and
       ``FORMAL_TIMEOUT`` (1,500 s) for each, or ``FORMAL_KNOWN_TIMEOUT`` (600 s) for a proof listed in ``formal/known_issues.txt``, and prints the summary.
   * - ``make formal FORMAL_TASKS=dma_wr_bounds``
     - Runs the named proofs only.

Each proof runs in ``build/formal/<proof>``. A failed proof leaves its
counterexample there as ``engine_0/trace.vcd``. The proof reader accepts
only assertions of one expression, so ``make formal`` first copies the RTL to
``build/formal/rtl`` without each module's closing assertion section. The
proof harnesses and their sby files are in ``formal/``.

Proofs
------

The harnesses follow one item chosen by the solver, which covers every item
because the choice is free: a client, a bounds table entry and a job picked
by free inputs at the moment they start.

.. list-table::
   :header-rows: 1
   :widths: 18 16 66

   * - Proof
     - Harness
     - Properties
   * - ``dma_rd_page``
     - ``hnl_dma_rd``
     - Every read burst is beat aligned, at most 16 beats long and inside one
       4 KB page.
   * - ``dma_rd_limit``
     - ``hnl_dma_rd``
     - At most 16 reads are open on the bus, counted from the address
       handshake to the last data beat.
   * - ``dma_rd_match``
     - ``hnl_dma_rd``
     - A client gets a last beat only for a request it made. The bursts of a
       followed request stay inside the request's beats, and its last beat
       comes after all of its bursts and their data.
   * - ``dma_wr_page``
     - ``hnl_dma_wr``
     - Every write burst is beat aligned, at most 16 beats long and inside
       one 4 KB page.
   * - ``dma_wr_limit``
     - ``hnl_dma_wr``
     - At most 8 writes are open on the bus, from the address handshake to
       the response.
   * - ``dma_wr_match``
     - ``hnl_dma_wr``
     - A client is answered only for a request it made. A followed request
       that is not refused is answered after all of its bursts have their
       responses, and it reports an error exactly when one of them did.
   * - ``dma_wr_bounds``
     - ``hnl_dma_wr``
     - A followed request is refused exactly when it leaves the bounds that
       were last written for its job and buffer, its bursts stay inside its
       own beats, and a refused request gets no burst.
   * - ``job_once``
     - ``hnl_job_mgr``
     - The record of a followed job is written at most once, names the job's
       own queue and ring index, and the job leaves the completion buffer
       either written and answered or dropped by a discarded fetch or a
       halted queue.
   * - ``job_order``
     - ``hnl_job_mgr``
     - A later job of the same queue is never written ahead of an earlier job
       that is still held.
   * - ``job_bound``
     - ``hnl_job_cpl_writer``
     - A finished job at the head of its queue, with room in its ring, has
       its record issued after at most 15 cycles of waiting: the queue's own
       previous record can hold the writer for three more cycles, and one
       record of each of the other three queues for four cycles each. The
       bound holds while the DMA takes each record at once and answers in
       the next cycle.

The DMA proofs take the read and the write engine on their own. The block
output multiplexer of ``hnl_dma`` and its one-cycle enable are outside them.
The bounds proofs follow bursts only to the address channel. The byte strobes
of the first and last beat, which keep a write inside a buffer that does not
start or end on a beat, are not proved. The job proofs keep the full job
manager, but software reaches only queues 0 and 1 and only decoder slots 0
and 1 and the encoder ever report free, so the rest of the design folds
away.

Depths
------

A bounded proof says nothing about traces longer than its depth, so each
depth must reach the events its properties check. A cover run of the write
harness reached a followed answer at step 14 (a refused request) and the
first burst grant at step 15, so the write proofs run to depth 24 or more,
and ``dma_wr_limit`` to 28 because nine bursts must be open before its
property can fail. The other depths come from counting the shortest path: a
read answer about ten cycles after its request, 17 reads about 19 cycles
after reset, the first completion record about 13 cycles after reset, the
second about four cycles later, and 16 waiting cycles for the bound. No cover
run checked those.

Environment rules
-----------------

The harnesses assume these rules and nothing else.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Rule
     - Reason
   * - Read data and write responses come only for an ID with a burst open
     - AXI4 answers only bursts that were issued.
   * - A request asks for at least one byte, and its last byte is below 2^40
     - The clients never ask for zero bytes, and buffers lie in the 40-bit
       address space (see the descriptor in the interface specification).
   * - A bounds entry is not rewritten while a followed write names it
     - The job manager writes a job's bounds before dispatch, and a
       completion ring's only while its queue is disabled and idle.
   * - A descriptor arrives as two full beats, only for a read the DMA took
     - The DMA returns each client's data in request order, in beats of
       32 bytes.
   * - A completion write is answered only after the DMA took its record
     - The DMA answers a write after its data.
   * - A unit reports done only for a job it was dispatched, the oldest first
       when a decoder slot holds two, and holds the report until it is taken
     - The decoder slots and the encoder follow the valid and ready
       handshake, and a slot completes its jobs in dispatch order.
   * - A waiting head job, its queue's write pointer, tail and size stay as
       they are (``job_bound`` only)
     - The job manager changes them only by writing the record, and an
       acknowledgement only adds room.

Where no property reads a signal and it steers nothing, the sby files cut it
free to keep the proofs small: the job counts, tags, the first descriptor
beat and the interrupt timers of the job manager, and the bounds table in the
DMA proofs other than ``dma_wr_bounds``. A free signal can only add
behaviour, so a proof that passes with it also passes without the cut.

Deliberate test bugs
--------------------

These faults were applied to copies of the RTL by hand, never to the
product, to see that the proofs fail on them.

.. list-table::
   :header-rows: 1
   :widths: 32 38 30

   * - Copy of
     - Fault
     - Result
   * - ``hnl_job_cpl_writer.sv``
     - ``last_queue_r`` keeps its value, so the pick is a fixed priority
     - ``job_bound`` fails at step 18
   * - ``hnl_dma_wr_client.sv``
     - A response drops the error of its last burst
     - ``dma_wr_match`` fails at step 20 (``p_write_answer_error``). At
       depth 20 it had passed, because the answer came too late, which is
       why the write proofs run deeper

Simulation
----------

``dv/top/hnl_order_checks.sv`` binds ``hnl_order_job_checks`` into
``hnl_job_mgr`` and ``hnl_order_dma_checks`` into ``hnl_dma``. They follow
every job and every request rather than one, with the same rules as the
proofs, and check the DMA at the engine's four write clients. The bound is
counted only in cycles in which the completion port is not stalled and fewer
than four records are open, which matches the prompt DMA of the proof. The
checks run in every case of ``make test TESTS=top`` and ``top_verilator``.
At the end of a run each reports how much it followed: over the cases of
``make test TESTS=top`` that was 112 completion records, 1,782 bursts and
1,306 client answers, with no assertion failing.

Results
-------

Measured by ``make formal FORMAL_JOBS=5 FORMAL_TIMEOUT=1500`` on a shared
machine of eight cores whose load average stayed between 50 and 70, so the
run times are far longer than on an idle machine. A second run, ``make formal
FORMAL_JOBS=8 FORMAL_TIMEOUT=660`` at a load average near 50, passed
``dma_rd_page``, ``dma_wr_page``, ``dma_wr_match`` and ``job_bound`` and timed
out on the other six, which then fail ``make formal``. The default limit is
therefore 1,500 s. In a later run of ``make ci`` on a lightly loaded machine
``dma_rd_match`` passed in 418 s and the eight proofs that pass took from 12 to
418 s, but it stays listed until it passes under load too.

``job_once`` and ``job_order`` ran again with two jobs per decoder slot in their
harness (``make build/formal/job_once.seconds build/formal/job_order.seconds
FORMAL_TIMEOUT=7000``), at lowered priority on the shared machine at a load average
near 40. They passed in 6,107 s and 6,527 s, of which 625 s and 947 s were the
proof engine and the rest the reading of the design. A first run with the default
limit of 1,500 s timed out while the design was still being read. The table gives
the earlier run.

.. list-table::
   :header-rows: 1
   :widths: 22 14 22 20 22

   * - Proof
     - Result
     - Reach
     - Engine
     - Run time
   * - ``dma_rd_page``
     - pass
     - unbounded
     - abc pdr
     - 68 s
   * - ``dma_rd_limit``
     - pass
     - depth 20
     - abc bmc3
     - 1,056 s
   * - ``dma_rd_match``
     - known issue, time-out
     - depth 10 not reached
     - abc bmc3
     - 1,500 s
   * - ``dma_wr_page``
     - pass
     - depth 24
     - abc bmc3
     - 355 s
   * - ``dma_wr_limit``
     - pass
     - depth 28
     - abc bmc3
     - 1,248 s
   * - ``dma_wr_match``
     - pass
     - depth 24
     - abc bmc3
     - 479 s
   * - ``dma_wr_bounds``
     - known issue, time-out
     - depth 24 not reached
     - smtbmc bitwuzla
     - 1,501 s
   * - ``job_once``
     - pass
     - depth 18
     - abc bmc3
     - 1,342 s
   * - ``job_order``
     - pass
     - depth 20
     - abc bmc3
     - 1,323 s
   * - ``job_bound``
     - pass
     - depth 24
     - abc bmc3
     - 125 s

Only ``dma_rd_page`` is unbounded. The two time-outs are listed in
``formal/known_issues.txt``, so ``dma_rd_match`` and ``dma_wr_bounds`` prove
nothing yet, and the simulation checks are the only check of the followed
read and of the write bounds.

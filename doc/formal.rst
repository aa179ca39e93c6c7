Formal checks
=============

SymbiYosys proves the ordering rules of the job manager and of the DMA at
their own ports, with the environment free except for the protocol rules
listed below. Each property is also written as a concurrent assertion, bound
into the design in the top-level testbench, so that it runs in every
top-level test. Thirteen of the sixteen DMA and job proofs are unbounded: they
run by k-induction and hold for traces of any length. ``dma_wr_match`` is
bounded, and the induction steps of ``job_once``, ``job_order`` and
``job_drop`` have not decided yet (see Results).
``make formal`` runs the proofs and prints one
line per proof with its result, whether it is unbounded or bounded (and then
its depth), its engine and its run time. A failed, undecided or timed-out
proof fails the target. A proof listed in ``formal/known_issues.txt`` with
its reason may time out or end undecided, but only once its base case, or
its run if it is bounded, has reached the depth that the list gives, and a
counterexample, an error or a missing run still fails it (see Listed proofs
in CI). CI runs ``make formal``.

Running the proofs
------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Command
     - What it does
   * - ``make formal``
     - Runs every proof, ``FORMAL_JOBS`` at a time (``JOBS`` unless set),
       with a limit of ``FORMAL_TIMEOUT`` (900 s) for each, or of
       ``FORMAL_KNOWN_TIMEOUT`` (180 s) for a proof listed in
       ``formal/known_issues.txt``, and prints the summary.
   * - ``make formal FORMAL_TASKS=dma_wr_strobe``
     - Runs the named proofs only.
   * - ``make formal-cover``
     - Runs the cover runs: the one that shows the bounded proof's depth
       reaching the events it checks, and the job manager's failed write,
       drop and re-enable (see Cover of a failed write). It is not part of
       CI.
   * - ``make formal-small``
     - Runs ``job_once`` and ``job_order`` on copies of the packages with
       smaller sizes (see Sizes). It is not part of CI.
   * - ``make formal-fault``
     - Runs the bounded runs on copies of the write client and of the job
       manager, each with a deliberate fault (see below). It passes when
       every run finds its fault, and it is not part of CI.

Each proof runs in ``build/formal/<proof>``, or under the folder that you
give as ``FORMAL_DIR``, so that two runs in one checkout do not share files
(for example ``make formal FORMAL_DIR=build/mine``). A failed proof leaves its
counterexample there as ``engine_0/trace.vcd``, or ``engine_0/trace_induct.vcd``
when the induction step failed. The proof reader accepts only assertions of
one expression, so ``make formal`` first copies the RTL to
``build/formal/rtl`` without each module's closing assertion section, and
writes the package copies of the small tasks and the faulty copies beside it.
The proof harnesses and their sby files are in ``formal/``.

Proofs
------

The harnesses follow one item chosen by the solver, which covers every item
because the choice is free: a client, a bounds table entry, a job and a
realigner's descriptor picked by free inputs at the moment they start. The
read and write engine harnesses take their reset, the request rules, the
counts of open requests and open bursts, and the followed request's beats
from one shared module, ``hnl_fv_dma_track``. The package beside it in
``formal/hnl_fv_dma_track.sv`` (``hnl_fv_dma_pkg``) holds the page rule of a
burst and the beats that an ID has waiting in the address buffer, which both
harnesses use.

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
     - A client gets a last beat only for a request it made, and a followed
       request's last beat comes after bursts over all of its beats and
       after all of their data.
   * - ``dma_rd_inside``
     - ``hnl_dma_rd``
     - The bursts of a followed read stay inside the request's beats.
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
   * - ``dma_wr_room``
     - ``hnl_dma_wr``
     - A bus response never arrives at a write client whose response queue
       is full, where it would be lost.
   * - ``dma_wr_bounds``
     - ``hnl_dma_wr``
     - A followed request is refused exactly when it leaves the bounds that
       were last written for its job and buffer, its bursts stay inside its
       own beats, and a refused request gets no burst.
   * - ``dma_wr_strobe``
     - ``hnl_dma_wr``
     - The first write beat of a followed request that is not refused
       strobes no byte below the request's first byte, and its last beat no
       byte from the request's end on. These are the beats that keep a write
       inside a buffer that does not start or end on a beat. The write
       clients' realigners are cut out and replaced by the rules that
       ``dma_wr_realign`` proves (see Proofs in two parts).
   * - ``dma_wr_realign``
     - ``hnl_dma_realign``
     - Every bus beat of a followed descriptor strobes exactly the request's
       bytes in that beat, from its first byte in the first beat to its end
       in the last and every byte of the beats between. A beat comes out
       only while one is owed, and none is owed while the realigner is idle.
   * - ``job_once``
     - ``hnl_job_mgr``
     - The record of a followed job is written at most once, names the job's
       own queue and ring index, and goes to the job's own position (base +
       (position mod 2^S) · 32) with that position inside the room that
       software has acknowledged. The job leaves the completion buffer either
       written and answered or dropped by a discarded fetch or a failed
       position. The written flag of its position is set once, by its own
       OKAY response, the head passes the position only after that response,
       and the head moves on in the cycle after the flag at the head is set.
   * - ``job_order``
     - ``hnl_job_mgr``
     - The head shows a later job of the same queue only after it has passed
       the earlier one, so every record shows once and in ring order.
   * - ``job_drop``
     - ``hnl_job_mgr``
     - From the cycle after a failed record write response, no job of the
       queue at or above the lowest failed position starts, that is, none is
       picked for dispatch. The rule says nothing of a job picked before the
       response. The harness keeps the lowest failed position of each queue
       from the responses itself.
   * - ``job_bound``
     - ``hnl_job_cpl_writer``
     - While a job that has ended waits, with its record kept, and the writer
       is idle with fewer than four writes open, the writer issues a record
       or frees a dropped one within 3 cycles: the two registered stages of
       its pick and the check that the pick is still an ended job. The bound
       holds while the DMA takes each record at once and answers in the next
       cycle.
   * - ``job_reserve``
     - ``hnl_job_fetch``
     - The free completion entries always cover what the four queues lack of
       their reserves of 4 (``p_reserve_kept``), so every queue that holds
       fewer than 4 entries finds a free one (``p_reserve_entry``). The proof
       covers the registered entry check of the fetch, which a grant reads a
       cycle late.

The DMA proofs take the read and the write engine on their own. The block
output multiplexer of ``hnl_dma`` and its one-cycle enable are outside them.
The bounds proofs follow bursts only to the address channel, and the strobe
proof follows a request's beats from its client's realigner through the beat
buffer to the write data channel. The realigner proof takes one realigner as
a write client instantiates it, with no input error. The job proofs keep the
full job manager with one core, so two decoder slots, each of which can hold
a running job and a next one, and the encoder. Software reaches only queues
0 and 1, so the rest of the design folds away. ``job_reserve`` takes the
fetch block alone, with all four queues and every field of their state free.
Its harness keeps the held count of each queue as the job manager does, up at
a grant and down at a free, and gives the block as many free entries as the
counts leave.

Sizes
-----

The job proofs run at the design's own sizes: 32 completion entries, four
queues of which software reaches two, 128 written flags per queue, 16-bit
ring indices and completion rings of up to 2^15 records. The packages set
these as constants, and the job manager takes no parameter for them. To run
the proofs at smaller sizes without a change to the RTL,
``formal/small_package.py`` copies ``hnl_pkg`` and ``hnl_ctrl_pkg`` with
other values, and the ``_small`` tasks read the copies in place of the
packages. ``FORMAL_SMALL_SIZES`` sets the values.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Constant
     - Design
     - Small copy
   * - ``CPL_ENTRIES`` (``JOB_ID_W``)
     - 32 (5)
     - 16 (4)
   * - ``CPL_FLAGS`` (``CPL_FLAG_W``)
     - 128 (7)
     - 16 (4)
   * - ``RING_IDX_W``
     - 16
     - 8

A queue holds at most ``CPL_QUEUE_CAP`` entries (20 in the design, 4 in the
small copy), fewer than its written flags, so the flags never fill at either
size. With the
8-bit index the harness assumes that software sets no completion ring above
2^7 records (see Environment rules). A proof of the small copy is a proof of
the same harness on a scaled design, not of the design itself. Note that an
induction step starts from any state that meets the invariants, so it covers
states across the index wrap at both widths, while a trace from reset
reaches the wrap only at the narrow width, after 256 positions.

Induction
---------

A proof by induction shows that the properties hold in the first cycles after
reset and that, from any two cycles in a row in which they hold, they hold in
the next. The properties alone are not strong enough for the second step,
because the solver may start from a state that no trace reaches. Each
harness therefore states invariants (the ``a_inv_`` assertions) that tie its
counts to the design's FIFOs, pointers and registers, and the solver proves
them together with the properties. An invariant is proved like any
property, so a wrong one fails the proof rather than hiding a fault. The job
harness, for example, finds every job of a followed entry in exactly one
place that matches the entry's state: the fetch returns, a staging FIFO, a
decoder slot's running or next job, the encoder, or the completion writer.
It also states that every entry with a record position lies between its
queue's head and next position, that no two such entries share a position,
that no written flag is set at the position of an entry still held, and that
a set flag lies between the head and the next position.

The job harness takes every distance between two ring indices modulo 2^16,
the width of a ring index. Note that a size cast such as
``RING_ROOM_W'(alloc - tail)`` widens the subtraction to 17 bits before it
truncates, so it is not a distance once the index has wrapped. An induction
step can start from a state in which the head lies ahead of the next position
and still meet an invariant written with such a cast, which is why the job
proofs first failed on ``a_inv_tail`` and ``a_inv_flags``. The harness also
bounds the used room of each completion ring (from the tail to the next
position, plus the descriptor reads in flight) by 2^15 records, the largest
ring, and by the queue's own ring while a read is in flight, because the
ring size can change only while the queue is idle. A followed job that waits
for the head stays on one of the queues that software reaches.

Each reached queue's ring mask must be the mask of its size register, and its
ring base must be aligned to a record, because the base register drops the
five low bits of a write. Without the second invariant, the induction step
started from a base with low bits set (0xbbb7f06a30). The registered next
address keeps those bits, but an entry keeps its address from bit 5 up, so
``a_inv_entry_address`` failed as soon as the entry took its position.
``job_drop`` adds that every entry with a position at or above its queue's
lowest failed position carries the drop mark (``a_inv_drop_mark``), and that
the harness's own failed positions are those of the queue registers
(``a_inv_failed``). The completion writer's round-robin ranks are left free,
because they only order the queues' records against each other, which no
job property reads.

The reserve harness needs one invariant per queue (``a_inv_room``): while no
descriptor request is held, a queue whose registered room is set still fits a
fetch on the present counts. A grant sets the held request, so no grant
follows in the next cycle, and the only other change to a count is a free,
which never makes a fetch fit less.

A concurrent assertion reaches the solver through a flip-flop that samples
its expression, so it is checked a cycle late. The job proofs therefore run
the induction at depth 2, which is a one-cycle step of the design's state.

Cover of a failed write
-----------------------

The job proofs' induction says nothing if their assumptions rule out the
cases that matter. The cover run ``job_cover`` takes the job harness, with
its assumptions and cuts, and looks for a trace from reset that reaches
three events in turn:

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - Cover
     - Event
     - Step reached
   * - ``c_failed_write``
     - A record write is answered with an error
     - 15
   * - ``c_dropped``
     - After it, the writer frees an entry that carries the drop mark
       without writing its record
     - 17
   * - ``c_enabled_again``
     - After the drop, software enables the failed queue again, which
       clears its written flags
     - 18

The run uses the small copy of the packages (see Sizes). A run at the
design's sizes had not reached the drop after 20 minutes, so it was stopped. Steps count from the
reset cycle, and the harness's cuts let the descriptor ring registers take
any value, so the trace need not write a doorbell.

Proofs in two parts
-------------------

The write strobes are proved in two parts, because the induction step of
the write engine with its four realigners did not decide within the limit.
``dma_wr_realign`` proves one realigner in a harness of its own
(``hnl_fv_realign``), with the descriptors it takes limited to those that a
write client makes from a request. ``dma_wr_strobe`` then proves the write
engine with the realigners cut out. The sby file leaves every output of each
write client's realigner free, and the harness assumes the realigner's
proved rules on the outputs of the followed client's realigner.

Both harnesses take these rules from one module, ``hnl_fv_realign_rules``,
so that the rules that one proof assumes are the same text that the other
asserts. The define ``HNL_FV_REALIGN_CUT`` only swaps ``assert`` and
``assume``. The module takes the descriptor rule and the strobes of a beat
from the package ``hnl_realign_rules_pkg`` in
``dv/common/hnl_realign_rules_pkg.svh``, which the simulation checks of the
write clients include too (see Simulation).

.. list-table::
   :header-rows: 1
   :widths: 22 46 16 16

   * - Rule
     - Meaning
     - ``dma_wr_realign``
     - ``dma_wr_strobe``
   * - ``a_realign_meta``
     - A descriptor is one that a write client makes from a request of 1 to
       2^24 - 1 bytes, or from a refused one
     - assumed
     - asserted
   * - ``p_realign_strobes``
     - Every bus beat of a followed descriptor strobes exactly the request's
       bytes in that beat
     - asserted
     - assumed
   * - ``p_realign_owed``
     - A beat comes out only while the descriptors taken still owe one
     - asserted
     - assumed
   * - ``p_realign_idle``
     - No beat is owed while the realigner reports idle
     - asserted
     - assumed

The module follows one descriptor, picked by a free input in the realigner's
proof and by the strobe harness in the cycle that the realigner takes the
followed request's descriptor. It counts the bus beats owed, which are the
descriptor's beats plus one where its last beat needs a flush, and none for
a refused request. It also counts the beats ahead of the followed descriptor,
so that it knows the index of every beat of it that comes out.

The split is sound because each rule reads only registers of the realigner,
of the client and of the rules module, and because the free inputs of the
proof that assumes a rule can meet it in every cycle (no descriptor offered,
no beat out, not idle). A trace of the whole design that breaks a rule for
the first time in some cycle would then also be a trace of the proof that
asserts the rule, with its assumptions met up to that cycle, and that proof
would fail.

The realigner's invariants describe each of its stages (the output register,
a pending flush, the rotated beat and the descriptor being read in) by the
bus beats it still owes and by its place in the output order, and tie a
stage that holds a beat of the followed descriptor to that beat's index. The
strobe harness finds the followed request's descriptor first in its client's
queue until the realigner takes it, and from then on its beats first among
those owed. It reads the beat buffer's RAM only where the request's first and
last beats lie.

Proofs that are not unbounded
-----------------------------

``dma_wr_match`` stays bounded at depth 24, which says nothing about longer
traces, so it is listed in ``formal/known_issues.txt`` with its reason. Its
cover run (``make formal-cover``) shows that the depth reaches the answers
that the properties check: a followed request is refused and answered at
step 14, answered with a bus error at step 20 and answered after two bursts
at step 21. The cover run was repeated on the present tree and reached the
three at the same steps.

A write client queues the bus responses (``u_b_fifo``) behind its queue of
expected responses (``u_pending_fifo``, 16 entries), and a refused request
takes one entry in the second queue but none in the first. While the
refused requests ahead are answered, one a cycle, responses of later bursts
pile up. The response queue used to hold eight entries, the number of
writes open on the bus, so a ninth response could arrive at a full queue
and be lost. The queue now holds as many entries as the queue of expected
responses. ``dma_wr_room`` proves by induction that a response always finds
room, with an invariant that counts, for the followed client, the bursts in
the address buffer, the bursts open on the bus, the registered response and
the queued responses, and finds them equal to the expected responses that
are not refusals.

The same property also runs on a copy of the client with the old depth
(``make formal-fault``), to show the overflow. By reasoning the shortest
trace has about 110 steps: an accepted request of two bursts whose responses
are held back, seven refused requests, and five accepted requests of two
bursts each, since a client's requests are checked one at a time in about
seven cycles each. The responses then arrive one a cycle while the seven
refusals are answered, and the ninth finds the queue full. To reach that
depth the run is steered to exactly this stimulus on the first client, with
the address and data channels always ready. It is a bounded run to depth
130 that checks from step 88 on, and it had not decided after 40 minutes, so
no trace of the overflow has been produced yet.

An unbounded ``dma_wr_match`` needs further invariants that follow the
followed request's bursts, responses and error bits through its client's
response path up to its answer. They are not written yet.

Environment rules
-----------------

The proofs assume these rules and nothing else. Only the fault run adds the
steering described above.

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
   * - Software sets no completion ring above 2^(W-1) records, for a ring
       index of W bits (job proofs)
     - The size field stops at 15, so this always holds at the 16-bit index.
       It keeps the small copy's ring sizes inside its 8-bit index.
   * - The writer frees up to two entries a cycle, and only entries that a
       queue holds (``job_reserve`` only)
     - The job manager frees an entry when its record is dropped or its write
       is answered, and an entry in use is never free.
   * - An ended job stays ended, with its queue and position, until the
       writer issues or frees it, and its drop mark can only rise
       (``job_bound`` only)
     - The job manager moves a done entry only on the writer's issue or
       free, and marks it dropped when its queue fails below it.
   * - A realigner gets only descriptors that a write client makes from a
       request (``dma_wr_realign`` only)
     - ``dma_wr_strobe`` proves that every write client files only such
       descriptors.
   * - The write clients' realigners, cut out, follow the realigner's rules
       (``dma_wr_strobe`` only)
     - ``dma_wr_realign`` proves the rules on the realigner as a write
       client instantiates it.

Where no property reads a signal and it steers nothing, the sby files cut it
free to keep the proofs small: the job counts, tags, the first descriptor
beat, the descriptor ring registers and the interrupt timers of the job
manager, and the bounds table in the
DMA proofs other than ``dma_wr_bounds``. A free signal can only add
behaviour, so a proof that passes with it also passes without the cut.

Deliberate test bugs
--------------------

These faults are applied to copies of the RTL, never to the product, to see
that the proofs fail on them. The second and third are made by
``formal/old_response_queue.py`` and ``formal/late_drop_mark.py`` in
``build/formal/fault`` whenever the proofs run, and ``make formal-fault``
runs them. The third runs on the small copy of the packages, as a bounded
run of the ``job_drop`` harness to depth 20 with its invariants removed, so
that its failure is a trace from reset of the drop rule itself. The others
were applied by hand, and the last two were run as bounded runs of their
proof's harness.

.. list-table::
   :header-rows: 1
   :widths: 32 38 30

   * - Copy of
     - Fault
     - Result
   * - ``hnl_dma_wr_client.sv``
     - A response drops the error of its last burst
     - ``dma_wr_match`` fails at step 20 (``p_write_answer_error``). At
       depth 20 it had passed, because the answer came too late, which is
       why the write proofs run deeper
   * - ``hnl_dma_wr_client.sv``
     - The bus response queue holds 8 entries (``AXI_MAX_WRITES``), as it
       did before it was resized
     - ``dma_wr_room_fault`` undecided after 40 minutes at depth 130, so
       not yet shown
   * - ``hnl_job_mgr.sv``
     - The drop mark comes from the queue's registered failed position
       only, a cycle after the failed answer, as it did before the fix
     - ``job_drop_fault`` fails at step 17 (``p_drop_not_started``). The
       error answer for position 0 of queue 1 comes two steps earlier, and a
       job of that queue at a higher position starts in the next cycle, which
       the assertion reports a cycle later
   * - ``hnl_dma_realign.sv``
     - A rotated last beat marks the output last even when its request
       still needs a flush beat
     - ``dma_wr_realign`` fails at step 5 (``p_realign_strobes``). The
       DMA testbench's write strobe checks fail on it too
       (``a_realign_strobes``, ``a_w_strobes``)
   * - ``hnl_dma_wr_client.sv``
     - A first beat strobes from lane 0, whatever its start lane
     - ``dma_wr_strobe`` fails at step 13, where the first beat's byte run
       enters the beat buffer (``a_inv_beat_ram_first``)

The first two runs were made with the bounded proofs of an earlier RTL, and
have not been repeated on the induction proofs.

Simulation
----------

``dv/top/hnl_order_checks.sv`` binds ``hnl_order_job_checks`` into
``hnl_job_mgr`` and ``hnl_order_dma_checks`` into ``hnl_dma``. They follow
every job and every request rather than one, with the same rules as the
proofs, and check the DMA at the engine's four write clients. The job checks
keep their own copy of the answered positions of each queue, so the head
(``a_shown_after_okay``, ``a_head_bound``) and the flags (``a_answer_once``)
are checked against the bus responses rather than against the design's
flags. The writer's bound (``a_writer_progress``) is counted only in cycles
in which the writer is idle with fewer than four records open, which matches
the prompt DMA of the proof. The RTL carries the same rules as assertions at
the end of each module (``a_set_once`` in ``hnl_job_cpl_flags``,
``a_write_own_position`` in ``hnl_job_cpl_writer``, ``a_head_steps_once`` in
``hnl_job_queue_regs``), which also run in the job manager's own testbench. The
checks run in every case of ``make test TESTS=top`` and ``top_verilator``.
At the end of a run each reports how much it followed. Over the cases of
``make test TESTS=top`` (the 33 cases of ``TOP_CASES``) the checks of the
earlier job manager, whose records were written in ring order, followed 905
completion records, 13,924 bursts and 9,825 client answers, with no assertion
failing. The job checks of the present design have run only in the one-core
cases listed with the job manager's results in the README, and not yet over
the whole of ``make test TESTS=top``.

``dv/dma/hnl_wr_strobe_checks.sv`` binds ``hnl_wr_strobe_checks`` into every
write client. It follows every descriptor through the realigner rather than
one, and checks the four realigner rules on every beat (``a_realign_meta``,
``a_realign_strobes``, ``a_realign_owed`` and ``a_realign_idle``). The
descriptor rule and the expected strobes of a realigned beat are the
functions of ``hnl_realign_rules_pkg`` that the proofs use, so the two cannot
drift apart. It also follows every accepted request to the client's W port
and checks that every beat strobes exactly its request's bytes in that beat
(``a_w_strobes``), which covers ``p_write_first_strobes`` and
``p_write_last_strobes`` up to the engine's W buffer. Its expected strobes
come from the request's address and length. The checks run in every part of
``make test TESTS=dma`` and in the top-level tests. A netlist run leaves
them out, because a netlist keeps no write client to bind them into. Over
the three parts of ``make test TESTS=dma`` they checked 18,856 realigned
beats and 18,684 W beats, and over the cases of ``make test TESTS=top``
12,129 realigned beats and 12,128 W beats, with no assertion failing.


Results
-------

The DMA figures come from one run of ``make formal JOBS=2`` on the tree
before the completion records moved to their own positions, on a shared
machine of eight cores whose load average stayed between 10 and 19, with
simulation builds running beside it. The run took about 950 s of wall time
and printed 14 passed, 0 failed and 0 known issues. The DMA RTL has not
changed since. The bounded
``dma_wr_match`` counts as passed because it is listed with its reason. The
processor time is the elapsed process time that sby reports, and the wall
time is the one that ``make formal`` prints.

.. list-table::
   :header-rows: 1
   :widths: 20 10 16 18 18 18

   * - Proof
     - Result
     - Reach
     - Engine
     - Processor time
     - Wall time
   * - ``dma_rd_page``
     - pass
     - unbounded
     - smtbmc yices
     - 4 s
     - 9 s
   * - ``dma_rd_limit``
     - pass
     - unbounded
     - smtbmc yices
     - 4 s
     - 9 s
   * - ``dma_rd_match``
     - pass
     - unbounded
     - smtbmc bitwuzla
     - 208 s
     - 451 s
   * - ``dma_rd_inside``
     - pass
     - unbounded
     - smtbmc bitwuzla
     - 159 s
     - 337 s
   * - ``dma_wr_page``
     - pass
     - unbounded
     - smtbmc bitwuzla
     - 9 s
     - 26 s
   * - ``dma_wr_limit``
     - pass
     - unbounded
     - smtbmc bitwuzla
     - 11 s
     - 28 s
   * - ``dma_wr_match``
     - pass, listed
     - depth 24
     - abc bmc3
     - 63 s
     - 136 s
   * - ``dma_wr_room``
     - pass
     - unbounded
     - smtbmc bitwuzla
     - 16 s
     - 40 s
   * - ``dma_wr_bounds``
     - pass
     - unbounded
     - smtbmc bitwuzla
     - 205 s
     - 325 s
   * - ``dma_wr_strobe``
     - pass
     - unbounded
     - smtbmc bitwuzla
     - 186 s
     - 279 s
   * - ``dma_wr_realign``
     - pass
     - unbounded
     - smtbmc bitwuzla
     - 11 s
     - 13 s
   * - ``job_once``
     - undecided, listed
     - depth 2 (base case)
     - smtbmc bitwuzla
     - stopped
     - 30 min
   * - ``job_order``
     - undecided, listed
     - depth 2 (base case)
     - smtbmc bitwuzla
     - stopped
     - 22 min
   * - ``job_drop``
     - timed out, listed
     - none
     - smtbmc bitwuzla
     - none
     - 601 s
   * - ``job_bound``
     - pass
     - unbounded
     - smtbmc yices
     - 146 s
     - 364 s
   * - ``job_reserve``
     - pass
     - unbounded
     - smtbmc yices
     - 9 s
     - 10 s

The job rows come from runs of the job proofs alone (``make
build/formal/job_once.seconds`` and the like, with a longer limit), at a load
average between 18 and 26, with other work running beside them. Each run of
a listed proof was stopped by hand once its solver had gone on for the time
given below. The ``job_once`` and ``job_order`` runs at the design's sizes
were made on the tree just before the drop mark fix, the small runs on the
tree with it, and the other job runs on the present tree, where
``job_bound`` proved its bound by induction. ``job_reserve`` comes from a run
of the five job proofs of ``make formal`` on the present tree, three at a
time on a lightly loaded machine. In that run ``job_bound`` passed again in
69 s, and the base cases of ``job_once`` and ``job_order`` passed before the
listed limit stopped them.

``job_once`` and ``job_order`` need about 6 minutes of elaboration at that
load (200 s of processor time) before the solver starts. Their base cases
pass at depth 2. Their induction steps no longer stop on
``a_inv_entry_address``, which the base alignment closed (see Induction), but
they did not decide: ``job_once`` was stopped after 20 minutes of solver time
and ``job_order`` after 11. At the small sizes (``make formal-small``) the
elaboration takes about a minute and the base case 6 s, but the induction
step of ``job_once_small`` did not decide within 17 minutes with bitwuzla,
11 minutes with yices or 9 minutes with ``abc pdr``.

To see where the induction is hard, the small runs were repeated with the
``a_inv_`` invariants turned into assumptions (``chformal -assert2assume``),
all of them or all but one group. With every invariant assumed, the
properties of ``job_once`` closed by induction in about a minute, so the
properties follow from the invariants. With only the entry invariants
(``g_entry_check``) or only the per-queue invariants (``g_fifo_check``)
asserted, the step had not decided when it was stopped after 6 and 4
minutes, nor had the drop mark invariant of ``job_drop`` after 10 minutes.
A single invariant asserted with the rest assumed (``a_inv_entry_address``,
``a_inv_distinct`` or ``a_inv_entry_room``) had not decided after 9 minutes
either, although the properties close in one minute in the same setting.
What is left is the induction of the invariants themselves, so the three
proofs stay listed in ``formal/known_issues.txt``. In CI the listed limit of
180 s ends each of them in elaboration, in its base case or early in its
induction step (see Listed proofs in CI).

``job_drop`` reached a 600 s limit in elaboration. The optimization loop of
``prep`` had run 24 rounds without settling, where ``job_once`` settles
after 9, and the cover harness at the design's sizes behaved the same way.
``job_drop`` has therefore not yet reached its base case at the design's
sizes.

The processor times of the fourteen proofs in the earlier full run added up to 1,095 s, and
``make formal JOBS=2`` took about 950 s of wall time. Every proof stayed
inside its own limit of 900 s: the longest, ``dma_rd_match``, took 451 s of
wall time under that load. The two parts of the strobe proof took 13 s and
279 s. Before the split, ``dma_wr_strobe`` had not decided its induction
step at a 600 s limit. With the realigner cut out but
the beat buffer's RAM still checked at every entry, it had not decided after
900 s, on the same machine at a load average near 18.

The cover run of ``make formal-cover`` on the same tree reached all three of
its cover statements at depth 24 (steps 14, 20 and 21) in 432 s of processor
time and 432 s of wall time, at a load average between 4 and 8. The bounded
``dma_wr_match`` took 63 s of processor time in the run above.

On the present tree ``job_cover`` reached its three cover statements at steps
15, 17 and 18, and ``job_drop_fault`` failed as it must at step 17, at a load
average of 9 to 13 (``make formal-cover`` and ``make formal-fault``).

Listed proofs in CI
~~~~~~~~~~~~~~~~~~~

Sby stops each proof at its limit with the status ``TIMEOUT``, and the
summary reads from the proof's log how deep its base case, or its bounded
run, got. That is the step that smtbmc was checking when it stopped, or the
number of frames that ``abc bmc3`` finished. A limit that falls in
elaboration makes sby stop on an exception and write no status, so the
summary takes sby's own log line of the time-out instead.

``formal/known_issues.txt`` gives each listed proof the depth that it must
reach within the listed limit of 180 s. A listed proof that reaches it and
then times out or ends undecided counts as a known issue. It fails on a
counterexample, an error, a missing work folder or status, or a depth short
of its figure, and the summary fails on a line of the list that has no proof
name, depth and reason. A listed bounded proof that passes counts as passed,
and a listed induction proof that passes is reported, so that you can take it
off the list.

.. list-table::
   :header-rows: 1
   :widths: 20 18 14 48

   * - Proof
     - Stated depth
     - Listed depth
     - Reached within 180 s
   * - ``dma_wr_match``
     - 24, bounded
     - 24
     - 24, after 31 to 122 s
   * - ``job_once``
     - 2, base case
     - 0
     - 2 after 130 to 160 s at a load average below about 10. None at a
       higher load, where elaboration took 157 s or more
   * - ``job_order``
     - 2, base case
     - 0
     - 2 after 135 to 164 s at a load average below about 10. None at a
       higher load, where elaboration took 149 s or more
   * - ``job_drop``
     - 2, base case
     - 0
     - none, because elaboration did not finish
   * - ``stream_progress``
     - 26, base case
     - 8
     - 11 to 17, depending on the load, and 8 after 41 s in a ``make ci`` run
       beside two layouts

The listed depths of the three job proofs and of ``stream_progress`` are
misses against their stated depths. They give what is reached under load,
so that the check holds in CI. Note that the job proofs' base case at depth
2, which the job rows above give, is reached within the limit only at a
light load. The figures come from four runs on the present tree, on the
shared machine of eight cores. Two ran the five listed proofs alone (``make
formal FORMAL_TASKS="dma_wr_match job_once job_order job_drop
stream_progress" JOBS=5``), at a load average that rose from 0 to 7 and at
one that rose from 7 to 20. Two ran ``make formal JOBS=4``, at a load
average that fell from 22 to 7 and at one that fell from 8 to 2, and both
passed with 16 proofs passed and 4 known issues.

Stream input unit
-----------------

``formal/stream.sby`` proves the binding, request and admission rules of the
stream input unit ``hnl_stream_in`` and states a bound on how long a request
can wait. The harness ``hnl_fv_stream`` instantiates the unit with a one-bit
load record and leaves every input free except for the environment rules
below. The properties are in ``hnl_stream_props``
(``formal/hnl_stream_props.sv``), which reads only the unit's ports and keeps
its own model of the bindings, the requests and each channel's count of chains
to skip, so that the same module also runs in simulation (see Stream
properties in simulation).

The unit runs at its own sizes: 16 channels, 32 job IDs, two packet buffers
of 200 beats and four packet records. The package sets these as constants,
and the unit takes no parameter for them. No property reads the packet
bytes, so the proof reader removes the packet RAM, the byte window and the
dropped counters from the model. Only the progress proof limits the sizes,
through the fairness rules of its environment.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Proof
     - Properties
   * - ``stream_bind``
     - A channel becomes bound only in the cycle after a bind of it, and a
       bind shows in the next cycle (``p_bind_rise``, ``p_bind_shown``). A
       released job leaves no channel bound in the next cycle
       (``p_release_frees``). No job is bound to two channels
       (``p_job_one_channel``). A load request is taken only from the job of
       the channel's last bind, while the channel is bound
       (``p_request_bound_job``).
   * - ``stream_request``
     - ``o_llr_request[c]`` falls only in the cycle after the first beat of a
       packet of channel c is taken or after the job of its request stops or
       ends (``p_request_fall``). It rises only in the cycle after a load
       request with bytes is taken on channel c (``p_request_rise``), and a
       channel holds one request at a time (``p_request_one``). A marked packet
       that meets a first request while the model's count of chains to skip is
       above zero leaves the request high (``p_skip_kept``).
   * - ``stream_admit``
     - The load of a followed request carries the request's job
       (``p_admit_job``). A followed load with bytes comes only after a
       packet of its channel started while the request was high, and the
       channel was then bound to the load's job (``p_admit_bound``).
   * - ``stream_progress``
     - With a fair environment, ``o_llr_request[c]`` stays high for at most
       ``PROGRESS_BOUND`` cycles (``p_progress``). Not proved yet (see
       Progress).
   * - ``stream_cover``
     - Cover points that show the properties are not vacuous: a followed
       packet admitted with its bytes (``c_admitted``), a resynchronization
       drop (``c_resync``), a request withdrawn by a stop
       (``c_withdrawal``) and its load returned as withdrawn
       (``c_withdrawn_load``), a channel freed after its job's last request
       and bound again (``c_rebound``), a marked packet dropped at a first
       request because of the count (``c_skip_drop``), a job reported without
       dispatch held behind the bound job's chain start (``c_skip_held``) and a
       request that waits 4 cycles (``c_progress_wait``).

The admission proof follows one load request, chosen by the solver. The
front end gives the record bit 1 to that request only, and the harness finds
its load when the record comes back. The request's packet is the first
packet of its channel whose first beat is taken while the request is high
and whose chain-start mark matches the request, and for a first request while
the channel has no chains to skip.

The three safety proofs close by k-induction at depth 2. The harness states
invariants that tie the unit's channel table to the bindings and requests
that the properties model, and describe the packet records: one record fills
exactly while the receiver stores a packet, one is offered exactly while the
load register holds it, the records keep a strict age order in which the
older is ahead, and every packet end in the byte queue belongs to a draining
record whose reads are done. The followed request's record bit sits in
exactly one place (its channel's slot, a record that fills or waits, or the
load register), with the job it was asked for. The model's owing flags and
skip and held counts equal the table's, a bound job that has not asked yet has
no request open and is not closing, and one that has asked while it still owes
its chain start has its first request open.

Progress
~~~~~~~~

``p_progress`` counts the cycles in which ``o_llr_request[c]`` is high for
one channel chosen by the solver, and the count must stay within
``PROGRESS_BOUND``. A request that is answered, withdrawn or released ends
the count. The environment is fair when it keeps these rules, each with a
limit of ``FAIR_CYCLES`` (N) or ``FAIR_BEATS`` (P):

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Rule
     - Meaning
   * - Source answers
     - While the request of c is high, the source leaves at most N cycles in
       which the port is between packets and ready but no first beat of c
       with the requested chain-start mark is offered. Each other packet
       that it starts meanwhile takes one of these cycles.
   * - Source beats
     - Within a packet, the source offers the next beat within N cycles, and
       every packet ends by its beat P. The requests are limited to 16·P
       bytes to match.
   * - Consumer
     - The front end takes an offered load within N cycles and the whole
       byte window within N cycles.

The bound is derived from these rules. While the request of c waits, every
cycle is in a packet, between packets with tready high, or between packets
with tready low. At most N + 1 packets overlap the wait (the one in progress
when the request rises and the N that can start in the source's spare
cycles), and each lasts at most (P − 1)(N + 1) cycles after its first beat.
Between packets with tready high, at most N cycles pass before the answer is
offered, and one more takes it. Tready is low between packets only while no
buffer or record is free. At most N + 3 packets (the two in the buffers and
the N + 1 that overlap the wait) can hold a buffer, and each frees it within
(N + 1)(2P + 1) + 2 cycles: N + 1 to have its load taken, 2 for the first
read of the buffer RAM and at most 2P windows of the byte queue, each taken
within N + 1 cycles. This gives

   PROGRESS_BOUND = (N + 1)²(P − 1) + (N + 1) + (N + 3)((N + 1)(2P + 1) + 2)

``hnl_stream_props`` takes the formula as the default of ``PROGRESS_BOUND``.
The proof runs with N = 0 and P = 2, a bound of 23 cycles, at depth 26, so
that an induction step spans a whole wait. The harness adds invariants
under this proof that no request, record or packet in progress holds more
bytes than the fair source sends.

The progress proof does not close, and it is listed in
``formal/known_issues.txt``. These attempts were made:

- ``abc pdr`` with N = 1, P = 2 and a bound of 40 had not decided after 10
  minutes, with and without the byte limit on requests.
- k-induction with N = 1 and a bound of 40 at depth 44 failed its induction
  step on ``p_progress``. An induction step can start with a request or a
  buffer of up to 4,095 bytes, which the fair source never sends, so the
  byte invariants were added. With them, and with N = 0 and a bound of 23 at
  depth 26, the induction step failed again on ``p_progress``, from a state
  that the invariants do not yet exclude. The base case had passed 11 steps
  without a failure when it was stopped.
- ``abc bmc3`` to depth 26 with N = 0 took more than a minute a step from
  step 5 on.

These runs were made before the packet buffer moved to four packet records.
On the present design, k-induction at depth 26 with N = 0 fails its induction
step on ``p_progress`` again, after 70 to 105 s, and within the 180 s limit of
a listed proof the base case reaches depth 11 to 17 without a failure (see
Listed proofs in CI). The cover run reaches a wait of 4 cycles.

Environment rules
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Rule
     - Reason
   * - A beat that waits for tready stays offered and unchanged, and the
       beats of one packet keep its channel
     - AXI4-Stream rules and the TDEST rule of the interface specification.
   * - A bind names a channel that ``o_bound`` shows free and that was not
       bound in the previous cycle, and a job that is not bound already and
       does not end in the same cycle
     - The job manager dispatches a stream job only while its channel is
       free, and each job once.
   * - A load request names the job bound to its channel, up to the job's
       last transmission, and waits unchanged until it is taken unless its
       job ends
     - The front end's loader asks only for its own job, in order, and
       stops asking when the job ends.
   * - A load request asks for at most 3,198 bytes
     - The largest packet of the profile limits.
   * - A bound job's first load request asks for its first transmission and has
       bytes, and no later request does
     - Transmission 0 carries the target block, so it always has bytes, and the
       loader asks in order.
   * - The front end consumes no more bytes than the window shows
     - The byte window handshake.
   * - Fairness (``stream_progress`` and ``stream_cover`` only)
     - See Progress.

Stream properties in simulation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``formal/hnl_stream_bind.sv`` binds ``hnl_stream_props`` into every instance
of ``hnl_stream_in``. A testbench that compiles the file after the RTL runs
every property of the proofs and prints at the end how many loads it
followed and how many request waits it checked. In simulation the module
follows one load request at a time, the next one taken after the previous
one's load, and it finds the load by its record, so the testbench must give
the load requests that are open at one time distinct records. It counts the
wait of every channel with N = 4 and P = 200, which gives a bound of 19,029
cycles, and a wait in which the testbench was not fair by these rules is not
checked.

Stream results
~~~~~~~~~~~~~~

The figures come from ``make formal FORMAL_TASKS="stream_bind stream_request
stream_admit stream_cover" JOBS=4`` on the present tree, on a shared machine
of eight cores whose load average stayed between 4 and 8. The progress proof
was not part of the run, and Listed proofs in CI gives its depth in CI.

.. list-table::
   :header-rows: 1
   :widths: 22 12 22 16 14 14

   * - Proof
     - Result
     - Reach
     - Engine
     - Processor time
     - Wall time
   * - ``stream_bind``
     - pass
     - unbounded (depth 2)
     - smtbmc bitwuzla
     - 47 s
     - 40 s
   * - ``stream_request``
     - pass
     - unbounded (depth 2)
     - smtbmc bitwuzla
     - 29 s
     - 28 s
   * - ``stream_admit``
     - pass
     - unbounded (depth 2)
     - smtbmc bitwuzla
     - 30 s
     - 28 s
   * - ``stream_progress``
     - listed
     - none
     - smtbmc bitwuzla
     - not run
     - not run
   * - ``stream_cover``
     - pass
     - cover, depth 30
     - smtbmc yices
     - 29 s
     - 28 s

The cover run reached ``c_resync``, ``c_skip_drop`` and ``c_skip_held`` at
step 4, ``c_rebound``, ``c_withdrawal`` and ``c_withdrawn_load`` at step 5,
``c_admitted`` at step 6 and ``c_progress_wait`` at step 10.

The unit testbench of the stream input, built with ``formal/hnl_stream_bind.sv``
and run with seed 1, passed its 16 checks with no property failing. The
properties followed 2 loads and checked 16 fair request waits, the longest of
343 cycles.

Before the induction invariants were
written, ``abc pdr`` proved ``stream_bind`` in 244 s of processor time and
``stream_request`` in 15 s on the earlier buffer design.

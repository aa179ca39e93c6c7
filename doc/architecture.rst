Heinola-SCPCC architecture
==========================

Heinola-SCPCC encodes and decodes spatially coupled parallel-concatenated codes built
from two convolutional self-orthogonal component codes. Eight decoder cores each hold
two job slots and one threshold engine. Shared units load profiles, fetch jobs, move
data and encode. Everything runs on one clock (``i_clk``, 425 MHz at the ASAP7 slow
corner) with one synchronous reset.

The construction and the decoding rules follow the reference document "SC-PCC Decoder:
Efficient Iterative Threshold Decoding" (sections 1 to 3). This page describes how the
block implements them. The exact arithmetic is in :doc:`fixed_point` and the port-level
behaviour in :doc:`interface`.

Block diagram
-------------

::

        AXI4-Lite                                           o_irq[3:0]
           |                                                    ^
     +-----v------+    +-------------------+    +---------------+------+
     |  hnl_regs  |--->| hnl_profile_store |    |     hnl_job_mgr      |
     +------------+    +---------+---------+    +--+--------+------+---+
                                 | copies          | jobs   | records
          +----------------------+------+----------+        |
          |                             |                   |
   +------v------+   +----------------+ |  +----------------v-------+
   | hnl_encoder |   | hnl_front_end  | |  |        hnl_dma         |<==> AXI4
   +------+------+   | hnl_stream_in  | |  +----------^-------------+
          |          +--^-----+-------+ |             | block output
          |             |     | loads   |             |
          |             |  +--v---------v-------------+----------+
          |             |  |     hnl_core x 8  (2 slots, engine) |
          |             |  +-------------------------------------+
          |             +<==> AXI4-Stream, o_llr_request[15:0]
          +---------- hnl_power_ctrl gates idle cores

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - Unit
     - Count
     - Role
   * - ``hnl_regs``
     - 1
     - AXI4-Lite slave, global registers, internal register bus
   * - ``hnl_profile_store``
     - 1
     - Shadow profile, commit with validation, eight committed profiles, one arbiter per
       profile slot for copies and commits
   * - ``hnl_job_mgr``
     - 1
     - Four descriptor rings, priority dispatch, completion buffer and rings,
       interrupts, abort
   * - ``hnl_dma``
     - 1
     - 256-bit AXI4 master for every client, bursts, realignment, bounds checks
   * - ``hnl_encoder``
     - 1
     - CRC insertion, coupling, permutation, two component encoders, puncturing,
       packing, 16 information bits a cycle
   * - ``hnl_front_end``
     - 1
     - LLR unpacking and saturation, depuncturing, HARQ combining, loads into the
       stores of a slot, and the stream input (``hnl_stream_in``)
   * - ``hnl_core``
     - 8
     - Two job slots with their window schedulers, the permutation unit, the threshold
       engine, the stores, CRC and output
   * - ``hnl_power_ctrl``
     - 1
     - Core sleep and wake, clock-gate and memory enables

Code construction
-----------------

An information block u_t holds T bits. When the CRC length C is not 0, the last C
positions carry the CRC of the first T−C. Each block is split into m_sc+1 sub-blocks
on 16-bit group boundaries: with G = T/16, sub-block j starts at 16·floor(j·G/(m_sc+1)).
Upper column t holds sub-block j of block t−j, and lower column t holds sub-block j of
the permuted block t−j, each at the sub-block's own positions, so upper column position
p carries u_(t−j)[p] and lower column position p carries u_(t−j)[Π(p)], for the j whose
sub-block holds p. Blocks outside 0..L−1 are
zero, and a chain has L+m_sc columns. The permutation is applied to each block before
coupling. Permuting the coupled column instead would leave every column a terminated
PCC codeword of its own, and nothing would couple.

Column position p feeds component stream p mod k at time step p div k. Each column has
ceil(T/k) information steps and m tail steps of zeros, so each component produces
N = ceil(T/k)+m parity bits per column (213 for the default profile).
The m tail steps (km zero bits) return every stream's register to zero. The
reference document's termination by ν = k(m+1) zeros (section 1) would add
one more step, whose parity is zero for any data, so that step is not sent.

Decoding
--------

Each job slot decodes one chain with a window of w columns. For target block t the
window covers columns t to min(t+w−1, L+m_sc−1). A horizontal iteration (sweep) visits
every column of the window, forward in odd sweeps and in reverse in even ones. At each
column the slot runs I_V exchanges, each an upper call and then a lower call. A full
window costs 2·w·I_V·I_H calls, which is 24 for the default profile.

An upper call reads the channel LLRs and E2 as the a-priori and writes E1. A lower call
reads E1 and writes E2 and the decisions x̂. Only the lower call writes decisions,
because a bit whose two component votes disagree would otherwise flip twice in every
exchange.

With early termination enabled, the slot takes a verdict at the end of each sweep from
the profile's minimum sweep count onward. The window stops when the checked blocks pass
their CRC (the target block, or the target block and block t+1), or when no lower call
of the sweep changed a watched decision (of the target block, or any decision of the
window). The profile can also run the first sweep of every window in reverse. The
exact rule, with the chain ends, is given in :doc:`fixed_point`. The next sweep starts
only after the verdict, so the model and the hardware count calls identically. After the
window ends, the target's payload and status word are written and the window shifts by
one block.

The chosen early-termination profile checks the CRC of both blocks, watches every
decision of the window for changes, starts each window with a reverse sweep and has a
minimum of one sweep.
Stopping on the target block alone left block t+1 with too few sweeps whenever the
target was already right after sweep 1, and that block then often failed in its own
window. Starting in reverse brings the newest column's information to block t+1 and to
the target within the first sweep, and a window then runs about two sweeps on average
(``make study-et``).

Core datapath
-------------

The threshold engine takes eight time steps a cycle, which is 16 information bits for
k = 2. The stores deliver 16 positions a cycle, so for k = 3 and 4 a gearbox feeds the
engine and the rate falls to 16/k steps a cycle. An upper call reads positions in
natural order. A lower call reads group g through the permutation: position p lives in
bank Π(p) mod 16, row Π(p) div 16 of its block buffer, and a crossbar returns each
bank's entry to lane p mod 16. Write-back uses the same addresses, carried in an
ordered queue beside the engine rather than read from the permutation memory twice.

The engine's code memory holds the member history, which syndrome formation reads at
n−b for every tap, and the check history, which takes the place of the per-tap message
delay lines because each tap reads its check m−b steps after it was formed. Each
history is a ring of eight rows of eight steps (``hnl_engine_ring``), 320 bits a row
for the members and 160 bits for the checks. A row is written into one slot at a
one-hot write pointer while the other slots hold. The pointer restarts at slot 0 with
every call, so a tap's slot depends on its delay alone.

Each tap has a registered one-hot select of the slot that holds the older of the two
rows its window spans, and the newer row is the next slot or the incoming row. The
select is loaded from the tap's delay at call start and rotated with every row,
together with a lane rotation that holds for the call. A read is therefore an AND-OR
of ring slots selected by flops, and no decoded pointer enters the read path. Each
member tap select is held in four equal register copies (``SEL_COPIES``), each driving
two of the window's eight steps, and each check tap select in eight
(``CHECK_SEL_COPIES``), one a step, because a check lane is wider. A single flop that
drove the whole window left a negative path in the full-size timing report. The vote's member row is selected
the same way, by a select of its own. Together with the incoming row a ring
shows 72 steps, which covers the m+8 steps of the depth rule for m ≤ 63. Each ring is
read in the stage that writes it, so the pipeline latency adds no rows even though two
calls with different taps are in flight. Steps before a call's first step read as
known zeros, because the ring still holds the other call's rows.

The requirements speak of SRAM circular buffers, but the code memory stays in
registers. Every tap reads its own row in every cycle, which would need at least 24
read ports on each ring, and a ring holds 2,560 or 1,280 bits, well below the 4,096
bits at which the RAM wrapper maps an array to a macro. The rings load one row where
the shift registers they replace loaded all eight:

.. list-table:: Code memory activity per row
   :header-rows: 1
   :widths: 46 18 18 18

   * - Flops
     - Shift registers
     - Rings
     - Source
   * - History flops loaded
     - 3,840
     - 480
     - RTL row widths
   * - Pointer and select flops loaded
     - 0
     - 2,328
     - RTL row widths
   * - Bits that change value, all code memory flops
     - 915.6
     - 681.4
     - ``make test TESTS=engine``

The last row is averaged over the 1,835 rows of the engine test's twelve cases, with
four register copies of each member window select and eight of each check window
select. Every select register and both pointers change two bits per row. With four
copies of each select the figure was 533.6, and before the selects were copied it was
241.2.

A call streams ceil(N/8) cycles, 27 for the default profile, and its last write lands a
fixed pipeline depth after its last read. A slot's next call waits for that write, so
the scheduler alternates the two slots: while one slot's call drains, the other's
streams. The two slots may hold different profiles.

Decision feedback
~~~~~~~~~~~~~~~~~

The engine's stages after the store read form the members, the syndromes with the
first minima, the check minima, the messages, the feedback votes, the scaled products and
the results. The feedback stage (``hnl_engine_feedback``, inside ``hnl_engine_vote``)
takes the place of the sum stage of definite decoding, so a call has the same cycles,
latency and throughput in both modes. It decides one row of eight steps for all k
streams in every cycle and never stalls. In a definite call its selects are zero, no
message changes, and every result is that of definite decoding.

The stage holds the feedback syndrome register of m+8 check positions (71 for m ≤ 63).
While row g is in the stage, position p holds the XOR of the flips that the call's
earlier rows gave check 8g+p. In each cycle a bit at step s of the row reads position s+b
for each of its taps b, through a row select and a rotation as in the code memory. The
J corrections pick, for each pair of messages, their sum, their difference or the
complement of either, and the vote's sign is taken from the three picks and the member
reliability through a carry-save stage and a prefix tree. The pair sums and
differences are formed beside the register read. A bit's flip is that sign XOR the sign
of its reliability, and is 0 for a known zero. The row's flips are XORed into positions
s+b for the delays of their stream, and the register then moves on by eight positions.
Only the vote's sign is in this loop. The corrected message sum leaves the stage in a
register, and the scale multiply is split over the next two stages (the low three bits
of the scale, then the high two and the rounding).

The register is cleared after the last row of every call and by reset, so each call's
first row reads zeros. The rows of one call pass the stage in order, one a cycle, and
the next call's rows follow them. The selects and the delay sets are decoded from the
call's taps when its first row enters the message stage. That is after the previous
call's last vote row has left it, and at least one cycle before the new call's first
vote row arrives, so two calls never share a select, whatever their modes.

.. list-table:: Registers of the feedback stage
   :header-rows: 1
   :widths: 34 22 44

   * - Register
     - Bits
     - Loaded
   * - ``u_vote.u_feedback.syndrome_r``
     - 4 × 71
     - every row, one copy for the taps of each stream
   * - ``u_message.feedback_sels_r``
     - 2 × 24 × 16
     - first row of a call, the one-hot row and rotation of each tap's delay
   * - ``u_message.feedback_taps_r``
     - 4 × 64
     - first row of a call, the delays of each stream's taps
   * - ``u_vote.u_feedback.votes_r``
     - 32 × 14
     - every row, the corrected sum, the decision and the member flags
   * - ``lane_valid_r`` of the message and feedback stages
     - 32 each
     - every cycle, one copy of the row valid for the registers of each lane
   * - ``u_message.register_valid_r``
     - 8
     - every cycle, one copy of the row valid for each half of each register copy

Synthesis builds every adder as a ripple chain, moves adders behind a select, joins
equal logic and maps XOR trees to full adders, whose sum output is slow. The pair sums
and differences, the flip terms and every level of the XOR trees are therefore kept
nets, and the sign comes from the stage's own prefix tree. Each flip is first gated by
the four delay groups of its stream, so that it drives four nets rather than 64 checks.

Memories
--------

A 1R1W macro does not guarantee a read of a word that is written in the same cycle.
The stores are arranged so that this never happens, and the RAM model returns X if it
does. Upper calls read E2 and write E1, lower calls read E1 and write E2, and a slot
never has calls of both kinds in flight, so E1 and E2 are separate memories. Block
buffers start on a word boundary, so loads and clears of the prefetch buffer never
share a word with a live buffer.

.. list-table::
   :header-rows: 1
   :widths: 14 8 40 12 26

   * - Memory
     - Per
     - Organisation
     - Ports
     - Users
   * - E1
     - core
     - 16 banks × 896 entries (two slots) × 7 bits, eight entries a word
     - 1R1W, bit mask
     - lower calls read, upper calls write, clears
   * - E2
     - core
     - as E1
     - 1R1W, bit mask
     - upper calls read, lower calls write, clears
   * - SYS
     - core
     - 16 banks × 896 entries × 6 bits, eight entries a word
     - 1R1W, bit mask
     - front end writes, engine reads
   * - PAR
     - core
     - 680 words of 32 parity steps (192 bits)
     - 1RW
     - engine reads a word every fourth cycle, front end writes in the others
   * - PERM
     - core
     - 2 slots × 64 rows × 16 entries × 10 bits
     - 1R1W
     - profile copy writes a half (T ≤ 512) or the whole region of a slot, never the
       rows that the slot's window reads, lower calls read
   * - Write addresses
     - core
     - 32 tags of 180 bits (16 permutation entries and the store bases of a group)
     - 1R1W
     - read path writes, write path reads
   * - Decisions
     - slot
     - 16 banks × 320 rows × 1 bit, registers
     - registers
     - front end initialises, lower calls read and write, CRC checker reads
       two blocks at once, output drains
   * - Code memory
     - core
     - member and check history rings of eight rows for m ≤ 63, registers
     - registers
     - engine

A slot's store holds w+m_sc+1 block buffers (the window's blocks and one prefetch
buffer) of 8·ceil(T/128) rows per bank, at most 448 rows for every legal profile.
Buffers rotate by a base pointer that steps by the buffer size and wraps, with no
modulo. The front end fills the prefetch buffer while the window runs, and the
scheduler clears its E1 and E2 entries in idle write cycles. No call touches a buffer
before its load and clear complete.

The decision store keeps x̂ for blocks t−1 to t+w−1 in a ring of w+1 buffers of T/16
rows. The front end writes the channel hard decision when it loads a block. Lower
calls read the old decision for the no-change rule and write the new one, for blocks t
to t+w−1 only. The sub-blocks of blocks left of the target that lie in the window's
first columns are never written, so block t−1 stands as it was output and no other
buffer is needed for them. The output unit drains block t−1 while window t runs, in
any order against window t's calls. The loader writes block t+w into block t−1's
buffer only after that drain has read its last row.

Each call marks its sub-blocks as watched or not. With the change-window bit at 0 only
the target's sub-block is watched, and with 1 every sub-block that the call writes. One
flag per slot, cleared at the start of each sweep, records a change of a watched
decision, and the verdict reads it.

Each slot has its own CRC checker, which holds two CRC states that share one row
counter, so it can check the target and block t+1 in the same T/16 cycles. At each
verdict it reads row r of the target on the decision store's first check port and,
when the CRC-next bit is set and block t+1 lies in the chain, row r of block t+1 on a
second check port in the same cycle. Each state folds its row a cycle later. The pass
starts in the cycle after the last write of the sweep's last call, and both results
are ready together T/16 + 3 cycles after the start. With the default profile a
verdict therefore costs 28 cycles on top of the drain of the engine pipeline, whether
it checks one block or two. The serial passes took 56 cycles when the target passed.
Because the two slots have separate checkers, their verdicts never wait for each
other, even when the slots hold different profiles. The slot issues no call during a
verdict. With both slots busy the other slot keeps the engine running at the rate of
one slot, whose calls never overlap, and with one slot busy the engine waits.

The verdict stops on the CRC rule only when the target passes and, if block t+1 is
checked, block t+1 passes too. The target still decides first. A failing target
stops nothing, and block t+1's result is then dropped. Because the rule is unchanged,
every window stops, reports its stop reason and counts its calls exactly as the model
does, and only the verdict's cycles change. Nothing writes the two blocks' decisions
during a verdict. The slot's calls have ended, the other slot has its own decision
store, and the loader writes only block t−1's buffer, which w ≥ m_sc+1 ≥ 2 keeps
apart from block t+1's. Both ports therefore read the rows that the serial passes
read.

With w = m_sc+1 (m_sc = 1 with w = 2, or m_sc = 2 with w = 3) window t never visits
the column that holds the last sub-block of block t+1. The positions Pi(p) of that
sub-block still hold the channel decisions h in every window, and the second port
reads them as they stand.

In the last window of a chain (t = L−1) block t+1 is absent. The second state is
not started, its port stays idle, and the verdict checks the target alone in the
same T/16 + 3 cycles. With the CRC-next bit at 0 the second state is never started,
and with C = 0 no verdict reads the decision store, so a verdict costs only the
drain. An abort or bus error that arrives during a verdict does not cut it short
(R23 in :doc:`design_review`). Both states finish, the window stops or goes on as the
verdict says, a window that stops or whose I_H-th sweep has ended is written out,
and the job stops before its next call.

The second check port is a second registered 320-to-1 row selector on every bank of
the decision store. That is about 5,100 two-input multiplexers (16 banks × 319) and
16 flops for each slot, or 10,200 and 32 for each core. The second CRC state adds 73
flops to each slot's checker (32 for the register, 32 for the received bits and 9 for
its row address), another copy of the 16-bit row fold and another 32-bit compare.
For a core that is 146 flops, two folds and two compares. The row counter, the row
kind, the polynomial and its lookahead stay shared, and one done pulse ends both
passes. Every path of the second state is a copy of a path of the first, so the
checker's timing does not change. Synthesis of ``hnl_core`` gives 182 more flops,
7,413 more cells and 1,027 µm² more area (1.7 %) than the serial checker, with no
negative slack (``make synth SYNTH_TOPS=hnl_core``).

A verdict whose target passes outside the last window took two serial passes and
is now T/16 + 3 cycles shorter. The slot is idle for one CRC pass plus the drain in
every verdict with C ≠ 0, and the engine's idle cycles per verdict fall by up to
T/16 + 3 with it. The throughput target is measured with early termination off. The
throughput with early termination on, and the engine's idle cycles in each verdict,
are reported by ``make test-et-throughput``.

Macro budget
~~~~~~~~~~~~

The RAM wrappers map an array of more than 4,096 bits to the PDK's macros and keep
smaller arrays in registers. A macro's read data is valid only in the cycle after the
read, because the macros do not hold their output. Every user takes the word in that
cycle. A user whose pipeline can stall after a read reads the word again in every
cycle that it holds, as the front end's setup stage does with a slot context. The
simulation models and the register views of the wrappers drive X on the read port
after any cycle without a read, so a later use fails a test.

A wrapper tiles its array with the macro shape of least footprint, counting for every
macro the 10 µm halo that the layout keeps around it. The halo makes each extra macro
costly, so a few large macros win over many small ones of about the same area. Fewer
macros also save leakage and clock energy, which the PDK's Liberty gives every macro
alike whatever its size.

Each core must hold exactly the macros in the table below. ``make synth`` reads this
table and fails when a core's count of any memory differs or a macro belongs to none.

.. _macro-budget:

.. list-table::
   :header-rows: 1
   :widths: 14 24 18 8 36

   * - Memory
     - Instance
     - Macro
     - Count
     - Reason
   * - SYS
     - u_stores.g_bank[*].u_sys
     - fakeregfile_128x64
     - 16
     - One per bank holds 112 words of eight entries.
   * - E1
     - u_stores.g_bank[*].u_e1
     - fakeregfile_128x64
     - 16
     - E1 and E2 are separate memories because of R11 in :doc:`design_review`. Each
       holds both slots, so together they take the 32 macros of the planned per-slot
       EXT store.
   * - E2
     - u_stores.g_bank[*].u_e2
     - fakeregfile_128x64
     - 16
     - As E1.
   * - PAR
     - u_par.u_ram
     - fakeram7_256x256
     - 3
     - 680 words of 192 bits. Eighteen 128 × 64 macros would take 65 % more
       footprint with their halos, and a read would enable three macros, not one.
   * - PERM
     - u_perm.u_ram
     - fakeregfile_128x64
     - 3
     - Both slots share one 1R1W memory of 128 rows × 160 bits, so one slot's copy can
       be written while the other slot's lower call reads. It takes 826 µm² of macro
       area and 4,560 µm² with halos, against 3,035 µm² and 7,114 µm² for the planned
       64 × 256 macro per slot, at the cost of one more macro.
   * - Write addresses
     - u_delay.u_ram
     - fakeregfile_32x46
     - 4
     - 5,760 bits, which would be about 5,800 flops as a register ring. The four
       macros take 330 µm² of macro area.
   * - Total
     -
     -
     - 58
     - The plan had 53. PERM adds one and the write addresses four.

The decision store (5,120 bits a slot) is also past the threshold but stays in
registers, because R11 moved it there. A lower call reads and writes decisions of one
word in the same cycle, which a 1R1W macro does not guarantee.

Memories outside the cores
~~~~~~~~~~~~~~~~~~~~~~~~~~

The memories of the shared units follow the same rules. Shapes are given as depth ×
width in bits for the full-size top. ``make synth`` reads this table as well, and a
build of the full-size top, of the one-core top or of one of the units named here
fails when a memory holds another number of macros, when a macro belongs to no row
or to more than one, or when a memory in registers has no flop under its instance.
An instance may stand for several, where ``[*]`` matches any index and ``*`` any part
of a name.

.. _macro-budget-outside:

.. list-table::
   :header-rows: 1
   :widths: 14 24 12 14 6 30

   * - Memory
     - Instance
     - Shape
     - Macro
     - Count
     - Reason
   * - Slot contexts
     - u_front_end.u_context.u_contexts
     - 16 × 247
     - registers
     - 0
     - Each keep mask is stored repeated over 32 positions, and the setup stage
       extends it to 48, so the sixteen contexts take 3,952 bits. They took seven
       half-empty 32 × 46 register files at 294 bits a context.
   * - Load records
     - u_front_end.u_records
     - 8 × 176
     - registers
     - 0
     - Loads whose reads are issued, waiting for the datapath.
   * - Stream packet buffer
     - u_front_end.u_stream.u_buffer.u_ram
     - 256 × 256
     - fakeram7_256x256
     - 1
     - Two packets of the largest transmission (3,198 bytes, 100 words of two
       beats each). One packet fills from the port while the other drains, and
       the writes and reads take turns on the one port.
   * - Read error flags
     - u_front_end.u_*_reader.u_errors
     - 2 × (16 × 1)
     - registers
     - 0
     - One flag for each read request of the input and HARQ streams.
   * - Load completions
     - u_front_end.u_done.u_*
     - 4 × 7, 5 × 1
     - registers
     - 0
     - Finished loads waiting for their error flags and HARQ write responses.
   * - Descriptor read buffer
     - u_dma.u_rd.g_client[0].u_client.u_data_fifo
     - 8 × 257
     - registers
     - 0
     - One eight-beat burst of descriptors.
   * - Input read buffer
     - u_dma.u_rd.g_client[1].u_client.u_data_fifo
     - 128 × 257
     - fakeregfile_128x64
     - 4
     - Eight bursts of 16 beats cover the memory latency at the front end's
       rate. The 256 data bits fill four macros, and the error bit is kept in
       registers beside them.
   * - HARQ read buffer
     - u_dma.u_rd.g_client[2].u_client.u_data_fifo
     - 128 × 257
     - fakeregfile_128x64
     - 4
     - As the input read buffer.
   * - Encoder input read buffer
     - u_dma.u_rd.g_client[3].u_client.u_data_fifo
     - 32 × 257
     - fakeregfile_64x64
     - 4
     - Two bursts keep the encoder fed. Four 64 × 64 macros are the least
       footprint for the 256 data bits, although half of their rows stay
       empty. At 64 beats the read engine's bounded proof ``dma_rd_limit``
       ran about a third slower in a paired run, close to its time limit.
   * - Read request records
     - u_dma.u_rd.g_client[*].u_client.u_meta_fifo
     - 4 × (8 × 39)
     - registers
     - 0
     - Realignment of each request in flight.
   * - Read address queue
     - u_dma.u_rd.u_ar_fifo
     - 2 × 52
     - registers
     - 0
     - Output stage of the AR channel.
   * - Completion write buffer
     - u_dma.u_wr.g_client[0].u_client.u_beat_fifo
     - 8 × 267
     - registers
     - 0
     - One eight-beat burst of completion records.
   * - HARQ write buffer
     - u_dma.u_wr.g_client[1].u_client.u_beat_fifo
     - 64 × 267
     - fakeregfile_64x64
     - 4
     - A beat a cycle in and out needs 1R1W. Each beat keeps the first and end
       byte of its one run of strobes (11 bits) in place of 32 strobes, so the
       256 data bits fill four macros and the run is kept in registers. Seven
       32 × 46 register files held 32 beats with their strobes.
   * - Encoder output write buffer
     - u_dma.u_wr.g_client[2].u_client.u_beat_fifo
     - 64 × 267
     - fakeregfile_64x64
     - 4
     - As the HARQ write buffer.
   * - Block output write buffer
     - u_dma.u_wr.g_client[3].u_client.u_beat_fifo
     - 8 × 267
     - registers
     - 0
     - One eight-beat burst of block output.
   * - Write request records
     - u_dma.u_wr.g_client[*].u_client.u_*_meta_fifo
     - 4 × (4 × 39, 4 × 61)
     - registers
     - 0
     - Realignment and burst split of each checked request.
   * - Write responses expected
     - u_dma.u_wr.g_client[*].u_client.u_pending_fifo
     - 4 × (16 × 2)
     - registers
     - 0
     - One entry for each burst or refused request.
   * - Write responses received
     - u_dma.u_wr.g_client[*].u_client.u_b_fifo
     - 4 × (16 × 1)
     - registers
     - 0
     - Bus responses of each client, in order.
   * - Bounds table
     - u_dma.u_wr.u_bounds.u_table
     - 128 × 81
     - fakeregfile_128x64
     - 2
     - One entry for each job and write buffer. The job manager writes an entry
       while checks read others, and the 81 bits take two columns.
   * - Write channel queues
     - u_dma.u_wr.u_*_fifo
     - 2 × 52, 8 × 7, 2 × 289
     - registers
     - 0
     - Output stages of the AW and W channels and the order of bursts.
   * - Block output order
     - u_dma.u_block_mux.u_*_order
     - 2 × (16 × 3)
     - registers
     - 0
     - Core of each block write, for its data and its response.
   * - Block output requests
     - u_dma.u_block_mux.u_req_fifo
     - 2 × 71
     - registers
     - 0
     - Output stage of the cores' block write requests.
   * - Encoder permutation
     - u_encoder.u_source.u_perm
     - 64 × 160
     - fakeram7_64x256
     - 1
     - The profile copy writes it before the job reads it, so one port serves.
       One 64 × 256 macro takes less footprint than three 64 × 64 register
       files.
   * - Encoder block store
     - u_encoder.u_store.rows_r
     - 4 × 64 × 16
     - registers
     - 0
     - The lower stream reads sixteen rows a cycle through the permutation,
       which no macro can do.
   * - Encoder parity words
     - u_encoder.u_parity.g_component[*].g_half[*].u_half.words_r
     - 4 × (17 × 64)
     - registers
     - 0
     - Kept parity bits of one column, two halves for each component, so one
       column's tail can be written while the next column starts.
   * - Encoder write increments
     - u_encoder.u_emit.incr_r
     - 16 × 2
     - registers
     - 0
     - One entry for each output write in flight.
   * - Shadow permutation
     - u_profile_store.u_shadow_perm
     - 64 × 160
     - fakeregfile_64x64
     - 3
     - Register writes change one entry of a group through the bit mask, which
       the one-port macros lack.
   * - Committed permutations
     - u_profile_store.u_profile_perm
     - 512 × 160
     - fakeregfile_128x64
     - 12
     - Eight profiles of 64 groups. A commit writes one profile while copies
       read another.
   * - Completion counts
     - u_job_mgr.u_counts
     - 32 × 128
     - registers
     - 0
     - Block, CRC pass, call and memory access counts of each completion
       buffer entry, written when its job is done (4,096 bits).
   * - Descriptor stages
     - u_job_mgr.u_fetch.g_stage[*].u_stage_fifo
     - 4 × (2 × 407)
     - registers
     - 0
     - Fetched descriptors of each queue, waiting for dispatch.
   * - Fetch returns
     - u_job_mgr.u_fetch.u_return_fifo
     - 4 × 23
     - registers
     - 0
     - Descriptor reads in flight.
   * - Completion written flags
     - u_job_mgr.u_cpl_flags
     - 4 × 128
     - registers
     - 0
     - One flag for each record position from each queue's head on.
   * - Completion writes
     - u_job_mgr.u_cpl_writer.u_outstanding
     - 4 × 23
     - registers
     - 0
     - Completion record writes in flight, with their queue, entry and position.
   * - Total
     -
     -
     -
     - 39
     - The macros were 51 before the front end's contexts went to registers
       and the DMA write buffers to 64 × 64 register files.

Jobs and memory traffic
-----------------------

Descriptor rings, completion rings and their registers are described in
:doc:`interface`. The queue registers take a write in the cycle after its request.
The request cycle only decodes the write into one flag per queue and register. In
the next cycle the queue merges the written bytes into that register's own value,
checks the refusal on its own state and answers, as it does for a doorbell. The write
has landed when the register port raises BVALID, and the register block sends the
next access two cycles later at the earliest.

The job manager fetches a descriptor only when the completion buffer
has an entry for it that leaves every other queue its reserve, and when the queue's
completion ring has room for every record in flight. Decode jobs go to free slots of
awake cores first.
A job copies its profile, permutation included, into its slot or the encoder when it
starts, and checks its buffer lengths before any transfer.

Completion records
~~~~~~~~~~~~~~~~~~

The completion buffer has 32 entries. Each queue has a reserve of 4, and no fetch
takes an entry that the reserve of another queue still needs, so a queue that holds
fewer than 4 entries can always fetch. One queue can therefore hold at most 20
entries, and two busy queues together at most 24 while the other two hold none. A
fetch allocates an entry, and the descriptor's return gives the job the next record
position of its queue. The record's memory address, base +
(position mod 2^S) · 32, is taken then from a registered copy of the queue's next
address and kept with the entry, together with the position. Returns of one queue are
at least two cycles apart, so the copy has always caught up. The ring mask is registered when ``Q_CPL_SIZE`` is
written, so neither the mask nor the address add lies on the writer's path. A fetch
needs all of these:

- the free entries exceed what the other queues lack of their reserves, as Normal
  operation in :doc:`interface` counts it;
- the new position is below the ring tail + 2^S, so every record in flight has room;
- the new position is below the head + 128, inside the written flags.

The new position is the next one plus the descriptor reads of the queue still in
flight, since each of them will take a position when it returns. A read in flight
already holds its entry, which is allocated at the grant. The entry check works on
the per-queue counts of held entries, and like the other checks it is registered,
so a grant reads it a cycle late. Grants are at least two cycles apart, so each one
sees the counts of all earlier grants. The only other change to a count is a freed
entry, which can delay a fetch by a cycle but never lets one take a reserved entry.

The writer takes the record of any job that has ended, not only the oldest. Every
entry in the done state is a candidate, and a compare tree over the 32 entries picks
one, round robin over the queues and the lowest position first within a queue. The
positions of one queue lie within 128 of each other, so the tree compares the low 8
bits of two positions by the sign of their difference. The pick is registered, and
the writer checks that the picked entry is still done before it issues, because the
pick can be a cycle old. Issues are at least four cycles apart, so the age never
costs a record. An entry is freed when its record's write response arrives. A dropped
record frees its entry at once if its write has not been issued, and at the write's
response if it has.

Each queue keeps 128 written flags, one per position from its head on, indexed by
the position mod 128. An OKAY response sets the flag of its position. The head
(``Q_CPL_HEAD``) advances by one in every cycle in which the flag at the head is set,
and clears that flag. A record whose OKAY response arrives in cycle t while the head
waits at its position is shown from cycle t + 2, and the head passes k written
positions in k cycles. The four queues' flags take 512 flops.

A descriptor read error stops the queue's fetch, and the queue keeps the error
record's position. The queue halts when the head passes it. A fetch whose descriptor
returns after the queue has stopped (abort, descriptor error, failed record write) is
discarded and takes no position.

A failed record write latches the lowest failed position p and stops the fetch. Every
entry compares its position with p in a registered flag, and an entry at or above p is
dropped. Its record is never shown, and is not written unless the writer issued it by
the cycle of the failed response. A running job on it stops as for an abort, and a
staged job on it is not dispatched. The entries also compare their positions with
the failed response itself, so the flag is set in the cycle after the response and no
job at or above p is picked from then on. A job picked in the response's own cycle
still writes its bounds for four cycles and is dispatched, with its stop level already
high. A write response at or above p sets no flag. Jobs
below p run on and are written, and staged ones are dispatched even when ENABLE was
cleared, because the halt waits for them. The head passes them and stops at p, where
the queue halts. The dropped count is the next position minus p. When the queue is
enabled again, the next position returns to p and every written flag of the queue
is cleared, which also clears the flags of records written ahead above p. A
``Q_CTRL`` write with ENABLE set and ABORT clear is refused until the queue has halted,
no job of it holds an entry and the head has reached p, so no late record can land
at a reused position. The same test
of the head and the entries ends an abort.

The DMA serves four read clients (descriptor fetch, front-end input, front-end HARQ,
encoder input) and four write clients (completions, front-end HARQ, encoder output,
block output from the eight cores). It splits transfers into bursts of up to 16 beats
that never cross a 4 KB boundary, realigns unaligned buffers, keeps at most 16 reads
and 8 writes outstanding, and issues a read only when its client has room for the
whole burst.

Job changes
~~~~~~~~~~~

A job change is the time a slot spends between the last call of one job and the
first call of the next. The table gives its steps as measured in the turnover run
(``make test-turnover``: eight cores, 48 jobs of 50 blocks on 16 slots, 200-cycle
memory latency with 30 % random ready stalls). Each figure is the mean over the 32
changes of the run, in cycles from the old job's last call on the slot, with the
range in parentheses. The slot probes of the top-level testbench record the steps,
and the first read is the first AR burst that overlaps the new job's input buffer.
The run before the overlap printed each step from the step before it, and its
column gives the sums of those means.

.. list-table:: Steps of a job change
   :header-rows: 1
   :widths: 52 20 28

   * - Step
     - Before the overlap
     - With the overlap
   * - Old job's window ends (its last call written, last block handed over)
     - 50
     - 50 (46 to 51)
   * - Old job's last block written, completion offered and taken
     - 363
     - 369 (303 to 465)
   * - Next job dispatched to the slot
     - 368
     - −3,063 (−3,135 to −2,971)
   * - Profile copy granted
     - 372
     - −3,061 (−3,133 to −2,969)
   * - Permutation copied
     - 399
     - −3,034 (−3,106 to −2,942)
   * - Buffer lengths checked
     - 419
     - −3,014 (−3,086 to −2,922)
   * - Context taken by the front end
     - 420
     - −3,013 (−3,085 to −2,921)
   * - First load request taken, after its clear
     - 531
     - −2,013 (−2,053 to −1,952)
   * - First read of the job's input on the bus
     - 646
     - −1,998 (−2,044 to −1,911)
   * - First transmission in the stores
     - 974
     - −1,677 (−1,767 to −1,547)
   * - Next job promoted to the window
     - (with the context)
     - 52 (48 to 53)
   * - First call of the new job
     - 981
     - 56 (52 to 57)

The cost of a change shows best in the blocks of the slot. From the old job's last
block status to the new job's first, the turnover run measured 2,268 cycles before the
overlap and 1,580 with it, where a block takes 1,306 and 1,292 cycles of a slot in
the intervals of the same runs. A change therefore cost a slot about 960 cycles
before and costs about 290 now, the wait of the new job's first sweep for its third
transmission. The run of 64 jobs of 12 blocks (``make test-turnover-short``)
measured 2,207 cycles against 1,328 before and 1,572 against 1,279 with the
overlap, about 880 and 290 cycles a change.

Before the overlap, nothing of the new job starts until the old job's completion
has been taken, so the slot waits for the old job's last output write and then for
the new job's whole setup and first load. The slot's steady call interval is about
54 cycles, so a change costs the slot about 930 cycles, and the other slot of the
core runs alone in that time at the rate of one slot.

The slot now works on two jobs at once. It is split into three stages, and each
holds at most one job:

- The setup stage copies the profile, checks the buffer lengths, hands the context
  to the front end and runs the loader until every load of the job has ended.
- The window stage runs the window scheduler and the CRC check.
- The retire stage waits until the job's blocks are written and its loads have
  ended, and then offers the completion.

A job enters the setup stage at dispatch. It is promoted into the window stage once
its setup has reached the loader and the window stage is empty. It leaves the setup
stage only when it has been promoted and its last load has ended, so a short job
whose loads end early stays there. When its window ends, it moves to the retire
stage, and it leaves the slot when the job manager takes its completion. A job that
fails its setup (empty profile, length error, stop before the first load) passes
through the window and retire stages without a call, so that jobs always leave a
slot in the order they entered it. A slot holds at most two jobs.

Each stage keeps its own copy of what it reads of the job. The setup stage holds the
descriptor and the profile head that the length check, the front-end context and the
loader read. At promotion the window stage takes its own copy of the head, the chain
length, the early-termination flag, the job number and the output and status
addresses, which the window scheduler, the calls, the CRC check and the block
handover read. A commit between the copies of two jobs of one slot therefore never
reaches the older job. Each finished block carries its job number and addresses into
the output unit, and the DMA checks its writes against the bounds that the job
manager registered for that job number at dispatch, so the older job's last writes
keep their own buffers while the newer job runs.

Dispatch
  A slot reports that it can take a job when its setup stage is empty and it holds
  fewer than two jobs. A running job empties the setup stage when its last
  transmission has loaded, which is w − m_sc + 1 windows before its end for a chain
  that runs to the end. The job manager keeps up to two jobs per slot, oldest first.
  It dispatches to empty slots of awake cores first, then to slots whose one job has
  ended its window and waits only for its output, then to other slots that can take
  a job, the lowest slot in each tier. It wakes a sleeping core only when no awake
  core has a slot of any tier, so light traffic still stays on the fewest cores.
  Completions of a slot come in the order of its dispatches, whatever their queues,
  and the job manager retires the oldest job of the slot when it takes one.

  Each slot receives a stop level for its older job and one for its newer job. The
  job manager forms both in every cycle from its registered list of the slot's jobs
  and the queues' abort and drop states. Its list and the slot's records shift at the
  same clock edge, the one at which the older job's completion is taken, so a level
  never reaches the other job. The job manager checks the job number of every
  completion against the head of its list.

  The completion buffer limits how many jobs can wait. One queue holds at most 20
  records, so with every job on one queue at most four slots of 16 hold a next job at
  once. With jobs of one length that is enough, because the other slots change jobs
  as their records are written. A job that ends behind a longer one has its record
  written at once and frees its entry, so the queue keeps fetching while the longer
  job runs, up to 128 positions past it.

Profile and permutation copy
  The permutation region of a slot (64 rows) is split into two halves of 32 rows.
  A job whose profile has at most 32 groups (T ≤ 512) uses one half, and a larger
  profile uses the whole region. When a job is copied while the window stage holds
  a job that uses one half, the copy goes to the other half. Its request then
  carries a limit, and the profile store grants it only for an empty profile or one
  of at most 32 groups, so a larger profile waits until the window stage is empty
  and then takes the whole region. While the window stage holds a job that uses
  the whole region, the request waits. A request that the store cannot grant is not
  picked, so it neither holds the arbiter of its profile slot nor counts as a copy in
  progress, and commits and other copies go ahead of it. The head and the
  permutation are still copied in one grant, so a commit never falls between them.
  Calls carry the half of their job into the permutation read address.

Loads
  Blocks of the new job go to the ring entries that the old job no longer reads.
  When the two jobs have the same store geometry (the same w, m_sc, T and N), the
  loader continues its ring indices from the old job, as if the new job's
  transmissions followed the old job's. Let c be the number of transmissions that
  the old job loaded, t_old its window target and d_old the number of its blocks
  that the output has drained. Transmission n of the new job may load when n <
  t_old + w + 1 − c while the old job's window runs, and the decision store lets a
  transmission with a block load when n < d_old + w + 1 − c while the old job has
  blocks that are not yet drained. A block counts as not yet drained while the old
  window runs, or once it has been handed to the output unit and not drained, so an
  old job that stopped limits nothing once its window has ended and its handed
  blocks are drained. Otherwise the usual rules apply (n < t + w + 1 and n < d + w + 1
  with the new job's own target and drain count). The limits are registered, take
  a few cycles to follow the window and the output, and only rise while a job loads.
  They read zero in the first cycles of a job, until they are reckoned from its own
  c, and they keep their value when the job's own window leaves the slot early,
  since none of its entries are read after that. For the default profile, transmission 0 loads when
  the old window reaches block L−2 and transmission 1 at block L−1, so the first two
  columns of the new job are in the stores before the old job ends. Transmission 2
  needs the old job's last parity buffer and the decision buffer of block L−1, so it
  loads once the old window has ended and block L−1 has been drained. With m_sc = 2
  and w = 3, only transmission 0 loads during the old window. A new job of another
  geometry waits until the old window has ended and its blocks are drained, and
  starts again at ring entry 0.

Window
  The window scheduler of the promoted job starts at the ring entries where its
  loader started. The job hands its first block to the output unit only after the
  retire stage is empty. Its first window takes at least 24 calls, so the wait
  costs nothing unless the old job's output write is held far longer than the
  memory latency, and it keeps the output unit's reports (drained, written, write
  error) with one job at a time.

Access counts
  Every access of a job belongs either to its loads (store rows written by the
  front end, buffer clears, parity writes and the permutation copy) or to its calls
  (store reads, extrinsic write-back, parity reads and permutation reads). The core
  counts the two sides in two counters per slot. The load side restarts at
  dispatch and the call side at promotion. Each counter's value is kept with its
  job when the next job restarts it, and the completion adds the two parts with
  saturation, so the counts stay exactly those of the specification.

Power
  A slot is busy while any stage holds a job, and the core's busy flag, its wake
  and its sleep follow that as before. An awake core whose slots each hold one job
  and whose loads have ended can take the next jobs, so a sleeping core is not
  woken for them.

Abort and bus errors
  Each job keeps its own stop and error flags. An abort of the old job stops its
  window at the next call boundary while the new job's loads go on into the free
  entries. An abort of the new job stops its loader, lets its outstanding loads
  end, and completes it with ``ABORTED`` after the old job, with the accesses its
  copy and loads made. A bus error on a load is reported with that load's end and
  marks the job in the setup stage, and a bus error on an output write marks the
  job that owns the output, which is the oldest one.

Reset
  A reset empties every stage and both records of every slot, as before.

With the default profile and the turnover run's memory, the new job's setup and its
first two transmissions are hidden behind the old job's last windows, and its first
call follows the old window's end within a few cycles. Its first sweep then makes the
four calls of columns 0 and 1 and waits for transmission 2, which is requested once
block L−1 has been drained (about 50 + 25 cycles after the old job's last call) and
takes about 554 cycles to reach the stores. The fifth call of the new job therefore
comes about 637 cycles after the old job's last call, against 5 × 54 = 270 cycles in
the steady state, so a change is expected to cost the slot about 370 cycles, against
about 930 before. This holds for a forward first sweep. With the chosen
early-termination profile, whose first sweep runs in reverse, the first call already
needs transmission 2, and a change costs about 580 cycles. With m_sc = 2 and w = 3
the new job makes two calls before it waits, about 450 cycles.

Stream input
------------

The stream unit ``hnl_stream_in`` sits in the front end between the AXI4-Stream port
and the front end's datapath. It keeps the channel table and the request bits, checks
the framing of every packet, stores good packets in the packet buffer and offers each
complete packet to the front end as a load. A stream load then goes through the same
setup, unpacking, depuncturing, HARQ combining and store writes as a memory load,
with its bytes taken from the packet buffer rather than from the DMA. The behaviour at
the port is specified in :doc:`interface` (Stream input).

Channel table
~~~~~~~~~~~~~

The table has one entry per channel, in registers. An entry holds the bound flag and
the job number, and for an outstanding request the transmission's byte count B_t,
whether it is the job's first or last transmission, and the front end's load record,
which the unit hands back with the packet. The job manager binds an entry at dispatch
and releases it when it takes the job's completion. The unit frees the entry itself
once the loader has issued the job's last transmission, which its request marks, and
every packet of the job has been taken whole. ``o_bound`` shows the entries from the
cycle after the bind.

The front end's loader issues a request for each transmission of a stream job, in
order, and the unit takes it only while the channel has no request outstanding. A
transmission without bytes is returned at once as an empty load. A request with bytes
sets the channel's request bit, a register that drives ``o_llr_request``, in the next
cycle. The bit is cleared in the cycle after the first beat of a packet that answers
it. The unit also shows the outstanding requests to the front end, which routes
other loads around a channel whose packet has not come.

A stop of a job (abort, dropped record position, bus error or framing error) reaches
the unit as a level for the job's number. It withdraws the job's outstanding request
at once, returns its load as withdrawn, and cuts a packet in reception for it, which
is then taken to its TLAST and counted as dropped.

Each entry also counts the chains that the channel must skip. An owing flag is set at
the bind and cleared when a stored packet starts for the job's first request. If the
bound job stops or is released while the flag is set and no stored packet starts for
it in that cycle, the count steps up in that cycle, from the same inputs as the
withdrawal. The withdrawal already makes a first beat in the stop cycle unrequested, so
the two never meet, and an assertion checks it. The job manager reports a stream job
that it completes without dispatch (a staged job dropped by an abort or a dropped
record position) with a registered channel number, ``i_skip_valid`` and
``i_skip_channel``. While the bound job still owes its chain start, such a report goes
to a held count, because that job's chain comes first, and the held count joins the
skip count when the chain start begins or the job ends. Every marked first beat that
the receiver drops takes one off the skip count, after the additions of its cycle and
never below zero. Both counts are 8 bits and saturate at 255, the limit that
:doc:`interface` sets (288 flops for the 16 channels with the flags). Reset clears
them.

Packets and framing checks
~~~~~~~~~~~~~~~~~~~~~~~~~~

The first beat of a packet is sorted by the channel's request bit, the first-request
flag, TUSER and whether the skip count is above zero into four kinds: unrequested,
resynchronization, misplaced mark and stored. A first request takes a resynchronization
drop for an unmarked packet, and for a marked one while the count is above zero. The
first two kinds are dropped and counted, the third is a framing error, and only the
last is written to a buffer. The port's tready takes the same decision from registered
bits only, so the skip count adds one gate to that path. While a stored packet
arrives, the unit checks every beat's keep bits, counts its bytes against B_t at TLAST,
and stops writing at 200 beats, the size of a buffer. A packet that fails a check is taken to its TLAST,
its buffer is given back, and its load is returned as a framing error. The front end
ends that load without store writes and marks the job as it would for a bus error.
The unit also gives a one-cycle pulse and the kind of each framing error (short,
long, keep, mark, oversize) for the testbench's cover points.

The 16 dropped-packet counters are 32-bit registers (512 flops). A counter steps at
the TLAST beat of each packet of its channel that is dropped or cut.

Packet buffer
~~~~~~~~~~~~~

The two packet buffers share one one-port RAM of 256 words of 256 bits behind the RAM
wrapper, which maps it to one fakeram7_256x256 macro. A word holds two beats, and
buffer b takes words 128b to 128b + 99, which hold the 200 beats of the largest
packet (3,198 bytes). Port writes, one word for every two beats, and drain reads
alternate cycles, so the port takes a beat in every cycle and the drain gives 16 bytes
a cycle. The drain shows the next bytes of the admitted loads in a 16-byte window, in
admission order, and a window never mixes the bytes of two loads. A buffer is freed
when the last byte of its packet has been consumed.

Datapath sharing
~~~~~~~~~~~~~~~~

Admitted stream loads and memory loads share the front end's datapath. A stream load
is admitted only once its packet is complete, and an outstanding request holds no
place in the datapath, so a stream load without HARQ combining never waits for a
memory read and a memory load never waits for the stream source. A stream load with
combining issues its HARQ read once its packet is complete and holds its buffer until
the read has returned and the bytes have gone through. With combining on every stream
job, a packet then holds its buffer for its fill, a read of about 240 cycles and its
drain, about 320 cycles in all, so the two buffers carry about 5 bytes a cycle
against the 10.2 that the target rate needs (about 1.1 Gb/s). That rate has no target.
The HARQ stream throughput run (``make test-harq-throughput-stream``) measured
1.036 Gb/s while all slots were busy, with chains of 24 blocks on 16 channels.

Each core has one load request port, which the loaders of its two slots share. A
loader holds its request until the front end takes it, so the loads of one slot reach
the front end in order. The setup stage picks a core round robin from the requests of
one cycle, and in the next reads the slot context of the load that core then shows and
takes it, unless it now waits. The core shows one slot's request at a time. When both slots
ask, it keeps showing a request until the front end takes it or holds it back, and
then shows the other slot's request. The setup stage holds back a stream load whose
channel has a request outstanding, or a load on its way from the setup stage to the
stream unit, because only the stream source decides when that request is answered. In
that cycle it raises the core's wait (``o_load_req_wait``) instead of the ready, and
the core shows the other slot's request in the next cycle. A memory load or a stream
load of another channel therefore goes ahead while a packet is awaited, and a held-back
load is shown again after at most one take of the other slot. The wait feeds only the
core's turn register, on a path that is part of the one that the ready already takes.

Dispatch
~~~~~~~~

For a staged job with STREAM set, the job manager also needs the job's channel free
in ``o_bound``. It binds the channel when it dispatches the job. Because ``o_bound``
shows a bind one cycle late, the job manager treats the channel that it bound in the
previous cycle as bound too, so a channel is never bound twice. A queue whose staged
job waits for its channel is passed over like one whose job waits for the busy
encoder, and the other queues go on. The job manager releases the channel with the
job's completion, which frees it if the unit has not done so already. When it drops a
staged stream job from its queue's stage, it reports the job's channel to the unit in
the next cycle, so that the channel skips that job's chain. Because the
unit frees a channel at its last packet, the next job of the channel is dispatched
while the old job still runs its last windows, and stream jobs keep the overlap of
job changes described above.

Power
-----

The power controller keeps each core asleep, waking or awake. An asleep core has its
clock-gate enable and every memory enable low. A core wakes on a dispatch and sleeps
once both slots, its loads and its output are idle. An awake core with no job holds
every memory enable low too. A sleeping core is woken only when no awake core has a
slot that can take the job, so light traffic stays on the fewest cores. Reset forces the gates on so
that the synchronous reset reaches every flop. Assertions bound into every core of the
top-level testbench check these rules in every cycle, and the case ``power_waves``
reads ``CORE_AWAKE`` across waves of jobs (``make test TESTS=top``).

Inside an awake core and in the rest of the subsystem, a register loads only when it
has something to load, so that synthesis can turn its enable into a clock gate. Data
pipeline registers load behind their valid, counters load on a nonzero step, and values
that are formed from job constants load once per job, block or request. The table lists
the registers that were changed to load this way. Narrow control registers that change
in most busy cycles (valid flags, state, small counters and the row tag beside the engine
pipeline) load every cycle.

.. list-table:: Registers that load only on new data
   :header-rows: 1
   :widths: 34 33 33

   * - Registers
     - Load only when
     - Loaded before
   * - ``hnl_core_count``: ``count_r``, ``increment_r`` of each slot
     - the increment is not zero, or the slot is dispatched
     - every cycle, adding a zero increment while idle
   * - ``hnl_core_crc_check``, ``hnl_core_output``: ``lookahead_r``
     - once per block, after the polynomial is taken
     - every cycle, from an unchanged polynomial
   * - ``hnl_engine_outbox``: ``tags_r``, ``fill_r``
     - a unit is appended or a beat leaves
     - every cycle, their own value while idle
   * - ``hnl_fe_reader`` (input and HARQ): ``buffer_r``, 48 bytes
     - a beat is taken or bytes are consumed
     - every cycle
   * - ``hnl_fe_packer``: ``buffer_r``, 48 bytes
     - bytes are appended or a beat leaves
     - every cycle
   * - ``hnl_fe_setup``: every stage register (request, slot context, products, offsets,
       addresses and DMA requests)
     - the stage before it holds a valid load
     - whenever the pipeline advanced, which it does in every idle cycle
   * - ``hnl_enc_emit``, ``hnl_enc_loader``: ``addr_sum_r``
     - the cycle after a column's carry or a read request is known
     - every cycle, from unchanged operands
   * - ``hnl_job_fetch``: ``next_addr_r`` of each queue
     - the queue has room to fetch
     - every cycle, for all four queues
   * - ``hnl_job_cpl_writer``: ``ring_addr_r`` of each queue
     - the writer is idle and the queue has a record in order
     - every cycle, for all four queues
   * - ``hnl_power_ctrl``: ``count_r`` of an awake core
     - it steps, or it is cleared from a value other than zero
     - every cycle while the core was busy, clearing a zero count

Bytes above the count of the front end's byte buffers are zero after every load, so a
buffer that neither takes nor gives bytes keeps its value without a load. The copies of
the call's scale in the engine's vote stage (``scale_r``) load once per call, but they
are kept apart from each other for timing, and a kept register holds its value through a
multiplexer rather than a clock gate. Two data registers load in every cycle instead: the
held row of the engine's output gearbox (``held_results_r``) and the bank words of the
core's write path (``w1_*``), because an enable would put the vote's row valid or the
engine's output valid on several hundred flops (Implementation, Timing structures in the
RTL). Their inputs hold while no row or beat arrives, so they do not toggle then.

Synthesis counts the flops with an enable in its summary. In the one-core top
(``make synth SYNTH_TOPS=hnl_scpcc_top_1core``) they rose from 92,037 of 94,887 flops to
94,118 of 95,347. With ``SYNTH_CLOCK_GATING=1`` synthesis also turns the enables into
clock gates and counts the register bits behind the gates that it added, as a check. It
leaves a small set of bits that share an enable without a gate, where the gate would cost
more than it saves. The layout flow and the equivalence check take netlists without clock
gates.

.. list-table:: Register bits behind added clock gates (``make synth SYNTH_TOPS=<build> SYNTH_CLOCK_GATING=1``)
   :header-rows: 1
   :widths: 30 35 35

   * - Build
     - Before these changes
     - After
   * - ``hnl_core``
     - 22,318 of 32,837 (1,470 gates)
     - 22,432 of 32,874 (1,479 gates)
   * - ``hnl_front_end``
     - 5,942 of 6,973 (407 gates)
     - 6,264 of 7,009 (446 gates)
   * - ``hnl_encoder``
     - 12,043 of 13,179 (786 gates)
     - 13,020 of 13,508 (849 gates)
   * - ``hnl_job_mgr``
     - 12,681 of 13,235 (1,022 gates)
     - 13,039 of 13,263 (1,053 gates)

Budgets
-------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Figure
   * - Clock period
     - 2.353 ns at 425 MHz
   * - Default call
     - 213 steps, 27 cycles
   * - Default target block
     - 24 calls, 648 engine cycles; each slot finishes one every 1,296 cycles
   * - Nominal aggregate
     - 8 × 400 bits / 648 cycles × 425 MHz = 2.10 Gb/s
   * - Target
     - 2.0 Gb/s of decoded information, counted as T bits per target block, so at most
       32 lost engine cycles per target block per core; payload alone (T−C = 384) is
       2.015 Gb/s nominal
   * - Input bandwidth at 2.1 Gb/s
     - 826 LLR bytes per target block, 10.2 bytes a cycle
   * - Bytes in flight at 200-cycle latency
     - about 2 KB, within 16 bursts of up to 16 beats
   * - Macros per core
     - 58, memory by memory in the macro budget above
   * - Macros outside the cores
     - 39, memory by memory in the table of memories outside the cores
   * - Completion written flags
     - 128 per queue, 512 flops
   * - Code memory tap selects
     - about 1,100 two-input multiplexers per tap, 24 taps read from two rings (48 reads)
   * - Decision feedback
     - Eight steps a cycle, with the cycles and latency of definite decoding. One loop a
       cycle through the register read, the sign correction of J messages, the vote sign
       and the XOR update of up to 8k flips, about 1.5 ns of 2.35 ns. A register of m+8
       = 71 check positions.
   * - Stream input
     - 16 LLR bytes a beat (6.8 GB/s) against 10.2 bytes a cycle at 2.1 Gb/s. Two
       packet buffers of 3,198 bytes (about 51 kbit) in one 256 × 256 macro. A channel
       table of 16 entries with their request bits, and 16 dropped-packet counters of
       32 bits.

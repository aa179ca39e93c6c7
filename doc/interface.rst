Heinola-SCPCC interface specification
======================================

Heinola-SCPCC is seen from outside through one clock, one reset, an AXI4-Lite
register port, a 256-bit AXI4 memory master, an AXI4-Stream LLR input with its request
lines, and four interrupt lines. You load code profiles through the registers, place
descriptors in rings in memory, ring a doorbell, and collect completion records and
output buffers from memory. A decode job takes its LLRs either from memory or from the
stream input. This page gives every behaviour that is visible at those ports. The
decoder's arithmetic is specified in :doc:`fixed_point`, and the units behind the ports
in :doc:`architecture`.

Names of constants (``K_MAX``, ``REG_SH_CODE`` and so on) are those of the package
``hnl_pkg`` in ``rtl/hnl_pkg.sv``. The C header ``sw/hnl_scpcc_regs.h`` gives the
register map, the fields and the profile limits under the same names with the prefix
``HNL_`` (``HNL_REG_SH_CODE``, ``HNL_K_MAX``).

Ports
-----

Every port is synchronous to ``i_clk``. There is one clock domain.

.. list-table::
   :header-rows: 1
   :widths: 28 8 10 54

   * - Port
     - Dir
     - Width
     - Function
   * - ``i_clk``
     - in
     - 1
     - Clock, 425 MHz nominal
   * - ``i_rst_n``
     - in
     - 1
     - Synchronous reset, active low, for the whole block and both AXI interfaces
   * - ``i_s_axil_awaddr``, ``i_s_axil_awprot``, ``i_s_axil_awvalid``
     - in
     - 16, 3, 1
     - AXI4-Lite write address (``awprot`` is ignored)
   * - ``o_s_axil_awready``
     - out
     - 1
     - AXI4-Lite write address ready
   * - ``i_s_axil_wdata``, ``i_s_axil_wstrb``, ``i_s_axil_wvalid``
     - in
     - 32, 4, 1
     - AXI4-Lite write data
   * - ``o_s_axil_wready``
     - out
     - 1
     - AXI4-Lite write data ready
   * - ``o_s_axil_bresp``, ``o_s_axil_bvalid``
     - out
     - 2, 1
     - AXI4-Lite write response
   * - ``i_s_axil_bready``
     - in
     - 1
     - AXI4-Lite write response ready
   * - ``i_s_axil_araddr``, ``i_s_axil_arprot``, ``i_s_axil_arvalid``
     - in
     - 16, 3, 1
     - AXI4-Lite read address (``arprot`` is ignored)
   * - ``o_s_axil_arready``
     - out
     - 1
     - AXI4-Lite read address ready
   * - ``o_s_axil_rdata``, ``o_s_axil_rresp``, ``o_s_axil_rvalid``
     - out
     - 32, 2, 1
     - AXI4-Lite read data
   * - ``i_s_axil_rready``
     - in
     - 1
     - AXI4-Lite read data ready
   * - ``o_m_axi_awid``, ``o_m_axi_awaddr``, ``o_m_axi_awlen``, ``o_m_axi_awsize``,
       ``o_m_axi_awburst``, ``o_m_axi_awvalid``
     - out
     - 4, 40, 8, 3, 2, 1
     - AXI4 write address
   * - ``i_m_axi_awready``
     - in
     - 1
     - AXI4 write address ready
   * - ``o_m_axi_wdata``, ``o_m_axi_wstrb``, ``o_m_axi_wlast``, ``o_m_axi_wvalid``
     - out
     - 256, 32, 1, 1
     - AXI4 write data
   * - ``i_m_axi_wready``
     - in
     - 1
     - AXI4 write data ready
   * - ``i_m_axi_bid``, ``i_m_axi_bresp``, ``i_m_axi_bvalid``
     - in
     - 4, 2, 1
     - AXI4 write response
   * - ``o_m_axi_bready``
     - out
     - 1
     - AXI4 write response ready
   * - ``o_m_axi_arid``, ``o_m_axi_araddr``, ``o_m_axi_arlen``, ``o_m_axi_arsize``,
       ``o_m_axi_arburst``, ``o_m_axi_arvalid``
     - out
     - 4, 40, 8, 3, 2, 1
     - AXI4 read address
   * - ``i_m_axi_arready``
     - in
     - 1
     - AXI4 read address ready
   * - ``i_m_axi_rid``, ``i_m_axi_rdata``, ``i_m_axi_rresp``, ``i_m_axi_rlast``,
       ``i_m_axi_rvalid``
     - in
     - 4, 256, 2, 1, 1
     - AXI4 read data
   * - ``o_m_axi_rready``
     - out
     - 1
     - AXI4 read data ready
   * - ``i_llr_tvalid``
     - in
     - 1
     - Stream beat valid
   * - ``o_llr_tready``
     - out
     - 1
     - Stream beat ready. A beat is taken in every cycle in which ``i_llr_tvalid`` and
       ``o_llr_tready`` are both high.
   * - ``i_llr_tdata[127:0]``
     - in
     - 128
     - 16 LLR bytes, byte i in bits [8i+7:8i], byte 0 first in the stream
   * - ``i_llr_tkeep[15:0]``
     - in
     - 16
     - Bit i set when byte i is part of the packet
   * - ``i_llr_tlast``
     - in
     - 1
     - Last beat of a packet
   * - ``i_llr_tdest[3:0]``
     - in
     - 4
     - Stream channel of the packet
   * - ``i_llr_tuser[0]``
     - in
     - 1
     - Chain start, read on the first beat of a packet
   * - ``o_llr_request[15:0]``
     - out
     - 16
     - One request bit per stream channel
   * - ``o_irq[3:0]``
     - out
     - 4
     - Interrupt per queue, level, active high

The AXI4 master drives ``awsize``/``arsize`` = 5 (32 bytes) and ``awburst``/``arburst``
= INCR on every request. It has no lock, cache, protection, QoS or user signals; tie
them at the interconnect as the system requires.

The master keeps at most 16 reads (``AXI_MAX_READS``) and 8 writes (``AXI_MAX_WRITES``)
outstanding. A read counts from its address handshake to its last data beat, and a
write from its address handshake to its response. Every burst starts on a 32-byte
boundary, is at most 16 beats long (``AXI_MAX_BEATS``) and never crosses a 4 KB
boundary. Write data follows the order of the write addresses. Outside reset
``rready`` and ``bready`` are always high. Each client of the master has its own ID:

.. list-table::
   :header-rows: 1
   :widths: 10 12 78

   * - ID
     - Channel
     - Transfers
   * - 0
     - read
     - Descriptors
   * - 1
     - read
     - Decode input (LLR bytes)
   * - 2
     - read
     - HARQ input
   * - 3
     - read
     - Encode input
   * - 8
     - write
     - Completion records
   * - 9
     - write
     - HARQ output
   * - 10
     - write
     - Encode output
   * - 11
     - write
     - Decode output and block status words of every core

Responses to different IDs may arrive in any order, and read data beats of different
IDs may interleave. Within one ID, read data and write responses must arrive in the
order of their requests, as AXI4 requires.

Build parameter
---------------

The top module ``hnl_scpcc_top`` has one parameter.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Parameter
     - Default
     - Meaning
   * - ``NUM_CORES_P``
     - 8
     - Decoder cores, 1 to 8. ``CONFIG`` reports it, and the bits of ``CORE_AWAKE``
       and ``SLOT_BUSY`` that would belong to absent cores read 0.

Every register offset, port and record format is the same in every build.

Reset
-----

``i_rst_n`` resets every register, ring, profile slot, job, interrupt and stream
channel. While it is low, every ready and valid output of both AXI interfaces is low,
and ``o_irq``, ``o_llr_tready`` and ``o_llr_request`` are 0. The two stream outputs
also stay 0 in the cycle that ends with the first rising edge at which ``i_rst_n`` is
high. Transfers in flight on the memory bus when reset is asserted are abandoned: the
interconnect must be reset with the block. After the first rising edge with
``i_rst_n`` high, the register port accepts an access in that same cycle and the
stream port can take a beat. Every profile slot is then empty, every queue is disabled
with all indices 0, every core is asleep and no job exists. Every stream channel is
free with its request bit at 0, both packet buffers are empty and every
``STREAM_DROPPED`` counter reads 0. A packet cut by the reset is lost. Its beats that
arrive after the reset are taken as the beats of a new packet and checked as such.

Registers
---------

All registers are 32 bits at 4-byte aligned offsets. A write with partial ``wstrb``
updates only the enabled bytes. An access to an address that holds no register, or
that is not a multiple of 4, is answered with SLVERR and has no effect (reads return 0).
Reserved bits read 0 and
ignore writes. Access types: RW read-write, RO read-only (writes are SLVERR), WO
write-only (reads return 0), W1 write one to act.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 22 10 58

   * - Offset
     - Register
     - Access
     - Fields (reset value)
   * - 0x0000
     - ``ID``
     - RO
     - [31:8] block code 0x484E4C ("HNL" in ASCII), [7:0] release of the RTL, with the
       major number in [7:4] and the minor number in [3:0] (fields
       ``ID_RELEASE_MAJOR`` and ``ID_RELEASE_MINOR``). Release 1.3 reads 0x484E4C13.
   * - 0x0004
     - ``CONFIG``
     - RO
     - [7:0] cores (``NUM_CORES_P``), [15:8] queues (4), [23:16] profile slots (8)
   * - 0x0008
     - ``CTRL``
     - RW
     - [0] ENABLE (0): descriptor fetch and dispatch run only while set. Clearing it
       stops both; running jobs finish.
   * - 0x000C
     - ``STATUS``
     - RO
     - [0] BUSY: a job exists anywhere; [1] ENCODER_BUSY
   * - 0x0010
     - ``CORE_AWAKE``
     - RO
     - [7:0] one bit per core, set while the core is awake or waking (0)
   * - 0x0014
     - ``IRQ_STATUS``
     - RO
     - [3:0] the levels of ``o_irq`` (0)
   * - 0x0018
     - ``SLOT_BUSY``
     - RO
     - [15:0] one bit per job slot, slot 2c+s for core c (0)
   * - 0x0020
     - ``STREAM_STATUS``
     - RO
     - [15:0] BOUND, one bit per stream channel, set while the channel is bound to a
       job (0); [31:16] REQUEST, the levels of ``o_llr_request`` (0)
   * - 0x0040 + 4c
     - ``STREAM_DROPPED<c>``
     - RO
     - Packets of stream channel c (c = 0..15) dropped since reset, wrapping at 2^32
       (0). Which packets count is given under Stream input.

Shadow profile and commit
~~~~~~~~~~~~~~~~~~~~~~~~~

You write a profile into the shadow registers and then commit it to one of the eight
profile slots. Commit validates the shadow, computes the values derived from it, and
copies it with its permutation into the slot.

.. list-table::
   :header-rows: 1
   :widths: 10 22 10 58

   * - Offset
     - Register
     - Access
     - Fields (all reset to 0)
   * - 0x0100
     - ``SH_CODE``
     - RW
     - [2:0] k, [13:8] m, [18:16] J, [21:20] m_sc, [26:24] w
   * - 0x0104
     - ``SH_BLOCK``
     - RW
     - [10:0] T, [17:16] CRC select (0 none, 1 CRC-16, 2 CRC-24, 3 CRC-32)
   * - 0x0108
     - ``SH_SCHED``
     - RW
     - [2:0] I_V, [7:4] I_H, [11:8] minimum sweeps for early termination, [12] change
       window, [13] CRC next, [14] first sweep reverse, [15] decision feedback
       (``fixed_point.rst``, Decision feedback), [19:16] min-sum offset, [28:24]
       extrinsic scale (value/16)
   * - 0x010C
     - ``SH_PUNCT``
     - RW
     - [5:0] puncture period P
   * - 0x0110
     - ``SH_PUNCT_MASK0``
     - RW
     - Keep mask of the upper component, bit n mod P for parity step n
   * - 0x0114
     - ``SH_PUNCT_MASK1``
     - RW
     - Keep mask of the lower component
   * - 0x0118
     - ``SH_CRC_POLY``
     - RW
     - CRC polynomial in the low C bits, x^C implicit
   * - 0x011C
     - ``SH_CRC_INIT``
     - RW
     - CRC initial value in the low C bits
   * - 0x0120 + 8i
     - ``SH_TAPS_G<i>_LO``
     - RW
     - Taps 0 to 3 of generator i (i = 0..3), tap j in bits [8j+5:8j]
   * - 0x0124 + 8i
     - ``SH_TAPS_G<i>_HI``
     - RW
     - Taps 4 and 5 of generator i in bits [5:0] and [13:8]
   * - 0x0140
     - ``SH_PERM_INDEX``
     - RW
     - [9:0] permutation index
   * - 0x0144
     - ``SH_PERM_DATA``
     - RW
     - [9:0] entry Π(index). A write stores the entry and increments the index, wrapping
       from 1,023 to 0; a read returns the entry at the index and leaves it unchanged.
       The entries are not reset. Write the first T before a commit.
   * - 0x0150
     - ``COMMIT``
     - WO
     - [2:0] target profile slot. The write starts a commit.
   * - 0x0154
     - ``COMMIT_STATUS``
     - RO
     - [0] BUSY, [1] DONE (set when a commit ends, cleared by the next COMMIT write),
       [15:8] error code, [18:16] slot of the last commit, [31:20] error detail
   * - 0x0158
     - ``PROFILE_VALID``
     - RO
     - [7:0] one bit per profile slot holding a committed profile (0)

The three early-termination bits of ``SH_SCHED`` select the rule of
:doc:`fixed_point`. Change window 0 makes the no-change rule watch the target block,
and 1 every decision that the window's lower calls write. CRC next 0 makes the CRC
rule check the target block, and 1 the target block and the next one. First sweep
reverse 1 runs the first sweep of every window in reverse and the second forward, in
jobs with early termination on. Jobs with early termination off ignore it. Every value
of the three bits is legal, so commit has no check for them. With all three at 0 both
rules look at the target block alone and every window starts with a forward sweep.
The profile that meets the early-termination target sets all three to 1 with a
minimum of one sweep (``SH_SCHED`` = 0x0C017141 with the default offset and scale).

Only the first J taps of the first k generators and the first T permutation entries
are used. Taps within a generator may be written in any order.

From a ``COMMIT`` write until its result is posted, ``COMMIT_STATUS.BUSY`` is 1 and the
shadow is locked: writes to any shadow register, to ``SH_PERM_INDEX`` and
``SH_PERM_DATA``, and to ``COMMIT`` are answered SLVERR and have no effect. Reads are
allowed. A commit waits for profile copies of its slot that are in progress, blocks new
copies of that slot until it ends, and goes ahead of copies that arrive while it waits.
A job therefore copies either the old or the new profile, never a mixture, and a
committed profile never changes under a running job.

Commit checks the shadow in the order of the codes below and reports the lowest
failing code. A rejected commit leaves the slot unchanged. A commit scans the
permutation and then writes it into the slot, T/16 cycles each, so it ends within
T/8 + 64 cycles after any copies of its slot have ended.

.. list-table::
   :header-rows: 1
   :widths: 8 24 68

   * - Code
     - Name
     - Rejected when (detail)
   * - 0
     - ``OK``
     - Committed
   * - 1
     - ``ERR_K``
     - k is 0 or above 4
   * - 2
     - ``ERR_M``
     - m is 0 (above 63 cannot be written)
   * - 3
     - ``ERR_J``
     - J is neither 4 nor 6
   * - 4
     - ``ERR_MSC``
     - m_sc is neither 1 nor 2
   * - 5
     - ``ERR_W``
     - w is below m_sc+1 or above 6
   * - 6
     - ``ERR_T``
     - T is 0, not a multiple of 16, or above 1,024
   * - 7
     - ``ERR_WT``
     - w·T is above 4,096
   * - 8
     - ``ERR_T_SUBBLOCK``
     - T is below 16·(m_sc+1)
   * - 9
     - ``ERR_IV``
     - I_V is 0 or above 4
   * - 10
     - ``ERR_IH``
     - I_H is 0 or above 8
   * - 11
     - ``ERR_MIN_SWEEPS``
     - The minimum sweep count is 0 or above I_H
   * - 12
     - ``ERR_PUNCT_PERIOD``
     - P is 0 or above 32
   * - 13
     - ``ERR_CRC_LEN``
     - The CRC length C is T or more
   * - 14
     - ``ERR_TAP_RANGE``
     - A used tap is above m (generator index)
   * - 15
     - ``ERR_TAP_REPEAT``
     - Two used taps of one generator are equal (generator index)
   * - 16
     - ``ERR_PERM_RANGE``
     - An entry Π(p), p < T, is T or more (first such p)
   * - 17
     - ``ERR_PERM_BANK``
     - An aligned group of 16 positions has two entries in one bank, bank = Π(p) mod 16
       (first position p of the failing group)
   * - 18
     - ``ERR_PERM_BIJECTION``
     - An entry repeats an earlier one (first p whose entry was seen before)

Queue registers
~~~~~~~~~~~~~~~

Each queue q = 0..3 has the block of registers below at 0x1000 + 0x100·q.

.. list-table::
   :header-rows: 1
   :widths: 8 20 10 62

   * - Offset
     - Register
     - Access
     - Fields (all reset to 0)
   * - 0x00
     - ``Q_CTRL``
     - RW
     - [0] ENABLE, [1] HIGH_PRIORITY, [2] ABORT (W1, reads 1 while the abort runs),
       [3] IRQ_ENABLE
   * - 0x04
     - ``Q_STATUS``
     - RO
     - [0] ENABLED, [1] HALTED, [2] ABORTING, [3] ABORT_DONE, [4] IRQ (the line's
       level), [11:8] halt cause (0 none, 1 descriptor read error, 2 completion write
       error)
   * - 0x08
     - ``Q_DESC_BASE_LO``
     - RW
     - Descriptor ring base [31:0], 64-byte aligned (bits [5:0] read 0)
   * - 0x0C
     - ``Q_DESC_BASE_HI``
     - RW
     - Descriptor ring base [39:32] in [7:0]
   * - 0x10
     - ``Q_DESC_SIZE``
     - RW
     - [3:0] log2 of the ring's entries, 0 to 15
   * - 0x14
     - ``Q_DESC_TAIL``
     - RW
     - [15:0] producer index, the doorbell
   * - 0x18
     - ``Q_DESC_HEAD``
     - RO
     - [15:0] consumer index: descriptors fetched (or discarded by an abort)
   * - 0x20
     - ``Q_CPL_BASE_LO``
     - RW
     - Completion ring base [31:0], 32-byte aligned (bits [4:0] read 0)
   * - 0x24
     - ``Q_CPL_BASE_HI``
     - RW
     - Completion ring base [39:32] in [7:0]
   * - 0x28
     - ``Q_CPL_SIZE``
     - RW
     - [3:0] log2 of the ring's entries, 0 to 15
   * - 0x2C
     - ``Q_CPL_HEAD``
     - RO
     - [15:0] producer index: every record below it is written and can be read
   * - 0x30
     - ``Q_CPL_TAIL``
     - RW
     - [15:0] consumer index: records acknowledged by software
   * - 0x34
     - ``Q_IRQ_COUNT``
     - RW
     - [15:0] pending-record threshold (0 disables the count rule)
   * - 0x38
     - ``Q_IRQ_TIMEOUT``
     - RW
     - [31:0] timeout in cycles (0 disables the timeout rule)
   * - 0x3C
     - ``Q_DROPPED``
     - RO
     - Record positions dropped after a failed record write, cleared when the queue is
       enabled
   * - 0x40
     - ``Q_ABORT_FIRST``
     - RO
     - [15:0] ring index of the first descriptor discarded by the last abort
   * - 0x44
     - ``Q_ABORT_COUNT``
     - RO
     - [15:0] number of descriptors discarded by the last abort

Ring indices are free-running 16-bit counters. Entry ``i`` of a ring of 2^S entries
sits at base + (i mod 2^S) times the entry size. A descriptor ring holds work while
``Q_DESC_HEAD`` differs from ``Q_DESC_TAIL``. A doorbell that would make more than 2^S
descriptors pending, or a ``Q_CPL_TAIL`` write that would acknowledge records below
which ``Q_CPL_HEAD`` has not yet moved, is answered SLVERR and has no effect. Base and
size registers can be written only while the queue is disabled and has no job in
flight, otherwise SLVERR.

Each fetched job takes the next position of the completion ring, and its record is
written to that position only. The block fetches a job only while its position is
below ``Q_CPL_TAIL`` + 2^S and below ``Q_CPL_HEAD`` + 128, so a record never
overwrites one that you have not acknowledged. A job is in flight from its fetch until
``Q_CPL_HEAD`` has passed its position. A job at a position counted in ``Q_DROPPED``
is in flight until it has stopped and any write of its record has been answered.

A ``Q_CTRL`` write with ENABLE = 1 while the queue is disabled enables it and starts
fetching from ``Q_DESC_HEAD``. It also clears HALTED, the halt cause, ABORT_DONE and
``Q_DROPPED``. After a failed record write the next job takes the position at which
``Q_CPL_HEAD`` stopped. A write with ENABLE = 1 while the queue is enabled changes only
the other fields. A halt and an abort clear ENABLE. Clearing ENABLE stops fetching and
dispatch. Jobs already running complete normally, and jobs fetched but not yet started
wait until the queue is enabled again. A ``Q_CTRL`` write is answered SLVERR with no
effect while the queue is aborting. A write with ENABLE = 1 and ABORT = 0 is also
refused after a descriptor read error or a failed record write until the queue has
halted with no job in flight, and while a halted queue still has a job in flight, even
if ENABLE is still set. Outside an abort every other ``Q_CTRL`` write is taken, so in
these windows you can clear ENABLE, abort the queue, or change HIGH_PRIORITY and
IRQ_ENABLE with ENABLE = 0, which take effect at once. A write with partial ``wstrb``
is judged on its merged value, so one that leaves out byte 0 keeps ENABLE as it reads
and counts as ABORT = 0.

Normal operation
----------------

For each queue, you set the ring bases and sizes, the priority and the interrupt
rules, and enable the queue. To post jobs, you write descriptors into ring entries
``Q_DESC_TAIL`` onwards and then write the new tail to ``Q_DESC_TAIL``.

The block fetches a descriptor only while the queue's completion ring has room for the
record of that job on top of every record of the queue still in flight, while the
job's record position lies within 128 positions of ``Q_CPL_HEAD``, and while the
completion buffer keeps every other queue its reserve. The buffer has 32 entries
shared by the four queues, and each queue has a reserve of 4. A fetch needs more free
entries than the other queues lack of their reserves, counting for each other queue 4
less the entries it holds, or none once it holds 4 or more. A queue that holds fewer
than 4 entries can therefore always fetch, and one queue holds at most 20. A job holds
its entry from its fetch until its record's write response has arrived. Dispatch
serves the high priority class first and goes round robin among the queues inside a
class. A queue dispatches its own jobs in ring order. A queue whose next job waits for
the busy encoder does not block the other queues.

A job slot holds up to two decode jobs. It can take a job when it holds none, or when
it holds one job whose input has been read in full (every transmission of it has
loaded). Decode jobs go to an awake core, to the first slot found in this order:

1. a slot that holds no job;
2. a slot whose one job has made its last call and waits only for its output writes;
3. any other slot that can take a job.

Within each tier the lowest slot (2c+s) is chosen. A sleeping core is woken only when
no awake core has a slot that can take the job, and then the lowest-numbered sleeping
core with a free slot, one core at a time. Waking takes 2 cycles, and ``CORE_AWAKE``
shows the core from the start of its wake. An awake core goes back to sleep after 16
consecutive cycles in which both of its slots and its decoder are idle and no job is
dispatched to it.

The jobs of one slot complete in the order they were dispatched to it, whatever their
queues. A record of one queue can therefore wait for the completion of an older job of
another queue that shares its slot. ``SLOT_BUSY`` shows a slot as busy while it holds
a job.

Every job produces exactly one completion record at its own position, written once
the job has ended and every write of the job has its response, whatever the state of
older jobs of the queue. Records of one queue can therefore reach memory out of ring
order. ``Q_CPL_HEAD`` advances in ring order, one position a cycle, over positions whose
record write has had an OKAY response, so it shows every record exactly once and in
queue order. You read records only from ``Q_CPL_TAIL`` up to ``Q_CPL_HEAD``. Entries at
and beyond ``Q_CPL_HEAD`` can already hold records written ahead, or stale records, and
must not be read. You acknowledge records by advancing ``Q_CPL_TAIL``.

A queue can run up to 128 jobs past an unfinished oldest job. When the oldest job ends
and its record is written, ``Q_CPL_HEAD`` moves over it and every record written ahead
of it, one position a cycle.

Interrupts
~~~~~~~~~~

``o_irq[q]`` is high while ``IRQ_ENABLE`` is set and any of these holds:

- pending records (``Q_CPL_HEAD`` − ``Q_CPL_TAIL``) are at least ``Q_IRQ_COUNT``, which
  is not 0. Records written ahead of the head do not count;
- a timer has reached ``Q_IRQ_TIMEOUT``, which is not 0. The timer counts cycles while
  pending records exist, and restarts at 0 when the pending count becomes 0 and on
  every write to ``Q_CPL_TAIL``;
- the queue is HALTED or ABORT_DONE is set.

Acknowledging records clears the first two conditions. Enabling the queue again clears
the third. ``o_irq`` and ``IRQ_STATUS`` follow these conditions at most 8 cycles late.

Descriptor
----------

A descriptor is 64 bytes, little-endian.

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Offset
     - Field
     - Meaning
   * - 0x00
     - ``CONTROL``
     - [1:0] operation (1 encode, 2 decode), [6:4] profile slot, [8] early
       termination, [9] HARQ combine and [10] HARQ store (all three decode only,
       ignored by an encode), [11] STREAM (decode input from the stream), [15:12]
       CHANNEL (stream channel, read only with STREAM set),
       [31:16] chain length L (1 to 65,535)
   * - 0x04
     - ``TAG``
     - Copied into the completion record
   * - 0x08
     - ``IN_ADDR``
     - Input buffer, 64 bits (payload bits to encode, or LLR bytes to decode). Unused
       with STREAM set.
   * - 0x10
     - ``OUT_ADDR``
     - Output buffer, 64 bits (transmission stream, or decoded payloads)
   * - 0x18
     - ``STATUS_ADDR``
     - Block status words (decode)
   * - 0x20
     - ``HARQ_IN_ADDR``
     - Stored LLRs read for combining (decode with combine)
   * - 0x28
     - ``HARQ_OUT_ADDR``
     - Combined LLRs written back (decode with store)
   * - 0x30
     - ``IN_LEN``
     - Input length in bytes. Unused with STREAM set.
   * - 0x34
     - ``OUT_LEN``
     - Output length in bytes
   * - 0x38
     - ``STATUS_LEN``
     - Status buffer length in bytes
   * - 0x3C
     - ``HARQ_LEN``
     - Length of each HARQ buffer in bytes

A descriptor that cannot be read gets a record with tag 0 and operation 0.
Buffers may start at any byte address. Address bits above bit 39 must be 0.
Let K_0 and K_1 be the kept parity bits of a column for the two components, N the
parity steps of a column, and C the CRC length. A job needs:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Buffer
     - Bytes needed
   * - Encode input
     - L·(T−C)/8
   * - Encode output
     - ceil((L·T + (L+m_sc)·(K_0+K_1)) / 8)
   * - Decode input (memory)
     - L·T + (L+m_sc)·(K_0+K_1)
   * - Decode output
     - L·(T−C)/8
   * - Decode status
     - 4·L
   * - HARQ input and output (if used)
     - L·T + (L+m_sc)·2N

A job whose buffers are shorter completes with ``LENGTH_ERROR`` and no block before
any transfer. Unused buffers are not checked, and the input of a stream job is not a
buffer. Every write is checked against the bounds
of its buffer, registered when the job starts, and a write outside them is never issued.

Completion record
-----------------

A completion record is 32 bytes.

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Offset
     - Field
     - Meaning
   * - 0x00
     - ``TAG``
     - The descriptor's tag (0 for a descriptor that could not be read)
   * - 0x04
     - ``STATUS``
     - [7:0] status code, [9:8] operation as read from the descriptor (0 for one that
       could not be read), [31:16] ring index of the descriptor
   * - 0x08
     - ``BLOCKS``
     - Target blocks completed and written (encode: blocks read and encoded)
   * - 0x0C
     - ``CRC_PASSES``
     - Blocks whose CRC passed (encode: 0)
   * - 0x10
     - ``CALLS``
     - Component decoder calls of the job (encode: 0)
   * - 0x14
     - ``MEM_ACCESSES``
     - Accesses of the job to the memories of its core (see below)
   * - 0x18
     - reserved
     - 0
   * - 0x1C
     - reserved
     - 0

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - Code
     - Name
     - Meaning
   * - 0
     - ``OK``
     - Every block done
   * - 1
     - ``PROFILE_EMPTY``
     - The profile slot held no committed profile; nothing was transferred
   * - 2
     - ``LENGTH_ERROR``
     - A buffer is too short; nothing was transferred
   * - 3
     - ``BUS_ERROR``
     - A transfer of the job got SLVERR or DECERR; blocks written before it are counted
   * - 4
     - ``ABORTED``
     - The queue was aborted; blocks written before it are counted
   * - 5
     - ``DESC_ERROR``
     - The descriptor could not be read; the queue halts once the head passes this record
   * - 6
     - ``BAD_DESCRIPTOR``
     - The operation field is neither 1 nor 2, L is 0, or an encode descriptor has
       STREAM set; nothing was transferred
   * - 7
     - ``STREAM_ERROR``
     - A packet of the job broke the framing rules of the stream input; blocks written
       before it are counted

Memory access count
~~~~~~~~~~~~~~~~~~~

``MEM_ACCESSES`` counts the accesses of a decode job to the memories of its core. Each
memory is one logical memory, however it is split into banks or macros, and each of its
ports adds one in every cycle in which the port's enable is asserted for the job. The
channel store (SYS) and the two extrinsic stores (E1, E2) have a read port and a write
port, which count separately. The parity store and the job slot's permutation copy have
one port each. The hard decisions are held in registers and are not counted. Encode
jobs count 0.

A group is 16 column positions of a call. A group lies in the chain when it belongs to
a sub-block of a block b with 0 ≤ b < L. Groups of the zero-padded blocks at the chain
ends are not read or written.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Memory
     - Accesses of one job
   * - SYS
     - One read for every group in the chain of every call. One write for every row of
       16 LLRs loaded, T/16 for each of the L transmissions that carry a block.
   * - E1, E2
     - An upper call reads E2 and writes E1, and a lower call reads E1 and writes E2,
       once for every group in the chain. Before a block is loaded, its buffer is
       cleared with ceil(T/128) writes to E1 and as many to E2.
   * - Parity store
     - ceil(N/32) reads for every call. ceil(N/32) writes for each component of every
       one of the L + m_sc transmissions.
   * - Permutation copy
     - T/16 writes when the profile is copied at the start of the job. One read for
       every group in the chain of a lower call.

For a job that runs to the end, with s_t sweeps on target block t and G_c groups of
column c in the chain, the count is

   Σ_t s_t · I_V · Σ_c (7·G_c + 2·ceil(N/32))
   + L·T/16 + 2·(L + m_sc)·ceil(N/32) + 2·L·ceil(T/128) + T/16

where the inner sum runs over the columns of the window of target t. The default
profile with L = 4 and all four sweeps on every target counts 7,507. A job that ends
with ``LENGTH_ERROR`` has made its permutation copy and counts T/16, and a job that
ends with ``PROFILE_EMPTY``, ``BAD_DESCRIPTOR`` or ``DESC_ERROR`` counts 0. A job that
stops with ``ABORTED``, ``BUS_ERROR`` or ``STREAM_ERROR`` counts the accesses it made,
which are never more than those of the whole job. The count saturates at 2^32 − 1.

A stream job counts exactly what the same job counts with memory input, because its
loads write the same rows. The stream port and the packet buffer add nothing. A load
that ends without store writes (a framing error or a withdrawn request) adds nothing
either.

Block status word
-----------------

A decode job writes one 32-bit word per target block t at ``STATUS_ADDR`` + 4t, after
the block's payload.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Bits
     - Meaning
   * - [1:0]
     - CRC result: 0 no CRC (C = 0), 1 pass, 2 fail
   * - [3:2]
     - Stop reason: 0 all I_H sweeps, 1 CRC pass, 2 no change over a sweep
   * - [11:8]
     - Sweeps run
   * - [24:16]
     - Component calls used for this target block
   * - others
     - 0

The stop reason names the early-termination rule that fired at the end of the last
sweep run, even when that sweep was the I_H-th. When both rules fire in one sweep, the
reason is 1. Reason 0 means that early termination was off or that neither rule fired.
Reason 1 with CRC next set means that the target block and block t+1 both passed, or
the target alone in the last window of the chain. The CRC result in [1:0] always
describes the target block alone, at the window end. The sweeps field counts the
sweeps of this target's window only, and the calls field is 2 · (window width) · I_V
times that count, where the window width is min(w, L+m_sc−t).

Data formats
------------

Payload
  Block t's T−C payload bits, bit i at byte i/8, bit i mod 8 (first bit in the least
  significant bit). Encode input and decode output hold block t at offset t·(T−C)/8.

Transmission stream
  Transmissions t = 0 .. L+m_sc−1 in order. Transmission t holds the T systematic bits
  of block t (only for t < L, payload then CRC), then the kept parity bits of upper
  column t in step order, then those of lower column t. The encoder writes the whole
  chain as one bit stream, bit i at byte i/8, bit i mod 8, with the last byte padded
  with zeros.

LLR bytes
  The decoder reads one signed byte per bit of the transmission stream, in the same
  order, with no padding. A positive value means 0. Each value is saturated to
  −31..+31 before it enters the decoder's stores, after any HARQ combining.

HARQ buffer
  One signed byte per bit of every transmission with punctured parity restored as 0:
  transmission t starts at byte min(t, L)·T + t·2N and holds T systematic bytes (t < L),
  then N upper and N lower parity bytes. With combine set, each received byte is added
  to the HARQ input byte with saturation to −127..+127, and the sum is what is decoded
  (then saturated to −31..+31). With store set, the sums are written to the HARQ output
  buffer; without combine, the received bytes themselves (erasures as 0). The HARQ
  input is never written, so a job that fails can be retried from the same values.
  The two addresses may be equal, in which case a failed job leaves the buffer partly
  combined.

The code construction and the CRC are specified in :doc:`fixed_point`.

Stream input
------------

A decode job whose descriptor has STREAM set takes its LLRs from the AXI4-Stream port
rather than from ``IN_ADDR``. The port is a slave on ``i_clk`` and carries 16 LLR bytes
a beat. Everything else about the job is as with memory input: the profile, HARQ
combine and store, decoding, the output, the block status words and the record.

Packets
~~~~~~~

A packet carries one transmission t of one chain. Its bytes are those that memory
input holds for t, in the same order (LLR bytes under Data formats), so a packet has

   B_t = T·[t < L] + K_0 + K_1

bytes, where [t < L] is 1 for a transmission that carries a block and 0 otherwise. The
largest packet that the profile limits allow has 3,198 bytes (k = 1, T = 1,024,
m = 63, nothing punctured). A transmission with B_t = 0 has no packet. That happens
for t ≥ L when the keep masks keep no parity step of the column.

Every beat of a packet but the last has ``i_llr_tkeep`` = 0xFFFF. The last beat has
``i_llr_tkeep`` = 2^n − 1 for some n from 1 to 16, so a packet of b beats holds
16·(b−1) + n bytes. Bytes whose keep bit is 0 are ignored. ``i_llr_tdest`` names the
packet's channel and must hold the same value on every beat of it. The block takes
the channel from the first beat. ``i_llr_tuser[0]`` marks transmission 0 of a chain.
It is read on the first beat of a packet only, and no other packet of a chain may
carry it. The beats of one packet follow each other on the port, and a packet of
another channel starts only after its TLAST.

Channels and dispatch
~~~~~~~~~~~~~~~~~~~~~

CHANNEL selects one of 16 stream channels. A channel is bound to at most one job at a
time. It is bound when the job is dispatched. It is freed once the job has asked for
its last transmission and the TLAST beat of the packet of its last transmission with
bytes has been taken, or when the job completes, whichever comes first.
``STREAM_STATUS.BOUND`` shows the bound channels.

A stream job is dispatched only while its channel is free. A queue whose next job
names a bound channel waits, and the other queues go on, as when the next job waits
for the busy encoder. Because a waiting job holds up its whole queue, software that
runs several channels does best to spread them over queues. The next job of a channel
can be dispatched as soon as the previous one has taken its last packet, so its
setup overlaps the end of the previous job as with memory input.

You must post the jobs of one channel to one queue, in the order of their chains. The
order of jobs of one channel that are posted to different queues is not defined.

Requests
~~~~~~~~

Flow control is by request. ``o_llr_request[c]`` is high while the job bound to
channel c has asked for its next transmission and no packet of channel c has started
since. A job asks for each of its transmissions with bytes once, in order, and for
one at a time. The request for t+1 is raised only after the packet for t has
started, and it can rise while that packet is still arriving. A job can ask well
ahead of its decoding, as far as its slot's stores have room for the transmission. A
transmission without bytes raises no request and is loaded at once.

The bit rises in the cycle after the job's loader has asked for the transmission. It
falls in the cycle after the first beat of a packet of channel c is taken, unless that
packet is dropped to resynchronize the channel (Chain start, below).

The source must send a packet of channel c only after it has seen
``o_llr_request[c]`` high, and one packet for each request. It may send the first
beat in the cycle in which it first sees the bit high. When several bits are high,
the source can send their packets in any order.

In the example below the loader of the job bound to channel 2 asks for transmission 0
in cycle 0 and for transmission 1 in cycle 5. The packet of transmission 0 ends in
cycle k, after which the source can send the packet of transmission 1.

::

   i_clk cycle          0   1   2   3   4   5   6   7  ...  k  k+1
   o_llr_request[2]     0   1   1   1   0   0   1   1  ...  1   1
   i_llr_tvalid         0   0   0   1   1   1   1   1  ...  1   0
   o_llr_tready         1   1   1   1   1   1   1   1  ...  1   1
   i_llr_tdest          -   -   -   2   2   2   2   2  ...  2   -
   i_llr_tuser[0]       -   -   -   1   -   -   -   -  ...  -   -
   i_llr_tlast          -   -   -   0   0   0   0   0  ...  1   -

Taking packets
~~~~~~~~~~~~~~

The block holds two packet buffers, each the size of the largest packet, so one
packet can fill while the other loads into a slot's stores. A buffer is freed once
the last byte of its packet has been loaded. Once the first beat of a packet has been
taken, ``o_llr_tready`` is high in every cycle up to and including its TLAST beat,
whether the packet is kept or dropped. Before a packet's first beat it is high while
a buffer is free. While both buffers hold a packet, a first beat that the table below
drops whole or finds to be a misplaced mark (``i_llr_tuser[0]`` = 1 where t > 0 was
asked for) is taken at once, and one that would fill a buffer waits until a buffer is
freed, so ``o_llr_tready`` then depends on ``i_llr_tdest`` and ``i_llr_tuser[0]``. No
packet is dropped for want of room.

The first beat of a packet of channel c decides what happens to the whole packet,
from ``o_llr_request[c]`` in the cycle in which the beat is taken, from the
transmission that the request asks for and from the channel's count of chains to skip
(Chain start, below):

.. list-table::
   :header-rows: 1
   :widths: 38 46 16

   * - First beat
     - Outcome
     - ``STREAM_DROPPED<c>``
   * - ``o_llr_request[c]`` low, including a channel that is not bound
     - Dropped whole
     - +1
   * - ``o_llr_request[c]`` high for transmission 0, and ``i_llr_tuser[0]`` = 0 or
       the count of chains to skip above zero
     - Dropped whole, and the request stays high
     - +1
   * - ``o_llr_request[c]`` high for a transmission t > 0, ``i_llr_tuser[0]`` = 1
     - Framing error
     - no change
   * - ``o_llr_request[c]`` high, any other case
     - Answers the request and fills a buffer
     - no change

A packet that is dropped whole is taken up to and including its TLAST beat and
discarded without any check. A packet that answers its request without a framing
error becomes the load of transmission t of its job once its TLAST beat is taken.

Framing errors
~~~~~~~~~~~~~~

A packet that answers a request is a framing error when any of these holds:

- its byte count differs from B_t, whether it is shorter or longer;
- a beat before TLAST has ``i_llr_tkeep`` other than 0xFFFF, or the TLAST beat has a
  keep value of 0 or one that is not contiguous from byte 0;
- it carries ``i_llr_tuser[0]`` = 1 where a transmission t > 0 was asked for.

The packet is taken up to its TLAST beat and dropped, also when it is longer than a
buffer, and ``STREAM_DROPPED<c>`` does not count it. Its load writes no rows of the
stores. The job is marked, stops at its next call boundary, drains its transfers,
drops its unfinished blocks and completes with ``STREAM_ERROR``, as after a bus
error. Blocks written before the stop are counted.

Chain start
~~~~~~~~~~~

The first request of a job asks for transmission 0 of its chain, which only a packet
with ``i_llr_tuser[0]`` = 1 can answer. An unmarked packet that arrives instead is the
rest of an earlier chain. It is dropped and counted, the request stays high, and the
channel picks up the next chain start by itself. A channel therefore recovers with
no action by software after a job that ended before its last transmission (a framing
error, a bus error, an abort, ``PROFILE_EMPTY`` or ``LENGTH_ERROR``) and after a
reset in mid-chain, while the source sends the rest of the old chain and then the next
one. Every
packet of the old chain that arrives after the stop is dropped and counted, as an
unrequested packet while the old job holds the channel and as a resynchronization
drop once the next job has asked for its first transmission.

A job that ends before the packet of its transmission 0 has started, whether it was
dispatched or not, leaves its whole chain, marked first packet included. Each channel
counts these chains to skip. While its count is above zero, a marked packet that
arrives for a first request is dropped like an unmarked one, and every marked packet
that the channel drops, unrequested or for a first request, takes one off the count.
The chains are skipped in the order of their jobs, so a job that is completed without
dispatch while the job bound to the channel still waits for its transmission 0 packet
leaves the chain after that job's chain. Descriptors that are discarded unread or
complete with ``DESC_ERROR`` or ``BAD_DESCRIPTOR`` add nothing. A reset clears the
counts, so chains left to skip at a reset are not skipped, and after it a job's first
request takes the first marked packet that arrives. The source must then drop those
chains, or you post jobs for them. A count holds at most 255, so you must not let
more than 255 jobs of one channel end before their chain start while the source still
holds their chains.

Job stops
~~~~~~~~~

A job stops early on an abort of its queue, when its record position is dropped after
a failed record write, on a bus error and on a framing error. When a job with a
request outstanding stops, the request is withdrawn at once and
``o_llr_request[c]`` falls. The load of the withdrawn transmission writes no rows of
the stores. If the packet for it has started and is not complete, the rest of it is
taken up to its TLAST beat, and the packet is dropped and counted in
``STREAM_DROPPED<c>``. An abort never waits for the stream. Packets that were complete
before the stop still load, and a stopped job makes no further request, so the
channel's next packets are dropped as unrequested until the channel is freed.

HARQ
~~~~

With HARQ combine, the HARQ input read of a transmission is issued only after the
TLAST beat of its packet has been taken. HARQ store writes the same bytes as with
memory input, and the HARQ buffer layout does not change.

Dropped packets
~~~~~~~~~~~~~~~

``STREAM_DROPPED<c>`` counts every packet of channel c that was dropped whole
(unrequested packets and resynchronization drops) and every packet cut by a job stop.
The marked first packet of a chain that the channel skips (Chain start) is counted with
the rest of that chain. It does not count framing errors, which show in the job's
record.

Errors, aborts and halts
------------------------

Bus error
  A SLVERR or DECERR response on any transfer of a job marks the job. It stops at its
  next call boundary (encode: block boundary), drains every outstanding transfer,
  drops its unfinished blocks and completes with ``BUS_ERROR``. A block whose payload
  write got the error is not counted, but its status word may already have been sent
  and is then written, because the writes of one block are issued before their
  responses return. Only the blocks that the record counts are valid.

Stream error
  A framing error on a packet of a stream job marks the job, which then stops as
  after a bus error and completes with ``STREAM_ERROR`` (Stream input, Framing errors).

Abort
  Writing 1 to ``Q_CTRL.ABORT`` stops fetching from the queue and clears ENABLE. Every
  fetched job of the queue stops at its next call boundary, including one whose window
  holds unfinished target blocks, keeps the blocks already written, drains its
  transfers and completes with ``ABORTED``. Fetched jobs not yet started complete as
  ``ABORTED`` with no blocks. Descriptors posted but not fetched are discarded, and so is
  a descriptor whose read is in flight, which takes no record position.
  ``Q_ABORT_FIRST`` receives ``Q_DESC_HEAD`` and ``Q_ABORT_COUNT`` the number of
  discarded descriptors, and ``Q_DESC_HEAD`` moves to ``Q_DESC_TAIL``. ABORT_DONE is set
  once no job of the queue is in flight. An abort of a halted queue therefore also
  ends. The queue stays disabled until you enable it again.

Descriptor read error
  The queue stops fetching at once. No descriptor read is requested after the stop. A
  read requested before it can still appear on the bus, and is then treated as a read
  in flight. A descriptor read in flight behind the failed one is
  discarded and takes no record position. Every job fetched before the failed
  descriptor completes normally, the failed entry's record is written with
  ``DESC_ERROR``, and the queue halts with cause 1 once ``Q_CPL_HEAD`` has passed that
  record, so every record before it can be read first. ``Q_DESC_HEAD`` points past the
  failed entry. You can enable the queue again only once it has halted with no job in
  flight.

Completion write error
  A record write that gets SLVERR or DECERR at position p stops fetching at once, and
  the queue keeps the lowest such position. A descriptor read in flight is discarded,
  takes no record position and is not consumed, so ``Q_DESC_HEAD`` points at it and it
  is read again after the enable. Jobs below p run on, even those not yet
  started and even if ENABLE was cleared before, their records are still written, and
  ``Q_CPL_HEAD`` still passes them, but it stops at p. The queue halts with cause 2,
  and clears ENABLE, when ``Q_CPL_HEAD`` reaches p. Every record at p or above is
  dropped, whether it was already written ahead, is being written or belongs to a job
  that ends later. A record written ahead stays in memory but is never shown.
  ``Q_DROPPED`` counts the positions fetched from p up, and is final once no job of the
  queue is in flight. Jobs at p or above that are still running stop at their next
  call boundary as for an abort, and jobs at p or above that have not started are not
  dispatched. A job has started once the block has chosen its slot or the encoder,
  and no job at or above p is chosen from the cycle after the failed response. A job
  chosen in that response's own cycle reaches its slot four cycles later and stops at
  once. ``Q_CPL_HEAD`` plus ``Q_DROPPED`` then equals the number of positions
  fetched. An abort is taken as on any other queue. It also stops the jobs below p,
  whose records are then written with ``ABORTED``, and it ends with ABORT_DONE once no
  job of the queue is in flight, with HALTED set as well. You can enable the queue again
  only once it has halted with no job in flight, and the next job then takes position
  p, so the ring goes on at ``Q_CPL_HEAD``. After a dropped record, completion positions
  no longer follow descriptor indices, and you match records to descriptors by the ring
  index in each record's ``STATUS``.

  For example, take ``Q_CPL_HEAD`` at 10 while job 10 runs, with record 11 already
  written and the write of record 12 failed. Fetching stops. When job 10 ends, record 10
  is written and the head passes 10 and 11 and stops at 12, where the queue shows
  HALTED. Records 10 and 11 can be read, and ``Q_DROPPED`` is the number of positions
  fetched from 12 up. If you write ``Q_CTRL.ABORT`` = 1 while job 10 runs, the abort is
  taken. Job 10 stops at its next call boundary and record 10 says ``ABORTED``. The head
  passes 10 and 11 as before and HALTED shows at 12, and ABORT_DONE follows once no job
  of the queue is in flight.

Bad descriptor
  A descriptor whose operation is neither encode nor decode, whose L is 0, or that asks
  for an encode with STREAM set is not dispatched. Its record says ``BAD_DESCRIPTOR`` at its own position, and the queue
  goes on.

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Case
     - Outcome
   * - Doorbell while a fetch of the same queue is in progress
     - Both take effect. The fetch in progress completes, and the new tail is seen by
       the next fetch decision.
   * - Commit while a job copies the same profile slot
     - The commit waits for the copy to end. The job runs with the old profile.
   * - Job starting while a commit to its profile slot waits or runs
     - The copy waits for the commit to end and takes the new profile.
   * - Shadow write while a commit is busy
     - SLVERR, no effect.
   * - Abort while a completion record of the queue is being written
     - The write completes and counts. Jobs still running or not yet started complete
       with ``ABORTED`` records.
   * - Record written ahead while ``Q_CPL_HEAD`` waits for an older job
     - The record stays in memory at its position and is not shown. ``Q_CPL_HEAD``
       passes it in the cycle after it passes the older record.
   * - Record write response in a cycle in which ``Q_CPL_HEAD`` moves over lower
       positions
     - Both take effect. The head passes the new record once it reaches it, one
       position a cycle.
   * - Failed record write while a lower record of the queue is being written
     - The lower record's write completes and is shown if it gets an OKAY response.
   * - Two failed record writes of one queue
     - The lower position counts. The head stops there, and ``Q_DROPPED`` counts from
       there.
   * - Failed record write while ``Q_CPL_HEAD`` is below p and a job below p runs
     - The job runs to its end, its record is written and shown, and the queue shows
       HALTED once the head reaches p.
   * - ``Q_CTRL`` write with ENABLE = 1 after a failed record write, while a job of the
       queue is in flight
     - SLVERR, no effect. The same write after the last job has left is taken, and the
       next job takes position p.
   * - Abort after a failed record write
     - Taken. Jobs below p stop at their next call boundary and their records are
       written with ``ABORTED``, the head passes them and stops at p, where the queue
       shows HALTED. ABORT_DONE follows once no job of the queue is in flight. An
       abort of a queue that has already halted with no job in flight ends at once.
   * - ``Q_CTRL`` write with ENABLE = 1 after a descriptor read error, before the
       queue halts
     - SLVERR, no effect, even if the queue was disabled and has no job running. The
       error record is in flight until ``Q_CPL_HEAD`` passes it.
   * - ``Q_CTRL``, base or size write in the cycle of a halt, a failed record write
       response, a descriptor read error, the end of an abort or the departure of the
       queue's last job in flight
     - Order free. The write is judged and takes effect either before or after the
       event, and its answer matches its effect: SLVERR with no effect, or OKAY with
       the effect.
   * - Descriptor read error while a later descriptor read of the queue is in flight
     - The later descriptor is discarded, takes no record position and is not consumed,
       so ``Q_DESC_HEAD`` points at it.
   * - Last beat of a descriptor of the queue that arrives within 2 cycles before a
       failed record write response
     - Order free. The descriptor either takes a position at or above p, which is
       dropped and counted in ``Q_DROPPED``, or is discarded and read again after the
       enable. ``Q_DESC_HEAD`` shows which.
   * - Abort while a descriptor fetch of the queue is in flight
     - The descriptor being fetched is discarded with the unfetched ones and counted in
       ``Q_ABORT_COUNT``, and ``Q_ABORT_FIRST`` names it.
   * - Two writes to one register
     - AXI4-Lite writes are taken one at a time in arrival order, and the later
       value stands.
   * - Read and write on the register port in one cycle
     - Order free. Each sees the register either before or after the write.
   * - ``Q_CPL_TAIL`` write in the cycle a record is counted
     - Both take effect, and the interrupt conditions use the new values in the next
       cycle.
   * - Reset during traffic
     - Everything returns to the reset state at the next clock edge. Memory contents
       written so far stay. The interconnect must be reset too.
   * - Two queues ready in one class
     - Round robin, starting after the queue served last.
   * - Encode and decode jobs at once
     - Independent. Encode jobs use the encoder, decode jobs the cores.
   * - Abort of the queue of one of the two jobs that share a slot
     - Only the job of the aborted queue stops. The other job runs on, and the older
       of the two still completes first.
   * - Abort in the cycle in which the completion of a slot's older job is taken
     - The stop reaches only the jobs of the aborted queue, whichever of them was
       older before that cycle.
   * - Abort that reaches a decode job after its last block and status word are
       written, before its completion is taken
     - Order free. The record reads ``OK`` or ``ABORTED``, and in both cases counts
       every block written.
   * - Commit to a profile slot between the copies of two jobs of one job slot
     - Each job runs with the profile it copied. The older job keeps the old profile
       to its end.
   * - Abort or bus error while a window takes its early-termination verdict
     - The verdict completes. When it stops the window, or when it follows the window's
       I_H-th sweep, the target block and its status word are written. The job then
       stops before its next call.
   * - First beat of a packet of channel c in the cycle in which the job bound to c
       completes and frees the channel
     - The packet is dropped whole and counted, because a job that completes has no
       request outstanding. It is never taken by the next job of the channel.
   * - Stream job ready for dispatch in the cycle in which a completion or a last
       TLAST beat frees its channel
     - The job is dispatched one cycle later at the earliest, and the channel is never
       bound to two jobs.
   * - First beat of a packet of channel c in the cycle in which a job stop withdraws
       the request of c
     - Order free. The packet is dropped whole, either as unrequested or as a cut
       packet, and counted once. The withdrawn load writes no store rows. Either way
       the stopped job's chain adds nothing to the count of chains to skip.
   * - Unrequested packets while a packet buffer loads into the stores
     - They are taken a beat a cycle, dropped and counted. The buffered packet loads
       unchanged, and a requested packet that follows is taken as usual.
   * - First beat of a packet while both packet buffers hold a packet
     - A first beat that Taking packets drops whole or finds to be a misplaced mark is
       taken at once, and one that would fill a buffer waits until a buffer is freed,
       so ``o_llr_tready`` then depends on ``i_llr_tdest`` and ``i_llr_tuser[0]``. No
       packet is dropped for want of room.
   * - Framing error of a job that a bus error or an abort has already marked, or the
       reverse
     - Order free. The record reads ``STREAM_ERROR``, ``BUS_ERROR`` or ``ABORTED`` and
       counts the blocks written before the stop.
   * - Read of ``STREAM_STATUS`` or ``STREAM_DROPPED<c>`` in the cycle in which it
       changes
     - Order free. The read returns the value before or after the change.

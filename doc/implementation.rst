Implementation
==============

The subsystem is synthesized at the ASAP7 slow corner (SS, RVT cells) with one
425 MHz clock (2,353 ps) and every macro. Layout runs unit by unit at the slow
(WC) and fast (BC) corners with the stock OpenROAD flow, and each routed
netlist is proved equal to its RTL. Each figure on this page names the make
target that measured it.

Running the flow
----------------

Every target here runs outside CI and needs ``FLOW_HOME`` to point to
OpenROAD-flow-scripts. The tools that run each step are listed in
``tools/README.rst``.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Command
     - What it does
   * - ``make synth``
     - Synthesizes ``hnl_scpcc_top`` at full size and writes
       ``build/syn/hnl_scpcc_top/report.txt``.
   * - ``make synth SYNTH_TOPS=units``
     - Synthesizes every unit of the table below, one report each.
       ``SYNTH_TOPS=hnl_dma`` names one.
   * - ``make pnr``
     - Lays out every unit, each in ``build/pnr/<unit>/``, and writes the
       table ``build/pnr/summary.txt``. ``PNR_TOPS`` names the units,
       ``PNR_PARALLEL`` how many run at once and ``PNR_JOBS`` the threads of
       each.
   * - ``make pnr-summary``
     - Writes the table again from the reports that are there.
   * - ``make synth SYNTH_TOPS=hnl_scpcc_top_1core``
     - Synthesizes the top with one core, the netlist of the two checks
       below.
   * - ``make netlist-reset``
     - Simulates that netlist from unknown values through reset and 200 idle
       cycles.
   * - ``make netlist-decode``
     - Runs the top-level case ``decode_default`` (``NETLIST_CASE``) on the
       same netlist.

A unit's layout synthesizes it again with the stages that the equivalence
check reads, runs the flow to the end, times the extracted layout at both
corners, and proves the routed netlist equal to the RTL.
``pnr/check_signoff.py`` reads the figures of each unit into
``report.txt`` and ``report.json``, and the table from those. A unit fails
when a net is left unrouted, the router reports a DRC violation, a setup or
hold slack is negative at either corner, the equivalence check does not end
in equivalence, or a figure cannot be read.

Constraints
-----------

``syn/constraints.sdc`` serves synthesis and layout alike. It holds no false
path, multicycle path or other exception.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Value
   * - Clock ``clk`` on ``i_clk``
     - 2,353 ps (425 MHz)
   * - Port clock ``clk_ports``
     - Virtual, 2,353 ps
   * - Input delay, maximum and minimum
     - 470 ps and 50 ps against ``clk_ports``, on every input but the clock
   * - Output delay, maximum and minimum
     - 470 ps and 0 ps against ``clk_ports``, on every output
   * - Input driver and output load
     - ``BUFx2_ASAP7_75t_R`` and 2 fF

Port delays are set against a virtual clock, so the budgets count from the
clock edge at the registers, as they do for neighbours on the same balanced
tree in the chip. The layout flow has the port clock follow the tree's
latency at every step. Against the clock port itself, the 50 ps minimum
input delay asked for the tree's whole latency (about 720 ps at WC) in hold
buffers, and the first layout of ``hnl_core`` inserted 65,765 of them.

Synthesis
---------

Synthesis trades spare time for area, so a slack near zero means that the
clock was met with nothing left over. Two setup slacks are given. The
estimate times the netlist with estimated wires, clock tree and the buffers
that layout adds, and it must not be negative. The timing report takes ideal
clocks and unbuffered nets. Every path that it showed negative in the unit
runs and in the one-core top has been mended in the RTL (see below).

.. list-table:: Units (``make synth SYNTH_TOPS=units``)
   :header-rows: 1
   :widths: 22 12 12 11 8 11 11 13

   * - Build
     - Cells
     - Area (µm²)
     - Flops
     - Macros
     - Setup slack, estimate (ps)
     - Setup slack, report (ps)
     - Result
   * - ``hnl_engine``
     - 149,371
     - 19,992
     - 13,270
     - 0
     - 24
     - 196
     - pass
   * - ``hnl_core``
     - 297,792
     - 60,378
     - 32,664
     - 58
     - 39
     - 52
     - pass
   * - ``hnl_dma``
     - 105,681
     - 20,649
     - 26,121
     - 22
     - 33
     - 385
     - pass
   * - ``hnl_front_end``
     - 50,098
     - 7,047
     - 10,647
     - 0
     - 16
     - 175
     - pass
   * - ``hnl_encoder``
     - 75,067
     - 10,627
     - 13,171
     - 6
     - 69
     - 134
     - pass
   * - ``hnl_regs``
     - 683
     - 98
     - 189
     - 0
     - 1,103
     - 1,170
     - pass
   * - ``hnl_profile_store``
     - 23,739
     - 7,490
     - 5,791
     - 15
     - 179
     - 296
     - pass
   * - ``hnl_job_mgr``
     - 54,157
     - 7,766
     - 13,235
     - 0
     - 49
     - 58
     - pass
   * - ``hnl_power_ctrl``
     - 357
     - 43
     - 56
     - 0
     - 982
     - 992
     - pass

``hnl_core``, ``hnl_dma``, ``hnl_front_end`` and ``hnl_engine`` come from
later runs than the other rows: the core from the synthesis that starts its
layout (``make pnr PNR_TOPS=hnl_core``), after the memory rework, the DMA and
the front end from ``make synth SYNTH_TOPS='hnl_front_end hnl_dma'`` after the
memories outside the cores were reorganised (the DMA's after its RAM FIFO's
output queue became a ring), and the engine from its own run
after the code memory became rings (``make synth SYNTH_TOPS=hnl_engine``). The
core holds its 58 budgeted macros. Its worst path by the estimate is inside
the engine, from ``u_vote.ctx_r`` to ``u_vote.product_r`` (39 ps).

The reorganisation took the front end from 7 macros to none and the DMA from
28 to 22. The front end's cell area grew by about 1,980 µm², mostly the slot
contexts in registers, against the 6,718 µm² that its seven register files
took with their halos. The DMA's macros take 16,335 µm² with their halos,
where they took 18,882 µm², and its cell area grew by about 720 µm². The
front end's worst path by the estimate runs
from ``i_load_req_valid`` through the setup stage's pick into the read
register of the slot contexts (16 ps).

The full-size top (``make synth``) was synthesized again after the memory
rework, the timing fixes below and the early-termination bits, but before the
window scheduler's base tables. It has 2,513,784 cells, 523,199 µm² of area,
318,964 flops and 515 macros (58 in each core, as budgeted, and 51 outside
them), and it meets the clock by 2 ps by the estimate. Its timing report reads
-145.6 ps, on the window scheduler's path from ``col_pos_r`` and ``sweep_r``
into ``cand_r``, which the base tables then took off (see below). The run
before the fixes had read -522 ps. The memories outside the cores were
reorganised after that run and hold 38 macros by their table in the
architecture guide, which the one-core top matches, so the full-size top
should hold 502. The full-size top has not been synthesized to confirm it.

Paths mended in the RTL
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table:: Negative paths of the timing report and their fixes
   :header-rows: 1
   :widths: 28 12 60

   * - Path
     - Before (ps)
     - Fix
   * - CRC fold of the target check (``u_check.crc_r``)
     - -204
     - The feedback bits of a 16-bit row are a triangular linear map of the
       polynomial's top bits. Its inverse is registered once per block
       (``crc_lookahead``), so a fold is two shallow XOR trees.
   * - CRC fold of the output unit (``u_output.crc_r``)
     - -212
     - The same lookahead.
   * - Length check of a slot (``parity_bytes_r``, ``harq_parity_r``)
     - -149
     - The four products of job and profile fields are formed by shift and
       add, one multiplier bit a cycle over 17 cycles.
   * - Block write request into the DMA (``o_blk_req_ready``)
     - -14
     - The round-robin pick reads the requests of the cycle before, so no
       core's ready waits on another core's valid.

After those fixes ``hnl_core`` read 190 ps and ``hnl_dma`` 240 ps in the timing
report.

The one-core top showed further paths negative in the timing report. Most of
them ended on a net of high fan-out, or on a handshake that crosses from one
unit into the read or write FIFOs of the DMA. Each was mended in the RTL, with
no timing exception. The table gives the worst slack of each path in the
one-core top before the fixes and the worst slack that is left on the same
path after them, where a path that a fix removed is given by the registers it
started from or ended at. Slacks past the twenty paths of the report were read
by timing the saved netlist of the same build again.

.. list-table:: Paths of the one-core top mended in the RTL (``make synth SYNTH_TOPS=hnl_scpcc_top_1core``, slack in ps)
   :header-rows: 1
   :widths: 36 10 10 44

   * - Path
     - Before
     - After
     - Fix
   * - Job manager order FIFO ``rd_ptr_r`` through the completion writer's
       pick to the ring's ``wr_ptr_r``
     - -137
     - 114
     - The order FIFOs hold their head entry, valid and ready in flops
       (``REGISTER_HEAD`` of ``hnl_sync_fifo``). After the fix the worst path
       from a head runs into an order FIFO count.
   * - Encoder packer ``fill_r`` to the emitter's ``chunk_r`` and to the
       packer's own ``acc_r``
     - -127
     - 648
     - The packer registers its ready and the one-hot bit and byte offsets of
       the next fill level. A piece is placed and the carried byte picked by
       these offsets, so no fill bit steers the whole accumulator.
   * - DMA write order FIFO ``rd_ptr_r`` to the pop of a client's beat FIFO
     - -120
     - 363
     - The order FIFO holds its head in flops (``REGISTER_HEAD``).
   * - Front-end HARQ reader ``count_r`` to the DMA read data FIFO
     - -84
     - 154
     - Each stream reader registers whether a beat fits, so its ready to the
       DMA starts at a flop.
   * - Front-end setup ``req_r`` to ``partials_r``
     - -31
     - 280
     - The products of the transmission number are taken in three pieces of
       6 bits instead of two of 9.
   * - Encoder ``blocks_released_r`` through the loader's row logic to the
       DMA read data FIFO
     - -0.2
     - 254
     - The loader takes a beat only while its two-beat stage has room, not in
       the cycle that frees it, so its ready comes from flops. The refill one
       cycle later costs no row, as the other staged beat's rows are written
       meanwhile.
   * - Encoder ``u_main.out_valid_r`` to every word of the parity halves
     - 68
     - 424
     - Each parity half holds a full word for a cycle before it writes it, so
       the puncture output's valid selects 64 bits instead of the data of every
       buffer word. The closing word of a column is written in the same cycle
       as its last full word, so the column is done in the same cycle as
       before. This path was -30 to -207 ps in earlier runs.
   * - Engine vote ``ctx_r`` (the scale) to ``product_r``
     - 348
     - 62
     - Each step's four multipliers read a copy of the scale of their own
       (``scale_r``). The copies carry the attribute ``keep``, because
       synthesis joins equal registers and would put all 32 multipliers back
       on one net. This path was the worst of ``hnl_core`` by the estimate
       (9 ps), where the worst is now 28 ps on another path.

Synthesis spends spare time on area, so the slack left after a fix is not a
measure of the fix. The ripple adder of the vote's products, for example, took
back most of the time that the scale copies freed. Three more paths turned
negative while these were mended, each in a build that the fixes had changed,
and were mended too:

.. list-table:: Paths that turned negative during the fixes (slack in ps)
   :header-rows: 1
   :widths: 36 22 42

   * - Path
     - Build and slack
     - Fix
   * - DMA read client ``split_addr_r`` through the burst size, the credit
       check and the arbiter to another client's ``credit_r``
     - one-core top, -12
     - Each client registers the size of its next burst when the request or
       the burst before it is taken.
   * - Encoder length check ``check_state_r`` to ``sys_bits_r``
     - ``hnl_encoder``, -40
     - The multiply steps of the length check have a flag of their own, so the
       state decode stays off the sums.
   * - Order FIFO head to the job count read (``u_counts``)
     - ``hnl_job_mgr``, -8
     - The completion writer reads the counts from its registered entry one
       cycle after the pick and adds them to the record while the request
       waits, with the memory holding its read. Records keep their timing.

After all the fixes no build reads a negative slack in either report.

.. list-table:: Builds after the fixes (slack in ps)
   :header-rows: 1
   :widths: 30 14 14 14 14 14

   * - Build (``make synth SYNTH_TOPS=...``)
     - Cells
     - Flops
     - Estimate
     - Report
     - Report before
   * - ``hnl_scpcc_top_1core``
     - 556,602
     - 95,347
     - 14
     - 59
     - -137
   * - ``hnl_core``
     - 287,482
     - 32,876
     - 28
     - 94
     - 69
   * - ``hnl_engine``
     - 149,382
     - 13,305
     - 29
     - 205
     -
   * - ``hnl_dma``
     - 98,583
     - 25,241
     - 161
     - 200
     - 347
   * - ``hnl_front_end``
     - 37,881
     - 7,009
     - 7
     - 201
     - 187
   * - ``hnl_encoder``
     - 76,944
     - 13,505
     - 155
     - 15
     - 118
   * - ``hnl_job_mgr``
     - 55,290
     - 13,263
     - 8
     - 21
     - 102
   * - ``hnl_power_ctrl``
     - 350
     - 56
     - 1,078
     - 1,087
     -

The column before gives the same build on the RTL before these fixes, where it
was run.

Macros
~~~~~~

The RAM wrapper maps every array of more than 4,096 bits to macros. The
architecture guide gives the budget of one core memory by memory (58
macros) and of every memory outside the cores (38 macros), and ``make synth``
compares every core and the memories outside them against those tables.

.. list-table:: Macros of one core (``make synth SYNTH_TOPS=hnl_core``)
   :header-rows: 1
   :widths: 34 22 22 22

   * - Memory
     - Budget
     - Found
     - Macro
   * - SYS, E1 and E2 banks
     - 48
     - 48
     - ``fakeregfile_128x64``
   * - PAR
     - 3
     - 3
     - ``fakeram7_256x256``
   * - PERM, both slots
     - 3
     - 3
     - ``fakeregfile_128x64``
   * - Write-address delay line
     - 4
     - 4
     - ``fakeregfile_32x46``
   * - Total
     - 58
     - 58
     -

The full-size top has not been synthesized since the memories of the core
were reorganised, so its row in the results table above still shows the
earlier 82 macros per core.

Layout
------

``make pnr`` hands each unit's netlist to the stock OpenROAD-flow-scripts
flow for the asap7 platform through ``SYNTH_NETLIST_FILES``, with
``pnr/config.mk`` and the same constraints for every unit. The flow's own
timing runs at WC, and sign-off times the extracted layout at WC and BC.

.. list-table:: Settings (``pnr/config.mk``)
   :header-rows: 1
   :widths: 40 60

   * - Setting
     - Value
   * - Corners
     - ``CORNERS = WC BC``, with the macros' Liberty at both
   * - Core utilization and aspect ratio
     - 30 %, 1
   * - Placement density
     - 0.60
   * - Macro halo
     - 10 µm on every side of every macro
   * - Pin placement
     - Every track of M4 and M6 (horizontal) and M5 and M7 (vertical)
   * - Empty GDS cells allowed
     - ``fake.*``

The front end has 10,916 ports, more than two layers at every second track
offer on its die, so pins take every track of four layers.

Macro pin access
~~~~~~~~~~~~~~~~

The register-file macros have their pins on M4 along one long edge, and
their own M4 power stripes start 0.024 µm inside that edge, level with some
of the pins. Where the macro placer left a vertical M5 track over the pin
column, the router dropped a via onto the pin, and the via's M4 patch
shorted to the stripe. In the first layout of ``hnl_profile_store``, 244 of
its 247 violations sat at the one macro whose pins had an M5 track 2 nm
inside them. A hook after macro placement now moves every macro by less
than a track pitch, so that its pins sit on a horizontal track and mid-gap
between vertical ones, and the router reaches them along M4 from outside.
The 10 µm halo comes from earlier layouts of ``hnl_core``, where a 2 µm halo
left register files 2.4 µm apart with their pins facing.

Results
~~~~~~~

.. list-table:: Layout of each unit (``make pnr``)
   :header-rows: 1
   :widths: 20 10 8 10 9 9 9 9 8 8 10

   * - Unit
     - Cells
     - Macros
     - Cell area (µm²)
     - WC setup (ps)
     - WC hold (ps)
     - BC setup (ps)
     - BC hold (ps)
     - Unrouted nets
     - DRC
     - Equivalence
   * - ``hnl_engine``
     - 173,890
     - 0
     - 21,929
     - 623
     - 39
     - 1,005
     - 26
     - 0
     - 0
     - equivalent
   * - ``hnl_core``
     - 361,776
     - 58
     - 66,492
     - 353
     - 48
     - 950
     - 5
     - 0
     - 0
     - equivalent
   * - ``hnl_dma``
     - 132,007
     - 28
     - 22,603
     - 362
     - 58
     - 1,035
     - 1
     - 0
     - 0
     - equivalent
   * - ``hnl_front_end``
     - 43,888
     - 7
     - 6,372
     - 439
     - 47
     - 894
     - 6
     - 0
     - 0
     - equivalent
   * - ``hnl_encoder``
     - 84,305
     - 6
     - 11,493
     - 405
     - 33
     - 1,089
     - 11
     - 0
     - 0
     - equivalent
   * - ``hnl_profile_store``
     - 28,197
     - 15
     - 7,960
     - 533
     - 67
     - 1,022
     - 19
     - 0
     - 0
     - equivalent
   * - ``hnl_job_mgr``
     - 65,652
     - 0
     - 8,736
     - 132
     - 43
     - 734
     - 16
     - 0
     - 0
     - equivalent
   * - ``hnl_regs``
     - 970
     - 0
     - 120
     - 1,257
     - 20
     - 1,314
     - 13
     - 0
     - 0
     - equivalent
   * - ``hnl_power_ctrl``
     - 404
     - 0
     - 47
     - 1,130
     - 80
     - 1,259
     - 39
     - 0
     - 0
     - equivalent

The target for every unit is 0 unrouted nets, 0 router DRC violations, a
setup and hold slack of at least 0 ps at both corners, and a routed netlist
equivalent to its RTL.

Every unit meets every target. The core's die is 454 µm on a side and the
DMA's 302 µm. The DMA alone takes a lower utilization (22 %) and placement
density (0.50) in ``pnr/config.mk``: at the common 30 % the router left 370
violations beside one register file, where the block buses of the cores
cross. The core, which ended at 4,042 violations before the macro track hook,
routes clean with it. The profile store ended its first layout with 247
violations and routes clean with the hook too.

The layouts ran on the RTL of their day. The core ran before it counted its
held load ends, before the early-termination bits reached the window
scheduler and before its base tables. The front end, encoder, profile store and job manager ran before
the core-count parameter and the access counters, and the job manager and the
encoder also before pins moved to four layers. The front end and the DMA ran
before the memories outside the cores were reorganised. ``hnl_regs``,
``hnl_power_ctrl`` and ``hnl_engine`` ran on their present RTL.

Equivalence
~~~~~~~~~~~

Each unit's layout ends with the equivalence check of the routed netlist
against the RTL, with the stages of the unit's own synthesis as hints, in
mode ``replace`` with free registers. Only a result of equivalence passes.
The check runs unit by unit, because the full-size netlist is too large to
prove whole.

Netlist simulation
------------------

The netlist checks run on the one-core build ``hnl_scpcc_top_1core``,
because a decode case on the eight-core netlist of about 2.5 million cells
takes far longer than the flow's run time allows. The netlist is wrapped
under the top's own name (``syn/hnl_netlist_top_1core.sv``), so that the top
testbench and the reset bench instantiate it unchanged, and it runs with the
kit's cell models untimed and the project's macro models.

``make netlist-reset`` starts the netlist from unknown values, holds reset
for 8 cycles with every input idle and known, and then checks every valid,
ready and interrupt output at each of the next 200 cycles. Any unknown value
fails the run. ``make netlist-decode`` runs the case ``decode_default`` of
the top testbench with one core, and its checker compares the result with
the model. The power checks of the top testbench are left out there, because
they are bound to nets inside the RTL that a netlist does not keep.

.. list-table:: Netlist checks of ``hnl_scpcc_top_1core``
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Result
   * - ``make netlist-reset``
     - pass: every valid, ready and interrupt known through 200 cycles after
       reset
   * - ``make netlist-decode``
     - pass: three decode jobs of ``decode_default`` in 10,638 cycles, with
       records and interrupt as the model gives

The netlist of both checks was synthesized before the core counted its
held load ends. The one-core build (``make synth SYNTH_TOPS=hnl_scpcc_top_1core``),
synthesized again after the memories outside the cores were reorganised, has
557,499 cells, 110,020 µm² and 96 macros (58 in its core and 38 outside), and
its estimate meets the clock by 11 ps. Its timing report reads -161.9 ps, on the
job manager's order FIFO in the table below, and its 20 worst paths are all in
the job manager.

The window scheduler's candidate call multiplied a ring index by the buffer
size after the column offset, and read -165 ps into ``u_window.cand_r`` in the
one-core top. Tables of base addresses, filled from constant multiples of the
profile sizes when a job starts, took the multiplies off that path, which then
reads +279 ps (the same build, timed again on the saved netlists). The paths
that remained negative after that are mended in the RTL (see Paths mended in
the RTL).

What was not run
----------------

- Layout of the top with one core.
- Layout of the units again on their present RTL, where a later change
  reached them (see Results under Layout). The core's base tables came after
  its layout.
- Full-size synthesis after the window scheduler's base tables and after the
  memories outside the cores were reorganised.
- The netlist checks on a netlist synthesized after the counted load ends.
- Layout, the equivalence check and the netlist checks after the paths of the
  one-core top were mended. Every unit's layout predates those fixes.

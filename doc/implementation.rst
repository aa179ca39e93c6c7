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
runs has been mended in the RTL (see below). Two paths of the one-core top
are still open (see Netlist simulation).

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

After the fixes ``hnl_core`` reads 190 ps and ``hnl_dma`` 240 ps in the timing
report. One path is left for layout to buffer, because its only excess is
the fan-out of one net.

.. list-table:: Paths left to layout
   :header-rows: 1
   :widths: 40 15 45

   * - Path
     - Report (ps)
     - After layout
   * - ``u_encoder.u_parity.g_component[0].u_main.out_valid_r`` to the
       ``words_r`` of the parity halves, in ``hnl_scpcc_top_1core``
     - -17
     - ``hnl_encoder`` routed: 405 ps worst setup slack at WC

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
reads +279 ps (the same build, timed again on the saved netlists). Three paths
of the ideal-clock report remain negative, and each moves from run to run
with the synthesis tool's choices rather than with the RTL:

.. list-table:: Negative paths of the ideal-clock report that remain
   :header-rows: 1
   :widths: 42 20 38

   * - Path
     - Slack (ps)
     - After layout of its unit
   * - Encoder ``u_main.out_valid_r`` to every word of the parity halves
       (unbuffered fan-out of one net), one-core top
     - -30 to -207
     - ``hnl_encoder``: 405 ps at WC
   * - Job manager order FIFO ``rd_ptr_r`` to ``count_r``, one-core top
     - -46 to -174
     - ``hnl_job_mgr``: 132 ps at WC
   * - Engine ``u_member.member_sels_r`` to ``u_syndrome.groups_r``,
       ``hnl_core`` after the base tables (+36 ps before)
     - -2
     - ``hnl_core``: 353 ps at WC

What was not run
----------------

- Layout of the top with one core.
- Layout of the units again on their present RTL, where a later change
  reached them (see Results under Layout). The core's base tables came after
  its layout.
- Full-size synthesis after the window scheduler's base tables and after the
  memories outside the cores were reorganised.
- The netlist checks on a netlist synthesized after the counted load ends.

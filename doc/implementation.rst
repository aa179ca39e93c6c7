Implementation
==============

The subsystem is synthesized at the ASAP7 slow corner (SS, RVT cells) with one
425 MHz clock (2,353 ps) and every macro. Layout runs unit by unit, and for the
top with one core as a whole, at the slow (WC) and fast (BC) corners with the
stock OpenROAD flow, and each routed netlist is proved equal to its RTL. The
figures of the release RTL are in the table at the end of this page, each with
the make target that measured it.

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
     - Synthesizes every unit, one report each. ``SYNTH_TOPS=hnl_dma`` names
       one.
   * - ``make synth SYNTH_TOPS=hnl_scpcc_top_1core``
     - Synthesizes the top with one core, the netlist of the two netlist
       checks below.
   * - ``make pnr``
     - Lays out every unit, each in ``build/pnr/<unit>/``, and writes the
       table ``build/pnr/summary.txt``. ``PNR_TOPS`` names the builds,
       ``PNR_PARALLEL`` how many run at once and ``PNR_JOBS`` the threads of
       each.
   * - ``make pnr PNR_TOPS=hnl_scpcc_top_1core``
     - Lays out the top with one core whole, with the same settings and
       constraints as the units.
   * - ``make pnr-summary``
     - Writes the table again from the reports that are there.
   * - ``make netlist-reset``
     - Simulates the one-core netlist from unknown values through reset and
       200 idle cycles.
   * - ``make netlist-decode``
     - Runs the top-level case ``decode_default`` (``NETLIST_CASE``) on the
       same netlist.

A layout synthesizes its build again with the stages that the equivalence
check reads, runs the flow to the end, times the extracted layout at both
corners, and proves the routed netlist equal to the RTL.
``pnr/check_signoff.py`` reads the figures of each build into
``report.txt`` and ``report.json``, and the table from those. A build fails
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
latency at every step. Against the clock port itself, the 50 ps minimum input
delay would ask for the tree's whole latency in hold buffers at every input.

Synthesis
---------

Synthesis trades spare time for area, so a slack near zero means that the
clock was met with nothing left over, and the slack left after a change to the
RTL is not a measure of that change. Two setup slacks are given. The estimate
times the netlist with estimated wires, clock tree and the buffers that layout
adds, and it must not be negative. The timing report (``report_checks``)
takes ideal clocks and lists the 20 worst endpoints. A path that it shows
negative is mended in the RTL, not left to the buffers of the layout.

The RAM wrapper maps every array of more than 4,096 bits to macros. The
architecture guide gives the budget of one core memory by memory (58
macros) and of every memory outside the cores (39 macros), and ``make synth``
compares every core and the memories outside them against those tables.

Timing structures in the RTL
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Paths that the timing report showed negative were mended in the RTL with
registered compares, register copies and added stages. None needs a timing
exception. The table lists the structures that you should keep when you
change these units.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Path
     - Structure
   * - CRC fold of the target check and of the output unit
     - The inverse of the feedback map is registered once per block
       (``crc_lookahead``), so a fold is two shallow XOR trees.
   * - Length check of a slot and of the encoder
     - The products of job and profile fields are formed by shift and add, one
       multiplier bit a cycle, with a step flag of their own.
   * - Block write requests into the DMA
     - The round-robin pick reads the requests of the cycle before.
   * - Job manager queue register writes
     - A write is decoded into one registered flag per queue and register
       (``write_hit_r``) and taken in the next cycle, where each queue merges
       the bytes into its own register and checks its own refusal. Neither
       the address decode nor the read multiplexer reaches the queue state,
       and the enable of a failed queue drives its record position and
       written flags from flops.
   * - Job manager order FIFOs and DMA write order FIFO
     - The head entry, valid and ready are held in flops (``REGISTER_HEAD``
       of ``hnl_sync_fifo``). The completion writer reads the job counts from
       its registered entry one cycle after the pick.
   * - Job manager record pick
     - Each entry's rank is registered against the next cycle's pointer. The
       best entry of each group of eight is registered (``group_r``), and the
       best of the four groups is taken a cycle later. Within a group, all 28
       pairs are compared at once and every match of the left-first tree is
       decided from those outcomes, so one compare, not three in series, lies
       between an entry's position and the group register.
   * - Job manager dispatch pick
     - The queues are ranked against each other from flops alone (the
       priority flags and the last grant of each class), so a runnable stage
       head is granted when no runnable head is ranked ahead of it, and the
       dispatch sequence takes its job from the one-hot grant with no index
       encode between.
   * - Slot access count
     - The load and call parts of a retiring job's accesses are added a byte
       at a time for a carry in of 0 and of 1, and the bytes and the carry
       that saturates the count are then selected from the lowest byte up.
   * - Encoder packer, loader and parity halves
     - The packer registers its ready and the one-hot offsets of the next fill
       level. The loader's ready comes from flops. Each parity half holds a
       full word for a cycle before it writes it.
   * - DMA read and write clients
     - Each client registers the size of its next burst when the request or
       the burst before it is taken, so the arbitration starts from flops.
   * - Front-end stream readers
     - Each reader registers whether a beat fits, so its ready to the DMA
       starts at a flop.
   * - Front-end group sequencer and datapath
     - The sequencer holds two lane groups and builds one while an entry is
       free. The next group is always in the first entry, and a take shifts
       the second forward, so the datapath reads its group from flops, and its
       take reaches neither the record FIFO nor the wide load registers. Stage 1 of the datapath loads whenever it is free, and a
       spare entry behind stage 2 lets stage 1 move on flags from flops, so
       the store and output readies do not reach the take.
   * - Front-end owed byte counts
     - The group sequencer sums each owed count for every outcome of the
       head group's take and of a load's start, from flops, and the take and
       the start only select among the sums.
   * - Front-end load pick and context read
     - The round-robin pick of a core's load is registered from the
       requests of the cycle before (``pick_r``), so the context read address
       is a select by a flop, and the stream checks and the arbitration end
       at the pick and the take. The picks after the picked core and after
       the last core taken are both formed, and the take only selects
       between them.
   * - Front-end setup products
     - The products of the transmission number are taken in three pieces of
       6 bits.
   * - Engine row issue
     - The buffer-fill and credit compares are registered one cycle ahead
       (``info_ok_r``, ``credit_ok_r``), so a row issues on an AND of flops.
       Issue and the advance to the next call each drive some 200 flops.
   * - Engine vote products
     - Each of the 32 multipliers reads its own copy of the scale
       (``scale_r``), and the multiply is split over two stages: the low three
       bits of the scale in one, the high two and the rounding in the next.
       The copies carry the attribute ``keep``, because synthesis joins equal
       registers.
   * - Engine feedback loop
     - The register is held in one copy for the taps of each stream and the
       selects in two copies. The pair sums and differences are formed beside
       the register read, the vote's sign comes from the stage's own
       carry-save stage and prefix tree, and each flip is gated by four delay
       groups before it reaches the checks. The pair sums are kept nets, so
       that synthesis does not move their adders behind the correction select,
       and the flip terms and the levels of the XOR trees are kept, so that the
       trees are built of two-input XORs rather than full adders
       (:doc:`architecture`, Decision feedback).
   * - Engine stage enables
     - The message and feedback stages register a kept copy of their row
       valid for each of the 32 lanes, which enables that lane's registers in
       the next stage, and the message stage one for each half of each
       feedback register copy. The product stage keeps one copy for each step
       of the results.
   * - Engine window reads of the member and check rings
     - Each tap's member window select is held in ``SEL_COPIES`` (four) equal
       copies (``member_sels_r``), each driving two of the eight steps of the
       window, and each check window select in ``CHECK_SEL_COPIES`` (eight)
       copies (``check_sels_r``), one a step, because a check lane is wider
       than a member lane. All carry the attribute ``keep``. A single select
       flop drove the whole window of a tap (75 and 82 loads on its two
       polarities in ``hnl_core``) and left the full-size timing report at
       -45.0 ps, and four check copies still left one endpoint at -43.5 ps.
   * - Engine output gearbox (``hnl_engine_outbox``)
     - The vote's row is held for one cycle (``held_results_r``) and read in
       place from there, so the beat leaves in the same cycle as before. The
       places of its units, its k and the emit flag are registered beside it
       in one copy per group of four lanes (``place_r``, ``held_k_r``,
       ``emit_r``), and the output valid in a copy of its own
       (``out_valid_r``), all with the attribute ``keep``. No register of
       the vote stage and no fill compare selects across the buffer.
   * - Engine input gearbox (``hnl_engine_gearbox``)
     - The gearbox keeps its own fill level beside the control's, in one copy
       per group of four lanes (``fill_r``), and the parity word pointers in
       one copy per group of four steps (``par_wr_ptr_r``, ``par_rd_ptr_r``),
       with the attribute ``keep``. An assertion compares the fill copies
       with the control's level in every cycle.
   * - Output unit (``hnl_core_output``)
     - The row writes of a beat are decoded as the rows are read
       (``beat_write_r``), the decision store's row address is a register
       (``rd_row_r``), and the flag that puts the status word on the write
       data is held in one copy per 32 bits (``status_data_r``, ``keep``). A
       decision store returns zero in the cycle after it was not read, so the
       two slots' rows are merged by OR and the slot select is off the CRC
       fold.
   * - Write path bank words (``hnl_core_write``)
     - The bank words load in every cycle, because only a valid beat reads
       them and an enable put the engine's output valid on some 450 flops.
       The outbox's held row loads in every cycle for the same reason.

The copies and decodes of the last four rows were placed where the netlist of
``make synth SYNTH_TOPS=hnl_core``, on the RTL before the decision-feedback
stage, showed a register of these units, or a
register that feeds them, whose value reaches many flops in one cycle through
select logic. The table gives, for each register, the flops that its value
reaches within one cycle and the most loads on one net on the way, in that
netlist before and after the change. A register with copies is given for its
worst copy. The flop counts include the registers that a select chooses
between, so a held copy still reaches every flop of its lanes.

.. list-table:: Fan-out of the select registers in ``hnl_core`` (flops reached, widest net)
   :header-rows: 1
   :widths: 46 27 27

   * - Register
     - Before
     - After
   * - Vote context into the outbox (``u_vote.ctx_r``, last stage)
     - 602, 214
     - 119, 17
   * - Vote row flags into the outbox (``u_vote.row_r``, last stage)
     - 601, 75
     - 118, 17
   * - Outbox fill level (``u_outbox.fill_r``)
     - 1,425, 432
     - 73, 17
   * - Outbox units left in the call (``u_outbox.left_r``)
     - 601, 75
     - 86, 17
   * - Outbox unit places, 16 copies (``u_outbox.place_r``)
     - none
     - 184, 52
   * - Outbox held k, 8 copies (``u_outbox.held_k_r``)
     - none
     - 432, 37
   * - Outbox emit flag, 16 copies (``u_outbox.emit_r``)
     - none
     - 38, 52
   * - Outbox output valid (``u_outbox.out_valid_r``)
     - none
     - 386, 178
   * - Control fill level (``u_ctrl.in_fill_r``)
     - 704, 180
     - 740, 59
   * - Gearbox fill level, 12 copies (``u_gearbox.fill_r``)
     - none
     - 104, 59
   * - Gearbox parity write pointer, 8 copies (``u_gearbox.par_wr_ptr_r``)
     - 385, 170
     - 49, 26
   * - Gearbox parity read pointer, 2 copies (``u_gearbox.par_rd_ptr_r``)
     - 57, 48
     - 29, 25
   * - Output unit state (``u_output.state_r``)
     - 973, 256
     - 831, 72
   * - Output unit slot turn, 6 copies (``u_output.turn_r``)
     - 401, 183
     - 260, 72
   * - Output unit slot (``u_output.slot_r``)
     - 525, 104
     - 221, 66
   * - Output unit row in flight (``u_output.data_valid_r``, ``data_row_r``)
     - 358 and 295, 31
     - 102 and 39, 55
   * - Output unit block (``u_output.block_r``)
     - 268, 104
     - 122, 26
   * - Output unit decision row address, 2 copies (``u_output.rd_row_r``)
     - none (an adder of ``block_r`` and ``row_r``, 104)
     - 25, 82

The control's fill level still reaches the input gearbox through the input
ready and the take of a beat, and the control's issue flags reach it through
the consumed unit count, because both are formed in the control. The output
valid drives the pop of the write address queue. The row address copies
drive the read select of a decision store of 320 rows, whose widest net is
that of its lowest address bit.

On the present RTL, with the decision-feedback stage, ``make synth
SYNTH_TOPS="hnl_engine hnl_core"`` reads 180.2 ps in the timing report of
``hnl_engine`` and 63.9 ps in that of ``hnl_core`` (72 and 106 ps by the
estimate). No endpoint of the outbox, the gearbox or the output unit is among
the 20 worst of either report. The worst path of ``hnl_core`` by the estimate
is the control's issue into the input gearbox (``u_ctrl.par_row_r`` into
``u_gearbox.units_r``, 105.8 ps).

Layout
------

``make pnr`` hands each build's netlist to the stock OpenROAD-flow-scripts
flow for the asap7 platform through ``SYNTH_NETLIST_FILES``, with
``pnr/config.mk`` and the same constraints for every build. The flow's own
timing runs at WC, and sign-off times the extracted layout at WC and BC.

.. list-table:: Settings (``pnr/config.mk``)
   :header-rows: 1
   :widths: 40 60

   * - Setting
     - Value
   * - Corners
     - ``CORNERS = WC BC``, with the macros' Liberty at both
   * - Core utilization and aspect ratio
     - 30 %, 1 (22 % for ``hnl_dma``)
   * - Placement density
     - 0.60 (0.50 for ``hnl_dma``)
   * - Macro halo
     - 10 µm on every side of every macro
   * - Rows beside macros
     - Cut 5 µm left and right of every macro, 2 µm above and below
   * - Pin placement
     - Every track of M4 and M6 (horizontal) and M5 and M7 (vertical)
   * - Empty GDS cells allowed
     - ``fake.*``

The front end has over 10,000 ports, more than two layers at every second
track offer on its die, so pins take every track of four layers. The DMA
takes the block data of every core, and at the common utilization the router
left violations beside one register file where those buses cross, so it gets
a larger die and a lower density. A 2 µm macro halo left register files
about 2.4 µm apart with their pins facing, too little to turn their pins, so
the halo is 10 µm.

Macro pin access
~~~~~~~~~~~~~~~~

Every macro of the kit has its signal pins on M4 along one long edge. On the
register files they sit at every second or third M4 track, and the macro's
own M4 power stripes run across it level with many of the pins. The stripes
start 0.024 µm past the pin column on the 128 × 64 register file and 0.072
µm past it on the 64 × 64 and 32 × 46 ones, and the M4 obstruction starts
0.1 µm in from the edge. The router therefore reaches a pin only along M4
from outside, and turns each pin's wire up to M5 within a few microns of the
edge. A via on an M5 track over the pins or just inside the edge puts an M4
patch against a stripe, which is a short or a spacing violation. The RAM
macros are obstructed on M4 up to their edge.

Three hooks of ``pnr/config.mk`` keep those ways free:

- After macro placement (``POST_MACRO_PLACE_TCL``, ``pnr/macro_place.tcl``)
  each macro with its pins on a vertical edge is turned about its own axis,
  so that the pins face the wider free channel. A channel that the pins of a
  facing macro or the ports on the die edge also use counts half. The macro
  is then moved by up to 2.7 µm, so that no set of M5 straps runs within 1 µm
  of its pin edge (``pnr/macro_pins.tcl``). Last, every macro moves by less
  than a track pitch, so that its pins sit on an M4 track and mid-gap between
  M5 tracks (``pnr/macro_tracks.tcl``).
- Rows, and with them cells, rails and the rails' strap vias, stop 5 µm left
  and right of every macro (``MACRO_ROWS_HALO_X``), which leaves the space in
  front of the pins to their wires.
- After the power grid (``POST_PDN_TCL``, ``pnr/macro_pin_gap.tcl``) M5 is
  blocked over the gap between each register file's pin column and its M4
  obstruction, so that no via lands between the pins and the stripes. The
  blockage is laid after the grid, so that no strap is cut at it.

Before these hooks the router left violations at the pins of a few register
files in the core, the DMA and the one-core top. In the DMA's third layout,
which had the first two hooks, the M5 track beside one pin column was taken
by the wires of the neighbouring pins, and one wire came down on the track
just inside the macro edge. With all three hooks the core and the one-core
top routed clean.

Equivalence
~~~~~~~~~~~

Each layout ends with the equivalence check of the routed netlist against
the RTL, with the stages of the build's own synthesis as hints, in mode
``replace`` with free registers. Only a result of equivalence passes. The
full-size top is not proved whole, because its netlist is too large. Its
units and the one-core top are checked instead.

Netlist simulation
------------------

The netlist checks run on the one-core build ``hnl_scpcc_top_1core``,
because a decode case on the eight-core netlist takes far longer than the
flow's run time allows. The netlist is wrapped under the top's own name
(``syn/hnl_netlist_top_1core.sv``), so that the top testbench and the reset
bench instantiate it unchanged, and it runs with the kit's cell models
untimed and the project's macro models.

``make netlist-reset`` starts the netlist from unknown values, holds reset
for 8 cycles with every input idle and known, and then checks every valid,
ready and interrupt output at each of the next 200 cycles. Any unknown value
fails the run. ``make netlist-decode`` runs the case ``decode_default`` of
the top testbench with one core, and its checker compares the result with
the model. The power checks and the per-call checks of the top testbench are
left out there, because they are bound to nets and modules inside the RTL that
a netlist does not keep.

What was not run
----------------

- The full-size top is synthesized but neither laid out nor proved whole,
  because its netlist is too large. Its units and the one-core top are laid
  out instead, with the results below.
- Synthesis moves from run to run which high-fanout paths read worst at
  full size, so a change in one unit can bring a path of another into the
  20 worst endpoints of the full-size report.
- The unit figures come from the synthesis that starts each layout, not from
  ``make synth SYNTH_TOPS=units``, which was not run on this RTL as a whole.
- No timing of a netlist outside the flow is repeated by a make target. The
  layouts time the routed netlists with extracted wires at both corners.

Results
-------

Every row is of the release 1.0 RTL unless it says otherwise, with the
constraints of ``syn/`` and the settings of ``pnr/config.mk`` as they stand:
the macros turned and moved for their pins, rows 5 µm from their sides and
M5 blocked over the register files' pin gaps. The layouts ran with three
threads (``PNR_JOBS``), and those of the present tree with two to four, on a
shared machine whose eight processors also ran tests, so run times are
wall-clock times on that machine. A layout's time counts its synthesis, the
flow, the sign-off and the equivalence check. The target for every layout is
0 unrouted nets, 0 router DRC violations, a setup and hold slack of at least
0 ps at both corners, and a routed netlist equivalent to its RTL. Earlier
attempts that missed are named in their rows.

.. list-table:: Results (slack in ps)
   :header-rows: 1
   :widths: 16 54 14 16

   * - Build
     - Figures
     - Run time
     - Make target
   * - ``hnl_scpcc_top``
     - Synthesis of the tree at commit 8bc165f, whose RTL differs from the
       present one only in a job manager proved equal to it: 3,068,458
       cells, 596,267 µm², 407,138 flops, 503 macros (58 in each core and 39
       outside them, as budgeted), setup slack 8 ps by the estimate and
       -49.6 ps in the timing report, a miss, at the engine's row issue in
       core 3 (``u_engine.u_ctrl.par_row_r`` into
       ``u_engine.u_gearbox.units_r``). The record pick and the slot's access
       count, at -67.5 ps before their restructuring, are gone from the
       report. The worst estimate path (7.8 ps) runs from ``i_rst_n`` into a
       core's output delay line. Not laid out.
     - 13 min 25 s on eight threads, 11.2 GB, beside other runs
     - ``make synth``
   * - ``hnl_engine``
     - Present RTL, with the decision-feedback stage and eight check select
       copies. Synthesis: 192,109 cells, 19,841 flops, 0 macros, setup slack
       28 ps by the estimate and 182.3 ps in the timing report, whose worst
       path is the feedback loop (into ``u_vote.u_feedback.syndrome_r``).
       Layout: 216,719 cells, 27,306 µm² of cells on a die of 293.2 µm, setup
       and hold slack 431.6 and 51.2 ps at WC, 898.5 and 20.6 ps at BC, 0
       unrouted nets, 0 router DRC violations, equivalent. The worst WC setup
       path after layout is the feedback loop too, from the messages
       (``u_message.messages_r``) into the feedback register. The release RTL
       read 240.8 ps in synthesis and 618.9 ps at WC after layout, with 185,654
       cells.
     - 22 min in all, three threads, beside other runs (8 min 41 s for the
       release RTL)
     - ``make pnr PNR_TOPS=hnl_engine``
   * - ``hnl_core``
     - Present RTL, with the stream error mark and stop of a slot and the
       load port that passes its turn on a held-back load. Synthesis: 335,081
       cells, 41,429 flops, 58 macros, setup slack 144.3 ps by the estimate
       and 115.6 ps in the timing report (a slot's call count into its access
       count). Layout: 408,691 cells, 73,297 µm² of cells on a die of
       476.2 µm, setup and hold slack 272.3 and 40.0 ps at WC, 937.9 and
       8.9 ps at BC, 418,756 routed nets, 0 unrouted nets, 0 router DRC
       violations, equivalent. The worst WC setup path after layout is the
       engine's feedback loop (``u_engine.u_vote.u_feedback.syndrome_r`` into
       itself), and the least BC hold slack is at an E2 bank from the write
       unit's address. The release 1.2 RTL, with the decision-feedback stage:
       synthesis 335,328 cells, 41,414 flops, setup slack 32 ps by the
       estimate and 107.3 ps in the timing report. Layout 399,346 cells,
       setup and hold slack 319.3 and 50.4 ps at WC, 998.1 and 4.4 ps at BC,
       equivalent.
       Release 1.0: synthesis 310,130 cells, 37,235 flops, setup slack 16 ps
       by the estimate and 117.8 ps in the timing report. Layout, second
       attempt, with the macros turned and moved for their pins, rows 5 µm
       from their sides and M5 blocked over their pin gaps: 388,866 cells,
       70,327 µm² of cells on a die of 463.7 µm, setup and hold slack 45.1
       and 45.6 ps at WC, 848 and 1.3 ps at BC, 0 unrouted nets, 0 router DRC
       violations, equivalent. Setup slack after global routing 14.1 ps at
       WC, on an adder chain of the slot's byte counts. The first attempt,
       with the earlier macro settings and on the RTL before the window
       select copies, left 9 DRC violations (end-of-line and metal spacing,
       and one short to a power stripe) at the M4 pins of the E1 banks 6 and
       8 and the E2 bank 11.
     - 1 min 6 s synthesis, 14 min in all, three threads, beside other runs
       (release 1.2: 35 min, release 1.0: 30 min 37 s, and 81 min for its
       first attempt)
     - ``make pnr PNR_TOPS=hnl_core``
   * - ``hnl_dma``
     - Synthesis of the release RTL: 106,286 cells, 26,211 flops, 22 macros,
       setup slack 14 ps by the estimate and 393.3 ps in the timing report.
       Layout with the macro settings of ``pnr/config.mk`` as they stand:
       134,172 cells, 23,171 µm² of cells on a die of 311.3 µm, setup and hold
       slack 609.1 and 48.5 ps at WC, 1,126.1 and 1.6 ps at BC, 0 unrouted
       nets, 0 router DRC violations, equivalent. This was the fourth run. The
       first two, at 22 % and 20 % utilization with the earlier macro settings
       and on the earlier RTL, left 6 DRC violations each at the M4 pins of two
       register files of read client 2's data FIFO. The third, with the macros
       turned and moved for their pins and rows 5 µm from their sides but
       before the M5 blockage of the pin gap, left 3 violations at one pin of
       the bounds table's second register file, where a via came down on the
       M5 track just inside the macro edge. The fourth added that blockage,
       which the core and the one-core top already used.
     - 22 s synthesis, 7 min 3 s in all, three threads
     - ``make pnr PNR_TOPS=hnl_dma``
   * - ``hnl_front_end``
     - Present RTL, with the stream unit, its packet buffer and count of
       chains to skip, the wait of a held-back load, the registered load pick,
       the held groups in a shift pair and the owed counts summed ahead of the
       take. Synthesis: 98,511 cells, 16,624 µm², 21,049 flops, 1 macro
       (``fakeram7_256x256``, as budgeted), setup slack 67 ps by the estimate
       (the input reader's byte count into the owed HARQ count) and 82.6 ps in
       the timing report (the load request port into the load pick, behind the
       port's 470 ps input delay). Layout: 117,385 cells, 18,207 µm² of cells
       on a die of 239.7 µm, setup and hold slack 566.9 and 45.5 ps at WC,
       939.2 and 13.8 ps at BC, 121,949 routed nets, 0 unrouted nets, 0 router
       DRC violations, equivalent. The worst WC setup path into a register runs
       from the load request port into the load pick (577.6 ps), and the least
       BC hold slack is at the packet buffer macro, from the stream receiver's
       write data. The layout ran on the RTL before the next load picks were
       formed beside the take, which computes the same function, and its
       routed netlist was checked again against the present RTL: equivalent.
     - 9 min 23 s in all, two threads, 3.0 GB, beside other runs
     - ``make pnr PNR_TOPS=hnl_front_end``
   * - ``hnl_encoder``
     - Synthesis: 77,118 cells, 13,505 flops, 1 macro, setup slack 18 ps by the
       estimate and 62.4 ps in the timing report. Layout: 86,890 cells, 13,062
       µm² of cells on a die of 205.6 µm, setup and hold slack 582.5 and 45.2 ps
       at WC, 1,357.3 and 15.3 ps at BC, 0 unrouted nets, 0 router DRC
       violations, equivalent.
     - 3 min 45 s in all, three threads
     - ``make pnr PNR_TOPS=hnl_encoder``
   * - ``hnl_job_mgr``
     - Present RTL, with the stream channel binding, the drop mark checked
       at the choice of a slot, the record pick with a rank registered for
       each entry, the completion-buffer reserve of each queue, the report
       of stream jobs dropped before dispatch and the queue register writes
       taken a cycle after their request. Synthesis: 71,731 cells,
       9,931 µm², 15,375 flops, setup slack 29 ps by the estimate (a port
       path, ``i_done_valid`` to ``o_done_ready``) and 116.2 ps in the timing
       report (an entry's position into the record pick's group register).
       Layout: 84,496 cells, 11,033 µm² of cells on a die of 185.9 µm, setup
       and hold slack 148.8 and 33.7 ps at WC, 741.0 and 15.9 ps at BC, 87,723
       routed nets, 0 unrouted nets, 0 router DRC violations, equivalent. The
       worst WC setup path after layout runs from port to port
       (``i_slot_free`` to ``o_wake``), and the worst into a register from
       ``i_done_valid`` into the done report register (341.5 ps).
     - 12 min in all, two threads, 2.9 GB with the front end's layout beside
       it, beside other runs
     - ``make pnr PNR_TOPS=hnl_job_mgr``
   * - ``hnl_profile_store``
     - Synthesis: 24,033 cells, 5,821 flops, 15 macros, setup slack 36 ps by the
       estimate and 540.4 ps in the timing report. Layout with the present
       macro settings: 28,897 cells, 8,024 µm² of cells on a die of 163.2 µm,
       setup and hold slack 854 and 44.5 ps at WC, 1,123 and 19 ps at BC, 0
       unrouted nets, 0 router DRC violations, equivalent.
     - 4 s synthesis, 2 min 40 s in all, three threads
     - ``make pnr PNR_TOPS=hnl_profile_store``
   * - ``hnl_regs``
     - Synthesis: 681 cells, 189 flops, 0 macros, setup slack 1,084 ps by the
       estimate and 1,148.9 ps in the timing report. Layout: 964 cells, 120 µm²
       of cells on a die of 22.1 µm, setup and hold slack 1,259.8 and 25.3 ps at
       WC, 1,317.5 and 17.2 ps at BC, 0 unrouted nets, 0 router DRC violations,
       equivalent.
     - 56 s in all, three threads
     - ``make pnr PNR_TOPS=hnl_regs``
   * - ``hnl_power_ctrl``
     - Synthesis: 350 cells, 56 flops, 0 macros, setup slack 1,078 ps by the
       estimate and 1,086.9 ps in the timing report. Layout: 394 cells, 45 µm²
       of cells on a die of 15.8 µm, setup and hold slack 1,226.3 and 50.2 ps at
       WC, 1,306.3 and 38.9 ps at BC, 0 unrouted nets, 0 router DRC violations,
       equivalent.
     - 56 s in all, three threads
     - ``make pnr PNR_TOPS=hnl_power_ctrl``
   * - ``hnl_scpcc_top_1core``
     - Layout of the present tree at 27 % utilization: 753,389 cells,
       135,781 µm² of cells on a die of 691.6 µm, 97 macros, setup and hold
       slack 140.7 and 37.4 ps at WC, 622.1 and 2.1 ps at BC, 767,228 routed
       nets, 0 unrouted nets, 0 router DRC violations, equivalent. The worst
       WC setup path runs through the engine's feedback loop
       (``u_engine.u_vote.u_feedback.syndrome_r`` into itself), and the least
       BC hold slack is at the feedback stage's votes, from the message
       stage's lane valid. The build runs at 27 % because at the common 30 %
       a parity buffer macro of the core was placed 24 µm above the die's
       bottom edge, and the router left 1,398 violations around it. The
       layout ran on the RTL before the front end's next load picks were
       formed beside the take, which computes the same function, and its
       routed netlist was checked again against the present RTL: equivalent.
     - 4 min synthesis, 40 min in all, four threads, 12.1 GB, beside other
       runs
     - ``make pnr PNR_TOPS=hnl_scpcc_top_1core``
   * - ``hnl_scpcc_top_1core``, synthesis
     - The present tree: 658,870 cells, 126,924 µm², 114,778 flops, 97
       macros (58 in its core and 39 outside it, as budgeted), setup slack
       2 ps by the estimate and -99.1 ps in the timing report, whose four
       worst endpoints run from the read pointer of the job manager's fourth
       descriptor stage FIFO (``u_fetch.g_stage[3].u_stage_fifo.rd_ptr_r``)
       into the dispatch sequence's job register (``seq_job_r``). The same
       path reads above 116 ps in the job manager's own report and is not
       among the 20 worst of the full-size report.
     - 2 min 53 s on two threads, 2.4 GB, beside other runs
     - ``make synth SYNTH_TOPS=hnl_scpcc_top_1core``
   * - ``hnl_scpcc_top_1core``, netlist from reset
     - Pass on the netlist of the present tree: every valid, ready and
       interrupt output, the stream port's ``tready`` and the sixteen stream
       request lines among them, known through 200 cycles after 8 cycles of
       reset from unknown values.
     - 5 s
     - ``make netlist-reset``
   * - ``hnl_scpcc_top_1core``, netlist decode
     - Pass on the netlist of the present tree, with the memory model that
       refuses unknown write bytes: three decode jobs of ``decode_default`` in
       10,618 cycles, 12,088 output bytes, the records and the interrupt as the
       model gives. The case sends no stream packet, so the stream unit is
       idle. The per-call monitor is off on a netlist.
     - 39 s
     - ``make netlist-decode``

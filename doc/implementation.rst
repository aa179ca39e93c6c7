Implementation
==============

The subsystem is synthesized at full size, with eight cores and every macro,
at the ASAP7 slow corner (SS, RVT cells) and one 425 MHz clock (2,353 ps).
Layout runs on single units at the slow (WC) and fast (BC) corners: the
threshold engine (``hnl_engine``), which passes, and one decoder core
(``hnl_core``), which the router does not close yet. Each figure on this page
names the make target that measured it.

Running the flow
----------------

Both targets run outside CI and need ``FLOW_HOME`` to point to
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
   * - ``make synth SYNTH_TOPS=hnl_engine``
     - Synthesizes the named builds alone, one report each.
   * - ``make synth SYNTH_TOPS=units``
     - Synthesizes every unit: ``hnl_engine``, ``hnl_core``, ``hnl_dma``,
       ``hnl_front_end``, ``hnl_encoder``, ``hnl_regs``,
       ``hnl_profile_store``, ``hnl_job_mgr`` and ``hnl_power_ctrl``.
   * - ``make pnr``
     - Synthesizes ``hnl_core`` again with the stages that the equivalence
       check reads, lays it out, times it at both corners and proves the
       routed netlist equal to the RTL. Results are in
       ``build/pnr/hnl_core/``.
   * - ``make pnr PNR_TOP=hnl_engine``
     - The same for another build of the table above.

The synthesis report gives the cell count, area, flops, macros by type and
by core, the setup slack and the five worst paths. A run fails when the
synthesis record does not end in pass, a report or one of its lines cannot
be read, the setup slack is negative, or a core's macros differ from the
budget table of the architecture guide in any memory. ``make pnr`` fails when any net is left
unrouted, the router reports a DRC violation, a setup or hold slack is
negative at either corner, or the equivalence check does not prove the
netlists equal.

Constraints
-----------

``syn/constraints.sdc`` serves synthesis and layout alike.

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
     - 470 ps and 50 ps against ``clk_ports``
   * - Output delay, maximum and minimum
     - 470 ps and 0 ps against ``clk_ports``
   * - Input driver and output load
     - ``BUFx2_ASAP7_75t_R`` and 2 fF

Port delays are set against a virtual clock, so the budgets count from the
clock edge at the registers, as they do for neighbours on the same balanced
tree in the chip. The layout flow has the port clock follow the tree's
latency at every step. Against the clock port itself, the 50 ps minimum
input delay asked for the tree's whole latency (about 720 ps at WC) in hold
buffers: the first layout of ``hnl_core`` inserted 65,765 of them.

Synthesis
---------

Synthesis trades all spare time for area, so a slack near zero means that
the clock was met with nothing left over, not that the design is marginal.
The setup slack below is the synthesis tool's estimate of the layout, with
wires, clock tree and the buffers that layout adds. The timing report's own
figure is also shown. It takes ideal clocks and unbuffered nets, so it reads
low on nets of high fan-out and is not a pass criterion.

.. list-table:: Full size and units (``make synth``, ``make synth SYNTH_TOPS=units``)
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
   * - ``hnl_scpcc_top``
     - 2,468,065
     - 500,348
     - 310,781
     - 716
     - 1
     - -522
     - fail (macros)
   * - ``hnl_engine``
     - 143,928
     - 19,644
     - 13,229
     - 0
     - 34
     - 263
     - pass
   * - ``hnl_core``
     - 279,482
     - 59,204
     - 32,425
     - 58
     - 5
     - -289
     - pass
   * - ``hnl_dma``
     - 90,028
     - 18,089
     - 22,621
     - 32
     - 37
     - -14
     - pass
   * - ``hnl_front_end``
     - 35,381
     - 5,518
     - 6,680
     - 7
     - 1
     - 260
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
     - 1103
     - 1170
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

The target for every build is a setup slack of at least 0 ps at 425 MHz. No
build misses it by the estimate. The ``hnl_scpcc_top`` run failed on the
macro count before the core's memories were reorganised.

.. list-table:: Worst path of each build by the estimate (``make synth``)
   :header-rows: 1
   :widths: 20 10 70

   * - Build
     - Slack (ps)
     - Path
   * - ``hnl_scpcc_top``
     - 1
     - ``g_core[7].u_core.g_slot[1].u_slot.u_check.poly_r[31]`` to ``g_core[7].u_core.g_slot[1].u_slot.u_check.crc_r[18]``
   * - ``hnl_engine``
     - 34
     - ``u_vote.ctx_r[0][410]`` to ``u_vote.product_r[143]``
   * - ``hnl_core``
     - 0
     - ``g_slot[0].u_slot.u_check.crc_r[31]`` to ``g_slot[0].u_slot.u_check.crc_r[0]``
   * - ``hnl_dma``
     - 37
     - ``i_blk_req_valid[6]`` to ``o_blk_req_ready[7]``
   * - ``hnl_front_end``
     - 1
     - ``u_in_reader.count_r[1]`` to ``u_harq_reader.count_r[5]``
   * - ``hnl_encoder``
     - 69
     - ``blocks_released_r[2]`` to ``u_loader.stage_data_r[0][134]``
   * - ``hnl_regs``
     - 1103
     - ``i_rst_n`` to ``o_s_axil_wready``
   * - ``hnl_profile_store``
     - 179
     - ``i_rst_n`` to ``profiles_r[3191]``
   * - ``hnl_job_mgr``
     - 49
     - ``g_order[2].u_order_fifo.rd_ptr_r[1]`` to ``u_counts.g_registers.rd_data_r[49]``
   * - ``hnl_power_ctrl``
     - 982
     - ``i_rst_n`` to ``o_core_clk_en[1]``

Macros
~~~~~~

The RAM wrapper maps every array of more than 4,096 bits to macros. The
architecture guide gives the budget of one core memory by memory (58
macros), and ``make synth`` compares every core against that table.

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

``make pnr`` hands the synthesized netlist to the stock OpenROAD-flow-scripts
flow for the asap7 platform through ``SYNTH_NETLIST_FILES``, with
``pnr/config.mk`` and the same constraints. The flow's own timing runs at
WC, and sign-off times the extracted layout at WC and BC. Layout covers
single units rather than a top with one core, because ``NUM_CORES`` is a
constant of ``hnl_pkg`` and no build of the top with one core exists.
``hnl_core`` is the default build and ``hnl_engine`` the largest unit without
macros.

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
   * - Empty GDS cells allowed
     - ``fake.*``

The halo comes from layouts of ``hnl_core`` that did not route. With a 2 µm
halo the macro placer put register files 2.4 µm apart, and without the full
halo on every side 0.3 µm apart, with their pins facing. With 20 µm between
macros the router still leaves thousands of violations, nearly all on M4 at
the pins of the ``fakeregfile_128x64`` macros. The macro's own M4 blockage
stops 0.1 µm short of its edges, and the router runs wires into that strip
and onto the macro's power stripes. A routing blockage over that strip made
it worse (16,370 violations, against pin wires beside it), and is not used.

.. list-table:: Layout results (``make pnr``, ``make pnr PNR_TOP=hnl_engine``)
   :header-rows: 1
   :widths: 34 18 24 24

   * - Figure
     - Target
     - ``hnl_engine``
     - ``hnl_core``
   * - Instances
     - none
     - 167,600
     - 278,405 before layout
   * - Cell area (µm²)
     - none
     - 21,235
     - 57,099 before layout
   * - Die (µm)
     - none
     - 284 × 284
     - 443 × 443
   * - Unrouted nets
     - 0
     - 0
     - not counted: the router stopped
   * - Router DRC violations
     - 0
     - 0
     - missed: 4,042
   * - Setup slack at WC (ps)
     - ≥ 0
     - 649
     - not timed
   * - Hold slack at WC (ps)
     - ≥ 0
     - 42
     - not timed
   * - Setup slack at BC (ps)
     - ≥ 0
     - 1,055
     - not timed
   * - Hold slack at BC (ps)
     - ≥ 0
     - 21
     - not timed
   * - Routed netlist against the RTL
     - equivalent
     - equivalent
     - not run
   * - Result
     - pass
     - pass
     - fail
   * - Run time on 8 cores
     - none
     - 23 minutes
     - 21 minutes to the router's stop

Equivalence
~~~~~~~~~~~

``make pnr`` ends with the equivalence check of the routed netlist against the RTL,
with the stages of its own synthesis run as hints, in mode ``replace`` with
free registers. The routed ``hnl_engine`` is equivalent to its RTL (``make pnr
PNR_TOP=hnl_engine``, 3.5 minutes). The synthesized netlist of ``hnl_engine``
was also proved equal to its RTL without hints. ``hnl_core`` has no routed
netlist to check, because its extraction stops on 806 shorts left by the
router.

What was not run
----------------

- Layout of a top with one core. ``NUM_CORES`` is a constant of ``hnl_pkg``, so
  the top has no one-core build.
- Post-layout timing and the equivalence check of ``hnl_core``, whose layout
  misses on router DRC violations (4,042 at best, ``make pnr``).
- Equivalence of the full-size netlist, which is too large to prove whole.
- Full-size synthesis of the top since the core's memories were reorganised.
- The gate-level simulation of a synthesized netlist from unknown values.

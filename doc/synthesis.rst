Synthesis and timing
====================

The design targets 400 MHz (a 2.5 ns clock) on ASAP7 at the slow corner (SS,
0.63 V, 100 C) with the RVT cells. ``make synth`` synthesizes each of the
five units (``rz_ctrl``, ``rz_mem_port``, ``rz_l1``, ``rz_l2_bank`` and
``rz_xbar``) at the default configuration of 16 CUs and 8 banks, places it
globally and times it with the wires estimated from that placement. Every
signal between two units leaves a flop of the sender or enters a flop of the
receiver (see Unit boundaries in the microarchitecture), so each unit can be
timed alone. Every port carries an input or output delay from one budget
rule, so a path that runs from one unit into the next is checked in two
halves that together fit one cycle. The crossbar is too large for one
OpenROAD run here and is timed in three runs, one bank column, one CU row
and the glue around them.

Flow
----

``syn/synth.sh <unit> <dir>`` runs these steps:

1. Yosys reads ``rtl/rz_scc.f`` with ``read_slang``. slang gives every
   instance a module of its own, named after its path, so the crossbar's
   eight bank columns are eight modules. A part is synthesized once, from its
   first instance, and every instance of it is linked to that one netlist.
   The rest of the unit (its glue) is flattened and synthesized with the
   parts as black boxes. Every run maps with ABC (``strash``, ``dc2``,
   ``map`` with a 2,500 ps target) and maps small memories to flops first,
   because Yosys's memory optimisation stalls on the write-retire buffer's
   array.
2. A RAM wrapper that holds more than 4,096 bits becomes a black box with the
   timing of the platform's fakeram macros (218 ps clock to output, 50 ps
   setup and hold) and no area. The RAM wrappers have no write mask, like
   the fakeram.
3. OpenROAD links the netlists into one flat design, sets up a floorplan at
   50% utilization, places the pins on M4 and M5, buffers every port and
   places the cells globally. The wires are then estimated from the placement
   (``estimate_parasitics -placement``) with the platform's layer resistance
   and capacitance, and the slack is reported as placed.
4. ``repair_design`` (maximum fanout 16 and the libraries' slew and
   capacitance limits) runs and the figures are reported as sized. Then
   ``repair_timing -setup`` works on the worst paths, the wires are
   estimated again, and the final figures are reported.

``syn/flow.sh`` holds the library set-up, the list of parts of each unit
and the per-part synthesis. ``syn/synth.sh`` and the netlist build for
simulation (``dv/gls/synth.sh``) both source it, so the netlist that is
simulated is mapped from the same parts with the same libraries and ABC
script as the one that is timed.

.. list-table::
   :header-rows: 1

   * - Unit
     - Parts
   * - ``rz_ctrl``
     - none
   * - ``rz_mem_port``
     - none
   * - ``rz_l1``
     - ``rz_l1_wcb``, ``rz_l1_array``, ``rz_l1_miss``, ``rz_l1_issue``,
       ``rz_l1_front``, ``rz_l1_respond``, ``rz_l1_sequencer``,
       ``rz_l1_fill``, ``rz_l1_drain``
   * - ``rz_l2_bank``
     - ``rz_l2_tag_stage``, ``rz_l2_decide``, ``rz_l2_row_stage``,
       ``rz_l2_exec_stage``, ``rz_l2_data``, ``rz_l2_mshr``,
       ``rz_scope_detector``, ``rz_l2_walk``, ``rz_l2_tags``,
       ``rz_l2_rsp_queue``, ``rz_l2_wb_queue``, ``rz_l2_walk_turn``,
       ``rz_l2_req_input``, ``rz_l2_rsp_port``
   * - ``rz_xbar``
     - ``rz_xbar_req_bank`` (8 instances), ``rz_xbar_rsp_cu`` (16 instances),
       each timed alone

Splitting the L1 and the bank into parts only bounds the memory of each
Yosys run. Their timing runs see the whole unit flat, with the glue and
every path between two parts. We keep the instances of a part identical,
which holds because identical units take their index as an input port, not
a parameter.

Global placement skips the quadratic initial placement and stops at 20%
overflow on a 64 by 64 bin grid. With the defaults, the initial placement of
the memory port alone ran for over five minutes without finishing, while
these settings placed it in under three. The cells are spread well enough at
that point for the wire estimate, and no cell is legalized.

The clock is ideal. ``syn/unit.sdc`` keeps 100 ps of the cycle for setup as
skew and jitter, and 60 ps for hold as skew. Hold is printed for reference
only, because there is no clock tree and only the slow corner is read here.

Every Yosys run is capped at 4 GB (``syn/memcap.sh`` stops a run whose
processes together hold more) and two run at a time (``SYN_JOBS``). The
bank's data array (``rz_l2_data``) needs more, because of the write-retire
buffer, so it runs capped at 14 GB while the unit holds the machine's lock
for large runs (``/tmp/rz-big.lock``). The OpenROAD runs of ``rz_l2_bank``
take the same lock and cap, those of ``rz_xbar`` the lock and 8 GB, and the
other units run OpenROAD under 4 GB. A unit gets 50 minutes of tool time
(``SYN_TIMEOUT``) and the crossbar 100 minutes for its three runs
(``SYN_TIMEOUT_rz_xbar``), not counting the wait for the lock.

Crossbar by parts
~~~~~~~~~~~~~~~~~

At 16x8 ``rz_xbar`` maps to about 1.4 million cells, most of them in the
crosspoint buffers. One OpenROAD run of the crossbar as it was before its
second reserved request entry (1.16 million cells) stopped at 4.2 GB while
it buffered the ports, and at the rate measured on the memory port its
global placement alone would take over an hour. The crossbar is built from
identical parts with little around them, so we time it in three runs, which
``make synth SYN_UNITS=rz_xbar`` makes one after the other:

.. list-table::
   :header-rows: 1

   * - Run
     - What is placed
     - Budgets
   * - ``rz_xbar_req_bank``
     - one bank column: the 16 crosspoints of one bank, their arbiters and
       the offer register
     - the column's ports
   * - ``rz_xbar_rsp_cu``
     - one CU row: the 8 crosspoints of one L1 and its output register
     - the row's ports
   * - ``rz_xbar``
     - the glue (``rz_xbar``, ``rz_xbar_req_net`` and ``rz_xbar_rsp_net``,
       which only carry the sends to every part, give each column its bit
       of every bank mask, tie each row's index and route the credit pulses)
       with the 24 parts as black boxes
     - the crossbar's ports and every pin of the black boxes

Every path of the crossbar lies inside a part, inside the glue, or between
the glue and a part, so the three runs cover all of them. In the glue's run
a part is a black box whose pins carry the part's own port budget
(``syn/abstract.tcl`` writes a Liberty cell and a LEF abstract for it from
``syn/budget.tcl``). An input pin must be reached the part's share of the
cycle before the clock edge, and an output pin changes the part's share
after the edge. A path that entered the crossbar at a port, passed gates of
the glue and ended in a part would get the crossbar's share at the port and
the part's share at the pin, and the glue would keep what lies between.

The glue has no such gates. Every part port is wired straight to a crossbar
port, as a column's ``push_valid_i`` is to ``cu_req_valid_i``, its
``push_flit_i`` to ``cu_req_i`` and bit c of its ``push_select_i`` to bit b
of ``cu_req_banks_i[c]`` for column b, or tied to a constant, as a row's
``cu_index_i`` is to its CU number. Such a part port takes the class of
the crossbar port, and its whole budget is checked in the part's run, so a
column has the crossbar's 65% of the cycle for its send decode and the FIFO
valid bits behind it. The wire through the glue is then the wire between two
units, for which the rule keeps a tenth of the cycle. The glue's run sets a
false path from every crossbar port to the part pins on its net (and from
part pins to the ports they drive) rather than check that wire against a
budget of nothing. Paths from such a port to cells of the glue would stay
timed, and with none left the glue's run reports no path at all. A row's
index input is a false path in the row's run and carries no timing in the
black box. A column has no index, because its select bits already name its
senders.

A column is the largest of the three runs, about 137,000 cells from Yosys
and 159,000 instances once buffered. OpenROAD places and times it at the
full 16 CUs in 14 to 44 minutes with up to 1.3 GB, depending on the load of
the machine, so no column is timed at a smaller configuration.

The wires from the crossbar's ports through the glue to the part pins are
timed in no run. In a placed crossbar a sender's valid and lane reach all
eight columns (or all 16 rows), and each bit of its bank mask reaches one
column, so these are long nets that the tenth of the cycle kept for a wire
between two units must cover.

Port budgets
------------

A port between two units carries paths that start in one unit and end in
the other, so the cycle is shared between them. We call a side of a port
*flop* when the port is driven straight from a flop or RAM, or goes straight
into one, and *logic* when gates sit between the port and the flops. The
hold mux of a flop with an enable counts as part of the flop. Every port
between two units is a flop on at least one side, and no path runs through a
unit from an input to an output. A tenth of the cycle is kept for the wire
between two units, and the rest is split by this rule:

.. list-table::
   :header-rows: 1

   * - This side
     - Far side
     - This side's share
     - External delay at 2.5 ns
   * - logic
     - flop
     - 65%
     - 875 ps
   * - flop
     - logic
     - 25%
     - 1,875 ps
   * - flop
     - flop
     - 45%
     - 1,375 ps

The external delay is the part of the cycle that the unit does not own, and
it is set as the input delay of an input and the output delay of an output.
For example, the crossbar sends the bank its offer from the offer register,
and the bank takes the flit into its input buffer or straight into its tag
stage, so the bank's ``xreq_i`` is logic facing a flop and gets 65% of the
cycle, and the crossbar's ``bank_req_o`` gets 25%, which is plenty for a
flop and its output buffer. Two logic sides never meet, and
``syn/budget.tcl`` has no share for them. The *through* classes of the
earlier rule, for paths that ran through a unit, went away with the
registered boundaries.

The minimum delays are 30 ps at an input, about the fastest clock to output
of a flop at the fast corner, and 0 ps at an output, where the far flop's
hold time is left to the clock uncertainty.

``syn/budget.tcl`` holds the rule and the class of every port, and
``rz_budget_apply <unit> <clock>`` sets the delays. It stops with an error
when a port of the unit has no class or matches two, so a new port cannot
go untimed. A layout flow can source the same file. Every unit's reset
(``rst_ni``) comes from a flop of the reset synchronizer (``rst_no``, or
``ctrl_rst_no`` for the control block) and reaches asynchronous flop pins,
so it is flop on both sides and timed by the recovery checks. The control
block's reset also clears its APB response flops. The flow leaves
OpenSTA's preset and clear arcs off (``sta_preset_clear_arcs_enabled``), so
the path from the control block's reset through the response flops' clear
arcs to ``PREADY``, ``PRDATA`` and ``PSLVERR`` is not timed. The bank's ``bank_index_i`` is tied to a
constant at the top level and is a false path, as is the index input of a
crossbar row.

Outside the block, the CUs, the AXI slaves and the APB master are taken to
register their side, and the few gates in ``rz_scc`` that hold the CU and
AXI readies and ``irq_o`` low until reset ends are not counted. The block's
``rst_ni`` is asynchronous and reaches only the synchronizer's clear pins.

.. list-table::
   :header-rows: 1

   * - Unit
     - Ports
     - Class
   * - ``rz_l1``
     - ``cu_req_ready_o``
     - flop
   * - ``rz_l1``
     - ``cu_req_valid_i``, ``cu_req_i``, ``cu_rsp_valid_o``, ``cu_rsp_o``
     - logic
   * - ``rz_mem_port``
     - ``axi_req_o``, ``axi_rsp_i``
     - logic
   * - ``rz_ctrl``
     - ``apb_rsp_o``
     - flop
   * - ``rz_ctrl``
     - ``apb_req_i``, ``irq_o``
     - logic
   * - ``rz_reset_sync``
     - ``rst_ni``
     - flop

The ports between units are listed below with the driving unit first. The
shares are in percent of the cycle. Where the table gives logic for a side
that registers the signal behind a select (the memory port's input buffers
take ``rd_i`` and ``wb_i`` through a two-way select, for example), the flop
on the other side gets the smaller share, which it meets with room to spare.

.. csv-table::
   :header: Driver, Port, Class, Receiver, Port, Class, Driver share, Receiver share

   ``rz_l1``, ``xreq_valid_o``, flop, ``rz_xbar``, ``cu_req_valid_i``, logic, 25, 65
   ``rz_l1``, ``xreq_o``, flop, ``rz_xbar``, ``cu_req_i``, flop, 45, 45
   ``rz_l1``, ``xreq_banks_o``, flop, ``rz_xbar``, ``cu_req_banks_i``, logic, 25, 65
   ``rz_l1``, ``xreq_lane_o``, flop, ``rz_xbar``, ``cu_req_lane_i``, logic, 25, 65
   ``rz_xbar``, ``cu_req_credit_normal_o``, flop, ``rz_l1``, ``xreq_credit_normal_i``, flop, 45, 45
   ``rz_xbar``, ``cu_req_credit_reserved_o``, flop, ``rz_l1``, ``xreq_credit_reserved_i``, flop, 45, 45
   ``rz_xbar``, ``cu_rsp_valid_o``, flop, ``rz_l1``, ``xrsp_valid_i``, flop, 45, 45
   ``rz_xbar``, ``cu_rsp_o``, flop, ``rz_l1``, ``xrsp_i``, flop, 45, 45
   ``rz_xbar``, ``bank_req_valid_o``, flop, ``rz_l2_bank``, ``xreq_valid_i``, logic, 25, 65
   ``rz_xbar``, ``bank_req_o``, flop, ``rz_l2_bank``, ``xreq_i``, logic, 25, 65
   ``rz_xbar``, ``bank_req_lane_o``, flop, ``rz_l2_bank``, ``xreq_lane_i``, logic, 25, 65
   ``rz_xbar``, ``bank_rsp_credit_normal_o``, flop, ``rz_l2_bank``, ``xrsp_credit_normal_i``, flop, 45, 45
   ``rz_xbar``, ``bank_rsp_credit_reserved_o``, flop, ``rz_l2_bank``, ``xrsp_credit_reserved_i``, flop, 45, 45
   ``rz_l2_bank``, ``xreq_ready_o``, flop, ``rz_xbar``, ``bank_req_ready_i``, logic, 25, 65
   ``rz_l2_bank``, ``xreq_done_valid_o``, flop, ``rz_xbar``, ``bank_done_valid_i``, logic, 25, 65
   ``rz_l2_bank``, ``xreq_done_cu_o``, flop, ``rz_xbar``, ``bank_done_cu_i``, logic, 25, 65
   ``rz_l2_bank``, ``xreq_done_lane_o``, flop, ``rz_xbar``, ``bank_done_lane_i``, logic, 25, 65
   ``rz_l2_bank``, ``xreq_done_retry_o``, flop, ``rz_xbar``, ``bank_done_retry_i``, logic, 25, 65
   ``rz_l2_bank``, ``xrsp_valid_o``, flop, ``rz_xbar``, ``bank_rsp_valid_i``, logic, 25, 65
   ``rz_l2_bank``, ``xrsp_o``, flop, ``rz_xbar``, ``bank_rsp_i``, flop, 45, 45
   ``rz_l2_bank``, ``xrsp_cu_o``, flop, ``rz_xbar``, ``bank_rsp_cu_i``, logic, 25, 65
   ``rz_l2_bank``, ``xrsp_lane_o``, flop, ``rz_xbar``, ``bank_rsp_lane_i``, logic, 25, 65
   ``rz_l2_bank``, ``mem_rd_valid_o``, flop, ``rz_mem_port``, ``rd_valid_i``, logic, 25, 65
   ``rz_l2_bank``, ``mem_rd_o``, flop, ``rz_mem_port``, ``rd_i``, logic, 25, 65
   ``rz_l2_bank``, ``mem_wb_valid_o``, flop, ``rz_mem_port``, ``wb_valid_i``, logic, 25, 65
   ``rz_l2_bank``, ``mem_wb_o``, flop, ``rz_mem_port``, ``wb_i``, logic, 25, 65
   ``rz_l2_bank``, ``mem_drain_req_o``, flop, ``rz_mem_port``, ``drain_req_i``, logic, 25, 65
   ``rz_mem_port``, ``rd_ready_o``, flop, ``rz_l2_bank``, ``mem_rd_ready_i``, logic, 25, 65
   ``rz_mem_port``, ``fill_valid_o``, flop, ``rz_l2_bank``, ``mem_fill_valid_i``, logic, 25, 65
   ``rz_mem_port``, ``fill_o``, flop, ``rz_l2_bank``, ``mem_fill_i``, logic, 25, 65
   ``rz_mem_port``, ``wb_ready_o``, flop, ``rz_l2_bank``, ``mem_wb_ready_i``, logic, 25, 65
   ``rz_mem_port``, ``drain_done_o``, flop, ``rz_l2_bank``, ``mem_drain_done_i``, logic, 25, 65
   ``rz_l2_bank``, ``err_valid_o``, logic, ``rz_ctrl``, ``bank_err_valid_i``, flop, 65, 25
   ``rz_l2_bank``, ``err_addr_o``, logic, ``rz_ctrl``, ``bank_err_addr_i``, flop, 65, 25
   ``rz_l2_bank``, ``err_cu_o``, logic, ``rz_ctrl``, ``bank_err_cu_i``, flop, 65, 25
   ``rz_l2_bank``, ``maint_done_o``, flop, ``rz_ctrl``, ``bank_maint_done_i``, logic, 25, 65
   ``rz_l2_bank``, ``event_promotion_o``, flop, ``rz_ctrl``, ``event_promotion_i``, flop, 45, 45
   ``rz_l2_bank``, ``event_drain_cmd_o``, flop, ``rz_ctrl``, ``event_drain_cmd_i``, flop, 45, 45
   ``rz_l2_bank``, ``event_evict_pending_o``, flop, ``rz_ctrl``, ``event_evict_pending_i``, flop, 45, 45
   ``rz_ctrl``, ``bank_maint_req_o``, flop, ``rz_l2_bank``, ``maint_req_i``, logic, 25, 65
   ``rz_ctrl``, ``bank_maint_invalidate_o``, flop, ``rz_l2_bank``, ``maint_invalidate_i``, logic, 25, 65
   ``rz_mem_port``, ``rd_err_valid_o``, flop, ``rz_ctrl``, ``port_rd_err_valid_i``, flop, 45, 45
   ``rz_mem_port``, ``rd_err_addr_o``, flop, ``rz_ctrl``, ``port_rd_err_addr_i``, flop, 45, 45
   ``rz_mem_port``, ``wr_err_valid_o``, flop, ``rz_ctrl``, ``port_wr_err_valid_i``, flop, 45, 45
   ``rz_mem_port``, ``wr_err_addr_o``, flop, ``rz_ctrl``, ``port_wr_err_addr_i``, flop, 45, 45
   ``rz_ctrl``, ``cfg_wcb_high_water_o``, flop, ``rz_l1``, ``cfg_wcb_high_water_i``, flop, 45, 45
   ``rz_ctrl``, ``cfg_wcb_age_limit_o``, flop, ``rz_l1``, ``cfg_wcb_age_limit_i``, flop, 45, 45
   ``rz_ctrl``, ``l1_flush_req_o``, flop, ``rz_l1``, ``flush_req_i``, logic, 25, 65
   ``rz_ctrl``, ``l1_inval_req_o``, flop, ``rz_l1``, ``inval_req_i``, logic, 25, 65
   ``rz_l1``, ``flush_done_o``, flop, ``rz_ctrl``, ``l1_flush_done_i``, logic, 25, 65
   ``rz_reset_sync``, ``rst_no``, flop, every unit but ``rz_ctrl``, ``rst_ni``, flop, 45, 45
   ``rz_reset_sync``, ``ctrl_rst_no``, flop, ``rz_ctrl``, ``rst_ni``, flop, 45, 45

The crossbar's parts have budgets of their own for their timing runs. A part
port wired straight to a crossbar port takes that port's class. Each part
decodes its own pushes from the senders' fields, so those ports are logic
facing the sender's output register.

.. list-table::
   :header-rows: 1

   * - Part
     - Ports
     - Class
     - Far side
   * - ``rz_xbar_req_bank``
     - ``push_valid_i``, ``push_select_i``, ``push_lane_i``
     - logic
     - flop (``cu_req_valid_i``, the column's bit of every ``cu_req_banks_i``,
       ``cu_req_lane_i``)
   * - ``rz_xbar_req_bank``
     - ``push_flit_i``
     - flop
     - flop (``cu_req_i``)
   * - ``rz_xbar_req_bank``
     - ``req_valid_o``, ``req_o``, ``req_lane_o``
     - flop
     - logic (``bank_req_*``)
   * - ``rz_xbar_req_bank``
     - ``req_ready_i``, ``done_valid_i``, ``done_cu_i``, ``done_lane_i``,
       ``done_retry_i``
     - logic
     - flop (``bank_req_ready_i``, ``bank_done_*``)
   * - ``rz_xbar_req_bank``
     - ``credit_normal_o``, ``credit_reserved_o``
     - flop
     - flop (``cu_req_credit_*``)
   * - ``rz_xbar_rsp_cu``
     - ``cu_index_i``
     - const
     - const (tied in the glue)
   * - ``rz_xbar_rsp_cu``
     - ``push_valid_i``, ``push_cu_i``, ``push_lane_i``
     - logic
     - flop (``bank_rsp_valid_i``, ``bank_rsp_cu_i``, ``bank_rsp_lane_i``)
   * - ``rz_xbar_rsp_cu``
     - ``push_flit_i``
     - flop
     - flop (``bank_rsp_i``)
   * - ``rz_xbar_rsp_cu``
     - ``rsp_valid_o``, ``rsp_o``, ``credit_normal_o``, ``credit_reserved_o``
     - flop
     - flop (``cu_rsp_*``, ``bank_rsp_credit_*``)

Results
-------

The figures below come from ``make synth``, and ``syn/report.sh`` prints
them from the reports in ``build/syn/<unit>``. The control block was run
on the RTL in which the L1 sends a fence to several banks in one flit and
the control block has its own reset (``make synth SYN_UNITS=rz_ctrl``).
The L1 was run on its current RTL (``make synth SYN_UNITS=rz_l1``), and the
crossbar last, on the RTL whose bank columns register their picks
(``make synth SYN_UNITS=rz_xbar``). The
memory port was run once its registered boundary was merged and the bank
once all five units had theirs, and those rows are kept from those runs
(see the bank's paragraph below for its RTL). The cells are the instances
of the timing run after ``repair_timing``, port buffers included, and the
area leaves out the RAM black boxes. The slack after ``repair_design`` is the sized state,
before ``repair_timing`` works on the worst paths. The time is the
wall-clock time of the run on the shared machine, and the peak memory that
of the run's OpenROAD process.

.. list-table::
   :header-rows: 1

   * - Run
     - Make target
     - Cells
     - Area (um2)
     - Slack after ``repair_design`` (ps)
     - Slack after ``repair_timing`` (ps)
     - Total negative slack (ps)
     - Failing endpoints
     - Peak memory (GB)
     - Time (min)
     - Worst path
   * - ``rz_ctrl``
     - ``make synth SYN_UNITS=rz_ctrl``
     - 5,086
     - 713
     - +102.9
     - +102.9
     - 0
     - 0
     - 0.2
     - 0.1
     - ``apb_req_i[0]`` to ``event_count_q``
   * - ``rz_mem_port``
     - ``make synth SYN_UNITS="rz_ctrl rz_mem_port"``
     - 54,645
     - 7,583
     - -57.7
     - +17.1
     - 0
     - 0
     - 0.5
     - 4
     - ``u_rd.check_q`` to ``u_rd.park_mask_q``
   * - ``rz_xbar`` glue
     - ``make synth SYN_UNITS=rz_xbar``
     - 28,961
     - 2,341
     - no path
     - no path
     - 0
     - 0
     - 1.0
     - 4
     - none
   * - ``rz_xbar_rsp_cu``
     - ``make synth SYN_UNITS=rz_xbar``
     - 23,560
     - 3,639
     - +281.9
     - +281.9
     - 0
     - 0
     - 0.4
     - 3
     - ``g_bank[0].u_xpoint/u_normal/nonempty_q`` to ``rsp_q``
   * - ``rz_xbar_req_bank``
     - ``make synth SYN_UNITS=rz_xbar``
     - 158,634
     - 23,598
     - +99.1
     - +99.1
     - 0
     - 0
     - 1.2
     - 28
     - ``req_ready_i`` to ``offer_q``
   * - ``rz_l1``
     - ``make synth SYN_UNITS=rz_l1``
     - 245,008
     - 32,873
     - -233.1
     - +0.6
     - 0
     - 0
     - 1.8
     - 11
     - ``u_issue/pick_miss_q`` to ``u_issue/out_flit_q``
   * - ``rz_l2_bank``
     - ``make synth SYN_UNITS=rz_l2_bank``
     - 360,027 (sized)
     - 47,453 (sized)
     - -1,902.4
     - not finished
     - -10,812,424.0 (sized)
     - 19,390 (sized)
     - not finished
     - not finished
     - ``u_row_stage/m_tag_ways_q`` to ``u_tags/lines_q``

Yosys maps the units to these cells, each part counted once per instance:

.. list-table::
   :header-rows: 1

   * - Unit
     - Glue
     - Parts
     - Total
   * - ``rz_ctrl``
     - 4,079
     -
     - 4,079
   * - ``rz_mem_port``
     - 47,972
     -
     - 47,972
   * - ``rz_l1``
     - 859
     - ``rz_l1_issue`` 53,692, ``rz_l1_miss`` 52,448, ``rz_l1_wcb`` 45,111,
       ``rz_l1_array`` 39,511, ``rz_l1_front`` 21,217, ``rz_l1_respond``
       5,469, ``rz_l1_fill`` 2,970, ``rz_l1_sequencer`` 2,207,
       ``rz_l1_drain`` 121
     - 223,605
   * - ``rz_xbar``
     - 88
     - ``rz_xbar_req_bank`` 8 x 137,385, ``rz_xbar_rsp_cu`` 16 x 17,601
     - 1,380,784
   * - ``rz_l2_bank``
     - 6,813
     - ``rz_scope_detector`` 84,046, ``rz_l2_mshr`` 47,952, ``rz_l2_tags``
       45,929, ``rz_l2_data`` 39,669, ``rz_l2_rsp_queue`` 26,139,
       ``rz_l2_exec_stage`` 19,290, ``rz_l2_wb_queue`` 13,505,
       ``rz_l2_row_stage`` 13,486, ``rz_l2_tag_stage`` 10,663,
       ``rz_l2_req_input`` 7,729, ``rz_l2_decide`` 5,100, ``rz_l2_walk``
       4,096, ``rz_l2_rsp_port`` 2,168, ``rz_l2_walk_turn`` 644
     - 327,229

Both small units meet 400 MHz with every port group inside its budget. The
memory port's worst path after ``repair_design`` runs from the read path's
hazard check (``u_rd.check_q``) into the parked-read mask, and
``repair_timing`` closes it. The control block's is the APB write of an
event counter, from the registered address decode through the counter's add.
Its figures on its own reset are the same as before, and its ``rst_ni``
reaches the clear pins with +687.3 ps through 5 cells.

The crossbar's glue is now only wires and tie cells (the 88 Yosys cells are
the 64 tie cells of the rows' indices and the 24 black boxes), so its run
finds no timed path at all, and its instances are the port buffers. The row
meets its budget by 281.9 ps without ``repair_timing``. The column meets
400 MHz by 99.1 ps, already after ``repair_design``, and its worst path is
a port path, from the bank's ready (``req_ready_i``) through the buffer tree
of the offer register's load enables. Before its picks were registered
the column was at -1,322.5 ps after ``repair_design`` and missed by 8.4 ps
after ``repair_timing``, on 4 endpoints and -23.0 ps in total, from a
normal FIFO's registered head valid through the round-robin pick of 16 CUs
and the 619-bit flit select into the offer register. Each arbiter's grant
is now a register, loaded from the next state of the head valid bits, busy
bits and pointer (see Crossbar in the microarchitecture), so the select
starts at flops and the pick moves onto the paths from the column's inputs.
The push ports then meet their budget by 619.7 ps (``push_select_i``),
621.1 ps (``push_valid_i``) and 621.4 ps (``push_lane_i``), and the done
ports by 485.8 ps (``done_cu_i``) to 563.4 ps (``done_retry_i``), each
through 16 to 19 cells into a grant register. The same flow gave -9.6 ps on
6 endpoints on the old path with the bank field and its compare, and before
the FIFO change -58.0 ps on the push path and -13.0 ps on the pick path.

The L1 meets 400 MHz with +0.6 ps after ``repair_timing`` and no failing
endpoint, and every port group is inside its budget. After
``repair_design`` it is at -233.1 ps on 494 endpoints, -43.9 ns in total, so
``repair_timing`` still has work to do and leaves the L1 close to the
clock. Its worst path then runs from the issue stage's registered pick
(``u_issue/pick_miss_q``) through the read of the picked miss entry into the
flit's output register. The groups that fail after ``repair_design`` were
found with ``report_checks`` on a second placement of the same netlists,
which gave the same sized figures, and are listed below.

.. list-table::
   :header-rows: 1

   * - Endpoints
     - Slack (ps)
     - Path
   * - ``u_issue/g_queue[].u_normal`` count and read pointer (77)
     - -233.1
     - From the staged descriptor (``u_issue/stage_desc_q``) through the
       bank pick into a queue's pop.
   * - ``u_front/s1_q`` (136)
     - -221.2
     - From the fill being replayed (``u_front/current_idx_q``) through the
       waiter match in the miss table into the slot pick.
   * - ``u_wcb`` state, hazard, hazard index and drain-line bits (144)
     - -212.9
     - From a miss entry's state through the stage-1 join check and the
       sequencer into the close of a WCB entry.
   * - ``u_array`` tag RAM read registers (112)
     - -195.5
     - From the CU request buffer's read slot (``u_front/held_read_q``)
       through the slot pick and the set select.
   * - ``u_issue/out_flit_q`` (49)
     - -110.4
     - From the pick register through the read of the miss entry.
   * - ``u_front/s1_data_q`` (23)
     - -85.7
     - From a miss entry's state through the done pick into stage 1's data.

In the same flow, the RTL of the fence groups missed by 10.9 ps after ``repair_timing`` with -352.3 ps and
2,556 failing endpoints after ``repair_design``. In that RTL every bank
queue's storage was written behind the bank pick, the WCB's send waited for
the encoded winner, a new miss entry's flags and the bank-wait bits of a
picked entry waited for stage 1's late queueing decision, the WCB's pick
went through a select in front of 32 line compares in the miss table, and
the tag read address of a fill waited for a 32-way lookup of its miss entry.
Each of these now starts at registers or takes the late signal last (see
L1 data cache in the microarchitecture), and none changes what the L1 does
at its ports in any cycle.

The tightest port groups are ``cu_req_i`` at +91.8 ps (24 cells) and
``cu_req_valid_i`` at +228.0 ps, both from the CU request to the tag read,
and ``rst_ni`` at +91.0 ps (11 cells). ``xreq_banks_o`` meets its 25% by
296.4 ps through 3 cells, so it is a flop side as classed. Yosys maps the
whole L1 in about two minutes on the shared machine, and its largest run
takes 0.3 GB. The write-combining buffer alone takes 10 seconds and 0.2 GB, where it took 18
to 37 minutes and over 4 GB before. Its line data was written per byte at a
computed entry, which Yosys took for a memory with a write port per byte,
and every entry is now written from its own decoded strobes.

The first run with the buffer mapped missed by 2,013.8 ps after
``repair_design``, with 27,906 failing endpoints. The worst path ran from the
fill buffer's read pointer through the fill's miss entry and the victim
choice to the write enables of the tag RAMs (about 4.4 ns). The next ones ran
from the stage-1 line through the tag, miss table and WCB compares and the
queueing decision into the bank queues, the new miss entry and the WCB's line
data, each about 3.2 ns. The victim is now chosen and the tag written in
stage 1 from registered set state, the stage-1 compares start at registers
of their own, the wide writes no longer wait for the queueing decision, the
WCB's and the miss table's picks choose between their two candidates from a
register in the next cycle, and the searches for the lowest matching entry
are trees of selects instead of chains. None of this changes the L1's
behaviour at its ports (see L1 data cache in the microarchitecture).

The bank's RTL before the fixes below missed by 2.3 ns after
``repair_design``, on a path inside it from the tag stage's request register
in D to the line field of the data array's write-retire buffer, with 28,798
failing endpoints. Every one of its port groups met its budget. Its
``repair_timing`` made no progress past its first report, in one run stopped
after 8 minutes and in a second one that reached the time limit of 50
minutes (``make synth SYN_UNITS=rz_l2_bank``). Yosys took 6 to 8 minutes for
the bank, and the data array, which took 5.1 GB and 25 minutes before, 0.4 GB
and 76 seconds.

The bank's row and cells above come from its final RTL, with every fix in
the table below. It misses by 1.9 ns after ``repair_design`` with 19,390
failing endpoints, and the reset's recovery check passes with +899.4 ps
through 4 cells (measured on the run before the last two changes, which do
not touch the reset). The worst path runs from the row stage's per-way
decode of the way written in M, through the rows that D takes from M in its
bypass, the tag compare and the decision, to the line state of the tags.
``repair_timing`` was stopped before it finished, so the row gives the sized state and no time or peak memory. Yosys took 7
minutes, with 0.4 GB in its largest run.

Paths inside the bank
~~~~~~~~~~~~~~~~~~~~~

The table gives the worst path into each group of endpoints of the bank's
RTL before the fixes, in the sized state. We read them with
``report_checks`` from a run of ``syn/timing.tcl`` on that run's netlists,
stopped after ``repair_design``, whose worst slack and failing endpoints
were the same. Most of them start at one of two registers
with a large load. The sub-bank select of the tag and dirty rows
(``u_tags/lookup_sub_q``) picked all 1,424 row bits and took about 800 ps
through its buffer tree before D's tag compare began, and the request
register in D (``u_tag_stage/d_req_q``) fed the compare through a tree of
about 700 ps, because its address also reaches every MSHR. Each fix keeps the
bank's behaviour at its ports cycle-exact. We checked that by running every
test of ``make test-l2`` (seed 1, default crossbar depth) on the RTL before
the fixes, on the RTL of the bank's row above and on the final RTL, with every
output port of the bank written out each cycle, and the traces were the same
in every test.

.. list-table::
   :header-rows: 1

   * - Endpoints
     - Slack before (ps)
     - Cause
     - Fix
   * - ``u_data/u_retire/entry_line_q`` (4,096)
     - -2,306.4
     - An install's entry was matched on the way out of the tag compare,
       whose select then fanned out to every line bit of the buffer.
     - An install matches on the way its MSHR reserved, from the register
       in D.
   * - ``u_data/forward_line_q`` (512)
     - -1,784.8
     - A read's buffered line was selected in D by the late way.
     - The matching entry is registered and its line is selected in M
       (see L2 data array in the microarchitecture).
   * - ``u_tags/lines_q`` (3,072), ``u_tag_stage/d_lines_q`` (48),
       ``u_mshr/line_q`` (2,176)
     - -1,562.7, -1,156.2, -773.7
     - The row select's buffer tree, then the decision, then the line
       state write into 64 sets.
     - Every way has its own copy of the row select. The line state write
       is not changed.
   * - ``u_detector/d_copy_q`` (394), ``u_detector/table_q`` (3,152)
     - -1,528.8, -1,411.5
     - The row select's buffer tree and the decision, then about 1,800 ps
       inside the detector from its ``d_perform_i``.
     - The copies of the row select and of the request register only.
   * - ``u_rsp_queue/rsp_q`` (3,448), ``u_rsp_queue/older_q`` (45)
     - -1,397.0, -1,125.2
     - The atomic response's push came from ``a_valid_q`` through its buffer
       tree, and the payload was written through a chain of three selects,
       each with its own tree.
     - The push is registered in M. The payload is an AND-OR of one-hot
       selects, and a parked response on offer is written into its free
       slot before the room check decides the push.
   * - Data RAM ``addr_i``, ``req_i``, ``we_i``, ``wdata_i``
     - -846.1
     - The read enable was decoded from four D registers, and the retire
       buffer's pick went through the select tree of the 512-bit popped
       line before it reached the address.
     - The read enable is registered in T, and the popped line is
       selected by a one-hot copy of the pick.
   * - ``u_row_stage/m_dirty_row_q`` (1,024)
     - -725.1
     - The new dirty mask was written into the row by the late way in D.
     - The way's new tag and mask go into the rows in M, selected by a
       flop per way.
   * - ``rst_ni`` (recovery)
     - +5.5
     - The port's 45% budget left about 1 ns for a reset tree of 15 cells.
     - The reset is registered in four copies inside the bank (see Reset
       under L2 bank in the microarchitecture).

Paths between units
-------------------

The timing report of each run ends with the worst path through every port
group (lines starting with ``port``) and, in the crossbar glue's run, through
every group of part pins (``pin``), each with the number of cells on it. A
negative slack there means that the unit's side of a path between units does
not fit its share of the cycle. A flop side shows two to four cells (the
port buffer, a buffer or inverter, and the flop), which confirms the class
of every flop port of the runs above.

.. list-table::
   :header-rows: 1

   * - Run
     - Port group
     - Classes
     - Slack (ps)
     - Worst path
     - Fix
   * - ``rz_xbar_req_bank``
     - ``push_valid_i``, ``push_bank_i`` (now ``push_select_i``),
       ``push_lane_i``
     - logic facing flop
     - -58.0, +75.6 and +29.1 before the crosspoint FIFO, +941.4, +1,092.2
       and +1,084.2 with it, +1,196.2, +1,195.6 and +1,195.3 with the
       select bits, +621.1, +619.7 and +621.4 with the registered picks
     - before the crosspoint FIFO, ``push_valid_i[11]`` to
       ``g_cu[11].u_xpoint/g_reserved_payload.u_reserved/storage_q[1]``,
       26 cells
     - The valid reaches the crosspoint at about 1,250 ps, after the input
       delay, about 170 ps of wire buffers across the column and the decode.
       The reserved FIFO's push then drives a buffer tree to the write select
       of each entry, and each select a second tree to the 619 hold muxes of
       its entry, 14 buffers and about 1,160 ps in all. The crosspoint FIFO
       (``rz_xbar_fifo``) now takes the push out of the enable tree. Every
       free entry loads the incoming flit in every cycle, with its enable
       taken from its own valid flop, and a push only sets that valid bit and
       moves the write pointer. A sender spends a credit, so a push never
       lands on a full entry (the crosspoint's ``push_*_room_a``
       assertions), and the ports stay cycle-exact.

The port groups of the memory port, the control block and the bank all
meet their budgets. The tightest are the control block's ``apb_req_i`` at
+102.9 ps, the memory port's ``fill_valid_o`` at +239.6 ps, and the bank's
``xrsp_valid_o`` at +93.2 ps after ``repair_design``. The bank's ``rst_ni``
reaches only the registered copies of the reset now, at +899.4 ps. The
crossbar row's and column's port groups all meet their budgets, the
column's tightest being ``req_ready_i`` at +99.1 ps and ``req_o`` at
+163.9 ps. The column's ``push_flit_i`` (flop facing flop) meets by
603.9 ps through 5 cells. A few flit bits pass a gate before their flop,
such as the AND3 that packs the reserved slot's ``done`` bit (the compare
with ``RZ_XREQ_DRAIN_DONE``), and in the run before the registered picks
that gate put the port's worst path at 557.7 ps through 8 cells. The port
keeps its class. Classed as logic, it would leave the L1's ``xreq_o`` 25%
of the cycle, which the L1 would still meet with about 219 ps to spare
(718.6 ps at its 45% now).

Earlier timing fixes
--------------------

Two paths were fixed in the RTL with an earlier state of this flow, which
had no wires and no port budgets.

L1 issue stage (``rz_l1_issue``)
   The bank arbiter's grant selected a queue head, the head's WCB and miss
   indices selected a 512-bit WCB line and a miss entry, and the result went
   into a 700-bit output register, all in one cycle. The pick (valid, bank,
   lane, kind and the two entry indices) is now registered instead, and the
   flit is read through the registered indices in the next cycle, which is
   the cycle it was sent in before. A picked WCB line is closed and waits for
   its ack, and the miss fields read there do not change while the request is
   out, so the flit is the same. The fence step and its order can change, so
   they are taken at the pick.

Outstanding-write table (``rz_mem_owt``)
   The lowest free slot of the 128-entry table was found with a loop, which
   maps to a chain of about 64 gates. The search is now a balanced tree of
   seven levels.

Open items
----------

The bank misses by 1.9 ns inside its own logic after ``repair_design``,
and its ``repair_timing`` has not finished. The paths left are the line state write of D's decision into the 64 sets of the
tags, which can move to M behind a bypass of the lookup and the walk
engine's read, the detector's own logic from ``d_perform_i``, and the
decision itself. The L1 meets only
after ``repair_timing``, and the paths it leaves after ``repair_design``
are listed with its results above.

Hold is not checked. The clock is ideal, only the slow corner is read, and
the hold figure in each report is for reference.

The wire between two units is only a tenth of the cycle in the budget. No
run places two units together, so a long wire between them is not measured.
The same holds for the wires between the crossbar's glue and its parts.

``repair_timing`` repairs only the worst paths, so the total negative slack
and the count of failing endpoints are larger than a full repair would leave.

``rz_budget_apply`` finds a port that is missing from the table, but not a
port whose class has changed, so the table must be kept up to date with the
RTL. The cell count on each port group's worst path shows a class that no
longer fits.

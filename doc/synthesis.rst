Synthesis and timing
====================

The design targets 400 MHz (a 2.5 ns clock) on ASAP7 at the slow corner (SS,
0.63 V, 100 C) with the RVT cells. ``make synth`` synthesizes each of the
five units whole (``rz_ctrl``, ``rz_mem_port``, ``rz_l1``, ``rz_l2_bank`` and
``rz_xbar``) at the default configuration of 16 CUs and 8 banks. Each unit
is placed globally and timed with the wires estimated from that placement.
Every port carries an input or output delay from one budget rule, so a path
that runs from one unit into the next is checked in two halves that together
fit one cycle.

Flow
----

``syn/synth.sh <unit> <dir> [part...]`` runs these steps:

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

.. list-table::
   :header-rows: 1

   * - Unit
     - Parts
   * - ``rz_ctrl``
     - none
   * - ``rz_mem_port``
     - none
   * - ``rz_l1``
     - ``rz_l1_array``, ``rz_l1_miss``, ``rz_l1_issue``, ``rz_l1_wcb``,
       ``rz_l1_front``, ``rz_l1_respond``, ``rz_l1_sequencer``,
       ``rz_l1_fill``, ``rz_l1_drain``
   * - ``rz_l2_bank``
     - ``rz_l2_tag_stage``, ``rz_l2_decide``, ``rz_l2_row_stage``,
       ``rz_l2_exec_stage``, ``rz_l2_data``, ``rz_l2_mshr``,
       ``rz_scope_detector``, ``rz_l2_walk``, ``rz_l2_tags``,
       ``rz_l2_rsp_queue``, ``rz_l2_wb_queue``, ``rz_l2_walk_turn``
   * - ``rz_xbar``
     - ``rz_xbar_req_bank`` (8 instances), ``rz_xbar_rsp_cu`` (16 instances)

Splitting a unit into parts only bounds the memory of each Yosys run. The
timing run sees the whole unit flat, with the glue and every path between
two parts. We keep the instances of a part identical, which holds because
identical units take their index as an input port, not a parameter.

Global placement skips the quadratic initial placement and stops at 20%
overflow on a 64 by 64 bin grid. With the defaults, the initial placement of
the memory port alone ran for over five minutes without finishing, while
these settings placed it in under three. The cells are spread well enough at
that point for the wire estimate, and no cell is legalized.

The clock is ideal. ``syn/unit.sdc`` keeps 100 ps of the cycle for setup as
skew and jitter, and 60 ps for hold as skew. Hold is printed for reference
only, because there is no clock tree and only the slow corner is read here.

Every Yosys run is capped at 4 GB and two run at a time (``SYN_JOBS``). The
bank's data array (``rz_l2_data``) needs more, because of the write-retire
buffer, so it runs capped at 14 GB while the unit holds the machine's lock
for large runs. The OpenROAD runs of ``rz_l2_bank`` and ``rz_xbar`` take the
same lock and cap, and the other units run OpenROAD under 4 GB. A unit gets
50 minutes of tool time (``SYN_TIMEOUT``), not counting the wait for the
lock.

Port budgets
------------

A port between two units carries paths that start in one unit and end in
the other, so the cycle is shared between them. We call a side of a port
*flop* when the port is driven straight from a flop or RAM, or goes straight
into one, *logic* when gates sit between the port and the flops, and
*through* when the port also reaches an output of its own unit through
gates in the same cycle. A tenth of the cycle is kept for each wire between
two units, and the rest is split by this rule:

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
   * - logic
     - logic
     - 45%
     - 1,375 ps
   * - flop
     - flop
     - 45%
     - 1,375 ps
   * - logic
     - through
     - 30%
     - 1,750 ps
   * - flop
     - through
     - 25%
     - 1,875 ps
   * - through
     - logic
     - 60%
     - 1,000 ps
   * - through
     - flop
     - 65%
     - 875 ps

The external delay is the part of the cycle that the unit does not own, and
it is set as the input delay of an input and the output delay of an output.
For example, the L1's request flit (``xreq_o``) is read through the issue
stage's registered pick, a mux over the WCB lines and the miss entries, so
the L1 side is logic. The crossbar writes the flit straight into its
crosspoint buffers, so that side is a flop. The L1 gets 65% of the cycle for
its mux, and the crossbar 25% for the fan-out to its eight bank columns. The
valid, bank and lane beside the flit come from flops in the L1 and feed the
crossbar's send decode, so there the split is the other way around.

A path through a unit crosses two wires between units. The memory port's
write-back ready (``wb_ready_o``) is its arbiter's grant of the banks'
``wb_valid_i``, so a bank's valid logic, the port's arbiter and the bank's
ready logic share one cycle. The two bank sides get 30% each, the two wires
10% each, and the port keeps 20% for the arbiter (2,500 ps less two external
delays of 1,000 ps). Its other paths from ``wb_valid_i`` to flops get 60%.
The bank's response channel is the other path of this kind, from the
crossbar's credit flops through the bank's response select to the crossbar's
send decode. We found the paths through a unit in the elaborated design
before mapping (every input that reaches an output through gates), and the
timing runs of the memory port and the control block report the same
paths.

The minimum delays are 30 ps at an input, about the fastest clock to output
of a flop at the fast corner, and 0 ps at an output, where the far flop's
hold time is left to the clock uncertainty.

``syn/budget.tcl`` holds the rule and the class of every port, and
``rz_budget_apply <unit> <clock>`` sets the delays. It stops with an error
when a port of the unit has no class or matches two, so a new port cannot
go untimed. A layout flow can source the same file. The reset (``rst_ni``)
comes from the reset synchronizer's flop and reaches asynchronous flop pins,
so it is flop on both sides and timed by the recovery checks. ``bank_index_i``
is tied to a constant at the top level and is a false path.

Outside the block, the CUs, the AXI slaves and the APB master are taken to
register their side, and the few gates in ``rz_scc`` that hold the block's
readies low until reset ends are not counted.

.. list-table::
   :header-rows: 1

   * - Unit
     - Ports
     - Class
   * - ``rz_l1``
     - ``cu_req_i``, ``cu_req_ready_o``
     - through
   * - ``rz_l1``
     - ``cu_req_valid_i``, ``cu_rsp_valid_o``, ``cu_rsp_o``
     - logic
   * - ``rz_mem_port``
     - ``axi_req_o``, ``axi_rsp_i``
     - logic
   * - ``rz_ctrl``
     - ``apb_req_i``, ``apb_rsp_o``
     - through
   * - ``rz_ctrl``
     - ``irq_o``
     - logic

The ports between units are listed below with the driving unit first. The
shares are in percent of the cycle.

.. csv-table::
   :header: Driver, Port, Class, Receiver, Port, Class, Driver share, Receiver share

   ``rz_l1``, ``xreq_valid_o``, flop, ``rz_xbar``, ``cu_req_valid_i``, logic, 25, 65
   ``rz_l1``, ``xreq_o``, logic, ``rz_xbar``, ``cu_req_i``, flop, 65, 25
   ``rz_l1``, ``xreq_bank_o``, flop, ``rz_xbar``, ``cu_req_bank_i``, logic, 25, 65
   ``rz_l1``, ``xreq_lane_o``, flop, ``rz_xbar``, ``cu_req_lane_i``, logic, 25, 65
   ``rz_xbar``, ``cu_req_credit_normal_o``, flop, ``rz_l1``, ``xreq_credit_normal_i``, logic, 25, 65
   ``rz_xbar``, ``cu_req_credit_reserved_o``, flop, ``rz_l1``, ``xreq_credit_reserved_i``, logic, 25, 65
   ``rz_xbar``, ``cu_rsp_valid_o``, flop, ``rz_l1``, ``xrsp_valid_i``, logic, 25, 65
   ``rz_xbar``, ``cu_rsp_o``, flop, ``rz_l1``, ``xrsp_i``, logic, 25, 65
   ``rz_xbar``, ``bank_req_valid_o``, flop, ``rz_l2_bank``, ``xreq_valid_i``, logic, 25, 65
   ``rz_xbar``, ``bank_req_o``, flop, ``rz_l2_bank``, ``xreq_i``, logic, 25, 65
   ``rz_xbar``, ``bank_req_lane_o``, flop, ``rz_l2_bank``, ``xreq_lane_i``, logic, 25, 65
   ``rz_xbar``, ``bank_rsp_credit_normal_o``, flop, ``rz_l2_bank``, ``xrsp_credit_normal_i``, through, 25, 65
   ``rz_xbar``, ``bank_rsp_credit_reserved_o``, flop, ``rz_l2_bank``, ``xrsp_credit_reserved_i``, through, 25, 65
   ``rz_l2_bank``, ``xreq_ready_o``, logic, ``rz_xbar``, ``bank_req_ready_i``, logic, 45, 45
   ``rz_l2_bank``, ``xreq_done_valid_o``, logic, ``rz_xbar``, ``bank_done_valid_i``, logic, 45, 45
   ``rz_l2_bank``, ``xreq_done_cu_o``, flop, ``rz_xbar``, ``bank_done_cu_i``, logic, 25, 65
   ``rz_l2_bank``, ``xreq_done_lane_o``, flop, ``rz_xbar``, ``bank_done_lane_i``, logic, 25, 65
   ``rz_l2_bank``, ``xreq_done_retry_o``, flop, ``rz_xbar``, ``bank_done_retry_i``, logic, 25, 65
   ``rz_l2_bank``, ``xrsp_valid_o``, through, ``rz_xbar``, ``bank_rsp_valid_i``, logic, 60, 30
   ``rz_l2_bank``, ``xrsp_o``, through, ``rz_xbar``, ``bank_rsp_i``, flop, 65, 25
   ``rz_l2_bank``, ``xrsp_cu_o``, through, ``rz_xbar``, ``bank_rsp_cu_i``, logic, 60, 30
   ``rz_l2_bank``, ``xrsp_lane_o``, through, ``rz_xbar``, ``bank_rsp_lane_i``, logic, 60, 30
   ``rz_l2_bank``, ``mem_rd_valid_o``, logic, ``rz_mem_port``, ``rd_valid_i``, through, 30, 60
   ``rz_l2_bank``, ``mem_rd_o``, logic, ``rz_mem_port``, ``rd_i``, logic, 45, 45
   ``rz_l2_bank``, ``mem_wb_valid_o``, logic, ``rz_mem_port``, ``wb_valid_i``, through, 30, 60
   ``rz_l2_bank``, ``mem_wb_o``, logic, ``rz_mem_port``, ``wb_i``, logic, 45, 45
   ``rz_l2_bank``, ``mem_drain_req_o``, logic, ``rz_mem_port``, ``drain_req_i``, logic, 45, 45
   ``rz_mem_port``, ``rd_ready_o``, through, ``rz_l2_bank``, ``mem_rd_ready_i``, logic, 60, 30
   ``rz_mem_port``, ``fill_valid_o``, logic, ``rz_l2_bank``, ``mem_fill_valid_i``, logic, 45, 45
   ``rz_mem_port``, ``fill_o``, flop, ``rz_l2_bank``, ``mem_fill_i``, flop, 45, 45
   ``rz_mem_port``, ``wb_ready_o``, through, ``rz_l2_bank``, ``mem_wb_ready_i``, logic, 60, 30
   ``rz_mem_port``, ``drain_done_o``, flop, ``rz_l2_bank``, ``mem_drain_done_i``, logic, 25, 65
   ``rz_l2_bank``, ``err_valid_o``, logic, ``rz_ctrl``, ``bank_err_valid_i``, logic, 45, 45
   ``rz_l2_bank``, ``err_addr_o``, flop, ``rz_ctrl``, ``bank_err_addr_i``, logic, 25, 65
   ``rz_l2_bank``, ``err_cu_o``, flop, ``rz_ctrl``, ``bank_err_cu_i``, logic, 25, 65
   ``rz_l2_bank``, ``maint_done_o``, flop, ``rz_ctrl``, ``bank_maint_done_i``, logic, 25, 65
   ``rz_l2_bank``, ``event_promotion_o``, logic, ``rz_ctrl``, ``event_promotion_i``, flop, 65, 25
   ``rz_l2_bank``, ``event_drain_cmd_o``, through, ``rz_ctrl``, ``event_drain_cmd_i``, flop, 65, 25
   ``rz_l2_bank``, ``event_evict_pending_o``, logic, ``rz_ctrl``, ``event_evict_pending_i``, flop, 65, 25
   ``rz_ctrl``, ``bank_maint_req_o``, flop, ``rz_l2_bank``, ``maint_req_i``, logic, 25, 65
   ``rz_ctrl``, ``bank_maint_invalidate_o``, flop, ``rz_l2_bank``, ``maint_invalidate_i``, flop, 45, 45
   ``rz_mem_port``, ``rd_err_valid_o``, flop, ``rz_ctrl``, ``port_rd_err_valid_i``, logic, 25, 65
   ``rz_mem_port``, ``rd_err_addr_o``, flop, ``rz_ctrl``, ``port_rd_err_addr_i``, logic, 25, 65
   ``rz_mem_port``, ``wr_err_valid_o``, flop, ``rz_ctrl``, ``port_wr_err_valid_i``, logic, 25, 65
   ``rz_mem_port``, ``wr_err_addr_o``, flop, ``rz_ctrl``, ``port_wr_err_addr_i``, logic, 25, 65
   ``rz_ctrl``, ``cfg_wcb_high_water_o``, logic, ``rz_l1``, ``cfg_wcb_high_water_i``, logic, 45, 45
   ``rz_ctrl``, ``cfg_wcb_age_limit_o``, flop, ``rz_l1``, ``cfg_wcb_age_limit_i``, logic, 25, 65
   ``rz_ctrl``, ``l1_flush_req_o``, flop, ``rz_l1``, ``flush_req_i``, logic, 25, 65
   ``rz_ctrl``, ``l1_inval_req_o``, logic, ``rz_l1``, ``inval_req_i``, logic, 45, 45
   ``rz_l1``, ``flush_done_o``, flop, ``rz_ctrl``, ``l1_flush_done_i``, logic, 25, 65

Results
-------

The figures below come from ``make synth``, which prints them with
``syn/report.sh`` from the reports in ``build/syn/<unit>``, except where the
notes under the table say otherwise. The slack as
placed is the worst setup slack with the placement's wires before buffering
and sizing, where single gates still drive hundreds of loads. The worst
setup slack and the total negative slack are those after ``repair_timing``.
The peak memory is that of the largest single Yosys or OpenROAD run, and the
time is the wall-clock time of the unit on the shared machine, less any wait
for the lock. The machine's load average was between 10 and 30 on 8 cores
while these ran.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - RAM black boxes
     - Area without RAMs (um2)
     - Slack as placed (ps)
     - Worst setup slack (ps)
     - Total negative slack (ps)
     - Failing endpoints
     - Peak memory (GB)
     - Time (min)
     - Worst path
   * - ``rz_ctrl``
     - 3,977
     - 0
     - 423
     - -2,031.5
     - -6.4
     - -26.0
     - 7
     - 0.2
     - 1
     - ``bank_err_valid_i[7]`` to ``capture_addr_q_$_DFFE_PN0P__Q_16/D``
   * - ``rz_mem_port``
     - 40,444
     - 3
     - 5,624
     - -6,984.0
     - -79.5
     - -1,112.4
     - 41
     - 0.6
     - 2
     - ``wb_valid_i[0]`` to ``wb_ready_o[1]``
   * - ``rz_l1``
     - 212,217
     - 2
     - 28,494
     - -201,438.4
     - -2,868.8
     - -29,523,376.0
     - 37,556
     - 3.4
     - 44
     - ``cfg_wcb_age_limit_i[1]`` to ``u_issue/g_queue[3].u_normal/storage_q[12]``
   * - ``rz_l2_bank``
     - 365,302
     - 18
     - 47,059
     - -105,762.8
     - -2,834.4
     - -45,298,900.0
     - 34,872
     - 5.1
     - 25
     - ``u_rsp_queue/valid_q`` to ``xreq_ready_o``
   * - ``rz_xbar``
     - not finished
     -
     -
     -
     -
     -
     -
     -
     -
     -

``rz_l1`` does not fit its 50 minutes in ``make synth`` under this load.
Yosys took 37 of them, nearly all in the write-combining buffer
(``rz_l1_wcb``, 3.4 GB), which took 18 minutes in another run on the same
machine under a lighter load. That left 13 minutes for OpenROAD, so we
stopped the run there and ran the OpenROAD step by hand on the same
netlists with the same steps. Its ``repair_timing`` had made no
progress past its first report after 15 minutes and was stopped, so the row
above comes from a second run by hand that stops after ``repair_design``
(7.5 minutes, 1.7 GB). Its time is the Yosys wall time plus that run. The
L1 misses 2.5 ns by nearly 3 ns with wires counted, against 1.1 ps in the
earlier flow without wires. Its worst path between flops, from the WCB
state (``u_wcb/state_q``) to an issue queue's storage, misses by 1,911 ps.

``rz_l2_bank`` is timed whole, with its glue and the paths between its
parts. Its data array (``rz_l2_data``) took 5.1 GB in Yosys, so it ran
under the lock, and the unit waited 18 minutes for it. The row gives the
figures after ``repair_design`` from the report's ``sized`` section (2.6 GB
in OpenROAD). ``repair_timing`` had made no progress past its first report
after 10 minutes, and we stopped it so that the lock was free for other
runs. The time is up to the sized report. The worst path runs from the
response queue's valid flags through the tag stage to the bank's request
ready, across two parts, a path that no earlier run could see.

``rz_xbar`` is not timed whole. We ran ``syn/synth.sh`` on it once, after
the crosspoint buffers were cut down to the fields they carry and to one
normal-lane entry, with OpenROAD capped at 4 GB and without the lock. Yosys
synthesized it in 4.3 minutes as 8 bank columns of 100,619 cells, 16 CU rows
of 21,710 cells and 5,441 cells of glue. OpenROAD, capped at 4 GB, linked
the 1,157,729 instances, set up the floorplan and placed the 28,794 pins in
18.6 minutes, and was stopped at 4.2 GB while it buffered the ports. A run
capped at 14 GB was not made, because the machine's lock for large runs was
busy with other runs, the bank's among them, and because at the rate measured
on the memory port (about 4 ms per cell under this load) the global
placement alone would take about 80 minutes, over the 50-minute limit. So
the crossbar's network-level decode, arbiters and credit counters, and every
path through it, are not checked. The crossbar as it was before the cut
(about 2.4 million cells) was not run with this flow.

Paths between units
-------------------

The timing report of each unit ends with the worst path through every port
group (lines starting with ``port``). A negative slack there means that the
unit's side of a path between units does not fit its share of the cycle.
These port groups miss their budget. The L1's and the bank's figures are
after ``repair_design`` only, so ``repair_timing`` would close part of them,
but not most of them.

.. list-table::
   :header-rows: 1

   * - Unit
     - Port group
     - Classes
     - Slack (ps)
     - Worst path
     - Fix
   * - ``rz_l1``
     - ``xreq_o``
     - logic, facing flop
     - -829.4
     - ``u_issue/out_miss_q`` to ``xreq_o[7]``
     - The request flit is read through the issue stage's registered pick
       and goes straight to the crossbar's crosspoint buffers. The read
       through the WCB lines and miss entries needs more than its 65%, so
       the flit itself must be registered in the L1 (``rz_l1_issue``).
   * - ``rz_l1``
     - ``xrsp_i``, ``xrsp_valid_i``
     - logic, facing flop
     - -1,983.9
     - ``xrsp_i[516]`` to ``u_array/g_tag[2].u_tag_ram/memory_q[32]``
     - A response reaches the write of the flop-based tag RAM in one cycle.
       It needs a register on the L1 side, because the crossbar already
       drives it from a flop.
   * - ``rz_l1``
     - ``cu_req_i``, ``cu_req_valid_i``
     - through, facing flop
     - -1,535.2
     - ``cu_req_i[761]`` to ``u_array/g_tag[2].u_tag_ram/memory_q[32]``
     - The same tag RAM write, from a CU request. The fix is inside the L1
       (the tag RAM's write path), not at the port.
   * - ``rz_l1``
     - ``xreq_credit_normal_i``, ``xreq_credit_reserved_i``
     - logic, facing flop
     - -1,234.5
     - ``xreq_credit_reserved_i[0]`` to ``u_miss/sent_q``
     - A credit reaches the miss table's sent flags through the issue
       stage's pick in one cycle. Registering the credits in the L1 costs
       one cycle of credit return.
   * - ``rz_l1``
     - ``cfg_wcb_age_limit_i``, ``cfg_wcb_high_water_i``
     - logic, facing flop and logic
     - -2,868.8
     - ``cfg_wcb_age_limit_i[1]`` to ``u_issue/g_queue[3].u_normal/storage_q[12]``
     - The age compare of every WCB line feeds the drain pick and the push
       into an issue queue in the same cycle, the same logic as the L1's
       worst path between flops. Registering the aged flags in
       ``rz_l1_wcb`` removes the configuration ports from it.
   * - ``rz_l1``
     - ``cu_req_ready_o``
     - through, facing flop
     - -238.5
     - ``u_miss/state_q`` to ``cu_req_ready_o``
     - The ready is decoded from the miss table's state. It must come from
       a flop.
   * - ``rz_l2_bank``
     - ``xreq_ready_o``
     - logic, facing logic
     - -2,834.4
     - ``u_rsp_queue/valid_q`` to ``xreq_ready_o``
     - The request ready is worked out from the response queue's and the
       pipeline's state in the cycle it is sent. It must come from a flop,
       for example a ready that is asserted only while the bank is sure to
       take one more request.
   * - ``rz_l2_bank``
     - ``xrsp_credit_normal_i`` to ``xrsp_o``, ``xrsp_cu_o``
     - through, facing flop and logic
     - -1,789.0
     - ``xrsp_credit_normal_i[13]`` to ``xrsp_o[10]``
     - A credit selects the response queue's head and the drain command in
       the same cycle as the crossbar's send decode. The response flit, CU
       and valid must be registered in the bank, which makes the bank side
       of this channel a flop.
   * - ``rz_l2_bank``
     - ``mem_rd_valid_o``, ``mem_rd_o``
     - logic, facing through and logic
     - -2,121.7
     - ``u_mshr/u_rd_fifo/read_ptr_q`` to ``mem_rd_valid_o``
     - The MSHR's read FIFO is read through its pointer straight to the
       memory port, whose arbiter answers in the same cycle. The FIFO's
       head must be registered.
   * - ``rz_l2_bank``
     - ``event_promotion_o``, ``event_evict_pending_o``
     - logic, facing flop
     - -1,561.2
     - ``u_tags/lookup_sub_q`` to ``event_evict_pending_o``
     - The events are decoded from the tag lookup in the same cycle. They
       only feed counters, so they can be registered in the bank.
   * - ``rz_l2_bank``
     - ``mem_wb_o``, ``mem_wb_valid_o``, ``event_drain_cmd_o``
     - logic or through
     - -254.6
     - ``xrsp_credit_reserved_i[1]`` to ``event_drain_cmd_o``
     - Smaller misses of the same kind, which the fixes above for the
       response channel and a registered write-back head remove.
   * - ``rz_l2_bank``
     - ``rst_ni``
     - flop, facing flop
     - -23.1
     - ``rst_ni`` to ``u_detector/table_q``
     - The reset's recovery check across the placed bank. A reset tree
       built with the clock tree, or one more synchronizer stage per bank,
       covers it.
   * - ``rz_mem_port``
     - ``wb_valid_i`` to ``wb_ready_o``
     - through, facing logic
     - -79.5
     - ``wb_valid_i[0]`` to ``wb_ready_o[1]``
     - The write-back queue's ready is its round-robin grant of the two
       banks' valids (``rz_mem_wbq``), and the grant also drives the queue's
       write enables, which adds buffering to the path. The grant must come
       from flops, for example a registered offer to the bank whose turn it
       is, so that no path runs through the port.
   * - ``rz_ctrl``
     - ``bank_err_valid_i``
     - logic, facing logic
     - -6.4
     - ``bank_err_valid_i[7]`` to ``capture_addr_q``
     - The eight banks' and four ports' error valids pick the captured
       address and CU through about 20 gates and buffers. Registering the
       error inputs in ``rz_ctrl`` before the pick costs one cycle of
       capture latency.
   * - ``rz_ctrl``
     - ``apb_req_i``
     - through, facing flop
     - -5.1
     - ``apb_req_i[48]`` to ``event_count_q``
     - A write that clears an event counter decodes the address and feeds
       the clear into the counter's 32-bit add in the same cycle. Decoding
       the address in the APB setup phase, a cycle before the write takes
       effect, removes the decode from the path.

The read handshake of the memory port (``rd_valid_i`` to ``rd_ready_o``) has
the same shape as the write-back one and meets its 20% by 84.6 ps.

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
   they are taken at the pick. This is why the L1's request flit is a logic
   port in the budget.

Outstanding-write table (``rz_mem_owt``)
   The lowest free slot of the 128-entry table was found with a loop, which
   maps to a chain of about 64 gates. The search is now a balanced tree of
   seven levels.

Open items
----------

The crossbar is not timed whole (see above). Its ports' budgets are in
``syn/budget.tcl`` all the same, so the units on the other side of it are
checked against their shares. The bank and the L1 have figures after
``repair_design`` only.

Hold is not checked. The clock is ideal, only the slow corner is read, and
the hold figure in each report is for reference.

The wire between two units is only a tenth of the cycle in the budget. No
run places two units together, so a long wire between them is not measured.

``repair_timing`` repairs only the worst paths, so the total negative slack
and the count of failing endpoints are larger than a full repair would leave.

The port classes were found in the elaborated design and read in the RTL for
the L1's request flit, the memory port's handshakes and the bank's response
channel. ``rz_budget_apply`` finds a port that is missing from the table, but
not a port whose class has changed, so the table must be kept up to date with
the RTL.

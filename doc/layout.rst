Layout and netlist simulation
=============================

We take single units through the stock OpenROAD flow on ASAP7, from RTL to a
routed and filled layout, at 400 MHz (a 2.5 ns clock). Each run is timed for
setup and for hold at both the slow corner (WC: SS, 0.63 V, 100 C) and the
fast corner (BC: FF, 0.77 V, 25 C), with parasitics extracted from the routed
wires. A run passes when every net is routed, the detailed router leaves no
DRC violation, and none of the four slacks (setup and hold at WC and at BC)
is negative.

Flow
----

``make pnr`` runs the flow in ``$FLOW_HOME`` up to ``finish`` once for each
run in ``PNR_RUNS`` (by default every run of the plan below), several at a
time, and then prints one line per run and fails if any run misses a
criterion. Each run takes one of make's job slots, and a run that fails
does not stop the others. The runs are listed longest first, so that the
long ones overlap instead of trailing at the end.

Every run is put under ``syn/memcap.sh``, which stops it when its
processes together go over the run's cap. The cap is ``PNR_MEM`` GB (7 by
default). Detailed routing needs the most memory of any step, and its need
grows with the routed wire, so a run that routes a lot of wire gets a cap
of its own (``PNR_MEM_<run>``, 14 GB for the runs listed in
``syn/pnr.mk``). Such a run holds ``build/pnr/big.lock`` while it runs, so
that two of them never run at once. ``PNR_JOBS``, the number of runs at
once, is by default one big run plus one more per ``PNR_MEM`` GB left of
the memory available when make starts, and at most one run per
``PNR_CORES`` cores. On an idle machine of 8 cores and 24 GiB that is two.

``make pnr-<run>`` takes one run through the flow, and ``make pnr-report``
prints the lines of finished runs. A run starts by deleting its folder, so
a step that fails can never leave the figures of an earlier run behind for
the report to read. Every run is driven by the same two files:

- ``syn/pnr/config.mk`` sets the platform, the slang front end with
  ``SYNTH_ARGS = -noabc``, both corners (``CORNER = WC`` for synthesis,
  ``CORNERS = WC BC`` for timing), ``MACRO_PLACE_HALO = 2 2``, an empty
  ``ADDER_MAP_FILE`` and a 2,500 ps target for ABC. The unit, its top-level
  parameters, the utilization and the RAM macros come from make variables
  set by ``syn/pnr.mk``.
- ``syn/pnr/constraint.sdc`` sets the clock on ``clk_i`` (a virtual clock for
  a unit without one) and the port budget.

The sources are the files of ``rtl/rz_scc.f``, listed by
``syn/pnr/sources.sh``, and the run's wrapper if it has one. Nothing of the
flow is copied into the tree, and each run works in ``build/pnr/<run>``, with
the flow's output in ``flow.log``.

A run is configured with make variables named after it:

.. list-table::
   :header-rows: 1

   * - Variable
     - Default
     - Meaning
   * - ``PNR_UNIT_<run>``
     - the run name
     - top module
   * - ``PNR_PARAMS_<run>``
     - none
     - top-level parameters as name and value pairs
   * - ``PNR_SOURCES_<run>``
     - none
     - wrapper files on top of ``rtl/rz_scc.f``
   * - ``PNR_BUDGET_<run>``
     - the top module
     - entry of ``syn/budget.tcl`` that gives the port budget
   * - ``PNR_UTILIZATION_<run>``
     - 40
     - core utilization in percent
   * - ``PNR_DENSITY_<run>``
     - 0.60
     - global placement density
   * - ``PNR_HIERARCHICAL_<run>``
     - 0
     - ``SYNTH_HIERARCHICAL`` of the flow
   * - ``PNR_DONT_BUFFER_PORTS_<run>``
     - 0
     - ``DONT_BUFFER_PORTS`` of the flow
   * - ``PNR_PINS_H_<run>``, ``PNR_PINS_V_<run>``
     - M4, M5
     - layers of the horizontal and vertical pins
   * - ``PNR_ROUTE_CORES_<run>``
     - ``PNR_CORES``
     - threads of detailed routing and the steps after it
   * - ``PNR_REPAIR_ITERATIONS_<run>``
     - none
     - cap on the iterations of each timing repair after CTS
   * - ``PNR_MEM_<run>``
     - ``PNR_MEM``
     - memory cap of the run in GB, taken under the big-run lock if set
   * - ``PNR_CORES``
     - 2
     - threads of each flow step
   * - ``PNR_MEM``
     - 7
     - memory cap of a run in GB
   * - ``PNR_JOBS``
     - from ``nproc`` and ``MemAvailable``
     - runs at once in ``make pnr``
   * - ``PNR_WRAP``
     - the run's memory cap
     - command put in front of each flow run, in place of the cap

The flow places the pins on M4 and M5 at least two tracks apart, about ten
pins per um of die edge, and sizes the die from the utilization. Many parts
of the L1 and the bank have thousands of port bits (``rz_l1_issue`` has
16,727), so their utilization is set low enough for the die edge to hold
their pins with a fifth to spare. A die must also hold its tallest RAM
macro with its halo.

A die sized for its pins is large and sparse, and its wires are long. In
our runs the detailed router took more memory than any other step, and
more the longer the wire that global routing left it (see Results). For
example, ``rz_xbar_rsp_cu`` at 17% utilization had 290 mm of wire and went over
7 GB early in the router's first iteration, with three threads and again
with one. With its pins on four layers (M4 and M6 horizontal, M5 and M7
vertical) the same edge holds twice the pins, so the die can have about a
third of the area. A run is made in two parts, up to global routing and
then on to ``finish``, so that the router can have fewer threads than the
steps before it. The L1's response part went over 7 GB in the router with
three threads and peaked at 5.8 GB with one, in a run resumed at the
router in a copy of this tree.

RAM macros
----------

A RAM wrapper (``rz_ram_sp``, ``rz_ram_1r1w``) of more than 4,096 bits is laid
out as a macro, as in ``make synth``, and smaller ones are mapped to flops.
Before the flow starts, ``syn/pnr/rams.py`` elaborates the run's top in Yosys
with the flow's own slang options, finds every wrapper instance over 4,096
bits and writes a LEF and a Liberty view for each size into
``build/pnr/<run>/rams``, with ``rams.txt`` naming the macro of each
instance. ``syn/pnr/rams.tcl`` runs in the flow's Yosys step after
elaboration (``SYNTH_CANONICALIZE_TCL``) and swaps each such instance for its
macro. The flow's ``SYNTH_BLACKBOXES`` does not serve here, because it names
a source module and so would take every size of a wrapper, the small ones
included.

The views follow the ASAP7 fakeram of the platform (FakeRAM 2.0):

- The pins keep the wrapper's names and sit on M4 at the left edge, two
  tracks apart or more, with the read data first. VDD and VSS are M4
  stripes across the macro, which the platform's macro grid joins to M5, and
  M1 to M4 are blocked.
- The area is 0.043 um² per bit, as in the platform's fakeram macros. The
  height is the larger of what the pins need and the square root of the
  area, in steps of 1.4 um, and the width follows from the area, in steps of
  0.19 um and at least 5.7 um, so a macro always spans one pair of M5 power
  stripes.
- Every input has a setup and a hold time of 50 ps to ``clk_i``, read data
  appears 218 ps after the clock edge, and input pins load 5 fF, as in the
  fakeram's Liberty files. The same view serves both corners.

The platform's ``fakeram7_256x256`` has the size of the bank's data RAMs but
other pin names, so it is not used. The sizes in the design are:

.. list-table::
   :header-rows: 1

   * - Macro
     - Used in
     - Size (um)
   * - ``rz_ram_1r1w_32x512``
     - ``rz_l1_fill``
     - 7.03 x 100.8
   * - ``rz_ram_sp_256x512``
     - ``rz_l1_array``
     - 56.05 x 100.8
   * - ``rz_ram_1r1w_128x34``
     - ``rz_mem_port`` (2)
     - 13.49 x 14.0
   * - ``rz_ram_1r1w_16x576``
     - ``rz_mem_port``
     - 5.70 x 112.0
   * - ``rz_ram_sp_16x400``
     - ``rz_l2_tags`` (4)
     - 5.70 x 78.4
   * - ``rz_ram_sp_16x1024``
     - ``rz_l2_tags`` (4)
     - 5.70 x 197.4
   * - ``rz_ram_1r1w_256x641``
     - ``rz_l2_mshr``
     - 56.05 x 126.0
   * - ``rz_ram_1r1w_64x512``
     - ``rz_l2_data``
     - 14.06 x 100.8
   * - ``rz_ram_1r1w_64x256``
     - ``rz_l2_data`` (2)
     - 13.68 x 51.8
   * - ``rz_ram_sp_256x256``
     - ``rz_l2_data`` (8)
     - 53.01 x 53.2

A macro of a wide RAM is tall and narrow, because all its pins are on one
edge. The wrappers have no write mask, like the fakeram, and the views carry
no power figures.

Port budget
-----------

Every data port gets separate minimum and maximum delays against the clock.
A unit that has an entry in ``syn/budget.tcl`` (``rz_ctrl``, ``rz_mem_port``,
``rz_l1``, ``rz_l2_bank``, ``rz_xbar`` and the crossbar's parts) takes the
budget that synthesis uses, through ``rz_budget_apply``: the far side's share
of the cycle as the maximum delay, 30 ps as the minimum input delay and 0 ps
as the minimum output delay. A wrapper at a reduced size keeps the port
names of its unit and takes the unit's entry (``PNR_BUDGET_<run>``).

The bank's and the L1's parts and the detector slice have no entry there,
so ``syn/pnr/constraint.sdc`` gives them a rule of its own until they get
one. The maximum input and output delays are 30% of the cycle (750 ps),
which leaves 40% of the cycle for a path straight from an input to an
output. For hold, an input changes no sooner than 100 ps after the edge
(minimum input delay 100 ps) and an output must hold 50 ps past it (minimum
output delay -50 ps).

Setup sees 40 ps of clock uncertainty for jitter. Once the clock tree is
built its skew is in the timing, so no skew margin is added. Inputs are
driven by a ``BUFx2`` and outputs carry 2 fF.

The budget assumes that a far flop sees its clock edge when ours do. Before
the clock tree is built the clock is ideal and the port delays are taken
from the clock port. After CTS, the clock reaches the sinks about a hundred
picoseconds or more later (136 to 147 ps at WC in ``rz_l1_fill``), and an
input timed from the clock port would come early by that much and need
hold buffers to match. So ``syn/pnr/repair.tcl``, which the flow sources
before CTS and before global routing, sets every port delay again from the
clock pin of the sink (a flop or a RAM) that the tree reaches first
(``-reference_pin``), just before the flow repairs timing. The arrival at
that pin is taken in each corner. The delays and the rule
are those above, and only their reference moves. ``syn/pnr/ports.tcl`` sets
them both times.

Run plan
--------

Every module of the design goes through the flow at least once, in runs of
at most about 60,000 cells, because a run of 60,000 cells takes about 18 GB
here. A unit is laid out whole where it fits, at a reduced size where its
configuration allows one, and otherwise by its parts at the default size.
The L1 (210,000 cells) and the bank (345,000) are per CU and per bank and do
not shrink with the configuration, so they go by parts. The expected cells
are Yosys's from ``make synth`` (see Synthesis and timing), without the
RAMs.

.. list-table::
   :header-rows: 1

   * - Run
     - Size
     - Cells expected
     - Why
   * - ``rz_ctrl``
     - default
     - 4,079
     - the control block whole
   * - ``rz_l2_walk_turn``
     - default
     - 644
     - part of the bank
   * - ``rz_l1_drain``, ``rz_l1_sequencer``
     - default
     - 121, 317
     - parts of the L1
   * - ``rz_l2_rsp_port``, ``rz_l2_walk``
     - default
     - 2,170, 4,097
     - parts of the bank
   * - ``rz_reset_sync``
     - default
     - 4 flops
     - the top level's reset synchronizer, with the control block's reset
   * - ``rz_l1_fill``
     - default
     - 1,746 and one macro
     - part of the L1, and the first run with a RAM macro
   * - ``rz_xbar_2x1``
     - 2 CUs, 1 bank
     - about 23,000
     - the crossbar whole (``rz_xbar``, both networks, a bank column and
       the CU rows) at the smallest shipped build. It is 1.5 million cells
       at 16x8, and 4x2 would be about 90,000. The count is scaled from the
       crosspoints of the 16x8 parts.
   * - ``rz_mem_port``
     - default
     - 47,972 and three macros
     - the memory port whole
   * - ``rz_l2_decide``, ``rz_l2_req_input``
     - default
     - 5,049, 7,729
     - parts of the bank
   * - ``rz_l1_respond``
     - default
     - 5,479
     - part of the L1
   * - ``rz_scope_detector_4x2x64``
     - 4 CUs, 2 banks, 64 entries, 2 sync slots
     - about 13,000
     - the detector slice, 84,419 cells at the default size. The parked
       responses scale with the CUs and sync slots, so 64 entries alone
       would still leave about 69,000 cells. 4x2x64x2 is a build of the
       detector's testbench. The count is scaled from Yosys's coarse cells
       (9,763) by the ratio of mapped to coarse cells at the default size.
   * - ``rz_l2_row_stage``, ``rz_l2_tag_stage``, ``rz_l2_wb_queue``,
       ``rz_l2_exec_stage``
     - default
     - 9,858, 10,500, 13,505, 19,314
     - parts of the bank
   * - ``rz_xbar_rsp_cu``
     - default
     - 21,766
     - a CU row at 8 banks, the crossbar part at its real size
   * - ``rz_l1_front``
     - default
     - 17,106
     - part of the L1
   * - ``rz_l2_rsp_queue``
     - default
     - 34,884
     - part of the bank
   * - ``rz_l1_array``, ``rz_l1_wcb``
     - default
     - 38,907 and one macro, 43,585
     - parts of the L1
   * - ``rz_l2_tags``, ``rz_l2_mshr``
     - default
     - 46,623 and eight macros, 48,088 and one macro
     - parts of the bank
   * - ``rz_l1_miss``
     - default
     - 49,656
     - part of the L1
   * - ``rz_l2_data``
     - default
     - 51,181 and eleven macros
     - part of the bank
   * - ``rz_l1_issue``
     - default
     - 52,400
     - part of the L1

``PNR_RUNS`` lists the same runs longest first (see Flow). The
common modules (``rz_fifo``, ``rz_rr_arb``, ``rz_plru_tree``, the RAM
wrappers) and the sub-modules (``rz_l2_retire``, ``rz_l2_atomic``,
``rz_det_promo``, ``rz_xbar_xpoint``) are laid out inside these runs.

Three modules are glue around parts and are not in the plan: ``rz_l1``
(815 cells), ``rz_l2_bank`` (6,819) and ``rz_scc``. The glue of ``rz_scc``
is the reset synchronizer, which has its own run, and the gates that hold
the readies low until reset ends. We have not laid out the glue of the L1
or the bank. A run of it would take the parts as black boxes, and their
views need timing at the parts' ports. The 30% rule of the parts' own runs
cannot serve, because it lets a part's output arrive as late as 70% of the
cycle while the next part expects its input by 30%, so every wire between
two parts with logic at both ends would fail by construction. The views
would have to come either from a port budget for the parts in
``syn/budget.tcl``, as ``syn/abstract.tcl`` uses for the crossbar's parts
in ``make synth``, or from timing models written from the parts' own routed
layouts. Neither exists yet, and the floorplan would have to place a dozen
black boxes with thousands of pins each. A run of the bank's front end
(tag stage, decision and row stage with the bank's flops around them) would
time the decision between real flops, but it needs a wrapper that copies
those flops out of ``rz_l2_bank``, and we have not tried it.
The crossbar's bank column at 16 CUs (140,827
cells) and the detector slice at 256 entries are too large for one run and
are laid out only at the reduced sizes above.

Results
-------

After the flow, ``syn/pnr/signoff.tcl`` loads the final database and its
extracted parasitics and writes the worst setup and hold slack at each
corner and the number of signal nets with two or more pins and no wire to
``signoff.rpt``. ``syn/pnr_report.py`` reads that file, the flow's final
metrics (``6_report.json``), the detailed router's violation report
(``5_route_drc.rpt``) and the step logs, whose wall times it adds up and
whose largest peak memory it gives, into one line per run. A missing
report, a missing figure or a line it cannot parse fails the run.

Every figure below is a line of ``syn/pnr_report.py`` from the run's own
copy of the tree, printed by ``make pnr-report PNR_RUNS=<run>`` or at the
end of ``make pnr``. The runs were made on a machine shared with synthesis,
test builds and the other layout runs (load averages of 15 to 40 on 8
cores), so the times say little about the flow itself. Unless the table
says otherwise, a run used ``PNR_CORES=3`` under a 7 GB cap
(``PNR_WRAP="syn/memcap.sh 7"``), with at most two of our runs at a time.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
     - Made with
   * - ``rz_l2_rsp_port``
     - pass
     - ``make pnr PNR_CORES=2`` under a 10 GB cap, on the RTL before the
       crossbar column's registered picks (which do not touch it)
   * - ``rz_l2_walk``
     - pass
     - the same run as ``rz_l2_rsp_port``
   * - ``rz_l2_decide``
     - fails setup at WC by 337.2 ps, a path from an input to an output
       (see below)
     - ``make pnr-rz_l2_decide``
   * - ``rz_l2_wb_queue``
     - pass
     - ``make pnr PNR_RUNS=rz_l2_wb_queue``
   * - ``rz_reset_sync``
     - pass, the first run made up to global routing and then on to
       ``finish``, with the same figures as before
     - ``make pnr PNR_RUNS=rz_reset_sync``
   * - ``rz_scope_detector_4x2x64``
     - pass, on the slice before its table write moved to M, and not run
       again since
     - ``make pnr PNR_RUNS=rz_scope_detector_4x2x64``
   * - ``rz_l2_tag_stage``
     - pass, with its 4,765 pins on four layers at 20% utilization
     - ``make pnr PNR_RUNS=rz_l2_tag_stage``
   * - ``rz_l2_row_stage``
     - pass. The run was stopped at the 7 GB cap in detailed routing, and
       its router was then taken on from the saved global route with three
       threads under a 9 GB cap
     - ``make pnr PNR_RUNS=rz_l2_row_stage``, then the flow's ``finish``
       and the sign-off step in the same run folder
   * - ``rz_l1_fill``
     - pass
     - the same run as ``rz_l2_rsp_port``, without port buffers
   * - ``rz_l1_respond``
     - pass
     - ``make pnr-rz_l1_respond`` in a copy of this tree

.. code-block:: text

   rz_l2_rsp_port: cells 4380 area 533.6 um2 utilization 25.3% WC setup 324.6 hold 77.7 BC setup 675.8 hold 11.4 ps drc 0 unrouted 0 time 35 min peak 2.2 GB PASS
   rz_l2_walk: cells 6178 area 685.4 um2 utilization 26.6% WC setup 816.5 hold 77.6 BC setup 893.5 hold 11.1 ps drc 0 unrouted 0 time 17 min peak 2.8 GB PASS
   rz_l2_decide: cells 9260 area 819.8 um2 utilization 16.1% WC setup -337.2 hold 57.0 BC setup 320.8 hold 53.4 ps drc 0 unrouted 0 time 54 min peak 2.4 GB FAIL WC setup
   rz_l2_wb_queue: cells 16309 area 2283.0 um2 utilization 43.2% WC setup 906.3 hold 82.6 BC setup 1328.0 hold 15.4 ps drc 0 unrouted 0 time 41 min peak 6.0 GB PASS
   rz_scope_detector_4x2x64: cells 19044 area 2481.1 um2 utilization 41.8% WC setup 627.9 hold 56.6 BC setup 823.8 hold 14.7 ps drc 0 unrouted 0 time 62 min peak 6.1 GB PASS
   rz_l2_tag_stage: cells 16327 area 1884.8 um2 utilization 24.7% WC setup 265.4 hold 67.2 BC setup 642.4 hold 8.3 ps drc 0 unrouted 0 time 69 min peak 6.3 GB PASS
   rz_reset_sync: cells 109 area 5.0 um2 utilization 3.1% WC setup 939.2 hold 21.3 BC setup 1019.0 hold 22.7 ps drc 0 unrouted 0 time 2 min peak 1.0 GB PASS
   rz_l2_row_stage: cells 16842 area 2040.7 um2 utilization 18.8% WC setup 847.3 hold 74.3 BC setup 1229.5 hold 10.4 ps drc 0 unrouted 0 time 41 min peak 7.7 GB PASS
   rz_l1_fill: cells 4465 area 1144.5 um2 utilization 7.6% WC setup 1188.2 hold 64.5 BC setup 1476.9 hold 15.7 ps drc 0 unrouted 0 time 39 min peak 1.9 GB PASS
   rz_l1_respond: cells 9517 area 937.1 um2 utilization 10.7% WC setup 326.1 hold 81.1 BC setup 628.3 hold 22.6 ps drc 0 unrouted 0 time 57 min peak 5.8 GB PASS

The decision part ``rz_l2_decide`` has no flop, and its worst path runs
from ``req_i[611]`` (an address bit of the request) through the tag
compare, the hit and way pick and the line-state logic to
``line_state_o[1]``. It has 26 cells, 8 of them buffers, and takes
1,294 ps from port to port, while the 30% rule leaves 960 ps. It missed by
72 ps already before placement, with no wires. The setup repair after CTS
stayed at about -317 ps from its 380th iteration to its 1,890th in a first
run, so the run now stops that repair after 300 iterations
(``PNR_REPAIR_ITERATIONS_rz_l2_decide``). The path is in the bank's RTL
and is listed in the known issues. It is the only miss so far that comes
from the RTL, and it
fails only because it runs from an input to an output through a part
without a flop.

These runs did not finish:

.. list-table::
   :header-rows: 1

   * - Run
     - What happened
   * - ``rz_xbar_rsp_cu``
     - Stopped at the 7 GB cap in detailed routing twice. At 17%
       utilization with its pins on M4 and M5 it went over early in the
       router's first iteration. On the current RTL, with its pins on four
       layers at 45%, it met timing after CTS (WC setup +834.8 ps) and went
       over at 70% of the first iteration. Its router, taken on from the
       saved global route with three threads under an 11 GB cap, went to
       8.5 GB and had 995 violations left in its third iteration when it
       was stopped for lack of time. It now has the 14 GB cap.
   * - ``rz_xbar_2x1``
     - On the RTL before the crossbar column's registered picks, with the
       power ports left out of the budget, it passed CTS (WC setup
       +385.1 ps) and global routing and was stopped at a 10 GB cap at 70%
       of the router's first iteration. It now has its pins on four layers
       at 50% utilization and the 14 GB cap, which have not been tried on
       any RTL.
   * - ``rz_mem_port``
     - Met timing after global routing (WC setup +206.5 ps) and was
       stopped at the 7 GB cap early in the router's first iteration. It
       now has the 14 GB cap, which has not been tried.

The detailed router's memory grew with the wire that global routing left
it:

.. list-table::
   :header-rows: 1

   * - Run
     - Wire after global routing
     - Router's memory
   * - ``rz_l1_fill``
     - 17 mm
     - 1.9 GB, finished
   * - ``rz_l2_rsp_port``
     - 22 mm
     - 2.2 GB, finished
   * - ``rz_l2_walk``
     - 31 mm
     - 2.6 GB, finished
   * - ``rz_l2_decide``
     - 77 mm
     - 2.4 GB, finished
   * - ``rz_l2_wb_queue``
     - 78 mm
     - 5.4 GB, finished
   * - ``rz_l1_respond``
     - 88 mm
     - 5.6 GB, finished
   * - ``rz_l2_tag_stage``, four pin layers
     - 120 mm
     - 6.3 GB, finished
   * - ``rz_l2_row_stage``, four pin layers
     - 161 mm
     - over 7 GB in the first iteration, and 7.7 GB, finished, under a
       9 GB cap
   * - ``rz_xbar_2x1``
     - 208 mm
     - 8.9 GB at 70% of the first iteration, then over 10 GB
   * - ``rz_xbar_rsp_cu``, four pin layers
     - 217 mm
     - 6.8 GB at 60% of the first iteration, then over 7 GB
   * - ``rz_xbar_rsp_cu``, two pin layers
     - 290 mm
     - 5.2 GB at 10% of the first iteration, then over 7 GB
   * - ``rz_mem_port``
     - 366 mm
     - 5.6 GB at 10% of the first iteration, then over 7 GB

The memory rises with the wire, but loosely, since ``rz_l2_wb_queue``
needed more than twice the memory of ``rz_l2_decide`` for the same wire. So
the 14 GB cap of the large runs is a guess from this table, not a
measurement. The bank's large parts
(``rz_l2_data``, ``rz_l2_mshr``, ``rz_l2_tags``, ``rz_l2_rsp_queue``)
and the execute stage carry that cap because they are larger than
``rz_mem_port`` and ``rz_l2_row_stage``.

The runs that passed before the changes above, and whose RTL and settings
have not changed since, were not run again. Their lines, with the port
delays taken from the clock tree, are:

.. code-block:: text

   rz_l2_walk_turn: cells 699 area 79.4 um2 utilization 46.3% WC setup 594.5 hold 84.6 BC setup 795.1 hold 27.8 ps drc 0 unrouted 0 time 2 min peak 1.1 GB PASS
   rz_l1_drain: cells 252 area 24.9 um2 utilization 25.9% WC setup 778.0 hold 72.5 BC setup 876.9 hold 11.5 ps drc 0 unrouted 0 time 2 min peak 1.0 GB PASS
   rz_ctrl: cells 5278 area 753.1 um2 utilization 46.2% WC setup 422.8 hold 5.6 BC setup 511.7 hold 15.6 ps drc 0 unrouted 0 time 11 min peak 3.1 GB PASS
   rz_l1_sequencer: cells 4356 area 438.3 um2 utilization 9.7% WC setup 97.5 hold 56.6 BC setup 554.6 hold 53.1 ps drc 0 unrouted 0 time 20 min peak 1.7 GB PASS

The L1's sequencer has no flop, so it has no clock tree and its ports are
timed from the clock port, which is exact there. With the shared budget,
the worst setup path of ``rz_ctrl`` at WC is the recovery check from
``rst_ni`` to a configuration register.

Of our runs, ``rz_l2_req_input``, ``rz_l2_exec_stage`` (now with its pins
on four layers at 24% utilization), ``rz_l2_rsp_queue``, ``rz_l2_tags``,
``rz_l2_mshr`` and ``rz_l2_data`` have not been run yet, nor
``rz_xbar_2x1`` and ``rz_xbar_rsp_cu`` under their current settings. A whole ``make pnr`` has not been run with the parallel jobs, so
its total time is not known. Of the L1's parts, ``rz_l1_fill`` and ``rz_l1_respond`` pass (above),
and none of the five larger ones has finished. Each was run with
``make pnr-<run>`` under a memory cap and stopped as the table gives. The
slack after global routing is the flow's own figure at that step, from
estimated wires. Each of these parts has thousands of port bits, so its die
is sized for its pins at a low utilization and global routing leaves the
router a lot of wire.

.. list-table::
   :header-rows: 1

   * - Run
     - Utilization
     - Cells after Yosys
     - Worst setup slack after global routing
     - How far it ran
   * - ``rz_l1_array``
     - 35%, no port buffers
     - 44,564
     - +15.6 ps (255 mm of wire)
     - stopped in detailed routing at the 7 GB cap with three threads. A
       second try of the router with one thread under a 6 GB cap was
       stopped by hand in its first iteration, for lack of time
   * - ``rz_l1_miss``
     - 12%
     - 46,838
     - +38.7 ps
     - stopped in detailed routing at the 7 GB cap with two threads, and
       again at a 12 GB cap with one thread at 10% of the first iteration
       (11.0 GB)
   * - ``rz_l1_wcb``
     - 4%
     - 44,719
     - +16.5 ps
     - stopped at the 7 GB cap at the start of detailed routing
   * - ``rz_l1_front``
     - 3%
     - 21,741
     - -4.6 ps
     - stopped at the 7 GB cap at the start of detailed routing, and it
       already missed setup after global routing
   * - ``rz_l1_issue``
     - 2% (a die of 612 um)
     - 66,918
     - none
     - stopped after 2.5 hours in placement

The four-layer pin placement that let the bank's row and tag stages go to a
higher utilization has not been tried on the L1's parts, and it is the next
thing to try, because it shrinks both the die and the wire.

Netlist simulation
------------------

We simulate the synthesized netlist of the small build 2x1x64 (2 CUs, 1
bank, 64 detector entries) in two ways. ``make gls-reset`` starts the
netlist from unknown state in Icarus and checks that every control output
is known once reset has been applied. ``make gls-test`` runs one test of the
top-level testbench on the netlist in Verilator, against the reference
model. Neither target is part of CI.

.. list-table::
   :header-rows: 1

   * - Target
     - What it does
   * - ``make gls-netlist``
     - synthesizes ``build/gls/2x1x64/netlist.v``
   * - ``make gls-reset``
     - reset check from X in Icarus with the platform's cell models
   * - ``make gls-reset-x``
     - the same check in a copy of the bench that forces ``irq_o`` to X,
       which must report the X
   * - ``make gls-test``
     - one test of ``dv/tb/tests.txt`` (``GLS_TEST``, by default
       ``latency``) on the netlist in Verilator
   * - ``make gls-ctrl-reset``
     - the reset check on the routed ``rz_ctrl`` of ``make pnr``

The simulator builds and the Icarus runs are put behind ``GLS_WRAP``, by
default a 12 GB cap (``syn/memcap.sh``) with the process marked as the
first one the kernel stops when the machine runs out of memory, so that a
netlist simulation does not take down a layout run.

Synthesis
~~~~~~~~~

``dv/gls/synth.sh`` synthesizes ``rz_gls_build``, a copy of the top with its
array ports packed so that the netlist's flat ports have a known bit order
(element *i* at ``[i*W +: W]``). ``dv/gls/rz_gls_scc.sv`` stands in for
``rz_scc`` in the testbench and connects the two. The whole build does not
fit in one Yosys run, so the netlist is built by parts, with the same parts,
libraries and ABC script as ``make synth`` (``syn/flow.sh``). Each part is
mapped in a Yosys run of its own, from its first instance, and the rest (the
glue) is flattened around the parts. The netlist holds no RTL.

.. list-table::
   :header-rows: 1

   * - Part
     - Instances
     - Cells
   * - ``rz_l2_data``
     - 1
     - 50,294
   * - ``rz_l1_miss``
     - 2
     - 47,492
   * - ``rz_l2_mshr``
     - 1
     - 47,370
   * - ``rz_l2_tags``
     - 1
     - 46,875
   * - ``rz_l1_wcb``
     - 2
     - 45,316
   * - ``rz_l1_array``
     - 2
     - 38,918
   * - ``rz_mem_port``
     - 1
     - 38,481
   * - ``rz_l2_rsp_queue``
     - 1
     - 36,920
   * - ``rz_l1_issue``
     - 2
     - 28,890
   * - ``rz_xbar``
     - 1
     - 27,469
   * - ``rz_scope_detector``
     - 1
     - 22,332
   * - ``rz_l2_exec_stage``
     - 1
     - 19,197
   * - ``rz_l1_front``
     - 2
     - 17,105
   * - ``rz_l2_wb_queue``
     - 1
     - 13,505
   * - ``rz_l2_tag_stage``
     - 1
     - 10,923
   * - ``rz_l2_row_stage``
     - 1
     - 10,110
   * - 10 smaller parts
     - 1 or 2
     - 7,729 down to 36
   * - glue
     - 1
     - 8,435

The whole netlist has 723,323 cells, each part counted once per instance
(``make gls-netlist``). Every part took under 100 s and 0.6 GB in Yosys
except the L1's write combining buffer (``rz_l1_wcb``), which took 34
minutes and 3.4 GB, most of it in ``opt_expr`` and ``opt_clean``. The L2 data array, write-retire
buffer included, took 90 s and 0.4 GB, so here it runs without the lock for
big runs unless ``GLS_BIG_LOCK`` names one.

Yosys warns that the read multiplexers of the L1 issue queues' FIFOs
(``u_normal`` and ``u_drain``) have undriven inputs. These are the rows past
the FIFO's depth, which ``memory_map`` leaves open for a depth that is not
a power of two, and ``setundef -zero`` ties them low. The RTL never reads
those rows.

RAM models
~~~~~~~~~~

Every RAM over 4,096 bits is a black box in the netlist, as in ``make
synth``, named ``rz_gls_ram_<n>`` (27 of them in this build). The models are
our own, in plain Verilog, in ``dv/gls/rz_gls_rams.v``:
``rz_gls_ram_sp_model`` behaves like ``rz_ram_sp`` and
``rz_gls_ram_1r1w_model`` like ``rz_ram_1r1w``. Both read through a
register, a write leaves the single-port RAM's read data unchanged, and a
read of the address being written in the same cycle returns the old
contents. ``dv/gls/synth.sh`` writes ``rams.v`` next to the netlist, with
one module per black box that sets the model's depth and width.

An access with an unknown strobe or address spoils what it could have
touched: a possible read makes the read data unknown, and a possible write
makes the addressed word unknown, or every word for an unknown address.
Without this, an unknown enable would look like an idle cycle in Icarus and
an X in reset could go unseen. Verilator has no X, so there the models
behave like the RTL.

Reset check
~~~~~~~~~~~

``dv/gls/rz_gls_reset_tb.sv`` runs in Icarus with the platform's cell
models (``*RVT*.v`` and ``empty.v`` of ``platforms/asap7/verilog/stdcell``,
``-gno-specify``). Every flop and RAM starts unknown. Reset is held for 8
cycles with every input idle and known, and on the last reset cycle and on
each of the 32 cycles after it the bench checks that these outputs are 0 or
1:

.. list-table::
   :header-rows: 1

   * - Output
     - Bits in 2x1x64
   * - ``cu_req_ready_o``, ``cu_rsp_valid_o``
     - 2 each
   * - AXI ``aw_valid``, ``w_valid``, ``b_ready``, ``ar_valid``, ``r_ready``
     - 1 each
   * - APB ``pready``, ``pslverr``
     - 1 each
   * - ``irq_o``
     - 1

It passes only with all 33 checks made and none failed. A check looks for
an X or Z through the XOR reduction of the outputs, because Icarus 13's
``$isunknown`` reports some known concatenations of nets as unknown.
``make gls-reset-x`` builds a copy of the bench with ``initial force irq =
1'bx`` and passes only when that copy reports the X. Icarus prints three
``sorry`` lines for ``ifnone`` paths in the flop models' specify blocks,
which ``-gno-specify`` leaves out anyway.

Test on the netlist
~~~~~~~~~~~~~~~~~~~

The netlist is too large for one Verilator run under 12 GB. An earlier
build of 382,776 cells with the platform's cell models was killed at its
8 GB cap. With the cells as Yosys writes them from their Liberty functions
(``cell_functions.v``, made by ``dv/gls/synth.sh``), Verilator's lint of
the 50,294-cell data array alone took 180 s and 1.5 GB, about 30 kB per
cell, which puts the whole netlist well over 12 GB. A netlist flattened by
Yosys is larger still: the data array alone flattened to 476,734
assignments, in 255 s and 1.5 GB.

So ``make gls-test`` builds each part as a library of its own
(``--lib-create``, the mechanism behind ``--hierarchical``), two at a
time, and then builds the testbench around the glue and the parts'
wrappers, with ``rz_tb_top`` unchanged. A part's library took at most
1.5 GB. The MSHR monitor of ``rz_tb_miss_mon.sv`` binds to the wrapper of
``rz_l2_mshr``, while the bank monitor has no ``rz_l2_bank`` to bind to in
the netlist, so its checks do not run on the netlist.

Results
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Check
     - Result
   * - ``make gls-test`` (``latency``)
     - passes. The reference model checked 16 loads (1,024 bytes) with no
       violation, and the L1 miss that hits in the L2 took 16 cycles, as in
       the RTL. The test ran 3,116 cycles in 58 s (about 54 cycles per
       second).
   * - ``make gls-test GLS_TEST=rand_small_s1``
     - passes, run on the same build. The reference model checked 1,725
       requests, 566 loads and 551 atomics with no violation, and the memory
       check at the end passed. The test ran 36,488 cycles in 932 s.
   * - ``make gls-reset``
     - passes: all 33 checks made, every output 0 or 1 from the last reset
       cycle on. An earlier run with ``$isunknown`` for the check failed
       every check on outputs that it printed as 0 or 1, which is the
       Icarus fault above.
   * - ``make gls-reset-x``
     - not finished. Both its runs were stopped by the kernel in the
       compile, at 8.3 and 6.0 GB, when the machine ran out of memory, so
       the check has not yet been shown to fail on an X in this netlist.

Icarus needs 8.5 GB for this netlist at its peak, in the compile, and the
passing run took 531 s for the compile and the run. Three other runs
of ``make gls-reset`` were stopped by the kernel at 8.5, 4.1 and 4.7 GB,
when the shared machine ran out of memory, so a run must wait for 9 GB to be
free.

``make gls-test`` took 36 minutes with ``VERILATOR_OPT=-O0``, on a machine
shared with other jobs. The 26 part libraries took up to 336 s and 1.5 GB
each, and the testbench build 187 s and 0.7 GB in Verilator before its C++
compile. The library of ``rz_l2_data`` in that run came from an earlier
build of the same sources at ``-O1``.

As a smaller check of the same kind, ``make gls-ctrl-reset`` runs the reset
check in Icarus on the routed netlist of ``rz_ctrl`` from ``make pnr``
(``6_final.v``), from unknown state, with every output checked, not only the
handshakes. It passes on both layouts of ``rz_ctrl`` (33 checks each). With
reset held high from the start, the same testbench reports unknown
``irq_o``, ``l1_inval_req_o`` and configuration outputs on every cycle, so
the check does see unknown values. That bench still checks with
``$isunknown``. In the cases we tried, the Icarus fault only made known
values look unknown, and the bench has not been run again since.

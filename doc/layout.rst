Layout and netlist simulation
=============================

We take single units through the stock OpenROAD flow on ASAP7, from RTL to a
routed and filled layout, at 400 MHz (a 2.5 ns clock). Each run is timed at
the slow corner (WC: SS, 0.63 V, 100 C) for setup and at the fast corner (BC:
FF, 0.77 V, 25 C) for hold, with parasitics extracted from the routed wires.
A run passes when every net is routed, the detailed router leaves no DRC
violation, the setup slack at WC is not negative and the hold slack at BC is
not negative.

Flow
----

``make pnr`` runs the flow in ``$FLOW_HOME`` up to ``finish`` once for each
run in ``PNR_RUNS`` (``rz_ctrl`` and ``rz_l2_walk_turn``), one after the
other, and then prints one line per run and fails if any run misses a
criterion. ``make pnr-<run>`` takes one run through the flow, and
``make pnr-report`` prints the lines of finished runs. Every run is driven
by the same two files:

- ``syn/pnr/config.mk`` sets the platform, the slang front end with
  ``SYNTH_ARGS = -noabc``, both corners (``CORNER = WC`` for synthesis,
  ``CORNERS = WC BC`` for timing), ``MACRO_PLACE_HALO = 2 2``,
  ``GDS_ALLOW_EMPTY = fake.*``, an empty ``ADDER_MAP_FILE`` and a 2,500 ps
  target for ABC. The unit, its
  top-level parameters, the utilization and the macro views come from make
  variables set by ``syn/pnr.mk``.
- ``syn/pnr/constraint.sdc`` sets the clock on ``clk_i`` (a virtual clock for
  a unit without one) and the port budget.

The sources are the files of ``rtl/rz_scc.f``, listed by
``syn/pnr/sources.sh``. Nothing of the flow is copied into the tree, and
each run works in ``build/pnr/<run>``, with the flow's output in
``flow.log``.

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
   * - ``PNR_UTILIZATION_<run>``
     - 40
     - core utilization in percent
   * - ``PNR_DENSITY_<run>``
     - 0.60
     - global placement density
   * - ``PNR_HIERARCHICAL_<run>``
     - 0
     - ``SYNTH_HIERARCHICAL`` of the flow
   * - ``PNR_MACRO_LEFS_<run>``, ``PNR_MACRO_LIBS_<run>``, ``PNR_MACRO_MODULES_<run>``
     - none
     - fakeram views and the RAM modules they replace
   * - ``PNR_CORES``
     - 3
     - threads of each flow step
   * - ``PNR_WRAP``
     - none
     - command put in front of each flow run, such as a memory cap

Port budget
-----------

Every data port gets separate minimum and maximum delays against the clock.
A unit that has an entry in ``syn/budget.tcl`` (``rz_ctrl``, ``rz_mem_port``,
``rz_l1``, ``rz_l2_bank`` and ``rz_xbar``) takes the budget that synthesis
uses, through ``rz_budget_apply``: the far side's share of the cycle as the
maximum delay, 30 ps as the minimum input delay and 0 ps as the minimum
output delay.

The bank's parts (``rz_l2_walk`` and the others) have no entry there, so
``syn/pnr/constraint.sdc`` gives them a rule of its own until they get one.
The maximum input and output delays are 30% of the cycle (750 ps), which
leaves 40% of the cycle for a path straight from an input to an output. For
hold, an input changes no sooner than 100 ps after the edge (minimum input
delay 100 ps) and an output must hold 50 ps past it (minimum output delay
-50 ps).

Setup sees 40 ps of clock uncertainty for jitter. Once the clock tree is
built its skew is in the timing, so no skew margin is added. Inputs are
driven by a ``BUFx2`` and outputs carry 2 fF.

Results
-------

After the flow, ``syn/pnr/signoff.tcl`` loads the final database and its
extracted parasitics and writes the worst setup and hold slack at each
corner and the number of signal nets with two or more pins and no wire to
``signoff.rpt``. ``syn/pnr_report.py`` reads that file, the flow's final
metrics (``6_report.json``) and the detailed router's violation report
(``5_route_drc.rpt``) into one line per run. A missing report, a missing
figure or a line it cannot parse fails the run.

Each run used ``PNR_CORES=3`` and ran alone in our tree. The first run of
``rz_ctrl`` was made before the shared budget existed and used the 30% rule
above for every port, with no clock uncertainty and no ABC delay target, and
so did the first run of ``rz_l2_walk_turn``. The machine was shared with other heavy jobs (a load
average of 25 to 33 on 8 cores during the second ``rz_ctrl`` run), so the
run times say little about the flow itself.

.. list-table::
   :header-rows: 1

   * - Run
     - Why this size
     - Port budget
     - Flow time
     - Router violations by iteration
   * - ``rz_ctrl``, first run
     - the control block at its default configuration, about 4,000 cells
     - 30% rule
     - 22 min
     - 1,230, 166, 78, 0
   * - ``rz_ctrl``
     - the same, with the shared budget
     - ``syn/budget.tcl``
     - 59 min
     - 1,091, 128, 72, 0
   * - ``rz_l2_walk_turn``, first run
     - the smallest part of the L2 bank at its default size, 700 cells
     - 30% rule
     - 14 min
     - 120, 0
   * - ``rz_l2_walk_turn``
     - the same, with the clock uncertainty and ABC target
     - 30% rule
     - 7 min
     - 120, 0

The lines printed by ``syn/pnr_report.py`` for these runs:

.. code-block:: text

   rz_ctrl: cells 4137 area 428.7 um2 utilization 49.1% WC setup 416.3 hold 5.7 BC setup 729.9 hold 36.2 ps drc 0 unrouted 0 PASS
   rz_ctrl: cells 4363 area 444.9 um2 utilization 51.0% WC setup 99.7 hold 2.5 BC setup 438.6 hold 9.4 ps drc 0 unrouted 0 PASS
   rz_l2_walk_turn: cells 699 area 79.4 um2 utilization 46.3% WC setup 634.5 hold 13.5 BC setup 835.1 hold 38.1 ps drc 0 unrouted 0 PASS
   rz_l2_walk_turn: cells 699 area 79.4 um2 utilization 46.3% WC setup 594.5 hold 13.5 BC setup 795.1 hold 38.1 ps drc 0 unrouted 0 PASS

The second line of each unit is what ``make pnr-report`` prints now, from
the current ``syn/pnr/config.mk`` and ``syn/pnr/constraint.sdc``.

The cell counts include the tap and tie cells but not the fill cells. Every
run meets every criterion. With the shared budget, the worst setup path of
``rz_ctrl`` at WC is the recovery check from ``rst_ni`` to a configuration
register, because the budget leaves the reset input only part of the cycle.
The other units were not laid out in the time we had, so their rows are
missing here: ``rz_l2_walk`` (5,800 cells), ``rz_l2_decide``,
``rz_l2_wb_queue`` and ``rz_mem_port`` (40,000 cells in synthesis, so it
would need a reduced size and fakeram views for its two RAMs over 4,096
bits, which ``syn/pnr/config.mk`` accepts through ``PNR_MACRO_*`` but which
we have not generated).

Netlist simulation
------------------

We check the synthesized netlist of the small build 2x1x64 (2 CUs, 1 bank,
64 detector entries) in two ways. ``make gls-reset`` starts the netlist from
unknown state in Icarus with the platform's cell models (``*RVT*.v`` and
``empty.v``), holds reset for 8 cycles with every input idle and known, and
checks on the last reset cycle and on each of the 32 cycles after it that
every control output is known: ``cu_req_ready_o``, ``cu_rsp_valid_o``, the
AXI ``aw_valid``, ``w_valid``, ``b_ready``, ``ar_valid`` and ``r_ready``,
APB ``pready`` and ``pslverr``, and ``irq_o``. ``make gls-test`` builds the
top-level testbench of ``dv/tb`` in Verilator with the netlist in place of
``rz_scc`` and runs one test of ``dv/tb/tests.txt`` (``GLS_TEST``, by
default ``rand_small_s1``) against the reference model.

Synthesis
~~~~~~~~~

``dv/gls/synth.sh`` synthesizes ``rz_gls_build``, a copy of the top with its
array ports packed so that the netlist's flat ports have a known bit order
(element *i* at ``[i*W +: W]``). ``dv/gls/rz_gls_scc.sv`` stands in for
``rz_scc`` in the testbench and connects the two. RAMs over 4,096 bits are
black boxes, as in synthesis, and are simulated with the RTL wrappers
``rz_ram_sp`` and ``rz_ram_1r1w``, which behave like the platform's fakeram.

The whole build does not fit in one Yosys run. A first run kept the
hierarchy and was killed at 8.5 GB after 17 minutes, still in
``memory_map``. So the netlist is built by parts, like ``make synth``: each
large module is mapped in a Yosys run of its own, from its first instance,
and the rest (the glue) is flattened around the parts. Every part but two
finished under 4 GB:

.. list-table::
   :header-rows: 1

   * - Part
     - Instances
     - Cells
   * - ``rz_l1_miss``
     - 2
     - 43,166
   * - ``rz_l1_issue``
     - 2
     - 25,339
   * - ``rz_l1_front``
     - 2
     - 9,226
   * - ``rz_l1_respond``
     - 2
     - 5,471
   * - ``rz_l1_array``
     - 2
     - 3,908
   * - ``rz_l1_sequencer``
     - 2
     - 2,994
   * - ``rz_l1_fill``
     - 2
     - 1,744
   * - ``rz_l1_drain``
     - 2
     - 36
   * - ``rz_l2_tags``
     - 1
     - 46,858
   * - ``rz_l2_rsp_queue``
     - 1
     - 38,117
   * - ``rz_l2_mshr``
     - 1
     - 28,291
   * - ``rz_scope_detector``
     - 1
     - 17,256
   * - ``rz_l2_exec_stage``
     - 1
     - 14,245
   * - ``rz_l2_wb_queue``
     - 1
     - 10,433
   * - ``rz_l2_row_stage``
     - 1
     - 10,111
   * - ``rz_l2_tag_stage``
     - 1
     - 9,741
   * - ``rz_l2_decide``
     - 1
     - 5,286
   * - ``rz_l2_walk``
     - 1
     - 4,054
   * - ``rz_l2_walk_turn``
     - 1
     - 275

The L1's write combining buffer (``rz_l1_wcb``, 43,585 cells) took 57
minutes and 3.3 GB, most of it in Yosys's ``opt_expr`` and ``opt_clean``.
The L2 data array (``rz_l2_data``) was not mapped: its write-retire buffer
needs over 4 GB, so its run waits for the lock for big runs
(``GLS_BIG_LOCK``), which we did not get in time. ``GLS_RTL_PARTS`` keeps
named parts as RTL in the netlist, for the Verilator test only
(``dv/gls/rz_gls_wcb.sv`` packs the buffer's entry view to match the flat
ports). With ``GLS_RTL_PARTS="rz_l1_wcb rz_l2_data"`` the netlist has
382,776 cells, and with ``GLS_RTL_PARTS=rz_l2_data`` 469,946 cells (both
from ``make gls-netlist``).

Results
~~~~~~~

Neither check of the 2x1x64 netlist passes:

.. list-table::
   :header-rows: 1

   * - Check
     - Result
   * - ``make gls-reset``
     - fails without simulating. Icarus cannot read the RTL parts (it stops
       on the named assignment patterns of ``rz_pkg``), so the target fails
       while ``rz_l2_data`` is RTL.
   * - ``make gls-test``
     - fails in the build. The Verilator build of the 382,776-cell netlist
       with the cell models was killed at its 8 GB cap after 5 minutes,
       still in Verilator itself. In a trial with ``rz_l1_wcb`` mapped too
       (469,946 cells) and each part made a hierarchical block
       (``--hierarchical``, not kept in ``dv/gls/gls.mk``), Verilator's
       first pass over the whole design was killed at the same cap after 3
       minutes. A flat netlist with the Liberty functions in place of the
       cell models, to make it lighter, was killed in Yosys at 4 GB after 6
       minutes.

A smaller build would not help much, because the parts that were slow or
large (the write combining buffer, the L2 data array) do not shrink with
the number of CUs or banks. What is left is to map ``rz_l2_data`` under the
lock, which then lets ``make gls-reset`` run on a netlist with no RTL in it,
and to give the Verilator build more than 8 GB.

As a smaller check of the same kind, ``make gls-ctrl-reset`` runs the reset
check in Icarus on the routed netlist of ``rz_ctrl`` from ``make pnr``
(``6_final.v``), from unknown state, with every output checked, not only the
handshakes. It passes on both layouts of ``rz_ctrl`` (33 checks each). With
reset held high from the start, the same testbench reports unknown
``irq_o``, ``l1_inval_req_o`` and configuration outputs on every cycle, so
the check does see unknown values.

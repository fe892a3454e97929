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

``make pnr`` runs the flow in ``$FLOW_HOME`` once for each run in
``PNR_RUNS``, one after the other, and then prints one line per run. Every
run is driven by the same two files:

- ``syn/pnr/config.mk`` sets the platform, the slang front end with
  ``SYNTH_ARGS = -noabc``, both corners (``CORNER = WC`` for synthesis,
  ``CORNERS = WC BC`` for timing), ``MACRO_PLACE_HALO = 2 2``,
  ``GDS_ALLOW_EMPTY = fake.*`` and an empty ``ADDER_MAP_FILE``. The unit, its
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
``rz_ctrl`` was started before the shared budget existed and used the 30%
rule above for every port, with no clock uncertainty. The machine was
shared with other heavy jobs throughout, so the run times below say little
about the flow itself.

.. list-table::
   :header-rows: 1

   * - Run
     - Why this size
     - Port budget
     - Flow time
   * - ``rz_ctrl``
     - the control block at its default configuration, about 4,000 cells
     - 30% rule
     - 22 min
   * - ``rz_l2_walk_turn``
     - the smallest part of the L2 bank at its default size, 700 cells
     - 30% rule
     - 14 min

The lines printed by ``make pnr-report`` for these runs were:

.. code-block:: text

   rz_ctrl: cells 4137 area 428.7 um2 utilization 49.1% WC setup 416.3 hold 5.7 BC setup 729.9 hold 36.2 ps drc 0 unrouted 0 PASS
   rz_l2_walk_turn: cells 699 area 79.4 um2 utilization 46.3% WC setup 634.5 hold 13.5 BC setup 835.1 hold 38.1 ps drc 0 unrouted 0 PASS

The cell counts include the tap and tie cells but not the fill cells. Both
runs meet every criterion. The detailed router needed three iterations on
``rz_ctrl`` (1,230, 166 and 78 violations, then none) and two on
``rz_l2_walk_turn``.

LAYOUTMORE

Netlist simulation
------------------

NETLIST

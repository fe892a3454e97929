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
The maximum input and output delays are 30% of the cycle (750 ps), which
leaves 40% of the cycle for a path straight from an input to an output. For
hold, an input changes no sooner than 100 ps after the edge (minimum input
delay 100 ps) and an output must hold 50 ps past it (minimum output delay
-50 ps). Inputs are driven by a ``BUFx2`` and outputs carry 2 fF.

This budget is our own placeholder. Synthesis (``make synth``) still times
ports with no external delay, and a shared budget for both would replace the
one in ``syn/pnr/constraint.sdc``.

Results
-------

After the flow, ``syn/pnr/signoff.tcl`` loads the final database and its
extracted parasitics and writes the worst setup and hold slack at each
corner and the number of signal nets with two or more pins and no wire to
``signoff.rpt``. ``syn/pnr_report.py`` reads that file, the flow's final
metrics (``6_report.json``) and the detailed router's violation report
(``5_route_drc.rpt``) into one line per run. A missing report, a missing
figure or a line it cannot parse fails the run.

RESULTS

Netlist simulation
------------------

NETLIST

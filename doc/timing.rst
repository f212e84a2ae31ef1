.. ===========================================================================
.. timing.rst : synthesis and timing of the codec on ASAP7
.. ===========================================================================

=====================================
Comfrey-SCL Synthesis and Timing
=====================================

1. Design
=========

Comfrey-SCL is synthesized as one block (top ``cfy_top``) for ASAP7 with the
stock OpenROAD flow, at 450 MHz on one clock. The RAM wrappers map every large
array to ASAP7 fakeram7 and fakeregfile macros when ``CFY_ASAP7_MACROS`` is
defined, which the flow configuration does. Yosys reads the RTL through its
slang frontend, and the netlist is flattened.

The flow setup is listed in the table below.

======================  ===================================================
Item                    Setting
======================  ===================================================
Flow configuration      ``syn/config.mk``
Constraints             ``syn/cfy_top.sdc``
Clock                   ``clk_i``, 2,222 ps (450 MHz)
Setup corner            WC (SS, 0.63 V, 100 C), RVT cells
Fast corner             BC (FF, 0.77 V, 25 C), RVT cells
Macros                  fakeram7 and fakeregfile shapes of the RAM wrappers
Report reader           ``syn/report.py``
======================  ===================================================

2. Constraints
==============

Every port has a maximum and a minimum delay, as listed in the table below.
The maximum leaves 70% of the cycle to the block on each side of a port.

===========================  =================  =============================
Ports                        Maximum            Minimum
===========================  =================  =============================
Inputs except ``clk_i``      666.6 ps           40 ps
Outputs                      666.6 ps           40 ps
===========================  =================  =============================

``rst_ni`` is asynchronous and only reaches the reset synchronizer, so it
carries a false path. There is no other timing exception.

3. Runs
=======

``make synth`` copies ``rtl/`` to ``$(SYNTH_DIR)/rtl_snapshot``, synthesizes
``cfy_top`` from that copy, times the netlist at both corners and prints the
summary of ``syn/report.py``. ``make synth-unit UNIT=cfy_mpu`` does the same
for one unit as the top, with the same SDC. ``SNAPSHOT=keep`` reuses the
previous copy, so that units and the full design are synthesized from the
same RTL. The flow writes only under ``SYNTH_DIR`` (``build/synth`` by
default), and ``FLOW_HOME`` must point at the flow.

The timing step loads the synthesized netlist before placement. Clocks are
ideal, wires have no parasitics and high-fanout nets are not yet buffered.
Recovery and removal checks are off in this step because the reset nets are
unbuffered until placement. Every top-level instance is its own path group,
so every unit reports its worst paths even when another unit fails by more.

``syn/report.py`` prints the cell count, area, flop and macro counts, the
worst setup and hold slack and TNS per corner, and the worst paths per unit
with their logic depth (cells between the launching and capturing
register). It exits with 1 when a report, a section or a line cannot be
read, and with 2 on negative setup slack, a latch or a Yosys check problem.

4. Results
==========

RESULTS

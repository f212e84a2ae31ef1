.. ===========================================================================
.. timing.rst : synthesis and timing of the codec on ASAP7
.. ===========================================================================

=====================================
Comfrey-SCL Synthesis and Timing
=====================================

1. Design
=========

Comfrey-SCL is synthesized as one block (top ``cfy_top``) for ASAP7 with the
stock OpenROAD flow, at 450 MHz on one clock. The RAM wrappers
(``cfy_ram_1p`` and ``cfy_ram_1r1w``) map their arrays to ASAP7 fakeram7 and
fakeregfile macros when ``CFY_ASAP7_MACROS`` is defined, which the flow
configuration does. Every other array is built from flops. Yosys reads the RTL through its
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

The figures below come from ``make synth`` and ``make synth-unit`` before
placement. A path belongs to the unit that holds its end point. Positive
slack here is necessary, not sufficient, because placement adds wire delay
and buffering. The aim before placement is 15% of the period (333 ps) in
every unit, to leave room for placement and the clock tree.

4.1 Full design
---------------

The full design was last synthesized on an earlier snapshot of the RTL
(``make synth``), with the figures in the table below. It had no latch and no
Yosys check problem, and Yosys took 1 h 51 min on it, most of it in abc. The
units have changed since, as listed in Section 4.2, and the full design has
not been synthesized again.

=======================  ==============================================
Figure                   Value
=======================  ==============================================
Cells                    912,481
Area                     118,436.8 um2
Flops                    83,229
Macros                   19 fakeregfile_128x64, 49 fakeregfile_32x46
WC worst setup slack     -1,048.0 ps (TNS -628,699.4 ps)
BC worst setup slack     316.1 ps
=======================  ==============================================

The worst WC setup path of each unit in that run is listed in the table
below, with its state in the current RTL.

=============  ===========  =====  ================================================================
Unit           Slack        Depth  Path and current state
=============  ===========  =====  ================================================================
``cfy_enc``    -1,048.0 ps  54     ``s_enc_tlast_i`` to ``crc_q``. Closed by the pipelined CRC
                                   update, 817.5 ps alone (Section 4.2)
``cfy_mpu``    -628.7 ps    41     ``u_lmem.write_valid_q`` through the forwarding select, the
                                   operand crossbar and the PU to ``pu_out_o``. Open. The
                                   forwarding matches are now registered at issue, but the
                                   crossbar and the PU are still in one cycle
``cfy_lmem``   -276.0 ps    15     Scheduler level to ``exec_lo_row_q``. Closed by computing the
                                   read row one cycle ahead in ``cfy_seq_sched``
``cfy_path``   -129.7 ps    49     Bit compaction to the decision-memory macro. Closed by
                                   registering the write, 158.3 ps alone (Section 4.2)
``cfy_mask``   214.9 ps     46     Configuration to ``sym_all_frozen_o``. 588.1 ps alone after the
                                   look-up was split by symbol size
``cfy_lpn``    228.9 ps     45     Rank keys into the L = 8 merge. 232.6 ps alone, now on another
                                   path (Section 4.2)
``cfy_jobq``   374.0 ps     21     ``m_axi_awready_i`` to ``u_axi_wr.addr_q``
``cfy_top``    392.0 ps     11     ``paddr_i`` to ``prdata_o``
``cfy_crc``    514.0 ps     34     End FIFO pointer to ``remaining_q``
``cfy_llrin``  709.1 ps     33     Frame state to ``bank_rd_lo_o``
``cfy_seq``    731.9 ps     27     End FIFO pointer to ``cfg_q``
``cfy_regs``   804.0 ps     15     ``paddr_i`` to ``enc_base_hi_q``
``cfy_pcms``   1,255.0 ps   15     ``bank_rd_bank_o`` to itself
=============  ===========  =====  ================================================================

4.2 Units alone
---------------

The units synthesized alone on the current RTL (``make synth-unit``) are
listed in the table below. Depth counts the cells between the start and end
points of the worst WC path. A unit alone assumes 30% of the cycle on each
side of its ports, which is not what its neighbour uses, so port-to-port
paths are pessimistic here.

=============  ========  ==========  ======  =====================  ==========  =====  ==========
Unit           Cells     Area (um2)  Flops   Macros                 WC setup    Depth  BC setup
=============  ========  ==========  ======  =====================  ==========  =====  ==========
``cfy_regs``   2,663     360.8       406     none                   417.7 ps    11     661.0 ps
``cfy_seq``    2,218     n/r         361     none                   304.8 ps    14     607.7 ps
``cfy_pcms``   3,145     426.8       379     none                   1,040.2 ps  10     1,309.3 ps
``cfy_mask``   33,087    n/r         2,053   none                   588.1 ps    8      742.9 ps
``cfy_enc``    60,808    7,398.2     5,249   none                   817.5 ps    16     1,202.7 ps
``cfy_jobq``   93,874    13,337.6    17,280  3 fakeregfile_32x46    580.5 ps    23     858.3 ps
``cfy_lpn``    100,138   n/r         5,727   none                   232.6 ps    n/r    567.3 ps
``cfy_path``   245,931   n/r         9,962   19 fakeregfile_128x64  158.3 ps    18     n/r
``cfy_llrin``  246,099   29,624.8    27,468  none                   632.3 ps    20     1,107.1 ps
=============  ========  ==========  ======  =====================  ==========  =====  ==========

An entry of n/r was not recorded in that run. ``cfy_path`` was synthesized
before the resets were removed from its data registers. ``cfy_mpu``,
``cfy_lmem`` and ``cfy_crc`` were not synthesized on the current RTL. Their
last figures alone were 43,617 cells and 415.5 ps (``cfy_mpu``), 159,881
cells and -110.3 ps (``cfy_lmem``), and 13,194 cells and 898.1 ps
(``cfy_crc``).

Three units stay under the 333 ps aim. ``cfy_lpn`` fails it on the list size
from ``cfg_i`` through the active flags to ``surv_o``, which became an
input-to-output path when the survivors were released with the merged list.
``cfy_seq`` fails it port to port, from ``abort_tag_i`` to
``sym_req_symbol_o``. ``cfy_path`` fails it from ``cfg_i`` to
``psum_lanes_o``.

``cfy_jobq`` holds no array over 4,096 bits apart from the frozen-set staging
RAM, which is already in three macros. Its largest flop arrays are the four
2,080-bit AXI read buffers (one per ID) and the 2,048-bit result data FIFO.
The four read buffers are drained in the same cycle by their own consumers,
so one shared macro would need an output stage per port and an arbiter, and
they stay in flops.

5. Required changes
===================

``cfy_lmem`` and ``cfy_mpu`` must put a register between the operand
crossbar and the processing units, with the previous result forwarded into
the registered operand. That version of ``cfy_lmem`` alone has 712.9 ps of WC
slack (173,557 cells), but it costs one cycle per decided symbol, 141 cycles
on the (1024, 480) code, which takes that code past its 2,000-cycle target.
It can land only with the g look-ahead of the symbol loop, which is not built.

``cfy_lpn`` must register the position-limit mask at candidate start, to
take ``cfg_i`` out of the path to ``surv_o``. ``cfy_seq`` must keep the late
stop input out of the symbol look-up.

6. Layout
=========

``make pnr`` runs the stock OpenROAD flow to a routed layout for each unit of
``PNR_UNITS``, one at a time, from ``syn/config.mk`` and ``syn/cfy_top.sdc``
(the same files as synthesis). Each layout is then timed at WC and BC with
extracted parasitics and propagated clocks, and ``syn/report.py --pnr``
fails on a missing report or metric, an unparsed line, a clock period other
than 2,222 ps, an unrouted net, a router DRC violation, or negative setup or
hold slack at either corner. ``dv/gate/reset_check.py`` then simulates the
routed netlist in Icarus from X with the ASAP7 cell models and checks that
every control output is known after reset.

The full design cannot be laid out here (Section 7), so units are laid out
alone. The units laid out whole are listed in the table below, with slacks
as WC and BC.

=============  =========================  ==========  ===========  ================  ============  =========  ========
Unit           Cells (synthesis, routed)  Area (um2)  Utilization  Setup (ps)        Hold (ps)     DRC        Run time
=============  =========================  ==========  ===========  ================  ============  =========  ========
``cfy_seq``    2,080 and 3,610            396.7       53.9%        199.6, 581.5      5.4, 16.5     0          34 min
``cfy_regs``   2,663 and 3,711            420.9       47.3%        198.9, 577.9      5.1, 15.2     0          47 min
``cfy_pcms``   3,145 and 4,005            482.8       45.8%        1,103.5, 1,354.8  11.2, 20.3    0          27 min
=============  =========================  ==========  ===========  ================  ============  =========  ========

Each has every net routed and passes the reset check. The routed counts
include tap, tie and port buffer cells. The worst setup paths are port to
port (``abort_tag_i`` to ``sym_req_symbol_o`` and ``paddr_i`` to
``prdata_o``). The ``cfy_seq`` layout was made before its read row moved one
cycle ahead, so it is of an earlier RTL. The run times were taken with the
machine under other load.

``cfy_crc`` (13,172 cells) was stopped in global routing, and ``cfy_mask``
(31,166 cells) was not started. ``cfy_enc`` (60,921 cells), ``cfy_mpu``,
``cfy_jobq``, ``cfy_lpn``, ``cfy_lmem``, ``cfy_llrin`` and ``cfy_path`` are
above 40,000 cells and need a reduced configuration, which the package does
not yet provide. Its widths are literals, so a reduced build needs them
derived from ``NMAX`` and ``LMAX`` first. The gate-level reset check of
``cfy_top`` (``make pnr-gate-top``) needs a top-level netlist and was not run.

7. Limits
=========

The synthesis timing is taken before placement. Clocks are ideal, so hold
slack is not meaningful until clock tree synthesis, and wire delay and
buffering are not included. Paths from the reset synchronizer are not timed
in that step, because its output drives every reset pin unbuffered (one
INVx1 stage of 71.8 ns on the full-design run). The synchronized reset also
reaches ports as data (for example ``pslverr_o`` through ``cfy_regs``), and
that path is left to the placed design. A layout on this machine fits about
60,000 cells in 18 GB and routes about 30,000 cells an hour, so the full
design of about 900,000 cells is laid out only unit by unit.

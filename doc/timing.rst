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
same RTL. ``REDUCED=1`` builds at the reduced capacity of the package
(``CFY_REDUCED``, Section 4.3) from the same configuration and SDC. The flow
writes only under ``SYNTH_DIR`` (``build/synth`` by default), and
``FLOW_HOME`` must point at the flow.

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
Yosys check problem, and Yosys took 1 h 51 min on it, most of it in abc.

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

A second ``make synth`` of the full design, on the RTL before the datapath
changes of Section 4.2, was stopped by the operating system after 51 minutes
in Yosys (5.1 GB at that point), while other builds held most of the memory
of the machine. The full design has therefore not been synthesized on the
current RTL, and paths that cross units are not timed (Section 5).

The worst WC setup path of each unit in the earlier run is listed in the
table below, with its state in the current RTL.

=============  ===========  =====  ================================================================
Unit           Slack        Depth  Path and current state
=============  ===========  =====  ================================================================
``cfy_enc``    -1,048.0 ps  54     ``s_enc_tlast_i`` to ``crc_q``. Closed by the pipelined CRC
                                   update, 817.5 ps alone (Section 4.2)
``cfy_mpu``    -628.7 ps    41     ``u_lmem.write_valid_q`` through the forwarding select, the
                                   operand crossbar and the PU to ``pu_out_o``. Closed by the
                                   operand register in ``cfy_lmem``, with the previous result
                                   forwarded after that register
``cfy_lmem``   -276.0 ps    15     Scheduler level to ``exec_lo_row_q``. Closed by computing the
                                   read row one cycle ahead in ``cfy_seq_sched``
``cfy_path``   -129.7 ps    49     Bit compaction to the decision-memory macro. Closed by
                                   registering the write, 158.3 ps alone (Section 4.2)
``cfy_mask``   214.9 ps     46     Configuration to ``sym_all_frozen_o``. 588.1 ps alone after the
                                   look-up was split by symbol size
``cfy_lpn``    228.9 ps     45     Rank keys into the L = 8 merge. 316.5 ps alone, now on another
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

The units synthesized alone (``make synth-unit``) are listed in the table
below. Depth counts the cells between the start and end points of the worst
WC path. A unit alone assumes 30% of the cycle on each side of its ports,
which is not what its neighbour uses, so port-to-port and port-to-register
paths are pessimistic here.

=============  ========  ======  =====================  ==========  =====  ==========
Unit           Cells     Flops   Macros                 WC setup    Depth  BC setup
=============  ========  ======  =====================  ==========  =====  ==========
``cfy_regs``   2,663     406     none                   417.7 ps    11     661.0 ps
``cfy_seq``    2,206     361     none                   451.7 ps    8      685.7 ps
``cfy_pcms``   3,145     379     none                   1,040.2 ps  10     1,309.3 ps
``cfy_crc``    12,240    n/r     none                   608.0 ps    19     1,220.1 ps
``cfy_mask``   33,087    2,053   none                   588.1 ps    8      742.9 ps
``cfy_mpu``    54,756    2,831   none                   80.4 ps     31     842.5 ps
``cfy_enc``    60,808    5,249   none                   817.5 ps    16     1,202.7 ps
``cfy_jobq``   93,874    17,280  3 fakeregfile_32x46    580.5 ps    23     858.3 ps
``cfy_lpn``    98,741    5,744   none                   316.5 ps    27     959.0 ps
``cfy_lmem``   178,405   15,341  46 fakeregfile_32x46   568.1 ps    9      739.0 ps
``cfy_path``   245,931   9,962   19 fakeregfile_128x64  158.3 ps    18     n/r
``cfy_llrin``  246,099   27,468  none                   632.3 ps    20     1,107.1 ps
=============  ========  ======  =====================  ==========  =====  ==========

An entry of n/r was not recorded in that run. Not every figure is of the
final RTL. ``cfy_crc`` is the routed figure of Section 6 (cells at
synthesis). ``cfy_mask`` was measured before its look-up configuration was
registered at candidate start, ``cfy_lmem`` before the forwarding and macro
tiling changes that followed its operand register, and ``cfy_path`` before
its data-register resets were removed and before ``cfg_i`` was taken out of
the path to ``psum_lanes_o``. ``cfy_mpu``, ``cfy_lpn`` and ``cfy_seq`` are of
the final RTL.

Three units stay under the 333 ps aim. ``cfy_mpu`` fails it from the operand
input ``opnd_a_i`` through the f arithmetic to ``pu_out_o``. In the design
that input comes straight from the operand register of ``cfy_lmem``, so the
666.6 ps input budget assumed alone is about 600 ps more than the path has,
but the path has not been timed in place. ``cfy_lpn`` fails it by 16.5 ps
from the normalization state to ``pm_o``, a port. ``cfy_path`` was last
measured at full size with 158.3 ps, on the ``cfg_i`` path that has since
been registered. The reduced build of Section 4.3 no longer shows it, and
the full-size unit has not been synthesized again.

4.3 Reduced configuration
-------------------------

``CFY_REDUCED`` sets NMAX to 256, LMAX to 4 and the lane count to 64, and
every size-dependent width of the package follows from them. The widths seen
at the ports, registers, descriptors and result records do not change, and a
job above the reduced NMAX or LMAX is refused as malformed. The reduced top
passes ``tb_reduced_smoke`` (``make test``). The units synthesized at that
size (``make synth-unit REDUCED=1``) are listed in the table below, with the
full-size cells for comparison.

=============  =================  ======  =====================  ==========  ==========
Unit           Cells (full size)  Flops   Macros                 WC setup    BC setup
=============  =================  ======  =====================  ==========  ==========
``cfy_mpu``    19,738 (54,756)    802     none                   451.0 ps    756.0 ps
``cfy_enc``    22,084 (60,808)    2,158   none                   833.9 ps    1,210.7 ps
``cfy_path``   28,167 (245,931)   2,203   6                      532.1 ps    1,066.7 ps
``cfy_lpn``    33,700 (98,741)    1,690   none                   378.0 ps    989.5 ps
``cfy_lmem``   57,199 (178,405)   4,571   24 fakeregfile_32x46   253.8 ps    579.5 ps
``cfy_llrin``  88,294 (246,099)   10,406  none                   697.9 ps    1,151.8 ps
``cfy_jobq``   93,608 (93,874)    17,260  3 fakeregfile_32x46    564.9 ps    858.3 ps
=============  =================  ======  =====================  ==========  ==========

The reduced ``cfy_mpu`` figure is of the RTL before its stage-two cost
register. ``cfy_llrin`` keeps about 35,000 cells that do not depend on N, and
``cfy_jobq`` hardly depends on the capacity at all, so neither comes under
40,000 cells this way. A reduced build leaves out the 128-lane operand
crossbar and PU array, the L = 8 merge of ``cfy_lpn`` and the deeper select
and compare trees of N = 1,024. Those are the paths that are hardest to time
and route, so reduced figures are optimistic for them.

The reduced top, synthesized with the RAMs in flops (496,946 cells), passes
the gate-level reset check of Section 6.

5. Open timing items
====================

The units alone do not time paths that cross units. Screening is
combinational from the cost register of ``cfy_mpu`` through the slot select
of ``cfy_mask`` into the first ranking register of ``cfy_lpn``, and the
survivors leave ``cfy_lpn`` straight from its merge registers. The stage-two
costs are now registered in ``cfy_mpu``, which takes the shared PU adders
out of that chain at the cost of one cycle per decided symbol at M = 4.

The operand register between the crossbar and the PUs costs one cycle per
decided symbol. The g look-ahead of the symbol loop, which would hide it, is
not built. Both cycles are within the cycle targets (the specification's
cycle budget), with 15 cycles of margin on the long codeword (worst 1,985
over 2,000 frames, ``make accept``).

6. Layout
=========

``make pnr`` runs the stock OpenROAD flow to a routed layout for each unit of
``PNR_UNITS``, one at a time, from ``syn/config.mk`` and ``syn/cfy_top.sdc``
(the same files as synthesis). ``REDUCED=1`` lays out at the reduced
capacity. Each layout is then timed at WC and BC with extracted parasitics
and propagated clocks, and ``syn/report.py --pnr`` fails on a missing report
or metric, an unparsed line, a clock period other than 2,222 ps, an unrouted
net, a router DRC violation, or negative setup or hold slack at either
corner. ``dv/gate/reset_check.py`` then simulates the routed netlist in
Icarus from X with the ASAP7 cell models and checks that every control
output is known after reset.

The full design cannot be laid out here (Section 7), so units are laid out
alone. The units laid out, all whole, are listed in the table below, with
slacks as WC and BC.

=============  =========================  ==========  ===========  ================  ============  =========  ========
Unit           Cells (synthesis, routed)  Area (um2)  Utilization  Setup (ps)        Hold (ps)     DRC        Run time
=============  =========================  ==========  ===========  ================  ============  =========  ========
``cfy_seq``    2,080 and 3,610            396.7       53.9%        199.6, 581.5      5.4, 16.5     0          34 min
``cfy_regs``   2,663 and 3,711            420.9       47.3%        198.9, 577.9      5.1, 15.2     0          47 min
``cfy_pcms``   3,145 and 4,005            482.8       45.8%        1,103.5, 1,354.8  11.2, 20.3    0          27 min
``cfy_crc``    12,240 and 12,994          1,421.8     41.6%        608.0, 1,220.1    25.6, 22.0    0          2 h 07 min
=============  =========================  ==========  ===========  ================  ============  =========  ========

Each has every net routed and passes the reset check. The routed counts
include tap, tie and port buffer cells. The ``cfy_seq`` and ``cfy_crc``
layouts are of an earlier RTL (``cfy_seq`` before its read row moved one
cycle ahead and its symbol look-up left the late stop input). The run times
were taken with the machine under other load, which is why ``cfy_crc`` took
2 hours (1 h 47 min of it in detailed routing, 4.1 GB peak).

The other eight units are not laid out. ``cfy_mask`` (about 31,000 cells)
fits whole but was not started for lack of time. ``cfy_mpu``, ``cfy_enc``,
``cfy_path`` and ``cfy_lpn`` fit at the reduced size (Section 4.3) but were
not laid out either. ``cfy_llrin``, ``cfy_jobq`` and ``cfy_lmem`` stay above
40,000 cells even reduced and would need a layout by sub-unit.

The reduced top netlist (RAMs in flops, 496,946 cells) passes the reset
check from X in Icarus (``make gate-reset``): every control output of
``cfy_top`` is known for 32 cycles after reset, in 254 s and 4.8 GB. The
netlist decode test (``make gate-decode``) did not run, because its Verilator
build of the flattened netlist did not finish compiling. That netlist is of
an earlier RTL, before the datapath changes of Section 4.2.

7. Limits
=========

The synthesis timing is taken before placement. Clocks are ideal, so hold
slack is not meaningful until clock tree synthesis, and wire delay and
buffering are not included. Paths from the reset synchronizer are not timed
in that step, because its output drives every reset pin unbuffered (one
INVx1 stage of 71.8 ns on the full-design run). The synchronized reset also
reaches ports as data (for example ``pslverr_o`` through ``cfy_regs``), and
that path is left to the placed design. A layout on this machine fits about
60,000 cells in 18 GB and routes about 30,000 cells an hour when the machine
is otherwise idle, so the full design of about 900,000 cells is laid out only
unit by unit.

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

The figures below come from ``make synth`` and ``make synth-unit`` on one
snapshot of the RTL, before placement. A path belongs to the unit that holds
its end point. Positive slack here is necessary, not sufficient, because
placement adds wire delay and buffering.

4.1 Full design
---------------

The full design (``make synth``) gives the figures in the table below. It has
no latch and no Yosys check problem. Yosys took 1 h 51 min on it, most of it in
abc.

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

The worst WC setup path of each unit in the full design is listed in the
table below.

=============  ===========  =====  ====================================  ======================================
Unit           Slack        Depth  Start point                           End point
=============  ===========  =====  ====================================  ======================================
``cfy_enc``    -1,048.0 ps  54     ``s_enc_tlast_i`` (port)              ``u_enc.crc_q[16]``
``cfy_mpu``    -628.7 ps    41     ``u_lmem.write_valid_q``              ``u_mpu.pu_out_o[990]``
``cfy_lmem``   -276.0 ps    15     ``u_seq.u_sched.lvl_q[0]``            ``u_lmem.exec_lo_row_q[4]``
``cfy_path``   -129.7 ps    49     ``u_path.u_trace.compact_info_q[4]``  ``u_trace.u_decision_ram`` (macro)
``cfy_mask``   214.9 ps     46     ``u_seq.cfg_new[138]``                ``u_mask.sym_all_frozen_o``
``cfy_lpn``    228.9 ps     45     ``u_lpn.g_rank[0].u_rank.keys_o[0]``  ``u_lpn.g_l8_level1[0]`` merge stage
``cfy_jobq``   374.0 ps     21     ``m_axi_awready_i`` (port)            ``u_jobq.u_axi_wr.addr_q[79]``
``cfy_top``    392.0 ps     11     ``paddr_i[9]`` (port)                 ``prdata_o[9]`` (port)
``cfy_crc``    514.0 ps     34     ``u_path.u_end_fifo.wr_ptr_q[1]``     ``u_crc.remaining_q[11]``
``cfy_llrin``  709.1 ps     33     ``u_llrin.u_frame.state_q[3]``        ``u_llrin.bank_rd_lo_o[41]``
``cfy_seq``    731.9 ps     27     ``u_path.u_end_fifo.wr_ptr_q[1]``     ``u_seq.cfg_q[139]``
``cfy_regs``   804.0 ps     15     ``paddr_i[9]`` (port)                 ``u_regs.enc_base_hi_q[6]``
``cfy_pcms``   1,255.0 ps   15     ``u_pcms.bank_rd_bank_o``             ``u_pcms.bank_rd_bank_o``
=============  ===========  =====  ====================================  ======================================

4.2 Units alone
---------------

The units synthesized alone are listed in the table below, with the cells
between the start and end points of the worst WC path as its depth.

=============  ========  ===========  ======  =====================  ==========  =====  ==========
Unit           Cells     Area (um2)   Flops   Macros                 WC setup    Depth  BC setup
=============  ========  ===========  ======  =====================  ==========  =====  ==========
``cfy_seq``    2,081     299.3        359     none                   405.9 ps    11     653.9 ps
``cfy_crc``    13,194    1,520.2      529     none                   898.1 ps    15     1,239.9 ps
``cfy_mpu``    43,617    5,387.5      2,744   none                   415.5 ps    22     779.9 ps
``cfy_jobq``   93,331    13,287.7     16,990  3 fakeregfile_32x46    465.3 ps    23     858.3 ps
``cfy_lpn``    95,323    11,481.0     5,719   none                   444.5 ps    23     1,022.1 ps
``cfy_lmem``   159,881   22,107.5     13,421  46 fakeregfile_32x46   -110.3 ps   16     537.8 ps
``cfy_llrin``  227,467   27,876.1     24,946  none                   -136.4 ps   25     390.1 ps
``cfy_path``   230,756   29,754.8     10,069  19 fakeregfile_128x64  220.1 ps    27     921.7 ps
=============  ========  ===========  ======  =====================  ==========  =====  ==========

``cfy_llrin`` fails alone on a path from ``bank_rd_lo_row_i`` straight to
``comb_wr_data_o``, and ``cfy_lmem`` on a path from ``write_valid_q`` to
``opnd_b_o``. Both are port-to-port or register-to-port paths that the 30%
port budgets cannot hold. In the full design the first closes and the second
is the ``cfy_mpu`` failure above.

5. Required changes
===================

``cfy_enc`` must not compute the CRC update in the cycle that
``s_enc_tlast_i`` arrives. The last-beat flag selects the CRC through 54
cells. The input beat must be registered first, or the CRC update split over
two stages.

``cfy_lmem`` and ``cfy_mpu`` must put a register between the operand
crossbar and the processing units. ``write_valid_q`` selects the forwarded
value in every lane through one unbuffered gate (754.6 ps when ``cfy_lmem`` is
run alone), then the crossbar and the PU arithmetic follow in the same cycle,
41 cells in all. ``cfy_lmem`` must also shorten the row computation from
``u_seq.u_sched.lvl_q`` to ``exec_lo_row_q`` (15 cells, -276.0 ps), for
example by registering the level in ``cfy_lmem`` one cycle ahead.

``cfy_path`` must register the decision-memory write data or address after
the compaction logic of ``u_trace`` (49 cells, -129.7 ps to the macro pins).

``cfy_llrin`` closes in the full design but should register
``comb_wr_data_o``. The write-back data comes straight from the asynchronous
lane RAM read, whose row fans out through seven buffers, and its PCMS row
input shares that read port, so the port-to-port path stays open to any change
on the receiving side.

``cfy_mask`` (214.9 ps, 46 cells) and ``cfy_lpn`` (228.9 ps, 45 cells) close
with the least margin and are the first to check after placement.
``cfy_jobq`` holds 16,990 flops, most of them data flops without reset, and
should be checked against the table sizes it must keep.

6. Limits
=========

The timing above is taken before placement. Clocks are ideal, so hold slack
is not meaningful until clock tree synthesis, and wire delay and buffering are
not included. Paths from the reset synchronizer are not timed in this step,
because its output drives every reset pin unbuffered (one INVx1 stage of
71.8 ns on this run). The synchronized reset also reaches ports as data (for
example ``pslverr_o`` through ``cfy_regs``), and that path is left to the
placed design. A unit synthesized alone assumes 30% of the cycle on each side
of its ports, which is not what the neighbouring unit uses. Placement, clock
tree synthesis, routing and hold closure are covered by ``make pnr`` and were
not run here.

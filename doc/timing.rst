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
(``cfy_ram_1p`` and ``cfy_ram_1r1w``) map an array of more than 4,096 bits
to ASAP7 fakeram7 and fakeregfile macros when ``CFY_ASAP7_MACROS`` is
defined, which the flow configuration does, and keep a smaller one in
flops. Every other array is built from flops. Yosys reads the RTL through
its slang frontend, and the netlist is flattened.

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
The minimum input delay is one register clock-to-q, the fastest launch of a
neighbour. The minimum output delay is minus the hold time of the
capturing register (``DFFHQNx1`` at BC, rounded up), so an output path
fails hold if it arrives before that register's hold window ends.

===========================  =================  =============================
Ports                        Maximum            Minimum
===========================  =================  =============================
Inputs except ``clk_i``      666.6 ps           40 ps
Outputs                      666.6 ps           -25 ps
===========================  =================  =============================

The delays count from the clock at one register of the block (the first
that ``all_registers`` returns), not from the clock port. The neighbouring
blocks hang on the same clock tree, so their launch and capture move with
its insertion delay. Before the clock tree is built the two references are
the same. After it, a reference at the clock port made every input path of
a unit laid out alone fail hold by the whole insertion delay: the first
layout of the reduced ``cfy_mpu`` found 2,469 end points up to -276.2 ps
and stopped when the hold buffers reached the resizer's limit.

At the top, ``rst_ni`` is asynchronous and reaches only the reset
synchronizer, so it carries a false path there. That is the only timing
exception. A unit synthesized or laid out alone receives the synchronized
reset on ``rst_ni``, which is then timed as an input with the delays
above, so the routed timing of a unit includes recovery, removal and the
paths from ``rst_ni`` to data pins and outputs (``pready_o`` of
``cfy_regs``, for example).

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

The whole design is synthesized bottom up by ``make synth``, because a flat
run of about 1,000,000 cells does not finish in abc on this machine. The RTL
is copied once, and the run is stamped with a SHA-256 over the copy,
``syn/config.mk`` and ``syn/cfy_top.sdc``. The commit is recorded beside the
stamp when ``rtl/`` and the setup are clean and equal to the copy. Every unit
that ``cfy_top`` instantiates is synthesized alone with the flow setup of
Section 1, four at a time (``SYNTH_PARALLEL``), the longest first. The list
of units is read from the instances in ``rtl/shell/cfy_top.sv``.
``cfy_top`` itself is synthesized with every unit as a black box, which
leaves the reset synchronizer as its own logic. Each netlist carries the
stamp of its part on its first line. The own logic of ``cfy_top`` carries
the stamp of the run. A unit carries a stamp of its own, a SHA-256 over the
files its hierarchy can read and the same setup (``syn/unit_stamp.py``): the
packages, the include directory and every module file that its own file
names in code, followed from file to file. A netlist that already carries
the stamp of its part is kept and the log says so, so that a stopped run
resumes where it stopped and a change to one unit synthesizes only that
unit again (``SYNTH_REUSE=0`` synthesizes every part again).

Each unit netlist is also timed alone, with the port budgets of Section 2,
from the flow's copy of the same netlist, so that the run gives the figure
of every unit alone beside the figure of its group in the design. This
report carries the unit's stamp too and is kept with the netlist.

The netlists are then joined into one hierarchical netlist of ``cfy_top``,
which OpenSTA times at both corners with the constraints of Section 2 and
the conditions of Section 3: ideal clocks, no wire delay, no recovery or
removal check and no path from the reset synchronizer. Every unit instance
is its own path group, by end point, and the group of ``cfy_top`` holds its
own logic and the output ports. A path from one unit to another is timed
through the logic of both unit netlists, so no port budget is assumed on it.
For every unit, the worst setup path at WC and the worst hold path at BC
into each other group are reported.

``syn/report.py`` prints the table of units and the paths across units. It
fails when a unit netlist or its report alone is missing, when a netlist,
its report alone or its synthesis record
carries another stamp than its part has in this run, when a port of a unit netlist differs in
name, direction or width from the black box that ``cfy_top`` instantiates,
and when a section of the timing report is missing or a line cannot be read.

The last ``make synth`` run is of commit 613ade9 (stamp 91539b59), the RTL
that ships. It synthesized ``cfy_seq``, ``cfy_jobq`` and ``cfy_llrin`` again
for the status of a failed write-back in an aborted job, and took the other
ten unit netlists from the run of commit e3f6f72 by their stamps, which
had in turn synthesized ``cfy_node`` again and kept the rest. The units are
listed in the table below, with the worst WC setup slack of their path
group in the assembled netlist, BC setup and hold, the logic depth of the
worst WC path and the worst WC setup slack of the unit timed alone. The
design has no latch and no Yosys check problem. The own logic of
``cfy_top`` is the reset synchronizer, and its group also holds the paths
to the output ports, the worst being from ``paddr_i`` through ``cfy_regs``
to ``pslverr_o``.

=============  =========  ============  ======  ======  ==========  ==========  ========  =====  ==========
Unit           Cells      Area (um2)    Flops   Macros  WC setup    BC setup    BC hold   Depth  Alone
=============  =========  ============  ======  ======  ==========  ==========  ========  =====  ==========
``cfy_top``    5          0.9           2       0       386.6 ps    643.0 ps    83.6 ps   12     n/a
``cfy_regs``   2,760      377.9         410     0       958.7 ps    1,268.8 ps  36.9 ps   12     386.6 ps
``cfy_pcms``   3,145      426.8         379     0       1,612.4 ps  1,929.4 ps  30.8 ps   10     1,040.2 ps
``cfy_seq``    3,282      476.5         561     0       979.1 ps    1,733.1 ps  28.3 ps   5      366.7 ps
``cfy_crc``    32,658     3,744.5       1,202   0       619.0 ps    1,455.1 ps  37.2 ps   36     632.1 ps
``cfy_mask``   59,566     7,330.9       7,216   0       620.5 ps    1,456.5 ps  44.8 ps   34     587.3 ps
``cfy_enc``    60,808     7,398.2       5,249   0       817.5 ps    1,202.7 ps  36.1 ps   16     817.5 ps
``cfy_node``   63,144     7,456.6       3,551   0       336.1 ps    1,316.4 ps  35.6 ps   38     -202.2 ps
``cfy_jobq``   81,224     12,482.2      14,069  5       712.5 ps    1,299.9 ps  -0.7 ps   29     576.6 ps
``cfy_lpn``    91,432     11,196.8      5,978   0       453.3 ps    1,370.1 ps  35.6 ps   38     382.5 ps
``cfy_mpu``    106,486    11,873.5      5,034   0       313.7 ps    1,307.5 ps  31.6 ps   37     352.0 ps
``cfy_lmem``   167,468    23,245.8      15,346  46      438.1 ps    1,419.0 ps  2.6 ps    6      725.2 ps
``cfy_llrin``  248,647    29,977.3      27,385  0       1,159.3 ps  1,414.7 ps  35.8 ps   19     533.4 ps
``cfy_path``   293,752    36,641.1      10,078  19      493.5 ps    1,275.9 ps  -2.0 ps   33     -113.9 ps
Total          1,214,377  152,629.2     96,460  70      313.7 ps    643.0 ps    -2.0 ps
=============  =========  ============  ======  ======  ==========  ==========  ========  =====  ==========

The macros are 5 fakeregfile_128x64 in ``cfy_jobq``, 46 fakeregfile_32x46
in ``cfy_lmem`` and 19 fakeregfile_128x64 in ``cfy_path``. The WC setup
slack is positive in every group, with no TNS, and every group but
``cfy_mpu`` (313.7 ps) is at or above the 333 ps aim. BC hold is negative
in ``cfy_path`` (-2.0 ps) and ``cfy_jobq`` (-0.7 ps), on a register that
writes a RAM macro in the same unit, with ideal clocks before clock tree
synthesis. The run of commit e3f6f72, with the RTL before the status
change, had the same worst figure and the same groups within 60 ps
(``cfy_seq`` 925.6 ps, ``cfy_lpn`` 395.2 ps, ``cfy_lmem`` 434.5 ps).

The worst WC setup paths across units are listed in the table below, one
per pair of start and end unit, up to 550 ps. The delay column splits the
arrival time among the units along the path, the clock-to-output delay of
the start register included.

==========  =====  ======================  ==========================================
WC setup    Depth  Delay by unit           Start and end point
==========  =====  ======================  ==========================================
313.7 ps    37     ``cfy_path`` 889 ps,    ``u_ptr.slot_of_pos_o`` of ``cfy_path``,
                   ``cfy_mpu`` 1,010 ps    through the look-ahead select, to a pair
                                           register of ``cfy_mpu``
336.1 ps    38     ``cfy_seq`` 143 ps,     Capture width register of ``cfy_seq``
                   ``cfy_node`` 1,725 ps   to a group register of the least-reliable
                                           search of ``cfy_node``
438.1 ps    6      ``cfy_seq`` 1,496 ps,   Read row register of ``cfy_seq`` to the
                   ``cfy_lmem`` 254 ps     forwarding flag of ``cfy_lmem``
453.3 ps    38     ``cfy_path`` 429 ps,    End FIFO of ``cfy_path`` through
                   ``cfy_seq`` 132 ps,     ``cfy_seq`` to the all-frozen update of
                   ``cfy_lpn`` 1,189 ps    ``cfy_lpn``
493.4 ps    33     ``cfy_mpu`` 108 ps,     PU output register to a group register
                   ``cfy_node`` 1,602 ps   of the least-reliable search
541.0 ps    37     ``cfy_path`` 429 ps,    End FIFO of ``cfy_path`` through
                   ``cfy_seq`` 132 ps,     ``cfy_seq`` and the partial-sum look-up
                   ``cfy_path`` 752 ps,    to an operand register of ``cfy_lmem``
                   ``cfy_lmem`` 360 ps
549.9 ps    39     ``cfy_mpu`` 340 ps,     Quad mode register of ``cfy_mpu`` through
                   ``cfy_mask`` 212 ps,    screening to the all-frozen update of
                   ``cfy_lpn`` 1,113 ps    ``cfy_lpn``
==========  =====  ======================  ==========================================

Every other pair of units has 608.5 ps or more. The paths from the merge
valid register of ``cfy_lpn`` into ``cfy_lmem`` and ``cfy_path``, which were
the worst before the release-flag copies of Section 4.7, now have 667.3 ps
(to the LL bank macros, from the release copy of the information output) and 608.5 ps (to
``u_ptr.take_pos_q``). The ``cfy_mpu`` path is the look-ahead select, which
stays listed as missed after two attempts (Section 5).

Three unit groups miss the aim alone and are judged in the design, because
a unit alone assumes 30% of the cycle on each side of its ports. Their
figures alone and in the assembled netlist of this run are listed in the
table below.

=====================================  =========  ==========  ==================================
Path                                   Alone      Assembled   Start and end in the design
=====================================  =========  ==========  ==================================
``cfy_node``, ``cap_width_log2_i`` to  -202.2 ps  336.1 ps    Capture width register of
the search group registers                                    ``cfy_seq`` to the same registers
``cfy_node``, ``cap_lane_*_i`` to the  n/a        493.4 ps    PU output register of ``cfy_mpu``
search group registers                                        to the same registers
``cfy_path``, ``stage_i`` to           -113.9 ps  835.2 ps    Staging register of ``cfy_node``
``psum_l1_lo_o`` (node-end bypass)                            to an operand register of
                                                              ``cfy_lmem``
=====================================  =========  ==========  ==================================

The worst ``cfy_node`` path alone runs from its capture width port, so the
n/a entry is the second port of the same end points, read from the path
table above. The ``cfy_seq`` port path from ``surv_info_i`` to
``sym_req_valid_o``, below the aim alone in earlier runs, has 366.7 ps
alone in this run.

The timing step of this run took 11 min at 6.7 GB peak, and the run took
25 min in all, with a layout and gate-level builds beside it. That of the
e3f6f72 run took 27 min and the run 35 min.

Earlier runs of the 1.2 RTL are listed for the record. The run of commit
9884695 synthesized every unit in 80 min (``cfy_path`` 76 min) and had
111.0 ps worst, from the list size register of ``cfy_lpn`` through
``cfy_seq`` to the node class register of ``cfy_mask``. The run of commit
07307ba, with the registered configuration of ``cfy_mask``, the rank stage
of ``cfy_lpn`` on its own list state and the one-hot slot copy of the
look-ahead, had 7.5 ps worst on the path from the merge valid register of
``cfy_lpn`` through the symbol compare of ``cfy_seq`` to the node class
register of ``cfy_mask``. ``cfy_seq`` of commit f3cc1ad chose its look-up
symbols from registered state, and the runs of commits f3cc1ad and d1c6900
(every unit synthesized again in 114 min, same figures) had 154.9 ps worst,
with ``cfy_lmem`` at 154.9 ps and ``cfy_path`` at 163.2 ps, both from the
merge valid register of ``cfy_lpn``, and ``cfy_mpu`` at 311.0 ps. The runs
of commits 4ecf250 (117.1 ps) and e1fff04 (212.9 ps) are described in
Section 4.7. The run of commit 7d9f1c0 (release 1.1 RTL) had -444.8 ps, on
the list size register of ``cfy_mpu`` through screening into ``cfy_lpn``.
The port paths judged in the design were read from the assembled netlist
with an OpenSTA script that reports the worst path through the named unit
ports at WC in the d1c6900 run, and from the table of paths across units
in the runs of commits e3f6f72 and 613ade9.

4.2 Units alone
---------------

The figures alone of the shipped RTL are those of the last column of the
table in Section 4.1, from the same netlists, but for ``cfy_jobq`` and
``cfy_regs``. Those two changed after that run, for the ring index rule and
the held descriptor requests, and were synthesized alone on commit 9451996
by ``make synth-unit``. ``cfy_jobq`` has 80,535 cells, 14,071 flops and
five macros (three fakeregfile_128x64, two fakeregfile_64x64), 462.8 ps WC
setup on a path from its abort index port (24 cells), 781.8 ps BC setup
and -0.8 ps BC hold on a register to macro path before the clock tree.
``cfy_regs`` has 2,714 cells and 410 flops, 418.9 ps WC setup from
``paddr_i`` to ``pslverr_o`` (11 cells) and 664.6 ps BC setup. The units
synthesized alone by ``make synth-unit`` in earlier runs are listed in the
table below. A unit alone assumes 30% of the cycle on each side of its
ports, which is not what its neighbour uses, so port-to-port and
port-to-register paths are pessimistic here.

=============  ========  ======  =====================  ==========  =====  ==========
Unit           Cells     Flops   Macros                 WC setup    Depth  BC setup
=============  ========  ======  =====================  ==========  =====  ==========
``cfy_regs``   2,715     406     none                   389.5 ps    11     646.8 ps
``cfy_seq``    2,206     361     none                   451.7 ps    8      685.7 ps
``cfy_pcms``   3,145     379     none                   1,040.2 ps  10     1,309.3 ps
``cfy_crc``    12,240    549     none                   787.7 ps    n/r    1,185.7 ps
``cfy_mask``   59,278    7,205   none                   587.3 ps    8      742.5 ps
``cfy_enc``    60,808    5,249   none                   817.5 ps    16     1,202.7 ps
``cfy_jobq``   77,908    14,272  3 fakeregfile_128x64   587.4 ps    n/r    858.3 ps
``cfy_lpn``    94,197    5,943   none                   374.8 ps    24     987.7 ps
``cfy_mpu``    106,486   5,034   none                   352.0 ps    27     977.8 ps
``cfy_node``   53,358    3,537   none                   488.7 ps    28     1,046.5 ps
``cfy_lmem``   167,468   15,346  46 fakeregfile_32x46   725.2 ps    4      811.5 ps
``cfy_path``   245,931   9,962   19 fakeregfile_128x64  158.3 ps    18     n/r
``cfy_llrin``  246,099   27,468  none                   632.3 ps    20     1,107.1 ps
=============  ========  ======  =====================  ==========  =====  ==========

An entry of n/r was not recorded in that run. ``cfy_regs`` and ``cfy_lpn``
are of their RTL with the g look-ahead, and ``cfy_mpu`` and ``cfy_lmem`` of
the RTL described below. ``cfy_jobq`` is of the shared read
buffer, before the table fetch changes of the front end. ``cfy_crc`` is of
release 1.0, and its RTL has changed since. ``cfy_seq`` was not
synthesized again by ``make synth-unit`` after the look-ahead, and
``cfy_path`` and ``cfy_llrin`` were not synthesized again at full size by
it (``cfy_llrin`` is in Section 4.3). The figures alone of all three on the
shipped RTL are those of Section 4.1.

``cfy_node`` is of its first version, alone before it was instantiated.

``cfy_lpn`` is of the 1.2 RTL with the node inputs. The position of the
least all-frozen sum is registered beside the sums, inactive positions are
dropped in the rank stage from the list state of the unit, the hypothesis
costs are compared without their valid flags, the ranks are counted on a
tree of adders, and the low part of the offset is a carry-select adder. Its
worst path alone runs from the all-frozen sums to the ``offset_o`` port
(374.8 ps, 24 cells), and every other output port has at least that. The
normalization has 462.1 ps, from the ``scr_cost_i`` port to the registered
position of the least all-frozen sum, and the ranking stage has 465.9 ps,
from the ``scr_cost_i`` port into a rank register. The unit run of the
fast-node RTL before these changes had 306.0 ps, on a path from the list
state to ``offset_o``.

``cfy_mask`` is of the 1.2 RTL, with the node classes and the registers of
the symbol size, code size and table half. Its worst path alone runs from
the ``slot_of_pos_i`` port through the slot select to the ``scr_cost_o``
port (587.3 ps, 8 cells), with the port delays assumed alone on both sides.

``cfy_mpu`` is of the RTL with the pass op, the f compare without a zero
test and the look-ahead select that takes the decision ports last
(Microarchitecture, Section 5.5). Its worst path runs from the ``opnd_a_i``
port through a leaf PU and the pair adders into a pair register. The paths
from the ports that face a register of a neighbour were timed on the same
netlist with ``report_checks``, with the input delay of Section 2, as
listed in the table below.

=========================  ==========================  ========  =====
From                       To                          WC setup  Cells
=========================  ==========================  ========  =====
``opnd_a_i``               Pair register               352.0 ps  27
``apply_hyp_i``            Pair register               412.7 ps  26
``apply_source_i``         Pair register               551.9 ps  22
``opnd_a_i``               PU output register          563.5 ps  21
``apply_source_i``         PU output register          592.5 ps  19
=========================  ==========================  ========  =====

The 1.2 RTL before the pass op and these changes had 445.4 ps alone, on a
path from ``apply_source_i`` into a pair register.

``cfy_lmem`` registers its operand sources one-hot (Microarchitecture,
Section 5.3). Its worst path runs from the ``pu_out_i`` port to
``opnd_b_o`` (4 cells, 725.2 ps), and the source registers reach
``opnd_b_o`` in 362.5 ps, of which three buffers carry their fan-out. The
RTL before this change had 653.7 ps alone, and 592 ps from the fold register
to ``opnd_b_o`` in the run of Section 4.1. Its worst hold is -10.0 ps, from
the ``op_rd_hi_row_i`` port straight to the read address of an LL bank
macro, with the 40 ps minimum input delay of Section 2 against the 50 ps
hold time of the macro.

The text below describes release 1.1.

``cfy_mpu`` of release 1.1 registers the list and symbol size,
which removed the path from the ``cfg_i`` port that had 1.5 ps, and at
M = 1 takes its costs from the leaf output register and a magnitude
register beside it. Its worst path alone now runs from the ``opnd_a_i``
port through a leaf PU, the leaf-lane select and the stage-one adders into
the output register of a pair lane, which a leaf cycle writes but does not
use (32 cells, 61.1 ps). It was not fixed in the time left. Before these
changes ``cfy_mpu`` had grown by the look-ahead registers (both g values
and the partial sums of every lane, 2,176 flops) and the select by source
slot. In the design the operand ports come from the operand registers of
``cfy_lmem`` or the PU output register through one select, so the 666.6 ps
input budget assumed alone overstates them, but that has not been shown by
a full synthesis of this RTL. ``cfy_path`` has 158.3 ps alone at full size
in the table above, on a ``cfg_i`` path that has since been registered. On
the shipped RTL it has 493.5 ps in the assembled design and -113.9 ps alone
(Section 4.1).

``cfy_lpn`` of release 1.1 ranked M = 1 in the cycle the costs arrive.
Its worst path alone ran from the all-frozen sums of the normalization to
the ``offset_o`` port (26 cells), below the aim with the 666.6 ps output
delay assumed alone, and the ranking stages had 334.5 ps. Before that
change the unit had 408.5 ps.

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
``cfy_llrin``  90,399 (246,099)   10,296  none                   663.6 ps    n/r
``cfy_jobq``   93,608 (93,874)    17,260  3 fakeregfile_32x46    564.9 ps    858.3 ps
=============  =================  ======  =====================  ==========  ==========

These reduced figures are of earlier RTL, ``cfy_mpu`` before its stage-two
cost register and its look-ahead. ``cfy_llrin`` of the shipped RTL
synthesizes at the reduced size to 89,338 cells and 10,323 flops
(Section 6.3).
``cfy_jobq`` hardly depends on the capacity, so it does not come under
40,000 cells this way. A reduced build leaves out the 128-lane operand
crossbar and PU array, the L = 8 merge of ``cfy_lpn`` and the deeper select
and compare trees of N = 1,024. Those are the paths that are hardest to time
and route, so reduced figures are optimistic for them.

The RAM wrappers keep an array of at most 4,096 bits in flops and map a
larger one to the smallest macro shape that it fills to the wrapper's
least use. At the reduced size the frozen-set staging RAM (1,024 bits) and
one survivor RAM are therefore flops, while each LL bank (5,120 bits) stays
in 24 fakeregfile_32x46 at 29% use.

The reduced top, synthesized with the RAMs in flops (496,946 cells), passes
the gate-level reset check of Section 6.

4.4 Full design with the look-ahead
-----------------------------------

A second ``make synth`` of the full design, of commit 799ee58, which adds
the g look-ahead, the shared read buffer of ``cfy_axi_rd``, the RAM wrapper
flop fallback and the register rules to the RTL of Section 4.1, was started
with a layout, the continuous-integration checks and acceptance runs beside
it. It was stopped after 1 h 26 min, in abc, before it wrote a netlist, so
the full design with the look-ahead has no timing figures. Its new paths
are timed in ``cfy_mpu`` and ``cfy_lmem`` alone (Section 4.2) and in the
layout of ``cfy_seq`` (Section 6.1).

A third run, of commit 265a32c, which also holds the front-end and
``cfy_lpn`` changes, was started alone among the large runs, with two
layouts, the continuous-integration checks, acceptance runs and unit
builds beside it. After two hours it was still in abc and had written no
netlist, so release 1.1 has no figure of the full design either. The
changes of release 1.1 after that commit (the job fetch-ahead, the M = 1
cost path, the shared functions and the split of ``cfy_llrin_frame``) were
not part of it.

4.5 Arrays of the front end and the job queue
---------------------------------------------

The arrays of ``cfy_jobq`` over 1,024 bits are listed in the table below, at
full size. The reduced size differs only where noted.

=====================  ==================  =============================  ==============================================
Array                  Bits                Organization                   Depth
=====================  ==================  =============================  ==============================================
``u_axi_rd.u_buf``     12,480 (96 × 130)   ``cfy_ram_1r1w``, 3            Regions of 16, 32, 32 and 16 beats
                                           fakeregfile_128x64             (descriptor, table, combining buffer,
                                                                          encoder). One burst for the descriptor and
                                                                          encoder ports, two for the table and
                                                                          combining ports to cover the round trip of
                                                                          their reads at 12 cycles of read latency
                                                                          (Microarchitecture, Section 3)
``u_tab.u_stage``      4,096, reduced      ``cfy_ram_1r1w``, flops        Four table entries of NMAX/128 frozen-set
                       1,024                                              beats
``u_res.u_data``       2,048 (16 × 128)    ``cfy_fifo``, flops            One 16-beat result write burst
=====================  ==================  =============================  ==============================================

The read data of the four AXI read ports is held in one RAM, in a fixed
region per port, with a two-entry output stage per port (4 × 260 bits of
flops). Each port reserves space in its region before its AR is issued, and
the RAM read port serves, round robin, only ports whose output stage has
room, so a stalled consumer fills only its own region and never holds back
another port. Four 16-beat flop FIFOs (8,320 bits) held this data before.
No other array of ``cfy_jobq`` reaches 1,024 bits.

The arrays of ``cfy_llrin`` over 1,024 bits are listed in the table below.

==========================  ======================  ===============================================
Array                       Bits (full, reduced)    Depth
==========================  ======================  ===============================================
Accumulator bank, ×2        10,240, 2,560 each      One 10-bit accumulator per codeword position,
                                                    16 lanes for 16 LLRs per beat, so repetition
                                                    up to 8N sums in place. Two banks, so one
                                                    candidate is received while the other waits
                                                    for the pre-computation
Written flags, ×2           1,024, 256 each         One per position, so positions never received
                                                    read as 0 or the largest value without a
                                                    clearing pass
==========================  ======================  ===============================================

The banks are per-lane flop arrays, the exception of the memory rules for
arrays that need a read-modify-write on every lane in every cycle. The part
of ``cfy_llrin`` that does not depend on N is logic the function needs. In a
generic-gate count of the reduced unit (36,325 cells, RAM bits excluded),
the rate-recovery route takes 15,774 cells for its 16 × 16 lane crossbar and
16 sub-block map look-ups, needed below N = 512, where a sub-block is
narrower than a beat. Each bank takes 4,904 cells for its lane adders,
forwarding and written-flag reads, and the frame control 6,299 cells with
its two prepare entries and the overlap comparators of the combining reads.
The rest is the input skid buffer, the 32 channel-LLR converters (round,
shift and clamp) and the read registers. The finish stage and its output
queue now keep only the token fields that ``cfy_seq`` reads.

4.6 Survivor release paths
--------------------------

The survivors of a decision leave the merge valid register of ``cfy_lpn``
(Section 4.1) and reach three units in the same cycle: the op issue of
``cfy_seq``, which drives the LL bank read enables of ``cfy_lmem`` when an op
issues with a look-ahead decision, the decision registers of ``cfy_ptr`` in
``cfy_path``, and the symbol look-up of ``cfy_mask`` through ``cfy_seq``.

``cfy_ptr`` pairs the new list positions with the slots of the old ones
one-hot. The ranks of the takers and of the dropped positions are one-hot
counts added as a tree, and each decision register takes its value through
one AND-OR level, where the encoded owner position used to select through a
priority chain. The registers and their values are the same as before, no
register is added, and the cycle counts are unchanged.

A second change, of commit 23ddea9, read the LL banks of ``cfy_lmem`` in
every cycle whose op descriptor named a level above level 1 and a row inside
the bank, so that the read enables no longer waited for the op valid. It was
taken out again in commit f2cb464, because the row bits of the descriptor
already drive the addresses of all 46 macros through two cells of
``cfy_seq`` (1,416 ps), and the AOI21x1 of the range check added 1,329 ps
on top, for -649.2 ps in the assembled netlist. The read enables of
``cfy_lmem`` are therefore those of Section 4.1.

The figures of the units alone, from ``make synth-unit``, are listed in the
table below. The rows of commit d1c6900 (among the earlier runs of
Section 4.1) are the figures alone of its ``make synth`` run, except
``cfy_ptr``, which was synthesized alone as the top.

=============  =======  =========  ==========  =====  ==============================================
Unit           Commit   Cells      WC setup    Depth  Worst path
=============  =======  =========  ==========  =====  ==============================================
``cfy_ptr``    d1c6900  8,741      602.2 ps    21     ``surv_i`` to ``owner_fork_q``
``cfy_ptr``    23ddea9  7,770      739.6 ps    15     ``surv_i`` to ``take_pos_q``
``cfy_path``   d1c6900  277,841    141.7 ps    28     ``u_psum`` level register to
                                                      ``psum_lanes_o``, ``u_ptr`` 309.3 ps
``cfy_path``   23ddea9  283,427    121.6 ps    28     ``u_psum`` level register to
                                                      ``psum_lanes_o``, ``u_ptr`` 443.3 ps
``cfy_lmem``   d1c6900  167,468    725.2 ps    4      ``pu_out_i`` to ``opnd_b_o``
``cfy_lmem``   23ddea9  166,198    405.8 ps    1      ``op_rd_hi_row_i`` to the read enable of the
                                                      upper bank
=============  =======  =========  ==========  =====  ==============================================

The ``psum_lanes_o`` path of ``cfy_path`` is in ``cfy_psum``, which neither
commit touches, and it moved by 20.1 ps between the two syntheses.

The unit netlists of the d1c6900 run, with ``cfy_lmem`` and ``cfy_path``
replaced by those of commit 23ddea9, were timed together by
``make synth-timing`` (13.6 min, 6.6 GB). ``syn/report.py`` refuses this
mix, because the stamps differ from the run's, so the figures below were
read from the timing report. They are listed with those of the d1c6900 run
in the table below.

==============  ==========  ==========  ==========================================
Group           d1c6900     Mixed       Worst path in the mixed netlist
==============  ==========  ==========  ==========================================
``cfy_path``    163.2 ps    302.5 ps    Merge valid register of ``cfy_lpn``
                                        (802 ps) to ``u_ptr.owner_hyp_q``
                                        (1,108 ps), 41 cells
``cfy_mpu``     311.0 ps    299.8 ps    ``u_ptr.owner_source_q`` of ``cfy_path``
                                        to a pair register of ``cfy_mpu``
``cfy_lmem``    154.9 ps    -649.2 ps   Read row register of ``cfy_seq`` to a
                                        read enable of the lower bank
==============  ==========  ==========  ==========================================

The ``cfy_path`` group gains 139.3 ps from the one-hot pairing and stays
below the aim. The rest of the path is the merge valid register of
``cfy_lpn`` and its buffer tree, which also selects the survivor outputs of
the list state, and the survivor inputs of ``cfy_path``. The ``cfy_lmem``
row is of the change that was taken out again.

4.7 Steps to the shipped RTL
----------------------------

``make synth`` was run on an earlier form of the shipped RTL, with the node-end bypass of
``cfy_psum``, the short-path update beside a decided symbol in ``cfy_lpn``,
the one-hot slot pairing of ``cfy_ptr`` and the combining read changes of
``cfy_llrin`` and ``cfy_jobq`` (commit 4ecf250, whose RTL is that of commit
6ed59ae). The units whose RTL is unchanged since commit d1c6900 were taken
from that run by their stamps. Its figures are listed in the table below.

=============  =========  ==========  ==========  ========  =====  ==========
Unit           Cells      WC setup    BC setup    BC hold   Depth  Alone
=============  =========  ==========  ==========  ========  =====  ==========
``cfy_seq``    3,313      731.9 ps    1,507.7 ps  28.3 ps   30     390.7 ps
``cfy_jobq``   80,637     738.7 ps    1,307.1 ps  -0.7 ps   29     564.0 ps
``cfy_lpn``    92,248     458.9 ps    1,376.9 ps  37.3 ps   36     364.0 ps
``cfy_mpu``    106,486    402.6 ps    1,347.8 ps  31.6 ps   38     352.0 ps
``cfy_lmem``   167,468    117.1 ps    1,237.9 ps  2.6 ps    26     725.2 ps
``cfy_llrin``  247,489    1,082.1 ps  1,408.7 ps  35.8 ps   21     509.3 ps
``cfy_path``   292,209    305.3 ps    1,268.6 ps  -2.0 ps   43     -198.2 ps
Total          1,204,233  117.1 ps    643.0 ps    -2.0 ps
=============  =========  ==========  ==========  ========  =====  ==========

The other units were taken from the d1c6900 run. The worst WC setup slack of
the design is 117.1 ps, with no TNS, so setup is met everywhere, but two
groups stay below the aim. ``cfy_lmem`` has 117.1 ps from the merge valid
register of the L = 4 tree of ``cfy_lpn`` (790 ps there) through ``cfy_seq``
(485 ps) to the read enables of the LL bank macros (780 ps), the worst path
of the d1c6900 run (Section 4.1) with another list size as its start, and
237.4 ps from the end FIFO of ``cfy_path`` through ``cfy_seq`` and the partial-sum look-up of
``cfy_psum`` (998 ps), which now takes a node's codeword beside its write,
to an operand register of ``cfy_lmem``. That path had 698.2 ps before the
node-end bypass. ``cfy_path`` has 305.3 ps from the merge valid register of
``cfy_lpn`` to ``u_ptr.owner_hyp_q``. ``cfy_mpu`` is above the aim
(402.6 ps), after the one-hot slot pairing shortened the slot registers
that feed its look-ahead select.

Alone, ``cfy_path`` has -198.2 ps on the port to port path from
``stage_i`` to ``psum_l1_lo_o``, the node-end bypass, with the 30% port
budgets on both sides. In the design that path starts at the staging
register of ``cfy_node`` and ends at an operand register of ``cfy_lmem``,
and it has 741.7 ps.

Each output of ``cfy_lpn`` and each wide select inside it (the list state,
the offset and key selects, the busy flag) now takes its own registered
copy of the release flag, loaded from the next value of the merge tree's
valid, and the outputs of the all-frozen update take copies of its flag in
the same way. Yosys merges flops with the same inputs when ``keep`` is only
on their nets (checked on a two-flop case), so the copies carry ``keep`` on
their ``always_ff`` blocks, which a three-flop case through the flow's
synthesis kept apart. With the release-flag copies alone (commit e1fff04)
``make synth`` gives 212.9 ps worst, ``cfy_path`` 487.5 ps (from 305.3) and
``cfy_lmem`` 310.4 ps on the path from the update flag, whose copies came
after. The node-end bypass of ``cfy_psum`` was then fed from the staging
register (commit 5c93c83). Both last changes are in the run of
Section 4.1, where ``cfy_lmem`` has 438.1 ps and ``cfy_path`` 493.5 ps.

5. Open timing items
====================

In the assembled netlist of the shipped RTL (Section 4.1) only ``cfy_mpu``
is below the 333 ps aim, at 313.7 ps on the look-ahead select from the slot
registers of ``cfy_ptr`` in ``cfy_path`` to the pair registers of
``cfy_mpu``. Two attempts were made on that path (the one-hot slot copy of
the look-ahead and the one-hot slot pairing of ``cfy_ptr``), and it stays
listed as missed. ``cfy_node`` is 3.1 ps above the aim on the path from the
capture width register of ``cfy_seq`` through the lane mask into the group
registers of the least-reliable search, and it is the unit with the least
margin for placement after ``cfy_mpu``.

Alone, ``cfy_node`` (-202.2 ps) and ``cfy_path`` (-113.9 ps) miss on port
paths, which have 336.1 ps and 835.2 ps in the design. BC hold is -2.0 ps in
``cfy_path`` and -0.7 ps in ``cfy_jobq`` before clock tree synthesis. The
assembled design has not been placed, so the wire delay of the paths
across units is not known.

6. Layout
=========

``make pnr`` runs the stock OpenROAD flow to a routed layout for each unit of
``PNR_UNITS``, one at a time, from ``syn/config.mk`` and ``syn/cfy_top.sdc``
(the same files as synthesis). ``REDUCED=1`` lays out at the reduced
capacity, into the ``reduced`` flow variant. Each layout is then timed at WC
and BC with extracted parasitics and propagated clocks, and
``syn/report.py --pnr`` fails on a missing report or metric, an unparsed
line, a clock period other than 2,222 ps, an unrouted net, a router DRC
violation, negative setup or hold slack at either corner, or, for a unit, a
corner without paths from ``rst_ni``. For the units of ``GATE_UNITS``,
``dv/gate/reset_check.py`` then simulates the routed netlist in Icarus from
X with the ASAP7 cell models and checks that every control output is known
after reset. ``make pnr-time`` times and summarizes units already laid out
again, without the flow.

6.1 Units laid out
------------------

The full design cannot be laid out here (Section 7), so units are laid out
alone. The units laid out on the shipped RTL are listed in the table below,
with slacks as WC and BC. ``cfy_seq``, ``cfy_pcms`` and ``cfy_crc`` are
whole and ``cfy_node`` is reduced, all laid out on commit 630ef84, whose
RTL of these units ships. ``cfy_regs`` is whole, on commit ff0a6b8. Each
run had up to two other layouts beside it, with ``PNR_CORES`` of 2 or 3.

=============  =========================  ==========  ===========  ================  ============  ===  ==========
Unit           Cells (synthesis, routed)  Area (um2)  Utilization  Setup (ps)        Hold (ps)     DRC  Run time
=============  =========================  ==========  ===========  ================  ============  ===  ==========
``cfy_seq``    3,282 and 4,472            546.2       46.2%        215.5, 576.6      15.0, 15.0    0    10 min
``cfy_regs``   2,714 and 3,648            422.6       46.0%        168.6, 550.5      35.8, 30.8    0    8 min
``cfy_pcms``   3,145 and 3,849            470.7       44.6%        986.7, 1,292.0    43.3, 31.4    0    6 min
``cfy_crc``    32,658 and 33,254          3,788.2     40.7%        484.6, 694.5      28.4, 29.9    0    56 min
``cfy_node``   26,771 and 30,967          3,594.8     44.1%        -179.5, 731.2     41.1, 23.4    0    45 min
=============  =========================  ==========  ===========  ================  ============  ===  ==========

Every net is routed in each. The routed counts include tap, tie and port
buffer cells. The timing of each layout includes the paths from the unit's
``rst_ni`` (Section 2), whose worst slacks are listed in the table below as
WC and BC. Only ``cfy_regs`` has paths from ``rst_ni`` to data pins and
outputs, through ``pready_o``, the write enables and the read data.

=============  ================  ==============  ====================  ==================
Unit           Recovery (ps)     Removal (ps)    Reset to data, max    Reset to data, min
=============  ================  ==============  ====================  ==================
``cfy_seq``    1,089.5, 1,317.4  47.2, 46.5      none                  none
``cfy_regs``   1,227.2, 1,378.5  35.8, 40.0      461.3, 687.8          142.2, 82.2
``cfy_pcms``   1,388.0, 1,485.8  43.3, 37.6      none                  none
``cfy_crc``    1,409.9, 1,489.7  28.4, 29.9      none                  none
``cfy_node``   1,176.9, 1,358.1  41.1, 39.6      none                  none
=============  ================  ==============  ====================  ==================

The reset check of ``dv/gate/reset_check.py`` finds every control output
known in the routed netlists of ``cfy_seq`` (12), ``cfy_regs`` (4),
``cfy_pcms`` (4) and ``cfy_crc`` (2). ``cfy_node`` is not among the units of
that check.

The reduced ``cfy_node`` fails setup at WC by 179.5 ps (TNS -7,789.7 ps), on
paths from the port ``cap_width_log2_i`` through 36 cells into the group
registers of ``cfy_node_search`` and ``cfy_node_sum``, with the 30% input
budget of Section 2 in front of them. The same port paths fail in the unit's
synthesis alone (Section 4.1) and have 336.1 ps in the assembled design, in
which the capture width comes from a register of ``cfy_seq``. Every path
inside the unit has positive slack.

``cfy_enc`` at the reduced size (22,084 cells, 2,717.1 um2 at synthesis) was
synthesized, placed, given its clock tree and globally routed, in 29 minutes
at 0.9 GB peak, but its detailed routing was stopped, so it has no routed
figures and no reset check. ``cfy_mask`` (59,566 cells in the run of
Section 4.1) and ``cfy_path`` at the reduced size (Section 4.3) were not
started. ``cfy_llrin``, ``cfy_jobq`` and ``cfy_lmem`` stay above 40,000
cells even reduced and would need a layout by sub-unit, which was not
started either.

The reduced ``cfy_lpn`` and ``cfy_mpu`` were laid out from the RTL before
the M = 1 cost path (commit 265a32c for ``cfy_lpn``, 781249b for
``cfy_mpu``). Neither finished, and their figures after the clock tree and
after global routing, timed by the flow with estimated parasitics, are
listed in the table below.

=============  =========  ==========================  ================  ==============================
Unit           Instances  After the clock tree        After global      State
                          (setup, hold)               route (setup,
                                                      hold)
=============  =========  ==========================  ================  ==============================
``cfy_lpn``    37,463     85.0 ps, 0.0 ps             63.3 ps, 14.5 ps  Stopped by the memory limit
                                                                        half way through the first
                                                                        detailed-routing pass, at
                                                                        3,789 violations
``cfy_mpu``    46,628     0.1 ps, 9.6 ps              -6.0 ps, 20.8 ps  Detailed routing not finished
``cfy_mpu``,   45,879     135.8 ps, 9.8 ps            99.1 ps, 16.9 ps  Stopped by the memory limit at
second         (cells)                                                  70% of the first detailed-
attempt                                                                 routing pass, at 5,801
                                                                        violations and 12.9 GB
``cfy_lpn``,   30,144     258.6 ps, 37.8 ps           214.9 ps,         Stopped by the memory limit at
second         (cells)                                39.6 ps           70% of the third detailed-
attempt                                                                 routing pass, at 1,113
                                                                        violations and 9.4 GB
=============  =========  ==========================  ================  ==============================

The reduced ``cfy_mpu`` synthesizes to 44,273 cells, above the 40,000 aimed
at for a layout. Its first layout, with the port delays counted from the
clock port, stopped in the clock-tree step when the hold buffers for the
input paths reached the resizer's limit (Section 2). The ``cfy_lpn`` layout
used the constraints from the clock port and inserted 3,812 hold buffers.
Those first attempts were made with the constraints of that time, and
neither unit has a routed figure or a reset check.

The second attempt of the reduced ``cfy_mpu`` was made on commit d1c6900,
the RTL of the look-ahead select that ships, by ``make pnr PNR_UNITS=cfy_mpu
REDUCED=1 PNR_CORES=4``. Its setup and hold slack were positive after the
clock tree and after global routing, but detailed routing grew to 12.9 GB
in its first pass and was stopped by the machine's memory limit after
66 minutes, with the whole-design synthesis and test builds running beside
it. It has no routed figure and no reset check.

The second attempt of the reduced ``cfy_lpn`` was made on commit e3f6f72,
whose ``cfy_lpn`` RTL is that of the shipped design, by ``make pnr
PNR_UNITS=cfy_lpn REDUCED=1 PNR_CORES=4``, started alone at the beginning of
the run. Setup and hold slack were positive with no TNS after the clock
tree and after global routing (table above). Detailed routing took the
violations from 8,535 after its first pass to 1,113 at 70% of its third, and
was then stopped by the machine's memory limit at 9.4 GB, after 88 minutes
of detailed routing and 2 h 16 min in all, when the continuous-integration
checks and gate-level builds had started beside it. After two attempts the
reduced ``cfy_lpn`` stays listed with its figures after global routing, and
it has no routed figure and no reset check.

6.2 Reduced layouts
-------------------

A reduced layout (``REDUCED=1``) is of the unit built with ``CFY_REDUCED``.
It leaves out the logic that only the full capacity needs: the 128-lane
operand crossbar and PU array, the L = 8 merge of ``cfy_lpn``, the select and
compare trees of N = 1,024 and the wider counters and addresses. In
``cfy_enc`` the stream ports keep their width, while the codeword,
frozen-set and transform registers and the CRC steps shrink to N = 256.
Those are the widest and deepest parts of each unit, so the area, congestion
and worst paths of a reduced layout are optimistic for the full unit.

6.3 Gate-level simulation
-------------------------

Unit netlists are run in place of their RTL in three benches: the top-level
harness around the reduced top, the decode-core integration bench and the
path and CRC bench. The cell logic is taken from the TT liberty views for
Verilator, and ``dv/gate/cell_check.py`` first compares it, cell by cell,
with the ASAP7 Verilog models over 400 random cycles. A netlist is used only
with the RTL it was synthesized from, and a port that does not match its
connection fails the build. Cells have no delay, so these runs check the
logic of the netlists and their reset, not their timing.

``make gate-top REDUCED=1 NETLIST_UNITS="..."`` builds the top-level harness
around the reduced ``cfy_top`` with the named units taken from their reduced
netlists (``make synth-unit UNIT=name REDUCED=1``) and every other module
from the RTL, then runs the test ``gate_top`` of ``dv/gate/tests_gate.cpp``.
Any of the 13 units that ``cfy_top`` instantiates can be named. With
``NETLIST_UNITS`` empty the same build is made of the RTL alone, as the
reference.

The test first decodes nine jobs of three candidates, one job at each L of
1, 2 and 4 for each M of 1, 2 and 4, with N from 32 to 256 in every
rate-recovery mode and CRC lengths of 6, 11 and 16. The first and last
candidates of a job are noiseless, and the middle one is noisy at an Es/N0
of 2 dB or, in every second job, noise alone. Three encode jobs follow, one
per rate-recovery mode, and each is decoded back at L = 4. No fast-node
kind is enabled in these jobs.

Eight jobs of two candidates follow, which decode fast nodes and stop
early. They are listed in the table below. A fast-node job has a noisy
candidate at an Es/N0 of 2 dB and a noiseless one, on a code with E = N
whose frozen set holds a node of every kind that fits the job's list. The
code is drawn again until the model decodes a node of each enabled kind
fast. The kinds are set by the descriptor flags (Interface, Section 5.1).
Each job that enables a kind alone has a list and symbol size that no
other job has, so that the cover point of the kind at that size is reached
by that job only.

===  ===  =  =  ==  ========  ===============================================
Job  N    L  M  q   Kinds     Early-termination threshold
===  ===  =  =  ==  ========  ===============================================
1    256  4  2  2   All four  Off
2    256  2  4  16  All four  Off
3    128  1  4  3   Rate-0    Off
4    256  2  2  4   Rate-1    Off
5    64   4  1  2   REP       Off
6    256  1  1  1   SPC       Off
7    128  2  1  2   All four  Descriptor, the offset before a node of the
                              noisy candidate that raises it
8    256  2  2  3   None      DEF_ET, half the final offset of the noisy
                              candidate at 0 dB
===  ===  =  =  ==  ========  ===============================================

The noisy candidate of job 7 therefore stops at the end of that node
(Specification, Section 4.9.2), and that of job 8 after a walked symbol.
The descriptor threshold of job 8 is zero, so that only the DEF_ET register
can stop it, and DEF_ET is cleared after the job. The noiseless candidates
keep an offset of 0 and do not stop. The model is run on both stopping
candidates before they are sent, and the test fails if it does not stop
them.

The scoreboard compares every result record, status word, encoded packet
and counter with the model, as in the RTL runs. Its cover points are taken
from the model's decode of each checked candidate. The test fails unless
the point of each kind at the sizes of jobs 1 to 6, an early termination at
a node end and the early-termination status are reached, and it prints the
number of early terminations and of the nodes decoded fast in the model by
kind.

The reference build of commit 4ba8b82 passes at seeds 1 to 10, bit for bit,
with the results listed in the table below. It was run as
``make gate-top REDUCED=1 NETLIST_UNITS= GATE_JOBS=2 GATE_SEED=n``. Every
seed decodes 46 candidates, 30 in the first jobs and 16 in the fast-node
and stopping jobs, of which 2 stop early. The cycles are those of the whole
test from reset, and a run takes about 1 s.

====  ======  ==========  ============  ==================
Seed  Cycles  CRC passes  CRC failures  Early terminations
====  ======  ==========  ============  ==================
1     15,958  38          6             2
2     15,782  37          7             2
3     15,533  37          7             2
4     16,277  38          6             2
5     15,251  37          7             2
6     15,878  38          6             2
7     16,414  37          7             2
8     16,213  37          7             2
9     16,267  38          6             2
10    16,247  37          7             2
====  ======  ==========  ============  ==================

The same test was then run with every unit taken from a netlist of the
final RTL, synthesized at the reduced size before placement. The netlists
of ``cfy_jobq`` and ``cfy_regs`` are of commit 9451996, and those of
``cfy_seq`` and ``cfy_llrin`` of commit 613ade9, by ``make synth-unit
REDUCED=1``. The other nine are of ``make synth REDUCED=1`` on commit
a648ed6, except ``cfy_node``, by ``make synth-unit REDUCED=1`` on commit
e3f6f72, and the RTL of each of those units is the same in the shipped
design. Builds 1 and 4 ran ``cfy_regs`` and ``cfy_jobq`` of commit 613ade9,
before the ring index rule and the held descriptor requests, and build 6
runs the two of the shipped RTL. Each build ran ``gate_top`` and
``tb_reduced_smoke`` at seeds 1 to 10, by ``make gate-top REDUCED=1
NETLIST_UNITS="..." GATE_TOP_TESTS="gate_top reduced_smoke" GATE_JOBS=2
GATE_SEED=n`` with its own ``GATE_DIR``, beside a reference build of the
RTL alone of the same commit. The builds are listed in the table below.
Every run passed, bit-exact, in the same cycles as the reference build:
``gate_top`` in 15,345 to 16,478 cycles over the ten seeds, with 2 early
terminations in each, and ``tb_reduced_smoke`` in 9,053 cycles. Cells and
flops are those of the unit syntheses, the build time and memory are of
the first seed's build on a machine shared with a layout and other
builds, and the memory is the peak of the largest process. The newest
column gives the latest commit among the netlists of a build.

=====  ===============================  ================  =======  ==========  ======  ======
Build  Netlists                         Cells (flops)     Newest   Build time  Memory  Result
=====  ===============================  ================  =======  ==========  ======  ======
1      ``cfy_crc``, ``cfy_mask``,       70,628 (5,804)    613ade9  7.0 min     1.3 GB  pass
       ``cfy_regs``, ``cfy_seq``,
       ``cfy_pcms``, ``cfy_node``
2      ``cfy_mpu``, ``cfy_enc``,        98,107 (6,533)    a648ed6  11.3 min    1.6 GB  pass
       ``cfy_lpn``
3      ``cfy_path``, ``cfy_lmem``       107,224 (9,192)   a648ed6  9.6 min     1.6 GB  pass
4      ``cfy_jobq``                     92,201 (16,217)   613ade9  5.8 min     1.2 GB  pass
5      ``cfy_llrin``                    89,338 (10,323)   613ade9  6.2 min     1.3 GB  pass
6      ``cfy_jobq``, ``cfy_regs``       94,946 (16,629)   9451996  3.0 min     1.2 GB  pass
=====  ===============================  ================  =======  ==========  ======  ======

Build 1 also passed on commit e3f6f72, with the ``cfy_seq`` netlist of
commit a648ed6, before the status change.
The test drives no soft combining, abort or bus error, so the status
change of commit 613ade9 in ``cfy_seq``, ``cfy_jobq`` and ``cfy_llrin`` is
not exercised by it at gate level. It makes no SIZE write and no ring
disable either, so neither are the ring index rule and the held descriptor
requests.

The earlier netlist builds are listed in the table below. They ran the earlier
form of the test, the nine jobs and three encode jobs alone, and have not
been repeated with the fast-node and stopping jobs. All netlists are of
the RTL of commit 181207e, synthesized before placement, and every build
ran the test at seeds 1 to 10. Build time and memory were measured on a
machine shared with other runs, with the number of compiler jobs given,
and the memory is the peak of the whole build. Each of the twelve units
other than ``cfy_node``, which the harness did not yet take from a
netlist, runs as a netlist in exactly one build.

==========  ========================  ================  ====  ==========  ======  ======
Build       Netlists                  Cells (flops)     Jobs  Build time  Memory  Result
==========  ========================  ================  ====  ==========  ======  ======
Reference   none                      0                 1     8.4 min     n/r     pass
1           ``cfy_crc``,              66,600 (4,512)    1     24.4 min    2.2 GB  pass
            ``cfy_mask``,
            ``cfy_regs``,
            ``cfy_seq``,
            ``cfy_pcms``,
            ``cfy_mpu``
2           ``cfy_enc``,              90,718 (7,321)    1     21.1 min    2.5 GB  pass
            ``cfy_path``,
            ``cfy_lpn``
3           ``cfy_lmem``,             129,408 (17,510)  2     13.7 min    3.1 GB  pass
            ``cfy_jobq``
4           ``cfy_llrin``             90,399 (10,296)   2     11.2 min    2.6 GB  pass
==========  ========================  ================  ====  ==========  ======  ======

At each seed every build gives the same result as the RTL: 30 candidates
decoded (27 in the sweep and 3 decoded back) with 26 CRC passes and 4 CRC
failures, all bit-exact, in the same number of cycles as the RTL run
(10,795 to 12,037 cycles over the ten seeds). A run takes 2 to 6 seconds.

The reference build was measured by its largest process only (0.6 GB).
Verilator groups the C++ of the model into one file per compiler job, so a
build with one job compiles most of the model in a single process. Builds 1
and 2 ran with one job beside the unit syntheses. ``tb_reduced_smoke``,
which also refuses a job above LMAX and a candidate above NMAX, passes at
seed 1 on every build in 8,732 cycles, as on the RTL.

Only ``NMAX`` and ``LMAX`` of ``cfy_pkg`` are read by name
(``dv/tb/tb_public.vlt``), and the package stays RTL beside ``cfy_top``, so
no probe of the harness is skipped in these runs. The assertions of a unit
taken from its netlist are lost with its RTL, while those of ``cfy_top`` and
of the RTL units stay on. The netlists keep the RAM macros of synthesis
(24 fakeregfile_32x46 in ``cfy_lmem``, 5 fakeregfile_64x64 in ``cfy_path``
and 3 fakeregfile_128x64 in ``cfy_jobq``), and these are simulated from the
behavioral models of ``syn/gen_macro_stubs.py``. Verilator is two-state,
and flops without reset start from random values (``+verilator+rand+reset+2``),
so X propagation is not checked by these runs. No soft combining, abort or
bus error is driven by ``gate_top``, and the fast-node kinds are never taken
from DEF_FAST. No placed or routed netlist has been run.

``make gate-core NETLIST_UNITS="cfy_crc cfy_mask"`` builds the decode-core
integration bench (``dv/unit/core``) with those units taken from their
netlists (``make synth-unit``) and every other unit from the RTL, and checks
every result record bit for bit against the bench's reference decoder, as
in the RTL run. ``make gate-path NETLIST_UNITS=cfy_crc`` does the same with
the path and CRC bench, which draws CRC lengths up to 32. The runs, all on
netlists of release 1.0, are listed in the table below.

==============  ==================  ==================  ======  ==========  ======
Target          Netlists            Cells (flops)       Seeds   Candidates  Result
==============  ==================  ==================  ======  ==========  ======
``gate-core``   ``cfy_crc``         12,240 (549)        1       78          pass
``gate-core``   ``cfy_crc``,        12,240 (549),       1 to 3  78 each     pass
                ``cfy_mask``        33,087 (2,053)
``gate-path``   ``cfy_crc``         12,240 (549)        1 to 3  77 to 79    pass
==============  ==================  ==================  ======  ==========  ======

At seed 1 each run gives the same result as the RTL run of its bench: no
failure in the core bench, and 62 decoded candidates (49 CRC passes and 13
CRC failures), 12 early terminations and 4 aborts in the path bench. A build
takes about 9 minutes and 1.2 GB, and a run less than 30 seconds.

The core bench drives a CRC length of 0, so it checks ``cfy_crc`` on its
selection and early termination only. The CRC logic is checked by the path
bench. ``cfy_seq`` stays RTL in the core bench, which reads its cycle
counter by name. The core bench runs at full size only, and ``cfy_path`` has
not been synthesized for either bench (245,931 cells at full size).
``cfy_lmem``, ``cfy_lpn`` and ``cfy_mpu`` were not synthesized for these
benches, and no routed netlist has been run through a decode. The
edits of ``cfy_crc`` and ``cfy_mask`` since release 1.0 make the RTL check
of ``gate-core`` refuse those netlists until they are synthesized again.

The reduced top netlist (RAMs in flops, 496,946 cells, of an RTL before
release 1.0) passes the reset check from X in Icarus (``make gate-reset``):
every control output of ``cfy_top`` is known for 32 cycles after reset, in
254 s and 4.8 GB. The decode of the flattened top netlist
(``make gate-decode``) did not run, because its Verilator build did not
finish compiling.

7. Limits
=========

The synthesis timing is taken before placement. Clocks are ideal, so hold
slack is not meaningful until clock tree synthesis, and wire delay and
buffering are not included. Paths from the reset synchronizer are not timed
in that step, because its output drives every reset pin unbuffered (4,661
flops and the reset inputs of the RAM wrappers in the full run of Section
4.1). The synchronized reset also
reaches ports as data (for example ``pslverr_o`` through ``cfy_regs``), and
that path is left to the placed design. A layout on this machine fits about
60,000 cells in 18 GB and routes about 30,000 cells an hour when the machine
is otherwise idle, so the full design of about 1,000,000 cells is laid out only
unit by unit.

.. ===========================================================================
.. mutants.rst : mutation testing of the unit benches
.. ===========================================================================

==================================
Comfrey-SCL Mutation Testing
==================================

1. Method
=========

Mutation testing measures whether the unit testbenches notice a fault in the
RTL they exercise. One-line faults (mutants) are kept in
``dv/mutants/mutants.tsv``. Each one is applied to a copy of the repository
under ``build/mutants/<id>/`` and the unit test named in its row is run on that
copy. The shipped RTL is never edited. A mutant is killed when its test fails,
which includes a testbench cycle watchdog and a failed assertion.

2. Drawing the Lines
====================

``dv/mutants/draw.py`` draws the lines once with ``shuf``. The random source
is a byte stream made from a fixed seed (SHA-256 in counter mode), so the draw
can be repeated exactly from the same RTL.

Lines are drawn from ``rtl/core``, ``rtl/shell`` and ``rtl/common``. The top
level ``cfy_top.sv`` is left out, and so is ``cfy_rst_sync.sv`` because no
unit testbench instantiates it. A line is eligible when it is a complete
statement on one line that is built by the unit tests:

* a continuous assignment,
* a blocking or nonblocking assignment, also after a case label,
* an ``if`` or ``else if`` condition, with or without a statement on the same
  line.

Declarations, port and parameter lists, instance connections, loop headers,
comments, assertion macros, code under ``CFY_ASSERT_ON`` or ``SYNTHESIS``,
the ASAP7 macro branch of the RAM wrappers, generate conditions and the
``!rst_ni`` test of a flop are not eligible.

Eligible lines are split into two pools by the signal names they contain. A
condition is control when it tests a handshake, state, counter, pointer or
enable name. An assignment is control or data by the last known word of its
target name, so ``rd_ptr_q`` is control and ``pop_data_o`` is data. Fifteen
lines are taken from each pool. Every unit is limited to five rows, and to
three of one class, so that the faults are spread over the benches. The units
and the test that runs their mutants are listed below.

==========  ===============================================  =======================
Unit        Files                                            Test
==========  ===============================================  =======================
common      ``cfy_fifo``                                     ``unit_fifo_w8_d4``
common      ``cfy_skid``                                     ``unit_skid_w8``
common      ``cfy_rr_arb``                                   ``unit_rr_arb_n4``
common      ``cfy_ram_1p``                                   ``unit_ram_1p``
common      ``cfy_ram_1r1w``                                 ``unit_ram_1r1w``
common      ``cfy_lane_ram``                                 ``unit_lane_ram_reg``
regs        ``cfy_regs``                                     ``unit_regs``
jobq        ``cfy_jobq*``, ``cfy_axi_rd``, ``cfy_axi_wr``    ``unit_jobq``
llrin       ``cfy_llrin*``, ``cfy_pcms``                     ``unit_llrin``
enc         ``cfy_enc*``                                     ``unit_enc``
lpn         ``cfy_lpn*``, ``cfy_cmp_swap``                   ``unit_lpn``
lpn         ``cfy_mask``                                     ``unit_core_smoke``
node        ``cfy_node*``                                    ``unit_node``
core        ``cfy_seq*``, ``cfy_pu``, ``cfy_mpu``,           ``unit_core_smoke``
            ``cfy_l1_store``, ``cfy_lmem``
path        ``cfy_ptr``                                      ``unit_ptr``
path        ``cfy_psum``, ``cfy_trace``, ``cfy_path``,       ``unit_path``
            ``cfy_crc``
==========  ===============================================  =======================

A line in the combinational read branch of ``cfy_lane_ram`` is run with
``unit_lane_ram_comb`` and every other line of that cell with
``unit_lane_ram_reg``.

The lines of ``cfy_mask`` count towards the limits of the lpn unit, whose
screening inputs they produce, but are run with ``unit_core_smoke``. The lpn
bench leaves the node look-up outputs of ``cfy_mask`` unchecked, and the
core bench decodes fast nodes through them. Up to and including the draw of
m49 to m64 the map gave ``unit_lpn`` for these lines, so a repeat of that
draw with the present script gives the same rows except the test of m58 and
m60.

After a change of the RTL, ``draw.py --since COMMIT --count N`` draws N more
rows of each class from the lines added or changed since that commit. The
unit limits are counted within that draw alone, and the random source is
made from the seed and the commit. A draw that cannot fill its count under
the limits stops without adding a row, so a draw whose changed lines lie in
k units can take at most 3k rows of a class and 5k rows in all. ``--count``
is refused without ``--since``, because a full draw has no count of its own
and fills the table to fifteen rows of each class.

3. Operators
============

The fault is made by the first operator in the list below that applies to the
line, tried on the condition first and then on the right-hand side. A drawn
line where none applies is skipped with a message, and the next line is drawn.

====  ============  ==========================================================
No.   Name          Change
====  ============  ==========================================================
1     eq            ``==`` to ``!=`` or back
2     logic         ``&&`` to ``||`` or back
3     lt            ``<`` to ``<=`` or back
4     gt            ``>`` to ``>=`` or back
5     add           binary ``+`` to ``-`` or back, outside bit selects
6     bit           binary ``&`` to ``|`` or back, outside bit selects
7     const-bit     ``1'b1`` to ``1'b0`` or back
8     const-step    a sized or plain constant plus one (minus one at the top
                    of its range), outside bit selects
9     drop-not      a unary ``~`` removed
10    invert        an ``if`` condition ``c`` to ``!(c)``, or the select of
                    a ``?:`` to its negation
====  ============  ==========================================================

4. The Table
============

``dv/mutants/mutants.tsv`` is tab-separated with one row per mutant. It was
committed before any mutant was run. A row leaves it only when the mutant does
not build or its line is gone (``draw.py --remove ID``), and is then kept in
``dv/mutants/removed.tsv`` so that its line is not drawn again. Later draws
(``make mutants-draw``) only add rows. The columns are listed below.

==========  ==================================================================
Column      Content
==========  ==================================================================
id          ``m01`` upwards, never reused
file        RTL file, relative to the repository root
line        line number in that file
class       ``control`` or ``data``
operator    name from the operator list
old         the whole line as drawn
new         the whole line with the fault
test        test name from ``dv/tests.txt`` that is expected to kill it
result      ``killed``, ``equivalent``, ``survived``, ``no-build``,
            ``timeout`` or ``line-gone``, empty until run
waiver      empty, or the reason a survivor is accepted
==========  ==================================================================

The ``old`` and ``new`` text of a row never change. The test is the one the
unit map gives when the row is drawn. Only a survivor's test may change
afterwards, to a test that kills it, and the change is recorded in Section
6 with the survivor's result against the test drawn. m04 was moved to a new
test in this way, and m58 and m60 to ``unit_core_smoke``.

5. Running
==========

``make mutants`` runs ``dv/mutants/run.py`` over every row, at most three
copies at a time. ``MUTANTS_ARGS`` passes mutant ids or options to it
(``--update`` writes the results into the table). For every row the script
copies ``rtl``, ``dv``, ``include``, ``syn``, ``mk`` and the ``Makefile``,
finds the line by its ``old`` text (of several copies, the one nearest the
recorded line), replaces it
and runs the test command from ``dv/tests.txt`` with that test's wall-clock
limit. Each test named in the table is first run once on an unmutated copy,
and a mutant of a test that fails there is reported as ``baseline-fail``.

The unmutated copy of each test is kept until every mutant of that test has
run, and its build is the starting point of theirs. A mutant copy receives
that ``build`` folder with its time stamps but without its executables, and
Verilator is given ``dv/mutants/reuse_make.sh`` as its ``make``. The script
gives every generated file that is identical to the unmutated one (its
makefiles compared with the copy path replaced) the old time stamp, so only
the model files that the fault changed are compiled again, and the
testbench, the Verilator runtime and the rest of the model are linked as
they are. The simulator is always linked afresh. ``--no-reuse``, or
``--no-baseline``, builds every copy from scratch.

A test and its mutants form a chain, whose length is the test's time in the
last unmutated run (kept in ``build/mutants/durations.json``, or else its
wall limit) times one plus its number of mutants. The longest chain starts
first, and a mutant waits for the unmutated run of its test. Each mutant
runs only the test of its row, which is the unit bench that kills it. A
failed assertion ends the simulation at once, so many kills end well before
the full test would.

``--rev`` copies a committed revision (read with ``git archive``) instead of
the work tree, and ``--setup`` runs a shell command in each copy ahead of the
test. The result of a run is decided as shown below. Logs are kept in
``build/mutants/<id>.log``.

=============  ===============================================  ==========
Result         Condition                                        Kill
=============  ===============================================  ==========
killed         the test failed after the simulator was built    yes
survived       the test passed                                  no
no-build       no simulator was built (compile error)           no
timeout        the wall-clock limit was reached                 no
line-gone      the ``old`` text is no longer in the file         no
equivalent     the test passed and every task of the row's      no
               equivalence proof passed
=============  ===============================================  ==========

The target fails unless every mutant is killed, is proved equivalent, or is
a waived survivor. At most two survivors may be waived. Any other survivor
needs a new test, or a proof that it is equivalent to the original design.

A proof of equivalence is a miter in the manner of mcy, kept as
``dv/formal/mut_<unit>/<id>.sby``. The original unit and its mutant are
instantiated side by side on the same inputs, and the protocol of the
neighbours is written as assumptions. The mutant is made in the proof's work
folder by ``dv/mutants/mutant_src.py`` from the row of the table, with the
same search for the ``old`` text as above, so the proof fails once the line
is gone. When a mutant survives and its row has a proof, ``run.py`` runs
every task of the proof in a copy of its own, ahead of the runs still
waiting, with a wall-clock limit of 1,800 s a task (``--proof-timeout``).
Only a passed task counts, so a failed, undecided, timed-out or missing
proof leaves the row as ``survived``, and the target fails. The log is kept
in ``build/mutants/proof_<id>.log``. The proofs are not part of
``make formal``, because a proof leaves with its row.

6. Results
==========

Every mutant built, and none reached its wall-clock limit. The outcome of the
first run is summarized below, by class.

=================================  =======  ====  =====
Outcome                            Control  Data  Total
=================================  =======  ====  =====
Killed by the unit test drawn      13       14    27
Killed by a new test               1        0     1
Survived, waived as equivalent     1        1     2
No-build, time-out or line gone    0        0     0
=================================  =======  ====  =====

The three survivors of the unit tests and the action taken on each are listed
below.

=====  ==============================  ===============================================
Id     Line                            Follow-up
=====  ==============================  ===============================================
m04    ``cfy_jobq_tab.sv`` 559,        The load waits for both table halves to be busy,
       ``|half_free_q`` inverted       so no table is ever loaded. ``unit_jobq`` passes
                                       because its random aborts end every stuck job.
                                       ``dv/mutants/tests/jobq_no_abort.sh`` runs the
                                       same bench with aborts off and requires every
                                       job to finish, and fails on the cycle limit
                                       (test ``unit_jobq_no_abort``).
m14    ``cfy_llrin_frame.sv`` 478,     Equivalent. Only the reset value of
       reset ``fill_bank_q`` 1         ``fill_bank_q`` changes, and every use of it is
                                       qualified by a bank that ``ST_ALLOC`` has
                                       assigned, which writes the register first.
                                       No port of ``cfy_llrin`` shows the
                                       difference outside a cycle without valid, so
                                       no test can kill it. eqy cannot prove it
                                       either, because its partition proofs start
                                       from arbitrary register values, and the two
                                       designs differ only in the value after
                                       reset. Waived.
m28    ``cfy_psum.sv`` 64, upper bits  Equivalent. With ``m_log2`` = 1 the ``x_bit``
       of the M = 2 arm set            select reads ``x_bits[s][b%2]`` only, so the
                                       changed bits are never read. A Yosys ``sat``
                                       proof of the select confirmed it. Waived
                                       until its line was removed (below).
=====  ==============================  ===============================================

A full ``make mutants`` took about 17 minutes with three copies in
parallel, and the ``unit_path`` builds (about 5 minutes each) set the
length. Under a machine load of about 25 on eight cores a ``unit_path`` run
took about 9 minutes.

After a later change of the decode core and the encoder, the lines of m07
and m18 were gone, so both rows moved to ``dv/mutants/removed.tsv`` and a
second draw added m31 and m32. m32 (``cfy_regs.sv``, a reserved field of
ERR_CAPTURE read as one) is killed by ``unit_regs``. m31 (``cfy_lpn.sv``,
the capture of the symbol information on an information symbol inverted)
first survived ``unit_lpn``, because the captured value only differs when
the screening outputs change between pulses, which ``cfy_mask`` never does.
``unit_lpn`` now also runs the bench with ``+scramble_side``, which inverts
every screening output in the cycles without ``scr_valid``, and that run
kills m31. The table then held 28 killed rows and the two waived rows m14
and m28.

A later rework of the LLR framing, the job queue tables and the traceback
removed the lines of m02, m03, m09, m12, m14, m21 and m25. They moved to
``dv/mutants/removed.tsv``, which also ends the waiver of m14, and a third
draw added m33 to m39. The draw gave m39 a fault that cannot build
(``res_i.!record``), so m39 left the table as no-build, and a fourth draw
added m40.

Three of the new rows first survived. m40 (``cfy_regs.sv``, PRDATA driven in
any cycle without a write instead of only in the access phase of a read) is
now killed by ``unit_regs``, which checks that ``prdata_o`` is zero in the
setup phase, as the interface specification requires. m36
(``cfy_seq_sched.sv``, the first read row of a candidate taken at level 3
instead of 2) is killed by ``unit_core_smoke`` once the assertion that the
registered read row matches the issued op covers level-1 ops too. The row is
not used by a level-1 op, whose operands come from the level-1 store, so
only that invariant shows the fault. m38 (``cfy_axi_wr.sv``, ``fresh_q``
reset to one instead of zero) is waived as equivalent. ``fresh_q`` is loaded
from ``busy_q`` at every clock edge, and ``busy_q`` is zero from reset to the
first edge, so the reset value never reaches the arbiter request. That
waiver rests on this reasoning and not on a tool proof. The table now holds
two waived rows, m28 and m38.

m33 (``cfy_trace.sv``, a width cast one bit narrower) then failed to build
under ``-Wall`` in CI, so it moved to the removed rows and a fifth draw
added m41 (``cfy_crc.sv``, the polynomial and CRC length loaded in every
cycle except at candidate start). m41 changes ``poly_q`` only in the cycle
after a candidate starts, before any CRC update, so it survived
``unit_path``, ``unit_core_int`` and the top-level ``param_sweep``. It is
killed by ``unit_path`` once ``cfy_crc`` asserts that the registered
polynomial and length match the configuration in the cycle after each
start.

The symbol combination moved onto the PU adders and the pruning
configuration was registered at candidate start, which removed the lines of
m17 (``cfy_mpu.sv``) and m13 (``cfy_lpn_norm.sv``). Both moved to the removed
rows, and a sixth draw added m42 (``cfy_llrin_frame.sv``, an AND turned into
an OR in the drain condition) and m43 (``cfy_axi_rd.sv``, a page-boundary
subtraction turned into an addition). ``unit_llrin`` kills m42 and
``unit_jobq`` kills m43. The table holds 28 killed rows and the two waived
rows m28 and m38. The run times below were taken before that draw.

The code bits of a decided symbol then moved into the package function
``symbol_code_bits``, shared by ``cfy_psum`` and ``cfy_mpu``, which removed
the line of m28 together with its waiver and its proof. m28 moved to the
removed rows, and a seventh draw added m44 (``cfy_enc_transform.sv``, an AND
turned into an OR), which ``unit_enc`` kills. The split of the front-end
frame control and of the job queue moved the lines of m04, m35, m37 and m42,
and their rows follow them. The table holds 29 killed rows and the one
waived row m38.

The widening of the job queue to eight jobs in flight moved the frozen-set
load into ``cfy_jobq_fload.sv``, and the fast nodes changed the information
bit line of ``cfy_crc.sv``, so the lines of m04 and m22 were gone and both
rows moved to the removed rows. An eighth draw, which now maps
``cfy_jobq_fload`` to ``unit_jobq`` and the ``cfy_node`` files to
``unit_node``, added m45 (``cfy_jobq_enc.sv``, the reset value of
``desc_beat_q`` set to one) and m46 (``cfy_axi_wr.sv``, a sum turned into a
difference). ``unit_jobq`` kills m46. m45 survives and is waived as
equivalent: ``desc_beat_q`` is read only in ``F_DESC``, which is entered
only from ``F_IDLE`` through the fetch that clears it, so its reset value is
never read. That waiver also rests on reasoning and not on a tool proof. The
table holds 28 killed rows and the two waived rows m38 and m45.

The ranking and mask changes removed the lines of m24 and m26, which moved
to the removed rows, and a ninth draw added m47 (``cfy_lpn.sv``) and m48
(``cfy_crc.sv``), both killed.

``draw.py --since COMMIT --count N`` draws N more rows per class from the
lines added or changed since a commit, with the unit limits counted within
that draw and a random source of its own. A tenth draw of the lines changed
since release 1.1 (``--since 7d9f1c0 --count 8``) added m49 to m64. These 16
rows were run once on a copy of the table before the table was committed,
which the rules of Section 4 do not allow. That run killed 13 of them (the
two in the node look-up of ``cfy_mask`` by ``unit_core_smoke``, not by the
``unit_lpn`` of their rows), one did not build, and two survived. The rows
were then committed exactly as drawn, with none replaced or drawn again. The
draw was repeated on commit d1c6900, whose RTL is that of f3cc1ad, and it
gives the same 16 lines, operators and tests. Drawn on f3cc1ad itself, before
m47 and m48 were added, the same rows are numbered from m47.

The committed rows were then run with ``dv/mutants/run.py -j 3 --update``
and their ids (the command of ``make mutants``) on commit 82d7066, at a
machine load of about 25 on eight cores. The outcome is that of the run
before the table was committed, and is listed below.

=====  ==========================  =======  =========  ===================  ========
Id     Line                        Class    Operator   Test                 Result
=====  ==========================  =======  =========  ===================  ========
m49    ``cfy_node.sv`` 253         control  const-bit  ``unit_node``        survived
m50    ``cfy_node.sv`` 654         control  invert     ``unit_node``        killed
m51    ``cfy_node.sv`` 259         control  logic      ``unit_node``        killed
m52    ``cfy_seq_sched.sv`` 937    control  logic      ``unit_core_smoke``  killed
m53    ``cfy_lpn.sv`` 153          control  const-bit  ``unit_lpn``         killed
m54    ``cfy_crc.sv`` 198          control  gt         ``unit_path``        killed
m55    ``cfy_jobq_fload.sv`` 142   control  add        ``unit_jobq``        killed
m56    ``cfy_crc.sv`` 234          control  invert     ``unit_path``        killed
m57    ``cfy_mpu.sv`` 390          data     invert     ``unit_core_smoke``  killed
m58    ``cfy_mask.sv`` 191         data     invert     ``unit_lpn``         survived
m59    ``cfy_path.sv`` 202         data     const-bit  ``unit_path``        survived
m60    ``cfy_mask.sv`` 328         data     logic      ``unit_lpn``         survived
m61    ``cfy_mpu.sv`` 545          data     invert     ``unit_core_smoke``  killed
m62    ``cfy_node.sv`` 746         data     logic      ``unit_node``        killed
m63    ``cfy_crc.sv`` 189          data     add        ``unit_path``        no-build
m64    ``cfy_jobq_desc.sv`` 191    data     const-bit  ``unit_jobq``        killed
=====  ==========================  =======  =========  ===================  ========

m63 narrows the cast ``(LOG2_NMAX + 1)'(1)`` to ``(LOG2_NMAX - 1)'(1)``,
which Verilator rejects under ``-Wall`` as a width expansion, so the row
moved to the removed rows. m58 (the rate-0 test of the node class inverted)
and m60 (an AND turned into an OR in the rate-0 fast flag) survived
``unit_lpn``, which leaves the node look-up outputs of ``cfy_mask``
unchecked. Their test was changed to ``unit_core_smoke`` as Section 4
allows, and a run of both with it (commit 4c0348a) killed them, because
that bench compares the class and fast flag of every node with its model.

m49 and m59 are proved equivalent to the original design under the protocol
of the neighbours, by the proofs described below.

m49 sets ``first_pending_q`` instead of clearing it at candidate start. The
register is read only by the first-chunk flag ``cap_first`` of a capture
that comes without a node start. The proof ``dv/formal/mut_node/m49.sby``
assumes that after a candidate start no capture comes without a node start
until the next node start. ``cfy_node`` checks the same rule in every bench
that runs with assertions (``a_capture_idle``, a capture without a node
start while the node is idle). Its lemma task proves by induction that the
mutated register differs only between a candidate start and the next node
start, where the original holds zero, and that ``cap_first`` agrees in both
copies in every cycle. Because ``first_pending_q`` has no other reader, the
two designs then agree in every cycle. The miter task compares every output
from reset to depth 7, and also every register in the output cone of
``first_pending_q`` (eleven registers of ``cfy_node`` and ``cfy_node_sum``,
named in the harness). Without the assumption this miter fails at step 2,
and a miter of the outputs alone fails at step 8, the earliest step at which
an output can show the fault. Step 7 did not finish within ten minutes,
with or without the cone registers, so the outputs are compared only before
the fault could reach them. The equivalence rests on the lemma and on the
cone registers, which the fault reaches from step 2. An unbounded proof of
the same miter with abc pdr was tried and had not finished after ten
minutes, so it is not part of the task.

m59 resets ``node_psum_written_q`` to one instead of zero. The proof
``dv/formal/mut_path/m59.sby`` assumes only that ``stage_valid_i`` is low in
the reset cycle and the cycle after it, which holds because it is a register
of ``cfy_node`` reset to zero. Its lemma task proves by induction that the
register agrees in both copies from the second cycle after reset, that
``node_psum_write`` agrees in every cycle after reset, and that
``node_psum_ok`` agrees whenever ``stage_valid_i`` is high. These are the
only readers of the register, so from the second cycle on the two designs
hold the same state. The miter task compares every output from reset to
depth 6. Without the assumption a miter of the outputs alone fails at step 1
(``psum_l1_hi_o``).

The lemma tasks run at the full capacity. The miter tasks run with
``CFY_REDUCED`` (N = 256, L = 4, 64 lanes), because the full ``cfy_path``
miter ended in an error after nine minutes of elaboration in Yosys, and the
full ``cfy_node`` miter took more than six minutes at step 5. The logic of both mutated registers is one bit
wide and reads no signal whose width depends on the capacity, so the
reduced miter exercises the same logic. In the miter tasks the registers
without reset start from zero in both copies (``setundef -zero -init``),
and a payload is compared only with its valid (a step, the staging register,
an update and a result beat), as the ports define them. The proofs are
listed below, with their run times in ``make mutants MUTANTS_ARGS='m49 m59
--update'`` on commit 5963d7c, which took 714 s with three jobs at a machine
load of about 18. The proofs of a survivor run after its mutant, so the
``unit_path`` chain grows by the 151 s of the m59 proof.

=====  ======  ===========  =====  =================  ========
Id     Task    Mode         Depth  Capacity           Time
=====  ======  ===========  =====  =================  ========
m49    lemma   k-induction  2      full               12 s
m49    miter   BMC          7      ``CFY_REDUCED``    85 s
m59    lemma   k-induction  2      full               54 s
m59    miter   BMC          6      ``CFY_REDUCED``    95 s
=====  ======  ===========  =====  =================  ========

Once each mutant started from the build of its unmutated copy (Section 5),
``make mutants MUTANTS_JOBS=2`` took 1,150 s at a machine load of 16 to 20
on eight cores, with the same outcome of 28 killed rows and the two waived
rows m28 and m38. The time of one run is compared below with the unmutated
build and run of the same test in that run.

========================  ==========  ============  ===================
Test                      Unmutated   Mutants       Rows
========================  ==========  ============  ===================
``unit_path``             260 s       118 to 313 s  m01 m22 m23 m28 m41
``unit_enc``              126 s       21 to 23 s    m27 m34
``unit_lpn``              91 s        23 to 52 s    m13 m24 m26 m30 m31
``unit_core_smoke``       57 s        19 to 59 s    m06 m10 m17 m20 m36
``unit_llrin``            50 s        7 to 9 s      m16 m19 m35 m37
``unit_jobq``             47 s        5 to 7 s      m08 m38
``unit_jobq_no_abort``    43 s        17 s          m04
``unit_lane_ram_reg``     20 s        4 s           m15
``unit_regs``             17 s        4 to 5 s      m05 m29 m32 m40
``unit_ram_1p``           17 s        3 s           m11
========================  ==========  ============  ===================

The ``unit_path`` chain sets the length of the run, because its build is the
largest and its Verilator step alone takes over a minute. The mutants took
1,520 s of job time in all. Built from scratch, each would have taken about
as long as the unmutated run of its test, 2,730 s in all.

The table now holds 45 rows, whose outcome in the runs above is summarized
below by class. Rows m01 to m48 are counted with the results recorded for
them before this draw, and were not run again.

=======================================  =======  ====  =====
Outcome                                  Control  Data  Total
=======================================  =======  ====  =====
Killed by the unit test drawn            21       18    39
Killed by another test (m58, m60)        0        2     2
Proved equivalent                        1        1     2
Survived, waived as equivalent           1        1     2
No-build, time-out or line gone          0        0     0
=======================================  =======  ====  =====

The rows that are not killed are listed below.

=====  ===========================  ==========  ==============================
Id     Line                         Result      Basis
=====  ===========================  ==========  ==============================
m38    ``cfy_axi_wr.sv`` 103        survived    waived, by reasoning
m45    ``cfy_jobq_enc.sv`` 196      survived    waived, by reasoning
m49    ``cfy_node.sv`` 253          equivalent  ``dv/formal/mut_node/m49.sby``
m59    ``cfy_path.sv`` 202          equivalent  ``dv/formal/mut_path/m59.sby``
=====  ===========================  ==========  ==============================

The pending first-chunk register ``first_pending_q`` of ``cfy_node`` was
then removed as dead code. In the design a node starts with its first
capture, because ``cfy_seq_sched`` forms ``node_start`` from the capture
valid, so the register was never set there. Only the node testbench set it,
as it started some nodes up to two cycles ahead of their first chunk, and
that is how ``unit_node`` killed m51, a fault in the same register. The
testbench now starts every node with its first chunk, and ``cfy_node``
asserts that a node start comes with a capture (``a_start_with_capture``).
The lines of m49 and m51 went with the register, so ``run.py`` reports both
as ``line-gone``. Both rows moved to the removed rows and the m49 proof was
deleted. The fit rule of ``cfy_mask`` then gave nodes that end the
codeword a fit of their own (Specification, Section 4.9), which changed the
line of m60, so that row moved to the removed rows as ``line-gone`` too. No
rows were drawn from the lines changed by these last edits. The remaining
42 rows are summarized below with the results recorded for them.

=======================================  =======  ====  =====
Outcome                                  Control  Data  Total
=======================================  =======  ====  =====
Killed by the unit test drawn            20       18    38
Killed by another test (m58)             0        1     1
Proved equivalent                        0        1     1
Survived, waived as equivalent           1        1     2
No-build, time-out or line gone          0        0     0
=======================================  =======  ====  =====

The rows that are not killed are listed below.

=====  ===========================  ==========  ==============================
Id     Line                         Result      Basis
=====  ===========================  ==========  ==============================
m38    ``cfy_axi_wr.sv`` 103        survived    waived, by reasoning
m45    ``cfy_jobq_enc.sv`` 196      survived    waived, by reasoning
m59    ``cfy_path.sv`` 202          equivalent  ``dv/formal/mut_path/m59.sby``
=====  ===========================  ==========  ==============================

The fast-node RTL then changed again after commit 095166b, in ``cfy_lpn``,
``cfy_lpn_merge``, ``cfy_lpn_norm``, ``cfy_lpn_rank``, ``cfy_mask``,
``cfy_node``, ``cfy_node_search``, ``cfy_node_sum``, ``cfy_path``,
``cfy_psum`` and ``cfy_seq_sched``. An eleventh draw took rows from the
lines changed since that commit, with the command below, run once on
commit e3f6f72.

.. code-block:: shell

   python3 dv/mutants/draw.py --since 095166b --count 7

The changed lines that are eligible lie in three units (lpn, node and path),
because those of ``cfy_path`` are instance connections and those of
``cfy_seq_sched`` are assertion code. Under the unit limits such a draw can
take at most 15 rows, so the count of 8 used for the tenth draw (16 rows)
cannot be filled, and the script would have stopped without adding a row. A
count of 7 is the largest that the limits allow in every order of the draw.
The 14 rows m65 to m78 were committed exactly as drawn (commit f9965e5)
before any of them was run, and none was replaced or drawn again.

The rows were first run with ``make mutants MUTANTS_ARGS="m65 m66 m67 m68
m69 m70 m71 m72 m73 m74 m75 m76 m77 m78 --update" MUTANTS_JOBS=2`` on
commit e58f52c, which differs from f9965e5 only in ``draw.py``. The run took
2,022 s at a machine load of 17 to 37 on eight cores. Twelve rows were
killed and m70 and m76 survived. Both are killed by their drawn tests once
the checks described below were added, and their results are those of the
full run that follows. The rows are listed below with the result of the
first run and the final result.

=====  ==============================  =======  =========  ===================  ========  ========
Id     Line                            Class    Operator   Test                 First     Final
=====  ==============================  =======  =========  ===================  ========  ========
m65    ``cfy_psum.sv`` 95              control  invert     ``unit_path``        killed    killed
m66    ``cfy_node.sv`` 232             control  logic      ``unit_node``        killed    killed
m67    ``cfy_lpn_norm.sv`` 148         control  const-bit  ``unit_lpn``         killed    killed
m68    ``cfy_lpn.sv`` 274              control  eq         ``unit_lpn``         killed    killed
m69    ``cfy_lpn.sv`` 273              control  eq         ``unit_lpn``         killed    killed
m70    ``cfy_node.sv`` 281             control  invert     ``unit_node``        survived  killed
m71    ``cfy_node_search.sv`` 192      control  invert     ``unit_node``        killed    killed
m72    ``cfy_lpn_norm.sv`` 236         data     const-bit  ``unit_lpn``         killed    killed
m73    ``cfy_mask.sv`` 327             data     logic      ``unit_core_smoke``  killed    killed
m74    ``cfy_psum.sv`` 237             data     logic      ``unit_path``        killed    killed
m75    ``cfy_node_search.sv`` 84       data     add        ``unit_node``        killed    killed
m76    ``cfy_psum.sv`` 292             data     eq         ``unit_path``        survived  killed
m77    ``cfy_node_search.sv`` 133      data     logic      ``unit_node``        killed    killed
m78    ``cfy_psum.sv`` 77              data     gt         ``unit_path``        killed    killed
=====  ==============================  =======  =========  ===================  ========  ========

m70 inverts the select of ``load_count``, the search count that the first
least-reliable search reads when a node's last chunk is captured. Every
rate-1 and SPC node is captured in one chunk, together with its node start,
and with the fault it takes the search count of the node before. When that
count is zero and its own is not, the first search is left to the next
cycle, where it runs from the registered chunk and finds the same positions,
so only the first step of the node can be late. In the opposite case an
extra search runs, and by the reading of ``cfy_node`` no step uses its
positions. ``unit_node`` only
required the first step within four cycles of the capture. It now requires
the latency of Microarchitecture, Sections 6.4 and 6.6, for every first step
that the staging register of the node before does not hold: 2 cycles for a
rate-1 node at L = 1, 4 for a short-path rate-0 node and 3 for every other
node. With that check m70 fails at cycle 58, at an SPC node with L = 4
whose first step came after 4 cycles. The unmutated ``unit_node``,
``unit_node_l8``, ``unit_node_lpn_latency``, ``unit_node_abort`` and
``unit_node_reduced`` pass with it.

m76 inverts the reach test of an element in the bypass of ``cfy_psum``,
which applies a node's codeword to the lanes of a look-up whose select
cycle is the cycle in which ``cfy_path`` writes that codeword. The path
bench made its look-ups after a node only once ``node_psum_done`` was seen,
so it never used the bypass. When the staging register follows the last
survivors of a node after one to three idle cycles, the last of those
cycles now carries a look-up of the left sibling that the node completes
(the level of the lowest set bit of the next symbol), and its lanes are
checked in the write cycle. Its block is chosen by the cycle count and
not drawn, so the rest of the run sees the same random stream.

The node bench and the path bench changed, so every row was run again with
``make mutants MUTANTS_ARGS="--update" MUTANTS_JOBS=2`` on commit c2b39d8.
The run passed in 2,769 s at a machine load of 13 to 19 on eight cores,
with 53 rows killed, m59 proved equivalent (its proof took 195 s) and the
waived rows m38 and m45 surviving. The unmutated tests took from 14 s to
454 s (``unit_path``), and the ``unit_path`` mutants 175 to 255 s each.

The table now holds 56 rows, whose outcome is summarized below by class.

=======================================  =======  ====  =====
Outcome                                  Control  Data  Total
=======================================  =======  ====  =====
Killed by the unit test drawn            27       25    52
Killed by another test (m58)             0        1     1
Proved equivalent                        0        1     1
Survived, waived as equivalent           1        1     2
No-build, time-out or line gone          0        0     0
=======================================  =======  ====  =====

The rows that are not killed are still m38 and m45, waived, and m59, proved
equivalent.

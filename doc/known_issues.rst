.. ===========================================================================
.. known_issues.rst : open items, missed targets and weaknesses
.. ===========================================================================

===========================
Comfrey-SCL Known Issues
===========================

1. Status
=========

Every test of ``make test`` passes apart from the known failure listed in
``dv/known_failures.txt`` (Section 4). The items below are targets not yet
met, features of the requirements not yet built, and weaknesses found by
review, by the benches and by the runs named. Each line gives the item and
its reason.

2. Missed targets and missing features
======================================

The targets that are not met, and the features not yet built, are listed in
the table below with the best figure measured.

.. list-table::
   :header-rows: 1
   :widths: 25 15 20 40

   * - Target
     - Required
     - Best figure
     - Reason and state
   * - Clock at the slow corner, whole design with the g look-ahead
     - 450 MHz (2,222 ps), no negative slack
     - 376.8 ps worst WC setup slack on release 1.0 without the look-ahead
       (``make synth``). The run of the look-ahead RTL was stopped in Yosys
       before it finished
     - The full design of release 1.0 meets the clock in every unit's path
       group, each above the 333 ps aim (Timing, Section 4.1). A full run
       takes about two hours here, and the run of the look-ahead RTL could
       not end in the time left, so it was stopped. The look-ahead and the
       later front-end and ``cfy_lpn`` changes are timed unit by unit only
       (Timing, Sections 4.2 and 4.4).
   * - Slack before placement
     - 333 ps (15%) in every unit
     - ``cfy_mpu`` alone 1.5 ps (``make synth-unit``)
     - The path runs from the ``cfg_i`` port through the leaf-lane select
       and the shared stage-one adders into a lane output register that a
       look-ahead cycle does not use. In the design the port comes from a
       register (Timing, Section 4.2).
   * - Per-unit cycle budget
     - Specification, cycle budget
     - 16 of 72 configurations over budget, worst by 294 cycles at
       N = 1,024, L = 4, M = 1 (``make accept``, ``param_sweep``)
     - Every configuration left over budget has M = 1. The stage-one costs
       are registered after the leaf messages, so S-COMBS takes one cycle
       at M = 1 against a budget of 0. The look-ahead has taken the operand
       register and the first g after a decision off the critical path,
       except where that g spans more than one chunk (for example 15 of the
       255 decisions of the long codeword), which the budget does not count
       but which no configuration shows as a miss at M = 2 and 4.
   * - Layout of every unit
     - Every unit routed, no DRC, no negative slack at WC and BC
     - ``cfy_seq`` routed and clean on the current RTL, ``cfy_regs``,
       ``cfy_pcms`` and ``cfy_crc`` on earlier RTL (``make pnr``)
     - A layout takes about an hour for a few thousand cells here and two
       hours for 13,000, and the full synthesis held memory and cores
       beside them, so only ``cfy_seq`` was laid out again. ``cfy_enc`` at
       the reduced size was stopped in detailed routing. ``cfy_mask``,
       ``cfy_mpu``, ``cfy_lpn`` and ``cfy_path`` fit whole or reduced but
       are not laid out, and ``cfy_llrin``, ``cfy_jobq`` and ``cfy_lmem``
       would need a layout by sub-unit (Timing, Section 6).
   * - Gate-level decode of the top
     - One top-level decode test on the netlist
     - Decode-core and path benches pass with the ``cfy_crc`` and
       ``cfy_mask`` netlists (``make gate-core``, ``make gate-path``)
     - The Verilator build of the flattened top netlist (about 500,000
       cells) did not finish compiling, so no top-level test has run on a
       netlist. ``cfy_path``, ``cfy_lmem``, ``cfy_lpn`` and ``cfy_mpu``
       have not run as netlists (Timing, Section 6.3).
   * - LLR stream at the start of a job of short packets
     - One beat per cycle while a bank is free
     - 0.39 to 0.47 beats per cycle over the counted cycles of the first
       two packets (``make test``, ``tb_stream_rate``)
     - At N = E = 128 the first two packets of a job wait 7 to 14 cycles
       while the job's first entries, tables and buffers are read. The
       interface exempts the first packet of a job, and the second packet
       when its combining buffer load (16 beats) is longer than the packet
       ahead of it, but not the second packet of a job without combining.
       ``tb_comb_ingest`` passes, and ``unit_jobq_token_rate`` shows a mean
       token interval of 7.1 cycles.
   * - Area of ``cfy_llrin``
     - No logic the function does not need
     - 90,399 cells at the reduced size (``make synth-unit REDUCED=1``),
       89,629 before the front-end changes
     - The part that does not depend on N is the rate-recovery crossbar,
       the bank lane logic and the frame control, all needed (Timing,
       Section 4.5). The second prepare entry and the overlap comparators
       of the combining reads added about 3,700 generic cells.

3. Checks not in CI
===================

``make accept``, ``make synth``, ``make pnr`` and the gate-level targets
(``make gate-reset``, ``make gate-core``, ``make gate-path``,
``make gate-decode``) run outside CI. CI runs lint, test (with coverage
counts), the coverage report, elab, formal and mutants, with the chains
side by side.

4. Known test failures
======================

``tb_stream_rate`` fails because the first two packets of a job at
N = E = 128 wait for the job's first reads (Section 2). Its measure counts
the first packet of a job, which the interface exempts, and a bank as free
only from the result of the candidate two places ahead, so it counts the
first two packets of each list only. It is listed in
``dv/known_failures.txt`` and runs in CI as an expected failure.

5. Mutants
==========

The mutation table (deliberate test bugs, applied to copies) holds 30 rows.
The rows on ``cfy_ram_1p``, ``cfy_axi_rd`` and ``cfy_regs`` (m11, m43 and
m05) follow their lines after the changes to those files, and m35 follows
its line into ``cfy_llrin_comb``. The line of m28 left ``cfy_psum`` when
the code bits moved to ``symbol_code_bits``, so m28 and its ``sat`` proof
were retired, and a new draw added m44 (``cfy_enc_transform.sv``, an AND
turned into an OR), which ``unit_enc`` kills. The only waived row is m38,
equivalent by reasoning only (Mutation Testing, Section 6). ``make mutants``
in CI rebuilds every row on the current RTL.

6. Weaknesses
=============

- The pruning proof is bounded at depth 10 and runs at L = 2 only, so the
  merge trees of L = 4 and 8 are checked by simulation. The job-queue order
  and summary proofs are bounded at depth 12. The pointer-manager proof is
  unbounded by k-induction with lemmas that read internal names of
  ``cfy_ptr``, and the job-completion and job-request proofs are unbounded.
- The g look-ahead assumes that the survivors come at least two cycles after
  the symbol costs, as every list size gives today. Assertions in
  ``cfy_seq_sched`` and ``cfy_mpu`` fire if pruning ever gets faster. The
  look-ahead is skipped for the first op of a multi-op all-frozen symbol,
  whose partial-sum update would meet the decision's.
- The look-ahead registers double ``cfy_mpu`` (104,072 cells alone against
  54,756). Keeping b + a in the PU output register would save 1,024 flops.
- The assertion that the read pointers of a selected look-ahead row's
  level name own slots allows LEVELS + 1 cycles after the read, which is
  derived from the longest run of level writes down to a leaf and not from
  a bound the scheduler states.
- The look-ahead cover points counted by the coverage report come from the
  scoreboard's reading of the model's tree walk. The RTL cover properties
  of ``cfy_seq_sched`` for the same events are not counted by the report.
- The stage-one costs and the f and g share the PU adders of their lanes, so
  the timing tools see paths from the operands through those adders to the
  cost registers that never carry live data.
- After a combining write-back that fails with SLVERR or DECERR, the buffer
  is undefined, and a later candidate of the same or a later job that
  combines on it reads it without an error of its own. The interface makes
  firmware responsible for not combining on it again (Design Review, A1).
- The combining port of the read engine delivers 16 beats every L + 6
  cycles at a read latency of L cycles, so a buffer load runs at 0.89 beats
  per cycle at 12 cycles (Design Review, A3).
- Combining buffers are read in pieces of four beats, so a combining read
  puts four times as many read requests on the bus. ``unit_llrin`` with
  ``+comb_rate`` measures one beat per cycle over the cycles with a bank
  free, but in the final RTL that window holds no cycle in any job.
- ``unit_jobq_token_rate`` reaches a mean token interval of 9.0 cycles at
  random N from 32 to 1,024 and 12 cycles of read latency, because each
  candidate then needs about 8.8 read beats.
- Before the first candidate after reset, the PM, offset, CRC, operand,
  cost and partial-sum registers hold unknown values, because they are data
  without reset. No control decision reads them before they are written.
- The reset synchronizer output drives every reset pin through one cell.
  Synthesis timing leaves out reset recovery and removal until placement
  buffers that net.
- Hold slack before clock tree synthesis is slightly negative at BC in the
  full design (-2.0 ps) and in ``cfy_jobq`` alone (-0.8 ps). It is not
  meaningful before the clock tree, and no layout has checked those paths.
- The frozen-set tables in ``cfy_mask`` are not reset, so a look-up of a
  half that was never written returns unknown data in simulation.
- At the reduced size each LL bank (5,120 bits) stays in 24
  fakeregfile_32x46 at 29% use.
- The gate-level reset check holds the control inputs low, drives the data
  inputs X, and checks only that the control outputs are known for 32
  cycles, not their values. The reduced top it ran on has its RAMs in flops.
  The gate benches use two-state cell logic, so X propagation is checked by
  the reset check only.
- The width study uses E = N, so the accumulator width is not exercised by
  it. Repetition and soft combining are checked bit for bit against the
  model instead.
- The encoder runs one job at a time, about K/16 + N/16 + E/64 cycles plus a
  fixed overhead per job. No encoder throughput is specified.
- The units are laid out alone on small dies with hundreds of pins, so
  routing starts with several hundred violations and needs many iterations
  to clear them. Hold slack at WC is about 5 ps on the smallest routed
  units.
- ``dv/mutants/draw.py`` can write an operator that does not build on a
  struct member (``res_i.!record``). Such a row leaves the table as
  no-build, as the rules require.
- A BASE or SIZE write while a ring is enabled or not empty is not allowed by
  the interface, and the block does not check it.
- CNT_ERRORS counts a decode job error when its status word is sent, and an
  encode job error when its status word has its write response.
- Coverage exclusions name the source text of their first line, and the
  report fails if that text moves, so an RTL edit near an excluded line
  needs the exclusion file updated.

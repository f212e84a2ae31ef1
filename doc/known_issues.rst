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
   * - Clock at the slow corner, whole design
     - 450 MHz (2,222 ps), no negative slack
     - -1,048.0 ps on an earlier snapshot (``make synth``); every unit alone
       positive on the current RTL, worst 80.4 ps (``make synth-unit``,
       ``cfy_mpu``)
     - Every path the earlier full run named is closed in its unit. The
       full design was not synthesized again: a run on the RTL before the
       datapath changes was stopped by the operating system for memory
       after 51 minutes, with other builds running. Paths across units,
       such as screening from ``cfy_mpu`` through ``cfy_mask`` into
       ``cfy_lpn``, are therefore not timed (Timing, Sections 4.1 and 5).
   * - Slack before placement
     - 333 ps (15%) in every unit
     - ``cfy_mpu`` 80.4 ps, ``cfy_path`` 158.3 ps (before its fix),
       ``cfy_lpn`` 316.5 ps (``make synth-unit``)
     - ``cfy_mpu`` fails the aim on its operand input port, which the
       design drives from a register, and ``cfy_lpn`` on a port-to-port
       path. ``cfy_path`` was not synthesized at full size after its fix
       (Timing, Section 4.2).
   * - g look-ahead during pruning
     - Plan of record, symbol loop
     - Not built
     - The next op issues after the survivors, so the operand register and
       the registered symbol costs cost two cycles per decided symbol at
       M = 4. Both cycle targets still hold (Section 4).
   * - Layout of every unit
     - Every unit routed, no DRC, no negative slack at WC and BC
     - ``cfy_seq``, ``cfy_regs``, ``cfy_pcms`` and ``cfy_crc`` routed and
       clean (``make pnr``)
     - The other eight units are not laid out. ``cfy_mask`` fits whole and
       ``cfy_mpu``, ``cfy_enc``, ``cfy_path`` and ``cfy_lpn`` fit at the
       reduced size, but a layout took up to two hours with the machine
       loaded. ``cfy_llrin``, ``cfy_jobq`` and ``cfy_lmem`` stay above
       40,000 cells even at the reduced size (Timing, Section 6).
   * - Gate-level decode test of the top
     - One top-level decode test on the netlist
     - Not run
     - The reduced top netlist passes the reset check. The Verilator build
       of the flattened netlist (about 500,000 cells) did not finish
       compiling, and no smaller top netlist exists.
   * - LLR stream through combined candidates
     - One beat per cycle
     - 0.973 beats per cycle in the worst run (``make accept``,
       ``comb_ingest``)
     - Candidates that read their buffer still stall the stream briefly in
       some runs at the harness memory latency (``tb_comb_ingest``, a known
       failure). Candidates that both read and write back must stall,
       because a buffer read waits for every earlier write-back response.
       The unit bench measures 0.165, 0.283 and 0.441 beats per cycle at
       N = 512 and E = N, 2N and 4N with 12-cycle memory latency
       (``unit_llrin`` with ``+comb_rate``).
   * - Table fetch per candidate
     - No stall of the demapper
     - 21.9 cycles mean between candidate tokens (``unit_jobq`` with
       ``+token_rate=1``)
     - The next candidate's tables are requested while the current one waits
       for its data, but packets shorter than about 22 beats still stall
       when every candidate fetches its own frozen set.
   * - Per-unit cycle budget
     - Specification, cycle budget
     - 57 of 72 configurations over budget, worst by 2,183 cycles at
       N = 1,024, L = 1, M = 1 (``make accept``, ``param_sweep``)
     - ``param_sweep`` prints the configurations whose cycles exceed the
       budget built from the per-unit table. The budget hides the operand
       register behind the g look-ahead, which is not built, so every
       decided symbol costs one cycle more than budgeted, most at M = 1.
       The two use-case targets hold.

3. Checks not in CI
===================

``make accept``, ``make synth``, ``make pnr`` and the gate-level targets
(``make gate-reset``, ``make gate-decode``) run outside CI. CI runs lint,
test (with coverage counts), the coverage report, elab, formal and mutants,
with the chains side by side.

4. Known test failures
======================

``tb_comb_ingest`` fails because combined candidates stall the LLR stream
(Section 2). It is listed in ``dv/known_failures.txt`` and runs in CI as an
expected failure.

5. Mutants
==========

The mutation table (deliberate test bugs, applied to copies) holds 30 rows.
28 rows are killed and two are waived. The two waived rows are m28, proved
equivalent by a Yosys ``sat`` proof, and m38, equivalent by reasoning only
(Mutation Testing, Section 6). The rows on ``cfy_pu``, ``cfy_mpu``,
``cfy_lmem``, ``cfy_lpn`` and ``cfy_path`` were drawn before the last
datapath and pruning changes, and ``make mutants`` in CI rebuilds each of
them on the current RTL.

6. Weaknesses
=============

- The pruning proof is bounded at depth 10, and the job-queue order and
  summary proofs at depth 12. The pointer-manager proof is unbounded by
  k-induction with lemmas that read internal names of ``cfy_ptr``, and the
  job-completion and job-request proofs are unbounded.
- The cycle margin on the long codeword is small: 1,985 cycles worst over
  2,000 frames against 2,000 (``make accept``, ``long_codeword``). Any further register in the symbol loop
  needs the g look-ahead first.
- The stage-one costs and the f and g share the PU adders of their lanes, so
  the timing tools see paths from the operands through those adders to the
  cost registers that never carry live data.
- Before the first candidate after reset, the PM, offset, CRC, operand,
  cost and partial-sum registers hold unknown values, because they are data
  without reset. No control decision reads them before they are written.
- The reset synchronizer output drives about 80,000 reset pins through one
  cell. Synthesis timing leaves out reset recovery and removal until
  placement buffers that net.
- The frozen-set tables in ``cfy_mask`` are not reset, so a look-up of a
  half that was never written returns unknown data in simulation.
- At the reduced size the LL banks and the frozen-set staging RAM use their
  macros at about 28% and 23%, because the RAM wrappers have no flop
  fallback for small arrays.
- The gate-level reset check holds the control inputs low, drives the data
  inputs X, and checks only that the control outputs are known for 32
  cycles, not their values. The reduced top it ran on has its RAMs in flops.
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
- The interface does not say what a ring ``SIZE`` write outside 1 to 6 does,
  or whether an encode descriptor error counts in ``CNT_ERRORS`` (it reads
  0).
- Coverage exclusions name the source text of their first line, and the
  report fails if that text moves, so an RTL edit near an excluded line
  needs the exclusion file updated.

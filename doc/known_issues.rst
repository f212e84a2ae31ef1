.. ===========================================================================
.. known_issues.rst : open items, missed targets and weaknesses
.. ===========================================================================

===========================
Comfrey-SCL Known Issues
===========================

1. Status
=========

Every test of ``make test`` passes apart from the known failure listed in
``dv/known_failures.txt`` (Section 3). The items below are targets not yet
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
   * - Clock at the slow corner
     - 450 MHz (2,222 ps)
     - -628.7 ps, the crossbar and PU path of ``cfy_mpu`` (``make synth``,
       earlier snapshot)
     - The full design has not been synthesized again. Every unit
       synthesized alone on the current RTL meets timing (Timing, Section
       4.2), but the operand crossbar and the PU arithmetic are still in one
       cycle. The registered operand that closes it costs one cycle per
       decided symbol and waits for the g look-ahead.
   * - Slack before placement
     - 333 ps (15%) in every unit
     - ``cfy_path`` 158.3 ps, ``cfy_lpn`` 232.6 ps, ``cfy_seq`` 304.8 ps
       (``make synth-unit``)
     - The paths and their fixes are in Timing, Section 5.
   * - Symbol combination on the PU adders
     - Four adders per PU, S-COMBS mode
     - Not built
     - ``cfy_mpu`` still computes pair and quad costs on dedicated adders
       beside the PUs, and ``cfy_pu`` is one combinational f/g element.
   * - g look-ahead during pruning
     - Plan of record, symbol loop
     - Not built
     - The next op issues in the cycle after the survivors instead.
   * - LLR stream through combined candidates
     - One beat per cycle
     - 0.973 beats per cycle in the worst run (``make accept``,
       ``comb_ingest``)
     - Candidates that read their buffer still stall the stream briefly in
       two of four runs at the harness memory latency (``tb_comb_ingest``, a
       known failure). Candidates that
       both read and write back must stall, because a buffer read waits for
       every earlier write-back response. The unit bench measures 0.165,
       0.283 and 0.441 beats per cycle at N = 512 and E = N, 2N and 4N with
       12-cycle memory latency (``unit_llrin`` with ``+comb_rate``).
   * - Table fetch per candidate
     - No stall of the demapper
     - 21.9 cycles mean between candidate tokens (``unit_jobq`` with
       ``+token_rate=1``)
     - The next candidate's tables are requested while the current one waits
       for its data, but packets shorter than about 22 beats still stall
       when every candidate fetches its own frozen set.
   * - Per-unit cycle budget
     - Specification, cycle budget
     - 27 of 72 configurations over budget, worst by 1,164 cycles at
       N = 1,024, L = 8, M = 1 (``make accept``, ``param_sweep``)
     - ``param_sweep`` prints the configurations whose cycles exceed the
       budget built from the per-unit table. The two use-case targets hold.
   * - Coverage
     - 90% lines and branches, in CI
     - Unit benches alone: 99.1% of lines and 97.6% of branches of the
       units they build (``make coverage`` on the unit tests)
     - ``make coverage`` is written but not part of CI, because the counted
       builds are about 2.4 times larger and did not finish within the CI
       time (the counted top-level build took over 30 minutes with the
       other CI steps running). The full run over the top-level tests has
       not completed, so the per-unit figures and the cover points are not
       measured. The cover points ``PM saturated in the list`` and
       ``selected PM saturated`` were not reached by any top-level run
       read, so path-metric saturation is likely a miss at the top level.
       It is reached in the pruning unit bench.
   * - ``make pnr``
     - Every unit routed, no DRC, no negative slack at WC and BC
     - ``cfy_seq``, ``cfy_regs`` and ``cfy_pcms`` routed and clean
     - The other nine units are not laid out. Seven of them are above 40,000
       cells and need a reduced configuration, which the package does not
       provide yet (Timing, Section 6). The gate-level checks of ``cfy_top``
       have not run.

3. Checks not in CI
===================

``make coverage``, ``make accept``, ``make synth`` and ``make pnr`` run
outside CI. CI runs lint, test, elab, formal and mutants side by side and
takes longer than the half-hour aim, because the pruning proof alone takes
10 to 30 minutes depending on the load and the mutants about 26 minutes.

4. Known test failures
======================

``tb_comb_ingest`` fails because combined candidates stall the LLR stream
(Section 2). It is listed in ``dv/known_failures.txt`` and runs in CI as an
expected failure.

5. Mutants
==========

The mutation table (deliberate test bugs, applied to copies) holds 30 rows.
28 rows are killed and two are waived. The two waived rows are m28, proved equivalent by a Yosys
``sat`` proof, and m38, equivalent by reasoning only (Mutation Testing,
Section 6). m33 did not build and moved to the removed rows, and m41 was
drawn in its place.

6. Weaknesses
=============

- The formal proof of the pruning network is bounded at depth 12 and takes
  about 20 minutes, most of the formal step in CI. The job-queue order and
  summary proofs are bounded at depth 12. The pointer-manager, job-completion
  and job-request proofs are unbounded.
- The concurrent checker of the result write-back does not check the burst
  length against the payload or the beat order. The proof does.
- Coverage counts come from the instrumented builds that ``make test`` also
  uses. The instrumentation doubles the run time of the benches, and code in
  a generate branch that no bench builds (the ASAP7 macro branch of the RAM
  wrappers) has no coverage points.
- Screening is now combinational from ``cfy_mpu`` through ``cfy_mask`` into
  ``cfy_lpn``, and the survivors leave ``cfy_lpn`` straight from the merge
  registers. Neither chain is checked by the timing of the units alone.
- Before the first candidate after reset, the PM, offset, CRC and
  partial-sum registers hold unknown values, because they are data without
  reset. No control decision reads them before they are written.
- The reset synchronizer output drives about 80,000 reset pins through one
  cell. Synthesis timing leaves out reset recovery and removal until
  placement buffers that net.
- The frozen-set tables in ``cfy_mask`` are not reset, so a look-up of a
  half that was never written returns unknown data in simulation.
- The width study uses E = N, so the accumulator width is not exercised by
  it. Repetition and soft combining are checked bit for bit against the
  model instead.
- The encoder runs one job at a time, about K/16 + N/16 + E/64 cycles plus a
  fixed overhead per job. No encoder throughput is specified.
- The units are laid out alone on small dies with hundreds of pins, so
  routing starts with several hundred violations and needs many iterations
  to clear them. Hold slack at WC is about 5 ps on the routed units.
- ``dv/mutants/draw.py`` can write an operator that does not build on a
  struct member (``res_i.!record``). Such a row leaves the table as
  no-build, as the rules require.

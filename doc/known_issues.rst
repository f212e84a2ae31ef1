.. ===========================================================================
.. known_issues.rst : open items, missed targets and weaknesses
.. ===========================================================================

===========================
Comfrey-SCL Known Issues
===========================

1. Status
=========

Every test of ``make test`` passes, and ``dv/known_failures.txt`` is empty.
The items below are targets not yet met, checks not yet in CI, and
weaknesses found by review, by the benches and by the runs named. Each line
gives the item and its reason.

2. Missed targets
=================

The targets that are not met, with the best figure measured, are listed in
the table below.

.. list-table::
   :header-rows: 1
   :widths: 25 15 20 40

   * - Target
     - Required
     - Best figure
     - Reason and state
   * - Clock at the slow corner
     - 450 MHz (2,222 ps)
     - Worst setup slack -1,048.0 ps before placement (``make synth``)
     - First attempt, on an earlier snapshot of the RTL. The failing paths
       were in ``cfy_enc`` (input beat to CRC register, 54 cells),
       ``cfy_mpu`` and ``cfy_lmem`` (forwarding select into the operand
       crossbar, 41 cells), ``cfy_lmem`` (level to row address) and
       ``cfy_path`` (compaction to the decision memory). The encoder CRC and
       rate matching and the bank read-modify-write have since been
       pipelined, and the next-op issue changed, but the design has not
       been synthesized again.
   * - ``make pnr``
     - Routed, no DRC, no negative slack at both corners
     - Not run
     - The full design synthesizes to about 912,000 cells, so layout must
       run at reduced sizes or unit by unit. The configuration for that is
       not written.

3. Checks not yet in CI
=======================

The checks below exist as make targets, or are required, but are not yet
run by ``.ci/run``, which runs lint, test, elab and mutants.

- ``make formal`` passed on its last run, which took about 21 minutes and
  came before the latest changes to the decode core. The pruning-network
  proof is bounded at depth 12, and the list-order part of the job-queue
  proof is bounded at depth 12. The pointer-manager and job-completion
  proofs are unbounded.
- ``make coverage`` is not written, so the 90% line and branch figure is
  not measured.

4. Weaknesses
=============

- The CI run takes about 12 minutes on eight cores for lint, test and elab,
  above the ten-minute aim, and the mutants add about 15 minutes more. The
  top-level testbench build takes about 7 minutes.
- The long codeword meets its target by a small margin, 1,981 cycles
  against 2,000 (``tb_long_codeword``, four frames). The g look-ahead during
  pruning is not built. Instead the next op issues in the cycle after the
  survivors, with partial sums that already hold the decision. Screening
  and normalization each still cost one cycle per pruned symbol.
- Table fetch in ``cfy_jobq`` handles one candidate at a time, and a
  combining buffer load stalls the LLR stream while it runs.
- The encoder runs one job at a time, about K/16 + N/16 + E/64 cycles plus
  a fixed overhead per job. No encoder throughput is specified.
- The full-design synthesis takes about two hours in Yosys, most of it in
  ABC.
- The reset synchronizer output drives about 80,000 reset pins through one
  cell. The timing step leaves out reset recovery and removal until
  placement buffers that net.
- The frozen-set tables in ``cfy_mask`` are not reset, so a look-up of a
  half that was never written returns unknown data in simulation.
- Internal ready outputs of ``cfy_jobq`` toward other units are high during
  reset. The block's own ports follow the reset rules.
- The width study uses E = N, so the accumulator width is not exercised by
  it. Repetition and soft combining are checked bit for bit against the
  model instead.
- ``cfy_lpn`` keeps a separate merge network for each list size, about 20%
  more compare-exchange units than one shared network.

.. ===========================================================================
.. known_issues.rst : open items, missed targets and weaknesses
.. ===========================================================================

===========================
Comfrey-SCL Known Issues
===========================

1. Status
=========

Every test of ``make test`` passes, and none is listed as a known failure
(Section 4). The items below are targets not yet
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
   * - Clock at the slow corner, whole design of release 1.1
     - 450 MHz (2,222 ps), no negative slack
     - 376.8 ps worst WC setup slack on release 1.0, before the
       look-ahead (``make synth``). No figure of later RTL
     - A full run takes about two hours here. The run of this release, on
       the RTL at the start of its work (with the look-ahead, the shared read
       buffer and the front-end changes), was still in abc after two hours,
       with layouts, tests and acceptance runs beside it, and did not write
       a netlist. The fetch-ahead of ``cfy_jobq``, the split of
       ``cfy_llrin_frame`` and the shared functions of ``cfy_lmem`` and
       ``cfy_psum`` have no synthesis figure, and ``cfy_mpu`` and
       ``cfy_lpn`` are timed alone only (Timing, Section 4.2).
   * - Slack before placement
     - 333 ps (15%) in every unit
     - ``cfy_mpu`` alone 61.1 ps, ``cfy_lpn`` alone 257.2 ps
       (``make synth-unit``, release 1.1 RTL)
     - ``cfy_mpu``: from the ``opnd_a_i`` port, with the 666.6 ps input
       delay assumed for a unit alone, through a leaf PU, the leaf-lane
       select and the stage-one adders into the output register of a pair
       lane, which a leaf cycle writes but does not use. ``cfy_lpn``: from
       the all-frozen sums of the normalization to the ``offset_o`` port,
       with the 666.6 ps output delay assumed alone. Both ports face a
       register of the neighbouring unit in the design. Neither was fixed
       in the RTL in the time left (Timing, Section 4.2).
   * - Per-unit cycle budget
     - Specification, cycle budget
     - 1 of 72 configurations over budget, N = 64, L = 2, M = 2, by 1
       cycle (``make accept``, ``param_sweep``)
     - Every M = 1 configuration is within budget since the costs come from
       the leaf output register (worst margin 4 cycles). The one miss is a
       punctured N = 64 code (K = 27, E = 27, q = 1, job 47) whose cause was
       not analysed. The sweep's jobs are now drawn from the seed and the job
       index alone, so they differ from the earlier runs.
   * - Layout of every unit
     - Every unit routed, no DRC, no negative slack at WC and BC
     - ``cfy_regs`` routed and clean on release 1.1, ``cfy_seq``,
       ``cfy_pcms`` and ``cfy_crc`` on earlier RTL (``make pnr``). Reduced ``cfy_lpn`` 63.3 ps setup
       and 14.5 ps hold, reduced ``cfy_mpu`` -6.0 ps setup and 20.8 ps hold,
       both after global routing
     - The reduced ``cfy_lpn`` layout was stopped by the memory limit in
       detailed routing, and the reduced ``cfy_mpu`` layout had not finished
       detailed routing when the work stopped, each on its first attempt with
       the current constraints (Timing, Section 6.1). ``cfy_mask``,
       ``cfy_path``, ``cfy_enc`` and the sub-units of ``cfy_lmem``,
       ``cfy_llrin`` and ``cfy_jobq`` were not started, because a layout here
       takes one to three hours and at most two ran beside the synthesis.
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
``make gate-top``, ``make gate-decode``) run outside CI. CI runs lint, test (with coverage
counts), the coverage report, elab, formal and mutants, with the chains
side by side.

4. Known test failures
======================

No test of ``make test`` is listed in ``dv/known_failures.txt``.
``tb_stream_rate`` passes since the job queue fetches the next job ahead.
Below N = 512 it allows, for each beat, one cycle per LLR of the most used
bank lane, as the interface states (Interface, Section 7.3), counted from
the candidate's own map.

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
- The coverage report requires the look-ahead cover properties of
  ``cfy_seq_sched`` by name (``dv/coverage/rtl_cover_points.txt``). The
  other 100 or so RTL cover properties, most of them in the common cells,
  are listed with their counts but not required.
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
  candidate then needs about 8.8 read beats. At N = 128 with a fixed latency
  of 12 cycles and a frozen set and map of its own per candidate, the mean
  interval within a list is about 9.1 cycles, and the test's seed gives 7.9
  while other seeds give 8.0 to 8.6, so the figure of below 8 cycles in the
  interface (Section 7.4) is marginal. A fourth candidate in flight in the
  table stage would give the margin.
- With at most two decode jobs in flight, a job behind a job of one or two
  candidates is fetched only when the job two ahead has issued its tokens,
  so its first packet waits for its own reads (Interface, Section 7.4).
  Jobs of two candidates at one cycle of latency take 577 cycles for 48
  tokens against 564 before the fetch-ahead.
- The stream tests count a bank as free for a packet only from the record
  write of the candidate two places ahead, so about a quarter of the beats
  are counted, and ``tb_jobs_back_to_back`` leaves the first packet of a
  job behind a short job uncounted (11 of its 13 boundaries). Their rate
  rules allow three cycles from the last combining-read beat to the first
  packet beat, a figure that the interface does not give.
- A candidate aborted after its combining write-back has started (aborted
  status with the combining flag set) is not modelled by the scoreboard, so
  ``tb_jobs_abort_ahead`` aims its aborts at read-only buffers.
- The gate-level decode (``make gate-top``) runs netlists synthesized before
  placement from the RTL before the fetch-ahead and the M = 1 cost path.
  Its test drives no early termination, soft combining, abort or bus error,
  a unit taken from its netlist loses its assertions, and the RAM macros
  are simulated from behavioural models.
- Only the long-codeword and parameter-sweep acceptance cases draw their
  frames from the seed and the frame or job index alone. The other cases
  still draw stimulus from the generator that the memory and stream models
  share, so their figures move when the RTL timing changes. The sweep
  reports a configuration that no job measured but does not fail on it.
- The port delays of the timing constraints count from the clock at the
  first register that ``all_registers`` returns. Its insertion delay stands
  for that of the neighbouring units, and other registers of the unit see
  a skew of some tens of picoseconds against it.
- Before the first candidate after reset, the PM, offset, CRC, operand,
  cost and partial-sum registers hold unknown values, because they are data
  without reset. No control decision reads them before they are written.
- The reset synchronizer output drives every reset pin through one cell.
  Synthesis timing leaves out reset recovery and removal until placement
  buffers that net.
- Hold slack before clock tree synthesis was slightly negative at BC in the
  full design of release 1.0 (-2.0 ps) and in ``cfy_jobq`` alone (-0.8 ps).
  It is not meaningful before the clock tree, and no layout has checked
  those paths.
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
- The lpn unit bench and the decode core rely on the scheduler never sending
  an M = 1 symbol in the cycle in which the previous all-frozen update is
  released, because ``cfy_lpn_rank`` then takes the two-cycle path.
- ``.ci/run`` took 33 min 16 s for release 1.1, above the 30-minute aim,
  with the whole-design synthesis, two layouts and acceptance runs beside it
  on the same machine. It has not been timed on an idle machine since
  release 1.0 (25 min 31 s).
- The cover property ``c_token_across_jobs`` of ``cfy_jobq_tab`` (a job's
  first token issued while the token ahead still waits at the output) is
  reached by no test, neither the job queue bench nor the top level. Whether
  the output register allows it at all was not analysed, and the coverage
  report does not require it.
- Coverage exclusions name the source text of their first line, and the
  report fails if that text moves, so an RTL edit near an excluded line
  needs the exclusion file updated.

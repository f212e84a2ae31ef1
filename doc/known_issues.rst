.. ===========================================================================
.. known_issues.rst : open items, missed targets and weaknesses
.. ===========================================================================

===========================
Comfrey-SCL Known Issues
===========================

1. Status
=========

Every test of ``make test`` passes at the seed that CI runs, and no test is
listed as a known failure (Section 4). Fast nodes decode bit-exact to the model in
``tb_fast_sweep``, ``tb_fast_cases`` and ``tb_fast_jobs`` on seeds 1 to 6
and in the acceptance runs. In the parameter sweep no configuration is
slower with every kind than with every kind off at seeds 1 and 2, but the
fast-node budget rows are missed in 26 of 72 configurations (Section 2).
The items below are
targets not yet met, work not yet done, and weaknesses found by review, by
the benches and by the runs named. Each line gives the item and its reason.

2. Missed targets and missing work
==================================

The targets that are not met, and the work not yet done, are listed in the
table below with the best figure measured.

.. list-table::
   :header-rows: 1
   :widths: 25 15 20 40

   * - Target
     - Required
     - Best figure
     - Reason and state
   * - Clock at the slow corner, whole design assembled from the unit
       netlists
     - 450 MHz (2,222 ps), no negative slack, 333 ps aim in every group
     - 313.7 ps worst WC setup slack on commit 613ade9 (``make synth``),
       no TNS, BC hold -2.0 ps. ``cfy_lmem`` 438.1 ps, ``cfy_path``
       493.5 ps, ``cfy_node`` 336.1 ps. Its RTL ships but for ``cfy_jobq``
       and ``cfy_regs``, which are 462.8 ps and 418.9 ps alone on the
       shipped RTL (``make synth-unit``, commit 9451996)
     - Setup is positive in every group, and every group but ``cfy_mpu`` is
       at or above the aim. ``cfy_mpu`` misses it by 19.3 ps on the
       look-ahead select from the slot registers of ``cfy_path``, after two
       attempts at that path. ``cfy_node`` is 3.1 ps above the aim. The BC
       hold misses of ``cfy_path`` (-2.0 ps) and ``cfy_jobq`` (-0.7 ps) are
       register to RAM macro paths with ideal clocks, which hold fixing
       after clock tree synthesis would treat. The assembled design is not
       placed (Timing, Section 5).
   * - Slack before placement
     - 333 ps (15%) in every unit alone
     - ``cfy_node`` -202.2 ps and ``cfy_path`` -113.9 ps alone on commit
       613ade9 (``make synth``, the alone column); ``cfy_seq`` 366.7 ps
     - ``cfy_node`` misses on its capture width port into the
       least-reliable search, and ``cfy_path`` on the port to port path of
       the node-end bypass, from ``stage_i`` to ``psum_l1_lo_o``, both with
       the 30% port budgets of the timing notes on both sides. In the
       assembled design these paths have 336.1 ps and 835.2 ps (Timing,
       Section 4.1).
   * - Fast-node cycle budget
     - Specification, cycle budget, fast-node rows
     - ``param_sweep_fast`` (``make accept-sweep-fast``, seed 1, commit
       256cc04, as on commit 921425c): 26 of 72 configurations over the
       budget with fast nodes, worst by 436 cycles at N = 1,024, L = 1,
       M = 1, and none slower than with every kind off. Seed 2 on commit
       921425c: 24 of 72, worst by 468 cycles
     - The account of Microarchitecture, Section 4.11 (commits 095166b and
       e75dc3d) sets every cycle of the excess of the three worst
       configurations against a budget row. Most of it is the capture of a
       node's messages three cycles after the issue of its last chunk, which
       no row of the budget covers (about 3 cycles a node), then the sums (2
       more for REP, 1 for SPC) and the first op after a node. The first op
       after a node now issues in the cycle after the last survivors, and a
       leaf op at M = 2 and 4 no longer waits for a short-path rate-0 update
       (commit f5769d7), which took the worst margin from 701 to 589 cycles.
       Folding the REP update into the decision was tried and stopped,
       because the specification saturates the PM at 4,095 after the update
       and before the decision costs, so a single ranking would keep a
       different last survivor. In a second attempt the sums and the first
       least-reliable search take a node's chunk from the PU output register
       in its capture cycle, which took the three jobs of the
       account from 589, 552 and 513 cycles over to 476, 436 and 413
       (Microarchitecture, Section 4.11). The fit rule was then changed so
       that no node is decoded fast where the walk is faster. Per node of
       the long path, REP stays 4 cycles over its row, SPC 3, rate-1 2 at
       L = 1 and 1 above, most of it the capture. After two attempts the
       rows stay missed with the figures above.
   * - Selection, traceback and result at M = 1
     - At most 100 cycles after the last symbol, N = 1,024
     - 139 cycles for K = 512 at L = 1 (``make -f dv/unit/core/core_int.mk
       perf``), 113 to 232 cycles for 413 to 875 information bits in the
       sweep (Microarchitecture, Section 4.11)
     - The traceback reads one survivor row of eight symbols a cycle, which
       is eight information bits at M = 1. The walk's slack hides the excess
       when every fast-node kind is off.
   * - Layout of every unit
     - Every unit routed, no DRC, no negative slack at WC and BC
     - ``cfy_seq``, ``cfy_regs``, ``cfy_pcms`` and ``cfy_crc`` routed whole
       on the shipped RTL with no DRC and positive setup and hold slack at
       both corners, recovery, removal and reset-to-data included. Reduced
       ``cfy_node`` routed on the shipped RTL, 0 DRC, -179.5 ps WC setup
       (``make pnr``, ``make pnr REDUCED=1``, Timing, Section 6.1).
       Reduced ``cfy_lpn`` 214.9 ps setup and 39.6 ps hold after global
       routing on commit e3f6f72 (its shipped RTL). Reduced ``cfy_mpu``
       99.1 ps setup and 16.9 ps hold after global routing on commit
       d1c6900
     - The reduced ``cfy_node`` misses setup at WC on its port paths from
       ``cap_width_log2_i`` into the group registers of the least-reliable
       search and the node sums, with the 30% input budget of the timing
       notes. The same paths miss in the unit's synthesis alone and have
       336.1 ps in the assembled design. The reduced ``cfy_lpn`` and
       ``cfy_mpu`` were stopped by the memory limit in detailed routing on
       both attempts, ``cfy_lpn`` at 9.4 GB at 70% of its third pass with
       1,113 violations left and ``cfy_mpu`` at 12.9 GB in its first pass,
       each with other builds beside it. After two attempts both stay
       listed with their figures after global routing. ``cfy_mask``,
       ``cfy_path`` and the sub-units of ``cfy_lmem``, ``cfy_llrin`` and
       ``cfy_jobq`` were not started, and the detailed routing of the
       reduced ``cfy_enc`` was stopped.
   * - Area of ``cfy_llrin``
     - No logic the function does not need
     - 89,338 cells at the reduced size on commit 613ade9 (``make
       synth-unit REDUCED=1``, Timing, Section 6.3), 90,399 on earlier RTL
       and 89,629 before the front-end changes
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

No test is listed in ``dv/known_failures.txt``. ``tb_jobs_back_to_back``
failed before the combining read was split into a body and a tail of four
beats (Interface, Section 7.3): a combined candidate of N = 512 whose bank
was taken late waited 11 cycles with a bank free while its buffered beats
entered the bank one per cycle. It passes on seeds 1 to 7 since.

5. Mutants
==========

The mutation table (deliberate test bugs, applied to copies) held 30 rows
before the fast nodes.
The lines of m04 (moved to ``cfy_jobq_fload``) and m22 (changed in
``cfy_crc`` for the node bits) are gone, so both rows left the table, and a
new draw added m45 (``cfy_jobq_enc.sv``, a reset value) and m46
(``cfy_axi_wr.sv``, a sum turned into a difference). ``unit_jobq`` kills m46.
m45 survives and is waived as equivalent by reasoning: the register is read
only in a state that is entered through the assignment that clears it. The
two waived rows are m38 and m45, both by reasoning and not by a tool proof
(Mutation Testing, Section 6). The 16 rows drawn from the lines changed
since release 1.1 (m49 to m64) are in the table as drawn, although they were
run once before it was committed. m63 did not build and left it, m58 and m60
are killed by ``unit_core_smoke``, and the survivors m49 and m59 are proved
equivalent by a miter against their unit under the neighbours' protocol.
m49 and m51 later left the table with the register they mutated, and m60
when the fit rule changed its line.
A draw from the lines changed since commit 095166b (the flag copies of
``cfy_lpn``, the fit rule of ``cfy_mask``, the sums in the capture cycle of
``cfy_node`` and the look-up bypass of ``cfy_psum``) added m65 to m78,
committed as drawn before they were run. Twelve were killed on the first
run, and m70 and m76 survived until a latency check of the node bench and a
bypass look-up of the path bench killed them. The table holds 56 rows: 53
killed, m59 proved equivalent, and m38 and m45 waived.
``make mutants`` in CI rebuilds every row on the current RTL.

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
  ``cfy_seq_sched`` and the fast-node properties of the bound module
  ``cfy_fast_cover`` by name (``dv/coverage/rtl_cover_points.txt``). The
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
- The stream tests count a bank as free for a packet only from the record
  write of the candidate two places ahead, so about a quarter of the beats
  are counted, and ``tb_jobs_back_to_back`` leaves the first packet of a
  job behind a short job uncounted (11 of its 13 boundaries). The stall
  rule itself is checked on every beat by the assertions of ``cfy_llrin``.
- A combined candidate whose bank is taken late now waits one more read
  latency for the four beats of its tail, and the next buffer is read only
  once the candidate ahead holds its bank.
- The start gate of the combining port counts the beats in the read
  engine's buffer from a copy of its pipeline (R register and one output
  place). A change to that pipeline in ``cfy_axi_rd`` must change the count,
  which the assertion ``a_comb_drained`` checks.
- A candidate aborted after its combining body was requested, and before
  its tail was, still reads its whole body, which the front end drops. Its
  tail is not read (Interface, Section 7.3). A requested body is not
  cancelled, so up to N/8 - 4 beats (124 at N = 1,024) are read for nothing.
  A tail requested just before the abort can appear on the read channel
  any number of cycles later, so the rule bounds which reads are made, not
  when.
- The gate-level decode (``make gate-top``) runs netlists of the final RTL
  synthesized before placement, in five builds of a few units each, never
  all thirteen at once. Its test drives no soft combining, abort or bus
  error, a unit taken from its netlist loses its assertions, and the RAM
  macros are simulated from behavioural models.
- Only the long-codeword and parameter-sweep acceptance cases draw their
  frames from the seed and the frame or job index alone. The other cases
  still draw stimulus from the generator that the memory and stream models
  share, so their figures move when the RTL timing changes. The parameter
  sweeps fail when a job's first candidate is not measured or a
  configuration (N, L, M) that a job drew has none measured, and from
  1,000 jobs on every one of the 72 must be measured, but the 40 jobs of
  the CI run draw only 29 to 34 configurations (seeds 1 to 6) and pass over
  the others. A job with an early-termination threshold is decoded again
  with it off, and only that decode is timed, so the cycles to an early
  stop are checked against the model but held to no budget. Before that
  change ``tb_param_sweep`` failed its stimulus check at seeds 2 to 6,
  because a first candidate that stopped early was not measured, and CI
  runs seed 1 only.
- The port delays of the timing constraints count from the clock at the
  first register that ``all_registers`` returns. Its insertion delay stands
  for that of the neighbouring units, and other registers of the unit see
  a skew of some tens of picoseconds against it.
- Before the first candidate after reset, the PM, offset, CRC, operand,
  cost and partial-sum registers hold unknown values, because they are data
  without reset. No control decision reads them before they are written.
- The reset synchronizer output drives every reset pin through one cell.
  Synthesis timing leaves out reset recovery and removal, and the whole
  design is not placed, so that net is timed by no run. Each unit's layout
  times recovery, removal and the reset-to-data paths from its ``rst_ni``,
  with the 30% input budget standing for that net.
- Hold slack before clock tree synthesis is slightly negative at BC in the
  assembled design of commit 613ade9, -2.0 ps in ``cfy_path`` and -0.7 ps
  in ``cfy_jobq`` (Timing, Section 4.1), as it was in the full design of
  release 1.0 (-2.0 ps) and in ``cfy_jobq`` alone (-0.8 ps, also on the
  shipped RTL). It is not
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
  the interface, and the block does not check it. Such a write while a
  descriptor request is held for the read engine changes the request's
  address and fires the engine's port assertion.
- The encode descriptor request is held for the read engine like the
  decode one, but the encode unit presents it only while its read port is
  idle, so no test has held it. ``tb_rings_disable_enc`` passes on the RTL
  before the hold as well.
- HEAD, TAIL and FETCH are reduced to the slot count in the cycle after a
  SIZE write. The proof of the completion unit keeps SIZE constant, so the
  reduction is checked in simulation only (``unit_jobq_resize``,
  ``unit_regs``, ``tb_rings_size_dec`` and ``tb_rings_size_enc``), and the
  gate-level top-level test makes no SIZE write or ring disable.
- No mutants were drawn from the lines of the ring index rule and the held
  descriptor requests.
- ``unit_jobq`` refuses an encode descriptor by mode 3 only, so a fault in
  the other encode descriptor checks of ``cfy_jobq_enc`` is found at the top
  level (``tb_enc_desc_checks``) and not by the unit bench, which is the one
  that runs the mutants of that file.
- Interface, Section 5.7 gives the encode descriptor as words 0 to 11 but
  lists fields for words 0 to 7 only, and does not say whether bits above
  39 of its table addresses are checked or ignored. No test writes words 8
  to 11 or those bits.
- CNT_ERRORS counts a decode job error when its status word is sent, and an
  encode job error when its status word has its write response.
- The lpn unit bench and the decode core rely on the scheduler never sending
  an M = 1 symbol in the cycle in which the previous all-frozen update is
  released, because ``cfy_lpn_rank`` then takes the two-cycle path.
- ``.ci/run`` took 15 min 21 s on commit 98270af, the shipped RTL, with
  nothing else running on eight cores, and 32 min 52 s on commit 6af6777
  with gate-level builds and a layout beside it at its start. The test and
  mutation chains are the longest. It was not timed on a machine of two
  cores, where its four chains share a quarter of them.
- Coverage exclusions name the source text of their first line, and the
  report fails if that text moves, so an RTL edit near an excluded line
  needs the exclusion file updated.
- ``c_token_across_jobs`` (a job's first token issued in the cycle the last
  token of the job ahead is taken) is reached at the top level only when
  the next job's first candidate fails its entry check
  (``tb_jobs_long_packets``). A valid first candidate spends a cycle in the
  evaluate register, and by then the table stage is full
  (Microarchitecture, Section 3).
- ``tb_jobs_short_chain`` judges only 0 to 2 of the 59 later first packets of
  a run, because the ports show a bank as free only late. The stall-rule
  assertions in ``cfy_llrin`` check every beat inside the block instead.
- The lpn proof with node inputs takes about 20 minutes at depth 10, four
  to five times longer than before.
- The fast-node benches of ``cfy_node`` and ``cfy_path`` have references
  written from the specification alongside the RTL of those units, not
  apart from it. The
  top-level fast-node tests use the reference model, which was written
  apart from the RTL.
- The reference model writes a survivor entry for each all-frozen symbol
  inside a fast node, every position naming itself, where the RTL writes
  none (Specification, Section 4.9.2). The traceback gives the same path
  and bits either way, which the top-level tests check on every result,
  but the survivor memory itself is not compared.
- The fast-node cover properties are read from the nets between the units
  in ``cfy_top``, not from inside ``cfy_node`` or the scheduler. Eleven
  fast-node points are still counted from the model's trace, so each is
  evidence only with its test passing.
- The pruning proof's environment never offers a short-path update in the
  cycle of a decided symbol, which ``cfy_lpn`` now accepts at M = 2 and 4.
  That case is checked by the decode-core and top-level benches only.
- The first leaf op after a fast node can issue with ``node_done``, so its
  survivors can come in the cycle after the staging register is taken,
  with no cycle to spare. The assertions ``a_no_survivors_beside_node`` of
  ``cfy_path`` and ``cfy_crc`` guard it. The smoke bench delivers
  ``node_done`` exactly two cycles after the last survivors.
- The cover property of an early-termination threshold passed inside a node
  compares the offset alone with the threshold, because normalization
  leaves the best PM at zero. The abort-during-splits property assumes that
  no other node starts between a node's first split and its last
  survivors. Only ``tb_fast_jobs`` reaches either, and only the coverage
  report fails if it stops doing so.
- The miter of m59 is bounded at depth 6, on the reduced size, with an
  induction lemma. The harness names internal signals of ``cfy_path``, so
  a rename there fails ``make mutants`` until it is updated.
- ``tb_abort_comb_reads`` fails on a late tail by itself only in its rounds
  with both banks held. Its other rounds catch a tail read after the abort
  only through the count at the end of the run. It aborts no job with a
  combining write-back and no candidate of N = 32.
- Yosys merges flops of the same input when ``keep`` is only on their
  nets, so the copies of the release and update flags of ``cfy_lpn`` carry
  ``keep`` on their ``always_ff`` blocks, which a three-flop case through
  the flow's synthesis kept apart. A flow that ignored the attribute would
  merge them back without an error, and the assertions that each copy
  equals its origin run in simulation only. Some copies still drive wide
  selects (the list state about 124 bits, the PM output 96), so each keeps
  a small buffer tree.
- The look-up bypass of ``cfy_psum`` is never taken in a candidate start
  cycle. Before, it could be taken there for a write of the candidate that
  had just ended, so ``psum_*_o`` can differ from the earlier RTL in that
  one cycle, with values no op of the new candidate reads.
  ``a_bypass_select`` is not checked in that cycle.
- The fit table of rate-1 and SPC nodes (Specification, Section 4.9) was
  set from the node and walk cycles of the sweep's seed-2 candidates and
  checked by the sweep at seeds 1 and 2. The REP and rate-0 rules follow
  from the cycle counts. Some sizes that now fit, such as REP of 8 or 32
  positions that ends the codeword, were not measured there. Single jobs
  can still be a few cycles slower with every kind (+4 cycles for one job
  of seed 1), as the rule is judged on the means of a configuration.
- The node sums and the first least-reliable search take a chunk from the
  PU output register of ``cfy_mpu`` in its capture cycle, so ``cfy_node``
  alone has port to register paths from ``pu_out_i`` with the 30% port
  budget (-154.8 ps at the reduced size, ``make synth REDUCED=1``). They
  are judged in the assembled netlist.
- A node captured right behind a short-path rate-0 node waits until that
  node's update has left, up to 2 cycles, and faster nodes wait more often
  for the staging register of the node before. The node bench never places
  a node right behind a short-path update, and no cover point counts the
  wait.
- The capture-timing assertions of ``cfy_top`` keep their own copy of the
  three-cycle delay of the PU output register, and the short-path read
  depth of ``cfy_node`` and the two stages of ``cfy_node_sum`` are separate
  numbers tied only by an assertion that reads a register inside
  ``cfy_node_sum``. Every assertion added since commit 095166b fired on a
  planted fault (Verification Plan, Section 9.4) except three.
  ``a_known_ctrl`` of ``cfy_node_search`` cannot fail in the two-state
  simulator, as no ``CFY_ASSERT_KNOWN`` can. ``a_bypass_at_start`` of
  ``cfy_psum`` and ``a_capture_across_start`` of ``cfy_seq_sched`` are
  reached by no bench, because the job sequencer keeps a candidate start
  clear of its last op and of the node's staging register (read from the
  RTL, not shown by a run). ``a_zero_sums_loaded`` misses a short-path pipe
  one stage shorter than the sums when the node's last chunk follows
  another chunk.
- The resets of ``tb_fast_reset`` and the aborts of ``tb_fast_jobs`` are
  placed from the node phases that the bound ``cfy_fast_cover`` shows in a
  run without them, and each test fails unless the design is in the
  intended phase at the reset or the abort broadcast (Verification Plan,
  Section 4). Only the first capture of a node reaches ``cfy_top``, so a
  multi-chunk capture is confirmed only in the cycle of that capture, and
  the node that each step and node end belongs to is inferred from the walk
  order. The round of ``tb_fast_reset`` at L = 2, M = 4 often leaves no
  decode window and then resets anywhere, and a round that finds no
  multi-chunk node falls back to any fast node. In the larger abort cases
  at L = 2 the window is shorter than one block of the code. No test resets
  or aborts in a rate-0 node that ends the codeword or with two short-path
  updates in flight. A build without the bound module, such as a netlist
  harness, cannot run either test.
- A failed combining write-back is reported as BUS_ERROR also when its job
  is aborted (Interface, Section 4.4). ``tb_jobs_abort_bus_error`` checks
  it on the first candidate of one job at N = 128 only, never on a candidate
  behind the first aborted one. A read bus error of an aborted candidate
  may report either status, and no test aborts a job on a failed list read
  or a failed result write, the second of which the interface leaves
  undefined. The scoreboard does not check which candidate is the first
  aborted, nor the undefined fields of an aborted record, and it looks for
  writes to an aborted candidate's buffer only up to that candidate's own
  record.
- ``gate_top`` reads its fast-node and early-termination cover points from
  the model, not from the design, and it stops early only twice a seed.
  Its fast-node codes all have E = N and no job has L = 4 with M = 4.
- No mutants were drawn from the lines changed after the draw of m65 to
  m78: the status of a failed write-back in an aborted job (``cfy_seq``,
  ``cfy_jobq_res``, ``cfy_llrin_comb``). The node bench now requires the
  exact first-step latency of each node class, so a deliberate latency
  change must update it, and the bypass look-up of the path bench happens
  only when an idle cycle comes before a node's staging register.
- A design review of the fast-node RTL left these findings open: local
  enums and structs in ``cfy_node``, ``cfy_node_search`` and
  ``cfy_seq_sched`` where the package would hold them, a local copy of the
  key type in ``cfy_lpn_norm``, a PM carried through the cost-pair array by
  casts in ``cfy_node``, fixed widths in ``cfy_psum`` and literals that
  assume an M of at most 4 in ``cfy_mask``, the hold of a late node
  decision in ``cfy_lpn`` that the decode core never uses, steering
  registers without reset in ``cfy_node`` (``last_q``, ``origin_slot_q``,
  ``moved_q``), a staging register of about 640 flops where 256 would hold
  the codeword, ``cfy_seq_sched`` and ``cfy_node`` past 600 lines of logic,
  and Verible formatting differences in ``cfy_node``, ``cfy_node_search``,
  ``cfy_seq_sched``, ``cfy_seq`` and ``cfy_ptr``.
- The fit rule of Specification, Section 4.9 is written once for the model
  and the decode-core benches (``dv/model/cfy_fit.h``) and once in
  ``cfy_mask``. The benches therefore check ``cfy_mask`` against the model's
  reading of the rule, and only the model's own test compares that reading
  with the tables of the specification. The classing by frozen bits is
  still written in the model and in each of the two benches.
- A second reading of the fast-node RTL changed since commit 095166b found
  no functional fault, and these points. Without ``CFY_ASSERT_ON`` the
  ports ``merge_valid_i`` and ``list_valid_i`` of ``cfy_lpn_norm`` and the
  register ``look_m_log2_q`` of ``cfy_psum`` are read only by assertions, so
  a lint without assertions warns on them, and CI lints with them on. The
  rate-1 and SPC rows of ``fit_end_q`` in ``cfy_mask`` copy ``fit_q``, and
  only the rate-0 and REP rows differ at the codeword end. ``cfy_lpn``
  waives the unused flags of the inner merge nodes in the RTL where the
  outputs could be left open. The fit table of Specification, Section 4.9
  and the fast-node budget rows were measured before the node sums moved to
  the capture cycle, which saves one or two cycles a node, and were not
  measured again.
- The fast-node account replays the sweep's candidates in the decode-core
  bench with CRC length 0. Its totals match the sweep, but the CRC length
  was not varied on its own.

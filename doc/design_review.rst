.. ===========================================================================
.. design_review.rst : plan review findings and their fixes
.. ===========================================================================

=============================
Comfrey-SCL Design Review
=============================

1. Method
=========

The architecture plan was reviewed before design work by reviewers who had
only the requirements and the plan. They worked concrete cases through the
plan, recomputed its budgets, and reported only faults they could show with
a failing case. A second reading of the plan and the requirements added the
cases D1 to D5. The g look-ahead, the combining reads ordered by address and
the shared read buffer of the AXI read engine were reviewed in the same way
when they changed the architecture, which gave the cases A1 to A5. The
fetch-ahead of decode jobs across a job boundary was reviewed the same way
from the interface alone, which gave the cases J1 to J10, and the cases
J11 to J14 are the changes it was made for. J15 was found while the queue
was widened to eight jobs in flight. The plan of the fast nodes was reviewed
before their design by a reviewer who had only the requirements and the
plan, which gave the cases F1 to F6. Each finding below
states the fix adopted and the test or run that covers it.

2. Findings
===========

The findings, their severity, the fix and the covering test are listed in the
table below. A test name refers to a top-level test of ``make test`` unless
another target is named.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 32 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Two jobs share one combining buffer. The second job's read overtakes
       the first job's write-back, because AXI does not order reads against
       writes, and the bank is released to the next candidate while the
       write-back still reads it.
     - High
     - A bank is released only after pre-computation and its write-back have
       both read it. A combining read waits for the response of every earlier
       write-back whose byte range overlaps its buffer, including one not yet
       sent. A candidate's result waits for its own write-back.
     - soft_combine (back-to-back jobs on one buffer, slow write responses,
       write-back SLVERR), jobs_back_to_back (buffers shared across queued
       jobs)
   * - R2
     - In a blind search with candidates of different N, the traceback of
       candidate k reads the frozen set that candidate k+2 has already
       loaded into the same table half.
     - High
     - The survivor memory stores each symbol's frozen vector, and K, the CRC
       length and the result address travel with the survivor buffer, so the
       traceback reads no table.
     - multi_cand, blind_search
   * - R3
     - At L = 1 and N = 512 an op of 128 elements reads level 1, which
       delivers only 32 positions per cycle.
     - Medium
     - Ops that read level 1 run in chunks of min(W, 32) elements, and the
       look-ahead covers only single-chunk ops.
     - m1_sweep (L = 1 and 2 at N ≥ 256)
   * - R4
     - Firmware rewrites a frozen set at one address between jobs, and the
       table cache serves the old contents.
     - Medium
     - The table cache is emptied at every job start. With the fetch-ahead
       of jobs each entry also carries the low bit of its job's tag (J7).
     - table_share, jobs_table_rewrite (rewrite while the job ahead holds
       the address)
   * - R5
     - Reset in the middle of a burst leaves stale responses that would be
       taken for new ones.
     - High
     - ``rst_ni`` is the reset of every connected interface, so the
       connected components reset with the block.
     - reset
   * - R6
     - A failed job's packets are drained to the next marker, and if the next
       job's first beat lacks the marker every later result shifts by one
       job.
     - High
     - Each job's first beat carries a marker and a tag, beats are discarded
       until a marked beat at every job start, and tags are compared to
       drain earlier jobs and end the expected job on a later one.
     - framing
   * - R7
     - A one-bit abort issued while job J finishes lands on job J+1.
     - Medium
     - The abort names a ring index, an abort of a completed job is reported
       as missed, and completion wins a tie.
     - abort, jobs_abort_ahead (job fetched ahead)
   * - R8
     - A descriptor read error leaves no place for the error status, and a
       result write error leaves a stale record that firmware takes for the
       result.
     - Medium
     - A job status word is written into the ring slot after every other
       write of the job, and HEAD advances after it. A failing status word
       write is captured with its ring index.
     - errors, jobs_error_ahead (job fetched ahead)
   * - R9
     - A bitonic first pruning stage takes eight cycles at M = 4, which puts
       the (1024, 480) decode above 2,000 cycles.
     - High
     - The first stage ranks by all-pairs comparison in two cycles, and the
       second stage stays a bitonic merge of two layers per cycle.
     - long_codeword (cycle count), lpn unit bench, ``make formal``
   * - R10
     - 8x repetition or a combined reception overflows the 7-bit level-1
       entries and clips the repetition gain.
     - Medium
     - Banks accumulate in 10 bits, and a per-candidate shift with rounding
       and saturation returns each LLR to 6 bits.
     - rate_recovery, ``make model-widths``
   * - R11
     - Repetition and an unaligned puncture offset need a read-modify-write
       on every lane in every beat, which a one-port macro cannot give.
     - Medium
     - Banks are per-lane flop arrays of at most 4,096 bits each.
     - rate_recovery (ingest rate in beats per cycle)
   * - D1
     - The job tag is the ring index. An aborted job in slot 15 of a 16-slot
       ring still sends its packets, and job 0 after the wrap reads tag 15
       as a later job, so jobs 0 to 14 fail and the next job in slot 15
       decodes the stale packets.
     - High
     - The tag is a free-running job number modulo 256, compared as a signed
       8-bit difference, with at most 63 jobs outstanding.
     - framing (abort at the ring wrap)
   * - D2
     - A packet that ends early, or an abort, leaves the combining buffer
       holding a partial or mixed sum, and firmware cannot tell whether it
       was updated.
     - High
     - The write-back starts only after a packet of exactly E LLRs with no
       error or abort and always completes once started. The result record
       states whether the buffer was updated.
     - soft_combine (short packet, abort)
   * - D3
     - After a failed encode job the next job encodes the failed job's
       payload, and every later job is one packet behind.
     - High
     - Every encode job, failed or not, consumes exactly one input packet up
       to TLAST. A wrong payload length fails that job only.
     - encoder (failed job, wrong length)
   * - D4
     - PM saturation before the merge reorders the merge inputs and drops the
       true best hypothesis.
     - High
     - The pruning sum is 13 bits and never saturates. Saturation applies
       only after normalization.
     - lpn unit bench (sums near 4,095)
   * - D5
     - A queued job takes its defaults at an unspecified time, so a default
       written after the doorbell may or may not apply.
     - Medium
     - All defaults are captured together at descriptor fetch, and DEC_FETCH
       shows which jobs have been fetched.
     - defaults
   * - A1
     - A combining write-back gets SLVERR on its last burst after its other
       bursts were written. The next candidate on the same buffer no longer
       waits, reads the partly written buffer and decodes it with no error.
     - High
     - Not fixed in the RTL. The interface states that a failed write-back
       leaves the buffer undefined and that firmware must not combine on it
       again (Interface, Section 5.4). The same holds for the earlier rule
       that waited for every write-back. Listed in the known issues.
     - errors (write-back SLVERR); the following read is not tested
   * - A2
     - Three candidates: the first writes back buffer B, the second reads B
       and the third reads a disjoint buffer. The third read is issued only
       after the first write-back's response, because reads are issued in
       list order, one buffer at a time, which the interface did not say.
     - Low
     - The interface and the microarchitecture describe the order as built
       (Interface, Section 5.4).
     - soft_combine, stream_rate
   * - A3
     - At 12 cycles of read latency the combining port delivers 16 beats
       every 18 cycles (0.89 beats per cycle), because its tracker holds four
       4-beat pieces and frees an entry one cycle late, while the documents
       gave it two 16-beat bursts.
     - Low
     - Not fixed in the RTL. The documents give the figure (Microarchitecture,
       Section 3), and the known issues list it. No use-case target depends
       on it.
     - Reasoning only
   * - A4
     - The frozen-symbol update was described as made at the leaf, while it
       is made one cycle before the leaf op, or earlier for a one-op symbol,
       and dropped when it meets a decision.
     - Low
     - The decision contract states both rules (Microarchitecture, Section
       4.7).
     - corner_symbols, lookahead
   * - A5
     - In the long codeword (N = 1,024, L = 4, M = 4) the look-ahead is
       skipped whenever the next g spans more than one chunk, 15 of 255
       transitions, so those decisions keep the operand register on the
       critical path.
     - Low
     - As planned for a g of more than one chunk. The known issues list the
       budget rows this leaves.
     - lookahead (fallback cover points), make accept (long_codeword)
   * - J1
     - Job A has 32 candidates and job B is fetched ahead. A's list read
       fails at entry 10, so A issues no further token, and B, which waits
       for every token of A, never starts. An abort of A before its entries
       are read ends the same way.
     - High
     - A job is done with its tokens when its last token is issued, or when
       its descriptor or list read fails, and B waits only for that
       (Interface, Section 4.2).
     - errors (list read SLVERR with the next job queued; whether that job
       was fetched ahead at the failure is not checked), unit_jobq
       (ahead_error)
   * - J2
     - A later tag ends job A after 20 of its 32 packets. A's entry 25 then
       fails its checks, and a failed candidate consumes its packet, which
       is B's first.
     - High
     - After a framing end every later candidate of the job takes no packet
       and gets the framing status unless it is aborted. The front end
       already did so. The interface now says it (Section 7.2).
     - framing (marker inside a job); a failed entry after the end point is
       not tested
   * - J3
     - An abort names a job two behind the decoding one, before its fetch. If
       an aborted job were not fetched, the next job would take its tag and
       every later job would bind the packets of the job before it.
     - High
     - Every queued job is fetched in ring order and takes the next tag,
       aborted or not (Interface, Section 4.2).
     - abort, abort_sweep, jobs_abort_ahead
   * - J4
     - An abort of job B meets the failure of B's descriptor check or read
       in one cycle, and the interface gave no outcome.
     - Medium
     - The status is ABORTED or the error status, and which one is free. The
       job issues no token either way (Interface, Section 4.4).
     - jobs_abort_ahead (abort swept across the first record); the exact
       cycle of a descriptor error is not aimed at
   * - J5
     - While the LLR source stalls, 129 jobs end without packets (aborted or
       failed). The expected tag then runs 129 ahead of the source, the
       source's next marked beat compares as a later tag, and jobs are bound
       to the wrong packets.
     - Medium
     - The LLR source must never lag the block by 128 jobs or more, counting
       such jobs (Interface, Section 7.4).
     - Not tested. A rule on the source
   * - J6
     - A job queued one cycle before the first packet could start still
       waits for its descriptor, list entry and tables, about three read
       latencies and 35 cycles, although the stall list called it queued in
       time. With at most two jobs in flight a job behind a job of one or two
       candidates waits the same way.
     - Medium
     - The stall list states the wait of a job queued late, after the last
       token of the job ahead, with the three reads. Up to eight jobs are in
       flight, so a job behind a short job no longer waits (Interface,
       Sections 4.2 and 7.4).
     - unit_jobq_boundary_l1, unit_jobq_boundary_l12, unit_jobq_flight_l1,
       _l12 and _l30, jobs_back_to_back, jobs_short_chain
   * - J7
     - The interface still emptied the table cache at every job start, so
       fetching job B would drop the entries that job A still needs. The
       first design also let A's last table read claim an entry in the cycle
       that B cleared the cache, which B could then hit.
     - Medium
     - Every cache entry carries the low bit of its job's tag, so no job is
       served from another job's entries (Interface, Section 5.3).
     - jobs_table_rewrite, table_share, unit_jobq (rewrite)
   * - J8
     - A descriptor error of job B, found while job A still decodes, could
       be counted in CNT_ERRORS before A's done interrupt.
     - Low
     - A decode job error counts when its status word write is sent, so in
       ring order (Interface, Section 4.1).
     - Reasoning only. regs_rules checks the count, not its cycle
   * - J9
     - A DEF write lands in the cycle in which job B's descriptor read is
       issued, and the interface did not say whether B takes it.
     - Low
     - A write in that cycle does not apply to the job (Interface, Section
       4.3).
     - Reasoning only. defaults does not aim at that cycle
   * - J10
     - Job B is aborted after it is fetched ahead and before its first token.
       Without tokens the front end writes no record for its candidates, so
       the status word would count none.
     - Medium
     - The result unit writes the aborted records of such a job itself, in
       ring order (Interface, Section 4.4).
     - jobs_abort_ahead, unit_jobq (ahead_abort), the result-order proof
   * - J11
     - In a slot the demapper streams several jobs back to back, and the
       first two packets of every job waited 7 to 14 cycles for the job's
       descriptor, list and table reads, because a job was read only when
       the job ahead was done with its reads.
     - High
     - The next job's descriptor, first entries and tables are read while
       the job ahead still issues tokens, up to eight jobs in flight
       (Interface, Section 4.2).
     - stream_rate, jobs_back_to_back, unit_jobq_boundary_l1 and _l12
   * - J12
     - Job B, fetched ahead, has a malformed descriptor, or an SLVERR on its
       descriptor or list read, while job A decodes.
     - Medium
     - B gets its error status only, written in ring order after A, and A
       and the job after B are exact (Interface, Section 9).
     - jobs_error_ahead
   * - J13
     - The ring is disabled, or TAIL is written, while a job is fetched ahead.
     - Low
     - The job fetched ahead completes, fetching stops after it, and a TAIL
       write only adds jobs behind it (Interface, Section 4.2).
     - jobs_ring_ahead
   * - J14
     - At M = 1 the stage-one costs were registered after the leaf messages,
       so S-COMBS took one cycle against a budget of 0 and 16 of 72 sweep
       configurations were over their per-unit budget.
     - Medium
     - At M = 1 the costs come from the leaf output register and a magnitude
       register beside it, and the first pruning stage ranks the two
       hypotheses in the cycle the costs arrive (Microarchitecture, Section
       4.6).
     - make accept (param_sweep), m1_sweep, unit_lpn
   * - J15
     - Jobs of one candidate at N = 32 behind a job whose frozen set of 1,024
       bits waits for a free table half. The next token was held behind that
       load, so at 30 cycles of read latency a job's first token came one
       cycle after its packet could have started.
     - Low
     - A pending register holds the load, so the token goes first.
     - unit_jobq_flight_l30
   * - F1
     - N = 64, M = 2, L = 2. A walked mixed node ends in an information
       symbol, and the g that computes the next rate-1 or SPC node is one
       chunk, so the look-ahead computes it during pruning and the select
       feeds it on. It never passes the PU output register, where cfy_node
       captures, and the node decodes from stale values.
     - High
     - The op that computes a fast node's messages and the op after a fast
       node issue without the look-ahead (Specification, Section 4.9).
     - fast_cases (F1 group), fast_sweep, and a cover point for it
   * - F2
     - N = 1,024, M = 1, L = 1. Two rate-1 nodes of 128 back to back. The CRC
       takes the first node's bits over 8 cycles, but the second capture
       overwrites the codewords that feed it, so a correct frame fails its
       CRC.
     - High
     - At node end u goes to a staging register that cfy_crc and cfy_path
       drain. The next capture waits until it is free, and the next survivor
       update waits for both.
     - fast_cases (F2 group), unit_node, unit_path
   * - F3
     - M = 4, L = 1, a REP node of 32 with 14 messages at -50 and 18 at +30.
       Both costs clip to the 9-bit cost and tie, so v = 0 wins where max-log
       picks v = 1.
     - Medium
     - The node adds min(C0, C1) to the PM as an all-frozen update with a
       12-bit cost, and the decision takes costs 0 and the difference,
       saturated at 511. Rate-0 sums saturate at the PM width.
     - fast_cases (F3 group), unit_node, model_check
   * - F4
     - N = 32, M = 1, L = 1. An SPC node of N/2 sits in lanes 0 to 15 of
       128. With odd parity the least reliable search picks an idle lane, the
       flip lands outside the node, and a frozen bit decodes to 1. At L = 2 a
       rate-1 node of 16 in 64 lanes duplicates survivors the same way.
     - Medium
     - A lane mask from the node size and the chunk: lanes outside the node
       count 0 in sums and parity and are never a least reliable position.
     - fast_cases (F4 group), fast_sweep, unit_node
   * - F5
     - L = 8, M = 2, a rate-1 node of 8: the walk takes about 39 cycles and
       the fast node 59 or more, so enabling the kind slows the decode.
     - Medium
     - Rate-1 and SPC nodes are fast only where the budget gives fewer
       cycles than the walk, by the table of L, M and Nv in the
       specification (Section 4.9), which the model follows.
     - make accept-fast (param_sweep_fast), model_check
   * - F6
     - At M = 1 a rate-1 node of 128 fills 16 rows of survivor entries while
       the CRC takes 8 cycles, so waiting on the CRC alone lets the next
       decision meet unwritten entries. The M = 1 invariant fails with fast
       nodes on, on magnitude ties.
     - Low
     - The wait covers the survivor memory too. The invariant is stated with
       every kind off.
     - fast_cases (F6 group), unit_path

.. ===========================================================================
.. verification_plan.rst : top-level testbench, tests and targets
.. ===========================================================================

==================================
Comfrey-SCL Verification Plan
==================================

1. Testbench
============

The top-level testbench is a C++ harness around ``cfy_top`` verilated with
assertions on. Every test starts from random initial state
(``+verilator+rand+reset+2``) on a fixed seed, and every expected value comes
from the transaction-level reference model in ``dv/model``, which is linked
into the harness. The harness drives every port of the block and resets each
of its models in the same half cycle as ``rst_ni``, as the AMBA protocols
require of the components on PRESETn and ARESETn.

The harness models are listed in the table below.

==================  ===============================  ================================================
Model               Files                            Function
==================  ===============================  ================================================
Clock and reset     ``dv/tb/tb_env.*``               Cycle loop, asynchronous reset of block and
                                                     models together, reset-state output checks,
                                                     per-wait and per-test cycle watchdogs
AXI4 memory         ``dv/tb/axi_mem.*``              Sparse byte memory, random read and write
                                                     latency, AR/AW/W ready stalls, read data
                                                     interleaved across IDs and in order within
                                                     one, SLVERR and DECERR by address range
APB and firmware    ``dv/tb/apb_fw.*``               APB4 master, ring set-up, descriptors,
                                                     candidate lists and tables in memory,
                                                     doorbells, interrupt service, defaults
Demapper            ``dv/tb/demapper.*``             LLR packets per candidate with marker and tag,
                                                     random gaps, faulty packets built per test
Encoder streams     ``dv/tb/enc_stream.*``           Payload source with gaps, code-bit sink with
                                                     random TREADY and stability checks
Scoreboard          ``dv/tb/scoreboard.*``           Result records, payloads, status words,
                                                     combining buffers, counters and encoder output
                                                     against the model
Stimulus            ``dv/tb/stimulus.*``             Codes from the model's construction, payloads,
                                                     BPSK over AWGN quantized to 8 bits
Loopback            ``dv/tb/selftest/``              Stand-in ``cfy_top`` that checks the models
                                                     without the design
==================  ===============================  ================================================

The firmware model takes every register offset and field from
``include/cfy_regs.h``. Memory structures are written through the memory
model's back door, as a processor would write them, and read back the same
way once HEAD has passed the job.

2. Checks
=========

2.1 Bus protocol
----------------

The memory model fails a test on the first AXI4 rule broken by the block.
The rules checked are listed below.

- Every burst is INCR with a size of 16 bytes, at most 16 beats long, aligned
  to 16 bytes, and never crosses a 4 KB boundary.
- Every ID is in the ID table of the interface specification.
- WLAST is set on the last beat of each burst and on no other beat.
- AR, AW and W payloads are held stable, and valid stays high, until ready.
- No AR or AW burst touches an address range that the test has fenced.
- No valid and no ready output is high while ``rst_ni`` is low, and
  ``pready_o`` is high.

Write data reaches memory only with the write response, and a read returns
memory as it was when its address was accepted. A read issued before an
earlier write's response therefore sees the old data, which is the ordering
AXI4 permits.

2.2 Results
-----------

For each completed job the scoreboard reads the job status word and then
every candidate's result record in list order. A decoded candidate is checked
field by field against ``cfy::rate_recover`` and ``cfy::decode_fixed``: the
status, the CRC, early-termination and combining flags, the list position, the
path metric, the normalization offset, the payload length, the candidate
index and the tag. The payload is compared bit for bit, pad bits of the last
beat must be zero, and the 16 bytes after the last beat must be untouched.

A combining write-back is compared with the model's accumulators before the
decode fields. It is assembled from the writes with the combining ID, in
response order, and not read from memory, because a later candidate on the
same buffer can write it back before this job's status word. The model
starts a combining read from the scoreboard's copy of the buffer, or from the
contents when the job was queued if the block has not written it.

The candidate entry checks of the interface specification are computed by
the scoreboard from the values it wrote, and a failing entry is expected to
give the malformed status. Outcomes that the model cannot know (bus errors,
framing, length and abort) are set by the test from the interface
specification. The six counters are compared at the end of every test.

Position, path metric and offset are checked on every decoded record. An
early-terminated record must carry position 0, path metric 0 and the offset
after the symbol that stopped the candidate. The offset comes from the model,
and position and path metric from the specification. After an all-frozen
symbol position 0 need not hold the least metric, and the model then reports
its metric, which is not 0.

When a candidate list read fails, the candidates whose entries arrived before
the failing beat are checked as above, and every later candidate's result
record must be untouched. The candidates completed in the status word must
equal the records written.

In a job aborted while it runs, the candidates ahead of the first record
with the aborted status are checked as above, and every later one must be
aborted too, except a candidate that the test expects to fail its
write-back with BUS_ERROR. An aborted record must have the CRC and
early-termination flags clear and no payload. When its combining flag is
set, its write-back is checked against the model as above and the model's
copy of the buffer takes the new values. When the flag is clear, no write
with the combining ID may reach the buffer between the last checked
write-back and the record, and the model's copy keeps its old values. The
candidates completed of an aborted job must equal its candidate count.

A failing combining check reports the LLRs that reach the position and the
buffer entry when the job was queued. A failing offset of an
early-terminated candidate reports the symbol at which the model stops and
the symbol after which the block's value is first reached.

3. Tests
========

Each test prints its seed first (``SEED=n``, as the test runner reads it),
then its measured rates, and ends with its cover points and the cycles per
candidate of every decode job checked. A failing test prints the same
summary and exits non-zero on the first mismatch with the test name, seed,
cycle and the values compared. The tests are listed in the table below with
the design review findings they cover.

====================  ==========================================================  ==========
Test                  Stimulus and checks                                         Findings
====================  ==========================================================  ==========
m1_sweep              M = 1 at N = 32 to 1,024, L = 1 to 8, q = 1 and 2, CRC      R3
                      lengths 0, 6, 11, 16, 24 and 32 with identifiers, noisy
                      and noiseless frames in every rate-recovery mode, stream
                      backpressure and AXI latency up to 20 cycles, N = 32 at
                      K = 16 with L = 1
multi_cand            Jobs of eight candidates whose consecutive N and frozen     R2
                      sets differ, results in list order
rate_recovery         Repetition up to 8x (N = 128, E = 1,024 and N = 1,024,       R10, R11
                      E = 8,192), unaligned puncture offsets, shortening, every
                      shift, random sub-block maps, ingest rate measured at
                      N = 128, 256, 512 and 1,024 in every mode
table_share           Two jobs on one table address with different contents,      R4
                      three candidates each sharing it within the job
errors                Malformed descriptors (six kinds), nine malformed           R8
                      candidate kinds, SLVERR and DECERR on a descriptor, a
                      frozen set, a map, a combining read, a result record and a
                      status word, a candidate list read error on entry 1 of 3
                      with every packet sent, each followed by an exact job,
                      interrupt causes and ERR_CAPTURE checked. A read error on
                      the reserved bytes 48 to 63 of entry 1 of 3, which are
                      not read: no beat of them read and every candidate exact
framing               Missing marker, stale tag, marker inside a packet, short    R6, D1
                      and long packets, abort at the ring wrap with the aborted
                      job's packets sent, reset in the middle of a packet
encoder               Encoder sweep over N, K, E, modes and CRC lengths, every    D3
                      third job decoded back without noise to its payload, table
                      read error and malformed table, payload one byte short and
                      one byte long (ENC_LENGTH), a final byte with set bits
                      past K - c (encoded normally), each followed by an exact
                      job
reset                 Reset under traffic on every interface, an APB read, a      R5
                      doorbell and a marked LLR beat in the first cycle after
                      reset, then exact decode and encode jobs
symbol_sweep          M = 2 and 4, q = 1 to 2^M, L = 1 to 8, early termination    None
                      on the last symbol (noise frames with u_{N-1} frozen, as
                      the best path's cost is zero on a symbol without frozen
                      bits)
blind_search          32 candidates, N = 128 to 512, K = 25 to 140 with a          R2
                      24-bit CRC, L = 8, M = 4, q = 4, three valid frames and
                      noise elsewhere, own identifiers, early termination
long_codeword         (1024, 480) with CRC32 0x1EDC6F41, L = 4, M = 4, q = 4,       R9
                      BPSK over AWGN at Eb/N0 = 1.35 dB (Es/N0 = -2.24 dB),
                      frames drawn from the seed and frame index alone
soft_combine          Two receptions combined, back-to-back jobs on one buffer    R1, D2
                      with slow write responses and a fast read path, buffer
                      untouched after a short packet and after an abort,
                      write-back SLVERR
abort                 Abort while the next bank loads, abort of a queued job,     R7
                      abort of an empty slot, abort swept across the completion
                      of a job with the next job checked exact
defaults              DEF registers written while a job waits behind a long one,  D5
                      the job checked against the defaults it captured, and a
                      job queued after the write checked against the new ones
corner_pm             Frames found by a seeded search of the model that drive a   None
                      survivor's and the selected path's metric to 4,095 at
                      N = 1,024, M = 4, L = 2, 4 and 8, at M = 1 with L = 2 and
                      8 and at M = 2 with L = 2 and 4, metric ties at the cut,
                      at selection and at the first-stage cut, early
                      termination on the last symbol and at the threshold
corner_symbols        Single-bit symbols, all-frozen first and last symbols,      None
                      list growth, at every M and L
symbol_loop           Frozen sets that put a g op right after a decided symbol,   None
                      one chunk wide (level 1 included) and wider than one
                      chunk, every M and L, L = 1 with M = 1, N = 32 to 1,024
lookahead             Every M and L, a next g that is the leaf, a next g wider    None
                      than one chunk (N = 1,024 at L = 2, 4 and 8), noisy frames
                      in which two survivors share a source and in which a
                      source dies, early termination right after a decided
                      symbol whose next g is computed ahead, each case confirmed
                      in the model before the job runs
stream_rate           Two lists of 32 candidates queued with one TAIL write, at   None
                      N = E = 128, L = 8 and 1, each candidate with its own
                      frozen set, map and combining buffer (read and
                      write-back), and the same lists with tables only, no
                      source gaps. Beats taken per cycle while a bank is free,
                      a bank counted free for packet c from the result record
                      of candidate c - 2 across the list boundary, waits for
                      the candidate's own combining read and the lane
                      collisions of each beat below N = 512 allowed as
                      Interface 7.3 states, status words in ring order
regs_rules            DEC_SIZE and ENC_SIZE writes of 0, 7 and 1 to 6 with        None
                      byte strobes, in the first cycle after reset, then jobs on
                      the rings, and encode jobs with every error status, alone
                      and beside a decode job error, with CNT_ERRORS and the
                      causes checked
enc_desc_checks       Encode descriptors that each fail one check, each followed  None
                      by the same descriptor unchanged and encoded exactly. The
                      checks are E = 0 in puncture and shorten mode, E = 8,193
                      and 16,383, log2 N = 0, 4, 11 and 15, CRC lengths 33 and
                      63, K = c, K = 0 and K = N + 1, E = N - 1 in repetition
                      and N + 1 in puncture and shorten mode, a frozen-set
                      address with bit 3 set and a map address with bit 0 set.
                      The accepted limits are encoded against the model: E = 1
                      in puncture and shorten mode, E = N in every mode,
                      E = 8,192 at N = 1,024, K = c + 1, K = N, CRC length 32,
                      N = 32 and N = 1,024. CNT_ERRORS and the causes are
                      checked after every job
jobs_back_to_back     Fourteen jobs of 1, 2 and 32 candidates queued with one     R1
                      TAIL write at read latencies of 1, 12 and 30 cycles, no
                      bus stalls or source gaps, N = 32 to 1,024, repetition up
                      to 8x and puncturing, own tables per candidate, fresh
                      combining buffers and buffers written back by the
                      candidate ahead, across job boundaries too. Beats per
                      cycle while a bank is free as in stream_rate, not counting
                      the first packet of the first job, waits until three
                      cycles after the candidate's own buffer load, nor below
                      N = 512
                      one cycle per N/32 LLRs of the packet and of the packet
                      ahead. No wait past the third beat of a packet of N = 512
                      and above at any latency, beyond the lag that a packet
                      below N = 512 ahead of it may leave
jobs_table_rewrite    Job A of three candidates on one frozen set and map         R4
                      address, the tables rewritten once A's reads of them have
                      returned, and job B queued on the same address while A
                      decodes, at N = 512 and 128. Each job exact with its own
                      contents, B's tables read anew
jobs_abort_ahead      Abort of job B once its descriptor has returned while job   R7
                      A decodes and holds back its last tokens: B ABORTED after
                      A with a record of the aborted status for each candidate,
                      counted in its status word, no combining read and its
                      packets drained, the job behind exact. Aborts of B swept
                      from 48 cycles before the first beat of A's last packet to
                      16 cycles after A's completion and around the record of
                      B's first candidate, each taken, B exact up to its first
                      aborted candidate. B's candidates read and write back
                      their own buffers, and further aborts are swept across
                      each write-back. Fails unless some aborted candidate
                      kept a write-back during which the abort was seen, and
                      some made none
jobs_abort_bus_error  Aborts of job B swept across a write-back of its first      R7
                      candidate that fails with SLVERR, from 24 cycles after
                      its response back to 24 cycles before its first AW.
                      BUS_ERROR with the combining flag clear whenever the
                      write-back was made. Fails unless some abort was seen
                      inside the failing write-back
jobs_error_ahead      A job behind a long one with a malformed descriptor         R8
                      (q = 0), with SLVERR on its descriptor read, on its
                      first list entry and on its second entry. The error
                      status for that job only, its descriptor read before the
                      status word of the job ahead, status words in ring
                      order, the jobs ahead and behind exact
jobs_ring_ahead       Nine jobs queued behind job A, which holds back its last    None
                      tokens: seven fetched ahead and two held by the limit of
                      eight jobs in flight, DEC_FETCH eight slots past A. The
                      decode ring disabled, the eight fetched jobs complete, the
                      two held jobs are not fetched for 3,000 cycles and
                      complete exact once the ring is enabled. A TAIL write
                      queuing two jobs while B is fetched ahead: both fetched
                      ahead while A holds its tokens, B's descriptor not read
                      again, every job exact in ring order
rings_size_dec        Decode ring of 64 slots, 41 one-candidate jobs, then the    None
                      ring disabled and moved to a new base with SIZE 3. HEAD,
                      TAIL and FETCH read 1 and SEQ the next tag. One job in
                      slot 1 exact, its descriptor read and its status word
                      written in that slot only, and HEAD then reads 2. The area
                      around the new ring and the old ring hold poisoned
                      descriptors and are fenced. Two rounds drawn from the seed
                      follow, one to a smaller SIZE with the indices above the
                      new slot count and one to a larger SIZE
rings_size_enc        The same on the encode ring with encode jobs                None
rings_disable_dec     Eight one-candidate jobs of N = 32 or 64 queued with one    None
                      TAIL write on a decode ring of 64 slots, ARREADY high one
                      cycle in ten. The ring disabled 0 to 20 cycles after the
                      TAIL write, and then every second cycle up to 200, and
                      enabled 300 cycles later. Each delay is run at a read
                      latency of 1 to 3 cycles, with encode jobs on the other
                      ring, at a latency of 20 to 40 cycles and with the
                      code-bit sink stalled 90% of cycles. No assertion fires,
                      FETCH moves at most once after the CTRL write and matches
                      the descriptors read, every job is exact with its status
                      word in ring order, and HEAD, TAIL and FETCH are equal at
                      the end. Fails unless some descriptor burst is issued on
                      AR after the CTRL write
rings_disable_enc     The same on the encode ring with encode jobs, and decode    None
                      jobs on the other ring
jobs_short_chain      60 jobs of one or two candidates queued with one TAIL       None
                      write before the first packet, at read latencies of 1,
                      12 and 30 cycles, N = 32 to 128, L = 1 with every M and
                      random q, packets of 4 to 12 beats and punctured ones,
                      own tables per candidate, no bus stalls or source gaps.
                      Most jobs carry noise frames with an early-termination
                      threshold of 1, which stop within a few symbols, and
                      the rest decode in full. A wait is charged to the beat
                      at the head of the two-beat buffer, two behind the beat
                      offered, and counted while a bank is certainly free as
                      in stream_rate. The lane collisions of each beat and of
                      the last two beats ahead are allowed, because a slow
                      beat holds the port while it offers the fourth beat
                      after it. The first packet of every later job is
                      reported with its descriptor, entry and table reads,
                      and so are the waits of later packets
jobs_token_rate       Two lists of 64 candidates at N = 128 and E = 16 queued     None
                      with one TAIL write at 12 cycles of read latency, each
                      candidate with its own frozen set and map and one of
                      them failing its check, so that it takes no bank and
                      its one-beat packet follows its token. Every candidate's
                      tables read, every cycle before a first beat seen at
                      the port as a wait, MALFORMED records
jobs_long_packets     30 jobs of one or two candidates queued with one TAIL       None
                      write before the first packet, at read latencies of 1 and
                      12 cycles, N = 32 to 128 with E = 8N in repetition mode,
                      L = 1 and 2 with every M and random q, own tables per
                      candidate, no bus stalls or source gaps. Most jobs
                      carry noise frames with an early-termination threshold
                      of 1, so that the packets outlast the decodes and the
                      tokens of every job wait for the front end. Beats per
                      cycle counted as in jobs_short_chain
abort_comb_reads      Rounds of three jobs whose candidates all read a            R7
                      combining buffer (N = 256 to 1,024, every rate-recovery
                      mode, one in four buffers split by a 4 KB boundary), the
                      middle job aborted: fetched ahead behind four or more
                      candidates without packets, with both banks held by
                      candidates without packets once its first body read has
                      been accepted, and after a body read, a tail read, the
                      first beat of a packet or the doorbell while the job
                      ahead decodes at N = 1,024 and L = 8. Read latencies of
                      1 to 30 cycles, stalls up to 30%. Every combining read
                      burst matched to a body or tail of four beats. An
                      aborted candidate reads none, its body or both, none
                      when its job had issued no token, never the tail when
                      it held no bank, and none after a candidate that read
                      less. Every other candidate reads its whole buffer, all
                      in list order. Results, status words and counters
                      exact, including the job behind, which reads a buffer
                      written back by the job ahead. Fails unless some
                      aborted candidate without a bank read its body and not
                      its tail
reduced_smoke         The reduced capacity (``CFY_REDUCED``, build with           None
                      ``TB_REDUCED=1``) at its largest N and L, capacity taken
                      from the package of the build
fast_sweep            40 jobs through every (L, M) pair, the first 12 with every  F4
                      fast-node kind and the others with one kind or all.
                      N = 32 to 1,024, frozen sets with a node of every class
                      at a size that fits, nodes of N/2 positions, first and
                      last subtrees, REP and SPC nodes of 2^(M+1) positions
                      and random nodes and symbols around them. Every
                      rate-recovery mode, q, CRC lengths 0 to 32, noisy,
                      noiseless, magnitude-tie, noise-only and 8x repeated
                      full-scale LLRs, early termination at a node end on
                      some jobs, four jobs queued at a time
fast_cases            A walked mixed node ending in an information symbol and     F1, F2,
                      a rate-1 or SPC sibling at L = 2 and 4 with M = 1, 2 and    F3, F4,
                      4, the review's N = 64 case and the (1024, 480) code.       F6
                      Back-to-back rate-1 and SPC nodes of W positions over
                      the last quarter of N = 1,024 at L = 1 and 2, frames
                      that pass the CRC. Rate-0 and REP halves of N = 64 to
                      1,024 with messages set through the level-1 store, so
                      that REP sums pass 511 or saturate at 4,095, tie, or
                      give a decision cost of 511, and a rate-0 half entered
                      by several paths. Nodes narrower than W and than the
                      chunk at every L and M, an SPC half of N = 32 at L = 1
                      with odd and even parity, the model's frozen u bits of
                      every node and its distinct paths checked. M = 1 with
                      every kind off, the model checked first against the
                      bit-decision SCL that the model's own tests use
fast_jobs             DEF_FAST at reset and read back, kinds taken through        D5, R7
                      descriptor bit 31 or from the descriptor, a DEF_FAST
                      write after the fetch of a queued job. Jobs without fast
                      nodes before and after jobs with them, each alone at
                      fixed latency with equal results and equal cycles from
                      the last LLR to the record, then all queued together.
                      Early termination at node ends, with the threshold
                      passed inside the node on some. Three aborts in the
                      second candidate's decode of a job of rate-1 and SPC
                      nodes at L = 8, each written 0 to 23 cycles after a
                      node's first split has left, from a cycle of a run
                      without the abort on, and each broadcast inside that
                      node's splits, the job behind exact. Aborts at every
                      cycle of a span longer than one block of a code made of
                      rate-0 and REP
                      nodes of two chunks or more, short-path rate-0 nodes
                      and walked symbols (L = 8, M = 1, N = 512 and L = 4,
                      M = 2, N = 1,024). Each case needs a broadcast in the
                      first capture of a multi-chunk node, one while a
                      short-path node is open and one once its update has
                      left, and the nodes ahead of every broadcast must start
                      at the cycles of the run without the abort.
                      The first candidate exact and its combining buffer read
                      whole, the second and third aborted, each reading no
                      part, its body or both, and none after one that read
                      less, and no abort-missed cause. One blind-search list
                      and two long-codeword frames, each decoded with the
                      kinds off and then with every kind
fast_reset            Six rounds at (L, M) of (8, 1), (4, 2), (2, 4), (1, 1),     R5
                      (8, 2) and (4, 1), each a job of three candidates whose
                      codes are fast nodes from end to end (N = 512 and 1,024,
                      mostly small nodes, every kind that fits) and a job behind
                      it, run once without a reset and then from reset with the
                      reset at a drawn cycle. Five resets of six are drawn in
                      the decode window of the second or third candidate, among
                      the cycles in which the run without the reset was in a
                      node's splits, in the first capture of a multi-chunk node
                      or in an open short-path node, in turn, or in any fast
                      node where the decodes hold no such cycle. The reset run
                      must be in the same phase in the cycle before the reset.
                      One reset goes anywhere up to the last record, which is
                      also where a reset goes when the decodes leave no window.
                      The records written and the nodes started before the
                      reset must come at the cycles of the run without it.
                      After the reset every register reads its
                      reset value and irq_o is low, beats without a marker are
                      discarded, and the interrupted job, a job of other tiled
                      codes and a job without fast nodes decode exactly. Fails
                      unless half of the resets fall in a decode window and
                      inside a fast node
====================  ==========================================================  ==========

The fast-node tests other than ``fast_reset``, which stops at the first
mismatch as the reset test does, go on past a record or counter that
differs from the model. They print every such check and fail at their end,
so that the cover points of all their candidates are counted from the model.
A run with ``+fast_off`` clears the kinds in every
descriptor and in DEF_FAST, and the expected values follow, which checks
their stimulus on a design without fast nodes. Findings F1 to F6 are those
of the fast-node review.

Every test has a larger variant (``+size=large``) with more jobs or the full
parameter cross, run outside CI. Finding D4 is covered by the pruning unit
bench, and R9 also by synthesis timing.

Two tests of ``dv/gate/tests_gate.cpp`` are built only for gate-level runs,
outside CI, and have no larger variant. ``gate_decode`` decodes two small
jobs on a flattened netlist (``make gate-decode``). ``gate_top`` decodes nine
jobs of three candidates at L = 1, 2 and 4 and M = 1, 2 and 4 with N up to
256, then encodes three jobs and decodes them back, then decodes eight jobs
of two candidates with fast nodes of every kind, each kind alone and two
jobs that stop early, on the reduced top with unit netlists in place of
their RTL (``make gate-top``). It needs the reduced
package and fails on any other build. Both are checked by the same
scoreboard as the RTL tests. Their builds and results are given in
Comfrey-SCL Synthesis and Timing, Section 6.3.

4. Cover points
===============

The scoreboard counts the cover points below for every checked candidate and
job, and prints them at the end of each test. A test fails when a cover
point its purpose depends on is not reached. Those tests are listed in the
second column, and the third lists tests that reach the point without
requiring it.

==============================  ==============================  ========================
Cover point                     Required in                     Also reached in
==============================  ==============================  ========================
Candidate status 3 and 4        errors                          soft_combine (4)
Candidate status 5, 6 and 7     framing                         soft_combine, abort
Candidate status 0 and 2        blind_search                    symbol_sweep, defaults
Job status 1 to 4               errors                          None
Job status 5                    framing, abort                  soft_combine
Job status 6 and 7              encoder                         None
Every N from 32 to 1,024        m1_sweep, multi_cand            rate_recovery
Every CRC length used           m1_sweep                        symbol_sweep
Every rate-recovery mode        m1_sweep, rate_recovery,        Every decode test
                                encoder
L = 1 to 8 at M = 1             m1_sweep                        None
Corners of L, M and q           symbol_sweep                    Large variant
Ingest at N = 128 to 1,024      rate_recovery                   None
Combining read and write-back   soft_combine                    None
Early termination, last symbol  symbol_sweep                    None
Encoder pad bits set            encoder                         None
Abort and completion together   abort (both outcomes)           None
Reset with bursts outstanding   reset                           None
Queued job on old defaults      defaults                        None
PM at 4,095, M = 1, 2 and 4     corner_pm                       None
Look-ahead, every M and L       lookahead                       symbol_loop, sweeps
Look-ahead into the leaf        lookahead                       None
Look-ahead forks                lookahead                       None
Look-ahead early termination    lookahead                       None
Each fast-node kind by L and M  fast_sweep                      fast_cases
Each kind by size class         fast_sweep                      fast_cases
Fast node narrower than the     fast_sweep                      fast_cases
chunk, every L
Fast node narrower than W,      fast_cases                      fast_sweep
every L
Fast node of N/2, first and     fast_sweep                      fast_cases
last subtree
Split in list growth, split     fast_sweep                      fast_cases
tie, magnitude tie, SPC parity
fix, REP sum saturated
REP decision tie and cost at    fast_cases                      fast_sweep
511, rate-0 sum saturated
Rate-1 or SPC node after a      fast_cases                      fast_sweep
decided symbol, L = 2 and 4
Back-to-back rate-1 and SPC     fast_cases                      fast_sweep
nodes, N = 1,024, L = 1 and 2
Early termination at a node     fast_jobs                       fast_sweep
end
Kinds from DEF_FAST             fast_jobs                       None
==============================  ==============================  ========================

The corner cases of the requirements (all-frozen symbols, a single
information bit in a symbol, the list-growth phase, metric ties) arise in
every decode of the sweeps, as the frozen sets come from the code
construction at each N and K, and ``corner_pm`` and ``corner_symbols``
require each of them. Random frames rarely saturate the path metric at
M = 1 and 2, so ``corner_pm`` searches with the model, changing one LLR
magnitude at a time while the selected metric does not fall, until it
reaches 4,095. The offset limit of 1,048,575 cannot be reached at N of 1,024
or less. The look-ahead points are counted from the tree walk of the code
(a decided symbol whose next g is one chunk wide at level 3 or deeper is
taken, a level-2 or wider g is skipped), not from the design.

``fast_jobs`` also stops candidates at node ends whose threshold is passed
by an earlier step of the same node, and aborts candidates while the splits
of a rate-1 or SPC node are in progress. It checks their records and status
words and confirms each abort inside the splits from the design, as
described below, but does not count the stops inside a node. Both events
are counted in the design by ``c_threshold_inside`` and ``c_abort_splits``
(Section 8), and the coverage report requires them.

``fast_jobs`` and ``fast_reset`` place their aborts and resets by the
cycles of a run without them, at fixed memory latencies and with no stalls
or gaps, and confirm each placement from the design. A decode window runs
from the record of the candidate ahead plus N/32 + 24 cycles to 120 cycles
before the candidate's own record. In ``fast_reset`` every symbol of the
window's candidate lies in a fast node. In ``fast_jobs`` the aborts cover
every cycle of a span of the second candidate's decode cycles divided by
its block count, plus 16, so the span holds every cycle of at least one
block if the blocks take equal cycles.

Both tests read the node phase each cycle from nets of ``u_fast_cover``
that ``dv/tb/tb_public.vlt`` makes public: the node start with its kind,
``node_last`` and the several-chunk flag, the node steps, the splits of
``c_abort_splits``, the node-end survivors and the first abort broadcast
of the candidate. Steps leave and survivors return in walk order, and an
open short-path node is older than any node of the long path, so each step
and node end is given to the oldest short-path update pending and then to
the one long-path node open. A step or node end that no open node can
take, or a node start while a long-path node is open, fails the test. A
build without the bound module, such as a netlist harness, has no such
nets, and both tests then fail. The phases are listed in the table below.

==========================  ===============================================
Phase                       Cycles
==========================  ===============================================
Multi-chunk capture         The cycle of the first capture of a rate-0 or
                            REP node wider than its chunk, whose other
                            chunks are still to come
Splits                      From the cycle after a rate-1 or SPC node's
                            first split to before its last survivors
Short-path node open        From the first capture of a rate-0 node that
                            does not end the codeword to before the
                            survivors of its update
Short-path update in        From the cycle in which that update leaves to
flight                      before its survivors
Fast node                   From any node's first capture to before its
                            last survivors
==========================  ===============================================

5. Targets
==========

The targets each test measures are listed in the table below. A missed target
fails the test.

==================  ==================================================  ================
Test                Measurement                                         Target
==================  ==================================================  ================
blind_search        Doorbell to the status word's write response        36,000 cycles
long_codeword       Last LLR beat to the result record's write          2,000 cycles
                    response, worst frame
rate_recovery       LLRs accepted per cycle over the second half of      16 for N of 512
                    each measured packet (8x repetition at N = 128       and above, N/32
                    and 1,024, unaligned puncture at N = 256 and         below
                    512, shortening at N = 1,024), with no source
                    gaps
stream_rate         Beats taken per cycle while a bank is free, every   1
                    packet but the first list's first
jobs_back_to_back   Beats taken per cycle while a bank is free, every   1 up to 12 cycles
                    packet but the first job's first                    of read latency
jobs_short_chain    Cycles the first packet of a job waits while a      0 up to 12 cycles
                    bank is free, every job but the first               of read latency
jobs_token_rate     Mean interval between the first beats the front     Below 8 cycles
                    end takes, from packet 1 of each list on
jobs_long_packets   Beats taken per cycle while a bank is free, every   1
                    packet but the first job's first
comb_ingest         Beats taken per cycle over the second and third     1
                    packets of combined candidates
fast_jobs           Jobs without fast nodes run alone before and after  Equal cycles
                    jobs with them, last LLR to the first record
All decode tests    Cycles per candidate, printed                       None
==================  ==================================================  ================

6. Running
==========

The make rules are in ``dv/tb/tb.mk`` and are run from the repository root.
The targets are listed in the table below.

========================  ====================================================
Target                    Function
========================  ====================================================
``tb-build``              Verilates ``rtl/cfy_top.f`` (or ``TB_FILELIST``)
                          with the harness into ``build/tb/top``
``tb-<test>``             Runs one test at its CI size, ``TB_SEED`` sets the
                          seed (default 1)
``tb-ci``                 Runs every test at its CI size
``tb-large-<test>``       Runs the larger variant of one test
``tb-large``              Runs every larger variant
``tb-long-2000``          Runs long_codeword on 2,000 frames
``tb-selftest``           Runs the models against the loopback stand-in
========================  ====================================================

A run takes ``+verbose`` to print every bus transfer and job event. The
make variable ``TB_JOBS`` sets the Verilator build parallelism (default 2),
and ``TB_VEXTRA`` passes extra Verilator options to a local build, for
example a lint waiver. CI builds leave it empty.

7. Acceptance
=============

``make accept`` (``mk/accept.mk``) builds the testbench and runs the use cases
of the requirements at their acceptance sizes, outside CI. Each run writes
``build/accept/<test>.log``, and the target fails when any run fails. CI runs
the same tests at the small sizes given in the table below, on seed 1. Every
decoded record is checked field by field against the model (Section 2.2),
and every test checks that the records of a job are written in list order.

The acceptance runs are listed in the table below.

=========  ===============  ===========  ===========  ==================================================
Use case   Test             CI size      Accept size  Stimulus and checks
=========  ===============  ===========  ===========  ==================================================
1          blind_rate       1 list       20 lists     32 candidates, N = 128 to 512, K = 25 to 140
                                                      with a 24-bit CRC, L = 8, M = 4, q = 4, own
                                                      identifiers, repetition up to 8x, puncturing and
                                                      shortening, three valid frames at Es/N0 = 2 dB
                                                      in random positions and noise elsewhere. The
                                                      early-termination threshold is set as firmware
                                                      would set it, from 64 valid frames drawn apart
                                                      from the lists. The three payloads must be
                                                      those sent
1          blind_rate_full  1 list       20 lists     The same lists with early termination off, so
                                                      that all 32 candidates decode fully
2          long_codeword    4 frames     2,000        (1024, 480) with CRC32 0x1EDC6F41, L = 4, M = 4,
                                         frames       q = 4, BPSK over AWGN at Eb/N0 = 1.35 dB per
                                                      payload bit, where about a quarter of the frames
                                                      fail the CRC. From 100 frames on, 5% to 95% must
                                                      fail it
4          param_sweep      40 jobs      1,000 jobs   Seeded points over N, K, E, mode, shift, L, M,
                                                      q, CRC length (0 to 32), initial value and
                                                      identifier, one to three candidates a job, early
                                                      termination on some jobs, which are decoded
                                                      again without it, 20% backpressure. The
                                                      first 14 jobs are fixed corners: N = 32 at
                                                      K = 16 with M = 1 and L = 1, q = 1 and q = 2^M
                                                      at every M, 8x repetition at N = 32 and 1,024,
                                                      CRC lengths 0 and 32, puncturing, shortening
5          comb_sweep       12 pairs     200 pairs    Two receptions of one candidate on one buffer, N
                                                      cycled through 32 to 1,024, E above N on every
                                                      other pair, stale contents beyond the
                                                      accumulator range, in one job or in two
7          enc_loopback     20 jobs      1,000 jobs   Encoder over the sweep's points at a rate of at
                                                      most one half, then its code bits sent back as
                                                      LLRs of random magnitude and decoded to the
                                                      payload, 30% backpressure on every stream
None       comb_ingest      Full         Full         LLR beats per cycle through combined
                                                      candidates, Section 7.2
=========  ===============  ===========  ===========  ==================================================

``make accept-fast`` runs the use cases with fast nodes, listed in the table
below. Each list, frame and job of the first four is decoded with every kind
off and then with every kind, each pass checked against the model, and the
log gives the figures of both passes against the same targets. The valid
frames of a blind-search list decode to their payload in the model both
ways, and each pass has its own early-termination threshold, set as
firmware would set it for that pass.

=========  ====================  ============  ===========  =============================================
Use case   Test                  CI size       Accept size  Stimulus and checks
=========  ====================  ============  ===========  =============================================
1          blind_rate_fast       1 list, in    20 lists     The lists of blind_rate
                                 fast_jobs
1          blind_rate_full_fast  None          20 lists     The lists of blind_rate_full
2          long_codeword_fast    2 frames, in  2,000        The frames of long_codeword, 5% to 95% of
                                 fast_jobs     frames       them failing the CRC with every kind
4          param_sweep_fast      None          1,000 jobs   The jobs of param_sweep. Every configuration
                                                            within the budget with fast nodes, and no
                                                            slower with every kind than with the kinds
                                                            off (Section 7.1)
None       fast_sweep            40 jobs       1,000 jobs   Section 3
=========  ====================  ============  ===========  =============================================

``make accept-sweep-fast`` runs param_sweep_fast alone at its acceptance size
and prints its whole table.

Use cases 3 (accuracy) and 6 (recovery) are not part of ``make accept``. The
accuracy comparison runs on the model alone, and recovery is covered by the
errors, framing, abort and reset tests of Section 3. A point of
enc_loopback that the model itself cannot decode back without noise is drawn
again, and the test prints how many were.

The frames of long_codeword are drawn from a generator of their own, seeded
from the seed and the frame index alone, and the points of param_sweep from
the seed and the job index. The harness models draw from the test's
generator on every cycle, and stimulus drawn from it would change whenever
the timing of the block changed. long_codeword prints a digest of its
frames. ``make accept-frames`` (test ``tb_long_codeword_frames``) compares
the digest and the failed-frame count of four frames of the testbench with
the same frames drawn and decoded by the model without the block. It also
checks that a frame does not depend on the order of drawing or on other
draws, and that the first 64 frames of seed 1 keep the digest recorded in
``dv/tb/frame_check.cpp``.

7.1 Cycle budget
----------------

param_sweep measures, for the first candidate of each job, the cycles from
the later of its last LLR beat and the last read request of its list entry
and tables to the address handshake of its last result burst. The budget for
the same candidate is built from the per-unit budget of the specification
(Section 7) as listed below.

The early-termination threshold of a job is set at 30% to 90% of the final
offset of its first candidate, and at least 1. That candidate then stops
before the end of its walk unless the offset is very small, and no budget
row covers part of a walk. A job with a threshold is therefore decoded
twice. The first decode, with the threshold, is checked against the
model but not timed. The second, of the same descriptor and candidates with
early termination off, is the one measured. Every job thus has its first
candidate measured, and each configuration (N, L, M) that a job draws is
measured on the frames of that job.

=====================================  ==============================================
Step                                   Cycles
=====================================  ==============================================
Level-1 pre-computation                N/32 + 8
B-TRANS ops of the tree walk           One per chunk of W = 128/L elements, min(W, 32)
                                       for ops reading level 1, all-frozen symbols
                                       included, level 1 itself free
Each symbol with an information bit    S-COMBS (2, 1, 0 at M = 4, 2, 1), first pruning
                                       stage 2, second stage (6, 3, 1, 0 at L = 8, 4,
                                       2, 1), normalization 1
Selection and result                   100
=====================================  ==============================================

param_sweep_fast decodes each job of param_sweep in two passes, with the
kinds off and then with every kind. Both passes use the same descriptor,
candidates and early-termination threshold, which is set from the model's
decode with the kinds off. A job with a threshold is decoded in both passes
with it and then in both passes without it, and only the last two are
timed. Each pass of a job starts the harness models from a state drawn from
the seed and the job index, so that the passes differ in the kinds alone.
Every first candidate is measured in both passes, so the two means of a
configuration cover the same candidates. The budget with every kind is built from the nodes that the model decodes
fast, with the rows of the specification for fast nodes, as listed below. A
symbol that no node holds keeps the steps above.

=====================================  ==============================================
Step                                   Cycles
=====================================  ==============================================
Ops down to a node                     As for a symbol, down to the node's level. A
                                       node of N/2 positions reads the level-1 store
                                       in chunks of min(W, 32)
Rate-0 node                            0 beyond its ops
REP node                               2 for the sums and one one-bit pruning
Rate-1 or SPC node                     4 to the first split, one one-bit pruning for
                                       each of the T splits (Specification, Section
                                       4.9.1)
One-bit pruning                        1, second stage (6, 3, 1, 0 at L = 8, 4, 2,
                                       1), normalization 1
=====================================  ==============================================

param_sweep_fast fails when a configuration misses its budget with every
kind, and when a configuration's mean with every kind is above its mean with
the kinds off. A rate-1 or SPC node is decoded fast only where it is faster
than the walk, and a rate-0 or REP node saves the ops below it
(Specification, Section 4.9), so a configuration that is slower with every
kind points at the fit rule or at the scheduler, whatever its budget margin.

Both tests print every configuration (N, L, M) with the number of candidates
measured and over budget, the mean measured and budget figures, and the
worst margin with its job. The margin is the budget less the measured
cycles, negative when the budget is missed. param_sweep_fast prints the mean
with the kinds off, the mean with every kind, their difference and whether
every kind is slower, and its budget and margin are those with every kind.
A configuration without a measured candidate is printed as not measured, and
one that no job drew as not drawn. The closing lines give the counts of the
run, listed below.

- Jobs, first candidates measured, configurations measured and drawn, and
  for param_sweep_fast the jobs not measured in both passes.
- Jobs with a threshold, and how many of their first candidates stopped
  early in each pass.
- For param_sweep_fast, the checks that differ from the model in each pass.
- Configurations that miss the budget, with the worst margin, its job and
  point.
- For param_sweep_fast, configurations slower with every kind, with the
  largest difference and the list of them, and the job whose first
  candidate takes the most cycles more with every kind than with the kinds
  off.

Both tests fail when the first candidate of a job is not measured, when a
configuration that a job drew has no measured candidate, and at 1,000 jobs
or more when any of the 72 configurations has none. A shorter run does not
fail on a configuration that no job drew.
param_sweep reports a missed budget without failing. With ``+verbose`` each
job's line also gives the fast nodes by class and their splits.

7.2 Ingest of combined candidates
---------------------------------

comb_ingest sends jobs of three candidates, which the two banks take without
waiting for the decoder, at N = 512 and 1,024 and E = 4N and 8N, with the
harness memory at its default latency (1 to 12 cycles, 20% ready stalls) and
no source gaps. Every candidate reads its combining buffer, and the beats of
the second and third packets must be taken at one per cycle. E is at least 4N
so that the buffer read (N/8 beats) needs at most half of the packet's beats.
The candidates do not write their buffers back. A buffer read waits only
for earlier write-backs to an overlapping buffer (Interface, Section 5.4),
and ``stream_rate`` covers candidates that both read and write back. A job
of the same size without combining is printed for reference.

7.3 Results
-----------

The results of ``make accept`` on seed 1, all of the release 1.1 RTL, are
listed in the table below. The long_codeword and param_sweep cases draw
their frames and points from the seed and index.

===============  =========  ======  ===================================================
Test             Runs       Result  Figures
===============  =========  ======  ===================================================
blind_rate       20 lists   Pass    Doorbell to status word worst 6,173 and mean 4,851
                                    cycles against 36,000, 539 candidates stopped early
blind_rate_full  20 lists   Pass    Worst 18,024 and mean 16,410 cycles against 36,000.
                                    620 of 620 packets taken in full before the
                                    previous candidate's record
long_codeword    2,000      Pass    Eb/N0 = 1.35 dB (Es/N0 = -2.24 dB), 425 frames
                 frames             failed the CRC, as in the model for the same frames
                                    (digest 31f72f6bfee4dfbf). Last LLR to result worst
                                    1,735 and mean 1,728.7 cycles against 2,000. A run
                                    of the RTL before the M = 1 cost path gave the
                                    same frames, count and cycles
param_sweep      1,000      Pass    1,394 candidates exact. 961 first candidates measured
                 jobs               in all 72 (N, L, M) configurations. One misses
                                    the cycle budget of Section 7.1 (N = 64, L = 2,
                                    M = 2, job 47) by 1 cycle. Worst margin at M = 1
                                    4 cycles (N = 32, L = 8). Before the M = 1 cost
                                    path 18 configurations missed, all at M = 1, worst
                                    by 304 cycles
comb_sweep       200 pairs  Pass    400 candidates exact in 307 jobs
enc_loopback     1,000      Pass    Every payload decoded back, none drawn again, 171.3
                 jobs               cycles per encode job from doorbell to status word
                                    (worst 487)
comb_ingest      5 jobs     Pass    1.000 beats per cycle at (N, E) = (512, 2,048),
                                    (512, 4,096), (1,024, 4,096) and (1,024, 8,192), and
                                    without combining at (1,024, 4,096)
===============  =========  ======  ===================================================

The cause of the one miss at M = 2 was not analysed.

The results of ``make accept-fast`` on seed 1, of the 1.2 RTL of commit
9884695, are listed in the table below, apart from param_sweep_fast, whose
paired passes came later. Every candidate of every run matched the model. The blind-search lists are not those of blind_rate, because each
valid frame must decode to its payload with the kinds off and on.

====================  =========  ======  ============================================
Test                  Runs       Result  Figures
====================  =========  ======  ============================================
blind_rate_fast       20 lists   Pass    Kinds off worst 6,006 and mean 5,003 cycles,
                                         threshold 128. Every kind worst 6,708 and
                                         mean 5,061 cycles, threshold 173. Target
                                         36,000
blind_rate_full_fast  20 lists   Pass    Kinds off worst 19,447 and mean 16,137
                                         cycles. Every kind worst 18,887 and mean
                                         15,672 cycles
long_codeword_fast    2,000      Pass    Kinds off worst 1,734 and mean 1,728.6
                      frames             cycles, 425 frames failed the CRC. Every
                                         kind worst 1,296 and mean 1,288.8 cycles,
                                         422 failed. Digest 31f72f6bfee4dfbf
fast_sweep            1,000      Pass    1,396 candidates exact, with 5,515 rate-0,
                      jobs               3,159 rate-1, 4,799 REP and 1,778 SPC nodes
                                         decoded fast in the model
====================  =========  ======  ============================================

blind_rate_fast was run again on commit f3cc1ad. With the kinds off it
took 6,035 cycles worst and 4,654 mean, and with every kind 5,930 worst
and 4,520 mean, with all three frames found in every list both ways.

On commit 9884695, before the paired passes, param_sweep_fast decoded each
job with every kind only and missed the budget in 54 configurations, worst
by 988 cycles (job 776, N = 1,024, L = 4, M = 1, 3,034 cycles against
2,046). A least-squares fit of the excess over the budget against the counts
of its 961 measured candidates gave 8 to 11 cycles for each fast node of
every class and none for each split, so the excess was spent once per node
rather than in the one-bit prunings.

param_sweep_fast with the paired passes was run on the RTL of commit
d1c6900 with ``make accept-sweep-fast`` (seed 1, 1,000 jobs, 467 s). It
fails, with the figures listed in the table below.

===============================================  ==============================================
Figure                                           Value
===============================================  ==============================================
Candidates checked against the model             1,394 in each pass, none differing, counters
                                                 exact, cover points reached
First candidates measured in both passes         961, in all 72 configurations, none in one
                                                 pass only
Configurations over the budget with every kind   41 of 72, worst margin -700 cycles (job 697,
                                                 N = 1,024, L = 4, M = 1, q = 1)
Configurations slower with every kind            1 of 72, (32, 8, 4) by 0.5 cycles a candidate
Largest excess of one job with every kind        35 cycles (job 53, N = 32, L = 8, M = 1), 230
                                                 cycles with the kinds off and 265 with every
                                                 kind
===============================================  ==============================================

Every configuration at M = 1 and N ≥ 128 misses the budget, and at N ≥ 256
only (256, 4, 4), (256, 8, 4) and (512, 8, 4) are within it. At N ≤ 64 only
(32, 8, 1) and (64, 1, 1) miss. The largest saving is at (1,024, 8, 1), a
mean of 6,993 cycles with the kinds off against 3,454 with every kind. The
means with the kinds off differ by up to 1.2 cycles a candidate from those of
param_sweep on the same commit, which decodes the same candidates under
other harness timing, so the excess at (32, 8, 4) alone is within that
spread. A run of seed 2 on the same RTL finds (32, 8, 4) and (64, 8, 4)
slower with every kind, by 0.4 and 0.3 cycles a candidate, and 43
configurations over the budget, worst by 774 cycles. At L = 8 and M = 4
only rate-0 and REP nodes are decoded fast (Specification, Section 4.9).

On the RTL of commit fa9c0ae, with the first op after a node in the cycle
after its survivors and the short-path update beside a decided symbol,
param_sweep_fast gives the figures listed in the table below. Both seeds
decode every candidate exactly in both passes.

=============================================  ================================  ================================
Figure                                         Seed 1                            Seed 2
=============================================  ================================  ================================
First candidates measured in both passes       961, in all 72 configurations     955, in all 72 configurations
Configurations over the budget, every kind     41, worst -589 cycles (job 776,   42, worst -647 cycles (job 332,
                                               N = 1,024, L = 4, M = 1)          N = 1,024, L = 4, M = 1)
Configurations slower with every kind          none                              (32, 8, 4), by 0.1 cycles a
                                                                                 candidate
Largest excess of one job, every kind          23 cycles (job 53)                10 cycles (job 902)
=============================================  ================================  ================================

On commit 921425c, with the fit rule that refuses the nodes that lost to
the walk and the sums in the capture cycle, the same runs give the figures
listed in the table below. Both seeds decode every candidate exactly in
both passes.

=============================================  ================================  ================================
Figure                                         Seed 1                            Seed 2
=============================================  ================================  ================================
First candidates measured in both passes       961, in all 72 configurations     955, in all 72 configurations
Configurations over the budget, every kind     26, worst -436 cycles (job 704,   24, worst -468 cycles (job 138,
                                               N = 1,024, L = 1, M = 1)          N = 1,024, L = 1, M = 1)
Configurations slower with every kind          none                              none
Largest excess of one job, every kind          4 cycles (job 401)                2 cycles (job 424)
=============================================  ================================  ================================

param_sweep on the RTL of commit d1c6900 (``+frames=1000``, as in
``make accept``) passes, with 1,394 candidates exact and 961 first
candidates measured in all 72 configurations, none over the budget, and a
worst margin of +44 cycles (job 47, N = 64, L = 2, M = 2).

With the second decode of the jobs with a threshold (Section 7.1),
param_sweep on commit 256cc04 (``+frames=1000``, seed 1) passes, with 1,581
candidates exact in 1,138 decoded jobs. All 1,000 first candidates are
measured, in all 72 configurations, none over the budget, and the worst
margin is +36 cycles (job 47, N = 64, L = 2, M = 2). Of the 138 jobs with a
threshold, 39 stopped their first candidate early in the first decode, as
many as the earlier runs left unmeasured. On the same commit
``make accept-sweep-fast`` (seed 1, 478 s) measures all 1,000 first
candidates in both passes, with no check differing from the model. It still
fails, with 26 of 72 configurations over the budget with fast nodes, worst by
436 cycles (job 704, N = 1,024, L = 1, M = 1), none slower with every kind,
and a largest excess of one job of 4 cycles (job 401).

8. Coverage
===========

Code coverage is collected by Verilator over the whole test list, unit
benches and top-level tests alike. ``make test`` builds every model with
``--coverage-line``, which counts each statement block and each arm of every
``if`` and ``case``, and with ``--coverage-user``, which counts the cycles
in which each cover property (``CFY_COVER``) holds outside reset. Each test
writes its counts to ``build/coverage/data``, one entry per instance and
generate block. Toggle and expression coverage are not collected.
``make coverage-report`` reads the counts of the last ``make test``, and
``make coverage`` is ``make test`` on fresh counts followed by the report, so
the top-level model is built once for both. ``make test COVERAGE=0`` builds
without counters for quick local runs. Its models leave no counts, and a
later report fails until they are rebuilt.

The counters are added by ``dv/coverage/bin/verilator``, which ``make test``
places ahead of Verilator on the path. The counted top-level model has about
1.5 times the evaluation code and three times the run-once code of the plain
one, and the top-level tests spend far longer compiling it than running it.
Its build is therefore set up for compile time, as listed in the table below.
The cover property counters alone add 0.2% to its C++, too little to show in
the build time.

===========================  ======================  ==========================
Setting                      Plain build             Counted build
===========================  ======================  ==========================
Evaluation code, harness     ``-O2``                 ``-O1``
Run-once code                ``-O0``                 ``-O0``
Verilator run-time library   ``-O2``                 ``-O2``
Function split               5,000 statements        5,000 statements
Compile jobs, source groups  ``TB_JOBS``             ``TB_JOBS``
===========================  ======================  ==========================

Run-once code holds the constructors, the initial values and the coverage
declarations. Without the function split, the largest sequential block of
``cfy_top`` is one function of about 8 MB of C++, which keeps one compile job
busy for most of the build. ``TB_OPT``, ``TB_SPLIT`` and
``CFY_COVERAGE_OPT`` override the settings for local runs.

The counts are merged by ``verilator_coverage`` and reported by
``dv/coverage/report.py`` for the files under ``rtl/`` only. A source line is
reached when a block that holds it ran, and a branch is reached when its arm
was taken. The counts are summed over every instance and parameter set, so
code in a generate branch that no test elaborates is not counted at all.
Sub-modules count with the unit that instantiates them, as listed below.

=========  ======================================================================
Unit       Files
=========  ======================================================================
cfy_regs   ``cfy_regs``
cfy_jobq   ``cfy_jobq*``, ``cfy_axi_rd``, ``cfy_axi_wr``
cfy_llrin  ``cfy_llrin*``
cfy_pcms   ``cfy_pcms``
cfy_mpu    ``cfy_mpu``, ``cfy_pu``
cfy_lmem   ``cfy_lmem``, ``cfy_l1_store``
cfy_mask   ``cfy_mask``
cfy_lpn    ``cfy_lpn*``, ``cfy_cmp_swap``
cfy_path   ``cfy_path``, ``cfy_ptr``, ``cfy_psum``, ``cfy_trace``
cfy_crc    ``cfy_crc``
cfy_enc    ``cfy_enc*``
cfy_seq    ``cfy_seq*``
common     ``rtl/common``
cfy_top    ``cfy_top`` and the packages
=========  ======================================================================

The report fails when lines or branches fall below 90%, for the whole design
or for any unit, when a cover point of ``dv/coverage/cover_points.txt`` is not
reached by any top-level test, when a cover property of
``dv/coverage/rtl_cover_points.txt`` is missing from the counts or has no
hit, and when the data are incomplete: a test that did not run, failed
outside the known failures, ran before the last RTL change, left no counts
or, for a top-level test, left no cover property counts. Unreached lines and
branches are listed in ``build/coverage/missed.txt`` and annotated sources
are written to ``build/coverage/annotated``.

Code that no input can reach is excluded in ``dv/coverage/exclusions.txt``,
each entry with its reason and the source text of its first line. An entry
whose line no longer holds that text, or that no longer matches a line or
branch, fails the report, so the list follows the RTL. Tests that build no
model are listed there as well, and so is the ``cfy_top`` unit, whose files
hold no procedural code and so carry no points.

The top-level tests of ``dv/tb/tests_coverage.cpp`` reach shell code that
the other tests leave unreached. They are checked against the reference
model like every other test and are listed in the table below.

==================  ========================================================
Test                Content
==================  ========================================================
``shell_corners``   Unmapped register offset, ring sizes outside 1 to 6, an
                    encode descriptor read error, counter clears, both
                    rings loaded together under output backpressure, and
                    the status and sequence registers once both are idle
``llr_saturation``  Full-scale LLRs repeated to E = 8,192 at shifts 0 and 3,
                    and combining buffers of random 16-bit entries in every
                    recovery mode
``abort_sweep``     Aborts at growing delays after the doorbell, and aborts
                    of a job whose tables load behind a long decode
==================  ========================================================

``shell_corners`` checks that a ring size written outside 1 to 6 completes
with ``pslverr_o`` high and leaves SIZE unchanged, and that an encode
descriptor read error adds one to ``CNT_ERRORS`` (Interface, Sections 4.1
and 4.2).

The cover points are those the tests of section 4 require, plus the corner
cases of the decode below. The scoreboard finds them in the reference
model's trace of each checked candidate, not in the design.

===============================  ==============================================
Cover point                      Condition in the model's decode
===============================  ==============================================
all-frozen symbol                M of 2 or 4 and a decoded symbol with every
                                 bit frozen
one information bit in a symbol  M of 2 or 4 and a decoded symbol with
                                 exactly one unfrozen bit
list growth before L             L above 1 and a symbol that enters with fewer
                                 than L paths and leaves with more
PM saturated in the list         A survivor's normalized metric at 4,095
PM tie at the cut                The L-th and (L+1)-th smallest valid sums of
                                 a symbol are equal
early termination, last symbol   The decode stops at the final symbol
===============================  ==============================================

The scoreboard counts the fast-node points from the nodes in the model's
trace. A node reads its messages in chunks of W = 128/L (64/L in the reduced
build), or of min(W, 32) for the nodes of N/4 and N/2 positions that read
the level-1 store, and its size class is narrower than the chunk, one chunk
or several chunks. A sum is saturated when the sum of the node's message
magnitudes before saturation is above 4,095. The look-ahead points are not
counted for a decode with fast nodes, and neither is the metric tie at
selection, because both follow the walked symbols only. The report requires
only the fast-node points that no cover property of the design counts, as
listed in ``dv/coverage/cover_points.txt``.

The look-ahead events of the scoreboard are also counted in the design, by
the cover properties of ``cfy_seq_sched``. The report requires those of
``dv/coverage/rtl_cover_points.txt``, each named by its hierarchy below
``cfy_top`` (``u_seq.u_sched.g_cover_m[1].c_ahead_leaf``, for example) and
summed over tests. They are listed in the table below by their names in
``u_seq.u_sched``, where m is log2 M and l is log2 L.

=================================  =======  ===================================
Cover property                     Indices  Condition
=================================  =======  ===================================
``g_cover_m[m].c_ahead_taken``     0 to 2   A look-ahead op is issued
``g_cover_m[m].c_ahead_leaf``      0 to 2   A look-ahead op into the leaf is
                                            issued
``g_cover_m[m].c_ahead_fallback``  0 to 2   The last chunk of a leaf op is
                                            issued and the next op cannot be
                                            looked ahead
``g_cover_l[l].c_ahead_taken``     0 to 3   As for ``g_cover_m``
``g_cover_l[l].c_ahead_fallback``  0 to 3   As for ``g_cover_m``
``c_ahead_stopped``                None     A stop arrives in ``SCH_PRE`` or
                                            ``SCH_AHEAD``
``c_ahead_chunks``                 None     A g of several chunks falls back
``c_ahead_source_dies``            None     A look-ahead is taken while a
                                            source path has no survivor
=================================  =======  ===================================

The fast-node events are counted in the design by the cover properties of
``cfy_fast_cover`` (``dv/coverage/cfy_fast_cover.sv``), which is bound into
``cfy_top`` as ``u_fast_cover``. The module reads the nets between the units
rather than their internal signals, because a split tie and an abort during
splits involve several units. It takes the node start, capture and candidate
end of ``cfy_seq``, the PU output of ``cfy_mpu``, the node steps of
``cfy_node``, the PMs, active positions and survivors of ``cfy_lpn``, the
slot table of ``cfy_path``, early termination of ``cfy_crc`` and the abort
broadcast of ``cfy_jobq``. ``cfy_crc`` compares the offset with the
threshold only at symbols and node ends, so the module compares the offset
of ``cfy_lpn`` after every other node step itself. The offset is the best
path's accumulated metric, because normalization leaves the best PM at 0.
``dv/tb/tb.mk`` compiles it into the top-level testbench (``TB_BIND``), and
no synthesis or unit bench reads it. Its properties replace the points of
the same events in the report, and they also count the nodes of candidates
that the scoreboard does not check, such as aborted ones. They are listed in
the table below by their names in ``u_fast_cover``, where m is log2 M and l
is log2 L.

=====================================  ==================  ====================================
Cover property                         Indices             Condition
=====================================  ==================  ====================================
``g_list[l].g_sym[m].c_rate0``         l 0 to 3, m 0 to 2  A rate-0 node starts
``g_list[l].g_sym[m].c_rep``           As above            A REP node starts
``g_list[l].g_sym[m].g_fits.c_rate1``  As above, except    A rate-1 node starts
                                       l 3 with m 2
``g_list[l].g_sym[m].g_fits.c_spc``    As for ``c_rate1``  An SPC node starts
``g_list[l].c_narrow_chunk``           l 0 to 3            A node narrower than its chunk
                                                           starts
``g_list[l].c_narrow_lanes``           l 0 to 3            A node narrower than W starts
``c_rate0_narrow``                     None                A node of the kind narrower than
                                                           its chunk starts, likewise
                                                           ``c_rate1_narrow``, ``c_rep_narrow``
                                                           and ``c_spc_narrow``
``c_rate0_chunk``                      None                A node of the kind one chunk wide
                                                           starts, likewise ``c_rate1_chunk``,
                                                           ``c_rep_chunk`` and ``c_spc_chunk``
``c_rate0_chunks``                     None                A node of the kind several chunks
                                                           wide starts, likewise
                                                           ``c_rep_chunks``
``c_half``                             None                A node of N/2 positions starts
``c_first``                            None                A node holding u_0 starts
``c_last``                             None                A node holding u_{N-1} starts
``c_parity_fix``                       None                An SPC node starts with odd parity
                                                           of h at an active position
``c_split_growth``                     None                A split of a rate-1 or SPC node is
                                                           sent while fewer than L positions
                                                           are active
``c_split_tie``                        None                A split is sent whose second-stage
                                                           entries, min(q, 2) for each active
                                                           position, hold two equal sums
``c_early_term``                       None                Early termination follows the
                                                           survivors of a node's last step
``c_threshold_inside``                 None                As ``c_early_term``, where the
                                                           offset after an earlier step of
                                                           the node is above the threshold
``c_abort_splits``                     None                A candidate ends aborted by its
                                                           first abort broadcast, which came
                                                           after the cycle of a rate-1 or SPC
                                                           node's first split into
                                                           ``cfy_lpn`` and before the cycle
                                                           of its last split's survivors
=====================================  ==================  ====================================

Every other cover property in the counts is listed with its count and is
not required. The suite has not been run against them, and most sit in
instances of the common cells, where a condition such as a full FIFO may
not occur in every instance.

9. Formal Proofs
================

9.1 Proofs
----------

SymbiYosys proves the ordering and ownership rules of three units at small
sizes. Each harness in ``dv/formal`` drives the ports of its unit freely
under the input rules of that unit, starts from reset, and follows the data
with ghost state, so that one proof covers every list position, level or
job. The pruning and pointer properties sit in checker modules that the
harnesses instantiate and that are bound into the unit benches as well
(Section 9.2). The proofs are listed in the table below.

===========================  ============================  =======  ==========  ================
Task                         Unit and size                 Mode     Depth       Engine
===========================  ============================  =======  ==========  ================
``cfy_lpn_fv_bmc``           ``cfy_lpn``, 2^M = 4, L = 2   bmc      10          smtbmc bitwuzla
``cfy_lpn_fv_cover``         ``cfy_lpn``, 2^M = 4, L = 2   cover    10          smtbmc bitwuzla
``cfy_ptr_fv``               ``cfy_ptr``, L = 4, 3 levels  prove    unbounded   smtbmc bitwuzla,
                                                                                abc pdr
``cfy_jobq_done_fv_prove``   ``cfy_jobq_done``, 4 slots    prove    unbounded   abc pdr
``cfy_jobq_done_fv_cover``   ``cfy_jobq_done``, 4 slots    cover    24          smtbmc yices
``cfy_jobq_res_fv_request``  ``cfy_jobq_res``, 2 entries   prove    unbounded   abc pdr
``cfy_jobq_res_fv_order``    ``cfy_jobq_res``, 2 entries   bmc      12          abc bmc3
``cfy_jobq_res_fv_summary``  ``cfy_jobq_res``, 2 entries   bmc      12          smtbmc bitwuzla
``cfy_jobq_res_fv_cover``    ``cfy_jobq_res``, 2 entries   cover    12          smtbmc yices
===========================  ============================  =======  ==========  ================

The pruning proof checks that the survivors follow the two-stage rule of the
specification for every q, that they are the exact L best hypotheses when
q is at least L, ties included, that they are valid and distinct, and that
the path metrics and the offset are normalized. Symbols arrive only after a
candidate start out of reset, because the network registers its list size,
symbol size and q at that start. The next symbol may arrive in the cycle its
list is released. The bmc task runs without the check at
every step that the input rules can still be met (``--nopresat``), and the
cover task shows instead that survivors are checked with both positions
active right after an all-frozen symbol, which is reached by step 5 of the
10. The depth is 10 because depth 12 did not finish within the 30-minute
limit of a task when CI ran its other steps alongside. Both tasks flatten
the harness and optimize it before the proof, so that the constant inputs of
the unused list positions and hypotheses propagate into the network.

The pointer proof watches one level, chosen freely and then held. It checks
that the slot table stays a permutation and that every read pointer of a
live path names a slot that holds that path's own data, so that no path is
lost or duplicated. It is closed by k-induction of length 3 with three
lemmas in the harness, which are proved with the properties: the slot table
and its inverse agree, the design applies a decision exactly when the
checker expects one, and a level written in the previous cycle points every
slot at itself. abc pdr runs in the same task without needing the lemmas,
so a change of ``cfy_ptr`` that leaves them too weak for induction still
ends in a proof, only later. With a fault in the pointer copy of a fork
(a slot copying its own column) the induction fails on ``a_ptr_data``, and
abc pdr in the same task reports a counterexample at step 3.

The job queue proofs check that status words are written in ring order, one
beat each, never ahead of their job and never before the summary of a job
with candidates, and that HEAD moves once per decode status word response.
Result records are requested in list order, once per written candidate, and
each burst starts with its own record and carries its payload in order. One
summary per job follows every write response of that job, in job order,
with the completed count and the errors of that job. abc pdr does not
converge on the order and summary tasks within a few minutes, so they are
bounded at depth 12, which reaches a summary with a failed write at step 8
in the cover task.

9.2 Concurrent Checkers
-----------------------

Every proved property is also a concurrent assertion that runs with
``--assert`` in Verilator, and a bind file attaches each checker to every
instance of its unit. The pruning and pointer proofs instantiate the same
checker modules as the benches, and ``CFY_FV_ASSERT`` makes each property an
immediate assertion for Yosys and a concurrent one for Verilator. In
simulation the pointer checker follows every level, with a value per write
that no other write has in place of the free data of the proof. The job
queue proofs follow one job and two candidates chosen by the solver, so the
bench checkers state the same properties over every job and candidate. The
checkers are listed in the table below.

================================  ==================  =====================================
Checker and bind file             Bound into          Tests
================================  ==================  =====================================
``cfy_lpn_chk``,                  ``cfy_lpn``         ``unit_lpn``, at every L, M and q
``cfy_lpn_bind``
``cfy_ptr_chk_all``,              ``cfy_ptr``         ``unit_ptr``, every level
``cfy_ptr_bind``
``cfy_jobq_done_chk``,            ``cfy_jobq_done``   ``unit_jobq`` and its variants
``cfy_jobq_done_bind``
``cfy_jobq_res_chk``,             ``cfy_jobq_res``    ``unit_jobq`` and its variants
``cfy_jobq_res_bind``
================================  ==================  =====================================

The simulation checkers of ``cfy_jobq_res`` check the burst length against
its bounds only, and not against the payload of the candidate, and they do
not compare payload beats with the result stream. The unit bench checks
both in memory.

9.3 Running
-----------

``make formal`` runs every task of every ``.sby`` file, three at a time
(``FORMAL_JOBS``), each with a wall limit of 3,600 s (``FORMAL_TIMEOUT``).
The tasks named in ``FORMAL_FIRST`` start first, longest first, and the
others follow. A task that fails, stops with an error, ends undecided or
reaches the limit fails the target, and so does a missing tool or harness.
The mode, depth, engines and time of every task are printed at the end, and
the logs are kept in ``build/formal``.

9.4 Assertion Checks
--------------------

The assertions added to ``cfy_lpn``, ``cfy_lpn_norm``, ``cfy_node``,
``cfy_node_search``, ``cfy_psum``, ``cfy_seq_sched`` and ``cfy_top`` since
commit 095166b were each run against a deliberate test bug, a one-line fault
applied to a copy of the RTL of commit e3f6f72. Assertions added to the
fast-node units before that commit were not part of this check. ``dv/tools/assert_fire.py`` copies the repository into
``build/assert_fire/<bench>``, writes every fault of a bench into its line
behind a plusarg named by the fault, builds the bench once and runs it once
without a plusarg and once per fault. Without a plusarg the copy behaves as
the shipped RTL, and that run must pass with no assertion failing. Nothing
planted is committed, and ``rtl/`` itself is never edited.

Each run keeps the seed of its test in ``dv/tests.txt`` and raises the
Verilator error limit to 20 (``+verilator+error+limit+20``), so that every
assertion that fails in the same cycle is printed, and not only the first.
An assertion counts as fired when its own failure message, which names its
scope, is in the log. The script also records whether the bench reported a
failure of its own before the assertion. A baseline that fails and a fault
whose assertions do not all fire both fail the run, so the script ends in
FAIL while any row of the table below reads No. ``unit_lpn`` runs its first pass
only (without ``+scramble_side``), and ``unit_core_smoke`` runs without the
``cfy_mask`` checks of its make target. The faults of ``cfy_path`` and
``cfy_psum`` run at the top level, because the ``unit_path`` bench does not
pass its arguments to Verilator and so cannot read a plusarg.

The results below were measured with ``python3 dv/tools/assert_fire.py`` on
the RTL of commit e3f6f72. In every bench the run without a plusarg passed
with no assertion failing. The faults are listed in the table below. The
module is that of the assertion, and a fault placed in another module names
that module.

=====  ==========================  ===================  =========================================================================  ===================  =====
Fault  Assertion                   Module               Deliberate test bug applied to a copy                                      Test                 Fired
=====  ==========================  ===================  =========================================================================  ===================  =====
f01    ``a_release_busy_copy``     ``cfy_lpn``          Busy copy loaded from the current release flag                             ``unit_lpn``         Yes
f02    ``a_key_select_copy``       ``cfy_lpn``          Key select copies loaded from the current tree valids                      ``unit_lpn``         Yes
f03    ``a_merge_valid_lists``     ``cfy_lpn_norm``     Release flag of ``cfy_lpn`` leaves out the tree of L = 1                   ``unit_lpn``         Yes
f04    ``a_release_state_copy``    ``cfy_lpn_norm``     List state copy loaded from the current tree valids                        ``unit_lpn``         Yes
f05    ``a_offset_select_copy``    ``cfy_lpn_norm``     Offset select copy loaded from the current tree valids                     ``unit_lpn``         Yes
f06    ``a_release_valid_copy``    ``cfy_lpn_norm``     Valid output copy loaded from the current tree valids                      ``unit_lpn``         Yes
f07    ``a_release_surv_copy``     ``cfy_lpn_norm``     Survivor output copy loaded from the current tree valids                   ``unit_lpn``         Yes
f08    ``a_release_info_copy``     ``cfy_lpn_norm``     Info output copy loaded from the current tree valids                       ``unit_lpn``         Yes
f09    ``a_release_pm_copy``       ``cfy_lpn_norm``     PM output copy loaded from the current tree valids                         ``unit_lpn``         Yes
f10    ``a_release_offset_copy``   ``cfy_lpn_norm``     Offset output copy loaded from the current tree valids                     ``unit_lpn``         Yes
f11    ``a_release_active_copy``   ``cfy_lpn_norm``     Active output copy loaded from the current tree valids                     ``unit_lpn``         Yes
f12    ``a_frozen_out_copy``       ``cfy_lpn_norm``     Update copy of the outputs one cycle late                                  ``unit_lpn``         Yes
f13    ``a_frozen_pm_now_copy``    ``cfy_lpn_norm``     Update copy of the ranking PMs one cycle late                              ``unit_lpn``         Yes
f14    ``a_frozen_pm_copy``        ``cfy_lpn_norm``     Update copy of the PM output one cycle late                                ``unit_lpn``         Yes
f15    ``a_frozen_offset_copy``    ``cfy_lpn_norm``     Update copy of the offset output one cycle late                            ``unit_lpn``         Yes
f25    ``a_start_with_capture``    ``cfy_node``         Node start of ``cfy_seq_sched`` one cycle ahead of its first capture       ``unit_core_smoke``  Yes
f26    ``a_capture_count``         ``cfy_node``         Every chunk of ``cfy_seq_sched`` marked as the last of its node            ``unit_core_smoke``  Yes
f27    ``a_capture_elem``          ``cfy_node``         Every chunk of ``cfy_seq_sched`` numbered as element 0                     ``unit_core_smoke``  Yes
f16    ``a_zero_sums_loaded``      ``cfy_node``         Sums miss the last chunk of a short-path node                              ``unit_node``        Yes
f37    ``a_zero_sums_loaded``      ``cfy_node``         Short-path pipe one stage shorter than the sums                            ``unit_node``        No
f17    ``a_chunks_in_flight``      ``cfy_node``         ``cfy_node_sum`` drops the first chunk of every node                       ``unit_node``        Yes
f18    ``a_first_index``           ``cfy_node``         First position of ``cfy_node_search`` kept without the chunk's low lane    ``unit_node``        Yes
f19    ``a_head_index``            ``cfy_node``         Queued positions of ``cfy_node_search`` kept without the chunk's low lane  ``unit_node``        Yes
f20    ``a_load_count``            ``cfy_node_search``  Search count of ``cfy_node`` one too high at a load after the start        ``unit_node``        Yes
f24    ``a_known_ctrl``            ``cfy_node_search``  First-step flag unknown outside a load                                     ``unit_node``        No
f21    ``a_found_slot``            ``cfy_node_search``  Searches after the first see an empty lane mask                            ``unit_node``        Yes
f22    ``a_found_in_chunk``        ``cfy_node_search``  Searches after the first see every lane                                    ``unit_node``        Yes
f23    ``a_found_order``           ``cfy_node_search``  Lanes already found are not taken out of the mask                          ``unit_node``        Yes
f29    ``a_bypass_own_slot``       ``cfy_psum``         Node write of ``cfy_path`` moves the sums of slot 1 into slot 0            ``tb_fast_cases``    Yes
f30    ``a_bypass_select``         ``cfy_psum``         Node write of ``cfy_path`` leaves the update strobe low                    ``tb_fast_cases``    Yes
f31    ``a_bypass_at_start``       ``cfy_psum``         Node write of ``cfy_path`` not held off at candidate start                 ``tb_fast_jobs``     No
f32    ``a_bypass_terms``          ``cfy_psum``         Update select of ``cfy_path`` carries the inverted node codeword           ``tb_fast_cases``    Yes
f33    ``a_bypass_n``              ``cfy_psum``         Look-up N never loaded at candidate start                                  ``tb_fast_cases``    Yes
f28    ``a_capture_across_start``  ``cfy_seq_sched``    Stopped candidate of ``cfy_seq`` goes straight to the next start           ``tb_fast_jobs``     No
f39    ``a_capture_across_start``  ``cfy_seq_sched``    Ops issued outside the run state                                           ``unit_core_smoke``  No
f40    ``a_capture_across_start``  ``cfy_seq_sched``    Ops issued outside the run state                                           ``tb_fast_jobs``     No
f41    ``a_capture_across_start``  ``cfy_seq_sched``    Scheduler of ``cfy_seq`` kept running until the job is idle                ``unit_core_smoke``  No
f34    ``a_capture_op``            ``cfy_top``          Pre-decision ops captured as chunks by ``cfy_seq_sched``                   ``tb_fast_cases``    Yes
f38    ``a_capture_op``            ``cfy_top``          Chunk captured by ``cfy_seq_sched`` for an op that was held back           ``tb_fast_cases``    No
f35    ``a_capture_no_select``     ``cfy_top``          Look-ahead select issued in the cycle after every fast op                  ``tb_fast_cases``    Yes
f36    ``a_capture_group``         ``cfy_top``          Chunk of ``cfy_seq_sched`` taken from lane 0 whatever its lane group       ``tb_fast_cases``    Yes
=====  ==========================  ===================  =========================================================================  ===================  =====

Some faults are caught by other checks as early as by the new assertion.
The ``unit_lpn`` bench compares the outputs before the clock edge at which
the assertions sample, so it reports the faults of the info, offset and
update-offset copies in the same cycle as the assertion. The capture monitor
of ``unit_core_smoke`` reports the faults of the last flag and the element
number before ``a_capture_count`` and ``a_capture_elem``. The look-ahead
select after a fast op is caught two cycles before ``a_capture_no_select``
by ``a_select_overlap`` of ``cfy_mpu`` and ``a_select_slot`` of
``cfy_lmem``.

Three assertions were not shown to fire, and one missed one of its two
faults, for the reasons below.

- ``a_known_ctrl`` of ``cfy_node_search`` cannot fire in Verilator, which
  simulates two states. ``$isunknown`` is always false there, and an unknown
  written in the RTL becomes a random value under ``--x-assign unique``. The
  flow has no four-state simulator.
- ``a_bypass_at_start`` of ``cfy_psum`` is not reached. Removing the start
  gate of the node write in ``cfy_path`` changed nothing in
  ``tb_fast_jobs``, which passed. As read from the RTL, the job sequencer of
  ``cfy_seq`` ends a candidate only once the node's staging register is
  free, so no node write is pending at a candidate start.
- ``a_capture_across_start`` of ``cfy_seq_sched`` is not reached. As read
  from the RTL, ops issue only in the run state of ``cfy_seq``, and the next
  start follows that state by at least four cycles (drain or settle, end,
  idle, start), while the assertion watches the two capture stages before
  the start. Of the four
  faults tried, f28 stopped ``tb_fast_jobs`` on its watchdog (no interrupt
  within 2,000,000 cycles after cycle 24,168), f39 and f40 changed nothing,
  and f41 failed ``a_wr_rd_overlap`` of ``cfy_l1_store``, ``a_l1_busy`` of
  ``cfy_lmem`` and the bench at cycle 14.
- ``a_zero_sums_loaded`` of ``cfy_node`` fired on a lost chunk (f16) but
  not on a short-path pipe one stage shorter than the sums (f37). As read
  from the RTL, the assertion compares the chunk count at a fixed stage of the pipe with the
  count the sums have taken. With the shorter pipe the reference is the
  count one cycle earlier, which equals the summed count whenever the
  node's last chunk follows another chunk in the cycle before, so the
  assertion passes there. In the run ``unit_node`` failed first, on a wrong
  update cost at cycle 38.

The held-back op of f38 did not occur in ``tb_fast_cases``, which passed,
so ``a_capture_op`` is shown by f34 only. In f34 ``a_start_kind`` and
``a_capture_count`` of ``cfy_node`` failed in the same cycle.

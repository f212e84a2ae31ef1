.. ===========================================================================
.. microarchitecture.rst : units, their boundaries and timing contracts
.. ===========================================================================

=================================
Comfrey-SCL Microarchitecture
=================================

1. Units
========

The block is built from twelve units under ``cfy_top``, which instantiates
each of them directly. One clock (``clk_i``) and one active-low reset
(``rst_ni``, asserted asynchronously and released through ``cfy_rst_sync``)
cover every unit. Types and widths come from ``cfy_pkg``.

The decode core (``cfy_seq``, ``cfy_mpu``, ``cfy_lmem``, ``cfy_mask``,
``cfy_lpn``, ``cfy_ptr`` inside ``cfy_path``, ``cfy_path`` and ``cfy_crc``)
runs under ``cfy_seq`` with fixed latencies. Single-cycle pulses cross its
internal boundaries and no boundary inside the symbol loop has a ready
signal. Everything around the core uses valid/ready handshakes, and a payload
is held stable while valid is asserted and ready is low.

2. Candidate flow
=================

Candidates move through the block in list order, and every candidate,
including one that fails a check, produces exactly one token at each stage
and exactly one result record.

1. ``cfy_jobq`` fetches the candidate entry and its sub-block map and sends a
   ``cand_token_t`` to ``cfy_llrin``. A candidate that failed a check carries
   its error status and is not received.
2. ``cfy_jobq`` loads the frozen set into a free half of the ``cfy_mask``
   table and sends a ``table_token_t`` to ``cfy_seq``, in the same order.
3. ``cfy_llrin`` takes a free bank for the candidate and loads its combining
   buffer while the packet ahead is still arriving, receives the packet into
   the bank (or drains it), and then performs any write-back while the next
   packet arrives. It sends the ``bank_token_t`` to ``cfy_seq`` once the
   write-back has its response.
4. ``cfy_seq`` pops one bank token and one table token, starts ``cfy_pcms``
   on the bank, broadcasts the candidate configuration with ``cand_start``,
   runs the symbol loop, and ends the candidate at ``cfy_path``. The table
   half and, through ``cfy_pcms``, the bank are then released.
5. ``cfy_path`` writes the result record and the payload as a beat stream to
   ``cfy_jobq``, which stores them at the candidate's result address.

3. Front end
============

``cfy_llrin`` holds up to four candidates: two in its prepare stage and one
each in its receive and finish stages. The prepare and receive stages and
the combining reads are placed in ``cfy_llrin_frame``. The finish stage, the
write-back queue, the output queue and the comparison with pending
write-backs are placed in ``cfy_llrin_comb``, below it. Each candidate
owns at most one of the two banks. The prepare stage takes a token while its
second place is free and requests the candidate's combining read as soon as
the place ahead of it has requested its own and no overlapping write-back is
pending, so the first burst is on its way before a bank is free. The head place takes a
free bank first, and the second place takes the other one when the head
already has a bank, so a bank freed while the next candidate is still loading
goes to the candidate after it. Reads are requested in list order and their
beats are written into the bank of the place that requested them, or dropped
if that candidate has been aborted without a bank. The rate-recovery pipeline
(``cfy_llrin_route``) carries the bank and the candidate configuration with
every beat, so the next packet follows the last beat of the previous one
without a gap. The finish stage waits until no beat of its bank remains in
that pipeline before it writes the bank back or hands it on. Write-back rows
are read from the bank into a two-entry queue, so ``comb_wr_data_o`` leaves
from a register.

Three rules order the combining traffic. A combining read is requested only
when no earlier candidate with the write-back flag, in the head prepare place
or in the receive or finish stage, has a buffer whose 2N bytes overlap its
own. Each prepare place is compared with the pending ranges ahead of it at
once, and ``cfy_jobq`` holds a read behind the ranges of up to four write-backs
that have no response yet in the same way. A bank is handed to ``cfy_seq``
only after its write-back has the response, so PCMS never reads a bank that
is still being written back, and the bank is free again only after PCMS has
read it. A load runs to its last beat even when the candidate is aborted, so
that no read data is left in the job queue.

The tokens come from the table stage of ``cfy_jobq`` (``cfy_jobq_tab``, with
its cache in ``cfy_jobq_tcache``). The lookup stage checks a candidate and
requests its missing map and frozen set, and hands it on with its last
request to a wait register or to the evaluate stage, which checks the tables in the cycle both are ready. Three
candidates, one in each of lookup, wait and evaluate, can have their reads
outstanding together, and the next frozen-set load starts as the previous
table token leaves. The candidate list is read one entry per request, so the
entries stream through the descriptor port. Each table cache holds four entries, an
entry can be found from the cycle its read is requested, and a miss never
evicts an entry that the wait or evaluate stage or the frozen-set load still
holds. At most three are held, so a victim always exists. The cache is
emptied when the first candidate of a job enters the lookup stage. The last
read of the job ahead can claim an entry in that cycle, so every entry also
keeps the low bit of its job's tag and hits only for the same job.

The descriptor unit (``cfy_jobq_desc``) reads the next job's descriptor as
soon as the current job's list requests have started, and checks it and hands
it to the completion unit while the current list is still read. The next
job's list requests follow the last list request of the current job, so its
entries reach the table stage right behind the current job's last entry and
the tokens run across the boundary at the interval of a list. Descriptor and
list reads share ID 0, and a small queue records the kind, list index and job
of every read in request order. The job fields are kept in two places, used
by alternate jobs, because the entries of at most two jobs are in flight. A
count of jobs fetched and not done with their tokens, raised at the
descriptor read and lowered at a job's last token (or at the check of a
descriptor that fails), holds the descriptor reads at two such jobs.

A job fetched while that count was not zero is marked as fetched ahead, and
the mark travels with its entries. If such a job is aborted before its first
candidate leaves the evaluate stage, the table stage passes all its
candidates to the result unit (``cfy_jobq_res``) without a token or a table
load, and marks them. When a marked candidate reaches the head of the result
queue between two candidates of the core, the result unit makes its aborted
record itself, so the job's summary and status word follow in ring order as
for any other job.

The table port of the read engine allows four bursts in flight, two
candidates' worth, which sets the 12-cycle latency limit of the token rate
(Interface, Section 7.4). The combining port has a region of 32 beats in the
shared read buffer (Timing, Section 4.5) and tracks four bursts, and
``cfy_jobq`` requests a buffer in pieces of four beats, so at most 16 beats
are in flight. A burst's tracker entry is freed one cycle after its last
beat and the next piece is granted in the cycle after that, so the port
delivers 16 beats every L + 6 cycles at a read latency of L cycles, which is
one beat per cycle up to 10 cycles and 0.89 at 12.

4. Decode core contracts
========================

4.1 Candidate start
-------------------

``cfy_seq`` asserts ``cand_start`` for one cycle with ``core_cfg`` valid from
that cycle until the next ``cand_start``. It does so only while
``cfy_path`` asserts ``path_ready`` (a survivor buffer is free). In the same
cycle ``cfy_mask``, ``cfy_lpn``, ``cfy_path`` and ``cfy_crc`` return their
per-candidate state to its start value: position 0 active with PM 0, offset
0, the slot table at identity, every read pointer of slot s at s, partial
sums zero, and every CRC register at the initial value.

4.2 Symbol look-up
------------------

A request (``sym_req_valid``, ``sym_req_symbol``) in cycle t returns the
frozen bits of that symbol (``sym_frozen``, bit j for u_{sM+j}, zero for
j ≥ M) and ``sym_all_frozen`` in cycle t+1, from the table half named in
``core_cfg``.

4.3 Partial-sum look-up
-----------------------

A request (``psum_req_valid``, ``psum_req_level``, ``psum_req_base``) in cycle
t returns ``psum_lanes`` in cycle t+1, selected from the partial sums as they
stand in cycle t+1. A level-1 request (``psum_l1_req_valid``,
``psum_l1_lo_base``, ``psum_l1_hi_base``) in cycle t returns ``psum_l1_lo``
and ``psum_l1_hi``, the level-1 lanes at the two bases, in cycle t+1 in the
same way, and can be made in the same cycle as the first request. In
``psum_lanes``, lane j belongs to slot j / W, with
W = 128 / L, and carries β_ℓ[base + (j mod W)] of the path that holds that
slot, where β_ℓ is the partial-sum vector used by the right child at level ℓ
(N/2^ℓ elements). Elements beyond the node read as 0.

4.4 Read pointers
-----------------

``cfy_path`` drives ``rd_ptr[slot][level]``, the slot whose lane slice holds
that slot's messages of that level. When ``cfy_seq`` pulses
``level_written`` with a level, every ``rd_ptr[s][level]`` becomes s from
the next cycle. On a fork the new slot takes the source slot's pointers.

4.5 Costs to screening
----------------------

``cfy_mpu`` pulses ``cost_valid`` with ``cost[slot][h]`` for every slot and
hypothesis and the ``sym_info_t`` of the symbol. For an all-frozen symbol only
``cost[slot][0]`` is meaningful. ``cfy_mask`` maps slots to positions through
``slot_of_pos`` and passes valid flags and costs by position to ``cfy_lpn``
in the same cycle (``scr_valid``). Screening has no register of its own, so
``slot_of_pos`` and ``pos_active`` are sampled in the cycle of
``cost_valid``.

4.6 Pruning
-----------

``cfy_lpn`` accepts one input per cycle, keeps inputs in order, and makes
each input see the PMs left by every earlier input. After an input with an
information bit, the next input may arrive from the cycle in which its
survivors are released. For each input it pulses ``surv_valid`` with
``surv[position]`` (active, source position, hypothesis), the
``sym_info_t``, the new ``pm[position]``, the new ``offset`` and the new
``pos_active``. An all-frozen symbol gives ``surv[i] = {active_i, i, 0}``.
``pm``, ``offset`` and ``pos_active`` hold their values between pulses.

Normalization runs in the release cycle, beside the survivors, and its
result is registered for the next input. The latency from ``cost_valid`` to
``surv_valid`` is given in the table below.

=========================================  ================  ================
Input                                      M = 2 or 4        M = 1
=========================================  ================  ================
All-frozen symbol                          1                 1
Information bit, L = 1 / 2 / 4 / 8         2 / 3 / 5 / 8     1 / 2 / 4 / 7
=========================================  ================  ================

At M = 1 the two hypotheses of a position are ordered by one compare, and
the keys are formed in the cycle of the costs with the PMs of an all-frozen
update released in that cycle. A symbol of one bit that arrives in the
release cycle of the symbol before it takes the latency of a wider symbol,
because those PMs are registered only at the end of that cycle. The decode
core never sends a symbol that early.

4.7 Decisions
-------------

On ``surv_valid`` of a symbol with an information bit in cycle t,
``cfy_path`` updates the slot table, forks, partial sums and survivor memory,
and ``cfy_crc`` updates each path's CRC register. The slot table, read
pointers and CRC registers are visible from cycle t+2, and a partial-sum
look-up requested from cycle t+1 returns the updated sums. In cycle t+1
``cfy_path`` also drives the registered decision by slot for the g
look-ahead (Section 5.5): ``apply_valid``, and for every new slot
``apply_source`` (the slot whose values it takes), ``apply_hyp`` and
``apply_active``. An all-frozen symbol's partial sums are updated from
``frozen_valid``, which ``cfy_seq`` pulses with the symbol index one cycle
before the symbol's leaf op, or for a one-op symbol with the previous leaf
op, with the decision before it or with the look-ahead select, and a
look-up requested from the cycle after that pulse sees them. ``cfy_path``
drops a frozen update that meets a decision in one cycle. That is safe
because such a symbol always has an odd index and its all-zero symbol
changes no partial sum. The next
symbol's ops therefore never wait for an all-frozen symbol's PM update.
Node steps and node ends are taken as described in Section 4.9.

4.8 Candidate end
-----------------

``cfy_seq`` ends every candidate with one ``end_valid`` pulse and an
``end_kind``: decoded (after ``surv_valid`` of the last symbol), early
terminated (``cfy_crc`` raised ``early_term``), aborted, or skipped with a
status from its tokens. ``cfy_path`` then runs selection through ``cfy_crc``
and the traceback for a decoded candidate, and emits the record and payload
beats in end order.

4.9 Fast-node steps and node end
--------------------------------

A fast node (Specification, Section 4.9) reaches ``cfy_path`` and
``cfy_crc`` twice: as node steps, which come through pruning like symbols,
and once at its end as the staging register of ``cfy_node``.

A node step is a ``surv_valid`` pulse whose ``sym_info_t`` has ``node`` set.
A split is applied to the slot table, the forks and the read pointers as a
decision is, and the partial sums of a forked path move to its new slot
with no codeword added. No survivor memory entry is written, and ``cfy_crc``
moves its registers to the new list positions without adding a bit. An
all-frozen node update changes nothing in these units. Early termination is
checked at the step that has ``node_end`` set, with the offset of that step,
and at no other step of the node.

At node end ``cfy_node`` holds ``stage_valid`` and ``stage`` (a
``node_stage_t`` by final list position) until ``stage_path_taken`` and
``stage_crc_taken`` have each pulsed once. The work is done beside the next
ops, as listed in the table below.

================  ==============================================  ==============================
Work              Content                                         Rate
================  ==============================================  ==============================
Partial sums      Codeword of each final position, for its slot   One cycle, the first one in
(``cfy_path``)    at the node's level and merged into the levels  which no decision is applied
                  above
Survivor memory   One entry per symbol that holds information     One row of 8 entries per
(``cfy_path``)    bits of the node                                cycle, after one cycle that
                                                                  registers the entry count
CRC               Information bits of the node in index order     One chunk of up to 16 bits
(``cfy_crc``)                                                     per position per cycle
================  ==============================================  ==============================

``cfy_psum`` updates a block of 2^k positions from position a, a symbol or a
node at its end, by one rule. At every level from the block's own level up
to the root whose node is a left child, the block's codeword is added to the
elements that the block reaches, and a node in which the block sits at
offset zero starts afresh. A node's codeword is selected by slot through the
slot table left by its last step. A REP node's codeword is its decision on
every element and a rate-0 node's is zero, so both repeat bit 0 of the
record. ``node_psum_done`` is asserted in the cycle after the write, and a
look-up requested from that cycle on sees the sums. ``cfy_node`` writes the
staging register two cycles after the last survivors, when their decision
has been applied, so the write is never delayed.

The survivor memory entries written for each class are listed in the table
below. The decided symbol of an entry is the node's u bits of that symbol.
The first entry names the node-start position that the path descends from
(``origin``) as its source and every later entry the position itself, so
the traceback reads the node as it reads walked symbols.

=============  ============================  ==========================
Class          Symbols written               Frozen bits
=============  ============================  ==========================
Rate-0         None                          None
Rate-1         Every symbol of the node      None
SPC, M = 1     Every symbol but the first    None
SPC, M ≥ 2     Every symbol                  Bit 0 of the first
REP            The last symbol               Every bit but the last
=============  ============================  ==========================

The entry count and the first entry are registered in the first cycle of
``stage_valid``. Entries are then written from the current entry of the
survivor memory, one row per cycle, so E entries that start at entry e of a
row take 1 + ⌈(e + E) / 8⌉ cycles. A node that ends the codeword also writes
its last, partly filled row.

``cfy_crc`` registers one chunk per cycle: for every position the next bits
of its u vector (chunk k from element 16k, without element 0 of an SPC node,
and a REP node's decision alone), with the identifier bits of Section 4.7
already applied. It updates every register from that chunk in the next
cycle. An update of n bits adds the chunk at the top of the register,
shifts the register by n and adds, for each of its top n bits that is set,
one entry of a table of 16 zero-input powers of the generator. The table is
built one chain of four steps per cycle and is ready six cycles after
candidate start, well before the first node end, which follows the level-1
pre-computation. ``stage_crc_taken`` pulses with the register of the last
chunk.

The cycles measured for a rate-1 node of 128 positions
(``make -f dv/unit/ptr/ptr.mk path-measure``) are listed in the table
below, from the first cycle of ``stage_valid`` to the taken pulse, both
counted. They are the same at L = 1 and L = 2. ``node_psum_done`` comes one
cycle after the first cycle of ``stage_valid``.

=====  ============================================  ==============
M      ``stage_path_taken``, row at entry 0 / 3      CRC
=====  ============================================  ==============
1      17 / 18                                       8
2      9 / 10                                        8
4      5 / 6                                         8
=====  ============================================  ==============

A node that ends the codeword carries ``last`` on its last step, so
``cfy_path`` waits for the selection as after any last symbol, and
``cfy_crc`` ranks the paths after the update of the node's last chunk. A
staged node is taken whatever the state of its candidate. After an early
termination at its ``node_end`` step or an abort, both units still take it
and pulse, and ``cand_start`` clears a take in progress. The scheduler
issues no survivor update while the staging register is held
(``a_no_survivors_beside_node`` in both units).

5. Processing units and LL memory
=================================

5.1 Processing unit
-------------------

Each of the 128 PUs (``cfy_pu``) has four 9-bit adders, whose use in each
mode is given in the table below. An f compares the magnitudes through a − b
when the signs agree and a + b when they differ, then takes the operand of
smaller magnitude and applies the other operand's sign. In f no adder
output feeds another adder, and no fifth adder is needed. The
negated sum of a g gives the magnitude of a leaf message for the bit costs.
Only lanes 0 to 3 of each group of 16 can hold a leaf message, so the other
lanes leave that adder free in g.

=====  ========================  ============================  ==================
Adder  f                         g                             S-COMBS
=====  ========================  ============================  ==================
0      −a                        −a                            cost sum 0
1      −b                        free, b − a in a look-ahead   cost sum 1
2      a − b or a + b            −(b ± a), leaf lanes only     cost sum 2
3      free                      b ± a                         cost sum 3
=====  ========================  ============================  ==================

5.2 Op pipeline
---------------

Every op that ``cfy_seq`` issues passes through ``cfy_lmem`` and ``cfy_mpu``
in the four stages listed in the table below. A dependent op issues in the
cycle after the op it depends on. The look-ahead select of Section 5.5 has
no issue or operand stage and enters the execute stage directly, one cycle
after the survivors.

=========  =======  ========================================================
Stage      Cycle    Work
=========  =======  ========================================================
Issue      t        LL bank and level-1 store reads, partial-sum look-up,
                    forwarding matches against the three ops ahead
Operand    t+1      Row select, slice crossbar, fold, level-1 select, into
                    the operand register
Execute    t+2      Result bypass, PU arithmetic, first S-COMBS stage of a
                    leaf op
Write      t+3      PU output register written to its LL bank row, second
                    S-COMBS stage into the cost register
=========  =======  ========================================================

The scheduler registers the LL read row of the op that issues next. It is
chosen from three rows computed from the scheduler state (next chunk, next
level, first op of the next symbol), so the bank address and the forwarding
compare start from a flop.

5.3 Forwarding
--------------

A read of a row whose write has not yet reached the bank takes the data from
the pipeline instead. The match is decided in the issue cycle and
registered. The sources are listed in the table below, by the distance in
issue cycles between the writing op and the reading op.

=========  ==============================================================
Distance   Source of the row
=========  ==============================================================
1          PU output register, selected after the operand register
2          PU output register, ahead of the crossbar
3          Copy of the PU output register kept for one more cycle, ahead
           of the crossbar
4 or more  LL bank
=========  ==============================================================

A look-ahead select counts as an op issued in the cycle before the
survivors, so the op issued with the survivors reads its row at distance 1.

At distance 1 the row never passes the crossbar. The reading op's level was
written by the op just before it, so every read pointer of that level names
the own slot and the crossbar would pass the row unchanged. Only the fold
shift is applied. A selected row is already arranged by new slot, but in
the read cycle the pointers of its level still hold their values from
before the decision. They name the own slots only once the held level pulse
of the select has landed (Section 5.5), and no op reads that level through
the crossbar before then. ``cfy_lmem`` checks both cases with
``a_bypass_own``. After a plain writer every active pointer of the level
must name its own slot in the read cycle. After a select they must do so
within LEVELS + 1 cycles of the read (12 at N = 1,024), and until then the
level must not pass the crossbar (``a_select_crossbar``). Two
consecutive writes never hit the same row, so at most one source matches
ahead of the crossbar.

The crossbar lane of lane j is given by the package function
``g_xbar_lane``, and ``cfy_psum`` takes the code bits x of a decided symbol
from ``symbol_code_bits``.

5.4 Symbol combination
----------------------

S-COMBS runs on the PU adders. The lanes are counted in groups of 16 (the
slot width at L = 8), and group s serves slot s at every L. Leaf messages
sit in the first M lanes of a slot, so lanes 4 to 15 of every group are idle
at the leaf op. The lanes used are listed in the table below.

==========  ==============  =====================================================
Lanes       Cycle           Work
==========  ==============  =====================================================
4           Leaf op         Pair costs of messages 0 and 1
5           Leaf op         Pair costs of messages 2 and 3
6           Next cycle      All-zero cost of an all-frozen symbol at M = 4, on
                            the adder that the current f or g leaves free
8 to 11     Next cycle      The 16 symbol costs at M = 4, four per lane
==========  ==============  =====================================================

A leaf op computed ahead (Section 5.5) takes its bit costs from the selected
messages, and its first stage runs in the select cycle. The pair costs are
registered after the leaf op. At M = 2 they are the symbol costs. At M = 1
no stage runs, because a cost is the message magnitude or zero. The costs
are then taken from the sign in the PU output register of the leaf lane and
from a magnitude register beside it, so that no negate lies between the
register and the ranking. At M = 4 the second stage is registered in
``cfy_mpu`` as well, so that the shared adders and the slot select of
``cfy_mask`` do not share a cycle with the first ranking stage of
``cfy_lpn``. This costs one cycle per decided
symbol at M = 4. No op is in the PUs in the second-stage cycle after a
decided symbol, because the next op waits for the decision and the
look-ahead op of the next symbol issues two cycles after the leaf at the
earliest. After an all-frozen symbol the next ops issue at once, so its one
sum uses a free adder instead. The two stages use different lanes, so that
no path runs from a leaf message through both stages to ``cost_o``.

5.5 g look-ahead
----------------

The first op after a symbol with an information bit is a g whose partial
sums differ from those of its source path only by the decided symbol. When
that g is one chunk wide and reads an LL level (ℓ ≥ 3), it is computed
before the decision. The scheduler loads the next symbol when the
leaf op issues and, two cycles later, issues the g once as a look-ahead op.
It reads and computes like the g itself but writes nothing. Its PUs take
β = 0, so the sum adder gives b + a, and the adder that a g leaves free gives
b − a, both saturated like a g. ``cfy_mpu`` keeps both values of every lane
with the partial sums of the g's level as they stood before the decision,
in the registers listed in the table below.

==================  ==========  ==============================================
Register            Bits        Content
==================  ==========  ==============================================
``ahead_sum_q``     128 × 8     b + a of every lane
``ahead_diff_q``    128 × 8     b − a of every lane
``ahead_beta_q``    128         Partial sums of the g's lanes before the
                                decision
==================  ==========  ==============================================

The partial sums are looked up before the decision and updated at the
select, rather than looked up after it, because a look-up after the decision
returns one cycle later and would cost that cycle per decided symbol.

In the survivor cycle t the scheduler hands the g to the execute stage as a
select, and issues the op after it (an f reading the g's level) in the same
cycle. In cycle t+1 ``cfy_mpu`` takes the registered decision from
``cfy_path`` and forms each element of new slot s from the values of its
source slot. Element e takes β = β_source[e] ⊕ x[e mod M] above the leaf
level and β = x[e mod M] at the leaf level, where x = v·F^{⊗m} for the
hypothesis v that slot s decided, and x is 0 beyond the node. The
chosen value (b − a for β = 1, b + a otherwise) goes to the PU output
register, from which the LL memory is written in cycle t+2 to the row and
bank of the g, and from which the f takes its operand in its execute cycle
t+2. When the g is the leaf, the selected messages feed the first S-COMBS
stage in cycle t+1 instead. The partial sums are updated by ``cfy_path`` in
the same way as for any decision, so later look-ups see no difference.

The g's ``level_written`` pulse shares its cycle with that of the op after
it, so it is held until the first cycle without one, at the latest the cycle
after the leaf op. No op reads that level through the crossbar before then,
and no decision comes between.

After a leaf computed ahead at L = 1 and M = 1, the survivors come three
cycles after the select, so the next look-ahead op issues one cycle after
the select instead of two. The decision before the select reaches the read
pointers and the partial sums in time for it.

The look-ahead is skipped in the cases listed in the table below, where the
g issues after the decision as before.

=========================================  ==================================
Case                                       Reason
=========================================  ==================================
g of more than one chunk                   Results do not fit one row of
                                           registers
g at level 2                               Reads the level-1 store
First symbol of a candidate                No decision before it
Next symbol all-frozen with more than one  Its partial sums must reach the
op                                         symbol after it between the
                                           decision and that symbol's first op
=========================================  ==================================

The cycles from the survivors of a symbol to the execute stage of the next
op are listed in the table below.

=====================================  ===========  ===========
Next op                                Look-ahead   Otherwise
=====================================  ===========  ===========
g, then its f                          1, then 2    3, then 4
g at the leaf, first S-COMBS stage     1            3
=====================================  ===========  ===========

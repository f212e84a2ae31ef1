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

The RAMs sit behind three wrappers in ``rtl/common``. ``cfy_ram_1p`` is
written when ``req_i`` and ``we_i`` are high at an edge, and gives the read
data on ``rdata_o`` in the cycle after the edge that takes a read request.
The data is defined in that cycle only. It is in the shipped file list and
linted alone, but no unit instantiates it.
``cfy_ram_1r1w`` is written when ``we_i`` is high at an edge, and gives the
read data in the cycle after the edge at which ``re_i`` is high, the old
data when that edge also writes the address. ``cfy_lane_ram`` is built from
flops, with one write port and ``NREAD`` read ports that give the data at
``raddr_i`` in the same cycle, or with ``REG_READ`` in the cycle after the
edge at which the port's ``re_i`` is high, held until its next read.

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
each in its receive and finish stages. The prepare and receive stages and the
combining reads are placed in ``cfy_llrin_frame``. The finish stage, the
write-back queue, the output queue and the comparison with pending write-backs
are placed in ``cfy_llrin_comb``, below it. Each candidate owns at most one of
the two banks. The prepare stage takes a token while its second place is free.
It requests the body of the candidate's combining buffer, all but its last
four beats, as soon as the place ahead of it has requested the last part of
its read and no overlapping write-back is pending, so the first burst is on
its way before a bank is free. The tail, the last four beats, is requested
once the place holds its bank, so the buffer's last beat never arrives before
its bank can take it. A place whose abort has been seen requests nothing more,
and a request not yet taken is withdrawn. If its body is on its way, the place
takes the remaining body beats as they arrive and drops them, and the second
place may request its own buffer meanwhile, as it may behind a tail. The head
place takes a free bank first, and the second place takes the other one when
the head already has a bank, so a bank freed while the next candidate is still
loading goes to the candidate after it. Reads are requested in list order and
their beats are written into the bank of the place that requested them, or
dropped if that candidate has been aborted. The rate-recovery pipeline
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
read it. Every part that has been requested is taken to its last beat, also
for an aborted candidate, so that no read data is left in the job queue and
the beat count starts from zero for the next buffer.

The stall rule of the LLR stream (Interface, Sections 7.3 and 7.4) is
checked by concurrent assertions in ``cfy_llrin`` on every beat, in the unit
benches and in every top-level test of the RTL. The checks keep their own
count of lane collisions. A beat handed to rate recovery is counted by the
largest number of its LLRs that the sub-block map places on one bank lane,
which is the number of cycles it holds lane issue. The token condition is the
presence of the next candidate's token in the prepare stage, whatever delayed
it. The assertions are listed in the table below.

=========================  ==========================================================
Assertion                  Check
=========================  ==========================================================
``a_stall_in_packet``      A beat of the packet in the receive stage is taken in the
                           cycle it waits, unless rate recovery holds a beat behind
                           one that still has two LLRs or more left on one lane
``a_stall_discard``        A beat that is discarded (before the job marker, after a
                           long packet, or of a candidate that failed its checks) is
                           taken in the cycle it waits
``a_stall_large_n``        From N = 512 up a beat places at most one LLR on each lane
``a_stall_lane_count``     Rate recovery takes no beat before the count allows, which
                           keeps the count in step with the pipeline
``a_stall_first_beat``     When a packet ends while the next candidate has its
                           token, a bank or no need of one, its combining read
                           complete and the finish stage free, that candidate is in
                           the receive stage in the next cycle and its first beat,
                           if waiting, is taken
``a_stall_after_read``     When the last beat of the next candidate's combining read
                           is loaded with no packet open, its bank held and the
                           finish stage free, that candidate is in the receive stage
                           in the next cycle and its first beat, if waiting, is taken
=========================  ==========================================================

The last beat of a combining read is loaded two cycles after it arrives at
the R channel, and the first packet beat is taken in the cycle after, the
third after the read. The read engine's part of that path, and the end of
the reads of aborted candidates, are checked in ``cfy_jobq`` and
``cfy_llrin_frame`` by the assertions listed below.

=========================  ==========================================================
Assertion                  Check
=========================  ==========================================================
``a_comb_tail_taken``      From the tail request of a buffer to its last beat, every
                           beat offered to ``cfy_llrin_frame`` is taken
``a_comb_drained_hold``    Once no beat of the combining port waits in the read
                           engine's RAM, none does while the front end takes every
                           beat offered, so each beat passes in two cycles
``a_comb_drained``         The combining port's own count of the beats between the R
                           channel and its output agrees with the read engine
``a_comb_start_empty``     The first piece of every request, including the next
                           buffer after a dropped body, is issued with no beat of
                           the port in the read engine's RAM
``a_comb_req_aborted``     No part of a read is requested once the abort of its
                           candidate is seen, and only an abort withdraws a request
                           (``a_comb_rd_req_hs``)
``a_comb_tail_aborted``    A tail is requested only by a place that holds its bank
                           and has not been aborted
``a_comb_count_closed``    The front end's beat count of the combining read is zero
                           whenever no place is reading
=========================  ==========================================================

The tokens come from the table stage of ``cfy_jobq`` (``cfy_jobq_tab``, with
its cache in ``cfy_jobq_tcache`` and its frozen-set load in
``cfy_jobq_fload``). The lookup stage checks a candidate and requests its
missing map and frozen set, and hands it on with its last request to one of
three wait registers or to the evaluate stage, which checks the tables in the
cycle both are ready. Five candidates, one in lookup, three waiting and one
in evaluate, can have their reads outstanding together. The candidate list is
read one entry per request, and only the first 48 bytes (three beats) of each
entry are read, so the entries stream through the descriptor port. An entry
can be found in a table cache from the cycle its read is requested, and a
miss never evicts an entry that a later stage still holds. The map cache has
eight entries, of which the wait and evaluate stages hold at most four. The
frozen-set cache has eight, of which those stages and the two frozen-set
loads described below hold at most six, so a victim always exists. The cache
is emptied when the first candidate of a job enters the lookup stage. The
last read of the job ahead can claim an entry in that cycle, so every entry
also keeps the low bit of its job's tag and hits only for the same job.
Candidates enter the lookup stage in list order, so entries of at most two
jobs are in the cache at once, however many jobs are in flight, and one bit
tells them apart.

A candidate's token and its frozen-set load leave the evaluate stage
together. The load waits for a free half of the ``cfy_mask`` table, copies
the staged frozen set into it and sends the table token. A candidate whose
load cannot start yet, because the load ahead still waits for a half or for
its table token to be taken, waits in a pending register, so that its token
is not held back by the decode that frees the half. Otherwise a token would
leave only when the decoder starts the candidate two ahead, and the copy of
a frozen set of 1,024 bits ahead of it (eight cycles) would make it later
than the bank that the same start frees. The token register frees in the
cycle its token is taken, and a token is issued only into a free register,
so a job's first token can follow the last token of the job ahead without
an idle cycle but is never issued while that token is held. The cover
property ``c_token_across_jobs`` counts the first case. In the whole block
it needs a first candidate that fails its entry check, which enters the
evaluate register ready to leave. A candidate that passes spends a cycle
there, so the token ahead would have to wait for the front end's second
place, and that token and the two candidates ahead of it, none of them
decoding yet, then fill the table token register, the frozen-set load and
its pending register.

The descriptor unit (``cfy_jobq_desc``) holds up to eight decode jobs that
have been fetched and are not yet done with their tokens, each in a place
taken in fetch order at its descriptor read. The place keeps the job's slot,
tag, fetched-ahead mark and configuration, and the defaults are captured into
it at the read. Descriptor reads of several jobs are outstanding together.
Their beats return in request order, and each job is checked in the cycle
after its second beat and handed to the completion unit in fetch order.
Lists are requested in place order, once a job has been handed on, and the
next job's list requests follow the last list request of the current job in
the same cycle, so its entries reach the table stage right behind the
current job's last entry and the tokens run across the boundary at the
interval of a list. A job with a descriptor error is passed over by the list
stage. Descriptor and list reads share ID 0, and a small queue records the
kind, list index and place of every read in request order, so that each
entry takes its job's fields from its place. A descriptor or list request
that the read port has not taken is presented again in the next cycle with
the same address and length, whatever the ring enable and TAIL do, and
descriptor reads otherwise go ahead of list reads. The encode ring's
descriptor request (``cfy_jobq_enc``) is held in the same way.

FETCH in both ring units, HEAD in the completion unit and the encode unit,
and TAIL in the register block each take their value ANDed with the ring's
slot mask in every cycle, and HEAD and FETCH are read out through the same
mask. A SIZE write therefore reduces every index modulo the new slot count
by the next cycle, and the descriptor address adds the registered FETCH to
the base without a mask in its path.

A job is done with its tokens when the table stage takes its last candidate,
which reports the place, or, after a descriptor error, when the list stage
passes it. Places are given back in fetch order, so a job that is done out of
order keeps its place until the jobs ahead of it are done, and a new
descriptor read waits for a free place. A job fetched while any place holds a
job that is not done with its tokens is marked as fetched ahead, and the mark
travels with its entries. If such a job is aborted before its first
candidate leaves the evaluate stage, the table stage passes all its
candidates to the result unit (``cfy_jobq_res``) without a token or a table
load, and marks them. When a marked candidate reaches the head of the result
queue between two candidates of the core, the result unit makes its aborted
record itself, so the job's summary and status word follow in ring order as
for any other job. The completion unit queues up to 16 jobs, the eight in
flight and the jobs that are done with their tokens and wait for their
results.

Eight places cover the shortest decode, a candidate of N = 32 at L = 1
(pre-computation for 9 cycles and a decode of about 20 cycles), at a read
latency of 30 cycles. A job held for a place is fetched when the job eight
ahead of it issues its last token, and its reads take about three latencies
and 35 cycles. Its first packet follows the packets of the seven jobs between,
and each packet waits for the bank that the pre-computation of the candidate
two ahead frees, so at least six decodes pass first. With four places the
first packet of the fifth job of a burst queued while the block is idle
waited 14 to 16 cycles for its token at a latency of 30 cycles in the job
queue bench (three seeds), and with eight none did.

The descriptor port of the read engine allows eight bursts in flight and the
table port sixteen, which covers the reads of five candidates. Each port
sizes its next burst from its registered address and beat count in the cycle
it asks for the bus, so a port takes a new request every second cycle and
the bursts of one request are granted in consecutive cycles. A candidate of
N = 128 that reads its own tables moves six beats over the read data channel
(three of its list entry, two of its map and one of its frozen set), and the
descriptor adds two beats per job, so up to a read latency of 12 cycles the
channel rather than the latency sets its token interval.

The combining port has a region of 32 beats in the shared read buffer (Timing,
Section 4.5) and tracks four bursts, and ``cfy_jobq`` requests a buffer in
pieces of four beats, so at most 16 beats are in flight. A burst's tracker
entry is freed one cycle after its last beat and the next piece is granted in
the cycle after that, so the port delivers 16 beats every L + 6 cycles at a
read latency of L cycles, which is one beat per cycle up to 10 cycles and 0.89
at 12. The front end requests a buffer as a body and a tail (Section 3), and
``cfy_jobq_comb`` starts a request, body or tail, only when no beat of the
port waits in the engine's RAM. It counts the beats between the R channel and
the port's output itself, and takes the RAM as empty when they are at most the
beat in the engine's R register and one beat in its output stage. The tail's
request comes with the bank held, so from then on every beat passes the RAM by
into the output stage and reaches the bank two cycles after the R channel. A
combining read request is taken once the read ahead has requested its last
piece, whatever write-backs are pending, and ``cfy_jobq_comb`` then holds its
first piece until every write-back that was pending when it was taken and
overlaps it has its response. Its ready therefore does not depend on the
compare of its address with the pending ranges.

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
``slot_of_pos`` is sampled in the cycle of ``cost_valid``. The valid flags
depend only on the symbol size and the frozen bits, and are the same for
every position. ``cfy_lpn`` drops the inactive positions itself, from its
own list state, so ``pos_active`` does not enter screening. The symbol size,
code size and table half that screening and the look-ups read are
registered in ``cfy_mask`` every cycle, so the select of ``cfy_seq`` at
candidate start does not reach them.

4.6 Pruning
-----------

``cfy_lpn`` accepts one input per cycle, keeps inputs in order, and makes
each input see the PMs left by every earlier input. An input comes either
from screening (``scr_valid``) or from ``cfy_node`` as a fast-node step
(``node_valid``). The two arrive in one cycle only as a node update ahead
of the costs of a decided symbol of two or four bits. After an input
with an information bit or a node decision, the next input may arrive from
the cycle in which its survivors are released. For each input it pulses
``surv_valid`` with ``surv[position]`` (active, source position,
hypothesis), the ``sym_info_t``, the new ``pm[position]``, the new
``offset`` and the new ``pos_active``. An all-frozen symbol and a node
update give ``surv[i] = {active_i, i, 0}``. ``pm``, ``offset`` and
``pos_active`` hold their values between pulses.

The node step inputs are listed in the table below, by list position.

=====================  =====================  ===============================================
Port                   Type                   Use
=====================  =====================  ===============================================
``node_valid_i``       ``logic``              Step valid, with ``scr_valid_i`` only as an update
``node_info_i``        ``sym_info_t``         ``node`` set, passed through to ``surv_info_o``
``node_upd_cost_i``    ``pm_t [LMAX]``        Update cost, with ``all_frozen`` set
``node_cost_i``        ``cost_t [LMAX][2]``   Costs of the values 0 and 1 of a decision
=====================  =====================  ===============================================

A node update adds its cost of up to 4,095 to each active PM in the 13-bit
pruning sum, which reaches at most 8,190, and is then normalized as an
all-frozen symbol. A node decision is pruned as a symbol of one bit whose
two hypotheses are valid on every active position, at every M. Its first
stage keeps min(q, 2) of them and its second stage is the network of the
list size.

The list size, q and the symbol size are registered in ``cfy_lpn`` at
candidate start. The first stage ranks the hypotheses of every position
without its active flag, and drops the keys of an inactive position where
they are formed, from the list state register. The two-cycle ranking forms
its keys in the cycle after the costs, when a release in the cycle of the
costs has been registered, and with the PMs of a node update that came with
the costs and is released in that cycle. A symbol of one bit or a node decision is keyed
in its own cycle only when no release shares it.

Normalization runs in the release cycle, beside the survivors, and its
result is registered for the next input. For an all-frozen symbol or a node
update the sums and the position of the least sum among the positions that
will be active are registered in the cycle of the costs, so the release
cycle starts from registers and only subtracts and selects.
The offset is added in a low part of 13 bits, and its high part chooses
between its registered value and that value plus one, which is registered
beside it. The latency from ``cost_valid`` or ``node_valid`` to
``surv_valid`` is given in the table below.

=========================================  ================  ================
Input                                      M = 2 or 4        M = 1
=========================================  ================  ================
All-frozen symbol or node update           1                 1
Information bit, L = 1 / 2 / 4 / 8         2 / 3 / 5 / 8     1 / 2 / 4 / 7
Node decision, L = 1 / 2 / 4 / 8           1 / 2 / 4 / 7     1 / 2 / 4 / 7
=========================================  ================  ================

At M = 1 the two hypotheses of a position are ordered by one compare, and
the keys are formed in the cycle of the costs with the PMs of an all-frozen
symbol or node update released in that cycle. A node decision is ranked in
the same way at every M, by its own compare and adders beside those of the
symbol. A symbol of one bit or a node decision that arrives in the release
cycle of a symbol with an information bit or of a node decision takes the
latency of a wider symbol (2, 3, 5 or 8), because those PMs are registered
only at the end of that cycle. The symbol then takes the two-cycle ranking,
and the decision is held for one cycle and ranked from the registered PMs,
with the same survivors as in a later cycle. The decode core never sends a
symbol that early. ``cfy_node`` sends the step after a decision no earlier
than the cycle after that decision's survivors, and the step after an update
in the update's release cycle (Section 6.4), so every split of a node takes
the latency of the M = 1 column.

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
``apply_active``. ``cfy_ptr`` registers the decision by list position in
cycle t, which is the only cycle that can hold the survivor logic. In cycle
t+1 each position's source is first turned into a slot, with the owner
registers as the selects, and the position fields then reach each slot
through a one-hot copy of ``pos_of_slot`` that loads nothing else. That
keeps the buffer tree of the slot table off these outputs.

An all-frozen symbol's partial sums are updated from ``frozen_valid``,
which ``cfy_seq`` pulses with the symbol index one cycle before the
symbol's leaf op, or for a one-op symbol with the previous leaf op, with
the decision before it or with the look-ahead select, and a look-up
requested from the cycle after that pulse sees them. ``cfy_path``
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

4.9 Fast nodes in the scheduler
-------------------------------

``cfy_mask`` classes every aligned node of 2 to 512 positions of each
frozen-set half. The classes of nodes up to 128 positions are computed from
each table row as it is written and kept in flops, 2 × 1,016 entries of 3
bits. Those of 256 and 512 positions are formed at each look-up from the
stored classes of their rows, so classing costs no decode cycle. A node is rate-0 or rate-1 when both
of its halves are, REP when its left half is rate-0 and its right half REP,
and SPC when its left half is SPC and its right half rate-1. A node of two
positions whose first position alone is frozen is classed REP.

A symbol look-up in cycle t returns, in cycle t+1 beside the frozen bits,
one bit per level in ``sym_node_fast`` and the class of each level in
``sym_node_class``. Bit ℓ is set when the node of level ℓ starts at the
symbol's first position, its class is enabled in ``core_cfg.fast`` and it
fits (Specification, Section 4.9). The fit of every node size is decoded
from the configuration into registers after candidate start. With every
kind off no bit is set, and the scheduler issues exactly the ops it issues
without fast nodes.

The scheduler stops the walk of a symbol at the shallowest level whose bit
is set. It issues the ops down to that level only, and the op that computes
the node carries the capture: ``cfy_node`` takes each chunk from the PU
output register three cycles after the chunk's issue. A node of level 1 is
read from the level-1 store by a pass op (``op_pass``), which has the lane
layout of a level-2 op, passes operand a to the PU output register and
writes nothing. The walk resumes at the first symbol after the node. The
lanes of each slot that hold a chunk of the node are given in the table
below, where W is the lane count of a slot and ν = log2 Nv.

===============================  ==========  ===========  ================
Op that computes the node        ``elem``    ``lane_lo``  ``width_log2``
===============================  ==========  ===========  ================
LL level, chunk c                c·W         0            min(ν, log2 W)
Level 2 or pass, W ≤ 32          c·W         0            min(ν, log2 W)
Level 2 or pass, W > 32          32·c        32·(c mod    min(ν, 5)
                                             W/32)
===============================  ==========  ===========  ================

``node_start`` is pulsed with the first capture, by which time the decision
before the node has reached the slot table. ``node_kind``, ``node_level``,
``node_size_log2``, ``node_base`` and ``node_last`` travel with the node's
chunks through the three capture stages and are valid with ``node_start``,
because the walk may have moved on by then. The scheduler then holds ops as
listed in the table below.

=================================  ===========================  ===========================
Input                              Held until it is seen        Ops held
=================================  ===========================  ===========================
``surv_valid`` with ``node_end``   Last step released           Load of the next symbol and
                                                                its first op
``node_done``                      Staging register written     First op after the node,
                                                                when a short-path node was
                                                                open at the node's end
``node_busy`` low                  Staging register drained     After a long drain, every
                                                                leaf op and every op that
                                                                computes a short-path
                                                                rate-0 node, from the cycle
                                                                after the last survivors
=================================  ===========================  ===========================

The first op after the node issues in the cycle after the last survivors,
as after a walked decision, and its partial-sum look-up selects its lanes
in the next cycle. That is the first cycle of the staging register and the
cycle of ``node_done``, in which ``cfy_path`` writes the node's partial
sums. ``cfy_psum`` applies a node write of the select cycle to the selected
lanes by the rule of the registers, so the look-up sees the node's codeword
one cycle before the registers hold it. The node write reaches ``cfy_psum``
on ports of its own beside the update, so the look-up takes the node's
block and codeword from the staging register, and the write strobe, which
is gated by the candidate start, only picks the stored or the updated lanes.
The scheduler checks that ``node_done`` follows the cycle of that first op
(``a_psum_bypass``) and that ``node_psum_done`` follows ``node_done``. When
a short-path node is open at the node's end, the walk waits for
``node_done`` as before. A node of the long path may be captured while the
staging register of the node before drains, and ``cfy_node`` holds its
steps until the register has been taken.

No survivors may reach ``cfy_path`` and ``cfy_crc`` before both have taken
the staging register. The survivors of a leaf op come at least four cycles
after its issue, and the first op after a node is never a leaf, so the
first leaf op issues with ``node_done`` at the earliest. The update of a
short-path node comes back eight cycles after its last op, which issues one
cycle before ``node_done`` at the earliest. Both units take the register
within four cycles of ``node_done``, that cycle included (Section 4.10),
except after a long drain: a rate-1 or SPC node of 32 symbols or more,
whose entries can fill five rows, or of 128 positions, whose bits take
eight CRC chunks. Only after such a node do leaf ops and short-path nodes
wait for ``node_busy`` to fall, from the cycle after the last survivors.

A rate-0 node that does not end the codeword takes the short path. It has
no information bit, so it needs no staging register, and the walk goes on
in the cycle after its last op, as after an all-frozen symbol. In that
cycle ``frozen_valid`` is pulsed for the node's first symbol. By the rule
of ``cfy_psum`` a block of zeros at the node's base clears every level that
the node clears, and the levels inside the node that it clears as well are
written again before they are read. The node's ops write no LL row, because
the g after the node may write the same row in the next cycle and nothing
reads the node's level before then. The walk goes on one cycle later in two
cases: when the node's last op issues with a look-ahead select, whose
decision takes the partial-sum update of the next cycle, and when that op
issues in the first cycle of the node's symbol, before the look-up of the
symbol after the node has returned.

The update of a short-path node reaches ``cfy_lpn`` seven cycles after the
node's last op. The costs of a leaf op reach it three cycles after the
issue, four at M = 4. At M = 1, and for an all-frozen symbol, they must
come after the update, so such a leaf op issues no earlier than five cycles
after the node's last op (four at M = 4). The costs of a decided symbol of
two or four bits may come with the update, so its leaf op issues one cycle
earlier. ``cfy_lpn`` then releases the update in the next cycle, which is
the cycle in which the symbol's ranks are placed, and the first ranking
stage adds the PMs of that release. A symbol of one bit is ranked in the
cycle of its costs and cannot take the update of the same cycle. A
short-path node stays open from its last op
until the survivors of its update, and a node of the long path until
``node_done``. Updates come back in order, and a short-path node that is
open is older than any node of the long path.

The cycles that a node adds to the op stream, from the cycle after its last
op to the first op after it, held leaf ops included, are listed in the table
below for nodes that are not held by the staging register of the node
before. They were measured by the ``nodes`` target of
``dv/unit/core/core_int.mk`` (``FAST=1``) with seeds 1 and 2
(``COUNT=60``), over every node that does not end the codeword, on commit
acec142. A rate-1 node takes min(L - 1, Nv) splits and an SPC node
min(L, Nv) - 1.

=======  ==========  ==========  ==========  ==========
Class    L = 1       L = 2       L = 4       L = 8
=======  ==========  ==========  ==========  ==========
Rate-0   0 to 2      0 to 2      0 to 2      0 to 2
REP      8 to 9      9 to 10     11          14 to 15
Rate-1   6 to 12     8 to 9      20 to 22    61
SPC      7 to 9      10 to 11    22          63
=======  ==========  ==========  ==========  ==========

A rate-0 node adds cycles only where a leaf op waits for its update. For
the other classes the figure is the node's path through the capture, sums
and pruning, listed by step in Specification, Section 7, followed by one
cycle from the last survivors to the first op. The larger figures of a
range are nodes whose first op waited a cycle more, because a short-path
node was open at the node's end or because that op ends an all-frozen
symbol.

The op that computes a node never runs as a look-ahead op, and the first op
after a node issues without one, because no decision comes before it. When
a node ends the codeword, the candidate is decoded once ``node_done`` has
come and ``node_busy`` has fallen. A stopped candidate ends only after every
node whose last op has issued has come back from pruning and the staging
register has drained. A node stopped during its capture never completes and
is cleared by the next ``cand_start``. Survivors of node steps
(``sym_info.node``) are not counted among the symbols awaited by
``cfy_seq``.

4.10 Fast-node steps and node end
---------------------------------

A fast node (Specification, Section 4.9) reaches ``cfy_path`` and
``cfy_crc`` twice: as node steps, which come through pruning like symbols,
and once at its end as the staging register of ``cfy_node``. A short-path
rate-0 node (Section 4.9) comes only as its update, and its partial sums
come from the frozen pulse of its first symbol.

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
record. ``cfy_node`` writes the staging register in the cycle after the
last survivors, and the sums are written in the first cycle of
``stage_valid``, where no decision can be applied, so the write is never
delayed. A look-up requested in that cycle sees the sums, and so does one
requested in the cycle before, whose lanes ``cfy_psum`` selects beside the
write (Section 4.9). ``node_psum_done`` is asserted in the cycle after the
write.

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
and pulse, and ``cand_start`` clears a take in progress. No survivors come
while the staging register is held (``a_no_survivors_beside_node`` in both
units), because the scheduler holds leaf ops and ``cfy_node`` holds the
steps of the next node until it has been taken.

4.11 Cycles of fast nodes in the parameter sweep
------------------------------------------------

On commit e75dc3d the parameter sweep with every fast-node kind missed the
per-unit budget of Specification, Section 7, in 33 of its 72
configurations. The three configurations with the worst margin and the
candidate that sets each margin are listed in the table below. They were
measured by ``make accept-sweep-fast`` (seed 1) with ``+dump_jobs=`` added
to ``ACCEPT_SWEEP_FAST``, which writes the decoder inputs of every measured
candidate. Those candidates were decoded again by ``make -f
dv/unit/core/core_int.mk account FAST=1 CASES=`` with the dump of the three
configurations.

=======================  ==========  ==========  ==========
Configuration            N = 1,024   N = 1,024   N = 1,024
                         L = 4       L = 1       L = 8
                         M = 1       M = 1       M = 1
=======================  ==========  ==========  ==========
Sweep job                776         704         334
K                        614         413         875
Nodes / walked symbols   118 / 2     113 / 0     101 / 42
Budget (cycles)          2,046       842         4,846
Measured (cycles)        2,522       1,278       5,259
Excess (cycles)          476         436         413
=======================  ==========  ==========  ==========

The account divides the decode into segments, one for every walked symbol
and every node, in walk order. A segment runs from its first op that needs
the decisions before it to that op of the next segment, or to candidate
end. An op issued ahead of a decision is not counted, and a look-ahead
select is. Each segment is set against its share of the sweep's budget,
which is the chunks of its ops and the steps of its symbol or node. The
cycles of a node are split into phases: its ops, the capture (from the
issue of its last chunk to the capture), the sums (to its first one-bit
decision, an update ahead of it included), the decisions (to its last
survivors) and the node end (from the cycle after the last survivors to the
next op). The sums are allowed 2 cycles for REP and 4 for rate-1 and SPC,
every decision its one-bit pruning, and the capture and the node end
nothing. Cycles in which a ready node step waits for the staging register
of the node before, and held op slots by cause, are counted apart. The head
(PCMS start to the first op, budget N/32 + 8) and the tail (candidate end
to the last result beat, budget 100) complete the share of the decode core.
The bench models PCMS, so its head is not that of ``cfy_top``. The front end
from the last LLR to PCMS start and the result write to its AW accept are
taken as the difference between the sweep and the bench.

The cycles over budget of each candidate are listed by cause in the table
below, on commit 095166b, where the sums and the first search started one
cycle after the capture, and on commit e75dc3d. For every one of the 37
measured candidates of the three configurations the causes add up to the
sweep's excess exactly, with 8 to 12 cycles outside the decode core. The
candidates are the same in both runs, because the sweep draws them from the
seed and the job index alone.

================================================  =======  =======  =======  =======  =======  =======
Cause                                             Job 776           Job 704           Job 334
------------------------------------------------  ----------------  ----------------  ----------------
                                                  095166b  e75dc3d  095166b  e75dc3d  095166b  e75dc3d
================================================  =======  =======  =======  =======  =======  =======
Capture, last chunk issue to the capture          +342     +342     +339     +339     +300     +300
Sums, capture to the first decision               +158     +44      +178     +61      +65      −35
Steps held by the staging register before         +1       +2       +1       +2       0        0
One-bit decisions                                 0        0        0        0        0        0
Node end, first op after the node                 0        0        0        0        0        0
End of the last node, to candidate end            +10      +10      +14      +14      +8       +8
Leaf ops held by a rate-0 update                  +3       +3       0        0        +3       +3
Leaf ops held by a staging drain                  0        0        0        0        0        0
Ops and walked symbols                            0        0        0        0        −4       −4
Head, PCMS start to the first op                  −1       −1       −1       −1       −1       −1
Tail, candidate end to the last result beat       +64      +64      +13      +13      +132     +132
Outside the decode core                           +12      +12      +8       +8       +10      +10
Total                                             +589     +476     +552     +436     +513     +413
================================================  =======  =======  =======  =======  =======  =======

Every node of the long path that is not held by the node before takes the
same excess at every size, listed by class in the table below for commit
e75dc3d. The capture comes three cycles after the issue of its chunk, when
the PU output register holds it, and no row of the budget covers it. The
sums and the first least-reliable search start in that cycle (Section 6.2
and Section 6.3), so the first step leaves in the third cycle after the
capture. A REP node's decision leaves in the fourth, against the 2 cycles
of its sums, one of them on the update. An SPC node's first split leaves
in the fifth, behind the second search, and a rate-1 node's first split in
the third. The one update of a rate-1 node without a split (L = 1) leaves
in the second. The first op after a node issues in the cycle after the
last survivors, as after a walked symbol, and the decisions take exactly
their one-bit prunings.

=============  =======  =====  ========  =====
Class          Capture  Sums   Node end  Total
=============  =======  =====  ========  =====
REP            +3       +1     0         +4
SPC            +3       0      0         +3
Rate-1, L = 1  +3       −1     0         +2
Rate-1, L > 1  +3       −2     0         +1
=============  =======  =====  ========  =====

In the three candidates 100 to 114 nodes of the long path, the last node
included, take the capture figure, which adds 300 to 342 cycles a
candidate. The capture is the issue, operand, execute and write
stages of the op (Section 5.2), and taking the chunk ahead of the PU output
register would place the node's lane mask and magnitude behind the PU
adders in the execute stage. Short-path rate-0 nodes took their budget, and
their updates held leaf ops for 3 cycles in each of jobs 776 and 334. A
node whose first step is ready while the staging register of the node
before is still held waits for it, 2 cycles in each of jobs 776 and 704.
The last node adds 8 to 14 cycles from its last survivors to candidate end,
while the staging register drains. The tail at M = 1 is not a fast-node
figure: the traceback reads one row per 8 information symbols, so it takes
113, 164 and 232 cycles for 413, 614 and 875 information bits against the
100 of the budget.

The whole sweep (seed 1) missed the budget in 41 configurations, worst by
589 cycles (job 776), on commit 095166b, and misses in 33, worst by 476
cycles (job 776), on commit e75dc3d. With every kind no configuration is
slower than with every kind off on either commit, and no check differs from
the model. Commit acec142 sent the short-path update one cycle earlier and
missed in 33 configurations, worst by 475 cycles, but in the core smoke
bench, which takes a staging register up to one cycle later than the units
do, that update was sent while the staging register was still held.
With the fit rule of Specification, Section 4.9 added (commit 921425c),
the sweep misses in 26 configurations, worst by 436 cycles (job 704), and
in 24 at seed 2, worst by 468 cycles, with none slower at either seed.
Commit 256cc04, which measures every first candidate, gives the same
figures at seed 1.

5. Processing units and LL memory
=================================

5.1 Processing unit
-------------------

Each of the 128 PUs (``cfy_pu``) has four 9-bit adders, whose use in each
mode is given in the table below. An f compares the magnitudes through a − b
when the signs agree and a + b when they differ, then takes the operand of
smaller magnitude and applies the other operand's sign. Equal magnitudes
give the same result from either operand, so the sign of the compare alone
decides, without a zero test. The negated sum of a g gives the magnitude of
a leaf message for the bit costs. It is formed as ~a + ~b + 2 rather than
from −a, so in neither mode does an adder output feed another adder, and no
fifth adder is needed. Only lanes 0 to 3 of each group
of 16 can hold a leaf message, so the other lanes leave that adder free in g.

=====  ========================  ============================  ==================
Adder  f                         g                             S-COMBS
=====  ========================  ============================  ==================
0      −a                        −a, not used                  cost sum 0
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

The source of each operand after the operand register (the register, the
PU output register, or the PU output register shifted by a fold of 2^f
lanes) is decided in the operand cycle and registered one-hot, so that the
select ahead of the PUs is one AND-OR level on registers.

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

S-COMBS runs in two stages. The lanes are counted in groups of 16 (the slot
width at L = 8), and group s serves slot s at every L. Leaf messages sit in
the first M lanes of a slot.

The first stage forms the pair costs of messages 0 and 1 and of messages 2
and 3 in the leaf op's own cycle, on adders beside the PUs. The bit cost of
a message is its magnitude where the bit differs from the hard decision, and
zero otherwise. The four costs of a pair are therefore zero, either
magnitude or the sum of both, so each pair takes one adder and the hard
decisions choose among the four values. No PU lane takes part, so no path
runs from a leaf message into a PU output register. A path at or beyond L
has no slot and its costs are never screened, so it reads the leaf lanes of
its own group instead of copying a lower path. That keeps every leaf lane to
a few loads. A leaf op computed ahead (Section 5.5) takes its bit costs from
the selected messages, and its first stage runs in the select cycle.

The pair costs are registered after the leaf op. At M = 2 they are the
symbol costs. At M = 4 the second stage runs on the PU adders in the next
cycle, on the lanes listed in the table below.

==========  ==============  =====================================================
Lanes       Cycle           Work
==========  ==============  =====================================================
6           Next cycle      All-zero cost of an all-frozen symbol at M = 4, on
                            the adder that the current f or g leaves free
8 to 11     Next cycle      The 16 symbol costs at M = 4, four per lane
==========  ==============  =====================================================

The second stage is registered in ``cfy_mpu`` as well, so that the shared
adders and the slot select of ``cfy_mask`` do not share a cycle with the
first ranking stage of ``cfy_lpn``. This costs one cycle per decided symbol
at M = 4. No op is in the PUs in the second-stage cycle after a decided
symbol, because the next op waits for the decision and the look-ahead op of
the next symbol issues two cycles after the leaf at the earliest. After an
all-frozen symbol the next ops issue at once, so its one sum uses a free
adder instead. The pair registers lie between the stages, so no path runs
from a leaf message through both stages to ``cost_o``.

At M = 1 no stage runs, because a cost is the message magnitude or zero.
The sign and magnitude of each path's message are registered after the leaf
op, selected by list size ahead of the register, so that neither a negate
nor the lane select lies between the register and the ranking.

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

The decision ports are the late inputs of cycle t+1, so the select is
ordered to take them last. Every source lane forms, from registers only,
its value for x = 0 and for x = 1 and, on the lanes that can hold a leaf
message, both magnitudes. A lane picks its source column from
``apply_source`` of its slot for each list size, ANDed with a one-hot
register of the list size, and then picks between the two values by its
x bit. Between the decision ports and the PU output register there is no
adder, and between them and the pair registers only the pair sums.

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
g that computes a fast node                The capture needs the op itself
=========================================  ==================================

The cycles from the survivors of a symbol to the execute stage of the next
op are listed in the table below.

=====================================  ===========  ===========
Next op                                Look-ahead   Otherwise
=====================================  ===========  ===========
g, then its f                          1, then 2    3, then 4
g at the leaf, first S-COMBS stage     1            3
=====================================  ===========  ===========

6. Fast-node datapath
=====================

``cfy_node`` decodes a fast node (Specification, Section 4.9) inside the list.
It takes the node's messages from the PU output register, forms the costs of
every step and sends them to ``cfy_lpn`` by list position, follows the
survivors of each step, and at node end writes the staging register that
``cfy_path`` and ``cfy_crc`` read. The segmented sums are placed in
``cfy_node_sum``, the least-reliable search in ``cfy_node_search`` and the
staging register in ``cfy_node_stage``. Every array is in flops, and
``cand_start`` returns the control state to idle.

6.1 Capture
-----------

In a capture cycle, lanes lo to lo + 2^w - 1 of every slot slice (W = 128/L
lanes) of the PU output register hold consecutive elements of the node,
where lo is ``cap_lane_lo`` and w is ``cap_width_log2``. The magnitudes and
hard decisions of those lanes are formed in that cycle, with every other
lane at zero, so that no later stage needs the lane mask. They feed the
first stage of the sums and the first least-reliable search directly, and
they are registered for the later searches. The hard decisions are also
registered shifted down by lo, which places element e of slot s in bit
s·W + e. The data stays in slot order, and ``slot_of_pos`` and
``pos_active`` are sampled at ``node_start``. A rate-1 or SPC node must arrive in one capture
with ``cap_elem`` = 0, and a rate-0 or REP node may take any number of
chunks, which together hold exactly its Nv elements.

6.2 Sums
--------

``cfy_node_sum`` forms C0 = Σ h·m, C1 = Σ (1 - h)·m and the parity of h for
every slot in two registered stages. The first sums each group of 16 lanes
in the capture cycle, and the second adds the groups of a slot (16, 32, 64
or 128 lanes by L) into a 16-bit sum that accumulates over the chunks,
loaded by the node's first chunk. The sums are kept whole and saturated
at 4,095 where they are used, which gives the value of the specification
because every term is non-negative. A node of N/2 positions sums to at most
65,024, so the sums never wrap.

The sum registers hold the sums of a node's last chunk two cycles after its
capture. The logic in series in each stage is listed in the table below,
from the register at its start.

=======  ====================================  ===============================
Stage    Start                                 Logic in series
=======  ====================================  ===============================
First    PU output register (``cfy_mpu``)      Lane mask (AND), magnitude
                                               (negation and 2:1 mux), C0/C1
                                               select (2:1 mux), four adders
                                               of 8 to 11 bits
Second   Group sum register                    Three adders of 12 to 14 bits,
                                               segment select by L (4:1 mux),
                                               one 16-bit accumulating adder
=======  ====================================  ===============================

6.3 Least-reliable search
-------------------------

``cfy_node_search`` finds the positions of a rate-1 or SPC node in ascending
order of (m_i, i), one per search of two cycles. The first cycle takes the
least magnitude of each group of 16 lanes, the lower lane winning a tie,
and the second takes the least group of each slot and converts the lane
into an element index. The first search takes its groups in the capture
cycle, through a tree of its own (lane mask, magnitude, then four compares
of 7 bits, each with a 2:1 mux, and a 2:1 mux into the group register), so
the first position is held two cycles after the capture. Each later search
takes the registered magnitudes and first removes the lane that the search
before it found. The first position is held on its own for the SPC costs,
and the positions of the splits go through a queue of two entries, which
hold the split in flight and the one after it. A search starts only while
the queue has room.

6.4 Steps
---------

Steps follow Specification, Section 4.9.1, in the order listed in the table
below. A rate-1 node without a split (L = 1) sends one all-frozen update of
cost 0, which changes no PM but gives the node a last step that carries
``node_end`` and ``last``.

=========  =======================================  ===========================
Class      Steps                                    Least-reliable positions
=========  =======================================  ===========================
Rate-0     Update with C0                           none
REP        Update with min(C0, C1), then decision   none
Rate-1     T splits, or one update of cost 0        T
SPC        Update with γ·m_(i_1), then T splits     T + 1
=========  =======================================  ===========================

Each list position records the node-start position it descends from, the
slot of that position (where its sums and positions are kept), whether
x at i_1 differs from h (SPC) and its REP decision. The codewords of the L
positions are kept in one register of 128 bits, with element e of position
p in bit p·W + e. A split forks these fields and codewords by the survivors'
sources and applies the split's flips in the release cycle.

The first step is formed from the registered state two cycles after the
last capture and leaves from the step register in the third. The one update
of a rate-1 node without a split needs only the registered hard decisions,
so it is formed one cycle after the capture. An update keeps every position
in place, so the step after it is formed in the next cycle and leaves right
behind it, before the update's survivors. The first split of an SPC node
waits for the second search and is formed four cycles after the capture. A
node captured right behind a short-path node forms its first step only once
that node's update has left (Section 6.6), up to two cycles later. While a
split is in flight, the costs of the next split are prepared for every
source position and decision and registered, and in the release cycle each
new position selects its cost by its survivor's source and hypothesis. When
the next position was not found in time, the step is formed from the
updated state one cycle later. A step after a decision therefore leaves one
or two cycles after its survivors, never in the same cycle. The costs of
inactive positions are sent as 0.

A node may be captured while the staging register of the node before is
still held. Its steps then wait until both units have taken that register,
so that no survivors reach ``cfy_path`` or ``cfy_crc`` before they do.
Node survivors come back in the order of the steps, and each goes to the
oldest step in flight: the updates of short-path nodes (Section 6.6), the
node's own update, then its decision.

6.5 Node end
------------

The staging register is written in the cycle after the last step's
survivors, and ``node_done`` pulses in the next cycle, as ``stage_valid``
rises. The u bits are
formed by the butterfly u = x·F^{⊗ν} within each position's W bits, where
the bits beyond the node are zero. A REP node records its decision v in bit
0 of x and u, and a rate-0 node, which then ends the codeword, records
zeros. ``node_busy`` equals
``stage_valid`` and falls in the cycle after both ``stage_path_taken`` and
``stage_crc_taken`` have been seen, which can arrive in either order or
together.

With the pruning latencies of Section 4.6 (1 for an update, and 1, 2, 4
or 7 for a one-bit decision at L = 1, 2, 4 or 8), a node whose first step
is not held by the staging register of the node before takes the cycles
listed in the table below from the last capture to ``node_done``, for a
node that takes every split, as measured by ``unit_node_lpn_latency`` on
commit e75dc3d.

=======  =======  =======  =======  =======
Class    L = 1    L = 2    L = 4    L = 8
=======  =======  =======  =======  =======
Rate-0   6        6        6        6
REP      7        8        10       13
Rate-1   5        7        19       60
SPC      6        9        21       62
=======  =======  =======  =======  =======

These rate-0 figures are those of a node that ends the codeword. Any other
rate-0 node takes the short path of Section 6.6, whose survivors come five
cycles after its last capture.

6.6 Short path
--------------

A rate-0 node that does not end the codeword (``node_kind`` rate-0 and
``node_last`` low at ``node_start``) leaves the step sequencer and the
staging register alone. Its chunks pass the capture and sum stages like
those of any node, but they mark no sums ready. Two cycles after its last
capture, the one cycle in which the sums hold its chunks, its update is
formed from them and from the positions and slots registered at its start.
It is held in a register of its own for one cycle and leaves from the step
register four cycles after the capture, the latency that the leaf-op hold of
the scheduler and the staging register take-up of Section 4.9 count on. The
steps of a node captured behind it wait until the update has left, so that
updates leave in walk order. No decision comes between its start and its
update, so a node captured behind it registers the same positions and
slots. The first chunk of every node loads the sums
instead of adding to them, so that the next node can be captured in the
cycle after the last chunk of a short-path node. Up to two short-path
updates can be in flight. A short-path node pulses no ``node_done`` and
writes no staging register.


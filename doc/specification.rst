.. ===========================================================================
.. specification.rst : algorithm, arithmetic and budgets of the codec
.. ===========================================================================

=======================================
Comfrey-SCL Functional Specification
=======================================

1. Design
=========

Comfrey-SCL decodes CRC-concatenated polar codes with a max-log M-bit
symbol-decision successive-cancellation list decoder, and encodes them with a
matching transmit encoder. The algorithm follows "Symbol-Decision Successive
Cancellation List Decoder for Polar Codes" (Xiong, Lin and Yan), Sections III
and V, with the arithmetic fixed below. Every rule in this document is exact,
and the reference model follows it bit for bit.

The sizes supported are listed in the table below.

========================  ====================================
Quantity                  Range
========================  ====================================
Code length N             32, 64, 128, 256, 512, 1,024
Information length K      CRC length + 1 to N
Received length E         1 to 8,192
List size L               1, 2, 4, 8
Symbol size M             1, 2, 4
First-stage survivors q   1 to 2^M
CRC length c              0 to 32
Identifier                16 bits
========================  ====================================

2. Notation
===========

The code length is N = 2^n and the symbol size is M = 2^m. The codeword is
x = u·F^{⊗n} over GF(2) in natural order, with F = [[1, 0], [1, 1]]. The
frozen-set table gives one bit per index i of u, and a set bit marks u_i as
frozen to zero. Symbol s (0 ≤ s < N/M) holds u_{sM} to u_{sM+M-1}, and bit j of
a hypothesis value h is u_{sM+j}.

The decoding tree has level 0 at the root (N messages) and level ℓ nodes of
N/2^ℓ messages. The leaves of the symbol decoder are the nodes of level n-m, of
M messages each. A node whose messages are p[0..2S) has a left child with
messages f(p[i], p[i+S]) and a right child with messages g(p[i], p[i+S], β[i]),
where β is the partial-sum vector of the left child, that is the left child's
decided u bits times F^{⊗log2 S}.

3. Front end arithmetic
=======================

3.1 Input saturation
--------------------

Each 8-bit input LLR is clamped to [-31, 31] to give the 6-bit channel LLR. A
positive LLR favours bit 0.

3.2 Rate recovery
-----------------

The sub-block map is a permutation order[0..32) of the 32 equal sub-blocks of
the codeword, B = N/32 positions each. Circular-buffer index k maps to codeword
position order[⌊k/B⌋]·B + (k mod B). Received LLR e (0 ≤ e < E) lands at the
circular-buffer index given in the following table.

==========  ==================  ====================================
Mode        Condition           Index k of received LLR e
==========  ==================  ====================================
Repetition  E ≥ N               e mod N
Puncture    E ≤ N               e + N - E
Shorten     E ≤ N               e
==========  ==================  ====================================

Each codeword position holds a 10-bit accumulator in [-511, 511]. It starts
at zero, or at the stored combining value (Section 3.4). Every received LLR,
clamped as in Section 3.1, is added to its position in order of increasing
e, and each addition saturates to [-511, 511].

3.3 Shift to the channel width
------------------------------

Each candidate carries a shift s of 0 to 3. The channel LLR of a position is
y = clamp((acc + r) >>> s, -31, 31), where r = 2^(s-1) for s > 0, r = 0 for
s = 0, and >>> is an arithmetic (floor) shift. Positions that no LLR reaches
read as 0 in puncture mode and as +31 in shorten mode, whatever the
accumulator holds. The +31 fill is right only when the frozen set freezes
every u bit that reaches a shortened position, so that its code bit is zero,
and choosing such a frozen set is left to firmware.

3.4 Soft combining
------------------

A candidate can name a combining buffer of N signed 16-bit entries in
codeword position order. With the read flag, each accumulator starts at the
stored entry clamped to [-511, 511], instead of zero. With the write flag, the
accumulators after the whole reception are written back, sign-extended to 16
bits. A position that no LLR reaches is written back with its accumulator
(the stored value, or zero), not with the fill value of Section 3.3.

The write-back takes place only after a packet of exactly E LLRs, with no
error of the packet or the candidate, and an abort of the job stops it only
before it starts. Once started it always completes, also when the job is
aborted meanwhile, so an abort never leaves a buffer partly written. The
combining flag of the result record is set exactly when the write-back was
made and each of its bursts had an OKAY response, whatever the candidate's
status. A candidate aborted after its write-back started therefore carries
the flag with the aborted status. What firmware can rely on after an abort
is given in Interface, Section 4.4.

3.5 Level-1 pre-computation
---------------------------

The channel LLRs are not kept. For every i in [0, N/2), with a = y_i and
b = y_{i+N/2}, the level-1 store holds f1 = f(a, b) and the two possible right
child values g0 = b + a and g1 = b - a. These fit 7 bits and are never
saturated.

4. Decoder arithmetic
=====================

4.1 Messages
------------

Messages of level 2 and deeper are 8-bit signed values in [-127, 127]. Level-1
values enter as 7-bit values. The two node functions are

- ``f(a, b) = σ·min(|a|, |b|)``, where σ = -1 when exactly one of a and b is
  negative and σ = +1 otherwise,
- g(a, b, β) = sat(b + a) when β = 0 and sat(b - a) when β = 1, where sat
  clamps to [-127, 127].

4.2 Symbol costs
----------------

At a leaf with messages λ_0 to λ_{M-1}, the hard decision of λ is 1 when
λ < 0. For hypothesis h, let x = u·F^{⊗m} with u_j = bit j of h. The cost of h is

   ``cost(h) = Σ_k |λ_k| · [x_k ≠ hard(λ_k)]``

which lies in [0, 508] and is held in 9 bits. The hardware builds it with the
recursive channel combination cost(u_a, u_b) = C_left(u_a ⊕ u_b) + C_right(u_b)
on the processing-unit adders. The result equals the direct sum, so the rule
above is the definition.

4.3 Mask bits and screening
---------------------------

Hypothesis h is valid when u_j = 0 for every frozen j of the symbol. A
hypothesis of an inactive list position is invalid. A symbol whose M bits are
all frozen is bypassed (Section 4.5).

4.4 Pruning
-----------

List positions 0 to A-1 are active, and each holds a path metric PM in
[0, 4095]. At the first symbol only position 0 is active, with PM 0. The
normalization offset starts at 0.

For a symbol with at least one information bit, pruning runs in two stages.

1. For each active position p, the 2^M hypotheses are ranked in ascending
   order of the key (invalid, cost, h), and the first min(q, 2^M) are kept.
   Each kept hypothesis gets the sum PM_p + cost(h), held in 13 bits so that
   it never saturates.
2. The kept entries of all positions, at most min(q, L) per position, are
   ranked in ascending order of the key (invalid, sum, p, h). The first L
   valid entries become the new list positions 0, 1, ... in that order, and
   A becomes their count.

Each key compares its fields in the order written, as an unsigned integer, so
the selection is unique. With q ≥ L the result is exactly the L best of all
2^M·A hypotheses under the second key.

Normalization follows every symbol. The least sum d (the sum of the new
position 0) is subtracted from every new sum, the result is saturated to
4,095 to give the new PM, and d is added to the offset, which saturates at
1,048,575. A path whose PM saturates therefore trails the best path by at
least 4,095.

4.5 All-frozen symbols
----------------------

An all-frozen symbol decides u = 0 on every active path. Each active position
keeps its place, its sum is PM_p + cost(0) in 13 bits, and normalization then
runs as above with d the least sum over the active positions.

4.6 Early termination
---------------------

Each job has an early-termination threshold T of 20 bits. The best path's
accumulated metric after a symbol is the offset plus the best PM, which is the
offset because normalization leaves the best PM at 0. When T ≠ 0 and the
offset exceeds T after any symbol, the last included, the candidate stops
with the early-termination status and no payload is written. Early
termination takes precedence over selection. The record of an
early-terminated candidate carries position 0, PM 0 and the offset after the
symbol that stopped it.

4.7 CRC and identifier
----------------------

The information bits a_0 to a_{K-1} are the u bits at the non-frozen indices
in increasing order. The payload is a_0 to a_{K-c-1}, and the last c bits are
the CRC. The CRC register r has c bits and starts at the low c bits of the
initial value. For each payload bit b,

   t = b ⊕ r[c-1];  r = (r << 1) mod 2^c;  if t = 1 then r = r ⊕ poly

where poly is the low c bits of the generator without its x^c term. The
transmitted CRC bit a_{K-c+j} is r[c-1-j] ⊕ id(c-1-j), where id(t) is bit t
of the 16-bit identifier for t < 16 and 0 otherwise. The identifier is
therefore XORed into the last min(c, 16) CRC bits, its bit 0 on the last bit.

The decoder runs the same update over all K information bits of a path, with
each CRC bit a_{K-c+j} replaced by a_{K-c+j} ⊕ id(c-1-j). The path passes when
r = 0 after the last bit. With c = 0 every path passes.

4.8 Final selection
-------------------

After the last symbol, the selected path is the active position with the
lowest PM among those whose CRC passes, ties going to the lower position. When
no path passes, the active position with the lowest PM is returned with the
CRC-fail status, with the same tie rule. The result carries the selected
position, its PM and the offset.

4.9 Fast nodes
--------------

A job can decode four kinds of subtree as a whole instead of walking down to
their symbols. Each kind is enabled by its own descriptor flag or default
(interface, Sections 4.1 and 5.1). A job with every kind off decodes exactly
as described above, and the invariant that M = 1 decisions equal bit-decision
SCL is stated for that case only.

A node of the decoding tree with Nv = 2^ν positions u_a to u_{a+Nv-1} is
classed from its frozen bits when 2M ≤ Nv ≤ N/2, as listed in the table
below. Every other node is mixed.

==========  ================================================  ===============
Class       Frozen bits of the node                            Information bits
==========  ================================================  ===============
Rate-0      every position frozen                              0
Rate-1      no position frozen                                 Nv
REP         every position frozen except the last              1
SPC         only the first position frozen, Nv ≥ 4             Nv - 1
==========  ================================================  ===============

At Nv = 2 a node whose first position alone is frozen is REP.

The tree is walked from the root as in Sections 4.1 to 4.5, with one change.
Before the messages of a node with 2M ≤ Nv ≤ N/2 are used, its class is
looked up. When the class is enabled for the job and the node fits, the node
is decoded as a fast node and the walk continues after it. Otherwise the node
is walked as before and its children are classed in turn.

A node fits only where it takes no more cycles than the walk of its symbols.
A node ends the codeword when its last position is u_{N-1}. The rules are
listed in the table below.

==============  ===========================================================
Class           The node fits when
==============  ===========================================================
Rate-0          Nv ≥ 2M, or Nv ≥ 8M when it ends the codeword
REP             Nv ≥ 4M, or Nv ≥ 8M when it ends the codeword
Rate-1, SPC     Nv ≤ W, Nv ≤ 32 when its messages come from the level-1
                store, and Nv is at least the least size of the table
                further below
==============  ===========================================================

W = 128/L is the lane count of one list position (64/L in the reduced
configuration), so the op that computes a rate-1 or SPC node gives all of
its messages at once. The messages of nodes of N/4 and N/2 positions come
from the level-1 store. The least size of a rate-1 or SPC node is listed in
the table below.

=====  ===========================================================
L      Least Nv of a fast rate-1 or SPC node (M = 1 / 2 / 4)
=====  ===========================================================
1, 2   4 / 8 / 16
4      8 / 8 / 16
8      8 / 16 / none, because W = 16
=====  ===========================================================

The sizes follow from the cycles of Section 7. Below the op that computes a
node of Nv = 2^k·M positions, the walk issues 2^(k+1) - 2 ops of one chunk
each and prunes every symbol that holds an information bit, at S + 3 + P
cycles a symbol, where S is the S-COMBS figure (0, 1 or 2 at M = 1, 2 or 4)
and P the second pruning stage. After that op, a REP node takes 3 cycles to
the capture, 3 for its sums and update, a one-bit pruning of P + 2 cycles
and 1 cycle to the next op, 9 + P in all. A REP node therefore takes
8 - S - 2^(k+1) cycles more than the walk, which is 2 to 4 at Nv = 2M and 0
or fewer from Nv = 4M. A node that ends the codeword also holds candidate
end until its node end has drained. This adds 3 to 4 cycles to a REP node,
and a rate-0 node then takes 7 to 8 cycles against the walk's 2^(k+1) - 2
ops, so both classes need 8M positions there. A rate-1 or SPC node takes
one one-bit pruning per split, and the least size of the table is the
smallest at which the node is no slower than the walk, both inside the
codeword and at its end.

The cycles of each node against the walk of the same symbols were measured
by ``make -f dv/unit/core/core_int.mk account FAST=1 CASES=``, with the
candidates of ``+test=param_sweep_fast +frames=1000`` (seed 2, with
``+dump_jobs=``) decoded once with every kind and once with the kinds off,
on commit 095166b. The most cycles that a node took beyond the walk are
listed in the table below, for the sizes just below the rule and for the
least sizes that fit. A negative figure is a saving on every node measured.

===========  =====  ===================================  ===================================
Class        M      Below the rule                       Least size that fits
===========  =====  ===================================  ===================================
Rate-0       1      at the end, 2: +6, 4: +2             2: 0, at the end 8: −6
Rate-0       2      at the end, 4: +6, 8: +2             4: −1, at the end 16: −6
Rate-0       4      at the end, 8: +5, 16: +2            8: −1, at the end 32: −6
REP          1      2: +4, at the end 2: +7, 4: +3       4: 0
REP          2      4: +3, at the end 4: +6              8: −1, at the end 16: −5
REP          4      8: +2, at the end 16: +2             16: −2
Rate-1, SPC  1      2 at L = 1 and 2: +2, 4 at L = 4:    4 at L = 1 and 2: −2, 8 at L = 4
                    +1, +5 at the end                    and 8: −3
Rate-1, SPC  2      4 at L = 1 and 2: +1, +4 at the end  8 at L ≤ 4: −3, 16 at L = 8: −18
Rate-1, SPC  4      8 at L = 1 and 2: +2 at the end      16 at L ≤ 4: −7
===========  =====  ===================================  ===================================

Sizes that fit and were not drawn by that run (a REP node of 8 or 32 at
the end, for example) follow from the cycle counts above.

4.9.1 Node decoding
~~~~~~~~~~~~~~~~~~~

Let α_0 to α_{Nv-1} be the node's messages on one list position, with hard
decision h_i = [α_i < 0] and magnitude m_i = abs(α_i). The sums below saturate at
4,095, the PM maximum, and every split cost saturates at 511, the symbol cost
maximum.

- Rate-0. The node is an all-frozen update (Section 4.5) with cost
  C0 = Σ h_i·m_i per position. The codeword is zero.
- REP. With C0 = Σ h_i·m_i and C1 = Σ (1 - h_i)·m_i, each saturated, the node
  is first an all-frozen update with cost min(C0, C1) per position. It is
  then pruned as a one-bit decision with hypotheses v = 0 and v = 1 of costs
  C0 - min(C0, C1) and C1 - min(C0, C1), each saturated at 511. The codeword
  is v on every position, and u_{a+Nv-1} = v is the node's information bit.
- Rate-1. The codeword starts at x = h. The least reliable positions
  i_1, i_2, ... of the node are its indices in ascending order of (m_i, i).
  T = min(L - 1, Nv) splits follow. Split t is a one-bit decision with
  hypotheses keep (0, cost 0) and flip (1, cost m_{i_t}), and flip inverts
  x_{i_t}.
- SPC. The codeword starts at x = h, with x_{i_1} inverted when h has odd
  parity γ. The node is first an all-frozen update with cost γ·m_{i_1} per
  position. T = min(L, Nv) - 1 splits follow on i_2 to i_{T+1}. Split t offers
  keep (0, cost 0) and flip (1), which inverts both x_{i_t} and x_{i_1}, at cost
  m_{i_t} + m_{i_1} when x_{i_1} = h_{i_1} on that position before the split,
  and m_{i_t} - m_{i_1} otherwise.

At L = 1 rate-1 and SPC nodes take no split. The values h, m and the least
reliable positions are those of the position at node start. A position made
by a split keeps using those of the position it descends from, together with
its own codeword.

A one-bit decision is pruned as a symbol (Section 4.4) whose hypotheses are
the values 0 and 1, with the first stage keeping min(q, 2) of them. Its
hypothesis value h in both keys is the decision bit, and normalization
follows it as it follows a symbol. Each all-frozen update is followed by
normalization as in Section 4.5.

4.9.2 Node end
~~~~~~~~~~~~~~

At node end the codeword x of every list position becomes the partial sums of
the node, as the decisions of a walked subtree would, and u = x·F^{⊗ν} gives
its u bits. The frozen u bits of every class are zero by construction, which
includes u_a = parity of x for SPC.

A node's information bits enter the CRC of Section 4.7 in increasing index
order, as walked decisions do. In the survivor record and the traceback the
node stands for the symbols that hold its information bits. The first of them names, as its source, the list
position at node start from which the path descends, through all of the
node's splits, and each later one names the path's own position.

The all-frozen symbols of a node are those ahead of its first information
bit, or every symbol of a rate-0 node. Like walked all-frozen symbols, they
have no survivor entry. Every path keeps its list position through them and
their u bits are zero, so the first symbol with an information bit leads
each path back to its position at node start. The symbols of each class
with and without an entry are listed in the table below.

==========  ============================  ===========================================
Class       All-frozen symbols, no entry  Symbols with an entry
==========  ============================  ===========================================
Rate-0      Every symbol                  None
REP         Every symbol but the last     The last, every bit but the last frozen
SPC, M = 1  The first                     Every later symbol
SPC, M ≥ 2  None                          Every symbol, bit 0 of the first frozen
Rate-1      None                          Every symbol
==========  ============================  ===========================================

A record that holds an entry for an all-frozen symbol, in which every
position active at node start names itself as the source with the decided
symbol zero, traces back to the same path and information bits. The
reference model keeps such entries.

Early termination (Section 4.6) is checked after each symbol and at the end of
each node, not between the steps of a node. The offset recorded by an early
stop at node end is the offset after the node's last step.

4.9.3 Model checks
~~~~~~~~~~~~~~~~~~

When nothing saturates inside the node (no message, no node sum, no PM of the
walk and no REP decision cost above 511), a rate-0 or REP node gives the same
decisions and PMs as the walk of its symbols, because the walk's leaf costs
add up to the same sums. Every SPC codeword has even parity. At L = 1 a
rate-1 node decides h, and an SPC node decides h with the least reliable bit
inverted on odd parity.

5. Encoder
==========

The encoder takes K-c payload bits, computes the CRC of Section 4.7 with the
identifier masked into its last bits, places the K information bits at the
non-frozen indices of u in increasing order with zeros elsewhere, forms
x = u·F^{⊗n}, and sends E bits. Output bit e is x at the codeword position
reached from circular-buffer index k of Section 3.2 (k = e mod N,
e + N - E or e by mode).

6. Fixed-point widths
=====================

The widths used by the decoder are listed in the table below.

========================  =======  =====================================
Quantity                  Bits     Range
========================  =======  =====================================
Channel LLR               6        [-31, 31]
Bank accumulator          10       [-511, 511]
Level-1 store entry       7        [-62, 62]
Message, level ≥ 2        8        [-127, 127]
Symbol cost               9        [0, 508]
Path metric               12       [0, 4,095]
Pruning sum               13       [0, 8,190]
Fast-node sum             12       [0, 4,095], saturating
Split cost                9        [0, 511], saturating
Normalization offset      20       [0, 1,048,575]
========================  =======  =====================================

The pruning sum is wide enough that PM_p + cost never saturates, so the
order of the merge inputs is always the order of their true sums. Its
largest value, 8,190, is a PM plus a saturated fast-node sum.

7. Throughput
=============

The LLR port takes one beat per cycle for N ≥ 512, and at least N/32 LLRs
per cycle for smaller N, in every rate-recovery mode. Rate recovery of the
next candidates overlaps the current decode, because two banks hold the
candidate being loaded and the candidate waiting for the decoder.

The decoding targets are listed in the table below, each measured by the
top-level test named.

====================================================  ===========================  ==============
Workload                                              Target                       Test
====================================================  ===========================  ==============
(1024, 480) CRC32, L = 4, M = 4, q = 4                ≤ 2,000 cycles from the      long_codeword
                                                      last LLR to the result
Blind search of 32 candidates, L = 8, M = 4           ≤ 36,000 cycles for the      blind_search
                                                      list
====================================================  ===========================  ==============

With seed 1, ``make -f dv/tb/tb.mk tb-long_codeword`` measured at most 1,732
cycles from the last LLR to the result over its four frames, and 1,735 over
the 2,000 frames of the acceptance run (``long_codeword`` in
``mk/accept.mk``). ``make -f dv/tb/tb.mk tb-blind_rate_full`` measured 17,938
cycles for its list of 32 candidates without early termination.

Each unit is built to the budget listed in the table below. The measured
column comes from ``make -f dv/unit/core/core_int.mk perf``, with ``FAST=1``
for the fast-node rows, and from the unit benches. The fast-node rows were
measured on commit f5769d7, with the ``nodes`` target of the same bench
(``FAST=1``, seeds 1 and 2).

=============================================  ===========================  ==========================
Step                                           Budget (cycles)              Measured (cycles)
=============================================  ===========================  ==========================
Dependent B-TRANS op                           1 per chunk of W elements,   1 per chunk
                                               min(W, 32) reading level 1
Operand register ahead of the PUs              0, hidden by the g           0 with the look-ahead, 1
                                               look-ahead                   where it is skipped
S-COMBS, M = 4 / 2 / 1                         2 / 1 / 0                    2 / 1 / 1, stage one folded
                                                                            into the leaf op or the
                                                                            look-ahead select, the
                                                                            output register at M = 1
Screening                                      folded into pruning          0, in the first ranking cycle
Pruning, first stage                           2                            2, 1 at M = 1
Pruning, second stage, L = 8 / 4 / 2 / 1       6 / 3 / 1 / 0                6 / 3 / 1 / 0
Normalization and survivor update              0 to 1                       0, next op in the survivor
                                                                            cycle with the look-ahead,
                                                                            in the cycle after otherwise
All-frozen symbol, beyond its ops              0                            0
Level-1 pre-computation, per candidate         N/32 + 8                     N/32 + 4
Selection, traceback and result, N = 1,024     ≤ 100                        about 50 plus the beats at
                                                                            M = 4, 139 for K = 512 at
                                                                            M = 1
Fast rate-0 node                               the chunks of the op that    the chunks, the next op in
                                               computes its messages, its   the cycle after; a leaf op
                                               update beside the next ops   in the 4 cycles after (3
                                                                            at M = 4) waits for the
                                                                            update at M = 1 and for an
                                                                            all-frozen symbol, in the
                                                                            3 cycles after (2 at
                                                                            M = 4) for a decided
                                                                            symbol at M = 2 and 4,
                                                                            0 to 2 cycles in all;
                                                                            1 more when the node's op
                                                                            is the first of its symbol
                                                                            or comes with a look-ahead
                                                                            select; at the end of the
                                                                            codeword, an update and
                                                                            the node end below
Fast REP node                                  those chunks, at most 2 for  the chunks, 2 for the sums,
                                               the sums, one one-bit        1 for the update ahead of
                                               pruning                      the decision, one one-bit
                                                                            pruning
Fast rate-1 or SPC node                        that chunk, at most 4 to     that chunk, 2 (rate-1) or
                                               the first split, T one-bit   4 (SPC) to the first
                                               prunings                     split, T one-bit prunings
One-bit pruning, L = 8 / 4 / 2 / 1             1 + 6 / 3 / 1 / 0, then the  1 + 6 / 3 / 1 / 0, the
                                               survivor update as above     next split 1 cycle after
                                                                            the survivors
Node end (partial sums, survivors, CRC)        beside the next ops, a       first op 1 cycle after the
                                               survivor update waits only   last survivors, its look-up
                                               while the CRC or the         taking the partial sums
                                               survivor memory still takes  beside their write, 2 when
                                               the node's bits              a short-path node is open
                                                                            or that op ends an
                                                                            all-frozen symbol;
                                                                            survivors and CRC beside
                                                                            the next ops, which wait
                                                                            only after a rate-1 or SPC
                                                                            node of 32 symbols or 128
                                                                            positions
=============================================  ===========================  ==========================

At M = 1 the costs are the leaf messages' magnitudes, registered once in the
leaf lanes' output register, and each position ranks its two hypotheses and
forms their keys in one cycle. S-COMBS and the first pruning stage together
take the two cycles of their budget.

The budget workloads of ``make -f dv/unit/core/core_int.mk perf`` (seed 1,
noiseless LLRs, no stalls from the result port) take the cycles listed in the
table below, from candidate start to candidate end and to the result.

====================================  ==============  ==============
Workload                              Decode          To the result
====================================  ==============  ==============
N = 1,024, K = 480, L = 4, M = 4      1,642           1,689
N = 512, K = 140, L = 8, M = 4        847             868
N = 256, K = 80, L = 8, M = 4         443             459
N = 1,024, K = 512, L = 1, M = 1      3,223           3,362
====================================  ==============  ==============

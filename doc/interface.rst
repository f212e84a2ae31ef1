.. ===========================================================================
.. interface.rst : ports, registers and memory formats
.. ===========================================================================

==============================
Comfrey-SCL Interface
==============================

1. Ports
========

The block has one clock, one reset, an APB4 register port, an AXI4 master for
system memory, three AXI4-Stream ports and one interrupt. The ports of
``cfy_top`` are listed in the table below.

=====================  ===  =====  ==============================================
Port                   Dir  Width  Description
=====================  ===  =====  ==============================================
clk_i                  in   1      Clock, 450 MHz target
rst_ni                 in   1      Active-low reset, asserted asynchronously
paddr_i                in   12     APB address
psel_i                 in   1      APB select
penable_i              in   1      APB enable
pwrite_i               in   1      APB write
pwdata_i               in   32     APB write data
pstrb_i                in   4      APB byte strobes
pprot_i                in   3      APB protection (ignored)
prdata_o               out  32     APB read data
pready_o               out  1      APB ready
pslverr_o              out  1      APB error
m_axi_aw*              out         AXI write address: id 4, addr 40, len 8,
                                   size 3, burst 2, valid, ready (in)
m_axi_w*               out         AXI write data: data 128, strb 16, last,
                                   valid, ready (in)
m_axi_b*               in          AXI write response: id 4, resp 2, valid,
                                   ready (out)
m_axi_ar*              out         AXI read address: id 4, addr 40, len 8,
                                   size 3, burst 2, valid, ready (in)
m_axi_r*               in          AXI read data: id 4, data 128, resp 2, last,
                                   valid, ready (out)
s_llr_tdata_i          in   128    Sixteen signed 8-bit LLRs, LLR j in bits
                                   [8j+7:8j]
s_llr_tlast_i          in   1      Last beat of a candidate's packet
s_llr_tuser_i          in   9      [0] job-start marker, [8:1] job tag
s_llr_tvalid_i         in   1      LLR beat valid
s_llr_tready_o         out  1      LLR beat ready
s_enc_tdata_i          in   64     Payload bits, bit i of the beat in bit i
s_enc_tkeep_i          in   8      Byte enables of the payload beat
s_enc_tlast_i          in   1      Last beat of a job's payload
s_enc_tvalid_i         in   1      Payload beat valid
s_enc_tready_o         out  1      Payload beat ready
m_enc_tdata_o          out  64     Code bits, bit i of the beat in bit i
m_enc_tkeep_o          out  8      Byte enables of the code beat
m_enc_tlast_o          out  1      Last beat of a job's code bits
m_enc_tvalid_o         out  1      Code beat valid
m_enc_tready_i         in   1      Code beat ready
irq_o                  out  1      Level interrupt, OR of enabled causes
=====================  ===  =====  ==============================================

2. Reset
========

``rst_ni`` is the PRESETn of the APB port and the ARESETn of the AXI4 master
and of every AXI4-Stream port. The components connected to the block must be
reset with it, as the AMBA protocols require, so no transfer survives a reset
on either side. The reset is asserted asynchronously and released through a
two-flop synchronizer, so internal state leaves reset on the second rising
edge of ``clk_i`` after ``rst_ni`` rises.

While the block is in reset every ready output (``pready_o`` aside, which is
high), every valid output and ``irq_o`` are low, and no transfer is accepted.
An APB access in the first cycle after the internal reset ends is handled
normally, but ``s_llr_tready_o`` rises in the second cycle after the internal
reset ends, so a beat offered in the first cycle is taken one cycle later. The
APB port answers from the first cycle in which ``rst_ni`` is high, and an
access that arrives before the synchronizer has released the core is held with
``pready_o`` low until it has. Every register returns to its reset value, both
rings are disabled with head, tail, fetch and sequence indices at zero, and
the first decode job's packets start at a marked beat (Section 7.2).

3. APB4 port
============

Accesses are 32-bit. Writes honour ``pstrb_i`` byte by byte. An access to an
address not in the register map completes with ``pslverr_o`` high, reads
return zero and writes have no effect. ``pready_o`` is high in the access
phase of every transfer, so every access takes two cycles. ``prdata_o`` is
zero except in the access phase of a read.

4. Registers
============

4.1 Map
-------

The registers are listed in the table below. Access types are RW (read and
write), RO (read only, writes ignored), WO (write only, reads return zero),
W1C (write one to clear) and WC (any write clears).

==========  ===================  ======  ============  ==============================================
Offset      Name                 Access  Reset         Fields
==========  ===================  ======  ============  ==============================================
0x000       ID                   RO      0x43465912    [31:8] identifier 0x434659, [7:4] major and
                                                       [3:0] minor version (1.2)
0x004       CTRL                 RW      0x0           [0] decode ring enable, [1] encode ring enable
0x008       STATUS               RO      0x0           [0] decode busy, set while DEC_HEAD differs
                                                       from DEC_FETCH or the descriptor, table or
                                                       result stage of the job queue is busy,
                                                       [1] encode busy, set while the encode fetch
                                                       sequence runs or ENC_HEAD differs from
                                                       ENC_FETCH
0x00C       ABORT                WO      n/a           [5:0] decode ring index to abort
0x010       IRQ_ENABLE           RW      0x0           One bit per cause, as IRQ_STATUS
0x014       IRQ_STATUS           W1C     0x0           [0] decode job done, [1] encode job done,
                                                       [2] job error, [3] result write error,
                                                       [4] status word write error, [5] abort missed
0x018       ERR_CAPTURE          W1C     0x0           [0] valid (W1C), [1] ring (1 = encode),
                                                       [13:8] ring index of the first status word
                                                       write failure, held until [0] is cleared
0x020       DEC_BASE_LO          RW      0x0           Decode ring base [31:6], bits [5:0] read zero
0x024       DEC_BASE_HI          RW      0x0           Decode ring base [39:32] in [7:0]
0x028       DEC_SIZE             RW      0x1           [2:0] log2 of slot count, 1 to 6
0x02C       DEC_HEAD             RO      0x0           [5:0] next slot to complete
0x030       DEC_TAIL             RW      0x0           [5:0] slot after the last queued job
0x034       DEC_FETCH            RO      0x0           [5:0] next slot to fetch
0x038       DEC_SEQ              RO      0x0           [7:0] tag of the next decode job to fetch
0x040       ENC_BASE_LO          RW      0x0           Encode ring base [31:6]
0x044       ENC_BASE_HI          RW      0x0           Encode ring base [39:32] in [7:0]
0x048       ENC_SIZE             RW      0x1           [2:0] log2 of slot count, 1 to 6
0x04C       ENC_HEAD             RO      0x0           [5:0] next slot to complete
0x050       ENC_TAIL             RW      0x0           [5:0] slot after the last queued job
0x054       ENC_FETCH            RO      0x0           [5:0] next slot to fetch
0x058       ENC_SEQ              RO      0x0           [7:0] tag of the next encode job to fetch
0x060       DEF_LIST             RW      0x10          [1:0] log2 L, [3:2] log2 M, [8:4] q
0x064       DEF_CRC_POLY         RW      0x0           CRC generator without the x^c term
0x068       DEF_CRC_INIT         RW      0x0           CRC initial value
0x06C       DEF_CRC_LEN          RW      0x0           [5:0] CRC length, 0 to 32
0x070       DEF_ET               RW      0x0           [19:0] early-termination threshold, 0 = off
0x074       DEF_FAST             RW      0x0           Fast-node kinds: [0] rate-0, [1] rate-1,
                                                       [2] REP, [3] SPC
0x080       CNT_DECODED          WC      0x0           Candidates decoded (CRC pass, fail or early
                                                       termination)
0x084       CNT_CRC_PASS         WC      0x0           Candidates with the CRC-pass status
0x088       CNT_CRC_FAIL         WC      0x0           Candidates with the CRC-fail status
0x08C       CNT_EARLY_TERM       WC      0x0           Candidates stopped early
0x090       CNT_ABORTED          WC      0x0           Candidates with the aborted status
0x094       CNT_ERRORS           WC      0x0           Candidates with any error status, decode jobs
                                                       with a descriptor or list error, and encode
                                                       jobs with any error status. The candidate of a
                                                       failing list entry gets no record and does
                                                       not count, but its job's list error does
==========  ===================  ======  ============  ==============================================

Counters saturate at 0xFFFFFFFF. A write of a counter in the same cycle as an
increment clears it, and the increment is lost. An encode job that ends with
any status but OK (DESC_FORMAT, DESC_BUS, ENC_LENGTH or ENC_TABLE) adds one
to CNT_ERRORS in the cycle in which its encode done cause is set. A decode
job with a descriptor or list error adds one when its status word write is
sent, so such errors count in ring order, also for a job fetched ahead.
Errors of both rings that arrive in the same cycle all count.

4.2 Rings
---------

Each ring is an array of 2^size slots of 64 bytes at its base address, which
must be 64-byte aligned. Firmware writes descriptors into slots from TAIL on
and then writes TAIL (the doorbell). The block fetches slots from FETCH to
TAIL in order, completes them in the same order, writes each job's status
word into its slot, and advances HEAD after that write's response. A ring
holds at most 2^size - 1 jobs, so it is empty when HEAD equals TAIL. BASE and
SIZE may be changed only while the ring is disabled and empty. A SIZE write
leaves HEAD, TAIL and FETCH of that ring at their values modulo the new slot
count, and the job tags, DEC_SEQ and ENC_SEQ count on from their values.
Disabling a ring stops fetching, and jobs already fetched complete. A
descriptor read that is presented inside the block but not yet issued when
the CTRL write takes effect is still issued, and its job is fetched and
completes. FETCH can therefore move once after the CTRL write.

A decode job is fetched when its descriptor read is issued inside the block,
which can be many cycles before its AR transfer, and FETCH moves past it in
that cycle. The block fetches queued jobs while the jobs ahead of them are
still being fetched, loaded or decoded, so that a job's descriptor, first
list entries and tables are read before the job ahead issues its last
token. At most eight decode jobs are fetched and not yet done with their
candidate tokens, and a job that is done before a job ahead of it still counts
until that job is done. A job is fetched as soon as it is queued unless the
limit is reached. A job is done with its tokens when its last token is issued.
A job whose descriptor check or read fails issues no token, and a job whose
list read fails issues none after the candidate of the failing entry. A job
fetched while a job ahead of it is not yet done with its tokens is fetched
ahead. A job fetched ahead takes no bank and issues no token before every job
ahead of it is done with its tokens. Every queued job is fetched in ring order
and takes the next job tag, whether or not it is aborted before its fetch. A
TAIL write while a job is fetched ahead adds jobs behind it and changes
nothing for it. Disabling the ring while jobs are fetched ahead stops fetching
after them, and they complete.

A job held by the limit is fetched once the job eight ahead of it is done
with its tokens. Its descriptor, list entry and table reads then follow one
another, and they end before its first packet could start, because the
packets of the seven jobs between go first (Section 7.4).

Tables are cached by address within one job only. Each job reads its tables
anew, even while the job ahead of it still holds entries of the same
address. A table may therefore be rewritten in memory once no outstanding
job names it, and the job queued after the rewrite reads the new content.
A table must not change from the TAIL write that queues a job using it until
that job completes.

SIZE accepts the values 1 to 6 in field [2:0], and bits [31:3] are ignored. A
write that would leave 0 or 7 in the field completes with ``pslverr_o`` high
and has no effect, as an access to an unmapped address does (Section 3). The
check applies to the field after byte merging, so a write with ``pstrb_i[0]``
low leaves the field unchanged and completes without an error. The same rule
holds for DEC_SIZE and ENC_SIZE.

A TAIL write and a HEAD advance in the same cycle both take effect. TAIL
takes the written value modulo the slot count. A TAIL write that moves TAIL
past HEAD (more than 2^size - 1 jobs) is not detected, and the jobs it
overwrites are lost.

The job tag carried on the LLR stream is the low 8 bits of a free-running
decode job number, counted from zero at reset in fetch order. DEC_SEQ reads
the tag of the next job to fetch. At most 63 jobs are outstanding, so tags
are compared as signed 8-bit differences (Section 7.2).

4.3 Job defaults
----------------

The DEF registers hold job defaults. A descriptor defers to them by its flags
(Section 5.1). All defaults are captured together when the descriptor is
fetched, so a write to a DEF register affects every job whose descriptor is
fetched after the write and no earlier one. A write in the cycle in which a
job's descriptor read is issued inside the block (Section 4.2) does not apply
to that job. Firmware that changes the defaults while jobs are queued waits
until DEC_FETCH equals DEC_TAIL.

4.4 Abort
---------

A write to ABORT names a decode ring index. If the job in that slot has been
queued and has not completed, it is aborted whether it is waiting, loading or
decoding: its current and remaining candidates get the aborted status, its
LLR packets are drained, and its job status is ABORTED. If the slot holds no
outstanding job, the abort is ignored and the abort-missed cause is set. For
an abort, a job has completed from the cycle in which its status word write
is sent inside the block, which can be some cycles before its AW transfer, so
an abort that arrives in that cycle or between it and the write's response is
reported as missed.

A job that is fetched ahead is aborted the same way. If none of its tokens
has been issued, it issues none, takes no bank and no combining read, and
its status word is written with the ABORTED status after the job ahead of it
completes. The block writes the record of each of its candidates itself,
with the aborted status and the combining flag clear, and the status word
counts these records. An abort written in the cycle in which the job's first
token would be issued stops that token. The job behind it is fetched and
decoded as usual. A job that was not fetched ahead, or whose first token has
been issued, issues its remaining tokens with the aborted status as
described above. An abort that meets the failure of the same job's
descriptor or list read, or its descriptor check, in one cycle gives either
the ABORTED status or the error status, and which one is free. The
combining reads that the candidates of an aborted job make are given in
Section 7.3.

The records of a job aborted while it runs are written in list order.
Every candidate ahead of the first aborted one completes as it would have
without the abort, with its own status and results, and every candidate
from the first aborted one on has the ABORTED status. Which candidate is
the first aborted depends on how far the job had come when the abort
arrived, and is not defined more closely. The one exception is a
candidate whose combining write-back has failed, which keeps the BUS_ERROR
status of Section 5.4 wherever it stands and whenever the abort arrives,
because that status is the only report that its buffer is undefined. A
candidate from the first aborted one on whose table or combining read
failed before the abort reached it can also report BUS_ERROR in place of
ABORTED, and which one is free. The record of an aborted candidate holds
the values listed in the table below.

========================  ==================================================
Record field              Value
========================  ==================================================
Candidate status          ABORTED
CRC passed                0
Early terminated          0
Combining buffer updated  1 when the candidate's write-back had started
                          before the abort, 0 otherwise
Payload length            0, and no payload is written
Candidate index, job tag  As in every record
Selected list position    Not defined
Path metric               Not defined
Normalization offset      Not defined
========================  ==================================================

The undefined fields can hold values of a decode that was cut short, and
firmware must ignore them. An abort never interrupts a combining write-back
that has started (Specification, Section 3.4). A candidate writes its
buffer back after its packet and before its decode (Section 7.3), so a
candidate aborted while it waits for the decoder or decodes has written its
buffer back and carries the flag. The combining buffer named by a
candidate of an aborted job is left as listed in the table below.

===================================  =========================================
Entry and record                     Combining buffer after the abort
===================================  =========================================
Write-back flag clear in the entry   Unchanged
Record flag set                      Every entry written back, with the same
                                     values as without the abort
ABORTED status, record flag clear    Unchanged, no write was made to it
BUS_ERROR status                     Undefined, as the write-back may have
                                     failed part way (Section 5.4)
===================================  =========================================

The status word of an aborted job has the ABORTED status, and its
candidates-completed field counts the records written, which is the candidate
count of the descriptor, less any candidate whose result address fails its
check (Section 9), whether or not the job had issued a token. The field is not
defined when the abort met the failure of the job's list read and gave the
ABORTED status, because a candidate without an entry gets no record. The
first-failing-candidate field of an ABORTED status word is not defined. Each
aborted record adds one to CNT_ABORTED and to no other counter, also when the
candidate's decode had started or its buffer was written back, and each
candidate that completed ahead of the first aborted one adds to the counters
of its own status.

4.5 Interrupt
-------------

``irq_o`` is the OR of IRQ_STATUS AND IRQ_ENABLE. The decode and encode done
causes are set when a job's status word has its write response. The job
error cause is set with them when the job status is not OK, for a job of
either ring. A cause set in the same cycle as a W1C write of that bit stays
set.

5. Memory formats
=================

Every structure is little-endian. Field [b:a] of word w is bits b to a of the
32-bit word at byte offset 4w. Reserved fields are written as zero and
ignored on read.

5.1 Decode descriptor
---------------------

The decode descriptor occupies words 0 to 7 of a ring slot, as listed below.

====  =======  ============================================================
Word  Bits     Field
====  =======  ============================================================
0     [6:0]    Candidate count, 1 to 64
0     [9:8]    log2 L
0     [11:10]  log2 M, 0 to 2
0     [16:12]  q, 1 to 2^M
0     [22:17]  CRC length, 0 to 32
0     [24]     Take L, M and q from DEF_LIST
0     [25]     Take CRC polynomial, initial value and length from the defaults
0     [26]     Take the early-termination threshold from DEF_ET
0     [30:27]  Fast-node kinds: [27] rate-0, [28] rate-1, [29] REP, [30] SPC
0     [31]     Take the fast-node kinds from DEF_FAST
1     [31:0]   CRC polynomial
2     [31:0]   CRC initial value
3     [19:0]   Early-termination threshold, 0 = off
4     [31:0]   Candidate list address [31:0], 16-byte aligned
5     [7:0]    Candidate list address [39:32]
====  =======  ============================================================

5.2 Candidate entry
-------------------

Each candidate entry is 64 bytes, and the list holds the entries back to back.
The fields are listed below. An address field is 64 bits wide, and bits
above 39 must be zero.

==========  =======  ======================================================
Byte        Bits     Field
==========  =======  ======================================================
0           [3:0]    log2 N, 5 to 10
0           [18:8]   K, CRC length + 1 to N
0           [21:20]  Mode: 0 repetition, 1 puncture, 2 shorten
0           [23:22]  LLR shift s, 0 to 3
0           [24]     Combining buffer read
0           [25]     Combining buffer write-back
4           [13:0]   E, 1 to 8,192
4           [31:16]  Identifier
8           [63:0]   Frozen-set table address, 16-byte aligned
16          [63:0]   Sub-block map address, 16-byte aligned
24          [63:0]   Combining buffer address, 16-byte aligned
32          [63:0]   Result address, 16-byte aligned
40 to 63             Reserved
==========  =======  ======================================================

The block reads bytes 0 to 47 of each entry, in three beats, and never
reads bytes 48 to 63. Their contents, and a bus error on that part of the
list buffer, have no effect on the candidate. A bus error on a beat of bytes
0 to 47 fails the list read (Section 9).

5.3 Tables
----------

The frozen-set table holds N bits, bit i of byte i/8 being set when u_i is
frozen. It is read in whole 16-byte beats. The sub-block map is 32 bytes,
byte j holding order[j] in bits [4:0], and must be a permutation of 0 to 31.

Tables are cached by address within one job, so candidates that name the
same address read it once. No job is served from the entries of another, so
a table rewritten before the TAIL write that queues a job is read anew by
that job (Section 4.2). A table must not be written while a job that names
it is outstanding.

5.4 Combining buffer
--------------------

A combining buffer holds N signed 16-bit entries in codeword position order,
2N bytes from its address. A read of the buffer waits until every earlier
combining write-back whose 2N bytes overlap it has its write response, so a
candidate that reads a buffer written back by an earlier candidate, of its
own job or of another, sees the written data. Reads are issued in list
order, one buffer at a time, so a read also waits for the combining read of
the candidate ahead of it, or for the part of it that an abort left (Section
7.3), but a read of a buffer that overlaps no pending write-back does not
wait for any write response.

A write-back whose response is SLVERR or DECERR gives its candidate the
BUS_ERROR status with the updated flag clear, also when its job is aborted
afterwards (Section 4.4). The buffer contents are then undefined, because
some of its bursts may have been written. A later
candidate that reads the same buffer reads it as memory holds it and gets no
error of its own, so firmware must not combine on a buffer after a failed
write-back of it.

5.5 Result record and payload
-----------------------------

The result record is 16 bytes at the result address, and the payload follows
at the result address plus 16. The record is listed below.

====  =======  ============================================================
Word  Bits     Field
====  =======  ============================================================
0     [3:0]    Candidate status (Section 6.1)
0     [4]      CRC passed
0     [5]      Early terminated
0     [6]      Combining buffer updated
0     [10:8]   Selected list position
0     [21:11]  Payload length in bits, K - c, or 0 without a payload
0     [29:24]  Candidate index in the list
1     [7:0]    Job tag
1     [27:16]  Path metric of the selected path
2     [19:0]   Normalization offset
3              Reserved
====  =======  ============================================================

Payload bit i is bit i mod 8 of byte i/8. The payload is written in whole
16-byte beats, and bits past K - c in the last beat are zero. A candidate
without a payload (every status but CRC pass and CRC fail) writes only the
record. A record with the MALFORMED, BUS_ERROR, LENGTH or FRAMING status
holds zero in the selected list position, path metric and normalization
offset.

5.6 Job status word
-------------------

The block writes one 16-byte beat at byte 48 of the job's ring slot when
every other write of the job has its response. Its fields are listed below.

====  =======  ============================================================
Word  Bits     Field
====  =======  ============================================================
0     [3:0]    Job status (Section 6.2)
0     [4]      Done, always 1
0     [13:8]   First candidate whose result write failed
0     [23:16]  Job tag
1     [6:0]    Candidates completed, the records written (Section 4.4)
2, 3           Reserved
====  =======  ============================================================

The status word of an encode job has zero in both candidate fields.

5.7 Encode descriptor
---------------------

The encode descriptor occupies words 0 to 11 of an encode ring slot, as
listed below.

====  =======  ============================================================
Word  Bits     Field
====  =======  ============================================================
0     [3:0]    log2 N, 5 to 10
0     [18:8]   K, CRC length + 1 to N
0     [21:20]  Mode: 0 repetition, 1 puncture, 2 shorten
0     [29:24]  CRC length, 0 to 32
1     [13:0]   E, 1 to 8,192
1     [31:16]  Identifier
2     [31:0]   CRC polynomial
3     [31:0]   CRC initial value
4, 5  [39:0]   Frozen-set table address, 16-byte aligned
6, 7  [39:0]   Sub-block map address, 16-byte aligned
====  =======  ============================================================

6. Status codes
===============

6.1 Candidate status
--------------------

The candidate status codes are listed below.

====  ============  ============================================================
Code  Name          Meaning
====  ============  ============================================================
0     CRC_PASS      Decoded, and the selected path passes the CRC
1     CRC_FAIL      Decoded, and no path passes the CRC
2     EARLY_TERM    Stopped by early termination, no payload
3     MALFORMED     The entry or its tables failed a check, no decode
4     BUS_ERROR     A table or combining read, or a write-back, failed
5     LENGTH        The packet was shorter or longer than E
6     FRAMING       A marked beat arrived inside the packet, or a later job's
                    tag arrived
7     ABORTED       The job was aborted
====  ============  ============================================================

6.2 Job status
--------------

The job status codes are listed below.

====  ============  ============================================================
Code  Name          Meaning
====  ============  ============================================================
0     OK            Every write of the job completed
1     DESC_FORMAT   The descriptor failed a check, no candidate was processed
2     DESC_BUS      The descriptor read failed
3     LIST_BUS      The candidate list read failed
4     RESULT_BUS    A result or payload write failed, see the first failing
                    candidate
5     ABORTED       The job was aborted
6     ENC_LENGTH    The encoder payload packet was not K - c bits long
7     ENC_TABLE     An encoder table read failed or a table failed a check
====  ============  ============================================================

7. Streams
==========

7.1 LLR stream
--------------

Each candidate sends one packet of exactly E LLRs, in list order, sixteen per
beat, and TLAST marks its final beat. LLR e of the packet is lane e mod 16 of
beat e/16. Lanes past E in the final beat are ignored. The first beat of the
first packet of every decode job carries the job-start marker (TUSER[0]) and
the job tag (TUSER[8:1]). Every other beat has TUSER[0] low.

7.2 Binding packets to jobs
---------------------------

At the start of every job, beats are discarded until a marked beat. Beats are
discarded only while a candidate waits for its packet in the receive stage
(Section 7.3), so beats that arrive after reset or between jobs wait in the
buffer until the next job's first candidate reaches that stage. A marked beat
is compared with the expected job's tag as the signed 8-bit difference
d = tag - expected.

- With d = 0 the beat starts the job's first packet.
- With d < 0 the beat belongs to an earlier, failed or aborted job, and it
  and the rest of its packets are discarded up to the next marked beat.
- With d > 0 the expected job ends with the framing status on its current
  and remaining candidates, and the beat is kept for the job it names.

A marked beat inside a job ends that job the same way, with the framing
status, and is then compared as above. After such an end every later
candidate of the job takes no packet and gets the framing status, whatever
its token carries, unless it is aborted. A packet whose TLAST comes before E
LLRs, or which has not ended after E LLRs, gets the length status, and the
stream realigns after the next TLAST. A candidate that fails its checks, or
whose table read fails, still consumes its packet, which is discarded. The
packets of a job whose descriptor or list read fails, or which is aborted,
are discarded at the next job's start.

7.3 LLR flow control
--------------------

The LLR stream enters through a two-beat buffer, and ``s_llr_tready_o`` is
low in reset, in the first cycle after the internal reset ends (Section 2)
and while that buffer is full. The buffer fills when the front end takes no
beat from it. Inside a packet the front end takes one beat per cycle for N of 512
and above, and at least N/32 LLRs per cycle below that, because a beat that
places two LLRs in one bank lane takes one cycle per LLR of that lane. The
last beat of a packet below N = 512 can take its cycles after that packet,
so the first beats of the next packet can wait up to 512/N cycles.
Discarded beats are taken at one per cycle while a candidate is in the
receive stage (Section 7.2).

Candidates pass the front end in list order through three stages. The
prepare stage holds up to two candidates. It takes a token from the job
queue while its second place is free, requests the candidate's combining
read at once, takes a free bank for it and loads the read data into that
bank. The receive stage takes the packet. The finish stage waits for the
last accumulation, performs the write-back, waits for its response and hands
the bank to the decoder. The front end takes the first beat of a packet in
the cycle after the previous packet's last beat only when the conditions
listed below hold. Otherwise it waits until they do, and the buffer fills.

==============================================  ============================================
Condition for the first beat of candidate k     Holds once
==============================================  ============================================
The token of candidate k has arrived            ``cfy_jobq`` has fetched its entry and
                                                tables and checked them
A bank is held for candidate k                  A bank is free. A bank is freed when PCMS
                                                has read it, or when its candidate leaves
                                                the front end with an error status
The combining read of candidate k is complete   Every earlier write-back to an overlapping
(read flag only)                                buffer has its response, and then the read
                                                has returned all of its N/8 beats
The finish stage is free                        The write-back of candidate k - 2 has its
                                                response and its bank has been handed on
==============================================  ============================================

Once the other conditions hold, the first beat of a combined candidate's
packet is taken no later than the fourth cycle after the last beat of its
combining read.

The read of a buffer is requested in two parts, in list order, one buffer
at a time. The body, the first N/8 - 4 beats (none for N = 32), is requested
at once, and its beats wait in the job queue's read buffer while the
candidate has no bank. The tail, the last four beats, is requested only once
the candidate holds its bank and no beat that has arrived ahead of it still
waits in that buffer. A candidate whose bank is freed late therefore waits,
after its buffered beats are loaded, for the read of its tail. The next
buffer is requested after the tail. A bank is held from the cycle it is
taken until PCMS has read it, which is after the load, the packet, the
write-back and its response, and the wait for the decoder. A candidate whose
token carries an error status takes no bank and no combining read, so its
packet waits only for its token and for the finish stage.

Both parts are read with ID 2 in INCR bursts of at most four beats, in
address order, and a burst that would cross a 4 KB boundary is split there
(Section 8). For a buffer at address A the parts cover the bytes listed
below.

====  ===========================  ==============================================
Part  Bytes                        Bursts
====  ===========================  ==============================================
Body  A to A + 2N - 65             N/32 - 1 of four beats, none for N = 32
Tail  A + 2N - 64 to A + 2N - 1    One of four beats
====  ===========================  ==============================================

An abort stops the parts of a combining read that have not been requested.
The front end sees an abort in the second cycle after the ABORT write
completes on APB (the cycle with PSEL, PENABLE and PREADY high). From that
cycle on no candidate of the aborted job requests a part, and none takes a
bank. A part requested before that cycle is read whole, and the beats of a
body are taken from the read buffer and discarded, so the next buffer is
read as usual. The reads of a candidate of an aborted job therefore depend
on how far its read had gone when the abort was seen, as listed below.

=======================================  =====================================
Read when the abort is seen              Parts read on AXI
=======================================  =====================================
Body not requested                       None
Body requested, tail not requested       The body only, never the tail
Tail requested                           Body and tail
=======================================  =====================================

The first row holds for every candidate whose token arrives after the abort
is seen, and for every candidate of a job whose first token had not been
issued. For N = 32 the read is the tail alone, so the candidate reads its
whole buffer or nothing. The tail waits for the bank, so a candidate that
holds no bank when the abort is seen never reads its tail. This is the case
while both banks are held by earlier candidates, for example ones whose
packets have not arrived. A requested part can still wait for the
write-backs it overlaps, for space in the read buffer, for the read
arbitration and for ARREADY, so its bursts may appear on the AR channel
after the ABORT write. Each part is read whole or not at all, and a tail is
never read without its body.

7.4 LLR stall conditions
------------------------

Outside the rate-recovery limit for N below 512 (Section 7.3),
``s_llr_tready_o`` drops only between packets, and only in the cases listed
below. In every other cycle in which a bank is free, the front end takes one
beat per cycle.

- No bank is free. Both banks are held by earlier candidates, or by the
  candidate itself while its combining buffer is loaded. This is the normal
  case when the decoder is behind, and when a candidate's buffer load (N/8
  beats) is longer than the packet ahead of it.
- The candidate's combining buffer overlaps the buffer of an earlier
  candidate whose write-back has no response yet. The read waits for that
  response and then for its N/8 beats.
- The memory read latency is above 12 cycles. The job queue fetches the
  entries and tables of up to five candidates at once. A candidate of
  N = 128 that fetches its own frozen set and map reads six beats, three of
  its list entry (Section 5.2), two of its map and one of its frozen set,
  and the mean interval between such tokens stays below 8 cycles while the
  latency is at most 12 cycles (``unit_jobq_token_rate``). Above that
  latency, packets shorter than the token interval wait for their tokens.
- The job was queued late, so that the reads for its first token, started
  at its TAIL write, end after its first packet could start. These are its
  descriptor, one list entry and its tables, read one after another behind
  the reads of the jobs fetched before it, about three read latencies and 35
  cycles. A job queued after the last token of the job ahead was issued can
  be late, as its first packet can follow the packet of that token. A job
  that the limit of eight jobs in flight fetched later than its TAIL write
  (Section 4.2) has its first token ready before its first packet could
  start (``unit_jobq_flight_l1``, ``unit_jobq_flight_l12`` and
  ``unit_jobq_flight_l30``).

The conditions hold across job boundaries as they do within a list. The
first packet of a job that was queued in time, and the second packet of
every job, wait only as listed above.

Jobs that end without packets (aborted, or with a descriptor or list read
error) still advance the expected tag. The LLR source must therefore never
lag the block by 128 jobs or more, counting such jobs, or a marked beat
would compare as a later tag (Section 7.2).

7.5 Encoder streams
-------------------

Each encode job, including one that fails, consumes exactly one input packet
up to its TLAST. The packet carries K - c payload bits, bit i in bit i mod 64
of beat i/64, with TKEEP marking whole bytes in the final beat. The length
is checked in bytes: a packet whose kept byte count is not ⌈(K - c)/8⌉ gives
the job the ENC_LENGTH status and no output. Bits of the final byte past
K - c are ignored. A successful job sends E code bits, bit e in bit e mod 64 of
beat e/64, with TKEEP marking the bytes that hold code bits and TLAST on the
final beat.

8. AXI4 master
==============

Every burst is INCR with a size of 16 bytes, at most 16 beats long, and never
crosses a 4 KB boundary. Reads and writes carry the IDs listed below, and
reads with different IDs may be outstanding together. Responses of one ID
return in order, as AXI4 requires.

==  ==================================================
ID  Requester
==  ==================================================
0   Descriptors and candidate lists
1   Frozen sets and sub-block maps for the decoder
2   Combining buffer reads and write-backs
3   Encoder descriptors and tables
4   Result records and payloads
5   Job status words
==  ==================================================

A read with an SLVERR or DECERR response on any beat fails that read. A write
with an SLVERR or DECERR response fails that write. The outcome of each
failure is listed in Section 9.

9. Errors
=========

Every error ends in an error status for the affected candidate or job only,
and the queue continues with the next job exact. The outcomes are listed in
the table below.

==================================================  =====================================================
Event                                               Outcome
==================================================  =====================================================
Descriptor fails a check                            Job status DESC_FORMAT, packets discarded at the next
                                                    job start
Descriptor read fails                               Job status DESC_BUS, packets discarded
Candidate list read fails                           Job status LIST_BUS, later candidates dropped
Candidate entry, frozen set or map fails a check    Candidate status MALFORMED, packet discarded
Table read fails                                    Candidate status BUS_ERROR, packet discarded
Combining read or write-back fails                  Candidate status BUS_ERROR
Result or payload write fails                       Job status RESULT_BUS with the first failing candidate,
                                                    result write error cause
Status word write fails                             ERR_CAPTURE holds the ring and index, status word write
                                                    error cause, HEAD still advances
LLR packet length differs from E                    Candidate status LENGTH
Marked beat inside a job, or a later tag            Candidate status FRAMING for the rest of the job
Abort                                               Section 4.4
==================================================  =====================================================

Job status words are written in ring order. A job fetched ahead whose
descriptor fails its checks, or whose descriptor or list read fails, is
reported after the job ahead of it completes, and the job ahead of it is
not affected.

A candidate list read fails on a SLVERR or DECERR response to a beat of
bytes 0 to 47 of an entry. Bytes 48 to 63 are not read (Section 5.2), so an
error there fails nothing. When a candidate list read fails, the candidates
whose entries arrived before the failing beat are processed normally and get
their records. The candidate of the failing entry consumes and discards its
packet and gets no record, because its result address is unknown. Later
candidates are not processed, and their packets are discarded at the next
job start. The job status word counts the records written.

A candidate entry fails its checks when log2 N is outside 5 to 10, K is not
in CRC length + 1 to N, E is 0 or above 8,192, the mode is 3, E < N in
repetition mode, E > N in puncture or shorten mode, an address has bits set
above bit 39 or below bit 4 (the combining buffer address only when a
combining flag is set), the frozen set's non-frozen count is not K, or the
map is not a permutation. A candidate whose result address fails the check
gets no record, is left out of the status word's candidates-completed count,
and is counted in CNT_ERRORS. A descriptor fails its checks when the
candidate count is 0 or above 64, log2 M is 3, q is 0 or above 2^M, the CRC
length is above 32, or the list address is misaligned. These checks use the
values after the defaults are applied.

An encode descriptor gets the DESC_FORMAT status when log2 N is outside 5 to
10, the CRC length is above 32, K is not in CRC length + 1 to N, E is 0 or
above 8,192, the mode is 3, E is out of range against N by mode as for an
entry, or a table address is not 16-byte aligned. It gets the ENC_TABLE
status when a table read fails or a table fails its check, as for an entry.

The reduced capacity (``CFY_REDUCED``, N up to 256 and L up to 4) refuses
the larger sizes. A decode descriptor with log2 L = 3 gets DESC_FORMAT, a
decode entry with log2 N above 8 gets MALFORMED, and an encode descriptor
with log2 N above 8 gets DESC_FORMAT.

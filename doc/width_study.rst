.. ===========================================================================
.. width_study.rst : decoder widths against floating-point decoding
.. ===========================================================================

======================================
Comfrey-SCL Fixed-Point Width Study
======================================

1. Design
=========

The decoder carries 6-bit channel LLRs, 10-bit bank accumulators, 8-bit
messages and 12-bit path metrics (Comfrey-SCL Functional Specification,
Section 6). These widths were checked against the same reference model run at
wider widths and against the floating-point max-log symbol-decision SCL
decoder, which runs the same tree walk, costs, two-stage pruning and tie order
on unquantized LLRs. Every frame is decoded by all three decoders from the
same noise, so the frame error rates compare paired samples.

The frames carry random payloads over BPSK (bit 0 sent as +1) on an AWGN
channel. Eb/N0 is counted per payload bit, so the code rate is (K - c) / E
with E = N in repetition mode. The channel LLR 2y/σ² is multiplied by the
workload's scale, rounded and saturated to a signed 8-bit value, and the
front end then clamps it to 6 bits with a shift of 0. The floating-point
decoder takes the LLR before scaling. The frozen sets come from the
Bhattacharyya bound at the design Es/N0 listed below, with the bit-reversal
sub-block map, a CRC initial value of 0 and identifier 0. A frame is in error
when its status is not CRC pass or its payload differs from the one sent.
Early termination is off.

The workloads are listed in the table below.

==========  =====  ===  ====  ==========  ===  ===  ===  ============  =========
Workload    N      K    c     Generator   L    M    q    Design Es/N0  LLR scale
==========  =====  ===  ====  ==========  ===  ===  ===  ============  =========
long        1,024  480  32    0x1EDC6F41  4    4    4    -1.5 dB       4
blind       512    140  24    0x864CFB    8    4    16   -4.5 dB       6
blind4      512    140  24    0x864CFB    8    4    4    -4.5 dB       6
==========  =====  ===  ====  ==========  ===  ===  ===  ============  =========

The generators are given without their x^c term. The wider decoder uses
10-bit messages, 16-bit path metrics and 12-bit accumulators, with the same
6-bit channel LLR and 20-bit offset.

2. Results
==========

The frame error rates below were produced by ``make model-accuracy`` with
20,000 frames per point and seed 1.

==========  =======  =============  =============  ==============
Workload    Eb/N0    FER, shipped   FER, wider     FER, floating
==========  =======  =============  =============  ==============
long        1.75 dB  0.06355        0.06355        0.06140
long        2.00 dB  0.02475        0.02475        0.02395
long        2.25 dB  0.00755        0.00755        0.00715
long        2.50 dB  0.00255        0.00255        0.00260
blind       1.75 dB  0.03615        0.03615        0.03610
blind       2.00 dB  0.01515        0.01515        0.01480
blind       2.25 dB  0.00605        0.00605        0.00605
blind       2.50 dB  0.00215        0.00215        0.00190
blind4      1.75 dB  0.03630        0.03630        0.03625
blind4      2.00 dB  0.01515        0.01515        0.01480
blind4      2.25 dB  0.00600        0.00600        0.00610
blind4      2.50 dB  0.00215        0.00215        0.00190
==========  =======  =============  =============  ==============

The Eb/N0 at FER 1e-2 is found by linear interpolation of log10 FER between
the two points that bracket it. The loss of each fixed-point decoder against
the floating-point decoder at that rate is listed below.

==========  ================  =============  =============
Workload    Floating, 1e-2    Loss, shipped  Loss, wider
==========  ================  =============  =============
long        2.181 dB          0.010 dB       0.010 dB
blind       2.110 dB          0.004 dB       0.004 dB
blind4      2.111 dB          0.002 dB       0.002 dB
==========  ================  =============  =============

3. Discussion
=============

The shipped widths stay within 0.2 dB of floating-point decoding on both
workloads, with a margin of more than 0.18 dB. The wider decoder made
exactly as many frame errors as the shipped one at every point, although its
deeper messages saturate at 511 instead of 127, so the 8-bit message and
12-bit path-metric widths cost no measurable accuracy. The remaining loss
comes from the 6-bit channel LLR.

About 200 frame errors fall near FER 1e-2, which gives the interpolated
crossings a statistical spread of a few hundredths of a dB. The losses above
are of that order.

With E = N no bank entry sums more than one LLR, so the accumulator width is
not exercised by these workloads. It matters only under repetition and soft
combining, where 10 bits hold up to 16 full-scale receptions before
saturation.

``make model-widths`` runs the same study at 5,000 frames per point for a
quicker check. Neither target runs in CI.

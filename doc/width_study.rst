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

The same frames are also decoded with every fast-node kind enabled
(Comfrey-SCL Functional Specification, Section 4.9), by the fixed-point
decoder at the shipped widths with 128 lanes and by the floating-point
decoder. The fixed-point decoder with fast nodes is held to the same 0.2 dB
against the floating-point decoder without them.

The fast nodes that the frozen sets give are listed in the table below by
size in positions, with the count of each size in parentheses where it is
above one. They cover 832 of the 1,024 positions of long and 336 of the 512
positions of blind.

==========  ========  ====================================
Workload    Class     Sizes
==========  ========  ====================================
long        rate-0    8 (4), 16 (3), 32, 64, 128
long        REP       8 (4), 16 (3), 32, 64
long        rate-1    16 (3), 32 (5)
long        SPC       16 (3), 32 (3)
blind       rate-0    8 (3), 16 (3), 32, 128
blind       REP       8 (3), 16, 64
==========  ========  ====================================

The blind4 workload has the frozen set of blind. At L = 8 and M = 4 no
rate-1 or SPC node fits (Section 4.9 of the specification), so the blind
workloads exercise only rate-0 and REP nodes.

2. Results
==========

The frame error rates below were produced by ``make model-accuracy`` with
20,000 frames per point and seed 1. The last two columns are the decoders
with every fast-node kind enabled.

==========  =======  ========  ========  ========  ==========  ==========
Workload    Eb/N0    FER,      FER,      FER,      FER, fast,  FER, fast,
                     shipped   wider     floating  shipped     floating
==========  =======  ========  ========  ========  ==========  ==========
long        1.75 dB  0.06355   0.06355   0.06140   0.06330     0.06140
long        2.00 dB  0.02475   0.02475   0.02395   0.02470     0.02395
long        2.25 dB  0.00755   0.00755   0.00715   0.00755     0.00715
long        2.50 dB  0.00255   0.00255   0.00260   0.00250     0.00260
blind       1.75 dB  0.03615   0.03615   0.03610   0.03615     0.03610
blind       2.00 dB  0.01515   0.01515   0.01480   0.01515     0.01480
blind       2.25 dB  0.00605   0.00605   0.00605   0.00605     0.00605
blind       2.50 dB  0.00215   0.00215   0.00190   0.00215     0.00190
blind4      1.75 dB  0.03630   0.03630   0.03625   0.03630     0.03625
blind4      2.00 dB  0.01515   0.01515   0.01480   0.01515     0.01480
blind4      2.25 dB  0.00600   0.00600   0.00610   0.00600     0.00610
blind4      2.50 dB  0.00215   0.00215   0.00190   0.00215     0.00190
==========  =======  ========  ========  ========  ==========  ==========

The Eb/N0 at FER 1e-2 is found by linear interpolation of log10 FER between
the two points that bracket it. The loss of each decoder against the
floating-point decoder without fast nodes at that rate is listed below.

==========  ==============  ========  ========  ==========  ==========
Workload    Floating,       Loss,     Loss,     Loss, fast  Loss, fast
            1e-2            shipped   wider     shipped     floating
==========  ==============  ========  ========  ==========  ==========
long        2.181 dB        0.010 dB  0.010 dB  0.010 dB    0.000 dB
blind       2.110 dB        0.004 dB  0.004 dB  0.004 dB    0.000 dB
blind4      2.111 dB        0.002 dB  0.002 dB  0.002 dB    0.000 dB
==========  ==============  ========  ========  ==========  ==========

3. Discussion
=============

The shipped widths stay within 0.2 dB of floating-point decoding on both
workloads, with a margin of more than 0.18 dB. The wider decoder made
exactly as many frame errors as the shipped one at every point, although its
deeper messages saturate at 511 instead of 127, so the 8-bit message and
12-bit path-metric widths cost no measurable accuracy. The remaining loss
comes from the 6-bit channel LLR.

The fast nodes cost no measurable accuracy either. With every kind enabled
the fixed-point decoder stays within 0.2 dB on every workload, with the same
losses as without fast nodes. On the long workload it made up to five frame
errors fewer per point than the shipped decoder without them, and on the
blind workloads exactly as many. The floating-point decoder made the same number of frame errors with
and without fast nodes at every point.

About 200 frame errors fall near FER 1e-2, which gives the interpolated
crossings a statistical spread of a few hundredths of a dB. The losses above
are of that order.

With E = N no bank entry sums more than one LLR, so the accumulator width is
not exercised by these workloads. It matters only under repetition and soft
combining, where 10 bits hold up to 16 full-scale receptions before
saturation.

``make model-widths`` runs the same study at 5,000 frames per point for a
quicker check. Neither target runs in CI. ``make model-accuracy`` took about
10 minutes with two threads. It fails when the shipped decoder, with or
without fast nodes, loses more than 0.2 dB, or when the points do not
bracket FER 1e-2.

Decoder accuracy
================

The decoder arithmetic (8-bit APP values, 6-bit check-to-variable messages, normalization
rounded down in sixteenths) must cost no more than 0.25 dB against a floating-point layered
normalized min-sum decoder with the same normalization table, iteration limit and layer
order. The gap is measured as the difference in Eb/N0 at a block error rate of 10%, at two
code rates per base graph. ``make accuracy`` runs the measurement
(``dv/accuracy/accuracy.py``) and fails when a gap exceeds 0.25 dB or a point cannot be
measured.

Method
------

Transport blocks are built with py3gpp (CRC attachment, segmentation, LDPC encoding and
rate matching at redundancy version 0, full circular buffer). Each code uses one code
block. A pool of 48 encoded transport blocks per code is drawn from a fixed seed, and every
simulated block takes one of them with fresh noise, which is valid because the channel and
both decoders are symmetric.

The bits are mapped to QPSK as in 3GPP TS 38.211 section 5.1.3 and sent over AWGN with
``Es = 1``. The receiver computes the exact per-bit LLR ``2 sqrt(2) y / N0``. The
floating-point decoder takes these LLRs unquantized, with filler positions at 1e6. The
bit-true model takes ``clip(round(4 * LLR), -128, 127)`` as its 8-bit soft bits, that is a
scale of 4 per natural-log unit, and runs the model's own rate recovery, combining and
decoder input. Both decoders see the same noise on every block.

Both decoders run early termination with the transport-block CRC and the same stop and
pass rules. A block counts as an error unless the decoder reports a pass and its ``K'``
hard decisions equal the transmitted ones. Eb/N0 is ``Es/N0 / (2 A / G)``. The search
steps Eb/N0 by 0.2 dB from a start point per code until both decoders have a point on
each side of 10%, and the crossing is interpolated linearly in log BLER between the two
points around it.

========================= ==============================================================
Setting                   Value
========================= ==============================================================
modulation, channel       QPSK, AWGN
blocks per point          3,000
iteration limit           10
normalization table       11, 11, 12, 12, 12, then 13 (sixteenths)
adaptive normalization    off
soft-bit scale            4 per LLR unit, 8-bit saturation
layer order               the layer order table used by the design
seeds                     fixed
run time                  3 to 6 minutes on two processes
========================= ==============================================================

Results
-------

Measured by ``make accuracy``. A positive gap means that the bit-true decoder needs more
Eb/N0 than the floating-point one.

============ ==== ==== ===== ====== ================ ============= ========
Code         A    G    Zc    A/G    bit-true (dB)    float (dB)    gap (dB)
============ ==== ==== ===== ====== ================ ============= ========
BG1          1320 3960 64    0.333  1.056            1.169         -0.113
BG1          1320 1980 64    0.667  2.403            2.417         -0.014
BG2          1000 5000 104   0.200  0.846            0.961         -0.115
BG2          1000 2000 104   0.500  1.687            1.679         0.008
============ ==== ==== ===== ====== ================ ============= ========

Every gap is within 0.25 dB. At the low rates the bit-true decoder is about 0.1 dB better
than the floating-point one. Rounding the normalized magnitude down removes up to one
step from each message, which acts as a small offset on top of the normalization and
helps min-sum on high-degree checks. At the high rates the two agree within the
measurement's resolution.

Compressed soft-buffer storage
------------------------------

A compressed soft buffer is requantized once per transmission, so its cost shows in the
combined decode that reads it. Each block is therefore sent twice at the same Es/N0.
Redundancy version 0 is received, decoded and stored, and redundancy version 2 is then
combined with the stored buffer and decoded. The stored buffer is the write-back of the first decode in each
format, at the scale that the decoder arithmetic chapter recommends for soft bits at 4 steps
per LLR unit (8-bit, 6-bit at ``k`` = 1, 4-bit at ``k`` = 2), fixed before the run. Only
blocks whose first decode failed are counted, because a block that passes cancels its
write-back. The quantization, iteration limit, normalization table and blocks per point are
those of the settings above, and the bit-true model runs every step. Eb/N0 is that of one
transmission, ``Es/N0 / (2 A / G)``. The search steps by 0.1 dB, and a bracket whose upper
point saw no error is halved, down to 0.02 dB, because the interpolation in log BLER needs a
nonzero rate.

Each compressed format must come within 0.1 dB (6-bit) or 0.5 dB (4-bit) of 8-bit storage
at a combined block error rate of 10%, and ``make accuracy`` also fails when a format misses
its target or a crossing cannot be measured. The figures below were measured by ``make accuracy``,
whose whole run took 1,085 s on two processes. Every first decode failed at the points that
give these crossings, so every block of them counted. A positive gap means that the
compressed format needs more Eb/N0 than 8-bit storage.

============ ===== ====== ================ ================ ================ ========== ==========
Code         A     G      8-bit (dB)       6-bit k=1 (dB)   4-bit k=2 (dB)   6-bit gap  4-bit gap
============ ===== ====== ================ ================ ================ ========== ==========
BG1 R=2/3    8,424 12,636 -2.089           -2.053           -2.000           0.036      0.089
BG2 R=1/2    1,000 2,000  -2.091           -2.055           -2.005           0.036      0.086
============ ===== ====== ================ ================ ================ ========== ==========

Both formats are within their targets on both codes.

Limits
------

The decoder study covers QPSK, one code block per transport block, redundancy version 0
without combining, and lifting sizes 64 and 104. The storage study covers one combining
step at the recommended scales, on the two codes above. Neither covers the adaptive
normalization option, higher-order modulation, or the largest lifting size, where the
message and APP saturation are reached more often at high rates. The soft-bit scale is
fixed at 4. Because the normalized magnitude is rounded down, soft bits of only a few steps give
messages of zero, so the demapper should use most of the 8-bit range.

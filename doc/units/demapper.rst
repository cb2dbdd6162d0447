Soft demapper
=============

``tnd_demapper`` turns each corrected symbol from carrier recovery into max-log
LLRs, scales them by the symbol's noise estimate and saturates them to 5 bits.
It takes one symbol a cycle and emits one ``llr_beat_t`` per symbol, with the
symbol's ``first``, ``last``, ``job`` and ``code``. It is a seven-stage
pipeline that stalls as a whole when ``i_llr_ready`` is low. It uses six
multipliers wider than 8 by 8 (two for the inner 16APSK ring, four for the
noise scaling) and no RAM.

Constellations
--------------

Symbols arrive normalized so that the unique word has radius 256 (see
``carrier.rst``). The points p and their labels are below. Bit j of the label
is the j-th transmitted bit of the symbol and goes to ``llr[j]``; ``n_bits`` is
2, 3 and 4 for QPSK, 8PSK and 16APSK. The reserved modulation code is treated
as QPSK.

QPSK (Gray): label L has p = (181 (1 - 2 L[0]), 181 (1 - 2 L[1])), so bit 0 is
set when I is negative and bit 1 when Q is negative, as for the unique word.

8PSK (Gray): point k = 0..7 lies at angle k pi/4 with label k xor (k >> 1).
In integer form p_k = (256, 0), (181, 181), (0, 256), (-181, 181), (-256, 0),
(-181, -181), (0, -256), (181, -181).

16APSK (4+12): the outer ring has radius 256 and twelve points at angles
pi/12 + k pi/6, the inner ring radius r1 and four points at pi/4 + k pi/2.
Label bit 0 is set when I < 0 and bit 1 when Q < 0. Bits 3 and 2 select the
point within a quadrant: 01 for the outer point 15 degrees from the I axis, 00
for the outer point at 45 degrees, 10 for the outer point 15 degrees from the Q
axis and 11 for the inner point. In the first quadrant the outer points are
(247, 66), (181, 181) and (66, 247), and the inner point is (r1c, r1c); the
other quadrants follow by the signs of I and Q.

Ring ratio
----------

``ring_ratio`` of the symbol (``i_sym.ring_ratio``, the burst's copy) is the
outer-to-inner radius ratio gamma in unsigned Q2.6
(gamma = ring_ratio / 64). Values below 64 are treated as 64. With
rr = max(ring_ratio, 64):

* r1 = floor((2 * 16384 + rr) / (2 rr)), the inner radius (256 / gamma),
* r1c = floor((2 * 11585 + rr) / (2 rr)), its component (r1 / sqrt(2)),
* r1sq = floor((2^29 + rr^2) / (2 rr^2)), its square.

The configuration is read for every symbol.

LLR computation
---------------

For every point p the metric is ``m(p) = 2 (y_i p_i + y_q p_q) - E(p)``, where
the point energy E(p) is 65536, except r1sq for the inner ring of 16APSK.
Products with the fixed coordinates are exact. For bit j,
``D_j = max(m over labels with bit j = 0) - max(m over labels with bit j = 1)``,
which is the max-log difference of squared distances, so a positive value
favours bit 0.

The symbol's noise variance relative to the unique word's power is
sigma^2 = 2^(noise_shift - 16 + noise_mant/16), so the natural LLR
D_j / (65536 sigma^2) equals D_j 2^(-noise_shift - noise_mant/16). With
NT[m] = round(2^15 2^(-m/16)):

.. code-block:: text

   32768 31379 30048 28774 27554 26386 25268 24196
   23170 22188 21247 20347 19484 18658 17867 17109

the LLR is llr[j] = sat15((D_j * NT[noise_mant] + 2^(s-1)) >>> s) with
s = 15 + noise_shift, where sat15 limits to -15..15. One LLR step is one
natural-log unit. ``llr[j]`` is 0 for j >= ``n_bits``.

Ports
-----

=============  =====  ============================================================
Port           Dir    Description
=============  =====  ============================================================
i_cfg          in     not used
i_sym          in     symbols, valid/ready
o_sym_ready    out    high when the pipeline can take a symbol
o_llr          out    one beat per symbol, valid/ready
i_llr_ready    in     beat taken when valid and ready
o_prot         out    tmr_err of the pipeline flags, sbe, dbe and fatal are 0
=============  =====  ============================================================

``o_sym_ready`` is low during reset. The valid flags of the pipeline are the
only control state, and they are triplicated.

Carrier recovery
================

``tnd_carrier_recovery`` takes one detected and timing-corrected burst at a
time from the job manager, reads its symbol chain from the burst buffer,
removes carrier phase and frequency, normalizes the amplitude and hands the
data symbols to the demapper together with a noise scale. When the burst ends
it reports the Es/N0 estimate and the carrier frequency estimate. Jobs are
taken strictly in the order offered on ``i_job``. The unit has no RAM. It
keeps the unique-word symbols of every burst in flight in its UW store. It uses
seven multipliers wider than 8 by 8 (four in the derotator, two in the gain
stage, one shared by the reference estimator).

All arithmetic is two's complement. ``x >>> s`` is an arithmetic right shift
(floor). ``wrapN(v)`` keeps the low N bits of v and reads them as a signed
N-bit value. Phases are unsigned 24-bit values in which 2^24 is one turn;
frequencies are 24-bit values in the same unit per symbol and wrap like phases.
Angles from the CORDIC are 16-bit values in which 2^16 is one turn.

Burst layout
------------

A burst in the symbol chain has ``n_data`` data symbols and
``NP = floor(n_data / 256)`` pilot blocks. Symbol positions n count from the
first unique-word symbol, which is entry 0 of the chain. Data segments D_k and
pilot blocks P_k exist for k < NP, and a final segment D_NP exists when
``n_data`` is not a multiple of 256.

==================  ==============  ===============  =================
Block               First position  Length           Reference anchor
==================  ==============  ===============  =================
unique word         0               64               32
data segment D_k    64 + 272k       256              none
pilot block P_k     320 + 272k      16               328 + 272k
final segment D_NP  64 + 272 NP     n_data - 256 NP  none
==================  ==============  ===============  =================

Symbol m of the unique word (m = 0..63) is the QPSK point (s_i + j s_q)/sqrt(2)
with s_i = -1 if bit 2m of the word's table entry is set and +1 otherwise, and
s_q = -1 if bit 2m+1 is set. The word is the one the correlator took for the
burst, read from the UW store (see UW store). Pilot symbol m
(m = 0..15) of every pilot block equals unique-word symbol m. The data
constellations and bit labels are those of the demapper (``demapper.rst``).
The outer ring of 16APSK has the radius of the unique word and pilots.

A chain entry holds one symbol as 8-bit I (low byte) and Q. Entry n is in page
number floor(n / 64) of the chain, word floor(n / 32) mod 2 of that page, at
bits [16e+15:16e] with e = n mod 32. The chain must hold at least
64 + n_data + 16 NP entries. Pages past the one that holds the last of them
are not read and are not freed by this unit.

Reading and page release
------------------------

Two cursors walk the chain. The reference cursor reads the unique word and the
pilot blocks, the data cursor reads the data segments. Both start at
``job.head``. When the next word a cursor needs lies on a later page, the
cursor issues a link read (``link = 1``) and moves to the returned page when
the response arrives. Reads
follow the processing order below, so a pilot block is read before the data
segment that precedes it in the chain. At most four word reads are
outstanding or buffered.

Each link of the chain is read once. When a link response arrives and the
other cursor is on the link's page or an earlier one, the returned page is
also pushed into a link queue (8 x 11, triplicated). A cursor that needs a
link the other cursor has already passed issues no read. It waits until every
read of the burst has returned and then moves to the page at the head of the
link queue, which it pops. The wait stands in for the link response, so the
page it leaves is freed under the same rule as below. The link queue is
emptied when a burst starts. At most five links are queued, because a pilot
block lies at most five pages past the end of the data segment before it.

When a cursor moves off page p and the other cursor is already on a later page
of the chain, p is freed with one ``o_page_free`` pulse (head = tail = p). The
move happens on the link response, or from the link queue once the reads have
returned, so after every word of p has arrived. When
all reads of the burst have returned, the pages from the rear cursor's page to
the front cursor's page are freed with one pulse (head = rear page, tail =
front page, a single page when both are on it). Every page of the burst is
thus freed exactly once.

The SECDED flags of every word response are ORed into ``o_rsp.sbe`` and
``o_rsp.dbe``. The buffer counts its own errors, so they are not pulsed on
``o_prot``. Every word and every link of the chain is read once, so each
error in them is counted once.

A link response with ``dbe`` cannot be followed. The cursor stays on its page
(later reads of that cursor return the same page's words), ``o_rsp.dbe`` and
``o_rsp.ctrl`` are set, and no further page of the burst is freed, neither on
a cursor move nor at the end. Freeing a page reached through a broken link
could free a page another burst owns, so the burst's remaining pages stay out
of use until reset instead. No link of the burst is read after the broken
one. A cursor that needs a link then steps its page index without a read and
stays on its page, so the buffer reports the error once. The burst still
sends its full number of symbols, and the buffer drops it when the response
arrives.

The read tags (8 x 12), the link queue and the first and last entry of every
returned word (4 x 10) are held in triplicated queues (``tnd_tmr_fifo``). Every word of such
a queue is a ``tnd_tmr_reg``, so an upset of any number of bits in one copy is
outvoted and repaired in the next cycle and counts once in ``CNT_TMR``. The
512 data bits of the returned words are a data queue of four words without a
code. The symbols towards the demapper are held in a four-word
``tnd_ecc_fifo`` of I, Q, noise_shift and noise_mant (29 data bits), beside a
triplicated queue of their ``first`` and ``last`` flags. ``o_sym`` takes job,
modulation, code and ring_ratio from the burst in progress, because the queue
drains before the next job is accepted. A single-bit error in the symbol
queue is corrected and pulsed on ``o_prot.sbe`` when the symbol leaves. A
symbol that leaves with a double-bit error goes out as read, sets
``o_rsp.dbe`` and pulses ``o_prot.dbe``. No read, page release or symbol
framing is steered by a word with a code, so a double-bit error in a queue of
the unit never stalls it or frees a page. ``o_rsp`` waits until the symbol
queue has drained, so it carries the flags of every symbol of its burst.

UW store
--------

``tnd_cr_uw_store`` holds eight places of 128 bits in triplicated registers.
A map gives the place of each active UW. After reset place u holds UW u
(all zero, like the active table), and places 4 to 7 are free. Every job has
a hold entry of a valid bit, a generation bit and a place number, also
triplicated (128 x 5 bits). A place is in use when a valid hold names it, and it is free when it
is neither mapped nor in use and was not mapped in the previous cycle. The
in-use vector is registered, so a release frees its place two cycles later.

A switch is seen as a change of ``i_bank``, in the cycle in which
``i_uw_table`` first shows the new symbols. The store then works in three
steps:

1. In the switch cycle each UW's active symbols are compared with its mapped
   place, and the result is registered.
2. In the next cycle, for UW 0 to 3 in turn, a UW that changed takes the
   lowest free place that a lower UW has not taken. The place is written with
   the UW's active symbols and the map points at it. A changed UW that finds no
   place is left without one (``unsaved``), and its map keeps the old place.
3. The new map is seen from the cycle after.

An unsaved UW takes a place by the same rule in every cycle other than the
switch cycle, with the active symbols of that cycle. A switch clears ``unsaved`` of a UW whose
active symbols equal its mapped place again.

``i_uw_take`` is the request that the correlator takes, valid in the cycle
of the take. The take passes two registers, so its hold is set with the map
that the take's symbols gave, also when the take falls in the switch cycle.
The hold records the job's generation bit and is valid with the mapped place,
or not valid when the UW is unsaved. A hold is released in three cases:

* ``o_rsp`` carries its job with the hold's generation bit,
* ``i_det`` reports its job not detected with the hold's generation bit,
* ``i_job_free`` frees its job, unless carrier recovery is working on that
  job, whose hold then stays until its ``o_rsp``.

Every job that ends, by whatever route, is freed once, so no hold outlives
its job. A result of an earlier use of the job, which a watchdog ended,
never releases the hold of the next use. A take of the same job in the same
cycle wins over a release.

The place of the job in progress is looked up from its hold and registered,
and the reference symbols of every slot come from that place. A job whose
hold is not valid in the cycle its response is built gets ``ctrl`` and
``dbe`` in the response, so the buffer drops it with cause 6. The burst is
still processed in full, and egress discards its codeword.

Processing order
----------------

The symbols pass one at a time through a pipeline that advances by one slot
at a time. A slot carries a symbol or a bubble, and the sequence of slots of a
burst is fixed:

1. the 64 unique-word symbols, then 4 bubbles, then the unique-word estimate;
2. for k = 0 .. NP-1: the 16 symbols of P_k, 4 bubbles, the pilot estimate,
   then the 256 symbols of D_k;
3. the symbols of D_NP if present;
4. 20 bubbles, then the response.

The pipeline stalls between slots (waiting for reads, for the estimator, or for
room towards the demapper) but the order of slots never changes. The
decision-directed loop is defined on slot numbers: the phase given to the
symbol in slot q includes the loop updates of every data symbol in slots
q' <= q - 21 and of no other (DD delay 21 slots).

Each symbol gets a phase theta at the moment its slot enters the pipeline.
Reference symbols (unique word and pilots) use the predicted phase psi, data
symbols use the interpolated phase plus the loop phase. Both are accumulated:
after every symbol of a block, the block's accumulator grows by the block's
frequency f_use.

Reference estimate
------------------

Every reference symbol is derotated by its phase (next section) to
y = (y_i, y_q), and with the known symbol's signs

* C_i += y_i s_i + y_q s_q, C_q += y_q s_i - y_i s_q,
* E += x_i^2 + x_q^2 (x is the 8-bit input symbol, not derotated).

C and E are cleared at the start of every block. For the unique word, C is
saved as C1 after symbol 31 and cleared, so C holds C2 (symbols 32..63) at the
end, and E runs over all 64 symbols. C components need 20 bits.

The angle and magnitude of C come from a vectoring CORDIC. With X = C_i,
Y = C_q, Z = 0, if X < 0 then X = -X, Y = -Y and Z = 32768. Then for
i = 0..15, with A = (8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5,
3, 1, 1, 0):

* if Y >= 0: X' = X + (Y >>> i), Y' = Y - (X >>> i), Z' = Z + A[i],
* else: X' = X - (Y >>> i), Y' = Y + (X >>> i), Z' = Z - A[i],

with X and Y 24 bits wide and Z 16 bits, wrapping. The angle is alpha = wrap16(Z)
and M = X. The CORDIC gain is removed with Mc = (M * 19898 + 16384) >> 15, and
the block's signal energy is Q = (Mc^2 + 2^(s-1)) >> s with s = 7 + log2(N),
N = 32 for a unique-word half and 16 for a pilot block.

Phase and frequency
-------------------

f0 = job.coarse_freq * 256 (24-bit). The symbols of the unique word use
psi = n * f0 (n = 0..63). From its two halves:

* d = wrap16(alpha2 - alpha1),
* F_UW = wrap24(f0 + d * 8),
* Phi_UW = wrap24(32 f0 + alpha1 * 256 + d * 128).

The anchor becomes (Phi_a, F_a) = (Phi_UW, F_UW). Pilot block P_k uses
psi(first symbol) = Phi_a + G_k F_a with G_0 = 288 and G_k = 264 for k >= 1,
then steps by F_a. Let psi0 be that first value and alpha the block's angle.
Then

* Phi_b = wrap24(psi0 + 8 F_a + alpha * 256),
* F_b = wrap24(F_a + ((alpha * R_k + 2048) >>> 12)) with R_0 = 3542
  (2^20/296) and R_k = 3855 (2^20/272) for k >= 1.

Data segment D_k (k < NP) starts at theta_i = Phi_a + H_k F_b with H_0 = 32 and
H_k = 8 for k >= 1, and steps by f_use = F_b, which interpolates linearly
between the two anchors. After D_k the anchor becomes (Phi_b, F_b). The final
segment D_NP has no following pilot block and is extrapolated from the last
anchor: it starts at Phi_a + H_NP F_a and steps by F_a, so it uses the
pilot-to-pilot frequency of the last interval (the unique-word frequency when
NP = 0). All products with constants are wrapped to 24 bits.

Gain and notch steps
--------------------

When ``job.step`` is set the AGC gain or a notch changed at sample offset
``job.step_offset`` from the planned start, which is symbol position
n_s = step_offset >> 1, with ``step_offset`` read as an unsigned 13-bit value,
so a step before the planned start never re-references. The first pilot block P_k whose first position is
>= n_s re-references the burst (no re-reference when none exists). For that
block F_b = F_a (the straddling pair is not used for frequency), and the new
amplitude comes from the block itself. In the data segment D_k before it,
symbols at positions n < n_s keep the old anchor, gain and phase, and symbols
at n >= n_s use Phi_b - 264 F_a + (n - 64 - 272k) F_a, which is extrapolated
backwards from P_k, with the new gain. From D_k on the new gain stays.

Amplitude and gain
------------------

The amplitude reference is V = Mc1 + Mc2 with N = 64 after the unique word,
and V = Mc with N = 16 at a re-referencing pilot block. Let e be the position
of the leading one of V (e = 0 and V treated as 1 when V = 0) and
f = ((V << 6) >> e) mod 64. Then g_mant = RG[f] and
g_shift = min(31, max(1, 7 + e - log2(N))), with RG[f] = round(2^15 sqrt(2) /
(1 + (f + 0.5)/64)):

.. code-block:: text

   45982 45280 44599 43938 43297 42674 42068 41480 40908 40351 39810 39282
   38769 38269 37781 37306 36842 36390 35949 35519 35098 34688 34287 33895
   33512 33138 32772 32413 32063 31720 31384 31056 30734 30419 30110 29807
   29511 29220 28935 28655 28381 28112 27848 27589 27335 27085 26840 26599
   26363 26131 25902 25678 25458 25241 25028 24819 24613 24410 24211 24015
   23822 23632 23445 23261

This scales the unique word to radius 256 at the output.

Derotation and output
---------------------

Let p = theta >> 12 (12 bits) and (c, s) the cosine and sine of ``tnd_sincos``
for p, the quarter-wave table of the front-end page. The derotated symbol is

* y_i = (x_i c + x_q s + 512) >>> 10,
* y_q = (x_q c - x_i s + 512) >>> 10,

and for a data symbol the output is
o_i = sat511((y_i * g_mant + 2^(g_shift-1)) >>> g_shift), likewise o_q, where
sat511 limits to -511..511. ``o_sym`` carries o_i and o_q with the job's
modulation and code and the noise scale that was current when the symbol's
slot entered the pipeline. ``first`` marks the first and ``last`` the last
data symbol of the burst.

Decision-directed loop
----------------------

The output symbol (o_i, o_q) is measured with a 12-iteration vectoring CORDIC
(the reference CORDIC with i = 0..11 and 14-bit X, Y). From its angle a and
magnitude m the phase error e (16-bit) is

============  ====================================================================
Modulation    Error
============  ====================================================================
QPSK          wrap14(a - 8192)
8PSK          wrap13(a)
16APSK inner  wrap14(a - 8192), when m < T
16APSK outer  (w >>> 4) + (w >>> 6) with w = wrap16(12 a - 32768), when m >= T
============  ====================================================================

with T = ((256 + r1) * 843 + 512) >> 10 and r1 the inner radius of the
demapper. Reserved modulation codes are treated as QPSK.

Every data symbol carries the loop phase it was derotated with,
v = dd_phase >> 8 (16 bits) in its slot. When its error arrives, the error is
moved to the loop's present phase,
eps = wrap16(e + v - (dd_phase >> 8)), with dd_phase the value before this
update. With u = eps * 256, kp = cr_kp_shift and ki = cr_ki_shift of the job,
ki_used = max(ki, 2 kp + 1), P = u >>> kp when kp is not 0 (else 0) and
I = u >>> ki_used when kp and ki are not 0 and ki_used <= 15 (else 0). Each
data symbol updates, in slot order,

* dd_phase = wrap24(dd_phase + dd_freq + P),
* dd_freq = wrap24(dd_freq + I).

Both start at 0 for every burst, and a data symbol's phase is
theta = wrap24(theta_i + dd_phase).

Moving the error to the present phase removes the 21-slot delay from the
loop, so it behaves as an undelayed second-order loop with gains 2^-kp and
2^-ki_used. Such a loop is stable when the integral gain is below the
proportional gain, and it is damped (damping factor 0.7 or more) when the
integral gain is at most half the square of the proportional gain, which
ki_used ensures. In the fixed-point model ``dv/py/dd_loop.py`` (3.6 degrees
of phase noise a symbol, start 18 degrees off, 3,000 symbols) the rms phase
error over the last 1,000 symbols stayed at or below 4.5 degrees for every kp
from 1 to 10 and every ki. For kp of 11 or more the loop had not yet pulled in
the start offset. Without moving the error, kp of 3 or less, and kp of 7 or
more with ki = 11, gave about 25 degrees, that is no tracking. A constant frequency left by the interpolation appears as a phase
lag of 21 times that frequency in the loop's error until the integral term has
taken it up. The pilot interpolation already removes a constant frequency
offset, so the loop mainly tracks phase noise and the residual slope of the
final segment. The reset values kp = 6 and ki = 13 are meant for every
modulation. Small shifts widen the loop, which follows faster and lets more
noise through.

Noise and Es/N0
---------------

The noise and signal totals SE and SQ are taken from the pilot blocks,
because the unique word is received while timing recovery is still pulling
in and its intersymbol interference would be counted as noise. The totals
are 28-bit unsigned values, and every reference estimate updates them after
its own block as follows:

=====================  ==========================================  ==
Estimate               Update                                      c
=====================  ==========================================  ==
unique word            SE = E, SQ = Q1 + Q2                        5
pilot block P_0        SE = E, SQ = Q                              4
pilot block P_k, k>=1  SE += E, SQ += Q                            4
=====================  ==========================================  ==

A burst with NP >= 1 therefore reports an estimate from its pilot blocks
only, and every one of its data symbols (D_0 is processed after P_0) is
demapped with a noise scale from the pilots. A burst with NP = 0 keeps the
unique word's estimate. The value c is log2 of the block length N of the
totals, and it is taken from the estimate being made.

The coherent term Q of a block of N symbols also holds the noise of about one
symbol, so SE - SQ holds N - 1 symbols of noise a block. The estimator
corrects both totals with one shift:

* D = SE - SQ when SE > SQ, else D = 0,
* Pn = max(D + (D >> c), 1),
* Ps = SQ - (D >> c) when SQ > (D >> c), else Ps = 1.

With LOG(v) = 16 e + LT[((v << 5) >> e) mod 32] for the leading
one e of v, where LT[f] = round(16 log2(1 + (f + 0.5)/32)):

.. code-block:: text

   0 1 2 2 3 4 4 5 5 6 7 7 8 8 9 9 10 10 11 11 11 12 12 13 13 14 14 14 15 15 15 16

After every update of the totals, L, the noise scale and esn0 below are
computed again. L = LOG(Pn) - LOG(Ps) is log2 of the noise-to-signal ratio in sixteenths.
The noise scale is noise_shift = (L >>> 4) + 16 and noise_mant = L mod 16,
clamped to (0, 0) below and (31, 15) above, so the normalized noise variance
is 2^(noise_shift - 16 + noise_mant/16) of the unique word's power.
The Es/N0 estimate is esn0 = sat8(-((771 L + 512) >>> 10)) in units of 0.25 dB,
signed, where sat8 limits to -128..127. It is the ratio of the pilot symbol
power to the noise power per symbol.

The accuracy below was measured with a C model that follows this section
(``make esn0-sweep`` on commit 3374a7b) on bursts of the (64,57) code, which have
pilot blocks, four bursts a point at start offsets of 0, 0.2, -0.3 and 0.45
symbol, every 3 dB from 0 to 30 dB, with the timing loop shifts 2 and 7.

========  ===========================  =====================  ======================
Mod.      Mean error, 6 to 18 dB       Spread (rms), largest  Lowest at 21 to 30 dB
========  ===========================  =====================  ======================
QPSK      -0.16 dB                     0.39 dB, 0.75 dB       20.25 dB
8PSK      -0.42 dB                     0.60 dB, 1.50 dB       19.75 dB
16APSK    -0.40 dB                     0.79 dB, 1.75 dB       19.50 dB
========  ===========================  =====================  ======================

Above about 20 dB the estimate levels off (26 to 30 dB reported at 30 dB),
because the residual phase and timing errors of the pilot blocks then exceed
the channel noise. At 0 and 3 dB the timing loop lost the symbol in some
bursts and the estimate is not usable.

Bursts with one pilot block and bursts without one were measured at the top
level with ``make esn0-top`` (commit 46b57c9). The target runs the C model of
the whole block, whose header esn0 the top-level tests hold equal to the
RTL's, on 100 cases built like that of ``top-esn0_accuracy`` (seeds 100 to
199). Each case sends five bursts a carrier at one Es/N0 from 0 to 30 dB:
QPSK and 8PSK with code 4 and 16APSK with code 1, which have one pilot block,
and 16APSK with code 4, which has none. Every burst starts up to half a
symbol early or late at random, every carrier opens at the AGC target, and
the timing loop shifts are 3 and 13. The error is the header esn0 less the
Es/N0 sent, over the bursts that were decoded or failed their CRC, in dB as
mean / rms / largest:

==========  ======================  ======================  ======================  ======================
Es/N0       QPSK, NP 1              8PSK, NP 1              16APSK, NP 1            16APSK, NP 0
==========  ======================  ======================  ======================  ======================
0 dB        -3.25 / 7.21 / 32.00    -2.91 / 6.82 / 32.00    -2.90 / 6.53 / 32.00    -6.91 / 11.36 / 32.00
5 dB        -0.15 / 2.02 / 13.00    -0.07 / 1.87 / 13.75    -0.05 / 1.92 / 12.75    -2.07 / 3.09 / 15.50
10-20 dB    -0.01 / 1.25 / 4.75     +0.06 / 1.25 / 6.75     +0.01 / 1.23 / 6.25     -3.21 / 4.37 / 13.75
25 dB       -0.49 / 1.84 / 6.75     -0.52 / 1.77 / 6.75     -0.51 / 1.73 / 6.75     -8.23 / 9.48 / 16.50
30 dB       -2.02 / 3.18 / 7.25     -1.65 / 2.85 / 6.75     -1.79 / 2.98 / 7.75     -11.93 / 13.25 / 22.75
==========  ======================  ======================  ======================  ======================

The totals of a single 16-symbol pilot block hold 15 symbols of noise, so
from 10 to 20 dB the estimate spreads by about 1.25 dB rms, without bias and
whatever the modulation or start offset. At 0 dB 20 to 34 of the 500 bursts
of each column gave no result, and readings go down to -32 dB. At 30 dB about
one burst in six has SE <= SQ and reads 31.75 dB, and the others read low.
Without a pilot block the estimate comes from the unique word, which is
received while the timing loop pulls in, so it reads low. It reads lowest for
start offsets from a quarter to three quarters of a sample (mean error -5.1
dB there against -1.3 dB elsewhere, 10 to 20 dB), where the coarse frequency
by which the unique word is derotated is least accurate. These figures are
measurements. The target of ``top-esn0_accuracy`` is that of
``doc/verification.rst`` (Tests), and ``doc/known_issues.rst`` gives where
it is missed.

Response
--------

``o_rsp`` is a one-cycle pulse after the last bubble of the burst, once every
read of the burst has returned, and after the burst's last ``o_page_free``
pulse.

=============  ===========================================================
Field          Value
=============  ===========================================================
job            ``i_job.job``
esn0           last esn0, 0.25 dB units, signed
freq_offset    wrap16((f_use + dd_freq + 128) >>> 8), the burst's carrier
               frequency (coarse part included), 2^16 = one cycle a symbol,
               with f_use the step of the last data segment and
               dd_freq after the update of the last data symbol
sbe            OR of the word read flags of the burst
dbe            OR of the word read flags of the burst, or set with ``ctrl``
ctrl           a link response of the burst carried ``dbe``, or the burst's
               hold in the UW store is not valid
=============  ===========================================================

Ports
-----

==============  =====  ============================================================
Port            Dir    Description
==============  =====  ============================================================
i_cfg           in     not used
i_uw_table      in     active unique words, symbol m in bits [2m+1:2m]
i_bank          in     active plan bank, which toggles at every switch
i_uw_take       in     the request the correlator takes, valid for one cycle
i_det           in     detection results of the correlator
i_job_free      in     pulse when egress accepts the header of the job named by
                       ``i_free_job``, which frees the job (headers of bursts
                       without a job give no pulse)
i_free_job      in     the job freed
i_job           in     next job, accepted when valid and o_job_ready; its ``cfg``
                       gives cr_kp_shift, cr_ki_shift and ring_ratio for the burst,
                       and ring_ratio is sent with every symbol
o_job_ready     out    high while idle
o_rd            out    buffer read request, held until i_rd_ready
i_rd            in     read responses in request order
o_page_free     out    page release pulse
o_rsp           out    result pulse at the end of a burst
o_sym           out    data symbols, valid/ready with i_sym_ready
o_prot          out    tmr_err (UW store included); sbe and dbe of the symbol queue; fatal is 0
==============  =====  ============================================================

A job is accepted only when idle, so bursts never overlap. During reset
``o_job_ready`` is low and no request is made. A job with ``n_data`` = 0 reads
and frees the unique word's page, sends no symbol and still gets a response.

Performance
-----------

A slot enters the pipeline every cycle while words are buffered and the
four-entry output queue has room. The unique-word estimate takes about 60
cycles and a pilot estimate about 40, during which no slot enters. In the unit
smoke bench (random read latency of 2 to 8 cycles, 80 % request acceptance) a
16APSK burst with the (64,57) code, 1,152 symbols, took 1,388 cycles from
acceptance to response, and a QPSK burst of 1,976 symbols took 2,349 cycles.

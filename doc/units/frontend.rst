Front end: ingress, notch bank and AGC
======================================

The front end is the first part of the eight-stage sample pipeline.
``tnd_ingress`` takes channelizer beats, checks carrier enable and spacing,
issues scrub tokens, estimates the input power of each carrier and, at the end
of the pipeline, scales the notch output to the 8-bit buffer format (AGC).
``tnd_notch_bank`` runs two cascaded complex one-pole adaptive notches per
carrier. Both keep their per-carrier state in their own context RAM, read with
the stage-1 carrier, corrected in stage 2 and written back in stage 8. The
pipeline takes one entry a cycle and never stalls.

==================  ================================================================
Module              Contents
==================  ================================================================
tnd_ingress         input power, context in flight, detection flags, AGC hook-up
tnd_ingress_admit   beats, scrub tokens, spacing and enable test, entry delay line
tnd_agc             AGC estimate, gain choice and scaling to the buffer format
tnd_notch_bank      context in flight, filter sums, notch state, write back
tnd_notch_prep      stage 3 of both notches (products, keys, step, convergence and
                    power tests, zero average) and its stage-4 registers
tnd_notch_engage    engage and release decision with hold counts
tnd_notch_zero      zero from theta
tnd_notch_adapt     gradient and theta update
tnd_notch_power     output power estimate
tnd_ctx_ram         context RAM of either unit: SECDED read and correction, reset
                    row on a double error, write back, initialization
==================  ================================================================

This page is the bit-exact specification of both units. Every operation below
is on integers. ``floor(a / 2^s)`` is an arithmetic right shift, ``a mod 2^n``
keeps the low n bits, and ``clamp(v, lo, hi)`` saturates.

Pipeline
--------

An entry is a sample (``token`` = 0) or a scrub token (``token`` = 1). Both
have ``valid`` = 1 in ``o_s1_entry``. Stage N is the entry held in stage N in a
cycle, and every ``o_sN_*`` port is driven from a stage register. In a cycle
without an entry in its stage, ``o_s5_notch``, ``o_s7_sample`` and
``o_s7_state`` are 0, and ``o_s3_in_power`` and ``o_s7_gain`` are undefined.

=====  =================================================  =====================================================
Stage  Ingress                                            Notch bank
=====  =================================================  =====================================================
0      candidate held, carrier configuration returned,    -
       enable and spacing test, squares of I and Q
1      ``o_s1_entry``, ``o_s1_ccfg``, context read,       context read
       sum of squares
2      correction, power key                              correction
3      ``o_s3_in_power``, power difference, logarithms    products with the zero, sine table of theta, keys,
       of the AGC estimate and target                     shifts, convergence and power tests
4      input power update, loop gain, capture flags       filter sums, zero correction products, engage and
                                                          release conditions, capture flag
5      gain choice, gain mantissa product, squares of     ``o_s5_notch``, gradient products, output power
       the notch output                                   squares, pole state, new zero, engage and release
6      exponent shift, rounding, saturation, AGC power    gradient shift, output power difference
       difference
7      ``o_s7_sample``, ``o_s7_gain``, AGC power update   ``o_s7_state``, theta and output power update
8      encode and write                                   encode and write
=====  =================================================  =====================================================

Ingress
-------

Ports
~~~~~

=====================  ===  ================================================================
Port                   Dir  Meaning
=====================  ===  ================================================================
i_enable               in   beats and scrub tokens are accepted (control: init done and RUN)
i_tick                 in   registered superframe tick, every carrier is owed a visit
i_axis_tvalid/tdata    in   beat: I = tdata[11:0], Q = tdata[27:16], two's complement
i_axis_tuser           in   carrier of the beat
o_ccfg_re/raddr        out  carrier configuration read, data in the next cycle
i_ccfg_rdata           in   ``carrier_cfg_t`` of the carrier read in the previous cycle
i_ccfg_enable          in   ``enable`` bit of every carrier as written in the active bank
i_ccfg_lost            in   the carrier's active word is marked by the scrubber
i_side_ready           in   the sequencer takes a side visit (none in progress)
o_side                 out  ``side_visit_t``: side visit (valid, enable, lost, carrier), voted
o_s1_entry             out  stage-1 entry
o_s1_ccfg              out  carrier configuration of the stage-1 entry (tokens included)
o_s3_in_power          out  power key of the stage-3 entry's carrier (below)
o_s3_ctx_dbe           out  the stage-3 entry read its context with a double-bit error
i_s4_capture_open      in   the stage-4 entry lies in an open capture
i_s4_capture_first     in   the stage-4 entry opens a capture
i_s5_notch             in   notch output of the stage-5 entry
i_det                  in   UW correlator report: valid, carrier, detected
o_s7_sample            out  8-bit I and Q of the stage-7 entry
o_s7_gain              out  gain code applied to the stage-7 entry
o_spacing              out  pulse with carrier: a beat was dropped for spacing
o_fe_evt               out  pulses: ``spacing``, ``disabled``
o_prot                 out  pulses: TMR disagreement, corrected and uncorrectable context error;
                            ``fatal`` with every uncorrectable error
o_init_done            out  every context row written after reset
=====================  ===  ================================================================

Accepting beats
~~~~~~~~~~~~~~~

In a cycle with ``i_axis_tvalid`` = 1, ``i_enable`` = 1 and the unit's own
initialization done, the beat is taken: ``o_ccfg_re`` = 1 with the beat's
carrier, and the beat is held as the stage-0 candidate. A beat while
``i_enable`` = 0 is ignored and not counted. In the next cycle the candidate
meets its carrier configuration:

* ``enable`` = 0: the beat is dropped and ``o_fe_evt.disabled`` pulses, and
  when the carrier is owed a visit the visit takes the beat's place (see
  Visits after a tick);
* otherwise, if a sample of the same carrier is in stage 1 to 7, the beat is
  dropped, ``o_fe_evt.spacing`` pulses and ``o_spacing`` carries the carrier;
* otherwise the beat enters stage 1 in the following cycle.

Both event pulses come in the cycle in which the beat would have been in
stage 1. Dropped beats change no context.

Scrub tokens
~~~~~~~~~~~~

Tokens use cycles without a taken beat, so that the carrier configuration port
is free and a token carries the real configuration of its carrier (the
sequencer acts on ``enable`` of tokens). Two TMR registers control them:
``scrub_ptr`` (5 bits) and ``idle_count`` (8 bits), both 0 at reset. In each
cycle:

* if ``i_enable`` = 0 or ``cfg.scrub_enable`` = 0, idle_count = 0;
* else, if a beat is taken, nothing changes;
* else, if idle_count >= ``cfg.scrub_interval``, a token candidate for
  carrier scrub_ptr is launched (configuration read with that address),
  scrub_ptr = scrub_ptr + 1 mod 32 and idle_count = 0;
* else idle_count = min(idle_count + 1, 255).

In the next cycle the candidate is cancelled if any entry, sample or token, of
its carrier is in stage 1 to 7; otherwise it enters stage 1. A cancelled
carrier is not retried before its next turn; it was read and rewritten by an
entry less than eight cycles earlier. Tokens do not cause samples to be
dropped: a sample may follow a token of its carrier by fewer than eight
cycles. It then reads the context before the token writes and writes after
it. The token changes no field, so nothing is lost. The one exception is a
token whose read is uncorrectable: it writes the reset row (see Protection),
and a sample that read the carrier within the following seven cycles still
writes its own result over it.

A token enters the pipeline with I = Q = 0. It reads, corrects and rewrites
every context slice and changes no field. Its outputs are
``o_s5_notch`` = 0, ``o_s7_state`` = 0 and ``o_s7_sample`` = 0, and
``o_s7_gain`` holds the carrier's applied gain as read (the reset value 0
after an uncorrectable error). It never counts as a sample
for the capture flags (the sequencer gives 0 for it).

Visits after a tick
~~~~~~~~~~~~~~~~~~~

After every tick the unit sends each carrier one visit, a token that reads the
carrier's active configuration, whether scrubbing is enabled or not, so that a
carrier disabled by the switch or left silent for a superframe closes its open
capture. The debts are held in ``visit_due`` (32 bits, triplicated), 0 at
reset and set to all ones by ``i_tick`` (the registered tick, one cycle before
the switched configuration is read). Bit c clears when an entry of carrier c
enters stage 1 whose configuration was read after the ``i_tick`` cycle, so a
sample, a scrub token or a visit settles it alike. A carrier that is sent
settles it with its own beats.

Visits use three kinds of cycle:

* In a cycle without a taken beat, once ``i_enable`` has been 1 since reset
  (``enabled_once``, triplicated), the lowest-numbered carrier whose bit is
  set gets a visit (configuration read with that address), unless the
  carrier has an entry in stage 1 to 6 or a candidate in stage 0. A stage-0 candidate counts whether it enters or not, so that
  the configuration read data stays off the read address path. The visit
  then always enters stage 1. It takes the place of a scrub token in its
  cycle, and idle_count then counts on as in any cycle without a beat.
* A beat whose carrier reads ``enable`` = 0 while its bit is set enters stage
  1 as the carrier's visit, with I = Q = 0, unless an entry of that carrier is
  in stage 1 to 7. It still counts as a disabled beat on ``o_fe_evt.disabled``.
* In a cycle with a taken beat, while ``i_side_ready`` = 1 and no side visit
  is in ``o_side``, the lowest-numbered carrier whose bit is set, with no
  entry in stage 1 to 6 or candidate in stage 0, other than the carrier of the
  beat (``i_axis_tuser``), gets a side visit. Its bit clears at once unless
  ``i_tick`` is 1. ``o_side`` carries it in the next cycle with ``enable`` =
  ``i_ccfg_enable[c]`` AND ``i_enable`` and ``lost`` = ``i_ccfg_lost[c]`` of
  the choosing cycle, read in the
  same cycle as the beat's configuration. The beat is taken as usual, and the
  side visit enters no stage of the pipeline.

Visits go on while ``i_enable`` is 0, because units and tables stay ready
until reset once the unit has been enabled. A visit read with ``i_enable`` = 0
passes ``enable`` = 0 in ``o_s1_ccfg``, so the sequencer sees a disabled
carrier and a switch that clears RUN ends every open capture with cause 7.

The carrier is found by a search over the 32 bits rather than in a fixed
turn, because a turn that waits for a busy carrier can meet it in every cycle
without a beat and never move on. Every bit is clear within 264 cycles of the
tick cycle at every legal input rate (``doc/interface.rst``, Shadow
switching).

Input power
~~~~~~~~~~~

Each sample gives P = I^2 + Q^2 (at most 2^23). The estimate ``in_pow`` (28
bits, unit 2^-4 LSB^2) starts at 2^28 - 1 after reset and is updated per
sample as

``in_pow' = in_pow + floor((16 P - in_pow) / 32)``.

``o_s3_in_power`` is KEY(in_pow) of the value read by this entry, that is the
estimate through the carrier's previous sample. KEY is a 16-bit log-like code
used wherever powers are compared:

* KEY(0) = 0;
* for V >= 1, e = floor(log2 V), m = floor(V x 2^(11 - e)) mod 2^11 and
  KEY(V) = e x 2048 + m (exponent in bits 15:11, mantissa in bits 10:0).

KEY is monotonic, and adding p x 2048 to a key multiplies the value by 2^p.

AGC
~~~

The AGC scales the notch output x (``i_s5_notch`` I and Q, 14 bits, unit 1/2
input LSB) by a gain code G. G[7:3] is the exponent E and G[2:0] the mantissa
F. The 8-bit output of each component is

``y = clamp(floor(x (8 + F) 2^(E - 19) + 1/2), -127, 127)``,

that is, the gain is (1 + F/8) 2^(E - 16) and the result is rounded half up.
The multiplication by 8 + F is done with shifts and adds.

The estimate ``agc_pow`` (32 bits, unit 2^-4 of x^2) tracks the power of x
inside captures. The loop gain is

``G_loop = clamp(144 + LOG(agc_target) - floor((LOG(agc_pow) + 1) / 2), 1, 255)``

where LOG(0) = 0 and, for V >= 1 with e = floor(log2 V), LOG(V) = 8 e +
(floor(V x 2^(3 - e)) mod 8). With this formula the output rms settles near
``agc_target`` LSB.

The gain a capture opens with is the base gain ``G_base`` = ``base`` when
``base`` is not 0 and ``agc_init_gain`` otherwise. ``base`` is 0 after reset
and is set to G_loop only after a capture whose unique word was detected
(commit, below). G_loop is never 0, so 0 marks a carrier without a detected
capture.

Each carrier has a detection flag ``det`` (one bit of a 32-bit TMR register,
0 at reset). A report of the UW correlator with ``detected`` = 1 sets the flag
of its carrier. In the same cycle a clear from the pipeline for that carrier is
ignored.

For a sample with context fields as read, ``open`` and ``first`` from
``i_s4_capture_open`` and ``i_s4_capture_first``, ``det`` of its carrier in
its stage 5 cycle, and ``eng`` and ``engage_event`` from ``i_s5_notch``, in
order:

1. Gain choice:

   * ``first`` = 1 (always together with ``open`` = 1): G = G_base,
     step_done' = 0;
   * else ``open`` = 1, ``engage_event`` = 1 and step_done = 0:
     G = min(gain + 4 x ``cfg.notch_pwr_engage``, 255), step_done' = 1;
   * else ``open`` = 1: G = gain;
   * else G = G_base.

   gain' = G, and G is output as ``o_s7_gain`` and used for the sample.
2. Commit: with ``open`` = 0 and ``det`` = 1, base' = G_loop of agc_pow as
   read and ``det`` is cleared. With ``first`` = 1, ``det`` is cleared.
3. Estimate: Px = 16 (x_I^2 + x_Q^2).

   * eng differs from eng_last: agc_pow' = Px, settle' = 31;
   * else, with upd = ``open`` or settle > 0: settle' = max(settle - 1, 0);
     when upd and agc_pow = 0, agc_pow' = Px; when upd and agc_pow is not 0,
     agc_pow' = agc_pow + floor((Px - agc_pow) / 2^s) with s = 3 while
     settle > 0 and s = ``cfg.agc_shift`` otherwise; without upd agc_pow is
     kept.

   eng_last' = eng.

The estimate learns only inside captures and for the 31 samples after a
notch engages or releases. The gain it gives is taken over only at the first
sample after a capture whose unique word was detected, so idle noise, an empty
slot or a missed burst never changes the gain of the next capture. A report
that arrives after the capture has closed is committed at the carrier's next
sample outside a capture, because the estimate is held there. A report that
arrives after the next capture has opened is lost. Until its first detected
capture a carrier uses ``agc_init_gain``.

The applied gain is latched at a capture open and changes inside a capture
only once, at the first entry that shows a newly engaged notch. That step is
4 x ``notch_pwr_engage`` codes (half an octave per unit of the power
threshold), which is the least power drop that the engage rule guarantees, so
the step never raises the output above its level before the engage. The
sequencer records the step at the same entry, because the notch engaged bits
change there. Outside captures the applied gain is G_base, so the entries held
in the staging ring before an open carry the same gain as the capture.

Clipping. The committed estimate includes the 16 samples after the burst, so
the output rms of the next burst at the same level is about 0.5 dB above
``agc_target``. The peaks of a 16APSK burst after root-raised-cosine filtering
stay near 2.5 times the rms. A 16APSK burst is stored unclipped when its rms
stays below about 50 LSB, that is up to about 3.5 dB above the training burst
with ``agc_target`` = 32 and about 7 dB with ``agc_target`` = 20. At 20 a
burst 6 dB weaker than the training burst still has a quantization noise
about 27 dB below its signal, so 20 is the better target for carriers whose
bursts differ by up to 6 dB. In the top-level testbench such 16APSK bursts,
each at 15 dB Es/N0, decoded at both targets, although the stronger ones clip
at 32.

Context
~~~~~~~

One row per carrier, 84 data bits and 8 check bits (one SECDED codeword) in
two ``fakeregfile_32x46`` macros. After reset in_pow is 2^28 - 1 and every
other field is 0, so the first samples of a carrier see a falling power
estimate rather than a rising one.

==========  ====  ==============================================================
Field       Bits  Meaning
==========  ====  ==============================================================
in_pow      28    input power estimate (bits 27:0 of the data word)
agc_pow     32    AGC power estimate (59:28)
gain        8     applied gain code (67:60)
base        8     gain of the last detected capture, 0 for none (75:68)
step_done   1     the capture has had its engage step (76)
eng_last    2     notch engaged bits of the previous sample (78:77)
settle      5     samples left with the fast estimate (83:79)
==========  ====  ==============================================================

Notch bank
----------

Ports
~~~~~

=================  ===  ================================================================
Port               Dir  Meaning
=================  ===  ================================================================
i_s1_entry         in   stage-1 entry
i_s1_ccfg          in   its carrier configuration
i_s3_in_power      in   KEY of the input power estimate of the stage-3 entry
i_s4_capture_open  in   the stage-4 entry lies in an open capture
o_s5_notch         out  14-bit output, engaged bits, engage event of the stage-5 entry
o_s7_state         out  engaged, ksel and frequency bin of both notches for the stage-7 entry
o_s7_frac          out  theta[17:8] of both notches for the stage-7 entry
o_prot             out  as for ingress
o_init_done        out  every context row written after reset
=================  ===  ================================================================

Notch 1 is index 0 everywhere: ``notch_enable[0]``, ``notch_ksel[1:0]``,
``engaged[0]`` and ``o_s7_state[0]``. Notch 2 uses ``notch_enable[1]``,
``notch_ksel[3:2]``, ``engaged[1]`` and ``o_s7_state[1]``.

Filter
~~~~~~

Values inside the bank are in units of 2^-4 input LSB. The input is
r = 16 (I, Q). Each notch n has a zero z = (zc, zs) (unit 2^-14), its previous
input rp and its pole state kx = k x_f[n-1] held in the context, and the
contraction k = 1 - 2^-M with M = 2 + ksel:

=====  ========  ===========================
ksel   M         k
=====  ========  ===========================
0      2         0.75
1      3         0.875
2      4         0.9375
3      5         0.96875
=====  ========  ===========================

With FL(p) = floor(p / 2^14), the complex products are taken term by term:

* zr = (FL(zc rp_I) - FL(zs rp_Q), FL(zc rp_Q) + FL(zs rp_I)),
* zk = (FL(zc kx_I) - FL(zs kx_Q), FL(zc kx_Q) + FL(zs kx_I)),

and with SAT17(v) = clamp(v, -65536, 65535) and en1, en2 the notch enable bits:

* xf1u = r - zr1 + zk1, xf1 = SAT17(xf1u);
* in2 = xf1 if en1 = 1, else r (the input of notch 2);
* xf2 = SAT17((en1 ? xf1u : r) - zr2 + zk2).

This is x_f[n] = r[n] - z r[n-1] + k z x_f[n-1] for each notch. Both notches
always filter and adapt; engagement only selects the output. The products of
notch 2 use context values only, so they are computed beside those of notch 1.
For notch 1 the context holds the raw 12-bit input, and rp = 16 rp_raw.

Output. With eng_n = engaged_n AND en_n (engaged_n from the context, en_n
from this entry's carrier configuration, so clearing an enable removes the
notch from the output at once), the output value is v = xf2 when eng_2 = 1,
else xf1 when eng_1 = 1, else r, and
``o_s5_notch`` I and Q are floor(v / 8) (14 bits, unit 1/2 LSB, no saturation
is needed). ``engaged`` = {eng_2, eng_1} and ``engage_event`` = engage_new AND
(eng_1 OR eng_2), with engage_new from the context.

Zero
~~~~

The zero is held as a phase theta (24 bits, one turn = 2^24). ZERO(theta) is
the zero for a phase:

* h = theta[23:12] and d = theta[11:0] - 2048;
* C and S are ``o_cos`` and ``o_sin`` of ``tnd_sincos`` for phase h (the table
  value at the bin centre, amplitude 8191, rounded to nearest);
* delta = floor(201 d / 4096), the residual angle in units of about 2^-17 rad;
* C8 = floor(C / 64), S8 = floor(S / 64);
* zc = 2 C - floor(delta S8 / 1024), zs = 2 S + floor(delta C8 / 1024).

The correction uses two 8 by 8 products and brings the phase error from half a
table bin (7.7e-4 rad) to about 1e-5 rad. The zero radius is 2 x 8191 / 16384
within 1e-3, so the zero stays on the unit circle within quantization, and the
pole k z stays inside it for every M.

Because the table look-up cannot fit before the products, the zero used by an
entry is the one stored by the carrier's previous sample: each sample writes
z' = ZERO(theta) of the theta it read. The adaptation is therefore a delayed
LMS with a delay of one sample. At reset theta = 0 and z = ZERO(0) =
(16382, -1).

Adaptation
~~~~~~~~~~

The zero follows the gradient of abs(in[n] - z in[n-1])^2, which is
2 Im(conj(in[n]) z in[n-1]). For notch n with in = r (notch 1) or in2
(notch 2):

* key_1 = ``i_s3_in_power``; key_2 = KEY(pout_1) when en1 = 1, else
  ``i_s3_in_power``; e_n = floor(key_n / 2048);
* sh_n = max(0, floor(e_n / 2) - 9);
* with SAT14(v) = clamp(v, -8192, 8191): a = SAT14(floor(in / 2^sh_n)) and
  b = SAT14(floor(zr_n / 2^sh_n)), componentwise;
* g = a_I b_Q - a_Q b_I;
* s = max(0, ``mu_shift`` + e_n - 2 sh_n - 18);
* theta' = (theta - floor(g / 2^s)) mod 2^24.

The normalization is a power of two taken from the leading one of the input
power, so no divide is needed. For a strong tone the step is about
(pi/2 .. pi) x 2^-mu_shift rad times the sine of the phase error.

Output power and convergence
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each notch keeps ``pout`` (28 bits, unit 2^-4 LSB^2, like ``in_pow``). It
starts at 2^28 - 1 after reset, not at 0, and is updated as follows:

* eo = floor(KEY(pout) / 2048) and t = max(0, floor(eo / 2) - 3), from the
  value read;
* c = clamp(floor(xf_n / 2^t), -128, 127) componentwise;
* Pn = floor((c_I^2 + c_Q^2) 2^(2t) / 16);
* pout' = clamp(pout + floor((Pn - pout) / 32), 0, 2^28 - 1).

The convergence measure is a leaky average of the zero itself:

* zq = (floor(zc / 64), floor(zs / 64)) of the zero as read;
* zavg' = zavg + floor((zq - zavg + 8) / 16) componentwise (10 bits each);
* Z8 = clamp(floor(zavg / 2), -127, 127) of the value read, and
  CONV = 4 (Z8_I^2 + Z8_Q^2), which is (256 abs(average z))^2.

Engage and release
~~~~~~~~~~~~~~~~~~

Every test uses the context as read (the state through the previous sample)
and ``i_s4_capture_open`` of this entry. With
key_out = KEY(pout_n) and key_n from the adaptation above:

* engage condition: CONV > ``conv_engage``^2 and
  key_out + 2048 ``pwr_engage`` < key_n, and for notch 2 also
  (eng_1 = 1 or en1 = 0);
* release condition: CONV < ``conv_release``^2 or
  key_out + 2048 ``pwr_release`` >= key_n.

With H = max(``cfg.notch_hold``, 1), per notch in order 1 then 2:

* en_n = 0: engaged' = 0, hold' = 0;
* engaged = 0: when the engage condition holds, h = min(hold + 1, 255);
  h >= H gives engaged' = 1 and hold' = 0, otherwise hold' = h. When it does
  not hold, hold' = 0;
* engaged = 1, notch 2 with en1 = 1 and engaged_1' = 0: engaged' = 0,
  hold' = 0 (notch 2 never runs without the notch before it);
* engaged = 1 otherwise: when the release condition holds,
  h = min(hold + 1, 255); h >= H and capture open = 0 gives engaged' = 0 and
  hold' = 0, otherwise hold' = h. When it does not hold, hold' = 0.

engage_new' = 1 when a notch went from 0 to 1 in this update, else 0. Engagement
takes effect at the carrier's next sample, inside a capture too. A release
waits while the capture is open and happens at the first sample after it
closes.

``o_s7_state[n]`` = {eng_n, ksel_n, theta_n[23:18]} with the theta and
engaged bits used for this entry, and ``o_s7_frac[n]`` = theta_n[17:8] of the
same theta.

Context
~~~~~~~

One row per carrier, 353 data bits and 10 check bits (one SECDED codeword) in
eight ``fakeregfile_32x46`` macros. The fields of notch 1 start at bit 0 in
the order of the table, then those of notch 2, then ``engage_new``.

==========  =========  =====================================================
Field       Bits       Meaning and reset value
==========  =========  =====================================================
theta       24         zero phase, 0
zc, zs      16 + 16    zero in use, ZERO(0) = (16382, -1)
rp          24 / 34    previous input: notch 1 raw 12-bit I then Q, notch 2
                       17-bit I then Q; 0
kx          17 + 17    pole state k x_f, I then Q, 0
zavg        10 + 10    convergence average, I then Q, 0
pout        28         output power estimate, 2^28 - 1
engaged     1          0
hold        8          engage or release count, 0
engage_new  1          a notch engaged at the last update, 0
==========  =========  =====================================================

Per sample the new values are theta', z' = ZERO(theta), rp' = the raw input
(notch 1) or in2 (notch 2), kx' = xf_n - floor(xf_n / 2^M_n), zavg', pout',
engaged', hold' and engage_new'. Both power estimates start at full scale, so
that a carrier's first samples cannot pass the power test before the estimates
have settled.

Protection
----------

After reset each unit writes its reset row (the reset values in the context
tables) to all 32 addresses, one a cycle, and then raises ``o_init_done``. Control holds ``i_enable`` low until every
unit is done; ingress also gates on its own flag.

A corrected single error raises ``o_prot.sbe`` for one cycle (one pulse per
entry and unit). An uncorrectable error raises ``o_prot.dbe`` and
``o_prot.fatal``; the entry then uses the reset row of its unit in place of
the word read and writes it back, so the carrier restarts cleanly. The same
error is raised on ``o_s3_ctx_dbe`` in stage 3 of the entry, and the sequencer
aborts the carrier's open capture on it (see the detector's aborts). The scrub
pointer, idle counter and initialization counter are TMR registers.

Context fields travel from stage 2 to stage 8 in pipeline registers, and
these registers are state. Every one of them is kept in three copies
(``tnd_tmr_copy``), and the copies are voted at every stage before use, so the
next stage and the stage-8 encoder always take the voted value. In ingress the
stage-3 register holds the whole row and the later stages hold in_pow,
agc_pow and the AGC control fields (gain, base, step_done, eng_last, settle).
In the notch bank stages 3 to 8 hold the fields of each notch, with the new
values written in as they are computed, and the control fields engaged, hold
and engage_new travel beside them in a record of their own, so the notch
records leave them out. The AGC detection flags are a TMR register.

The entry delay lines carry the same kind of state. The valid, token and
carrier fields of an entry give the context write its enable, mode and
address, and the carrier settings of stage 1 (``enable``, the notch and AGC
fields and the read error) decide what the entry does. They are voted
registers at every stage: stages 1 to 8 in ``tnd_ingress_admit``, the AGC
settings in stages 2 and 3 of ingress, and stages 2 to 8 (settings 2 to 6) in
the notch bank. The input sample of the entry (I and Q) is data and travels in
one copy. A single upset in one copy is masked, and the disagreement lasts
exactly one cycle, so it raises ``o_prot.tmr_err`` for exactly one cycle.

The stage-3 copies load the corrected word of ``tnd_ctx_ram`` in every cycle,
whether the stage holds an entry or not, so an upset of an idle stage is
counted like any other. In a cycle whose stage 2 follows no read the wrapper
gives the reset row instead of the macro's output, which is unknown after
reset until the first read of a written row. The copies then hold known,
equal values from the release of reset on, and ``o_prot`` is known in every
cycle. The read strobe of stage 2 is a voted register of the wrapper, and its
disagreement is counted with that of the initialization counter.

The intermediate results of the arithmetic (products, differences, squares
and the values inside the adaptation and power steps) are single copies. An
upset there is written back with valid check bits. The adaptation works such
an error off: theta re-converges and the estimates decay to the true value
within about a hundred samples of the carrier. A token writes back the check
bits computed from the word it read in stage 2 rather than new ones, so an
upset of those carried check bits shows as a corrected error at the next read.

Resources
---------

===========================  ============================================================
Resource                     Count
===========================  ============================================================
multipliers (> 8 x 8)        ingress 4 (I^2, Q^2 of the input; x_I^2, x_Q^2 of the notch
                             output); notch bank 20 (16 for the two complex products of
                             each notch, 4 for the gradients)
products of 8 x 8 or less    notch bank 14 (zero correction 4, output power 4,
                             convergence 4, squared thresholds 2)
fakeregfile_32x46            ingress 2, notch bank 8
===========================  ============================================================

Limits
------

* The stored zero lags theta by one sample, so the loop is a delayed LMS.
  Steps with ``mu_shift`` below 2 can make it unstable.
* Estimates with a shift s stall when the difference is below 2^s units, so
  estimates read a few percent low at small powers. ``agc_shift`` above 8 makes
  this visible.
* A steady zero gives a CONV of about (256 - 8)^2 because of the rounding of
  zavg, so ``conv_engage`` above 245 may never engage.
* Performance of this arithmetic, measured on the RTL with one carrier every
  eight cycles: a CW 30 dB above complex noise, at offsets from 0 to 0.4 of the
  sample rate, engaged within 153 to 651 samples and was 58 to 60 dB down over
  samples 1,700 to 2,000, with ksel 1, ``mu_shift`` 8, ``pwr_engage`` 3,
  ``conv_engage`` 200 and ``notch_hold`` 16. A chirp sweeping the band once
  per 1,000 samples left the output 26 to 27 dB below the chirp power with
  ksel 0 or 1, ``mu_shift`` 3, ``pwr_engage`` 2 and ``notch_hold`` 8. In a
  model of this page a clean band-limited carrier never engaged for any ksel
  with ``mu_shift`` 3 or 8, and ``mu_shift`` 1 diverged.

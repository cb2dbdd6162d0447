Timing recovery
===============

The timing recovery unit (``tnd_timing_recovery``) turns the matched-filtered
samples of a detected burst, two a symbol, into one interpolated symbol per
symbol period. It runs up to four bursts at once in four lanes. The lanes
share one pipeline and take it in turn, one issue slot a cycle, so the unit
delivers at most one symbol a cycle and each lane at most one every four
cycles. Each lane runs a cubic Farrow interpolator, a Gardner timing error
detector and a proportional-integral loop filter from the first unique-word
symbol to the end of the burst, writes the symbols into new buffer pages of
the same job, frees the sample pages behind it and reports the symbol chain
and the timing offset. The block has no matched filter and does not remove
the coarse frequency.

Sub-modules:

================  ========================================================
Module            Contents
================  ========================================================
tnd_tr_pkg        widths and pipeline stage numbers
tnd_tr_start      job intake, bias table lookup, bias and gain of the job
tnd_tr_datapath   window select, interpolants, detector, loop gains
tnd_tr_lane_ctrl  one lane: job state, position, loop state, sample words,
                  page queue, symbol word assembly
tnd_farrow        one real cubic interpolant, seven register stages
tnd_gardner       timing error, two register stages
tnd_bias_table    notch bias table in flops with SECDED, table bus, scrub
================  ========================================================

Ports
-----

===================  ===  ====================================================
Port                 Dir  Use
===================  ===  ====================================================
i_cfg                in   ``scrub_enable``,
                          ``scrub_interval``
i_job / o_job_ready  in   job from the order queue, taken when a lane is free
o_rd / i_rd_ready    out  sample word and link reads, held until accepted
i_rd                 in   read responses, in request order
o_wr / i_wr_ready    out  symbol word writes, held until accepted
o_page_req           out  symbol page request, granted in the same cycle
i_page_gnt / i_page  in   grant and page number
o_link_wr            out  pulse: link of a symbol page behind the previous one
o_page_free          out  pulse: free a sample page or the end of a sample chain
o_rsp                out  pulse: job result
i_tbus / o_tbus_rsp  in   table bus, table ``TBL_BIAS``
o_prot               out  TMR disagreement, bias table SECDED pulses, fatal always 0
o_init_done          out  1 from the first cycle after reset
===================  ===  ====================================================

Jobs and lanes
--------------

``o_job_ready`` is 1 when a lane is idle, no job start is in progress and the
unit is out of reset. A job is taken on ``i_job.valid`` and ``o_job_ready``
by the lowest-numbered idle lane. The six cycles after the take read the bias
table for the job's notch snapshot and interpolate it (below), so
``o_job_ready`` is 0 for those six cycles. The lane then runs until the job is reported and becomes idle in
the cycle after its ``o_rsp`` pulse.

The issue slot is a 2-bit counter that advances every cycle in which the
pipeline moves. In its slot a running lane issues the next symbol if the
samples of its window are held. If they are not, the whole pipeline stalls
for that cycle and the slot stays, except before the lane's first symbol, when
the slot passes with no symbol. The pipeline also stalls when a symbol that
completes a word cannot be queued (no symbol page yet, or the two-word write
queue is full). A stall stops every stage and every lane at once, so the
results never depend on read latency, grants or backpressure. An idle lane's
slot passes with no symbol.

======  ===========================================================
Stage   Work
======  ===========================================================
0       issue: window select from the lane's words, position update
1       Farrow coefficients (4 interpolants)
2 to 6  Horner steps: product, sum, product, sum, product
7       final sum, rounding, saturation to 8 bits
8       symbol to the lane's word, Gardner products
9       Gardner sum
10      proportional product, integral shift
11      proportional shift, loop filter update of the lane
======  ===========================================================

Stage 12 of a symbol is stage 0 of the same lane's symbol three later, which
fixes the loop delay below.

Sample chain and reads
----------------------

The unit reads N_e = 2 x n_symbols + 32 entries of the capture, entry 0 being
16 entries before the planned start. Entry s lies in page floor(s / 64) of the
chain, word floor(s / 32) mod 2 (buffer word address page x 2 + word), bits
16 x (s mod 32) + 15 down to 16 x (s mod 32), I in the high byte and Q in
the low byte (the ``entry_t`` packing that the capture writes), both two's
complement. The chain has N_p = ceil(N_e / 64) pages
starting at ``head``, linked through the link RAM. Samples with s < 0 or
s >= N_e are taken as 0, so the content of the final partial word past N_e
does not matter.

The capture itself holds 2 x length + 32 entries, with ``length`` from the
plan entry, which can exceed n_symbols. Pages of a longer capture past the
first N_p are not read. The job's ``tail`` names the last page of the capture,
and the sequencer has linked every page up to it. An offset outside -16 to 16
gives undefined symbols.

Each lane holds two sample words and a queue of up to three pages (the page of
its lowest word and the next ones read from the link RAM). It requests words
in order, at most two ahead of its lowest held word, and reads the link of the
last queued page while the queue has room and pages remain. A word leaves the
lane when the window of the next symbol lies above it. When a lane leaves the
second word of a page, that page is freed with one ``o_page_free`` pulse. At
the end of a job the lane waits for its word reads to return, then frees the
remaining pages one at a time, following links as needed. The last of the N_p
pages is freed as a chain from that page to ``tail``, which takes the unread
pages of a longer capture with it. When the capture is exactly N_p pages long
that page is ``tail`` and the free names one page. Every page of the capture
is thus freed exactly once. Read requests of the four lanes are served
round robin, words before links within a lane, with at most 12 in flight.

Symbol computation
------------------

All arithmetic below is two's complement on integers. ``>>`` is an arithmetic
right shift (floor). sat(x, lo, hi) clamps x to [lo, hi].

Position and window
~~~~~~~~~~~~~~~~~~~

The strobe position p_k of symbol k is unsigned, in samples with 12 fraction
bits (26 bits, which never wrap for n_symbols up to 4,095). With n = p_k >> 12 and mu = p_k mod 4096, the window is
x[n-2] to x[n+2] of the lane's samples.

The nominal start is S = (16 + offset) x 4096, with ``offset`` from the job
(-16 to 16), so a strobe at S falls on the first UW entry. The loop settles
where the mean detector error is zero, which under a notch lies at the bias b
of the S-curve rather than at the true timing. The first strobe is therefore
placed at that bias:

  p_0 = max(S + 2 x sat(B, -2048, 2047), 0)

with the notch bias B of the job (below, in 2^-12 symbol, so 2B is in 2^-12
sample). The detector's whole-sample offset leaves up to half a sample (a
quarter symbol) of error. Started at S, a burst under a notch next to the band
edge could begin up to 0.35 symbol from the stable zero and close to the
unstable one half a symbol away, where the loop pulls in very slowly.

Farrow interpolator
~~~~~~~~~~~~~~~~~~~

The interpolator is the cubic convolution kernel with a = -0.5 (Catmull-Rom)
in Farrow form. For four real samples (a, b, c, d) around the interval from b
to c, and mu as above:

==================================  =========  ================
Value                               Width      Note
==================================  =========  ================
b3 = -a + 3b - 3c + d               12 signed  cubic term, x 2
b2 = 2a - 5b + 4c - d               12 signed  square term, x 2
b1 = c - a                          9 signed
b0 = 2b                             9 signed
h2 = 16 x b2 + ((b3 x mu) >> 8)     17 signed  product 25 bits
h1 = 16 x b1 + ((h2 x mu) >> 12)    17 signed  product 30 bits
y2 = 16 x b0 + ((h1 x mu) >> 12)    17 signed  product 30 bits
y = sat((y2 + 16) >> 5, -128, 127)  8 signed   round half up
==================================  =========  ================

No intermediate value overflows its width for 8-bit inputs. Four interpolants
are computed per symbol with the same mu:

* symbol y_k: I and Q of (x[n-1], x[n], x[n+1], x[n+2]),
* midpoint m_k: I and Q of (x[n-2], x[n-1], x[n], x[n+1]),

so m_k lies one sample (half a symbol) before y_k.

Gardner detector
~~~~~~~~~~~~~~~~

With y_{k-1} the previous symbol of the same job, after saturation:

  e_k = (y_k.I - y_{k-1}.I) x m_k.I + (y_k.Q - y_{k-1}.Q) x m_k.Q

in 18 signed bits, and e_0 = 0. A positive e_k means the strobe is late.

Loop filter
~~~~~~~~~~~

The gains are shifts with rounding, r(e, s) = e for s = 0, else
(e + 2^(s-1)) >> s, with s_p = ``tr_kp_shift`` and s_i = ``tr_ki_shift``
(0 to 15) of the job (``i_job.kp_shift``, ``i_job.ki_shift``), which the lane keeps
for the burst. The proportional path is also multiplied by the gain G of the
job (9 bits unsigned, 32 is unity, below), which restores part of the slope of
an S-curve that a notch has flattened. The lane keeps an integrator I (13 signed
bits, 0 at the start):

  u_k = e_k x G (27 signed bits)

  P_k = (u_k + 2^(4 + s_p)) >> (5 + s_p)

  v_k = sat(P_k + I, -4096, 4096)

  I = sat(I + r(e_k, s_i), -4096, 4095)

v_k uses I before the update with e_k. v_k is in 2^-12 sample. With G = 32,
P_k equals r(e_k, s_p) for every s_p. The integral path is not multiplied by
G. When the integral path was scaled as well, in a variant of the loop model
below, the strobe of bursts under a notch at 0.24 cycle per sample drifted by
0.13 symbol on average over 500 symbols.

The detector's offset is a whole number of samples, so the loop must pull in
up to half a sample by itself, from the start at the bias. The error scales with the square of the
symbol amplitude, so the shifts depend on ``agc_target``. At a target of 32,
in a fixed-point model of this page, ``tr_kp_shift`` 6 with ``tr_ki_shift``
11 took more than 1,000 symbols to pull in half a sample and let the strobe
of a 16APSK burst at 15 dB Es/N0 wander by a quarter symbol, while 3 and 10
settled within about 200 symbols and held the strobe within 0.08 sample rms.
Neither setting settles within the unique word.

The shifts reset to 3 and 13. The loop was weighed with ``make
timing-loop`` (``dv/py/timing_loop.py``), which passes 100 QPSK bursts of 530
symbols at 10 dB Es/N0 through a ``ksel`` 0 notch and this page's integer loop
with the bias table of ``make bias-table``. The error is the reported offset
less the true delay, in symbols. Before is the loop started at S with unity
gain, after is the loop of this page.

=====================  ================  ================  ================  ================
Notch (cycle/sample)   Mean, before      Spread, before    Mean, after       Spread, after
=====================  ================  ================  ================  ================
-0.40                  +0.0004           0.017             +0.0032           0.017
-0.31                  -0.0047           0.020             +0.0040           0.019
-0.24                  +0.0448           0.066             -0.0034           0.032
-0.17                  +0.0015           0.021             -0.0007           0.021
0.00                   -0.0015           0.020             -0.0018           0.020
+0.10                  -0.0000           0.019             -0.0007           0.019
+0.22                  +0.0198           0.037             -0.0009           0.024
+0.24                  +0.0473           0.066             -0.0003           0.034
+0.25                  -0.0094           0.072             -0.0083           0.041
+0.40                  -0.0008           0.019             +0.0022           0.019
=====================  ================  ================  ================  ================

The spread is the rms over the bursts, so the standard error of a mean over
100 bursts is a tenth of it. Next to the band edge the detector's noise stays
while its slope falls, so the spread after the change is still 0.032 to 0.041
symbol there.

This model has an ideal notch and no interferer. The captures of the
top-level timing points (CW 30 dB above the burst, LMS notch) behave
differently in three ways. They were measured with the C model's case runner
(``model_run -c``) on the cases of ``top-timing_point_*``, changed locally to
load the bias table and the traffic tests' loop shifts. That change is not in
the repository, so no make target repeats these figures.

* A proportional gain of 1 / r (the earlier gain code) let the strobe of about
  one burst in fifteen slip by a whole symbol at +-0.25 cycle per sample, all
  in the same direction. The previous symbol of the detector lies one strobe
  step before the present one, not exactly two samples, so a loop output
  feeds back into the next errors. With the gain of 1 / sqrt(r) no strobe
  slipped.
* The UW correlator's whole-sample offset is biased by the notch's group
  delay, so the loop starts on average 0.08 to 0.13 symbol late next to the
  band edge (0.10 symbol from the peak of the notched pulse's square). A loop
  that has not fully pulled in keeps part of it.
* The zero of the detector's mean error, measured at the true timing over
  the 104 bursts of a point, lies 0.007 symbol (0.22) and 0.014 symbol (0.24)
  below the S-curve theory, and up to 0.007 above it at 0.27. An ideal notch
  at the same frequencies gives the theory within 0.004 symbol, so the
  difference comes from the adaptive notch and the interferer.

Even averaged over the whole burst at the true timing, the detector's mean
error gives a timing spread of 0.037 to 0.042 symbol a burst at +-0.24, 0.060
to 0.089 at +-0.25 and 0.035 to 0.043 at +-0.27 cycle per sample on those
captures, against the 0.034 that a standard error of a third of the target
over 104 bursts allows. A loop built on this detector therefore cannot meet
the standard error there, whatever its gains.

Loop delay and position update
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The loop output takes effect three symbols later:

  p_{k+1} = p_k + 8192 - v_{k-3}, with v_j = 0 for j < 0

so the step between strobes stays within 1 to 3 samples. A symbol's window
therefore never moves back, and positions past N_e read zeros.

Symbol output
-------------

Symbol k is written as an entry (I low byte, Q high byte) to entry k mod 32 of
word floor(k / 32) mod 2 of page floor(k / 64) of a new chain. A final partial
word is written with the entries past the last symbol at 0. Words are written
whole, in order within a job. Note that a symbol entry has I in the low byte, the
layout carrier recovery reads, while a capture entry has I in the high byte.

A lane takes N_s = ceil(n_symbols / 64) pages with ``o_page_req`` and
``i_page_gnt`` (round robin among lanes, at most one page beyond the page
being filled). When a page other than the job's first is granted, the cycle
after the grant carries the ``o_link_wr`` pulse (previous page, new page). The
link of the last page is not written. The chain head is the first page
granted. A job with n_symbols = 0 takes no page and reports head 0.

Timing offset
-------------

The displacement of strobe k from the nominal grid is

  D_k = p_k - S - 8192 x k

in 2^-12 sample, so D_0 = p_0 - S. The offset is the mean displacement over the
last W = 2^m symbols of the burst, with m = max(floor(log2(n_symbols)) - 1, 0).
The window thus lies in the second half of the burst, after the loop has
settled from its start on the detector's offset, and its length is a power of
two, so the mean is a shift:

  A = sum over k = n_symbols - W .. n_symbols - 1 of sat(D_k, -131072, 131071)

in 30 signed bits, with A = 0 for n_symbols = 0. The reported offset, signed
16 bits in 2^-12 symbol, is

  timing_offset = sat(offset x 2048 + (A >> (m + 1)) - B, -32768, 32767)

with the notch bias B below. A late burst gives a positive offset.

Bias table
----------

The table holds 128 entries of 46 bits, address 32 x ``ksel`` + ``bin``,
filled by software from the floating-point model of the Gardner S-curve of the
notched pulse (``make bias-table`` writes ``dv/tests/cases/bias_table.hex``).
Entry {ksel, bin} describes a notch with contraction ``ksel`` whose zero lies
in frequency bin ``bin`` (0 to 31), from bin / 64 to (bin + 1) / 64 cycle per
sample. It holds the bias over the bin as a quadratic in the position within
the bin, and the loop gain code of the bin:

=====  ========  ===============================================================
Bits   Field     Meaning
=====  ========  ===============================================================
12:0   E         constant term, signed, 2^-14 symbol
25:13  L         linear term, signed, 2^-14 symbol over the whole bin
37:26  Q         square term, signed, 2^-14 symbol over the whole bin
45:38  g         gain code, unsigned, loop gain factor (32 + g) / 32
=====  ========  ===============================================================

Each entry is stored with a 7-bit SECDED code in flops and reset to 0, which
reads as zero bias and unity gain.

The snapshot gives each notch's bin b (0 to 63) and fraction f =
``snap.notch_frac[n]``, the ten bits theta[17:8] below the bin (0 to 1,023).
A notch at -x cycle per sample has the same S-curve, and so the same bias and
gain, as a notch at +x, because the Gardner detector does not change when the
channel and the symbols are conjugated. A notch in bin b of 32 or above
therefore reads entry {ksel, 63 - b} at fraction 1,023 - f, the mirror image
of its position. The bias of notch n is the quadratic at the middle of the
fraction's cell, t = (2f + 1) / 2048 of the way through the bin. With E, L
and Q of T[32 x ksel + b] of that notch, and b and f mirrored as above:

  u = 2f + 1 (11 bits)

  s = (u x u) >> 11 (11 bits)

  b_n = E + ((L x u + Q x s + 1024) >> 11)

in 2^-14 symbol (16 signed bits). s is t^2 truncated to 2^-11. The job bias is

  B = (b_0 + b_1 + 2) >> 2

in 2^-12 symbol, where b_n is 0 for a notch whose ``snap.notch[n].engaged``
is 0, so B = 0 without an engaged notch. B is used by the start and the
reported offset above.

The gain of the job is

  G = min(((32 + g'_0) x (32 + g'_1)) >> 5, 511)

with g'_n the gain code of notch n's entry when ``snap.notch[n].engaged``,
and 0 otherwise. The gain code is not interpolated over the bin.

The table generator fits E, L and Q of each bin of the lower half to the
S-curve zero at 33 points across the bin (t = 0, 1/32 to 1), choosing the
integer values with the least largest error of b_n as timing recovery forms
it. The bins are not
forced to meet at their edges, because a quadratic through both edges is off
the S-curve by up to 0.0011 symbol in the two bins on either side of +-0.25
cycle per sample (``ksel`` 0), where the bias swings from -0.125 to +0.125
symbol. It sets g = sat(round(32 / sqrt(r)) - 32, 0, 255), where r is the
slope of the notched S-curve at its zero, at the middle of the bin, over the
slope of the clean S-curve, both for a signal of the same power (the AGC holds
the power, not the amplitude of the band edges). A gain of 1 / r restores the
loop bandwidth next to the band edge but multiplies the detector noise by the
same factor, which made the strobe slip there (see Loop filter).

``make bias-table`` checks the interpolated table against the S-curve zero of
the ``scipy.signal.freqz`` response at 65 points of every bin of both halves,
each against the cell that starts and the cell that ends there as the unit
reads it, and fails above 0.001 symbol. It reports 0.00084 symbol for
``ksel`` 0 (at +0.2512 cycle per sample), 0.00038 for ``ksel`` 1, 0.00018 for
``ksel`` 2 and 0.00008 for ``ksel`` 3.

The table has one read port. The cycle after the take reads the entry of notch
0 and the next cycle that of notch 1. One datapath serves both notches, notch 1
a cycle behind notch 0: the
square s, the products L x u and Q x s, the sum L x u + Q x s + 1024 and b_n
each take a cycle, and the last cycle adds b_0 and b_1 and rounds. B and G
reach the lane in the sixth cycle after the take, and the lane issues no
symbol before that cycle.

======  =========================================================================
Access  Result
======  =========================================================================
write   address below 128: ``wdata[45:0]`` written; ``ack`` one cycle after the request
read    address below 128: ``rdata[45:0]`` = entry, upper bits 0; ``ack`` with it
any     address 128 or above: ``ack`` with ``err`` = 1, no effect
any     other table id: ignored, no ``ack``
======  =========================================================================

``i_tbus.valid`` is a one-cycle request, and the next comes after the ack. A
request during the two cycles of a job's bias read is served after them, so
the ack comes one to three cycles after the request. A job read corrects a single error
in either of its two entries, and a double error sets ``dbe`` in the job's
result, whether or not the notch is engaged.

With ``scrub_enable`` = 1 the table is scrubbed one entry at a time, an entry
every ``scrub_interval`` + 1 cycles at most, in address order, in read cycles
that no job read and no bus request takes. A corrected entry is written back
in the next cycle, unless the bus writes any entry in that cycle. Every single and
double error found by a job read, a bus read or the scrub is a pulse on
``o_prot.sbe`` or ``o_prot.dbe``.

Result
------

``o_rsp`` is sent after the last symbol has passed the loop stage, every
symbol word has been accepted by the buffer and every sample page has been
freed.

=============  ========================================================
Field          Value
=============  ========================================================
job            the job number
head           first page of the symbol chain
tail           last page of the symbol chain
timing_offset  as above
sbe            a sample or link read returned ``sbe``
dbe            a sample or link read returned ``dbe``, or the bias read
               found a double error
ctrl           a link read returned ``dbe`` (the buffer aborts the burst)
=============  ========================================================

The four lanes share the ``o_rsp``, ``o_page_free`` and ``o_link_wr`` ports.
Each is a registered pulse. Results of different lanes can come out in any
order, and the job number tells them apart.

Errors
------

A link read with ``dbe`` cannot be followed. If the failed read is the link of
chain page P, the lane treats the chain as ending with that page. N_e becomes
64 x (P + 1), the later samples read as 0, pages 0 to P are freed one at a
time (page P on its own, not as a chain to ``tail``) and the rest of the chain
is left to the buffer. The result carries ``dbe`` and ``ctrl``, and the buffer
drops the burst and frees its symbol chain from ``head`` to ``tail``. Word
and link reads with ``sbe`` or ``dbe`` set the result flags only, because the
buffer counts its own SECDED events and raises the fatal status for a link.

The read tags (16 x 4 bits: lane, link flag, word slot) and the lane and
address of each queued symbol word (2 x 14 bits) are held in
``tnd_tmr_fifo`` queues, whose words are triplicated and voted. An upset in
one copy is masked and repaired in the next cycle and shows only on
``o_prot.tmr_err``, so a response always reaches the lane that asked and a
symbol word always goes to its own lane's page. The unit raises no
``o_prot.fatal`` of its own.

Reset and protection
--------------------

Reset clears every lane to idle, the pipeline valid bits, the port registers
and the bias table. ``o_job_ready`` is 0 during reset, and ``o_init_done`` is
1 from the first cycle after it. Lane state, position, loop filter, page
queues, issue slot, arbiter pointer, port registers, read tags and symbol
word destinations are ``tnd_tmr_reg``.
The sample words, symbol words and pipeline data are plain flops. Disagreements
of all voters are ORed into ``o_prot.tmr_err``.

Resources
---------

The unit has 18 multipliers wider than 8 x 8: three per interpolant
(12 x 13, 17 x 13, 17 x 13 bits), two 9 x 8 in the Gardner detector, the
18 x 10 proportional gain, and at a job start the square (11 x 11) and the
products L x u (13 x 11) and Q x s (12 x 11), shared by the two notches. The
product of the two gain codes is 8 x 8 bits. The constant factors of the Farrow
coefficients are shifts and adds. It holds 4,096 bits of sample words, 2,048
bits of symbol words, 1,024 bits of write queue data and 6,784 bits of bias
table in flops, and no RAM macro. The read tags (64 bits) and the write queue
destinations (28 bits) are held in three copies. Each lane's triplicated
state includes the 27-bit displacement and the 30-bit offset sum.

Synthesized alone at commit 6b59f9b (``make synth-unit-timing_recovery``,
slow corner, before placement), the unit has 160,127 cells and 21,650.9 um2
of standard cells, and its worst setup path has +397.4 ps of slack at 480
MHz with the port delays. ``doc/architecture.rst`` gives the figures by
submodule. No placement or routing has been run.

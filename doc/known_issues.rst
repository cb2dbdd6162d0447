Known issues
============

Every failing test, missed or unmeasured target, feature not built and
weakness known today is listed here with its reason.

Failing tests
-------------

The runner reads ``dv/known_failures.txt``, so these tests run in every
``make test`` without failing it. Timing figures are of the RTL of commit
5e2bfb1, whose records equal the C model's. A timing point must give a
mean under 0.01 symbol and a standard error (SE) under a third of it, and
the timing_point tests miss it for the cause given for top-timing_bias_b.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - top-timing_bias_b
     - With the notch at 0.24 cycle per sample (ksel 0) the mean is -1.37 %
       of a symbol and the SE 0.54 % over 104 bursts. Near the band edge the
       Gardner slope falls to a fifth while its noise stays
       (``doc/interface.rst``, Limits, and ``doc/units/timing.rst``, Loop
       filter).
   * - top-timing_point_m240_p240
     - Mean -0.0180 symbol at both -0.24 and +0.24 cycle per sample, SE
       0.0051 and 0.0050.
   * - top-timing_point_m250_p250
     - The worst SE of the ksel 0 sweep at 530 symbols, 0.0067 and 0.0073 at
       -0.25 and +0.25 (mean -0.0050 and -0.0088).
   * - top-timing_point_m260_p260
     - Mean +0.0121 and +0.0058 symbol at -0.26 and +0.26, SE 0.0056 and
       0.0057.
   * - top-timing_point_long_b1_m240_p240
     - The worst mean of the sweep, ksel 0 with 2,240-symbol bursts at +-0.24
       (C model -0.035 and -0.031 symbol over 104 bursts). Its 13 bursts a
       side give a mean of -0.0148 and -0.0395 symbol with an SE of 0.0081
       and 0.0087, so +0.24 misses by 3.4 SEs. It also fails the count of
       100.
   * - top-timing_point_k1_long_b1_m230_p230
     - The worst mean of ksel 1 with 2,240-symbol bursts, at +-0.23 (C model
       -0.020 and -0.021 symbol over 104 bursts). Its 13 bursts a side give
       a mean of -0.0215 and -0.0052 symbol with an SE of 0.0053 and 0.0044,
       so -0.23 misses by 2.2 SEs. It also fails the count of 100.
   * - top-timing_point_k3_long_b1_p220
     - ksel 3 with 2,240-symbol bursts at +0.22, the band-edge setting with
       the worst figures measured. Its 13 bursts give a mean of -0.0636
       symbol with an SE of 0.0127, 4.2 SEs beyond the target (RTL and C
       model equal at commit ddc28da, C model -0.0305 over 104 bursts). It
       also fails the count of 100.
   * - top-notch_chirp
     - A chirp 10 dB above the burst ends every burst CRC failed (header
       Es/N0 -5.5 to +1.25 dB against 20 dB sent). The notch follows the
       chirp, but its zero sweeps through the carrier band during the burst
       (``doc/interface.rst``, Limits, and ``doc/verification.rst``, Chirp
       through the floating-point chain).
   * - top-esn0_accuracy
     - The Es/N0 target is missed at 8 of its 28 points (Missed targets).

Missed targets
--------------

* The timing-bias target is missed at the points below (``make
  sweep-timing-model``, C model of commit ddc28da, 104 bursts a point,
  ``doc/verification.rst``, Timing-bias sweep). Each figure is the better of
  the reset window shifts and the second pair 3 and 15, and the worst such
  figure of the line is given. The causes are the LMS zero's response to
  the burst, which the table does not hold, the detector noise next to the
  band edge and, for ksel 2 and 3, the interferer left by the narrow notch
  (``doc/units/timing.rst``, Loop filter).

  * ksel 0, 530 symbols: -0.28 to -0.23 and +0.23 to +0.27, worst mean
    -0.0175 (+0.24), worst SE 0.0073 (+0.25).
  * ksel 0, 2,240 symbols: -0.26 to -0.22 and +0.21 to +0.28, worst mean
    -0.0310 (-0.24), worst SE 0.0059 (-0.25).
  * ksel 1, 530 symbols: -0.32 to -0.22, +0.22 and +0.24 to +0.32, worst
    mean +0.0176 (-0.26), worst SE 0.0065 (+0.26). Beyond 0.28 the SE
    alone misses (0.0038 to 0.0050).
  * ksel 1, 2,240 symbols: every point from 0.22 to 0.28 but -0.28, worst
    mean +0.0196 and worst SE 0.0102 (+0.28, one slip).
  * ksel 2, 530 symbols: -0.31 to -0.21 and +0.22 to +0.31, worst mean
    -0.0202 (+0.23), worst SE 0.0121 (-0.27).
  * ksel 2, 2,240 symbols: every point from 0.22 to 0.28, worst mean
    -0.0481 and worst SE 0.0287 (-0.28, 31 slips).
  * ksel 3, 530 symbols: every point from 0.22 to 0.28, worst mean +0.0471
    and worst SE 0.0284 (-0.28, 43 slips).
  * ksel 3, 2,240 symbols: every point from 0.22 to 0.28, worst mean
    +0.1757 (-0.27) and worst SE 0.0712 (-0.28), every burst CRC failed.
* A chirp that sweeps the notch zero through the carrier band is not served,
  so the requirement that such a burst decode is not met (top-notch_chirp).
  A chirp 15 dB below the burst decodes (``top-notch_chirp_weak``). In the
  floating-point chain (``make chirp-float``) the loss follows the jitter of
  the LMS zero, and a zero set on the chirp's frequency decodes every burst.
* ``top-esn0_accuracy`` misses its Es/N0 target (``doc/verification.rst``,
  Tests) at 8 of its 28 points. The RTL of commit 42904d8, whose 140
  records equal the C model's, gives these mean errors of the five bursts
  of a point in dB, a miss being marked with an asterisk:

  ======  ==========  ==========  ============  ============
  Es/N0   QPSK, NP 1  8PSK, NP 1  16APSK, NP 1  16APSK, NP 0
  ======  ==========  ==========  ============  ============
  0 dB    -3.35 *     -3.75 *     -16.30 *      -8.44 *
  5 dB    -0.05       +0.05       -0.90         -1.50 *
  10 dB   -0.75       +0.45       +0.45         -0.75
  15 dB   +0.10       +0.45       +1.10 *       -0.65
  20 dB   -1.10 *     -0.45       -0.35         -1.90 *
  25 dB   -1.35       -0.70       -0.30         -2.20
  30 dB   -0.90       -2.55       -1.70         -6.60
  ======  ==========  ==========  ============  ============

  Every burst from 5 dB has a result, and the lowest mean reading at 25 and
  30 dB is 22.80 dB (16APSK without a pilot block, 25 dB). Every detected
  burst at 0 dB, every 8PSK burst at 5 dB and every 16APSK burst at 5 and
  10 dB fails its CRC. In the C model over 500 bursts a point (``make
  esn0-top``, seeds 100 to 199) no burst from 10 dB up reports a timing
  offset more than 0.1 symbol from the one sent, and bursts that start
  within 0.125 symbol of half a symbol fail their CRC no more often than the
  others. The known causes follow, with the C model's figures from the same
  target.

  * At 0 dB the signal total of one 16-symbol block less its noise
    correction is at or below zero in some bursts, which then read -32 dB,
    and the logarithm of the noisy ratio reads low. The means are -3.20,
    -2.75 and -2.96 dB with one pilot block and -6.66 dB without, and 20 to
    34 of the 500 bursts of each setting have no result.
  * With one pilot block the estimate is unbiased from 5 to 20 dB (means
    -0.15 to +0.17 dB), but the totals hold 15 symbols of noise, so a burst
    spreads 1.15 to 1.29 dB rms from 10 to 20 dB and 1.83 to 2.00 dB at
    5 dB. The mean of five bursts then has a standard error of about
    0.55 dB from 10 to 20 dB, and the 1 dB limit is missed at random.
  * Without a pilot block the estimate comes from the unique word and reads
    low (means -0.85, -0.98 and -1.81 dB at 10, 15 and 20 dB), most at start
    offsets between 0.125 and 0.375 symbol. There the UW correlator's coarse
    frequency, taken at the whole-sample peak (``doc/units/detector.rst``,
    Coarse frequency), is off by up to 339 x 2^-16 cycle per symbol (rms 128
    to 149) at a quarter symbol for bursts sent without a frequency offset,
    against at most 53 (rms 10 to 21) at whole-sample offsets, at 20 dB.
    Carrier recovery derotates the halves of the unique word by that
    frequency alone (``doc/units/carrier.rst``, Phase and frequency), so
    their coherent sums lose signal. At 20 dB and a quarter symbol the mean
    error is -3.50 and -3.67 dB, and the same estimate recomputed with the
    true frequency gives -0.74 and -0.64 dB. At 30 dB the bursts between
    samples read 6.1 to 10.2 dB low, and 3.8 to 5.5 dB low with the true
    frequency, against at most 0.45 dB at whole-sample offsets. This
    remainder is put down to the cubic interpolator's error between samples
    and the timing loop's pull-in during the unique word, which have not
    been measured apart.

* ``make pnr`` fails, because five units have not finished a layout. The
  notch bank at full size (89,787 cells) was stopped twice by the kernel
  for lack of memory in detailed routing, at 11.7 GB beside other layouts
  and at 19.5 GB beside a CI run. Its repaired setup slack before routing
  was +0.04 ps with no setup margin. Detailed routing of the reduced TPC
  decoder alone took 12.6 GB, so the notch bank needs the machine to
  itself and may need more than its 23 GB. The burst detector (119,706
  cells reduced),
  timing recovery (76,406), carrier recovery (72,180) and the burst buffer
  (341,204, no reduced size) were not routed (``make pnr``, commit
  afe7fe1, ``doc/architecture.rst``, Layout).
* The page allocator alone (commit 494efdb) fails its report on unclassed
  flip-flops and on ``o_prot`` paths of -81.3 ps that inside the buffer end
  at a register. A unit alone is checked only against its own class lines.

* ``.ci/run`` on two cores took 78.5 minutes and 156.5 processor minutes at
  commit 4c289d3, over the hour that CI time aims at and under the two-hour
  limit (``doc/verification.rst``, CI time).

Not yet measured or not yet built
---------------------------------

* Block timing is known only before placement, where the joined netlist
  meets 480 MHz with +16.8 ps (commit f26267d, the notch bank and burst
  buffer of commit 6d526b4 with the same RTL, ``make synth-assemble``,
  ``make sta``, ``doc/architecture.rst``, Synthesis). Plain ``make synth``
  was not run as one command after the last change, but each of its steps
  was, with those two netlists taken from earlier runs.
* Units are laid out alone with the port timing and corner report of commit
  0897d68 (``make pnr-unit-UNIT``). The demapper (RTL of commit 42904d8),
  codeword assembly (RTL of commit c87b645), ingress (RTL of commit
  a648b31), control (RTL of commit a648b31, laid out from the tree of
  42de24e) and egress (RTL of commit b243a8a, hold margin of 0ecac36) meet
  every layout figure. Only egress was laid out again after the last
  change of the tree, which touched neither the RTL nor the settings of the
  other four. Control's detailed routing takes 2 h 14 min and 18.8 GB on a
  machine of 23 GB. The TPC decoder at its reduced size meets every layout
  figure (RTL of commit f7037de). The five other units have not finished a
  layout (above),
  and the block is not laid out whole.
* Gate-level replays (``make gate-UNIT``) run only for the synthesized
  netlists of the laid-out units (demapper, codeword assembly, ingress,
  egress and control), not for their netlists after placement and routing,
  and only over ``top-qpsk_burst`` and, for control, ``top-table_access``.
  No other unit has a port table, so no other netlist has run a test.
* The 0.02 dB gap of the fixed-point decoder to the floating-point one at
  a frame error rate of 1e-2 (``make fer``) rests on 800 frames a point and
  runs outside CI.
* Notch suppression and chirp depth are measured only on the notch bank's
  own output (``make unit-notch_bank``, ``doc/units/frontend.rst``, Limits).
* Not made: the timing controls of ksel 3, of ksel 2 at +-0.18 and +-0.32
  and of ksel 1 to 3 at 2,240 symbols, and the sweep of the second loop
  pair on the RTL. A bias table that includes the LMS zero's response was
  weighed on the C model only and is not the table of ``dv/tests/cases``.
  The Es/N0 figures of several pilot blocks are of the C
  model with four bursts a point (``make esn0-sweep``).
* The peak memory of a CI run on 8 cores (about 13 GB estimated for 16
  compile groups) has not been measured.
* Formal checks of page ownership (3 pages, no reclaim walk), page return
  (2 pages), the broken link of a granted page (3 pages) and the order queue
  (10 cycles, two carriers) are bounded, because longer proofs did not
  finish (``doc/verification.rst``, Formal). Only the ``tnd_fifo`` checks,
  the voters and the poison write are proved by induction. The order queue
  task runs the watchdogs with bounds cut to 1 to 3 cycles, so it checks
  the order of a stalled header but not the design's bounds. The generation
  bit has no proof. The poison proof corrupts no word, so a scrub
  write-back ahead of the poison write is left to ``a_poison_write``, and no
  test has one yet. In simulation the page return assertions apply only
  after 88 quiet cycles (3 to 1,683 cycles of the top tests counted in
  ``doc/verification.rst``) and not after a double error or a reclaim
  request. No test reads a granted page before its first link write, so
  ``a_fresh_link_broken`` has not yet checked a read in simulation.
* Some cover points of the test plan are not yet written
  (``doc/verification.rst``, Cover points).
* No test of ``make test`` reaches 20 of the error cover points of the
  memories and queues, so ``make coverage-check`` reports them without
  failing (``UNCHECKED`` in ``scripts/coverage.py``, each with its reason).
  No test plants an error in the timing bias table, the spill requests of the
  UW correlator, the prefetch FIFO, the free-job FIFO, the order queue links,
  the order queue's burst identities or the drop run records, so both points
  of each are left out. Errors in
  the symbol write key queue are planted by ``make unit-burst_buffer`` only,
  which has no ``tnd_cover``. ``top-queue_sbe`` plants no single-bit error
  in the job table events, their key words, the link write queues or the
  free queues, whose double-bit points are hit.
* ``a_vote`` of ``tnd_tmr_reg`` fired once in a CI run whose log was not
  kept. It has not fired since it was put back, in the coverage build of
  ``.ci/run`` (commit 58e6efb) included, so that failure is not reproduced.
* The tests of ``dv/tb/tb_tests_guard.svh`` and the ``top-ctx_c_`` tests
  ran once each. The guard tests restore a planted word once its reader has
  read it, so a count by a later reader of that word is not seen. The exact
  counts of the ``top-qdata_``, ``top-scrub_`` and fault tests come from the
  specification's rules, not from an earlier run.
* The shared job-start datapath of timing recovery was checked against the
  table formula only by a unit testbench that is not in the repository.
* Front-end scrub tokens lie outside ``CNT_SCRUB_PASS`` and are not sent
  under full input load, and how often one is skipped is not measured.
* No test runs traffic during the reclaim walk, reaches the 32-deep close,
  snapshot and free queues of the burst buffer (unit test at most 5), or
  drives the link scrub in ``make unit-burst_buffer``.
* No test plants an error in the triplicated queues of carrier recovery or
  codeword assembly, in the burst detector's pending counts, in two decoder
  memories in one cycle, in both words of one UW request, or as a single-bit
  error in an active carrier configuration word read by many beats.
* The ``top-qdata_`` tests plant at bits 0 and 1 of an early word, so the
  field hit follows the queue's layout, and ``top-qdata_wr_data`` compares
  only the plan and payload after its error.
* Not built: ``fakeregfile_32x46`` macros for the buffer's snapshot, close
  and free queues (held in flops), and a register in front of the AGC's
  multiplies that would take the ingress paths off the ports.

Weaknesses
----------

* Side visits are handled one at a time, five cycles each, and the page
  free of a capture that a side visit ends waits for a cycle in which stage 9
  of the sequencer sends no buffer write, link write or page free, and holds
  the next side visit until then. The visit bound of ``doc/interface.rst``
  (Shadow switching) therefore rests on stage 9 being busy for fewer than
  about 100 cycles in the 274 after a tick. A stage-9 output comes from at
  most three samples in any 32 of one carrier's capture (a word write, a link
  write and the close), which gives 96 cycles for 32 carriers with a few
  samples each, but no test drives that case. The same wait can put the page
  free after the carrier's next page request when stage 9 is busy for five
  cycles in a row.
* A side visit reads the enable and lost bits that control keeps beside the
  carrier configuration words. A double-bit error that no front-end read or
  scrub has found yet is not seen by it, so the capture ends with cause 7 or
  10 without ``dbe`` where a visit in a cycle without a beat would give
  cause 6.
* When a carrier that a switch left enabled but unserved is sent again with
  its first beat three cycles after the tick, the design ends its old
  capture with cause 10 thirteen cycles after the tick, where the side visit
  rule gives eight (``make top-fullrate_visit_resume``, a known failure).
  The header, its order before the carrier's next entry and the pages agree
  with the C model. The cause has not been found.
* ``make top-ccfg_mark_sidevisit`` checks a side visit of a configuration
  word with a found double-bit error against ``doc/interface.rst`` only,
  because the C model reads the enable bit alone and has no lost bit.
* The side lane's copy of the staging job and page fields and the enable
  and lost bits in control are not reached by any fault-injection test, and
  the copy of a carrier that is not sent is not scrubbed.
* While any cause-2 header waits, PLAN and PLAN_INDEX writes to both banks
  are refused, so under a decoder overload software cannot load a plan until
  the overload has passed and every dropped header has been sent. No status
  bit shows the hold.
* Five switches that change a UW while bursts of each older version wait
  leave a UW without a place, and bursts taken then are dropped with cause 6
  and ``dbe`` although no memory error occurred. No status bit shows it.
* Only the fields of an egress record or descriptor that steer egress or
  name the burst (carrier, bank, plan_idx and slot) are triplicated. The
  other header fields (modulation, code, uw, iterations, ``crc_ok``, ``sbe``,
  ``dbe``, ``lost``, step, spacing, timing and frequency offsets, Es/N0, gain
  and notch states) are single copies in the front record, the back record
  and the order queue's descriptor, held for the whole of a switch stall. An
  upset there sends that one header with a wrong value in that field and no
  flag, while its identity, status and payload stay correct.
* The watchdog bounds rest on the worst cases derived in
  ``doc/interface.rst``, Watchdogs, not on runs near them. The largest
  counts seen are 4,639 (carrier) and 1,396 (egress) in ``top-throughput``.
  The timing watchdog has no cover point, and no test delays the correlator
  or the timing lanes towards a bound.
* Pages lost to a double-bit error or to a job a watchdog cannot name return
  only through the reclaim walk, which needs the buffer idle for 64 cycles,
  so unbroken traffic keeps them out of use. During the walk the prefetch
  FIFO is not refilled (``doc/units/buffer.rst``, Reclaim walk).
* The walk trusts the client rule that every page of a job is freed before
  egress accepts its header, which is not checked at the top level
  (``doc/units/buffer.rst``, Rules for the clients).
* Data queues of at most four words, the decoder's line tag delay,
  egress's payload read-ahead and the buffer port's corrected word held
  until its write-back have no code, so an upset there corrupts one item
  without a flag (``doc/architecture.rst``, Protection). The corrected word
  is written back with new check bits, so such an upset stays in the stored
  word.
* Single copies remain where an upset passes as valid: the sequencer's
  stage-8 and stage-9 registers and the front end's intermediate results,
  engage conditions, ``o_s5_notch`` and capture flags
  (``doc/architecture.rst``, Protection).
* Two upsets in two copies of one triplicated word within a cycle are not
  masked, so a buffer response or symbol word can go to the wrong lane or
  page.
* A buffer symbol write whose address and key word both have a double-bit
  error sets ``dbe`` on every burst in timing recovery at that time (up to
  four), because the queue does not name the word's job.
* Pending error counts saturate (15 in the UW correlator, 255 elsewhere,
  including the decoder), so a larger burst of errors is counted short. A
  unit reports at most one single-bit and one double-bit error a cycle, so
  errors that one unit finds together reach the counters one a cycle.
* Some errors count more than once, at counting events that
  ``doc/interface.rst`` (Error counting) names: a buffer word error read
  while the port holds the write-back of another word, a BIAS table error at
  every read, a plan entry error that the fetch counts and a scrub visit
  repairs or marks before the act, and any counting read that comes between
  a scrub visit's read and its write-back. A sample that follows its
  carrier's scrub token within eight cycles counts the token's staging error
  again, against the staging word's rule. A second single-bit error in a
  plan entry repaired between fetch and act is not counted.
* A scrub visit of an active plan bank, extrinsic RAM or LLR word gives up
  after 64 cycles without a free port, so heavy traffic can leave such words
  unchecked for many passes, and payload words are repaired only while
  egress is stalled. The scrub tests plant errors in words the traffic does
  not write, except ``top-buffer_dbe`` and the ``top-scrub_read_`` tests.
* The ``sbe_`` tests credit an error as read when ``CNT_SBE`` moves while it
  is followed, so a second count of an earlier word that stays readable
  could pass for the read of a later one (``doc/verification.rst``, Not yet
  tested).
* A scrub visit leaves a double-bit error in a data memory word (buffer,
  extrinsic and hard-decision RAM, payload FIFO, LLR memory) to its reader
  and counts nothing, so such an error in a word that no burst reads is
  never counted.
* The C model does not follow the data that a double-bit error corrupts in a
  staging word or an extrinsic word, nor errors in the queues other than the
  UW correlator's, the symbol write address and the losses of the watchdog
  tests, so ``top-dbe_staging``, ``top-dbe_extrinsic``,
  ``top-staging_race_dbe`` and those queue tests compare their ``dbe``
  records on plan fields only (``doc/verification.rst``, C reference model).
* The specification does not give which header fields a job row read with a
  double-bit error carries, so the model leaves the fields the row holds
  uncompared in that record. Nor does it give the bit layout of a plan entry's
  codeword, so the modulation, code and uw of an entry fetched with a
  double-bit error are not compared.
* The model names a planted error by the job the testbench finds for the
  word, from the capture and symbol writes, the LLR tile writes and the next
  decoder result. A word error in one of a capture's first five words planted
  while the correlator reads it, or an extrinsic word written in a codeword's
  last pass that egress does not read and the next codeword overwrites after
  the header has left, would be predicted wrongly. Neither was seen.
* The cycle at which the model's context C read meets a planted flip (the
  offset of a context A read) was fitted to the design on the seven plants
  of ``top-ctx_c_dbe``, because ``doc/units/detector.rst`` places the read
  in stage 2 without saying at which clock edge a flip in the flop row is
  seen. The seven-cycle write-back gap is the specification's.
* The model does not follow a context's reset row after a double-bit error,
  a burst lost to ``CNT_LOST`` or spilled UW requests, and the tests avoid
  these cases.
* The model takes job grants and buffer-full aborts from the design's ports,
  and holds detection reports only to order and a bound of 81 cycles
  (``doc/verification.rst``, C reference model).
* Some cycles are not specified, so the model may differ by a cycle or a
  sample: a UW table switch while a request waits, a BIAS write before a
  job starts, the sweep's release of a carrier, and the close after a
  carrier configuration word with a double-bit error. The tests keep clear
  of these, and the model counts a cancelled token's read as finding it.
* A double-bit error in an active carrier configuration word disables the
  carrier until software writes it again.
* The decoder settings memory is neither cleared nor scrubbed. A
  double-bit error in a row, found at the hand-over, drops the burst with
  cause 6 after the decoder has decoded stale words, whose errors count again.
* The UW spill queue and double-bit errors in key words of the link write,
  event and symbol write queues alone have no top-level test
  (``doc/units/detector.rst``, Limits).
* The plan bank history holds 1,024 superframes. The cause-2 headers of a
  whole superframe of a drop run that egress starts 1,024 or more
  superframes later carry ``dbe`` and may name the wrong bank and entries
  (``doc/interface.rst``, Drop headers). A slow carrier's capture can stay
  open for about 322 superframes of 2,048 cycles and the decoder backlog adds
  about 163, so only a switch stall reaches the limit. These figures are
  derived, not measured.
* A tick during the sweep is outside the specification. The sweep's bound
  of 2,048 cycles is derived, not measured, and a carrier swept late can
  drop an early entry for overlap. No test aims at either, nor at a lost
  context A followed by the sweep.
* With ``agc_target`` 32 a 16APSK burst more than about 3.5 dB stronger than
  the last detected burst of its carrier clips. Steps above 6 dB are not
  tested (``doc/units/frontend.rst``, Input power).
* Away from the band edges the timing offset spreads 0.021 to 0.032 symbol
  rms a burst at 10 dB (C model). No rule ties the loop shifts to
  ``agc_target``.
* A plan entry longer than its burst leaves noise at the end of the
  capture, and the AGC commits its estimate of that noise. A 2,240-symbol
  burst in a 2,560-symbol entry at 10 dB Es/N0 therefore opens every later
  capture of its carrier about 10 dB above ``agc_target`` (gain code 130 to
  131 against 117), and 92 of 104 such bursts failed their CRC
  (``timing_point_max_m250_p250``, C model of commit ddc28da). The AGC
  rules are those of ``doc/units/frontend.rst``, and no test covers it.
* The bias table holds 6,784 bits in flops, because no macro set fits the
  SRAM bits left below the limit, and no top-level test plants an error in
  it (``doc/architecture.rst``, Memory plan).
* The decoder holds 11,207 flip-flops outside the copies with no reduction
  found, and the notch bank's records carry every notch field to stage 8
  (``doc/architecture.rst``, Synthesis).
* Buffer sample entries hold I in the upper byte and symbol entries in the
  lower byte, two documented but different formats.

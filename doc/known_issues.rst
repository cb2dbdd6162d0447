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
   * - top-timing_point_long_b2_m240_p240
     - The worst mean of the sweep, ksel 0 with 2,240-symbol bursts at +-0.24
       (C model -0.035 and -0.031 symbol over 104 bursts, RTL -0.0399 and
       -0.0284 with SE 0.0063 and 0.0087 on the case of commit fb3303c). The
       test runs 26 bursts a side, so it also fails the count of 100.
   * - top-timing_point_k1_long_b2_m230_p230
     - The worst mean of ksel 1 with 2,240-symbol bursts, at +-0.23 (C model
       -0.020 and -0.021 symbol, RTL -0.0113 and -0.0222 with SE 0.0048 and
       0.0053 on the case of commit fb3303c). It also fails the count of 100.
   * - top-notch_chirp
     - A chirp 10 dB above the burst ends every burst CRC failed (header
       Es/N0 -5.5 to +1.25 dB against 20 dB sent). The notch follows the
       chirp, but its zero sweeps through the carrier band during the burst
       (``doc/interface.rst``, Limits, and ``doc/verification.rst``, Chirp
       through the floating-point chain).
   * - top-scrub_read_llr
     - A double-bit error planted in two check bits of an unread LLR word
       raised ``CNT_DBE`` at the scrub visit, but none of the scrub events
       the test watches, and the decoder's later read (cycle 96,248) did not
       count it, so ``CNT_DBE`` read 1 where 2 is expected.
   * - top-ctx_c_dbe
     - The design meets every check (one drop of cause 6 with ``dbe``,
       ``CNT_DBE`` = ``CNT_FATAL`` = 1, every page and job free). The C model
       is not told of the context C error and trains carrier 18's gain on the
       hit capture, so the carrier's next record differs (gain 91 against 93).

Missed targets
--------------

* The timing-bias target is missed at most points from 0.22 to 0.28 cycle
  per sample for every ksel and burst length measured, with worst means of
  0.018 to 0.048 symbol and SEs of 0.0063 to 0.0284 (``make
  sweep-timing-model``, commit a4e37b9, ``doc/verification.rst``,
  Timing-bias sweep).
* A chirp that sweeps the notch zero through the carrier band is not served,
  so the requirement that such a burst decode is not met (top-notch_chirp).
  A chirp 15 dB below the burst decodes (``top-notch_chirp_weak``). In the
  floating-point chain (``make chirp-float``) the loss follows the jitter of
  the LMS zero, and a zero set on the chirp's frequency decodes every burst.
* CI on two cores took 66.6 minutes against one hour (``.ci/run``, commit
  10a3728, ``doc/verification.rst``, CI time). The merged tree of commit
  39359a9 took 104.8 processor minutes on eight idle cores and was not run
  on two.
* With the port delays of a unit alone, at commit 0b0e9a3, ingress misses
  480 MHz by 86.9 ps, the burst detector by 26.9 ps and the burst buffer by
  6.5 ps. Joined, these paths meet it (``doc/architecture.rst``, Synthesis).
* The page allocator alone (commit 494efdb) fails its report on unclassed
  flip-flops and on ``o_prot`` paths of -81.3 ps that inside the buffer end
  at a register. A unit alone is checked only against its own class lines.

Not yet measured or not yet built
---------------------------------

* Block timing is known only before placement, where the joined netlist of
  commit 9067b01 meets 480 MHz with +38.4 ps (``make synth-assemble``, ``make
  sta``, ``doc/architecture.rst``, Synthesis). Timing recovery at commit
  6b59f9b has not been joined again.
* Ingress, the demapper, codeword assembly and egress are laid out alone
  and meet every layout figure (``make pnr-unit-UNIT``, RTL of commit
  9391b60). The layout of control (constraints of commit 29979a2) had not
  finished routing, and after global routing it missed WC setup by 12.1 ps
  on 30 paths from the APB ports to ``o_prdata``. The notch bank, burst
  detector, burst buffer, timing recovery, carrier recovery and TPC decoder
  are not laid out, whole or at a reduced size, because each is above
  60,000 cells, which take about 18 GB on a machine of 23 GB. The block is
  not laid out whole.
* Gate-level replays of ``top-qpsk_burst`` pass for the netlists of those
  four layouts (``make gate-UNIT``). No other unit has a port table, so no
  other netlist has run a test.
* The 0.02 dB gap of the fixed-point decoder to the floating-point one at
  a frame error rate of 1e-2 (``make fer``) rests on 800 frames a point and
  runs outside CI.
* Notch suppression and chirp depth are measured only on the notch bank's
  own output (``make unit-notch_bank``, ``doc/units/frontend.rst``, Limits).
* Not made: the 2,240-symbol timing sweeps of ksel 2 and 3 and the ksel 1
  points at +-0.28. The Es/N0 figures of several pilot blocks are of the C
  model with four bursts a point (``make esn0-sweep``).
* The peak memory of a CI run on 8 cores (about 13 GB estimated for 16
  compile groups) has not been measured.
* Formal checks of ``tnd_fifo``, page ownership (3 pages, no reclaim walk),
  page return (2 pages) and the order queue (10 cycles, two carriers) are
  bounded, because longer proofs did not finish (``doc/verification.rst``,
  Formal). The order queue task runs the watchdogs with bounds cut to 1 to
  3 cycles, so it checks the order of a stalled header but not the design's
  bounds. The generation bit and the poison write have no proof, and page
  return and the grant clear rule no concurrent assertion.
* Some cover points of the test plan are not yet written
  (``doc/verification.rst``, Cover points), and errors are covered per
  protection source, not per memory.
* ``a_vote`` of ``tnd_tmr_reg`` fired once in a CI run whose log was not
  kept. It has not fired since it was put back, in the coverage build of
  ``.ci/run`` (commit 58e6efb) included, so that failure is not reproduced.
* The tests of ``dv/tb/tb_tests_guard.svh`` and the ``top-ctx_c_`` tests
  ran once each. The guard tests restore planted words and count scrubber
  finds themselves, so a second count of a restored word is not seen. The
  exact counts of the ``top-qdata_`` tests come from the specification's
  rules, not from an earlier run.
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
* Double-bit errors in both codes of one context C row leave the capture
  with no job to close, and software must reset the block.
* Data queues of at most four words, the decoder's line tag delay and
  egress's payload read-ahead have no code, so an upset there corrupts one
  item without a flag (``doc/architecture.rst``, Protection).
* Single copies remain where an upset passes as valid: the sequencer's
  stage-8 and stage-9 registers and the front end's intermediate results,
  engage conditions, ``o_s5_notch`` and capture flags
  (``doc/architecture.rst``, Protection).
* Two upsets in two copies of one triplicated word within a cycle are not
  masked, so a buffer response or symbol word can go to the wrong lane or
  page. A buffer symbol write whose address and key word both have a
  double-bit error is dropped, and its burst is decoded without a flag.
* Pending error counts saturate (15 in the UW correlator, 255 elsewhere,
  including the decoder), so a larger burst of errors is counted short. A
  unit reports at most one single-bit and one double-bit error a cycle.
* Some errors count more than once: a sample word's double-bit error read
  twice, a scrubber find read again, a drop run error, an APB read of a
  carrier configuration word, and a sample that follows its carrier's scrub
  token within eight cycles. A second
  single-bit error in a plan entry repaired between fetch and act is not
  counted (``doc/interface.rst``, Error counting).
* A scrub visit of an active plan bank, extrinsic RAM or LLR word gives up
  after 64 cycles without a free port, so heavy traffic can leave such words
  unchecked for many passes, and payload words are repaired only while
  egress is stalled. The scrub tests plant errors in words the traffic does
  not write, except ``top-buffer_dbe``.
* The ``sbe_`` tests other than those of contexts and staging accept a
  higher count, so an unread error can be hidden by an earlier one read
  again (``doc/verification.rst``, Not yet tested).
* The C model is not told of errors in buffer words, links, the job table,
  LLR and extrinsic RAM, the payload FIFO and most queues, so those tests and
  ``top-dbe_staging`` compare records only, and ``dbe`` records on plan
  fields only (``doc/verification.rst``, Unit boundaries).
* The model does not follow a context's reset row after a double-bit error,
  a burst lost to ``CNT_LOST``, spilled UW requests or the header of a plan
  entry fetched with a double-bit error, and the tests avoid these cases.
  ``top-dbe_seq_ctx_early`` and ``top-dbe_ctx_disable`` check their hit
  bursts against the specification only.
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
* Drop runs are held in 32 records. Beyond that a dropped burst has no
  header and only ``CNT_LOST`` and ``IRQ_STATUS.LOST`` report it.
* A tick during the sweep is outside the specification. The sweep's bound
  of 2,048 cycles is derived, not measured, and a carrier swept late can
  drop an early entry for overlap. No test aims at either, nor at a lost
  context A followed by the sweep.
* With ``agc_target`` 32 a 16APSK burst more than about 3.5 dB stronger than
  the last detected burst of its carrier clips. Steps above 6 dB are not
  tested (``doc/units/frontend.rst``, Input power).
* A burst without pilot blocks reads Es/N0 low (mean error -3.2 dB, 4.4 dB
  rms from 10 to 20 dB, -11.9 dB at 30 dB, ``make esn0-top``, commit
  46b57c9), and one pilot
  block spreads 1.25 dB rms (``doc/units/carrier.rst``, Noise and Es/N0).
  Away from the band edges the timing offset spreads 0.021 to 0.032 symbol
  rms a burst at 10 dB (C model). No rule ties the loop shifts to
  ``agc_target``.
* The bias table holds 6,784 bits in flops, because no macro set fits the
  SRAM bits left below the limit, and no top-level test plants an error in
  it (``doc/architecture.rst``, Memory plan).
* The decoder holds 11,206 flip-flops outside the copies with no reduction
  found, and the notch bank's records carry every notch field to stage 8
  (``doc/architecture.rst``, Synthesis).
* Buffer sample entries hold I in the upper byte and symbol entries in the
  lower byte, two documented but different formats.

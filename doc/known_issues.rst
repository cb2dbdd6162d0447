Known issues
============

This list holds every failing test, missed or unmeasured target, feature not
yet built and weakness found so far, one line and a reason each. A release
has none of the failures or missing features below.

Failing tests
-------------

The runner reads ``dv/known_failures.txt`` so that these tests run in every
``make test`` without failing it.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Reason
   * - top-timing_bias_b
     - With the notch at 0.24 cycle per sample (ksel 0), next to the band
       edge at 0.25, the mean error is +0.084 symbol with a standard error
       of 0.011, and the loop slips on some bursts. The -0.17 cycle per
       sample half meets the target. Near +-0.25 cycle per sample the notch
       removes much of one edge of the band, and the Gardner S-curve, which
       is made only of the two edges, falls to 29 % of its clean amplitude
       (S-curve of the notched pulse in ``dv/py/gardner.py``). The loop then
       pulls in slowly, its error spreads by 0.12 symbol rms a burst, and
       the bias it settles at is not the S-curve theory's. Timing loop
       shifts from 1 to 5, integral shifts 11 to 15 and a gear shift after 64
       to 200 symbols were tried in the C model only, and none brought the
       spread of this group under 0.10 symbol. See Limits in
       ``doc/interface.rst``.
   * - top-notch_chirp
     - A chirp 10 dB above the burst, sweeping 80 % of the band once per
       1,000 samples, ends every burst CRC failed. With mu_shift 3 the notch
       engages and follows the chirp, and the UW is found, but the notch
       zero sweeps through the carrier band during the burst. As it passes
       a frequency the one-pole notch turns the phase there by up to a
       quarter turn either way within about 50 samples (ksel 0), so the
       unique word, the pilots and the Gardner bias see a channel that
       changes within the burst. The four headers report Es/N0 from -5.5 to
       +1.25 dB against 20 dB sent, and one a frequency offset of 1,872.
       This is a limit of the specified notch (see Limits in
       ``doc/interface.rst``). Contractions ksel 1 to 3 and mu_shift 4 and 5
       were tried in the C model only, and each lost the UW or decoded no
       burst.

``make top-order_random PLUSARGS=+order_seed=2`` fails, while seeds 1 and 3
(seed 1 runs in ``make test``) pass. Seed 2 is the only one of the three whose
plans hold entries not reached next to captures straddling a tick. It gives
eight overlap drops (cause 3) in superframes whose plans have no overlap, no
header for two entries of carrier 27 in superframe 0 and one in superframe 6,
and ends with 44 pages owned and 3 jobs not free. Neither the test's plan
generator nor the sequencer's flush has been cleared as the cause.

Checks not yet in CI
--------------------

* Every unit now runs at the top level, so coverage (90 % of lines and
  branches with the test plan's cover points) and formal proofs (page
  ownership, header completeness, voter masking) are due in CI. Neither is
  built. The ownership and header-order properties exist only as concurrent
  assertions in simulation.
* ``make mutants`` runs the planted faults of control, burst buffer, decoder
  and notch bank, whose own tests pass. Rows 11 (notch bank) and 22 (decoder)
  of ``dv/mutants/table.csv`` survived their tests and are marked open with
  the reason. They need new tests and are not run in CI until then. Row 29
  (burst buffer) is killed by the link-queue double-error case of ``make
  unit-burst_buffer`` and runs in CI again. The 16 rows of the other units are
  checked by top-level tests only and have not been run.
* ``make synth`` has not finished on the full design. The flattened run with
  the flow's speed script spent more than 60 minutes in ABC on the top without
  finishing, and the run that keeps the units as modules with the area script
  was still in ABC when work stopped. The coarse netlist of the flattened run
  holds 77 SRAM macros with 1,570,176 bits and 52 multipliers wider than 8 by 8.
  The standard-cell area by unit, the triplicated flip-flop count and the
  timing of the full design at 480 MHz are not measured.
* The flip-flop classes in ``syn/flop_classes.txt`` were written from the
  register names of the coarse netlist and checked against the gate netlist of
  the decoder, egress and the notch bank alone. In the notch bank six
  flip-flops lost their names in synthesis (fed by ``ccfg_r``, ``entry_r`` and
  ``s4_prod_r``) and have no class yet, so its report fails. Those of the
  other units have not been checked against a gate netlist, and some of them
  still match whole sub-blocks (carrier recovery datapath, Gardner detector,
  burst geometry, notch stages) rather than single registers.
* ``make pnr`` does not exist yet.
* The gate-level run of the netlist from unknown values in Icarus is not set
  up.

Targets not measured
--------------------

* Accuracy: ``make fer`` measures the frame error rate gap between the fixed
  and floating-point decoders at 0.02 dB at 1e-2, outside CI and with only
  800 frames a point (about 15 frame errors near 1e-2).
* Notch: suppression and chirp depth in decibels are measured only by ``make
  unit-notch_bank`` on the notch bank's own output. The top-level notch tests
  check the header notch state and the decode result.

Features not built
------------------

* The scrubber walks the buffer words, page links and carrier configuration
  only. The job table, both plan banks, the LLR ping-pong memory, the
  extrinsic and hard-decision RAM and the payload FIFO have no scrub path yet,
  so an error there is found only by a functional read. Front-end contexts
  are rewritten by scrub tokens outside the scrubber's pass.
* SECDED on the flop queues of more than four words (timing recovery tag
  FIFO, carrier recovery reader tag FIFO, UW correlator queue) and on the
  flop queues of codeword assembly, the decoder engines and egress.
* Top-level tests not yet written: single-bit and double-bit errors under
  traffic in every memory other than the buffer data (``top-buffer_dbe``
  covers a double-bit error there), the TUSER error bit of affected beats,
  the double-bit error mid-decode with egress stalled and the buffer full,
  and tests that kill planted faults 11 (notch bank) and 22 (decoder).

Weaknesses
----------

* A disabled carrier's open capture ends only when a scrub token visits it.
  With scrubbing off, its header waits until scrubbing is enabled.
* The plan entries of a superframe in which a carrier has no sample visit
  (a disabled carrier, or a carrier the channelizer does not serve) get no
  header, and neither do the entries left when a tick comes during a flush of
  entries not reached. A carrier disabled for several superframes drops its
  entries not reached when it is enabled again, with the slot of the
  superframe before that one.
* Entries not reached are read from the bank that has become the shadow bank,
  so a shadow plan write soon after a switch can change their headers.
* The CODE table is read live by the sequencer's geometry (stages 4 to 6),
  carrier recovery, assembly and the decoder, so a switch that changes it
  while a burst is in flight changes that burst's geometry.
* Drop runs are held in 32 records. Beyond that a dropped burst has no header
  and only ``CNT_LOST`` and ``IRQ_STATUS.LOST`` report it.
* A double-bit error in a page link seen by a reading client is flagged on its
  data but does not abort the job.
* With ``agc_target`` 32 a 16APSK burst more than about 3.5 dB stronger than
  the last detected burst of its carrier clips, because the gain is set only
  at a capture open. Bursts 6 dB apart at 15 dB Es/N0 still decode at 32
  (``top-agc_alternate``), and an ``agc_target`` of 20 keeps them unclipped.
  Larger steps are not tested.
* A UW detection report that arrives after the next capture of the carrier
  has opened is dropped, so that burst does not train the AGC base gain.
* Timing recovery starts on a whole sample and does not settle within the
  unique word. An 8PSK burst half a sample off at 30 dB Es/N0 has a unique
  word near 11 dB SNR, so its reported Es/N0 (10 dB in
  ``top-mixed_modcod``) and its noise scale are low. The timing loop shifts
  reset to 3 and 13, which every traffic test uses. No rule ties them to
  ``agc_target``.
* In the front-end pipeline the context records are voted at every stage, but
  the intermediate results of the arithmetic (products, differences and
  squares between stages) are single copies, so an upset there can still be
  written back with valid check bits.
* The sequencer's stage records are triplicated whole, including fields that
  are constant in early stages, so stages 2 to 8 hold 21 copies of a record
  of more than 800 bits (the staging word alone has 512). The flip-flop count
  after synthesis is not measured.
* The notch fraction in the burst's snapshot has three bits, so the bias is
  interpolated at the middle of an eighth of a bin. ``make bias-table`` finds
  the interpolated table within 0.0013 symbol of the S-curve theory at those
  middles, but at the ends of an eighth the theory moves away by up to 0.014
  symbol for ksel 0 next to +-0.25 cycle per sample (0.0064, 0.0027 and
  0.0022 symbol for ksel 1 to 3).
* The bias interpolation of timing recovery forms the product by 2f + 1 (up
  to four terms and a rounding constant) and the curvature term in one cycle,
  and adds them to the edge bias and the first notch's bias in the next
  cycle as one sum of four terms. It has not been synthesized, so its timing
  at 480 MHz is not known.
* At 10 dB Es/N0 with a notch engaged and the loop shifts at their reset
  values, the averaged timing offset spreads by 0.021 to 0.031 symbol rms a
  burst (``make top-timing_bias_a`` to ``_c``, without the 0.24 cycle per
  sample group). The window is the last 2^m symbols, 256 of a 530-symbol
  burst. Averaging over the whole burst after pull-in would need a
  reciprocal for a count that is not a power of two and was not built.
* Data flip-flop queues in timing recovery, carrier recovery, codeword
  assembly, the decoder engines and egress have no SECDED (see Features not
  built).
* A unit reports at most one single-bit and one double-bit error a cycle, so
  two errors corrected by different memories of one unit in the same cycle
  count once in ``CNT_SBE`` or ``CNT_DBE``.
* Register-to-register timing is measured for the decoder, egress and the
  notch bank alone (``make synth`` with ``DESIGN_NAME`` set to the unit),
  before placement at the slow corner. The worst setup slack at 480 MHz is
  +586 ps in the decoder, +499 ps in egress and +259 ps in the notch bank. No
  data net of the decoder has more than 262 loads, because the speed script
  of ABC buffers the wide fanouts. The other units are timed only by earlier
  unit runs.
* Flip-flop queues without SECDED also hold requests and tags: the read-request
  queues of the buffer port, the UW correlator's spill queue and the tag queues
  of timing and carrier recovery. An upset there misdirects one request.
* A window of zero samples gives a correlation and an energy of zero, which
  passes the detection threshold, so a silent window is reported as detected
  at offset -16 and goes on to decoding. The detector page does not require a
  non-zero energy.
* The Es/N0 estimate and the noise scale include the unique word while the
  timing loop is still pulling in. A 30 dB burst whose detector offset is 0.2
  to 0.5 sample from the truth reports 14 to 22 dB in the C model.
* ``UW_THRESHOLD`` and the UW symbols are read when the correlator starts a
  burst, and the BIAS table when the burst starts in timing recovery, so a
  switch or a BIAS write while a burst waits for those units changes it. The
  C model takes them when the capture closes, and no test writes them while a
  burst is in flight.
* ``top-stall_jobs`` and ``top-order_random`` are not compared with the C
  model. The model does not follow job occupancy, and it lets a capture that
  found no job train the AGC base gain, although such a capture sends no
  detection report. Replays of both traces differed from the design only in
  no-job drops and in the gain and figures of the captures that follow one on
  the same carrier.
* Buffer sample entries hold I in the upper byte and symbol entries hold I in
  the lower byte. Both are documented, but the two formats differ.

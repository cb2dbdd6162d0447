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
   * - top-timing_bias_a
     - With a CW 30 dB above the burst at carrier centre (ksel 0) and 10 dB
       Es/N0, the timing loop slips by one to three symbols on a few of the
       104 bursts, so the mean error is -0.072 symbol. Without the slips the
       bursts sit near -0.014 symbol. At 0.1 cycle per sample the mean is
       -0.0015 symbol, but its standard error (0.0038 symbol) is not under a
       third of the target.
   * - top-timing_bias_b
     - The compensated bias is -0.015 symbol at -0.17 and -0.021 symbol at
       0.24 cycle per sample (ksel 0). Linear interpolation between the bin
       edges of the ksel 0 table is off the S-curve theory by up to 0.026
       symbol near 0.24 cycle per sample, and the loop slips on some bursts
       there.
   * - top-timing_bias_c
     - The means (-0.0047 and -0.0040 symbol at -0.31 and 0.4 cycle per
       sample) meet the target, but their standard errors (0.0054 and 0.0044
       symbol) are not under a third of it. More bursts or a quieter estimate
       are needed before the figure counts.
   * - top-notch_chirp
     - A chirp 10 dB above the burst, sweeping 80 % of the band once per
       1,000 samples, ends every burst CRC failed. With mu_shift 3 the notch
       engages and the UW is found, but the timing offsets reach 2.7
       symbols and carrier recovery reports a frequency offset of 1,889 on
       one burst. With mu_shift 7 the notch stays released and the UW is not
       detected.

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
* ``make synth`` has not completed the whole design in one run. With the units
  kept as modules, the flow's hierarchical option (``SYNTH_HIERARCHICAL=1
  SYNTH_MINIMUM_KEEP_SIZE=5000``) and the area script of ABC, the run reached
  technology mapping after 53 minutes on the shared machine, and the kernel's
  out-of-memory killer stopped ABC 17 minutes into its first module (the burst
  buffer, 101,679 nodes) when the machine ran out of memory. Its coarse
  netlist holds 80 SRAM macros with 1,594,752 bits and 52 multipliers wider
  than 8 by 8. The area, flip-flops and timing of the whole design are known
  only as the sum of the units synthesized alone. ``make synth-assemble`` has
  not been run to the end, so the paths between units are not timed.
* The flip-flop classes in ``syn/flop_classes.txt`` are checked against the
  gate netlists of control, ingress, notch bank, burst detector, burst buffer,
  timing recovery, carrier recovery, demapper, codeword assembly, decoder and
  egress synthesized alone (``make synth-unit-<unit>``). Flip-flops whose
  register name was lost in synthesis are named by the net they drive. Every
  unit is checked.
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
  ``top-mixed_modcod``) and its noise scale are low. The testbench's timing
  loop shifts (3 and 10) are chosen by hand. No reset value or rule for them
  is specified.
* In the front-end pipeline the context records are voted at every stage, but
  the intermediate results of the arithmetic (products, differences and
  squares between stages) are single copies, so an upset there can still be
  written back with valid check bits.
* The sequencer's stage records are triplicated whole, including fields that
  are constant in early stages, so stages 2 to 8 hold 21 copies of a record
  of more than 800 bits (the staging word alone has 512). Synthesized alone
  (``make synth-unit-burst_detector``), the sequencer holds 21,537 flip-flops
  in triplicated copies and 3,249 outside them.
* The bias table is interpolated linearly between bin edges with three
  fraction bits. ``make bias-table`` finds it off the S-curve theory by up to
  0.026 symbol for ksel 0 near plus or minus 0.24 cycle per sample (0.0077,
  0.0029 and 0.0015 symbol for ksel 1 to 3), so ksel 0 cannot meet the 1 %
  target there. The generator exits with an error for that reason.
* The bias interpolation of timing recovery adds up to four terms and a
  rounding constant in one cycle (the product by 2f + 1). Timing recovery
  synthesized alone meets 480 MHz before placement with a worst setup slack
  of +509 ps (``make synth-unit-timing_recovery``), but the margin after
  placement is not known.
* The averaged timing offset still spreads by 0.03 to 0.05 symbol rms a
  burst at 10 dB with a notch engaged and timing loop shift 3. With the
  traffic tests' shift 6 the loop does not settle within a 530-symbol burst
  (0.1 symbol rms), and 13 of 200 16APSK bursts failed their CRC in the
  throughput case. Shift 3 costs two of six decodes in the carrier-centre
  notch case, so no single setting suits both.
* Data flip-flop queues in timing recovery, carrier recovery, codeword
  assembly, the decoder engines and egress have no SECDED (see Features not
  built).
* A unit reports at most one single-bit and one double-bit error a cycle, so
  two errors corrected by different memories of one unit in the same cycle
  count once in ``CNT_SBE`` or ``CNT_DBE``.
* Setup timing at 480 MHz is measured only before placement, at the slow
  corner and without the reset net, whose buffer tree does not exist yet.
  Hold, the reset net and the clock tree are not timed. The burst buffer
  synthesized alone fails 480 MHz (``make synth-unit-burst_buffer``): 5,904
  endpoints, all but four in the order queue, miss by up to 875.5 ps from
  ``i_job_req``, which arrives from the burst detector with the port delay of
  a third of the period, and the read pointers of the prefetch queue, the
  order queue, a free-page queue and the free-job queue miss by 136.4, 106.8,
  26.8 and 16.6 ps. These paths were found at the end of the run and no fix
  has been tried. The other ten units meet 480 MHz alone, the smallest worst
  slack being +93.2 ps in ingress. A unit alone sees the block's port delays
  at its own ports, so a path between two units is checked only on the
  assembled netlist (``make synth-assemble``).
* Flip-flop queues without SECDED also hold requests and tags: the read-request
  queues of the buffer port, the UW correlator's spill queue and the tag queues
  of timing and carrier recovery. An upset there misdirects one request.
* The timing loop shifts reset to 0, which is the largest gain, so timing
  recovery at the reset value of ``LOOP`` loses lock within a burst. Every
  traffic test sets the shifts. No reset value or rule is specified for them.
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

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
     - Not yet run on the current loop, which starts at the notch bias and
       scales its proportional gain by the slope of the notched S-curve
       (``doc/units/timing.rst``). Before that change the mean error with the
       notch at 0.24 cycle per sample was +0.084 symbol (standard error
       0.011). In the loop model (``make timing-loop``) the change brings
       the mean at +-0.24 to -0.0002 and +0.0020 symbol, but the spread stays
       at 0.035 and 0.045 symbol rms a burst, so the standard error of 100
       bursts (0.0035 and 0.0045) is not a third of the target, which the
       test requires. At +0.25 the model mean is -0.029 symbol. Near the band
       edge the notch removes one edge of the signal band, from which the
       Gardner S-curve is made, so its slope falls to a fifth while the
       detector noise stays. The C model does not yet follow the new loop,
       so the bursts with an engaged notch also mismatch it. See Limits in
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
       The cause is described under Limits in
       ``doc/interface.rst``. Contractions ksel 1 to 3 and mu_shift 4 and 5
       were tried in the C model only, and each lost the UW or decoded no
       burst. The floating-point chain (``make chirp-float``) fails in the
       same way with an unquantized LMS notch. At mu_shift 3, 4 and 5 every
       burst failed with the chirp 10 dB above the burst, and at mu_shift 3
       every burst failed at 0 and +5 dB, two of four decoded at -10 dB and
       all four at -15 and -20 dB. With
       the zero placed on the chirp's own frequency instead, the same chain
       decoded all four bursts at +10 dB with a pilot Es/N0 of 11.5 to
       13.8 dB. The phase turn of a passing zero is therefore tolerated,
       and the loss comes from the jitter of the LMS zero at the step
       needed to follow the chirp. The floating-point notch is applied from
       the first sample and never released, and with no chirp at all it
       lowers the pilot Es/N0 of these 20 dB bursts to about 5 dB, so for
       weak chirps it is more pessimistic than the design.
       ``top-notch_chirp_weak`` holds the case at -15 dB (see below).

Checks not yet in CI
--------------------

* ``top-esn0_accuracy`` and ``top-notch_chirp_weak`` are written (cases in
  ``dv/py/terminal.py``, tests in ``dv/tb/tb_tests_sweep.svh``) but have not
  been built or run, so they are not in ``dv/tb/tests.txt``. esn0_accuracy
  holds the estimate to the figures of ``doc/units/carrier.rst`` at 10, 15,
  25 and 30 dB only, and prints the bursts without a pilot block, for which
  the page has no figure.
* The timing-bias sweep (``make sweep-timing``) has not been run, so the
  worst points on each side of the centre are not known and no
  timing_point test is in ``dv/tb/tests.txt``. The only figure near the
  band edge is that of ``top-timing_bias_b`` at 0.24 cycle per sample.
* The C model's Es/N0 and noise scale follow the pilot-block estimate of
  ``doc/units/carrier.rst``, and its self-checks pass (``make model``). No
  top-level test has compared it with the RTL of that estimate yet.
* The C model's timing recovery follows the gain code, the job gain of the
  proportional path, the start at the notch bias and the 24-bit bias
  entries of ``doc/units/timing.rst``. Its self-checks pass (``make
  model``) with hand-worked bias, gain and start values, but the rounding
  of the proportional product is checked only through G = 32, and no
  top-level test has compared the model with the RTL of the new loop.

* ``make coverage`` (line, branch and cover-point check) is built, and
  ``.ci/run`` runs the suite with coverage on, but the whole suite has not
  been run with coverage, so the RTL totals and the cover points are not
  measured. The three unit testbenches alone reach 95.8 % of the lines and
  92.7 % of the branches of the 26 files they compile, with the burst
  buffer's scrub client (63.0 % of lines, 31.2 % of branches) and page
  allocator (83.8 %, 75.9 %) lowest (``doc/verification.rst``, Coverage).
  The top testbench with the cover module bound in has passed Verilator's
  lint with coverage on but has not been built, so no cover point has been
  seen hit in it. The cover points of the test plan that are not yet written
  as cover properties are listed in ``doc/verification.rst`` (Cover points),
  and errors are covered per protection source, not per memory.
* ``make formal`` proves voter masking and repair of ``tnd_tmr_reg`` and
  checks ``tnd_fifo`` bounded from reset (24 cycles at depth 4, 16 cycles at
  depth 5 with a registered head), because the FIFO induction did not close.
  Page ownership, header completeness and order, and progress of a job to
  egress have no formal harness yet. The burst buffer takes its sizes from
  ``tnd_pkg`` (1,280 pages, 128 jobs), and no smaller instance of the page
  allocator, job manager or order queue was built for a proof. These
  properties are checked in simulation only, by the concurrent assertions of
  the burst buffer and by the scoreboard.
* ``make mutants`` runs all 30 rows of the planted-fault table in one copy of
  the tree with a run-time select a row (``doc/verification.rst``, Planted
  faults). Row 31 (burst detector, fatal flag) is killed by ``make
  top-dbe_plan0``. Row 14 (burst detector) keeps its line, whose statement
  now also holds ``p8.ctx_abort``, so its old and new text were brought up to
  the line with the same fault. Row 13 left the table because its line is
  gone, and row 31 was drawn in its place.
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
  unit is checked, codeword assembly last on commit 9dfb4a6 with its scrub
  visit (``make synth-unit-cw_assembly``).
* The sbe_ tests count an error as read when CNT_SBE moves while it
  is followed, so in the job table and the LLR memory, whose words are read
  more than once, an error that is never read can be hidden by an earlier one
  read again.
* The run time of the new ``.ci/run`` has not been measured. While the
  coverage, formal and planted-fault targets were added, the machine ran
  other builds at a load average of about 29 on 8 cores, and a coverage
  build of the top testbench compiled 7 of its 356 C++ files in 32 minutes,
  so it was stopped. The figures below are therefore not measured: the line
  and branch totals of ``make coverage``, the slowdown of the suite with
  coverage on, and the outcome of the 17 top-level rows of ``make mutants``
  with the run-time select, whose copy of the top testbench was not built.
  The 13 unit rows were all killed (``doc/verification.rst``, Planted
  faults), and the copy with all 30 rows guarded passes Verilator's lint of
  ``tnd_top``. An estimate from earlier figures, not a measurement:
  ``.ci/run`` on a clean clone of commit 674b5e8 took 17.7 minutes here with
  nothing else running (120 minutes of processor time, the top build about
  21 of them). The new run adds a second top build for the planted-fault
  copy (about 21 processor-minutes), three unit builds, 38 runs (30 rows and
  the 8 tests they name with no row selected), ``make formal`` (71 to 166
  seconds with ``JOBS=2`` on the loaded machine) and the coverage overhead
  of every test. That is roughly 200 to 300 processor-minutes, so on two
  cores it would take 100 to 150 minutes and may exceed the two-hour limit.
  It must be measured with ``.ci/run`` on a quiet machine before the run
  goes into CI.
* ``make pnr`` does not exist yet.
* The gate-level run of the netlist from unknown values in Icarus is not set
  up.

Targets not measured
--------------------

* Timing bias table: ``make bias-table`` checks the interpolated table against
  the S-curve theory across each whole bin and fails. The largest error is
  0.0013 symbol at the middle of an eighth and 0.014 symbol at the end of one
  (``ksel`` 0 next to +-0.25 cycle per sample), against 0.001. The three
  fraction bits of the notch frequency in the job snapshot cannot resolve the
  bias there. More bits need a wider ``NOTCH_FRAC_W`` in the snapshot of the
  notch bank, sequencer and job table, which was not done.
* The top-level tests top-timing_bias_a, _b and _c, top-qpsk_burst,
  top-mixed_modcod and top-dd_loop_reset have not been run on the timing
  recovery with the start at the bias, the proportional gain and the split
  into ``tnd_tr_start`` and ``tnd_tr_datapath``. Its lint, elaboration and
  multiplier count (53 of 64) were run.
* Timing recovery has not been synthesized since the proportional gain
  multiply, the start at the bias and the 24-bit bias table were added, so the
  bias interpolation path and the gain product (stage 10) are not timed, and
  the flip-flop count by class in ``doc/architecture.rst`` was not written.

* Accuracy: ``make fer`` measures the frame error rate gap between the fixed
  and floating-point decoders at 0.02 dB at 1e-2, outside CI and with only
  800 frames a point (about 15 frame errors near 1e-2).
* Notch: suppression and chirp depth in decibels are measured only by ``make
  unit-notch_bank`` on the notch bank's own output. The top-level notch tests
  check the header notch state and the decode result.

Features not built
------------------

* The sweep of entries left at a tick (causes 9 and 10 from
  ``tnd_seq_sweep``, the refused write to the swept bank and the walk
  position kept apart from context A) and the staging error rules for a
  sample that follows a scrub token are specified in ``doc/interface.rst``
  and ``doc/units/detector.rst`` but are not in the RTL. Their design passes
  ``make lint`` and ``make elab`` but has not been simulated at the top level,
  so it is left out. Until it lands, the weaknesses below on headers of
  superframes without a sample, early writes to the shadow bank, a lost
  context A and the token race on the staging word hold, and a test written
  from that specification fails.
* Front-end contexts are rewritten by scrub tokens outside the scrubber's
  pass, and ``CNT_SCRUB_PASS`` does not show whether every context has had
  a token. Tokens go only into cycles without a beat, so under full input
  load the contexts are not scrubbed at all, and no test measures how often
  a token is skipped because its carrier is in the pipeline.
* The decoder settings memory of codeword assembly is neither cleared nor
  scrubbed. A row is read only after its job's grant has written it, so an
  error there is found when the codeword is handed to the decoder.
* The burst buffer's split into tnd_order_dispatch, tnd_job_events,
  tnd_job_merge and tnd_link_queues, the reclaim walk, the key copies of the
  link write queues and the fatal count of a read request error have passed
  ``make unit-burst_buffer``, ``make lint`` and ``make elab`` only. No
  top-level test has been run on them, because the top testbench did not
  finish building on the shared machine in the time available.
* The burst buffer was last synthesized at commit 2c93a7a (+42.7 ps at
  480 MHz alone). The key copies of the link write queues came later and
  have not been synthesized.
* ``make run-unit-burst_buffer SEED=10`` fails the count of control memory
  headers against the injected errors (7 headers for 4 row and 4 link
  errors). It fails the same way on the RTL from before the buffer's split,
  and its cause has not been found. CI runs seed 1.
* The burst buffer's free-job FIFO (128 x 11 bits) is held in flops, although
  it would fit a ``fakeregfile_128x64`` wrapper, and the depths of its
  snapshot, close and capture-side free queues have not been measured
  against traffic, so none of them has been reduced.
* The key copies of the burst buffer's event queues are specified but not
  built. A double-bit error in a queued snapshot, close or result still
  drops the event and counts as fatal, so a lost close or result stops the
  order queue at that job until reset. The link write queues have their key
  copies.

Weaknesses
----------

* The sweep of entries left at a tick holds the snapshot of one tick. A tick
  that comes while it runs is outside the specification and only an
  assertion reports it. The bound of 2,048 cycles is worked out from the
  sweep's cycle counts and the pipeline's use of the plan and request ports,
  not measured, and no test runs a superframe near that length.
* A carrier held by the sweep acts on no entry of the new superframe, so an
  entry with an early start on a carrier swept late (many entries left on
  carriers of lower number) can be dropped for overlap (lateness above 15).
  No test aims at it.
* No test yet covers cause 10, the refused write to the swept bank or a
  context A loss followed by the sweep.
* Drop runs are held in 32 records. Beyond that a dropped burst has no header
  and only ``CNT_LOST`` and ``IRQ_STATUS.LOST`` report it.
* Pages lost to a double-bit error return only at the buffer's next idle
  time (no job in use), through the reclaim walk. Under traffic that never
  lets every job go, lost pages stay out of use. The prefetch FIFO is not
  refilled during the walk, so traffic that needs more than 64 pages in its
  2.7 us is refused pages. ``make unit-burst_buffer`` runs the walk after a
  broken free list, a dropped link write and the job row errors of its random
  phase. No top-level test has run it yet. ``top-link_abort``, ``top-dbe_symlink``
  and ``top-dbe_job`` check at the end of the run that the pages behind the
  error are still owned, which the walk can undo once the buffer has been
  idle for 64 cycles, so their checks need updating to the reclaim.
* The walk trusts the client rule that every page of a job is freed before
  egress accepts the job's header. The unit testbench's models keep it, and
  the ownership shadow of ``tnd_page_alloc`` fails on an owned page at the
  walk's start. Whether timing and carrier recovery keep it at the top level
  has not been checked.
* Carrier recovery's two cursors each read every link of a symbol chain, so
  a single-bit error in such a link counts twice in ``CNT_SBE``
  (``top-sbe_symlink`` sees 8 for 4 errors). A double-bit error counts once,
  because no link of the burst is read after it.
* The C model is told only of errors planted in the plan banks and the
  carrier configuration. In the tests that plant errors elsewhere (buffer
  words, links, job table, LLR and extrinsic RAM, payload FIFO, contexts,
  staging word, queues) a record with ``dbe`` is compared with the model on
  its plan fields only, a detection report with ``dbe`` on its carrier, job
  and order only, and ``sbe``, ``dbe`` and ``lost`` are not compared.
* An entry fetched with a double-bit error is dropped at the carrier's next
  sample, and the model pairs that drop request by cycle. The header's
  modulation, code and uw may come from the broken word, whose bit layout the
  specification does not give, so the model does not compare them. The tests
  plant the error in the carrier's last entry, so the order check of a later
  entry against the start kept from the entry before is not run.
* When a carrier configuration word with a double-bit error is found, the
  specification does not fix the cycle of the close. The model closes the
  capture at a visit two cycles after the read that found the error, as a
  token of a disabled carrier would, and the design's close must come within
  three cycles of it. The cycle of the zero rewrite is not checked. A scrub
  token cancelled for a sample in flight also reads the word, and the model
  counts that read as finding the error. The specification does not say
  whether such a read finds it.
* In ``top-dbe_ingress_ctx``, ``top-dbe_notch_ctx``, ``top-dbe_seq_ctx`` and
  ``top-dbe_seq_ctx_early`` the model is not told of the context error, so
  the hit burst is held only to the specification (one dropped header of
  cause 6 with ``dbe`` and its plan index), and its job request and close are
  left out of the comparison with the model's. In ``top-dbe_ctx_disable`` the
  two hit records are compared on their plan fields only, and the carrier
  whose ingress context was reset is not enabled again, because the model
  would not know its reset context.
* A plan entry with a double-bit error is read at its fetch and again at its
  act in the next sample, so the error counts twice in ``CNT_DBE`` and
  ``CNT_FATAL`` (``top-dbe_plan0`` reads 2). The tests require at least one.
* A double-bit error in a job-table row found between the capture's close
  and timing recovery's result (a late detection result, or the dispatch
  read of timing or carrier recovery) leaves the row's chain unknown, and
  its pages return only through the reclaim walk. ``top-dbe_job`` plants one
  error at a random time and does not aim at this window.
* A double-bit error in an active carrier configuration word is repaired by
  rewriting the word as zero, which disables the carrier until software
  writes it again. The rewrite now goes to its own bank whatever the bank
  switch does (``doc/interface.rst``), but no test commits while the rewrite
  is pending, and ``top-dbe_ccfg`` was not run on that change.
* The staging error rules for a sample that follows a scrub token within
  eight cycles (pending flags, and the stale read that is not counted again)
  are not aimed at by any test. Tokens come only with scrubbing on or after a
  tick.
* A scrub visit of an active plan bank word, an extrinsic RAM word or a word
  of the LLR half being decoded gives up after 64 cycles without a free port.
  Under heavy traffic (a beat every cycle, or a decoder that is never idle)
  those words can go unchecked for many passes, and no test measures how
  often.
* A double-bit error in a decoder settings row now hands the codeword to
  the decoder with fixed settings, and egress drops the burst with cause 6
  (``doc/interface.rst``). ``top-dbe_cwset`` still requires no dropped
  header after a settings error, so it must follow the specification
  before it can pass, and neither it, ``+cwset_long`` nor a short code read
  as long has been run on this RTL. The half of a burst whose first read
  found the error is not written, so the decoder decodes what an earlier
  codeword left there, and an error in those stale words would count again.
* The payload FIFO scrub checks only words that hold a beat not yet read. A
  word is live for a few hundred cycles under normal egress, far less than a
  pass, so in practice the scrubber repairs payload words only while egress
  is stalled.
* The scrub tests plant their errors in words the multi-carrier case does
  not write (free jobs, plan entries past the plan, the extrinsic RAM after
  the last codeword, payload words held by a stalled switch, the LLR memory
  after the last codeword's release). A double-bit
  error found by the scrubber in a word a burst later reads is covered only
  for the buffer data (``top-buffer_dbe`` by its functional read).
* With ``agc_target`` 32 a 16APSK burst more than about 3.5 dB stronger than
  the last detected burst of its carrier clips, because the gain is set only
  at a capture open. Bursts 6 dB apart at 15 dB Es/N0 still decode at 32
  (``top-agc_alternate``), and an ``agc_target`` of 20 keeps them unclipped.
  Larger steps are not tested.
* Timing recovery starts on a whole sample and does not settle within the
  unique word, so Es/N0 and the noise scale are now taken from the pilot
  blocks (``doc/units/carrier.rst``). A burst without pilot blocks (fewer
  than 256 data symbols) still uses the unique word. The accuracy on the
  carrier page was measured with the C model only (``make esn0-sweep``),
  with four bursts a point, and the model in ``dv/model`` on commit 3374a7b
  does not yet follow the new estimator, so the target reproduces those
  figures only with a model that does. Bursts without pilot blocks, and
  0 and 3 dB, where the timing loop lost the symbol, have no figure. The timing loop shifts reset to 3
  and 13, which every traffic test uses. No rule ties them to
  ``agc_target``.
* The pilot-based Es/N0 estimate and the split of carrier recovery
  (``tnd_cr_noise``, ``tnd_cr_output``) and codeword assembly
  (``tnd_cw_llr_mem``) pass ``make lint``, ``make elab`` and ``python3
  scripts/mutants.py check``, but the top testbench was not built on them,
  so no top-level test has run on this RTL. Verilator elaborated the top
  testbench with it (``--lint-only``) without an error. The header ``esn0`` and the
  demapper's noise scale change for every burst with pilot blocks, so every
  top-level test that compares records with the C model needs the model to
  follow the new estimator first.
* In the front-end pipeline the context records are voted at every stage, but
  the intermediate results of the arithmetic (products, differences and
  squares between stages) are single copies, so an upset there can still be
  written back with valid check bits.
* The sequencer's stage records are triplicated whole, including fields that
  are constant in early stages, so stages 2 to 8 hold 21 copies of a record
  of more than 800 bits (the staging word alone has 512). Synthesized alone
  (``make synth-unit-burst_detector``), the sequencer holds 21,537 flip-flops
  in triplicated copies and 3,249 outside them.
* The notch fraction in the burst's snapshot has three bits, so the bias is
  interpolated at the middle of an eighth of a bin. ``make bias-table`` finds
  the interpolated table within 0.0013 symbol of the S-curve theory at those
  middles, but at the ends of an eighth the theory moves away by up to 0.014
  symbol for ksel 0 next to +-0.25 cycle per sample (0.0064, 0.0027 and
  0.0022 symbol for ksel 1 to 3).
* The bias interpolation of timing recovery forms the product by 2f + 1 (up
  to four terms and a rounding constant) and the curvature term in one cycle,
  and adds them to the edge bias and the first notch's bias in the next
  cycle as one sum of four terms. It has not been synthesized. The earlier linear form met 480 MHz
  in timing recovery synthesized alone (+509 ps, ``make
  synth-unit-timing_recovery``).
* At 10 dB Es/N0 with a notch engaged and the loop shifts at their reset
  values, the averaged timing offset spreads by 0.021 to 0.031 symbol rms a
  burst (``make top-timing_bias_a`` to ``_c``, without the 0.24 cycle per
  sample group). The window is the last 2^m symbols, 256 of a 530-symbol
  burst. Averaging over the whole burst after pull-in would need a
  reciprocal for a count that is not a power of two and was not built.
* Data queues of at most four words have no code (``doc/architecture.rst``,
  Protection), so an upset there corrupts one data item without a flag.
* A unit reports at most one single-bit and one double-bit error a cycle, so
  two errors corrected by different memories or queues of one unit in the same cycle
  count once in ``CNT_SBE`` or ``CNT_DBE``. The scrub checks of the job table,
  plan banks, extrinsic RAM and payload FIFO report on a line of their own
  and are not merged with functional reads, but the buffer word and page
  link scrubs still share the burst buffer's line. Making every unit report
  counts needs a change to ``prot_evt_t`` and every unit.
* Setup timing at 480 MHz is measured only before placement, at the slow
  corner and without the reset net, whose buffer tree does not exist yet.
  Hold, the reset net and the clock tree are not timed.
  The other ten units meet 480 MHz alone, the smallest worst slack being
  +93.2 ps in ingress (commit b200085), and the burst buffer meets it alone
  with +29.6 ps on commit 781b350 (``make synth-unit-burst_buffer``). A unit alone sees the block's port delays at its own
  ports, so a path between two units is checked only on the assembled netlist
  (``make synth-assemble``).
* The decoder's 9,806 flip-flops outside the copies (commit b200085) have
  not been reduced, and ``make synth-unit-tpc_decoder`` has not been run
  since the result flag ``ctrl`` was added to the line tag. Only the Rin
  store share is known by class (``doc/architecture.rst``), and whether its
  three banks, the trackers or the four engines exceed what the rates need
  has not been measured.
* The read tags of carrier recovery and the ``first`` and ``last`` flags of
  its symbols are held in ``tnd_ecc_fifo`` queues, so a double-bit error in
  their data bits can still stall carrier recovery or free a page it does
  not own. Keeping them in triplicated queues was considered and not built.
* A double-bit error in a read tag of timing or carrier recovery, the lane
  and address of a timing recovery symbol word or a buffer symbol write
  address is fatal, and the unit goes on with the word
  as stored or drops it. If the error changed the lane, the link bit or
  the job, a unit can stall or return pages it does not own until the block
  is reset. ``top-queue_dbe`` flips check bits only, so the stored data stay
  right and only the reporting is tested. ``top-queue_dbe_data`` flips data
  bits, but only of a carrier recovery symbol and a word read request.
* A double-bit error in a queued buffer read request is answered through the
  word path and counted as fatal. If the request was a link read, timing or
  carrier recovery takes the response as a broken link and drops the burst
  with cause 6. No test plants such an error in a link request, and
  ``top-queue_dbe_data``, which plants one in a word read request, has not
  been run against the fatal count.
* The UW correlator's spill queue fills only when 32 requests wait, which no
  test reaches, so its errors are not tested.
* The UW correlator's tag copies and ``lost`` results pass ``make lint`` and
  ``make elab`` only. No top-level test on this branch has run them, and no
  test plants data-bit errors in the request, tag or spill words. The C model
  does not read ``lost``, so it expects a not-detected header with ``dbe``
  where the design drops the burst with cause 6. The buffer's handling of
  ``lost`` is a four-line change in ``tnd_job_manager`` that ``make
  unit-burst_buffer`` exercises only without the bit set.
* The split of ingress, the notch bank and the UW correlator into stage
  modules, and the shared ``tnd_ctx_ram``, passed ``make lint``, ``make elab``
  and ``make unit-notch_bank``. The top-level tests that cover these units
  (among them ``top-qpsk_burst``, ``top-multi_carrier``, ``top-notch_center``,
  ``top-dbe_ingress_ctx``, ``top-dbe_notch_ctx``, ``top-pipeline_upset`` and
  ``top-uw_switch``) were not run on this branch, because the top testbench
  did not finish building on the shared machine in the time available.
* The stage records of ingress, the AGC and the notch bank have not been
  reduced. The notch bank still carries whole context rows in triplicated
  registers in stages 3 and 4, and every stage register of the entry and
  carrier configuration delay line carries every field to stage 8. The
  notch bank's registers outside the copies are listed by class in
  ``doc/architecture.rst`` from the widths declared in the RTL, not from a
  netlist. ``make synth-unit-ingress`` and ``make synth-unit-notch_bank`` have
  not been run after the split.
* The queue decoders sit in paths that have not been synthesized since they
  were added: a 512-bit decoder between the buffer port's symbol write queue
  and the RAM stage register, and a 24-bit decoder between the Rin store and
  the test-stage magnitude registers of each decoder engine. Their timing at
  480 MHz is not known, and the decoder's +586 ps slack predates them.
* The Es/N0 estimate and the noise scale include the unique word while the
  timing loop is still pulling in. A 30 dB burst whose detector offset is 0.2
  to 0.5 sample from the truth reports 14 to 22 dB in the C model.
* ``UW_THRESHOLD`` and the UW symbols are read when the correlator takes the
  burst's request. The C model takes them when an idle correlator would, one
  cycle after the request, so the model can differ for a switch that lands
  while a request waits in the correlator queue. ``top-uw_switch`` keeps its
  switch clear of that window.
* The BIAS table is read when timing recovery starts a burst and by the C
  model when the capture closes. A BIAS write between the two may give the
  design and the model different values, which the specification allows.
  ``top-bias_write`` writes BIAS only before the captures close.
* The C model follows the sweep of entries left at a tick (Entries not
  reached in ``doc/interface.rst``). The design does not sweep yet, so every
  test in which a carrier ends a superframe with entries left, or takes no
  sample in a superframe with entries planned, disagrees with the model
  until it does. Of those ``top-sweep_no_sample``, ``top-not_reached`` and
  ``top-plan_errors`` (run, the model's sweep records are not seen) are
  listed in ``dv/known_failures.txt``. ``top-straddle_switch``,
  ``top-early_late_start``, ``top-disable_mid_capture``,
  ``top-dbe_ctx_disable``, ``top-stall_jobs``, ``top-multi_carrier``,
  ``top-silent_window``, ``top-crc_rewind``, ``top-spacing_flag``,
  ``top-tmr_upset``, ``top-code_switch``, ``top-uw_switch``,
  ``top-dbe_plan0`` and ``top-dbe_ccfg`` pass with the model's sweep. The others, the order_random runs among them, have
  not been run against it. ``top-not_reached`` also sends
  ticks 50 cycles apart, below the 2,048 cycles the specification now
  requires between ticks.
* The cycle in which the sweep releases a carrier is not specified. The C
  model releases a carrier the cycle after the design's last drop request
  for it, and a carrier with nothing to sweep in the sweep's first cycle, so
  an entry that becomes due within a few cycles of the release can act one
  sample apart in the model and the design.
* The tests aimed at the staging token race, the settings row errors that
  change the code geometry, the bank switch before a configuration rewrite
  and the sweep (``top-staging_race_sbe``, ``top-staging_race_dbe``,
  ``top-dbe_cwset_long``, ``top-dbe_cwset_short``, ``top-dbe_ccfg_switch``,
  ``top-sweep_no_sample``) hold the design to specified outcomes it does not
  yet give and are listed in ``dv/known_failures.txt``.
* Page leaks after a double-bit error in a page link or in a job-table row
  between a capture's close and timing recovery's result, double-bit errors
  in the lane, link flag, job and address bits of every request and tag
  queue, and the UW correlator's spill queue filled with 32 requests have no
  aimed test yet.
* The C model takes job grants and buffer-full aborts from the detector's
  ports in ``tnd_top`` rather than predicting them, because they depend on
  decoder timing and switch backpressure. It pairs every job request, close
  and detection report of the design with one of its own. A report is held
  to its carrier, job, detected flag, offset and coarse frequency, to request
  order and to a lower bound of 81 cycles after the request, but its cycle is
  otherwise free, because the correlator's queue and the buffer's read
  latency are not specified. A request that a later report passes counts as
  cancelled once its capture closes with a cause, so a cancel is checked
  through the close alone. Spilled requests (32 waiting), whose answer is a
  not-detected report with zero offset, are not modelled, and no test fills
  the queue. Whether a job should have been free, or a page, is checked only
  by the buffer's unit test and the order tests' end-of-run ownership check.
* A dropped burst that gets no header because the drop runs are saturated
  (``CNT_LOST``) is not modelled, so the model would expect a header for it.
  The tests that fill the job table (stall_jobs, order_random) require
  ``CNT_LOST`` = 0.
* The unit-boundary comparison is off in the tests that plant memory errors
  the model is not told of (scrub_repair, buffer_dbe and the sbe_ and dbe_
  tests of other memories than the plan banks and the carrier
  configuration), because the corrupt data changes the values after it.
  Those tests compare records only.
* Buffer sample entries hold I in the upper byte and symbol entries hold I in
  the lower byte. Both are documented, but the two formats differ.

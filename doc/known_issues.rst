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
       The cause is described under Limits in
       ``doc/interface.rst``. Contractions ksel 1 to 3 and mu_shift 4 and 5
       were tried in the C model only, and each lost the UW or decoded no
       burst.

Checks not yet in CI
--------------------

* Every unit now runs at the top level, so coverage (90 % of lines and
  branches with the test plan's cover points) and formal proofs (page
  ownership, header completeness, voter masking) are due in CI. Neither is
  built. The ownership and header-order properties exist only as concurrent
  assertions in simulation.
* ``make mutants`` runs the planted faults of control, burst buffer, decoder
  and notch bank, whose own tests pass. Row 11 (notch bank) is killed by the
  engage-threshold case of ``make unit-notch_bank``, row 29 (burst buffer)
  by the link-queue double-error case of ``make unit-burst_buffer`` and row
  22 (decoder, early-stop write enable) by the LLR read count of ``make
  unit-tpc_decoder``, so all three run in CI. Row 22 reaches a live tag with
  no valid step in every gap between lines and after a codeword that ends at
  its final pass, because the output stage keeps the last line's tag. Its
  fault then adds stale decisions to the syndromes, or clears them in a gap
  after line 0 of a (64,57)^2 pass, and misses an early stop. The extra
  half-iteration belongs to the same iteration, so the iteration count stays
  right, and in these cases the decisions did too. Only the number of LLR
  reads showed the fault.
  ``python3 scripts/mutants.py run control buffer decoder notch`` runs the
  14 rows of ``make mutants``, and every one was killed by its test. The 16
  rows of the other units are checked by top-level tests only, and of them
  only row 31 has been run.
* Row 13 left the planted-fault table because its line is gone, and row 31
  (burst detector, fatal flag) was drawn in its place. Row 31 is killed by
  ``make top-dbe_plan0`` (CNT_FATAL stays 0), which passes without it, but
  the burst detector's rows are not in ``MUTANT_UNITS``, so it does not run
  in CI. Row 14 (burst detector) keeps its line, whose statement now also holds
  ``p8.ctx_abort``, so its old and new text were brought up to the line with
  the same fault. ``python3 scripts/mutants.py check`` applies all 30 rows.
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
  unit is checked. Codeword assembly has not been synthesized again since its
  scrub visit was added, so the class of the visit's write-back register
  (``u_cw_assembly.u_scrub.fix_r``) and the timing of the scrub read path are
  not checked.
* The sbe_ tests count an error as read when CNT_SBE moves while it
  is followed, so in the job table and the LLR memory, whose words are read
  more than once, an error that is never read can be hidden by an earlier one
  read again.
* ``.ci/run`` on a clean clone of commit 674b5e8 took 17.7 minutes on this
  machine with nothing else running (120 minutes of processor time), above
  the ten-minute aim. ``make mutants`` now runs beside ``make test``. The
  top testbench build took about 8 minutes of it, and the longest tests
  (empty_slots, throughput and the timing-bias tests) 2 to 3 minutes each.
  The top-level planted fault (row 6, ``top-apb_errors``) builds the whole
  top testbench again in its copy. The unit rows cannot share a build. A
  one-line fault changes the layout of the generated model class, which
  every generated C++ file includes (for row 22, 10 of the 69 files
  generated for the decoder testbench differ, that header among them), so no
  object of another build can be reused. One build for all rows of a unit
  would need a run-time fault select in the copy, which changes what each
  row runs.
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

* The plan entries of a superframe in which a carrier has no sample visit
  (a disabled carrier, or a carrier the channelizer does not serve) get no
  header, and neither do the entries left when a tick comes during a flush of
  entries not reached. A carrier disabled for several superframes drops its
  entries not reached when it is enabled again, with the slot of the
  superframe before that one. The token that every carrier gets after each
  tick drops no entry, so it does not produce these headers.
* Entries not reached are read from the bank that has become the shadow bank.
  The specification asks software to leave that bank alone until those
  entries are dropped. Nothing enforces it, and no test writes the bank early.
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
  writes it again. A bank switch in the few cycles before the rewrite lands
  cancels it, and the broken word is then counted again when its bank is
  next active. No test commits while the rewrite is pending.
* A double-bit error in context A of the sequencer loses the carrier's place
  in the plan, so its entries left in that superframe get no header.
* A token that reads a staging word with a single-bit or double-bit error
  during an open capture sets the flag in context C and writes the word back
  with new check bits. A sample of the same carrier that enters the pipeline
  four to seven cycles after the token reads the written word but context C
  from before the token, and writes it back, so the burst's ``sbe`` or
  ``dbe`` flag is lost, and after a double-bit error the damaged entries are
  stored without a flag. A sample one to three cycles after the token reads
  the word before the write and sets the flag itself, and the error counts
  twice in ``CNT_SBE`` or ``CNT_DBE``. Tokens come only with scrubbing on or
  after a tick, and no test aims at this window.
* A scrub visit of an active plan bank word, an extrinsic RAM word or a word
  of the LLR half being decoded gives up after 64 cycles without a free port.
  Under heavy traffic (a beat every cycle, or a decoder that is never idle)
  those words can go unchecked for many passes, and no test measures how
  often.
* A double-bit error in a decoder settings row lets the codeword be decoded
  with the settings as read. A flipped ``long_code`` bit gives assembly and
  the decoder a geometry other than the one egress takes from the job table.
  ``top-dbe_cwset`` flips two random bits of one row. With ``+cwset_long`` it
  flips ``long_code`` and ``short_rows[5]`` of a (64,57) row instead, and the
  burst ended with status 1, no payload and ``dbe``, without a stall and with
  the other seven records equal to the C model's. That run is not in CI, and
  no other geometry change (a short code read as long) has been run.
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
* A double-bit error in a read tag of timing or carrier recovery, the lane
  and address of a timing recovery symbol word, a UW correlator request or a
  buffer symbol write address is fatal, and the unit goes on with the word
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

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
   * - top-mixed_modcod
     - The 8PSK burst with the shortened (64,57) code, 0.25 symbol delay and
       0.0008 cycle per symbol offset ends with a CRC failure. Its symbols
       already reach carrier recovery at about 7 dB SNR at 30 dB Es/N0, so the
       loss is in the front end or timing recovery. The cause is not found.
   * - top-empty_slots
     - A QPSK burst that follows an empty plan entry on its carrier opens with
       an AGC gain trained on the empty capture's noise (130 instead of 93) and
       fails its CRC. The AGC learns during every open capture, including
       captures whose UW is never detected. No page leaks in this test.
   * - top-agc_after_gap
     - A 16APSK (64,57)^2 burst at 15 dB Es/N0 stored at the configured
       initial gain fails its CRC, although it is not clipped. It decodes at a
       slightly higher gain, so the loss appears to follow the AGC (amplitude
       normalization, Es/N0 or demapper scaling) and may share the cause of
       top-mixed_modcod.

Checks not yet in CI
--------------------

* Every unit now runs at the top level, so coverage (90 % of lines and
  branches with the test plan's cover points) and formal proofs (page
  ownership, header completeness, voter masking) are due in CI. Neither is
  built. The ownership and header-order properties exist only as concurrent
  assertions in simulation.
* ``make mutants`` runs the planted faults of control, burst buffer, decoder
  and notch bank, whose own tests pass. Rows 11 (notch bank), 22 (decoder) and
  29 (burst buffer) of ``dv/mutants/table.csv`` survived their tests and are
  marked open with the reason. They need new tests and are not run in CI until
  then. The 16 rows of the other units are checked by top-level tests only and
  have not been run.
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
  ``s4_prod_r``) and have no class yet, so its report fails. Those of the other units have not been checked against a gate netlist,
  and some of them still match whole sub-blocks (carrier recovery datapath,
  Gardner detector, burst geometry, notch stages) rather than single registers.
* ``make pnr`` does not exist yet.
* The gate-level run of the netlist from unknown values in Icarus is not set
  up.

Targets not measured
--------------------

* Throughput: no test runs 200 bursts on 32 carriers at 240 Msym/s with
  16APSK and the (64,57) square code.
* Accuracy: ``make fer`` measures the frame error rate gap between the fixed
  and floating-point decoders at 0.02 dB at 1e-2, outside CI and with only
  800 frames a point (about 15 frame errors near 1e-2). The timing-bias target
  (under 1 % of a symbol at 10 dB over 100 bursts with the notch engaged) is
  not measured on the RTL.
* Notch: suppression and chirp depth are measured only by ``make
  unit-notch_bank`` on the notch bank's own output, not at the top level.

Features not built
------------------

* The SRAM scrubber. Context RAMs are rewritten by scrub tokens, and the
  buffer has a tied-off scrub client with the write-back cancel compare, but
  nothing walks the buffer, link RAM, job table, plan banks, LLR memory,
  extrinsic RAM, payload FIFO or carrier configuration.
* A bit-accurate C reference model of the whole block. Only the decoder and
  notch bank models exist, so top-level tests do not compare timing and
  frequency offsets, Es/N0, gain, notch state or iterations.

Weaknesses
----------

* Context data fields in flight between the stage-1 read and the stage-8 write
  (notch theta, power estimates, filter states, sample counters) are single
  copies, so an upset there is written back with valid check bits. Control
  fields of the notch bank and AGC travel in three copies.
* A disabled carrier's open capture ends only when a scrub token visits it.
  With scrubbing off, its header waits until scrubbing is enabled.
* A plan entry whose start is not reached before the next tick gives no
  header.
* The sequencer's epoch is 4 bits, so a carrier that sees no sample for 16
  ticks counts from a stale value.
* Drop runs are held in 32 records. Beyond that a dropped burst has no header
  and only ``CNT_LOST`` and ``IRQ_STATUS.LOST`` report it.
* Buffer data words are not cleared at init, so a read of a word never written
  can report a memory error.
* A double-bit error in a page link seen by a reading client is flagged on its
  data but does not abort the job.
* The bias table holds one value a frequency bin. Near plus or minus 0.25
  cycle per sample the bias changes inside a bin by up to 0.084 symbol, more
  than the 1 % accuracy target allows.
* The reported timing offset is the loop phase at the end of the UW, so it is
  noisy (0.06 to 0.09 symbol rms at 10 dB Es/N0 in the floating-point model).
* The decision-directed loop of carrier recovery is unstable for
  ``CR_KP_SHIFT`` below 6. The reset value turns it off.
* A burst more than about 3 dB stronger than the bursts that trained the AGC
  can clip, because the gain steps only at a capture open.
* ``RING_RATIO`` and the carrier loop shifts are read live, so a switch during
  a burst changes them mid-burst.
* Data flip-flop queues in timing recovery, carrier recovery, codeword
  assembly, the decoder engines and egress have no SECDED.
* Register-to-register timing is measured for the decoder, egress and the
  notch bank alone (``make synth`` with ``DESIGN_NAME`` set to the unit), before
  placement at the slow corner. The worst setup slack at 480 MHz is +586 ps in
  the decoder, +499 ps in egress and +259 ps in the notch bank. No data net of the decoder has more than 262 loads,
  because the speed script of ABC buffers the wide fanouts. The other units are
  timed only by earlier unit runs.
* Flip-flop queues without SECDED also hold requests and tags: the read-request
  queues of the buffer port, the UW correlator's spill queue and the tag queues
  of timing and carrier recovery. An upset there misdirects one request.
* Buffer sample entries hold I in the upper byte and symbol entries hold I in
  the lower byte. Both are documented, but the two formats differ.

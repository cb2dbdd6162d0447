Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and had only the requirements and the plan. They worked concrete cases through
it and recomputed its budgets. A second reading of the plan and the
requirements added cases D1 to D6. Each finding below gives the failing case,
its severity, the fix now in the design and the test or run that covers it.
Where that test does not exist yet, the table says so.

First review
------------

====  ===========================================================  ========  ============================================================  =====================================
Id    Failing case                                                 Severity  Fix                                                           Covering test or run
====  ===========================================================  ========  ============================================================  =====================================
R1    The UW correlator frees the pages of an empty slot while     high      The correlator only marks the job and requests an abort        not written yet (top-level empty-slot
      the capture still writes into them, so a page ends up free             tagged with the job number. The sequencer, which owns the     test and page-count check);
      and owned at once.                                                     open chain, stops storing, frees it once and keeps the        burst buffer unit test checks
                                                                             capture logically open until its count runs out.              ownership invariants
R2    A scrub token reads a context one cycle after a sample of    high      Tokens join the seven-entry spacing history and are issued    not written yet (scrubber test on a
      the same carrier and writes the stale copy back after the              only for a carrier not in it.                                 30 Msym/s carrier)
      sample's write.
R3    Freezing notch engagement and gain inside captures freezes   high      Engagement takes effect at once. Release waits for the        not written yet (CW switched on
      them forever when captures run back to back.                           capture to close. The gain steps at the open and once at an   inside back-to-back captures)
                                                                             engagement; the job records the step and the header flags it.
R4    A capture that ends after a tick never closes because the    high      The capture counts down ``2 x length + 32`` entries and       not written yet (capture ending 320
      restarted sample counter never reaches its end.                        closes at zero, independent of the tick.                      samples after a plan switch)
R5    A burst with start 0 needs its window to open before the     high      Each carrier's staging word fills continuously as a           not written yet (bursts at start 0
      tick.                                                                  32-entry ring, so the window's first 16 entries are already   and 8, early and late)
                                                                             held when the capture opens.
R6    With all jobs in use, dropped bursts of a carrier could be   high      A drop run attaches behind the carrier's newest job and is    burst buffer unit test (order within
      reported ahead of an earlier burst still in flight.                    emitted right after that job's header; with no job in flight  a carrier); top-level stall test not
                                                                             it waits in the carrier's record; a run never spans a tick.   written yet
R7    A codeword whose data length is not a multiple of 256        high      Pilot blocks follow complete groups only; a final partial     not written yet (8PSK and shortened
      symbols waits for a pilot block that is never sent.                    segment is extrapolated from the last pilot block; a plan     bursts under a cycle watchdog)
                                                                             length below the derived length is a plan error.
R8    Thirty-two aligned captures need a page on 32 consecutive    high      A 64-entry prefetch FIFO of free pages serves allocation;     burst buffer unit test (32 requests
      cycles, more than a link-chasing allocator gives.                      link writes are queued.                                       on consecutive cycles); throughput
                                                                                                                                           test not written yet
R9    The job descriptor needs about 174 bits but the plan gave    medium    The job table is 128 x 192 in three fakeram7_128x64.          make synth macro count, not run yet
      the row 128 bits with SECDED.
R10   A double-bit upset in a payload FIFO word behind a sent      medium    Beats read with an uncorrectable error carry TUSER bit 1      not written yet (FIFO injection under
      header reaches the switch marked good.                                 from that beat to TLAST.                                      a stalled switch)
R11   The notch pipeline's eight stages have no spare stage.       low       The read-to-write distance is fixed at eight stages.          make synth timing, not run yet
====  ===========================================================  ========  ============================================================  =====================================

Second review
-------------

====  ===========================================================  ========  ============================================================  =====================================
Id    Failing case                                                 Severity  Fix                                                           Covering test or run
====  ===========================================================  ========  ============================================================  =====================================
D1    The AGC settles on idle noise before a burst and applies     high      See ``doc/units/frontend.rst``.                               not written yet
      that gain at the capture open, so a 16APSK burst after a gap
      is stored clipped.
D2    A carrier disabled at a tick during its capture never        high      The sequencer ends the open capture of a disabled carrier at  not written yet
      closes its capture, so the burst has no header and its job             the carrier's next pipeline entry (sample or scrub token),
      and pages stay allocated.                                              frees the chain and closes the job with cause 7.
D3    A not-detected result arriving after the capture closed      high      The abort carries the job number. The sequencer acts only     not written yet
      aborts the carrier's next capture.                                     when that job's capture is open; otherwise the buffer frees
                                                                             the closed job's chain.
D4    Context fields between the stage-1 read and the stage-8      medium    See ``doc/units/frontend.rst`` and ``doc/units/detector.rst``. not written yet
      write sit in unprotected pipeline registers, so an upset
      there is written back with valid check bits.
D5    Dropped bursts recorded as a plan index get wrong headers    high      Each run record holds what the header needs (bank, index,     not written yet
      after the plan bank is rewritten, and a second run after a             modulation, code, slot); several records per carrier queue.
      tick has no record.
D6    A scrub write-back of a buffer word waits behind ingress     medium    A functional write to the scrubber's outstanding address      not written yet (the buffer
      and overwrites new samples written in between.                         cancels the write-back.                                       scrubber is not built)
====  ===========================================================  ========  ============================================================  =====================================

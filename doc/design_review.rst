Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and had only the requirements and the plan. They worked concrete cases through
it and recomputed its budgets. A second reading of the plan and the
requirements added cases D1 to D6. Each finding gives the failing case, its
severity, the fix now in the design and the test or run that covers it. Where
that test does not exist yet, the table says so.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 28 8 32 27

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - R1
     - The UW correlator frees the pages of an empty slot while the capture
       still writes into them, so a page ends up free and owned at once.
     - high
     - The correlator only reports the result, tagged with the job number. The
       sequencer, which owns the open chain, stops storing, frees it once and
       keeps the capture logically open until its count runs out. A result for
       a closed capture is freed by the buffer.
     - ``make unit-burst_buffer`` (missed detections before and after the
       close, ownership assertion, free-list walk to 1,280 pages after every
       drain). ``make top-empty_slots`` runs 19 empty slots among 57 bursts
       with no buffer-full drop.
   * - R2
     - A scrub token reads a context one cycle after a sample of the same
       carrier and writes the stale copy back after the sample's write.
     - high
     - Tokens are issued only for a carrier with no entry in stages 1 to 7,
       and a sample that follows a token of its carrier writes after it.
     - ``make unit-notch_bank`` (1,383 tokens, 1,047 samples close behind a
       token, bit-exact). ``make top-scrub_repair`` runs the scrubber at its
       fastest rate under traffic with every record compared with the C
       model, but on carriers slower than 30 Msym/s.
   * - R3
     - Freezing notch engagement and gain inside captures freezes them
       forever when captures run back to back.
     - high
     - Engagement takes effect at once. Release waits for the capture to
       close. The gain steps at the open and once at an engagement, the job
       records the step and the header flags it.
     - ``make unit-notch_bank`` (interferer switched on inside a capture,
       release deferred to the close). ``make top-notch_cw_switch`` (eight
       back-to-back captures with a CW switched on inside the fourth, the
       later bursts engaged and decoded).
   * - R4
     - A capture that ends after a tick never closes because the restarted
       sample counter never reaches its end.
     - high
     - The capture counts down ``2 x length + 32`` entries and closes at zero,
       independent of the tick.
     - ``make top-straddle_switch`` (a burst straddling a switch with
       different plans in the two banks).
   * - R5
     - A burst with start 0 needs its window to open before the tick.
     - high
     - Each carrier's staging word fills continuously as a 32-entry ring, so
       the window's first 16 entries are already held when the capture opens.
     - ``make top-early_late_start`` (bursts at start 0 and 8 sent 4 and 8
       symbols early and late, all decoded, timing offset sign checked).
   * - R6
     - With all jobs in use, dropped bursts of a carrier could be reported
       ahead of an earlier burst still in flight.
     - high
     - A drop run record holds what its headers need (bank, index, slot,
       modulation, code, UW) and queues behind the carrier's newest job. A
       run never spans a tick.
     - ``make unit-burst_buffer`` (egress stalled, all 128 jobs used, entries
       40 and 41 of carrier 3 dropped before and after a tick, four headers in
       order). ``make top-stall_jobs`` (egress stalled for three superframes
       of 96 bursts on eight carriers, one header per burst in order with its
       superframe's slot).
   * - R7
     - A codeword whose data length is not a multiple of 256 symbols waits for
       a pilot block that is never sent.
     - high
     - Pilot blocks follow complete groups only, a final partial segment is
       extrapolated from the last pilot block, and a plan length below the
       derived length is a plan error.
     - ``make top-mixed_modcod`` (shortened codes and 8PSK; runs under the
       cycle watchdog) and
       ``make top-plan_errors`` (plan short).
   * - R8
     - Thirty-two aligned captures need a page on 32 consecutive cycles, more
       than a link-chasing allocator gives.
     - high
     - A 64-entry prefetch FIFO of free pages serves allocation, and link
       writes are queued.
     - ``make unit-burst_buffer`` (32 capture and 32 timing requests on
       consecutive cycles). The throughput test is not written.
   * - R9
     - The job descriptor needs about 174 bits but the plan gave the row 128
       bits with SECDED.
     - medium
     - The job table is 128 x 192 in three fakeram7_128x64.
     - RTL as built. ``make synth`` has not been run to count macros.
   * - R10
     - A double-bit upset in a payload FIFO word behind a sent header reaches
       the switch marked good.
     - medium
     - Beats read with an uncorrectable error carry TUSER bit 1 from that beat
       to TLAST.
     - Not written at the top level.
   * - R11
     - The notch pipeline's eight stages have no spare stage.
     - low
     - The read-to-write distance stays at eight stages.
     - Unit synthesis of the notch bank at the slow corner before placement
       (+259 ps). ``make synth`` of the full design not run.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 28 8 32 27

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - D1
     - The AGC settles on idle noise before a burst and applies that gain at
       the capture open, so a 16APSK burst after a gap is stored clipped.
     - high
     - The AGC estimate learns only inside captures and shortly after a notch
       changes state, holds through gaps, and starts each carrier from its
       configured initial gain. The gain a capture opens with is taken over
       only after a capture whose unique word was detected, so an empty
       capture no longer trains it.
     - ``make top-agc_after_gap``, ``make top-empty_slots`` and ``make
       top-agc_alternate``.
   * - D2
     - A carrier disabled at a tick during its capture never closes its
       capture, so the burst has no header and its job and pages stay
       allocated.
     - high
     - The sequencer ends the open capture of a disabled carrier at the
       carrier's next token, frees the chain and closes the job with cause 7.
       The front end sends every carrier one token after each tick, so the
       capture ends right after the switch with scrubbing on or off.
     - ``make top-disable_mid_capture`` (one dropped header with cause 7,
       other carriers unaffected, scrubbing on). ``make
       top-order_random_seed_2`` (captures that outlast the next superframe
       end with cause 7 when a switch disables their carrier, scrubbing off,
       pages and jobs all free).
   * - D3
     - A not-detected result arriving after the capture closed aborts the
       carrier's next capture.
     - high
     - The result carries the job number. The sequencer acts only while that
       job's capture is open, and the buffer frees a closed job's chain.
     - ``make unit-burst_buffer`` (missed detections after the close).
   * - D4
     - Context fields between the stage-1 read and the stage-8 write sit in
       unprotected pipeline registers, so an upset there is written back with
       valid check bits.
     - medium
     - Every context record between the read and the write, in ingress, the
       notch bank and the sequencer, is kept in three copies voted at every
       stage. Intermediate results of the arithmetic are still single copies
       (doc/known_issues.rst).
     - ``make top-pipeline_upset`` (261 single-copy upsets on a carrier at one
       sample every eight cycles, output identical to a clean run, CNT_TMR
       equal to the upset count).
   * - D5
     - Dropped bursts recorded as a plan index get wrong headers after the
       plan bank is rewritten, and a second run after a tick has no record.
     - high
     - Each run record holds what the header needs, and several records per
       carrier queue.
     - ``make unit-burst_buffer`` (the review case with the bank rewritten).
       ``make top-order_random`` (drop runs in stalled superframes with the
       shadow bank rewritten behind them).
   * - D6
     - A scrub write-back of a buffer word waits behind ingress and
       overwrites new samples written in between.
     - medium
     - A capture or symbol write to the scrubber's outstanding address cancels
       the write-back.
     - ``make top-scrub_cancel`` forces a capture write to the word in the
       cycle after the scrubber's read of it, with a single-bit error planted
       there, and checks that the capture write stays. ``make
       unit-burst_buffer`` drives the scrub client slot directly.

Review of the job watchdogs
---------------------------

The change that lets the block recover by itself from a job that waits for
ever was reviewed in the same way before its RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 5 28 8 32 27

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - R12
     - A progress bound on each job drops legal bursts. Thirty-two bursts
       that close in one sample period wait about 35,000 cycles behind the
       four timing lanes and the decoder, and a backlog after a long switch
       stall waits far longer, with the switch ready.
     - high
     - One watchdog on each consumer cursor (timing, carrier, egress head)
       counts only while its cursor waits on an event of the job it stands
       on, with that event's worst case as its bound. Waits for other jobs,
       pages or the switch are not counted.
     - ``make top-throughput`` and ``make top-stall_jobs`` report the
       ``WDOG_PEAK`` registers, which must stay below the bounds, and a cover
       point marks the largest count seen.
   * - R13
     - A close bound fires while the sequencer still owns a capture (a
       2,560-symbol burst at 1.875 Msym/s lasts about 660,000 cycles, or the
       carrier stops being served). The job is granted again, the reclaim
       walk frees pages still being written and the late close merges into
       the new burst.
     - high
     - Only the sequencer ends a capture: a carrier that takes no sample
       from one tick to the next has its capture closed at its visit after
       the tick, with cause 10. The watchdogs count only after the order
       queue has the close. Every event carries the job's generation bit,
       and the merge discards an event of another generation and counts it
       in ``CNT_STALE``.
     - ``make top-hang_unserved_carrier`` (a carrier left unserved in the
       middle of a capture) and ``make top-hang_late_event`` (an event
       delivered after its job was ended), with the page ownership assertion
       on throughout.
   * - R14
     - A job ended by a bound is freed while its node is still in the order
       queue. Its number is granted again and the new close overwrites the
       node's link, so later headers never leave and their pages stay held.
     - high
     - The ended job takes the lost-event path: one dropped header of cause
       11 at its place in the order queue. Its row and the chain the buffer
       holds for it are freed only when egress takes that header.
     - ``make top-hang_event`` and ``make top-hang_uw_req`` (double-bit
       errors in an event and its key word, and in both words of a
       correlator request, with egress stalled), checking one header per
       planned burst in order and every page and job free after the drain.
   * - R15
     - A lost link write is not a wait. The page keeps its old free-list
       successor, which another capture may own, so timing recovery reads
       the other burst's samples and frees a page twice.
     - high
     - Each page's link is written with the poison page when the page
       leaves the free list, inside the link RAM's port budget, so a lost
       link write reads as a broken link and takes the cause-6 path.
     - ``make top-hang_link_write`` (a link write and both key words lost
       under traffic, page ownership checked throughout).

Review of the fractional timing start
-------------------------------------

A later reading of the start of timing recovery from the UW peak fraction
(``doc/units/timing.rst``, Position and window) and of a second pair of loop
shifts for the averaging window added case R16.

.. list-table::
   :header-rows: 1
   :widths: 5 28 8 32 27

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - R16
     - A UW peak at the first or last of the 33 correlator offsets has one
       neighbour, so a parabola through it would give a fraction about 0.22
       symbol wrong and could place the first strobe outside the capture
       window. Loop shifts changed at a fixed symbol count could freeze a
       loop still pulling in into the averaged offset.
     - medium
     - The fraction is 0 at offsets 0 and 32, and the first strobe is held
       within the offsets after the peak delay and bias are applied. The
       second pair of shifts takes over at the first symbol of the
       averaging window, which lies in the second half of the burst, and
       resets to the values of the first pair, because the other pairs
       weighed raised the standard error.
     - ``make top-uw_edge_offsets`` (bursts 8 symbols early and late under
       notches at +-0.24 and at centre, peaks on and next to both ends,
       every record and unit boundary against the C model), ``make
       sweep-timing-model`` and ``make sweep-timing``.

Losses beyond a word's own code
-------------------------------

Three outcomes that the earlier rows left unflagged or to software were
changed later: a symbol write lost with its key word (R17), a context C
row lost in both of its codes (R18) and a job row whose double error hits
the burst identity (R19).

.. list-table::
   :header-rows: 1
   :widths: 5 28 8 32 27

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - R17
     - A symbol write whose address and key word both have a double-bit
       error is dropped, and its burst is decoded from the page's earlier
       contents without a flag.
     - high
     - The port reports the dropped write, and the job manager sets
       ``wr_lost`` on every job that timing recovery holds (dispatched, not
       skipped, no timing result merged). A timing result waits for the
       write queue to drain, so the word's own job is among them, and the
       merge of each marked job's timing result sets ``dbe`` in its row. Up
       to four bursts carry ``dbe`` for one dropped write.
     - ``make top-qdata_wr_lost`` (the write planted while its job is the
       one job in timing recovery: that burst alone carries ``dbe``, CNT_DBE
       2, CNT_FATAL 1, pages and jobs all free after the drain).
   * - R18
     - Double-bit errors in both codes of one context C row leave the
       capture owning nothing. Its job is never closed, so its header and
       every later header wait and its pages stay held until software
       resets the block. Closing the staging word's job by its generation
       bit would end another carrier's capture while its sequencer still
       owns it (the case of R13) when the lost capture had no job, because
       the staging word then names the previous capture's job, which may
       have been granted again with the same generation. A bound on the
       close wait would have to stay above the longest legal capture (about
       660,000 cycles) plus the wait for the tick that ends an unserved
       capture, and firing below that is again R13.
     - high
     - The sequencer keeps job_ok, aborted, det_sent and live of every
       carrier a third time in triplicated flip-flops, written and read with
       the row. A row lost in both codes takes them from there, so the
       sequencer closes the capture itself with aborted = 1, cause 6 and
       ``dbe``, frees its chain and cancels a detection result still due,
       exactly as for a row whose second code is good. The job takes the
       normal close path into the order queue and is freed when egress
       takes its header, so no job is freed while its node is queued (R14).
     - ``make top-ctx_c_both`` (both codes of one row lost in the middle of
       an open capture with the switch stalled: one header of cause 6 with
       ``dbe``, later headers in order, pages and jobs all free after the
       drain).
   * - R19
     - A double-bit error in a job row that hits the carrier, bank,
       plan_idx or slot field gives the burst's cause-6 header a wrong
       identity. The header then lands on another carrier or out of plan
       order, and the burst's own header is missing. A merge writes the
       broken fields back under a new code, so the egress read cannot see
       the error either.
     - high
     - The order queue keeps the burst identity of every job in a flop
       array behind SECDED, written at the grant. The header of a job with
       a control memory error takes carrier, bank, plan_idx and slot from
       it. The array adds 128 words of 53 bits.
     - ``make unit-burst_buffer`` (every second planted row error flips a
       carrier and a plan index bit, at the egress read and between the
       close and the timing result). ``make top-dbe_job_seed3`` flipped a
       carrier bit in the row layout before the second pair of timing loop
       shifts. In today's layout its bits fall on ``sbe`` and a
       configuration bit.

Review of the visits, UW places and drop trailers
-------------------------------------------------

A reviewer with no part in them read the requirements and the specification
of four changes (the visits after a tick, the UW places of carrier recovery,
dropped bursts kept as trailers with the PLAN write hold, and the triplicated
steering fields of egress) and worked cases through them without the RTL.
Cases S1 to S12 are the result. The reviewer also recomputed the throughput
case against the trailer rules and found no burst without a job there, so no
header of that case needs a record.

.. list-table::
   :header-rows: 1
   :widths: 5 28 8 32 27

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - S1
     - A switch clears ``CTRL.RUN`` while a carrier has a capture open. No
       visit runs without RUN, so the capture keeps its job and pages, and
       the sweep's drops of its carrier link behind it until jobs and then
       records run out.
     - medium
     - Visits run while RUN is clear, once the front end has been enabled,
       and carry the carrier as disabled, so the capture ends at its visit
       with cause 7 (``doc/interface.rst``, Shadow switching).
     - ``make top-runvisit``
   * - S2
     - The visit bound rests on the channelizer leaving an unserved
       carrier's beat cycles free and spreading each carrier's beats
       evenly. A channelizer that hands a disabled carrier's cycles to
       another carrier at the full rate leaves that capture open.
     - medium
     - First fixed by stating both conditions as rules of the channelizer
       input. The rules are gone: a cycle whose beat is taken also carries
       a side visit to the sequencer (T1 to T4 below).
     - ``make top-fullrate_disable``, ``make top-fullrate_unserved``,
       ``make top-fullrate_visit_disabled``, ``make top-fullrate_visit_unserved``
   * - S3
     - A UW place held by a burst that ends without a carrier result or a
       not-detected report (abort after the take, cancelled result, lost
       event, timing ``ctrl`` skip, watchdog ending) is given back only when
       its job is taken again, so a few such endings and switches can leave
       a UW without a place.
     - medium
     - A hold is also given back when the buffer frees its job, the
       event every ending passes through. A job that carrier recovery is
       still working on keeps its place until its result.
     - ``make top-uw_place_free`` (two bursts cut by a disabling switch and
       two ended by the timing watchdog after a lost detection event, then
       all four UWs superseded and brought back)
   * - S4
     - Five switches that change a UW while bursts of each older version
       wait leave the fifth without a place, and software cannot see it.
     - low
     - The outcome is specified (cause 6 and ``dbe``). A status bit is not
       built and is listed in ``doc/known_issues.rst``.
     - none
   * - S5
     - A PLAN write retried at the end of the sweep could land between the
       sweep's refusal and the drop hold of the sweep's last burst that found
       no job, and that burst's header would carry the new entry's fields.
     - medium
     - No fault in the design: the hold rises from the cycle after the
       request reaches the buffer, and the plan store checks it again while
       a write waits, so the two refusals meet without a gap. The interface
       (Drop headers) now says so.
     - ``make unit-burst_buffer`` (bank held from the cycle after every
       no-job request until its last header passes)
   * - S6
     - A no-job request whose join is applied in the cycle in which egress
       starts the carrier's newest node could land after the trailer copy,
       so the burst would have neither a header nor a ``CNT_LOST`` count.
     - medium
     - No fault in the design: the open flag is read in the join's own
       cycle and egress copies the trailer no earlier than the cycle after
       it clears the flag, so a request joins or takes a record.
     - ``make unit-burst_buffer`` (a request two cycles before to one cycle
       after the egress start, one header each)
   * - S7
     - A double-bit error in a node's identity or trailer word read at
       egress lowers the hold count of the wrong bank, so a PLAN write is
       accepted while other headers of that bank wait and they go out with
       the new entry's fields without ``dbe``, or it leaves a count raised
       until the buffer is idle.
     - medium
     - Fixed. The hold is the registered OR of triplicated flags per node,
       segment and bank, set by the joins and cleared by the egress
       sequence, so no stored word takes part.
     - ``make top-hold_trailer_dbe``
   * - S10
     - A record that starts at plan entry 0 has identity plan_idx -1, and a
       9-bit compare would give every later burst of the carrier its own
       record. A plan index gap after a lost burst also needs a record.
     - low
     - No fault in the design: identities, compares and egress addresses
       are taken modulo 256. The gap after a lost burst takes a record as
       the carrier's newest node then is not followed.
     - ``make unit-burst_buffer`` (record from entry 0 joined at entry 1)
   * - S8
     - Segment B and a header slot of node slot plus one assume that the
       slot count steps by one a tick, which the interface did not say.
     - medium
     - The interface now requires a step of one, modulo 2^32 (Timing unit).
     - every traffic test (the timing BFM steps by one)
   * - S9
     - The PLAN write hold has no status bit, and under a long switch stall
       with cause-2 headers of both banks neither bank takes PLAN writes.
       No livelock was found.
     - low
     - None. Listed in ``doc/known_issues.rst``. The testbench retries a
       refused PLAN word-0 write as software must.
     - ``make top-order_random`` and its seeds (one write waits up to about
       40,000 cycles)
   * - S11
     - The architecture's protection table and the egress page name
       different steering fields, and a single payload flag or
       ``short_rows`` in the front half would mispair payloads.
     - medium
     - No fault in the design: the front half takes the payload decision
       from the triplicated descriptor into its triplicated state at the
       take, and its geometry register is triplicated.
     - ``make top-eg_front_upset``, ``make top-eg_dispatch_upset``
   * - S12
     - Carrier, bank, plan_idx and slot of an egress record are single
       copies held through a switch stall, so one upset sends a header under
       another identity.
     - low
     - Carrier, bank, plan_idx and slot are triplicated in the front
       record, the back record and the order queue's descriptor, beside the
       steering fields, and the descriptor's job number, which gives back
       the job's UW place, is triplicated too. Every varying field of a
       trailer header in the
       dispatch is triplicated, and its status, cause and payload flag are
       constants. The other header fields of records and descriptors stay
       single copies (``doc/known_issues.rst``).
     - ``make top-eg_back_id_upset``, ``make top-eg_front_id_upset``,
       ``make top-eg_dispatch_id_upset``, ``make top-eg_dispatch_job_upset``,
       ``make top-eg_trail_upset``, ``make top-eg_trail_id_upset``

Review of side visits and runs over several superframes
-------------------------------------------------------

Two defects were found with legal input after S2 and the drop trailers had
been fixed: a carrier whose beat cycles go to another carrier at the full
rate is never visited, so its capture never ends, and a carrier granted no
job for a whole superframe under decoder overload needs a drop run record
for each later superframe, so the records run out and bursts get no header.
A reviewer with no part in the two fixes read the requirements and their
specification and worked cases through them. Cases T1 to T11 are the
result.

.. list-table::
   :header-rows: 1
   :widths: 5 28 8 32 27

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - T1
     - A side visit does not count as an entry of the pipeline, so its
       carrier is picked again by the next side visit or by a visit in a
       cycle without a beat, and a disabled carrier's capture is closed
       and its chain freed twice.
     - high
     - The debt clears in the cycle the side visit is chosen, and one side
       visit is in flight at a time.
     - ``make top-fullrate_visit_disabled`` (pages free at the end); no test
       of its own
   * - T2
     - A carrier sent again right after its side visit reads its contexts
       before the close shows, stores into freed pages or frees the chain
       again through a pending abort, and its next job request can reach
       the buffer before the old close.
     - high
     - A per-carrier ended flag makes every later entry see the capture
       gone, and the side job close leaves six cycles after the choice,
       before any later request of the carrier. The page free may still
       follow the carrier's next page request (``doc/known_issues.rst``).
     - ``make top-fullrate_visit_resume`` (a known failure on the cycle of
       the close, ``doc/known_issues.rst``)
   * - T3
     - A side visit reads no configuration word, so a word with a known
       double-bit error gives cause 7 or 10 at the full rate and cause 6
       in a cycle without a beat.
     - medium
     - Control keeps an enable and a lost bit of every word of both banks
       as written. A lost word gives cause 6 with ``dbe``. An error no read
       has found is not seen by a side visit (``doc/known_issues.rst``).
     - ``make top-ccfg_mark_sidevisit``
   * - T4
     - A side visit chosen in the tick cycle acts on the old configuration.
     - low
     - A side visit in the tick cycle does not settle the debt.
     - ``make top-fullrate_visit_disabled``
   * - T5
     - A double-bit error in the run fields of a trailer can make one node
       send up to about 65,000 headers, and a run with first above last has
       no meaning.
     - medium
     - On an uncorrectable trailer word egress clamps the run to the
       superframes elapsed and first to last, and counts to 256.
     - ``make unit-burst_buffer``
   * - T6
     - Runs read the plan index of banks whose superframes had no dropped
       burst, so a PLAN_INDEX write accepted under the old per-bank hold
       changes the number of headers.
     - medium
     - Any waiting cause-2 header refuses PLAN and PLAN_INDEX writes to
       both banks. Software is refused for the whole overload and its drain
       (``doc/known_issues.rst``).
     - ``make top-overload_gaps``
   * - T7
     - Egress 256 superframes behind a run takes a wrong bank from the
       history, also without a switch stall when a slow carrier's capture
       stays open for most of that time.
     - low
     - The history holds 1,024 superframes, above the derived lag of about
       485 without a stall. Later headers carry ``dbe``
       (``doc/known_issues.rst``).
     - none
   * - T8
     - A carrier with 256 entries in a bank meets a count of 255, and a lost
       burst gets a header once a later superframe joins the node.
     - low
     - Counts are 9 bits, and a node whose lost flag is set takes no join
       into a later superframe.
     - ``make unit-burst_buffer``
   * - T9
     - The record bound leaves out a node word with an uncorrectable error,
       which needs a second record for one carrier.
     - low
     - 33 records, one a carrier and the one egress copies. The bound in
       ``doc/interface.rst`` names the node word error.
     - ``make unit-burst_buffer``
   * - T10
     - The overload case of the defect has one entry a carrier in every
       superframe, so it reaches neither records nor superframes without
       an entry of the carrier.
     - low (test)
     - A second case alternates a plan with and one without entries of half
       the carriers under a stalled switch.
     - ``make top-overload_records``, ``make top-overload_gaps``
   * - T11
     - The 274-cycle close bound rests on an estimate of the cycles in which
       stage 9 keeps a side close's page free waiting.
     - low
     - None. The estimate is listed in ``doc/known_issues.rst``.
     - none


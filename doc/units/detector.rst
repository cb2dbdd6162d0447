Burst detector
==============

The burst detector (``tnd_burst_detector``) has two parts. The sequencer sits
in the front-end pipeline, walks the active time plan, keeps every enabled
carrier's 32-entry staging ring and turns each planned burst into a capture:
a job, a chain of buffer pages and a stream of 32-entry buffer words. The UW
correlator reads the first 160 entries of each capture back from the buffer,
correlates the differential unique word over 33 offsets and reports detection,
timing offset and coarse frequency.

Sub-modules:

==================  ==================================================================
Module              Contents
==================  ==================================================================
tnd_sequencer       contexts, stage records, burst settings, job request, outputs
tnd_seq_walk        stages 1 to 3: restart, plan read, due and overlap tests
tnd_seq_ctx_c       context C flip-flops, its two codes and the lost-row rule
tnd_seq_capture     stages 7 and 8: job grant, pages, capture and abort rules
tnd_seq_sweep       walk positions, sweep of the entries left after a tick
tnd_plan_store      two plan banks, the per-carrier plan index, table bus access
tnd_staging_ring    staging RAM, ring insert and word rotation
tnd_burst_geometry  data and burst symbol counts from modulation and code
tnd_uw_correlator   request, tag and spill queues, error handling
tnd_uw_front        request start, buffer reads, entry pairs
tnd_uw_accum        differential products, energy, the 33 accumulators
tnd_uw_search       peak search over the accumulators
tnd_uw_cordic       threshold compare, coarse-frequency angle, result port
==================  ==================================================================

Ports
-----

===================  ===  ===========================================================
Port                 Dir  Use
===================  ===  ===========================================================
i_cfg                in   ``uw_threshold`` (taken with each request), and the burst settings copied into the job
i_tick               in   superframe tick, one cycle
i_slot               in   slot count, copied into the job at the open
i_plan_bank          in   active plan bank
i_code_table         in   burst geometry and the code entry copied into the job
i_uw_table           in   UW symbols, read by the correlator when it starts a request
i_s1_entry           in   stage-1 entry (sample or scrub token)
i_s1_ccfg            in   carrier configuration of the stage-1 entry (``enable``)
i_side               in   side visit of the front end (valid, enable, lost, carrier)
o_side_ready         out  no side visit in progress and no side close waiting
i_s3_ingress_dbe     in   the stage-3 entry read its ingress context with a double-bit error
i_s3_notch_dbe       in   the stage-3 entry read its notch context with a double-bit error
o_s4_capture_open    out  the stage-4 entry lies in an open capture of its carrier
o_s4_capture_first   out  the stage-4 entry opens a capture
i_s7_sample          in   8-bit sample of the stage-7 entry
i_s7_gain            in   AGC gain of the stage-7 entry
i_s7_notch           in   notch state of the stage-7 entry
i_s7_notch_frac      in   notch frequency fraction of the stage-7 entry
i_spacing            in   pulse: a beat of the carrier was dropped for spacing
o_buf_wr             out  pulse: capture word write, top priority
o_page_req           out  page request, granted in the same cycle
o_link_wr            out  pulse: link of a new page behind the previous one
o_chain_free         out  pulse: free an aborted capture's chain
o_job_req            out  pulse: job request at a window open or plan error
o_job_snap           out  pulse: notch and gain snapshot at the end of the UW
o_job_close          out  pulse: capture closed
o_rd / i_rd_ready    out  correlator word reads (``link`` = 0 always)
i_rd                 in   read responses in request order
o_det                out  pulse: detection result (``lost``: request word unreadable)
o_uw_take            out  the request the correlator takes, valid for one cycle (for carrier recovery)
i_tbus / o_tbus_rsp  in   table bus, tables PLAN and PLAN_INDEX
i_scrub_plan         in   scrubber visit of one plan word (bank 0 then bank 1)
o_scrub_plan_done    out  pulse: visit ended
o_scrub_evt          out  sbe, dbe and fatal pulses of the scrub check
o_prot               out  TMR disagreement, SECDED and fatal pulses
o_init_done          out  context RAMs initialized
===================  ===  ===========================================================

Sequencer
---------

Pipeline
~~~~~~~~

The sequencer follows the front-end stages. A visit is one pipeline entry of a
carrier. A sample visit is an entry with ``token`` = 0 whose carrier
configuration has ``enable`` = 1. Every other entry (a scrub token, or an entry
of a disabled carrier) only rewrites the contexts, except for the disabled
carrier rule below.

=====  ===============================================================================
Stage  Work
=====  ===============================================================================
1      read context A, latch restart flag, bank and slot of the entry, spacing flag
2      correct A, superframe restart, read the plan entry at pos, read C
3      correct plan entry and C, due and overlap tests, open or plan error
4      ``o_s4_capture_*``, code table look-up, coded bits
5      data symbols
6      burst symbols and plan checks, staging RAM read
7      ``o_job_req`` (grant in the same cycle) with the burst settings, correct staging
       word, pending abort
8      ``o_page_req`` (grant in the same cycle), write A, ring insert and rotation
9      ``o_buf_wr``, ``o_link_wr``, ``o_chain_free``, ``o_job_snap``, ``o_job_close``,
       detection request, write C and the staging word
=====  ===============================================================================

Context C and the staging word are read late and written in stage 9. Their
read-to-write distance stays below eight cycles, so the next visit of the same
carrier still reads the written value.

Stage records
~~~~~~~~~~~~~

Each pipeline register holds one record per stage. A field enters the record
of the stage after the one that computes it and leaves after its last reader.
The records carry state: the visit's flags, the contexts from their corrected
read to their write, the plan entry, the slot and the job and page of the
capture. Each is one ``tnd_tmr_reg``. The staging ring word, the sample, the
gain and the notch state of stage 8 are sample data and are kept in one copy.
An upset there changes one staged sample, the snapshot or the step report of
one burst, as an upset in the single-copy sample registers of the front end
does.

============  =======  =====  ============================================================
Record        Stages   Bits   Fields added
============  =======  =====  ============================================================
stage2_t      2        47     visit, sample, disabled, control error, carrier, restart,
                              cut, follow, ended, bank, slot, spacing
stage3_t      3        149    context A as corrected, lost A, index count, fetch, plan
                              address (restart leaves)
stage4_t      4 to 6   274    plan entry, context C as corrected, due, open, plan error and
                              cause, capture flags, k, plan checks (disabled and follow
                              leave)
stage7_t      7        217    fetch cause, stale staging read (bank, slot, plan address,
                              plan checks and the unused plan fields leave)
stage8_t      8        257    context S (job, head, current page), staging errors, job
                              grant and job, not-detected abort, page request
sample8_t     8        560    staging ring word (512), sample, gain, notch state and
                              fractions, one copy
============  =======  =====  ============================================================

Context
~~~~~~~

Each carrier has three context words. A is held in two ``fakeregfile_32x46``
macros (84 data bits, 8 check bits), C in flip-flops (48 data bits, 7 check
bits) and the staging word in twelve ``fakeregfile_32x46`` macros (541 data
bits, 11 check bits). The row of C also holds job_ok, aborted, det_sent and
live a second time, with 4 check bits of their own, so 63 bits in all. The
sequencer keeps the same four bits of every carrier a third time in
triplicated flip-flops, written in stage 9 with the row from the voted
stage-9 write control and read in stage 2 with it. The flip-flops of C have a
second read port for side visits, and job, head and cur of the staging word
are kept a second time in flip-flops (29 data bits, 6 check bits) written
with the staging word, because the staging macros have one read port.

=========  ====  =======  ==================================================================
Field      Bits  Word     Meaning
=========  ====  =======  ==================================================================
counter    24    A        samples of the carrier since the tick (value of this sample)
bank       1     A        plan bank of the walk
more       1     A        entries of the walk's bank remain (pos < count after the visit)
flush      1     A        unused, written as 0
pos        9     A        next plan entry of the carrier, relative to its first entry
start      24    A        start of the fetched entry, or of the last acted entry
ring_pos   5     A        ring position of this sample
k          13    A        capture index of this sample (open), or gap since the last capture
open       1     A        a capture is open
fetched    1     A        entry ``pos`` has been fetched
fetch_sbe  1     A        the fetch corrected a single error in entry ``pos``
fcause     3     A        0 none, 1 invalid, 2 unsorted, 3 short, 4 control memory
length     12    C        plan length of the open capture
uw         2     C        UW index of the open capture
step_off   13    C        entry offset of the step from start, 0 when no step
page1      11    C        second page of the chain
job_ok     1     C        the open capture has a job
aborted    1     C        the capture stopped storing
full       1     C        the abort was for want of a page
spacing    1     C        spacing flag of the capture
engaged    2     C        notch engaged bits at the open
sbe, dbe   2     C        staging-word errors seen during the capture
det_sent   1     C        the capture's detection request has gone out
live       1     C        copy of open after a sample visit, kept by tokens and when context A is lost
ring       512   staging  entries, position p in bits 16p+15:16p
job        7     staging  job of the open capture
head       11    staging  first page of the chain
cur        11    staging  last page of the chain
=========  ====  =======  ==================================================================

Reset and initialization
~~~~~~~~~~~~~~~~~~~~~~~~

Reset clears the pipeline, every state machine, the restart flags, the
previous slot and settings registers, the pending spacing and abort flags, the request queue and the correlator, so no capture, job or
request survives it. After reset the sequencer writes all 32 addresses of A, C
and the staging RAM in 32 cycles and then raises ``o_init_done``. The initial
context has every field 0 except ``k`` = 32 (no capture seen).
The ring therefore holds zero entries until samples arrive. Entries that reach
stage 1 before ``o_init_done`` are ignored. The plan index resets to first = 0
and count = 0 for every carrier in both banks, so software rewrites the plan
after a reset. The plan store writes every entry of both plan banks with a
zero codeword in the 256 cycles after reset, and ``o_init_done`` waits for
that as well.

Superframe restart and counter
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every carrier has a restart flag, held in triplicated registers. All 32 flags
are set at the end of the ``i_tick`` cycle. An entry takes the restart flag of
its carrier, ``i_plan_bank`` and ``i_slot`` present while it is in stage 1,
and a sample visit clears its carrier's flag there, so an entry belongs to the
new superframe when it reaches stage 1 in the cycle after ``i_tick`` or later.
Control changes the bank, the active registers and the code table in that same
cycle. Tokens and disabled entries leave the flag set, and a carrier that sees
no sample for any number of ticks restarts at its next sample visit.

A second set of triplicated flags marks the carriers that took no sample
between the last two ticks. At each tick it takes the restart flags as they
stand before being set again, and the carrier's first entry after the tick
clears its flag in stage 1 and carries it as ``cut``. When that entry finds a
capture open in stage 3 (``open`` or ``live``), the capture ends there with
cause 10, and the entry sees context A with ``open`` = 0 and k = 1. A sample
that carries the flag is therefore not stored, and a window due at that same
sample is dropped with cause 3. A sample can follow a token of its carrier
by fewer than eight cycles and then reads context A from before the token's
write, so a token that takes the flag also sets a per-carrier follow flag
until it reaches stage 8. A sample that finds the follow flag set sees the
capture ended when the token found it open (recorded per carrier in stage 3),
and neither closes nor stores it.

Side visits
~~~~~~~~~~~

A side visit (``i_side``) travels beside the pipeline in its own voted
stages 2 to 4. Stage 3 reads the carrier's row of C and the second copy of
job, head and cur, after the last stage-9 write of any entry that was beyond
stage 6 when the visit was chosen. Stage 4 finds the capture held when the
third copy of ``live`` is set and the carrier's ended flag is clear, and ends
it when the visit's ``enable`` is 0 or the carrier's cut flag is set. The end
is built as for a token of the carrier: a job close with aborted = 1 and
cause 7 (6 with ``dbe`` when the configuration word or C was lost or a
context error is pending, 1 when ``full`` is
set, 10 when the carrier is enabled and cut), and a page free of the chain
when the capture still stores. The side visit also clears the carrier's cut
flag, its pending context abort and staging errors, and cancels an
outstanding detection result. The job close and page free are held in one
voted register. The job close goes out in the next cycle, and a stage-9 job
close of that cycle is held back one cycle in a voted register, as is every
stage-9 close that follows it without a gap. No side visit starts while a
close is held back, so a side close never waits for one. The page free waits for a cycle in which stage 9 sends no
buffer write, link write or page free of its own. ``o_side_ready`` is 1
while no side visit is in stages 2 to 4, none waits and no close is held
back, so one side visit is handled at a time.

A side visit writes no context. It sets the carrier's ended flag
(triplicated) instead. An entry of the carrier that finds the flag in stage
1 or in stage 3 carries ``ended`` and sees the capture gone as after the cut
rule (``open`` = 0, k = 1, held = 0, ``live`` = 0), so it writes the end into
A and C. The flag clears when such an entry reaches stage 8. No entry of the
carrier reaches stage 3 before the cycle after the side visit's stage 4,
because the visit was chosen while the carrier had no entry in stages 0 to 6.

At a sample visit that took a set flag, the sequencer sets counter = 0, pos =
0, fetched = 0 and bank to the entry's bank. The sample's counter value is then
``counter``, and the context keeps counter + 1, saturating at 2^24 - 1.
Nothing is touched at the tick itself.

The sequencer also keeps, in triplicated registers written at each tick, the
slot count of the previous superframe (the ``i_slot`` value of the cycle before
the tick cycle) and the burst settings active before the tick (see Burst
settings).

Plan banks and table access
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each bank is a ``fakeram_256x64`` holding ``plan_entry_t`` (48 bits) with 7
check bits. The plan index (``plan_index_t``, 17 bits, per carrier and bank)
is held in triplicated registers. The active bank is the entry's bank. The
table bus reaches the other (shadow) bank, chosen as ``!i_plan_bank`` when the
request arrives.

==========  ========  ====================================================================
Table       Address   Access
==========  ========  ====================================================================
PLAN        0 to 255  entry of the shadow bank, ``wdata[49:0]``, read data bits 63:50 zero
PLAN_INDEX  0 to 31   index of a carrier in the shadow bank, ``wdata[16:0]``
==========  ========  ====================================================================

A request is a one-cycle pulse of ``i_tbus.valid``. The answer is a one-cycle
``ack`` within 16 cycles (4 in practice), with ``err`` = 1 and no effect for an
address beyond the table. Other table ids get no answer. A plan RAM access
waits while the pipeline reads the same bank, which happens only in the few
cycles after a bank switch. A table read of the plan reports a corrected error
on ``o_prot.sbe`` and a double error on ``o_prot.dbe`` and ``o_prot.fatal``,
and returns the corrected data.

A scrubber visit of plan word w (bank w / 256, entry w mod 256) reads the
entry in a cycle in which neither the pipeline nor the table bus uses that
bank and checks it in the next cycle. A single error is written back
corrected, and a double error marked, in a later such cycle without a table
access, unless a PLAN write of the same entry came first. A visit that finds
no free cycle within 64 cycles, for its read or its write-back, ends without a
count. The pipeline's read decision comes late in the cycle from context A,
so ``o_scrub_plan_done`` and ``o_scrub_evt`` leave from registers in the cycle
after the visit ends, the error with the done (a double error as fatal), and
the request is ignored in that cycle. The pipeline and the sweep take a marked
entry as one with a double error (``o_rd_dbe``) and ``o_rd_marked`` tells the
sequencer not to count it.

For a dropped header the burst buffer reads a plan entry through the egress
port (``i_eg_plan_rd_req``, held until ``o_eg_plan_rd_gnt``). The read takes
a cycle in which neither the pipeline nor the table bus uses the bank, the
grant comes from a register in the next cycle, and the corrected entry with
``o_eg_plan_rd_valid`` in the cycle after the grant.

The index and the plan entry are read in the entry's bank. The pipeline reads
the entry at pos only at a sample visit that fetches it or finds it due (the
due test of the act without the sweep hold). A double error is counted at the
fetch that finds it, and the act counts one only when the entry's fcause is
not 4, that is when the fetch read the entry clean. In the same way a single
error is counted at the fetch, and at the act only when fetch_sbe is 0. The sweep reads the plan in cycles without a pipeline
read, and the table bus and scrubber wait for both.

Plan walk
~~~~~~~~~

Every entry takes two sample visits: a fetch and an act. At a sample visit of
an enabled carrier, after the restart rule:

* if fetched = 0 and pos < count, the entry at address ``first + pos`` (mod
  256) is fetched: fcause is set by the fetch checks, start takes the entry's
  start and fetched = 1;
* else if fetched = 1, the sample's counter >= start or fcause is 4, and the
  sweep does not hold the carrier, the entry acts: it opens a capture or drops
  with a plan error, pos increments and fetched = 0;
* otherwise the walk does nothing.

An entry therefore acts at the first sample with counter >= start after the
sample that fetched it. An entry fetched with a double error (fcause 4) has
no start that can be trusted, so it acts at the next sample and start keeps
the previous entry's value for the next fetch's order check. Normally the fetch happens long before; the first entry
of a superframe with start = 0 is fetched by sample 0 and acts at sample 1.
The lateness of the act is d = counter - start (0 in the normal case). After
the visit, more = 1 when pos < count (pos after the act).

Entries not reached
~~~~~~~~~~~~~~~~~~~

The walk positions sit in ``tnd_seq_sweep``: for every carrier pos, more and
found in triplicated registers, written in stage 8 by every sample visit whose context
A is not lost (pos is not all ones), and the restart flags as they stood in the
tick cycle. A lost context A carries pos = 511, so the samples that follow it
until the next restart leave the registers alone. Found is set when entry pos
has been fetched and the fetch found an error in it (fetch_sbe = 1 or fcause
4). The sweep does not count an error in the entry it reads at that position,
because the fetch has already counted it.

A sweep starts eight cycles after each tick, once every sample of the ended
superframe has passed stage 8, and holds every carrier from the tick on. In
its first cycle it releases the carriers it has no work for and keeps the
others: a carrier whose restart flag was still set in the tick cycle (no
sample since the previous tick) is swept from entry 0 with cause 10, and a
carrier with more = 1 is swept from pos with cause 9. The bank is
``i_plan_bank`` of the tick cycle and the slot is the previous-slot register.
The sweep then takes the held carriers in carrier order:

1. It reads the carrier's plan index in that bank. When pos >= count it
   releases the carrier and sets its registers to pos = 0, more = 1, so the
   next superframe is swept in full if no sample comes.
2. Otherwise it reads entry ``first + pos`` in a cycle in which stage 2 reads
   no plan entry, increments pos, and in a later cycle in which stage 6 sends
   no job request it sends ``o_job_req`` with drop = 1, the cause, that entry,
   the bank, plan_idx = first + pos, the slot and zero counts and settings.

A held carrier acts on no entry. Stage 3 tests the hold, so an entry of the
new walk that is due waits for the first sample after the release, and its
lateness grows by the samples it waited. The samples of a held carrier do not
write the walk registers, so the sweep owns them until the release. A carrier
released with entries swept has acted on nothing of the new superframe, so
pos = 0 is exact. A capture open across the tick continues during the sweep.

The sweep asserts a hold on the bank it reads from the tick until it ends.
The plan store answers a PLAN or PLAN_INDEX write to that bank with ``err``
and leaves the bank unchanged. A sweep spends one cycle on a carrier without
entries left and three on each dropped entry, plus the cycles it waits for the
plan port (two pipeline reads an entry at most) and for the request port, so
it ends well within 2,048 cycles. An assertion checks that no tick comes while
a sweep runs.

Fetch checks, in priority order:

1. control memory (fcause 4): the plan word read has a double error;
2. invalid (fcause 1): modulation 3, length above 2,560, or a code whose
   shortening leaves no row or column (short_rows >= N or short_cols >= N);
3. unsorted (fcause 2): pos > 0 and the entry's start <= the previous entry's
   start (the context start field);
4. short (fcause 3): length < n_symbols.

At the act, the drop cause is taken in this order:

1. fcause (invalid 8, unsorted 4, short 5, control memory 6);
2. a double error in the plan word read at the act (6);
3. overlap (3): a capture is open at this sample, or the gap g of this sample
   is at most 16 + d, or d > 15.

The gap g is the number of samples since the last sample of the carrier's
previous capture (the first sample after it has g = 1), saturating at 32, and
32 when the carrier has had no capture. This is the rule ``start - 16 <
previous start + 2 x previous length + 16`` written in samples, so it also
holds across a tick. Lateness above 15 arises only from a run of plan errors
whose starts are less than two samples apart.

Burst geometry
~~~~~~~~~~~~~~

From ``i_code_table[code]``: N = 64 when ``long_code`` is set, else 32;
rows = N - short_rows, cols = N - short_cols; coded bits b = rows x cols;
m = 2, 3, 4 for QPSK, 8PSK, 16APSK; n_data = ceil(b / m);
n_symbols = 64 + n_data + 16 x floor(n_data / 256). The division by 3 is exact
(it splits b + 2 into 64a + c and uses 21a + floor((a + c) / 3)). Stage 4 takes
the table that was active when the sample entered stage 1: ``i_code_table``
while ``i_plan_bank`` still equals the sample's bank, else the copy registered
at the last tick. The job request copies the code entry chosen the same way
into ``cfg.code_entry`` and ``dec.code_entry``, so the short check, the
capture length and every later reader of the burst use one code entry.

Window open
~~~~~~~~~~~

An act without a cause opens a capture at this sample. The capture's entries
are the 2 x length + 32 samples from the sample with counter start - 16 on;
the sample that opens has capture index k = 16 + d, and the earlier 16 + d
entries are already in the ring (from the previous superframe when start < 16).

At the open:

* ``o_s4_capture_first`` = 1 for this sample;
* ``o_job_req``: carrier, bank and slot of the entry, plan_idx = first + pos,
  the entry, n_symbols, n_data, the burst settings, drop = 0;
* with a grant, job_ok = 1 and job = ``i_job_rsp.job``, and ``o_page_req`` is
  raised; a granted page becomes head, cur and the chain; without a page the
  capture is aborted for want of a page at once (no chain to free);
* without a job grant job_ok = 0: the buffer records the drop, nothing is
  stored and no page is asked for, but the capture stays logically open;
* length, uw, engaged (the stage-7 notch engaged bits of this sample) are
  recorded; step_off, aborted, full, spacing, sbe and dbe start at 0 (spacing
  and the error flags then take this visit's events).

A plan error sends ``o_job_req`` with drop = 1, the cause, the entry, bank,
slot and plan_idx, and n_symbols = n_data = 0. Nothing else happens.

Burst settings
~~~~~~~~~~~~~~

The job request of an open carries ``burst_cfg_t`` (``tr_loop`` with the two
pairs of timing loop shifts, ``cr_kp_shift``, ``cr_ki_shift``, ``ring_ratio``) and
``dec_cfg_t`` (``max_iter``, ``early_stop``, ``alpha``, ``beta``). They are the active
values of the superframe whose bank the opening sample took in stage 1. In
stage 7 they are taken from ``i_cfg`` when that bank equals ``i_plan_bank``,
and otherwise from the settings register written at the last tick, because a
switch has come between stages 1 and 7 of the sample. Drop requests carry
zero settings.

Capture visits
~~~~~~~~~~~~~~

``o_s4_capture_open`` is 1 for every sample visit that lies in an open
capture, from the opening sample to the closing sample. Flags are 0 for
tokens and disabled entries. A capture is storing while job_ok = 1 and
aborted = 0. At each sample visit in an open capture with index k, in order:

1. a pending not-detected result whose job equals the capture's job aborts a
   storing capture (chain freed, below);
2. if storing, k >= 64 and k mod 64 = 0, a page is requested; a grant links it
   behind cur (``o_link_wr`` page = cur, next = new) and it becomes cur (and
   page1 when k = 64); no grant aborts the capture for want of a page;
3. if still storing and k mod 32 = 31 or k is the last index, the word is
   written to ``page x 2 + (floor(k / 32) mod 2)``, page being cur after step 2;
4. at k = 144 with job_ok = 1, ``o_job_snap`` sends the job, ``i_s7_notch``,
   ``i_s7_notch_frac`` and ``i_s7_gain`` of this sample;
5. at k = 160 while storing, a detection request (job, carrier, uw, head,
   page1, cur) is queued;
6. when step_off = 0, this is not the opening sample and the stage-7 notch
   engaged bits differ from the recorded ones, step_off = k - 16 (only the
   first change counts, because the AGC steps once);
7. a pending spacing flag sets spacing;
8. at k = 2 x length + 31 the capture closes.

Capture words
~~~~~~~~~~~~~

The ring position of a sample is ``ring_pos``, which advances by one at every
sample visit and never restarts. Word entry e (bits 16e+15:16e, I in the upper
byte, Q in the lower) of the word written at capture index k is ring position
(ring_pos - (k mod 32) + e) mod 32 after the sample is inserted. For a full
word that is capture entry 32 x floor(k / 32) + e. In the final partial word
the entries past the last one hold the ring's older contents, that is capture
entry 32 x floor(k / 32) + e - 32.

Close
~~~~~

At the closing sample open = 0 and k = 1 (gap). With job_ok = 1,
``o_job_close`` carries the job, aborted, cause, head, tail = cur, spacing,
step = (step_off != 0), step_offset = step_off, and sbe and dbe of the
staging words read during the capture. The cause is ``CAUSE_BUF_FULL`` for an
abort for want of a page and ``CAUSE_NONE`` otherwise. An aborted capture owns
no pages at its close, so its head and tail are sent as 0. Without a job
nothing is sent.

Staging errors
~~~~~~~~~~~~~~

A visit that finds a single or double error in the staging word in stage 7
(``sbe``, ``dbe``) counts it on ``o_prot`` and sets the flag of the open
capture, and the word is written back with fresh check bits in stage 9. Two
rules keep a scrub token and a sample of its carrier that follows within eight
cycles from losing or repeating the error:

* A visit whose stage-6 read meets an earlier visit of the same carrier in
  stage 7, 8 or 9 that found an error ignores the errors of its own read,
  because it read the same word before the write-back. It neither counts them
  nor sets a flag from them.
* A visit other than a sample that finds an error while a capture is held
  (and does not close it) sets the carrier's pending staging flags, held in
  triplicated registers. The carrier's next sample or disabled visit that
  closes the capture ORs them into the capture's flags in stage 8 and clears
  them, because its context C may have been read before the token wrote it.

Aborts
~~~~~~

An abort stops storing. If the capture holds pages, ``o_chain_free`` sends
head and cur once, in the visit of the abort. The capture stays logically open
and closes at its count with aborted = 1, so overlap rules and order are
unchanged.

Not detected. A correlator result with detected = 0 sets the carrier's pending
abort to its job (a later result for the carrier replaces it). The next sample
visit of the carrier whose stage 7 falls in a later cycle consumes it, and
aborts the capture only when the capture is open, has that job and is
storing. When the capture has already closed, nothing happens here: its close
carried aborted = 0 and the buffer frees that chain itself. Tokens leave the
flag pending, because a sample that follows a token within eight cycles
writes its context back after the token. How many words a capture wrote
before the abort depends on the correlator's timing. The outcome does not:
the job is not detected and its chain is freed exactly once.

No page. See steps 2 and the open above (cause ``CAUSE_BUF_FULL``).

Context error. A double-bit error in context A, or one reported on
``i_s3_ingress_dbe`` or ``i_s3_notch_dbe`` for the stage-3 entry, ends the
carrier's open capture at once. Context A read with the error is replaced in
stage 2 by the lost row: the reset row with pos at its maximum, so the walk
takes no entry until the restart at the next tick. The walk registers keep the
position written by the last sample before the error, so the sweep after the
tick drops the entries left with cause 9. Whether a capture is open
is then taken from live in context C. The sample that finds the error, or the
carrier's next sample when a token finds it (a pending flag in triplicated
registers), acts in stage 8 as follows: open = 0, k = 1, the chain is freed
as for a disabled carrier (with the same cancel of a detection result still
due), and with job_ok = 1 ``o_job_close`` carries aborted = 1, cause
``CAUSE_CTRL_MEM`` and dbe = 1. The sample stores nothing. When no capture is
open and the sample is due, its entry is dropped with cause
``CAUSE_CTRL_MEM`` as a plan error. A disabled visit that finds the error, or
that comes while the flag is pending, closes the capture as a disabled carrier
does, but with cause ``CAUSE_CTRL_MEM`` and dbe = 1, and clears the flag. Tokens
keep live as they read it, so a second token before the next sample does not
hide the capture that context A lost.

A double-bit error in context C found in stage 3 follows the same rule.
``tnd_seq_ctx_c`` replaces the row by the reset row with job_ok, aborted,
det_sent and live taken from their second code, and the error acts as a
context error of that visit. Context A still holds open and k, and the
staging word still holds job, head and cur, so the abort frees exactly the
chain the capture owns and closes its job, and a detection request already
sent is cancelled as above. The capture's length, page1, step, spacing and
staging flags are lost, so its close reports none of them. The walk goes
on, because context A is intact. A double-bit error
in the second code alone leaves the row as read. When both codes of one row
have a double-bit error, job_ok, aborted, det_sent and live are taken from
their triplicated copy, and the capture is closed as above, with one header
of cause 6 and ``dbe``, its chain freed and its job closed
(``doc/design_review.rst``, R18).

Late results. An abort for want of a page, for a disabled carrier or for a
context error can come after the capture's detection request and before its
result. The request is marked in context C (det_sent, set by the visit at k =
160 that sends it), so the mark survives a lost context A. The
sequencer then records the carrier's cancel (the job) and drops that result
when it arrives: it leaves neither on ``o_det`` nor as a pending abort. So
``o_det`` never follows an aborted close of its job. The cancel is not set
when the result has already passed since the capture opened, which the
sequencer notes per carrier (last passed result, cleared at each open).

Disabled carrier. A visit (token or sample) whose carrier configuration has
``enable`` = 0 while a capture is open ends the capture at that visit: a
storing capture frees its chain, and with job_ok = 1 ``o_job_close`` is sent
with aborted = 1 and cause ``CAUSE_DISABLED`` (``CAUSE_BUF_FULL`` if it had
already lost a page). open = 0 and k = 1. The counter and ring do not move on
such visits.

Spacing
~~~~~~~

``i_spacing`` sets the carrier's pending spacing flag. The next sample visit
of that carrier that reaches stage 1 in a later cycle takes and clears it, and
sets the capture's spacing flag if a capture is open at that sample (including
one that opens there). A flag taken while no capture is open is dropped.

UW correlator
-------------

Requests and reads
~~~~~~~~~~~~~~~~~~

Detection requests wait in a 32-entry queue (SECDED, triplicated pointers).
Beside every request word the queue holds a tag word with the request's job
and carrier under a code of its own. A request that finds 32 requests waiting
goes to a 4-entry spill queue instead, which holds its job and carrier twice
in the same way. A spilled request is answered as not detected (offset 0,
coarse_freq 0, no reads) in the next cycle in which the correlator sends no
result.

Errors found when a request leaves its queue are handled as follows.

==========================  ==================================================================  =====  =====
Error                       Action                                                              dbe    fatal
==========================  ==================================================================  =====  =====
request word, single        corrected, request served                                           no     no
request word, double        no reads, result detected = 0 and ``lost`` = 1 to the job and       yes    yes
                            carrier of the tag word, sent once every earlier request has its
                            result
tag word, single or double  request served from the request word                                no     no
spill copy, single          corrected, not-detected answer                                      no     no
spill copy, double          not-detected answer to the job of the other copy                    yes    no
==========================  ==================================================================  =====  =====

Every word found with a single-bit error is pulsed on ``o_prot.sbe`` and
every word found with a double-bit error on ``o_prot.dbe``, so a request with
errors in both its words pulses twice. ``o_prot.fatal`` is pulsed for a
double-bit error in a request word. Errors found in one cycle wait in a
pending count of each kind (4 bits, saturating) and leave one a cycle. Double-bit errors in both copies of one
request leave no job to answer. The request is then discarded without a
result and the error is fatal. The buffer ends a job whose result has
``lost`` = 1 with a dropped header of cause 6 and ``dbe`` set and frees its
chain as for detected = 0.

The correlator takes one request, reads its five words in order (word w of the capture at
``page[w / 2] x 2 + (w mod 2)`` with pages head, page1, cur) and streams the
160 entries x[0..159] two a cycle as the words arrive. The UW symbols come
from ``i_uw_table[uw]`` and the threshold from ``uw_threshold`` when the
request is taken, and both are kept with the request to its result.

Differential products
~~~~~~~~~~~~~~~~~~~~~

With x[n] = I[n] + jQ[n] (8-bit signed), for n = 2..159:

* yr[n] = I[n] I[n-2] + Q[n] Q[n-2]
* yi[n] = Q[n] I[n-2] - I[n] Q[n-2]

and the window energy E = sum over n = 0..159 of I[n]^2 + Q[n]^2 (23 bits).

UW differential symbols
~~~~~~~~~~~~~~~~~~~~~~~

UW symbol m (bits 2m+1:2m, bit 0 I negative, bit 1 Q negative) has phase index
p = 0 for bits 1:0 = 00, 1 for 01, 2 for 11 and 3 for 10 (quarter turns from
45 degrees). For m = 1..63, D[m] = (p[m] - p[m-1]) mod 4. The term
rot(y, D) is y times (-j)^D:

===  ==========
D    rot(y, D)
===  ==========
0    (yr, yi)
1    (yi, -yr)
2    (-yr, -yi)
3    (-yi, yr)
===  ==========

Correlation
~~~~~~~~~~~

For each candidate d = 0..32 (UW symbol 0 at entry d):

C[d] = sum over m = 1..63 of rot(y[d + 2m], D[m])

computed exactly in 22-bit signed components (no overflow). The magnitude is
M = hi + (lo >> 2) + (lo >> 3) with hi and lo the larger and smaller of abs(Cr)
and abs(Ci) (shifts truncate). The peak d* is the smallest d with the largest M.

Threshold
~~~~~~~~~

detected = 1 when E is not zero and 256 x M[d*] >= ``uw_threshold`` x E. A
window of zero samples is never detected, whatever the threshold. For a clean on-time
burst whose UW fills the window, M is about 63 and E about 160 times the
sample power, so the ratio 256 M / E is about 100.

Peak fraction
~~~~~~~~~~~~~

A parabola through M[d* - 1], M[d*] and M[d* + 1] places the peak between
the offsets, which lets timing recovery start within a few hundredths of a
symbol instead of up to half a sample. With lo = M[d* - 1] and hi = M[d* + 1]
the fraction in 2^-8 sample is

  q = floor(128 x abs(hi - lo) / (2 M[d*] - lo - hi))

  frac = -min(q, 127) when hi < lo, else min(q, 127)

so -127 <= frac <= 127. The peak at d = 0 or d = 32 has one neighbour, and
frac is 0 there. The denominator is at least 1 because M[d*] is above every
earlier magnitude and not below any later one. The search keeps the magnitude
of the candidate before a new best and takes the next one after it, and the
quotient comes from an 8-cycle restoring division (one quotient bit a cycle,
no divider) that runs beside the CORDIC and ends 5 cycles before it.

Coarse frequency
~~~~~~~~~~~~~~~~

The angle of C[d*] comes from a vectoring CORDIC on 25-bit signed X, Y and a
16-bit Z (2^16 is one cycle per symbol):

1. X = Cr, Y = Ci, Z = 0; if X < 0 then X = -Cr, Y = -Ci, Z = 32768;
2. for i = 0..13: if Y >= 0 then X, Y, Z = X + (Y >>> i), Y - (X >>> i), Z + A[i],
   else X, Y, Z = X - (Y >>> i), Y + (X >>> i), Z - A[i], with arithmetic
   shifts (floor) and Z modulo 2^16;
3. coarse_freq = Z as a signed 16-bit number.

A[i] = round(2^16 atan(2^-i) / 2 pi) = 8192, 4836, 2555, 1297, 651, 326, 163,
81, 41, 20, 10, 5, 3, 1.

Result
~~~~~~

``o_det``: job, carrier, detected, offset = d* - 16, frac, coarse_freq, and
sbe and dbe ORed over the five read responses. A lost or spilled answer has
frac 0. Correlated results leave in request
order; spilled answers may overtake them. A result with detected = 0 also sets
the carrier's pending abort. A result of a cancelled job (see Late results)
is dropped.

Rate
~~~~

A request takes 80 streaming cycles after its first word arrives, plus about 40
cycles of peak search and CORDIC that overlap the next request's reads. The
search reads the accumulators, so the next request's correlation (from its
17th entry pair on) waits until the search has finished.

Protection
----------

Every state register (FSMs, counters, pointers, flags, plan index, pending
flags, correlator accumulators and CORDIC registers) is a ``tnd_tmr_reg``, and
``o_prot.tmr_err`` is the OR of their disagreement outputs. The sequencer's
stage records from stage 2 to stage 8 (see Stage records) are voted at every
stage, and a disagreement also raises ``o_prot.tmr_err``. A record takes the
corrected read of context A, context C, context S or the plan entry only in
the cycle after a read of it, and the reset row (the cleared entry for the
plan) in any other cycle. The macros and the flops of context C hold unknown
data after reset until their first read, so the copies are known and equal
from the release of reset on. The strobes that select the read are voted: the
visit flags of the stage records for A and S, and read strobes of their own
for C and the plan. The staging ring word and the front-end sample data of stage 8 are kept in one copy. The stage-9
register holds context C, the staging word and the outputs in one copy, but
the check bits of C and of the staging word are computed in stage 8 and
written with the row, and the write enables and the carrier are voted, so an
upset of the row in stage 9 is found at the next read as an error. This costs
42 flip-flops (26 check bits in one copy and 8 voted bits in place of 8 single
ones) and moves the encoders of C and the staging word into stage 8. The
pages granted in stage 8 are encoded apart and added to the word's check bits,
because the code is linear, so the grant does not pass through the whole
encoder. Contexts A and C,
the staging word, the plan banks and the request queue carry SECDED codes.
Corrected errors pulse ``o_prot.sbe`` and double errors ``o_prot.dbe``.
Double errors in A, C or the plan (pipeline, sweep or table bus reads) also
pulse ``o_prot.fatal``, and a double error in the second code of C alone does
not. The sequencer registers the number of errors of each kind that its reads
found in a cycle (A, C and its second code, the staging word, the plan read
of the pipeline or the sweep). The burst detector adds them to the events of
the plan store's table bus read and of the correlator. The first event of a
kind in a cycle goes out on ``o_prot`` at once, and the rest wait in a
pending count of 8 bits, saturating, in triplicated registers, which sends
one a cycle. So every error found counts, one cycle after the read that
found it when it is the only one. ``o_init_done`` comes from a voted flag
set in the cycle the initialization count ends.

Errors in the staging word are recorded on the capture
(``job_close.sbe/dbe``). Read-response errors from the buffer are reported in
``o_det`` only.

Resources
---------

=====================  ============================================================
Resource               Count
=====================  ============================================================
multipliers (> 8 x 8)  1 (uw_threshold x E)
fakeregfile_32x46      14 (context A: 2, staging: 12)
fakeram_256x64         2 (plan banks)
flip-flop arrays       context C 32 x 63, request queue 32 x 54, spill queue 4 x 18
triplicated arrays     ownership bits of context C 32 x 4
=====================  ============================================================

Limits
------

* A tick must not come while a sweep runs (an assertion checks it).
* The request queue holds 32 requests and the spill queue 4 more. A burst whose
  request is spilled is reported not detected whatever it held. An assertion
  checks that the spill queue never overflows.
* The UW table and ``uw_threshold`` are read when the correlator takes the
  request, so a switch between the window open and that point applies to the
  burst.
* A disabled carrier's open capture closes at the carrier's next visit, which
  for a disabled carrier is a token. The front end owes every carrier one
  visit after each tick and sends it in a cycle without a beat, in place of
  a dropped beat of the disabled carrier, or as a side visit beside a taken
  beat, so the capture closes within 274
  cycles of the tick that disabled it, with scrubbing on or off. While the
  active ``CTRL.RUN`` is clear, every visit reaches the sequencer with
  ``enable`` = 0, so a switch that clears RUN closes every open capture in
  the same way.
* A sample that follows a disabling token of its carrier within eight cycles
  writes back the context it read before the token's close; this needs the
  carrier to be re-enabled within that time.

Verification
------------

``make unit-uw_correlator`` sends 40 requests on consecutive cycles to an idle
correlator, whose buffer reads are answered two cycles later with random
words. The first request is taken at once, the next 32 fill the request
queue, and the last seven find 32 waiting and are spilled. Errors are
planted right after the pushes: single errors in the request and tag words
of request 1, a double error in the request word of request 2 and in the tag
word of request 3, and double errors in one spill copy of request 33 and in
both copies of request 34. The testbench checks that every request other than
34 gets exactly one result for its job and carrier, that the spilled ones are
not detected and come before the result of request 1, that request 2 is
answered with ``lost`` and ``dbe``, that queued results keep their order, and
that the pulses number exactly 2 single, 5 double and 2 fatal errors.

``make unit-seq_ctx_c`` writes random context C rows through the write port
with the check bits of the unflipped row and 0 to 4 bits of the row flipped,
as an upset of the stage-9 register would leave them, and reads each row
back. It checks the corrected row, the lost row (reset row with job_ok,
aborted, det_sent and live from the second code, or the reset row when both
codes are lost) and the exact number of error pulses and losses.

Burst buffer
============

The burst buffer (``tnd_burst_buffer``) stores the samples of every capture and
the symbols that timing recovery makes from them, hands out and takes back the
pages that hold them, keeps one job per planned burst and decides the order in
which timing recovery, carrier recovery and egress see the jobs. Every burst of
the plan leaves it as exactly one ``eg_job`` (a job, a job dropped at once, or
one entry of a drop run) unless it needs a drop run record when all are in
use (see `Drop runs`_), and the ``eg_job`` stream of one carrier follows the order of
that carrier's job requests.

Sub-modules:

====================  ==================================================================
Module                Contents
====================  ==================================================================
tnd_buffer_pkg        job row, node identity and trailer words, node numbering, client numbers
tnd_buffer_port       data and check RAMs, client queues, port arbitration, scrubber slot, clear walk
tnd_buffer_scrub      scrub visit of one buffer word through the scrubber slot
tnd_link_queues       link write and free queues, round-robin pick of the free queues
tnd_page_alloc        link RAM, free list, refill, client link reads, link scrub, init
tnd_page_prefetch     64-entry prefetch FIFO of free pages, two heads
tnd_job_events        event queues of the job table (snapshots, closes, results) and their key words
tnd_job_merge         merge of one event into a row and the job's flags
tnd_job_manager       job table RAM, free-job FIFO, row engine, job flags
tnd_order_queue       order queue, open groups, carrier state
tnd_order_dispatch    dispatch cursors, row reads for dispatch, headers, trailer plan reads, bank history
tnd_job_watchdog      watchdogs of the timing cursor, the carrier cursor and the egress head
tnd_drop_runs         node identities and trailers, records, joining, plan hold, lost headers
====================  ==================================================================

Memories
--------

======================  ===================  =====================  ==========
Memory                  Words x bits         Macros                 Bits
======================  ===================  =====================  ==========
buffer data             2,560 x 512          20 fakeram7_256x256    1,310,720
buffer check bits       2,560 x 11           10 fakeram_512x8       40,960
page links              1,280 x (11 + 5)     6 fakeram_512x8        24,576
job table               128 x (220 + 9)      4 fakeram7_128x64      32,768
======================  ===================  =====================  ==========

Flop arrays with SECDED: the prefetch FIFO (64 x 16), the free-job FIFO
(128 x 12), the order queue links (161 x 13), the
identity words (161 x 53) and trailer words (161 x 51) of the nodes, with
registered copies of the words at the queue head for egress and of the words
the next request reads, the link write and
free queues (5 x 8 x 28 and 32 x 28, and two key copies of 8 x 16 for each
link write queue) and the event queues of the job table (snapshots and closes
32 deep, results 4 deep) with a key word for each entry (7 bits, 8 for a close
and 12 for a detector result, one more for the generation bit, each with
its own check bits), and the port's
queues: the read requests of each client (2 x 13) and the symbol writes, whose
address (2 x 12), key copy of the address (2 x 12) and data (2 x 512) carry
codes of their own. A request with a double-bit error takes the word path and
is answered with ``dbe``. A symbol word whose data or address has a double-bit
error is written marked (see Errors). The queues are ``tnd_ecc_fifo`` instances
(``rtl/common``). Triplicated state includes thirteen flags for each job (1,664
bits), the state of each carrier (32 x 25 bits), an open flag for each node, a
busy flag for each record, a hold flag for each node and one for the node that
egress sends, the plan bank history (1,024 bits) and the trailer segment
that egress sends (77 bits). The unit has no multiplier.

Buffer port
-----------

The data and check RAMs form one port that does one access a cycle. A buffer
word holds 32 entries (8-bit I in the low byte, Q in the high byte of each
16-bit entry), word ``w`` of page ``p`` is at address ``2p + w``.

A capture write (``i_fe_wr``) takes the port in the cycle it arrives and
reaches the RAM one cycle later. It is never delayed or refused. In a cycle
without a capture write the port serves one of five clients in round-robin
order, starting after the client served last:

======  ===================================  ========================================
Client  Requests                             Queue
======  ===================================  ========================================
0       detector word reads                  2 requests (``o_det_rd_ready``)
1       timing recovery word reads           2 requests (``o_tr_rd_ready``)
2       carrier recovery word reads          2 requests (``o_cr_rd_ready``)
3       timing recovery symbol writes        2 words (``o_tr_wr_ready``)
4       scrubber read or write-back, and     none (one visit at a time)
        the write-back of a client read
======  ===================================  ========================================

A read request with ``link`` = 1 goes from the same client queue to the link
RAM instead (see below). A client queue issues its oldest request only, so
word reads and link reads of one client leave in request order. Both paths
answer three cycles after the request is issued, so responses of one client
come back in request order. A read issued in cycle t returns every write
issued before t. A write waits in its queue until issued, so a symbol word is
visible to other clients only after it leaves the queue.

Every word read is corrected by SECDED. ``sbe`` and ``dbe`` of the response
report the result, and a double error in a data word is not fatal: the reader
flags its burst. A client read that finds a new error pulses ``o_prot.sbe`` or
``o_prot.dbe`` and leaves the word's address, its corrected data and whether it
must be marked in a write-back register. The register takes client 4's turn
ahead of the scrubber and writes the word back corrected, or marked after a
double error, so the correlator's read and timing recovery's read of one
sample word count its error once. A read of that word before the write-back
lands, or in the cycle after, takes the same error and counts nothing. A
capture or symbol write of the word granted before the write-back, or since
the read, cancels it. While the register is busy, a read that finds an error
in another word counts it and leaves the word as it is.

The ready outputs are low until ``o_init_done``.

Clear after reset
~~~~~~~~~~~~~~~~~

After reset the port writes a zero codeword to every word, from address 0 up,
so that no word is read or scrubbed before it holds a codeword. The walk uses
every cycle without a capture write and comes ahead of the other clients,
whose requests wait until it ends. The allocator grants a page only when the
walk has passed both of its words (page ``p`` is granted while the walk is
below it only if ``p`` is below the walk's page), so the walk never overwrites
a functional write. The walk ends about 2,560 cycles after reset, so it runs on
for about 1,200 cycles after ``o_init_done``. Captures cannot reach a page
ahead of it in that time, and the grant rule makes sure of it. The scrubber
starts after the walk.

Scrubber write-back
~~~~~~~~~~~~~~~~~~~

The scrubber slot reads a word, and when it finds a single error writes the
corrected word back through the same slot. The write-back can wait behind
capture writes, and meanwhile the page can be allocated and written. For this
reason the port remembers the address of the outstanding scrub read from the
cycle it is issued. Any capture or symbol write to that address before the
write-back is issued cancels the write-back, which is then taken from the
slot without touching the RAM. A write-back to another address, or one
without an outstanding scrub read, is dropped the same way. Only one scrub
read may be outstanding.

``tnd_buffer_scrub`` serves a scrubber visit of word ``i_scrub_word.addr``. It
issues the read, and on a single error issues the write-back of the corrected
word, then answers ``o_scrub_word_done``. A read without a single error ends
the visit at once. A double error is not counted and the word is left as it
is, so a reader later counts it and flags its burst. A marked word is neither
counted nor written back.

Link scrub
~~~~~~~~~~

A scrubber visit of page link ``i_scrub_link.addr`` is the lowest-priority
link RAM operation. It waits until no refill read is in flight, so its check
in the next cycle does not meet a refill result. A single error is written
back with a corrected codeword in the cycle after the check, ahead of every
other operation, and the visit ends there. A link write, splice or reclaim
append that writes the same link in the check cycle cancels the write-back.
A double error is counted as ``o_prot.dbe`` and ``o_prot.fatal`` and the link
is written back as the poison page in the same way, so its reader meets a
broken link without counting it again. A visit without an error ends in the
check cycle.
``o_scrub_link_done`` depends on the scrub state and the check of the read
word only and not on the choice of the operation, because that choice waits
for the decoded heads of the free queues.

Job row scrub
~~~~~~~~~~~~~

A scrubber visit of job table row ``i_scrub_job.addr`` reads the row in a
cycle without a grant, an engine read or an engine write, and checks it in the
next cycle. A single error is written back corrected and a double error
marked (``doc/interface.rst``, Error counting) in the next such cycle. The
engine's choice of a row comes from the event queues late in the cycle, so
``o_scrub_job_done`` and ``o_scrub_evt`` leave from registers in the cycle
after the visit ends, the error with the done (a double error also as fatal),
and the request is ignored in that cycle. A grant of the job or an engine
write of the row after the scrub read cancels the write-back, because the
engine writes a row it has read and corrected itself, and the visit then
reports nothing. The engine takes a marked row as one with a double error,
without a count.

Pages
-----

A page is two words (64 entries). The link RAM holds, for every page, the
number of the page that follows it in its chain (11 bits and 5 check bits).
Free pages form one linked list with a head, a tail and an empty flag. Freeing
a chain (head, tail) appends it to the list with one link write
(``link[tail of list] = head of chain``), or, when the list is empty, makes it
the list. The chain's own links are not touched, so a chain of any length is
freed in one operation.

Allocation
~~~~~~~~~~

Pages are granted from a 64-entry prefetch FIFO of free pages held in flops
with SECDED. Grants are combinational in the cycle of the request:

* ``o_fe_page_gnt`` = ``i_fe_page_req`` and the FIFO holds at least one page,
  ``o_fe_page`` is the oldest page,
* ``o_tr_page_gnt`` = ``i_tr_page_req`` and the FIFO holds a page not taken by
  the capture side in the same cycle (at least two pages when both ask),
  ``o_tr_page`` is the oldest such page.

No grant is made before ``o_init_done``. A requester that is not granted gets
no page and must not assume one later. The FIFO is refilled from the head of
the free list in the background, one page every second cycle at most, so 32
captures can take a page each on 32 consecutive cycles while timing recovery
takes another 32.

The two oldest entries are held in registers that are loaded from the four
entries at the read pointer, so the grants do not wait for a 64-way read. A
page pushed in the same cycle is forwarded into them.

Link RAM operations
~~~~~~~~~~~~~~~~~~~

The link RAM does one operation a cycle, chosen in this order:

1. initialization write (until the list is built),
2. a scrub write-back,
3. the poison write of the page that the last refill read took,
4. a queued link write, capture side and timing side in turn when both wait,
5. a queued free (capture chain, timing page, carrier page, chain of a job freed
   by the buffer), in round-robin order,
6. a refill read when the prefetch FIFO holds fewer than 32 pages,
7. a client link read (detector, timing, carrier in round-robin order),
8. a page appended by the reclaim walk,
9. a refill read,
10. a scrub read.

A refill read of the list head returns the next page of the list, and the
page it read leaves the list for the prefetch FIFO in the cycle of the read.
Its link is written with the poison page (2,047 with a valid code) in the
next cycle without an initialization write or a scrub write-back. A page is
granted at the earliest in the cycle after its refill read, and its owner's
first link write of it follows a later grant and waits in a queue, so it is
issued at least three cycles after the refill read and after the poison
write (an assertion checks this). A refill read is issued only while no
poison write waits. A granted page's link therefore reads as broken until
its owner links the next page of the chain. A scrub write-back of the link
in the check cycle of the poison write is cancelled as for a link write.

Link writes go first, so a refill or client read of a page always sees every
link write presented before the read was accepted. Link writes and frees are
pulses held in queues: 32 entries for the capture side's chain frees (one per
carrier, as when every capture runs out of pages at once) and 8 for the
others. Each source may present one a cycle. A burst of one a cycle from every
source at once, longer than a queue, would overflow it (an assertion checks
this). A page must be freed only
after every read of it has returned.

Initialization
~~~~~~~~~~~~~~

After reset the allocator writes ``link[p] = p + 1`` for every page
(1,280 cycles), with the list head at page 0 and the tail at page 1,279. It
then fills the prefetch FIFO. The job manager clears the 128 job table rows and
fills the free-job FIFO in parallel (128 cycles). ``o_init_done`` rises when
both have finished, after 1,409 cycles, and stays high until reset. Until
then no job or page is granted, every ready output is low, and capture
writes, link writes, frees, snapshots, closes and results are ignored, so an
access in the first cycle after reset has no effect.

Jobs
----

A job is granted at the window open: ``o_job_rsp.gnt`` = ``i_job_req.valid``
and the free-job FIFO is not empty, with ``o_job_rsp.job`` its oldest entry
and ``o_job_rsp.gen`` that job's generation bit, in the same cycle. A job is
freed when egress accepts its ``eg_job``. The row of the job table holds one
SECDED codeword of 246 data bits:

================  ====  =========================================================
Field             Bits  Contents
================  ====  =========================================================
cfg               45    code entry, loop shifts and ring ratio (``burst_cfg_t``) from the request,
                        the timing offset in place of the four timing loop shifts once timing
                        recovery reports
status, cause     7     header status and cause so far
sbe, dbe          2     memory errors reported with the close and the results
carrier           5     from the request
bank, plan_idx    9     from the request
slot              32    from the request
modulation, code  5     from the request entry
uw                2     from the request entry
n_data            12    from the request
n_symbols         12    from the request
snap              46    from ``i_job_snap``
step, offset      14    from the close
spacing           1     from the close
head              11    sample chain head from the close, then the symbol chain head
tail              11    sample chain tail from the close
short_field       8     detector offset, then Es/N0
uw_frac           8     UW peak fraction from the detection result
freq              16    coarse frequency, then the carrier recovery frequency offset
================  ====  =========================================================

Every field a header or a dispatch needs is copied into the row, so a later
plan switch or table write never changes a burst in flight. With its 9 check
bits the row is 255 bits, within the four 64-bit columns of the job RAM. The
timing loop shifts are read only by the timing dispatch, so the timing offset
is written over them, which keeps the row within those columns.

Row updates
~~~~~~~~~~~

An allocation writes the row at once and has priority on the job table port.
Every other update is a read, merge and write of the row, done by one engine
one at a time (three cycles each). Updates wait in queues: snapshots and
closes 32 deep, detector, timing and carrier results 4 deep. A carrier sends
at most one close and one snapshot per capture, and a capture lasts far longer
than the engine needs for 64 updates, so the 32-entry queues cannot overflow
even when all 32 carriers close and open in 32 consecutive cycles (the
allocations then hold the port and the closes wait). The engine takes
them in this fixed order: detector result, timing result, carrier result,
snapshot, close, then row reads for dispatch (round-robin among timing,
carrier and egress). A timing result waits until the timing side's symbol
write queue and link write queue are empty, so carrier recovery never reads a
symbol word or link that has not been written.

The job state that dispatch needs is kept in flags, updated when the engine
applies an event:

==========  ============================================================
Flag        Set by
==========  ============================================================
closed      the close, or a request with ``drop`` = 1
go          a detector result with detected = 1
skip        a drop request, an aborted close, a close with a cause, a
            detector result with detected = 0, a control memory error
chain       a normal close of a job not yet found not detected, cleared
            when the job is dispatched to timing recovery
tr, cr      the timing and carrier results
crd         the dispatch to carrier recovery
ctrl        a double error in the job's row, a lost event, or a timing or
            carrier result with ``ctrl`` set
due         a close with aborted = 0 and no cause (also a lost one)
stall       a watchdog bound (see Watchdogs), with closed, det, skip and,
            when ``crd`` is set, ``cr``
gen         the generation bit, inverted when egress takes the header of a
            job with ``stall`` set
wr_lost     a symbol write dropped by the port while the job was in timing
            recovery (``closed``, ``go``, not ``skip``, ``chain`` and ``tr``)
==========  ============================================================

The timing result's merge sets the row's ``dbe`` when ``wr_lost`` is set.
Every flag but ``gen`` is cleared at the grant. Every snapshot, close and
result carries the generation bit its job had at the grant or dispatch, and
the engine merges an entry only when that bit equals ``gen`` of its job and
``stall`` is clear. Any other entry is taken as a plain read of the row (a
row error is counted and written back as for a read) and pulses
``o_stale``.
An entry with a double-bit error takes the bit from its key word.

Closes and results set the header status as follows:

* ``drop`` = 1 at the request: dropped with the request's cause,
* close with a cause other than none: dropped with that cause,
* close with aborted = 1 and no cause: not detected,
* detector result with detected = 0 on a job not dropped: not detected,
* otherwise decoded (egress decides between decoded and CRC failed).

A detector result is applied only if the job has no detector result yet and
its carrier equals the job's, or the job has a control memory error (``ctrl``
set or a double error in the row read for the merge). Otherwise it is
dropped, so a late result for a job that has been freed and granted to
another carrier changes nothing. A job with a control memory error may hold
a broken carrier, and because a job with ``due`` set is not released before
its result, the result it takes is its own.

Chains freed by the buffer
~~~~~~~~~~~~~~~~~~~~~~~~~~

The sequencer frees the chain of a capture it aborts and then closes it with
aborted = 1. The buffer frees the chain (head to tail of the close) when a job
closes with aborted = 0 and the detector reports detected = 0, whichever of the
two comes first, and when a job closes with aborted = 0 and a cause. A job
skipped for a control memory error before its normal close keeps its chain
under ``chain`` until its detector result, whatever that result, because the
correlator may still be reading the chain's first pages. Timing
recovery frees every sample page of a job it takes, including pages past the
n_symbols it reads when the plan length is larger, and carrier recovery every
symbol page.

Order queue
-----------

The order queue is a linked list of nodes in flops. A node is a job
(nodes 0 to 127) or a drop run record (nodes 128 to 160). Jobs enter it when
their capture closes, so the queue is in capture-close order. Within a carrier
this is plan order.

Each carrier has at most one open job, the one granted at its last window open
and not yet closed. An entry that must follow that job but is made while it is
still open (a job dropped at once by a plan error, or a drop run record) is linked
behind it into the carrier's open group. At the close the whole group is
appended to the queue in one step, the job first. Entries of a carrier with
no open job are appended to the queue at once. A close and a request in the
same cycle are taken in that order.

The order queue also keeps the burst identity of every node (carrier, bank,
plan_idx and slot, 46 bits and 7 SECDED check bits) in a flop array written
at the grant or when a record is taken. Egress reads the word of the node at
the queue head for the trailer headers and for the header of a job with a
control memory error. Its single and double errors are counted as
``o_prot.sbe`` and ``o_prot.dbe`` when egress pops the node.

The order queue takes the request, its grant, the close and the tick one cycle
after they reach the unit. In that cycle it reads the state of the request's
carrier and the identity and trailer words of the carrier's newest node into
registers, and in the next cycle it applies the close and the request to the
list, the carrier state and the trailers, so each of the two steps starts from flops at 480 MHz.
Requests, closes and ticks keep the order in which they reached the unit. A
request of a carrier that follows another request of the same carrier by one
cycle would read the state before that request has updated it, so the
updated carrier state and the identity and trailer words written in that
cycle are forwarded to its registers. The grant itself stays combinational in the job manager, and
``o_lost_header`` is registered once more, so it pulses three cycles after the
request it belongs to. Every protection event of the unit passes one
register at the unit's output before ``o_prot``, in addition to any register
inside the block that found it, so no read check or grant path ends at the
port.

Dispatch
~~~~~~~~

Three cursors walk the queue:

* Timing recovery: the cursor skips records and jobs with skip set. It waits
  at a job until it is closed and detected, and until fewer than four jobs are
  in timing recovery (dispatched and no timing result yet). It then reads the
  row and offers ``o_tr_job`` (n_symbols, head and tail of the sample chain,
  offset and coarse frequency from the detector, snapshot, ``tr_kp_shift`` and
  ``tr_ki_shift`` of the row's settings). The job is taken when
  ``i_tr_job_ready`` is high.
* Carrier recovery: the cursor skips records and skipped jobs and waits at a
  job until its timing result is applied, then offers ``o_cr_job``
  (head = symbol chain head from the timing result, and the row's ``cfg``).
* Egress takes the head of the queue once both cursors have passed it. A
  record is emitted as its trailer headers, a job as its own header followed
  by its trailer headers (see `Drop runs`_). A job is emitted when it is closed and
  either skipped or, if it went to carrier recovery, has its carrier result.
  A job with ``due`` set also waits for its detector result. The sequencer
  sends that result after every normal close, and a job skipped for an error
  before the result arrives would otherwise be freed and granted again while
  the result is still on its way.

``o_tr_job``, ``o_cr_job`` and ``o_eg_job`` hold their payload while valid and
not ready. ``o_tr_job`` and ``o_cr_job`` carry the job's generation bit. A
job node leaves the queue and its job is freed when egress accepts its
``eg_job``.

Watchdogs
~~~~~~~~~

``tnd_job_watchdog`` keeps one 16-bit count for each cursor, with the
counting conditions and bounds of the interface specification (Watchdogs):

========  ============================================================  ======
Cursor    Counts while                                                  Bound
========  ============================================================  ======
timing    on a job, not ``skip``, and not both ``closed`` and ``det``   16,384
carrier   on a job, not ``skip``, not ``tr``, and the timing cursor     65,536
          not on it. Holds while ``i_tr_page_req`` is refused.
egress    head is a job, both cursors past it, ``i_eg_idle``, and       16,384
          not ``closed`` or ``det_wait``
egress    head is a job, both cursors past it, ``i_eg_idle``, and       65,536
          ``crd`` without ``cr``
========  ============================================================  ======

A count restarts at 0 in a cycle without its condition. When a count reaches
the bound minus one with its condition true, the job's ``stall`` flag is set
with ``closed``, ``det`` and ``skip``, and ``cr`` when ``crd`` is set, and
``chain``, ``go`` and ``due`` are left as they are. The conditions then turn
false, so one job is ended once. The job row is not written. Every ending
also sets the reclaim request, which the walk takes only when every job is
free and no job is in timing recovery.

When egress takes the header of a job with ``stall`` set, the job's
generation bit is inverted, and if ``chain`` is set and the egress row read
found no double error, the chain from the row's head to its tail is freed
through the queue of chains freed by the buffer. The job is then freed as
usual. ``o_wdog_count`` gives the three counts to control, which keeps the
largest of each.

Headers
~~~~~~~

==================  =======================================  ======================================
Field               Job                                      Trailer entry k
==================  =======================================  ======================================
job                 job number                               0
carrier             from the row                             from the node's identity
bank                from the row                             the node's (A), the history's (run
                                                             superframe), bank B (last superframe)
plan_idx            from the row                             node plan_idx + 1 + k (A), index first
                                                             + k (run superframe), first B + k (last)
slot                from the row                             node slot (A), node slot + distance
modulation, code    from the row                             from the plan entry read by egress
uw                  from the row                             from the plan entry read by egress
status, cause       from the row (errors, stall: see below)  dropped, no job
payload             1 if dispatched to carrier recovery      0
snap, step          from the row                             0
spacing             from the row                             0
timing_offset       after the timing result, else 0          0
freq_offset, esn0   after the carrier result, else 0         0
sbe                 from the row                             0
dbe                 from the row                             double error in the node's identity or
                                                             trailer word or in the plan entry, or
                                                             a run superframe 1,024 or more behind
lost                the lost bit, if the trailer is empty    the lost bit, on the node's last header
==================  =======================================  ======================================

A trailer header whose plan entry has a double-bit error, or is marked, is
sent with zero modulation, code and uw.

A trailer header can wait in the dispatch for a whole switch stall. Its
carrier, bank, plan_idx, slot, modulation, code, uw, ``dbe`` and ``lost`` are
held in a triplicated register, and the fields that are the same for every
trailer header (valid, status, cause, payload and the zero fields) are set as
the header is offered, so no flip-flop holds them.

A job with ``ctrl`` set, or whose egress row read finds a double error, is
sent with status dropped, cause control memory, ``dbe`` = 1 and zero
``timing_offset``, ``freq_offset`` and ``esn0``. Its carrier, bank,
plan_idx and slot are taken from the order queue's copy of the burst
identity (see Order queue) instead of the row, because the row's error may
have hit those fields and the header would then break the carrier's plan
order. When the copy has a double error too, the row's fields are sent.
Otherwise a job with ``stall`` set is sent with status dropped, cause
stalled (11), zero ``timing_offset``, ``freq_offset`` and ``esn0``, and
``sbe`` and ``dbe`` from the row.

Drop runs
---------

A request that gets no job (``o_job_rsp.gnt`` = 0) is kept as one more entry
in the trailer of a node of the order queue. The requester stores nothing,
and the buffer stores no plan field of the burst. The headers of a node's
trailer follow the node's own header, in this order:

* segment A, the bursts of the node's bank and slot at plan_idx + 1,
  plan_idx + 2 and so on (count A),
* for every superframe from slot + first to slot + last - 1, every entry of
  the carrier in the bank that superframe used, as that bank's PLAN_INDEX
  gives them,
* in superframe slot + last, count B bursts from plan index first B of
  bank B.

The run (first, last and segment B) exists while last is nonzero, and
1 <= first <= last <= 255. Counts are 9 bits, so no segment is ever full.
The node's identity (carrier, bank, plan_idx and slot) is the burst identity
word of the order queue. The trailer word holds count A, first, last, count
B, bank B, first B and a lost bit (44 bits and 7 check bits). A drop run record is a node without a header of its own. Its
identity word holds the carrier, bank and slot of its first burst and
plan_idx one below it, so that its segment A starts with that burst.

The newest node of a carrier is the node of its last granted job (also one
dropped at once) or of its last record. A node is open from its grant or its
record's first burst until egress starts it. A request that gets no job joins
the trailer of its carrier's newest node when the node is open, its identity
and trailer words have no double-bit error, its carrier is the request's, and
one of these holds (d is the request's slot minus the node's):

* d = 0, the node has no run, bank is the node's, and plan_idx = node
  plan_idx + 1 + count A (count A rises),
* the node has a run, d = last, bank is bank B, and plan_idx = first B +
  count B (count B rises),
* 0 < d <= 255, the lost bit is clear, and the node has no run or d > last.
  Then last = d, first B = plan_idx, count B = 1 and bank B = bank, and
  first = d as well when the node had no run. A lost burst would otherwise
  get a header among the run's whole superframes.

The request's slot difference is taken in the cycle before the join, from
the identity word read for the next request (or the slot of the request
being applied, when that request writes the node), so the join compares only
registered values. Otherwise the request takes the lowest free record (count
A 1), which becomes the carrier's newest node and goes into the open group or
the queue as above. The run's headers thus follow the header of the
carrier's newest job and precede those of its later bursts. Headers of other
carriers may come in between. A request with ``drop`` = 1 that gets no job is
kept like any other, with cause no job.

Egress starts a job's node when it requests the job's row, and a record when
the record is at the queue head and both cursors have passed it. From the next
cycle on the trailer is final. Egress then copies the node's identity and
trailer words into registers, so a record is freed and popped in the next
cycle and a job is freed when its own header is taken, while the trailer
headers are still to come. It sends the job's header, then the segments in
order. Each segment is set up in a triplicated register before its first
header (bank, first index, count and slot). Segment A and the last
superframe take one cycle from the copied words. A whole superframe of the
run takes three: its slot, then its bank from the history and whether the
history still holds it, then its first index and count from the plan store's
third index port (``o_idx_bank``, ``o_idx_carrier``, ``i_idx``, combinational
from the index flops). A superframe without entries of the carrier is passed
over. For every trailer header egress reads the burst's plan entry from the
bank through the plan store's egress port and takes modulation, code and
unique-word index from it. The read is requested in the cycle after the
previous header is taken, with an address formed from registers only, and
held until the grant. That port is served in a cycle without a pipeline or
table bus access of the bank, ahead of the scrubber, grants in the next cycle
and answers in the cycle after the grant.

The history holds the plan bank that became active at each of the last 1,024
ticks, indexed by the low 10 bits of the slot count. It is written in the
cycle after ``i_tick``, when ``i_plan_bank`` shows the bank chosen at the
tick and ``i_slot`` the new slot count. A run superframe whose slot is 1,024
or more below ``i_slot`` when egress sets it up takes the bank the history
holds, and its headers carry ``dbe``.

When the copied identity or trailer word has a double-bit error, egress cuts
the run as it sets up segment A: last to ``i_slot`` minus the node's slot
(at most 255), and first to between 1 and last. Segment B then sends count B
headers, none when count B is zero, all with ``dbe``.

The plan entries and plan index of a waiting trailer must stay as they were
at the request. The buffer keeps a triplicated hold flag for each node, set
when a burst joins the node or starts the record and cleared when the node is
granted again. When egress copies the node's words it takes the node's flag
and clears it at the node, so the node can be granted again while its
trailer is sent, and it clears the taken flag when it ends the node.
Both bits of ``o_drop_hold`` are the registered OR of these flags. The hold
is also raised from the cycle after a request without a job reaches the port
until its node's flag is set, so it is never low between the request and its
header, and it falls two cycles after the last header is taken. A PLAN or
PLAN_INDEX write to the shadow bank while the hold is raised ends with
PSLVERR and has no effect. The active bank is never written, and the whole
plan is held because the headers of a run's whole superframes read the
index of banks that had no dropped burst while they were active.

The flags are set from the request and cleared by the egress sequence, never
from the identity and trailer words. A double-bit error in those words
therefore changes neither whether the plan is held nor for how long. Egress
sends the headers of such a node from the words as stored, each with
``dbe``, and the node's flag is cleared when it ends the node, however many
headers it sent. Every flag is also cleared while no job and no record is in
use and egress sends no trailer.

There are 33 records. A record is in use from its first burst until egress
copies and pops it, the cycle after it starts the record. A carrier's
records all lie in the queue ahead of its newest node, and egress starts a
node only after popping every node ahead of it, so a carrier whose newest
node is open holds at most one record unless it needed a second for one of
the reasons below. The exception is the cycle between the start and the
pop, in which the started record is still in use and its carrier may take a
new one. Egress starts one node at a time, so 32 records for the carriers and
one for the record being copied are never short unless a request needs a
record while its carrier's newest node is open. That happens only when:

* its slot is 256 or more above the newest node's, whose headers therefore
  wait for more than 255 superframes,
* the node's lost bit is set, or the request does not follow the last entry
  the node counts (only after a lost burst),
* the newest node's identity or trailer word has a double-bit error.

With 33 records in use, a request that needs one gets no header.
``o_lost_header`` pulses three cycles after the request, and the lost bit is
set in the trailer of the carrier's newest node if that node is open, so the
node's last header carries ``lost`` = 1. The number of jobs in flight and the
number of ticks that the headers wait do not change this bound.

Example: egress is stalled and all 128 jobs are in use. Carrier 3's newest
job J holds plan entry 39 of bank 0 in slot S. Bursts of carrier 3 at plan
entries 40 and 41 of bank 0 find no job and go to J's segment A (count A 2).
At the tick bank 1 becomes active. Carrier 3 finds no job for entries 40 to
43 of bank 1 (slot S + 1), which start J's run (first = last = 1, first B 40,
count B 4). At the next tick bank 0 becomes active again, and carrier 3's
entries 39 to 41 of bank 0 (slot S + 2) find no job either. They move the
run's last superframe to 2 (first B 39, count B 3), and slot S + 1 becomes a
whole superframe of the run. PLAN and PLAN_INDEX writes end with PSLVERR
until egress has sent J's trailer. When egress resumes it sends carrier 3's
earlier headers, J's header, bank 0 entries 40 and 41 with slot S, every
entry of carrier 3 in bank 1 with slot S + 1 (40 to 43), then bank 0 entries
39 to 41 with slot S + 2, each with the modulation, code and unique word of
its own plan entry. No record is used.

Errors
------

=======================================  ==========================================================
Case                                     Action
=======================================  ==========================================================
single error (any RAM or flop array)     corrected, ``o_prot.sbe``
double error in a buffer word            flagged on the response, ``o_prot.dbe`` unless the port
                                         holds its write-back, word written back marked
marked buffer word                       flagged on the response, not counted
double error in queued symbol data       written marked, ``o_prot.dbe``
double error in a symbol write address   written marked to the key's address, ``o_prot.dbe``
double error in a symbol write key       written as stored, ``o_prot.dbe``
double error in an address and its key   write dropped, ``o_prot.dbe`` for each and ``fatal``, ``wr_lost``
                                         set on every job in timing recovery
double error in a link read by a client  flagged on the response, ``o_prot.dbe`` and ``fatal``
timing result with ``ctrl`` set          the job is skipped by carrier recovery, its symbol chain is freed
                                         at the merge and its header is dropped with cause control memory
                                         and dbe = 1
carrier result with ``ctrl`` set         the merge that sets ``cr`` also sets ``ctrl`` and ``skip``, and
                                         zeroes the row's timing offset, frequency offset and Es/N0, so
                                         the header egress reads is dropped with cause control memory,
                                         dbe = 1 and payload = 1 (the codeword is discarded)
double error in a refill link read       ``o_prot.dbe`` and ``fatal``, the rest of the free list is lost
                                         until the reclaim walk
double error at the prefetch FIFO head   entry discarded without a grant, ``dbe`` and ``fatal``, the page is lost
                                         until the reclaim walk
double error in a job row                ``dbe`` and ``fatal``, the job is skipped and its header has
                                         cause control memory and dbe = 1, status decoded with payload = 1
                                         if it already went to carrier recovery, otherwise dropped (also
                                         for a burst that was not detected)
double error at the free-job FIFO head   entry discarded, ``dbe`` and ``fatal``, the job is lost and a
                                         request in that cycle gets no job
double error in an order queue link      ``dbe`` and ``fatal``, the queue behind it is lost
double error in a burst identity word    ``dbe``, a header of a control memory error takes the row's fields
double error in a queued link write      ``dbe`` and ``fatal``, the link is written as the poison page
double error in a queued free            entry dropped, ``dbe`` and ``fatal``, its pages wait for the reclaim walk
double error in a queued snapshot,       ``dbe`` and ``fatal``, the event is applied to the job of its key word
close or result                          as lost (see Key copies), its header has cause control memory and
                                         dbe = 1
double error in an event's key word      ``dbe``, the event is applied as stored
double error in an event and its key     entry discarded, ``dbe`` and ``fatal``, the job is ended by a watchdog
double error in a queued read request    answered with ``dbe`` on the word path, ``dbe`` and ``fatal``
double error in a node's trailer word    ``dbe`` and ``fatal``, its trailer headers carry dbe = 1 and
                                         their number follows the counts as stored, the node's bank
                                         holds fall when egress ends the node
double error in a record's identity      ``dbe``, its headers carry dbe = 1 and the identity as stored
double error in a plan entry read for    header with dbe = 1 and zero modulation, code and uw, not
a trailer header                         counted (the sequencer's fetch or the scrubber counts it)
=======================================  ==========================================================

Pages of a job hit by a control memory error whose chain is unknown are
returned by the reclaim walk.

The port, the allocator, the job manager and the order queue report their
errors of one cycle as counts, which pass a register and are added into a
pending count for each kind (8 bits, saturating). While a pending count is
not zero the unit pulses that kind on ``o_prot`` and takes one off, so every
error reaches the counters. The pending fatal count is also the reclaim
request of the walk. A job row read by the engine for a merge or a dispatch
read that finds an error is written back in the next port cycle, corrected
or with a new code over the broken data, so a later read does not count it
again. The egress read is not written back, because egress releases the job
next. Each order queue link is counted when egress pops its node. A link that
reads as the poison page (2,047, which is not a page) without a double error
was written broken and counted at that write, or at the scrub visit that
wrote it, so it is flagged to its reader with ``dbe`` and not counted again. Every link read with a double error counts
once and starts the reclaim walk. The broken link is not marked by inverted
check bits, because a double error in two data bits (for example bits 1 and 2)
gives the same difference and would then be taken for it.

A symbol word has no spare data value, and a flag in a spare bit of the check
macros would be set or cleared by a single upset, so its mark is a check
pattern instead. A marked word is written with check bits 8, 9 and 10 inverted (``WORD_MARK``,
0x700), and the port finds it by its syndrome, 768 with odd parity. The
positions of the 512 data bits and 10 Hamming check bits are 1 to 522, so one
flipped bit of a written word gives odd parity with a syndrome of at most 522
and two give even parity. The mark is three flips away from every codeword
and no single or double error can give it. The decoder alone would take it
for a single error at a missing position and report ``sbe`` without a
correction, so the port overrides it: a marked word is answered with ``dbe``
and the data bits as stored, and counts nothing. The address of a queued
symbol write is kept once more in a key word, so a word whose address entry is
lost is written marked to the key's address, with its data intact. A word
whose address and key word are both lost is dropped. The port pulses
``o_tr_wr_lost`` as it leaves the queue, and the job manager sets ``wr_lost``
on every job then in timing recovery, because the queue does not name the
word's job. Timing results wait for the write queue to drain, so the word's
own job has not had its result merged yet and is among them.

Reclaim walk
~~~~~~~~~~~~

Every fatal event of the allocator, the job manager or the order queue sets
a reclaim request. The walk starts when the request is set and the unit has
been idle for 64 consecutive cycles: the free-job FIFO holds all 128 jobs,
no job is in timing recovery, every link write, free and event queue is
empty, and no refill read is in flight. The request is cleared at the start.

At the start the free list is marked empty and the read pointer and count of
the prefetch FIFO are kept. Page ``p`` then goes from 0 to 1,279. A page held
by one of the kept prefetch entries is skipped, and every other page is
appended as the one-page chain (``p``, ``p``), as a link RAM operation ranked
after the client link reads. The kept entries are compared with ``p``
as codewords, and an entry within one bit of the code of ``p`` holds it.
Grants from the prefetch FIFO go on during the walk, and no refill is made
until it ends, so the kept entries are not overwritten. A scrub write-back
of the list tail written by the walk is cancelled as for a splice.

The walk does not read a link, so a chain broken by any number of errors is
returned whole. It takes 1,280 link RAM cycles and one more for every
higher-ranked operation served meanwhile. It assumes that a page not in the prefetch FIFO is owned by
nobody once every job has been released, which the client rules below make
true.

Key copies
~~~~~~~~~~

Each link write queue keeps the page of every entry in two key words, and
each event queue of the job table keeps the job and generation bit of every
entry (and the carrier for a detector result) in one key word. Every key word is a separate
flop FIFO with a SECDED code of its own, pushed and popped with the entry.
The key is taken from the entry when its codeword has no double error, and
otherwise from the first key word without one.

When only the rest of a link write is lost, the link is written as the poison
page (2,047) with a valid code. When only the rest of an event is lost, the engine takes the
event in its turn as usual, with the job of the key, and merges it as lost:
``ctrl`` and ``skip`` are set, ``chain`` and ``go`` are cleared, and the row
is written with status dropped, cause control memory and dbe = 1. In
addition:

* a lost close sets ``closed``, and its chain is left to the reclaim walk,
* a lost detector result is applied only when the key's carrier is the job's
  and ``det`` is clear. It then sets ``det`` and frees the chain held under
  ``chain`` as detected = 0 does,
* a lost timing result leaves ``tr`` clear, and its symbol chain is left to
  the reclaim walk,
* a lost carrier result sets ``cr`` and zeroes the row's timing offset,
  frequency offset and Es/N0, as a carrier result with ``ctrl`` set does.

A lost snapshot changes nothing else, and the job's close then frees the
sample chain because ``skip`` is set. The fatal pulse of a lost event also
requests the reclaim walk. An entry whose key words are all lost as well is
popped without a merge, and the watchdog of the cursor that waits on it
ends the job.

Rules for the clients
---------------------

* At most one ``i_job_req``, ``i_job_close``, ``i_fe_wr`` and page request
  pair a cycle. A carrier has at most one open job.
* ``i_job_snap`` of a job comes before its close. ``i_det`` comes at most once
  a job, and for a job that closes with aborted = 1 only before that close.
* A job dropped at once (``drop`` = 1) gets no snapshot, close or result.
* Timing recovery frees every page of the sample chain, and reports its result
  after its last symbol write and link write were presented. Carrier recovery
  frees every page of the symbol chain.
* A client frees a page only after its reads of that page have returned.
* Every page of a job is freed before egress accepts the job's header, and
  a capture, timing recovery or carrier recovery holds pages only for a job
  in use.

Verification
------------

``make unit-burst_buffer`` runs ``dv/units/burst_buffer`` with models of the
sequencer, detector, timing recovery, carrier recovery and egress around the
unit. The flop arrays start with words that are not codewords, and after
initialization 4,000 idle cycles must show no ``o_prot`` pulse. It then checks
that 32 capture and 32 timing page
requests on 32 consecutive cycles are all granted with distinct pages, that
every granted page is free in its model, that every read returns the word or
link last written, that every request gives exactly one ``eg_job`` in order
within its carrier with the expected fields, and that after draining the free
list and the prefetch FIFO hold all 1,280 pages once. It runs the example
above (both banks held until the trailer has left, and a run over two ticks
behind the job), a record for a burst 256 superframes after its carrier's
job, back-to-back requests of one carrier that make one record whatever
their codes, random traffic with egress stalls, ticks, every entry of every
superframe requested in plan order, plan errors inside open captures, missed
detections and captures that run out of pages, a case that uses up all 33
records and loses two headers, a scrub write-back with and without a capture write
to its word in between, a double error in a queued link write (one ``dbe``
and one ``fatal`` pulse, and one write of that page with a broken code), a
double error in a free list link read by a refill (one ``dbe`` and one
``fatal`` pulse, then a reclaim walk after which the free list and the
prefetch FIFO hold all 1,280 pages and 64 page requests on 32 cycles are all
granted), a read of that broken link, which is flagged and counts nothing more, double
errors in a queued symbol write's address, data and both address words
(the word read back marked with ``dbe`` and counted once at the queue, or
left as it was with two ``dbe`` pulses and one ``fatal``), a read of a symbol
word with check bits 0 and 1 inverted (counted at the read), and a reset
in the middle of traffic followed by requests in the first cycle after it. Every check of the free pages first waits for a
requested walk to end. During the first random phase the
testbench flips one or two bits of job rows read for headers and of buffer
words read by timing recovery, and checks the corrected results, the error
flags, the control memory headers and the ``o_prot`` pulses. It also plants
double errors, three of each kind, in a queued snapshot, close, detector
result, timing result and carrier result (the key word keeps the job), in
the key words alone, and in job rows read by the merge of a detector result
after the close and by the dispatch reads of timing and carrier recovery.
Every burst hit by a control memory error must give exactly one header with
cause 6 and dbe = 1, with a payload only when carrier recovery had the burst,
every page must be free again after the reclaim walk, and the ``o_prot``
pulses must equal the injected errors exactly (single, double and fatal). A
model of the nodes and their trailers decides which bursts must lose their
header and which header carries ``lost``. It takes the cycle in which egress
starts a node from the dispatch, because the ports show it only at the node's
first header. A model of the plan banks answers the plan reads, with entries
rewritten only while no dropped header reads them, and the testbench checks
that every read names an entry that a dropped header waits for and that a
bank is held while one waits. Concurrent assertions at the end of each module check the
handshakes and queues, page ownership (a shadow of the page states) and header
order (a shadow of the requests of each carrier). The ownership shadow also
fails when the walk appends a page that was in the prefetch FIFO at its
start, when a walk ends with another page not appended, and when a page the
walk returned is later freed by an owner from before the walk.

With seed 1 the run covers about 2,800 bursts: about 1,800 decoded, 260 not
detected, 100 out of pages, 250 without a job, 350 plan errors and the two
whose header is lost when all records are in use, and it passes. No burst of
the random phases loses its header. Seeds 2 to 6 pass as well
(``make unit-burst_buffer SEED=n``). Page ownership and header
order are also checked formally, bounded from reset, and the poison write
is proved by induction (``doc/verification.rst``, Formal).

The unit testbench's models never lose an event together with its key word,
so no watchdog ends a job there and every event carries generation 0. The
watchdogs, the generation bit, the poison link and the end of an unserved
capture are tested at the top level (``doc/verification.rst``, the
``top-hang_`` tests), with ``a_bound`` (a job that a cursor waits on leaves
that wait in the cycle after its bound), ``a_stall_busy``,
``a_poison_before_link`` (no owner's link write of a page before its poison
write), ``a_poison_write`` (the poison write in the cycle after the refill
read, or one cycle later behind a scrub write-back), ``a_fresh_link_broken``
(a read of a granted page before its first link write reads as broken) and
``a_page_ownership`` on throughout.

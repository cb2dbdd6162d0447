Interface specification
=======================

Tonatiuh-DEMOD (``tnd_top``) has one clock, one synchronous active-low reset, a
channelizer input stream, the payload timing unit's tick and slot count, an
APB4 slave for configuration and status, an AXI4-Stream master towards the
onboard switch and one interrupt line. This document gives everything that is
seen at those ports. The fixed-point behaviour of each unit is specified in the
unit documents under ``doc/units``.

Ports
-----

All ports are synchronous to ``i_clk`` (480 MHz). Inputs are sampled at the
rising edge.

=============  ===  ====  ==========================================================
Port           Dir  Bits  Description
=============  ===  ====  ==========================================================
i_clk          in   1     clock
i_rst_n        in   1     synchronous reset, active low
i_chan_tvalid  in   1     channelizer beat valid (no ready exists)
i_chan_tdata   in   32    sample: I in bits 11:0, Q in bits 27:16, two's complement
i_chan_tuser   in   5     carrier number of the beat
i_sf_tick      in   1     superframe tick, one cycle wide
i_slot_count   in   32    slot count, sampled in the cycle of the tick
i_psel         in   1     APB select
i_penable      in   1     APB enable
i_pwrite       in   1     APB write
i_paddr        in   16    APB byte address
i_pwdata       in   32    APB write data
i_pstrb        in   4     APB write strobes
i_pprot        in   3     APB protection type (accepted and ignored)
o_pready       out  1     APB ready
o_prdata       out  32    APB read data
o_pslverr      out  1     APB error
o_sw_tvalid    out  1     switch stream valid
i_sw_tready    in   1     switch stream ready
o_sw_tdata     out  64    switch stream data
o_sw_tkeep     out  8     byte enables of the last payload beat (all ones otherwise)
o_sw_tlast     out  1     last beat of a burst record
o_sw_tuser     out  2     bit 0 header beat, bit 1 uncorrectable memory error
o_irq          out  1     interrupt, active high level
=============  ===  ====  ==========================================================

Reset and initialization
------------------------

While ``i_rst_n`` is low every control register returns to its reset value, the
switch stream is idle (``o_sw_tvalid`` low), ``o_pready`` is low and channelizer
beats are ignored. After reset is released the units clear their context RAMs,
build the free page list and clear the job table, the plan banks, both
carrier configuration banks, the decoder's extrinsic RAM and the LLR memory.
CODE and UW entries are zero after reset. This takes at most 2,048
cycles. ``STATUS.INIT_DONE`` is set when it has finished. The burst buffer goes on
clearing its data words in cycles that captures leave free for about 1,200
cycles after that, ahead of page allocation. Capture writes never wait for
it, and buffer reads wait until it has ended.

Until ``STATUS.INIT_DONE`` is set:

* channelizer beats are ignored and not counted,
* registers answer normally, with no wait state,
* every access to the table window ends with PSLVERR and has no effect.

Channelizer beats are accepted only when ``STATUS.INIT_DONE`` is set and the
active ``CTRL.RUN`` bit is one. Reset has no other partial form: the whole block,
APB included, is in one reset domain.

Channelizer input
-----------------

Each beat with ``i_chan_tvalid`` high carries one complex sample of carrier
``i_chan_tuser``. Samples of one carrier arrive at two samples per symbol and
are matched-filtered (root-raised cosine, roll-off 0.25). Two beats of one
carrier must be at least eight cycles apart. A beat whose carrier has a sample
accepted within the previous seven cycles is dropped, counted in
``CNT_SPACING`` and flagged in the header of that carrier's open burst
(``spacing``). A beat of
a carrier whose ``enable`` bit is clear in the active carrier configuration is
dropped and counted in ``CNT_DISABLED``. Carrier rates range from 1.875 to 30
Msym/s and sum to at most 240 Msym/s, which allows a beat in every cycle. A
served carrier has a beat at least every 128 cycles.

Timing unit
-----------

``i_sf_tick`` starts a superframe. ``i_slot_count`` is sampled in the tick
cycle and reported in the header of every burst whose capture opens in that
superframe. The slot count rises by one from each tick to the next, modulo
2^32. Each carrier counts its accepted beats from 0 at the first beat
taken in or after the tick cycle. A plan entry's ``start`` is the index of the burst's first UW
sample in that count. Configuration committed by software takes effect at the
tick (see `Shadow switching`_).

Switch output
-------------

Every burst of the active plan produces exactly one record on the switch
stream: a four-beat header, followed by the payload when the burst decoded
with a correct CRC. Records of one carrier appear in plan order. Records of
different carriers interleave in the order in which their captures closed.

The stream follows AXI4-Stream: ``o_sw_tvalid`` never waits for
``i_sw_tready``, and data, keep, last and user are stable while
``o_sw_tvalid`` is high and ``i_sw_tready`` is low.

===========  ================================================================
Beat         Content
===========  ================================================================
header 0..3  the header below, ``o_sw_tuser[0]`` = 1, ``o_sw_tkeep`` = 0xFF
payload      info bits without the CRC, 64 bits a beat, ``o_sw_tuser[0]`` = 0
===========  ================================================================

A header-only record (CRC failed, not detected, dropped) has ``o_sw_tlast`` on
header beat 3. A record with payload has ``o_sw_tlast`` on its last payload
beat, whose ``o_sw_tkeep`` has one bit set per valid byte from bit 0 upwards.
Payload bits are the decoded info bits in row-major order with the last 32
bits (the CRC) removed, packed least significant bit first into bytes and bytes
in ascending order into a beat (byte 0 in bits 7:0). Unused bits of the last
byte and unused bytes of the last beat are zero. When a payload beat was read from the payload FIFO with an
uncorrectable error, ``o_sw_tuser[1]`` is set on it and on every following beat
of the record up to ``o_sw_tlast``.

Header
~~~~~~

The header is ``hdr_t`` of ``tnd_pkg``. Reserved bits are zero. A record
without a timing or carrier result (not detected or dropped) carries zero in
``timing_offset``, ``freq_offset`` and ``esn0``, and a burst dropped before
the end of its UW carries zero in ``gain``, ``notch0`` and ``notch1``.

====  =====  =============  =================================================================================
Beat  Bits   Field          Meaning
====  =====  =============  =================================================================================
0     4:0    carrier        carrier number
0     15:8   plan_idx       plan entry index in its bank
0     16     bank           plan bank of the entry
0     18:17  modulation     0 QPSK, 1 8PSK, 2 16APSK
0     21:19  code           code table index
0     23:22  uw             unique-word index
0     26:24  status         0 decoded, 1 CRC failed, 2 not detected, 3 dropped
0     31:28  cause          drop cause (table below), 0 unless dropped
0     34:32  iterations     full iterations used by the decoder (0 if not decoded)
0     35     crc_ok         CRC matched
0     36     step           gain or notch step inside the capture
0     37     spacing        a beat of this carrier was dropped for spacing during the capture
0     38     sbe            a single-bit memory error was corrected on this burst's data
0     39     dbe            a double-bit memory error was seen on this burst's data, or it was dropped with cause 6
0     40     lost           a later dropped burst of this carrier found no drop run record and has no header
0     55:44  payload_bytes  number of payload bytes that follow (0 for header-only)
0     63:56  magic          0xA5
1     31:0   slot           slot count of the superframe in which the capture opened
2     15:0   timing_offset  signed, unit 2^-12 symbol (doc/units/timing.rst)
2     31:16  freq_offset    signed, unit 2^-16 cycle per symbol, coarse part included (doc/units/carrier.rst)
2     39:32  esn0           Es/N0 estimate, signed, unit 0.25 dB (doc/units/carrier.rst)
2     47:40  gain           AGC gain at the end of the UW
3     8:0    notch0         notch 1 state at the end of the UW: bit 8 engaged, 7:6 ksel, 5:0 frequency bin
3     24:16  notch1         notch 2 state, same layout
====  =====  =============  =================================================================================

=====  ================  ===========================================================================
Cause  Name              Meaning
=====  ================  ===========================================================================
1      buffer full       no free page when the capture needed one
2      no job            no free job at the window open
3      plan overlap      the window overlaps the previous capture of the carrier
4      plan unsorted     start not above the previous entry's start of the carrier
5      plan short        plan length below what modulation and code need
6      control memory    double-bit error in a control memory, or no place for the burst's UW symbols
                         (see UW versions)
7      carrier disabled  the carrier was disabled during the capture
8      plan invalid      modulation 3, an unusable code table entry, or a length above 2,560 symbols
9      not reached       the superframe ended before the sample at the entry's start
10     no sample         the carrier took no sample in the entry's superframe, or none from one tick
                         to the next while its capture was open
11     stalled           the job waited on one of its own events past a watchdog bound (see Watchdogs)
=====  ================  ===========================================================================

Every entry of the active plan yields one header. An entry that has not
acted when its superframe ends is dropped after the tick with cause 9 when its
carrier took at least one sample in that superframe, and with cause 10 when
the carrier took none (it was disabled, or the channelizer did not serve it).
Causes 9 and 10 have no counter of their own and count in ``CNT_DROPPED``.
Cause 11 counts in ``CNT_STALLED``.

Burst format
------------

A burst is a 64-symbol unique word (UW), data symbols with a 16-symbol pilot
block after every complete group of 256 data symbols, and at least 16 guard
symbols before the next burst of the carrier. No pilot block follows a final
partial group. The number of data symbols follows from modulation and code:

* coded bits = (N - short_rows) x (N - short_cols), with N = 64 for the (64,57)
  code and 32 for the (32,26) code,
* n_data = ceil(coded bits / m) with m = 2, 3 and 4 bits a symbol for QPSK,
  8PSK and 16APSK (padding bits of the last symbol are zero),
* n_symbols = 64 + n_data + 16 x floor(n_data / 256).

A plan entry whose length is below n_symbols is a plan error. The constellations,
bit labels, pilot symbols and the channel interleaver are specified in
``doc/units/carrier.rst``, ``doc/units/demapper.rst`` and
``doc/units/assembly.rst``. The decoder's code definition is in
``doc/units/decoder.rst`` and the CRC in ``doc/units/egress.rst``.

Captures and detection
----------------------

A capture is detected when its window energy E is not zero and
256 M >= ``UW_THRESHOLD`` x E, with the correlation peak M and the energy E of
the 160 entries defined in ``doc/units/detector.rst``. A window whose entries
are all zero is therefore not detected, whatever the threshold.

The AGC base gain of a carrier is trained only by a capture whose detection
report says detected. The report sets the carrier's detection flag, and the
gain is committed at the carrier's first sample outside a capture whose AGC
stage (stage 5) comes after the report. If the carrier's next capture opens
first, the report is discarded and the base gain is kept. A capture that got
no job, or that was aborted for want of a page before its report, sends no
report and trains nothing.

A capture that finds no free job at its window open stores nothing and ends
with a dropped header of cause 2. The header carries the plan fields and slot,
and zero in every figure, flag and notch field. Its modulation, code and uw
are read from the plan entry when the header is sent, and the entry is
protected until then (see Drop headers below). A plan error or an entry not
reached that finds no free job is reported with cause 2 in place of its own
cause. A capture aborted for want of a page ends with cause 1, and its header
keeps the gain and notch states of the end of the UW and its step and spacing
flags.

Drop headers
~~~~~~~~~~~~

The buffer keeps a burst dropped for want of a job as a count behind the
carrier's newest job or drop run record (its node), and no copy of its plan
entry. A header of cause 2 therefore takes modulation, code and uw from its
plan entry when egress sends it. A node in superframe s (slot s) describes
the carrier's dropped bursts that follow it in plan order:

* segment A, the entries of superframe s that follow the node's own entry
  (count A of them),
* a run over the superframes s + first to s + last (1 <= first <= last <=
  255). Every entry of the carrier in superframes s + first to s + last - 1
  belongs to the run, as the carrier's PLAN_INDEX of the bank active in that
  superframe gives them (possibly none), and in superframe s + last the
  count B entries from plan index first B of bank B.

Egress sends these headers right after the node's own header, segment A
first, then superframe by superframe in slot order. Each header carries the
slot of its own superframe, the bank that superframe's plan came from and
plan_idx, with modulation, code and uw read from that entry of that bank. The
buffer keeps the active plan bank of each of the last 1,024 superframes, by
the low 10 bits of the slot count, for the run's whole superframes.

A burst that finds no job joins its carrier's newest node when egress has not
started the node, the node's words have no uncorrectable error, and one of
these holds:

* it is in superframe s, the node has no run, and it is the entry that
  follows the last one counted,
* it is in superframe s + last and it is the entry of bank B that follows the
  last one counted,
* it is in a later superframe than any the node counts (s + last, or s when
  the node has no run), its slot is at most 255 above s, and no burst of the
  carrier was lost since the node (its ``lost`` flag is clear). The burst's
  superframe becomes the run's last (first B = its plan index, count B = 1,
  bank B = its bank), and first becomes its distance from s as well if the
  node had no run.

Otherwise the burst needs a drop run record, which starts segment A with the
burst and becomes the carrier's newest node. A record is in use from its
first burst until egress starts sending its headers. A burst needs a record
only when:

* the carrier has no node that egress has not started (none since reset, or
  egress has caught up with it),
* its slot is 256 or more above that of the carrier's newest node,
* the newest node's ``lost`` flag is set, or the burst does not follow the
  last entry the node counts (only after a lost burst),
* the newest node's identity or trailer word has an uncorrectable error.

There are 33 records, one open record for every carrier and the one that
egress is copying. Records therefore run short only when a carrier needs a
second record while its newest node still waits, that is, after 256
superframes without egress reaching the node, after a lost burst, or when an
uncorrectable error in the node's words makes the carrier take one more.

A burst that finds no job and no free record has no header. It counts in
``CNT_LOST`` and sets ``IRQ_STATUS.LOST``, and the last header sent for the
carrier's newest node carries ``lost`` if egress had not started it.

While any cause-2 header waits, from the cycle its burst is dropped until
egress has sent it, every PLAN and PLAN_INDEX write ends with PSLVERR and has
no effect, whichever bank it addresses. Reads are answered as usual. Both
banks are refused because the headers of a run's whole superframes are read
through the plan index of whichever bank each superframe used. The refusal depends on which
bursts wait and not on the stored trailer, so a memory error in a trailer
never lets a write through while a header waits, and never keeps the tables
refused after the headers behind the damaged trailer have been sent.

A dropped header whose plan entry has an uncorrectable error when it is sent
carries ``dbe`` and zero modulation, code and uw. The cause-2 headers behind
a trailer or identity word with an uncorrectable error carry ``dbe``. Their
bank, plan index, modulation, code and uw may be wrong, and their number
follows the stored counts.

When the node's identity or trailer word has an uncorrectable error, egress
sends the run only over superframes that have begun. It cuts last to the
number of superframes since s (at most 255) and first to last, count A to
255 and count B to 256, so no entry gets two headers, and a count B of zero
sends nothing in superframe s + last. These headers carry ``dbe`` and their
number follows the cut fields.

The bank history holds 1,024 superframes. Egress reads a run superframe's
bank and plan index when it starts that superframe's headers. When it starts
them 1,024 or more superframes after that superframe, which only a switch
stall can cause, it takes the bank the history holds then, every header of
that superframe carries ``dbe``, and their number follows that bank's plan
index.

Entries not reached
~~~~~~~~~~~~~~~~~~~

The sequencer keeps the walk position of every carrier (``pos``, the next
entry, and ``more``, set while pos < count) in triplicated registers apart
from its context RAM. Every sample visit of the enabled carrier writes them
after its fetch or act. Scrub tokens, visits of a disabled carrier and sample
visits that find the carrier's context A lost leave them unchanged.

Eight cycles after each tick, when the last sample of the ended superframe has
written its walk position, the sweep starts. It takes, in carrier order, every
carrier that took no sample since the previous tick (from entry 0, cause 10)
and every other carrier with ``more`` = 1 (from pos, cause 9). For each such
carrier it drops the entries from that position to the end of the carrier's
range in the bank that was active before the tick, in plan order. Each header
carries the entry as the bank holds it, that bank, plan_idx = first + pos, the
slot count of the superframe that ended at the tick, zero symbol counts and
zero burst settings. A carrier that stays silent for several superframes
therefore gets the entries of each superframe with that superframe's slot.

From the tick until the sweep has finished with a carrier it takes, that
carrier acts on no entry of the new superframe. Its walk fetches as usual, and
an entry that becomes due meanwhile acts at the carrier's first sample visit
after the sweep has passed it, with a lateness larger by the samples it
waited. So the swept headers of a carrier follow every header of their own
superframe and come before every header of the next one.

From the tick until the sweep has ended, a PLAN or PLAN_INDEX write to the bank
that was active before the tick ends with PSLVERR and has no effect. Reads are
answered as usual. When the tick applied a switch this bank is the shadow
bank, so software must wait for the sweep before it writes the next plan. The
sweep ends within 2,048 cycles of the tick, and a tick must come no sooner
than 2,048 cycles after the previous one.

APB
---

The slave follows APB4. Register accesses complete in the first access cycle
(no wait state). Table accesses insert wait states until the owning unit
answers, at most 40 cycles. ``i_pprot`` is ignored. Register writes honour
``i_pstrb`` per byte. A table write with ``i_pstrb`` other than 0xF ends with
PSLVERR and no effect.

An access ends with PSLVERR, and has no effect, when it:

* addresses no register or table entry,
* writes a read-only register,
* reaches the table window before ``STATUS.INIT_DONE``,
* writes a shadow table (plan, plan index, code, UW, carrier configuration)
  while ``COMMIT.PENDING`` is set,
* writes a table with partial strobes,
* is not answered by the owning unit within 32 cycles,
* reads a table entry with an uncorrectable error (word 0).

Read data is zero when PSLVERR is set.

Register map
------------

Registers are 32 bits wide at byte addresses below 0x1000. Unlisted bits read
as zero and ignore writes. Registers marked *shadow* are written by software
and copied to their active copy at the next tick after a commit; reading the
address returns the shadow value, and the active copy is read at the address
plus 0x100.

=======  ================  ======  ==========  ==================================================================================================================
Address  Name              Access  Reset       Fields
=======  ================  ======  ==========  ==================================================================================================================
0x000    ID                RO      0x544E4401  block identifier and version
0x004    STATUS            RO      0           0 INIT_DONE, 1 COMMIT_PENDING, 2 BANK (active plan and carrier-configuration bank)
0x008    COMMIT            RW      0           0 PENDING: write 1 to request the switch at the next tick, cleared by hardware at that tick, write 0 has no effect
0x010    CTRL              shadow  0x00000040  0 RUN, 1 EARLY_STOP, 6:4 MAX_ITER (full iterations, 1 to 4), 8 SCRUB_ENABLE, 23:16 SCRUB_INTERVAL
0x014    DETECT            shadow  0           7:0 UW_THRESHOLD, 15:8 RING_RATIO
0x018    NOTCH             shadow  0           7:0 CONV_ENGAGE, 15:8 CONV_RELEASE, 19:16 PWR_ENGAGE, 23:20 PWR_RELEASE, 31:24 HOLD
0x01C    LOOP              shadow  0x0D3D6D37  3:0 AGC_SHIFT, 7:4 TR_KP_SHIFT, 11:8 TR_KI_SHIFT, 15:12 CR_KP_SHIFT, 19:16 CR_KI_SHIFT, 23:20 TR_KP2_SHIFT, 27:24 TR_KI2_SHIFT
0x020    ALPHA_LO          shadow  0           alpha of half-iterations 0 to 4, 6 bits each from bit 0
0x024    ALPHA_HI          shadow  0           alpha of half-iterations 5 to 7, 6 bits each from bit 0
0x028    BETA_LO           shadow  0           beta of half-iterations 0 to 4, 6 bits each from bit 0
0x02C    BETA_HI           shadow  0           beta of half-iterations 5 to 7, 6 bits each from bit 0
0x040    IRQ_STATUS        W1C     0           event bits (table below), set by hardware
0x044    IRQ_ENABLE        RW      0           one enable per IRQ_STATUS bit
0x080    CNT_DECODED       RO      0           headers with status decoded
0x084    CNT_CRC_FAIL      RO      0           headers with status CRC failed
0x088    CNT_NOT_DETECTED  RO      0           headers with status not detected
0x08C    CNT_DROPPED       RO      0           headers with status dropped
0x090    CNT_CAUSE1        RO      0           dropped headers with cause 1; causes 2 to 8 follow at 0x094 to 0x0AC (causes 9 and 10 have no counter of their own)
0x0B0    CNT_SBE           RO      0           corrected single-bit memory errors, all memories
0x0B4    CNT_DBE           RO      0           uncorrectable memory errors, all memories
0x0B8    CNT_TMR           RO      0           cycles with a voter disagreement, summed over units
0x0BC    CNT_FATAL         RO      0           fatal control-memory errors
0x0C0    CNT_SPACING       RO      0           beats dropped for spacing
0x0C4    CNT_DISABLED      RO      0           beats of disabled carriers
0x0C8    CNT_LOST          RO      0           dropped bursts without a header (no drop run record free)
0x0CC    CNT_SCRUB_PASS    RO      0           completed scrubber passes over every scrubbed memory
0x0D0    CNT_STALLED       RO      0           dropped headers with cause 11
0x0D4    CNT_STALE         RO      0           job events discarded for a generation that is not the job's
0x0D8    WDOG_PEAK_TR      RO      0           largest count of the timing watchdog
0x0DC    WDOG_PEAK_CR      RO      0           largest count of the carrier watchdog
0x0E0    WDOG_PEAK_EG      RO      0           largest count of the egress watchdog
0x0FC    CNT_CLEAR         WO      0           write 1 to bit k to clear the counter at 0x080 + 4k, reads as zero, without PSLVERR
0x110    CTRL_ACTIVE       RO      0x00000040  active copy of CTRL; 0x114 to 0x12C hold the other active copies
=======  ================  ======  ==========  ==================================================================================================================

``RING_RATIO`` is the 16APSK outer-to-inner radius ratio in Q2.6, and a value
below 64 is read as 64. A zero ``CR_KP_SHIFT`` turns the decision-directed
loop off. A zero ``CR_KI_SHIFT`` turns its integral term off, and the integral
shift in use is at least 2 ``CR_KP_SHIFT`` + 1 (no integral term when that is
above 15), so the loop is stable for every value.

``AGC_SHIFT`` resets to 7. The AGC estimate then averages over about 128
samples, so the 16 guard samples at the end of a capture lower it by about
0.5 dB and the next burst of a carrier at the same level comes out about 0.5
dB above ``agc_target`` (``doc/units/frontend.rst``, AGC). With 0 the estimate
is the power of the capture's last sample, which is a guard sample.

``TR_KP_SHIFT`` and ``TR_KI_SHIFT`` reset to 3 and 13. At an ``agc_target`` of
32 these hold QPSK, 8PSK and 16APSK bursts in lock and pull in what remains
of the start error well before the second half of a burst, where the timing
offset is averaged (doc/units/timing.rst). With ``TR_KI_SHIFT`` 11 the loop
is underdamped and the averaged offset spreads further. Zero in either field
is the largest gain, not an off setting.

``TR_KP2_SHIFT`` and ``TR_KI2_SHIFT`` take the place of ``TR_KP_SHIFT`` and
``TR_KI_SHIFT`` for the symbols of that averaging window, the last W symbols
of the burst (doc/units/timing.rst, Loop filter). They reset to the same 3
and 13, with which every result is that of a single pair.

Counters are 32 bits and saturate at 0xFFFFFFFF. The three ``WDOG_PEAK``
registers hold the largest value that the watchdog's count has taken since
reset or their clear (see Watchdogs) and are cleared through ``CNT_CLEAR``
like the counters. ``CNT_SBE``, ``CNT_DBE``,
``CNT_TMR`` and ``CNT_FATAL`` can step by more than one in a cycle when several
units report at once. When a clear and an increment meet in one cycle, the
clear wins and that increment is lost.

Control registers every event and flag it takes from another unit (the
protection events, the front-end and header events, the lost-header flag, the
scrub pass and the init-done flags) before it counts or reports it. A counter
and an IRQ_STATUS bit therefore change at the end of the cycle after the one
in which the unit reports the event, and a read in that cycle still returns
the old value. The register stage neither loses nor doubles an event. A clear meets an increment
when the unit reports the event in the cycle before the clear's access cycle. A
header is sent, for the counters and IRQ_STATUS, in the first cycle in which
its first beat is valid on the switch stream, whether the switch takes it then
or later.
``STATUS.INIT_DONE`` is set, and channelizer beats are accepted, one cycle
after the last unit has finished clearing.

===  ============  ===========================================
Bit  Name          Set when
===  ============  ===========================================
0    DROPPED       a header with status dropped is sent
1    NOT_DETECTED  a header with status not detected is sent
2    CRC_FAIL      a header with status CRC failed is sent
3    SBE           a single-bit memory error is corrected
4    DBE           an uncorrectable memory error is seen
5    TMR           a voter disagreement is seen
6    FATAL         a control memory has an uncorrectable error
7    SPACING       a beat is dropped for spacing
8    DISABLED      a beat of a disabled carrier is dropped
9    LOST          a dropped burst could not get a header
===  ============  ===========================================

``o_irq`` is high in each cycle that follows one in which a read would
return a bit set in both IRQ_STATUS and IRQ_ENABLE. When a write of one to a
status bit meets a new event for that bit, the bit stays set.

Tables
------

Tables are reached through a window at 0x4000 to 0x6FFF. The byte address of
a table word is ``0x4000 + table x 0x800 + entry x 8 + word x 4``, where word 0
holds bits 31:0 of the entry and word 1 bits 63:32.

* A write of word 1 is held in the control unit and touches no table.
* A write of word 0 writes the entry with bits 63:32 from the held word, or
  zero if none was written since the last word-0 write. The held word is then
  cleared.
* A read of word 0 reads the entry, returns bits 31:0 and keeps bits 63:32.
* A read of word 1 returns the bits kept by the last word-0 read.
* A word-0 read of an entry with an uncorrectable error ends with PSLVERR and
  keeps zero as bits 63:32, so a following word-1 read returns zero without
  an error. The read counts nothing (see Error counting).
* A word-1 write is accepted while ``COMMIT.PENDING`` is set, because it
  touches no table. A word-0 write refused with PSLVERR leaves the held word
  as it was.

=====  ==========  =======  ==============  =================================================================================================================================================
Table  Name        Entries  Owner           Entry format
=====  ==========  =======  ==============  =================================================================================================================================================
0      PLAN        256      burst detector  ``plan_entry_t``: 4:0 carrier, 28:5 start, 40:29 length (symbols), 42:41 modulation, 45:43 code, 47:46 uw
1      PLAN_INDEX  32       burst detector  ``plan_index_t`` of a carrier: 7:0 first entry, 16:8 count
2      CODE        8        control         ``code_entry_t``: 5:0 short_cols, 11:6 short_rows, 12 long_code ((64,57) when set)
3      UW          8        control         entry 2u holds symbols 0 to 31 of UW u, entry 2u+1 symbols 32 to 63; symbol m in bits 2m+1:2m (bit 0 I negative, bit 1 Q negative)
4      BIAS        128      timing          entry {ksel, bin} for bins 0 to 31: bias over the bin as a quadratic, 12:0 E, 25:13 L, 37:26 Q (2^-14 symbol), 45:38 loop gain code
5      CCFG        32       control         ``carrier_cfg_t`` of a carrier: 0 enable, 2:1 notch_enable, 6:3 notch_ksel (2 bits a notch), 10:7 mu_shift, 18:11 agc_target, 26:19 agc_init_gain
=====  ==========  =======  ==============  =================================================================================================================================================

Bits above an entry's format are ignored by the units. PLAN keeps bits 49:48
and CCFG bits 38:27 as written and returns them on reads, and the other tables
read such bits as zero.

PLAN, PLAN_INDEX, CODE, UW and CCFG are shadow tables. Software writes and
reads the shadow copy. At the tick that applies a commit the shadow and active
copies of PLAN, PLAN_INDEX and CCFG swap banks, so the new shadow holds the
configuration that was active before. CODE and UW are copied from shadow to
active at that tick. PLAN and PLAN_INDEX writes are also refused, with
PSLVERR, while the sweep reads the bank (see Entries not reached) and while a
cause-2 header waits (see Drop headers). BIAS has one copy and a write takes
effect at once. A
notch in bin 32 to 63 reads the entry of bin 63 - bin at the mirrored fraction
(``doc/units/timing.rst``, Bias table).

A plan bank lists each carrier's bursts in order of start. The index gives,
per carrier, the first entry and the number of entries of that carrier in the
bank. Entries outside every carrier's range are not used.

Shadow switching
----------------

Writing 1 to ``COMMIT.PENDING`` requests a switch. At the next tick the active
copies of the shadow registers and tables are replaced, ``STATUS.BANK`` toggles
and ``COMMIT.PENDING`` clears. The tick is registered once, so the new values
are seen from the second cycle after the tick cycle. A register read returns
the value of its access cycle (the cycle with ``o_pready`` high).

A commit whose APB access completes in the tick cycle or earlier is applied at
that tick. One that completes later waits for the next tick. The same boundary
holds for writes to shadow registers: a write that completes in the tick cycle
or earlier is part of the switch, and a write that completes later is not.

Captures in flight keep the settings they copied when their window opened,
so a switch never changes those for a burst already in progress. A burst whose
capture straddles the switch ends normally and gets its header.

After every tick the front end owes each carrier one visit, whether scrubbing
is enabled or not. A visit reads the carrier's active configuration and its
contexts like a scrub token and takes no sample. The debt starts in the second
cycle after the tick cycle, and any entry of the carrier whose configuration
is read from that cycle on settles it (a sample, a visit or a scrub token).
Visits are carried by these cycles:

* a cycle with a beat of a disabled carrier that is owed its visit, where the
  beat is dropped and counted in ``CNT_DISABLED`` as usual and the visit of
  that carrier takes its place in the pipeline,
* a cycle without a beat, which carries the visit of the lowest-numbered
  carrier that is owed one and has no entry in stages 1 to 6 of the pipeline
  and no beat or token in stage 0 (entering or not), ahead of any scrub
  token,
* a cycle whose beat is taken, which carries a side visit of the
  lowest-numbered carrier that is owed one, has no entry in stages 0 to 6
  and is not the carrier of that beat, while no other side visit is in
  progress.

A side visit settles its carrier's debt in the cycle that chooses it, unless
that is the ``i_tick`` cycle, in which it reads the configuration from before
the switch and the debt stays. A carrier whose debt is settled is chosen by
neither kind of visit before the next tick. A side visit comes before every
later entry of its carrier: a sample or visit that follows it sees the
capture ended, takes neither its cut nor a pending abort of the ended job,
and stores nothing into its pages. Its job close reaches the buffer six
cycles after the cycle that chose it, before any job request, page request,
snapshot or close of a later entry of the carrier. A job close of the
sequencer's own in that cycle follows one cycle later. Its page free goes out
from the same cycle on, in the first cycle in which the sequencer sends no
buffer write, link write or page free of its own.

A side visit goes to the sequencer only. It takes no pipeline slot, leaves
the beat as it is, and does not read or rewrite the contexts of the ingress,
AGC and notch units. It reads the carrier's ``enable`` bit as last written
into the active configuration bank (by software, the zero word written after
a double-bit error, or a scrub repair) and ANDs it with the active
``CTRL.RUN``. A word that a configuration read has found with a double-bit
error, or that the scrubber has marked, counts as lost until it is written
again, so a capture that its side visit ends gets cause 6 and ``dbe``, as at
a configuration read. A double-bit error not yet found by any read or scrub
visit does not reach a side visit, which acts on the bits as written. The
error is found and counted at the carrier's next configuration read. A side
visit reads no ingress or notch context. It reads the sequencer's contexts
without counting or repairing an error, which the carrier's next pipeline
entry counts. A capture that a side visit ends with context C lost gets
cause 6 and ``dbe`` when its carrier is disabled.

A capture whose carrier the switch disables ends at that visit with one
header of cause 7, and its pages and job are freed. A capture whose carrier
stays enabled but takes no sample from one tick to the next (the channelizer
stopped serving it) ends in the same way at the carrier's first entry after
the second tick, with one header of cause 10. That entry is a visit or a
sample. A sample that carries it is not stored in the ended capture and is
handled as a sample of a carrier without an open capture, so it can open the
window of the carrier's next plan entry or fall outside every window under the
usual rules. A sample keeps a capture open only when its carrier took a sample
since the previous tick. The sequencer is the only unit that
ends an open capture, so no page of a capture is freed while the capture can
still write it.

Visits also run while the active ``CTRL.RUN`` is clear, once the front end has
been enabled after reset. Such a visit reads every carrier as disabled, so a
switch that clears RUN ends every open capture at its carrier's visit with one
header of cause 7, and its pages and job are freed.

Every carrier has had its visit read within 264 cycles of the tick cycle, and
a capture that the visit ends closes its job and frees its pages within 274
cycles of the tick cycle. This holds at every legal input rate, including a
beat in every cycle, and while RUN is clear, when no beat is taken. A carrier
that the channelizer sends has a beat at least every 128 cycles, and its
first or second beat after the tick settles the visit, also when the carrier
is disabled. Every cycle carries a beat or no beat, so every cycle can carry
a visit of a carrier that is owed one and free of entries. A side visit
occupies its lane for five cycles, so side visits alone settle all 32
carriers within 162 cycles of the tick cycle. The next side visit waits
until the page free of a capture ended by the one before has gone out.

The settings that shape one burst's processing are copied into its job at the
window open, with the plan entry, and every unit reads the job's copy:

==================================  ============  =====================================
Setting                             Register      Read by
==================================  ============  =====================================
``TR_KP_SHIFT``, ``TR_KI_SHIFT``    LOOP          timing recovery
``TR_KP2_SHIFT``, ``TR_KI2_SHIFT``  LOOP          timing recovery
``CR_KP_SHIFT``, ``CR_KI_SHIFT``    LOOP          carrier recovery
``RING_RATIO``                      DETECT        carrier recovery, demapper
``MAX_ITER``, ``EARLY_STOP``        CTRL          decoder
``ALPHA_LO`` to ``BETA_HI``         ALPHA, BETA   decoder
CODE entry of the burst's ``code``  CODE table    assembly, decoder, egress
==================================  ============  =====================================

The job table holds the loop shifts, the ring ratio and the code entry, and
assembly holds the decoder settings and the code entry by job. The copy holds
the active values of the superframe whose plan bank the window opened from
(the header's ``bank``), so a burst keeps them however long it waits in the
buffer and across any number of switches. The sequencer checks an entry
against the code table active in the superframe of its walk, so the plan
checks (causes 5 and 8), ``n_symbols`` and the capture length agree with the
code entry that the burst carries.

Three settings are read once a burst at a later point, and the demapper's
noise scale is computed once a burst by carrier recovery from the burst's own
UW and pilots:

=============================  ===========  ==========================================================
Setting                        Copy         Read when
=============================  ===========  ==========================================================
``UW_THRESHOLD``               active       the UW correlator takes the burst's request
UW symbols of the burst's uw   active       the UW correlator takes the burst's request, and carrier
                                            recovery uses the same symbols (see UW versions)
BIAS entries of the notch      single copy  timing recovery starts the burst
=============================  ===========  ==========================================================

The sequencer issues the detection request 8 cycles after the sample that
brings capture entry 160 (``DET_ENTRIES``) enters its pipeline. An idle
correlator takes the request in the next cycle, and a busy one when it has
answered the requests ahead. A switch whose new values are seen by that cycle
applies to the burst, and one seen later does not.

Timing recovery starts a burst after its capture has closed. A BIAS write
that completes before the capture closes applies to the burst, one that
completes after the burst's header has been sent does not, and one in between
may or may not.

UW versions
~~~~~~~~~~~

Carrier recovery takes the UW and pilot reference of a burst from the symbols
that the correlator took for it, however many switches come between the take
and the end of carrier recovery. The symbols are not copied into the job.
Carrier recovery keeps a store of eight places of 64 UW symbols each. Four
places hold the active UWs, and the others hold superseded symbols that bursts
in flight still use.

When the correlator takes a request, the burst holds the place that holds
the active symbols of its uw. It keeps that place until carrier recovery
sends the burst's result, the correlator reports the burst not detected, or
the burst's job is freed, whichever comes first. A burst that ends any other
way (an abort, a lost event, a watchdog ending) therefore gives its place
back when its header is handed to egress, and a burst that carrier recovery
is still working on keeps its place until carrier recovery has finished it.
A place is free when it holds no active UW and no burst holds it, and a
place is never written while a burst holds it.

A switch that changes the symbols of a UW writes the new symbols to a free
place within three cycles of the switch, and the UW's old place stays with the
bursts that hold it. A UW whose symbols the switch leaves as they were keeps
its place, so a switch that changes no UW symbols copies nothing. Switches
that change the UWs of bursts in flight can therefore follow each other
without limit, as long as at most four sets of superseded symbols are held at
once over all UWs.

A switch that changes a UW when no place is free leaves the UW without a
place. The correlator then still correlates with the UW's active symbols, but
a burst whose request it takes while the UW has no place ends with one
dropped header of cause 6 with ``dbe`` set, no payload and zero
``timing_offset``, ``freq_offset`` and ``esn0``. The header counts in
``CNT_DROPPED`` and in the cause 6 counter (0x0A4) like any other, and no
memory error is counted. The UW gets a place as soon as one is
free, and a request taken more than four cycles after that is served
normally. A later switch that brings back the symbols of the UW's old place
gives the UW that place again. Bursts that already held a place are never
affected.

Where requests meet
-------------------

======================================================  ==================================================
Case                                                    Outcome
======================================================  ==================================================
shadow table write while a commit is pending            PSLVERR, no effect
shadow table read while a commit is pending             returns the shadow copy
PLAN or PLAN_INDEX write to the swept bank in a sweep   PSLVERR, no effect
PLAN or PLAN_INDEX write while a cause-2 header waits   PSLVERR, no effect
commit request completing in the tick cycle             applied at that tick
commit request completing after the tick cycle          applied at the next tick
shadow register write completing in the tick cycle      the written value is part of the switch
BIAS write while timing recovery reads the table        the lane sees the old or the new value, order free
switch while a detection request waits its turn         the values of the cycle the correlator takes it
switch while a burst waits for carrier recovery         the burst keeps the UW symbols the correlator took
switch changing a UW while no UW place is free          its requests taken meanwhile end dropped, cause 6
event reported in the cycle before a counter clear      clear wins, that event is not counted
IRQ_STATUS write-one-to-clear and new event in a cycle  the bit stays set
beat of a carrier within eight beats of its last beat   beat dropped, counted, burst flagged
carrier disabled by a switch during its capture         capture ended, one header with cause 7
carrier not served from one tick to the next            open capture ended at its next entry, cause 10
beat of a disabled carrier owed its visit               beat dropped and counted, the visit takes its slot
context error found, then the carrier disabled          capture ended at the switch, cause 6 and ``dbe``
======================================================  ==================================================

Limits
------

The notches are one-pole filters whose zero follows an interferer. A chirp
that sweeps the zero through a carrier's band while a burst is received is
outside what they can serve. As the zero passes a frequency, the notch turns
the phase of the signal there by up to a quarter turn either way, within
about 50 samples for ``ksel`` 0 at a sweep of 80 % of the band per 1,000
samples. The unique word, the pilots and the timing bias then see a channel
that changes within the burst, and such a burst does not decode
(``top-notch_chirp``). The requirement that it decode is not met, and the miss
is listed in ``doc/known_issues.rst``.

The Gardner detector of timing recovery takes its error from the two edges of
the signal band (+-0.25 cycle per sample). A ``ksel`` 0 notch within 0.03
cycle per sample of an edge removes much of it, and the slope of the
detector's S-curve falls to a fifth of the clean one at equal signal power.
Timing recovery starts the loop from the UW peak less the notch's peak delay,
at the tabulated bias, and raises its proportional gain by the table's gain
code, but the detector noise does not fall with the slope, and the loop
settles up to 0.035 symbol from the tabulated bias there
(``doc/units/timing.rst``, Loop filter).

With a CW interferer 30 dB above the burst at 10 dB Es/N0 and the bias table
of ``make bias-table``, the reported timing offset meets the target (mean
under 1 % of a symbol, standard error under a third of it over 104 bursts)
for these settings among those measured on the C model:

=====  =============  ============================================================
ksel   Burst length   Notch zero (cycle per sample)
=====  =============  ============================================================
0      530 symbols    0 to +-0.21, -0.22, +0.28, +-0.29 to +-0.32 and +0.40, and
                      +0.22 with the second loop pair 3 and 15
0      2,240 symbols  +-0.1, +-0.20, -0.21, -0.28, -0.27, +-0.29 and +-0.30
1      530 symbols    +-0.18 to +-0.21 and +0.23
1      2,240 symbols  -0.28
2      530 symbols    +-0.19, +-0.20 and +0.21
2      2,240 symbols  none of 0.22 to 0.28
3      530, 2,240     none of 0.22 to 0.28
=====  =============  ============================================================

The points below 0.18 and +0.40 (ksel 0, 530 symbols) and +-0.1 (2,240
symbols) are of the C model of commit a4e37b9, the others of commit
ddc28da. Every other point measured from 0.21 to 0.32 misses it, ksel 1 and
2 also beyond 0.28 on the standard error (``doc/verification.rst``, Timing-bias
sweep). Two effects remain next to the band edge (+-0.25 cycle per sample).
The Gardner detector takes its error from the band edges, and there the
slope of its S-curve falls to a fifth of the clean one while its noise
stays, so the standard error exceeds the target at 104 bursts. The notch's
LMS zero also follows the burst, which moves the detector's zero by up to
0.013 symbol from the tabulated bias (``doc/units/timing.rst``, Loop
filter). A table that includes that shift brings the means of ksel 0 at 530
symbols under the target, but not the standard error. With ksel 2 and 3 the
narrow notch leaves enough of the interferer that strobes slip and bursts
fail their CRC. The second pair of loop shifts (``LOOP``) changes these
figures by at most 0.004 symbol where no strobe slips. No code gives a
burst longer than 2,240 symbols, and a plan entry longer than its burst
trains the AGC on noise (``doc/known_issues.rst``). The target still applies, and the
misses are listed in ``doc/known_issues.rst``.

Protection
----------

Every state flip-flop is triplicated with a voter. A single upset is masked
and repaired in the next cycle and counted in ``CNT_TMR``. Every RAM carries a
SECDED code. A single-bit error is corrected and counted in ``CNT_SBE``. A
double-bit error is counted in ``CNT_DBE`` and flagged on the burst whose data
it hit (header bit ``dbe``). In the payload FIFO it sets ``o_sw_tuser[1]`` from
that beat to the end of the record. In a control memory (page links, job
table, plan, contexts, carrier configuration) it also sets ``IRQ_STATUS.FATAL``
and aborts the affected burst with a dropped header of cause 6.

Flop queues of more than four words, and request and tag queues of any
depth, carry SECDED as well. A single-bit error is corrected when the word
leaves the queue and is counted in ``CNT_SBE``. It sets no header flag. A
double-bit error is counted in ``CNT_DBE`` and has the outcome below. A
request or tag word with a double-bit error cannot be traced to its burst
with certainty, so where the unit goes on with the word as stored, the
error is also fatal.

===========================  =========================================================================  =====
Queue                        Outcome of a double-bit error                                              Fatal
===========================  =========================================================================  =====
carrier recovery symbols     the burst's header carries ``dbe``                                         no
decoder Rin store            the codeword's header carries ``dbe``                                      no
buffer symbol write data     the word is written marked, and the burst that reads it carries ``dbe``    no
buffer read request          the client gets an uncorrectable response in place of the word or link it  yes
                             asked for, and its burst carries ``dbe``
buffer symbol write address  the word is written marked to the address of its key word, and the burst   no
                             that reads it carries ``dbe``
buffer symbol write key      the word is written as stored, no header flag                              no
buffer link write            the link is written with an uncorrectable code, so the burst that reads    yes
                             it is dropped with cause 6 (see Burst buffer errors)
buffer free                  the free is dropped, and its pages are reclaimed when the buffer is idle   yes
job table event              the job of the entry's key word is dropped with one header of cause 6 and  yes
                             ``dbe``
job table event key word     the event is applied as stored                                             no
UW correlator request word   no buffer read, and the burst of the tag word's job ends with one dropped   yes
                             header of cause 6 and ``dbe``
UW correlator request tag    the request is served from its request word, no header flag                no
UW correlator spill request  the not-detected answer goes to the job of the other copy and carries       no
                             ``dbe``
===========================  =========================================================================  =====

A fatal error is also counted in ``CNT_FATAL`` and sets ``IRQ_STATUS.FATAL``.

Carrier recovery keeps its read tags, the entry range of every returned word
and the ``first`` and ``last`` flags of its symbols in triplicated queues. An
upset there is masked and repaired like one in any state flip-flop and counts
once in ``CNT_TMR``. Its symbol queue holds only I, Q and the noise scale,
because job, modulation, code and ring ratio are taken from the burst in
progress. A double-bit error in a queue of carrier recovery therefore never
stalls it and never frees a page it does not own. Its read requests wait in
the buffer's read request queue (table above). A word request with a
double-bit error is answered with an uncorrectable word, and the burst is
decoded with ``dbe`` set. A link request with a double-bit error is answered
as a broken link, and the burst ends with exactly one dropped header of cause
6 with ``dbe`` set, as for a page link error below. Either request error
counts once in ``CNT_DBE`` and once in ``CNT_FATAL``.

Timing recovery keeps its read tags (lane, link flag and word slot) and the
lane and address of every queued symbol word in triplicated queues. An upset
there is masked and repaired like one in any state flip-flop and counts once
in ``CNT_TMR``, and so are two bits flipped in one copy of a word. A response
therefore always reaches the lane that asked for it, and a symbol word always
goes to its own lane's page. The symbols of the queue have no code (four
words). Sample
words and links come back from the buffer with their own ``sbe`` and
``dbe``, and a link read with ``dbe`` ends the burst as described below.

Codeword assembly keeps ``first``, ``last``, job, code and ``n_bits`` of its
two queued LLR beats in a triplicated queue beside the LLRs, which have no
code. The decoder and egress have no request or tag queue. The decoder's Rin
store holds LLR sums only (table above), and egress queues payload data only,
in the payload FIFO and its four-beat read-ahead.

The UW correlator keeps the job and carrier of every waiting request twice,
in the request word and in a tag word with a code of its own, and a spilled
request is held as two such tag words. A double-bit error in one word leaves
the other, so the correlator never reads pages and never answers a job from
a broken word. A request word with a double-bit error is answered in its
turn, without buffer reads, with detected = 0 and ``lost`` = 1 to the job and
carrier of its tag word.
The burst then ends with exactly one dropped header of cause 6 with ``dbe``
set, its sample chain is freed as for a burst not detected, and the error
counts once in ``CNT_DBE`` and ``CNT_FATAL``. A double-bit error in the tag
word alone counts once in ``CNT_DBE``, and the burst goes on normally. A
request that finds 32 requests waiting goes to the 4-entry spill queue. A
spilled request is answered as not detected, without buffer reads, in the
first cycle in which the correlator sends no other result, and a spilled
request with a double-bit error in one copy is answered from the other with
``dbe`` set. The correlator does not stall on any of these errors, also while
the request queue holds 32 requests. Double-bit errors in both words of one
request leave no job to answer (see Fatal errors).

The queues of timing recovery, the buffer and the correlator recover by
themselves.
A double-bit error in a page link read by timing recovery ends the sample
chain at that page. The burst is aborted with one dropped header of cause 6
and its symbol pages are freed. The pages behind the broken link cannot be
found and are reclaimed when the buffer is next idle (see Burst buffer
errors). A double-bit error in a link read by
carrier recovery also aborts the burst with one dropped header of cause 6 and
``dbe`` set, although the burst has already been handed on to decoding.
Egress then reads the decoded codeword and discards it, so the header has no
payload, and it carries zero in ``timing_offset``, ``freq_offset`` and
``esn0``. Carrier recovery reads no further link of that burst, so the error
counts once in ``CNT_DBE`` and ``CNT_FATAL``. The burst's symbol pages that
carrier recovery has not yet released are reclaimed when the buffer is next
idle. Other
bursts are not affected. The drop travels with carrier recovery's result, and
egress reads the record of a burst handed to carrier recovery only after that
result, so no header of the burst can leave without the drop. A link response
to timing or carrier recovery that carries ``dbe`` because its queued read
request had a double-bit error ends the burst in the same way, but the error
is fatal as well.

A double-bit error in a plan entry is found when the pipeline fetches the
entry. Its start cannot be trusted, so the entry is dropped at the carrier's
next sample with one header of cause 6 and ``dbe``, whatever its start, and
the carrier's next entry is checked for order against the start of the entry
before the broken one. The header's plan fields are those read.

A double-bit error in an active carrier configuration word is found when the
front end reads the word for a beat or a token of that carrier. The beat is
dropped and the carrier's open capture is closed as if the carrier were
disabled, with one dropped header of cause 6 and ``dbe`` set. The word is
then rewritten as a zero word, so the carrier reads as disabled, its later
beats count in ``CNT_DISABLED`` and the error counts once in ``CNT_DBE`` and
``CNT_FATAL``. A word that a scrub visit has marked has the same
outcome, and its error counted at the visit. Software restores the carrier by writing its configuration to
the shadow bank and committing.

The rewrite is written in the second cycle after the front-end read that
found the error. A table write or a scrub write-back in that cycle holds the
table's write port, and the rewrite then waits for the next cycle without
one. A bank switch in any cycle from that read to the rewrite (a window of
three cycles when nothing else holds the port) does not cancel the rewrite.
The zero word goes to the bank that held the broken word, which may by then
be the shadow bank, and the error counts once. A software write of the same
word before the rewrite cancels it, because the new word replaces the broken
one.

A double-bit error in a front-end carrier context (the ingress context, the
notch context and contexts A and C of the sequencer) is found when a beat or
token of the carrier reads it. The context restarts from its reset row, and the error
counts once in ``CNT_DBE`` and ``CNT_FATAL``. The carrier's next sample closes
its open capture with one dropped header of cause 6 and ``dbe`` set, and the
capture's pages and job are freed. If that sample would open a capture
instead, its plan entry is dropped with cause 6 and ``dbe``. When the carrier
is disabled after the error was found and before its next sample, the capture
is closed at the switch with that same header, cause 6 and ``dbe`` rather than
cause 7, because the error ended the capture first, and no abort is left
waiting for the carrier's samples after it is enabled again. A lost context A
stops the carrier's plan walk until the next tick. The walk position is kept
apart from context A, so its entries left in that superframe are dropped by
the sweep after the tick with cause 9.

Context C holds whether the capture has a job, whether it has stopped
storing, whether its detection request has gone out and whether it is open,
once more under a code of its own, and a third time in triplicated
flip-flops. A capture whose context C is lost is therefore closed with
exactly the job and pages it owns, which are freed at once, and a detection
result still due for it is dropped. A double-bit error in that second code
alone counts once in ``CNT_DBE``, is not fatal and changes nothing else.
When both codes of one row have a double-bit error, the bits are taken from
the triplicated copy and the capture is closed in the same way, with one
header of cause 6 and ``dbe``. The row and its second code then count once
each in ``CNT_DBE``, and the row once in ``CNT_FATAL``.

A single-bit error corrected in the staging word of a carrier whose capture is
open sets ``sbe`` in that burst's header, and a double-bit error sets ``dbe``.
A corrected error in a context, or in a staging word read while no capture is
open, sets no header flag. Each error found in a staging word counts once in
``CNT_SBE`` or ``CNT_DBE``, also when a scrub token finds it and a sample of
the carrier follows the token within eight cycles. The flag reaches the
burst's header in that case too, and a word with a double-bit error is stored
only with ``dbe`` set.

A double-bit error in a job-table row drops the burst with one header of
cause 6 and ``dbe`` set, also when the burst is already being decoded. Egress
then reads the decoded codeword and discards it, so the header has no
payload. The error also hides the page chain that the row holds. Where an
event brings the chain's head and tail, the chain is still freed: a
capture's close frees the sample chain, and timing recovery's result frees
the symbol chain. An error found in between, by a detection result that
comes after the close or by the dispatch read of timing or carrier recovery,
leaves the chain unknown, and its pages are reclaimed when the buffer is next
idle.

Burst buffer errors
~~~~~~~~~~~~~~~~~~~

Pages that no owner can give back (the chain behind a broken link, the chain
of a row or event lost to a double-bit error, a discarded prefetch entry or
a dropped free) are reclaimed without a reset. The buffer sets a reclaim
request at every fatal error of its own. It acts on the request once it has
been idle for 64 cycles, which means that no job is in use, no job is in
timing recovery, and its link write, free and event queues are empty. Every
page is then either free or lost. The buffer starts a new free list and
walks the pages from 0 to 1,279, appending every page that is not in the
prefetch FIFO to the list as a one-page free. The walk takes one link RAM
cycle a page and yields to link writes, frees and the link reads of timing
and carrier recovery, so it ends 1,280 cycles after it starts plus one cycle
for each of those served meanwhile. After the error and a drain, all 1,280 pages are free again.

Traffic may resume during the walk. Pages are granted from the prefetch FIFO
as usual, and pages freed meanwhile are appended to the new list. The
prefetch FIFO is not refilled until the walk ends, so traffic that takes
more than the 64 prefetched pages within those 2.7 us is refused pages.
An error found during the walk sets the request again, and another walk
follows at the next idle time. The walk relies on the client rule that every
page of a job is freed before egress accepts the job's header.

An entry of a link write queue holds its page in two more words, and an
entry of a job table event queue holds its job (and carrier, for a detection
result) in one more word. Each of these key words has a code of its own, so a
double-bit error in the entry leaves the key readable. A link write whose
next page is lost writes its link with an uncorrectable code, so the chain's
reader sees a broken link. An event whose data are lost is applied to the job
of its key as a control memory error. The job is then skipped by dispatch and
ends with exactly one dropped header of cause 6 and ``dbe`` = 1, and the error
counts once in ``CNT_DBE`` and ``CNT_FATAL``. The event's other effects are
as follows.

==================  =======================================================================
Lost event          Effect on the job
==================  =======================================================================
snapshot            the sample chain is freed once the job is closed and has its detection
                    result
close               the job is closed, and its sample chain is reclaimed
detection result    applied as detected = 0 when the job has no result yet and the carrier
                    of the key is the job's (any carrier if the job already has a control
                    memory error), so the sample chain is freed if the buffer holds it. A
                    result of another carrier is ignored as usual.
timing result       the symbol chain is reclaimed, and carrier recovery never gets the job
carrier result      the job is complete, and egress discards its codeword, so the header
                    has no payload and zero ``timing_offset``, ``freq_offset`` and ``esn0``
==================  =======================================================================

A double-bit error in a key word alone counts once in ``CNT_DBE``, and the
entry is applied as stored. Neither dispatch nor egress waits for an event
that was lost. A job whose close was normal (not aborted, no cause) leaves
egress only after its detection result, so a job dropped for an error before
that result is never freed while the result is on its way. An entry with
double-bit errors in the entry and in every key word is discarded (see Fatal
errors).

An entry of the symbol write queue holds its word address in one more key
word with a code of its own. A symbol word whose queued data or address has a
double-bit error is still written, to the address of the entry or, when that
is lost, of the key word, and it is written marked: check bits 8, 9 and 10
(the overall parity bit) are inverted. A read of a marked word finds odd
parity and syndrome 768. The Hamming positions in use are 1 to 522, so a
written word with a single-bit error gives odd parity and a syndrome of at
most 522, and one with a double-bit error gives even parity. No written word
with one or two bit errors therefore reads as marked. A marked word hit by a
further bit error reads as an ordinary double-bit error and counts at that
read.

The reader takes a marked word as uncorrectable with the data bits as stored
and flags its burst with ``dbe``. The burst is decoded as usual, from the
right data when only the address was lost. The error counts once in
``CNT_DBE``, when the write leaves the queue, and is not fatal. Neither the
reader nor the scrubber counts the mark again, and the scrubber does not
rewrite a marked word. A double-bit error in the key word alone counts once in
``CNT_DBE`` and the word is written as stored. When the address and its key
word are both lost, the write is dropped, each word counts once in
``CNT_DBE`` and the error counts once in ``CNT_FATAL`` (see Fatal errors).
The word's burst is then decoded from the page's earlier contents. The
queue does not hold the job of a word, so the buffer sets ``dbe`` on every
job that timing recovery holds when the write is dropped, that is every job
taken by timing recovery whose timing result the buffer has not yet
applied. A timing result waits until the symbol write queue is empty, so
the job of the dropped word is among them. Up to four bursts (one a lane)
can carry ``dbe`` for one dropped write.

Every fatal error of the buffer is listed with the others under Fatal errors.

Watchdogs
~~~~~~~~~

A job whose own event never arrives (a snapshot, close or result discarded
with its key word, or a detection request lost in both of its words) would
hold a cursor of the burst buffer, and with it every later header of the
block. The buffer therefore keeps one watchdog on each of its three consumer
cursors: the timing cursor, the carrier cursor and the egress head
(``doc/units/buffer.rst``, Dispatch). A watchdog counts only while its cursor
waits on an event of the job it stands on. Cursors reach a job only after its
close has reached the order queue, so no watchdog counts while the sequencer
still owns the capture. Waits for other jobs, for a unit busy with an earlier
job, for a free page or for the switch are not counted, so a backlog of any
length reaches no bound.

========  ====================================================================  =============  ==========
Cursor    Counts in a cycle in which                                            Worst case     Bound
========  ====================================================================  =============  ==========
timing    the timing cursor is on a job that is not skipped and lacks its       3,700 cycles   16,384
          close or its detection result
carrier   the carrier cursor is on a job that is not skipped, that timing       21,000 cycles  65,536
          recovery has taken and whose timing result is missing. The count
          holds, neither counting nor restarting, in a cycle in which a page
          request of timing recovery is refused.
egress    the queue head is a job that both cursors have passed, egress is      3,700 cycles   16,384
          idle (ready for a descriptor and holding no codeword), and the job
          lacks its close or the detection result of its normal close
egress    as above, and the job lacks the carrier result of its dispatch to     10,200 cycles  65,536
          carrier recovery
========  ====================================================================  =============  ==========

The count restarts from 0 whenever its condition is false. The job is ended
in the cycle after the count reaches the bound minus one with the condition
still true, that is after the bound's number of counted cycles.

The worst cases are those of one event of one job:

* Timing: the close is merged behind at most 31 closes, 32 snapshots and 12
  results at three cycles each, within 400 cycles. The detection request
  goes out before the close, at the capture's 160th entry, and waits behind
  at most 32 others in the correlator, which serves one every 99 cycles, so
  the result is merged within 33 x 99 + 400 = 3,667 cycles of the close. The
  bound leaves a factor of four for correlator reads that wait for the
  buffer port.
* Carrier: a lane issues a symbol in every fourth pipeline cycle, so a job
  of at most 2,560 symbols takes 10,240 pipeline cycles and 6 to start. The
  pipeline stalls for sample words and symbol writes, which the buffer port
  serves at least once in five cycles and which hold 16 symbols of a lane
  and 32 symbols, so stalls at most double the time. The result then waits
  for the timing side's write queues and the engine, within 400 cycles.
  Refused page requests are left out because pages come back only as jobs
  leave through egress.
* Egress: the count runs only while egress is idle, so the decoder holds no
  codeword of an earlier job. A close or detection result comes within the
  timing figure above, and the egress watchdog takes the timing bound for
  them. Carrier recovery takes at most 2,620 slots for a burst of 2,560
  symbols and waits at most for one decode (2,200 cycles) for room towards
  the demapper. Reads and the demapper at most double the slots, which
  gives 2 x 2,620 + 2 x 2,200 + 400 = 10,040 cycles for the carrier
  result. The count of the egress watchdog is one count for both waits.

At the bound the job is ended as a job with a lost event is. Both cursors
skip it, it counts as closed and detected, and a job that carrier recovery
had counts as complete. Its header leaves at its place in the order queue,
with status dropped, cause 11, ``sbe`` and ``dbe`` as collected so far, zero
``timing_offset``, ``freq_offset`` and ``esn0``, and ``payload`` = 1 when
carrier recovery had the job (egress then reads its codeword and discards
it). A job that also has a control memory error gets cause 6 and ``dbe``
instead. The job row and the sample chain that the buffer holds for the job
are freed only when egress takes that header, so the job number is not
granted again while its node is still queued. Pages that no owner can name
(the chain of a lost close or timing result) are returned by the reclaim
walk, which every ending requests.

The ending counts no error. The loss behind it counted in ``CNT_DBE`` and
``CNT_FATAL`` when its entry was discarded, and the header counts in
``CNT_DROPPED`` and ``CNT_STALLED``. ``WDOG_PEAK_TR``, ``WDOG_PEAK_CR`` and
``WDOG_PEAK_EG`` hold the largest count each watchdog has taken (0 to the
bound minus one). Normal traffic, the throughput case and switch stalls of
any length included, must keep each below its bound.

Each job has a generation bit, 0 after reset. It is inverted when egress
takes the header of a job that a watchdog ended, and every other use of the
job keeps it. The grant gives the bit with the job, and every event of the
job carries it back: the sequencer sends it with the snapshot, the close and
the detection request, the correlator returns it with the detection result,
and timing and carrier recovery return the bit of the dispatched job with
their results. The buffer merges an event only when its bit equals the
job's and no watchdog has ended the job. An event with the other bit belongs
to a use that a watchdog ended, and an event that arrives between the ending
and the release of its job comes too late as well. Such an event is
discarded without any effect and counts once in ``CNT_STALE`` when the
engine takes it from its queue, and it is not a memory error. Pages it names
are left to the reclaim walk. An event whose entry had a double-bit error
takes its bit from the entry's key word.

Every page's link is written with the poison page (2,047, with a valid code)
as the page leaves the free list for the prefetch FIFO, before its owner can
link it. Its owner overwrites the link when it links the next page of its
chain, and the last page of a chain keeps the poison, which no reader
follows. A link write lost with both of its key words therefore leaves the
poison, and the chain's reader sees a broken link and drops the burst with
cause 6 (Burst buffer errors), where it would otherwise follow the page's
old free-list successor into another burst. The loss counted at its discard,
so the read counts nothing more.

The link RAM does one operation a cycle. A page costs at most four of them
from one grant to the next: the refill read and the poison write when it
leaves the free list, its owner's link write and one read of that link,
plus a share of one free per chain. At the block's peak rates, one capture
entry a cycle (a page every 64 cycles) and 240 Msym/s of symbols (a page
every 128 cycles), that is under 0.07 operations a cycle, beside the
scrubber's one operation a visit. The poison write ranks above queued link
writes, so it lands before the owner's link write, and a refill issues no
read while a poison write waits, so the refill still delivers one page
every second cycle at most and initialization takes as long as before.

The decoder settings memory of codeword assembly holds the decoder settings
and code entry that a job copied at its window open (see Shadow switching).
It is a control memory of the job. A row is read when the job's codeword
starts filling and again when the codeword is handed to the decoder, and its
errors are counted at the hand-over. A single-bit error is corrected at every
read and sets no header flag. A double-bit error at either read leaves the
code geometry and the decoder settings unknown, so the codeword is not decoded
with the settings as read. When the first read finds it, assembly writes no
tile of the burst and drops its beats. In both cases the half is handed over
with ``dbe`` set and the fixed settings below in place of the row, the
decoder decodes it with those settings and marks its result, and egress reads
the codeword with the job's geometry and discards it. The burst ends with one
dropped header of cause 6 with ``dbe`` set and no payload, whose
``iterations``, ``timing_offset``, ``freq_offset`` and ``esn0`` are zero. The
error counts once in ``CNT_DBE`` and ``CNT_FATAL`` and sets
``IRQ_STATUS.FATAL``. The fixed settings are the (32,26) code without
shortening, ``max_iter`` 1, ``early_stop`` 0 and every alpha and beta 0.

Fatal errors
~~~~~~~~~~~~

Every error that counts in ``CNT_FATAL`` is listed below with its outcome
and whether the block recovers by itself. Each counts once in ``CNT_FATAL``
and sets ``IRQ_STATUS.FATAL``. Where software must act, it resets the block
(``i_rst_n``) at a time of its choice, or rewrites the broken table word, as
the table says. An error found by the scrubber has the outcome of the reader
that later meets the word. The visit counts it and marks the word, which
changes nothing else.

==========================================  =====================================================  ========================
Error                                       Outcome                                                Recovery
==========================================  =====================================================  ========================
ingress or notch context                    context restarts from its reset row, open capture      by itself
                                            closed with one header of cause 6 and ``dbe``
sequencer context A                         as above, and the carrier's walk stops until the next  by itself
                                            tick, whose sweep drops its entries left (cause 9)
sequencer context C                         row restarts from its reset row, open capture closed   by itself
                                            with one header of cause 6 and ``dbe``, its pages and
                                            job freed
sequencer context C, both codes of one row  as above, with the ownership bits taken from their     by itself
                                            triplicated copy
plan entry (pipeline, sweep or scrub read)  entry dropped with one header of cause 6 and ``dbe``   by itself, and software
                                            when the pipeline or the sweep reads it                rewrites the entry
                                                                                                   with its next plan
carrier configuration (front-end read)      carrier disabled, its open capture closed with one     software writes the
                                            header of cause 6 and ``dbe``, word rewritten as zero  carrier's configuration
                                                                                                   and commits
carrier configuration (scrub read)          counted and marked, the carrier is disabled as above   as above
                                            when the front end reads the word
UW correlator request word                  the job gets detected = 0 and ``lost``, one header of  by itself
                                            cause 6 and ``dbe``
UW correlator request and tag word, or      no result for the job, which the timing or egress      by itself
both spill copies                           watchdog ends with one header of cause 11
page link read by timing or carrier         burst dropped with cause 6, chain behind the link      by itself
recovery                                    reclaimed
page link read by a refill                  rest of the free list reclaimed, pages may be          by itself
                                            refused until the buffer is idle
prefetch FIFO head                          page discarded and reclaimed                           by itself
page link found by the scrubber             counted and written as the poison page, which its      by itself
                                            reader meets as a broken link
job table row                               burst dropped with cause 6, chain freed or reclaimed   by itself
job table event                             burst dropped with cause 6, chain freed or reclaimed   by itself
job table event and its key word            entry discarded, the job is ended by the watchdog of   by itself
                                            the cursor that waits on it, one header of cause 11,
                                            pages reclaimed
link write queue                            burst dropped with cause 6 when its chain is read      by itself
link write queue and both key words         link left as the poison page written at the refill,    by itself
                                            burst dropped with cause 6 when its chain is read
free queue                                  pages reclaimed                                        by itself
buffer read request                         burst flagged (word) or dropped with cause 6 (link)    by itself
buffer symbol write address and key word    symbol word not written, every burst that timing       by itself
                                            recovery holds at that time is decoded with ``dbe``
free-job FIFO head                          one job lost, 127 jobs remain                          software resets the
                                                                                                   block when convenient
order queue link                            the jobs behind the link never leave the queue, and    software resets the
                                            later bursts are dropped with cause 2 or lose their    block
                                            header (``CNT_LOST``)
drop run trailer word                       its cause-2 headers carry ``dbe``, their number may    by itself
                                            be wrong, PLAN refusals are unaffected
decoder settings memory                     codeword decoded with fixed settings, one header of    by itself
                                            cause 6 and ``dbe`` without payload
==========================================  =====================================================  ========================

No other error stops a unit. After a free-job FIFO or order queue error the
count of jobs in use never returns to zero, so the buffer no longer reclaims
pages either. Double-bit errors in two words that hold the same key leave the
buffer and the correlator going by themselves, through the watchdogs and the
poison link (Watchdogs).

Error counting
~~~~~~~~~~~~~~

The table below gives, for every memory and queue, the reads and events at
which an error counts. Each counts once in ``CNT_SBE`` or ``CNT_DBE``, and once
in ``CNT_FATAL`` where the tables above call the error fatal. Every other read
of the same bad word gives the error's outcome (corrected data, a header flag,
a drop) and counts nothing. Most memories have exactly one counting event for
an error. Where several counting events can meet the same error (a BIAS
table word, a buffer word read while another write-back is held, a plan
entry fetched and then visited by the scrubber), each of them counts, and
``doc/known_issues.rst`` lists these cases.

A unit that reads a word it cannot repair, and that must keep the error from
counting again, writes the word back marked. A marked word holds its data as
stored with these check bits inverted: every Hamming check bit, and the
overall parity bit when the number of Hamming check bits is even. It reads with
odd parity and an all-ones syndrome, which lies above every Hamming position
in use, so no written word with one or two bit errors reads as marked. A
marked word reads as a double-bit error, with that error's outcome, and counts
nothing. A marked word hit by a further bit error reads as an ordinary
double-bit error and counts at that read. Buffer symbol words use their own
mark (check bits 8, 9 and 10, see Burst buffer errors), and a page link is
written as the poison page (page 2,047) instead, because an 11-bit link has no
free syndrome.

=====================================  ====================================================================
Memory or queue                        Counting event
=====================================  ====================================================================
ingress and notch contexts,            every read by a beat or a token. The read writes the context back,
sequencer context A                    corrected or as the reset row, so the next read finds no error.
sequencer context C                    every read, the row and its second code each as a word of its own
staging word                           every read, except a read that comes before the write-back of an
                                       earlier visit of the carrier that found the error
plan entries                           the pipeline's fetch, and its act only when the fetch found no error
                                       of the same kind. The sweep's first read for a carrier does not count
                                       when the carrier's last sample before the tick fetched that entry with
                                       an error. A marked entry and a table bus read count nothing.
carrier configuration                  the first front-end read that finds the error, which writes the word
                                       back corrected or as the zero word (see Protection). Reads before the
                                       write-back lands do not count. One write-back is held at a time, and a
                                       word found while another is held counts at the later read that takes
                                       its write-back. A marked word and a table bus read count nothing.
buffer data and check words            the first read by the correlator, timing recovery or carrier recovery
                                       that finds the error. The port then writes the word back in the
                                       scrubber's slot, corrected or marked, and reads before the write-back
                                       lands do not count. One write-back is held at a time, and a read that
                                       finds an error in another word meanwhile counts it and leaves the word
                                       as it is, so a later read counts it again. A capture or symbol write of
                                       the word cancels the write-back. A marked symbol word counted when its
                                       write left the queue.
page links                             every read by a refill, timing recovery and carrier recovery. A link
                                       that reads as the poison page counts nothing.
job table rows                         the read that finds the error, which writes the row back (corrected,
                                       or with a new code over the broken data), except the egress read,
                                       the last of the job. A marked row counts nothing.
free-job and prefetch FIFOs            when the head is granted or discarded
order queue links                      when egress takes the node, although the timing and carrier cursors
                                       read the same link before
burst identities of the order queue    when egress releases the job
drop run trailer words                 when egress starts the job or record, or at a join read when it finds
                                       a single-bit error, because the join writes the word back corrected.
                                       Other join reads count nothing. The plan entry read for a cause-2
                                       header counts nothing.
buffer read request, symbol write,     when the entry leaves its queue, or is discarded at the head. The
link write, free and event queues      entry and each key word count as words of their own.
UW correlator request, tag and spill   when the request leaves its queue, each word on its own
words
BIAS table                             every read: the lookups of a job start, a table bus read and a visit
                                       of the table's own walk, which writes a single-bit error back
carrier recovery symbol queue          when the symbol leaves
LLR memory                             the decoder's reads of the codeword's first pass, one read a tile
decoder settings memory                once at the hand-over, for both reads of the row
extrinsic and hard-decision RAM        when the line that read the word writes its results, or when egress
                                       reads the word. A line dropped by an early stop counts nothing.
decoder Rin store                      when the output stage reads the group
payload FIFO                           when the beat is read
=====================================  ====================================================================

Upsets in the triplicated queues of carrier recovery, timing recovery and
codeword assembly count once in ``CNT_TMR``, like any voted register.

A table bus read (APB) of a plan entry or a carrier configuration word counts
nothing and repairs nothing. A double-bit error or a mark ends the read with
PSLVERR (see Tables), and the error counts at the next counting read or scrub
visit of the word.

A scrub visit counts an error only when it writes the word back:

* A single-bit error is written back corrected and counts in ``CNT_SBE``.
* A double-bit error in a control memory (page links, carrier configuration,
  job table, plan banks) is written back marked, or as the poison page for a
  link, and counts in ``CNT_DBE`` and ``CNT_FATAL``. Its reader later gets
  the error's outcome without a count.
* A double-bit error in a data memory (buffer words, extrinsic and
  hard-decision RAM, payload FIFO, LLR memory) is left as it is and counts
  nothing at the visit. It counts at its reader's counting read.
* A marked word or a poison link counts nothing and is not written.

A visit that gives up or whose write-back is cancelled counts nothing, and the
word keeps its error for the next read or visit. The buffer words and the
page links are the exceptions: their visits count at the scrub read, because
their write-back is never given up (a link's follows in the next cycle, and a
data word's is dropped only when a functional write has replaced the word).
A visit of an active carrier configuration word that takes a front-end read's
result (see Scrubber) counts nothing, because that read has counted. A
counting read of the word between a visit's read and its write-back counts
the error as well, because the read cannot know of the visit.

Errors found in the same cycle all count, also when one unit finds several.
Every unit reports at most one single-bit, one double-bit and one fatal error
a cycle, and the control unit adds the reports of all units in the cycle. A
unit with several sources that can find errors in one cycle holds the surplus
in a pending count and reports it one a cycle, so an event can reach the
counter some cycles after the read that found it. The pending counts hold at
most 255 of a kind (the burst buffer, the burst detector for its sequencer,
plan store and correlator together, and the decoder) and 15 in the UW
correlator. The control unit reports a front-end read of the carrier
configuration and its own scrub visit in the same cycle.

Scrubber
~~~~~~~~

The scrubber in the control unit visits one memory word at a time, in a fixed
order of memories and from address 0 up in each, and asks the memory's owner
to check it. The owner reads the word through its own port and writes it back
corrected after a single-bit error, or marked after a double-bit error in a
control memory. What a visit counts is given under Error counting. A
double-bit error is never repaired, and the burst that later reads the word
gets the outcome of the tables above. ``CNT_SCRUB_PASS`` steps when the last
word of the last memory has been visited.

Scrubbing runs while ``CTRL.SCRUB_ENABLE`` is set and initialization is done.
After a visit ends the next one starts ``SCRUB_INTERVAL + 2`` cycles later. A
visit also waits for its owner's port, which serves functional accesses
first. Clearing ``SCRUB_ENABLE`` stops the walk after the visit in progress,
and setting it again continues from the next word.

=====================  =====  =======================================  =================================================================
Memory                 Words  Cycles a visit (idle port)               Functional write between scrub read and write-back
=====================  =====  =======================================  =================================================================
buffer data and check  2,560  ``SCRUB_INTERVAL`` + 6                   a capture or symbol write to the word cancels the write-back
page links             1,280  ``SCRUB_INTERVAL`` + 3                   a link write or splice of the link cancels the write-back
carrier configuration  64     ``SCRUB_INTERVAL`` + 4                   any table write or bank switch cancels the write-back
job table              128    ``SCRUB_INTERVAL`` + 4                   a job grant or event write of the row cancels the write-back
plan banks             512    ``SCRUB_INTERVAL`` + 4                   a PLAN table write of the entry cancels the write-back
extrinsic and hard     256    ``SCRUB_INTERVAL`` + 3                   a decoder tile write of the word cancels the write-back
payload FIFO           128    ``SCRUB_INTERVAL`` + 3, + 2 if skipped   an egress beat write of the word cancels the write-back
LLR ping-pong memory   512    ``SCRUB_INTERVAL`` + 3                   a tile write of the word cancels the write-back
=====================  =====  =======================================  =================================================================

Memories are visited in the order of the table. Carrier configuration words 0
to 31 are bank 0 and words 32 to 63 bank 1, and plan words 0 to 255 are bank 0
and words 256 to 511 bank 1, whether active or shadow. LLR words 0 to 255 are
half 0 and words 256 to 511 half 1, at the tile address, whether filling,
decoding or free. The front end reads the
active configuration bank in most cycles, so a visit of an active-bank word
also ends on a front-end read of that word. It then takes that read's result,
which the front end has already counted, and a visit waits at most until the
scrub tokens reach the carrier. A cancelled write-back leaves the word to the
next pass.

A pass takes 24,576 cycles at ``SCRUB_INTERVAL`` = 0 with the payload FIFO
empty and at most 1,411,904 cycles (2.94 ms at 480 MHz) at 255, the slowest
rate, plus the cycles that visits wait for their ports (``make
top-scrub_cancel`` checks the first figure to within 8 cycles). Under load the
pipeline reads the active plan bank in most cycles, and the decoder passes
read the extrinsic RAM and the LLR half they decode. A visit of one of those
words that has not found its port free within 64 cycles, for its read or for
its write-back, therefore ends without a count, and the word waits for the
next pass. An LLR write-back also waits for a cycle without a tile write to
either half.

Never-written words raise no error:

* Every buffer word is written with a zero codeword after reset.
* The job table and both plan banks are written with zero codewords during
  initialization.
* The extrinsic and hard-decision RAM is written with zero codewords in the
  256 cycles after reset, and the decoder takes its first codeword after that.
* Both halves of the LLR memory are written with zero codewords in the 256
  cycles after reset, and assembly starts its first codeword after that.
* The payload FIFO checks only the words that hold a beat written and not yet
  read (from the read pointer up to the write pointer). A visit of any other
  word ends without a read, so those words are neither checked nor repaired.

The carrier contexts of the front end (ingress, notch and sequencer contexts
and the staging word) are scrubbed by scrub tokens, which the front end
launches in carrier order while ``CTRL.SCRUB_ENABLE`` is set, one after every
``SCRUB_INTERVAL + 1`` cycles without a beat. A token reads the carrier's
contexts and writes them back with the same rules as a beat, so a round of 32
tokens takes 32 x (``SCRUB_INTERVAL`` + 1) cycles without beats, 8,192 at
the slowest rate. A token whose carrier has an entry in the pipeline is not
sent, and the carrier waits for the next round. Tokens are not part of a
pass, because under a beat in every cycle no token is sent and a pass that
waited for them would not end. The BIAS table is scrubbed by its own walk in
timing recovery and is not part of a pass either. The decoder settings memory of codeword assembly
is not scrubbed.

Verification

The block is verified at the top level by one SystemVerilog testbench under
Verilator, built from ``dv/tb/tb.f`` with top module ``tb_top``. The
testbench drives every port of ``tnd_top`` through bus-functional models and
checks the switch stream with a scoreboard. Stimulus for traffic tests comes
from a floating-point terminal and channel model in Python
(``dv/py/terminal.py``). Expected values are taken from
``doc/interface.rst`` and the unit pages, never from the design. The TPC
decoder, the notch bank, the burst buffer and the chain reader of carrier
recovery also have unit testbenches of their own (``dv/units``, run by
``make unit-NAME``).

Testbench
---------

The clock has a 2 ns period in simulation. Every test starts from random
initial state (``+verilator+rand+reset+2``) with a fixed seed, runs with
assertions on and ends with exactly one line, ``PASS <test>`` or
``FAIL <test> <count> errors, first: <message>`` followed by ``$fatal``. A
cycle watchdog (2,000,000 cycles, ``+watchdog=N``) ends a hung test with FAIL.
A test is chosen with ``+test=NAME``; ``make top-NAME`` builds
``build/top/Vtb`` and runs it, and ``make test`` runs every name in
``dv/tb/tests.txt``.

==================  ==============================================================================
Model               Function
==================  ==============================================================================
tnd_apb_bfm         APB4 master: write, read, read with compare under a mask, expected PSLVERR,
                    PSTRB and PPROT (random on request), wait-state count, abort at reset
tnd_chan_bfm        channelizer master without ready: per-carrier sample queues with a weighted
                    random scheduler that keeps two beats of one carrier at least eight cycles
                    apart, noise fill, or replay of an interleaved beat file with tick marks
tnd_timing_bfm      superframe tick (one cycle) and 32-bit slot count, which moves to the next
                    superframe's number in the tick cycle; single ticks or a fixed period
tnd_switch_bfm      AXI4-Stream slave with random ready on a fixed seed; checks that valid is
                    known, never drops and that data, keep, last and user hold while stalled,
                    and that valid stays low during reset
tnd_scoreboard      per-carrier queues of planned bursts; checks order within a carrier, exactly
                    one header per planned burst, the header fields copied from the plan, reserved
                    bits, magic, status against cause, iterations and payload length, the
                    spacing, step, sbe, dbe and lost flags, TKEEP and TLAST framing, the TUSER
                    header and error bits, and the payload bytes against the transmitted
                    information bits when the burst decodes; compares every record exactly
                    with the C model where a test enables it; counts per plan bank the job
                    requests refused and not yet matched by a header of cause 2
tnd_model_mon       passive monitor of the block's inputs and of the job requests, grants,
                    closes and detection reports between detector and buffer: feeds the C
                    model through DPI and writes the input trace
tnd_inject.cpp      finds the RAM model arrays and ``tnd_fifo`` entry arrays named ``mem`` and the
                    register copies ``q_r`` of ``tnd_tmr_copy`` at run time (VPI) and flips one
                    bit of a word or of a copy; ``dv/tb/tb.vlt`` makes those variables public in
                    this build only
==================  ==============================================================================

A plan write (``tbl_write``) that expects no error retries a word-0 write
refused with PSLVERR every 64 cycles, as software must while cause-2 headers of
the shadow bank wait (``doc/interface.rst``, Drop headers). A refusal is an
error when a commit is pending or the scoreboard counts no such header of the
shadow bank, and so is a refusal that lasts beyond 400,000 cycles. The word-1
write is not repeated, because a refused word-0 write keeps the held word.

An upset is planted in a register copy just after a falling edge by
``upset_copy_bit`` (``dv/tb/tb_top.sv``), which then lets 0.1 ns pass before
the test goes on. Verilator treats a public variable as a primary input and
settles the logic it feeds only at the start of the next time step, after it
has taken the sampled values of the concurrent assertions. Without a time
step of its own, the next rising edge sampled the error flag fed by the hit
copy before it had settled, while the flip-flops loaded the settled flag, so
``a_events_one_cycle`` of the control unit saw the registered ``tmr_err`` of
the hit unit without the sampled input of the cycle before.

The testbench keeps its own model of every register: the reset value, the
defined bits, and the effect of RW, shadow, W1C and read-only accesses. Shadow
registers are copied to their active model at a tick that follows a commit.

Terminal and channel model
--------------------------

``dv/py/terminal.py`` builds bursts from the format in ``doc/interface.rst``
and the unit pages: the unique word from the UW table entry, pilot blocks
after every complete group of 256 data symbols, the extended Hamming product
code (message first, galois ``BCH`` compatible, with the shortened rows and
columns), the tile-major channel interleaver, the constellation labels of the
demapper and the CRC-32 of the egress page. Symbols pass through a raised-cosine
cascade (root-raised cosine, roll-off 0.25, at two samples per symbol) with a
fractional timing delay, a frequency offset, a random phase, AWGN after the
receive filter, and optional CW and chirp interferers. Samples are quantized
to 12 bits. A plan entry can be left empty (planned, nothing sent), and a
burst can be sent whole symbols before or after its planned start, with the
head of an early burst placed in the samples ahead of the tick. For each case
it writes, under ``build/top/cases/TEST/NAME`` (one folder a test, so tests
that share a case can run at once):

* ``beats.hex``, one line per cycle (tick, valid, carrier, tdata), with noise
  before a tick and the superframe's samples after it,
* ``plan.txt``, the code and UW table entries, and the bursts with their plan
  fields and payload bytes,
* one sample file per carrier.

Before it writes a case, the model checks its component encoders against
galois and decodes every QPSK burst it wrote with an ideal receiver (UW phase,
hard decisions, deinterleaving, CRC). A case that fails this check is not used.

C reference model
-----------------

The C model in ``dv/model`` predicts every switch record bit for bit. It is
written from ``doc/interface.rst`` and the unit pages alone and is built by
``dv/model/Makefile`` into ``build/model/libtndmodel.a``, which the top
testbench links. The front end (ingress, AGC, notch bank, sequencer, UW
correlator) runs per pipeline entry, and the rest per burst: timing recovery,
carrier recovery and the demapper give the LLR stream, and the back end
deinterleaves it into the product-code matrix with the shortened positions at
+15, decodes it with the decoder model of ``dv/model/tpc.c``, checks the
CRC-32, packs the payload and builds the four header beats.

The passive monitor ``tnd_model_mon`` watches the input ports of ``tnd_top``
and hands the model every event in cycle order through DPI. Events of one
cycle are given in the order of the table below, and the model is then run up
to the end of that cycle. With ``+model_trace=FILE`` the monitor writes the
same events to a file, one line each, which ``build/model/model_run`` replays
without the simulator.

==============================  =======================================================================
Line                            Event
==============================  =======================================================================
``r CYCLE``                     reset released (the first cycle out of reset)
``w CYCLE ADDR DATA STRB``      APB write completed without PSLVERR, address, data and strobes in hex
``t CYCLE SLOT``                superframe tick with the slot count in hex
``b CYCLE CARRIER TDATA``       channelizer beat, carrier in decimal and ``i_chan_tdata`` in hex
``f 0``                         the model follows the facts below (absent with ``+model_alone``)
``j CYCLE C B P SLOT D G J``    job request of carrier C, bank B, plan index P, slot in hex, drop D,
                                grant G and job J
``c CYCLE J A CAUSE``           capture close of job J with aborted flag A and cause
``d CYCLE C J DET O F S E L``   detection report of carrier C and job J: detected flag, offset, coarse
                                frequency (decimal), sbe, dbe and lost (a trace without L reads 0)
``m CYCLE ON``                  the scoreboard's ``model_mem_flags`` switch changed to ON
``e CYCLE MEM WORD BITS``       the testbench planted a BITS-bit error in WORD of memory MEM in CYCLE
                                (table below)
==============================  =======================================================================

===  ====================================  ================================================
MEM  Memory                                WORD
===  ====================================  ================================================
0    plan banks                            bank x 256 + entry
1    carrier configuration                 bank x 32 + carrier
2    UW correlator request word            queue slot (the request written in CYCLE)
3    UW correlator tag word                queue slot (the request written in CYCLE)
4    ingress context                       carrier
5    notch context                         carrier
6    sequencer context A                   carrier
7    staging word                          carrier
8    buffer symbol word address            the job whose word it was
9    job-table event and its key word      the job the key word held
10   capture link write and its key words  the carrier whose capture filled the page
11   sequencer context C, first code       carrier
12   sequencer context C, second code      carrier
13   buffer word, LLR or extrinsic word    job, plus 256 x (word of the capture + 1) for a
                                           sample word
14   job-table row                         job
15   sample chain link                     the job whose capture filled the page
16   payload FIFO word                     the payload beat that reads it, counted on the
                                           stream from reset
17   symbol chain link, decoder settings   job
     row
18   data bit of an LLR tile               job + 256 x tile address + 65,536 x bit of the
                                           88-bit word
19   data bit of a buffer word             job + 128 x word of the capture or symbol chain +
                                           65,536 for a symbol word + 131,072 x bit
===  ====================================  ================================================

BITS 0 withdraws an error of memories 13 to 17 told before, when its word was
written over before any read met it.

Whether a window open gets a job, and whether a capture runs out of pages,
depends on decoder timing and switch backpressure, which a transaction-level
model does not predict. The monitor therefore takes these facts where the
detector hands them to the buffer (``job_req``, ``job_rsp``, ``job_close`` and
``det`` in ``tnd_top``) and gives them to the model in the cycle they are seen.
The model runs 8 cycles behind its newest input, so a sample's request (stage
7), close (stage 9) and AGC read of the detection flag (stage 5) are known when
it runs that sample. It may not lag further, because the header of a plan
error can leave egress 11 cycles after the sample's stage 1 (with a lag of 16,
``order_random`` seed 3 saw such a header before the model had made it). At each of its own job requests it takes the design's
request of that carrier and checks that carrier, bank, plan index, drop flag
and cycle agree. A refused open becomes a header of cause 2, a refused plan
error or entry not reached takes cause 2 in place of its own, and a close with
cause 1 becomes a header of cause 1. The detection flag of the AGC is set by
the design's reports under the rule of ``doc/interface.rst`` (Captures and
detection), so the timing of a report decides which capture trains the base
gain. A request or close that does not pair with the model's is an error of
the test, also when it is left over at the end. The model still computes detection, offset, coarse
frequency and every later figure itself.

The sweep after a tick sends its drop requests when the plan and request
ports are free, which the model does not predict. The model keeps each
carrier's walk position and restart flag as they stand at the tick, reserves
one record for every entry left (cause 10 for a carrier that took no sample in
the superframe, cause 9 otherwise) and pairs them, in plan order, with the
design's drop requests of that carrier in any cycle after the sweep's start.
A swept entry whose request has not come within 2,048 cycles is an error. The
carrier is held from the tick until the cycle after its last swept request,
and a carrier with nothing to sweep is released in the sweep's first cycle.

Detection reports are paired as well. The model makes its own detection
request 8 cycles after the stage 1 of the sample that brings capture entry
160 of a capture with a job, with the 160 entries and the UW symbols and
threshold of the cycle an idle correlator would take it. Each report of the
design is paired with the oldest waiting request of its carrier and job. Its
detected flag, offset and coarse frequency must equal the model's, it must come
at least 81 cycles after the request (the correlator streams the 160 entries
two a cycle after the first word arrives), and with ``model_mem_flags`` set its
``sbe``, ``dbe`` and ``lost`` must be clear. With the switch clear, a report with ``dbe``
is held to its carrier, job and order only. The report of a request whose
request word has a planted double-bit error must carry detected = 0, zero
offset and coarse frequency, ``lost`` and ``dbe``, and it may come in any cycle
after the request, because the correlator answers it without buffer reads. Results leave in request order, so a report
that passes an older waiting request is accepted only if that request's capture
then closes with a cause (buffer full, disabled, control memory), whose abort
cancels the result. A report after its job's close with a cause, a report
without a request and a request whose capture closed without a cause and that
got no report by the end of the test are errors too. The first mismatch is
named with the carrier, plan index, bank, job and cycle, and both values.

The testbench also tells the model of every error it plants in a plan bank or
a carrier configuration word: the memory, the word, the cycle of the flip and
the number of bits, all from its own planting. The model applies the rules of
``doc/interface.rst`` (Protection) to a double-bit error. A plan entry read
with the error at its fetch or its act is dropped with cause 6 and ``dbe``. The
start of an entry fetched with the error is the one read, so the model drops
it at the start as written and accepts the design's drop request for that
carrier, bank and entry in any later cycle, and the header's modulation, code
and uw, which may also come from the broken word, are not compared. A carrier
configuration word
read with the error for a beat or a token (a scrub token cancelled for a sample
in flight included) drops the beat, closes the open capture at a visit two
cycles later, as a disabled carrier would be closed, with cause 6 and ``dbe``,
and reads as zero from then on. A table write of the word clears the error. A
single-bit error in these memories is corrected and sets no header flag.

The testbench tells the model of errors in the UW correlator's queue words,
the front-end contexts and the staging word in the same way. An error in a
request or tag word is placed on the model's detection request that left the
sequencer one cycle before the word was written. A double-bit error in the
request word turns that request's answer into the lost one above, and the
burst's header becomes a drop of cause 6 with ``dbe`` (figures zero, gain and
notch state kept). An error in a tag word, or a single-bit error in a request
word, changes no record. An error in a context or staging word is read by the
carrier's first visit whose read stage (stage 1 for the contexts, stage 6 for
the staging word) lies in the cycle of the error or later. A double-bit context
error ends the open capture at that sample, or at the carrier's next sample or
disabled visit when a token finds it, with cause 6 and ``dbe``. A staging
error found while a capture is open sets ``sbe`` or ``dbe`` in its header. A
single-bit context error changes no record. The model does not follow the
reset row a context restarts from, nor the samples a double-bit staging error
corrupts.

Errors that leave a job waiting for one of its own events are told in the
same way. Double-bit errors in both the request and the tag word of one
detection request leave the request without a report, so no report may come
for it, and the burst's header becomes a drop of cause 11 with the flags
collected so far (``sbe`` and ``dbe`` of the capture, zero figures, gain and
notch state kept). An event lost with its key word (memory 9) ends its job
with the same cause 11 header. The job is the one its key word held before
the flip, and the testbench checks it against the job of the last close or
detection report at the buffer's port. A capture link write lost with both
key words (memory 10) leaves the poison link, so a detected burst of that
carrier is dropped with cause 6, ``dbe`` and zero figures. The queue word
does not say which capture filled the page, so the testbench takes the
carrier from the capture words written into the page (``fe_wr``, with the
carrier of the stage-1 entry 8 cycles before), as it takes the grants from the
ports. An error told while the capture is open takes effect at its close, and
one told later turns the job's record, made already and not yet compared, into
that drop. A capture whose carrier takes no sample from one tick to the next
ends at the carrier's first entry after the second tick with cause 10, and a
sample that is that entry is not stored in it.

An error in context C is told by carrier, as one in the first code or one in
the second code alone. A visit's read meets it at the same offset as a read of
context A, and a visit in flight whose read came before the error writes its
row back seven cycles after that read and so erases the error. The ``ctx_c_``
tests plant the error again until a read counts it, and the model follows each
plant. A double-bit error in the first code ends the open capture as one in
context A does, with cause 6 and ``dbe``, but with ``step``, ``spacing`` and the
staging flags cleared, because the lost row held them, and the walk goes on.
The second code alone and a single-bit error change no record.

Errors in the back end are told by the job whose burst reads the word. The
testbench keeps the owner of every buffer word from the capture writes
(``fe_wr``, with the carrier's newest grant and the word's place in the
capture) and the symbol writes (``tr_wr``, with the job of the writing lane),
and the owner of every LLR tile from the beats that enter assembly, a codeword
filling the half the one before it did not. An extrinsic word is named by the
next decoder result, because every write of a codeword's decoding comes before
its result. A job row is named by its address, and a link by the owner of its
page's first word, which tells a sample link (read by timing recovery) from a
symbol link (read by carrier recovery). The model applies each error to the
record of that job when the scoreboard takes it. A flipped bit of a capture
word still open in the model goes into the capture at once, so the detection
request and timing recovery both read it. Every other flipped data bit is
applied to the burst's inputs kept with its record, and the stages from the
broken word on run again when the scoreboard takes the record.

=============================================  ==========================================================
Error                                          Record
=============================================  ==========================================================
single-bit, buffer word, sample link, LLR or   ``sbe``
extrinsic word
double-bit, buffer check word                  ``dbe``, the data read as written
double-bit, buffer data word                   ``dbe``, and the burst processed again from the capture
                                               entries or symbols that the flipped bits give
double-bit, LLR tile                           ``dbe``, and the burst decoded again from the stored LLRs
                                               that the flipped data bits give
double-bit, sample link                        drop of cause 6 with ``dbe``, zero figures, no payload
double-bit, symbol link or decoder settings    the same drop, for a burst that reached decoding
row
double-bit, job row                            the same drop, with the fields the row holds (plan fields,
                                               slot, gain, notch states, step, spacing, ``sbe``) not
                                               compared
double-bit, payload FIFO word                  TUSER error bit from the beat that reads it to TLAST
single-bit, job row, symbol link, decoder      no change
settings row or payload FIFO word
=============================================  ==========================================================

A sample word after the correlator's first five, and every sample link, is
read by timing recovery alone, which takes only detected bursts, so the error
leaves a burst that was not detected unchanged. An error in one of the first
five words may also be reported with the detection result, and the pairing
then accepts that flag for the job. An error whose word was written over
before ``CNT_SBE`` or ``CNT_DBE`` moved is withdrawn. A payload FIFO word is
named by its distance from the FIFO's read pointer added to the beats the FIFO
has read, and the error bit of every record with payload is compared with the
model at the end of the test, because that beat can be named only shortly
before it leaves.

The model queues its expected records per carrier in plan order. When the
scoreboard has received a whole record of carrier c, it takes the model's next
record of c and compares every header field, the number of payload beats (and
with it the TLAST position), every payload beat in full and the TKEEP of the
last beat. A mismatch names the test, carrier, plan index, bank, slot and
field with the model's and the design's value. At the end of the test every
model queue must be empty, and a model record that never appeared is an error.
The comparison runs in every test that carries traffic: the test_traffic
cases, straddle_switch, plan_errors, spacing_flag, disable_mid_capture,
reset_mid_traffic, tmr_upset, the protection tests built on test_traffic,
not_reached, silent_window, stall_jobs, the order_random runs, the order_traffic
cases (crc_rewind, settings_switch, code_switch, uw_switch, bias_write,
qpsk_beside_16apsk), the perf_traffic cases (throughput, the timing-bias
and notch tests) and the settings cases (loop_reset_agc, uw_switch_inflight).
The tests without it (reset_values, apb_errors, apb_unmapped,
apb_first_cycle, shadow_switch, table_access, table_held_word, irq_counters,
mem_errors, list_memories, scrub_cancel) send no planned burst. The looser checks against
the terminal model's payload stay, as a check of both against an
independent source.

Dropped headers of cause 1 (buffer full) and 2 (no job) are compared in full
and counted as resource drops. The model gives every burst that finds no job
a header of cause 2, whose modulation, code and uw are zero and ``dbe`` set
when its plan entry holds a double-bit error as the scoreboard takes it. The
model keeps no drop run records and never predicts a lost header. The test_traffic cases require none. The
``sbe``, ``dbe`` and ``lost`` flags depend on injected memory errors and are
compared only while the scoreboard's ``model_mem_flags`` switch is set, which
a test that injects memory errors clears. With the switch clear, a record that carries ``dbe`` is compared on
its plan fields only, because the corrupt data shapes every figure after it.
The tests that plant errors the model follows set the switch again, so every
record is compared in full, the hit burst included (apart from the plan fields
of a broken plan entry, above): every ``sbe_`` test, the ``dbe_`` tests of the
buffer words, links, job table, plan banks, LLR memory, payload FIFO,
carrier configuration, contexts and decoder settings, ``dbe_symlink``,
``dbe_seq_ctx_early``, ``dbe_ctx_disable``, the ``ctx_c_`` tests,
``qdata_uw_req`` and ``qdata_uw_tag``. The model does not follow the data that
a double-bit error corrupts in a staging word or an extrinsic word, so
``dbe_staging``, ``dbe_extrinsic`` and ``staging_race_dbe`` hold the hit record
to its plan fields.

Unit boundaries
~~~~~~~~~~~~~~~

With the scoreboard's ``unit_compare`` switch, the scoreboard also probes
four unit boundaries in ``tnd_top`` and hands each value to the model
library, which compares it with the model's value of the same burst. Every
test that compares records with the model sets the switch, except those whose
planted errors change the values after a boundary: double-bit errors in buffer
data, staging, LLR and extrinsic words, in links (timing recovery reads zero
samples behind a broken link, and carrier recovery stays on its page) and in
decoder settings rows (fixed settings). ``+unit_compare`` sets it in any test.

=========================  =====================================  =======================================
Boundary                   Signals                                Compared with
=========================  =====================================  =======================================
stored samples             ``fe_wr`` (detector to buffer), the    the capture entries, word n holding
                           carrier from ``s1_entry`` 8 cycles     entries 32n to 32n + 31, I in the upper
                           before                                 byte
carrier recovery symbols   ``dm_sym`` with ``dm_sym_ready``       data symbols, noise shift and mantissa
demapper LLRs              ``llr`` with ``llr_ready``             the LLR stream in transmission order
decoder decisions          ``hd_rd_data`` two cycles after        the decoded matrix, tile bit 4r + c at
                           ``hd_rd_en``, job from ``dec_done``    (4 tile_row + r, 4 tile_col + c)
=========================  =====================================  =======================================

A burst is known by the job granted at its open, and its words by the
carrier's newest granted capture. The first difference of a burst is reported
with the unit, carrier, plan index, bank, slot, job and element index, and the
burst is not compared further. A stream of the design for which the model
expects nothing (a job not detected by the model, for example) is an error
too. The comparison is not run on bursts that got no job, and a trace replay
has no unit values.

``+model_dump=DIR`` writes one file per burst with the values at the unit
boundaries: plan fields and settings, the stored entries and detector result,
the symbols, the header figures of timing and carrier recovery, the LLRs in
transmission order, the assembled matrix, the decoded matrix, the information
bits with the CRC result, and the header and payload. ``make model`` builds
the library and runs the self-checks, and ``make test`` runs them after the
simulations. The back-end self-check decodes
codewords made by the terminal model's encoder (``dv/py/back_vectors.py``) for
all eight code entries of the terminal's table (both codes, with shortened
rows, columns or both), a wrong CRC field, a stream that ends early and
padding after the last position, and checks status, ``crc_ok``, payload,
TKEEP and every header field. The front-end self-check (``test_front``) runs
hand-derived cases of the front-end and detector pages: plan errors, spacing,
overlap and lateness edges, the detection threshold, a silent window at
thresholds 40 and 0 (not detected), the tick edge, a disabled carrier, entries
not reached and a carrier silent for two superframes, and the base gain. It
also gives the model job grants, closes and detection reports by hand: a
report long before the next open and one in the AGC cycle of the second
sample before it train the base gain, one in the AGC cycle of the sample just
before the open or after the open does not, and a refused job and a
buffer-full close give headers of cause 2 and 1. Errors are planted in plan
and configuration words, the contexts and the staging word, and in context C
one cycle on either side of a visit's read-to-write window, in its second
code alone and as a single-bit error.

Tests
-----

===========================  ================================================================================
Test                         Checks
===========================  ================================================================================
reset_values                 after reset and INIT_DONE every register reads its reset value, with no wait
                             state; again after random writes to every writable register, a switch and
                             a second reset; o_irq and o_sw_tvalid low; init within 2,048 cycles
apb_errors                   PSLVERR with zero read data and no effect for unmapped addresses (register
                             space and table window) and for writes of read-only registers; register
                             byte strobes; table writes with partial strobes refused; shadow table
                             writes refused while COMMIT.PENDING is set, BIAS writes accepted, shadow
                             reads answered; tables writable again after the tick; random PPROT
apb_unmapped                 writes of 0x15 with every strobe to the offsets of COMMIT, DETECT and
                             IRQ_ENABLE on pages 0x1000, 0x2000, 0x3000, 0x8000, 0xA000 and 0xF000:
                             PSLVERR, every register unchanged, and the next tick switches no bank
apb_first_cycle              a register read and a register write in the first cycle after reset end
                             without wait states; the table window answers PSLVERR before INIT_DONE;
                             a one-cycle reset clears the registers
shadow_switch                no switch without a commit; COMMIT.PENDING and STATUS; reads whose access
                             cycle is the tick cycle or the cycle after it return the old CTRL_ACTIVE
                             and STATUS, later reads the new ones; all eight shadow registers switch; a
                             commit or shadow write completing in the tick cycle is part of the switch,
                             one completing a cycle later waits for the next tick
table_access                 every entry of PLAN, PLAN_INDEX, CODE, UW, BIAS and CCFG written and read
                             back; word-1 hold and word-0 write rules; the bank swap of PLAN,
                             PLAN_INDEX and CCFG over two switches and the copy of CODE and UW
table_held_word              the held word kept through word-0 writes refused by the sweep after a
                             switch, for partial strobes, while COMMIT.PENDING is set and at BIAS entry
                             171; the kept word through a refused read of BIAS entry 146; word-0 and
                             word-1 reads and writes beyond the size of BIAS, CODE, PLAN_INDEX, CCFG
                             and UW refused without touching the held or kept word or any entry
reset_mid_traffic            reset asserted during channelizer traffic and an APB transfer; o_pready and
                             o_sw_tvalid low in reset; a register read in the first cycle after reset;
                             reset values; beats ignored while RUN is clear; after a restart beats of
                             disabled carriers are counted and no spacing drop or header appears
qpsk_burst                   one QPSK (64,57)^2 burst at 30 dB Es/N0 on carrier 3 under 60 % switch
                             ready: one header with the plan's fields and slot, status decoded, payload
                             equal to the transmitted information bits, CNT_DECODED = 1; the plan goes
                             live at the beat file's tick, after a superframe with an empty plan that
                             fills the staging rings
multi_carrier                carriers 0, 7, 18 and 31 with two QPSK (64,57)^2 bursts each and different
                             unique words, with captures open on all four carriers at once: the
                             qpsk_burst checks for all eight bursts and order within each carrier
mixed_modcod                 five bursts on carriers 5 and 12: 8PSK and 16APSK with shortened (64,57) codes,
                             QPSK with the shortened (32,26) code, timing delays up to 0.4 symbol and
                             frequency offsets up to 0.001 cycle per symbol; the qpsk_burst checks
notch_cw                     a CW 30 dB above a QPSK burst on carrier 8 with notch 1 enabled: the header
                             shows notch 1 engaged at the frequency bin of the CW (within one bin); the
                             same burst on carrier 9 without the CW leaves the notch released; header
                             fields and order as in qpsk_burst, any status but dropped
straddle_switch              two noise superframes on carrier 4 with different plans in the two banks;
                             the second burst of the first plan straddles the switch; exactly one header
                             for every burst of both plans, in plan order, with the bank and slot of the
                             superframe in which its capture opened, while the switch holds ready low
                             through both superframes and then applies random backpressure
spacing_flag                 one beat sent a cycle after another of the same carrier inside the second of
                             three captures: CNT_SPACING = 1 and the spacing flag set on that burst's
                             header only
irq_counters                 beats of a disabled carrier counted exactly in CNT_DISABLED, spacing
                             violations counted exactly in CNT_SPACING; IRQ_STATUS bits, o_irq one cycle
                             after the enable, W1C clearing it; CNT_CLEAR clears one counter only
plan_errors                  seven plan entries of one carrier over two superframes: in the first the
                             carrier takes no sample, so all seven are dropped with cause 10 and that
                             superframe's slot; in the second, of noise, plan short, invalid
                             modulation, overlap and unsorted entries give one dropped header each
                             with causes 5, 8, 3 and 4 and their counters, and the three valid entries
                             give a header each (CRC failed or not detected), all in plan order;
                             CNT_DROPPED = 11
mem_errors                   a single-bit error in carrier 9's configuration word of both banks is
                             corrected on a table read, and a double-bit error in carrier 10's ends
                             the word-0 read with PSLVERR and zero data; the table reads count
                             nothing. With the scrubber then on for two passes, CNT_SBE = CNT_DBE =
                             CNT_FATAL = 2 (each damaged word once, at a scrub visit or a scrub
                             token's read) and IRQ_STATUS.DBE and FATAL are set
list_memories                every RAM model array named ``mem`` is found and a bit of word 0 can be
                             flipped and restored
disable_mid_capture          carriers 6, 9 and 20 in a capture of noise when a switch clears carrier 6's
                             enable, with scrubbing on (interval 4) and carrier 6 still sending: one
                             dropped header with cause 7 for carrier 6, headers of the other two
                             (captures straddling the switch) not dropped, CNT_CAUSE7 = 1,
                             CNT_DROPPED = 1, CNT_DISABLED equal to carrier 6's beats after the switch
fullrate_disable             32 carriers of noise, one sample every 32 cycles in a fixed order, so a beat
                             comes in every cycle; carrier 6's capture of a 103-symbol entry straddles
                             the tick of a switch that disables it while its beats go on, and the next
                             switch enables it again with an entry at sample 100: the capture's pages
                             free 275 cycles after the disabling tick, one dropped header with cause 7,
                             the later entry captured with the slot of its own superframe, CNT_CAUSE7 =
                             CNT_DROPPED = 1, CNT_DISABLED equal to carrier 6's beats between the ticks,
                             every record equal to the C model's, pages and jobs all free
fullrate_unserved            the same traffic with carrier 20's beat cycles left empty from sample 100
                             of its capture over a whole superframe, every other cycle carrying a beat:
                             no header of carrier 20 before the second tick, the capture's pages free
                             275 cycles after it, then one dropped header with cause 10, CNT_DROPPED =
                             1, CNT_DISABLED = 0
fullrate_visit_disabled      carriers 0 to 15, one sample every 16 cycles, so a beat comes in every
                             cycle. Carrier 6's detected capture of a 336-symbol QPSK burst straddles
                             tick 1, which disables it and enables carrier 22, sent in carrier 6's
                             beat cycles from then on: the job closes with cause 7 within 274 cycles
                             of the tick, no page owned 275 cycles after it, the header before the
                             input stops, CNT_SPACING = CNT_DISABLED = CNT_LOST = 0, CNT_DROPPED =
                             CNT_CAUSE7 = 1, every record equal to the C model's, pages and jobs free
fullrate_visit_unserved      the same with carrier 11 left enabled and unserved from tick 1: the job
                             closes with cause 10 within 274 cycles of tick 2, no page owned 275
                             cycles after it
fullrate_visit_resume        carrier 0 unserved for a superframe with a pending detection result and
                             sent again 3 cycles after tick 2, its next entry due at its second
                             sample: one cause-10 header, then the overlap drop of the next entry,
                             the old close before the next job request and within 274 cycles,
                             CNT_DBE = 0, pages all free, every record equal to the C model's (a
                             known failure on the close cycle, ``doc/known_issues.rst``)
ccfg_mark_sidevisit          carrier 0 disabled and unserved from tick 1 with two bits of its new
                             configuration word flipped and found by the scrubber before the beats
                             start: the job closes with cause 6 and ``dbe`` within 274 cycles of the
                             tick, CNT_DBE up by one, CNT_CAUSE6 = 1, CNT_CAUSE7 = CNT_LOST = 0,
                             pages free (held to this document, not to the C model)
overload_drops               carriers 0 to 7, one sample every 8 cycles, with 21 noise entries each
                             of 103 symbols 238 samples apart and the unique word changing from entry
                             to entry, and the switch holding ready low until the beats end: more than
                             32 bursts find no job (each would have started a drop run record of its
                             own under the 32-record runs), every entry has exactly one header in plan
                             order, every dropped header has cause 2, none carries ``lost``, CNT_LOST =
                             0, CNT_CAUSE2 equal to the dropped headers, IRQ_STATUS.LOST clear, every
                             record equal to the C model's, pages and jobs all free
overload_records             32 carriers, one sample every 32 cycles in a fixed order, ten superframes
                             of 400 samples with one 16APSK burst of 103 symbols (code 5, the (32,26)
                             code shortened by 23 rows and 15 columns) a carrier at sample 16 + carrier
                             mod 8, plans A and B alternating by commits alone, MAX_ITER 4 without early
                             stop, so the decoder finishes about 11 of the 32 bursts of a superframe:
                             all 320 headers in plan order with the slot, bank, plan_idx, modulation,
                             code and uw of their plan entry, every dropped header of cause 2, some
                             two or more superframes after the carrier's last job, none with
                             ``lost``, CNT_LOST = 0, CNT_CAUSE2 equal to the dropped headers,
                             IRQ_STATUS.LOST clear, every record and payload equal to the C model's,
                             pages and jobs all free
overload_gaps                the same traffic of noise over nine superframes with plan B giving no
                             entry to carriers 16 to 31 and the switch holding ready low, so the jobs
                             run out in superframe 4: PLAN and PLAN_INDEX writes in superframes 5 and
                             6 (one of each bank) end with PSLVERR and read back unchanged, carriers 16
                             to 31 drop in superframes 6 and 8 with no entry in 7, all 224 headers in
                             plan order with the checks of overload_records, then writes to both
                             banks accepted once every header has been sent
agc_after_gap                16APSK (64,57)^2 bursts at 15 dB Es/N0 after 6,300 samples of noise on
                             carrier 10 (gain trained by an earlier QPSK burst) and after 11,000 samples
                             on carrier 21 (initial gain 91, target 32): the qpsk_burst checks
loop_reset_agc               two QPSK bursts of a (32,26) code shortened by 16 columns on carrier 5 at
                             25 dB Es/N0 and one level, the second 100 samples after the first capture,
                             with LOOP at its reset value: both decoded with their payloads, the
                             second opening within two gain codes of the first
empty_slots                  19 plan entries on each of carriers 2, 14, 25 and 30, one in four empty:
                             not-detected headers for the empty entries, the qpsk_burst checks for the
                             57 real bursts (about three times the buffer's 1,280 pages in total), order
                             per carrier, CNT_DROPPED = 0 and CNT_CAUSE1 = 0
early_late_start             QPSK bursts planned at start 0 and 8 on six carriers, sent 8 or 4 symbols
                             early or late: the qpsk_burst checks and the sign of the header timing
                             offset (the timing page gives no tolerance on its size)
tmr_upset                    the qpsk_burst case with bit 0 of one copy of a triplicated register in the
                             UW correlator flipped inside the capture: the qpsk_burst checks, CNT_TMR
                             = 1 and IRQ_STATUS.TMR set
throughput                   200 16APSK (64,57)^2 bursts at 30 dB Es/N0 on all 32 carriers at 240 Msym/s
                             in total (six carriers at 30 Msym/s, two at 7.5, 24 at 1.875, a beat every
                             cycle), first bursts of all carriers starting in the same cycle, four
                             iterations with early stop off, timing loop shifts 3 and 13, 60 % switch ready:
                             every header and payload correct, CNT_DROPPED = 0; prints peak buffer pages,
                             peak jobs in use and the decoder busy fraction; each WDOG_PEAK register
                             printed and below its bound
aligned_captures             two QPSK bursts of a shortened (32,26)^2 code on each of the 32 carriers at
                             30 dB Es/N0, every carrier taking one beat in 32 in carrier order, so all
                             32 captures open on the same sample and ask for their pages on 32
                             consecutive cycles (R8): all 64 headers and payloads correct, every capture
                             page request granted, and a run of at least 32 consecutive page grants seen
timing_bias_a                a CW 30 dB above the burst at 0 and 0.1 cycle per sample, 104 QPSK bursts
                             each at 10 dB Es/N0 with random delays, timing loop shifts at their reset
                             values and the bias table loaded: the mean of reported minus true timing
                             offset per frequency under 0.01 symbol, its standard error under a third
                             of that
timing_bias_b                as timing_bias_a at -0.17 and 0.24 cycle per sample
timing_bias_c                as timing_bias_a at -0.31 and 0.4 cycle per sample
timing_point_NAME            as timing_bias_a at the one or two frequencies in the name, each a letter
                             for the sign (m or p) and three digits in 1/1000 cycle per sample
                             (timing_point_m240_p240 is -0.24 and +0.24); prints a line per frequency
                             with the burst count, mean, standard error, spread, slips (reported
                             offset half a symbol or more from the truth) and CRC failures
timing_loop2                 two bursts on each of four carriers at 20 dB Es/N0, CW 30 dB above the burst
                             at +0.24 and -0.26 (ksel 0) and -0.1 (ksel 1) cycle per sample and one clean
                             carrier, QPSK, 8PSK and 16APSK bursts of 289 to 608 symbols (windows of 128
                             and 256 symbols) with delays up to 0.45 symbol, timing loop shifts 3 and 13
                             and 2 and 10 in the averaging window: every record and the values at the
                             unit boundaries equal to the C model's
esn0_accuracy                five bursts a carrier at 0 to 30 dB Es/N0 in 5 dB steps, each a random
                             fraction of a symbol early or late, for QPSK and 8PSK with one pilot block
                             and 16APSK with one and with no pilot block (28 carriers), every carrier
                             opening at the AGC target (agc_init_gain 117 for rms 40 input): the mean
                             header esn0 error of each point within 1 dB up to 20 dB, the mean reading
                             at least 22 dB at 25 and 30 dB, and every burst from 5 dB with a result
notch_center                 a CW 30 dB above QPSK bursts at carrier centre on two carriers: notch 1
                             engaged in bin 0 (within one bin), every burst decoded
notch_clean                  112 QPSK bursts on 16 clean carriers with notch 1 enabled, half at 30 dB and
                             half at 8 dB Es/N0: notch released in every header, no engage event at all,
                             the bursts at 30 dB decoded
notch_chirp                  a chirp 10 dB above the burst, sweeping 80 % of the band once per 1,000
                             samples and crossing the carrier centre in the middle of each UW, notch
                             mu_shift 3: notch 1 engaged, every burst decoded
notch_chirp_weak             as notch_chirp with the chirp 15 dB below the burst, the strongest at which
                             the floating-point chain decodes every burst: every burst decoded
notch_cw_edge                a CW 30 dB above the burst at +0.4 and -0.4 cycle per sample: notch 1 engaged
                             at the CW's bin (within one bin), every burst decoded
notch_cw_switch              eight back-to-back QPSK captures on carrier 13 with a CW 30 dB above the
                             burst switched on inside the fourth: the first three decoded with the notch
                             released, the fourth released at its UW, the last two engaged at the CW's
                             bin and decoded
scrub_repair                 the multi_carrier case with the scrubber at SCRUB_INTERVAL = 0: single-bit
                             errors planted in two free buffer words, two free page links, carrier 30
                             in the shadow bank and carrier 29 in the active bank raise CNT_SBE by
                             exactly 6 within one pass and not again in the next pass; then
                             double-bit errors in a free buffer word and a shadow configuration word
                             leave CNT_DBE = CNT_FATAL = 1 after two passes (the configuration
                             word's visit marks it, and no reader meets the buffer word); the
                             qpsk_burst checks for all eight bursts
scrub_job                    the multi_carrier case with the scrubber at SCRUB_INTERVAL = 0: single-bit
                             errors planted in the rows of free jobs 100 and 127 are repaired (raw
                             words equal to the originals) and CNT_SBE rises by exactly 2 within one
                             pass and not in the next; a double-bit error in row 110 raises CNT_DBE
                             and CNT_FATAL by exactly 1 over two passes, because the visit marks the
                             row, and sets IRQ_STATUS.DBE and FATAL; the qpsk_burst checks and the C
                             model comparison for all eight bursts
scrub_plan                   as scrub_job with entries 200 of bank 0 and 255 of bank 1 (single) and
                             entry 230 of bank 1 (double), past the case's plan
scrub_xw                     as scrub_job with words 255 and 250 (single) and 245 (double) of the
                             extrinsic and hard-decision RAM, planted after the last codeword; no
                             reader meets the double error, so CNT_DBE and CNT_FATAL stay
scrub_payload                as scrub_xw with three payload FIFO words holding beats not yet sent,
                             planted while the switch is stalled for four passes, the double error in
                             the check bits: the two single errors repaired, and after the stall the
                             stream carries the error bit (tuser[1]) on the damaged beat's record with
                             the payload still equal to the model's, CNT_DBE raised by exactly 1 by
                             the beat's read and CNT_FATAL 0
scrub_llr                    as scrub_job with words 200 of half 0 and 17 of half 1 (single) and 99 of
                             half 1 (double) of the LLR memory, planted once the last codeword has been
                             released; no reader meets the double error, so CNT_DBE and CNT_FATAL
                             stay, and no tile write reaches a planted word before the checks end
link_abort                   the multi_carrier case with a double-bit error planted in the link of the
                             first page of the first burst taken by timing recovery: that burst alone
                             ends in a dropped header with cause 6 and dbe, the other seven decode and
                             match the C model, CNT_DROPPED = CNT_CAUSE6 = CNT_FATAL = 1,
                             IRQ_STATUS.FATAL set, and every page and job free once the reclaim walk
                             has run after the drain
sbe_symlink                  the multi_carrier case with a single-bit error planted in one random link of
                             each of four bursts' symbol chains, when the burst is offered to carrier
                             recovery (the chain is taken from the testbench's record of timing
                             recovery's link writes at the buffer port, and its head must equal the
                             offer's); each error read (CNT_SBE moves) and CNT_SBE equal to the errors
                             read, because carrier recovery reads each link once; every record equal
                             to the C model's with sbe and dbe clear, one header per planned burst, CNT_DBE,
                             CNT_FATAL and CNT_DROPPED 0, pages and jobs all free
dbe_symlink                  as sbe_symlink with one double-bit error, in the chain of the last burst of
                             a random carrier: that burst gets exactly one header, dropped with cause 6
                             and dbe, with no payload and zero iterations, timing offset, frequency
                             offset and Es/N0; every record equal to the C model's, one header
                             per planned burst, CNT_DROPPED = CNT_CAUSE6 = CNT_DBE = CNT_FATAL = 1,
                             CNT_DECODED 7, IRQ_STATUS.DBE and FATAL set, every job free, and the pages
                             still owned at the end exactly a run of that chain from a page at or
                             before the broken one to its tail
scrub_cancel                 with no traffic, a single-bit error planted in buffer word 100 and a
                             capture write to that word forced in the cycle after its scrub read: the
                             word holds the capture write afterwards, CNT_SBE = 1, two later passes
                             find no error, and an idle pass at SCRUB_INTERVAL = 0 takes 24,576 cycles
buffer_dbe                   the multi_carrier case with a double-bit error planted in the first symbol
                             word that carrier recovery requests for the third burst: the third header
                             sent carries dbe and is not dropped, the other seven are decoded without
                             dbe, CNT_DBE = 1 (carrier recovery reads the word once) and CNT_FATAL 0
queue_sbe                    the multi_carrier case with two single-bit errors planted, one at a time, in
                             the head word of each SECDED queue but the UW spill queue while it holds
                             data (carrier recovery symbols, UW requests, the three read-request
                             queues, buffer symbol write data and address), and one in the rin store
                             of each of engines 0 and 1 right after a load: every record equal to the
                             C model with no sbe or dbe flag, CNT_SBE equal to the 16 planted errors,
                             CNT_DBE and CNT_FATAL 0
queue_dbe                    the multi_carrier case with two check bits flipped in a head word of the
                             carrier recovery symbol queue and of carrier recovery's read-request
                             queue and in a rin store group of engine 1 after its load, and the two
                             lane bits of the head word of timing recovery's tag queue flipped in
                             copy 0, each on a burst of its own: the three headers of the coded
                             queues alone carry dbe and none is dropped, the other five (the tag's
                             burst among them) decode and match the C model, CNT_DBE = 3,
                             CNT_FATAL = 1 (the request), CNT_TMR = 1, IRQ_STATUS.DBE and FATAL set
queue_dbe_data               the multi_carrier case with two data bits flipped in a head word of the
                             carrier recovery symbol queue (one bit of I and one of Q) and in a word
                             read request of carrier recovery (the two lowest address bits), each on a
                             burst of its own: those two headers alone carry dbe and neither is
                             dropped, the other six decode, CNT_DBE = 2, CNT_FATAL = 0, CNT_SBE = 0,
                             IRQ_STATUS.DBE set and FATAL clear, pages and jobs all free
qdata_QUEUE                  the multi_carrier case with two data bits flipped in the next word written
                             to one queue once the test has let one or two such words pass: every
                             planned header arrives (no stall), the outcome of the queue's row in
                             ``doc/interface.rst`` and no other (dropped headers carry cause 6 and
                             ``dbe``, every other header is decoded without ``dbe`` and matches the C
                             model), CNT_DBE = 1, CNT_FATAL 1 for a fatal row and 0 otherwise,
                             CNT_SBE 0, CNT_DROPPED equal to the dropped headers, CNT_CAUSE1 0, and
                             every page and job free 4,000 cycles after the drain. The queues:
                             rd_link_tr and rd_link_cr (a link read request of timing or carrier
                             recovery, two address bits, or the link flag and an address bit: one
                             drop, for carrier recovery with zero timing offset, frequency offset and
                             Es/N0), rd_flag_tr (a word read request of timing recovery with its link
                             flag flipped: one header with ``dbe``, no drop), wr_addr (a symbol write
                             address: the word's burst alone decoded with ``dbe``, the C model told of
                             the error through the word's job, not fatal), wr_data (symbol write
                             data: the word's burst alone carries ``dbe``, not fatal, and the records
                             after the error held to the plan, because the broken data change the
                             burst's figures), link_wr (a link write
                             of the capture side, one bit of the page and one of the next page: one
                             drop), free (a queued free of any source: no header changed), ev_snap,
                             ev_close, ev_det, ev_tr and ev_cr (an event of the job table: one drop,
                             for a carrier result with zero figures), uw_req (a detection request
                             word: one drop) and uw_tag (its tag word: no header changed, not fatal)
qdata_wr_lost                the multi_carrier case with two address bits flipped in a symbol write entry
                             and in its key word, once the test has let two such entries pass, planted
                             while the entry's job is the one job that timing recovery has taken and not
                             answered and no timing result has been sent for 500 cycles: the word is
                             not written, its burst alone carries ``dbe`` and is not dropped, the other
                             seven decode without a flag and match the C model, CNT_DBE = 2 (the address
                             and the key word), CNT_FATAL = 1, CNT_SBE = CNT_DROPPED = 0, and every page
                             and job is free 4,000 cycles after the drain. The C model is not told of
                             the error, because it cannot know the page's earlier contents, so the hit
                             burst is compared with it on its plan fields only
dbe_job_window               the multi_carrier case with a double-bit error planted in the job-table row
                             of the third burst to close, in the cycle after the close has written the
                             row, so that a detection result after the close or the dispatch read of
                             timing recovery finds it: one dropped header with cause 6 and ``dbe`` and
                             no payload, the other seven decoded without ``dbe``, CNT_DBE = CNT_FATAL =
                             1, every page and job free after the drain; then a superframe of two
                             noise bursts of 2,240 symbols on each of the four carriers in the other
                             bank: a header each, CNT_CAUSE1 0, pages and jobs all free
uw_queue_deep                the aligned_captures case, whose 32 detection requests reach the UW
                             correlator in 32 consecutive cycles, so that 31 wait behind the one taken:
                             a double-bit error in two data bits of the newest waiting request word, one
                             in the tag word of the request before it and single-bit errors in both
                             words of the request before that, which the correlator finds in one cycle,
                             planted once the queue stops growing. The
                             newest request is answered lost after every request ahead of it, and its
                             burst alone is dropped with cause 6 and ``dbe`` and zero figures. The other
                             63 decode without a flag, no result is not detected, CNT_SBE = 2, CNT_DBE
                             = 2, CNT_FATAL = 1, CNT_DROPPED = CNT_CAUSE6 = 1, CNT_DECODED = 63, and
                             every page and job is free after the drain. The deepest queue and the
                             cycles a result under backlog are printed
scrub_read_MEMORY            the multi_carrier case with the scrubber at SCRUB_INTERVAL 0 and a
                             double-bit error in a word that a burst reads after the scrubber has
                             visited it. In a control memory the visit raises CNT_DBE and CNT_FATAL by
                             one and marks the word (a link as the poison page), and in a data memory
                             it counts nothing. The test restores a buffer, link, plan, extrinsic or
                             LLR word once its reader has read it, unless a writer or the mark has
                             replaced it. At the end CNT_DBE = 1 (the visit's count in a control
                             memory, the reader's in a data memory), CNT_FATAL = 1 for a control
                             memory and 0 for a data memory, CNT_SBE = 0, and every page and job is
                             free. The
                             memories: buffer (two data bits of word 0 of the head page of the job
                             that waits for carrier recovery once its reads have stopped behind the
                             stalled switch: one header with ``dbe``, decoded), link (a symbol chain
                             link not yet read: one drop with cause 6 and ``dbe``), job (the row of a
                             job with its timing result waiting for carrier recovery: one drop), xw (two check bits of an extrinsic and
                             hard-decision word egress has still to read: one decoded header with
                             ``dbe``), payload (two check bits of a payload FIFO beat not yet sent: one
                             record with the error bit), llr (two check bits of an LLR word the
                             decoder has not read: one decoded header with ``dbe``), plan (carrier 7's
                             first entry in the shadow bank before the tick that makes it active: one
                             drop with cause 6 and ``dbe``) and ccfg (carrier 18's configuration word
                             in the same way: no sample taken, both its entries dropped with cause 10
                             after a tick, and its beats counted in CNT_DISABLED). Every other header
                             is decoded
dbe_buffer_pattern           as scrub_read_buffer with the scrubber off and check bits 0 and 1 of the
                             word inverted, the pattern with which the port once marked a broken
                             symbol write: one decoded header with ``dbe``, the other seven decoded
                             without it, CNT_DBE = 1 (the reader's count), CNT_FATAL = 0
count_once_MEMORY            as scrub_read_MEMORY with the scrubber off and a single-bit error in a word
                             that is read more than once: a symbol chain link (link), a job row read at
                             carrier recovery's dispatch and its later updates (job), a plan entry read
                             at fetch and at act (plan) and an LLR word read by every decoder pass
                             (llr). Every burst decoded without ``dbe``, CNT_SBE = 1, CNT_DBE = 0
ctx_c_MODE                   the multi_carrier case with an error in the sequencer's context C row of
                             carrier 18 in the middle of its first capture, planted again until a read
                             counts it (a visit in flight writes back the row it read before the
                             flip). dbe (two data bits of the first code): that burst alone dropped
                             with cause 6, ``dbe`` and zero figures, the carrier's next burst and the
                             other six decoded without a flag, CNT_DBE = CNT_FATAL = 1, IRQ_STATUS.FATAL
                             set. second (two bits of the second code alone): every burst decoded,
                             CNT_DBE = 1, CNT_FATAL = 0. sbe (one bit): every burst decoded, CNT_SBE =
                             1. Every record, the hit one included, equal to the C model's, which is
                             told of every plant. Every page and job is free after the drain
ctx_c_both                   the multi_carrier case with the switch stalled from the tick and two data
                             bits of the first code and two bits of the second code of carrier
                             18's context C row flipped together in the middle of the carrier's last
                             capture, planted again until a read counts them. The switch is released
                             20,000 cycles later, with no beat let through before. That burst alone is
                             dropped with cause 6, ``dbe``, no payload and zero figures, the other seven
                             decode without a flag, each carrier's headers come in plan order, CNT_DBE =
                             2, CNT_FATAL = 1, CNT_DROPPED = CNT_CAUSE6 = 1, IRQ_STATUS.FATAL is set, and
                             every page and job is free after the drain. The C model is not told of an
                             error in both codes, so the hit burst is held to the specification by the
                             test and skipped by the model comparison
tr_copy_upset                the multi_carrier case with three bits (lane and link flag) of copy 0 of
                             timing recovery's head read tag and four bits (lane and address) of copy 2
                             of its head symbol word destination flipped at different times: CNT_TMR
                             rises by exactly one after each, every burst decoded and matching the C
                             model, CNT_SBE = CNT_DBE = CNT_FATAL = 0, IRQ_STATUS.TMR set and FATAL
                             clear, every page and job free after the drain
tmr_traffic                  the multi_carrier case run twice; in the second run 300 upsets, each in one
                             copy of a random triplicated register at a random bit and cycle: every
                             switch beat equal to the first run's, and each upset adding exactly one to
                             CNT_TMR (read 16 cycles after it)
not_reached                  entries of carriers 3 and 17 past the 2,000 samples of their superframe:
                             one dropped header each with cause 9, the old bank and the old slot, in
                             order before the next superframe's headers; a capture straddling the
                             tick, a window opening before the tick after a flush (on a carrier the
                             sweep does not take), and carrier 20 idle for 16 ticks then opening its
                             next burst; the four entries of the plan active over those ticks dropped
                             with cause 10 in each of the 15 superframes without samples, with each
                             superframe's slot; CNT_DROPPED = 63, pages and jobs all free at the end
stall_jobs                   egress stalled through three superframes of twelve noise bursts on each of
                             eight carriers, released inside the third: one header per burst in order
                             with its superframe's slot, bursts without a job counted in CNT_CAUSE2,
                             CNT_LOST = 0, pages and jobs all free; every record against the C model;
                             each WDOG_PEAK register printed and below its bound
crc_rewind                   bursts sent with a wrong CRC between good ones on carriers 6 and 13:
                             header-only CRC-failed records, and the next bursts' payloads intact
settings_switch              a QPSK (64,57)^2 and a 16APSK (64,57)^2 burst whose captures straddle a
                             switch to ring ratio 64, loop shifts 0 and 1, one iteration and zero alpha
                             and beta: both decode with their payloads
code_switch                  eight bursts of codes 1, 4 and 6 in all three modulations on four carriers,
                             all waiting behind a stalled switch when a switch gives those codes
                             other geometry: no header before the switch, every burst decoded with its
                             payload by the code of its own window, CNT_DECODED = 8
uw_switch                    four bursts 40 samples apart, one a carrier, all open when a switch to new
                             symbols for uw 2 and 3 and UW_THRESHOLD 150 comes 64 cycles after the
                             second detection request: the model's status for each burst, at least
                             one decoded and at least one not detected
uw_switch_inflight           a QPSK (32,26)^2 burst of uw 2 on carrier 6 whose capture straddles a tick
                             8,000 cycles after the first; new symbols for uw 2 are committed 3,200
                             cycles after the first tick, and the switch is held not ready until 4,000
                             cycles after the second: decoded with its 81 payload bytes, freq_offset
                             within 32 of 0, esn0 within 6.75 dB of 25 dB, every field and unit value
                             equal to the C model
silent_window                a capture of zero samples beside one of noise, UW_THRESHOLD 0: the
                             silent one not detected, the noise one detected, CNT_NOT_DETECTED = 1
bias_write                   the notch_cw case with a bias of 400 written to every ksel 0 bin after the
                             first window opens and before any capture closes: the carrier 8 burst's
                             notch engaged at the planned bin, both bursts decoded, and the timing
                             offsets equal to the model's, which takes the new table
qpsk_beside_16apsk           the settings_switch pair with the QPSK burst at start 300 and no switch:
                             the qpsk_burst checks
order_random                 random plans on 32 carriers over 7 superframes (seed 1, another by
                             ``+order_seed``): random rates, enables, empty slots, plan errors, entries
                             not reached, windows opening before the tick, straddles, captures that
                             outlast the next superframe and end with cause 7 when a switch disables
                             their carrier (scrubbing off), repeated plans, a stalled superframe that
                             empties the job table and a superframe of long bursts that fills the
                             buffer; every capture detected (UW_THRESHOLD 0); one header per entry in
                             order with the plan's fields, causes 1 and 2 seen, cause 7 only for those
                             captures, no overlap, unsorted or lost drops, pages and jobs all free;
                             every record against the C model; a plan write held back by cause-2
                             headers of its bank delays the commit and the tick, and the stall ends
                             with the superframe's samples
order_random_seed_N          order_random with seed N; 2 and 3 run in ``make test``, and seeds 4 to 8
                             passed when run alone
tmr_traffic_seed2            tmr_traffic with another draw of registers, bits and cycles
sbe_MEMORY                   the multi_carrier case with single-bit errors planted one at a time in
                             words of one memory just after the design wrote them, at a random bit of
                             the codeword and a random cycle (plan entries of each carrier's last burst
                             and the active configuration words of the traffic carriers are planted at
                             the tick, page links only in links the front end has just written
                             into an open sample chain, and staging words only of carriers that the
                             plan and the beat counts place inside a capture with at least 64 samples
                             left); each error followed until CNT_SBE moves or
                             the word is written over, and the next one planted only once a read
                             word is written over (at most 20,000 cycles later); four must be read of
                             the words planted at the tick, two at least of the others; every record
                             equal to the C model's, the sbe flag included, the model knowing each
                             error and the job whose burst reads it, CNT_SBE exactly the errors read,
                             CNT_DBE, CNT_FATAL and
                             CNT_DROPPED 0, no TUSER error bit, and for burst data (buffer words and
                             check bits, staging word, LLR and extrinsic RAM) one to four headers with
                             sbe, for the staging word exactly on the bursts whose capture held an
                             error that was read; pages and jobs all free
dbe_MEMORY                   the multi_carrier case with one double-bit error in a live word of one
                             memory (retried when the word is written over unread). Data memories:
                             exactly one header with dbe, no drop, CNT_FATAL 0. Payload FIFO (two check
                             bits, so the data is intact): the TUSER error bit on exactly one record up
                             to its TLAST, CNT_FATAL 0. Control memories (page links, job table, plan
                             banks, carrier configuration, ingress, notch and sequencer contexts), hit
                             in the last burst of a random carrier: exactly one dropped header, with
                             cause 6 and ``dbe`` and, where the word names its burst, that burst's
                             carrier and plan index, CNT_CAUSE6 = 1, CNT_FATAL and IRQ_STATUS.FATAL
                             set, CNT_DBE = CNT_FATAL = 1. Every record equal to the C model's,
                             CNT_DBE exactly 1 for data memories too, pages and jobs all free. The C
                             model is told of the error and predicts the hit burst too (the TUSER
                             error bit included), which is compared in full with its job request,
                             close and detection report, except in staging and extrinsic, whose
                             flipped data bits the model does not follow, so the hit record is
                             compared on its plan fields. Contexts:
                             the hit burst is the one whose capture the plan
                             and the carrier's beat count place around the error,
                             and it alone carries dbe, with CNT_DBE and CNT_FATAL exactly
                             1. Carrier configuration: CNT_DBE and CNT_FATAL
                             exactly 1, and CNT_DISABLED equal to the hit carrier's beats after the
                             error, or one less where a beat finds it. Page links: the error goes into
                             a link the front end has just written into an open sample chain, the drop
                             is of that chain's carrier, and exactly the pages behind the link in the
                             chain as written stay owned
sbe_cwset                    the multi_carrier case with a single-bit error planted in the decoder
                             settings row of each of the first four jobs just after its grant: CNT_SBE
                             rises by exactly 4 (each row counted once, at its hand-over), CNT_DBE and
                             CNT_FATAL 0, no header with dbe, no drop, no TUSER error bit, every record
                             equal to the C model's, pages and jobs all free
dbe_cwset                    as sbe_cwset with a double-bit error in the row of one of the first four
                             jobs: CNT_DBE rises by exactly 1, CNT_FATAL 1, IRQ_STATUS.DBE and FATAL
                             set, exactly one header with dbe and it is that job's burst, dropped
                             with cause 6, every record equal to the C model's
dbe_cwset_long               the multi_carrier case with long_code and short_rows[5] flipped in the
                             decoder settings row of the first (64,57) job, checked set before the
                             flip: the hit burst alone carries dbe and is dropped with cause 6, no
                             payload and zero iterations, timing, frequency and Es/N0; CNT_DBE rises
                             by exactly 1, CNT_FATAL, CNT_DROPPED and CNT_CAUSE6 1, IRQ_STATUS.DBE and
                             FATAL set, no TUSER error bit, every record equal to the C model's,
                             pages and jobs all free
dbe_cwset_short              as dbe_cwset_long on the pipeline_upset case, in the row of the first
                             (32,26) job (long_code checked clear before the flip), so a short code
                             is read as long
dbe_ccfg_switch              ten runs, each a noise capture on carriers 9 and 22 and a double-bit
                             error planted in carrier 9's active configuration word two cycles before
                             its 251st sample, with a commit pending and the tick sampled from one
                             cycle before to eight cycles after the beat that finds the error
                             (``+switch_offset=N`` runs one): carrier 9 dropped with cause 6 and dbe,
                             carrier 22 undisturbed, and after the switch the word in the new shadow
                             bank reads as zero without PSLVERR, with CNT_DBE, CNT_FATAL and
                             CNT_CAUSE6 exactly 1; every record against the C model, which is told
                             of the error
staging_race_sbe             eight noise captures of carrier 12 with scrubbing at SCRUB_INTERVAL 0;
                             halfway into each, with the carrier quiet, a single-bit error planted
                             in its staging word after one token, and a sample aimed to enter stage
                             1 one to eight cycles after the next token of the carrier, found from
                             the tokens of the carriers before it (both entry cycles are checked):
                             CNT_SBE rises by exactly 1 each time, every header carries sbe, CNT_DBE,
                             CNT_FATAL and CNT_DROPPED 0, records against the C model except sbe
staging_race_dbe             as staging_race_sbe with double-bit errors: CNT_DBE rises by exactly 1
                             each time, every header carries dbe (compared with the model on its plan
                             fields), CNT_SBE and CNT_FATAL 0, no drop
sweep_no_sample              over two superframes of one plan, carrier 4 enabled but never served,
                             carrier 11 disabled with eight entries, carrier 25 with an entry past
                             its 600 samples and carrier 17 with six entries past its 50 and then 2
                             samples: one dropped header per entry and superframe, cause 10 for
                             carriers 4 and 11 and 9 for the others, with the slot of its own
                             superframe, after that superframe's capture and before the next
                             superframe's headers; PLAN and PLAN_INDEX writes to the swept bank
                             right after the tick that switches away from it end with PSLVERR and
                             change nothing, and a write after the sweep is taken; CNT_DROPPED 34,
                             CNT_CAUSE2, CNT_CAUSE7, CNT_DISABLED and CNT_LOST 0, pages and jobs
                             all free; every record against the C model
dbe_plan0_seed2              dbe_plan0 with fault seed 2, whose two flipped bits (21 and 28) give the
                             entry a start the superframe never reaches, so the drop must not wait
                             for it: the same checks as dbe_plan0
dbe_job_seed3                dbe_job with fault seed 3, which flips bits 1 and 19 of the last column
                             of job 5's row: the same checks as dbe_job
dbe_ctx_disable              three carriers in noise captures of the (32,26) code with scrub tokens
                             after four idle cycles; with the beats stopped inside the captures, a
                             double-bit error in the ingress context of carrier 6 and one in context
                             A of carrier 20, both found by tokens (CNT_DBE and CNT_FATAL 2), then a
                             switch that disables both: one dropped header each with cause 6 and dbe,
                             CNT_CAUSE7 0, carrier 9 undisturbed, and after a further switch carrier
                             20 captures again; every record equal to the C model's, which is told
                             of both errors, pages and jobs all free
dbe_seq_ctx_early            a double-bit error in context A of carrier 5 sixty samples into a noise
                             capture, before its detection request: one dropped header of cause 6
                             with dbe, equal to the C model's record. The next superframe's 127
                             short entries (cause 5) take every other job, so the capture after them
                             gets the hit capture's job, which the test checks, and its record must
                             arrive and equal the C model's; pages and jobs all free
dbe_stall_full               the first 70,000 samples of each carrier of empty_slots with the switch
                             holding ready low until 62,000 samples after the tick
                             (``+stall_samples``), so the buffer fills;
                             a double-bit error then planted in a word of the extrinsic and decision
                             RAM that the decoder writes, else (as in the default run, where the
                             decoder waits on egress) a decision word of the held codeword, and the
                             switch released 2,000 cycles later: exactly one header with dbe, at
                             least one buffer-full drop and CNT_CAUSE1 equal to their count, no other
                             drop cause, CNT_DBE = 1, CNT_FATAL 0, the other records equal to the C
                             model's (drops
                             on their plan fields), pages and jobs all free
tmr_units                    tmr_traffic with the upsets dealt to the eleven units in turn, 30 each:
                             every switch beat equal to the clean run's, each upset adding exactly one
                             to CNT_TMR, pages and jobs all free. tmr_traffic draws from all 1,176
                             register copies, of which the demapper holds 3, so a run of 300 misses
                             the demapper about half the time
===========================  ================================================================================

The tests of the buffer's watchdogs (doc/interface.rst, Watchdogs) plant the
errors that leave a job waiting for one of its own events, and tell the C model
of each one, so every record is compared with it, the ended burst included.
Each test stalls the switch from the first beat until 32,768 cycles after the
error, so the job is ended while later headers wait behind it, and checks one
header per planned burst in order and every page and job free 4,000 cycles
after the drain, once the reclaim walk has run.

=====================  ==============================================================================
Test                   Checks
=====================  ==============================================================================
hang_event             the multi_carrier case with two data bits flipped in the third detection
                       result written to its event queue and two in its key word (another event
                       with ``+hang_event=snap``, ``close``, ``tr`` or ``cr``): that job alone
                       ends with one dropped header of cause 11 without ``dbe``, the other seven
                       decoded; CNT_DBE = 2, CNT_FATAL = CNT_STALLED = CNT_DROPPED = 1,
                       CNT_STALE = 0, WDOG_PEAK_TR = 16,383 and the other peaks below their
                       bounds. Every test of this table also reads the WDOG_PEAK registers
                       against the largest counts seen at the buffer's ``o_wdog_count``
hang_uw_req            as hang_event with two data bits flipped in both the request word and the
                       tag word of the third detection request: no report for that request, one
                       dropped header of cause 11 without ``dbe``, CNT_DBE = 2, CNT_FATAL =
                       CNT_STALLED = 1, WDOG_PEAK_TR = 16,383
hang_link_write        as hang_event with one page bit and one next-page bit flipped in the
                       second capture link write and two bits in each of its two key words: the
                       burst of the carrier that filled the page (known from the capture words
                       written into it) dropped with cause 6, ``dbe`` and zero figures, CNT_DBE
                       = 3, CNT_FATAL = CNT_CAUSE6 = CNT_DROPPED = 1, CNT_STALLED = 0, no
                       watchdog at its bound; the stored samples and symbols of every other
                       burst equal to the model's, so no burst reads another's samples
hang_unserved_carrier  noise captures of 2,240 symbols on carriers 6, 9 and 20 from sample 500,
                       a switch to an empty plan bank at sample 2,600, then carrier 9 left
                       without a beat until a second tick while the other two end their
                       captures, then every carrier served again: no header of carrier 9 before
                       the second tick, then exactly one, dropped with cause 10, the other two
                       not dropped, CNT_DROPPED = 1, CNT_DISABLED = 0, no watchdog at its
                       bound, no switch stall
hang_late_event        the plan of stall_jobs over three superframes at 60 % switch ready, no
                       stall: the fifth close written to its event queue is lost with its key
                       word, and a watchdog ends its job (cause 11). Once the job is granted
                       again, the close of its new use is replaced in the queue by the raw entry
                       and key word of the lost close, which carry the old generation bit. The
                       old close must be discarded and counted, so the new use gets no close and
                       is ended with cause 11 too, where a merged old close would have given it
                       a normal header. While an ended job holds the egress head, later windows
                       may find no job (cause 2, taken from the grants). CNT_STALLED = 2,
                       CNT_STALE = 1, CNT_DBE = 2, CNT_FATAL = 1, CNT_DROPPED = 2 plus the
                       cause 1 and 2 drops, a watchdog peak at its bound minus one
=====================  ==============================================================================

The soak tests combine in one run the conditions that software and the
channelizer may create together, and end only when every planned burst is
accounted for. Each one waits at most a fixed number of cycles after its last
sample for the headers. It then requires one header per planned burst in order
within each carrier, CNT_LOST = 0, the four status counters adding up to the
headers seen, ``COMMIT.PENDING`` clear, the WDOG_PEAK registers below their
bounds (the timing one at 16,383 where a watchdog ending is planted) and every
page and job free. Every record is compared with the C model.

===================  ================================================================================
Test                 Checks
===================  ================================================================================
soak_random          the order_random plans over 6 superframes (its own seed), with two carriers
                     left without a beat for a whole mixed or calm superframe while they stay
                     enabled: one whose capture straddles the tick into it and stays enabled at
                     the next switch, whose capture ends with cause 10, and one that starts
                     afresh; every entry of both in that superframe dropped with cause 10 (any
                     drop after a busy superframe). The third detection result written in the
                     stalled superframe is lost with its key word and the job ended by the
                     timing watchdog (cause 11, CNT_STALLED = 1); cause-2 holds refuse plan
                     writes, which are retried. The last superframe ends at a tick into an
                     empty plan
soak_random_seed_N   soak_random with seed N; 2 runs in ``make test``
soak_run_pause       captures of 2,240 symbols on carriers 3, 11, 17 and 25 from samples 300 and
                     5,000 of 7,000, so the second straddles a switch that clears CTRL.RUN and
                     disables carrier 11; two superframes without RUN with one entry on each
                     other carrier while the channelizer keeps sending and the switch is
                     stalled, then a switch that sets RUN and enables carrier 11 again, one
                     entry each at sample 300, and a switch to an empty plan. The straddling
                     captures dropped with cause 10 (carrier 11 with any cause), the entries
                     of the superframes without RUN swept with cause 10 under their own slots,
                     the entries after RUN is set not dropped. ``+soak_pause_carriers=17``
                     runs the same on the listed carriers only
unserved_resume      a capture of 2,240 symbols on carrier 25 from sample 5,000 of 7,000, open at
                     a tick; no sample of the carrier until the next tick, then samples again
                     from its first beat cycle after it, with an entry at sample 300. The
                     open capture dropped with cause 10, the new entry captured
===================  ================================================================================

The memory of an ``sbe_`` or ``dbe_`` test is one of buffer_data, buffer_check, link,
job, plan0, plan1, llr, extrinsic, payload, ccfg, ingress_ctx, notch_ctx,
seq_ctx and staging. The tests find the RAM model arrays by instance name and
flip bits only inside the codeword of each macro column (for example 216 of the
256 job-table bits).

Tests that fail stay in ``dv/tb/tests.txt`` and are listed in
``dv/known_failures.txt`` with the reason.

=============  ====================================================================================
Unit test      Checks
=============  ====================================================================================
tpc_decoder    decoded codewords and hard-decision tiles against a model of the decoder page;
               back-to-back (64,57)^2 codewords at four iterations, random schedules, noise,
               shortening, early stop, stalls, dbe flags, a reset in mid-codeword, the 256-cycle
               clear before the first codeword, and one scrub pass over the idle RAM that repairs
               and counts a planted single-bit error and leaves a double-bit error uncounted; then 48
               codewords at high SNR, most of them stopping early, back to back with egress
               at full rate, and some held at o_done, paused between tile rows or released
               late; then 12 unshortened (64,57)^2 codewords at high SNR behind an egress
               that pauses an odd number of cycles after every tile row, so each first
               pass waits on egress between its lines. For every codeword the LLR tile
               reads must number at least h and fewer than h + 1 times the tiles of the
               matrix, h being the model's half-iterations
notch_bank     the front-end pipeline entry by entry against a model, scrub tokens, residual tone
               2,000 to 2,500 samples after an interferer starts, chirp suppression, a reset in
               mid-traffic, and six tones with CONV_ENGAGE 250, just under the convergence
               measure of a settled zero, so the rounding of the zero average decides the
               engage sample
cr_reader      the chain reader of carrier recovery on 70 bursts of 0 to 9 pilot blocks over random
               page chains, with random request acceptance, read latency of 2 to 8 cycles and a
               random issue stage: the words in the processing order with their first and last
               entries, every page that holds an entry freed exactly once, every link read exactly
               once and no voter disagreement
burst_buffer   page bookkeeping, job order and drop runs against a model of the buffer page, with
               capture, detector, timing and carrier clients; drop runs of one carrier requested
               in consecutive cycles, with the records in use compared with the model's count;
               a run over two ticks with a whole superframe read through a plan index model, a
               record taken 256 superframes after the job, all 33 records in use and two lost
               headers; random traffic walks every carrier through three entries of every
               superframe, sweeping those a tick has ended, so every whole superframe of a run
               holds exactly its dropped entries, and both hold bits are high while any dropped
               header waits;
               in random traffic up to four timing
               results report a broken page link, and each such burst gets a dropped header with
               cause 6, is not handed to carrier recovery and has its symbol pages freed; lost
               job-table events, key word errors and job-row errors between a close and the
               timing result, each with one header of cause 6, all pages back after the reclaim
               walk and the error pulses equal to the injected errors; a single and a double
               error put on a detector read's ram output, each counted once and written back,
               so the next read finds the word clean or marked and counts nothing
uw_correlator  the request queue filled with 32 waiting requests and the spill queue behind it,
               with single and double errors in request, tag and spill words; one result per
               request to its job and carrier, results in order, exact error pulses
seq_ctx_c      400 writes and reads of the sequencer's context C rows with 0 to 4 bits flipped
               between the encode and the write: corrected rows, a lost row replaced by the reset
               row with the ownership bits of the second code, the reset row when both codes are
               lost, and exactly one error pulse for each code found with an error
=============  ====================================================================================

Timing-bias sweep
-----------------

``make sweep-timing`` runs the timing_point tests over the notch frequency
outside CI, both signs of a frequency in one run, and prints one row per
contraction, burst length and frequency with the burst count, mean,
standard error, spread, slips and CRC failures and the result of the target
check of timing_bias_a. The default points are 0, 0.05, 0.1, 0.15, 0.2, 0.22
to 0.28 in steps of 0.01, 0.3, 0.35 and 0.4 cycle per sample on both sides of
the centre, and ``SWEEP_POINTS`` picks others. ``SWEEP_KSEL`` picks the
contraction factors (0 by default) and ``SWEEP_LENGTH`` the burst lengths:
530 (code 4, the default), 2240 (code 0, the longest QPSK burst of the code
table) or 2560 symbols (the code 0 bursts in plan entries of 2,560 symbols,
the longest entry). ``SWEEP_LOOP2`` gives the timing loop shifts of the
averaging window (for example ``SWEEP_LOOP2="3 15"``), which are otherwise
those of the rest of the burst, 3 and 13. ``make sweep-timing-model`` runs
the same cases through the C model's case runner (``build/model/model_run
-c`` with the bias table and the loop shifts) instead of the testbench,
which takes a few seconds a case once the case is written, and
``SWEEP_TABLE`` gives it another bias table. The sweep fails when a
requested point has no row, when a row has fewer than 100 bursts, when a
line that names a timing point cannot be parsed, or when a run ends with an
error other than the mean and standard error checks of its points (a crash,
a watchdog, a model mismatch). The logs are kept in ``build/logs/sweep`` and
``build/logs/sweep-model``, with the window shifts and the table in the
folder name when given.

No code of the table gives a burst longer than 2,240 symbols, and timing
recovery runs over n_symbols, so a 2,560-symbol entry has the loop and the
1,024-symbol window of the 2,240-symbol burst. Its capture ends with 320
symbols of noise, and the AGC commits its estimate of that tail, so every
later capture of the carrier opens about 10 dB above ``agc_target`` and
clips. On ``timing_point_max_m250_p250`` 92 of the 104 bursts of each side
failed their CRC and 91 slipped (mean -6.5 symbols), so the timing figures
below use 2,240-symbol entries.

The table below gives ``make sweep-timing-model`` on the C model of commit
ddc28da, 104 bursts a point with a CW 30 dB above the burst at 10 dB Es/N0.
Mean and standard error (SE) are of the reported less the true timing offset
in symbols. A point meets the target when the mean is under 0.01 and the SE
under 0.0033. The band-edge points are 0.22 to 0.28 cycle per sample on both
sides (fourteen a row). The controls are 0.18 to 0.21 and 0.29 to 0.32 on
both sides for ksel 0 and 1 at 530 symbols, 0.19 to 0.21 and 0.29 to 0.31
for ksel 2 at 530 symbols and 0.20, 0.21, 0.29 and 0.30 for ksel 0 at 2,240
symbols. Window shifts 3, 13 are the reset values and 3, 15 the best second
pair found.

======  ======  =============  =============  ===========  ================  ===============  =======
ksel    Length  Window shifts  Band edge met  Controls     Worst mean        Worst SE         Slips
======  ======  =============  =============  ===========  ================  ===============  =======
0       530     3, 13          2 of 14        16 of 16     -0.0180 (+0.24)   0.0073 (+0.25)   0
0       530     3, 15          3 of 14        16 of 16     -0.0175 (+0.24)   0.0073 (+0.25)   0
0       2240    3, 13          2 of 14        7 of 8       -0.0347 (-0.24)   0.0063 (-0.25)   0
0       2240    3, 15          2 of 14        7 of 8       -0.0310 (-0.24)   0.0059 (-0.25)   0
1       530     3, 13          1 of 14        8 of 16      +0.0176 (-0.26)   0.0066 (+0.26)   0
1       530     3, 15          1 of 14        8 of 16      +0.0176 (-0.26)   0.0065 (+0.26)   0
1       2240    3, 13          1 of 14        not run      -0.0214 (+0.23)   0.0102 (+0.28)   1
1       2240    3, 15          1 of 14        not run      -0.0195 (+0.23)   0.0102 (+0.28)   1
2       530     3, 13          0 of 14        5 of 12      -0.0204 (+0.23)   0.0121 (-0.27)   3
2       530     3, 15          0 of 14        5 of 12      -0.0202 (+0.23)   0.0121 (-0.27)   3
2       2240    3, 13          0 of 14        not run      -0.0492 (-0.28)   0.0290 (-0.28)   30
2       2240    3, 15          0 of 14        not run      -0.0481 (-0.28)   0.0287 (-0.28)   31
3       530     3, 13          0 of 14        not run      +0.0476 (-0.28)   0.0284 (-0.28)   43
3       530     3, 15          0 of 14        not run      +0.0471 (-0.28)   0.0284 (-0.28)   43
3       2240    3, 13          0 of 14        not run      +0.1922 (-0.27)   0.0712 (-0.28)   251
3       2240    3, 15          0 of 14        not run      +0.1757 (-0.27)   0.0717 (-0.28)   248
======  ======  =============  =============  ===========  ================  ===============  =======

Worst mean, worst SE and slips are of the band-edge points. The controls
missed are 0.29 to 0.32 on both sides for ksel 1 at 530 symbols (SE 0.0038
to 0.0050, means up to 0.0107), 0.29 to 0.31 on both sides (SE 0.0079 to
0.0114) and -0.21 (mean -0.0113) for ksel 2 at 530 symbols, and +0.21 for
ksel 0 at 2,240 symbols (mean -0.0107, SE 0.0019).

The second pair was chosen on the 2,240-symbol points of ksel 0 and 1, where
3 and 15 (3 and 14 give the same records) moved the worst means from -0.0347
to -0.0310 (ksel 0) and from -0.0214 to -0.0195 (ksel 1) without a slip,
while a wider proportional shift slipped (2 and 13 to 15: 21 to 25 slips in
each ksel), a narrower one moved the means away from zero (4 and 14: -0.0365,
5 and 15: -0.0476 at -0.24) and 3 and 12 slipped 12 to 30 times. With ki at
14 or above the integral update rounds to zero for nearly every error, so
the pair holds the integrator in the window. No pair changed the SE by more
than 0.0005.

A bias table that includes the response of the LMS zero to the burst
(``doc/units/timing.rst``, Loop filter) was weighed with ``SWEEP_TABLE``, from
``python3 gardner.py --lms-step 0.017354 --out ...`` in ``dv/py`` with the
reset loop shifts:

======  ======  =============  ================  ===============
ksel    Length  Band edge met  Worst mean        Worst SE
======  ======  =============  ================  ===============
0       530     5 of 14        -0.0094 (+0.27)   0.0076 (+0.25)
0       2240    5 of 14        -0.0283 (+0.25)   0.0065 (-0.25)
1       2240    3 of 14        -0.0133 (+0.23)   0.0103 (+0.28)
2       2240    0 of 14        -0.0562 (-0.28)   0.0293 (-0.28)
3       2240    0 of 14        +0.1769 (-0.27)   0.0699 (-0.28)
======  ======  =============  ================  ===============

Against the table of ``dv/tests/cases`` it brings every mean of ksel 0 at 530
symbols under 0.01 (from -0.0180 at +0.24 to -0.0091), and moves the
2,240-symbol means of ksel 0 and 1 by 0.006 to 0.013 symbol towards zero at
every band-edge point but +-0.25, where the shift is zero. The points it does not turn into passes miss on the SE, and
at 2,240 symbols next to +-0.24 also on a mean that the open loop does not
show (``doc/units/timing.rst``, Loop filter). For ksel 2 and 3 the slips
dominate.

A 2,240-symbol point of eight bursts a carrier opens 26 captures of 71 pages
at once, more than the 1,280 pages of the buffer, so the testbench drops
bursts there and those points run on the case runner only, which does not
model the buffer's size. The points of ``make test`` with fewer bursts a
carrier send the odd carriers after the even ones. Not run: the controls of
ksel 3, of ksel 2 at +-0.18 and +-0.32 and of ksel 1 to 3 at 2,240 symbols,
the LMS table at 530 symbols for ksel 1 to 3, and the second pair and the
table on ``make sweep-timing`` (RTL). With ksel 3 the notch leaves enough of the
interferer that every 2,240-symbol burst fails its CRC and 3 to 51 bursts a
point slip. Away from the edge the 2,240-symbol bursts of ksel 0 at +-0.1
met the target at commit a4e37b9 (mean -0.0011 and -0.0013, SE 0.0017 and
0.0021).

Es/N0 of the whole block
------------------------

``make esn0-top`` builds ``ESN0_SEEDS`` cases (100 by default, from seed 100)
like that of esn0_accuracy with ``dv/py/terminal.py`` and runs each through the
C model of the whole block (``build/model/model_run -c``) with the register
settings of the traffic tests. It prints, per setting and Es/N0, the bursts,
those without a result and the mean, rms and largest error of the header
esn0, then the error from 10 dB up by start offset. It then sends 16APSK
bursts without a pilot block at nine fixed start offsets from -0.5 to 0.5
symbol, at 20 and 30 dB and four seeds, and prints by offset the UW
correlator's coarse frequency and the error of the header esn0, as sent and
recomputed from the unique word's symbols with the true frequency. A record
line it cannot parse, a planned burst without a record, or a recomputed
estimate that differs from the model's with the coarse frequency fails it.
Its figures are the top-level table of ``doc/units/carrier.rst``.

Chirp through the floating-point chain
--------------------------------------

``make chirp-float`` passes the samples of the notch_chirp case, with the
chirp at the amplitudes in ``CHIRP_AMPLITUDES``, through a floating-point
receiver (``dv/py/chirp_float.py``). It has a one-pole notch of the same
contraction whose zero follows either the normalized LMS gradient of the
front-end page without quantization or the chirp's own frequency, an AGC to
an rms of 32, the Farrow, Gardner and PI loop of the timing page without
rounding, phase from the unique word and pilot blocks with a
decision-directed loop, and the floating-point Chase-Pyndiah decoder. The
burst is taken to start on its planned sample. The notch is applied from the
first sample of the carrier and never released, because the engage and release
rules are not modelled.
Coverage
--------

``make coverage`` runs ``make test COVERAGE=1`` and then ``make
coverage-check``. With ``COVERAGE=1`` every testbench is built with
Verilator's line and user coverage (``--coverage-line --coverage-user``), and
each test writes its own data file, ``build/coverage/TEST.dat``. Line and
branch points are not built for ``dv/`` and ``rtl/macros/``
(``scripts/coverage.vlt``), which the check leaves out anyway, so the
testbench carries only its cover properties there. The check
(``scripts/coverage.py``) merges the files with ``verilator_coverage``, writes
``build/coverage/merged.info`` for lcov viewers and prints lines and branches
per RTL file and in total. Counts of one source point are summed over its
instances. A line is hit when any point on it is. Branches are the if and
else arms, the arms of the conditional operator and the case items.

The check fails when any of the following holds:

* lines of the RTL below 90 %, or branches below 90 %,
* a cover point of the testbench or the RTL never hit, other than the
  points listed with their reasons in ``UNCHECKED`` of the script (Cover
  points below),
* a test of ``make test`` that is not a known failure left no data file (a
  test that ends in ``$fatal`` writes none),
* no data, or a line of the merged file that the script does not parse.

Only files under ``rtl/`` are counted. These are left out:

==============================  ==========================================================
Excluded                        Reason
==============================  ==========================================================
``rtl/macros/``                 simulation models of the ASAP7 fakeram macros, not design
``dv/``                         testbench, bus-functional models and the C model
```ifndef SYNTHESIS`` and       assertions and proof helpers, whose failure branch never
```ifdef FORMAL`` blocks         runs in a passing test
functions called only from      they run at elaboration, so their lines are never hit at
parameter values (or from       run time (for example ``positions`` of the SECDED encoder
other such functions)           and ``hcol_table`` of ``tnd_tpc_pkg``)
==============================  ==========================================================

The script finds the last two kinds in the RTL sources itself, so a new
function or assertion block needs no entry.

The three unit testbenches alone (``make unit-burst_buffer unit-notch_bank
unit-tpc_decoder COVERAGE=1``, then ``python3
scripts/coverage.py --partial``) give the figures below for the 26 RTL files
they compile. These are not the sign-off figures, which come from the whole
suite. The files below 90 % in this subset are listed.

================================  =================  =================
File                              Lines              Branches
================================  =================  =================
``tnd_buffer_scrub.sv``           17/27, 63.0 %      5/16, 31.2 %
``tnd_page_alloc.sv``             134/160, 83.8 %    44/58, 75.9 %
``tnd_scrub_visit.sv``            35/41, 85.4 %      12/13, 92.3 %
total of the 26 files             1520/1586, 95.8 %  560/604, 92.7 %
================================  =================  =================

Cover points
~~~~~~~~~~~~

The cover points are cover properties of ``dv/tb/tnd_cover.sv``, which is
bound into ``tnd_top``. A header is taken at the first beat of a record on the
switch port.

==============================  ==================================================================
Point                           Condition
==============================  ==================================================================
``c_status_*``                  a header with each status (decoded, CRC failed, not detected,
                                dropped)
``c_cause_*``                   a dropped header with each cause 1 to 9
``c_short_*``, ``c_long_*``     a decoded header of each modulation (QPSK, 8PSK, 16APSK) with a
                                short and with a long code
``c_sbe_*``, ``c_dbe_*``        a single-bit and a double-bit error event of each protection
                                source that owns a SECDED memory (ingress, notch bank, burst
                                detector, burst buffer, codeword assembly, decoder, egress,
                                scrubber), and of each memory and queue in the table below
``c_scrub_*``                   a scrubber visit of each of the eight targets (the carrier
                                configuration is scrubbed inside the control unit, and its visit
                                is taken there)
``c_switch_straddle``           a plan bank switch while a granted capture is still open
``c_stall_no_job``              a window open refused for want of a job while the switch holds
                                ready low with data waiting (R6)
``c_start_zero``                a job granted to a plan entry at start 0 (R5)
``c_partial_pilot_group``       a job whose data length is not a multiple of 256 symbols (R7)
``c_page_grant_run``            capture page grants on 32 consecutive cycles (R8)
``c_payload_dbe_beat``          a beat with the uncorrectable-error bit of TUSER (R10)
``c_pipeline_upset``            a register upset reported by ingress, notch bank or detector (D4)
``c_wdog_carrier_margin``       the carrier watchdog's count at 4,600, about its largest in
                                top-throughput (4,639 of its bound of 65,536) (R12)
``c_wdog_egress_margin``        the egress watchdog's count at 1,300, about its largest in
                                top-throughput (1,396 of 65,536) (R12)
==============================  ==================================================================

Each point is a cover property of its own. Verilator merges the points of a
generate loop into one, so the points are written out one by one.

The error points of a memory or queue are taken where its reader counts the
error, from the terms of the unit's error count, so a word read but not used
is not taken. They name signals inside ``tnd_top`` by hierarchical name. A
point bound into a shared module such as ``tnd_ecc_fifo`` would not do,
because Verilator sums the points of every instance of a module into one.
Each condition is registered in ``tnd_cover`` and the register is covered,
because the logic fed by a public memory array settles only after the
concurrent properties have sampled it (see Testbench). Sampled directly, the
queue conditions of ``top-queue_sbe`` were missed although the design counted
every planted error.

Errors that only the scrubber finds are taken by ``c_sbe_scrub`` and
``c_dbe_scrub``. No test reaches 20 of these points yet (both points of
``bias``, ``uw_spill``, ``prefetch``, ``free_job``, ``order_link``,
``burst_id``, ``drop_run`` and ``write_key``, and the ``c_sbe_`` points of ``job_event``,
``job_event_key``, ``link_write`` and ``free_queue``). The check reads them
and prints them with their reasons, but they do not fail it
(``doc/known_issues.rst``).

====================  ============================================  ==========================================
Points                Memory or queue                               Taken at
====================  ============================================  ==========================================
``*_ccfg``            carrier configuration                         a counted front-end or APB read
``*_ingress_ctx``     ingress context                               a read of a valid pipeline entry
``*_notch_ctx``       notch context                                 a read of a valid pipeline entry
``*_plan``            plan banks                                    a counted read of the sequencer, the sweep
                                                                    or the table window
``*_seq_ctx_a``       sequencer context A                           a read by a visit
``*_seq_ctx_c``       sequencer context C, both codes of a row      a read
``*_staging``         staging word                                  a read whose word is used
``*_uw_request``      UW correlator request word                    the word leaving the queue
``*_uw_tag``          UW correlator tag word                        the word leaving the queue
``*_uw_spill``        UW correlator spill requests                  the word leaving the queue
``*_buffer_word``     buffer symbol words (data and check RAM)      a read in stage 2
``*_read_request``    buffer read requests of the three clients     the word leaving the queue
``*_write_data``      buffer symbol write data                      the word leaving the queue
``*_write_address``   buffer symbol write address                   the word leaving the queue
``*_write_key``       buffer symbol write key                       the word leaving the queue
``*_page_link``       page links                                    a refill read or a link read of timing or
                                                                    carrier recovery
``*_prefetch``        prefetch FIFO                                 a page grant (sbe) or a discarded head (dbe)
``*_link_write``      link write queues and their key words         the word leaving the queue
``*_free_queue``      free queues                                   the word leaving the queue
``*_job_row``         job table row                                 a merge read
``*_free_job``        free-job FIFO                                 a job grant (sbe) or a discarded head (dbe)
``*_job_event``       job table event queues                        the entry leaving the queue
``*_job_event_key``   key words of the job table events             the entry leaving the queue, or dropped
                                                                    with its key word
``*_order_link``      order queue links                             a read by dispatch
``*_burst_id``        burst identities of the order queue           the release of the job by egress
``*_drop_run``        drop run records                              a drop or a seal read
``*_bias``            timing bias table                             a lookup, APB or scrub read
``*_cr_symbol``       carrier recovery symbol queue                 the symbol leaving the queue
``*_cwset``           decoder settings memory                       the hand-over of the codeword
``*_llr``             LLR memory                                    a tile read by the decoder
``*_extrinsic``       extrinsic and hard-decision RAM               a read by the decoder or egress
``*_rin``             decoder Rin store                             a read by the output stage
``*_payload``         payload FIFO                                  a beat read
====================  ============================================  ==========================================

The following points of the test plan are reached by the tests but are not
yet written as cover properties:

* APB access in the first cycle after reset, back-to-back accesses, table wait
  states, each PSLVERR cause, commit in the tick cycle and in the cycle after it,
* a shadow switch with and without a pending commit,
* reset during an APB access and during channelizer traffic,
* switch backpressure at 60 % and 70 % ready,
* a capture closed by a scrub token of a disabled carrier,
* a not-detected capture followed by a burst on the same carrier,
* the review cases R1, D1, D2 (other than cause 7 itself), D3, D5 and D6.

Formal
------

``make formal`` runs every task of every ``dv/formal/*.sby`` with SymbiYosys,
reading the RTL through ``read_slang``. ``read_slang`` defines ``SYNTHESIS``,
so the concurrent assertions of the RTL are left out, and the voter tasks
define ``FORMAL`` to take in the checks of ``tnd_tmr_reg``. A task passes
only when ``sby`` ends with PASS. A failed, unknown or timed-out task fails the
target. The properties are immediate assertions, so the history they need is
kept in helper registers. A proof task (``mode prove``) is a k-induction of
the given depth and holds for every cycle from reset, while a bounded task
checks the given number of cycles from reset.

``taskset -c 0-5 make formal JOBS=2`` took 1.96 minutes of wall time and
2.1 processor minutes at commit f9e0ade, on the shared machine at a load
average of about 20 on 8 cores. At commit 9391b60, before the induction of
the FIFO tasks, the poison tasks and the change of solvers, it took 3.4
minutes and 4.0 processor minutes at a load average of 4 to 18. An earlier
run of the same files at a load average of about 23 took 3.5 minutes, so
the time depends mostly on the load of the machine.

===========================  ============================  ==================  ==================================
Task                         Module and size               Depth               Property
===========================  ============================  ==================  ==================================
``tmr_reg_bit``              ``tnd_tmr_reg``, 1 bit        proof (induction)   voter masking and repair
``tmr_reg_word``             ``tnd_tmr_reg``, 16 bits      proof (induction)   voter masking and repair
``tmr_fifo_depth3``          ``tnd_tmr_fifo``, 3 x 4 bits  proof (induction)   voter masking and repair of every
                                                                               register in the FIFO
``tmr_fifo_depth4``          ``tnd_tmr_fifo``, 4 x 4 bits  proof (induction)   as above
``fifo_depth4``              ``tnd_fifo``, 4 x 4 bits      proof (induction,   count, flags, and order and data
                                                           10 cycles)          of a watched word
``fifo_depth5_out_reg``      ``tnd_fifo``, 5 x 4 bits,     proof (induction,   as above
                             registered head               10 cycles)
``page_alloc_bmc``           ``tnd_page_alloc``, 3 pages,  bounded, 17 cycles  page ownership, the clear rule
                             prefetch depth 2                                  of grants, and the broken link of
                                                                               a granted page
``page_alloc_cover``         as above                      cover, 16 cycles    reach of the bound
``page_alloc_return``        ``tnd_page_alloc``, 2 pages,  bounded, 19 cycles  as ``page_alloc_bmc``, and a freed
                             prefetch depth 2                                  page is granted again after a wait
``page_alloc_return_cover``  as above                      cover, 18 cycles    reach of the bound
``page_poison_prove``        ``tnd_page_alloc``, 3 pages,  proof (induction,   poison write in the cycle after
                             prefetch depth 2, every       6 cycles)           the refill read
                             input free
``order_queue_bmc``          ``tnd_order_queue`` with      bounded, 10 cycles  header order and completeness of
                             dispatch, drop runs and                           each carrier, stalled headers
                             watchdogs, full size, 2                           included, release of busy jobs,
                             carriers and 4 jobs                               watchdog endings of busy jobs,
                             exercised, watchdog bounds                        progress of the queue head
                             1 to 3
``order_queue_cover``        as above                      cover, 12 cycles    reach of the bound
===========================  ============================  ==================  ==================================

The task times of the run at commit f9e0ade are:

===========================  ======================  =======
Task                         Engine                  Seconds
===========================  ======================  =======
``tmr_reg_bit``              ``smtbmc yices``        2
``tmr_reg_word``             ``smtbmc yices``        1
``tmr_fifo_depth3``          ``smtbmc yices``        1
``tmr_fifo_depth4``          ``smtbmc yices``        1
``fifo_depth4``              ``smtbmc yices``        2
``fifo_depth5_out_reg``      ``smtbmc yices``        2
``page_alloc_bmc``           ``abc bmc3``            12
``page_alloc_cover``         ``smtbmc boolector``    27
``page_alloc_return``        ``abc bmc3``            39
``page_alloc_return_cover``  ``smtbmc boolector``    19
``page_poison_prove``        ``smtbmc yices``        3
``order_queue_bmc``          ``smtbmc boolector``    96
``order_queue_cover``        ``smtbmc yices``        25
===========================  ======================  =======

The voter proof starts from any state in which at most one copy differs from
the other two and then runs without upsets. It shows that the voted output
equals the two agreeing copies, that every copy holds the reset value, the
written value or the vote one cycle later, and that the error flag is clear
from then on. The proof was also run on two broken copies of
``tnd_tmr_reg.sv``, one voting from a single copy and one loading the input
instead of the vote, and failed on both. In every simulation the concurrent
assertions ``a_masked`` (two copies agree), ``a_vote`` (the voted output
equals the majority word when two copies agree) and ``a_repaired`` (a
disagreement lasts one cycle) of ``tnd_tmr_reg`` check the same.

The ``tmr_fifo`` tasks read ``tnd_tmr_fifo`` with ``FORMAL`` defined, so every
``tnd_tmr_reg`` inside it (the pointers and each word) starts with one copy
upset or none, all at once, and carries the voter assertions while the FIFO
drives its write enables and data. The FIFO reads only voted values, so its
outputs are those of the FIFO without the upsets.

The FIFO harness (``dv/formal/fifo_check.sv``) keeps its own count and
follows one word, picked at any push, to its pop. The user rule (no push
when full, no pop when empty) is an assumption here and the concurrent
assertions ``a_no_overflow`` and ``a_no_underflow`` in simulation. The
proof is a k-induction of 10 cycles. It closes because helper assertions tie
the FIFO's state to the harness:

* the count is at most the depth, and both pointers are below the depth,
* the write pointer is the read pointer plus the count, modulo the depth,
* the array word at the watched word's place holds the watched word,
* a registered head equals the array word at the read pointer while the
  FIFO is not empty.

The helpers read the pointers, the array and the head through hierarchical
references. The tasks were also run on four broken copies of
``tnd_fifo.sv``, and every run that the change affects failed: a count that
a pop does not lower (cycle 3, both tasks), a pointer that wraps one entry
late (cycle 6 at 5 entries, no change at 4), a registered head loaded from
the read pointer instead of the next entry (cycle 4), and a push written at
the read pointer (cycle 3, both tasks).

Page allocator
~~~~~~~~~~~~~~

``dv/formal/page_alloc_check.sv`` builds ``tnd_page_alloc`` with 3 pages, a
prefetch FIFO of 2 and link write and free queues of 3 entries, and plays
the owners of the pages. Reset is applied in the first cycle only. The
owners follow the client rules of the burst buffer:

* a page is freed only while owned, and each owned page is freed once,
* a free is one owned page, or two owned pages joined by a link write made
  in an earlier cycle, on any of the four free inputs (several in one cycle),
* a link write goes from an owned page to another owned page, once per page,
* client link reads and scrub visits come at any time after
  ``o_init_done``, to pages of the instance,
* the buffer clear advances by one page in any cycle and is done after the
  last page.

The harness asserts that no page is granted before ``o_init_done``, that a
granted page belongs to the instance, is not owned and is below the clear
page unless the clear is done, and that the two grants of one cycle differ.
A page handed to a second owner, or granted while an owner still holds it,
fails the check that a granted page is not owned.

It also asserts that a granted page reads as a broken link until its owner
links it. A client link read granted on an owned page for which no link
write has been presented since its grant must be answered two cycles later
with ``o_lrd_valid`` and ``o_lrd_dbe``. Without the poison write a granted
page would still hold its free list link to the next free page, so a
missing or late poison write fails this check. With the poison write
removed the task fails at cycle 11, and with the poison write moved behind
the client reads in the order of link RAM operations at cycle 13 (both found
with ``smtbmc``).

The bound is 17 cycles from reset. The ``page_alloc_cover`` task shows what
it reaches: both grants in one cycle at cycle 8 (the end of the
initialization), a free of a two-page chain at cycle 10, and a page granted
again after its free at cycle 13, one cycle later than before the poison
link write at refill, so every sequence up to three cycles past the first
reuse of a page is checked. A client read of such a page before its owner
links it is reached at cycle 14. One more cycle had not finished
after several minutes with ``abc bmc3``, and ``abc pdr`` had not converged
after six minutes. With ``smtbmc boolector`` the bmc task had only reached
cycle 17 after four minutes, so it stays with ``abc bmc3``. The cover tasks
run with ``smtbmc boolector``, which took 79 and 44 seconds for
``page_alloc_cover`` and ``page_alloc_return_cover`` where ``yices`` took
288 and 215, in separate runs on the shared machine at a load average of
about 30 on 8 cores.

The SECDED encoder and decoder are replaced by error-free stand-ins
(``dv/formal/secded_model.sv``), because their XOR trees slowed the solver
and no word is corrupted in this harness. The link RAM macro is replaced by a
model with the four words that the instance can address, which asserts that
no other address is used. The module takes ``N_PAGES`` and
``PREFETCH_DEPTH`` as parameters whose defaults are the ``tnd_pkg`` values.
At these defaults Yosys (``equiv_make``, ``equiv_simple``, ``equiv_induct``)
found the module equivalent to its version without the two parameters.

The task was also run on two broken copies of ``tnd_page_alloc.sv``: one
giving timing recovery the oldest page even when the capture side takes it in
the same cycle, and one that never marks the free list empty after its last
page. Both failed (at cycles 8 and 12). Planted fault 23 (``tnd_page_prefetch``
write pointer counting down) is not seen at this size, because with a
prefetch depth of 2 counting down and counting up give the same pointer.
A counterexample found by ``abc bmc3`` ends the task with ERROR rather than
FAIL, because ``yosys-witness`` fails to convert its trace. The target fails
either way, and the trace can be had by running the task with ``smtbmc``.

The ``page_alloc_return`` tasks build 2 pages and add one assertion. Once
8 cycles have passed without a grant, free or link write, after the
initialization and the clear, and while a page is not owned, a capture page
request is granted, and so is a timing recovery request made alone. The wait
is twice the page count plus four: a link write and a splice for each page,
then the refill read, its list update, the push and the grant. With 2 pages
the initialization ends at cycle 7, and the earliest request that can find a
freed page after the wait comes at cycle 17 (``page_alloc_return_cover``),
so the bound of 19 cycles checks this assertion in cycles 17 and 18 only. With
a wait of one cycle the task fails, as it should.

This harness does not cover upsets and memory errors, the reclaim walk
(``i_reclaim_req`` is held low), chains of more than two pages, a reset
after the first cycle, or the return of freed pages at 3 pages and more. In every simulation, at the full size, the ownership
shadow behind ``a_page_ownership`` checks the same rule and also the walk.

``dv/formal/page_poison_check.sv`` proves the poison write without a bound.
It builds the same 3-page allocator, leaves every input free (no client rule
is needed, and the reclaim walk and the clear inputs are free as well), and
asserts that the page a refill read pushes into the prefetch FIFO has the
poison page written to its link word in the next cycle. No word is corrupted
in this harness, so no scrub write-back can go first. The induction closes
at a depth of 2 already. The task uses 6, so that its base case reaches the
first refill reads. With the poison write removed, or moved behind the
client reads, it fails at cycle 5.

The same rules are concurrent assertions at the end of ``tnd_page_alloc``,
at the full size and on in every simulation:

=========================  ================================================
Assertion                  Rule
=========================  ================================================
``a_grant_clear_fe``,      a granted page is a page of the buffer and lies
``a_grant_clear_tr``       below ``i_clear_page`` unless ``i_clear_done`` is
                           set
``a_grant_pages``          the two grants of one cycle differ
``a_poison_write``         the page a refill read pushes into the prefetch
                           FIFO has the poison page written to its link in
                           the next cycle, or in the cycle after when a
                           scrub write-back goes first
``a_fresh_link_broken``    a client link read of an owned page for which no
                           link write has been presented since its grant is
                           answered with ``o_lrd_dbe``
``a_page_return_fe``,      after 88 cycles without a grant, free or link
``a_page_return_tr``       write, with the initialization and the clear
                           done and a page not owned, a capture request is
                           granted, and so is a timing recovery request
                           made alone
=========================  ================================================

The wait of 88 cycles gives one link RAM operation to every entry the link
write and free queues can hold (16 and 56) and 16 cycles to the refill. The
two return checks stop at the first double error or reclaim request until
the next reset, because either can lose pages.

How often these checks applied was counted once, in a copy of commit c156d09
with a counting block added to ``tnd_page_alloc`` (not committed). The table
gives the poison writes checked, the cycles in which a return check
applied, the reads checked by ``a_fresh_link_broken``, and the cycles with
two grants or with a grant before the clear was done:

=========================  ========  =======  ============  ==========  =========
Test                       Poison    Return   Read before   Two grants  Grants
                           writes    checks   first link    in a cycle  in clear
=========================  ========  =======  ============  ==========  =========
``top-qpsk_burst``         170       72       0             0           0
``top-throughput``         11,064    504      0             14          0
``top-empty_slots``        6,163     1,683    0             10          0
``top-stall_jobs``         750       105      0             0           0
``top-hang_link_write``    912       3        0             1           0
``top-buffer_dbe``         912       224      0             1           0
``unit-burst_buffer``      15,036    6        0             291         135
=========================  ========  =======  ============  ==========  =========

Every poison write came in the cycle after its refill read, never behind a
scrub write-back. No test reads the link of a granted page before its
owner's first link write, so ``a_fresh_link_broken`` is checked by the
formal task only. All of these tests pass with the new assertions at commit
c156d09 (``make top-NAME JOBS=2`` after ``make build-top JOBS=2``, and
``make unit-burst_buffer``).

Order queue
~~~~~~~~~~~

``dv/formal/order_queue_check.sv`` builds ``tnd_order_queue`` with its
dispatch, node trailers, drop run records and watchdogs at the sizes of
``tnd_pkg`` and ``tnd_buffer_pkg`` (32 carriers, 128 jobs, 32 run records,
160 nodes) and
plays the sequencer, the job manager and the three consumers. The harness
drives the request carrier, the granted and closed job numbers, the plan
index, the slot and the format from narrow inputs, so only these values
occur:

=========================  ==============================================
Field                      Values
=========================  ==============================================
carrier                    0 and 31
job number (grant, close)  0, 1, 126 and 127
plan_idx                   0 to 7
slot                       0 and 1
modulation, code, uw       QPSK or 8PSK, code 0 or 1, uw 0
bank, drop                 free
=========================  ==============================================

The watchdog bounds are set short through ``defparam``, so that a watchdog
can end a job within the bound:

==========================  =====  =========
Parameter                   Value  Design
==========================  =====  =========
``TR_BOUND``                3      16,384
``CR_BOUND``                2      65,536
``EG_EVENT_BOUND``          1      16,384
``EG_BOUND``                2      65,536
==========================  =====  =========

A timing wait of three cycles therefore ends its job, where the design
waits far longer, so the task sees no job dispatched to timing recovery
after such a wait. The egress watchdog with bound 1 ends a job in the first
cycle of its wait, which ``i_eg_idle`` decides.

Every other field of the request, close and row is free. The job flags of
the four jobs are free inputs within the rules below, and those of the other
jobs are held low, because no node of theirs can enter the queue. ``stall``
and ``gen`` are not free: the harness sets ``stall`` in the cycle after
``o_stall`` names the job and clears it at the grant, and inverts ``gen``
when a job with ``stall`` is released, as the job manager does. Reset is
applied in the first cycle only, and ``i_init_done`` is high from then on.
The harness follows the client rules of the burst buffer:

* a job is granted only with a request and only while it is not in use (from
  its grant to its release),
* a close names its carrier's open job, and a request with ``drop`` = 0 comes
  only on a carrier without an open job or with the close of that job in the
  same cycle,
* a job's flags are low until its grant and while it is free and, except
  ``det_wait``, stay set until its release, ``closed`` and ``det_wait`` rise only after its close or
  its drop request, ``tr`` only after its dispatch to timing recovery,
  ``crd`` only after its dispatch to carrier recovery, and ``cr`` only with
  ``crd``,
* a job granted with ``drop`` = 1 has ``closed`` and ``skip`` from the
  cycle after its grant and never ``det_wait``,
* ``go`` comes only with ``det``, ``det_wait`` only without ``det`` and
  only from the cycle in which ``closed`` rises, ``skip`` only with
  ``closed``, ``det`` or ``ctrl``, and ``skip`` after ``go`` only with
  ``ctrl``, ``stall`` or a rising ``closed``,
* a job with ``stall`` has ``closed``, ``det`` and ``skip``, and ``cr`` if
  and only if ``crd``, and its flags do not change from the cycle after,
* ``i_tr_done`` comes only while a job is in timing recovery, and
  ``i_tr_page_refused`` only then,
* the job table grants one row read at a time, to a reader that asks, and
  answers it in the next cycle with the row of the granted job (carrier,
  bank, plan index and slot of its request), without a double error.

``i_eg_idle``, the three ready inputs and the grant of the plan read for a
trailer header are free. The read is answered in the next cycle with a free
entry, so the modulation, code and uw of trailer headers are not checked
here.

Header order and completeness are checked against the requests of each
carrier. The harness counts the requests and the accepted ``eg_job`` headers
of each carrier and follows one watched burst, picked as a free bank, plan
index and slot of one of the two carriers and assumed to occur at most once
on it. When the header at the watched burst's position in its carrier's
request order leaves, it must carry the watched bank, plan index and slot,
and a header that carries them must leave at that position. A header must
have a carrier of the two, a request of that carrier not yet answered, and
a plan index and slot in the ranges above. Because the watched burst is any burst, the
headers of each carrier are a prefix of its requests in order, with no
header repeated or skipped. A header of a job that a watchdog ended (cause
11) is its burst's one header and is checked like any other. A release must
name one of the four jobs while it is in use and closed. ``o_stall`` must
name one of the four jobs while it is in use and closed and before its
``stall`` flag is set.

Progress is checked at the queue head. A head is ready for egress when
egress sends no trailer and the head is a record, a node egress has started
on, or a job that ``eg_ready_job`` allows (both cursors past it, closed, no
detector result awaited, and skipped or with its carrier result). While the
head is ready, ``i_eg_job_ready`` is high and the job table grants the egress
row read in the cycle it is asked, a job or a record leaves by its third
such cycle, and the head does not change before it leaves. The trailer
headers that follow a node have no bound here. These checks read the queue
head and the egress state through hierarchical references. The RTL has no concurrent
assertion for progress. Header order is also checked in every simulation by
``a_header_order`` and by the scoreboard.

The bound is 10 cycles from reset. The
``order_queue_cover`` task shows what it reaches: a record leaving after a
served cycle at cycle 6, a job leaving after its three cycles at cycle 7,
the watched burst leaving as a job header at cycle 7 and as the second
header of its carrier, in the trailer of the job before it, at cycle 10
(the cover task runs 12 cycles, because a trailer header's plan entry is
read in the cycle after the header before it is taken), the
egress watchdog ending a job at cycle 6, the timing watchdog at cycle 7, the
carrier watchdog at cycle 8, and the watched burst leaving as a stalled
header (cause 11) at cycle 9. The earliest header of a request comes four
cycles after it, and a trailer header three cycles after the header before
it, so the bound checks the headers of requests made up to cycle 5, at most
two headers for each carrier, no two job headers of one carrier, and no job
that went to carrier recovery. The harness clears a job's held flags at its
release. Before, a free job had to show no flags and keep its held ones at
once, so no trace went on past the first release. The bmc task runs with ``smtbmc boolector``, which was
faster than ``yices`` on this task. Run side by side at a load average of
about 28 on 8 cores, ``boolector`` finished in 245 seconds, while ``yices``
was still in cycle 9 after seven minutes. The cover task stays with
``yices`` (74 seconds against 68 for ``boolector``, also side by side). A
bound of 11 cycles took 17 minutes with ``boolector`` at a similar load,
which is too long for ``make formal``.

The earlier version of the task, without watchdogs, was run on broken
copies of the RTL and the harness. Drop run headers that all carry the
record's first plan index failed at cycle 6, and a progress bound of two
cycles for a job instead of three failed at cycle 7. A carrier state that
does not advance its open group's tail, so that a second entry deferred
behind an open job overwrites the link to the first, passed, because the
headers of the deferred entries would leave after cycle 9. A watchdog that
names the timing cursor's job for every ending fails the current task at
cycle 6.

This harness does not cover upsets and memory errors, the exhaustion of the
33 run records (``o_lost_header``, which needs all of them in use, and so
more cycles than the bound), whole superframes of a
run, the
plan entries and bank holds of trailer headers, a reset after the first cycle, more than two
carriers or four job numbers, the watchdog bounds of the design, the
egress watchdog's wait for a carrier result, or a node that never reaches
the head. A node lost from the list is seen only when a later header of its
carrier leaves within the bound. ``gen`` reaches only the unused job
outputs of timing and carrier recovery, so nothing checks it.

Planted faults
--------------

One-line faults are planted in a copy of the RTL to show that the tests catch
them. ``dv/mutants/table.csv`` holds each fault as file, line, old text, new
text and the test that should fail, and ``dv/mutants/README.rst`` gives the
rules and the meaning of the status column.

``make mutants`` writes one copy of the tree under ``build/mutants`` in which
every row of the table is planted behind a run-time select. The statement of
each row is replaced by one that computes the new text when the plusarg
``+mutant=ID`` names the row and the old text otherwise (a conditional
expression for a continuous assignment or a port connection, an if and else
around a procedural statement). Each testbench named by a row is built once
from the copy. Every such test is run first with no row selected and must
pass, then each row is run with its own select against its own test. A row
is killed when its test fails, which includes the cycle watchdog. A build
error or the wall-clock limit of the script is not a kill and fails the
target. ``python3 scripts/mutants.py check`` applies every row to its file
without building.

Every testbench of the copy is built at the same time, the top testbench
with every job of ``JOBS`` and each unit testbench with one. A test runs with
no row selected as soon as its own testbench is built, and its rows follow
that run. At most ``JOBS`` runs go at once, and the longest test by
``dv/tb/test_seconds.txt`` is taken first. The copy takes over the stimulus
cases that ``make test`` has written in the tree (``build/case_cache``), and
the run with no row selected writes any other case before the rows copy it,
so a case is written at most once.

A run is stopped at the first line that already decides its failure: a
``FAIL`` line, or in the top testbench an ``ERROR:`` line of the scoreboard,
the APB or switch models or the testbench's own checks (those that end in the
cycle number), because each of these adds to the error count that makes the
test fail at its end. Other ``ERROR:`` lines, such as a case file that cannot
be opened, do not stop a run. Every build and run prints its processor time.

``make mutants`` runs all 30 rows in CI. The 17 rows of the top-level tests
first ran with ``python3 scripts/mutants.py run detector ingress timing
carrier assembly demapper egress control`` on the RTL of commit e7295da. The
copy passed ``top-apb_errors``, ``top-dbe_plan0``, ``top-multi_carrier``,
``top-qpsk_burst`` and ``top-spacing_flag`` with no row selected, 13 rows were
killed and rows 2, 3, 9 and 24 survived ``top-qpsk_burst``. Each survivor was
then run with its select against other tests of the suite, and the test that
killed it became the row's test (status ``killed``, with the reason in the
table). The same copy passed these tests with no row selected. The 13 rows
of the unit testbenches gave the results below again on the same RTL
(``python3 scripts/mutants.py run buffer decoder notch``), where the three
unit testbenches of the copy passed with no row selected.

====  =================  ================================================================
Row   Test               First failure
====  =================  ================================================================
1     top-multi_carrier  assertion ``a_ahead_room`` of the egress payload FIFO
2     top-mixed_modcod   assertion ``a_take_bound`` of codeword assembly
3     top-mixed_modcod   header Es/N0 one step below the C model's (carrier 5, plan 0)
4     top-multi_carrier  header fields differ from the C model
5     top-qpsk_burst     header fields differ from the C model
6     top-apb_errors     assertion ``a_stable_addr`` of the APB slave
7     top-qpsk_burst     header fields differ from the C model
8     unit-burst_buffer  timing job 0 fields differ
9     top-scrub_repair   header gain, Es/N0 and offsets differ from the C model
10    unit-tpc_decoder   decisions of tile 00 differ
11    unit-notch_bank    notch output of carrier 0 at sample 288 differs
12    top-qpsk_burst     header fields differ from the C model
14    top-qpsk_burst     header fields differ from the C model
15    unit-tpc_decoder   decisions of tile 00 differ
16    top-qpsk_burst     header fields differ from the C model
17    unit-notch_bank    protection pulse without an injected error
18    top-qpsk_burst     header fields differ from the C model
19    unit-tpc_decoder   half 0 read 256 times for 8 half-iterations of 256 tiles
20    unit-burst_buffer  broken free list gave 2 dbe and 2 fatal pulses, 1 and 1 expected
21    top-qpsk_burst     assertion ``a_addr_range`` of the page link RAM
22    unit-tpc_decoder   half 1 read 136 times for 1 half-iteration of 64 tiles
23    unit-burst_buffer  assertion ``a_ptr_gap`` of ``tnd_page_prefetch``
24    top-reset_values   CNT_DBE, CNT_FATAL and IRQ_STATUS not zero after reset
25    top-spacing_flag   header fields differ from the C model
26    top-qpsk_burst     header fields differ from the C model
27    unit-burst_buffer  not idle 200,000 cycles after the traffic
28    unit-tpc_decoder   decisions of tile 1f differ
29    unit-burst_buffer  link queue double error gave no dbe and no fatal pulse
30    unit-burst_buffer  header of carrier 3 with plan index 39 where 41 was expected
31    top-dbe_plan0      CNT_FATAL 0 after a control memory error
====  =================  ================================================================

Row 29 moved at commit 375c7aa, when the double errors of the link queues
became counts and its statement no longer held an or. It now plants the same
fault in the double-error term of the capture link write queue. Applied by
hand to that line, ``make unit-burst_buffer`` fails with "link queue double
error gave 0 dbe and 1 fatal pulses, expected 1 and 1".

Continuous integration
----------------------

``.ci/run`` installs the system packages that are missing with apt and the
Python packages of ``dv/requirements.txt`` with pip, checks that every tool is
present and runs ``make lint``, ``make elab``, ``make coverage`` (``make test
COVERAGE=1``, then ``make coverage-check``), ``make formal`` and every row of
``make mutants``. An empty or read-only ``HOME`` is replaced by
``/tmp/ci_home``, because pip and the tools write below it. At the end it
prints the wall and processor minutes of each step and the processor time of
the whole run.

Lint, elab, the proofs and the planted faults need no test result, so they
run beside the suite. The planted faults get every core at ``nice`` 10, so
they take what the suite leaves idle (its single-threaded Verilator pass, its
last long tests) and the whole machine once it is done. Lint, elab and the
proofs keep the normal priority, because every proof task has a wall-clock
limit of 1,800 s (``FORMAL_LIMIT``).

``make test`` starts the top testbench build first with every job. The unit
testbench builds and the stimulus cases of the top tests are made beside it.
The cases are written by two processes, or by one on two cores, because the
generator checks its encoders against galois once a process (about 25
processor seconds, most of it numba compiling galois). Tests then start
longest first, in the order of ``dv/tb/test_seconds.txt``, which ``make
test-seconds`` rewrites from the last full run, and a test that is not listed
there starts first. The planted-fault copy takes over the cases the suite has
written, so every case is written once in a run.

A testbench build of ``make test`` or of the planted-fault copy takes a
Verilator runtime object (``verilated.o`` and the like) from a cache folder of
its run when another build has compiled it with the same command
(``scripts/shared_object.sh``, read through ``scripts/initial_groups.mk``).
The testbenches built with VPI (the top one and ``tpc_decoder``) share one
set of objects and the other unit testbenches another. A build outside these
two targets compiles the runtime as before.

The generator draws the beat schedule of a case one cycle at a time. It
repeats the arithmetic of numpy's ``Generator.choice`` once for each set of
candidate carriers instead of calling it every cycle, which gives the same
draws and the same files. The ideal-receiver check of a case is not run on
the carriers whose result it does not use (an interferer, Es/N0 under 15 dB
or a burst sent off the symbol).

Build flags
~~~~~~~~~~~

Verilator joins its C++ files into as many groups as it has build jobs unless
told otherwise, so the group count is fixed at 16 to keep every compile small
whatever ``JOBS`` is. A build with ``JOBS=2`` and the default grouping
compiled two groups of half the model each, which held 2.9 GB.

Verilator writes its run-once code (constructors, variable reset, the settle
pass and the registration of every coverage point) to separate slow files.
The testbenches compile these at ``-O0`` and the evaluation code at ``-O1``.
The slow files of the coverage build are straight-line code that runs once a
test, and ``-O1`` compiled them 5.6 to 14 times slower than ``-O0`` (group 13
of the top testbench with coverage, the coverage points of ``tb_top``, took
8.8 processor minutes at ``-O1`` and 0.64 at ``-O0``). The line and branch
points of ``dv/`` and ``rtl/macros/`` are not built (``scripts/coverage.vlt``).

The test tasks of the top testbench run in its initial blocks, which Verilator
writes as coroutines in the fast files. Verilator inlines every task call, so
the test code is 78 of the 113 MB of fast C++ (``test_traffic`` alone is
written 71 times). A task that uses module variables cannot be kept out of
line, because Verilator refuses ``no_inline_task`` there. The fast groups
that hold nothing but initial-block code are therefore compiled like the slow
files, at ``-O0`` with the slow precompiled header. ``scripts/initial_groups.mk``
is read by the make of every Verilator build and takes the groups from
``scripts/initial_groups.py``. Eleven of the 16 fast groups of the top
testbench qualify, and the two groups that mix test code with evaluation code
stay at ``-O1``. The test code runs as fast as before, because the design's
evaluation takes the run time.

For the evaluation code, one fast group of an earlier top testbench took 46 s
at ``-O0``, 206 s at ``-O1`` and 694 s at ``-O2``. The unit testbenches built
28 % and 42 % faster at ``-O0`` but ran six and nine times slower (the decoder
test 15.6 s against 2.5 s, the buffer test 25 s against 2.8 s), so ``-O1`` is
kept.

The C++ compiler is g++. Clang (clang++-14) was compared with it at ``-O1``,
with the flags of the Makefile, on the top testbench with coverage and on the
decoder unit testbench with coverage. Processor times were taken on the
shared machine under load.

==================================================  =========  ===========
Part                                                g++ 12     clang++-14
==================================================  =========  ===========
top testbench, fast group 3 (6.0 MB of C++)         81 s       over 127 s
top testbench, file ``Vtb_top_tb_top__38.cpp``      14.7 s     27.8 s
top testbench, file ``Vtb_top_tb_top__193.cpp``     4.2 s      4.2 s
decoder unit testbench, whole build                 95 s       106 s
decoder unit test, run                              2.2 s      1.9 s
==================================================  =========  ===========

The clang compile of group 3 was stopped at 127 s. Clang ran the unit test
15 % faster, but every CI run compiles two top testbenches, whose fast groups
took clang at least half as long again, so g++ is kept.

CI time
~~~~~~~

``taskset -c 0,1 .ci/run`` on a clean clone of commit 4c289d3, with an empty
``HOME`` and the other six cores idle, passed in 78.5 minutes with 156.5
processor minutes (153.3 user and 3.2 system), 18.5 minutes over the hour.
``make coverage``, ``make formal`` and ``make mutants`` ran side by side and
took 78.5, 9.0 and 44.6 minutes, lint 10.5 and elab 1.3. 179 tests passed
and the ten known failures failed as listed, coverage reached 98.9 % of
lines (5,044 of 5,098) and 95.6 % of branches (1,971 of 2,062) with 98 of 98
checked cover points, every proof task passed and all 30 planted faults were
killed (9.8 processor minutes of builds and 6.0 of runs).

The changes below were measured one target at a time on the shared machine,
under a load of 25 to 30 from other builds, so their processor seconds are
higher than those of an idle machine. Before and after were taken under the
same load, except for the copy's top testbench, whose figure before is that
of the CI run of 39359a9. The two builds without coverage, of 9391b60 and of
commit 2f582fa, ran side by side, as the copy's build is such a build with
the planted rows added. Test times are of the coverage build
(``COVERAGE=1``) and are the simulator's own processor time.

==========================================  ================================  ======  =====  =======
Change                                      Target                            Before  After  Commit
==========================================  ================================  ======  =====  =======
initial-block groups at ``-O0``             ``make build-top COVERAGE=1``     1,056   488    3b8505b
                                            ``make build-top``, no coverage   922     467    3b8505b
                                            top testbench of the planted-     942     576    3b8505b
                                            fault copy (``make mutants``)
                                            ``unit-burst_buffer`` build       101     97     3b8505b
                                            ``unit-tpc_decoder`` build        78      77     3b8505b
                                            ``unit-notch_bank`` build         54      50     3b8505b
                                            ``top-qpsk_burst`` run            10.2    9.7    3b8505b
                                            the same, no coverage             4.8     4.5    3b8505b
wait for the last header, not a fixed time  ``top-plan_errors``               66.2    36.8   30d130f
                                            ``top-straddle_switch``           49.1    44.4   30d130f
                                            ``top-spacing_flag``              36.4    20.8   30d130f
                                            ``top-disable_mid_capture``       42.2    15.1   30d130f
cached case copied before numpy is loaded   ``terminal.py`` for one test      0.36    0.16   8254808
==========================================  ================================  ======  =====  =======

The build of 488 s held a first form of the new cover points of
``tnd_cover``, and the tree with their final form (commit 878b79f) built in
525.

A top test that ends when its last expected header has left still waits
2,000 cycles after it (``order_wait_headers``), so a late extra header is
still seen, and the limit of the old fixed wait stays as the bound. The
planted fault of row 25 was killed by ``top-spacing_flag`` in 9.7 processor
seconds (``scripts/mutants.py run detector --rows 25``, 18.1 in the CI run).
Every top test calls ``terminal.py`` for its case, so the copy of a cached
case saves about 0.2 processor seconds a test, some 40 seconds a run.

Together these take about 16 of the 104.8 processor minutes of the CI run
of 39359a9 (an estimate from the table, not a run). The two-core run above
measured 96.0 with the tests added since. The rest is mostly the 100
tests that plant faults in the multi_carrier case, about 18 processor
seconds each, and the coverage counters, which make a test about 1.7 times
slower than in the planted-fault copy (qpsk_burst 9.5 against 5.6 processor
seconds in that CI run). Neither is changed here.

The two known-failing timing points of 2,240-symbol bursts send one burst a
carrier instead of two (``top-timing_point_long_b1_m240_p240`` and
``top-timing_point_k1_long_b1_m230_p230``). The name gives the case its seed,
so the delays differ from those of the two-burst points. Each still misses the
mean target on one side by more than two standard errors, by 3.4 at +0.24 and
by 2.2 at -0.23, and fails the count of 100 as before. The points of
530-symbol bursts keep their 104 bursts a side, because with fewer bursts
their mean miss is not several standard errors clear
(``top-timing_point_m240_p240`` misses by 1.5 standard errors and
``top-timing_point_m260_p260`` by 0.3) and their standard error would miss
for the burst count alone. ``top-timing_bias_b`` (0.7 standard errors) and
the passing timing_bias tests need their 100 bursts a point.

The two points with one burst a carrier (commit 50c2089) were timed with
``make run-top-NAME`` on a coverage build of the top testbench of the same
sources, each with its case cached, and before is the point of the same name
with ``b2``. The shared runtime (commit 8fabd84) was timed on the second of
two unit testbench builds with ``COVERAGE=1``, so that it copied the five
runtime objects the first had compiled. Every figure is in processor seconds,
on cores 0 and 1 under the machine's load.

==============================================  ======  =====  =======
Target                                          Before  After  Commit
==============================================  ======  =====  =======
``top-timing_point_long_b1_m240_p240``          130.3   81.0   50c2089
``top-timing_point_k1_long_b1_m230_p230``       138.1   85.9   50c2089
``unit-cr_reader`` build, ``COVERAGE=1``        27.4    17.9   8fabd84
==============================================  ======  =====  =======

The two points save 1.7 processor minutes. A failing top test stops before it
writes its coverage data, so neither point adds to the coverage figures
before or after. Five of the seven testbench builds of ``make coverage``
take the runtime from the cache, which saves about 0.8 processor minutes,
and two of the four builds of the planted-fault copy do so as well.

``dv/tb/test_seconds.txt`` was rewritten from the tests of the two-core run
of 877e659 (``make test-seconds``, commit 4fa1286), so that the tests start
in the order of their present length.

No two-core run of these commits was made. From the 114.1 processor minutes
of the last one, the run is expected at about 111.6 processor minutes, or 56
minutes with both cores busy throughout. That run took 12.3 minutes more than
its own bound of 57, in the single-threaded Verilator passes of the two top
testbench builds and under the load of other work on the same cores. With the
same excess, the two-core run is expected at about 68 minutes, still over the
hour. The remaining processor time is the two top testbench builds (676 and
720 processor seconds), the tests that plant faults in the multi_carrier case
and the coverage counters, none of which is changed here.

Gate-level replay
-----------------

The netlist of a unit laid out alone is checked against the RTL in a
top-level traffic test. ``make gate-UNIT`` builds the top testbench with a
recorder (``dv/gate/tnd_gate_dump.sv``) bound into every unit that has a port
table ``dv/gate/UNIT.ports``, runs ``GATE_TEST`` (``top-qpsk_burst`` by
default) on the RTL and writes the unit's ports in every cycle. The trace is
then replayed in Icarus against the unit's synthesized netlist
(``1_2_yosys.v`` of its layout, or ``GATE_NETLIST_UNIT``) with the ASAP7
cell models and the fakeram models of ``rtl/macros``. Every flip-flop and
memory word of the netlist starts unknown, so the replay also shows that the
unit leaves reset with its control outputs known. ``scripts/gate_replay.py``
writes the recorder binds and the replay's instance and compare masks from
the port tables, and it fails when the netlist's ports and widths differ
from the table or from the widths the recorder wrote.

Each output of the table has one of three checks.

==============  =====================================================================
Check           Rule from the release of reset on
==============  =====================================================================
control         every bit known and equal to the RTL in every cycle
valid           the top bit is a control bit, the other bits are qualified by it
PORT [N]        qualified by the one-bit port or valid bit PORT, N cycles earlier
==============  =====================================================================

A qualified bit must be known and equal while its qualifier is set in the
RTL trace. At other times it may be unknown in the netlist, and a known bit
must still equal the RTL. The replay fails on any such mismatch, on a
trace that never leaves reset or holds no cycle with qualified data, on an
unparsed trace line, and when a recorded valid flag is not the top bit of
its port. The RTL run itself must end with PASS.

===========  =========================================  =======================================
Unit         Qualified data                             Qualifier
===========  =========================================  =======================================
demapper     ``o_llr`` fields                           ``o_llr.valid``
ingress      ``o_s1_entry`` fields, ``o_s1_ccfg``       ``o_s1_entry.valid``
ingress      ``o_s3_in_power``                          ``o_s1_entry.valid`` two cycles earlier
ingress      ``o_s7_sample``, ``o_s7_gain``             ``o_s1_entry.valid`` six cycles earlier
ingress      ``o_ccfg_raddr``                           ``o_ccfg_re``
ingress      ``o_spacing`` carrier                      ``o_spacing.valid``
egress       ``o_hd_rd_addr``                           ``o_hd_rd_en``
egress       AXIS data, keep, last and user             ``o_axis_tvalid``
egress       ``o_hdr_evt`` fields                       ``o_hdr_evt.valid``
cw_assembly  ``o_cw`` fields                            ``o_cw.valid``
cw_assembly  ``o_rd_data``, ``o_rd_sbe``, ``o_rd_dbe``  ``i_rd_en`` two cycles earlier
control      ``o_prdata``                               ``o_pready``
control      ``o_ccfg_rdata``, ``o_ccfg_dbe``           ``i_ccfg_re`` one cycle earlier
control      ``o_tbus`` fields                          ``o_tbus.valid``
===========  =========================================  =======================================

Every other output is a control output, control's scrubber requests and
configuration tables included. Port tables exist for the demapper, codeword
assembly, ingress, egress and control. The results are under Measured results
in ``README.md``.

Not yet tested
--------------

* The table access timeout (no answer within 32 cycles), the interrupt sources
  other than DISABLED and SPACING, and a write of one to IRQ_STATUS in the cycle
  of a new event.
* Counter saturation and the clear-against-increment case.
* A carrier disabled during its capture without scrubbing, and one that stops
  sending after the switch.
* Notch suppression depth and time, chirp interferers (the terminal model can
  add them), the accuracy and throughput targets, and offsets beyond those of
  mixed_modcod.
* The free page count is not visible to software, so empty_slots checks for
  leaks only through the absence of buffer-full drops. The order tests read
  the page allocator's ownership model in simulation instead.
* The decoder settings memory is tested with errors planted after a grant
  only.
* Two upsets of the same bit in two copies of a word of timing recovery's
  read tags or symbol word destinations, which the vote cannot mask, and
  double-bit errors in the key word of the buffer port's symbol write queue. The
  qdata tests plant one error each in the first words a queue takes after a
  short wait, not in a chosen field, so the lane, link flag, job and address
  bits are hit only where the test names them.
* The ``sbe_`` tests credit an error as read when CNT_SBE moves while it is
  followed, and plant the next one once the read word is written over. A
  word that is not written over within 20,000 cycles stays readable, so a
  second count of it, which the rules forbid, could be credited to a later
  error that no read met.
* Errors in the UW correlator's spill queue, which fills only when 32
  detection requests wait, and errors in the key words of the link write
  and event queues alone.
* The C model takes job grants and buffer-full aborts from the design's
  detector ports rather than predicting them, so these are checked for
  consistency with the plan and the model's own requests only. It predicts
  memory-error flags for the errors the ``sbe_``, ``dbe_``, ``ctx_c_``,
  ``qdata_uw_`` and watchdog tests plant, but not for the other queue tests,
  and it does not follow the data that a double-bit error corrupts in a
  staging or extrinsic word.

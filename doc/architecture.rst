Architecture
============

Tonatiuh-DEMOD receives the channelized return link of one user beam, removes
narrowband interference, demodulates the bursts of the active time plan and
decodes their turbo product codewords. One clock (``i_clk``, 480 MHz) and one
synchronous active-low reset serve the whole block, APB included.

Data flow
---------

::

   channelizer (1 sample a cycle, no ready)
     -> ingress and AGC -> notch bank -> sequencer        one 8-stage pipeline,
                                                          contexts in 1R1W RAM
     -> burst buffer (pages) <-> UW correlator
     -> burst buffer -> timing recovery (4 lanes) -> symbols back to the buffer
     -> burst buffer -> carrier recovery -> demapper
     -> codeword assembly (ping-pong) -> TPC decoder -> egress -> switch
   control: APB4, TMR registers, shadow switching, tables, counters, interrupt

The front end streams and never stalls. Everything after the burst buffer
works on jobs, one job a burst, and can stall under switch backpressure. The
buffer absorbs the difference. When it runs out, a burst is dropped with a
header rather than a sample being stalled.

Units
-----

====================  ==================================================================  ===========
Unit                  Function                                                            Multipliers
====================  ==================================================================  ===========
tnd_ingress           AXIS sink, carrier enable, spacing check, input power, AGC          4
tnd_notch_bank        two cascaded complex one-pole notches a carrier, NLMS zero          20
tnd_burst_detector    time-plan sequencer, staging ring, UW correlator, coarse frequency  4
tnd_burst_buffer      sample and symbol pages, allocator, job table, order, port          0
tnd_timing_recovery   Farrow cubic, Gardner, PI loop, notch-bias compensation, 4 lanes    14
tnd_carrier_recovery  pilot-aided phase and frequency, decision-directed tracking, Es/N0  10
tnd_demapper          max-log LLRs for QPSK, 8PSK and 16APSK, noise scaling               8
tnd_cw_assembly       deinterleaving, shortening, known bits, ping-pong LLR memory        0
tnd_tpc_decoder       four Chase-Pyndiah SISO engines, extrinsic and hard-decision RAM    0
tnd_egress            CRC-32, header, payload FIFO with commit and rewind, AXIS master    0
tnd_control           APB4, registers, shadow switching, tables, counters, interrupt      0
====================  ==================================================================  ===========

The multiplier column is each unit's budget. Every multiplier with an operand
wider than 8 bits counts, including constant operands not written as shifts
and adds. The limit for the block is 64.

Shared definitions are in ``rtl/common``: ``tnd_pkg`` (widths, formats, every
structure passed between units, the header), ``tnd_tmr_reg``, the SECDED
encoder and decoder, the RAM wrappers ``tnd_spram`` (one port) and
``tnd_rf2p`` (one read, one write port), ``tnd_fifo``, its SECDED form
``tnd_ecc_fifo`` and the sine table.

Front-end pipeline
------------------

Every accepted beat enters one eight-stage pipeline that spans ingress, notch
bank and sequencer. Each unit keeps its per-carrier context in its own 1R1W
RAM, read with the stage-1 carrier, corrected in stage 2 and written back in
stage 8. Because two entries of one carrier are at least eight cycles apart,
the write lands before the next read of that carrier and no forwarding is
needed. Values pass between the units at fixed stages: input power in stage 3,
capture flags in stage 4, the notch output in stage 5 and the 8-bit sample,
gain and notch state in stage 7. Scrub tokens take idle cycles, read and
rewrite contexts like a sample and join the spacing history, so a sample that
follows a token of its carrier writes after it.

The sequencer counts samples per carrier from the superframe tick (lazily, by
epoch), walks the active plan bank and opens a capture 16 entries before the
planned start with those entries already held in the carrier's 32-entry
staging ring. A capture closes after ``2 x length + 32`` entries whatever the
tick does meanwhile. The sequencer owns the chain of pages of the open capture
and alone frees it when the capture is aborted.

The unit documents ``doc/units/frontend.rst`` and ``doc/units/detector.rst``
give the fixed-point detail.

Burst buffer, jobs and order
----------------------------

The buffer holds 2,560 words of 32 entries (8-bit I and Q) with an 11-bit
SECDED code a word. It is allocated in pages of two words (1,280 pages) linked
in a link RAM. Free pages form one linked list, so a page or a whole chain is
freed in one splice. A 64-entry prefetch FIFO of free pages serves allocation
without waiting on the link RAM, so 32 aligned captures can each take a page
on 32 consecutive cycles.

A job lives from window open to header emission. Jobs enter the order queue
when their capture closes. Timing recovery takes up to four jobs in queue
order, and carrier recovery and egress take them strictly in queue order.
Dropped and not-detected jobs keep their place and are skipped by processing,
so headers come out in order within a carrier. A burst that finds no free job
is counted in the trailer of its carrier's newest job or drop run record,
which can span later superframes, and its header takes the plan fields from
the plan bank when it is sent. ``doc/units/buffer.rst``
gives the rules.

Demodulation and decoding
-------------------------

The UW correlator reads the first 160 entries of a capture, correlates the
differential UW over 33 offsets and reports detection, offset and coarse
frequency. Timing recovery runs four interleaved lanes, one symbol a cycle in
total, and writes 8-bit symbols back into new pages of the job. Carrier
recovery processes one burst at a time with two read cursors, so each
segment's following pilot block is read before its data. The demapper produces
5-bit LLRs and codeword assembly writes them as 4x4 tiles into the free half of
the ping-pong memory. The decoder runs row and column half-iterations with four
SISO engines and hands the hard decisions to egress, which checks the CRC and
sends the header and payload.

Protection
----------

State flip-flops are ``tnd_tmr_reg`` instances: three copies kept apart in
synthesis, a majority vote and a reload of every copy from the vote, so a
single upset is repaired in the next cycle and counted in ``CNT_TMR``. Every
RAM carries SECDED check bits. Single errors are corrected and counted. Double
errors are counted and flagged on the burst they hit, and in a control memory
they abort the affected job with a dropped header.

Not every flip-flop is triplicated. The classes are:

.. list-table::
   :header-rows: 1
   :widths: 40 15 45

   * - Flip-flops
     - Protection
     - Reason
   * - FSM states, counters, pointers, flags, FIFO pointers and counts,
       configuration registers, loop and accumulator state kept across
       samples or symbols, scrubber state
     - triplicated
     - They live across many cycles and steer the other logic, so an upset
       would persist or spread.
   * - RAM contents and flop arrays inside the RAM wrappers
     - SECDED
     - A code costs far fewer bits than three copies of a memory.
   * - queue entries of ``tnd_ecc_fifo``: data queues of more than four
       words, and request and tag queues of any depth (table below)
     - SECDED
     - As for RAMs, a long queue holds many words. An upset in a request or
       tag would send a read, a write or a response to the wrong place, which
       noise never does.
   * - pipeline registers that carry one sample, LLR, symbol, beat or word
       forward, RAM read-data and row-select registers, scrub write-back data
     - none
     - An upset corrupts one data item, as noise would, and is gone when the
       item has passed. Where a SECDED decoder follows the register it
       catches the error.
   * - header fields of a record or descriptor waiting for the next stage
       (the egress record in both halves, the egress descriptor of the order
       queue)
     - none
     - An upset corrupts one field of one header, as noise would. The fields
       that steer egress (status, cause, payload flag, code entry, payload
       length and beat count) and those that name the burst (carrier, bank,
       plan_idx and slot) are triplicated, and so is the descriptor's job
       number, which gives back the job's UW place in carrier recovery. A
       trailer header in the order queue's dispatch keeps every field that varies in a triplicated
       register, and its status, cause and payload flag are constants.
   * - entries of data queues of two to four words (``tnd_fifo``, whose
       pointers are triplicated, and the egress line buffer)
     - none
     - They are treated as pipeline registers. An upset corrupts one data
       item of one burst.
   * - carrier context records in flight in the front-end pipeline, from
       the corrected read to the encoder of the write
     - triplicated, voted at every stage
     - A 30 Msym/s carrier's live state is almost always in flight, so an
       upset there would be written back with valid check bits.
   * - intermediate arithmetic results between front-end stages (products,
       differences, squares)
     - none
     - A known issue.

The flop queues outside the buffer unit's own control queues are listed
below. Widths are data bits, and check bits follow where the queue is
protected. The free-job FIFO of the job table is a ``tnd_fifo`` whose words
carry their own check bits.

===================  ===============================  =====  ==============  ==========
Unit                 Queue                            Words  Bits            Protection
===================  ===============================  =====  ==============  ==========
burst detector       UW correlator requests           32     47 + 7          SECDED
burst detector       UW correlator spill requests     4      12 + 6          SECDED
burst buffer         read requests, one a client      3 x 2  13 + 6          SECDED
burst buffer         symbol write address             2      12 + 6          SECDED
burst buffer         key copy of that address         2      12 + 6          SECDED
burst buffer         symbol write data                2      512 + 11        SECDED
timing recovery      read tags                        16     4               TMR
timing recovery      symbol words to the buffer       2      512             none
timing recovery      lane and address of those words  2      14              TMR
carrier recovery     read tags                        8      12              TMR
carrier recovery     returned words                   4      512             none
carrier recovery     entry range of those words       4      10              TMR
carrier recovery     symbols to the demapper          4      29 + 7          SECDED
carrier recovery     first and last of those symbols  4      2               TMR
codeword assembly    LLRs of the queued beats         2      20              none
codeword assembly    framing, job and code of beats   2      15              TMR
decoder engine       Rin store, three lines of 16     48     24 + 6          SECDED
decoder sequencer    line tag delay                   3      31              none
egress               hard-decision line buffer        2      4 x 64          none
egress               payload read-ahead               4      65              none
===================  ===============================  =====  ==============  ==========

Every queue on the list with more than four words, and every request or tag
queue, carries SECDED or is triplicated, and all the SECDED queues but the Rin
store are ``tnd_ecc_fifo`` instances. The carrier recovery tags, word ranges and symbol
flags and the framing fields of the assembly beats are triplicated because a
double-bit error there would leave the unit unable to tell which cursor, word
or symbol ends a burst. The timing recovery tags and the lane and address of
its symbol words are triplicated for the same reason, because a tag or
address read with a double-bit error could send a response to the wrong lane
or a symbol word to a page of another burst. The symbol write queue of the
buffer port keeps the address, a key copy of it and the data under codes of
their own, so a word whose data or address has a double-bit error is still
written to its own address, marked by a check pattern that no single or
double error gives, and its reader sees the error. The carrier recovery symbol queue
holds four words, but its words reach the decoder with no code after them,
so it is protected as well. The sequencer's line tag delay is a shift
register of three stages that moves every cycle and is treated as pipeline
registers.

The Rin store of each decoder engine holds three lines of up to 64 values, so
it has three entries but 1,152 bits an engine, and it is protected as well.
Each group of four values is one word with 6 check bits. The test stage
corrects the value it reads without reporting, and the output stage,
which reads every group of a line exactly once, corrects and reports. The
outcome of an error in each protected queue is in ``doc/interface.rst``
(Protection).

The scrubber in the control unit walks the buffer words, page links, carrier
configuration, job table, both plan banks, the extrinsic and hard-decision RAM,
the payload FIFO and the LLR ping-pong memory through their owners' ports, so
a scrub write-back is ordered with the functional writes of each memory
(``doc/interface.rst``, Scrubber). The job table, plan banks, extrinsic RAM,
payload FIFO and LLR memory use one visit module (``tnd_scrub_visit``), which
reads in a free port cycle, checks in the next and writes back a corrected
word unless a functional write of that word came first. The job table and the
plan banks choose their port late in the cycle, so their visits go through
``tnd_scrub_visit_reg``, which sends the done and the error counts from a
register one cycle later. The buffer is cleared
to zero codewords after reset, ahead of page allocation, and the plan banks,
the extrinsic RAM and the LLR memory are cleared during initialization. The
payload FIFO checks only the words that hold beats.

A double-bit error in a page link read by timing recovery aborts its burst.
The lane ends the sample chain at the broken page, and the job manager marks
the job as a control-memory failure, frees its symbol chain and skips it in
carrier recovery, so egress sends one dropped header of cause 6.

Memory plan
-----------

=====================  ==============================  ====================================  =========
Memory                 Organization (with SECDED)      Macros                                Bits
=====================  ==============================  ====================================  =========
buffer data            2,560 x 512                     20 fakeram7_256x256                   1,310,720
buffer check bits      2,560 x 11                      10 fakeram_512x8                      40,960
write-combine staging  32 x 552, 1R1W (541 data bits)  12 fakeregfile_32x46                  17,664
page links             1,280 x 16                      6 fakeram_512x8                       24,576
job table              128 x 224                       4 fakeram7_128x64                     32,768
carrier contexts       32 x <= 552, 1R1W               12 fakeregfile_32x46                  17,664
carrier configuration  2 banks x 32 x 46, 1R1W         2 fakeregfile_32x46                   2,944
time plan              2 banks x 256 x 55              2 fakeram_256x64                      32,768
LLR ping-pong          2 x 256 x 96                    2 fakeram_256x64 + 2 fakeram7_256x32  49,152
extrinsic and hard     256 x 128, 1R1W                 4 fakeregfile_128x64                  32,768
payload FIFO           128 x 72                        2 fakeram7_128x64                     16,384
decoder settings       128 x 108, 1R1W                 2 fakeregfile_128x64                  16,384
total                                                                                        1,594,752
=====================  ==============================  ====================================  =========

Bits are counted as whole macros. The limit is 1,600,000 bits. Arrays of 4,096
bits or less are built from flip-flops.

Synthesis
---------

The block is synthesized unit by unit, because the whole design in one run
does not fit the shared machine. ``make synth`` takes each of the eleven units
through the synthesis step of the OpenROAD flow on ASAP7 alone, flat, with the
slang front end and the speed script of ABC (``make synth-netlist-<unit>``).
``make synth-glue`` then synthesizes the top level with every unit a black box,
and ``make synth-assemble`` joins the twelve netlists into one netlist of
``tnd_top``, so the paths between units are timed on real gates. A unit alone
is built with the parameters that ``tnd_top`` gives it (``SYN_PARAMS_<unit>``
in the Makefile, which only control needs), and the assembler checks every
port width of a unit against the top level. Every run records the commit of
the RTL it read, and the report gives it for each unit.

``make sta`` times the joined netlist with OpenSTA at the slow corner
(``syn/sta.tcl``), and ``scripts/synth_report.py`` prints one table of the
block by unit: the standard cells and their area, the SRAM macros and their
bits, the multipliers wider than 8 by 8 in the coarse netlist of each run, the
flip-flops inside the triplicated copies with the width of their registers,
the flip-flops outside the copies by class, and the worst setup slack of the
paths ending in the unit. The limits follow, then the worst path for every
pair of units that a timed path joins, and the failing paths. The report fails
on a missing file or section, an unparsed line, a copy that does not hold the
width of its register, a flip-flop outside the copies that matches no line of
``syn/flop_classes.txt``, a limit exceeded or a setup violation.

Each copy of a triplicated register is a ``tnd_tmr_copy`` instance, which
carries the ``keep_hierarchy`` attribute, and its register carries ``keep``.
The copies stay modules of their own through synthesis, so they are never
merged and share no logic. The report counts the flip-flops of every copy in
the gate netlist and compares them with the width of the register.

Before placement the reset net has no buffer tree, so paths from ``i_rst_n``
are left out and only setup paths into data pins are timed: register and
macro inputs other than the clock, and outputs. A unit synthesized alone sees
the block's port delays of a third of the period at its own ports, so a path
between two units is checked only on the assembled netlist.

A unit laid out alone (``make pnr-unit-<unit>``) is timed at the flow's WC
and BC corners with the same port delays. They are taken from the clock pin
of the unit's first flip-flop by name, because the ports face registers of
the neighbouring units on the same clock tree (``syn/constraint.sdc``). The
port clock is therefore ideal until the tree is built and then carries the
propagated insertion delay of each corner, which hold repair and the corner
report see at both corners. The corner report (``syn/pnr_corners.tcl`` and
``scripts/pnr_report.py``) takes the worst setup and hold slack over every
path group at each corner, ports included, and fails on an unrouted net, a
router DRC violation or a negative slack.

Register reads answer in their access cycle with no wait state. The APB
slave copies ``i_paddr``, ``i_pwrite`` and ``i_pstrb`` into a triplicated
register in every cycle, and the register file and the table window decode the
transfer from that copy, which in the access phase holds the setup phase's
values. The read data then comes from flip-flops through the decode and the
read select, and of the APB inputs only the handshake (``i_psel``,
``i_penable``) reaches the outputs without a flip-flop between. With
the table window's decode on the path from ``i_paddr`` to ``o_prdata`` the
control unit missed 480 MHz after clock tree synthesis.

The table gives the netlists of the units as they were joined, each
synthesized alone (``make synth-netlist-<unit>``) from the RTL of the commit
in the second column, with the standard-cell area of the slow-corner
libraries without the macros, the flip-flops inside the triplicated copies
(TMR) and outside them (other), and the worst setup slack of the paths that
end in the unit in the joined netlist at 480 MHz before placement (``make
synth-assemble`` and ``make sta``, top level of commit 42de24e). The burst
detector and the burst buffer are of commit 4ec8407, and the other units'
RTL is the same at both commits. The joined netlist meets 480 MHz with a
worst setup slack of +16.8 ps and no failing endpoint, and its report
passes. The worst path lies inside the notch bank, from the stage-5
normalized power register to the stage-6 gradient register of the
adaptation. The worst path between two units is +183.9 ps, from the page
prefetch of the burst buffer to the staging check register of the
sequencer, and the worst path from a port is +301.2 ps, from ``i_penable``
through control to a counter register. The joined netlist holds 1,141,696
cells (the 11 of the top level included), 155,406.0 um2 of standard cells,
80 SRAM macros with 1,594,752 bits and 56 multipliers wider than 8 by 8, and
its 72,954 flip-flops in copies are exactly three times the 24,318 bits of
the triplicated registers. Of the flip-flops outside the copies, 32,052 are
in data pipelines, 47,369 in flop memories behind SECDED and 2,009 in RAM
models, and every one of them matches a line of ``syn/flop_classes.txt``.

====================  =======  ==========  ==========  ======  ======  ==========  ======================================================
Unit                  Commit   Cells       Area (um2)  TMR     Other   Slack (ps)  Macros
====================  =======  ==========  ==========  ======  ======  ==========  ======================================================
tnd_control           42de24e  53,821      8,022.7     9,282   140     +301.2      2 fakeregfile_32x46
tnd_ingress           42de24e  19,778      2,810.3     2,235   468     +420.1      2 fakeregfile_32x46
tnd_notch_bank        42de24e  89,787      12,150.4    6,852   1,243   +16.8       8 fakeregfile_32x46
tnd_burst_detector    4ec8407  234,838     32,451.0    21,723  12,233  +183.9      2 fakeram_256x64, 14 fakeregfile_32x46
tnd_burst_buffer      4ec8407  341,204     46,050.3    14,472  34,307  +114.9      4 fakeram7_128x64, 20 fakeram7_256x256, 16 fakeram_512x8
tnd_timing_recovery   42de24e  148,359     20,208.3    5,499   15,437  +491.0      none
tnd_carrier_recovery  42de24e  101,860     13,861.4    8,841   3,641   +224.6      none
tnd_demapper          42de24e  23,344      2,806.7     21      1,139   +628.7      none
tnd_cw_assembly       42de24e  9,100       1,261.3     624     376     +879.8      2 fakeram7_256x32, 2 fakeram_256x64, 2 fakeregfile_128x64
tnd_tpc_decoder       42de24e  104,817     13,685.8    2,361   11,207  +517.8      4 fakeregfile_128x64
tnd_egress            42de24e  14,777      2,096.7     1,044   1,239   +572.4      2 fakeram7_128x64
total                          1,141,685   155,404.9   72,954  81,430
====================  =======  ==========  ==========  ======  ======  ==========  ======================================================

The total row adds up the unit rows, without the top level. With the
parameters of the reduced layout sizes at their defaults (commit f26267d,
the notch bank and burst buffer of commit 6d526b4 with the same RTL), the
joined netlist again meets 480 MHz with +16.8 ps and passes its report. It
holds 1,141,914 cells and 155,427.3 um2. The burst detector grew by 218
cells to 235,056, and every other unit kept its cells and flip-flops. Alone, with a
third of the period outside each of its ports (``make synth-unit-<unit>``),
each of these units meets 480 MHz, and its report passes:

====================  =======  ==========
Unit                  Commit   Slack (ps)
====================  =======  ==========
tnd_control           42de24e  +296.1
tnd_burst_detector    4ec8407  +100.8
tnd_burst_buffer      4ec8407  +114.9
tnd_carrier_recovery  42de24e  +224.2
====================  =======  ==========

The plan store and the job table choose their port late in the cycle, from
the sequencer's plan read and from the job engine's row choice, so their
scrub done and error outputs and the plan store's egress grant leave from
registers (``doc/units/detector.rst``, Plan banks and table access, and
``doc/units/buffer.rst``, Job row scrub). Ingress and egress alone are timed
in their layout runs (``make pnr-unit-<unit>``).

At commit 80fd123 (``make synth-unit-burst_detector``) each stage record of
the sequencer holds only the fields computed by then and still read, and the
staging word and the stage-8 sample data are kept in one copy
(``doc/units/detector.rst``). Against commit b200085 the unit then held
33,523 fewer cells (14
percent), 6,743.0 um2 less area (19 percent) and 11,796 fewer flip-flops in
copies, against 1,328 more outside them, 560 of which are the stage-8 sample
record. Commits between b200085 and 80fd123 also changed the unit (the plan
scrub and the sweep of entries left at a tick), and the unit was not
synthesized at e7295da for this table, so the difference is not the records'
alone. The worst path of that run was a port-to-port path from
``i_scrub_plan``, which came with the plan scrub after b200085, to
``o_scrub_evt``, which missed by 43.0 ps with the port delays of a unit
synthesized alone, and its report failed on 123 flip-flops of the UW
correlator that no line of ``syn/flop_classes.txt`` named. Both were
removed by commit 0b0e9a3.

At commit 5975704 (``make synth-unit-notch_bank``) the notch records of
stages 3 to 8 leave out the engage fields, and the entry control and carrier
settings are voted at every stage. The same
target at e7295da gave 88,003 cells, 11,975.4 um2, 6,822 flip-flops in copies
and 1,308 outside them with +177.3 ps. The voted width grew by 9 bits to
2,283, and the bank held 1,241 cells and 132.8 um2 more. Its report
passed.

The registers of the notch bank outside the copies are listed below by
class, with the widths declared in the RTL. Synthesis removes the bits that
are never read, so the netlist holds fewer of them (1,310 at commit b200085,
before the entry control and the settings moved into the copies). The bank
holds no queue, no table and no flop array in place of a RAM.

===============================================================  =============
Class                                                            Bits declared
===============================================================  =============
stage-4 results of ``tnd_notch_prep`` (products, keys, tests)    376
stage-5 registers (filter outputs and inputs, zero products,     286
shifts, engage conditions, ``o_s5_notch``)
data registers inside ``tnd_notch_zero``, ``tnd_notch_adapt``    482
and ``tnd_notch_power`` (both notches)
stage-6 and stage-7 outputs (engaged, ``o_s7_state``,            26
``o_s7_frac``)
input sample (I and Q), stages 2 to 4                            72
check bits carried by tokens, stages 3 to 8                      60
protection events (reset)                                        5
===============================================================  =============

With its request split over two cycles and every protection event
registered before ``o_prot``, the burst buffer alone (``make
synth-unit-burst_buffer``, commit 781b350) holds 170,680 cells and 23,012.0
um2, 6,996 flip-flops in copies and 16,814 outside them, and meets 480 MHz
with a worst setup slack of +29.6 ps.

Timing recovery was synthesized with its submodules kept, by ``make
synth-unit-timing_recovery SYNTH_HIERARCHICAL=1``. The variable is given on
the command line and reaches the flow, which keeps every module above the
platform's threshold of 1,000 gate equivalents, and the report then lists the
kept instances. Below, before is the RTL of commit d2cb77a (the timing RTL of
9067b01) and after is commit 6b59f9b, with the area in um2 and the
flip-flops inside the copies (TMR) and outside them (other). Each row leaves
out the kept instances listed separately, and the Farrow and lane rows add
up their four instances. A kept boundary stops optimization across it, so the
totals differ a little from the flat run of the joined table.

===============================  ============  ===========  ===========  ==========  ==========  =========  ============  ===========
Instance                         Cells before  Cells after  Area before  Area after  TMR before  TMR after  Other before  Other after
===============================  ============  ===========  ===========  ==========  ==========  =========  ============  ===========
bias table (``tnd_bias_table``)  107,000       46,203       14,260.4     6,544.1     231         231        13,766        6,981
job start (``tnd_tr_start``)     4,595         4,612        580.3        585.4       141         141        137           137
datapath (``tnd_tr_datapath``)   17,955        17,961       1,803.3      1,798.6     204         204        270           270
Farrow interpolators, 4          19,272        19,272       2,398.8      2,398.8     0           0          1,076         1,076
Gardner detector                 1,717         1,717        203.4        203.4       0           0          53            53
lane control, 4                  69,430        69,430       9,754.0      9,754.0     4,788       4,788      6,144         6,144
symbol word queue                10,379        4,629        1,499.7      710.0       21          12         2,048         1,024
read tag queue                   1,406         1,402        194.9        196.4       231         231        0             0
unit level, word destinations    7,093         6,503        835.5        749.4       564         471        0             0
total                            238,847       171,729      31,530.2     22,940.1    6,180       6,078      23,494        15,685
===============================  ============  ===========  ===========  ==========  ==========  =========  ============  ===========

Both runs meet 480 MHz before placement with the port delays of a unit
alone, with a worst setup slack of +408.4 ps before and +421.5 ps after, and
both reports pass. The report of the before run first failed its check of
the triplicated registers, because the four lane registers were kept as
modules with their copies inside, and it passes when read again with the
report script of commit 6c31747, which looks for the copies below such a
register. The unit needs one symbol a cycle, which takes the four
interpolants of one symbol and one Gardner detector every cycle, so the
datapath is built once. Three parts exceeded what the rates need and were
cut:

* The bias table is read only at a job start. It had two read ports, one a
  notch, and now has one, which reads notch 1 in the cycle after notch 0, so
  one 53-bit read multiplexer and one SECDED decoder are gone. Bus and scrub
  reads wait for the lookup.
* A notch at -f has the bias and gain of a notch at +f, so the table holds
  the 32 bins of the lower half (128 entries instead of 256) and a notch in
  the upper half reads the mirrored entry at the mirrored fraction
  (``doc/units/timing.rst``, Bias table). The interpolated table stays
  within 0.00084 symbol of the S-curve (``make bias-table``).
* The symbol write queue held four words, while the four lanes complete a
  word every 32 cycles at most. It holds two.

The flip-flops outside the copies by class are counted below from the
register widths of the RTL at commit 6b59f9b.

======================================  ======  =====================================
Class                                   Bits    Use
======================================  ======  =====================================
bias table, 128 x (46 + 7 check)        6,784   read at a job start only
sample words, 4 lanes x 2 x 512         4,096   interpolator window
symbol word assembly, 4 lanes x 512     2,048   one word a lane
symbol word queue, 2 x 512              1,024   words waiting for the buffer
bias arithmetic of the job start        276     products and sums, one job at a time
======================================  ======  =====================================

At commit b639453 the lanes hold only their state, and the arithmetic on it
is built once (``doc/units/timing.rst``, Jobs and lanes). The next strobe,
the displacement and its sum over the averaging window, the loop filter and
the merge of a symbol into a completed word are in the shared pipeline, the
first strobe and the start value of the offset sum in the job start, and the
timing offset is formed once, for the lane that reports. Each lane lost 70
triplicated bits with this (the displacement, the bias term, the window
bounds and the peak fraction), because the displacement follows from the
position and the offset sum starts from the bias term. A lane's symbol word
is written one entry at a time and no longer cleared, where it had been
written through a variable part-select of the whole 512-bit word, and the
merge that completes a word had been built four times. The
issuing lane's sample window is selected in two steps, first the two blocks
of eight entries that hold x[n-2] to x[n+2] and then the five entries, in
place of a variable part-select of its 1,024-bit pair of words.

The sample words stay at two a lane. A word read can return while every
entry of the lane's current word is still ahead of its window, and the
buffer's read responses cannot be held off, so a lane with one word and a
partial copy would stall on read latency. The four interpolants and the
Gardner detector were already built once, and the symbol word queue and the
bias table are sized by their own rates (above).

The table compares ``make synth-unit-timing_recovery SYNTH_HIERARCHICAL=1``
at commit 9391b60 (before) with commit b639453 (after, which includes the
second pair of loop shifts of commit 526f80c). The columns and rows are as
in the table above, and the bias table row includes its SECDED decoder.

===============================  ============  ===========  ===========  ==========  ==========  =========  ============  ===========
Instance                         Cells before  Cells after  Area before  Area after  TMR before  TMR after  Other before  Other after
===============================  ============  ===========  ===========  ==========  ==========  =========  ============  ===========
bias table (``tnd_bias_table``)  46,535        45,505       6,568.8      6,398.9     231         231        6,981         6,981
job start (``tnd_tr_start``)     5,103         5,953        636.4        734.4       141         195        158           158
datapath (``tnd_tr_datapath``)   18,021        17,575       1,805.1      1,827.0     204         300        270           302
Farrow interpolators, 4          19,272        19,272       2,398.8      2,398.8     0           0          1,076         1,076
Gardner detector                 1,717         1,717        203.4        203.4       0           0          53            53
lane control, 4                  69,972        50,521       9,842.6      7,490.6     4,896       4,056      6,144         6,144
symbol word queue                4,629         4,629        710.0        710.0       12          12         1,024         1,024
read tag queue                   1,425         1,415        194.0        195.7       231         231        0             0
unit level, word merge, report   6,507         8,643        749.4        916.7       474         474        0             0
total                            173,181       155,230      23,108.5     20,875.6    6,189       5,499      15,706        15,738
===============================  ============  ===========  ===========  ==========  ==========  =========  ============  ===========

The lanes fell from 69,972 to 50,521 cells, and the unit from 173,181 to
155,230 cells (10.4 percent) and from 23,108.5 to 20,875.6 um2 (9.7
percent). What remains in a lane is mostly storage: its 1,536 bits of sample
and symbol words with their write enables, and 338 triplicated bits of job,
loop and page state. With the port delays of a unit alone, the before run
has a worst setup slack of +139.3 ps, from the loop settings through the
proportional shift into a lane's loop state. The after run takes that shift
from a register and has +420.1 ps on its worst path into a register, from
the issue slot through the next strobe into a lane's position, and +365.6
ps on its worst path overall, from a request register of the bias table
to ``o_prot``. The report of the before run fails on the 21 flip-flops of the
UW peak delay in the job start, which no line of ``syn/flop_classes.txt``
named, and the report of the after run passes (commit 7292966 names the
symbol words as the netlist calls them).
A RAM for the bias table does not fit the SRAM limit
(``doc/known_issues.rst``).

The flip-flops of the burst buffer outside the copies hold the classes
below, counted from the register widths of the RTL at commit 462d82c (each
queue word with its check bits). The figures of the last synthesis run
follow the table.

=========================================  ======  ===========================================
Contents                                   Bits    Reason for flops
=========================================  ======  ===========================================
order queue links, 160 x 13                2,080   three reads a cycle (two cursors, egress)
drop run records, 32 x 66, and two head    2,244   two reads a cycle (joining run, egress run)
words
snapshot and close queues, 32 x 47 and     3,392   not yet moved (two ``fakeregfile_32x46``
32 x 59                                            each would hold them)
capture-side free queue, 32 x 28, and      1,568   not yet moved (one ``fakeregfile_32x46``
three free queues, 8 x 28                          would hold the first)
prefetch FIFO, 64 x 16                     1,024   two grants a cycle from the head
detector, timing and carrier result        576     4 deep
queues, 4 x 46, 4 x 56, 4 x 42
key words of the event queues              968     one a queue entry
link write queues, 2 x 8 x 28, and their   960     8 deep
key words, 4 x 8 x 16
symbol write queue, 2 x (523 + 18)         1,082   2 deep, one word in flight
read request queues, 3 x 2 x 19            114     2 deep
free-job FIFO, 128 x 12                    1,536   a macro would pass the SRAM budget
data pipeline                              about   port read stages and responses (512-bit
                                           2,800   words), rows loaded for dispatch, event
                                                   payloads, merged row, order queue input
                                                   stages, scrub word, error counts
=========================================  ======  ===========================================

The free jobs (128 x 12 bits) were moved into one ``fakeregfile_128x64``
at commit 9f2662b and moved back into flops later, because the macro's
8,192 bits took the joined block to 1,602,944 SRAM bits, past the limit of
1,600,000 (``make synth-assemble``, burst buffer of commit 40aa32d).
The order queue links, the drop run records and the prefetch FIFO are read
at more than one address a cycle, which no register file macro offers. The
highest fill of each queue in ``make unit-burst_buffer`` (seed 1) is 5
snapshots, 3 closes, 1 detector, 2 timing and 1 carrier result, 2, 3 and 1
frees and 2 and 1 link writes. The snapshot and close queues keep 32
entries, because all 32 carriers can close in 32 consecutive cycles while
window opens hold the job table port, which the unit testbench does not
reach. No datapath of the buffer is repeated beyond its rate: the port has
one data RAM path shared by every client and the scrubber, and the job table
one merge engine.

Synthesized alone at commit 40aa32d (``make synth-unit-burst_buffer``), the
buffer holds 180,126 cells and 24,531.9 um2 of standard cells, one
``fakeregfile_128x64`` more than before, 8,052 flip-flops in copies and
16,778 outside them (14,024 flop memory behind SECDED, 2,748 data pipeline,
6 RAM model). It misses 480 MHz by 87.0 ps on one path, from the read
pointer of the capture-side free queue through the splice arbitration and the
link scrub's cancel to ``o_scrub_link_done``. At commit 2c93a7a it held
173,953 cells and 23,467.0 um2, 7,134 and 16,814 flip-flops, and met 480 MHz
with +42.7 ps. The key words, the pending counts and the ten job flags
outweigh the 1,400 flip-flops that the free-job register file saved.

The decoder synthesized alone (``make synth-unit-tpc_decoder``, RTL of commit
eaecfcf) holds 104,704 cells and 13,677.2 um2, 2,361 flip-flops in copies and
11,206 outside them, and meets 480 MHz with a worst slack of +233.3 ps,
on the path from ``i_scrub`` to ``o_scrub_done`` between the port delays.
The worst path inside the unit has +526.5 ps, and the path from the Rin
store through its SECDED decoder to the test-stage magnitude register has
+722.3 ps. At commit b200085 the decoder held 9,806 flip-flops outside the
copies, before the Rin store had check bits. The flip-flops outside the
copies divide by class as follows:

======================================================  ==========  ===========================
Class                                                   Flip-flops  Held for
======================================================  ==========  ===========================
Rin store, 3 banks x 16 groups x (24 + 6), four         5,760       three vectors in flight
engines                                                             (load, test, output)
test tracker and its copy for the output stage (best    2,892       vector in test, vector
candidate, second, LRP and flip minimums, 16-entry                  in output
correction table)
LRP sets of the load, test, three test pipeline stages  1,088       one vector each
and output (syndrome columns kept only to the test
stage, magnitudes to the metric stage)
load and test context, test pipeline control            333         one vector, one pattern
output stage and its outputs                            429         one group
read steps, Rin inputs of a tile, extrinsic word read,  704         one tile or line
sequencer tag delay and write steps, scrub write-back,
flags (outside the engines)
======================================================  ==========  ===========================

Four engines are the minimum for the rates. A (64,57)^2 codeword at four
iterations takes 2,158 cycles, against the limit of 2,200 that ``make
unit-tpc_decoder`` checks, with every engine busy in every slot, so no
engine or stage can be shared. The three Rin banks follow from the three
stages that hold a vector each, and the two trackers from the test stage
building one vector's result while the output stage reads the other's. No
queue of the decoder is deeper than one vector a stage.

One datapath was repeated more often than needed. The test stage read the
value at the parity position from the Rin store for every pattern, through a
48-word multiplexer and a SECDED decoder of its own, although the position
is the same for the 16 patterns of a vector. Its magnitude is now kept from
the load in a 5-bit register and carried one stage, so each engine has one
Rin store read port fewer. The line tags carry 12 more bits since commit
db0592c, the error counts of their reads (``doc/units/decoder.rst``). Neither
change was synthesized on its own, so their share of the figures above is
not known.

Codeword assembly with its LLR memory in ``tnd_cw_llr_mem`` and the scrub
visit (``make synth-unit-cw_assembly``, commit 7fa1b40) holds 8,631 cells and
1,195.3 um2, 519 flip-flops in copies and 403 outside them. It missed 480 MHz
by 72.1 ps between the port delays, on the path from the half bit of
``i_scrub`` through the visit's SECDED check to ``o_scrub_done``. The check
now selects its half from a register loaded at the scrub read, and with it
codeword assembly (commit 9dfb4a6) holds 8,691 cells and 1,201.0 um2, 522
flip-flops in copies and 404 outside them, and meets 480 MHz with a worst
setup slack of +312.6 ps.

Layout
------

``make pnr`` lays out every unit alone with the stock flow on ASAP7
(``make pnr-unit-<unit>``), goes on past a unit that fails, and fails at
the end if any unit failed. A unit of more than 40,000 cells may be laid
out at a reduced size. Such a unit is built with the parameters of its
``PNR_PARAMS_<unit>`` line in the Makefile. They cut only replicated
instances and the depth of storage, and keep every pipeline stage,
datapath width, arithmetic unit and index width, so every class of path of
the full unit is present in the reduced one. Their defaults are the package
values, which the block and every test use, and ``make lint`` elaborates
every module alone with its defaults in Verilator and slang. A reduced unit
is built for layout only and does not work as part of the block.

The table gives the reduced sizes, each synthesized alone and timed with
the block's port delays (``make synth-unit-<unit>
SYN_PARAMS_<unit>="..."``), against the full unit of commit 6d526b4.

====================  ==================================================  ========  ==========  ===========  ==============
Unit                  Reduced parameters                                  Commit    Full cells  Reduced      Slack full /
                                                                                                cells        reduced (ps)
====================  ==================================================  ========  ==========  ===========  ==============
tnd_burst_detector    ``CARRIERS 4 OFFSETS 3``                            a314ecc   234,838     119,706      +100.8 / +71.0
tnd_timing_recovery   ``BUILT_LANES 2 TAG_DEPTH 4 TABLE_DEPTH 16``        fb09467   148,359     76,406       +491.0 / +563.6
tnd_carrier_recovery  ``UW_PLACES 5 HOLD_JOBS 8 READ_CREDITS 2``          ffb44fa   101,860     72,180       +224.2 / +225.8
                      ``TAG_DEPTH 4 LINK_DEPTH 4 OUT_DEPTH 2``
tnd_tpc_decoder       ``N_ENGINES 1 N_BANKS 2 N_TESTS 2``                 f7037de   104,817     33,525       +300.5 / +316.9
====================  ==================================================  ========  ==========  ===========  ==============

The burst detector keeps four carrier contexts in flip-flops and three UW
accumulators. The context and staging macros, the request and tag queues
of 32 entries and the carrier index width stay, so the rest of the unit is
its voted stage records, the staging word and the correlator front.
Timing recovery builds two of its four lanes and ties the other two issue
slots off as never idle, which keeps the lane index, the slot arbiters and
their contention. Its bias table holds 16 rows repeated over the 7-bit
address, so its row select is three levels shorter than at 128 rows.
Carrier recovery keeps five UW places, a hold table of eight jobs indexed by
the full job number, and shallower read, tag, link and output queues. The
TPC decoder builds one SISO engine with two Rin banks and two correction
entries, which keeps the bank select and the OR over the corrections.

The reduced TPC decoder meets every layout figure (``make
pnr-unit-tpc_decoder``, README). The other reduced units have not finished
a layout (``doc/known_issues.rst``).

The notch bank has no reduced size. Its second notch is not a copy of the
first, because it takes the full 17-bit input, the first notch's power and
the wider sum, and holds the unit's worst path. With one notch the unit
would still hold about 51,000 cells, most of them the triplicated pipeline.
The burst buffer has no reduced size, so ``make pnr`` lays it out whole.

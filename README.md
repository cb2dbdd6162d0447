# Tonatiuh-DEMOD

Tonatiuh-DEMOD is an MF-TDMA return-link burst demodulator and turbo product
code decoder for a regenerative satellite payload, written in SystemVerilog.
One instance sits behind each user beam's return channelizer and feeds the
onboard packet switch.

```
 channelizer AXIS ──> ingress/AGC ──> notch bank ──> sequencer ──┐   8-stage pipeline,
 (32 carriers, 1 sample a cycle)                                  │   contexts in RAM
                                                                  v
                     UW correlator <──────────────────────> burst buffer (pages, jobs, order)
                                                                  │
              timing recovery (4 lanes) <─────────────────────────┤
              carrier recovery ──> demapper ──> codeword assembly ──> TPC decoder ──> egress ──> switch AXIS
 APB4 ──> control (TMR registers, shadow switching, tables, counters, interrupt)
```

## Features

The list below names what the RTL contains today. `doc/known_issues.rst` lists
what is missing, failing or not yet measured.

- Channelizer input of 32 carriers at one sample a cycle with spacing check,
  carrier enable, input power and scrub tokens, in one eight-stage pipeline
  whose per-carrier contexts sit in SECDED register files.
- Two cascaded complex one-pole adaptive notches per carrier with four
  contraction factors, normalized-LMS zero adaptation, engage and release with
  hysteresis, and an AGC to the 8-bit buffer format.
- Time-plan sequencer with two plan banks switched at the superframe tick, a
  32-entry staging ring per carrier, plan-error drops, a sweep after each tick
  that drops the entries a superframe left with a header each, and a
  differential UW correlator over 33 offsets with coarse frequency.
- Paged burst buffer (1,280 pages of 64 entries) with a prefetching free-page
  allocator, a 128-entry job table, the order queue that keeps headers in plan
  order within a carrier, drop runs, and a reclaim walk that returns pages
  lost to a memory error once the buffer is idle, and one watchdog on each
  of its consumer cursors that ends a job whose own event was lost, with a
  job generation bit that discards the events of an ended job.
- Timing recovery with four interleaved lanes (cubic Farrow, Gardner, PI loop)
  and notch-bias compensation from a table, whose entries also scale the
  loop's proportional gain by the slope of the notched S-curve.
- Pilot-aided carrier recovery with decision-directed tracking and an Es/N0
  estimate from the pilot blocks,
  max-log demapper for QPSK, 8PSK and 16APSK, and tile-major codeword assembly
  into a ping-pong LLR memory.
- Chase-Pyndiah decoder for the (32,26) and (64,57) extended Hamming product
  codes with shortening, four SISO engines, alpha and beta schedules and early
  stop.
- Egress with CRC-32, commit and rewind of the payload FIFO, four-beat headers
  and the uncorrectable-error flag.
- Control unit: APB4 slave with wait states and PSLVERR, triplicated register
  file, shadow registers and tables switched at the tick, table window to the
  units' tables, counters and interrupt.
- State flip-flops (FSM states, counters, pointers, flags, configuration, loop
  state) are triplicated registers with voter and repair, and every RAM
  carries SECDED. The carrier context records in flight through the front-end
  pipeline are triplicated and voted at every stage. Flop queues of more than
  four words and every request or tag queue carry SECDED. Pipeline registers
  that carry one data item and the entries of short data queues are not.
  ``doc/architecture.rst`` (Protection) gives each class and its reason.
- A scrubber in the control unit walks the buffer words, page links, carrier
  configuration, job table, plan banks, extrinsic and hard-decision RAM,
  payload FIFO and LLR ping-pong memory at a programmed rate and repairs
  single-bit errors.

## Layout

| Folder | Content |
|---|---|
| rtl/ | design, one folder a unit, `rtl/tnd.f` lists everything |
| rtl/macros/ | simulation models of the ASAP7 fakeram macros |
| dv/ | testbenches, reference models, test inputs (`dv/tests/cases`) |
| doc/ | interface specification, architecture, unit specifications, review, test plan |
| sw/ | register description and the generated C header |
| syn/ | OpenROAD flow configuration and constraints |
| scripts/ | lint, elab, test runner, table and header generators |

## Running

The test command is `make test`. CI runs `.ci/run`, which installs the
missing system packages with apt and the Python packages (numpy, scipy,
galois) with pip, checks that every tool below is present and runs:

```
make lint      # Verilator -Wall and slang on tnd_top, Verible format of every RTL file
make elab      # Yosys elaboration: no latch, loop, undriven or multiply driven net
make coverage  # make test COVERAGE=1, then make coverage-check
make formal    # SymbiYosys proofs of dv/formal
make mutants   # every row of the planted-fault table against its own test
```

`make test` builds the unit testbenches and the top testbench, runs every
test and then the C model's self-checks. With `COVERAGE=1` the testbenches
carry line, branch and user coverage, and `make coverage-check` then requires
90 % of RTL lines and branches and every cover point hit. A single test runs
with `make top-NAME` or `make unit-NAME`, and `SEED` and `PLUSARGS` pass on to
the simulation. `JOBS` sets the build and test parallelism (default: every
core).

`.ci/run` runs lint, elab, the proofs and the planted faults beside the suite
and prints the wall and processor minutes of each step. Confined to two cores
(`taskset -c 0,1 .ci/run` on a clean clone of commit 10a3728) it passed in
66.6 minutes with 128.2 processor minutes, over the one-hour target.
`doc/verification.rst` (Continuous integration) gives the schedule, the build
flags and the time of each step.

Top-level traffic tests compare every header field and payload beat with a
bit-accurate C model of the whole block (`dv/model`), fed through DPI with the
beats, ticks and register writes seen at the block's ports and with the job
grants, closes and detection reports seen at the detector's ports. The main
traffic tests also compare stored samples, carrier recovery symbols, LLRs and
decoder decisions burst by burst with the model.

Tools: Verilator 5.052 with verilator_coverage, slang, Verible, Yosys 0.69 with
read_slang, SymbiYosys with Yices, Python 3 with numpy, scipy and galois, and
outside CI the OpenROAD flow (`FLOW_HOME` must point to it) and Icarus Verilog.

`make synth` runs the OpenROAD flow's synthesis on ASAP7. The whole block in
one run does not fit a shared machine of 23 GB, so `make synth` takes the eleven
units through the flow's synthesis one after another, each alone (`make
synth-netlist-UNIT`), synthesizes the top level with every unit a black box
(`make synth-glue`), and joins the netlists (`make synth-assemble`). `make sta`
then times the joined netlist at the slow corner with OpenSTA, and
`scripts/synth_report.py` prints one table of the block by unit (commit of the
unit's RTL, cells and area, SRAM macros and bits, multipliers wider than 8 by
8, flip-flops inside the triplicated copies and outside them by class, worst
slack), the requirement limits, and the worst paths, those between units
among them. A unit's netlist can be taken from another run with
`SYN_DIR_<unit>` and `SYN_COMMIT_<unit>`. `make synth-unit-UNIT` synthesizes and
times one unit alone, with the block's port delays at its own ports. Before
placement the reset net has no buffer tree, so paths from `i_rst_n` are left
out and only setup paths into data pins are timed.

`make pnr` lays out the units named in `PNR_UNITS` one at a time, each alone
at its full size, through the stock flow on ASAP7 from `syn/config.mk` and
`syn/constraint.sdc`, because the block holds far more than 40,000 cells. The
constraints give every port separate minimum and maximum input or output
delays. `scripts/pnr_report.py` prints the routed nets, the nets left without
a wire, the router's DRC count, the worst setup and hold slack at the WC and BC
corners from the extracted parasitics, and the area, and it fails on a missing
report or figure. `make pnr-unit-UNIT` lays out one unit.

`make gate-UNIT` replays the ports of a unit that has a port table
`dv/gate/UNIT.ports` (demapper, ingress, egress and cw_assembly today),
recorded in a top-level traffic test of the RTL (`GATE_TEST`,
`top-qpsk_burst` by default), against the unit's synthesized netlist from
its layout in Icarus with the ASAP7 cell models, starting from unknown
values. From the release of reset every output is compared in every cycle.
Control outputs must be known, and a data field may be unknown only while
its qualifier in the port table is clear. It fails on any mismatching
output, on an unknown control output after reset, and on a missing netlist,
table or model.
`doc/verification.rst` (Gate-level replay) gives the rules of each unit.

The demapper is the one unit with a finished layout, alone at its full size
(`make pnr-unit-demapper`, RTL of commit e7295da). Ingress (17,377 cells and
two fakeregfile_32x46 macros after placement) and egress (13,026 cells and
two fakeram7_128x64 macros) were started alone at their full sizes from the
RTL of commit 0b0e9a3 and were still routing at the last commit. Their
estimates after global routing and the other units are listed in
`doc/known_issues.rst`.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| decoder time, (64,57)^2 at four iterations, back to back | at most 2,200 cycles | 2,162 cycles | make unit-tpc_decoder |
| CW 30 dB above the signal, suppression at 2,000 samples | at least 30 dB | 59.6 to 70.8 dB on six carriers | make unit-notch_bank |
| chirp once per 1,000 samples | at least 15 dB down | 22.6 dB | make unit-notch_bank |
| FER gap fixed to floating point, QPSK (64,57)^2 at 1e-2 | at most 0.3 dB | 0.02 dB (800 frames a point) | make fer |
| multipliers wider than 8x8, elaborated RTL after width reduction | at most 64 | 52 | make mults |
| SRAM bits | at most 1,600,000 | 1,594,752 planned after the job row grew to 207 data bits | none |
| throughput, 200 16APSK (64,57)^2 bursts on 32 carriers at 240 Msym/s, four full iterations, 60 % switch ready | no drop | 200 of 200 decoded with correct payloads, no drop; peak 1,150 of 1,280 pages, 40 of 128 jobs, decoder busy 77 % | make top-throughput |
| watchdog counts in normal traffic, 200-burst throughput case and egress stalled for three superframes | every count below its bound | largest counts: timing 0 of 16,384, carrier 4,639 of 65,536, egress 1,396 of 65,536 (throughput); 0, 797 and 0 (stall_jobs); RTL of commit a0c8eaf with the hang tests merged | make top-throughput, top-stall_jobs |
| timing bias with the notch engaged and compensated, 10 dB Es/N0, 104 bursts a frequency, loop shifts at reset | under 1 % of a symbol | -0.23 % at 0, -0.02 % at 0.1, -0.18 % at -0.17, +0.07 % at -0.31, -0.51 % at 0.4 cycle per sample (standard error 0.21 % to 0.32 %); -1.37 % at 0.24 with a standard error of 0.54 %, missed, see doc/known_issues.rst (RTL of commit 5e2bfb1, the loop started from the UW peak fraction; the C model gave the same figures) | make top-timing_bias_a, top-timing_bias_b, top-timing_bias_c |
| timing bias over the notch frequency, 104 bursts a point at 10 dB Es/N0, by contraction ksel and burst length | under 1 % of a symbol, standard error under a third of it | ksel 0, 530 symbols: met at every point measured within +-0.21 (0, 0.1, -0.17, +-0.20, +-0.21), at -0.22, +0.28, +-0.29, +-0.30, -0.31 and 0.4, missed at the other points from 0.22 to 0.28 (worst mean -1.80 % at +0.24, worst standard error 0.73 % at +0.25); 2,240 symbols: met at +-0.1, missed from 0.22 to 0.26 (worst mean -3.5 % at -0.24). ksel 1 and 2 miss at all but one point from 0.22 to 0.28 (worst mean +1.8 % and -2.0 %, worst standard error 1.0 % and 1.2 %), ksel 3 at every one (most bursts fail their CRC). C model of commit a4e37b9; the RTL of commit 5e2bfb1 gave the same figures at +-0.24, +-0.25 and +-0.26. See doc/verification.rst and doc/known_issues.rst | make sweep-timing-model, make sweep-timing (points +-0.24 to +-0.26 and two 2,240-symbol points also in make test) |
| UW peak at the first and last of the 33 offsets, under notches at +-0.24 and at centre | fraction 0, start held within the offsets, records equal to the C model | passed: 8 of 8 bursts decoded, detection reports (offset, fraction) and records equal to the C model, peaks at offsets 0, 1, 31 and 32 (RTL of commit 5e2bfb1) | make top-uw_edge_offsets |
| interpolated bias table against the S-curve of the notched pulse, across each whole bin | within 0.1 % of a symbol | 0.084 % (ksel 0, at +0.2512 cycle per sample), 0.039 %, 0.018 % and 0.008 % for ksel 1 to 3, at 65 points a bin | make bias-table |
| timing loop at its reset shifts (3 and 13), QPSK, 8PSK and 16APSK at 14 to 30 dB Es/N0 | in lock, bursts decoded | every burst decoded and every header equal to the C model | make top-mixed_modcod, top-dd_loop_reset, top-agc_alternate, top-throughput |
| CW 30 dB above the signal at carrier centre and at 40 % from it, top level | notch engaged, burst decoded | passed | make top-notch_center, top-notch_cw_edge |
| clean carriers with the notch enabled, 112 bursts at 30 and 8 dB Es/N0 | no engagement | no engagement | make top-notch_clean |
| chirp crossing the UW window, top level | burst decoded | CRC failed on all four bursts, missed, see doc/known_issues.rst | make top-notch_chirp |
| chirp 10 dB above the burst, floating-point chain with an unquantized LMS notch at mu_shift 3 | burst decoded | CRC failed on all four bursts; all four decoded with the chirp 15 dB below the burst, and at +10 dB with the zero placed on the chirp | make chirp-float |
| chirp 15 dB below the burst, top level | burst decoded | passed | make top-notch_chirp_weak |
| Es/N0 estimate from the pilot blocks, bursts at random fractional start offsets, 10 to 30 dB | the carrier page's figures | up to 5.75 dB off at 10 dB and 11.0 dB read at 30 dB (8PSK), missed | make top-esn0_accuracy |
| RTL coverage of the suite (tests that failed in the run left out) | 90 % of lines and of branches, every cover point | 99.0 % of lines (4,479 of 4,525), 95.8 % of branches (1,706 of 1,780), 50 of 50 cover points hit (commit 10a3728, `taskset -c 0,1 .ci/run`) | make coverage in .ci/run |
| formal proofs | voter masking, page ownership, header completeness and order, progress | voter masking and repair of tnd_tmr_reg (1 and 16 bits) and of the registers of tnd_tmr_fifo (depth 3 and 4) proved by induction; tnd_fifo checked from reset for 24 cycles (depth 4) and 16 cycles (depth 5); page ownership checked on tnd_page_alloc at 3 pages for 17 cycles from reset, without errors or the reclaim walk, and the return of a freed page within 8 cycles at 2 pages in cycles 17 and 18 only; header completeness and order and progress have no harness, see doc/known_issues.rst | make formal |
| CW switched on inside back-to-back captures | later bursts engaged and decoded | passed | make top-notch_cw_switch |
| SRAM bits, macros of the joined block | at most 1,600,000 | 1,594,752 in 80 macros | make synth-assemble, landed RTL (commits per unit in doc/architecture.rst) |
| multipliers wider than 8x8, coarse netlists of the eleven units | at most 64 | 56 | make synth-assemble, landed RTL |
| triplicated flip-flops, joined block | three times the voted width | met in every unit, 58,317 flip-flops for 19,439 voted bits | make synth-assemble, landed RTL |
| standard-cell area, joined block | none | 135,737.1 um2 in 1,004,946 cells | make synth-assemble, landed RTL |
| standard-cell area and clock, timing recovery alone | 480 MHz on ASAP7, area none | met, +397.4 ps between the port delays; 21,650.9 um2 in 160,127 cells, 6,078 flip-flops in copies and 15,448 outside (commit 6b59f9b), against 31,310.1 um2 in 239,071 cells in the joined block above; the units' rows in doc/architecture.rst then add up to 126,077.2 um2 in 925,995 cells, not joined again | make synth-unit-timing_recovery |
| clock, each unit alone, slow corner before placement | 480 MHz on ASAP7 | last measured alone: burst detector -26.9 ps and burst buffer -6.5 ps between the port delays at commit 0b0e9a3 (both paths end in control once joined); the others met at earlier commits (doc/architecture.rst) | make synth-unit-UNIT |
| clock, whole block joined, slow corner before placement | 480 MHz on ASAP7 | met before placement, worst setup slack +38.4 ps (context A read through the plan scrub done flag into control's scrubber), no failing endpoint, report passes; the netlists are of the landed RTL (units at 9067b01, ingress 5d9e7a5, decoder 0b0e9a3, the same RTL) | make synth-assemble, make sta |
| layout of the demapper alone, WC and BC corners | every net routed, no DRC, no negative setup or hold slack at 480 MHz | met: 22,952 nets routed, 0 DRC, setup +204.6 / +447.9 ps, hold +51.8 / +0.1 ps (WC / BC), 23,870 cells in 2,836.6 um2 (commit e7295da) | make pnr-unit-demapper |
| demapper netlist of the layout against its RTL ports in a traffic test, from unknown values in Icarus | every output equal, control outputs known after reset | met on top-qpsk_burst, 57,538 cycles after reset, 2,050 with an LLR beat (netlist of commit e7295da, replay of commit dd3418d) | make gate-demapper |
| layout of ingress alone, WC and BC corners | every net routed, no DRC, no negative setup or hold slack at 480 MHz | missed at BC hold: 18,810 nets routed, 0 DRC, setup +13.8 ps and hold +46.5 ps at WC, setup +368.2 ps and hold -11.8 ps at BC, 19,543 cells, 2,968.9 um2 (commit 0b0e9a3); a second run with a 25 ps hold repair margin (commit d7a0ad3) had not finished, see doc/known_issues.rst | make pnr-unit-ingress |
| layout of egress alone, WC and BC corners | every net routed, no DRC, no negative setup or hold slack at 480 MHz | not measured: the run of commit 0b0e9a3 stopped in detailed routing (after global routing the flow estimated setup +15.4 ps and hold +0.01 ps); a new run (commit d7a0ad3) follows the second ingress run | make pnr-unit-egress |
| egress netlist of its layout against its RTL ports in a traffic test, from unknown values in Icarus | every output equal, control outputs known after reset | met on top-qpsk_burst, 57,538 cycles after reset, 303 with qualified data (netlist of commit 0b0e9a3 from the unfinished layout, replay of commit dd3418d) | make gate-egress |
| ingress netlist against its RTL ports in a traffic test, from unknown values in Icarus | every output equal, control outputs known after reset | met on top-qpsk_burst, 57,538 cycles after reset, 18,907 with qualified data (netlist of `make synth-netlist-ingress` at commit 6680e28, before layout, replay and trace of commit b5feb65). The netlist of commit 0b0e9a3 missed with 2,153 of 57,538 cycles, the first ones with `o_prot` unknown after the release of reset, see doc/known_issues.rst | make gate-ingress |
| clock, burst buffer alone, slow corner before placement | 480 MHz on ASAP7 | missed, -87.0 ps at commit 40aa32d and -6.5 ps on the same path at commit 0b0e9a3; restructured at commit 494efdb (page allocator alone +739.4 ps at `o_scrub_link_done`, make synth-unit-page_alloc); not timed alone since, +178.5 ps for the paths ending in it in the joined netlist | make synth-unit-burst_buffer |
| standard-cell area, burst buffer alone | none | 24,531.9 um2 in 180,126 cells (commit 40aa32d) | make synth-unit-burst_buffer |

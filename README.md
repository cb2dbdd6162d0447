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

- Channelizer input of 32 carriers at one sample a cycle with spacing check,
  carrier enable, input power, scrub tokens and a visit of every carrier
  after each tick, in one eight-stage pipeline whose per-carrier contexts sit
  in SECDED register files. A side lane beside the beats visits the
  sequencer at the full input rate.
- Two cascaded complex one-pole adaptive notches per carrier (four
  contraction factors, normalized-LMS zero, engage and release with
  hysteresis) and an AGC to the 8-bit buffer format.
- Time-plan sequencer with two plan banks switched at the superframe tick, a
  staging ring per carrier, plan-error drops and a sweep of the entries a
  superframe left, and a differential UW correlator over 33 offsets with
  coarse frequency and a parabolic fraction of the peak.
- Paged burst buffer (1,280 pages of 64 entries) with a prefetching page
  allocator, a 128-entry job table, an order queue that keeps headers in plan
  order within a carrier, bursts dropped for want of a job kept as counts
  behind the carrier's newest job over up to 255 later superframes, with
  a history of the plan bank of each superframe, a reclaim walk for pages lost to memory
  errors, and a watchdog on each consumer cursor that ends a job whose own
  event was lost.
- Timing recovery with four interleaved lanes sharing one datapath (cubic
  Farrow, Gardner, PI loop with a second pair of shifts for the averaging
  window) started from the UW peak fraction, with notch-bias compensation
  from a table.
- Pilot-aided carrier recovery with decision-directed tracking, an Es/N0
  estimate and the UW symbols that each burst was detected with, max-log
  demapper for QPSK, 8PSK and 16APSK, and codeword assembly
  into a ping-pong LLR memory.
- Chase-Pyndiah decoder for the (32,26) and (64,57) extended Hamming product
  codes with shortening, four SISO engines and early stop.
- Egress with CRC-32, payload FIFO commit and rewind, four-beat headers and
  the uncorrectable-error flag.
- Control: APB4 slave, triplicated register file, shadow registers and tables
  switched at the tick, counters, interrupt and a scrubber over every SRAM.
- Every state flip-flop is a triplicated register with voter and repair, and
  every RAM and every request or tag queue carries SECDED
  (`doc/architecture.rst`, Protection).

`doc/known_issues.rst` lists the failing tests, missed targets and
weaknesses.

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

The test command is `make test`. It builds the unit testbenches and the top
testbench, runs every test of `dv/tb/tests.txt` and the unit tests, then the
C model's self-checks. A single test runs with `make top-NAME` or
`make unit-NAME` (`SEED`, `PLUSARGS` and `JOBS` pass on). Top-level traffic
tests compare every header field and payload beat with a bit-accurate C model
of the block (`dv/model`), fed through DPI.

CI runs `.ci/run`, which installs what is missing (apt, and numpy, scipy and
galois with pip) and runs:

```
make lint      # Verilator -Wall and slang on tnd_top and on every module alone with its
               # parameter defaults, Verible format of every RTL file
make elab      # Yosys elaboration: no latch, loop, undriven or multiply driven net
make coverage  # make test COVERAGE=1, then the line, branch and cover point check
make formal    # SymbiYosys tasks of dv/formal
make mutants   # every row of the planted-fault table against its own test
```

Tools: Verilator 5.052, slang, Verible, Yosys 0.69 with read_slang,
SymbiYosys with Yices, Python 3 with numpy, scipy and galois, and outside CI
the OpenROAD flow (`FLOW_HOME`) and Icarus Verilog. `doc/verification.rst`
(Continuous integration) gives the schedule and the time of each step.

Outside CI:

| Target | Purpose |
|---|---|
| `make synth`, `make sta` | each unit through the flow's synthesis alone, the top with the units as black boxes, the joined netlist timed at the slow corner and reported by unit |
| `make synth-unit-UNIT` | one unit synthesized and timed alone with the block's port delays |
| `make pnr`, `make pnr-unit-UNIT` | every unit (or those of `PNR_UNITS`), or one, laid out alone on ASAP7 from `syn/config.mk` and `syn/constraint.sdc`, a unit past 40,000 cells at the reduced size of its `PNR_PARAMS_UNIT`, each with the corner report of `scripts/pnr_report.py`; `make pnr` goes on past a failing unit and fails at the end |
| `make gate-UNIT` | the unit's netlist replayed in Icarus from unknown values against its RTL ports recorded in `top-qpsk_burst` |
| `make sweep-timing`, `make sweep-timing-model` | timing bias over the notch frequency, RTL or C model |
| `make fer`, `make bias-table`, `make delay-table`, `make chirp-float`, `make esn0-top` | floating-point models and table checks |

The block is far past 40,000 cells, so it is laid out unit by unit, each unit
alone. Control, ingress, the notch bank, the demapper, codeword assembly and
egress are laid out at full size, the notch bank (89,787 cells) because it
has nothing to reduce that would keep all its paths. The burst detector, burst buffer, timing
recovery, carrier recovery and TPC decoder are past 40,000 cells, and those
with a `PNR_PARAMS_UNIT` line in the Makefile are laid out at that reduced
size, which cuts replicated instances and storage depth only
(`doc/architecture.rst`, Layout). The burst buffer has no reduced size yet.
Port delays start from the clock pin of the unit's first flip-flop, so the
port clock carries each corner's own insertion delay, and the corner report
takes the worst slack of every path group (`doc/architecture.rst`,
Synthesis). Control, ingress, the demapper, codeword assembly and egress
meet every layout figure, and so does the TPC decoder at its reduced size.
Of the first five, only egress was laid out again after
the last change of the tree, which touched neither the RTL nor the
settings of the other four. `make pnr` does not pass: the other five units have
not finished a layout on this 23 GB machine (`doc/known_issues.rst`).

## Measured results

Each figure names the make target that measured it and the commit of the RTL.
`doc/known_issues.rst` gives the reasons for every miss.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| decoder time, (64,57)^2 at four iterations, back to back | at most 2,200 cycles | 2,162 cycles | make unit-tpc_decoder |
| CW 30 dB above the signal, suppression at 2,000 samples | at least 30 dB | 59.6 to 70.8 dB on six carriers | make unit-notch_bank |
| chirp once per 1,000 samples | at least 15 dB down | 22.6 dB | make unit-notch_bank |
| chirp crossing the UW window, 10 dB above the burst | burst decoded | missed, CRC failed on all four bursts (passes 15 dB below the burst, make top-notch_chirp_weak) | make top-notch_chirp |
| FER gap fixed to floating point, QPSK (64,57)^2 at 1e-2 | at most 0.3 dB | 0.02 dB | make fer |
| throughput, 200 16APSK (64,57)^2 bursts, 240 Msym/s on 32 carriers, four iterations | no drop | 200 of 200 decoded, peak 1,150 of 1,280 pages and 40 of 128 jobs | make top-throughput |
| watchdog counts in normal traffic | below each bound | largest 0 of 16,384 (timing), 4,639 of 65,536 (carrier), 1,396 of 65,536 (egress) in the throughput case (commit a0c8eaf) | make top-throughput, top-stall_jobs |
| timing bias, notch engaged and compensated, 10 dB Es/N0, 104 bursts a point | under 1 % of a symbol, standard error under a third of it | ksel 0, 530 symbols: met from 0 to +-0.21 cycle per sample and from +-0.29 to +-0.40, missed at 11 of the 14 points from 0.22 to 0.28 (worst mean -1.75 % at +0.24, worst standard error 0.73 % at +0.25). 2,240 symbols: 2 of 14 met for ksel 0 (worst mean -3.10 %), 1 of 14 for ksel 1, none for ksel 2 and 3. ksel 1 and 2 at 530 symbols also miss beyond 0.28 on the standard error. Best of the reset loop shifts and the window pair 3 and 15 (C model of commit ddc28da; RTL of 5e2bfb1 equal at +-0.24 to +-0.26, RTL of ddc28da equal at ksel 3, +0.22) | make sweep-timing-model, make sweep-timing |
| interpolated bias table against the notched S-curve | within 0.1 % of a symbol | 0.084 % (ksel 0) | make bias-table |
| Es/N0 estimate, five bursts a point at 0 to 30 dB, QPSK and 8PSK with one pilot block, 16APSK with one and with none, each a random fraction of a symbol early or late | mean error within 1 dB at every level up to 20 dB, mean reading at least 22 dB at 25 and 30 dB, a result for every burst from 5 dB | missed at 8 of 28 points: mean error -3.35 to -16.30 dB at 0 dB in every setting, -1.10 dB (QPSK, 20 dB), +1.10 dB (16APSK with one pilot block, 15 dB), -1.50 and -1.90 dB (16APSK without one, 5 and 20 dB); every other mean up to 20 dB within 1 dB, mean readings at 25 and 30 dB of 22.80 dB and above, every burst from 5 dB with a result (commit 42904d8). One 16-symbol pilot block spreads about 1.25 dB rms a burst, at 0 dB its signal total can fall to zero, and without a pilot block the UW correlator's coarse frequency lowers the reading of bursts that start between samples, see doc/known_issues.rst | make top-esn0_accuracy |
| coverage of the RTL | 90 % of lines and branches, every cover point | 98.9 % of lines (5,044 of 5,098), 95.6 % of branches (1,971 of 2,062), 98 of 98 checked cover points hit; 20 error points of memories and queues that no test plants are not checked, each with its reason (commit 4c289d3) | make coverage |
| formal | voter masking, page ownership, header order, progress | voter masking, the FIFOs and the poison link write at a refill proved by induction; page ownership and page return bounded from reset at 17 and 19 cycles, header order within a carrier and head progress at 10 cycles, see doc/verification.rst | make formal |
| planted faults | 30 rows killed, at most two waived | 30 of 30 killed, none waived (commit 4c289d3) | make mutants |
| CI on two cores | under an hour (CI limit two hours) | missed: 78.5 minutes, 156.5 processor minutes (commit 4c289d3, `taskset -c 0,1 .ci/run`, the other six cores idle) | .ci/run |
| multipliers wider than 8x8 | at most 64 | 56 | make mults, make synth-assemble |
| SRAM bits | at most 1,600,000 | 1,594,752 in 80 macros | make synth-assemble |
| triplicated flip-flops | three times the voted width | met in every unit (72,954 for 24,318 voted bits, the joined netlist below) | make synth-assemble |
| clock, whole block joined, slow corner before placement | 480 MHz | met: +16.8 ps worst setup slack, no failing endpoint, 1,141,914 cells, 155,427.3 um2 (nine units and the top level of commit f26267d, the notch bank and burst buffer of commit 6d526b4, whose RTL is the same) | make synth-netlist-UNIT, make synth-glue, make synth-assemble |
| timing recovery alone | 480 MHz, area none | +365.6 ps, 155,230 cells and 20,875.6 um2, down from 173,181 cells and 23,108.5 um2 at commit 9391b60 (commit b639453, submodules kept) | make synth-unit-timing_recovery SYNTH_HIERARCHICAL=1 |
| control, burst detector, burst buffer and carrier recovery alone, a third of the period outside each port | 480 MHz | met by control, +296.1 ps (53,821 cells, commit 42de24e), the burst detector, +100.8 ps (234,838 cells, commit 4ec8407), the burst buffer, +114.9 ps (341,204 cells, commit 4ec8407), and carrier recovery, +224.2 ps (101,860 cells, commit 42de24e) | make synth-unit-UNIT |
| layout of the demapper alone, WC and BC | all nets routed, no DRC, no negative setup or hold slack | met: every net routed, 0 DRC, setup +368.1 / +528.2 ps, hold +87.5 / +17.1 ps, clock tree 153.3 to 190.6 / 87.4 to 113.2 ps, 24,629 cells in 2,895.3 um2 (RTL of 42904d8, constraints of 0897d68) | make pnr-unit-demapper |
| layout of codeword assembly alone, WC and BC | as above | met: every net routed, 0 DRC, setup +179.0 / +437.7 ps, hold +45.3 / +4.2 ps, clock tree 157.5 to 216.9 / 109.9 to 150.0 ps, 11,793 cells in 4,102.3 um2, hold repaired 5 ps above zero (RTL of c87b645, constraints of 0897d68, hold margin of 2357763) | make pnr-unit-cw_assembly |
| layout of control alone, WC and BC | as above | met: every net routed, 0 DRC, setup +49.3 / +363.0 ps, hold +71.5 / +5.8 ps, clock tree 286.4 to 336.2 / 163.5 to 203.1 ps, 48,684 cells in 7,962.2 um2, setup repaired 50 ps above zero (tree of 42de24e, control RTL unchanged since a648b31, constraints of 0897d68); detailed routing took 2 h 14 min with a peak of 18.8 GB | make pnr-unit-control |
| layout of ingress alone, WC and BC | as above | met: every net routed, 0 DRC, setup +35.6 / +414.1 ps, hold +66.5 / +6.4 ps, clock tree 201.8 to 231.8 / 117.3 to 136.5 ps, 20,081 cells in 3,057.5 um2 (RTL of a648b31, constraints of 0897d68) | make pnr-unit-ingress |
| layout of egress alone, WC and BC | as above | met: every net routed, 0 DRC, setup +44.6 / +372.8 ps, hold +53.5 / +2.3 ps, clock tree 173.2 to 204.2 / 98.2 to 120.0 ps, 17,053 cells in 2,991.3 um2, hold repaired 15 ps above zero (RTL of b243a8a, settings of 0ecac36, run in the tree of 4ee6ac5 with that margin given on the command line) | make pnr-unit-egress |
| layout of the TPC decoder alone at its reduced size, WC and BC | as above | met: every net routed, 0 DRC, setup +128.0 / +414.4 ps, hold +74.6 / +14.5 ps, clock tree 215.8 to 276.2 / 138.5 to 212.3 ps, 37,141 cells in 6,048.3 um2 (`N_ENGINES 1 N_BANKS 2 N_TESTS 2`, RTL of f7037de, tree of 348aaae); detailed routing took 1 h 07 min on four threads with a peak of 12.6 GB | make pnr-unit-tpc_decoder |
| layout of the notch bank, burst detector, burst buffer, timing recovery and carrier recovery | as above | not finished: the notch bank (89,787 cells, full size) was stopped twice by the kernel for lack of memory in detailed routing, the second time at 19.5 GB; the others were not routed (commit afe7fe1) | make pnr |
| netlists against their RTL ports from unknown values in Icarus | every output equal, control outputs known after reset | met over the 57,538 cycles of top-qpsk_burst after reset for the synthesized netlists of the layout runs of the demapper (RTL of 42904d8), codeword assembly (RTL of c87b645), ingress (RTL of a648b31), egress (RTL of b243a8a) and control (RTL of a648b31), control also over the 23,528 cycles of top-table_access; ingress replayed in the tree of commit 38be762, and control, from the netlist of a later layout run of the same RTL (tree of 42de24e), in the tree of commit 47eaac6 | make gate-demapper, gate-cw_assembly, gate-ingress, gate-egress, gate-control |

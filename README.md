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
what is missing or failing.

- Shared package, triplicated register with voter and repair, SECDED encoder
  and decoder, RAM wrappers over the ASAP7 fakeram macros with simulation
  models, synchronous FIFO, quarter-wave sine table.
- Control unit: APB4 slave with wait states and PSLVERR, triplicated register
  file, shadow registers and tables switched at the superframe tick, table
  window to the units' tables, counters for headers by status and cause, memory
  errors and voter disagreements, interrupt.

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

The test command is `make test`. CI runs `.ci/run`, which installs the Python
packages (numpy, scipy, galois) and runs:

```
make lint    # Verilator -Wall and slang on tnd_top
make elab    # Yosys elaboration: no latch, loop, undriven or multiply driven net
make test    # unit and top-level tests
```

Tools: Verilator 5.052, slang, Yosys 0.69 with read_slang, Python 3 with
numpy, scipy and galois. `make synth` runs the OpenROAD flow's synthesis on
ASAP7 outside CI (`FLOW_HOME` must point to the flow).

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| SRAM bits | at most 1,600,000 | 1,570,176 planned, not yet synthesized | make synth (not run) |
| multipliers wider than 8x8 | at most 64 | not yet measured | make synth (not run) |
| clock | 480 MHz on ASAP7 | not yet measured | make synth (not run) |

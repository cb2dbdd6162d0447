SHELL     := /bin/bash
BUILD     ?= build
VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys
JOBS      ?= $(shell nproc)
SEED      ?= 1

RTL_F     := rtl/tnd.f
MACRO_F   := rtl/macros/macros_sim.f
TOP       := tnd_top

# each unit testbench is dv/units/NAME/tb.f with top module tb_NAME
UNIT_TESTS := $(sort $(notdir $(patsubst %/tb.f,%,$(wildcard dv/units/*/tb.f))))

# top-level tests, each a plusarg of the top testbench
TOP_TESTS := $(shell cat dv/tb/tests.txt 2>/dev/null | grep -v '^\#')

# Verilator joins its C++ files into as many groups as it has build jobs unless told
# otherwise, so the group count is fixed to keep every compile small whatever JOBS is.
# Its run-once code (constructors, settle pass, coverage point registration) compiles
# at -O0, because -O1 takes 5 to 14 times longer on it and saves nothing at run time.
# So do the groups that hold only the testbench's initial blocks (scripts/initial_groups.mk).
SIM_FLAGS := --binary --timing --assert -O2 --x-initial unique --x-assign unique \
             -Wno-fatal -Wno-lint -Wno-style -Wno-UNOPTFLAT -Wno-MULTIDRIVEN \
             --build-jobs $(JOBS) --output-split 3000 --output-split-cfuncs 3000 --output-groups 16 \
             -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O1 -LDFLAGS -lm \
             -MAKEFLAGS --file=$(abspath scripts/initial_groups.mk)

# line, branch and cover-property counts, one data file a test under $(BUILD)/coverage
COVERAGE  ?= 0
COV_DIR   := $(abspath $(BUILD))/coverage
ifeq ($(COVERAGE),1)
SIM_FLAGS += --coverage-line --coverage-user scripts/coverage.vlt
COV_RUN    = +verilator+coverage+file+$(COV_DIR)/$(1).dat
endif

.PHONY: all lint elab mults test test-seconds build-top regs model clean synth synth-glue synth-assemble sta fer \
        notch-response bias-table delay-table detector-zero esn0-sweep esn0-top timing-loop sweep-timing sweep-timing-model chirp-float mutants coverage \
        coverage-check formal pnr

all: lint elab test

lint:
	@scripts/lint.sh

elab:
	@scripts/elab.sh

mults:
	@scripts/mults.sh

# the C model's self-checks run after the simulations and fail the run on their own
test:
	@if [ "$(COVERAGE)" = 1 ]; then rm -rf $(COV_DIR); fi
	@BUILD=$(BUILD) JOBS=$(JOBS) scripts/run_tests.sh $(UNIT_TESTS:%=unit-%) $(TOP_TESTS:%=top-%); status=$$?; \
	  if $(MAKE) --no-print-directory model > $(BUILD)/logs/model.log 2>&1; then echo "PASS  model self-checks"; \
	  else echo "FAIL  model self-checks, see $(BUILD)/logs/model.log"; status=1; fi; exit $$status

# the seconds of the last full make test, from which make test orders the tests
test-seconds:
	@BUILD=$(BUILD) scripts/test_seconds.sh

# unit testbench build and run; the binary is kept for run-unit-NAME
.PRECIOUS: $(BUILD)/unit-%/Vtb
$(BUILD)/unit-%/Vtb: FORCE
	@mkdir -p $(BUILD)/unit-$*
	@$(VERILATOR) $(SIM_FLAGS) -Mdir $(BUILD)/unit-$* -o Vtb --top-module tb_$* \
	  -f dv/units/$*/tb.f > $(BUILD)/unit-$*/build.log 2>&1 || (tail -30 $(BUILD)/unit-$*/build.log; exit 1)

unit-%: $(BUILD)/unit-%/Vtb
	@$(MAKE) --no-print-directory run-unit-$*

run-unit-%:
	@mkdir -p $(COV_DIR)
	@cd $(BUILD)/unit-$* && ./Vtb +verilator+rand+reset+2 +verilator+seed+$(SEED) +root=$(CURDIR) $(call COV_RUN,unit-$*) $(PLUSARGS)

# top testbench build and run; the C model is linked in, and a newer model library forces a relink
MODEL_LIB := $(abspath $(BUILD))/model/libtndmodel.a

$(BUILD)/top/Vtb: FORCE
	@mkdir -p $(BUILD)/top
	@$(MAKE) --no-print-directory -s -C dv/model BUILD=$(abspath $(BUILD))/model all > $(BUILD)/top/model.log 2>&1 \
	  || (tail -30 $(BUILD)/top/model.log; exit 1)
	@if [ $(MODEL_LIB) -nt $@ ]; then rm -f $@; fi
	@$(VERILATOR) $(SIM_FLAGS) -Mdir $(BUILD)/top -o Vtb --top-module tb_top \
	  dv/tb/tb.vlt -f dv/tb/tb.f $(MODEL_LIB) > $(BUILD)/top/build.log 2>&1 || (tail -30 $(BUILD)/top/build.log; exit 1)

build-top: $(BUILD)/top/Vtb

top-%: build-top
	@$(MAKE) --no-print-directory run-top-$*

run-top-%:
	@mkdir -p $(COV_DIR)
	@cd $(BUILD)/top && ./Vtb +verilator+rand+reset+2 +verilator+seed+$(SEED) +test=$* +root=$(CURDIR) \
	  $(call COV_RUN,top-$*) $(PLUSARGS)

# the suite once with coverage, then the totals; the check runs also when a test fails
coverage:
	@status=0; $(MAKE) --no-print-directory test COVERAGE=1 || status=1; \
	  $(MAKE) --no-print-directory coverage-check || status=1; exit $$status

coverage-check:
	@python3 scripts/coverage.py --build $(BUILD)

formal:
	@BUILD=$(BUILD) JOBS=$(JOBS) scripts/formal.sh

regs:
	python3 scripts/gen_regs.py

model:
	$(MAKE) -C dv/model BUILD=$(abspath $(BUILD))/model all check

clean:
	rm -rf $(BUILD)

FORCE:

# synthesis with the OpenROAD flow, outside CI. The whole block in one run
# does not fit the machine, so every unit goes through the flow alone, the top
# level is synthesized with every unit a black box, and the netlists are joined
# in SYN_WORK for timing and the report.
SYN_WORK      ?= /tmp/tnd_syn
SYN_UNIT_WORK ?= /tmp/tnd_syn_
SYN_UNITS      = control ingress notch_bank burst_detector burst_buffer timing_recovery \
                 carrier_recovery demapper cw_assembly tpc_decoder egress
SYN_DESIGN     = $(or $(DESIGN_NAME),tnd_top)
SYN_FLOW       = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
                 TND_ROOT=$(CURDIR) NUM_CORES=$(JOBS)
# the commit a run reads, marked dirty when rtl/ differs from it
SYN_COMMIT     = $(shell git rev-parse --short=7 HEAD)$(shell git status --porcelain rtl | grep -q . && echo -dirty)
# parameters tnd_top gives a unit, which a unit alone must be built with
SYN_PARAMS_control = N_PROT 11 N_INIT 8
# a unit's netlist may come from another work folder and commit, for example
# SYN_DIR_burst_buffer=/tmp/other_syn_burst_buffer SYN_COMMIT_burst_buffer=1234abc
SYN_DIRS       = $(foreach unit,$(SYN_UNITS),$(or $(SYN_DIR_$(unit)),$(SYN_UNIT_WORK)$(unit))$(if $(SYN_COMMIT_$(unit)),@$(SYN_COMMIT_$(unit))))

synth:
	@for unit in $(SYN_UNITS); do $(MAKE) --no-print-directory synth-netlist-$$unit || exit 1; done
	@$(MAKE) --no-print-directory synth-glue
	@$(MAKE) --no-print-directory synth-assemble

synth-netlist-%:
	@mkdir -p $(SYN_UNIT_WORK)$*
	@echo $(SYN_COMMIT) > $(SYN_UNIT_WORK)$*/rtl_commit.txt
	cd $(SYN_UNIT_WORK)$* && $(SYN_FLOW) WORK_HOME=$(SYN_UNIT_WORK)$* DESIGN_NAME=tnd_$* \
	  DESIGN_NICKNAME=tnd_$* VERILOG_TOP_PARAMS="$(SYN_PARAMS_$*)" synth

# a unit alone, timed with the block's port delays at its own ports
synth-unit-%: synth-netlist-%
	$(MAKE) --no-print-directory sta SYN_WORK=$(SYN_UNIT_WORK)$* DESIGN_NAME=tnd_$*

synth-glue:
	@mkdir -p $(SYN_UNIT_WORK)glue
	@echo $(SYN_COMMIT) > $(SYN_UNIT_WORK)glue/rtl_commit.txt
	cd $(SYN_UNIT_WORK)glue && $(SYN_FLOW) WORK_HOME=$(SYN_UNIT_WORK)glue \
	  SYNTH_BLACKBOXES="$(SYN_UNITS:%=tnd_%)" $(SYN_UNIT_WORK)glue/results/asap7/tnd_top/base/1_2_yosys.v

synth-assemble:
	python3 scripts/synth_assemble.py $(SYN_WORK) $(SYN_UNIT_WORK)glue $(SYN_DIRS)
	$(MAKE) --no-print-directory sta DESIGN_NAME=

# setup timing of the netlist in SYN_WORK at the slow corner, then the report
sta:
	cd $(SYN_WORK) && TND_ROOT=$(CURDIR) SYN_WORK=$(SYN_WORK) DESIGN=$(SYN_DESIGN) \
	  sta -no_init -exit $(CURDIR)/syn/sta.tcl > $(SYN_WORK)/sta.log 2>&1 || (tail -20 $(SYN_WORK)/sta.log; exit 1)
	python3 scripts/synth_report.py $(SYN_WORK) $(SYN_DESIGN)

# floating-point models, outside CI
fer:
	cd dv/py && python3 tpc_float.py --fixed --frames 800 --ebn0 3.25 3.375 3.5 3.625

notch-response:
	cd dv/py && python3 notch_float.py

bias-table:
	cd dv/py && python3 gardner.py

esn0-sweep:
	$(MAKE) --no-print-directory -C dv/model BUILD=$(abspath $(BUILD))/model $(abspath $(BUILD))/model/test_demod
	cd dv/py && python3 esn0_sweep.py $(abspath $(BUILD))/model/test_demod

# header Es/N0 of the whole-block C model on ESN0_SEEDS cases built like top-esn0_accuracy's, from seed 100
ESN0_SEEDS ?= 100
esn0-top:
	$(MAKE) --no-print-directory -C dv/model BUILD=$(abspath $(BUILD))/model $(abspath $(BUILD))/model/model_run
	cd dv/py && python3 esn0_top.py $(abspath $(BUILD))/model/model_run --first 100 --seeds $(ESN0_SEEDS) --jobs $(JOBS)

timing-loop:
	cd dv/py && python3 timing_loop.py --jobs 1

# floating-point receive chain on the notch_chirp case at the chirp amplitudes in CHIRP_AMPLITUDES
CHIRP_AMPLITUDES ?= 126 40 13 7
chirp-float:
	cd dv/py && python3 chirp_float.py --notch ideal lms --amplitude $(CHIRP_AMPLITUDES)

# timing-bias sweep over the notch frequency at the top level, outside CI; SWEEP_POINTS picks
# frequencies from 0 to 0.5 cycle per sample, each run on both sides of centre, SWEEP_KSEL the
# contraction factors, SWEEP_LENGTH the burst lengths (530, 2240 or 2560 symbols) and SWEEP_LOOP2
# the timing loop shifts of the averaging window (kp and ki, the first pair's 3 and 13 when empty);
# SWEEP_TABLE gives the C model another bias table
SWEEP_POINTS ?=
SWEEP_KSEL   ?= 0
SWEEP_LENGTH ?= 530
SWEEP_LOOP2  ?=
SWEEP_TABLE  ?=
SWEEP_ARGS    = --build $(BUILD) --jobs $(JOBS) --ksel $(SWEEP_KSEL) --length $(SWEEP_LENGTH) \
                $(if $(SWEEP_LOOP2),--loop2 $(SWEEP_LOOP2))
sweep-timing: build-top
	@python3 scripts/sweep_timing.py $(SWEEP_ARGS) -- $(SWEEP_POINTS)

# the same sweep on the C model's case runner
sweep-timing-model:
	$(MAKE) --no-print-directory -C dv/model BUILD=$(abspath $(BUILD))/model $(abspath $(BUILD))/model/model_run
	@python3 scripts/sweep_timing.py --model $(SWEEP_ARGS) $(if $(SWEEP_TABLE),--table $(SWEEP_TABLE)) -- $(SWEEP_POINTS)

# zero of the gardner detector's mean error at the true timing on the captures of DETECTOR_CASE, from the
# C model and from floating-point front ends, then the LMS zero's shift of it noise-free at the notch
# frequencies of DETECTOR_SHIFT for the contractions of DETECTOR_KSEL
DETECTOR_CASE  ?= timing_point_m240_p240
DETECTOR_SHIFT ?= -0.32 -0.31 -0.3 -0.29 -0.28 -0.27 -0.26 -0.25 -0.24 -0.23 -0.22 -0.21 -0.2 -0.19 -0.18 \
                  0.18 0.19 0.2 0.21 0.22 0.23 0.24 0.25 0.26 0.27 0.28 0.29 0.3 0.31 0.32
DETECTOR_KSEL  ?= 0
detector-zero:
	$(MAKE) --no-print-directory -C dv/model BUILD=$(abspath $(BUILD))/model $(abspath $(BUILD))/model/model_run
	@mkdir -p $(BUILD)/top/cases $(BUILD)/logs
	@test -f $(BUILD)/top/cases/$(DETECTOR_CASE)/expect.txt || \
	  (cd dv/py && python3 terminal.py --out $(abspath $(BUILD))/top/cases $(DETECTOR_CASE) > /dev/null)
	@rm -rf $(BUILD)/logs/detector-zero
	cd dv/py && python3 detector_zero.py --model-run $(abspath $(BUILD))/model/model_run \
	  --dump $(abspath $(BUILD))/logs/detector-zero --chain ideal idealq lms lmsq lms_tone -- \
	  $(abspath $(BUILD))/top/cases/$(DETECTOR_CASE)
	cd dv/py && python3 detector_zero.py --shift $(DETECTOR_SHIFT) --ksel $(DETECTOR_KSEL)

# uw peak delay table of timing recovery, written to the RTL package and the C model header
delay-table:
	cd dv/py && python3 delay_table.py

# planted faults, each against its own test in one copy of the tree that carries them all;
# MUTANT_UNITS picks the units whose rows run (default every unit)
MUTANT_UNITS ?= control ingress notch detector buffer timing carrier demapper assembly decoder egress
mutants:
	@python3 scripts/mutants.py run $(MUTANT_UNITS) --jobs $(JOBS)

# layout, outside CI: each unit of PNR_UNITS alone through the stock flow on
# ASAP7 (syn/config.mk and syn/constraint.sdc), then the corner report. A unit
# of more than 40,000 cells is laid out at the reduced size of its
# PNR_PARAMS_<unit> (doc/architecture.rst, Layout); the others are built with
# the parameters of their synthesis. make pnr lays out every unit, goes on
# past a failing one and fails at the end if any failed.
PNR_UNITS ?= $(SYN_UNITS)
PNR_PARAMS_burst_detector  = CARRIERS 4 OFFSETS 3
PNR_PARAMS_carrier_recovery = UW_PLACES 5 HOLD_JOBS 8 READ_CREDITS 2 TAG_DEPTH 4 LINK_DEPTH 4 OUT_DEPTH 2
PNR_PARAMS_tpc_decoder     = N_ENGINES 1 N_BANKS 2 N_TESTS 2
PNR_PARAMS_timing_recovery = BUILT_LANES 2 TAG_DEPTH 4 TABLE_DEPTH 16
PNR_WORK  ?= /tmp/tnd_pnr_
pnr_params = $(if $(filter undefined,$(origin PNR_PARAMS_$(1))),$(SYN_PARAMS_$(1)),$(PNR_PARAMS_$(1)))
pnr:
	@failed=; for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-unit-$$unit || failed="$$failed $$unit"; done; \
	  if [ -n "$$failed" ]; then echo "pnr: failed:$$failed"; exit 1; fi; \
	  echo "pnr: every layout passed ($(PNR_UNITS))"

pnr-unit-%:
	@mkdir -p $(PNR_WORK)$*
	@echo $(SYN_COMMIT) > $(PNR_WORK)$*/rtl_commit.txt
	cd $(PNR_WORK)$* && $(SYN_FLOW) WORK_HOME=$(PNR_WORK)$* DESIGN_NAME=tnd_$* DESIGN_NICKNAME=tnd_$* \
	  VERILOG_TOP_PARAMS="$(call pnr_params,$*)" > $(PNR_WORK)$*/flow.log 2>&1 || (tail -30 $(PNR_WORK)$*/flow.log; exit 1)
	cd $(PNR_WORK)$* && $(SYN_FLOW) WORK_HOME=$(PNR_WORK)$* DESIGN_NAME=tnd_$* DESIGN_NICKNAME=tnd_$* \
	  run RUN_SCRIPT=$(CURDIR)/syn/pnr_corners.tcl RUN_LOG_NAME_STEM=7_corners > /dev/null 2>&1 \
	  || (tail -20 $(PNR_WORK)$*/logs/asap7/tnd_$*/base/7_corners.log; exit 1)
	python3 scripts/pnr_report.py $(PNR_WORK)$* tnd_$*

# gate-level replay of a unit laid out alone, outside CI. The top testbench
# runs GATE_TEST on the RTL with a recorder bound into every unit that has a
# port table dv/gate/UNIT.ports, and the ports of the unit are replayed cycle
# by cycle against the synthesized netlist of its layout in Icarus, with the
# ASAP7 cell models and the macro models, from unknown values.
GATE_TEST    ?= qpsk_burst
GATE_TABLES   = $(sort $(wildcard dv/gate/*.ports))
GATE_CELLS    = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*.v))
GATE_MACROS   = $(shell cat $(MACRO_F))
# the netlist of another layout with GATE_NETLIST_UNIT=path
gate_netlist  = $(or $(GATE_NETLIST_$(1)),$(PNR_WORK)$(1)/results/asap7/tnd_$(1)/base/1_2_yosys.v)

$(BUILD)/gate-top/Vtb: FORCE
	@mkdir -p $(BUILD)/gate-top
	@python3 scripts/gate_replay.py bind $(GATE_TABLES) > $(BUILD)/gate-top/gate_bind.new
	@cmp -s $(BUILD)/gate-top/gate_bind.new $(BUILD)/gate-top/gate_bind.sv \
	  || mv $(BUILD)/gate-top/gate_bind.new $(BUILD)/gate-top/gate_bind.sv
	@$(MAKE) --no-print-directory -s -C dv/model BUILD=$(abspath $(BUILD))/model all > $(BUILD)/gate-top/model.log 2>&1 \
	  || (tail -30 $(BUILD)/gate-top/model.log; exit 1)
	@if [ $(MODEL_LIB) -nt $@ ]; then rm -f $@; fi
	@$(VERILATOR) $(SIM_FLAGS) -Mdir $(BUILD)/gate-top -o Vtb --top-module tb_top dv/tb/tb.vlt -f dv/tb/tb.f \
	  dv/gate/tnd_gate_dump.sv $(BUILD)/gate-top/gate_bind.sv $(MODEL_LIB) > $(BUILD)/gate-top/build.log 2>&1 \
	  || (tail -30 $(BUILD)/gate-top/build.log; exit 1)

gate-%: $(BUILD)/gate-top/Vtb
	@$(MAKE) --no-print-directory run-gate-$*

run-gate-%:
	@test -f dv/gate/$*.ports || (echo "FAIL  no port table dv/gate/$*.ports"; exit 1)
	@test -f "$(call gate_netlist,$*)" || (echo "FAIL  no netlist $(call gate_netlist,$*)"; exit 1)
	@test -n "$(GATE_CELLS)" || (echo "FAIL  no ASAP7 cell models under FLOW_HOME"; exit 1)
	@mkdir -p $(BUILD)/gate-$*
	@cd $(BUILD)/gate-top && ./Vtb +verilator+rand+reset+2 +verilator+seed+$(SEED) +test=$(GATE_TEST) \
	  +root=$(CURDIR) +gate_$*=$(abspath $(BUILD))/gate-$*/ports.txt > $(abspath $(BUILD))/gate-$*/rtl.log 2>&1; \
	  if ! grep -q "^PASS" $(abspath $(BUILD))/gate-$*/rtl.log || grep -q "^FAIL" $(abspath $(BUILD))/gate-$*/rtl.log; then \
	    tail -20 $(abspath $(BUILD))/gate-$*/rtl.log; echo "FAIL  top-$(GATE_TEST) on the RTL"; exit 1; fi
	@python3 scripts/gate_replay.py replay dv/gate/$*.ports $(call gate_netlist,$*) $(BUILD)/gate-$*/ports.txt $(BUILD)/gate-$*
	@iverilog -g2012 -s tb_gate -I $(BUILD)/gate-$* -o $(BUILD)/gate-$*/sim dv/gate/tb_gate.v $(call gate_netlist,$*) \
	  $(GATE_MACROS) $(GATE_CELLS) > $(BUILD)/gate-$*/build.log 2>&1 || (tail -20 $(BUILD)/gate-$*/build.log; exit 1)
	@vvp -n $(BUILD)/gate-$*/sim +ports=$(BUILD)/gate-$*/ports.txt > $(BUILD)/gate-$*/gate.log 2>&1; \
	  tail -40 $(BUILD)/gate-$*/gate.log; grep -q "^PASS" $(BUILD)/gate-$*/gate.log

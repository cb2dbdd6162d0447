# OpenROAD flow configuration; TND_ROOT is the repository root, set by the Makefile
export PLATFORM            = asap7
export DESIGN_NAME         = tnd_top
export DESIGN_NICKNAME     = tnd_top

export SYNTH_HDL_FRONTEND  = slang
export SYNTH_ARGS          = -noabc
export VERILOG_FILES       = $(shell cd $(TND_ROOT) && grep -hv '^-f' rtl/common/common.f rtl/*/*.f | grep -v '^$$' | sed 's|^|$(TND_ROOT)/|')
export VERILOG_DEFINES     = -D SYNTHESIS
export SDC_FILE            = $(TND_ROOT)/syn/constraint.sdc

TND_MACROS = fakeram7_256x256 fakeram_512x8 fakeram7_128x64 fakeram_256x64 fakeram7_256x32 \
             fakeregfile_32x46 fakeregfile_128x64
export ADDITIONAL_LEFS     = $(foreach m,$(TND_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS     = $(foreach m,$(TND_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export ADDER_MAP_FILE      :=
export MACRO_PLACE_HALO    = 2 2
export GDS_ALLOW_EMPTY     = fake.*

# the quarter-wave sine table is a 13,312-bit constant ROM, built from cells
export SYNTH_MEMORY_MAX_BITS = 16384

export CORE_UTILIZATION    = 40
export PLACE_DENSITY       = 0.5

# hold is repaired to 20 ps above zero slack. Codeword assembly keeps 5 ps,
# because its register file write data comes straight from i_dec_wr, and at
# 15 ps the hold repair of those port paths at BC reached the flow's limit of
# hold buffers in CTS. Egress keeps 15 ps, because at 20 ps its hold repair in
# CTS reached the same limit on the inputs of its landing buffer, and at 10 ps
# the routed wires took BC hold below zero.
export HOLD_SLACK_MARGIN   = $(if $(filter tnd_cw_assembly,$(DESIGN_NAME)),5,$(if $(filter tnd_egress,$(DESIGN_NAME)),15,20))

# Control's read path from the APB ports to o_prdata has a third of the period
# on each side, so its repair aims 50 ps above zero slack to cover the routed
# wires.
export SETUP_SLACK_MARGIN  = $(if $(filter tnd_control,$(DESIGN_NAME)),50,0)

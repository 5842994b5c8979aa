# OpenROAD flow configuration for one block of the engine on ASAP7
# ITB_ROOT and DESIGN_NAME are set by the project Makefile (make synth / make pnr)

export PLATFORM = asap7
export DESIGN_NAME ?= itb_top
export DESIGN_NICKNAME = $(DESIGN_NAME)

export VERILOG_FILES = $(addprefix $(ITB_ROOT)/,$(shell cat $(ITB_ROOT)/rtl/itb.f))
export SDC_FILE = $(ITB_ROOT)/syn/constraints.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1
export ADDER_MAP_FILE :=

# Slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros behind itb_ram_1p and itb_ram_1r1w
ITB_MACROS = fakeram7_256x256 fakeram7_64x256 fakeram7_256x32 fakeram7_2048x39 \
  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach m,$(ITB_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(ITB_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60
export TNS_END_PERCENT = 100

# Detailed routing stops after ten iterations, so that a block's layout ends
# in about two hours on four threads. A block left with violations is
# reported with their count and is not closed.
export DETAILED_ROUTE_END_ITERATION ?= 10

# Hold repair aims 10 ps above zero, because routing parasitics take back
# about 10 ps from the margin the clock-tree step leaves. A 30 ps margin ran
# into the flow's limit on inserted buffers.
export HOLD_SLACK_MARGIN = 10
export PRE_CTS_TCL = $(ITB_ROOT)/syn/repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(ITB_ROOT)/syn/repair.tcl

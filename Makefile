# Itabuna-G2D build and check targets

SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)
RTL_F := rtl/itb.f
MACRO_F := rtl/itb_macros.f
RTL_SRC := $(shell cat $(RTL_F))
MACRO_SRC := $(shell cat $(MACRO_F))

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

.PHONY: all lint lint-verilator lint-slang test test-unit test-top elab perf clean

all: lint elab test

# Lint: Verilator -Wall and slang on the shipped design
lint: lint-verilator lint-slang

lint-verilator:
	$(VERILATOR) --lint-only -Wall -f $(RTL_F) -f $(MACRO_F) --top-module itb_top

lint-slang:
	$(SLANG) --lint-only --top itb_top $(RTL_SRC) $(MACRO_SRC)

# Elaboration: no latch, combinational loop, undriven or multiply driven net
elab:
	mkdir -p $(BUILD)/elab
	TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/yosys.log -c syn/elab.tcl

# Tests: unit benches and top-level tests
test:
	bash dv/run_tests.sh all

test-unit:
	bash dv/run_tests.sh unit

test-top:
	bash dv/run_tests.sh top

perf:
	bash dv/run_tests.sh perf

clean:
	rm -rf $(BUILD)

# Implementation on ASAP7 (outside CI): UNIT selects one block, default the whole engine
UNIT ?= itb_top
FLOW_HOME ?= /opt/orfs/flow
ORFS = $(MAKE) -C $(FLOW_HOME) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  ITB_ROOT=$(CURDIR) DESIGN_NAME=$(UNIT) WORK_HOME=$(abspath $(BUILD))/orfs/$(UNIT) \
  FLOW_VARIANT=base NUM_CORES=$(JOBS)

.PHONY: synth sta pnr layout-table

synth:
	TMPDIR=/tmp $(ORFS) synth

# Slow- and fast-corner timing of the synthesized block, before placement
sta:
	TMPDIR=/tmp $(ORFS) run RUN_SCRIPT=$(CURDIR)/syn/sta.tcl RUN_LOG_NAME_STEM=sta

# Layout, then slack and clock insertion of the routed block at both corners
pnr:
	TMPDIR=/tmp $(ORFS)
	TMPDIR=/tmp $(ORFS) run RUN_SCRIPT=$(CURDIR)/syn/layout.tcl RUN_LOG_NAME_STEM=layout

# README rows of the routed blocks named in UNITS
UNITS ?= $(UNIT)
layout-table:
	python3 syn/layout_table.py $(foreach u,$(UNITS),$(abspath $(BUILD))/orfs/$(u))

# Paths between units: every unit's synthesized netlist (make synth) under a
# netlist of itb_top, timed at the slow corner. The units' parameters are
# dropped from the top netlist, so both scaler instances take the default
# table client.
STITCH_UNITS = itb_regs itb_desc itb_sched itb_qos itb_walk itb_rdma itb_unpack itb_scale \
  itb_rot itb_unpack_mask itb_comp itb_pack itb_wdma
STITCH_DIR = $(abspath $(BUILD))/stitch
STITCH_NETLISTS = $(foreach u,$(STITCH_UNITS),$(abspath $(BUILD))/orfs/$(u)/results/asap7/$(u)/base/1_2_yosys.v)

.PHONY: stitch
stitch:
	mkdir -p $(STITCH_DIR)
	STITCH_UNITS="$(STITCH_UNITS)" STITCH_TOP=$(STITCH_DIR)/itb_top_params.v \
	  STITCH_STUBS=$(STITCH_DIR) TMPDIR=/tmp \
	  $(YOSYS) -q -l $(STITCH_DIR)/yosys.log -c syn/stitch_top.tcl
	sed -e '/^  itb_[a-z_]* #($$/,/^  ) /{/^  itb_/s/ #($$//;/^    \./d;s/^  ) /  /}' \
	  $(STITCH_DIR)/itb_top_params.v > $(STITCH_DIR)/itb_top.v
	TMPDIR=/tmp STITCH_NETLISTS="$(STITCH_NETLISTS) $(STITCH_DIR)/itb_top.v" STITCH_STUBS=$(STITCH_DIR) \
	  $(ORFS) run RUN_SCRIPT=$(CURDIR)/syn/stitch.tcl RUN_LOG_NAME_STEM=stitch

# Gate-level runs of one unit's netlist, the routed one where the block has been laid out
# and the synthesized one otherwise: the reset check from X in Icarus (units of GL_UNITS),
# then the jobs of dv/gl/tests.list on itb_top with the netlist in place of the unit's RTL
GL_UNITS = itb_top $(STITCH_UNITS)
GL_RESULTS = $(abspath $(BUILD))/orfs/$(UNIT)/results/asap7/$(UNIT)/base
GL_NETLIST = $(firstword $(wildcard $(GL_RESULTS)/6_final.v) $(GL_RESULTS)/1_2_yosys.v)
GL_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GL_CELLS = $(wildcard $(GL_CELL_DIR)/asap7sc7p5t_*_RVT_TT_*.v)
GL_DIR = $(BUILD)/gl/$(UNIT)

.PHONY: gl gl-reset gl-top
# A failing reset check does not stop the top-level jobs, so both results are reported
gl:
	@case " $(GL_UNITS) " in *" $(UNIT) "*) ;; *) echo "no gate-level run for $(UNIT)"; exit 1 ;; esac
	@failed=0; \
	$(MAKE) --no-print-directory gl-reset || failed=1; \
	case " $(STITCH_UNITS) " in *" $(UNIT) "*) $(MAKE) --no-print-directory gl-top || failed=1 ;; esac; \
	exit $$failed

gl-reset:
	test -f $(GL_NETLIST)
	@echo "netlist $(GL_NETLIST)"
	mkdir -p $(GL_DIR)
	iverilog -g2012 -DGL_$(shell echo $(UNIT) | tr a-z A-Z) -s tb_gl -o $(GL_DIR)/tb_gl.vvp \
	  rtl/common/itb_pkg.sv dv/gl/tb_gl.sv $(GL_CELLS) $(MACRO_SRC) $(GL_NETLIST) 2>$(GL_DIR)/iverilog.log \
	  || { cat $(GL_DIR)/iverilog.log; false; }
	vvp -n $(GL_DIR)/tb_gl.vvp | tee $(GL_DIR)/tb_gl.log
	grep -q "^GL PASS" $(GL_DIR)/tb_gl.log

gl-top:
	@echo "netlist $(GL_NETLIST)"
	bash dv/gl/top.sh $(UNIT) $(GL_NETLIST) $(abspath $(GL_DIR))/top $(abspath $(BUILD))/gl/obj \
	  $(GL_CELL_DIR) $(JOBS)

# NumPy and ffmpeg checks of dumped jobs alone (also part of make test)
.PHONY: test-model
test-model:
	bash dv/model/check.sh

# Formal proofs (SymbiYosys) and the Verilator run of their concurrent copies
.PHONY: formal
formal:
	bash dv/formal/run.sh

# Line, branch and cover-point coverage of the unit benches and top-level tests
.PHONY: coverage
coverage:
	bash dv/coverage/run.sh

# Equivalence of itb_unpack_csc with the CSC of 6392423 behind one input stage, with
# i_en high and the rounding constant less M * P cut on both sides (eqy, outside CI,
# needs the history). Both sides take the package of the tree.
CSC_GOLD = 6392423
CSC_EQUIV_DIR = $(abspath $(BUILD))/equiv/itb_unpack_csc

.PHONY: equiv-csc
equiv-csc:
	rm -rf $(CSC_EQUIV_DIR)
	mkdir -p $(CSC_EQUIV_DIR)/gold $(CSC_EQUIV_DIR)/gate
	for module in itb_unpack_csc itb_unpack_csc_lane; do \
	  git show $(CSC_GOLD):rtl/units/$$module.sv > $(CSC_EQUIV_DIR)/gold/$$module.sv || exit 1; \
	done
	cp rtl/common/itb_pkg.sv dv/formal/itb_unpack_csc_delay.sv $(CSC_EQUIV_DIR)/gold/
	cp rtl/common/itb_pkg.sv rtl/units/itb_unpack_csc.sv rtl/units/itb_unpack_csc_lane.sv $(CSC_EQUIV_DIR)/gate/
	cp dv/formal/itb_unpack_csc_equiv.eqy dv/formal/itb_unpack_csc_gold.tcl \
	  dv/formal/itb_unpack_csc_gate.tcl $(CSC_EQUIV_DIR)/
	cd $(CSC_EQUIV_DIR) && TMPDIR=/tmp timeout 2400 eqy -f -j $(JOBS) -d work itb_unpack_csc_equiv.eqy \
	  > eqy.log 2>&1; tail -3 eqy.log; grep -q "DONE (PASS" eqy.log

# Mutants: deliberate one-line faults applied to copies, each run against its test
.PHONY: mutants
mutants:
	bash dv/mutants/run.sh all

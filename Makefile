# Moosehead-D2D build and test

SHELL := /bin/bash
BUILD := build
RTL_F := rtl/mh_d2d.f
LANE_F := rtl/mh_lane_repair.f
JOBS ?= $(shell nproc)
VERILATOR ?= verilator
# slang runs with every warning but four groups about signedness and operand
# types, which loop indices (int) against widths (int unsigned) raise all over;
# Verilator's WIDTH checks cover real width mismatches. Empty output
# connections are the message port's missing TKEEP and TLAST. The unused ports
# are PPROT, which both APB slaves accept and ignore, and in the lane repair
# synthesis build i_rx_mask of mh_lane_regs, which only its assertions read.
SLANG_FLAGS := -Weverything -Werror -Wno-sign-compare -Wno-sign-conversion \
  -Wno-arith-op-mismatch -Wno-bitwise-op-mismatch -Wno-empty-output-connection \
  -Wno-unused-port

.PHONY: all lint elab test latency coverage mutants formal model synth synth-units pnr gate clean

all: lint elab test

# Lint the simulation and the synthesis builds with both front ends
lint:
	@echo "lint: verilator -Wall, simulation build"
	$(VERILATOR) --lint-only -Wall --assert --top-module mh_d2d -f $(RTL_F) rtl/lint.vlt
	@echo "lint: verilator -Wall, synthesis build"
	$(VERILATOR) --lint-only -Wall -DSYNTHESIS --top-module mh_d2d -f $(RTL_F) rtl/lint.vlt \
	  $(FLOW_HOME)/platforms/asap7/verilog/fakeram7_64x256.sv
	@echo "lint: slang, simulation build"
	slang $(SLANG_FLAGS) --top mh_d2d -f $(RTL_F)
	@echo "lint: slang, synthesis build"
	@# The macro stub is an empty black box, so its output port is undriven
	slang $(SLANG_FLAGS) -Wno-undriven-port -DSYNTHESIS --top mh_d2d -f $(RTL_F) \
	  $(FLOW_HOME)/platforms/asap7/verilog/fakeram7_64x256.sv
	@echo "lint: verilator -Wall, lane repair simulation build"
	$(VERILATOR) --lint-only -Wall --assert --top-module mh_lane_repair -f $(LANE_F) rtl/lint.vlt
	@echo "lint: verilator -Wall, lane repair synthesis build"
	$(VERILATOR) --lint-only -Wall -DSYNTHESIS --top-module mh_lane_repair -f $(LANE_F) rtl/lint.vlt
	@echo "lint: slang, lane repair simulation build"
	slang $(SLANG_FLAGS) --top mh_lane_repair -f $(LANE_F)
	@echo "lint: slang, lane repair synthesis build"
	@# Only the assertions read the lane maps rx_source, tx_select and tx_source of
	@# mh_lane_repair, so they are set but unused once SYNTHESIS drops them. The
	@# simulation build above still checks every variable of this kind.
	slang $(SLANG_FLAGS) -Wno-unused-but-set-variable -DSYNTHESIS --top mh_lane_repair -f $(LANE_F)
	@echo "lint: clean"

# Elaborate in Yosys and check for latches, loops and undriven nets
elab:
	@mkdir -p $(BUILD)/elab $(BUILD)/elab_lane
	TMPDIR=/tmp yosys -q -l $(BUILD)/elab/yosys.log -c syn/elab.tcl
	ELAB_DIR=$(BUILD)/elab_lane TMPDIR=/tmp yosys -q -l $(BUILD)/elab_lane/yosys.log -c syn/elab_lane.tcl

# Test lists with their known issues, the adapter's and the lane repair block's
D2D_TESTS := dv/tests/list dv/tests/known_issues
LANE_TESTS := dv/lane/tests/list dv/lane/tests/known_issues \
  dv/lane/tests/list_d2d dv/lane/tests/known_issues_d2d

# Run every list in one run on coverage builds, keeping the data for make coverage
test:
	JOBS=$(JOBS) dv/run_tests.sh $(D2D_TESTS) $(LANE_TESTS)

# Measure line, branch and cover-point coverage of each block over the same run
coverage:
	JOBS=$(JOBS) dv/coverage/run.sh $(D2D_TESTS) --lane $(LANE_TESTS)

# Apply each drawn fault to a copy and run the test that should catch it
mutants:
	dv/mutants/run.sh -j $(JOBS)

# Report the worst uncontended latency per ratio pair
latency:
	dv/tb/run_top.sh latency_table

# Prove the sequencer and crossing properties with SymbiYosys
formal:
	JOBS=$(JOBS) bash formal/run.sh $(BUILD)/formal

# Blocks of synth, synth-units and pnr: both by default, or d2d (the adapter) or
# lane alone with BLOCK. gate checks one block, the adapter unless BLOCK=lane.
BLOCK ?= all
export BLOCK
SYN_BLOCKS := $(if $(filter all,$(BLOCK)),d2d lane,$(BLOCK))
syn_build = $(BUILD)$(if $(filter lane,$(1)),/syn_lane)

# Synthesize the full-size design of each block for ASAP7 and time it at both corners
synth:
	@status=0; for block in $(SYN_BLOCKS); do \
	  BLOCK=$$block syn/synth.sh $(BUILD)$$([ $$block = lane ] && echo /syn_lane)/synth || status=1; \
	done; exit $$status

# Synthesize each unit alone with the same flow, for cells and flip-flops per unit
synth-units:
	@status=0; for block in $(SYN_BLOCKS); do \
	  BLOCK=$$block syn/units.sh $(BUILD)$$([ $$block = lane ] && echo /syn_lane)/units || status=1; \
	done; exit $$status

# Lay out each block unit by unit and check every run (outside CI)
pnr:
	syn/pnr.sh $(BUILD)/pnr

# Check the synthesized netlist: one top-level case and reset from X (outside CI)
ifeq ($(BLOCK),lane)
NETLIST ?= $(call syn_build,lane)/synth/flow/results/asap7/mh_lane_repair/base/1_2_yosys.v
endif
NETLIST ?= $(BUILD)/synth/flow/results/asap7/mh_d2d/base/1_2_yosys.v
gate:
	dv/gate/$(if $(filter lane,$(BLOCK)),run_lane.sh,run.sh) $(NETLIST)

# Model-check the link protocol and the register crossing (outside CI)
model:
	$(MAKE) -C dv/protocol BUILD=$(abspath $(BUILD))/model
	bash dv/unit/regs/run_model.sh

clean:
	rm -rf $(BUILD)

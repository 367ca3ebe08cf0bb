SHELL := /bin/bash
SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
ROOT := $(abspath $(SYN_DIR)/..)
BUILD_DIR ?= $(ROOT)/build
WORK := $(BUILD_DIR)/syn

# abc hangs under a long TMPDIR or without a terminal type
export TMPDIR := /tmp
export TERM := xterm

ifeq ($(strip $(FLOW_HOME)),)
  $(error FLOW_HOME must point at the OpenROAD flow scripts)
endif

TOPS := nb_top_obj nb_top_twr
PNR_UNITS := nb_ttc nb_lnk nb_sort nb_feat nb_tree nb_acc nb_dec nb_mdl nb_spy nb_mon nb_csr

# nb_tree is laid out at 32 trees, every other unit at its full size
pnr_params_nb_tree := NumTrees 32

# builds that contain the tree engine take its abstract in their own variant
ENGINE := nb_tree_engine
ENGINE_BUILDS := nb_tree $(TOPS)

# sizes and tests of the gate-level runs
GATE_TREES := 8
GATE_TOP_TREES := 4
GATE_TOP_TESTS := uc3_tower uc4 unmapped

UNIT ?=
PARAMS ?=
RESULTS = $(WORK)/results/asap7

ORFS = cd $(WORK) && $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(SYN_DIR)/config.mk WORK_HOME=$(WORK) UNIT=$(UNIT) PARAMS='$(PARAMS)'

# synthesis of a build around the engine reads the engine's abstract
SYNTH_ORFS = $(ORFS) $(if $(filter $(UNIT),$(ENGINE_BUILDS)),HARD_ENGINE=1 FLOW_VARIANT=engine)

TIMING = run RUN_SCRIPT=$(SYN_DIR)/timing.tcl

.PHONY: synth pnr synth-unit pnr-unit check-unit synth-engine abstract-engine netlist gate gate-obj \
  gate-top clean

synth:
	@for top in $(TOPS); do \
	  $(MAKE) --no-print-directory synth-unit UNIT=$$top PARAMS='NumTrees 128' || exit 1; \
	done

# the engine's timing model and outline come from its floorplan
synth-engine:
	$(MAKE) --no-print-directory synth-unit UNIT=$(ENGINE) PARAMS=
	$(MAKE) --no-print-directory abstract-engine UNIT=$(ENGINE) PARAMS=

# the abstract is rewritten only after a new floorplan, so that the builds
# around the engine are not synthesized again for nothing
ENGINE_RESULTS := $(RESULTS)/$(ENGINE)/base

abstract-engine: check-unit
	$(ORFS) floorplan
	@if [ ! -e $(ENGINE_RESULTS)/$(ENGINE)_WC.lib ] || \
	    [ $(ENGINE_RESULTS)/2_floorplan.odb -nt $(ENGINE_RESULTS)/$(ENGINE)_WC.lib ]; then \
	  $(ORFS) do-generate_abstract ABSTRACT_SOURCE=2_floorplan; \
	fi

pnr:
	$(foreach unit,$(PNR_UNITS),$(MAKE) --no-print-directory pnr-unit UNIT=$(unit) PARAMS='$(pnr_params_$(unit))' &&) true

check-unit:
	@test -n "$(UNIT)" || { echo "UNIT must name the module to build"; exit 1; }
	@mkdir -p $(WORK)

synth-unit: check-unit
ifneq ($(filter $(UNIT),$(ENGINE_BUILDS)),)
	$(MAKE) --no-print-directory synth-engine
endif
	$(SYNTH_ORFS) synth
	$(SYNTH_ORFS) $(TIMING) TIMING_STAGE=synth RUN_LOG_NAME_STEM=timing_synth

netlist: check-unit
	$(SYNTH_ORFS) synth

# layout is flat, nb_tree included
pnr-unit: check-unit
	$(ORFS) finish
	$(ORFS) $(TIMING) TIMING_STAGE=final RUN_LOG_NAME_STEM=timing_final

# gate-level checks at reduced sizes. They take the netlists whatever their
# slack, which synth-unit reports.
gate:
	$(MAKE) --no-print-directory gate-obj
	$(MAKE) --no-print-directory gate-top

# object build in icarus, reset from X and directed events
gate-obj:
	$(MAKE) --no-print-directory synth-engine
	$(MAKE) --no-print-directory netlist UNIT=nb_top_obj PARAMS='NumTrees $(GATE_TREES)'
	$(SYN_DIR)/gate.sh $(BUILD_DIR)/gate $(GATE_TREES) \
	  $(RESULTS)/nb_top_obj_NumTrees$(GATE_TREES)/engine/1_2_yosys.v $(ENGINE_RESULTS)/1_2_yosys.v

# tower build under the top-level testbench in verilator
gate-top:
	$(MAKE) --no-print-directory synth-engine
	$(MAKE) --no-print-directory netlist UNIT=nb_top_twr PARAMS='NumTrees $(GATE_TOP_TREES)'
	$(ROOT)/dv/gate/run_top.sh $(BUILD_DIR)/gate_top $(GATE_TOP_TREES) '$(GATE_TOP_TESTS)' \
	  $(RESULTS)/nb_top_twr_NumTrees$(GATE_TOP_TREES)/engine/1_2_yosys.v $(ENGINE_RESULTS)/1_2_yosys.v

clean:
	rm -rf $(WORK)

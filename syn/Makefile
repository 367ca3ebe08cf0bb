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

# builds that contain the tree engine take its own netlist
ENGINE := nb_tree_engine
ENGINE_BUILDS := nb_tree $(TOPS)

# size of the gate-level check
GATE_PARAMS := NumTrees 8

UNIT ?=
PARAMS ?=
empty :=
NICKNAME = $(UNIT)$(if $(strip $(PARAMS)),_$(subst $(empty) ,,$(strip $(PARAMS))))
RESULTS = $(WORK)/results/asap7

ORFS = cd $(WORK) && $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(SYN_DIR)/config.mk WORK_HOME=$(WORK) UNIT=$(UNIT) PARAMS='$(PARAMS)' \
  HARD_ENGINE=$(if $(filter $(UNIT),$(ENGINE_BUILDS)),1,0)

TIMING = $(ORFS) run RUN_SCRIPT=$(SYN_DIR)/timing.tcl

.PHONY: synth pnr synth-unit pnr-unit check-unit synth-engine gate clean

synth: synth-engine
	@for top in $(TOPS); do \
	  $(MAKE) --no-print-directory synth-unit UNIT=$$top PARAMS='NumTrees 128' || exit 1; \
	done

synth-engine:
	$(MAKE) --no-print-directory synth-unit UNIT=$(ENGINE) PARAMS=

pnr:
	$(foreach unit,$(PNR_UNITS),$(MAKE) --no-print-directory pnr-unit UNIT=$(unit) PARAMS='$(pnr_params_$(unit))' &&) true

check-unit:
	@test -n "$(UNIT)" || { echo "UNIT must name the module to build"; exit 1; }
	@mkdir -p $(WORK)

# a build around the engine runs yosys with the engine as a black box, then
# links the two netlists
synth-unit: check-unit
ifneq ($(filter $(UNIT),$(ENGINE_BUILDS)),)
	$(MAKE) --no-print-directory synth-engine
	$(ORFS) FLOW_VARIANT=blackbox $(RESULTS)/$(NICKNAME)/blackbox/1_2_yosys.v
endif
	$(ORFS) synth
	$(TIMING) TIMING_STAGE=synth RUN_LOG_NAME_STEM=timing_synth

pnr-unit: check-unit
ifneq ($(filter $(UNIT),$(ENGINE_BUILDS)),)
	$(MAKE) --no-print-directory synth-unit
endif
	$(ORFS) finish
	$(TIMING) TIMING_STAGE=final RUN_LOG_NAME_STEM=timing_final

# gate-level check of the object build at a reduced size
gate:
	$(MAKE) --no-print-directory synth-engine
	$(MAKE) --no-print-directory synth-unit UNIT=nb_top_obj PARAMS='$(GATE_PARAMS)'
	$(SYN_DIR)/gate.sh $(RESULTS)/nb_top_obj_$(subst $(empty) ,,$(GATE_PARAMS))/base/1_2_yosys.v \
	  $(BUILD_DIR)/gate

clean:
	rm -rf $(WORK)

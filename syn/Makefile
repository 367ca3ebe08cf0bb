SHELL := /bin/bash
SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
ROOT := $(abspath $(SYN_DIR)/..)
BUILD_DIR ?= $(ROOT)/build
WORK := $(BUILD_DIR)/syn

# abc hangs under a long TMPDIR
export TMPDIR := /tmp

ifeq ($(strip $(FLOW_HOME)),)
  $(error FLOW_HOME must point at the OpenROAD flow scripts)
endif

TOPS := nb_top_obj nb_top_twr
PNR_UNITS := nb_ttc nb_lnk nb_feat nb_tree nb_acc nb_dec nb_mdl nb_spy nb_mon nb_csr

# nb_tree is laid out at 32 trees, every other unit at its full size
pnr_params_nb_tree := NumTrees 32

UNIT ?=
PARAMS ?=

ORFS = cd $(WORK) && $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(SYN_DIR)/config.mk WORK_HOME=$(WORK) UNIT=$(UNIT) PARAMS='$(PARAMS)'

.PHONY: synth pnr synth-unit pnr-unit check-unit clean

synth:
	@for top in $(TOPS); do \
	  $(MAKE) --no-print-directory synth-unit UNIT=$$top PARAMS='NumTrees 128' || exit 1; \
	done

pnr:
	$(foreach unit,$(PNR_UNITS),$(MAKE) --no-print-directory pnr-unit UNIT=$(unit) PARAMS='$(pnr_params_$(unit))' &&) true

check-unit:
	@test -n "$(UNIT)" || { echo "UNIT must name the module to build"; exit 1; }
	@mkdir -p $(WORK)

synth-unit: check-unit
	$(ORFS) synth
	$(ORFS) run RUN_SCRIPT=$(SYN_DIR)/timing.tcl TIMING_STAGE=synth RUN_LOG_NAME_STEM=timing_synth

pnr-unit: check-unit
	$(ORFS) finish
	$(ORFS) run RUN_SCRIPT=$(SYN_DIR)/timing.tcl TIMING_STAGE=final RUN_LOG_NAME_STEM=timing_final

clean:
	rm -rf $(WORK)

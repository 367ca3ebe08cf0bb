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
# nb_feat comes last, because its blocks take the longest
PNR_UNITS := nb_ttc nb_lnk nb_sort nb_tree nb_acc nb_dec nb_mdl nb_spy nb_mon nb_csr nb_feat

# nb_tree is laid out at 32 trees, every other unit at its full size, unless
# PARAMS is given
pnr_params_nb_tree := NumTrees 32

# Hard blocks of each build. A block is a unit of its own, built from this
# folder's config and constraints, and the builds that name it place its
# abstract as a macro. Synthesis takes the tree engine from its flat build
# (variant base). Layout takes each block from its block build (variant
# block), whose power pins and routing stay below the layers that the build
# around it uses. nb_tree and nb_feat are assembled in variant hier.
ENGINE := nb_tree_engine
$(foreach top,nb_tree $(TOPS),$(eval synth_blocks_$(top) := $(ENGINE)))
pnr_blocks_nb_tree := $(ENGINE)
pnr_blocks_nb_feat := nb_sort nb_feat_sine nb_feat_mht nb_feat_pair

# sizes and tests of the gate-level runs
GATE_TREES := 8
GATE_TOP_TREES := 4
GATE_TOP_TESTS := uc3_tower uc4 unmapped

UNIT ?=
PARAMS ?=
RESULTS = $(WORK)/results/asap7

ORFS = cd $(WORK) && $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(SYN_DIR)/config.mk WORK_HOME=$(WORK) UNIT=$(UNIT) PARAMS='$(PARAMS)'

SYNTH_ORFS = $(ORFS) $(if $(synth_blocks_$(UNIT)),HARD_BLOCKS='$(synth_blocks_$(UNIT))' FLOW_VARIANT=engine)
PNR_ORFS = $(ORFS) $(if $(pnr_blocks_$(UNIT)),HARD_BLOCKS='$(pnr_blocks_$(UNIT))' BLOCK_VARIANT=block \
  FLOW_VARIANT=hier,$(if $(filter block,$(VARIANT)),FLOW_VARIANT=block))

TIMING = run RUN_SCRIPT=$(SYN_DIR)/timing.tcl

.PHONY: synth pnr synth-unit pnr-unit pnr-check check-unit synth-engine harden netlist gate gate-obj \
  gate-top congestion paths clean

synth:
	@for top in $(TOPS); do \
	  $(MAKE) --no-print-directory synth-unit UNIT=$$top PARAMS='NumTrees 128' || exit 1; \
	done

# synthesis takes the engine's abstract from its floorplan, or from its
# routed result where that is up to date
synth-engine:
	$(MAKE) --no-print-directory synth-unit UNIT=$(ENGINE) PARAMS=
	$(MAKE) --no-print-directory harden UNIT=$(ENGINE) PARAMS= VARIANT=base HARDEN_STAGE=floorplan

# A block is hardened by running its flow in VARIANT to HARDEN_STAGE and
# writing its abstract, the outline, pins and a timing model per corner. The
# abstract is taken from the routed result when that is newer than the
# floorplan, and from the floorplan otherwise. It is rewritten only when its
# source is newer or was another stage, so that the builds around the block
# are not synthesized again for nothing.
VARIANT ?= block
HARDEN_STAGE ?= finish
BLOCK_ORFS = $(ORFS) FLOW_VARIANT=$(VARIANT)

harden: check-unit
	$(BLOCK_ORFS) $(HARDEN_STAGE)
	@results=$(RESULTS)/$(UNIT)/$(VARIANT); \
	source=2_floorplan; \
	if [ $$results/6_final.odb -nt $$results/2_floorplan.odb ]; then source=6_final; fi; \
	if [ ! -e $$results/$(UNIT).lef ] || [ $$results/$$source.odb -nt $$results/$(UNIT).lef ] || \
	    ! grep -qs "load_design $$source.odb" $(WORK)/logs/asap7/$(UNIT)/$(VARIANT)/generate_abstract.log; then \
	  echo "abstract of $(UNIT) from $$source"; \
	  $(BLOCK_ORFS) do-generate_abstract ABSTRACT_SOURCE=$$source; \
	fi

# every unit is laid out and checked, whatever the result of the others
pnr:
	@failed=""; \
	$(foreach unit,$(PNR_UNITS),$(MAKE) --no-print-directory pnr-unit UNIT=$(unit) || failed="$$failed $(unit)";) \
	if [ -n "$$failed" ]; then echo "pnr failed:$$failed"; exit 1; fi

check-unit:
	@test -n "$(UNIT)" || { echo "UNIT must name the module to build"; exit 1; }
	@mkdir -p $(WORK)

synth-unit: check-unit
ifneq ($(synth_blocks_$(UNIT)),)
	$(MAKE) --no-print-directory synth-engine
endif
	$(SYNTH_ORFS) synth
	$(SYNTH_ORFS) $(TIMING) TIMING_STAGE=synth RUN_LOG_NAME_STEM=timing_synth

netlist: check-unit
	$(SYNTH_ORFS) synth

# setup paths of a synthesized unit from FROM (input ports, or cells) to TO
# (output ports, all endpoints unless set), the worst one to each endpoint
FROM ?=
TO ?=
paths: check-unit
	@test -n "$(FROM)" || { echo "FROM must name input ports or cells"; exit 1; }
	$(SYNTH_ORFS) run RUN_SCRIPT=$(SYN_DIR)/paths.tcl RUN_LOG_NAME_STEM=paths FROM='$(FROM)' TO='$(TO)'

# A unit with hard blocks is laid out after them, and passes when its blocks
# and its own top level pass the checks. The top level is timed against the
# blocks' timing models, and the paths inside a block in the block's own run.
# A unit without blocks is laid out flat, and VARIANT=block lays a block out
# and checks it on its own.
pnr-unit pnr-check: PARAMS = $(pnr_params_$(UNIT))
pnr-unit pnr-check: VARIANT = base

# PNR_STAGE and HARDEN_STAGE stop the unit and its blocks at an earlier
# stage of the flow, without the checks.
PNR_STAGE ?= finish

pnr-unit: check-unit
	$(foreach block,$(pnr_blocks_$(UNIT)),$(MAKE) --no-print-directory harden UNIT=$(block) PARAMS= VARIANT=block &&) true
	$(PNR_ORFS) $(PNR_STAGE)
ifeq ($(PNR_STAGE),finish)
	@status=0; \
	$(foreach block,$(pnr_blocks_$(UNIT)),$(MAKE) --no-print-directory pnr-check UNIT=$(block) PARAMS= VARIANT=block || status=1;) \
	$(MAKE) --no-print-directory pnr-check || status=1; \
	exit $$status
endif

pnr-check: check-unit
	$(PNR_ORFS) $(TIMING) TIMING_STAGE=final RUN_LOG_NAME_STEM=timing_final

# The global router writes a congestion report every fifth extra iteration.
# This sums the overflow of one of them by region and by the source of each
# net, on the database that the router read.
OPENROAD ?= openroad
ITERATION ?= 10
congestion: PARAMS = $(pnr_params_$(UNIT))
congestion: check-unit
	@nickname=$(UNIT)$$(echo '$(if $(strip $(PARAMS)),_$(strip $(PARAMS)))' | tr -d ' '); \
	variant=$(if $(pnr_blocks_$(UNIT)),hier,base); \
	ODB=$(RESULTS)/$$nickname/$$variant/4_cts.odb \
	REPORT=$(WORK)/reports/asap7/$$nickname/$$variant/congestion-$(ITERATION).rpt \
	$(OPENROAD) -no_init -exit $(SYN_DIR)/congestion.tcl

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
	  $(RESULTS)/nb_top_obj_NumTrees$(GATE_TREES)/engine/1_2_yosys.v $(RESULTS)/$(ENGINE)/base/1_2_yosys.v

# tower build under the top-level testbench in verilator
gate-top:
	$(MAKE) --no-print-directory synth-engine
	$(MAKE) --no-print-directory netlist UNIT=nb_top_twr PARAMS='NumTrees $(GATE_TOP_TREES)'
	$(ROOT)/dv/gate/run_top.sh $(BUILD_DIR)/gate_top $(GATE_TOP_TREES) '$(GATE_TOP_TESTS)' \
	  $(RESULTS)/nb_top_twr_NumTrees$(GATE_TOP_TREES)/engine/1_2_yosys.v $(RESULTS)/$(ENGINE)/base/1_2_yosys.v

clean:
	rm -rf $(WORK)

# one flow configuration for every unit and top. Set UNIT to the module and
# PARAMS to its top-level parameters as name value pairs (NumTrees 32).

SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
RTL_DIR ?= $(abspath $(SYN_DIR)/../rtl)

ifeq ($(strip $(UNIT)),)
  $(error UNIT must name the module to build)
endif

empty :=
space := $(empty) $(empty)

export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)$(if $(strip $(PARAMS)),_$(subst $(space),,$(strip $(PARAMS))))

# a unit is read with its build's file list and slang elaborates its hierarchy only
FILE_LIST = $(RTL_DIR)/$(if $(filter nb_top_twr,$(UNIT)),nb_twr.f,nb_obj.f)
export VERILOG_FILES = $(patsubst rtl/%,$(RTL_DIR)/%,$(filter %.sv,$(shell cat $(FILE_LIST))))
export VERILOG_INCLUDE_DIRS = $(RTL_DIR)
export VERILOG_DEFINES = -D SYNTHESIS
export VERILOG_TOP_PARAMS = $(PARAMS)
export SDC_FILE = $(SYN_DIR)/constraints.sdc

# synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(filter-out %_WC.lib,$(ADDITIONAL_LIBS)) $(ENGINE_BC_LIB)

# sram macros behind nb_ram_sp and register files behind nb_ram_2p
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x32.lef \
  $(PLATFORM_DIR)/lef/fakeram7_256x256.lef \
  $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# the tree engine is synthesized once as its own design (UNIT=nb_tree_engine)
# and abstracted at floorplan. Builds around it read that abstract as a
# macro, which keeps every instance of the engine out of their yosys and
# timing runs. The engine's source is left out of those builds, because the
# front end gives a black box of it the engine's generate variables as
# parameters, which the netlist reader refuses.
ENGINE = nb_tree_engine
ENGINE_RESULTS = $(WORK_HOME)/results/$(PLATFORM)/$(ENGINE)/base
ifeq ($(HARD_ENGINE),1)
  VERILOG_FILES := $(filter-out %/$(ENGINE).sv,$(VERILOG_FILES))
  export ADDITIONAL_LEFS += $(ENGINE_RESULTS)/$(ENGINE).lef
  export ADDITIONAL_LIBS += $(ENGINE_RESULTS)/$(ENGINE)_WC.lib
  ENGINE_BC_LIB = $(ENGINE_RESULTS)/$(ENGINE)_BC.lib
endif

# hold is repaired to a small margin, because the final parasitics move
# some paths by a few picoseconds after the last repair
export HOLD_SLACK_MARGIN ?= 15

# floorplan
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY ?= 0.60

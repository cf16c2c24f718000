# Salween-HN OpenROAD flow configuration

export PLATFORM = asap7

# Locate the repository from this file
SHN_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# Select the design, whole block by default
# A unit with interface ports is laid out through its flat-port wrapper in syn/, named after the
# design.
export DESIGN_NAME ?= shn_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
SHN_FILE_LIST ?= $(SHN_ROOT)/rtl/shn_top.f
SHN_FILES := $(filter-out -% +%,$(shell sed -e 's:\(//\|\#\).*::' $(SHN_FILE_LIST)))
SHN_WRAPPER := $(wildcard $(SHN_ROOT)/syn/$(DESIGN_NAME).sv)
export VERILOG_FILES = $(addprefix $(SHN_ROOT)/,$(SHN_FILES)) $(SHN_WRAPPER)
export SDC_FILE = $(SHN_ROOT)/syn/constraint.sdc

# Map RAM wrappers to the platform macros
export VERILOG_DEFINES = -D SHN_ASAP7
export SYNTH_HDL_FRONTEND = slang

# Synthesize by module
# Flat synthesis of the full-size design spent more than two hours in ABC. Modules above the
# platform's minimum keep size are mapped one at a time, and resource sharing is skipped.
export SYNTH_HIERARCHICAL = 1
export SYNTH_ARGS = -noabc -noshare
export SYNTH_SCRIPT = $(SHN_ROOT)/syn/synth.tcl

# Map adders with generic cells
export ADDER_MAP_FILE =

# List the RAM macros
SHN_RAM_MACROS = fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_64x256 \
                 fakeram7_128x64 fakeram7_256x32 fakeram7_256x34 fakeram7_256x256 \
                 fakeram7_2048x39 fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(SHN_RAM_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(SHN_RAM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Time the slow and the fast corner
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.55
export MACRO_PLACE_HALO = 2 2

# Place a unit's macros from its own script where it has one
# The script is syn/UNIT_macros.tcl, after the unit's name without the wrapper suffix. The macro
# placer then finds every macro fixed and skips them.
export MACRO_PLACEMENT_TCL = $(wildcard $(SHN_ROOT)/syn/$(patsubst %_flat,%,$(DESIGN_NAME))_macros.tcl)

# Repair the worst 5% of failing endpoints for total slack
# Repairing every failing endpoint ran for hundreds of iterations without moving the worst slack.
# The worst path is always repaired.
export TNS_END_PERCENT = 5

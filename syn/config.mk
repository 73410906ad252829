SYN_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

TOP ?= wptr_top
SYN_FILE_LIST ?= $(SYN_ROOT)/rtl/wptr.f

export PLATFORM = asap7
export DESIGN_NAME = $(TOP)

# DESIGN FILES
# A block not yet in the shipped list can bring its own, as SYN_EXTRA_FILES_<top>.
SYN_LISTED_FILES := $(shell $(SYN_ROOT)/syn/list_files $(SYN_ROOT) $(SYN_FILE_LIST))
export VERILOG_FILES = $(SYN_LISTED_FILES) $(filter-out $(SYN_LISTED_FILES),$(SYN_EXTRA_FILES_$(TOP)))
export SDC_FILE = $(SYN_ROOT)/syn/constraints.sdc

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
# Yosys collects a flop array read in full every cycle as one wide memory
# padded to a power of two entries, so the young-order notionals of the
# position unit (24 x 166 bits) show as 5,312 bits. The limit is raised to let
# such arrays through, and the RAM wrappers keep every real table on macros.
export SYNTH_MEMORY_MAX_BITS = 65536
export ADDER_MAP_FILE =

# HIERARCHY
# Modules marked keep_hierarchy (the 32-row multiplexers of the RAM row
# selects) are not flattened, and the canonicalize step lets instances of one
# shape share a module, so ABC maps each shape once.
export SYNTH_CANONICALIZE_TCL = $(SYN_ROOT)/syn/share_modules.tcl

# MACROS
# The simulation models give the names, and synthesis sees only the Liberty views.
SYN_MACROS = $(basename $(notdir $(wildcard $(SYN_ROOT)/rtl/macros/*.sv)))
export ADDITIONAL_LEFS = $(foreach macro,$(SYN_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(SYN_MACROS),$(LIB_DIR)/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
export CORE_UTILIZATION ?= 40
export MACRO_PLACE_HALO = 2 2

# LAYOUT
# A unit laid out on its own has thousands of ports for its area, so its pins
# are placed one track apart. A block whose pins still do not fit the edge of
# the die gets a lower utilization as LAYOUT_UTILIZATION_<top>.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
LAYOUT_UTILIZATION_wptr_decision = 20
ifneq ($(LAYOUT_UTILIZATION_$(TOP)),)
  export CORE_UTILIZATION = $(LAYOUT_UTILIZATION_$(TOP))
endif

# OpenROAD-flow-scripts configuration of the block and its units on ASAP7
# RDD_SIZE selects the build by its list rtl/$(RDD_SIZE).f (full, reduced, triple or
# triple_reduced), RDD_TOP the module to run.
RDD_ROOT := $(realpath $(dir $(lastword $(MAKEFILE_LIST)))..)
RDD_SIZE ?= full
RDD_TOP ?= rdd_top

export PLATFORM = asap7
export DESIGN_NAME = $(RDD_TOP)
export DESIGN_NICKNAME = rdd_$(RDD_SIZE)
export FLOW_VARIANT = $(RDD_TOP)
export WORK_HOME ?= $(RDD_ROOT)/build/syn/orfs

# Sources, include folders and defines from the .f lists, nested lists expanded
RDD_LIST := $(shell cd $(RDD_ROOT) && flist() { while read -r opt name; do \
  case "$$opt" in (-f) flist < "$$name" ;; ('') ;; (*) echo "$$opt" ;; esac; \
  done; }; flist < rtl/$(RDD_SIZE).f)
export VERILOG_FILES = $(addprefix $(RDD_ROOT)/,$(filter-out +%,$(RDD_LIST)))
export VERILOG_INCLUDE_DIRS = $(patsubst +incdir+%,$(RDD_ROOT)/%,$(filter +incdir+%,$(RDD_LIST)))
export VERILOG_DEFINES = $(patsubst +define+%,-D%,$(filter +define+%,$(RDD_LIST)))
export SDC_FILE = $(RDD_ROOT)/syn/constraints.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# The checkpoint maps are flop arrays by design, because a snapshot copies
# every entry in one cycle. The largest holds 4,608 bits.
export SYNTH_MEMORY_MAX_BITS = 8192

# Memory macros
RDD_MACROS = fakeram7_128x64 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach m,$(RDD_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(RDD_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*

# Corners: slow for setup, fast for hold
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
# rdd_stg carries the cores' ports and the fabric port, 6,249 pins in the dual
# build and 7,459 in the triple build. At the default two tracks apart they need
# a die so large (14% utilization) that detailed routing ran past 14 GB, so its
# pins go one track apart on a die sized for its cells.
RDD_UTILIZATION_rdd_stg = 30
RDD_PIN_ARGS_rdd_stg = -min_distance 1 -min_distance_in_tracks
# The CRC accumulators and the store buffer's granule compare are XOR and
# compare trees with wide fan-in, and detailed routing did not converge at the
# default density, so both get more room.
RDD_UTILIZATION_rdd_sig = 28
RDD_UTILIZATION_rdd_vsb = 30
RDD_DENSITY_rdd_sig = 0.45
RDD_DENSITY_rdd_vsb = 0.48
export CORE_UTILIZATION ?= $(or $(RDD_UTILIZATION_$(RDD_TOP)),40)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= $(or $(RDD_DENSITY_$(RDD_TOP)),0.60)
export PLACE_PINS_ARGS = $(RDD_PIN_ARGS_$(RDD_TOP))

# Hold repair margin (ps) at clock-tree synthesis and global routing
# Hold is repaired on the parasitics estimated from placement and global
# routing, and rdd_stg's input-to-register hold paths lost up to 4.1 ps
# against the extracted parasitics of the routed unit at the slow corner, so
# its repair aims above zero.
RDD_HOLD_MARGIN_rdd_stg = 20
export HOLD_SLACK_MARGIN = $(or $(RDD_HOLD_MARGIN_$(RDD_TOP)),0)
export MACRO_PLACE_HALO = 2 2

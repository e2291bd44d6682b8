# OpenROAD flow configuration for every synthesis top, set from the synth target of the Makefile

SYN_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))

export PLATFORM = asap7
export DESIGN_NAME = $(SYNTH_TOP)
export DESIGN_NICKNAME = $(SYNTH_TOP)

# Design
export VERILOG_FILES = $(SYNTH_FILES)
export VERILOG_INCLUDE_DIRS = $(SYNTH_INCDIRS)
export VERILOG_DEFINES = -D SYNTHESIS
export VERILOG_TOP_PARAMS = $(SYNTH_PARAMS)
export SDC_FILE = $(SYN_DIR)/constraints.sdc

# Front end
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS ?= -noabc

# Register-file macros. bpf_ram_1r1w tiles every RAM above 4096 bits with them. The memory limit
# is set by the 512 x 16 constant table of bpf_pu_alpha, which maps to logic.
REGFILE_MACROS = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(REGFILE_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(REGFILE_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export SYNTH_MEMORY_MAX_BITS ?= 8192
export MACRO_PLACE_HALO = 2 2

# Slow corner for timing, fast corner kept for hold
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY = fake.*

# No full-adder cell map, ABC maps the adders with the rest of the logic
export ADDER_MAP_FILE :=

# Floorplan and placement for make pnr. Synthesis ignores these. A unit whose ports do not fit on
# the edge of a 40 % die is given a lower utilization on the make command line.
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY_LB_ADDON ?= 0.20

# PNR_PINS=dense fits 3.5 times the pins on an edge, for a unit whose die is set by its ports
PNR_PINS ?= default
ifeq ($(PNR_PINS),dense)
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
else ifneq ($(PNR_PINS),default)
$(error PNR_PINS is $(PNR_PINS), not default or dense)
endif

# Repair every failing endpoint. Hold is repaired to 30 ps beyond the constraints, because the
# extracted wires after detailed routing took up to 15 ps of hold slack from the estimate of the
# repair step, and a register-file macro's clock pin arrives late at BC.
export TNS_END_PERCENT = 100
export HOLD_SLACK_MARGIN = 30

# No per-step metrics reports, whose power report stalled for over 18 minutes on large sparse dies
export SKIP_REPORT_METRICS ?= 1

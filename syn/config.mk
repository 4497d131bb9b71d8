# OpenROAD flow configuration, shared by the whole block and by each unit
export PLATFORM = asap7
export DESIGN_NAME ?= nd_rach_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export VERILOG_FILES = $(shell cat $(ND_FILES))
export VERILOG_DEFINES = -D SYNTHESIS -D ND_ASAP7_MACROS
export SDC_FILE = $(ND_ROOT)/syn/constraints.sdc

# Unmapped arrays over this size are refused, or shrunk to one row when mocked
export SYNTH_MEMORY_MAX_BITS ?= 4096
export SYNTH_MOCK_LARGE_MEMORIES ?= 0

# Memory macros
ND_MACROS = fakeram7_256x256 fakeram7_64x256 fakeregfile_128x64 fakeregfile_64x64 \
            fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(ND_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(ND_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2
export ADDER_MAP_FILE :=

# Slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Repair hold past zero in the global-route pass only. The last repair runs on
# global-route parasitics, which put the fast-corner clock insertion about 17 ps later
# than the routed tree does, so a register that drives an output port loses that much
# hold after routing. 20 ps covers that shift. The same margin at clock tree synthesis
# adds far more buffers, so the flow's default of 0 stays there.
ND_GRT_HOLD_MARGIN ?= 20
export ND_GRT_HOLD_BUFFERS ?= 50
ifneq ($(filter do-5_1_grt,$(MAKECMDGOALS)),)
export HOLD_SLACK_MARGIN = $(ND_GRT_HOLD_MARGIN)
endif
export PRE_CTS_TCL = $(ND_ROOT)/syn/grt_hold.tcl
export PRE_GLOBAL_ROUTE_TCL = $(ND_ROOT)/syn/grt_hold.tcl

# Place the ring macros of nd_sample_mem as a fixed array on a die of its own. The automatic
# placer left channels that the power grid could not reach at a 2 um halo, and global placement
# did not converge at 10 um.
ifeq ($(DESIGN_NAME),nd_sample_mem)
export MACRO_PLACEMENT_TCL = $(ND_ROOT)/syn/sample_mem_macros.tcl

# Stack the banks (33 at full size) in rows of at most 11, and shrink the die of the full
# array by one column pitch (53.298 um) per missing column and one row pitch (95.04 um) per
# missing row
ND_SMEM_BANKS := $(shell echo "$(VERILOG_TOP_PARAMS)" | \
  awk '{n = 33; for (i = 1; i < NF; i += 2) if ($$i == "BANKS") n = $$(i + 1); print n}')
export ND_SMEM_ROWS := $(shell echo $$(( ($(ND_SMEM_BANKS) + 10) / 11 )))
export ND_SMEM_COLUMNS := $(shell echo $$(( ($(ND_SMEM_BANKS) + $(ND_SMEM_ROWS) - 1) / $(ND_SMEM_ROWS) )))
ND_SMEM_DIE := $(shell awk -v c=$(ND_SMEM_COLUMNS) -v r=$(ND_SMEM_ROWS) \
  'BEGIN {printf "%g %g", 598.32 - (11 - c) * 53.298, 297.54 - (3 - r) * 95.04}')
export DIE_AREA = 0 0 $(ND_SMEM_DIE)
export CORE_AREA = 1.08 1.08 $(shell echo $(ND_SMEM_DIE) | \
  awk '{printf "%g %g", $$1 - 1.08, $$2 - 1.08}')
export CORE_UTILIZATION =
else ifeq ($(DESIGN_NAME),nd_verify)
# Place the seventeen macros of nd_verify at its reduced size in three columns of up to six, on
# the left and right edges and in the middle, pins facing cells. The automatic placer put rows of
# them on the bottom and top edges, and detailed placement could not move a clock buffer out of
# the bottom row's 32 um band.
export MACRO_PLACEMENT_TCL = $(ND_ROOT)/syn/verify_macros.tcl

# Fit a column of six 28 um macros in the height, and about 18,500 um2 for the cells in the two
# channels between the columns
export DIE_AREA = 0 0 142.56 180.9
export CORE_AREA = 1.08 1.08 141.48 179.82
export CORE_UTILIZATION =
else ifeq ($(DESIGN_NAME),nd_regs)
# Give the 4,258 pins of nd_regs at four carriers a die whose edge holds them. At 40 %
# utilization its 2,505 um2 of cells would give an edge of about 330 um, about 3,400 places.
export CORE_UTILIZATION ?= 15
else ifeq ($(DESIGN_NAME),nd_fht_dpdi)
# Spread the cells of nd_fht_dpdi to ease its detailed route. At 40 % utilization and a
# placement density of 0.55 the first pass ended with 7,194 violations after 48 minutes.
export CORE_UTILIZATION ?= 30
export PLACE_DENSITY ?= 0.45
else
export CORE_UTILIZATION ?= 40
endif
export PLACE_DENSITY ?= 0.55
export SKIP_LAST_GASP ?= 1

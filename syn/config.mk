export PLATFORM = asap7

ROOT := $(abspath $(dir $(DESIGN_CONFIG))/..)

# SYNTH_TOP picks a unit instead of the whole block, SYNTH_PARAMS holds name value pairs
export DESIGN_NAME = $(or $(SYNTH_TOP),clm_pmc)
export DESIGN_NICKNAME = $(DESIGN_NAME)
export VERILOG_TOP_PARAMS = $(SYNTH_PARAMS)
export SDC_FILE = $(ROOT)/syn/constraint.sdc

# the ram wrappers in syn/ build each array from macros, the ones in rtl/ stay behavioral
RTL_FILES := $(shell cat $(ROOT)/rtl/clm_pmc.f)
export VERILOG_FILES = $(addprefix $(ROOT)/,$(patsubst rtl/clm_ram_%,syn/clm_ram_%,$(RTL_FILES)))

MACROS = fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_64x256 fakeram7_128x64 \
  fakeram7_256x32 fakeram7_256x34 fakeram7_256x256 fakeram7_2048x39 \
  fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_CANONICALIZE_TCL = $(ROOT)/syn/keep.tcl
export ADDER_MAP_FILE =

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# openroad threads, kept low because two or three units are laid out at once
export NUM_CORES ?= 3

# layout, taken unit by unit through SYNTH_TOP
export PLACE_DENSITY ?= 0.5

# repair aims past zero because the final timing uses extracted parasitics, not estimates
export SETUP_SLACK_MARGIN ?= 20
export HOLD_SLACK_MARGIN ?= 20

# slack, cells and routing per corner for scripts/pnr_report.py
export POST_FINAL_REPORT_TCL = $(ROOT)/syn/pnr_final.tcl

# These units have far more pins than their cells need edge for, at the sizes that make pnr
# lays out. The die is sized for the pins at the placer's two tracks apart on all four sides,
# with a fifth left for corners and straps.
PIN_DIE_clm_ret_xbar = 100
PIN_DIE_clm_pull_net = 110
PIN_DIE_clm_mgmt = 130
PIN_DIE = $(PIN_DIE_$(DESIGN_NAME))

# The fakeram7 macros are nearly all of the extent map's area. At 55% the core is 389 um square,
# which leaves a 40 um channel between its two macro rows. At 65% the channel would be 9 um.
UTILIZATION_clm_extent_map = 55

# At 40% the power grid of the read path cannot repair every channel between its reorder buffer
# macros (PDN-0179), and at 36% it can.
UTILIZATION_clm_host_rd = 36

# The return path's head registers leave global routing over capacity at the platform's 25%
# layer reserve, at 40% utilization (111 overflows) and at 35% (66, scattered over M2 to M7).
UTILIZATION_clm_mem_port_ret = 35
FASTROUTE_TCL_clm_mem_port_ret = $(ROOT)/syn/fastroute.tcl
ifneq ($(FASTROUTE_TCL_$(DESIGN_NAME)),)
export FASTROUTE_TCL = $(FASTROUTE_TCL_$(DESIGN_NAME))
endif

# The extent map's macros are placed in two rows by syn/extent_map_macros.tcl, in the order the
# flow's macro placer chose for them. Each row stands 8 um off the core edge, so that the output
# buffers of o_lk_entry sit beside the read-data end of their macro instead of in the channel
# between the rows, and the lookup entry pins are held on that edge next to their macro.
IO_CONSTRAINTS_clm_extent_map = $(ROOT)/syn/extent_map_pins.tcl

# The return crossbar's line feeds straight through its multiplexer to every host, so each
# bit's input and output pins are placed side by side.
IO_CONSTRAINTS_clm_ret_xbar = $(ROOT)/syn/ret_xbar_pins.tcl
export IO_CONSTRAINTS = $(IO_CONSTRAINTS_$(DESIGN_NAME))
MACRO_PLACEMENT_TCL_clm_extent_map = $(ROOT)/syn/extent_map_macros.tcl
export MACRO_PLACEMENT_TCL = $(MACRO_PLACEMENT_TCL_$(DESIGN_NAME))

ifneq ($(PIN_DIE),)
export DIE_AREA = 0 0 $(PIN_DIE) $(PIN_DIE)
export CORE_AREA = 2 2 $(shell expr $(PIN_DIE) - 2) $(shell expr $(PIN_DIE) - 2)
else
export CORE_UTILIZATION ?= $(or $(UTILIZATION_$(DESIGN_NAME)),40)
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN ?= 2
endif

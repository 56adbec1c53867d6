# Read by the OpenROAD flow as DESIGN_CONFIG. The unit top comes in as DESIGN_NAME and its netlist
# from synthesis as SYNTH_NETLIST_FILES.
LAYOUT_DIR := $(dir $(abspath $(DESIGN_CONFIG)))

# DESIGN
export PLATFORM = asap7
export DESIGN_NAME ?= lk_regs
export DESIGN_NICKNAME = $(DESIGN_NAME)
export SDC_FILE = $(LAYOUT_DIR)lk_lsu.sdc

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM MACROS
# The L1 data banks, the L1 tag copies and the SSIT of the predictor.
LAYOUT_MACROS = fakeram_256x64 fakeregfile_128x64 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
# The macros have no layout of their own.
export GDS_ALLOW_EMPTY = fake.*

# FLOORPLAN AND PLACEMENT
# The units have wide ports for their size, so pins take every track of the edge. Units with more
# pins than the edge of a 45 % core can hold also take a second layer at each edge and a larger
# core.
utilization.lk_fwd = 20
utilization.lk_sq = 30
utilization.lk_dc_arb = 30
utilization.lk_dc_drain = 30
utilization.lk_dc_lookup = 30
utilization.lk_dc_snoop = 30
utilization.lk_dc_wb = 30
utilization.lk_tlb_port = 30
utilization.lk_sb_entry = 30
utilization.lk_sb_release = 30
utilization.lk_sb_atomic = 10
utilization.lk_sb_drain = 10
utilization.lk_lq_reissue = 30
utilization.lk_lq_scam = 30
utilization.lk_lq_lcam = 30
export CORE_UTILIZATION = $(or $(utilization.$(DESIGN_NAME)),45)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
ifneq ($(utilization.$(DESIGN_NAME)),)
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
endif

# ROUTING
# The SSIT macros have M4 pins flush with their edge and their own supply rails 0.024 um away. The
# router dropped vias onto these pins from M5 and its M4 patches reached the rails, so M5 is
# blocked along the pin edges of the predictor's macros.
pre_route.lk_mdp = $(LAYOUT_DIR)macro_pin_keepout.tcl
export PRE_GLOBAL_ROUTE_TCL = $(pre_route.$(DESIGN_NAME))

# RESET TIMING
export PRE_CTS_TCL = $(LAYOUT_DIR)layout_async_pins.tcl

# SIGN-OFF FIGURES
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)layout_signoff.tcl

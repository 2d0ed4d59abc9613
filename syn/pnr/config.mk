# Layout settings of elb_tiadc for the OpenROAD flow on IHP SG13G2, read by the flow's Makefile.
# PNR_VARIANT (go or gos) picks the top; PNR_NETLIST is the netlist from synthesis (make synth).

PNR_HOME := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
PROJECT_HOME := $(abspath $(PNR_HOME)/../..)
PNR_VARIANT ?= go
PNR_NETLIST ?= $(PROJECT_HOME)/build/synth/$(PNR_VARIANT)/elb_tiadc_$(PNR_VARIANT).v

export DESIGN_NAME = elb_tiadc_$(PNR_VARIANT)
export DESIGN_NICKNAME = elb_tiadc_$(PNR_VARIANT)
export PLATFORM = ihp-sg13g2

# The flow takes the netlist as it is and the project's constraints, with min and max port delays
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(PROJECT_HOME)/syn/elb_tiadc.sdc

# Timing at the slow (1.08 V, 125 C) and fast (1.32 V, -40 C) corners
export CORNERS = slow fast

# The FIFO's two-port SRAM macro, 64 words of 32 bits, eight of them
SRAM = RM_IHPSG13_2P_64x32_c2
SRAM_REF = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
export ADDITIONAL_LEFS = $(SRAM_REF)/lef/$(SRAM).lef
export ADDITIONAL_SLOW_LIBS = $(SRAM_REF)/lib/$(SRAM)_slow_1p08V_125C.lib
export ADDITIONAL_TYP_LIBS = $(SRAM_REF)/lib/$(SRAM)_typ_1p20V_25C.lib
export ADDITIONAL_FAST_LIBS = $(SRAM_REF)/lib/$(SRAM)_fast_1p32V_m55C.lib
export ADDITIONAL_GDS = $(SRAM_REF)/gds/$(SRAM).gds

# Floorplan: the macros stand in one column on the left, in pairs whose pins face a channel of
# standard cells; the logic fills the rest. The core is sized from the netlist's area, so a new
# netlist needs no new figures, and keeps 20 um to the die for the power ring.
export CORE_UTILIZATION = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 20
export MACRO_PLACEMENT_TCL = $(PNR_HOME)/macro_place.tcl
export MACRO_PLACE_HALO = 5 5
export PLACE_DENSITY = 0.60

# Power grid of the platform's kind, with Metal5 stripes joining the macros' Metal4 rails
export PDN_TCL = $(PNR_HOME)/pdn.tcl

# Timing repair keeps a hold margin for the fast corner
export HOLD_SLACK_MARGIN = 0.2
export SETUP_SLACK_MARGIN = 0.0

export NUM_CORES = 4

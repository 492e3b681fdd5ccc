# Layout of the reduced configuration on ASAP7 (OpenROAD flow scripts variables)
#
# The reduced top synthesizes to about 1.8 million cells, because the request
# buffers, response queues and reorder entries keep their full width at any set
# count. We lay it out unit by unit instead: HYD_UNIT picks one unit, built as its
# own top at HydReducedCfg with its other parameters at their defaults (port 0,
# slice 0, the memory port of slice 0). The reset and power-fail synchronizers of
# the top are units of their own, with their default parameters as the top sets
# them. Beyond these units the top only wires them together and holds one flop
# (accept, which opens the ports once every slice is initialized) and two
# reductions (the slices' event outputs and the idle flag), which no unit covers.
export PLATFORM = asap7

HYD_UNIT ?= slice
HYD_UNITS := port xbar rsp slice mem regs reset_sync power_fail_sync

HYD_TOP_port := hyd_port
HYD_TOP_xbar := hyd_xbar
HYD_TOP_rsp := hyd_rsp_return
HYD_TOP_slice := hyd_slice
HYD_TOP_mem := hyd_mem_port
HYD_TOP_regs := hyd_regs
HYD_TOP_reset_sync := hyd_rst_sync
HYD_TOP_power_fail_sync := hyd_sync

ifeq ($(HYD_TOP_$(HYD_UNIT)),)
$(error HYD_UNIT must be one of $(HYD_UNITS), not '$(HYD_UNIT)')
endif

export DESIGN_NAME = $(HYD_TOP_$(HYD_UNIT))
export DESIGN_NICKNAME = hyd_llc
export FLOW_VARIANT = $(HYD_UNIT)
HYD_SYNCHRONIZERS := reset_sync power_fail_sync
export VERILOG_TOP_PARAMS = $(if $(filter $(HYD_SYNCHRONIZERS),$(HYD_UNIT)),,Cfg hyd_pkg::HydReducedCfg)

HYD_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# Sources of the reduced list, without the macros' simulation models: the macros
# come in as LEF and Liberty views.
HYD_SOURCES := $(shell cd $(HYD_ROOT) && \
  flatten() { while read -r word rest || [ -n "$$word" ]; do \
    case "$$word" in (-f) flatten "$$rest" ;; (''|//*|[\#]*|-*|+*) ;; (*) echo "$$word" ;; esac; \
  done < "$$1"; }; flatten rtl/hyd_reduced.f)
HYD_MODELS := $(foreach source,$(HYD_SOURCES),$(if $(findstring /macros/,$(source)),$(source)))
HYD_MACROS := $(sort $(basename $(notdir $(HYD_MODELS))))

export VERILOG_FILES = $(addprefix $(HYD_ROOT)/,$(filter-out $(HYD_MODELS),$(HYD_SOURCES)))
export SDC_FILE = $(HYD_ROOT)/syn/hyd.sdc
export SYNTH_HDL_FRONTEND = slang

# The request buffers' write lines (16 entries of 512 bits per bank) are flops on
# purpose, since issue reads every entry in each cycle. Raise the flow's limit on
# arrays built as flops above them. Larger storage sits behind the RAM wrappers.
export SYNTH_MEMORY_MAX_BITS = 16384

export ADDITIONAL_LEFS = $(foreach macro,$(HYD_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(HYD_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# Slow and fast corners, each with the macros
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
# Pins go on two layers in each direction. The units of few cells and many pins
# (the crossbar, response return and registers) get a core that their pins fit
# around, hence the low utilization.
HYD_UTILIZATION_xbar := 3
HYD_UTILIZATION_rsp := 3
HYD_UTILIZATION_regs := 15

# The synchronizers hold two flops each. A core sized by utilization would be
# about a micron wide, below the 5.4 um pitch of the power stripes, so they get a
# fixed core of 14 um instead.
ifneq ($(filter $(HYD_SYNCHRONIZERS),$(HYD_UNIT)),)
export DIE_AREA = 0 0 16.2 16.2
export CORE_AREA = 1.08 1.08 15.12 15.12
else
export CORE_UTILIZATION = $(or $(HYD_UTILIZATION_$(HYD_UNIT)),40)
endif
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export PLACE_DENSITY = 0.55
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Hold buffers, and the slack at both corners for the layout check
# Hold is repaired before routing, and the routed wires can take a few ps back
# from the input paths, which are padded by about the latency of the clock tree.
# The repair therefore aims 20 ps above zero.
export HOLD_SLACK_MARGIN = 20
export PRE_CTS_TCL = $(HYD_ROOT)/syn/hold_buffers.tcl
export PRE_GLOBAL_ROUTE_TCL = $(HYD_ROOT)/syn/hold_buffers.tcl
export POST_FINAL_REPORT_TCL = $(HYD_ROOT)/syn/corner_slack.tcl

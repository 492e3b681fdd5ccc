# Layout of the reduced configuration on ASAP7 (OpenROAD flow scripts variables)
export PLATFORM = asap7
export DESIGN_NAME = hyd_llc_reduced
export DESIGN_NICKNAME = hyd_llc

HYD_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# Sources of the array list and the reduced top, without the macros' simulation
# models: the macros come in as LEF and Liberty views.
HYD_SOURCES := $(shell cd $(HYD_ROOT) && \
  flatten() { while read -r word rest || [ -n "$$word" ]; do \
    case "$$word" in (-f) flatten "$$rest" ;; (''|//*|[\#]*|-*|+*) ;; (*) echo "$$word" ;; esac; \
  done < "$$1"; }; flatten rtl/hyd_array.f; echo rtl/top/hyd_llc_reduced.sv)
HYD_MODELS := $(foreach source,$(HYD_SOURCES),$(if $(findstring /macros/,$(source)),$(source)))
HYD_MACROS := $(sort $(basename $(notdir $(HYD_MODELS))))

export VERILOG_FILES = $(addprefix $(HYD_ROOT)/,$(filter-out $(HYD_MODELS),$(HYD_SOURCES)))
export SDC_FILE = $(HYD_ROOT)/syn/hyd.sdc
export SYNTH_HDL_FRONTEND = slang

export ADDITIONAL_LEFS = $(foreach macro,$(HYD_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(HYD_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# Slow and fast corners, each with the macros
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Layout settings of both tops on ASAP7

PROJECT_ROOT := $(abspath $(dir $(DESIGN_CONFIG))/..)

export PLATFORM = asap7
export DESIGN_NAME ?= gr_cont_top
export DESIGN_NICKNAME = $(DESIGN_NAME)

# Sources and constraints
export VERILOG_FILES = $(addprefix $(PROJECT_ROOT)/,$(shell grep -v -E '^\s*($$|[-+#]|//)' $(PROJECT_ROOT)/rtl/$(DESIGN_NAME).f))
export SDC_FILE = $(PROJECT_ROOT)/syn/$(DESIGN_NAME).sdc

# RAM macros
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x34.lef \
                         $(PLATFORM_DIR)/lef/fakeram7_128x64.lef \
                         $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x34.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeram7_128x64.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60

# Routed nets, hold buffers and worst slack of each corner and clock, beside the flow's reports
export POST_FINAL_REPORT_TCL = $(PROJECT_ROOT)/syn/report_final.tcl

# Hold repair with room for the routed wires
export HOLD_SLACK_MARGIN = 10

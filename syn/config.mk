export PLATFORM            = asap7
export DESIGN_NAME        ?= wac_top
export DESIGN_NICKNAME    ?= $(DESIGN_NAME)

export WAC_ROOT           ?= $(abspath $(dir $(DESIGN_CONFIG))/..)
export VERILOG_FILES       = $(shell sed -e '/^+incdir/d' -e 's|$${WAC_ROOT}|$(WAC_ROOT)|' $(WAC_ROOT)/rtl/wac.f)
export VERILOG_INCLUDE_DIRS = $(WAC_ROOT)/rtl
export SDC_FILE            = $(WAC_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND  = slang
export SYNTH_ARGS          = -noabc
export SYNTH_HIERARCHICAL ?= 1
export VERILOG_DEFINES     = -DSYNTHESIS

export ADDITIONAL_LEFS     = $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef \
                             $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef \
                             $(PLATFORM_DIR)/lef/fakeram7_256x32.lef
export ADDITIONAL_LIBS     = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib \
                             $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib \
                             $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib

export CORNER               = WC
export CORNERS              = WC BC
export WC_LIB_FILES         = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES         = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export ADDER_MAP_FILE       =
export GDS_ALLOW_EMPTY      = fake.*
export MACRO_PLACE_HALO     = 2 2

export CORE_UTILIZATION    ?= 45
export PLACE_DENSITY       ?= 0.60

# OpenROAD-flow-scripts settings for elm_core_top on ASAP7 (make synth / make pnr).
# ELM_ROOT is the repository root, ELM_CFG_ID the configuration (0 Application, 1 Management).
export PLATFORM            = asap7
export DESIGN_NAME         = elm_core_top
export DESIGN_NICKNAME     = elm_core_cfg$(ELM_CFG_ID)
export VERILOG_FILES       = $(ELM_ROOT)/rtl/top/elm_core_top.sv
export SYNTH_HDL_FRONTEND  = slang
ELM_FILES_F               ?= $(ELM_ROOT)/build/syn/files.f
export SYNTH_SLANG_ARGS    = -DSYNTHESIS -f $(ELM_FILES_F)
export VERILOG_TOP_PARAMS  = CfgId $(ELM_CFG_ID)
export SDC_FILE            = $(ELM_ROOT)/syn/elm_core.sdc
export SYNTH_ARGS          = -noabc
export SYNTH_HIERARCHICAL  = 1
export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export ADDER_MAP_FILE      =
export MACRO_PLACE_HALO    = 2 2
export ASAP7_LIB           = $(PLATFORM_DIR)/lib/NLDM
export ADDITIONAL_LEFS     = $(wildcard $(PLATFORM_DIR)/lef/fakeram*.lef) \
                             $(PLATFORM_DIR)/lef/fakeregfile_32x46.lef
export ADDITIONAL_LIBS     = $(wildcard $(ASAP7_LIB)/fakeram*.lib) \
                             $(ASAP7_LIB)/fakeregfile_32x46.lib
export CORE_UTILIZATION    = 40
export PLACE_DENSITY       = 0.55

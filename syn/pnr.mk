# OpenROAD-flow-scripts settings for one unit of elm_core on ASAP7 (make pnr): the settings of
# syn/config.mk with the unit as the top. ELM_UNIT is the unit's module, ELM_CFG_ID the
# configuration (0 Application, 1 Management), ELM_UNIT_PARAMS the unit's integer parameters as
# elm_core sets them ("Name Value ...").
include $(ELM_ROOT)/syn/config.mk

ELM_CFG_NAME := $(if $(filter 1,$(ELM_CFG_ID)),ElmCfgMgmt,ElmCfgApp)

export DESIGN_NAME         = $(ELM_UNIT)
export DESIGN_NICKNAME     = $(ELM_UNIT)_cfg$(ELM_CFG_ID)
export VERILOG_TOP_PARAMS  = Cfg elm_cfg_pkg::$(ELM_CFG_NAME) $(ELM_UNIT_PARAMS)
export SDC_FILE            = $(ELM_ROOT)/syn/elm_unit.sdc
export SYNTH_HIERARCHICAL  = 0
# Hold is repaired with 25 ps of margin: the estimate before detailed routing was up to 20 ps
# more optimistic than the routed figure (a reset removal check of the safety unit went from
# no violation at CTS to -4.9 ps after routing).
export HOLD_SLACK_MARGIN   = 25

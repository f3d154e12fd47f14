# Yosys elaboration check of one configuration (called by `make elab`).
# Reads the whole design with read_slang (SYNTHESIS defined: run-time assertions excluded), the
# ASAP7 technology wrappers and the platform's macro and cell models as black boxes, then fails on
# any latch, combinational loop, undriven or multiply driven net.
set flow  $::env(FLOW_HOME)
set cfg   $::env(CFG_ID)
set top   $::env(TOP)
set lib $flow/platforms/asap7/lib/NLDM
foreach f [glob $lib/fakeram*.lib $lib/fakeregfile_32x46.lib] {
  yosys read_liberty -lib $f
}
yosys read_liberty -lib [glob $lib/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib*]
yosys read_slang -DSYNTHESIS --top $top -G CfgId=$cfg -f $::env(TECH_F) -f $::env(RTL_F) $::env(TOP_SV)
yosys hierarchy -check -top $top
yosys proc
yosys opt_clean
# A latch anywhere in the design is unintended (clock gating uses the platform's ICG cell).
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
yosys check -assert -noinit

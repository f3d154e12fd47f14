// Bus interface unit, in dependency order. Needs rtl/pkg (elm_cfg_pkg, elm_bus_pkg) and the
// common cells (elm_prio_enc, elm_rr_arb, elm_fifo) listed before it.
// Level 0: package
rtl/biu/elm_biu_pkg.sv
// Level 1: table, response routing and write-data sequencing
rtl/biu/elm_biu_table.sv
rtl/biu/elm_biu_resp.sv
rtl/biu/elm_biu_wseq.sv
// Level 2: top
rtl/biu/elm_biu.sv

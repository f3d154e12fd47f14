[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL elm_rr_arb.sv elm_rr_arb_fv.sv --top elm_rr_arb_fv
prep -top elm_rr_arb_fv
memory_map
opt_clean

[files]
../../rtl/common/elm_rr_arb.sv
elm_rr_arb_fv.sv

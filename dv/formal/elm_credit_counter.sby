[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL elm_credit_counter.sv elm_credit_counter_fv.sv --top elm_credit_counter_fv
prep -top elm_credit_counter_fv
memory_map
opt_clean

[files]
../../rtl/common/elm_credit_counter.sv
elm_credit_counter_fv.sv

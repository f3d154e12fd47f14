[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL elm_age_matrix.sv elm_age_matrix_fv.sv --top elm_age_matrix_fv
prep -top elm_age_matrix_fv
memory_map
opt_clean

[files]
../../rtl/common/elm_age_matrix.sv
elm_age_matrix_fv.sv

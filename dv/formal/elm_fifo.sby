[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL elm_fifo.sv elm_fifo_fv.sv --top elm_fifo_fv
prep -top elm_fifo_fv
memory_map
opt_clean

[files]
../../rtl/common/elm_fifo.sv
elm_fifo_fv.sv

-f rtl/common/tech/generic/tech.f
-f rtl/common/common.f
dv/formal/elm_rr_arb_fv.sv
dv/formal/elm_fifo_fv.sv
dv/formal/elm_credit_counter_fv.sv
dv/formal/elm_age_matrix_fv.sv
dv/formal/tb_elm_formal_sim.sv

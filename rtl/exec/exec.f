// Integer execution, in dependency order. Needs rtl/pkg and rtl/common first.
rtl/exec/elm_alu.sv
rtl/exec/elm_branch_unit.sv
rtl/exec/elm_mul.sv
rtl/exec/elm_div.sv
rtl/exec/elm_exec_cpl_buf.sv
rtl/exec/elm_exec.sv

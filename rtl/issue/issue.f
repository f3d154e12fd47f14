// Issue unit, in dependency order. Needs rtl/pkg and rtl/common first.
rtl/issue/elm_issue_pkg.sv
rtl/issue/elm_busy_table.sv
rtl/issue/elm_prf.sv
rtl/issue/elm_iq_src.sv
rtl/issue/elm_iq_head_flag.sv
rtl/issue/elm_iq_age_order.sv
rtl/issue/elm_iq_age.sv
rtl/issue/elm_iq_mem.sv
rtl/issue/elm_issue_dispatch.sv
rtl/issue/elm_issue.sv

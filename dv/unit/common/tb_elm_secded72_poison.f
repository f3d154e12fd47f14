-f rtl/common/tech/generic/tech.f
-f rtl/common/common.f
dv/unit/common/tb_elm_secded72_poison.sv

-f rtl/common/tech/asap7/tech.f
-f dv/models/asap7/models.f
-f rtl/common/common.f
dv/unit/common/tb_elm_ram_macro_pkg.sv
dv/unit/common/tb_elm_ram_macro_probe.sv
dv/unit/common/tb_elm_ram_asap7.sv

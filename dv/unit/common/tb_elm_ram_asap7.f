-f rtl/common/tech/asap7/tech.f
-f dv/models/asap7/models.f
-f rtl/common/common.f
dv/unit/common/tb_elm_ram_asap7.sv

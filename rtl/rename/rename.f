// Rename unit, in dependency order. Needs rtl/pkg (elm_cfg_pkg, elm_pkg) first.
rtl/rename/elm_rename_rank.sv
rtl/rename/elm_rename_free_list.sv
rtl/rename/elm_rename_map.sv
rtl/rename/elm_rename_ckpt.sv
rtl/rename/elm_rename.sv

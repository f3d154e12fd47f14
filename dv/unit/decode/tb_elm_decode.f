// Decode unit bench (elm_rvc_expand and elm_decoder against the reference models of
// dec_tb_pkg); top tb_elm_decode.
+incdir+dv/unit/decode
-f rtl/common/tech/generic/tech.f
rtl/pkg/elm_cfg_pkg.sv
rtl/pkg/elm_pkg.sv
-f rtl/decode/decode.f
dv/unit/decode/dec_tb_pkg.sv
dv/unit/decode/tb_elm_decode.sv

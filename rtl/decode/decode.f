// Decode unit, in dependency order. Needs rtl/pkg (elm_cfg_pkg, elm_pkg) first.
rtl/decode/elm_rvc_expand.sv
rtl/decode/elm_decoder_fp.sv
rtl/decode/elm_decoder.sv
rtl/decode/elm_decode.sv

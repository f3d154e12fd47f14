// Front end, in dependency order (after rtl/pkg and rtl/common). The extraction also uses the
// module elm_ic_predecode of rtl/icache/icache.f (a module: the two lists may come in any order).
rtl/frontend/elm_fe_pkg.sv
rtl/frontend/elm_fe_gshare.sv
rtl/frontend/elm_fe_btb.sv
rtl/frontend/elm_fe_ras.sv
rtl/frontend/elm_fe_upd_buf.sv
rtl/frontend/elm_fe_resume.sv
rtl/frontend/elm_fe_predict.sv
rtl/frontend/elm_fe_extract.sv
rtl/frontend/elm_fe_fetch_queue.sv
rtl/frontend/elm_frontend.sv

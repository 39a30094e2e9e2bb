+incdir+rtl/include
rtl/macro_models/alb_macro_model_1r1w.v
rtl/macro_models/fakeregfile_32x46.v
rtl/macro_models/fakeregfile_64x64.v
rtl/macro_models/fakeregfile_128x64.v
rtl/common/alb_ram_rf_tile.v
rtl/common/alb_ram_1r1w.v
rtl/alb_ctx_cache.v
dv/checkers/alb_chk_pkg.sv
dv/checkers/alb_ctx_cache_chk.sv
dv/unit/ctx_cache/tb_ctx_cache.sv
dv/checkers/alb_ctx_cache_bind.sv

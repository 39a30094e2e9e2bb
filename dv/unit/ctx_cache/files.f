+incdir+rtl/include
rtl/common/alb_ram_1r1w.v
rtl/alb_ctx_cache.v
dv/checkers/alb_ctx_cache_chk.sv
dv/unit/ctx_cache/tb_ctx_cache.sv
dv/checkers/alb_ctx_cache_bind.sv

+incdir+rtl/include
rtl/macro_models/alb_macro_model_1r1w.v
rtl/macro_models/fakeregfile_32x46.v
rtl/macro_models/fakeregfile_64x64.v
rtl/macro_models/fakeregfile_128x64.v
rtl/common/alb_ram_rf_tile.v
rtl/common/alb_ram_1r1w.v
rtl/alb_wc_entry.v
rtl/alb_wc_pins.v
rtl/alb_wc_lookup.v
rtl/alb_wc_fill.v
rtl/alb_walk_cache.v
dv/checkers/alb_chk_pkg.sv
dv/checkers/alb_walk_cache_chk.sv
dv/unit/walk_cache/tb_walk_cache.sv
dv/checkers/alb_walk_cache_bind.sv
dv/checkers/alb_snoop_wc_chk.sv
dv/checkers/alb_snoop_wc_unit_bind.sv

rtl/tgr_agg_pkg.sv
rtl/tgr_agg_src.sv
dv/unit/tb_agg_src.sv

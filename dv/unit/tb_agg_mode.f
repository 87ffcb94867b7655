rtl/tgr_agg_pkg.sv
rtl/tgr_agg_mode.sv
dv/unit/tb_agg_mode.sv

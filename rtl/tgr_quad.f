-f rtl/tgr_top.f
rtl/tgr_agg_pkg.sv
rtl/tgr_agg_in.sv
rtl/tgr_agg_src.sv
rtl/tgr_agg_merge.sv
rtl/tgr_agg_lane.sv
rtl/tgr_agg_bond.sv
rtl/tgr_agg_mode.sv
rtl/tgr_agg_csr.sv
rtl/tgr_agg.sv
rtl/tgr_quad.sv

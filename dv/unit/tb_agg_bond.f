rtl/tgr_agg_pkg.sv
rtl/tgr_agg_merge.sv
rtl/tgr_agg_lane.sv
rtl/tgr_agg_bond.sv
dv/unit/tb_agg_bond.sv

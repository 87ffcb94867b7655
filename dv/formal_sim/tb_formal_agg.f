rtl/tgr_agg_pkg.sv
rtl/tgr_agg_src.sv
rtl/tgr_agg_merge.sv
rtl/tgr_agg_lane.sv
rtl/tgr_agg_bond.sv
formal/tgr_formal_aggpath.sv
dv/formal_sim/tb_formal_agg.sv

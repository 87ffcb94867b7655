tgr_agg_pkg.sv
tgr_agg_src.sv
tgr_agg_merge.sv
tgr_agg_lane.sv
tgr_agg_bond.sv
tgr_formal_aggpath.sv

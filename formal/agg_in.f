tgr_agg_pkg.sv
tgr_agg_in.sv
tgr_formal_agg_in.sv

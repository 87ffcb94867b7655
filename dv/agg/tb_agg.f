rtl/tgr_pkg.sv
-f rtl/tgr_agg.f
-Idv/agg
dv/tb/tb_pkg.sv
dv/tb/tb_apb_bfm.sv
dv/agg/tb_agg_pkg.sv
dv/agg/tb_agg_flip.sv
dv/agg/tb_agg_source.sv
dv/agg/tb_bond_rx.sv
dv/agg/tb_agg.sv

-f rtl/tgr_quad.f
-Idv/tb
-Idv/quad
dv/tb/tb_pkg.sv
dv/tb/tb_model.sv
dv/tb/tb_scoreboard.sv
dv/tb/tb_matrix.sv
dv/tb/tb_fast_cmd.sv
dv/agg/tb_agg_pkg.sv
dv/agg/tb_bond_rx.sv
dv/quad/tb_quad_pkg.sv
dv/quad/tb_quad_apb.sv
dv/quad/tb_quad_monitor.sv
dv/quad/tb_quad_lane.sv
dv/quad/tb_quad_raw_rx.sv
dv/quad/tb_quad_probe.sv
dv/tb/tb_lane_dump.sv
dv/tb/tb_cg_dump.sv
dv/quad/tb_quad.sv

-f rtl/tgr_top.f
-Idv/tb
dv/tb/tb_pkg.sv
dv/tb/tb_model.sv
dv/tb/tb_scoreboard.sv
dv/tb/tb_matrix.sv
dv/tb/tb_fast_cmd.sv
dv/tb/tb_apb_bfm.sv
dv/tb/tb_lane_rx.sv
dv/tb/tb_monitor.sv
dv/tb/tb_checks.sv
dv/tb/tb_lane_dump.sv
dv/tb/tb_cg_dump.sv
dv/tb/tb_top.sv

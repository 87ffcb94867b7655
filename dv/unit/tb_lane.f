rtl/tgr_pkg.sv
rtl/tgr_lane.sv
dv/unit/tb_lane.sv

rtl/tgr_pkg.sv
rtl/prim/tgr_fifo.sv
rtl/prim/tgr_skid.sv
rtl/tgr_walk_engine.sv
rtl/tgr_walk.sv
rtl/tgr_evb.sv
dv/unit/tb_walk.sv

+define+TGR_SMALL
rtl/tgr_pkg.sv
rtl/prim/tgr_fifo.sv
rtl/prim/tgr_skid.sv
rtl/prim/tgr_tmr_copy.sv
rtl/prim/tgr_tmr_reg.sv
rtl/prim/tgr_ram_1r1w.sv
rtl/tgr_trig_time.sv
rtl/tgr_trig_queue.sv
rtl/tgr_trig.sv
rtl/tgr_expire.sv
rtl/tgr_walk_engine.sv
rtl/tgr_walk.sv
rtl/tgr_evb.sv
formal/tgr_formal_trigpath.sv
dv/formal_sim/tb_formal_trig.sv

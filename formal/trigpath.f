tgr_pkg.sv
tgr_fifo.sv
tgr_skid.sv
tgr_tmr_copy.sv
tgr_tmr_reg.sv
tgr_ram_1r1w.sv
tgr_trig_time.sv
tgr_trig_queue.sv
tgr_trig.sv
tgr_expire.sv
tgr_walk_engine.sv
tgr_walk.sv
tgr_evb.sv
tgr_formal_trigpath.sv

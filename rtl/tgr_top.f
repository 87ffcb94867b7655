rtl/tgr_pkg.sv
rtl/prim/tgr_fifo.sv
rtl/prim/tgr_skid.sv
rtl/prim/tgr_rr_multi.sv
rtl/prim/tgr_tmr_copy.sv
rtl/prim/tgr_tmr_reg.sv
rtl/prim/tgr_secded_enc.sv
rtl/prim/tgr_secded_dec.sv
rtl/prim/tgr_ram_1rw.sv
rtl/prim/tgr_ram_1r1w.sv
rtl/tgr_ingress_port.sv
rtl/tgr_ingress_stream.sv
rtl/tgr_ingress.sv
rtl/tgr_alloc_group.sv
rtl/tgr_alloc.sv
rtl/tgr_bucket_group.sv
rtl/tgr_bucket.sv
rtl/tgr_expire.sv
rtl/tgr_trig_time.sv
rtl/tgr_trig_queue.sv
rtl/tgr_trig.sv
rtl/tgr_walk_engine.sv
rtl/tgr_walk.sv
rtl/tgr_evb.sv
rtl/tgr_enc.sv
rtl/tgr_lane.sv
rtl/tgr_csr.sv
rtl/tgr_top.sv

[tasks]
header_order
trailer_bound

[options]
header_order: mode prove
header_order: depth 20
trailer_bound: mode prove
trailer_bound: depth 30
multiclock off
timeout 540

[engines]
header_order: abc pdr
trailer_bound: abc pdr

[script]
header_order: read_slang -D TGR_SMALL -D FORMAL -D CHECK_ORDER -f trigpath.f --top tgr_formal_trigpath
trailer_bound: read_slang -D TGR_SMALL -D FORMAL -D CHECK_TRAILER -f trigpath.f --top tgr_formal_trigpath
prep -top tgr_formal_trigpath
memory_map
opt -fast

[files]
trigpath.f
../rtl/tgr_pkg.sv
../rtl/prim/tgr_fifo.sv
../rtl/prim/tgr_skid.sv
../rtl/prim/tgr_tmr_copy.sv
../rtl/prim/tgr_tmr_reg.sv
../rtl/prim/tgr_ram_1r1w.sv
../rtl/tgr_trig_time.sv
../rtl/tgr_trig_queue.sv
../rtl/tgr_trig.sv
../rtl/tgr_expire.sv
../rtl/tgr_walk_engine.sv
../rtl/tgr_walk.sv
../rtl/tgr_evb.sv
tgr_formal_trigpath.sv

[tasks]
decide_order
header_order
header_order_deep
trailer_bound

[options]
decide_order: mode prove
decide_order: depth 1
header_order: mode bmc
header_order: depth 28
header_order_deep: mode bmc
header_order_deep: depth 32
trailer_bound: mode bmc
trailer_bound: depth 44
multiclock off
decide_order: timeout 540
header_order: timeout 540
header_order_deep: timeout 1800
trailer_bound: timeout 1800

[engines]
decide_order: smtbmc yices
header_order: smtbmc bitwuzla
header_order_deep: smtbmc bitwuzla
trailer_bound: abc bmc3

[script]
decide_order: read_slang -D TGR_SMALL -D FORMAL -D CHECK_DECIDE -f trigpath.f --top tgr_formal_trigpath
header_order: read_slang -D TGR_SMALL -D FORMAL -D CHECK_HEADER -f trigpath.f --top tgr_formal_trigpath
header_order_deep: read_slang -D TGR_SMALL -D FORMAL -D CHECK_HEADER -f trigpath.f --top tgr_formal_trigpath
trailer_bound: read_slang -D TGR_SMALL -D FORMAL -D CHECK_TRAILER -f trigpath.f --top tgr_formal_trigpath
prep -top tgr_formal_trigpath
flatten
decide_order: chformal -assert -remove t:$check n:*.a_* %i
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

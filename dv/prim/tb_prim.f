rtl/prim/tgr_fifo.sv
rtl/prim/tgr_skid.sv
rtl/prim/tgr_rr_multi.sv
rtl/prim/tgr_tmr_copy.sv
rtl/prim/tgr_tmr_reg.sv
rtl/prim/tgr_secded_enc.sv
rtl/prim/tgr_secded_dec.sv
rtl/prim/tgr_ram_1rw.sv
rtl/prim/tgr_ram_1r1w.sv
dv/prim/tb_ram_1rw_check.sv
dv/prim/tb_ram_1r1w_check.sv
dv/prim/tb_prim.sv

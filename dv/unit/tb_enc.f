rtl/tgr_pkg.sv
rtl/prim/tgr_fifo.sv
rtl/prim/tgr_skid.sv
rtl/tgr_enc.sv
dv/unit/tb_enc.sv

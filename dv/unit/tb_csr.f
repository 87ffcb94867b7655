rtl/tgr_pkg.sv
rtl/prim/tgr_fifo.sv
rtl/prim/tgr_tmr_copy.sv
rtl/prim/tgr_tmr_reg.sv
rtl/tgr_csr.sv
dv/unit/tb_csr.sv

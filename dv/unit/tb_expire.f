rtl/tgr_pkg.sv
rtl/prim/tgr_fifo.sv
rtl/prim/tgr_ram_1r1w.sv
rtl/tgr_expire.sv
dv/unit/tb_expire.sv

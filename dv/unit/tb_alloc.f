rtl/tgr_pkg.sv
rtl/prim/tgr_ram_1rw.sv
rtl/tgr_alloc_group.sv
rtl/tgr_alloc.sv
dv/unit/tb_alloc.sv

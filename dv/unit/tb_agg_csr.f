rtl/tgr_agg_pkg.sv
rtl/prim/tgr_tmr_copy.sv
rtl/prim/tgr_tmr_reg.sv
rtl/tgr_agg_csr.sv
dv/unit/tb_agg_csr.sv

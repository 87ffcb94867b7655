rtl/tgr_pkg.sv
rtl/prim/tgr_rr_multi.sv
rtl/tgr_ingress_port.sv
rtl/tgr_ingress_stream.sv
rtl/tgr_ingress.sv
dv/unit/tb_ingress.sv

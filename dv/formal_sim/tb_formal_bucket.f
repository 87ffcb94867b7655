+define+TGR_SMALL
rtl/tgr_pkg.sv
rtl/prim/tgr_secded_enc.sv
rtl/prim/tgr_secded_dec.sv
rtl/prim/tgr_ram_1r1w.sv
rtl/tgr_bucket_group.sv
rtl/tgr_bucket.sv
formal/tgr_formal_bucket.sv
dv/formal_sim/tb_formal_bucket.sv

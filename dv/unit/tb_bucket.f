rtl/tgr_pkg.sv
rtl/prim/tgr_ram_1r1w.sv
rtl/prim/tgr_secded_enc.sv
rtl/prim/tgr_secded_dec.sv
rtl/tgr_bucket_group.sv
rtl/tgr_bucket.sv
dv/unit/tb_bucket.sv

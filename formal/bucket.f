tgr_pkg.sv
tgr_secded_enc.sv
tgr_secded_dec.sv
tgr_ram_1r1w.sv
tgr_bucket_group.sv
tgr_bucket.sv
tgr_formal_bucket.sv

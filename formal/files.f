tgr_pkg.sv
tgr_fifo.sv
tgr_secded_enc.sv
tgr_secded_dec.sv
tgr_ram_1rw.sv
tgr_ram_1r1w.sv
tgr_alloc_group.sv
tgr_alloc.sv
tgr_bucket_group.sv
tgr_bucket.sv
tgr_expire.sv
tgr_formal_listpath.sv

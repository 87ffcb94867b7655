[tasks]
conservation
free_count
single_alloc
reuse
invariants
conservation_deep long
covers long

[options]
conservation: mode bmc
conservation: depth 12
free_count: mode bmc
free_count: depth 16
single_alloc: mode bmc
single_alloc: depth 17
reuse: mode cover
reuse: depth 14
invariants: mode bmc
invariants: depth 12
conservation_deep: mode bmc
conservation_deep: depth 14
covers: mode cover
covers: depth 24
multiclock off
~long: timeout 480
long: timeout 1800

[engines]
conservation: smtbmc bitwuzla
free_count: smtbmc bitwuzla
single_alloc: smtbmc bitwuzla
reuse: smtbmc bitwuzla
invariants: smtbmc bitwuzla
conservation_deep: smtbmc bitwuzla
covers: smtbmc bitwuzla

[script]
conservation: read_slang -D TGR_SMALL -D FORMAL -D CHECK_CONSERVATION -f files.f --top tgr_formal_listpath
free_count: read_slang -D TGR_SMALL -D FORMAL -D CHECK_FREE_COUNT -f files.f --top tgr_formal_listpath
single_alloc: read_slang -D TGR_SMALL -D FORMAL -D CHECK_SINGLE_ALLOC -f files.f --top tgr_formal_listpath
reuse: read_slang -D TGR_SMALL -D FORMAL -D CHECK_REUSE -f files.f --top tgr_formal_listpath
invariants: read_slang -D TGR_SMALL -D FORMAL -D CHECK_INVARIANTS -f files.f --top tgr_formal_listpath
conservation_deep: read_slang -D TGR_SMALL -D FORMAL -D CHECK_CONSERVATION -f files.f --top tgr_formal_listpath
covers: read_slang -D TGR_SMALL -D FORMAL -D CHECK_COVERS -f files.f --top tgr_formal_listpath
prep -top tgr_formal_listpath
memory_map
opt -fast

[files]
files.f
../rtl/tgr_pkg.sv
../rtl/prim/tgr_fifo.sv
../rtl/prim/tgr_secded_enc.sv
../rtl/prim/tgr_secded_dec.sv
../rtl/prim/tgr_ram_1rw.sv
../rtl/prim/tgr_ram_1r1w.sv
../rtl/tgr_alloc_group.sv
../rtl/tgr_alloc.sv
../rtl/tgr_bucket_group.sv
../rtl/tgr_bucket.sv
../rtl/tgr_expire.sv
tgr_formal_listpath.sv

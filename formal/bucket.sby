[tasks]
error
covers

[options]
error: mode bmc
error: depth 12
covers: mode cover
covers: depth 12
multiclock off
timeout 480

[engines]
error: smtbmc bitwuzla
covers: smtbmc bitwuzla

[script]
error: read_slang -D TGR_SMALL -D FORMAL -D CHECK_ERROR -f bucket.f --top tgr_formal_bucket
covers: read_slang -D TGR_SMALL -D FORMAL -D CHECK_COVERS -f bucket.f --top tgr_formal_bucket
# Feed each link decoder from code_in of the harness. Without -nomap the
# unset would also cut the decoder's own readers of its input.
cd tgr_formal_bucket
connect -nomap -set \u_bucket.g_group[0].u_group.u_link_dec.i_code code_in[6:0]
connect -nomap -set \u_bucket.g_group[1].u_group.u_link_dec.i_code code_in[13:7]
connect -nomap -set \u_bucket.g_group[2].u_group.u_link_dec.i_code code_in[20:14]
connect -nomap -set \u_bucket.g_group[3].u_group.u_link_dec.i_code code_in[27:21]
cd ..
prep -top tgr_formal_bucket
memory_map
opt -fast

[files]
bucket.f
../rtl/tgr_pkg.sv
../rtl/prim/tgr_secded_enc.sv
../rtl/prim/tgr_secded_dec.sv
../rtl/prim/tgr_ram_1r1w.sv
../rtl/tgr_bucket_group.sv
../rtl/tgr_bucket.sv
tgr_formal_bucket.sv

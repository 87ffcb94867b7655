[tasks]
prove
visible
bmc
covers

[options]
prove: mode prove
visible: mode bmc
visible: depth 12
bmc: mode bmc
bmc: depth 20
covers: mode cover
covers: depth 12
multiclock off
timeout 540

[engines]
prove: abc pdr
visible: smtbmc bitwuzla
bmc: smtbmc bitwuzla
covers: smtbmc bitwuzla

[script]
prove: read_slang -D FORMAL -D CHECK_STAGE -f agg_in.f --top tgr_formal_agg_in
bmc: read_slang -D FORMAL -D CHECK_STAGE -f agg_in.f --top tgr_formal_agg_in
visible: read_slang -D FORMAL -D CHECK_VISIBLE -f agg_in.f --top tgr_formal_agg_in
covers: read_slang -D FORMAL -D CHECK_COVERS -f agg_in.f --top tgr_formal_agg_in
prep -top tgr_formal_agg_in
flatten
memory_map
opt -fast

[files]
agg_in.f
../rtl/tgr_agg_pkg.sv
../rtl/tgr_agg_in.sv
tgr_formal_agg_in.sv

[tasks]
merge
bond_1
bond_2
bond_4
chain long
bond_1_deep long
covers_chain
covers_bond
covers_deep long

[options]
merge: mode bmc
merge: depth 12
bond_1: mode bmc
bond_1: depth 22
bond_2: mode bmc
bond_2: depth 22
bond_4: mode bmc
bond_4: depth 22
chain: mode bmc
chain: depth 16
bond_1_deep: mode bmc
bond_1_deep: depth 28
covers_chain: mode cover
covers_chain: depth 16
covers_bond: mode cover
covers_bond: depth 22
covers_deep: mode cover
covers_deep: depth 28
multiclock off
~long: timeout 540
long: timeout 1800

[engines]
smtbmc bitwuzla

[script]
merge: read_slang -D FORMAL -D CHECK_FRAMES -D CHECK_ORDER -f aggpath.f --top tgr_formal_aggpath -G PART=1 -G LEVELS=5
bond_1: read_slang -D FORMAL -D CHECK_FRAMES -D CHECK_ORDER -f aggpath.f --top tgr_formal_aggpath -G PART=2 -G TAP=1 -G LANES=0
bond_2: read_slang -D FORMAL -D CHECK_FRAMES -D CHECK_ORDER -f aggpath.f --top tgr_formal_aggpath -G PART=2 -G TAP=1 -G LANES=1
bond_4: read_slang -D FORMAL -D CHECK_FRAMES -D CHECK_ORDER -f aggpath.f --top tgr_formal_aggpath -G PART=2 -G TAP=1 -G LANES=2
chain: read_slang -D FORMAL -D CHECK_FRAMES -D CHECK_ORDER -f aggpath.f --top tgr_formal_aggpath -G PART=0 -G TAP=1 -G LEVELS=5
bond_1_deep: read_slang -D FORMAL -D CHECK_FRAMES -D CHECK_ORDER -f aggpath.f --top tgr_formal_aggpath -G PART=2 -G TAP=1 -G LANES=0
covers_chain: read_slang -D FORMAL -D CHECK_COVERS -f aggpath.f --top tgr_formal_aggpath -G PART=0 -G TAP=1 -G LEVELS=5
covers_bond: read_slang -D FORMAL -D CHECK_COVERS -f aggpath.f --top tgr_formal_aggpath -G PART=2 -G TAP=1
covers_deep: read_slang -D FORMAL -D CHECK_DEEP_COVERS -f aggpath.f --top tgr_formal_aggpath -G PART=2 -G TAP=1 -G LANES=0
prep -top tgr_formal_aggpath
flatten
memory_map
opt -fast

[files]
aggpath.f
../rtl/tgr_agg_pkg.sv
../rtl/tgr_agg_src.sv
../rtl/tgr_agg_merge.sv
../rtl/tgr_agg_lane.sv
../rtl/tgr_agg_bond.sv
tgr_formal_aggpath.sv

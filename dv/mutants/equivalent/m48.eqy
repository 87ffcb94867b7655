[gold]
read_slang ../../../rtl/tgr_pkg.sv ../../../dv/mutants/equivalent/m48_gold.sv --top m48_gold
rename m48_gold top
prep -top top

[gate]
read_slang ../../../rtl/tgr_pkg.sv ../../../dv/mutants/equivalent/m48_gate.sv --top m48_gate
rename m48_gate top
prep -top top

[strategy sby]
use sby
depth 1
engine smtbmc bitwuzla

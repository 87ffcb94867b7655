[gold]
read_slang ../../../rtl/tgr_pkg.sv ../../../dv/mutants/equivalent/m19_gold.sv --top m19_gold
rename m19_gold top
prep -top top

[gate]
read_slang ../../../rtl/tgr_pkg.sv ../../../dv/mutants/equivalent/m19_gate.sv --top m19_gate
rename m19_gate top
prep -top top

[strategy sby]
use sby
depth 1
engine smtbmc bitwuzla

# Equivalence of mutant M23 with the stream register from reset

[gold]
read_slang -DSYNTHESIS -I gold/rtl gold/rtl/vt_pkg.sv gold/rtl/vt_evt_out.sv gold/formal/mutant_M23.sv --top mutant_M23
prep -flatten -top mutant_M23

[gate]
read_slang -DSYNTHESIS -I gate/rtl gate/rtl/vt_pkg.sv gate/rtl/vt_evt_out.sv gold/formal/mutant_M23.sv --top mutant_M23
prep -flatten -top mutant_M23

# Match the ports alone, so each output is compared over the whole register
[match *]
nodefault
gold-match /[a-z_]+_[io]/

[strategy sby]
use sby
engine smtbmc bitwuzla
depth 4

# Equivalence of mutant M129 with the packetizer from reset

[gold]
read_slang -DSYNTHESIS -I gold/rtl gold/rtl/vt_pkg.sv gold/rtl/vt_spw_pkt.sv gold/formal/mutant_M129.sv --top mutant_M129
prep -flatten -top mutant_M129
memory_map

[gate]
read_slang -DSYNTHESIS -I gate/rtl gate/rtl/vt_pkg.sv gate/rtl/vt_spw_pkt.sv gold/formal/mutant_M129.sv --top mutant_M129
prep -flatten -top mutant_M129
memory_map

# Keep the drop flag, the new-reply term and the target's valid out of the cut points, so
# their compare sees the reset that keeps the valid low
[match *]
gold-nomatch u_pkt.drop_q
gold-nomatch u_pkt.reply_new
gold-nomatch target_live_q
gold-nomatch reply_valid
gold-nomatch u_pkt.reply_valid_i

[strategy sby]
use sby
engine smtbmc bitwuzla
depth 5

[gold]
read_slang m027_gold.sv --top m027_flips
prep -top m027_flips

# only the ports are compared, so the range check stays tied to the column it comes from
[match m027_flips]
gold-nomatch address
gold-nomatch bank
gold-nomatch beats
gold-nomatch in_range
gold-nomatch active_lanes
gold-nomatch y_lanes
gold-nomatch flips

[gate]
read_slang m027_gate.sv --top m027_flips
prep -top m027_flips

[strategy sby]
use sby
xprop off
engine smtbmc bitwuzla

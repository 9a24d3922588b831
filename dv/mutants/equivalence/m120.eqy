[gold]
read_slang m120_gold.sv --top m120_pair
prep -top m120_pair

[gate]
read_slang m120_gate.sv --top m120_pair
prep -top m120_pair

[match m120_pair]
gold-nomatch pair_order
gold-nomatch right_copy

[collect m120_pair]
group *

[strategy sby]
use sby
depth 2
engine smtbmc

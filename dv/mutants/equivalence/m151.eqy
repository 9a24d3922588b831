[gold]
read_slang m151_gold.sv --top m151_fill
prep -flatten -top m151_fill

[gate]
read_slang m151_gate.sv --top m151_fill
prep -flatten -top m151_fill

[collect m151_fill]
group *

[strategy sby]
use sby
depth 2
engine smtbmc

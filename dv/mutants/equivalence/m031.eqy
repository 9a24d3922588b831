[gold]
read_slang m031_gold.sv --top m031_fill
prep -top m031_fill

[gate]
read_slang m031_gate.sv --top m031_fill
prep -top m031_fill

[match m031_fill]
gold-nomatch fill_buf
gold-nomatch fill_open

[strategy sby]
use sby
depth 4
engine abc pdr

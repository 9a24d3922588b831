[gold]
read_slang m137_gold.sv --top m137_lowest
prep -top m137_lowest

[gate]
read_slang m137_gate.sv --top m137_lowest
prep -top m137_lowest

[strategy sby]
use sby
engine smtbmc bitwuzla

[gold]
read_slang m102_gold.sv --top m102_admit
prep -top m102_admit

[gate]
read_slang --relax-enum-conversions m102_gate.sv --top m102_admit
prep -top m102_admit

[strategy sby]
use sby
engine smtbmc bitwuzla

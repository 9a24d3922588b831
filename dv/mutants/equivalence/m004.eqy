[gold]
read_slang m004_gold.sv --top m004_room
prep -top m004_room

[gate]
read_slang m004_gate.sv --top m004_room
prep -top m004_room

[strategy sby]
use sby
engine smtbmc bitwuzla

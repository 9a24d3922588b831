[gold]
read_slang m105_gold.sv --top m105_host_rank
prep -top m105_host_rank

[gate]
read_slang --relax-enum-conversions m105_gate.sv --top m105_host_rank
prep -top m105_host_rank

[strategy sby]
use sby
engine smtbmc bitwuzla

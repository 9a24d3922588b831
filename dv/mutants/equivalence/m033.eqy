[gold]
read_slang m033_gold.sv --top m033_pass_end
prep -top m033_pass_end

[gate]
read_slang m033_gate.sv --top m033_pass_end
prep -top m033_pass_end

[match m033_pass_end]
gold-nomatch pipe_busy
gate-nomatch pipe_busy

[collect m033_pass_end]
group *

[strategy induction]
use sat
depth 4

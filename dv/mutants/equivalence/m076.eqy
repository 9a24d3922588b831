[gold]
read_slang m076_gold.sv --top m076_cancel
prep -top m076_cancel

[gate]
read_slang m076_gate.sv --top m076_cancel
prep -top m076_cancel

[match m076_cancel]
gold-nomatch beat_sent
gold-nomatch load_active
gold-nomatch cancelling
gold-nomatch start
gold-nomatch loading_done
gold-nomatch cancel_finish

[strategy sby]
use sby
depth 4
engine abc pdr

[gold]
read_slang m073_gold.sv --top m073_issue
prep -top m073_issue

[gate]
read_slang m073_gate.sv --top m073_issue
prep -top m073_issue

[match m073_issue]
gold-nomatch active
gold-nomatch decode
gold-nomatch last_index
gold-nomatch entry_last
gold-nomatch fbusy
gold-nomatch hold_last
gold-nomatch next_index
gold-nomatch next_position

[collect m073_issue]
group *

[strategy sby]
use sby
depth 4
engine abc pdr

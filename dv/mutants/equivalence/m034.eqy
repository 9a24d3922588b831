[gold]
read_slang m034_gold.sv --top m034_post_write
prep -top m034_post_write

[gate]
read_slang m034_gate.sv --top m034_post_write
prep -top m034_post_write

[match m034_post_write]
gold-nomatch context_loading
gate-nomatch context_loading

[collect m034_post_write]
group *

[strategy induction]
use sat
depth 4

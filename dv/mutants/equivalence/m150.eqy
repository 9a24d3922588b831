[gold]
read_slang m150_gold.sv --top m150_write
prep -top m150_write

[gate]
read_slang m150_gate.sv --top m150_write
prep -top m150_write

# only the ports are compared
[match m150_write]
gold-nomatch beat_valid
gold-nomatch beat_word
gold-nomatch write_valid
gold-nomatch read_valid
gold-nomatch acc_current
gold-nomatch acc_pending
gold-nomatch acc_streaming
gold-nomatch beat_last
gold-nomatch beat_data
gold-nomatch beat_member_in
gold-nomatch beat_acc_in
gold-nomatch held_member
gold-nomatch held_acc
gold-nomatch beat_member
gold-nomatch beat_acc
gold-nomatch beat_end
gold-nomatch beat_read
gold-nomatch entry_words
gold-nomatch verdict_hold
gold-nomatch member
gold-nomatch length_ok
gold-nomatch commit
gold-nomatch open_taken
gold-nomatch rd_taken
gold-nomatch write_acc
gold-nomatch write_zero
gold-nomatch write_beat
gold-nomatch read_acc
gold-nomatch read_zero
gold-nomatch read_defined
gold-nomatch data_defined
gold-nomatch rd_data
gold-nomatch memory
gold-nomatch write_address_copy
gold-nomatch stream_read
gold-nomatch ram_read
gold-nomatch ram_read_address
gold-nomatch ram_write
gold-nomatch ram_write_data
gold-nomatch ram_read_data

[collect m150_write]
group *

[strategy sby]
use sby
depth 4
engine abc pdr

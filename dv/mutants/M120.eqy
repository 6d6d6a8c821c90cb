[gold]
read_slang -F gold/rtl/tk_dpc.f tk_sram_stub.sv --top tk_protect_log
prep -top tk_protect_log

[gate]
read_slang -F gate/rtl/tk_dpc.f tk_sram_stub.sv --top tk_protect_log
prep -top tk_protect_log

# The host-read registers differ between the two sides in cycles with no
# read, so they stay unmatched. The busy flag stays unmatched with them, so
# that the proof sees that an answer cycle always follows a read.
[match tk_protect_log]
gold-nomatch host_busy_q
gold-nomatch host_empty_q
gold-nomatch host_word_q
gold-nomatch host_slot_q

# One partition per net rather than per bit
[collect tk_protect_log]
join *

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla

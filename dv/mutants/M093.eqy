[gold]
read_slang -F gold/rtl/tk_dpc.f tk_seq_ff_view.sv --top tk_seq_ff_view
prep -top tk_seq_ff_view

[gate]
read_slang -F gate/rtl/tk_dpc.f tk_seq_ff_view.sv --top tk_seq_ff_view
prep -top tk_seq_ff_view

# The step register differs between the two sides while its valid bit is
# low, so it stays unmatched up to the masked port
[match tk_seq_ff_view]
gold-nomatch *seq_vloop_ff

# One partition per net rather than per bit
[collect tk_seq_ff_view]
join *

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla

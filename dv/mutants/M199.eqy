[gold]
read_slang -F gold/rtl/tk_dpc.f --top tk_seq
prep -top tk_seq

[gate]
read_slang -F gate/rtl/tk_dpc.f --top tk_seq
prep -top tk_seq

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla

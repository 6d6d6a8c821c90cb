[gold]
read_slang -F gold/rtl/tk_dpc.f --top tk_vloop
prep -top tk_vloop

[gate]
read_slang -F gate/rtl/tk_dpc.f --top tk_vloop
prep -top tk_vloop

# The scheduler's preload register differs between the two sides while its
# valid bit is low, so it stays unmatched up to the compensator and the clamp,
# and the proof compares what they make of it
[match tk_vloop]
gold-nomatch *sched_comp_preload_q
gold-nomatch *sched_clamp_preload_q

# One partition per net rather than per bit
[collect tk_vloop]
join *

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla

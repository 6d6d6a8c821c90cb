[gold]
read_slang -F gold/rtl/tk_dpc.f --top tk_cfg_apb
prep -top tk_cfg_apb

[gate]
read_slang -F gate/rtl/tk_dpc.f --top tk_cfg_apb
prep -top tk_cfg_apb

# The global decode differs only at 0x040, where the shadow decode holds as
# well. Split at matched nets, the shadow decode and the window index become
# free inputs that can disagree with paddr, so we prove the module as one
# partition in which every decode comes from paddr.
[match tk_cfg_apb]
gold-nomatch in_global
gold-nomatch in_shadow

[collect tk_cfg_apb]
group *

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla

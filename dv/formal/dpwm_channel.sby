[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top tk_dpwm_channel_formal -F rtl/tk_dpc.f tk_dpwm_channel_formal.sv
prep -top tk_dpwm_channel_formal

[files]
rtl ../../rtl
tk_dpwm_channel_formal.sv

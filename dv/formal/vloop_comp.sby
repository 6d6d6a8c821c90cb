[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang --top tk_vloop_comp_formal -F rtl/tk_dpc.f tk_vloop_comp_formal.sv
prep -top tk_vloop_comp_formal

[files]
rtl ../../rtl
tk_vloop_comp_formal.sv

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
read_slang --top tk_cfg_apb_formal rtl/pkg/tk_pkg.sv rtl/lib/tk_tmr_reg.sv rtl/cfg/tk_cfg_apb.sv tk_cfg_apb_formal.sv
prep -top tk_cfg_apb_formal

[files]
rtl ../../rtl
tk_cfg_apb_formal.sv

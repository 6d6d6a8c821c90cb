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
read_slang --top tk_protect_log_formal --empty-blackboxes rtl/pkg/tk_pkg.sv rtl/lib/tk_secded_pkg.sv rtl/lib/tk_tmr_reg.sv rtl/lib/tk_secded_enc.sv rtl/lib/tk_secded_dec.sv tk_ram_1p_cut.sv rtl/protect/tk_protect_log.sv tk_protect_log_formal.sv
# The log RAM becomes free read data
cutpoint -blackbox
prep -top tk_protect_log_formal

[files]
rtl ../../rtl
tk_ram_1p_cut.sv
tk_protect_log_formal.sv

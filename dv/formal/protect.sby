[tasks]
bmc
cover

[options]
bmc: mode bmc
cover: mode cover
depth 24

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang --top tk_protect_formal --empty-blackboxes rtl/pkg/tk_pkg.sv rtl/lib/tk_secded_pkg.sv rtl/lib/tk_tmr_reg.sv rtl/lib/tk_secded_enc.sv rtl/lib/tk_secded_dec.sv tk_ram_1p_cut.sv rtl/protect/tk_protect_log.sv rtl/protect/tk_protect.sv tk_protect_formal.sv
# The log RAM becomes free read data
cutpoint -blackbox
prep -top tk_protect_formal

[files]
rtl ../../rtl
tk_ram_1p_cut.sv
tk_protect_formal.sv

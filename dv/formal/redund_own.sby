[tasks]
bmc
meta
delay
cover

[options]
bmc: mode bmc
meta: mode bmc
cover: mode cover
bmc: depth 40
meta: depth 40
delay: mode bmc
delay: depth 64
cover: depth 38

[engines]
bmc: abc bmc3
meta: abc bmc3
delay: abc bmc3
cover: smtbmc yices

[script]
bmc: read_slang --top tk_redund_own_formal tk_pkg.sv tk_xs_pkg.sv tk_tmr_reg_single.sv tk_sync.sv tk_sync_voted.sv tk_redund_own.sv tk_redund_own_formal.sv
cover: read_slang --top tk_redund_own_formal tk_pkg.sv tk_xs_pkg.sv tk_tmr_reg_single.sv tk_sync.sv tk_sync_voted.sv tk_redund_own.sv tk_redund_own_formal.sv
meta: read_slang --top tk_redund_own_formal -G META=1 tk_pkg.sv tk_xs_pkg.sv tk_tmr_reg_single.sv tk_sync.sv tk_sync_voted.sv tk_redund_own.sv tk_redund_own_formal.sv
delay: read_slang --top tk_redund_own_formal -G META=1 -G LINE_DELAY=8 tk_pkg.sv tk_xs_pkg.sv tk_tmr_reg_single.sv tk_sync.sv tk_sync_voted.sv tk_redund_own.sv tk_redund_own_formal.sv
prep -top tk_redund_own_formal

[files]
../../rtl/pkg/tk_pkg.sv
../../rtl/redund/tk_xs_pkg.sv
tk_tmr_reg_single.sv
../../rtl/lib/tk_sync.sv
../../rtl/lib/tk_sync_voted.sv
../../rtl/redund/tk_redund_own.sv
tk_redund_own_formal.sv

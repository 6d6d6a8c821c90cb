[tasks]
bmc
cover
meta

[options]
bmc: mode bmc
meta: mode bmc
cover: mode cover
depth 40

[engines]
smtbmc yices

[script]
bmc: read_slang --top tk_redund_own_formal tk_pkg.sv tk_xs_pkg.sv tk_tmr_reg.sv tk_sync.sv tk_sync_voted.sv tk_redund_own.sv tk_redund_own_formal.sv
cover: read_slang --top tk_redund_own_formal tk_pkg.sv tk_xs_pkg.sv tk_tmr_reg.sv tk_sync.sv tk_sync_voted.sv tk_redund_own.sv tk_redund_own_formal.sv
meta: read_slang --top tk_redund_own_formal -G META=1 tk_pkg.sv tk_xs_pkg.sv tk_tmr_reg.sv tk_sync.sv tk_sync_voted.sv tk_redund_own.sv tk_redund_own_formal.sv
prep -top tk_redund_own_formal

[files]
../../rtl/pkg/tk_pkg.sv
../../rtl/redund/tk_xs_pkg.sv
../../rtl/lib/tk_tmr_reg.sv
../../rtl/lib/tk_sync.sv
../../rtl/lib/tk_sync_voted.sv
../../rtl/redund/tk_redund_own.sv
tk_redund_own_formal.sv

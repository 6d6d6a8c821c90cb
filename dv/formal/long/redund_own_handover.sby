[tasks]
bmc
meta
cover
bmc_any_delay

[options]
bmc: mode bmc
meta: mode bmc
bmc_any_delay: mode bmc
bmc: depth 100
meta: depth 100
bmc_any_delay: depth 100
cover: mode cover
cover: depth 95
cover: skip 55

[engines]
bmc: abc bmc3
meta: abc bmc3
bmc_any_delay: abc bmc3
cover: smtbmc yices

[script]
# The acknowledgement age and the armed age of the ownership state are free
bmc: read_slang --top tk_redund_own_formal -G FLIGHT_MAX=4 -D TK_FREE_W=150 -D TK_FREE_LSB=69 -D TK_FREE_BITS=20 tk_pkg.sv tk_xs_pkg.sv tk_tmr_reg_single.sv tk_sync.sv tk_sync_voted.sv tk_redund_own.sv tk_redund_own_formal.sv
meta: read_slang --top tk_redund_own_formal -G FLIGHT_MAX=4 -G META=1 -D TK_FREE_W=150 -D TK_FREE_LSB=69 -D TK_FREE_BITS=20 tk_pkg.sv tk_xs_pkg.sv tk_tmr_reg_single.sv tk_sync.sv tk_sync_voted.sv tk_redund_own.sv tk_redund_own_formal.sv
cover: read_slang --top tk_redund_own_formal -G FLIGHT_MAX=4 -G COVER_HANDOVER=1 -D TK_FREE_W=150 -D TK_FREE_LSB=69 -D TK_FREE_BITS=20 tk_pkg.sv tk_xs_pkg.sv tk_tmr_reg_single.sv tk_sync.sv tk_sync_voted.sv tk_redund_own.sv tk_redund_own_formal.sv
bmc_any_delay: read_slang --top tk_redund_own_formal -D TK_FREE_W=150 -D TK_FREE_LSB=69 -D TK_FREE_BITS=20 tk_pkg.sv tk_xs_pkg.sv tk_tmr_reg_single.sv tk_sync.sv tk_sync_voted.sv tk_redund_own.sv tk_redund_own_formal.sv
prep -top tk_redund_own_formal

[files]
../../../rtl/pkg/tk_pkg.sv
../../../rtl/redund/tk_xs_pkg.sv
../tk_tmr_reg_single.sv
../../../rtl/lib/tk_sync.sv
../../../rtl/lib/tk_sync_voted.sv
../../../rtl/redund/tk_redund_own.sv
../tk_redund_own_formal.sv

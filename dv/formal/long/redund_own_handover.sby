[tasks]
bmc
prove
meta
cover
cover_drop
bmc_any_delay

[options]
bmc: mode bmc
bmc: depth 170
bmc: timeout 2400
prove: mode prove
prove: timeout 2400
meta: mode bmc
meta: depth 100
cover: mode cover
cover: depth 40
cover_drop: mode cover
cover_drop: depth 72
cover_drop: skip 50
bmc_any_delay: mode bmc
bmc_any_delay: depth 100

[engines]
bmc: abc bmc3
prove: abc pdr
meta: abc bmc3
cover: btor btormc
cover_drop: btor btormc
bmc_any_delay: abc bmc3

[script]
# The acknowledgement age and the armed age of the ownership state are free
bmc: read_slang --top tk_redund_own_formal -G FLIGHT_MAX=4 -D TK_FREE_W=216 -D TK_FREE_LSB=134 -D TK_FREE_BITS=20 tk_pkg.sv tk_xs_pkg.sv tk_tmr_reg_single.sv tk_sync.sv tk_sync_voted.sv tk_redund_own.sv tk_redund_own_formal.sv
prove: read_slang --top tk_redund_own_formal -G FLIGHT_MAX=4 -D TK_FREE_W=216 -D TK_FREE_LSB=134 -D TK_FREE_BITS=20 tk_pkg.sv tk_xs_pkg.sv tk_tmr_reg_single.sv tk_sync.sv tk_sync_voted.sv tk_redund_own.sv tk_redund_own_formal.sv
meta: read_slang --top tk_redund_own_formal -G FLIGHT_MAX=4 -G META=1 -D TK_FREE_W=216 -D TK_FREE_LSB=134 -D TK_FREE_BITS=20 tk_pkg.sv tk_xs_pkg.sv tk_tmr_reg_single.sv tk_sync.sv tk_sync_voted.sv tk_redund_own.sv tk_redund_own_formal.sv
cover: read_slang --top tk_redund_own_formal -G FLIGHT_MAX=4 -G COVER_HANDOVER=1 -D TK_FREE_W=216 -D TK_FREE_LSB=134 -D TK_FREE_BITS=20 tk_pkg.sv tk_xs_pkg.sv tk_tmr_reg_single.sv tk_sync.sv tk_sync_voted.sv tk_redund_own.sv tk_redund_own_formal.sv
cover_drop: read_slang --top tk_redund_own_formal -G FLIGHT_MAX=4 -G COVER_DROP=1 -D TK_FREE_W=216 -D TK_FREE_LSB=134 -D TK_FREE_BITS=20 tk_pkg.sv tk_xs_pkg.sv tk_tmr_reg_single.sv tk_sync.sv tk_sync_voted.sv tk_redund_own.sv tk_redund_own_formal.sv
bmc_any_delay: read_slang --top tk_redund_own_formal -D TK_FREE_W=216 -D TK_FREE_LSB=134 -D TK_FREE_BITS=20 tk_pkg.sv tk_xs_pkg.sv tk_tmr_reg_single.sv tk_sync.sv tk_sync_voted.sv tk_redund_own.sv tk_redund_own_formal.sv
prep -top tk_redund_own_formal

[files]
../../../rtl/pkg/tk_pkg.sv
../../../rtl/redund/tk_xs_pkg.sv
../tk_tmr_reg_single.sv
../../../rtl/lib/tk_sync.sv
../../../rtl/lib/tk_sync_voted.sv
../../../rtl/redund/tk_redund_own.sv
../tk_redund_own_formal.sv

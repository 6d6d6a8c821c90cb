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
read_slang --top tk_tmr_reg_formal tk_tmr_reg.sv tk_tmr_reg_formal.sv
prep -top tk_tmr_reg_formal
flatten
# Upset of each bit of each copy, one at a time
mutate -mode inv -module tk_tmr_reg_formal -cell $driver$u_reg.copy0_q -port \Q -portbit 0 -ctrl upset_sel 4 1
mutate -mode inv -module tk_tmr_reg_formal -cell $driver$u_reg.copy0_q -port \Q -portbit 1 -ctrl upset_sel 4 2
mutate -mode inv -module tk_tmr_reg_formal -cell $driver$u_reg.copy0_q -port \Q -portbit 2 -ctrl upset_sel 4 3
mutate -mode inv -module tk_tmr_reg_formal -cell $driver$u_reg.copy1_q -port \Q -portbit 0 -ctrl upset_sel 4 4
mutate -mode inv -module tk_tmr_reg_formal -cell $driver$u_reg.copy1_q -port \Q -portbit 1 -ctrl upset_sel 4 5
mutate -mode inv -module tk_tmr_reg_formal -cell $driver$u_reg.copy1_q -port \Q -portbit 2 -ctrl upset_sel 4 6
mutate -mode inv -module tk_tmr_reg_formal -cell $driver$u_reg.copy2_q -port \Q -portbit 0 -ctrl upset_sel 4 7
mutate -mode inv -module tk_tmr_reg_formal -cell $driver$u_reg.copy2_q -port \Q -portbit 1 -ctrl upset_sel 4 8
mutate -mode inv -module tk_tmr_reg_formal -cell $driver$u_reg.copy2_q -port \Q -portbit 2 -ctrl upset_sel 4 9

[files]
../../rtl/lib/tk_tmr_reg.sv
tk_tmr_reg_formal.sv

-F ../../rtl/tk_dpc.f
-F ../models/models.f
+incdir+../env
+incdir+../env/ref
+incdir+.
+incdir+../tests
../env/tk_apb_if.sv
../env/tk_rail_if.sv
../env/tk_obs_if.sv
../env/tk_tb_pkg.sv
../env/tk_upset.sv
../sva/tk_top_checker.sv
../sva/tk_top_checker_bind.sv
../sva/tk_xs_checker.sv
tk_xs_if.sv
tk_xs_link.sv
tk_xs_detect_terms.sv
tk_xs_tb_pkg.sv
tk_xs_tb_top.sv

-F ../../rtl/tk_dpc.f
-F ../models/models.f
+incdir+../env
+incdir+../env/ref
+incdir+.
../env/tk_apb_if.sv
../env/tk_rail_if.sv
../env/tk_obs_if.sv
../env/tk_tb_pkg.sv
../env/tk_upset.sv
../env/tk_upset_bind.sv
../sva/tk_top_checker.sv
../sva/tk_top_checker_bind.sv
../sva/tk_protect_log_checker.sv
../sva/tk_protect_log_bind.sv
../sva/tk_telemetry_checker.sv
../sva/tk_telemetry_bind.sv
tk_log_strike.sv
../env/tk_tb_top.sv

// Top-level testbench around the routed netlist, which the command line names
../../rtl/pkg/tk_pkg.sv
../../rtl/pkg/tk_coef_pkg.sv
../../rtl/lib/tk_secded_pkg.sv
../../rtl/vloop/tk_vloop_pkg.sv
../../rtl/redund/tk_xs_pkg.sv
-F ../models/models.f
+incdir+../env
+incdir+../env/ref
+incdir+../tests
../env/tk_apb_if.sv
../env/tk_rail_if.sv
../env/tk_obs_if.sv
../env/tk_tb_pkg.sv
../env/tk_upset.sv
../sva/tk_top_checker.sv
tk_gate_checker_bind.sv
../env/tk_tb_top.sv

../../../rtl/pkg/tk_pkg.sv
../../../rtl/lib/tk_clk_gate.sv
-F ../../../rtl/telemetry/telemetry.f
../../sva/tk_telemetry_checker.sv
../../sva/tk_telemetry_bind.sv
tb_tk_telemetry.sv

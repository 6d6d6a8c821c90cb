tk_telemetry.sv

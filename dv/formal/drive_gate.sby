[tasks]
prove
fault
cover

[options]
prove: mode prove
fault: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
fault: abc pdr
cover: smtbmc yices

[script]
prove: read_slang --top tk_drive_gate_formal -F rtl/tk_dpc.f tk_drive_gate_formal.sv
cover: read_slang --top tk_drive_gate_formal -F rtl/tk_dpc.f tk_drive_gate_formal.sv
fault: read_slang --top tk_drive_gate_formal -G FAULT=1 -F rtl/tk_dpc.f tk_drive_gate_formal.sv
prep -top tk_drive_gate_formal

[files]
rtl ../../rtl
tk_drive_gate_formal.sv

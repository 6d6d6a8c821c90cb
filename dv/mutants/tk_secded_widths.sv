// Encoders at every data width the design instantiates, for the codec proofs
module tk_secded_widths (
    input  logic [17:0] coef_data,
    input  logic [31:0] reg_data,
    input  logic [56:0] log_data,
    output logic [23:0] coef_code,
    output logic [38:0] reg_code,
    output logic [63:0] log_code
);

  tk_secded_enc #(
      .DATA_W(18)
  ) u_coef (
      .data(coef_data),
      .code(coef_code)
  );

  tk_secded_enc #(
      .DATA_W(32)
  ) u_reg (
      .data(reg_data),
      .code(reg_code)
  );

  tk_secded_enc #(
      .DATA_W(57)
  ) u_log (
      .data(log_data),
      .code(log_code)
  );

endmodule

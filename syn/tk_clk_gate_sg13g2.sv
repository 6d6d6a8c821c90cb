// Clock gate wrapper mapped to the SG13G2 integrated clock gate for synthesis
module tk_clk_gate (
    input  logic clk,
    input  logic en,
    input  logic test_en,
    output logic gclk
);

  sg13g2_slgcp_1 u_icg (
      .GCLK(gclk),
      .GATE(en),
      .CLK (clk),
      .SCE (test_en)
  );

endmodule

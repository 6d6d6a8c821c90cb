// Proof harness of tk_tmr_reg, with one bit of one copy flipped per cycle
module tk_tmr_reg_formal #(
    parameter int unsigned W = 3,
    parameter logic [W-1:0] RESET = 3'b101
) (
    input logic clk,
    input logic rst_n,
    input logic en,
    input logic [W-1:0] d,

    // Selects the flipped copy bit as 1 + copy * W + bit, and 0 for none.
    // The script inverts the copy flop outputs under its control.
    input logic [3:0] upset_sel
);

  logic [W-1:0] q;
  logic err;
  logic [W-1:0] expect_q;
  logic upset;
  logic started_q = 1'b0;

  tk_tmr_reg #(
      .W(W),
      .RESET(RESET)
  ) u_reg (
      .clk(clk),
      .rst_n(rst_n),
      .en(en),
      .d(d),
      .q(q),
      .err(err)
  );

  // Every trace starts in reset
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      a_start_reset : assume (!rst_n);
    end
  end

  // Plain register with the same load rule
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_q <= RESET;
    end else if (en) begin
      expect_q <= d;
    end
  end

  assign upset = (upset_sel != '0) && (upset_sel <= 3 * W);

  // Voted word unchanged, flag exactly while a copy is upset
  always_comb begin
    a_masked : assert (q == expect_q);
    a_flagged : assert (err == upset);
    c_upset_on_load : cover (rst_n && upset && en);
  end

endmodule

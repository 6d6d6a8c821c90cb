// Microsecond tick and timestamp
module tk_timebase
  import tk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    output logic tb_all_tick_us,
    output timestamp_t tb_all_timestamp
);

  localparam int unsigned PRESCALE_W = $clog2(CLK_PER_US);
  localparam logic [PRESCALE_W-1:0] PRESCALE_LAST = PRESCALE_W'(CLK_PER_US - 1);

  logic [PRESCALE_W-1:0] prescale_q;
  logic [PRESCALE_W-1:0] prescale_d;
  logic prescale_wrap;
  logic tick_q;
  timestamp_t timestamp_q;

  // The prescaler is voted because every timer of the control FSMs counts its ticks
  /* verilator lint_off PINCONNECTEMPTY */  // the top has no disagreement input for the timebase
  tk_tmr_reg #(
      .W(PRESCALE_W),
      .RESET('0)
  ) u_prescale (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(prescale_d),
      .q(prescale_q),
      .err()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign prescale_wrap = (prescale_q == PRESCALE_LAST);
  assign prescale_d = prescale_wrap ? '0 : prescale_q + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_q <= 1'b0;
    end else begin
      tick_q <= prescale_wrap;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timestamp_q <= '0;
    end else if (prescale_wrap) begin
      timestamp_q <= timestamp_q + 1'b1;
    end
  end

  assign tb_all_tick_us   = tick_q;
  assign tb_all_timestamp = timestamp_q;

endmodule

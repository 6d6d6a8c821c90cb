// Byte transmitter of the cross-strap link
//
// A byte is taken when we are idle or in the last cycle of a stop bit, so the
// bytes of a frame follow each other with no idle between them. The line flop
// holds the start bit in the eight cycles after the byte is taken.
module tk_xs_phy_tx
  import tk_xs_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic tx_byte_valid,
    input logic [7:0] tx_byte_data,
    output logic tx_byte_ready,
    output logic tx_busy,
    output logic tx_stop_end,
    output logic xs_tx,
    output logic tx_tmr_err
);

  localparam int unsigned CYCLE_W = $clog2(XS_BIT_CYCLES);
  localparam int unsigned BIT_W = $clog2(XS_BYTE_BITS);
  localparam logic [CYCLE_W-1:0] CYCLE_END = CYCLE_W'(XS_BIT_CYCLES - 1);
  localparam logic [BIT_W-1:0] BIT_STOP = BIT_W'(XS_BYTE_BITS - 1);

  typedef struct packed {
    logic sending;
    logic [BIT_W-1:0] bit_idx;
    logic [CYCLE_W-1:0] cycle;
  } tx_ctrl_t;

  tx_ctrl_t ctrl_q;
  tx_ctrl_t ctrl_d;

  tk_tmr_reg #(
      .W($bits(tx_ctrl_t)),
      .RESET('0)
  ) u_ctrl (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(ctrl_d),
      .q(ctrl_q),
      .err(tx_tmr_err)
  );

  logic bit_end;
  logic stop_end;
  logic take;

  assign bit_end = ctrl_q.sending && (ctrl_q.cycle == CYCLE_END);
  assign stop_end = bit_end && (ctrl_q.bit_idx == BIT_STOP);
  assign tx_byte_ready = !ctrl_q.sending || stop_end;
  assign take = tx_byte_valid && tx_byte_ready;

  always_comb begin
    ctrl_d = ctrl_q;
    if (take) begin
      ctrl_d.sending = 1'b1;
      ctrl_d.bit_idx = '0;
      ctrl_d.cycle = '0;
    end else if (stop_end) begin
      ctrl_d = '0;
    end else if (ctrl_q.sending) begin
      ctrl_d.cycle = ctrl_q.cycle + 1'b1;
      if (bit_end) begin
        ctrl_d.bit_idx = ctrl_q.bit_idx + 1'b1;
      end
    end
  end

  // Data bits then the stop bit, shifted out least significant first
  logic [8:0] shift_q;
  logic line_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_q <= '1;
      line_q  <= 1'b1;
    end else if (take) begin
      shift_q <= {1'b1, tx_byte_data};
      line_q  <= 1'b0;
    end else if (stop_end) begin
      line_q <= 1'b1;
    end else if (bit_end) begin
      shift_q <= {1'b1, shift_q[8:1]};
      line_q  <= shift_q[0];
    end
  end

  assign tx_busy = ctrl_q.sending;
  assign tx_stop_end = stop_end;
  assign xs_tx = line_q;

endmodule

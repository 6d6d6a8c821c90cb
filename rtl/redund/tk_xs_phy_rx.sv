// Byte receiver of the cross-strap link
//
// The line passes the voted synchronizer, and while we hunt a falling edge of
// the synchronized line starts a byte, its first low sample being sample 0 of
// the start bit. Each bit is the majority of its samples 3, 4 and 5. A start
// bit that reads 1 was a glitch, and a stop bit that reads 0 is a framing
// error. We hunt again right after the stop bit's decision, so every start bit
// resynchronizes the sampling.
module tk_xs_phy_rx
  import tk_xs_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic xs_rx,
    output logic [7:0] rx_byte_data,
    output logic rx_byte_valid,
    output logic rx_framing_err,
    output logic rx_glitch,
    output logic rx_start,
    output logic rx_busy,
    output logic rx_tmr_err
);

  localparam int unsigned SAMPLE_W = $clog2(XS_BIT_CYCLES);
  localparam int unsigned BIT_W = $clog2(XS_BYTE_BITS);
  localparam logic [SAMPLE_W-1:0] SAMPLE_FIRST = SAMPLE_W'(XS_SAMPLE_FIRST);
  localparam logic [SAMPLE_W-1:0] SAMPLE_MID = SAMPLE_W'(XS_SAMPLE_FIRST + 1);
  localparam logic [SAMPLE_W-1:0] SAMPLE_LAST = SAMPLE_W'(XS_SAMPLE_LAST);
  localparam logic [SAMPLE_W-1:0] SAMPLE_END = SAMPLE_W'(XS_BIT_CYCLES - 1);
  localparam logic [BIT_W-1:0] BIT_START = '0;
  localparam logic [BIT_W-1:0] BIT_STOP = BIT_W'(XS_BYTE_BITS - 1);

  typedef struct packed {
    logic receiving;
    logic [BIT_W-1:0] bit_idx;
    logic [SAMPLE_W-1:0] sample;
    logic line_prev;
  } rx_ctrl_t;

  localparam rx_ctrl_t CTRL_RESET = '{receiving: 1'b0, bit_idx: '0, sample: '0, line_prev: 1'b1};

  // Synchronized line, idle high
  logic line;

  /* verilator lint_off PINCONNECTEMPTY */  // the next value is for the pin flops only
  tk_sync_voted #(
      .RESET(1'b1)
  ) u_sync (
      .clk(clk),
      .rst_n(rst_n),
      .async_in(xs_rx),
      .sync_out(line),
      .sync_next()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Sampling control
  rx_ctrl_t ctrl_q;
  rx_ctrl_t ctrl_d;

  tk_tmr_reg #(
      .W($bits(rx_ctrl_t)),
      .RESET(CTRL_RESET)
  ) u_ctrl (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(ctrl_d),
      .q(ctrl_q),
      .err(rx_tmr_err)
  );

  // Samples 3 and 4 wait for sample 5
  logic sample_first_q;
  logic sample_mid_q;
  logic majority;
  logic decide;
  logic edge_found;

  assign majority = (sample_first_q & sample_mid_q) | (sample_mid_q & line) |
      (sample_first_q & line);
  assign decide = ctrl_q.receiving && (ctrl_q.sample == SAMPLE_LAST);
  assign edge_found = !ctrl_q.receiving && ctrl_q.line_prev && !line;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_first_q <= 1'b0;
      sample_mid_q   <= 1'b0;
    end else begin
      if (ctrl_q.sample == SAMPLE_FIRST) begin
        sample_first_q <= line;
      end
      if (ctrl_q.sample == SAMPLE_MID) begin
        sample_mid_q <= line;
      end
    end
  end

  always_comb begin
    ctrl_d = ctrl_q;
    ctrl_d.line_prev = line;
    if (edge_found) begin
      ctrl_d.receiving = 1'b1;
      ctrl_d.bit_idx = BIT_START;
      ctrl_d.sample = SAMPLE_W'(1);
    end else if (ctrl_q.receiving) begin
      ctrl_d.sample = ctrl_q.sample + 1'b1;
      if (ctrl_q.sample == SAMPLE_END) begin
        ctrl_d.bit_idx = ctrl_q.bit_idx + 1'b1;
      end
      if (decide && ((ctrl_q.bit_idx == BIT_START && majority) || ctrl_q.bit_idx == BIT_STOP)) begin
        ctrl_d.receiving = 1'b0;
        ctrl_d.bit_idx = BIT_START;
        ctrl_d.sample = '0;
      end
    end
  end

  // Data bits, least significant first
  logic [7:0] shift_q;
  logic data_bit;

  assign data_bit = decide && (ctrl_q.bit_idx != BIT_START) && (ctrl_q.bit_idx != BIT_STOP);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_q <= '0;
    end else if (data_bit) begin
      shift_q <= {majority, shift_q[7:1]};
    end
  end

  // Strobes, one cycle after the decision
  logic valid_q;
  logic framing_err_q;
  logic glitch_q;
  logic start_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      framing_err_q <= 1'b0;
      glitch_q <= 1'b0;
      start_q <= 1'b0;
    end else begin
      valid_q <= decide && (ctrl_q.bit_idx == BIT_STOP) && majority;
      framing_err_q <= decide && (ctrl_q.bit_idx == BIT_STOP) && !majority;
      glitch_q <= decide && (ctrl_q.bit_idx == BIT_START) && majority;
      start_q <= edge_found;
    end
  end

  assign rx_byte_data = shift_q;
  assign rx_byte_valid = valid_q;
  assign rx_framing_err = framing_err_q;
  assign rx_glitch = glitch_q;
  assign rx_start = start_q;
  assign rx_busy = ctrl_q.receiving;

endmodule

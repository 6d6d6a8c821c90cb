// Pre-bias output average of the sequencer
//
// The 16 latest error samples of PREBIAS sit in a sliding window, newest in
// entry 0, with their running sum. The sensed output is the pre-bias
// reference less twice the mean error, rounded half up on the millivolt and
// clamped to the reference range.
module tk_seq_prebias_avg
  import tk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input adc_err_t vloop_seq_err,
    input logic seq_avg_clear,
    input logic seq_avg_shift,
    input logic seq_avg_full,

    output ref_mv_t avg_seq_vout_mv
);

  localparam ref_mv_t PREBIAS_REF_MV = REF_W'(512);
  localparam int unsigned AVG_SAMPLES = 16;
  localparam int unsigned SUM_W = ADC_W + 4;

  adc_err_t [AVG_SAMPLES-1:0] window_q;
  logic signed [SUM_W-1:0] sum_q;
  logic signed [SUM_W-1:0] sum_d;
  logic signed [SUM_W-1:0] sum_oldest;
  /* verilator lint_off UNUSEDSIGNAL */  // the low bits fall away in the divide by 8
  logic signed [SUM_W-1:0] sum_biased;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [SUM_W-4:0] sum_round;
  logic signed [REF_W+1:0] vout;

  // Window and running sum
  assign sum_oldest = seq_avg_full ? SUM_W'(window_q[AVG_SAMPLES-1]) : '0;
  assign sum_d = sum_q + SUM_W'(vloop_seq_err) - sum_oldest;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_q <= '0;
    end else if (seq_avg_shift) begin
      window_q <= {window_q[AVG_SAMPLES-2:0], vloop_seq_err};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_q <= '0;
    end else if (seq_avg_clear) begin
      sum_q <= '0;
    end else if (seq_avg_shift) begin
      sum_q <= sum_d;
    end
  end

  // Vout = 512 - 2 * sum / 16, rounded half up on the millivolt
  assign sum_biased = sum_d + SUM_W'(4);
  assign sum_round = sum_biased[SUM_W-1:3];
  assign vout = $signed((REF_W + 2)'(PREBIAS_REF_MV)) - (REF_W + 2)'(sum_round);

  always_comb begin
    if (vout < 0) begin
      avg_seq_vout_mv = '0;
    end else if (vout > $signed((REF_W + 2)'(1023))) begin
      avg_seq_vout_mv = '1;
    end else begin
      avg_seq_vout_mv = vout[REF_W-1:0];
    end
  end

endmodule

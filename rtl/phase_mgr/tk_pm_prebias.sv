// Pre-bias duty of the phase manager
//
// The sensed output voltage times vin_recip, shifted down by 16, is formed
// by shift and add, one bit of the voltage per cycle from the LSB up. Only
// the upper 16 bits of the partial sum are kept, and the bits that drop out
// cannot change the floor of the final product. A sample arrives every 16
// cycles and its product is ready 12 cycles after it, so a new sample never
// cuts one short.
module tk_pm_prebias
  import tk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input ref_mv_t seq_pm_ref_mv,
    /* verilator lint_off UNUSEDSIGNAL */  // the seed flag does not matter to the product
    input err_sample_t vloop_pm_err_s2,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [15:0] cfg_pm_vin_recip,

    output duty_t prebias_pm_duty
);

  localparam int unsigned VOUT_W = REF_W + 1;
  localparam int unsigned RECIP_W = 16;
  localparam int unsigned STEP_W = 4;

  logic signed [VOUT_W:0] sensed_vout;
  logic [VOUT_W-1:0] vout_q;
  logic [RECIP_W-1:0] recip_q;
  logic [RECIP_W-1:0] sum_q;
  logic [RECIP_W-1:0] sum_next;
  logic [STEP_W-1:0] step_q;

  assign sensed_vout = $signed(
      {2'b00, seq_pm_ref_mv}
  ) - $signed(
      {vloop_pm_err_s2.err[ADC_W-1], vloop_pm_err_s2.err, 1'b0}
  );

  assign sum_next = RECIP_W'(({1'b0, sum_q} + ({1'b0, recip_q} & {(RECIP_W + 1){vout_q[0]}})) >> 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vout_q <= '0;
      recip_q <= '0;
      sum_q <= '0;
      step_q <= '0;
      prebias_pm_duty <= '0;
    end else if (vloop_pm_err_s2.valid) begin
      vout_q <= sensed_vout[VOUT_W] ? '0 : sensed_vout[VOUT_W-1:0];
      recip_q <= cfg_pm_vin_recip;
      sum_q <= '0;
      step_q <= STEP_W'(VOUT_W);
    end else if (step_q != '0) begin
      vout_q <= vout_q >> 1;
      sum_q <= sum_next;
      step_q <= step_q - STEP_W'(1);
      if (step_q == STEP_W'(1)) begin
        prebias_pm_duty <= DUTY_W'(sum_next >> (RECIP_W - VOUT_W));
      end
    end
  end

endmodule

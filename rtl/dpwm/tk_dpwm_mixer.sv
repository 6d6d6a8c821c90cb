// Duty mixer, cycle 7 of the main path
//
// Each channel's duty register takes the loop's word plus the balance trim and
// the channel's sample correction, clamped and limited for a joining channel.
module tk_dpwm_mixer
  import tk_pkg::*;
#(
    parameter int unsigned NUM_CH  = LARGE_NUM_CH,
    parameter int unsigned EQUAL_W = 7
) (
    input logic clk,
    input logic rst_n,
    input duty_preload_t vloop_dpwm_duty_s6,
    input role_e [NUM_CH-1:0] pm_all_role,
    /* verilator lint_off UNUSEDSIGNAL */  // the mixer reads only the join fields
    input pm_dpwm_t pm_dpwm_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    input trim_t [NUM_CH-1:0] bal_dpwm_trim,
    input logic [NUM_CH-1:0][EQUAL_W-1:0] equal_mixer_corr,
    output duty_t [NUM_CH-1:0] dpwm_all_chan_duty
);

  localparam int unsigned SUM_W = DUTY_W + 2;
  localparam logic signed [SUM_W-1:0] DUTY_TOP = SUM_W'((1 << DUTY_W) - 1);

  duty_t [NUM_CH-1:0] mix_duty;
  duty_t [NUM_CH-1:0] duty_q;

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_mix
    logic signed [SUM_W-1:0] sum;
    duty_t clamped;

    // Trim, correction and clamp
    assign sum = signed'({2'b00, vloop_dpwm_duty_s6.duty}) + SUM_W'(signed'(bal_dpwm_trim[ch])) +
        SUM_W'(signed'(equal_mixer_corr[ch]));

    always_comb begin
      if (sum < 0) begin
        clamped = '0;
      end else if (sum > DUTY_TOP) begin
        clamped = '1;
      end else begin
        clamped = sum[DUTY_W-1:0];
      end
    end

    // Join limit
    always_comb begin
      mix_duty[ch] = clamped;
      if (pm_all_role[ch] == ROLE_JOINING && pm_dpwm_ctrl.join_valid &&
          clamped > pm_dpwm_ctrl.join_duty) begin
        mix_duty[ch] = pm_dpwm_ctrl.join_duty;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      duty_q <= '0;
    end else if (vloop_dpwm_duty_s6.valid) begin
      duty_q <= mix_duty;
    end
  end

  assign dpwm_all_chan_duty = duty_q;

endmodule

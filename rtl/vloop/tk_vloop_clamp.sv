// Output clamp, rounding to the duty word and the duty update register
module tk_vloop_clamp
  import tk_pkg::*;
  import tk_coef_pkg::*;
  import tk_vloop_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input duty_t cfg_duty_min,
    input duty_t cfg_duty_max,
    input logic sched_clamp_emit,
    input duty_preload_t sched_clamp_preload_q,
    input acc_t comp_clamp_sum_s5,
    output duty_preload_t vloop_dpwm_duty_s6,
    output logic clamp_comp_hi_q,
    output logic clamp_comp_lo_q
);

  localparam int unsigned ROUND_W = ACC_W - VLOOP_STATE_FRAC_W + 1;

  typedef logic signed [ROUND_W-1:0] round_t;

  // Round to the duty LSB
  localparam acc_t HALF_LSB = acc_t'(1) <<< (VLOOP_STATE_FRAC_W - 1);

  logic signed [ACC_W:0] sum_rounding;
  round_t rounded;

  assign sum_rounding = (ACC_W + 1)'(comp_clamp_sum_s5) + (ACC_W + 1)'(HALF_LSB);
  assign rounded = round_t'(sum_rounding >>> VLOOP_STATE_FRAC_W);

  // Clamp, either a sample or a preload
  round_t candidate;
  logic   over;
  logic   under;
  duty_t  clamped;

  assign candidate = sched_clamp_preload_q.valid ? round_t'({1'b0, sched_clamp_preload_q.duty})
      : rounded;
  assign over = candidate > round_t'({1'b0, cfg_duty_max});
  assign under = !over && (candidate < round_t'({1'b0, cfg_duty_min}));

  always_comb begin
    if (over) begin
      clamped = cfg_duty_max;
    end else if (under) begin
      clamped = cfg_duty_min;
    end else begin
      clamped = candidate[DUTY_W-1:0];
    end
  end

  logic emit;

  assign emit = sched_clamp_emit || sched_clamp_preload_q.valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vloop_dpwm_duty_s6 <= '0;
      clamp_comp_hi_q <= 1'b0;
      clamp_comp_lo_q <= 1'b0;
    end else begin
      vloop_dpwm_duty_s6.valid <= emit;
      if (emit) begin
        vloop_dpwm_duty_s6.duty <= clamped;
        clamp_comp_hi_q <= over;
        clamp_comp_lo_q <= under;
      end
    end
  end

endmodule

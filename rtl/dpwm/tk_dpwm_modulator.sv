// Trailing-edge modulator of one channel
//
// Two register stages turn the duty word into the next on-time: the 4-bit
// sigma-delta accumulator adds the duty fraction and its carry lengthens the
// integer count by one, then the on-time is limited and turned into the compare
// values that the channel latches at its period start. Both stages and the
// accumulator are voted, so an upset cannot change a pulse width. The request
// logic places the dead time, the high interval and the low side or
// diode-emulation tri-state from the channel's counter and the overrides.
module tk_dpwm_modulator
  import tk_pkg::*;
#(
    parameter int unsigned COUNT_W = CNT_W + 1
) (
    input logic clk,
    input logic rst_n,

    // On-time inputs
    input duty_t mixer_chan_duty,
    input logic mixer_chan_fresh,
    input logic master_all_dither_en,
    input logic [3:0] master_all_dead,
    input logic [5:0] master_all_min_on,
    input logic [5:0] master_all_min_off,
    input count_t master_all_on_max,
    input logic pm_dpwm_skip_mode,
    input count_t pm_dpwm_skip_on,
    input logic pm_dpwm_skip_fire,

    // Period start
    input logic chan_mod_start,
    input logic chan_mod_enable,
    output logic mod_chan_fire,
    output logic [COUNT_W-1:0] mod_chan_on_end,
    output logic [COUNT_W-1:0] mod_chan_earliest,
    output logic mod_chan_fresh,

    // Request
    input logic [COUNT_W-1:0] chan_mod_count,
    input logic [COUNT_W-1:0] chan_mod_on_end,
    input logic chan_mod_fire,
    input logic chan_mod_switching,
    input logic chan_mod_block,
    input logic chan_mod_allon,
    input logic chan_mod_allon_seen,
    input logic chan_mod_low_hold,
    input logic chan_mod_role_runs,
    input logic chan_mod_diode_tri,
    input logic chan_mod_cut,
    output logic [1:0] mod_guard_request,
    output logic mod_tmr_err
);

  localparam logic [1:0] LEVEL_TRI = 2'b00;
  localparam logic [1:0] LEVEL_LOW = 2'b10;
  localparam logic [1:0] LEVEL_HIGH = 2'b11;

  // On-time pipeline and dither accumulator, voted as one word
  typedef struct packed {
    logic [COUNT_W-1:0] on_s1;
    logic [DUTY_FRAC_W-1:0] acc_s1;
    logic skip_s1;
    logic fresh_s1;
    logic [COUNT_W-1:0] on_end_s2;
    logic [COUNT_W-1:0] earliest_s2;
    logic fire_s2;
    logic [DUTY_FRAC_W-1:0] acc_s2;
    logic skip_s2;
    logic fresh_s2;
    logic [DUTY_FRAC_W-1:0] dither_acc;
  } pipe_t;

  pipe_t pipe_q;
  pipe_t pipe_d;
  logic [$bits(pipe_t)-1:0] pipe_bits_q;

  assign pipe_q = pipe_t'(pipe_bits_q);

  // Stage 1: dither carry
  logic [DUTY_FRAC_W:0] dither_sum;

  assign dither_sum = {1'b0, pipe_q.dither_acc} +
      {1'b0, master_all_dither_en ? mixer_chan_duty[DUTY_FRAC_W-1:0] : '0};

  always_comb begin
    if (pm_dpwm_skip_mode) begin
      pipe_d.on_s1 = COUNT_W'(pm_dpwm_skip_on);
    end else begin
      pipe_d.on_s1 = COUNT_W'(mixer_chan_duty[DUTY_W-1:DUTY_FRAC_W]) +
          COUNT_W'(dither_sum[DUTY_FRAC_W]);
    end
    pipe_d.acc_s1  = dither_sum[DUTY_FRAC_W-1:0];
    pipe_d.skip_s1 = pm_dpwm_skip_mode;
    pipe_d.fresh_s1 = mixer_chan_fresh;
  end

  // Stage 2: limits and compare values
  logic [COUNT_W-1:0] on_floor;
  logic [COUNT_W-1:0] on_limited;

  always_comb begin
    on_floor = (pipe_q.on_s1 < COUNT_W'(master_all_min_on)) ? COUNT_W'(master_all_min_on) :
        pipe_q.on_s1;
    on_limited = (on_floor > COUNT_W'(master_all_on_max)) ? COUNT_W'(master_all_on_max) : on_floor;
  end

  always_comb begin
    pipe_d.on_end_s2 = COUNT_W'(master_all_dead) + on_limited;
    pipe_d.earliest_s2 = COUNT_W'(master_all_min_off) + on_limited;
    pipe_d.fire_s2 = (pipe_q.on_s1 != '0) && (on_limited != '0);
    pipe_d.acc_s2 = pipe_q.acc_s1;
    pipe_d.skip_s2 = pipe_q.skip_s1;
    pipe_d.fresh_s2 = pipe_q.fresh_s1;
  end

  // The accumulator only moves at linear-mode period starts.
  always_comb begin
    pipe_d.dither_acc = pipe_q.dither_acc;
    if (chan_mod_start && chan_mod_enable && !pipe_q.skip_s2) begin
      pipe_d.dither_acc = pipe_q.acc_s2;
    end
  end

  tk_tmr_reg #(
      .W($bits(pipe_t)),
      .RESET('0)
  ) u_pipe_tmr (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(pipe_d),
      .q(pipe_bits_q),
      .err(mod_tmr_err)
  );

  // Values latched at the period start
  assign mod_chan_fire = chan_mod_enable && pipe_q.fire_s2 &&
      (!pipe_q.skip_s2 || pm_dpwm_skip_fire);
  assign mod_chan_on_end = mod_chan_fire ? pipe_q.on_end_s2 : COUNT_W'(master_all_dead);
  assign mod_chan_earliest = mod_chan_fire ? pipe_q.earliest_s2 : COUNT_W'(master_all_min_off);
  assign mod_chan_fresh = pipe_q.fresh_s2;

  // Request
  logic lead;
  logic window;

  // A pulse that an all-on joins skips its dead time
  assign lead = chan_mod_fire && (chan_mod_count < COUNT_W'(master_all_dead)) && !chan_mod_block &&
      !chan_mod_allon_seen;
  assign window = chan_mod_fire &&
      ((chan_mod_count >= COUNT_W'(master_all_dead)) || chan_mod_allon_seen) &&
      (chan_mod_count < chan_mod_on_end) && !chan_mod_block;

  always_comb begin
    if (chan_mod_cut) begin
      mod_guard_request = LEVEL_TRI;
    end else if (chan_mod_low_hold) begin
      mod_guard_request = (chan_mod_switching || chan_mod_role_runs) ? LEVEL_LOW : LEVEL_TRI;
    end else if (chan_mod_allon) begin
      mod_guard_request = LEVEL_HIGH;
    end else if (!chan_mod_switching || lead) begin
      mod_guard_request = LEVEL_TRI;
    end else if (window) begin
      mod_guard_request = LEVEL_HIGH;
    end else begin
      mod_guard_request = chan_mod_diode_tri ? LEVEL_TRI : LEVEL_LOW;
    end
  end

endmodule

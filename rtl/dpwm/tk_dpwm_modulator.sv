// Trailing-edge modulator of one channel
//
// Two register stages turn the duty word into the next on-time: the 4-bit
// sigma-delta accumulator adds the duty fraction and its carry lengthens the
// integer count by one, then the on-time is limited and turned into the compare
// values that the channel latches at its period start. The request logic places
// the dead time, the high interval and the low side or diode-emulation
// tri-state from the channel's counter and the overrides.
module tk_dpwm_modulator
  import tk_pkg::*;
#(
    parameter int unsigned COUNT_W = CNT_W + 1
) (
    input logic clk,
    input logic rst_n,

    // On-time inputs
    input duty_t mixer_chan_duty,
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

    // Request
    input logic [COUNT_W-1:0] chan_mod_count,
    input logic [COUNT_W-1:0] chan_mod_on_end,
    input logic chan_mod_fire,
    input logic chan_mod_switching,
    input logic chan_mod_block,
    input logic chan_mod_allon,
    input logic chan_mod_low_hold,
    input logic chan_mod_diode_tri,
    input logic chan_mod_cut,
    output logic [1:0] mod_guard_request
);

  localparam logic [1:0] LEVEL_TRI = 2'b00;
  localparam logic [1:0] LEVEL_LOW = 2'b10;
  localparam logic [1:0] LEVEL_HIGH = 2'b11;

  // Stage 1: dither carry
  logic [DUTY_FRAC_W-1:0] dither_acc_q;
  logic [DUTY_FRAC_W:0] dither_sum;
  logic [COUNT_W-1:0] on_s1_q;
  logic [DUTY_FRAC_W-1:0] acc_s1_q;
  logic skip_s1_q;

  assign dither_sum = {1'b0, dither_acc_q} +
      {1'b0, master_all_dither_en ? mixer_chan_duty[DUTY_FRAC_W-1:0] : '0};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      on_s1_q   <= '0;
      acc_s1_q  <= '0;
      skip_s1_q <= 1'b0;
    end else begin
      if (pm_dpwm_skip_mode) begin
        on_s1_q <= COUNT_W'(pm_dpwm_skip_on);
      end else begin
        on_s1_q <= COUNT_W'(mixer_chan_duty[DUTY_W-1:DUTY_FRAC_W]) + COUNT_W'(dither_sum[DUTY_FRAC_W]);
      end
      acc_s1_q  <= dither_sum[DUTY_FRAC_W-1:0];
      skip_s1_q <= pm_dpwm_skip_mode;
    end
  end

  // Stage 2: limits and compare values
  logic [COUNT_W-1:0] on_floor;
  logic [COUNT_W-1:0] on_limited;
  logic [COUNT_W-1:0] on_end_s2_q;
  logic [COUNT_W-1:0] earliest_s2_q;
  logic fire_s2_q;
  logic [DUTY_FRAC_W-1:0] acc_s2_q;
  logic skip_s2_q;

  always_comb begin
    on_floor   = (on_s1_q < COUNT_W'(master_all_min_on)) ? COUNT_W'(master_all_min_on) : on_s1_q;
    on_limited = (on_floor > COUNT_W'(master_all_on_max)) ? COUNT_W'(master_all_on_max) : on_floor;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      on_end_s2_q <= '0;
      earliest_s2_q <= '0;
      fire_s2_q <= 1'b0;
      acc_s2_q <= '0;
      skip_s2_q <= 1'b0;
    end else begin
      on_end_s2_q <= COUNT_W'(master_all_dead) + on_limited;
      earliest_s2_q <= COUNT_W'(master_all_min_off) + on_limited;
      fire_s2_q <= (on_s1_q != '0) && (on_limited != '0);
      acc_s2_q <= acc_s1_q;
      skip_s2_q <= skip_s1_q;
    end
  end

  // Values latched at the period start
  assign mod_chan_fire = chan_mod_enable && fire_s2_q && (!skip_s2_q || pm_dpwm_skip_fire);
  assign mod_chan_on_end = mod_chan_fire ? on_end_s2_q : COUNT_W'(master_all_dead);
  assign mod_chan_earliest = mod_chan_fire ? earliest_s2_q : COUNT_W'(master_all_min_off);

  // The accumulator only moves at linear-mode period starts.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dither_acc_q <= '0;
    end else if (chan_mod_start && chan_mod_enable && !skip_s2_q) begin
      dither_acc_q <= acc_s2_q;
    end
  end

  // Request
  logic lead;
  logic window;

  assign lead = chan_mod_fire && (chan_mod_count < COUNT_W'(master_all_dead)) && !chan_mod_block;
  assign window = chan_mod_fire && (chan_mod_count >= COUNT_W'(master_all_dead)) &&
      (chan_mod_count < chan_mod_on_end) && !chan_mod_block;

  always_comb begin
    if (chan_mod_cut) begin
      mod_guard_request = LEVEL_TRI;
    end else if (chan_mod_low_hold) begin
      mod_guard_request = chan_mod_switching ? LEVEL_LOW : LEVEL_TRI;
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

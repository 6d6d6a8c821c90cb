// Shared stage pins of two controllers: one driver, bias, ready, retired roles and pulse bounds
`timescale 1ns / 1ps
module tk_xs_checker
  import tk_pkg::*;
#(
    parameter int unsigned NUM_CH = LARGE_NUM_CH,
    // Plant-clock cycles that stage_pwm_en may stay high after ready falls: synchronizer, output flop
    // and the offset between the controller's clock and the plant clock
    parameter int unsigned READY_SLACK = 4,
    // Time within which a short pulse counts as cut by a released pad, lost bias or lost ready
    parameter realtime CUT_WINDOW = 30ns,
    // Clock difference and time resolution
    parameter realtime TOLERANCE = 1ns
) (
    input logic clk,
    input logic [1:0] pad_oe,
    input logic [NUM_CH-1:0] drive_en0,
    input logic [NUM_CH-1:0] drive_en1,
    input logic [NUM_CH-1:0] pin_pwm,
    input logic [NUM_CH-1:0] pin_pwm_en,
    input logic [NUM_CH-1:0] pin_bias_en,
    input logic [NUM_CH-1:0] stage_ready,
    input logic [NUM_CH-1:0] retired0,
    input logic [NUM_CH-1:0] retired1,
    input logic [NUM_CH-1:0] role_retired0,
    input logic [NUM_CH-1:0] role_retired1,
    output int unsigned contention,
    output int unsigned double_driven,
    output int unsigned no_bias,
    output int unsigned no_ready,
    output int unsigned retired_driven,
    output int unsigned role_retired_driven,
    output int unsigned runt_on,
    output int unsigned runt_off,
    output int unsigned cut_pulses
);

  localparam reg_dpwm_t DPWM_RESET = cfg_reset_value(REG_DPWM, NUM_CH);
  localparam realtime COUNT = 12.5ns;
  localparam realtime MIN_ON = DPWM_RESET.min_on * COUNT;
  localparam realtime MIN_OFF = DPWM_RESET.min_off * COUNT;

  initial begin
    contention = 0;
    double_driven = 0;
    no_bias = 0;
    no_ready = 0;
    retired_driven = 0;
    role_retired_driven = 0;
    runt_on = 0;
    runt_off = 0;
    cut_pulses = 0;
  end

  // Both pad enables high for any time above zero, whatever the clocks
  bit both_on;
  bit both_reported;
  realtime both_since;

  always @(pad_oe) begin
    if (pad_oe == 2'b11 && !both_on) begin
      both_on = 1'b1;
      both_reported = 1'b0;
      both_since = $realtime;
    end else if (pad_oe != 2'b11 && both_on) begin
      both_on = 1'b0;
      if ($realtime > both_since && !both_reported) begin
        contention++;
        a_one_drive_oe : assert (0)
        else $error("both drive_oe high from %.3f us to %.3f us", both_since / 1us, $realtime / 1us);
      end
    end
  end

  always @(posedge clk) begin
    if (both_on && !both_reported && $realtime > both_since) begin
      both_reported = 1'b1;
      contention++;
      a_one_drive_oe_held : assert (0)
      else $error("both drive_oe high since %.3f us", both_since / 1us);
    end
  end

  // Cut causes seen at the pins
  realtime release_time[NUM_CH];
  logic [1:0] pad_oe_q;
  logic [NUM_CH-1:0] bias_q;
  logic [NUM_CH-1:0] ready_q;
  int unsigned not_ready_run[NUM_CH];

  always @(posedge clk) begin
    for (int k = 0; k < NUM_CH; k++) begin
      if ((pad_oe_q & ~pad_oe) != 2'b00 || (bias_q[k] && !pin_bias_en[k]) || (ready_q[k] && !stage_ready[k]))
        release_time[k] = $realtime;

      a_pin_one_driver :
      assert (!(pad_oe[0] && pad_oe[1] && drive_en0[k] && drive_en1[k]))
      else begin
        double_driven++;
        if (double_driven <= 5) $error("channel %0d pin driven by both controllers", k);
      end

      a_pin_needs_bias :
      assert (!(pin_pwm_en[k] === 1'b1 && pin_bias_en[k] !== 1'b1))
      else begin
        no_bias++;
        if (no_bias <= 5) $error("channel %0d driven without bias", k);
      end

      if (pin_pwm_en[k] === 1'b1 && stage_ready[k] !== 1'b1) not_ready_run[k]++;
      else not_ready_run[k] = 0;
      a_pin_needs_ready :
      assert (not_ready_run[k] <= READY_SLACK)
      else begin
        no_ready++;
        if (no_ready <= 5) $error("channel %0d driven with ready low for %0d cycles", k, not_ready_run[k]);
      end

      a_pin_not_retired :
      assert (!(pin_pwm_en[k] === 1'b1 && ((pad_oe[0] && retired0[k]) || (pad_oe[1] && retired1[k]))))
      else begin
        retired_driven++;
        if (retired_driven <= 5) $error("channel %0d driven while its driver reads it RETIRED", k);
      end

      // The driver's own role in the same cycle, which the DPWM gate and the bias follow at once
      a_pin_not_role_retired :
      assert (!((pin_pwm_en[k] === 1'b1 || pin_bias_en[k] === 1'b1) &&
                ((pad_oe[0] && role_retired0[k]) || (pad_oe[1] && role_retired1[k]))))
      else begin
        role_retired_driven++;
        if (role_retired_driven <= 5) $error("channel %0d biased or driven while its driver's role is RETIRED", k);
      end
    end
    pad_oe_q = pad_oe;
    bias_q = pin_bias_en;
    ready_q = stage_ready;
  end

  // High-side intervals at the shared pins, measured in time because the two controllers' clocks differ
  for (genvar k = 0; k < NUM_CH; k++) begin : g_pulse
    logic high;
    realtime rise_time;
    realtime fall_time;
    bit had_fall;
    bit short_pending;

    assign high = pin_pwm_en[k] === 1'b1 && pin_pwm[k] === 1'b1;

    always @(high) begin
      if (high) begin
        a_min_off : assert (!(had_fall && $realtime - fall_time < MIN_OFF - TOLERANCE))
        else begin
          runt_off++;
          if (runt_off <= 5) $error("channel %0d off-time %.3f ns", k, ($realtime - fall_time) / 1ns);
        end
        rise_time = $realtime;
      end else if (rise_time > 0) begin
        fall_time = $realtime;
        had_fall = 1'b1;
        if (fall_time - rise_time < MIN_ON - TOLERANCE) short_pending = 1'b1;
      end
    end

    // A short pulse is a runt unless the pad was released, or bias or ready lost, around its end
    always @(posedge clk) begin
      if (short_pending && $realtime - fall_time > CUT_WINDOW) begin
        short_pending = 1'b0;
        if (release_time[k] > fall_time - CUT_WINDOW && release_time[k] <= fall_time + CUT_WINDOW) begin
          cut_pulses++;
        end else begin
          runt_on++;
          a_min_on : assert (0)
          else begin
            if (runt_on <= 5) $error("channel %0d high pulse of %.3f ns", k, (fall_time - rise_time) / 1ns);
          end
        end
      end
    end
  end

endmodule

// Controls and counts of one direction of the cross-strap link model
`timescale 1ns / 1ps
interface tk_xs_link_if;

  // Stimulus
  real delay_ns;
  int unsigned ber_ppm;
  bit ber_idle;
  int unsigned drop_ppm;
  int unsigned drop_next;
  int unsigned cut_next;
  int corrupt_type;
  int unsigned corrupt_count;
  int late_type;
  real late_us;
  int unsigned late_count;
  bit stuck_en;
  bit stuck_level;

  // What the link did, counted at the sender
  int unsigned frames;
  int unsigned dropped;
  int unsigned cut;
  int unsigned corrupted;
  int unsigned delayed;
  int unsigned flips;
  int unsigned flips_in_frame;
  realtime type_start[16];
  realtime type_end[16];
  int unsigned type_count[16];
  realtime held_start;
  realtime replay_start;

  initial begin
    delay_ns = 5.0;
    ber_ppm = 0;
    ber_idle = 1'b0;
    drop_ppm = 0;
    drop_next = 0;
    cut_next = 0;
    corrupt_type = -1;
    corrupt_count = 0;
    late_type = -1;
    late_us = 0.0;
    late_count = 0;
    stuck_en = 1'b0;
    stuck_level = 1'b1;
    frames = 0;
    dropped = 0;
    cut = 0;
    corrupted = 0;
    delayed = 0;
    flips = 0;
    flips_in_frame = 0;
    held_start = 0;
    replay_start = 0;
    foreach (type_count[t]) begin
      type_count[t] = 0;
      type_start[t] = 0;
      type_end[t] = 0;
    end
  end

endinterface

// Board-level state shared by both controllers, and the checker's counts
interface tk_xs_board_if (
    input logic plant_clk
);
  import tk_pkg::*;

  logic [1:0] power;

  // Test frames in place of controller 0's xs_tx
  logic loopback;
  logic loop_line;
  logic [1:0] pad_oe;
  logic [1:0] pad_claim;
  logic drive_line;

  // The line as each controller's pin sees it, and the one-way delay between the twins
  logic [1:0] line_seen;
  real line_delay_ns;

  // Raised by a test, the next edge of the drive line reaches controller 1's
  // first synchronizer flops a cycle late; the top clears it when done
  bit late_sample_req;
  int unsigned late_samples;

  // Raised by a test, one copy of controller 1's voted ownership state takes
  // a flipped state bit in the cycle before its takeover strobe and in the
  // strobe's cycle; the top counts the upsets and the cycles to the repair
  bit strobe_upset_req;
  int unsigned strobe_upset_copy;
  int unsigned strobe_upset_bit;
  int unsigned strobe_upsets;
  int unsigned strobe_repair_cycles;
  bit strobe_upset_done;

  // Raised by a test, one register on controller 1's planned-claim path takes
  // an upset at the claim (kind 1: one copy of the registered takeover strobe, 2: one copy
  // of the first-drive hold, 3: one copy of a channel's due start, 4: one copy
  // of the alignment and master counts, 5: one copy of the registered strobe
  // set once in the new owner's drive); the top counts the upsets and those
  // that the unit's tmr_count must show
  bit claim_upset_req;
  int unsigned claim_upset_kind;
  int unsigned claim_upset_copy;
  int unsigned claim_upsets;
  int unsigned claim_upsets_voted;
  bit claim_upset_done;

  // Shared stage pins
  logic [MAX_CH-1:0] pin_pwm;
  logic [MAX_CH-1:0] pin_pwm_en;
  logic [MAX_CH-1:0] pin_bias_en;
  logic [MAX_CH-1:0] stage_ready;

  // Roles read back over APB, RETIRED per channel and controller
  logic [MAX_CH-1:0] retired_read[2];

  // Each controller's period ticks with their overrides, the channels whose other phases were not
  // loaded and those whose duty word fell below open_duty, ends of up-ramp diode emulation and the
  // cycles in which channels became ACTIVE
  realtime tick_at[2][$];
  bit tick_override[2][$];
  logic [MAX_CH-1:0] tick_unloaded[2][$];
  logic [MAX_CH-1:0] tick_low_duty[2][$];
  realtime diode_end_at[2][$];
  realtime active_from[2][MAX_CH][$];

  // Checker results
  int unsigned contention;
  int unsigned double_driven;
  int unsigned no_bias;
  int unsigned no_ready;
  int unsigned retired_driven;
  int unsigned role_retired_driven;
  int unsigned runt_on;
  int unsigned runt_off;
  int unsigned cut_pulses;
endinterface

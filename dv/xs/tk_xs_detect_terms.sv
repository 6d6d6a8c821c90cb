// Period terms of one controller's stuck and open counts, kept for the re-detection bound
`timescale 1ns / 1ps
module tk_xs_detect_terms
  import tk_pkg::*;
#(
    parameter int unsigned NUM_CH = 8,
    parameter int unsigned CTRL   = 0
) (
    input logic clk,
    input logic rst_n,
    input logic period_tick,
    input logic diode_emul,
    input logic allon,
    input logic blank,
    input role_e [NUM_CH-1:0] role,
    input logic [NUM_CH-1:0] isense_valid,
    input isense_t [NUM_CH-1:0] isense,
    input duty_t [NUM_CH-1:0] chan_duty,
    tk_xs_board_if board
);

  // The tests leave DETECT and DETECT_TIME at their reset values
  reg_detect_t detect;
  reg_detect_time_t detect_time;
  int open_current;

  int margin[NUM_CH];
  int margin_d1[NUM_CH];
  int margin_d2[NUM_CH];
  bit sampled[NUM_CH];
  logic [MAX_CH-1:0] low_duty;
  bit overridden;
  logic diode_emul_d1;
  role_e role_d1[NUM_CH];

  initial begin
    detect = reg_detect_t'(cfg_reset_value(REG_DETECT, NUM_CH));
    open_current = int'(detect.open_current);
    detect_time = reg_detect_time_t'(cfg_reset_value(REG_DETECT_TIME, NUM_CH));
  end

  task automatic restart_period();
    foreach (margin[k]) begin
      margin[k] = 0;
      margin_d1[k] = 0;
      margin_d2[k] = 0;
      sampled[k] = 1'b0;
    end
    overridden = 1'b0;
    low_duty   = '0;
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_period();
      diode_emul_d1 = 1'b0;
      foreach (role_d1[k]) role_d1[k] = ROLE_OFF;
    end else begin
      // Margins as they stand in the tick cycle leave out the samples of this cycle and the last
      foreach (margin[k]) begin
        margin_d2[k] = margin_d1[k];
        margin_d1[k] = margin[k];
        if (isense_valid[k] === 1'b1) begin
          margin[k] += int'(isense[k]) - open_current;
          sampled[k] = 1'b1;
        end
      end
      overridden |= allon === 1'b1 || blank === 1'b1;
      for (int k = 0; k < NUM_CH; k++) if (!(chan_duty[k] >= detect_time.open_duty)) low_duty[k] = 1'b1;

      if (diode_emul_d1 === 1'b1 && diode_emul === 1'b0) board.diode_end_at[CTRL].push_back($realtime);
      diode_emul_d1 = diode_emul;
      for (int k = 0; k < NUM_CH; k++) begin
        if (role[k] == ROLE_ACTIVE && role_d1[k] != ROLE_ACTIVE) board.active_from[CTRL][k].push_back($realtime);
        role_d1[k] = role[k];
      end

      // Loaded: another ACTIVE channel sampled in the period, and the ACTIVE others' margins sum to 0 or more
      if (period_tick === 1'b1) begin
        logic [MAX_CH-1:0] unloaded;
        unloaded = '0;
        for (int k = 0; k < NUM_CH; k++) begin
          int sum;
          bit any;
          sum = 0;
          any = 1'b0;
          for (int j = 0; j < NUM_CH; j++) begin
            if (j == k || role[j] != ROLE_ACTIVE) continue;
            sum += margin_d2[j];
            any |= sampled[j];
          end
          unloaded[k] = !any || sum < 0;
        end
        board.tick_at[CTRL].push_back($realtime);
        board.tick_override[CTRL].push_back(overridden);
        board.tick_unloaded[CTRL].push_back(unloaded);
        board.tick_low_duty[CTRL].push_back(low_duty);
        restart_period();
      end
    end
  end

endmodule

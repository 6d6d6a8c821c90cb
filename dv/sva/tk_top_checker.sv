// Port-level invariants of tk_dpc_top
module tk_top_checker
  import tk_pkg::*;
#(
    parameter int unsigned NUM_CH = LARGE_NUM_CH,
    // Cycles from stage_ready falling to stage_pwm_en low: voted two-flop synchronizer and output flop
    parameter int unsigned READY_LATENCY = 3,
    // Zero where the internal inputs below cannot be reached, as on a netlist
    parameter bit INTERNALS = 1'b1
) (
    input logic clk,
    input logic rst_n,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    input logic [2:0] pprot,
    input logic [31:0] prdata,
    input logic pready,
    input logic pslverr,
    input logic [NUM_CH-1:0] stage_pwm,
    input logic [NUM_CH-1:0] stage_pwm_en,
    input logic [NUM_CH-1:0] stage_bias_en,
    input logic [NUM_CH-1:0] stage_ready,
    input logic drive_oe,
    input logic drive_claim,
    input logic xs_tx,
    input logic pgood,
    input logic irq,

    // Active DPWM configuration, which sets the pulse bounds
    input cfg_dpwm_t dpwm_cfg,

    // Cut causes of the DPWM that are not seen at the ports
    input logic [NUM_CH-1:0] bal_dpwm_neg_limit,
    input logic prot_all_shutdown,

    // The units load the image one cycle before the drive rises
    input logic xs_takeover
);

  localparam reg_dpwm_t DPWM_RESET = cfg_reset_value(REG_DPWM, NUM_CH);
  localparam int unsigned RUN_W = 16;
  localparam int unsigned BOUND_LAG = 4;

  // Pulse bounds. A committed value reaches the pins through the unit's config register, the guard and
  // the pin flop, so around a change we take the lower of the values of the last BOUND_LAG cycles. A
  // netlist has no config net and runs at the reset values.
  cfg_dpwm_t dpwm_now;
  cfg_dpwm_t dpwm_seen[BOUND_LAG];
  logic [5:0] min_on_bound;
  logic [5:0] min_off_bound;
  logic [3:0] dead_bound;

  always_comb begin
    if (INTERNALS) begin
      dpwm_now = dpwm_cfg;
    end else begin
      dpwm_now = '0;
      dpwm_now.period = DPWM_RESET.period;
      dpwm_now.dead_time = DPWM_RESET.dead_time;
      dpwm_now.min_on = DPWM_RESET.min_on;
      dpwm_now.min_off = DPWM_RESET.min_off;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < BOUND_LAG; i++) begin
        dpwm_seen[i] <= '0;
        dpwm_seen[i].dead_time <= DPWM_RESET.dead_time;
        dpwm_seen[i].min_on <= DPWM_RESET.min_on;
        dpwm_seen[i].min_off <= DPWM_RESET.min_off;
      end
    end else begin
      dpwm_seen[0] <= dpwm_now;
      for (int i = 1; i < BOUND_LAG; i++) dpwm_seen[i] <= dpwm_seen[i-1];
    end
  end

  always_comb begin
    min_on_bound = dpwm_now.min_on;
    min_off_bound = dpwm_now.min_off;
    dead_bound = dpwm_now.dead_time;
    for (int i = 0; i < BOUND_LAG; i++) begin
      if (dpwm_seen[i].min_on < min_on_bound) min_on_bound = dpwm_seen[i].min_on;
      if (dpwm_seen[i].min_off < min_off_bound) min_off_bound = dpwm_seen[i].min_off;
      if (dpwm_seen[i].dead_time < dead_bound) dead_bound = dpwm_seen[i].dead_time;
    end
  end

  // Edges since reset release, saturating
  logic [1:0] edges_since_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edges_since_reset <= '0;
    end else if (edges_since_reset != 2'd3) begin
      edges_since_reset <= edges_since_reset + 2'd1;
    end
  end

  logic in_reset;
  assign in_reset = !rst_n || edges_since_reset < 2'd2;

  // Write data in the strobed byte lanes
  logic [31:0] pwdata_strobed;

  for (genvar b = 0; b < 4; b++) begin : g_strobed
    assign pwdata_strobed[8*b+:8] = pstrb[b] ? pwdata[8*b+:8] : 8'h00;
  end

  // Takeover strobe one cycle ahead of the drive
  if (INTERNALS) begin : g_takeover
    a_takeover_then_drive :
    assert property (@(posedge clk) disable iff (!rst_n) xs_takeover |=> $rose(drive_oe))
    else $error("drive_oe did not rise in the cycle after the takeover strobe");

    a_drive_after_takeover :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(drive_oe) |-> $past(xs_takeover))
    else $error("drive_oe rose without the takeover strobe a cycle before");
  end

  // Reset state of the outputs
  a_reset_outputs :
  assert property (@(posedge clk) in_reset |->
    stage_pwm_en == '0 && stage_bias_en == '0 && stage_pwm == '0 && !drive_oe && !drive_claim &&
    xs_tx && !pgood && !irq && !pready)
  else $error("output not at its reset value during reset");

  // Last cycle of the drive enable and the bus
  logic drive_oe_q;
  logic setup_q;
  logic waiting_q;
  logic completed_q;
  logic pwrite_q;
  logic [APB_ADDR_W-1:0] paddr_q;
  logic [31:0] pwdata_q;
  logic [3:0] pstrb_q;
  logic [2:0] pprot_q;

  // These rules are clocked assertions on registered history rather than properties with
  // $past or $stable, which not every simulator we run evaluates alike.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drive_oe_q <= 1'b0;
      setup_q <= 1'b0;
      waiting_q <= 1'b0;
      completed_q <= 1'b0;
      pwrite_q <= 1'b0;
      paddr_q <= '0;
      pwdata_q <= '0;
      pstrb_q <= '0;
      pprot_q <= '0;
    end else begin
      drive_oe_q <= drive_oe;
      setup_q <= psel && !penable;
      waiting_q <= psel && penable && !pready;
      completed_q <= psel && penable && pready;
      pwrite_q <= pwrite;
      paddr_q <= paddr;
      pwdata_q <= pwdata;
      pstrb_q <= pstrb;
      pprot_q <= pprot;

      // Drive ownership
      a_no_drive_without_oe :
      assert (!(!drive_oe && !drive_oe_q && stage_pwm_en != '0))
      else $error("stage_pwm_en high while drive_oe low");

      a_drive_starts_released :
      assert (!(drive_oe && !drive_oe_q && stage_pwm_en != '0))
      else $error("drive_oe rose with a stage already enabled");

      // APB4 protocol
      a_apb_access_follows_setup :
      assert (!(setup_q && !(psel && penable)))
      else $error("APB setup phase not followed by access phase");

      a_apb_enable_needs_select :
      assert (!(penable && !psel))
      else $error("PENABLE without PSEL");

      a_apb_stable_while_waiting :
      assert (!(waiting_q && !(psel && penable && paddr == paddr_q && pwrite == pwrite_q &&
                                pwdata == pwdata_q && pstrb == pstrb_q && pprot == pprot_q)))
      else $error("APB request changed during wait states");

      a_apb_enable_drops :
      assert (!(completed_q && penable))
      else $error("PENABLE held after the transfer completed");

      a_apb_read_strobes :
      assert (!(psel && !pwrite && pstrb != 4'h0))
      else $error("PSTRB active on a read");

      a_apb_request_known :
      assert (!(psel && $isunknown({penable, pwrite, paddr, pstrb})))
      else $error("APB request has unknown bits");

      a_apb_write_data_known :
      assert (!(psel && pwrite && $isunknown(pwdata_strobed)))
      else $error("APB write data has unknown bits in a strobed byte");

      a_apb_response_known :
      assert (!(psel && penable && pready && ($isunknown(
          pslverr
      ) || (!pwrite && $isunknown(
          prdata
      )))))
      else $error("APB response has unknown bits");

      a_apb_error_with_ready :
      assert (!(pslverr && !(psel && penable && pready)))
      else $error("PSLVERR outside the completing cycle");

      a_pready_known :
      assert (!$isunknown(pready))
      else $error("PREADY unknown");
    end
  end

  // Per-channel drive rules and pulse timing at the stage inputs
  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_ch
    logic high;
    logic low;
    logic tri_state;
    logic [RUN_W-1:0] ready_low_run;
    logic [RUN_W-1:0] high_run;
    logic [RUN_W-1:0] gap_run;
    logic [RUN_W-1:0] tri_run;
    logic had_pulse;
    logic last_driven_high;
    logic last_driven_valid;
    logic released;
    logic high_q;
    logic tri_q;
    logic high_ends;
    logic high_starts;
    logic cut_q;

    assign high = drive_oe && stage_pwm_en[ch] && stage_pwm[ch];
    assign low = drive_oe && stage_pwm_en[ch] && !stage_pwm[ch];
    assign tri_state = !(drive_oe && stage_pwm_en[ch]);
    assign released = !drive_oe || !stage_bias_en[ch];
    assign high_ends = !high && high_q;
    assign high_starts = high && !high_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ready_low_run <= '1;
        high_run <= '0;
        gap_run <= '0;
        tri_run <= '0;
        had_pulse <= 1'b0;
        last_driven_high <= 1'b0;
        last_driven_valid <= 1'b0;
        high_q <= 1'b0;
        tri_q <= 1'b1;
        cut_q <= 1'b0;
      end else begin
        high_q <= high;
        tri_q <= tri_state;
        cut_q <= bal_dpwm_neg_limit[ch] || prot_all_shutdown;
        ready_low_run <= stage_ready[ch] ? '0 : (&ready_low_run ? ready_low_run : ready_low_run + 1'b1);
        high_run <= high ? high_run + 1'b1 : '0;
        gap_run <= high ? '0 : (&gap_run ? gap_run : gap_run + 1'b1);
        tri_run <= tri_state ? (&tri_run ? tri_run : tri_run + 1'b1) : '0;
        if (high) had_pulse <= 1'b1;
        else if (released) had_pulse <= 1'b0;
        if (!tri_state) begin
          last_driven_high  <= high;
          last_driven_valid <= 1'b1;
        end else if (released) begin
          last_driven_valid <= 1'b0;
        end
      end
    end

    // The timing rules are checked in the clocked block, because a $past inside a multi-cycle
    // property is not evaluated alike by every simulator we run.
    logic [1:0] short_left;
    logic [5:0] short_bound;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        short_left <= '0;
        short_bound <= '0;
      end else begin
        a_enable_needs_bias :
        assert (!(stage_pwm_en[ch] && !stage_bias_en[ch]))
        else $error("channel %0d enabled without bias", ch);

        a_enable_needs_ready :
        assert (!(stage_pwm_en[ch] && ready_low_run >= READY_LATENCY))
        else $error("channel %0d enabled %0d cycles after ready fell", ch, ready_low_run);

        // A high pulse may be cut short only by losing bias or drive within two cycles of its
        // end, or by a negative limit or shutdown seen in the cycle before its end
        a_min_on :
        assert (!(short_left == 2'd1 && !released))
        else $error("channel %0d high pulse shorter than %0d counts", ch, short_bound);

        if (short_left != 2'd0) begin
          short_left <= released ? 2'd0 : short_left - 2'd1;
        end
        if (high_ends && !released && !cut_q && high_run < RUN_W'(min_on_bound)) begin
          short_left  <= 2'd2;
          short_bound <= min_on_bound;
        end

        a_min_off :
        assert (!(high_starts && had_pulse && gap_run < RUN_W'(min_off_bound)))
        else $error("channel %0d off-time %0d shorter than %0d counts", ch, gap_run, min_off_bound);

        // A dead time of 0 lets the stage switch straight between the two sides
        a_no_shoot_through :
        assert (!(dead_bound != 4'd0 && !tri_state && !tri_q && high != high_q))
        else $error("channel %0d switched between high and low side without dead time", ch);

        a_dead_time :
        assert (!(!tri_state && tri_q && last_driven_valid && last_driven_high != high &&
                  tri_run < RUN_W'(dead_bound)))
        else $error("channel %0d dead time %0d shorter than %0d counts", ch, tri_run, dead_bound);
      end
    end
  end

endmodule

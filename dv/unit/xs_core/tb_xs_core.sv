// Two cross-strap units on their own clocks, cross-connected through a channel
`timescale 1ns / 1ps
module tb_xs_core;
  import tk_pkg::*;
  import tb_xs_core_pkg::*;

  localparam realtime PERIOD0 = 12.5;
  localparam int unsigned NUM_CH = 8;

  tb_xs_core_if tif ();

  // Clocks: controller 1 is off by +ppm=N and starts +phase_ps=N later
  int ppm;
  int phase_ps;
  realtime period1;
  logic clk0 = 1'b0;
  logic clk1 = 1'b0;

  initial begin
    if (!$value$plusargs("ppm=%d", ppm)) ppm = 300;
    if (!$value$plusargs("phase_ps=%d", phase_ps)) phase_ps = 4100;
    period1 = PERIOD0 * (1.0 + ppm * 1.0e-6);
  end

  always #(PERIOD0 / 2.0) clk0 = ~clk0;

  initial begin
    #(phase_ps * 1ps);
    forever #(period1 / 2.0) clk1 = ~clk1;
  end

  assign tif.clk[0] = clk0;
  assign tif.clk[1] = clk1;

  // Shared drive line, a wired OR of the claims of the live controllers
  logic claim_pad[2];
  logic oe_pad[2];

  assign tif.line = !tif.line_stuck_low &&
      ((claim_pad[0] && !tif.dead[0]) || (claim_pad[1] && !tif.dead[1]));

  // Each controller reads the line at its own pad, where the other's claim
  // arrives +line_delay_ps=N later, both edges alike. +line_delay_1_ps=N
  // gives the claim of controller 1 a delay of its own.
  int line_delay_ps[2];
  logic claim_live[2];
  logic claim_far[2];
  logic line_pad[2];

  initial begin
    if (!$value$plusargs("line_delay_ps=%d", line_delay_ps[0])) line_delay_ps[0] = 0;
    if (!$value$plusargs("line_delay_1_ps=%d", line_delay_ps[1])) line_delay_ps[1] = line_delay_ps[0];
  end

  for (genvar i = 0; i < 2; i++) begin : g_line
    assign claim_live[i] = claim_pad[i] && !tif.dead[i];

    always @(claim_live[i]) claim_far[i] <= #(line_delay_ps[i] * 1ps) claim_live[i];

    assign line_pad[i] = !tif.line_stuck_low &&
        (claim_live[i] || (line_delay_ps[1-i] == 0 ? claim_live[1-i] : claim_far[1-i]));
  end

  tk_redund_pair_checker u_pair_checker (
      .clk_0(clk0),
      .clk_1(clk1),
      .live_0(!tif.dead[0]),
      .live_1(!tif.dead[1]),
      .role_0(g_ctrl[0].u_redund.u_own.own_all_role),
      .role_1(g_ctrl[1].u_redund.u_own.own_all_role),
      .drive_oe_0(oe_pad[0]),
      .drive_oe_1(oe_pad[1])
  );

  // Serial channel in each direction; a dropped frame leaves the line idle
  logic xs_tx[2];
  logic xs_rx[2];
  logic drop_active[2];

  for (genvar i = 0; i < 2; i++) begin : g_chan
    assign xs_rx[1-i] = tif.stuck_low[i] ? 1'b0 :
        (tif.cut[i] || drop_active[i] || tif.dead[i]) ? 1'b1 : (xs_tx[i] ^ tif.flip[i]);

    always @(posedge tif.clk[i]) begin
      if (tif.tx_take[i] && tif.drop_count[i] > 0 && tif.tx_type[i] == tif.drop_type[i]) begin
        drop_active[i] <= 1'b1;
        tif.drop_count[i] <= tif.drop_count[i] - 1;
      end else if (tif.tx_sent[i]) begin
        drop_active[i] <= 1'b0;
      end
    end

    initial drop_active[i] = 1'b0;
  end

  // Controllers with stubs for the units around them
  for (genvar i = 0; i < 2; i++) begin : g_ctrl
    logic clk;
    logic rst_n;
    logic sync_line;
    logic tick_us;
    logic [6:0] tick_div;
    logic [3:0] idle_div;
    count_t count;
    count_t high_left[NUM_CH];
    logic [NUM_CH-1:0] high;
    logic own_all_drive;
    xs_ctrl_t xs_all_ctrl;
    xs_mirror_t xs_all_mirror;
    xs_dpwm_ctrl_t xs_dpwm_ctrl;
    fault_event_t xs_prot_event;
    xs_status_t xs_cfg_status;
    host_cmd_t cmd;
    cfg_dpwm_t dpwm_cfg;
    seq_status_t seq_status;
    vloop_xs_state_t vloop_state;
    seq_xs_state_t seq_state;
    pm_xs_state_t pm_state;
    trim_t [MAX_CH-1:0] trims;
    logic drive_claim;
    logic drive_oe;

    assign clk   = tif.clk[i];
    assign rst_n = tif.rst_n[i];

    tk_sync_voted u_drive_line_sync (
        .clk(clk),
        .rst_n(rst_n),
        .async_in(line_pad[i]),
        .sync_out(sync_line)
    );

    // Microsecond tick, master counter and loop-idle cycles
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tick_div <= '0;
        idle_div <= '0;
        count <= '0;
      end else begin
        tick_div <= (tick_div == 7'd79) ? '0 : tick_div + 1'b1;
        idle_div <= idle_div + 1'b1;
        if (xs_dpwm_ctrl.align) begin
          count <= xs_dpwm_ctrl.count;
        end else begin
          count <= (count >= tif.period[i] - 8'd1) ? '0 : count + 8'd1;
        end
      end
    end

    assign tick_us = (tick_div == 7'd79);

    // Six interleaved channels with a fixed on-time, started only while we
    // drive and not stopped; a running pulse always ends
    for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_high
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          high_left[ch] <= '0;
        end else if (high_left[ch] != '0) begin
          high_left[ch] <= high_left[ch] - 8'd1;
        end else if (ch < 6 && own_all_drive && !xs_dpwm_ctrl.stop &&
                     16'(count) == (16'(tif.period[i]) * ch) / 6) begin
          high_left[ch] <= tif.on_time[i];
        end
      end
      assign high[ch] = (high_left[ch] != '0);
    end

    assign dpwm_cfg = '{
            period: tif.period[i],
            dead_time: tif.dead_time[i],
            min_on: 6'd4,
            min_off: tif.min_off[i],
            dither_en: 1'b0
        };

    always_comb begin
      cmd = '0;
      cmd.handover = tif.handover[i];
      cmd.clear_counters = tif.clear_counters[i];
      seq_status = '0;
      seq_status.state = tif.seq_state[i];
      vloop_state = '0;
      vloop_state.x0 = 24'(count) * 24'd3;
      seq_state = '0;
      seq_state.state = tif.seq_state[i];
      seq_state.ref_mv = 10'd800;
      pm_state = '0;
      pm_state.role = tif.role[i];
      pm_state.n_active = tif.n_active[i];
      pm_state.demand = tif.demand[i];
      pm_state.phase_fault = tif.phase_fault[i];
      for (int ch = 0; ch < MAX_CH; ch++) begin
        if (tif.role[i][ch] == ROLE_RETIRED) pm_state.phase_fault[ch] = 1'b1;
      end
      trims = '0;
    end

    tk_redund #(
        .NUM_CH(NUM_CH)
    ) u_redund (
        .clk(clk),
        .rst_n(rst_n),
        .ctrl_id(1'(i)),
        .xs_rx(xs_rx[i]),
        .xs_tx(xs_tx[i]),
        .drive_claim(drive_claim),
        .drive_oe(drive_oe),
        .sync_all_drive_line(sync_line),
        .cfg_xs_cfg(tif.cfg[i]),
        .cfg_xs_period(tif.period[i]),
        .cfg_xs_dpwm(dpwm_cfg),
        .cfg_xs_duty_min(12'd0),
        .cfg_xs_duty_max(12'd4000),
        .cfg_all_cmd(cmd),
        .tb_all_tick_us(tick_us),
        .seq_all_status(seq_status),
        .dpwm_all_period_tick(count == '0),
        .stage_xs_high(high),
        .vloop_cfg_idle(idle_div == '0 && !tif.idle_off[i]),
        .vloop_xs_state(vloop_state),
        .seq_xs_state(seq_state),
        .pm_xs_state(pm_state),
        .bal_xs_trim(trims),
        .prot_xs_retry(4'd0),
        .dpwm_xs_count(count),
        .scrub_xs_crc(tif.crc[i]),
        .scrub_xs_crc_valid(tif.crc_valid[i]),
        .own_all_drive(own_all_drive),
        .xs_all_ctrl(xs_all_ctrl),
        .xs_all_mirror(xs_all_mirror),
        .xs_dpwm_ctrl(xs_dpwm_ctrl),
        .xs_prot_event(xs_prot_event),
        .xs_cfg_status(xs_cfg_status)
    );

    assign claim_pad[i] = drive_claim;
    assign oe_pad[i] = drive_oe;
    assign tif.drive_claim[i] = drive_claim;
    assign tif.drive_oe[i] = drive_oe;
    assign tif.status[i] = xs_cfg_status;
    assign tif.count[i] = count;
    assign tif.stop[i] = xs_dpwm_ctrl.stop;
    assign tif.pending[i] = xs_dpwm_ctrl.pending;
    assign tif.align[i] = xs_dpwm_ctrl.align;
    assign tif.ctrl[i] = xs_all_ctrl;
    assign tif.event_out[i] = xs_prot_event;
    assign tif.tx_take[i] = u_redund.sched_tx_valid && u_redund.tx_sched_ready;
    assign tif.tx_type[i] = u_redund.sched_tx_frame.header.frame_type;
    assign tif.tx_byte0[i] = u_redund.sched_tx_frame.payload[0];
    assign tif.tx_start[i] = u_redund.tx_sched_start;
    assign tif.tx_sent[i] = u_redund.tx_sched_sent;
    assign tif.rx_valid[i] = u_redund.rx_valid;
    assign tif.rx_type[i] = u_redund.rx_frame.header.frame_type;
    assign tif.rx_role[i] = u_redund.rx_frame.header.role;
    assign tif.rx_byte0[i] = u_redund.rx_frame.payload[0];
    assign tif.tmr_err[i] = u_redund.tmr_err;
    assign tif.own_state[i] = u_redund.u_own.ctrl_q.state;
    assign tif.own_release[i] = u_redund.u_own.ctrl_q.periods_left;
    assign tif.own_aligned[i] = u_redund.u_own.ctrl_q.aligned;
    assign tif.mirror_valid[i] = xs_all_mirror.set_valid;
    assign tif.mirror[i] = xs_all_mirror;
    assign tif.high[i] = high;
  end

  xs_core_test test;

  // Upset injection into one copy of a voted register, as the top-level
  // upset tests do it: forced after a falling edge, released before the
  // rising edge, so the flipped copy stays until the voter repairs it
  logic [1023:0] flipped;

  `define TB_XS_UPSET(PATH) \
    begin \
      @(negedge tif.clk[who]); \
      flipped = 1024'(PATH) ^ (1024'(1) << (bit_index % $bits(PATH))); \
      force PATH = flipped[$bits(PATH)-1:0]; \
      #3ns; \
      release PATH; \
    end

  task automatic upset(input int who, input string path, input int unsigned bit_index);
    if (who == 0) begin
      case (path)
        "own": `TB_XS_UPSET(g_ctrl[0].u_redund.u_own.u_ctrl.copy1_q)
        "claim": `TB_XS_UPSET(g_ctrl[0].u_redund.u_own.u_claim.copy0_q)
        "oe": `TB_XS_UPSET(g_ctrl[0].u_redund.u_own.u_oe.copy2_q)
        "sched": `TB_XS_UPSET(g_ctrl[0].u_redund.u_sched.u_ctrl.copy0_q)
        "align": `TB_XS_UPSET(g_ctrl[0].u_redund.u_align.u_ctrl.copy2_q)
        "line": begin
          // One released sample after the voter, for one whole cycle
          @(negedge tif.clk[0]);
          force g_ctrl[0].sync_line = 1'b0;
          @(negedge tif.clk[0]);
          release g_ctrl[0].sync_line;
        end
        default: $fatal(1, "unknown upset path %s", path);
      endcase
    end else begin
      case (path)
        "own": `TB_XS_UPSET(g_ctrl[1].u_redund.u_own.u_ctrl.copy1_q)
        "claim": `TB_XS_UPSET(g_ctrl[1].u_redund.u_own.u_claim.copy0_q)
        "oe": `TB_XS_UPSET(g_ctrl[1].u_redund.u_own.u_oe.copy2_q)
        "sched": `TB_XS_UPSET(g_ctrl[1].u_redund.u_sched.u_ctrl.copy0_q)
        "align": `TB_XS_UPSET(g_ctrl[1].u_redund.u_align.u_ctrl.copy2_q)
        "line": begin
          @(negedge tif.clk[1]);
          force g_ctrl[1].sync_line = 1'b1;
          @(negedge tif.clk[1]);
          release g_ctrl[1].sync_line;
        end
        default: $fatal(1, "unknown upset path %s", path);
      endcase
    end
  endtask

  // Images of the standby with one field forced, for the tests of the
  // acknowledgement rules. They are built from a copy taken before the force,
  // never from the forced image itself.
  xs_mirror_t image_hold;
  xs_mirror_t invalid_mirror;
  xs_mirror_t stale_mirror;

  always_comb begin
    invalid_mirror = image_hold;
    invalid_mirror.set_valid = 1'b0;
    stale_mirror = image_hold;
    stale_mirror.set_valid = 1'b1;
    stale_mirror.set_id = g_ctrl[0].u_redund.u_own.ctrl_q.offer_set;
  end

  task automatic serve(input string kind);
    case (kind)
      "upset":   upset(test.upset_who, test.upset_path, test.upset_bit);
      "invalid": begin
        image_hold = g_ctrl[1].u_redund.xs_all_mirror;
        force g_ctrl[1].u_redund.xs_all_mirror = invalid_mirror;
      end
      "stale": begin
        image_hold = g_ctrl[1].u_redund.xs_all_mirror;
        force g_ctrl[1].u_redund.xs_all_mirror = stale_mirror;
      end
      "release": release g_ctrl[1].u_redund.xs_all_mirror;
      "armed_glitch": begin
        @(negedge tif.clk[1]);
        force g_ctrl[1].sync_line = 1'b0;
        @(negedge tif.clk[1]);
        release g_ctrl[1].sync_line;
      end
      default:   $fatal(1, "unknown request %s", kind);
    endcase
  endtask

  initial begin
    string name;
    int unsigned seed;
    if (!$value$plusargs("test=%s", name)) name = "powerup_same_edge";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    test = new(tif, name);
    if (!$value$plusargs("period=%d", test.period_cfg)) test.period_cfg = PERIOD;
    fork
      test.run();
      test.watch();
      forever begin
        @(test.request);
        serve(test.request_kind);
        ->test.request_done;
      end
    join_any
    test.finish();
  end

  // Cycle watchdog
  initial begin
    repeat (400_000) @(posedge clk0);
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule

// Proof harness of two ownership state machines on one drive line
//
// Both twins run on one clock. Each reads the wired-OR of the two claims
// through its own voted synchronizer, and a line edge may reach the first
// flop one cycle late, which stands in for the phase of the other clock.
// Frames travel in a one-frame link per direction that takes the sender's
// role and pending offer or accept when the frame starts, and delivers it
// any number of cycles later (at most FLIGHT_MAX when that is set) or loses
// it. A frame is delivered at its end, so
// a reset of its sender before then cuts it and it is lost. Resets,
// microsecond ticks and every other input of the state machines are free.
module tk_redund_own_formal
  import tk_pkg::*;
  import tk_xs_pkg::*;
#(
    // Cycles from one microsecond tick to the next, at least
    parameter int unsigned TICK_GAP = 2,
    // A synchronizer sample may resolve to the old line level
    parameter bit META = 1'b0,
    // Cover every state, the planned handover's included, which need the
    // owner's 656-cycle acknowledgement wait
    parameter bit COVER_HANDOVER = 1'b0,
    // Cover the drop, the stop limit and the disarm instead
    parameter bit COVER_DROP = 1'b0,
    // Cycles a frame may stay in flight before it is delivered or lost, or
    // no bound when zero
    parameter int unsigned FLIGHT_MAX = 0,
    // Shortest period the unit passes to the ownership machine
    parameter int unsigned PERIOD_MIN = 96,
    // Longest delay of the shared line in cycles, chosen per twin at the start
    parameter int unsigned LINE_DELAY = 0
) (
    input logic clk,
    input logic [1:0] rst_n,
    input logic [1:0] tick_us,
    input logic [1:0] line_late,
    input logic [1:0][3:0] line_lag,
    input logic [1:0][3:0] line_rise,

    // Link per direction, indexed by the receiver
    input logic [1:0] link_send,
    input logic [1:0] link_deliver,
    input logic [1:0] link_drop,
    input logic [1:0] link_pick,
    input logic [1:0][3:0][7:0] link_payload,

    // Everything else a twin sees, free in every cycle
    input logic [1:0] handover,
    input logic [1:0] seq_regulate,
    input count_t [1:0] period,
    input logic [1:0] dpwm_tick,
    input logic [1:0][3:0] dead,
    input logic [1:0][5:0] min_on,
    input logic [1:0][5:0] min_off,
    input duty_t [1:0] duty_min,
    input duty_t [1:0] duty_max,
    input logic [1:0][15:0] scrub_crc,
    input logic [1:0] cfg_mismatch,
    input logic [1:0][MAX_CH-1:0] stage_high,
    input logic [1:0] align_pulse,
    input logic [1:0][3:0] align_periods,
    input count_t [1:0] align_count,
    input logic [1:0] mirror_set_valid,
    input logic [1:0][3:0] mirror_set_id,
    input logic [1:0] mirror_set_done,
    input logic [1:0] mirror_same,
    input logic [1:0] sched_part0,
    input logic [1:0] sched_set_end,
    input logic [1:0] sched_offer_start,
    input logic [1:0] sched_offer_end,
    input logic [1:0][3:0] sched_status_set,
    input logic [1:0] sched_status_valid
);

  localparam cfg_redund_t XS_CFG = '{
      holdoff_us: 8'd1,
      hb_timeout_us: 8'd2,
      offer_timeout_us: 8'd2,
      release_periods: 8'd8
  };

  logic started_q = 1'b0;
  logic line;
  logic line_q = 1'b0;
  logic [1:0] line_in;
  logic [1:0] line_sync;
  logic [1:0] drive_claim;
  logic [1:0] drive_oe;
  logic [1:0] takeover;
  logic [1:0][3:0] role;
  logic [1:0] owning;
  logic [1:0] offer_due;
  logic [1:0][3:0] offer_set;
  logic [1:0][7:0] span;
  logic [1:0] accept;
  logic [1:0][3:0] accept_set;
  logic [1:0][3:0] own_state;
  logic [1:0] dropped;
  logic [1:0] stop_limit;
  logic [1:0] armed_claim;
  logic [1:0] disarm;
  logic [1:0] ack_free;
  logic [1:0] armed_free;

  // Every trace starts with both twins in reset
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    line_q <= line;
  end

  always_comb begin
    if (!started_q) begin
      a_start_reset : assume (rst_n == 2'b00);
    end
  end

  // Open-drain line, asserted while either twin claims
  assign line = |drive_claim;

  // Each twin's pad sees the other's claim line_lag cycles late, and a
  // release of the line line_rise cycles later still, its own included. The
  // four are chosen freely at the start and fixed for a trace, and a lag plus
  // the rise at the same pad stays within LINE_DELAY.
  localparam int unsigned HIST = LINE_DELAY + 2;

  logic [1:0][3:0] lag_q = '0;
  logic [1:0][3:0] rise_q = '0;
  logic [1:0][HIST-1:0] claim_hist_q = '0;
  logic [1:0][HIST-1:0] pad_hist_q = '0;
  logic [1:0] claim_far;
  logic [1:0] pad_raw;
  logic [1:0] pad;
  logic [1:0] pad_q = '0;

  always_ff @(posedge clk) begin
    if (!started_q) begin
      lag_q  <= line_lag;
      rise_q <= line_rise;
    end
    for (int twin = 0; twin < 2; twin++) begin
      claim_hist_q[twin] <= {claim_hist_q[twin][HIST-2:0], drive_claim[twin]};
      pad_hist_q[twin] <= {pad_hist_q[twin][HIST-2:0], pad_raw[twin]};
    end
    pad_q <= pad;
  end

  always_comb begin
    a_lag_range_0 : assume (5'(line_lag[0]) + 5'(line_rise[0]) <= 5'(LINE_DELAY));
    a_lag_range_1 : assume (5'(line_lag[1]) + 5'(line_rise[1]) <= 5'(LINE_DELAY));
    if (started_q) begin
      a_lag_fixed : assume (line_lag == lag_q && line_rise == rise_q);
    end
  end

  for (genvar twin = 0; twin < 2; twin++) begin : g_pad
    always_comb begin
      claim_far[twin] = drive_claim[1-twin];
      for (int k = 1; k <= LINE_DELAY; k++) begin
        if (4'(k) == line_lag[twin]) claim_far[twin] = claim_hist_q[1-twin][k-1];
      end
      pad_raw[twin] = drive_claim[twin] | claim_far[twin];
      pad[twin] = pad_raw[twin];
      for (int k = 1; k <= LINE_DELAY; k++) begin
        if (4'(k) <= line_rise[twin]) pad[twin] = pad[twin] | pad_hist_q[twin][k-1];
      end
    end
  end

  for (genvar twin = 0; twin < 2; twin++) begin : g_twin
    localparam int unsigned PEER = 1 - twin;

    logic [7:0] tick_gap_q = '0;
    logic flight_q = 1'b0;
    logic [7:0] flight_age_q = '0;
    logic [3:0] flight_type_q = '0;
    logic [3:0] flight_role_q = '0;
    logic [3:0][7:0] flight_payload_q = '0;
    logic [3:0] send_type;
    logic [3:0][7:0] send_payload;
    logic rx_valid;
    logic [3:0] rx_len;
    logic run_q = 1'b0;
    logic takeover_q = 1'b0;
    logic drive_oe_q = 1'b0;

    // Ticks at least TICK_GAP cycles apart
    always_ff @(posedge clk) begin
      if (tick_us[twin]) begin
        tick_gap_q <= '0;
      end else if (tick_gap_q != 8'hff) begin
        tick_gap_q <= tick_gap_q + 8'd1;
      end
    end

    always_comb begin
      if (tick_us[twin]) begin
        a_tick_gap : assume (tick_gap_q >= 8'(TICK_GAP - 1));
      end
    end

    // Period as clamped by the unit
    always_comb begin
      a_period_min : assume (period[twin] >= 8'(PERIOD_MIN));
    end

    // A line edge seen at once or one cycle late
    if (LINE_DELAY == 0) begin : g_no_delay
      assign line_in[twin] = (META && line_late[twin]) ? line_q : line;
    end else begin : g_delay
      assign line_in[twin] = (META && line_late[twin]) ? pad_q[twin] : pad[twin];
    end

    tk_sync_voted #(
        .RESET(1'b0)
    ) u_line_sync (
        .clk(clk),
        .rst_n(rst_n[twin]),
        .async_in(line_in[twin]),
        .sync_out(line_sync[twin])
    );

    // Frame the peer starts now, from its state in this cycle
    always_comb begin
      send_payload = link_payload[twin];
      if (offer_due[PEER] && (link_pick[twin] || !accept[PEER])) begin
        send_type = XS_TYPE_OFFER;
        send_payload[0] = {4'd0, offer_set[PEER]};
        send_payload[3] = span[PEER];
      end else if (accept[PEER]) begin
        send_type = XS_TYPE_ACCEPT;
        send_payload[0] = {4'd0, accept_set[PEER]};
      end else if (owning[PEER]) begin
        send_type = XS_TYPE_MIRROR;
      end else begin
        send_type = XS_TYPE_STATUS;
      end
    end

    always_ff @(posedge clk) begin
      if (!flight_q && link_send[twin] && rst_n[PEER]) begin
        flight_q <= 1'b1;
        flight_age_q <= '0;
        flight_type_q <= send_type;
        flight_role_q <= role[PEER];
        flight_payload_q <= send_payload;
      end else if (flight_q && (link_deliver[twin] || link_drop[twin] || !rst_n[PEER])) begin
        flight_q <= 1'b0;
      end else if (flight_q) begin
        flight_age_q <= flight_age_q + 8'd1;
      end
    end

    always_comb begin
      if (FLIGHT_MAX != 0 && flight_q && flight_age_q >= 8'(FLIGHT_MAX - 1)) begin
        a_flight_bound : assume (link_deliver[twin] || link_drop[twin]);
      end
    end

    assign rx_valid = flight_q && link_deliver[twin] && !link_drop[twin] && rst_n[PEER];

    always_comb begin
      unique case (flight_type_q)
        XS_TYPE_STATUS: rx_len = 4'd3;
        XS_TYPE_OFFER: rx_len = 4'd5;
        XS_TYPE_ACCEPT: rx_len = 4'd1;
        default: rx_len = 4'd8;
      endcase
    end

    tk_redund_own u_own (
        .clk(clk),
        .rst_n(rst_n[twin]),
        .ctrl_id(1'(twin)),
        .cfg_xs_cfg(XS_CFG),
        .cfg_xs_handover(handover[twin]),
        .tb_all_tick_us(tick_us[twin]),
        .sync_own_line(line_sync[twin]),
        .seq_own_regulate(seq_regulate[twin]),
        .own_period(period[twin]),
        .dpwm_own_tick(dpwm_tick[twin]),
        .own_dead(dead[twin]),
        .own_min_on(min_on[twin]),
        .own_min_off(min_off[twin]),
        .own_duty_min(duty_min[twin]),
        .own_duty_max(duty_max[twin]),
        .scrub_own_crc(scrub_crc[twin]),
        .own_cfg_mismatch(cfg_mismatch[twin]),
        .stage_own_high(stage_high[twin]),
        .rx_own_valid(rx_valid),
        .rx_own_type(flight_type_q),
        .rx_own_role(flight_role_q),
        .rx_own_len(rx_len),
        .rx_own_payload(flight_payload_q),
        .align_own_pulse(align_pulse[twin]),
        .align_own_periods(align_periods[twin]),
        .align_own_count(align_count[twin]),
        .mirror_own_set_valid(mirror_set_valid[twin]),
        .mirror_own_set_id(mirror_set_id[twin]),
        .mirror_own_set_done(mirror_set_done[twin]),
        .mirror_own_same(mirror_same[twin]),
        .sched_own_part0(sched_part0[twin]),
        .sched_own_set_end(sched_set_end[twin]),
        .sched_own_offer_start(sched_offer_start[twin]),
        .sched_own_offer_end(sched_offer_end[twin]),
        .sched_own_status_set(sched_status_set[twin]),
        .sched_own_status_valid(sched_status_valid[twin]),
        .drive_claim(drive_claim[twin]),
        .drive_oe(drive_oe[twin]),
        .own_drive_next(),
        .own_all_role(role[twin]),
        .own_mirror_send(),
        .own_mirror_keep(),
        .own_sched_offer_due(offer_due[twin]),
        .own_sched_offer_set(offer_set[twin]),
        .own_sched_offer_span(span[twin]),
        .own_sched_accept(accept[twin]),
        .own_sched_accept_set(accept_set[twin]),
        .own_align_req(),
        .own_align_bytes(),
        .own_align_period(),
        .own_dpwm_stop(),
        .own_dpwm_pending(),
        .own_all_takeover(takeover[twin]),
        .own_redund_takeover(),
        .own_redund_planned(),
        .own_redund_result(),
        .own_redund_peer_alive(),
        .own_redund_peer_role(),
        .own_event_owner(),
        .own_event_owner_value(),
        .own_event_link(),
        .own_tmr_err()
    );

    assign owning[twin] = (role[twin] == XS_ROLE_OWNER) || (role[twin] == XS_ROLE_HANDING_OVER);

    // Takeover strobe exactly one cycle ahead of every drive_oe rise
    always_ff @(posedge clk) begin
      run_q <= rst_n[twin];
      takeover_q <= takeover[twin];
      drive_oe_q <= drive_oe[twin];
    end

    always_comb begin
      if (started_q && run_q && rst_n[twin]) begin
        a_strobe_then_drive : assert (!takeover_q || (drive_oe[twin] && !drive_oe_q));
        a_drive_after_strobe : assert (!(drive_oe[twin] && !drive_oe_q) || takeover_q);
      end
    end

    // State of the ownership machine, for the covers
    assign own_state[twin] = u_own.ctrl_q.state;
    assign dropped[twin] = own_state[twin] == 4'd1 && u_own.ctrl_q.reclaim;
    assign stop_limit[twin] = own_state[twin] == 4'd13 && u_own.ctrl_q.step == u_own.drop_limit - 9'd1;
    assign armed_claim[twin] = own_state[twin] == 4'd7 && u_own.ctrl_q.planned;
    assign disarm[twin] = own_state[twin] == 4'd2 && u_own.ctrl_q.passed &&
        u_own.ctrl_q.step == u_own.drop_limit + 9'd12;

    // Ages that a trace shorter than the wait cannot count to, so they show
    // that the long set frees the right bits
    assign ack_free[twin] = u_own.ctrl_q.ack_age >= 10'd656;
    assign armed_free[twin] = u_own.ctrl_q.armed_age >= 10'd800;
  end

  // At most one owner, at most one driver
  always_comb begin
    a_one_owner : assert (!(owning[0] && owning[1]));
    a_one_driver : assert (!(drive_oe[0] && drive_oe[1]));
  end

  // Every state of the ownership machine, in either twin
  function automatic logic either_in(input logic [1:0][3:0] state, input logic [3:0] value);
    return state[0] == value || state[1] == value;
  endfunction

  if (!COVER_HANDOVER && !COVER_DROP) begin : g_claim
    always_comb begin
      c_listen : cover (started_q && rst_n == 2'b11 && either_in(own_state, 4'd0));
      c_standby : cover (either_in(own_state, 4'd1));
      c_pulse : cover (either_in(own_state, 4'd3));
      c_drain : cover (either_in(own_state, 4'd4));
      c_window : cover (either_in(own_state, 4'd5));
      c_confirm : cover (either_in(own_state, 4'd6));
      c_owner_state : cover (either_in(own_state, 4'd7));
      c_check : cover (either_in(own_state, 4'd8));
      c_send_set : cover (either_in(own_state, 4'd9));
      c_wait_ack : cover (either_in(own_state, 4'd10));
      c_owner : cover (drive_oe[0] || drive_oe[1]);
      c_takeover : cover (takeover != 2'b00);
    end
  end

  if (COVER_HANDOVER) begin : g_handover
    always_comb begin
      c_ack_free : cover (ack_free != 2'b00);
      c_armed_free : cover (armed_free != 2'b00);
      c_listen : cover (started_q && rst_n == 2'b11 && either_in(own_state, 4'd0));
      c_standby : cover (either_in(own_state, 4'd1));
      c_armed : cover (either_in(own_state, 4'd2));
      c_pulse : cover (either_in(own_state, 4'd3));
      c_drain : cover (either_in(own_state, 4'd4));
      c_window : cover (either_in(own_state, 4'd5));
      c_confirm : cover (either_in(own_state, 4'd6));
      c_owner_state : cover (either_in(own_state, 4'd7));
      c_check : cover (either_in(own_state, 4'd8));
      c_send_set : cover (either_in(own_state, 4'd9));
      c_wait_ack : cover (either_in(own_state, 4'd10));
      c_offer : cover (either_in(own_state, 4'd11));
      c_handing : cover (either_in(own_state, 4'd12));
      c_stop : cover (either_in(own_state, 4'd13));
      c_armed_claim : cover (armed_claim != 2'b00);
    end
  end

  if (COVER_DROP) begin : g_drop
    always_comb begin
      c_stop_limit : cover (stop_limit != 2'b00);
      c_dropped : cover (dropped != 2'b00);
      c_disarm : cover (disarm != 2'b00);
    end
  end

endmodule

// Drive ownership state machine of the cross-strap unit
//
// A standby claims the shared line by the timeout rules and an arbitration
// pulse, an armed standby claims as soon as the line reads released twice,
// and the owner runs the planned handover steps up to its drop. The owner
// sends the stop span of its timing fields in the OFFER, and both sides time
// the drop limit, the standby's disarm and the reclaim from it. Every timer
// that decides a transition sits with the state in one voted register, and
// drive_claim and drive_oe are voted registers of their own, so the pads
// carry voter outputs. The takeover strobe is the confirm step's own decision
// to become owner, one cycle ahead of drive_oe. own_drive_next is the value
// drive_oe takes at the next edge, for the DPWM's pin flops.
module tk_redund_own
  import tk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ctrl_id,
    input cfg_redund_t cfg_xs_cfg,
    input logic cfg_xs_handover,
    input logic tb_all_tick_us,
    input logic sync_own_line,
    input logic seq_own_regulate,
    input count_t own_period,
    input logic [3:0] own_dead,
    input logic [5:0] own_min_on,
    input logic [5:0] own_min_off,
    input duty_t own_duty_min,
    input duty_t own_duty_max,
    input logic dpwm_own_tick,
    input logic [15:0] scrub_own_crc,
    input logic own_cfg_mismatch,
    input logic [MAX_CH-1:0] stage_own_high,

    // Received frame
    input logic rx_own_valid,
    input logic [3:0] rx_own_type,
    input logic [3:0] rx_own_role,
    input logic [3:0] rx_own_len,
    input logic [3:0][7:0] rx_own_payload,

    // Mirror and schedule
    input logic align_own_pulse,
    input logic [3:0] align_own_periods,
    input count_t align_own_count,
    input logic mirror_own_set_valid,
    input logic [3:0] mirror_own_set_id,
    input logic mirror_own_set_done,
    input logic mirror_own_same,
    input logic sched_own_part0,
    input logic sched_own_set_end,
    input logic sched_own_offer_start,
    input logic sched_own_offer_end,
    input logic [3:0] sched_own_status_set,
    input logic sched_own_status_valid,

    output logic drive_claim,
    output logic drive_oe,
    output logic own_drive_next,
    output logic [3:0] own_all_role,
    output logic own_mirror_send,
    output logic own_mirror_keep,
    output logic own_sched_offer_due,
    output logic [3:0] own_sched_offer_set,
    output logic [7:0] own_sched_offer_span,
    output logic own_sched_accept,
    output logic [3:0] own_sched_accept_set,
    output logic own_align_req,
    output logic [3:0] own_align_bytes,
    output count_t own_align_period,
    output logic own_dpwm_stop,
    output logic own_dpwm_pending,
    output logic own_all_takeover,
    output logic own_redund_takeover,
    output logic own_redund_planned,
    output logic [2:0] own_redund_result,
    output logic own_redund_peer_alive,
    output logic [3:0] own_redund_peer_role,
    output logic own_event_owner,
    output logic [2:0] own_event_owner_value,
    output logic own_event_link,
    output logic own_tmr_err
);

  import tk_xs_pkg::XS_TYPE_STATUS;
  import tk_xs_pkg::XS_TYPE_OFFER;
  import tk_xs_pkg::XS_TYPE_ACCEPT;
  import tk_xs_pkg::XS_ROLE_LISTEN;
  import tk_xs_pkg::XS_ROLE_STANDBY;
  import tk_xs_pkg::XS_ROLE_ARMED;
  import tk_xs_pkg::XS_ROLE_CLAIMING;
  import tk_xs_pkg::XS_ROLE_OWNER;
  import tk_xs_pkg::XS_ROLE_HANDING_OVER;

  // Claim steps in cycles. The drain and ID 0's pulse cover a shared line
  // that delays its edges by up to 8 cycles, our own release included.
  localparam logic [8:0] PULSE_ID0 = 9'd20;
  localparam logic [8:0] PULSE_ID1 = 9'd4;
  localparam logic [8:0] DRAIN_CYCLES = 9'd11;
  localparam logic [8:0] WINDOW_CYCLES = 9'd2;
  localparam logic [8:0] CONFIRM_CYCLES = 9'd8;

  // Acknowledgement no earlier than 656 cycles after the set ended, so the
  // STATUS frame was started after the standby adopted the set.
  localparam logic [9:0] ACK_AGE_MIN = 10'd656;
  localparam logic [9:0] ARMED_AGE_MAX = 10'd800;

  // A pulse that started in the release instant reaches the pins up to the
  // longest dead time (15) plus 2 cycles later, so STOP waits that long
  // before it trusts an all-low stage_own_high.
  localparam logic [8:0] STOP_SETTLE_CYCLES = 9'd18;

  // Drop limit L in cycles from the release instant, from the stop span.
  // The standby sees the drop up to 8 cycles late on the line, decides to
  // claim by cycle L + 16 and disarms in L + 21, and the old owner's reclaim
  // wait of L + 77 keeps 76 cycles clear of that.
  localparam logic [8:0] LIMIT_MIN = 9'd19;
  localparam logic [8:0] LIMIT_MARGIN = 9'd4;
  localparam logic [8:0] DISARM_EXTRA = 9'd21;
  localparam logic [8:0] RECLAIM_EXTRA = 9'd77;
  localparam logic [3:0] OFFER_BYTES = 4'd10;
  localparam logic [3:0] FRAME_OVERHEAD = 4'd5;

  // Results of XS_STATUS.handover_result
  localparam logic [2:0] RESULT_RELEASED = 3'd1;
  localparam logic [2:0] RESULT_ARMED_CLAIM = 3'd2;
  localparam logic [2:0] RESULT_REFUSED = 3'd3;
  localparam logic [2:0] RESULT_NO_ACCEPT = 3'd4;
  localparam logic [2:0] RESULT_CANCELLED = 3'd5;
  localparam logic [2:0] RESULT_UNPLANNED = 3'd6;

  // Values of the OWNER event
  localparam logic [2:0] EVENT_CLAIMED = 3'd1;
  localparam logic [2:0] EVENT_ARMED_CLAIM = 3'd2;
  localparam logic [2:0] EVENT_RELEASED = 3'd3;
  localparam logic [2:0] EVENT_CANCELLED = 3'd4;
  localparam logic [2:0] EVENT_REFUSED = 3'd5;

  typedef enum logic [3:0] {
    OWN_LISTEN = 4'd0,
    OWN_STANDBY = 4'd1,
    OWN_ARMED = 4'd2,
    OWN_PULSE = 4'd3,
    OWN_DRAIN = 4'd4,
    OWN_WINDOW = 4'd5,
    OWN_CONFIRM = 4'd6,
    OWN_OWNER = 4'd7,
    OWN_CHECK = 4'd8,
    OWN_SEND_SET = 4'd9,
    OWN_WAIT_ACK = 4'd10,
    OWN_OFFER = 4'd11,
    OWN_HANDING = 4'd12,
    OWN_STOP = 4'd13
  } own_state_e;

  // Fields whose commit cancels a handover
  typedef struct packed {
    count_t period;
    logic [3:0] dead;
    logic [5:0] min_on;
    logic [5:0] min_off;
    duty_t duty_min;
    duty_t duty_max;
  } timing_t;

  typedef struct packed {
    own_state_e state;
    logic [8:0] step;
    logic [7:0] heartbeat;
    logic [7:0] holdoff;
    logic [8:0] listen;
    logic [7:0] peer;
    logic [7:0] peer_status;
    logic [7:0] wait_us;
    logic [9:0] ack_age;
    logic [9:0] armed_age;
    logic [7:0] periods_left;
    logic [7:0] offer_periods;
    count_t release_count;
    count_t count_prev;
    logic aligned;
    logic passed;
    logic [3:0] offer_set;
    logic fresh;
    logic set_sent;
    logic offer_ended;
    logic accepted;
    logic reclaim;
    logic planned;
    logic withdrawn;
    logic line_prev;
    timing_t timing;
    logic [7:0] span;
    count_t offer_period;
    logic [15:0] offer_crc;
    logic [2:0] result;
    logic peer_alive;
    logic [3:0] peer_role;
  } own_ctrl_t;

  localparam own_ctrl_t CTRL_RESET = '{state: OWN_LISTEN, line_prev: 1'b1, default: '0};

  own_ctrl_t ctrl_q;
  own_ctrl_t ctrl_d;
  logic ctrl_err;

  tk_tmr_reg #(
      .W($bits(own_ctrl_t)),
      .RESET(CTRL_RESET)
  ) u_ctrl (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(ctrl_d),
      .q(ctrl_q),
      .err(ctrl_err)
  );

  // Rule products, registered ahead of the decisions that read them
  logic [15:0] rule_product_q;
  logic [15:0] rule_limit_q;
  logic [ 9:0] rule_us;

  assign rule_us = 10'(cfg_xs_cfg.hb_timeout_us) + 10'(cfg_xs_cfg.offer_timeout_us) + 10'd9;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rule_product_q <= '0;
      rule_limit_q   <= '0;
    end else begin
      rule_product_q <= 16'(cfg_xs_cfg.release_periods) * 16'(own_period);
      rule_limit_q   <= {rule_us, 6'd0} + {2'd0, rule_us, 4'd0};
    end
  end

  // Stop span of the live fields, the longest on-time plus the dead time
  timing_t timing_now;
  logic [5:0] min_off_eff;
  logic signed [9:0] on_max;
  logic [7:0] span_now;
  logic [8:0] span_limit;
  logic [8:0] drop_limit;
  logic timing_changed;

  assign timing_now = '{
          period: own_period,
          dead: own_dead,
          min_on: own_min_on,
          min_off: own_min_off,
          duty_min: own_duty_min,
          duty_max: own_duty_max
      };
  assign min_off_eff = (own_min_off < 6'(own_dead)) ? 6'(own_dead) : own_min_off;
  assign on_max = signed'({2'b00, own_period}) - signed'({5'd0, own_dead, 1'b0}) -
      signed'({4'd0, min_off_eff}) - 10'sd2;
  assign span_now = (on_max < 0) ? 8'(own_dead) : 8'(on_max) + 8'(own_dead);
  assign span_limit = 9'(ctrl_q.span) + LIMIT_MARGIN;
  assign drop_limit = (span_limit < LIMIT_MIN) ? LIMIT_MIN : span_limit;
  assign timing_changed = (timing_now != ctrl_q.timing);

  // Frame classes
  logic rx_heartbeat;
  logic rx_status_standby;
  logic rx_status_armed;
  logic rx_offer;
  logic rx_accept;
  logic rx_handing;
  logic rx_status_other;

  assign rx_heartbeat = rx_own_valid && (rx_own_role == XS_ROLE_OWNER);
  assign rx_status_standby = rx_own_valid && (rx_own_type == XS_TYPE_STATUS) &&
      (rx_own_role == XS_ROLE_STANDBY);
  assign rx_status_armed = rx_own_valid && (rx_own_type == XS_TYPE_STATUS) &&
      (rx_own_role == XS_ROLE_ARMED) && rx_own_payload[0][4];
  assign rx_offer = rx_heartbeat && (rx_own_type == XS_TYPE_OFFER);
  assign rx_accept = rx_own_valid && (rx_own_type == XS_TYPE_ACCEPT) &&
      (rx_own_payload[0][3:0] == ctrl_q.offer_set);
  assign rx_handing = rx_own_valid && (rx_own_role == XS_ROLE_HANDING_OVER);
  assign rx_status_other = rx_own_valid && (rx_own_type == XS_TYPE_STATUS) &&
      (rx_own_role != XS_ROLE_ARMED);

  // Timeout rules
  logic heartbeat_out;
  logic holdoff_out;
  logic listen_out;
  logic peer_lost;
  logic line_released_twice;
  logic offer_ok;
  logic ack_ok;
  logic handover_ok;
  logic release_ok;
  logic same_config;
  logic [8:0] pulse_cycles;
  count_t release_next;
  logic wrap_forward;
  logic wrap_backward;
  logic [7:0] first_periods;

  assign heartbeat_out = (ctrl_q.heartbeat >= cfg_xs_cfg.hb_timeout_us);
  assign holdoff_out = (ctrl_q.holdoff >= cfg_xs_cfg.holdoff_us);
  assign listen_out = (ctrl_q.listen >= 9'(cfg_xs_cfg.hb_timeout_us) + 9'(cfg_xs_cfg.holdoff_us));
  assign peer_lost = ctrl_q.peer_alive && (ctrl_q.peer >= cfg_xs_cfg.hb_timeout_us);
  assign line_released_twice = !sync_own_line && !ctrl_q.line_prev;
  assign pulse_cycles = ctrl_id ? PULSE_ID1 : PULSE_ID0;

  // Handover conditions
  assign offer_ok = rx_offer && (rx_own_payload[0][3:0] == sched_own_status_set) &&
      sched_own_status_valid && mirror_own_set_valid && (rx_own_payload[1] == own_period) &&
      !own_cfg_mismatch;
  assign ack_ok = rx_status_standby && rx_own_payload[0][4] &&
      (rx_own_payload[0][3:0] == ctrl_q.offer_set) && (ctrl_q.ack_age >= ACK_AGE_MIN);
  assign handover_ok = seq_own_regulate && (ctrl_q.peer_status < cfg_xs_cfg.hb_timeout_us) &&
      !own_cfg_mismatch && (rule_product_q >= rule_limit_q);
  assign same_config = (own_period == ctrl_q.offer_period) && (scrub_own_crc == ctrl_q.offer_crc);
  assign release_ok = ctrl_q.accepted && (ctrl_q.armed_age < ARMED_AGE_MAX) && same_config &&
      mirror_own_same;

  // Period starts of the armed standby, counted on its release count, which
  // runs at the period of the ACCEPT and follows every alignment as the
  // master counter does, so a period committed while armed moves neither. A
  // period start is seen in the cycle in which the count shows it, as on the
  // master count. A re-alignment moves the count by a cycle or two, so only
  // a jump of more than half a period across the end is a period start,
  // forward or undone.
  always_comb begin
    if (align_own_pulse) begin
      release_next = (align_own_count >= ctrl_q.offer_period) ? '0 : align_own_count;
    end else if (ctrl_q.release_count >= ctrl_q.offer_period - 1'b1) begin
      release_next = '0;
    end else begin
      release_next = ctrl_q.release_count + 1'b1;
    end
  end

  assign wrap_forward = (ctrl_q.release_count < ctrl_q.count_prev) &&
      (ctrl_q.count_prev - ctrl_q.release_count > (ctrl_q.offer_period >> 1));
  assign wrap_backward = (ctrl_q.release_count > ctrl_q.count_prev) &&
      (ctrl_q.release_count - ctrl_q.count_prev > (ctrl_q.offer_period >> 1));
  assign first_periods = ctrl_q.offer_periods - 8'(align_own_periods) - 8'(align_own_count == '0);

  // Owner event, one per transition
  logic event_owner;
  logic [2:0] event_value;
  logic takeover;
  logic accept;

  always_comb begin
    ctrl_d = ctrl_q;
    event_owner = 1'b0;
    event_value = '0;
    takeover = 1'b0;
    accept = 1'b0;

    // Timers that run in every state
    ctrl_d.line_prev = sync_own_line;
    if (rx_heartbeat) begin
      ctrl_d.heartbeat = '0;
    end else if (tb_all_tick_us && ctrl_q.heartbeat != '1) begin
      ctrl_d.heartbeat = ctrl_q.heartbeat + 1'b1;
    end

    if (sync_own_line) begin
      ctrl_d.holdoff = '0;
    end else if (tb_all_tick_us && ctrl_q.holdoff != '1) begin
      ctrl_d.holdoff = ctrl_q.holdoff + 1'b1;
    end

    if (rx_own_valid) begin
      ctrl_d.peer = '0;
      ctrl_d.peer_alive = 1'b1;
      ctrl_d.peer_role = rx_own_role;
    end else if (peer_lost) begin
      ctrl_d.peer_alive = 1'b0;
    end else if (tb_all_tick_us && ctrl_q.peer != '1) begin
      ctrl_d.peer = ctrl_q.peer + 1'b1;
    end

    if (rx_status_standby) begin
      ctrl_d.peer_status = '0;
    end else if (tb_all_tick_us && ctrl_q.peer_status != '1) begin
      ctrl_d.peer_status = ctrl_q.peer_status + 1'b1;
    end

    if (sched_own_set_end) begin
      ctrl_d.ack_age = '0;
    end else if (ctrl_q.ack_age != '1) begin
      ctrl_d.ack_age = ctrl_q.ack_age + 1'b1;
    end

    if (rx_status_armed) begin
      ctrl_d.armed_age = '0;
    end else if (ctrl_q.armed_age != '1) begin
      ctrl_d.armed_age = ctrl_q.armed_age + 1'b1;
    end

    if (tb_all_tick_us && ctrl_q.wait_us != '1) begin
      ctrl_d.wait_us = ctrl_q.wait_us + 1'b1;
    end

    // A request that finds no owner in OWNER is refused, and one during a
    // handover leaves its result to the handover
    if (cfg_xs_handover && ctrl_q.state != OWN_OWNER) begin
      if (ctrl_q.state < OWN_OWNER) begin
        ctrl_d.result = RESULT_REFUSED;
      end
      event_owner = 1'b1;
      event_value = EVENT_REFUSED;
    end

    case (ctrl_q.state)
      OWN_LISTEN: begin
        if (tb_all_tick_us && ctrl_q.listen != '1) begin
          ctrl_d.listen = ctrl_q.listen + 1'b1;
        end
        if (rx_heartbeat) begin
          ctrl_d.state   = OWN_STANDBY;
          ctrl_d.reclaim = 1'b0;
        end else if (listen_out && heartbeat_out && holdoff_out) begin
          ctrl_d.state = OWN_PULSE;
          ctrl_d.step  = '0;
        end
      end

      // After our own drop only the two samples that end the reclaim wait
      // decide, so a short claim of the peer inside the wait is ignored
      OWN_STANDBY: begin
        ctrl_d.step = ctrl_q.step + 1'b1;
        if (ctrl_q.step == drop_limit + RECLAIM_EXTRA - 1'b1) begin
          ctrl_d.reclaim = 1'b0;
        end
        if (offer_ok) begin
          ctrl_d.state = OWN_ARMED;
          ctrl_d.offer_set = rx_own_payload[0][3:0];
          ctrl_d.offer_period = own_period;
          ctrl_d.offer_periods = rx_own_payload[2];
          ctrl_d.span = rx_own_payload[3];
          ctrl_d.timing = timing_now;
          ctrl_d.withdrawn = 1'b0;
          ctrl_d.aligned = 1'b0;
          ctrl_d.passed = 1'b0;
          ctrl_d.reclaim = 1'b0;
          accept = 1'b1;
        end else if (ctrl_q.reclaim && line_released_twice &&
                     ctrl_q.step == drop_limit + RECLAIM_EXTRA - 1'b1) begin
          ctrl_d.state = OWN_PULSE;
          ctrl_d.step = '0;
          ctrl_d.reclaim = 1'b0;
        end else if (heartbeat_out && holdoff_out) begin
          ctrl_d.state = OWN_PULSE;
          ctrl_d.step = '0;
          ctrl_d.reclaim = 1'b0;
        end
      end

      // The release instant is the period start at which periods_left reaches
      // zero, and we disarm L + 21 cycles after it. A commit of our own timing
      // fields only withdraws the acceptance, because the owner may already be
      // past its last look at our frames.
      OWN_ARMED: begin
        ctrl_d.release_count = release_next;
        ctrl_d.count_prev = ctrl_q.release_count;
        if (timing_changed) begin
          ctrl_d.withdrawn = 1'b1;
        end
        if (align_own_pulse && !ctrl_q.aligned) begin
          ctrl_d.aligned = 1'b1;
          ctrl_d.periods_left = first_periods;
          ctrl_d.count_prev = release_next;
        end else if (ctrl_q.aligned && !ctrl_q.passed) begin
          if (wrap_forward) begin
            ctrl_d.periods_left = ctrl_q.periods_left - 1'b1;
          end else if (wrap_backward) begin
            ctrl_d.periods_left = ctrl_q.periods_left + 1'b1;
          end
        end
        if (ctrl_q.aligned && !ctrl_q.passed && ctrl_q.periods_left == '0) begin
          ctrl_d.passed = 1'b1;
          ctrl_d.step   = '0;
        end else if (ctrl_q.passed) begin
          ctrl_d.step = ctrl_q.step + 1'b1;
        end

        if (line_released_twice) begin
          ctrl_d.state = OWN_CONFIRM;
          ctrl_d.step = '0;
          ctrl_d.planned = 1'b1;
        end else if (rx_heartbeat || !mirror_own_set_valid ||
                     (ctrl_q.passed && ctrl_q.step == drop_limit + DISARM_EXTRA - 1'b1)) begin
          ctrl_d.state = OWN_STANDBY;
          ctrl_d.step  = '0;
        end
      end

      OWN_PULSE: begin
        ctrl_d.step = ctrl_q.step + 1'b1;
        if (ctrl_q.step == pulse_cycles - 1'b1) begin
          ctrl_d.state = OWN_DRAIN;
          ctrl_d.step  = '0;
        end
      end

      OWN_DRAIN: begin
        ctrl_d.step = ctrl_q.step + 1'b1;
        if (ctrl_q.step == DRAIN_CYCLES - 1'b1) begin
          ctrl_d.state = OWN_WINDOW;
          ctrl_d.step  = '0;
        end
      end

      OWN_WINDOW: begin
        ctrl_d.step = ctrl_q.step + 1'b1;
        if (sync_own_line) begin
          ctrl_d.state = OWN_STANDBY;
          ctrl_d.step  = '0;
        end else if (ctrl_q.step == WINDOW_CYCLES - 1'b1) begin
          ctrl_d.state = OWN_CONFIRM;
          ctrl_d.step = '0;
          ctrl_d.planned = 1'b0;
        end
      end

      OWN_CONFIRM: begin
        ctrl_d.step = ctrl_q.step + 1'b1;
        if (sync_own_line) begin
          ctrl_d.state = OWN_OWNER;
          ctrl_d.result = ctrl_q.planned ? RESULT_ARMED_CLAIM : RESULT_UNPLANNED;
          event_owner = 1'b1;
          event_value = ctrl_q.planned ? EVENT_ARMED_CLAIM : EVENT_CLAIMED;
          takeover = 1'b1;
        end else if (ctrl_q.step == CONFIRM_CYCLES - 1'b1) begin
          // The pad never showed our claim, so we back off as if we had lost
          ctrl_d.state = OWN_STANDBY;
          ctrl_d.step = '0;
          ctrl_d.holdoff = '0;
        end
      end

      OWN_OWNER: begin
        if (cfg_xs_handover) begin
          ctrl_d.state = OWN_CHECK;
        end
      end

      OWN_CHECK: begin
        if (handover_ok) begin
          ctrl_d.state = OWN_SEND_SET;
          ctrl_d.fresh = 1'b0;
          ctrl_d.set_sent = 1'b0;
          ctrl_d.wait_us = '0;
        end else begin
          ctrl_d.state  = OWN_OWNER;
          ctrl_d.result = RESULT_REFUSED;
          event_owner   = 1'b1;
          event_value   = EVENT_REFUSED;
        end
      end

      // A fresh snapshot is taken before part 0, so we wait for a whole set
      // that started after the request.
      OWN_SEND_SET: begin
        if (sched_own_part0) begin
          ctrl_d.fresh = 1'b1;
        end
        if (mirror_own_set_done && ctrl_q.fresh) begin
          ctrl_d.set_sent  = 1'b1;
          ctrl_d.offer_set = mirror_own_set_id;
        end
        // A mirror that sends no whole set would hold the request forever
        if (sched_own_set_end && ctrl_q.set_sent) begin
          ctrl_d.state   = OWN_WAIT_ACK;
          ctrl_d.wait_us = '0;
        end else if (ctrl_q.wait_us == '1) begin
          ctrl_d.state  = OWN_OWNER;
          ctrl_d.result = RESULT_NO_ACCEPT;
          event_owner   = 1'b1;
          event_value   = EVENT_CANCELLED;
        end
      end

      OWN_WAIT_ACK: begin
        if (ack_ok) begin
          ctrl_d.state  = OWN_OFFER;
          ctrl_d.timing = timing_now;
          ctrl_d.span   = span_now;
        end else if (ctrl_q.wait_us >= cfg_xs_cfg.offer_timeout_us) begin
          ctrl_d.state  = OWN_OWNER;
          ctrl_d.result = RESULT_NO_ACCEPT;
          event_owner   = 1'b1;
          event_value   = EVENT_CANCELLED;
        end
      end

      OWN_OFFER: begin
        if (timing_changed) begin
          ctrl_d.state  = OWN_OWNER;
          ctrl_d.result = RESULT_CANCELLED;
          event_owner   = 1'b1;
          event_value   = EVENT_CANCELLED;
        end else if (sched_own_offer_start) begin
          ctrl_d.state = OWN_HANDING;
          ctrl_d.periods_left = cfg_xs_cfg.release_periods;
          ctrl_d.offer_period = own_period;
          ctrl_d.offer_crc = scrub_own_crc;
          ctrl_d.accepted = 1'b0;
          ctrl_d.offer_ended = 1'b0;
        end
      end

      OWN_HANDING: begin
        if (sched_own_offer_end) begin
          ctrl_d.offer_ended = 1'b1;
          ctrl_d.wait_us = '0;
        end
        if (rx_accept) begin
          ctrl_d.accepted = 1'b1;
        end
        if (dpwm_own_tick) begin
          ctrl_d.periods_left = ctrl_q.periods_left - 1'b1;
        end

        if (!same_config || timing_changed || (ctrl_q.accepted && rx_status_other)) begin
          ctrl_d.state  = OWN_OWNER;
          ctrl_d.result = RESULT_CANCELLED;
          event_owner   = 1'b1;
          event_value   = EVENT_CANCELLED;
        end else if (!ctrl_q.accepted && ctrl_q.offer_ended &&
                     ctrl_q.wait_us >= cfg_xs_cfg.offer_timeout_us) begin
          ctrl_d.state  = OWN_OWNER;
          ctrl_d.result = RESULT_NO_ACCEPT;
          event_owner   = 1'b1;
          event_value   = EVENT_CANCELLED;
        end else if (dpwm_own_tick && ctrl_q.periods_left <= 8'd1) begin
          if (release_ok) begin
            ctrl_d.state = OWN_STOP;
            ctrl_d.step  = '0;
          end else begin
            ctrl_d.state  = OWN_OWNER;
            ctrl_d.result = ctrl_q.accepted ? RESULT_CANCELLED : RESULT_NO_ACCEPT;
            event_owner   = 1'b1;
            event_value   = EVENT_CANCELLED;
          end
        end
      end

      OWN_STOP: begin
        ctrl_d.step = ctrl_q.step + 1'b1;
        if (!mirror_own_same || !same_config || timing_changed || rx_status_other ||
            (ctrl_q.step == drop_limit - 1'b1 && stage_own_high != '0)) begin
          ctrl_d.state  = OWN_OWNER;
          ctrl_d.result = RESULT_CANCELLED;
          event_owner   = 1'b1;
          event_value   = EVENT_CANCELLED;
        end else if ((ctrl_q.step >= STOP_SETTLE_CYCLES) && (stage_own_high == '0)) begin
          ctrl_d.state = OWN_STANDBY;
          ctrl_d.step = '0;
          ctrl_d.reclaim = 1'b1;
          ctrl_d.heartbeat = '0;
          ctrl_d.holdoff = '0;
          ctrl_d.result = RESULT_RELEASED;
          event_owner = 1'b1;
          event_value = EVENT_RELEASED;
        end
      end

      default: begin
        ctrl_d.state = OWN_LISTEN;
      end
    endcase

    // An owner that reads its own line released twice has lost the pad
    if (ctrl_q.state >= OWN_OWNER && line_released_twice) begin
      ctrl_d.state = OWN_STANDBY;
      ctrl_d.step = '0;
      ctrl_d.reclaim = 1'b0;
      ctrl_d.heartbeat = '0;
      ctrl_d.holdoff = '0;
    end
  end

  // Pads, voted
  logic claim_d;
  logic oe_d;
  logic claim_err;
  logic oe_err;
  logic owner_next;

  assign owner_next = (ctrl_d.state >= OWN_OWNER);
  assign claim_d = owner_next || (ctrl_d.state == OWN_PULSE) || (ctrl_d.state == OWN_CONFIRM);
  assign oe_d = owner_next;
  assign own_drive_next = oe_d;

  tk_tmr_reg #(
      .W(1),
      .RESET(1'b0)
  ) u_claim (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(claim_d),
      .q(drive_claim),
      .err(claim_err)
  );

  tk_tmr_reg #(
      .W(1),
      .RESET(1'b0)
  ) u_oe (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(oe_d),
      .q(drive_oe),
      .err(oe_err)
  );

  // Link role
  always_comb begin
    case (ctrl_q.state)
      OWN_LISTEN: own_all_role = XS_ROLE_LISTEN;
      OWN_STANDBY: own_all_role = XS_ROLE_STANDBY;
      OWN_ARMED: own_all_role = ctrl_q.withdrawn ? XS_ROLE_STANDBY : XS_ROLE_ARMED;
      OWN_PULSE, OWN_DRAIN, OWN_WINDOW, OWN_CONFIRM: own_all_role = XS_ROLE_CLAIMING;
      OWN_HANDING, OWN_STOP: own_all_role = XS_ROLE_HANDING_OVER;
      default: own_all_role = XS_ROLE_OWNER;
    endcase
  end

  // The registered takeover strobe ends the pending claim, loads the first
  // drive hold and counts the takeover, so it is voted like the state.
  logic takeover_q;
  logic takeover_err;

  tk_tmr_reg #(
      .W(1),
      .RESET(1'b0)
  ) u_takeover (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(takeover),
      .q(takeover_q),
      .err(takeover_err)
  );

  // Strobes, registered
  logic accept_q;
  logic align_q;
  logic [3:0] align_bytes_q;
  logic event_owner_q;
  logic [2:0] event_value_q;
  logic event_link_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_q <= 1'b0;
      align_q <= 1'b0;
      align_bytes_q <= '0;
      event_owner_q <= 1'b0;
      event_value_q <= '0;
      event_link_q <= 1'b0;
    end else begin
      accept_q <= accept;
      align_q <= accept || ((ctrl_q.state == OWN_ARMED) && rx_handing);
      align_bytes_q <= accept ? OFFER_BYTES : FRAME_OVERHEAD + rx_own_len;
      event_owner_q <= event_owner;
      event_value_q <= event_value;
      event_link_q <= peer_lost;
    end
  end

  assign own_mirror_send = (ctrl_q.state >= OWN_OWNER);
  assign own_mirror_keep = (ctrl_q.state >= OWN_OFFER);
  assign own_sched_offer_due = (ctrl_q.state == OWN_OFFER);
  assign own_sched_offer_set = ctrl_q.offer_set;
  assign own_sched_offer_span = ctrl_q.span;
  assign own_sched_accept = accept_q;
  assign own_sched_accept_set = ctrl_q.offer_set;
  assign own_align_req = align_q;
  assign own_align_bytes = align_bytes_q;
  assign own_align_period = (ctrl_q.state == OWN_ARMED) ? ctrl_q.offer_period : own_period;
  assign own_dpwm_stop = (ctrl_q.state == OWN_STOP);

  // Planned claim pending, from the cycle after the armed standby's release
  // instant, as the owner's stop, until the cycle in which takeover_q reports
  // the claim. The channel at offset 0 starts in the release instant itself
  // on both controllers and is left to the owner.
  assign own_dpwm_pending = ((ctrl_q.state == OWN_ARMED) && ctrl_q.aligned &&
      (ctrl_q.passed || (ctrl_q.periods_left == '0))) ||
      ((ctrl_q.state == OWN_CONFIRM) && ctrl_q.planned) || (takeover_q && ctrl_q.planned);
  // The strobe comes straight from the voted state and the voted line, and
  // its decision also loads u_oe, so drive_oe always rises one cycle later.
  assign own_all_takeover = takeover;
  assign own_redund_takeover = takeover_q;
  assign own_redund_planned = ctrl_q.planned;
  assign own_redund_result = ctrl_q.result;
  assign own_redund_peer_alive = ctrl_q.peer_alive;
  assign own_redund_peer_role = ctrl_q.peer_role;
  assign own_event_owner = event_owner_q;
  assign own_event_owner_value = event_value_q;
  assign own_event_link = event_link_q;
  assign own_tmr_err = ctrl_err | claim_err | oe_err | takeover_err;

endmodule

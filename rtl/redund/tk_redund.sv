// Cross-strap redundancy unit
//
// The link layer carries our frames to the twin and delivers its good frames.
// The ownership state machine decides who drives, the scheduler picks the next
// frame, the mirror snapshots or adopts the dynamic state, and the alignment
// block moves an armed standby's master counter onto the owner's. Around them
// we keep the peer's configuration CRC, the fault events and the counters.
module tk_redund
  import tk_pkg::*;
#(
    parameter int unsigned NUM_CH = LARGE_NUM_CH
) (
    input logic clk,
    input logic rst_n,
    input logic ctrl_id,

    // Pads
    input  logic xs_rx,
    output logic xs_tx,
    output logic drive_claim,
    output logic drive_oe,
    input  logic sync_all_drive_line,

    // Configuration and host
    input cfg_redund_t cfg_xs_cfg,
    input count_t cfg_xs_period,
    /* verilator lint_off UNUSEDSIGNAL */  // dead time and minimum times only
    input cfg_dpwm_t cfg_xs_dpwm,
    /* verilator lint_on UNUSEDSIGNAL */
    input duty_t cfg_xs_duty_min,
    input duty_t cfg_xs_duty_max,
    /* verilator lint_off UNUSEDSIGNAL */  // handover and clear_counters only
    input host_cmd_t cfg_all_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic tb_all_tick_us,

    // Units
    /* verilator lint_off UNUSEDSIGNAL */  // the state only
    input seq_status_t seq_all_status,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic dpwm_all_period_tick,
    input logic [NUM_CH-1:0] stage_xs_high,
    input logic vloop_cfg_idle,
    input vloop_xs_state_t vloop_xs_state,
    input seq_xs_state_t seq_xs_state,
    input pm_xs_state_t pm_xs_state,
    input trim_t [MAX_CH-1:0] bal_xs_trim,
    input logic [3:0] prot_xs_retry,
    input count_t dpwm_xs_count,
    input logic [15:0] scrub_xs_crc,
    input logic scrub_xs_crc_valid,

    output logic own_all_drive,
    output logic own_all_drive_next,
    output xs_ctrl_t xs_all_ctrl,
    output xs_mirror_t xs_all_mirror,
    output xs_dpwm_ctrl_t xs_dpwm_ctrl,
    output fault_event_t xs_prot_event,
    output xs_status_t xs_cfg_status
);

  import tk_xs_pkg::xs_frame_t;
  import tk_xs_pkg::xs_counts_t;
  import tk_xs_pkg::XS_TYPE_STATUS;
  import tk_xs_pkg::STATUS_CRC_VALID_BIT;

  // The master counter never runs below this period
  localparam count_t PERIOD_MIN = 8'd96;

  count_t period;

  assign period = (cfg_xs_period < PERIOD_MIN) ? PERIOD_MIN : cfg_xs_period;

  // Link layer
  logic sched_tx_valid;
  xs_frame_t sched_tx_frame;
  logic tx_sched_ready;
  logic tx_sched_sent;
  logic tx_sched_start;
  /* verilator lint_off UNUSEDSIGNAL */  // busy is for the testbench
  logic tx_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  logic tx_tmr_err;
  logic rx_valid;
  xs_frame_t rx_frame;
  /* verilator lint_off UNUSEDSIGNAL */  // good and glitch counts are not registers
  xs_counts_t rx_counts;
  /* verilator lint_on UNUSEDSIGNAL */
  logic rx_tmr_err;

  tk_xs_frame_tx u_frame_tx (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid(sched_tx_valid),
      .req_frame(sched_tx_frame),
      .req_ready(tx_sched_ready),
      .tx_sent(tx_sched_sent),
      .tx_busy(tx_busy),
      .tx_frame_start(tx_sched_start),
      .xs_tx(xs_tx),
      .tx_tmr_err(tx_tmr_err)
  );

  tk_xs_frame_rx u_frame_rx (
      .clk(clk),
      .rst_n(rst_n),
      .xs_rx(xs_rx),
      .rx_clear_counts(cfg_all_cmd.clear_counters),
      .rx_frame_valid(rx_valid),
      .rx_frame(rx_frame),
      .rx_counts(rx_counts),
      .rx_tmr_err(rx_tmr_err)
  );

  // Peer configuration CRC, from its STATUS frames and adopted images
  logic [15:0] peer_crc_q;
  logic peer_crc_valid_q;
  logic peer_crc_known_q;
  logic crc_differ;
  logic cfg_mismatch_q;
  logic cfg_report_q;
  logic mirror_adopt;
  logic mirror_peer_frame;
  logic mirror_set_start;

  assign crc_differ = peer_crc_q != scrub_xs_crc;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peer_crc_q <= '0;
      peer_crc_valid_q <= 1'b0;
      peer_crc_known_q <= 1'b0;
      cfg_mismatch_q <= 1'b0;
      cfg_report_q <= 1'b0;
    end else begin
      if (rx_valid && rx_frame.header.frame_type == XS_TYPE_STATUS) begin
        peer_crc_q <= {rx_frame.payload[2], rx_frame.payload[1]};
        peer_crc_valid_q <= rx_frame.payload[0][STATUS_CRC_VALID_BIT];
        peer_crc_known_q <= 1'b1;
      end else if (mirror_adopt) begin
        peer_crc_q <= xs_all_mirror.cfg_crc;
        peer_crc_valid_q <= xs_all_mirror.cfg_crc_valid;
        peer_crc_known_q <= 1'b1;
      end

      // A handover needs both CRCs, while a report needs both to be valid
      cfg_mismatch_q <= peer_crc_known_q && (crc_differ || !peer_crc_valid_q || !scrub_xs_crc_valid);
      cfg_report_q <= peer_crc_known_q && crc_differ && peer_crc_valid_q && scrub_xs_crc_valid;
    end
  end

  // Ownership
  xs_dpwm_ctrl_t align_dpwm_ctrl;
  logic [3:0] align_own_periods;
  logic [3:0] own_role;
  logic own_mirror_send;
  logic own_mirror_keep;
  logic own_sched_offer_due;
  logic [3:0] own_sched_offer_set;
  logic [7:0] own_sched_offer_span;
  count_t own_align_period;
  logic own_sched_accept;
  logic [3:0] own_sched_accept_set;
  logic own_align_req;
  logic [3:0] own_align_bytes;
  logic own_dpwm_stop;
  logic own_dpwm_pending;
  logic own_all_takeover;
  logic own_takeover;
  logic own_planned;
  logic [2:0] own_result;
  logic own_peer_alive;
  logic [3:0] own_peer_role;
  logic own_event_owner;
  logic [2:0] own_event_owner_value;
  logic own_event_link;
  logic own_tmr_err;

  logic sched_own_part0;
  logic sched_own_set_end;
  logic sched_own_offer_start;
  logic sched_own_offer_end;
  logic [3:0] sched_own_status_set;
  logic sched_own_status_valid;

  logic [3:0] mirror_own_set_id;
  logic mirror_own_set_done;
  logic mirror_own_same;
  logic [MAX_CH-1:0] stage_high;

  assign stage_high = MAX_CH'(stage_xs_high);

  tk_redund_own u_own (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl_id(ctrl_id),
      .cfg_xs_cfg(cfg_xs_cfg),
      .cfg_xs_handover(cfg_all_cmd.handover),
      .tb_all_tick_us(tb_all_tick_us),
      .sync_own_line(sync_all_drive_line),
      .seq_own_regulate(seq_all_status.state == SEQ_REGULATE),
      .own_period(period),
      .own_dead(cfg_xs_dpwm.dead_time),
      .own_min_on(cfg_xs_dpwm.min_on),
      .own_min_off(cfg_xs_dpwm.min_off),
      .own_duty_min(cfg_xs_duty_min),
      .own_duty_max(cfg_xs_duty_max),
      .dpwm_own_tick(dpwm_all_period_tick),
      .scrub_own_crc(scrub_xs_crc),
      .own_cfg_mismatch(cfg_mismatch_q),
      .stage_own_high(stage_high),
      .rx_own_valid(rx_valid),
      .rx_own_type(rx_frame.header.frame_type),
      .rx_own_role(rx_frame.header.role),
      .rx_own_len(rx_frame.header.len),
      .rx_own_payload(rx_frame.payload[3:0]),
      .align_own_pulse(align_dpwm_ctrl.align),
      .align_own_periods(align_own_periods),
      .align_own_count(align_dpwm_ctrl.count),
      .mirror_own_set_valid(xs_all_mirror.set_valid),
      .mirror_own_set_id(mirror_own_set_id),
      .mirror_own_set_done(mirror_own_set_done),
      .mirror_own_same(mirror_own_same),
      .sched_own_part0(sched_own_part0),
      .sched_own_set_end(sched_own_set_end),
      .sched_own_offer_start(sched_own_offer_start),
      .sched_own_offer_end(sched_own_offer_end),
      .sched_own_status_set(sched_own_status_set),
      .sched_own_status_valid(sched_own_status_valid),
      .drive_claim(drive_claim),
      .drive_oe(drive_oe),
      .own_drive_next(own_all_drive_next),
      .own_all_role(own_role),
      .own_mirror_send(own_mirror_send),
      .own_mirror_keep(own_mirror_keep),
      .own_sched_offer_due(own_sched_offer_due),
      .own_sched_offer_set(own_sched_offer_set),
      .own_sched_offer_span(own_sched_offer_span),
      .own_sched_accept(own_sched_accept),
      .own_sched_accept_set(own_sched_accept_set),
      .own_align_req(own_align_req),
      .own_align_bytes(own_align_bytes),
      .own_align_period(own_align_period),
      .own_dpwm_stop(own_dpwm_stop),
      .own_dpwm_pending(own_dpwm_pending),
      .own_all_takeover(own_all_takeover),
      .own_redund_takeover(own_takeover),
      .own_redund_planned(own_planned),
      .own_redund_result(own_result),
      .own_redund_peer_alive(own_peer_alive),
      .own_redund_peer_role(own_peer_role),
      .own_event_owner(own_event_owner),
      .own_event_owner_value(own_event_owner_value),
      .own_event_link(own_event_link),
      .own_tmr_err(own_tmr_err)
  );

  assign own_all_drive = drive_oe;

  // Transmit schedule
  xs_part_t mirror_sched_part;
  xs_part_t mirror_sched_retire;
  logic [MAX_CH-1:0] mirror_sched_mask;
  logic sched_mirror_take;
  logic sched_mirror_frame_take;
  logic sched_tmr_err;

  tk_redund_sched u_sched (
      .clk(clk),
      .rst_n(rst_n),
      .own_all_role(own_role),
      .own_mirror_send(own_mirror_send),
      .own_sched_offer_due(own_sched_offer_due),
      .own_sched_offer_set(own_sched_offer_set),
      .own_sched_offer_span(own_sched_offer_span),
      .own_sched_accept(own_sched_accept),
      .own_sched_accept_set(own_sched_accept_set),
      .own_period(period),
      .cfg_sched_release_periods(cfg_xs_cfg.release_periods),
      .dpwm_xs_count(dpwm_xs_count),
      .scrub_xs_crc(scrub_xs_crc),
      .scrub_xs_crc_valid(scrub_xs_crc_valid),
      .mirror_sched_set_valid(xs_all_mirror.set_valid),
      .mirror_sched_set_id(xs_all_mirror.set_id),
      .mirror_sched_part(mirror_sched_part),
      .mirror_sched_retire(mirror_sched_retire),
      .mirror_sched_mask(mirror_sched_mask),
      .sched_mirror_take(sched_mirror_take),
      .sched_mirror_frame_take(sched_mirror_frame_take),
      .tx_sched_ready(tx_sched_ready),
      .tx_sched_start(tx_sched_start),
      .tx_sched_sent(tx_sched_sent),
      .sched_tx_valid(sched_tx_valid),
      .sched_tx_frame(sched_tx_frame),
      .sched_own_part0(sched_own_part0),
      .sched_own_set_end(sched_own_set_end),
      .sched_own_offer_start(sched_own_offer_start),
      .sched_own_offer_end(sched_own_offer_end),
      .sched_own_status_set(sched_own_status_set),
      .sched_own_status_valid(sched_own_status_valid),
      .sched_tmr_err(sched_tmr_err)
  );

  // State mirror
  /* verilator lint_off UNUSEDSIGNAL */  // a skipped set shows in set_valid and the counts
  logic mirror_parity_err;
  /* verilator lint_on UNUSEDSIGNAL */
  logic mirror_tmr_err;

  tk_redund_mirror u_mirror (
      .clk(clk),
      .rst_n(rst_n),
      .vloop_cfg_idle(vloop_cfg_idle),
      .vloop_xs_state(vloop_xs_state),
      .seq_xs_state(seq_xs_state),
      .pm_xs_state(pm_xs_state),
      .bal_xs_trim(bal_xs_trim),
      .prot_xs_retry(prot_xs_retry),
      .dpwm_xs_count(dpwm_xs_count),
      .scrub_xs_crc(scrub_xs_crc),
      .scrub_xs_crc_valid(scrub_xs_crc_valid),
      .own_mirror_send(own_mirror_send),
      .own_mirror_keep(own_mirror_keep),
      .sched_mirror_take(sched_mirror_take),
      .sched_mirror_frame_take(sched_mirror_frame_take),
      .mirror_sched_part(mirror_sched_part),
      .mirror_sched_retire(mirror_sched_retire),
      .mirror_sched_mask(mirror_sched_mask),
      .mirror_own_set_id(mirror_own_set_id),
      .mirror_own_set_done(mirror_own_set_done),
      .mirror_own_same(mirror_own_same),
      .rx_frame_valid(rx_valid),
      .rx_frame_type(rx_frame.header.frame_type),
      .rx_frame_role(rx_frame.header.role),
      .rx_frame_len(rx_frame.header.len),
      .rx_frame_payload(rx_frame.payload),
      .xs_all_mirror(xs_all_mirror),
      .mirror_adopt(mirror_adopt),
      .mirror_peer_frame(mirror_peer_frame),
      .mirror_set_start(mirror_set_start),
      .mirror_parity_err(mirror_parity_err),
      .mirror_tmr_err(mirror_tmr_err)
  );

  // Standby alignment, never applied while we drive
  logic align_tmr_err;

  tk_redund_align u_align (
      .clk(clk),
      .rst_n(rst_n),
      .own_align_req(own_align_req),
      .own_align_bytes(own_align_bytes),
      .own_period(own_align_period),
      .align_dpwm_ctrl(align_dpwm_ctrl),
      .align_own_periods(align_own_periods),
      .align_tmr_err(align_tmr_err)
  );

  // The pending claim is held for three cycles after the first drive cycle,
  // until the channel gates have opened.
  localparam logic [1:0] FIRST_HOLD_CYCLES = 2'd3;

  logic [1:0] first_hold_q;
  logic [1:0] first_hold_d;
  logic first_hold_tmr_err;

  assign first_hold_d = (own_takeover && own_planned) ? FIRST_HOLD_CYCLES :
      (first_hold_q != '0) ? first_hold_q - 1'b1 : '0;

  tk_tmr_reg #(
      .W(2),
      .RESET('0)
  ) u_first_hold (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(first_hold_d),
      .q(first_hold_q),
      .err(first_hold_tmr_err)
  );

  always_comb begin
    xs_dpwm_ctrl = align_dpwm_ctrl;
    xs_dpwm_ctrl.align = align_dpwm_ctrl.align && !drive_oe;
    xs_dpwm_ctrl.stop = own_dpwm_stop;
    xs_dpwm_ctrl.pending = own_dpwm_pending || (first_hold_q != '0);
    xs_dpwm_ctrl.layout = xs_all_mirror.set_valid && !drive_oe;
    xs_dpwm_ctrl.role = xs_all_mirror.pm.role;
    xs_dpwm_ctrl.n_active = xs_all_mirror.pm.n_active;
  end

  assign xs_all_ctrl = '{
          standby: !drive_oe,
          adopt: mirror_adopt,
          peer_frame: mirror_peer_frame,
          set_start: mirror_set_start,
          takeover: own_all_takeover,
          planned: own_all_takeover && own_planned,
          resume_ok: own_all_takeover && xs_all_mirror.set_valid
      };

  // Fault events, held until their turn so that none is lost
  typedef struct packed {
    logic owner;
    logic [2:0] owner_value;
    logic link;
    logic [3:0] link_role;
    logic mismatch;
    logic [15:0] mismatch_crc;
  } event_pend_t;

  // The held events and the port are voted, so one upset cannot drop,
  // change or invent a log entry
  typedef struct packed {
    event_pend_t pend;
    logic mismatch_prev;
    fault_event_t port;
  } event_regs_t;

  event_regs_t events_q;
  event_regs_t events_d;
  logic mismatch_rise;
  logic events_tmr_err;

  assign mismatch_rise = cfg_report_q && !events_q.mismatch_prev;

  always_comb begin
    events_d = events_q;
    events_d.mismatch_prev = cfg_report_q;
    events_d.port = '0;

    if (events_q.pend.owner) begin
      events_d.port = '{
          valid: 1'b1,
          code: FLT_OWNER,
          channel: FAULT_CH_NONE,
          value: 16'(events_q.pend.owner_value)
      };
      events_d.pend.owner = 1'b0;
    end else if (events_q.pend.link) begin
      events_d.port = '{
          valid: 1'b1,
          code: FLT_XS_LINK,
          channel: FAULT_CH_NONE,
          value: 16'(events_q.pend.link_role)
      };
      events_d.pend.link = 1'b0;
    end else if (events_q.pend.mismatch) begin
      events_d.port = '{
          valid: 1'b1,
          code: FLT_CFG_MISMATCH,
          channel: FAULT_CH_NONE,
          value: events_q.pend.mismatch_crc
      };
      events_d.pend.mismatch = 1'b0;
    end

    if (own_event_owner) begin
      events_d.pend.owner = 1'b1;
      events_d.pend.owner_value = own_event_owner_value;
    end
    if (own_event_link) begin
      events_d.pend.link = 1'b1;
      events_d.pend.link_role = own_peer_role;
    end
    if (mismatch_rise) begin
      events_d.pend.mismatch = 1'b1;
      events_d.pend.mismatch_crc = peer_crc_q;
    end
  end

  tk_tmr_reg #(
      .W($bits(event_regs_t)),
      .RESET('0)
  ) u_events (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(events_d),
      .q(events_q),
      .err(events_tmr_err)
  );

  assign xs_prot_event = events_q.port;

  // Counters, saturating
  function automatic logic [7:0] count_up(input logic [7:0] count, input logic hit);
    return (hit && count != '1) ? count + 1'b1 : count;
  endfunction

  logic [8:0] length_type_sum;
  logic tmr_err_q;
  logic tmr_err;
  xs_totals_t totals_q;
  logic [3:0] tmr_count_q;

  assign length_type_sum = 9'(rx_counts.length_err) + 9'(rx_counts.type_err);
  assign tmr_err = own_tmr_err | sched_tmr_err | align_tmr_err | first_hold_tmr_err |
      mirror_tmr_err | tx_tmr_err | rx_tmr_err | events_tmr_err;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      totals_q <= '0;
      tmr_count_q <= '0;
      tmr_err_q <= 1'b0;
    end else begin
      tmr_err_q <= tmr_err;
      if (cfg_all_cmd.clear_counters) begin
        totals_q <= '0;
        tmr_count_q <= '0;
      end else begin
        if (rx_valid && totals_q.frames != '1) begin
          totals_q.frames <= totals_q.frames + 1'b1;
        end
        totals_q.sets <= count_up(totals_q.sets, mirror_adopt);
        totals_q.takeovers <= count_up(totals_q.takeovers, own_takeover);
        if (tmr_err && !tmr_err_q && tmr_count_q != '1) begin
          tmr_count_q <= tmr_count_q + 1'b1;
        end
      end
    end
  end

  // Status
  always_comb begin
    xs_cfg_status = '0;
    xs_cfg_status.state.owner = drive_oe;
    xs_cfg_status.state.role = own_role[2:0];
    xs_cfg_status.state.peer_alive = own_peer_alive;
    xs_cfg_status.state.peer_role = own_peer_role[2:0];
    xs_cfg_status.state.set_valid = xs_all_mirror.set_valid;
    xs_cfg_status.state.cfg_mismatch = cfg_report_q;
    xs_cfg_status.state.handover_result = own_result;
    xs_cfg_status.state.ctrl_id = ctrl_id;
    xs_cfg_status.state.tmr_count = tmr_count_q;
    xs_cfg_status.errors.crc = rx_counts.crc_err;
    xs_cfg_status.errors.framing = rx_counts.framing_err;
    xs_cfg_status.errors.length_type = length_type_sum[8] ? 8'hff : length_type_sum[7:0];
    xs_cfg_status.errors.stray = rx_counts.stray;
    xs_cfg_status.totals = totals_q;
  end

endmodule

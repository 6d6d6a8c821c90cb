// Rail protection and fault event path
//
// Protection checks every filtered sample, the total current and the stage
// temperatures against their limits and owns the fault response: the OV low-side
// hold, the per-stage phase fault and the hiccup, which the sequencer carries out
// and which turns into a latch-off after the retry limit. Its control flags, the
// retry count and every detection counter and timer are voted. Fault events from
// every source wait in a pending slot of their own and drain one per cycle, in
// fixed source order, into the fault log and the sticky status bits. The slots'
// pending flags, codes and channels, the lost counts and the sticky bits are
// voted as well, and only the event values are plain flops.
module tk_protect
  import tk_pkg::*;
#(
    parameter int unsigned NUM_CH = LARGE_NUM_CH,
    parameter int unsigned LOG_DEPTH = LARGE_LOG_DEPTH
) (
    input logic clk,
    input logic rst_n,

    input cfg_protect_t cfg_prot_cfg,
    /* verilator lint_off UNUSEDSIGNAL */  // clear_latch, clear_counters, fault_clear act
    input host_cmd_t cfg_all_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic tb_all_tick_us,
    input timestamp_t tb_all_timestamp,
    /* verilator lint_off UNUSEDSIGNAL */  // the seed flag does not matter to the limits
    input err_sample_t vloop_all_err_s2,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */  // protection needs state, ramping, start_fail
    input seq_ctrl_t seq_all_ctrl,
    input seq_status_t seq_all_status,
    /* verilator lint_on UNUSEDSIGNAL */
    input itot_t bal_all_itotal,
    input temp_t [NUM_CH-1:0] bal_all_temp,
    input fault_event_t [NUM_CH-1:0] bal_prot_event,
    input fault_event_t pm_prot_event,
    input logic pm_prot_last_phase,
    input role_e [NUM_CH-1:0] pm_all_role,
    input fault_event_t cfg_prot_event,
    input fault_event_t scrub_prot_event,
    input fault_event_t xs_prot_event,
    input logic [NUM_CH-1:0] dpwm_all_switching,
    /* verilator lint_off UNUSEDSIGNAL */  // protection loads only the retry count
    input xs_ctrl_t xs_all_ctrl,
    input xs_mirror_t xs_all_mirror,
    /* verilator lint_on UNUSEDSIGNAL */

    // Fault log host read and scrub ports
    input log_rd_req_t cfg_prot_log_rd,
    output log_rd_rsp_t prot_cfg_log_rsp,
    input logic scrub_prot_req,
    input logic [LOG_SLOT_W-1:0] scrub_prot_addr,
    output scrub_rsp_t prot_scrub_rsp,

    output prot_ctrl_t prot_all_ctrl,
    output logic [NUM_CH-1:0] prot_pm_phase_fault,
    output prot_status_t prot_cfg_status,
    output logic [3:0] prot_xs_retry,
    output logic irq,
    output logic prot_scrub_tmr_err
);

  localparam int unsigned TIMER_W = 16;
  localparam int unsigned COUNT_W = 8;
  localparam int unsigned US_PER_MS = 1000;
  localparam int unsigned US_W = 10;
  localparam int unsigned MS_W = 12;
  localparam int unsigned VOUT_W = REF_W + 2;

  // Event sources in drain order
  localparam int unsigned SRC_OV = 0;
  localparam int unsigned SRC_UV = 1;
  localparam int unsigned SRC_OC_TOTAL = 2;
  localparam int unsigned SRC_OT = 3;
  localparam int unsigned SRC_HICCUP = SRC_OT + NUM_CH;
  localparam int unsigned SRC_LATCHED = SRC_HICCUP + 1;
  localparam int unsigned SRC_START_FAIL = SRC_LATCHED + 1;
  localparam int unsigned SRC_BAL = SRC_START_FAIL + 1;
  localparam int unsigned SRC_PM = SRC_BAL + NUM_CH;
  localparam int unsigned SRC_CFG = SRC_PM + 1;
  localparam int unsigned SRC_LOG = SRC_CFG + 1;
  localparam int unsigned SRC_SCRUB = SRC_LOG + 1;
  localparam int unsigned SRC_XS = SRC_SCRUB + 1;
  localparam int unsigned NUM_SRC = SRC_XS + 1;

  if (NUM_SRC > LOST_FIELDS) begin : g_lost_check
    $error("tk_protect: %0d event sources, status has %0d lost counts", NUM_SRC, LOST_FIELDS);
  end

  typedef struct packed {
    logic shutdown;
    logic seq_down_seen;
    logic latched;
    logic ov_hold;
    logic ov_discharge;
    logic [3:0] retry_count;
    logic [1:0] ov_count;
  } ctrl_state_t;

  typedef struct packed {
    logic [COUNT_W-1:0] uv;
    logic [COUNT_W-1:0] oc;
    logic [TIMER_W-1:0] ov_hold;
    logic [US_W-1:0] clear_us;
    logic [MS_W-1:0] clear_ms;
  } timers_t;

  // Voted state
  ctrl_state_t ctrl_q;
  ctrl_state_t ctrl_d;
  timers_t timers_q;
  timers_t timers_d;
  logic [NUM_CH-1:0][COUNT_W-1:0] ot_count_q;
  logic [NUM_CH-1:0][COUNT_W-1:0] ot_count_d;

  logic [9:0] tmr_err;

  tk_tmr_reg #(
      .W($bits(ctrl_state_t)),
      .RESET('0)
  ) u_ctrl_reg (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(ctrl_d),
      .q(ctrl_q),
      .err(tmr_err[0])
  );

  tk_tmr_reg #(
      .W($bits(timers_t)),
      .RESET('0)
  ) u_timers_reg (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(timers_d),
      .q(timers_q),
      .err(tmr_err[1])
  );

  tk_tmr_reg #(
      .W(NUM_CH * COUNT_W),
      .RESET('0)
  ) u_ot_reg (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(ot_count_d),
      .q(ot_count_q),
      .err(tmr_err[2])
  );

  // Rail state seen from here
  logic active;
  logic uv_window;
  logic seq_down;

  assign active = seq_all_ctrl.state inside {SEQ_PREBIAS, SEQ_RAMP, SEQ_REGULATE, SEQ_STOP};
  assign uv_window = seq_all_ctrl.state == SEQ_REGULATE && !seq_all_ctrl.ramping;
  assign seq_down = seq_all_ctrl.state inside {SEQ_HICCUP, SEQ_LATCHED};

  // Sample limits
  logic sample_valid;
  logic signed [VOUT_W-1:0] vout;
  logic ov_level;
  logic uv_level;
  logic below_ref;
  logic oc_level;

  assign sample_valid = vloop_all_err_s2.valid;
  assign vout = $signed(
      {2'b00, seq_all_status.ref_mv}
  ) - $signed(
      {{(VOUT_W - ADC_W - 1) {vloop_all_err_s2.err[ADC_W-1]}}, vloop_all_err_s2.err, 1'b0}
  );
  assign ov_level = vout > $signed({2'b00, cfg_prot_cfg.ov_mv});
  assign uv_level = vout < $signed({2'b00, cfg_prot_cfg.uv_mv});
  assign below_ref = vout < $signed({2'b00, seq_all_status.ref_mv});
  assign oc_level = $signed(
      {bal_all_itotal[ITOT_W-1], bal_all_itotal}
  ) > $signed(
      {1'b0, cfg_prot_cfg.oc_total_limit}
  );

  // Detection counts, a zero count acts as one
  logic [COUNT_W-1:0] uv_last;
  logic [COUNT_W-1:0] oc_last;
  logic [COUNT_W-1:0] ot_last;

  assign uv_last = (cfg_prot_cfg.uv_count == '0) ? '0 : cfg_prot_cfg.uv_count - COUNT_W'(1);
  assign oc_last = (cfg_prot_cfg.oc_total_count == '0) ? '0 :
      cfg_prot_cfg.oc_total_count - COUNT_W'(1);
  assign ot_last = (cfg_prot_cfg.ot_count == '0) ? '0 : cfg_prot_cfg.ot_count - COUNT_W'(1);

  // OV
  //
  // With nothing switching in PREBIAS, an OV waits while a stage wakes and then
  // discharges the output through the low sides of the ACTIVE and JOINING
  // channels, as the hold does while switching. The wait ends in the cycle the
  // last WAKING role changes, without a new sample, so that the hold is up
  // when the sequencer sees the phases ready and keeps it in PREBIAS.
  logic ov_armed;
  logic ov_idle;
  logic ov_waking;
  logic ov_drivable;
  logic ov_wait;
  logic ov_detect;
  logic ov_start_fail;
  logic ov_hold_start;
  logic ov_hold_end;
  logic ov_discharge_end;

  always_comb begin
    ov_waking   = 1'b0;
    ov_drivable = 1'b0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      ov_waking   = ov_waking || (pm_all_role[ch] == ROLE_WAKING);
      ov_drivable = ov_drivable || (pm_all_role[ch] inside {ROLE_ACTIVE, ROLE_JOINING});
    end
  end

  assign ov_armed = active && !ctrl_q.shutdown && !ctrl_q.ov_hold;
  assign ov_idle = dpwm_all_switching == '0;
  assign ov_wait = ov_idle && ov_waking && seq_all_ctrl.state == SEQ_PREBIAS;
  assign ov_detect = ov_armed && !ov_wait &&
      ((sample_valid && ov_level && ctrl_q.ov_count != 2'd0) || ctrl_q.ov_count == 2'd2);
  assign ov_start_fail = ov_detect && ov_idle && !ov_drivable;
  assign ov_hold_start = ov_detect && (!ov_idle || ov_drivable);
  assign ov_hold_end = ctrl_q.ov_hold && ((sample_valid && below_ref) ||
      timers_q.ov_hold >= cfg_prot_cfg.ov_hold_us);
  assign ov_discharge_end = ov_hold_end && ctrl_q.ov_discharge;

  // UV and total OC
  logic uv_armed;
  logic uv_detect;
  logic oc_armed;
  logic oc_detect;

  assign uv_armed  = uv_window && !ctrl_q.shutdown;
  assign uv_detect = uv_armed && sample_valid && uv_level && timers_q.uv >= uv_last;
  assign oc_armed  = active && !ctrl_q.shutdown;
  assign oc_detect = oc_armed && sample_valid && oc_level && timers_q.oc >= oc_last;

  // OT per stage
  logic [NUM_CH-1:0] ot_armed;
  logic [NUM_CH-1:0] ot_level;
  logic [NUM_CH-1:0] ot_detect;
  logic ot_hiccup;

  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      ot_armed[ch] = active && !ctrl_q.shutdown &&
          pm_all_role[ch] inside {ROLE_WAKING, ROLE_JOINING, ROLE_ACTIVE, ROLE_SHED};
      ot_level[ch] = bal_all_temp[ch] > cfg_prot_cfg.ot_limit;
      ot_detect[ch] = ot_armed[ch] && tb_all_tick_us && ot_level[ch] && ot_count_q[ch] >= ot_last;
    end
  end

  assign ot_hiccup = |ot_detect && pm_prot_last_phase;

  // Uncorrectable word in the active coefficient bank
  function automatic logic active_bank_ded(input logic valid, input fault_code_e code,
                                           input logic [2:0] store_bank);
    return valid && code == FLT_STORE_DED && store_bank == {STORE_COEF, 1'b1};
  endfunction

  logic ded_hiccup;

  assign ded_hiccup = active && !ctrl_q.shutdown && (active_bank_ded(
      cfg_prot_event.valid, cfg_prot_event.code, cfg_prot_event.value[15:13]
  ) || active_bank_ded(
      scrub_prot_event.valid, scrub_prot_event.code, scrub_prot_event.value[15:13]
  ));

  // PREBIAS time limit reached in the sequencer
  logic start_timeout;

  assign start_timeout = seq_all_ctrl.start_fail && active && !ctrl_q.shutdown;

  // Hiccup or latch request
  logic request;
  logic [3:0] retry_base;
  logic latch_now;
  logic hiccup_now;
  logic retry_clear;

  assign request = ov_hold_end || ov_start_fail || uv_detect || oc_detect || ot_hiccup ||
      ded_hiccup || start_timeout;

  // A clear_latch in the request cycle acts first, so the request opens a new
  // series. A takeover continues the owner's series.
  always_comb begin
    if (xs_all_ctrl.takeover && xs_all_ctrl.resume_ok) begin
      retry_base = xs_all_mirror.retry;
    end else if (cfg_all_cmd.clear_latch) begin
      retry_base = '0;
    end else begin
      retry_base = ctrl_q.retry_count;
    end
  end

  assign prot_xs_retry = ctrl_q.retry_count;

  logic xs_latch;

  assign xs_latch = xs_all_ctrl.takeover && xs_all_ctrl.resume_ok && xs_all_mirror.set_valid &&
      (xs_all_mirror.seq.state == SEQ_LATCHED);
  assign latch_now = request && retry_base >= cfg_prot_cfg.retry_limit;
  assign hiccup_now = request && !latch_now;
  assign retry_clear = seq_all_status.pgood && timers_q.clear_ms >= cfg_prot_cfg.retry_clear_ms;

  always_comb begin
    ctrl_d = ctrl_q;

    // Detection counts
    if (!ov_armed) begin
      ctrl_d.ov_count = '0;
    end else if (sample_valid) begin
      ctrl_d.ov_count = ov_level ? ((ctrl_q.ov_count == 2'd2) ? 2'd2 : ctrl_q.ov_count + 2'd1) :
          2'd0;
    end

    // OV hold
    if (ov_hold_start) begin
      ctrl_d.ov_hold = 1'b1;
      ctrl_d.ov_discharge = ov_idle;
    end else if (ov_hold_end || !active || ctrl_q.shutdown) begin
      ctrl_d.ov_hold = 1'b0;
      ctrl_d.ov_discharge = 1'b0;
    end

    // Retry count and latch
    ctrl_d.retry_count = retry_base;
    ctrl_d.latched = ctrl_q.latched && !cfg_all_cmd.clear_latch;
    if (hiccup_now) begin
      ctrl_d.retry_count = (retry_base == 4'hf) ? 4'hf : retry_base + 4'd1;
    end else if (retry_clear) begin
      ctrl_d.retry_count = '0;
    end
    if (latch_now) begin
      ctrl_d.latched = 1'b1;
    end

    // A takeover of a latched image latches here too, as the sequencer does
    if (xs_latch) begin
      ctrl_d.latched = 1'b1;
    end

    // Shutdown lasts until the sequencer has been in HICCUP or LATCHED and left it
    if (request || xs_latch) begin
      ctrl_d.shutdown = 1'b1;
      ctrl_d.seq_down_seen = 1'b0;
      ctrl_d.ov_hold = 1'b0;
      ctrl_d.ov_discharge = 1'b0;
      ctrl_d.ov_count = '0;
    end else if (ctrl_q.shutdown) begin
      if (seq_down) begin
        ctrl_d.seq_down_seen = 1'b1;
      end else if (ctrl_q.seq_down_seen) begin
        ctrl_d.shutdown = 1'b0;
        ctrl_d.seq_down_seen = 1'b0;
      end
    end
  end

  // Counters and timers
  always_comb begin
    timers_d = timers_q;

    if (!uv_armed || uv_detect) begin
      timers_d.uv = '0;
    end else if (sample_valid) begin
      timers_d.uv = uv_level ? timers_q.uv + COUNT_W'(1) : '0;
    end

    if (!oc_armed || oc_detect) begin
      timers_d.oc = '0;
    end else if (sample_valid) begin
      timers_d.oc = oc_level ? timers_q.oc + COUNT_W'(1) : '0;
    end

    if (!ctrl_q.ov_hold) begin
      timers_d.ov_hold = '0;
    end else if (tb_all_tick_us && timers_q.ov_hold != '1) begin
      timers_d.ov_hold = timers_q.ov_hold + TIMER_W'(1);
    end

    if (!seq_all_status.pgood) begin
      timers_d.clear_us = '0;
      timers_d.clear_ms = '0;
    end else if (tb_all_tick_us) begin
      if (timers_q.clear_us >= US_W'(US_PER_MS - 1)) begin
        timers_d.clear_us = '0;
        if (timers_q.clear_ms != '1) begin
          timers_d.clear_ms = timers_q.clear_ms + MS_W'(1);
        end
      end else begin
        timers_d.clear_us = timers_q.clear_us + US_W'(1);
      end
    end
  end

  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (!ot_armed[ch] || ot_detect[ch]) begin
        ot_count_d[ch] = '0;
      end else if (tb_all_tick_us) begin
        ot_count_d[ch] = ot_level[ch] ? ot_count_q[ch] + COUNT_W'(1) : '0;
      end else begin
        ot_count_d[ch] = ot_count_q[ch];
      end
    end
  end

  // Control outputs. The phase fault retires a stage, so its register is
  // voted.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prot_all_ctrl <= '0;
    end else begin
      prot_all_ctrl.shutdown <= ctrl_d.shutdown;
      prot_all_ctrl.ov_hold <= ctrl_d.ov_hold;
      prot_all_ctrl.hiccup <= hiccup_now;
      prot_all_ctrl.latch <= latch_now;
    end
  end

  tk_tmr_reg #(
      .W(NUM_CH),
      .RESET('0)
  ) u_phase_fault_reg (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(pm_prot_last_phase ? '0 : ot_detect),
      .q(prot_pm_phase_fault),
      .err(tmr_err[7])
  );

  // Raised events
  fault_event_t log_event;
  logic [NUM_SRC-1:0] raise;
  fault_event_t [NUM_SRC-1:0] raise_event;
  logic [15:0] vout_value;
  logic [15:0] itotal_value;

  assign vout_value   = 16'($signed(vout));
  assign itotal_value = 16'($signed(bal_all_itotal));

  always_comb begin
    raise_event = '0;

    raise_event[SRC_OV] = '{
        valid: ov_detect,
        code: FLT_OV,
        channel: FAULT_CH_NONE,
        value: vout_value
    };
    raise_event[SRC_UV] = '{
        valid: uv_detect,
        code: FLT_UV,
        channel: FAULT_CH_NONE,
        value: vout_value
    };
    raise_event[SRC_OC_TOTAL] = '{
        valid: oc_detect,
        code: FLT_OC_TOTAL,
        channel: FAULT_CH_NONE,
        value: itotal_value
    };
    for (int ch = 0; ch < NUM_CH; ch++) begin
      raise_event[SRC_OT+ch] = '{
          valid: ot_detect[ch],
          code: FLT_OT,
          channel: 4'(ch),
          value: 16'(bal_all_temp[ch])
      };
      raise_event[SRC_BAL+ch] = bal_prot_event[ch];
    end
    raise_event[SRC_HICCUP] = '{
        valid: hiccup_now,
        code: FLT_HICCUP,
        channel: FAULT_CH_NONE,
        value: 16'(ctrl_d.retry_count)
    };
    raise_event[SRC_LATCHED] = '{
        valid: latch_now,
        code: FLT_LATCHED,
        channel: FAULT_CH_NONE,
        value: 16'(retry_base)
    };
    raise_event[SRC_START_FAIL] = '{
        valid: ov_start_fail || ov_discharge_end || start_timeout,
        code: FLT_START_FAIL,
        channel: FAULT_CH_NONE,
        value: (ov_start_fail || ov_discharge_end) ? vout_value : 16'(seq_all_status.vout_sensed)
    };
    raise_event[SRC_PM] = pm_prot_event;
    raise_event[SRC_CFG] = cfg_prot_event;
    raise_event[SRC_SCRUB] = scrub_prot_event;
    raise_event[SRC_LOG] = log_event;
    raise_event[SRC_XS] = xs_prot_event;

    for (int src = 0; src < NUM_SRC; src++) begin
      raise[src] = raise_event[src].valid;
    end
  end

  // Pending slots and the fixed-order drain
  //
  // The pending flags, codes and channels are voted with the slots, and the
  // held values in a voted register of their own, so one upset can neither
  // lose, invent, misfile nor change an entry.
  typedef struct packed {
    logic pending;
    fault_code_e code;
    logic [3:0] channel;
  } slot_tag_t;

  slot_tag_t [NUM_SRC-1:0] slot_q;
  slot_tag_t [NUM_SRC-1:0] slot_d;
  logic [NUM_SRC-1:0][15:0] held_value_q;
  logic [NUM_SRC-1:0][15:0] held_value_d;
  logic [NUM_SRC-1:0] pending_q;
  logic [NUM_SRC-1:0] grant;
  logic [NUM_SRC-1:0] slot_full;
  fault_event_t drain_event;

  for (genvar src = 0; src < NUM_SRC; src++) begin : g_pending
    assign pending_q[src] = slot_q[src].pending;
  end

  // The drain holds for one cycle when the log needs its port for a host read
  logic log_drain_hold;

  always_comb begin
    grant = '0;
    for (int src = NUM_SRC - 1; src >= 0; src--) begin
      if (pending_q[src] && !log_drain_hold) begin
        grant = '0;
        grant[src] = 1'b1;
      end
    end
  end

  always_comb begin
    drain_event = '0;
    for (int src = 0; src < NUM_SRC; src++) begin
      if (grant[src]) begin
        drain_event = '{
            valid: 1'b1,
            code: slot_q[src].code,
            channel: slot_q[src].channel,
            value: held_value_q[src]
        };
      end
    end
  end

  // A source that raises again before its slot drains keeps the older event,
  // and the newer one is counted as lost
  logic [NUM_SRC-1:0] lost;
  lost_count_t [NUM_SRC-1:0] lost_count_q;
  lost_count_t [NUM_SRC-1:0] lost_count_d;

  assign slot_full = pending_q & ~grant;
  assign lost = raise & slot_full;

  always_comb begin
    for (int src = 0; src < NUM_SRC; src++) begin
      if (cfg_all_cmd.clear_counters) begin
        lost_count_d[src] = lost_count_t'(lost[src]);
      end else if (lost[src] && lost_count_q[src] != '1) begin
        lost_count_d[src] = lost_count_q[src] + lost_count_t'(1);
      end else begin
        lost_count_d[src] = lost_count_q[src];
      end
    end
  end

  tk_tmr_reg #(
      .W(NUM_SRC * LOST_COUNT_W),
      .RESET('0)
  ) u_lost_reg (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(lost_count_d),
      .q(lost_count_q),
      .err(tmr_err[4])
  );

  always_comb begin
    slot_d = slot_q;
    for (int src = 0; src < NUM_SRC; src++) begin
      if (raise[src] && !slot_full[src]) begin
        slot_d[src] = '{
            pending: 1'b1,
            code: raise_event[src].code,
            channel: raise_event[src].channel
        };
      end else if (grant[src]) begin
        slot_d[src].pending = 1'b0;
      end
    end
  end

  tk_tmr_reg #(
      .W(NUM_SRC * $bits(slot_tag_t)),
      .RESET('0)
  ) u_slot_reg (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(slot_d),
      .q(slot_q),
      .err(tmr_err[5])
  );

  always_comb begin
    for (int src = 0; src < NUM_SRC; src++) begin
      held_value_d[src] = (raise[src] && !slot_full[src]) ? raise_event[src].value :
          held_value_q[src];
    end
  end

  tk_tmr_reg #(
      .W(NUM_SRC * 16),
      .RESET('0)
  ) u_held_reg (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(held_value_d),
      .q(held_value_q),
      .err(tmr_err[8])
  );

  // Log write port, voted with the slots that feed it
  typedef struct packed {
    logic valid;
    log_entry_t entry;
  } log_port_t;

  log_port_t log_port_q;
  log_port_t log_port_d;
  logic log_wr_valid_q;
  log_entry_t log_wr_entry_q;

  always_comb begin
    log_port_d.valid = drain_event.valid;
    if (drain_event.valid) begin
      log_port_d.entry = '{
          timestamp: tb_all_timestamp,
          code: drain_event.code,
          channel: drain_event.channel,
          value: drain_event.value
      };
    end else begin
      log_port_d.entry = log_port_q.entry;
    end
  end

  tk_tmr_reg #(
      .W($bits(log_port_t)),
      .RESET('0)
  ) u_log_port_reg (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(log_port_d),
      .q(log_port_q),
      .err(tmr_err[9])
  );

  assign log_wr_valid_q = log_port_q.valid;
  assign log_wr_entry_q = log_port_q.entry;

  // Fault log
  log_status_t log_status;
  logic log_overflow;

  tk_protect_log #(
      .LOG_DEPTH(LOG_DEPTH)
  ) u_log (
      .clk(clk),
      .rst_n(rst_n),
      .log_wr_valid(log_wr_valid_q),
      .log_wr_entry(log_wr_entry_q),
      .cfg_prot_log_rd(cfg_prot_log_rd),
      .prot_cfg_log_rsp(prot_cfg_log_rsp),
      .scrub_prot_req(scrub_prot_req),
      .scrub_prot_addr(scrub_prot_addr),
      .prot_scrub_rsp(prot_scrub_rsp),
      .log_status(log_status),
      .log_overflow(log_overflow),
      .log_drain_hold(log_drain_hold),
      .log_event(log_event),
      .log_tmr_err(tmr_err[3])
  );

  // Sticky status and interrupt
  logic [FAULT_CODES-1:0] sticky_q;
  logic [FAULT_CODES-1:0] sticky_set;
  logic [FAULT_CODES-1:0] sticky_d;

  tk_tmr_reg #(
      .W(FAULT_CODES),
      .RESET('0)
  ) u_sticky_reg (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(sticky_d),
      .q(sticky_q),
      .err(tmr_err[6])
  );

  always_comb begin
    sticky_set = '0;
    if (drain_event.valid && int'(drain_event.code) < FAULT_CODES) begin
      sticky_set[drain_event.code] = 1'b1;
    end
    if (log_overflow) begin
      sticky_set[FLT_LOG_OVERFLOW] = 1'b1;
    end
    sticky_set[FLT_NONE] = 1'b0;
    sticky_d = (sticky_q & ~cfg_all_cmd.fault_clear) | sticky_set;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq <= 1'b0;
    end else begin
      irq <= |(sticky_d & cfg_prot_cfg.irq_mask[FAULT_CODES-1:0]);
    end
  end

  // Lost counts in the host's field order
  lost_count_t [LOST_FIELDS-1:0] lost_fields;

  always_comb begin
    lost_fields = '0;
    for (int src = 0; src < NUM_SRC; src++) begin
      lost_fields[src] = lost_count_q[src];
    end
  end

  // Raw levels and status
  logic ov_raw_q;
  logic uv_raw_q;
  logic [FAULT_CODES-1:0] raw_d;

  always_comb begin
    raw_d = '0;
    raw_d[FLT_OV] = sample_valid ? ov_level : ov_raw_q;
    raw_d[FLT_UV] = sample_valid ? uv_level : uv_raw_q;
    raw_d[FLT_OC_TOTAL] = oc_level;
    raw_d[FLT_OT] = |ot_level;
    raw_d[FLT_HICCUP] = seq_all_ctrl.state == SEQ_HICCUP;
    raw_d[FLT_LATCHED] = ctrl_d.latched;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ov_raw_q <= 1'b0;
      uv_raw_q <= 1'b0;
      prot_cfg_status <= '0;
      prot_scrub_tmr_err <= 1'b0;
    end else begin
      ov_raw_q <= raw_d[FLT_OV];
      uv_raw_q <= raw_d[FLT_UV];
      prot_cfg_status <= '{
          log: log_status,
          lost: lost_fields,
          retry_count: ctrl_d.retry_count,
          latched: ctrl_d.latched,
          ov_hold: ctrl_d.ov_hold,
          fault_sticky: sticky_d,
          fault_raw: raw_d,
          timestamp: tb_all_timestamp
      };
      prot_scrub_tmr_err <= |tmr_err;
    end
  end

endmodule

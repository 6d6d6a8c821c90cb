// Cycle-by-cycle scoreboard. It samples every pin at the falling edge, so
// one sample holds what the design sees at the next rising edge, and it
// predicts every output from the model.
class cfg_scoreboard;
  virtual tk_cfg_if vif;
  cfg_model model;
  int errors;
  int num_ch;

  // Mirror of the slave's transfer state
  typedef enum int {
    XFER_IDLE,
    XFER_WAIT,
    XFER_DONE
  } xfer_e;
  xfer_e xfer;
  bit exp_slverr;
  bit exp_read;
  bit [31:0] exp_rdata;

  host_cmd_t exp_cmd;
  scrub_expect_t exp_scrub;
  bit exp_coef_valid;
  coef_t exp_coef;
  event_expect_t exp_events[$];

  // Read port handshakes: cycles a telemetry read has waited, and the log
  // request expected in this cycle
  int telem_phase;
  bit [4:0] telem_index;
  bit exp_log_rd;
  bit [5:0] exp_log_slot;
  bit exp_log_word;
  bit [31:0] active_history[2][NUM_REGS];
  bit check_configs;
  bit tmr_err_allowed;

  // Counts for the tests
  int transfers;
  int waits_seen;
  int slverr_seen;
  int scrub_done;
  int scrub_dropped;
  int scrub_corrected;
  int scrub_uncorrectable;
  int events_seen;
  int commits;
  int commit_aborts;
  int coef_reads;

  function new(virtual tk_cfg_if vif, cfg_model model, int num_ch);
    this.vif = vif;
    this.model = model;
    this.num_ch = num_ch;
    check_configs = 1;
    clear();
  endfunction

  function void clear();
    xfer = XFER_IDLE;
    exp_cmd = '0;
    telem_phase = 0;
    exp_log_rd = 0;
    exp_scrub = '{default: 0};
    exp_coef_valid = 0;
    exp_events.delete();
    for (int h = 0; h < 2; h++) active_history[h] = model.active;
  endfunction

  function void fail(string what);
    errors++;
    $display("%0t SCOREBOARD MISMATCH: %s", $time, what);
  endfunction

  function status_snap_t snap();
    status_snap_t s;
    s.vloop = vif.vloop_cfg_status;
    s.trans = vif.trans_cfg_status;
    s.seq = vif.seq_all_status;
    s.pm = vif.pm_cfg_status;
    s.prot = vif.prot_cfg_status;
    s.scrub = vif.scrub_cfg_status;
    s.itotal = vif.bal_all_itotal;
    for (int k = 0; k < MAX_CH; k++) begin
      s.iavg[k] = vif.bal_all_iavg[k];
      s.temp[k] = vif.bal_all_temp[k];
      s.role[k] = vif.pm_all_role[k];
    end
    s.own = vif.own_all_drive;
    s.xs = vif.xs_cfg_status;
    return s;
  endfunction

  // Readback of the global registers, bit by bit from the register tables
  function bit [31:0] global_value(int idx, status_snap_t s);
    bit [31:0] v;
    v = 0;
    case (idx)
      0: begin
        v[31:16] = 16'h544b;
        v[15:8]  = 8'd1;
        v[7:4]   = 4'(model.num_ch);
        v[3:0]   = (model.log_depth == 64) ? 4'd6 : 4'd4;
      end
      1: begin
        v[0] = model.pending;
        v[1] = model.commit_error;
        v[2] = cfg_model::rail_running(s.seq.state);
        v[3] = s.seq.pgood;
        v[4] = s.own;
        v[7:5] = s.seq.state;
        v[11:8] = s.pm.n_active;
        v[13:12] = s.pm.mode;
        v[14] = model.active_bank();
        v[15] = s.prot.latched;
        v[19:16] = s.prot.retry_count;
        v[21:20] = s.pm.spares_left;
        v[22] = s.trans.allon_active;
        v[23] = s.trans.blank_active;
        v[24] = s.prot.ov_hold;
      end
      4: v[21:1] = s.prot.fault_sticky[21:1];
      5: v[21:1] = s.prot.fault_raw[21:1];
      6: v = {s.scrub.uncorrectable, s.scrub.corrected};
      7: v = s.scrub.tmr_counts;
      8: for (int k = 0; k < model.num_ch; k++) v[4*k+:3] = s.role[k];
      9: begin
        v[11:0] = s.vloop.duty;
        v[12] = s.vloop.clamp_hi;
        v[13] = s.vloop.clamp_lo;
        v[14] = s.vloop.busy;
        v[15] = s.vloop.bank_active;
        v[31:16] = s.vloop.sat_count;
      end
      10: begin
        v[9:0]   = s.seq.ref_mv;
        v[25:16] = s.seq.vout_sensed;
      end
      11: begin
        v[12:0]  = s.itotal;
        v[31:16] = s.trans.event_count;
      end
      12: begin
        v[3:0] = s.prot.retry_count;
        v[4]   = s.prot.latched;
        v[5]   = s.prot.ov_hold;
      end
      13: v = s.prot.timestamp;
      14: begin
        v[0] = s.xs.state.owner;
        v[3:1] = s.xs.state.role;
        v[4] = s.xs.state.peer_alive;
        v[7:5] = s.xs.state.peer_role;
        v[8] = s.xs.state.set_valid;
        v[9] = s.xs.state.cfg_mismatch;
        v[12:10] = s.xs.state.handover_result;
        v[13] = s.xs.state.ctrl_id;
        v[19:16] = s.xs.state.tmr_count;
      end
      15: v = {s.scrub.pass_count, s.scrub.cfg_crc};
      default: v = 0;
    endcase
    return v;
  endfunction

  // Unit configs from the active words, field by field
  function void check_unit_configs(bit [31:0] w[NUM_REGS]);
    cfg_vloop_t vloop;
    cfg_transient_t trans;
    cfg_balance_t bal;
    cfg_dpwm_t dpwm;
    cfg_phase_t pm;
    cfg_seq_t seq;
    cfg_protect_t prot;

    vloop.bank_sel = w[0][5];
    vloop.avp_en = w[0][6];
    vloop.avp_gain = w[7][17:0];
    vloop.settle_samples = w[5][19:16];
    vloop.spike_max = w[5][15:12];
    vloop.spike_thr = w[5][8:0];
    vloop.duty_max = w[6][11:0];
    vloop.duty_min = w[6][27:16];

    trans.enable = w[0][11];
    trans.level_thr = w[8][16:8];
    trans.slope_thr = w[8][7:0];
    trans.span_thr = w[8][28:21];
    trans.load_shift = w[8][20:17];
    trans.allon_max = w[9][7:0];
    trans.blank_max = w[9][15:8];
    trans.rearm_samples = w[9][23:16];

    bal.trim_en = w[0][7];
    bal.avg_shift = w[15][3:0];
    bal.trim_shift = w[15][7:4];
    bal.trim_max = w[15][15:8];
    bal.oc_phase_limit = w[16][9:0];
    bal.oc_persist = w[16][17:10];
    bal.neg_limit = w[16][27:18];
    bal.short_en = w[26][30];
    bal.open_en = w[26][29];
    bal.stuck_en = w[26][28];
    bal.short_rise = w[25][7:0];
    bal.short_count = w[25][11:8];
    bal.stuck_band = w[25][15:12];
    bal.stuck_periods = w[26][7:0];
    bal.open_band = w[25][23:16];
    bal.open_current = w[25][31:24];
    bal.open_duty = w[26][27:16];
    bal.open_periods = w[26][15:8];

    dpwm.period = w[10][7:0];
    dpwm.dead_time = w[10][11:8];
    dpwm.min_on = w[10][21:16];
    dpwm.min_off = w[10][29:24];
    dpwm.dither_en = w[0][10];

    pm.active_count = w[11][3:0];
    pm.spare_count = w[11][5:4];
    pm.n_max = w[11][11:8];
    pm.dwell_periods = w[11][19:12];
    pm.ready_timeout_us = w[11][31:20];
    pm.shed_en = w[0][8];
    pm.skip_en = w[0][9];
    pm.i_add = w[12][9:0];
    pm.i_shed = w[12][25:16];
    pm.skip_thr = w[13][9:0];
    pm.skip_on = w[13][17:10];
    pm.skip_band = w[13][26:18];
    pm.skip_exit = w[13][30:27];
    pm.join_rate = w[14][7:0];
    pm.vin_recip = w[4][15:0];
    pm.retire_mask = w[27][7:0];

    seq.sw_en = w[0][0];
    seq.en_pin_sel = w[0][1];
    seq.track_en = w[0][2];
    seq.margin = margin_e'(w[0][4:3]);
    seq.target_mv = w[1][9:0];
    seq.ramp_div = w[2][15:0];
    seq.prebias_max_us = w[2][31:16];
    seq.period = w[10][7:0];
    seq.dead_time = w[10][11:8];
    seq.pg_window_mv = w[3][7:0];
    seq.pg_delay_us = w[3][23:8];
    seq.vin_recip = w[4][15:0];
    seq.hiccup_delay_us = w[21][15:0];

    prot.ov_mv = w[18][9:0];
    prot.uv_mv = w[18][25:16];
    prot.uv_count = w[19][7:0];
    prot.ov_hold_us = w[19][31:16];
    prot.oc_total_limit = w[17][12:0];
    prot.oc_total_count = w[17][23:16];
    prot.ot_limit = w[20][7:0];
    prot.ot_count = w[20][15:8];
    prot.retry_limit = w[21][19:16];
    prot.retry_clear_ms = w[21][31:20];
    prot.irq_mask = w[22];

    if (vif.cfg_vloop_cfg !== vloop) fail("cfg_vloop_cfg");
    if (vif.cfg_trans_cfg !== trans) fail("cfg_trans_cfg");
    if (vif.cfg_bal_cfg !== bal) fail("cfg_bal_cfg");
    if (vif.cfg_dpwm_cfg !== dpwm) fail("cfg_dpwm_cfg");
    if (vif.cfg_pm_cfg !== pm) fail("cfg_pm_cfg");
    if (vif.cfg_seq_cfg !== seq) fail("cfg_seq_cfg");
    if (vif.cfg_prot_cfg !== prot) fail("cfg_prot_cfg");
    if (vif.cfg_xs_cfg.holdoff_us !== w[23][31:24] || vif.cfg_xs_cfg.hb_timeout_us !== w[23][23:16] ||
        vif.cfg_xs_cfg.offer_timeout_us !== w[23][15:8] ||
        vif.cfg_xs_cfg.release_periods !== w[23][7:0]) begin
      fail("cfg_xs_cfg");
    end
    if (vif.cfg_telem_cfg.enable !== w[24][4] || vif.cfg_telem_cfg.avg_shift !== w[24][3:0]) begin
      fail("cfg_telem_cfg");
    end
  endfunction

  function bit any_active_double();
    foreach (model.active_upset[i]) if (model.active_upset[i] == UPSET_DOUBLE) return 1;
    return 0;
  endfunction

  function bit any_shadow_double();
    foreach (model.shadow_upset[i]) if (model.shadow_upset[i] == UPSET_DOUBLE) return 1;
    return 0;
  endfunction

  function fault_event_t ded_event(bit coef_store, bit in_active_bank, bit [6:0] addr);
    fault_event_t e;
    e = '0;
    e.valid = 1;
    e.code = FLT_STORE_DED;
    e.channel = 4'hf;
    e.value[15:14] = coef_store ? 2'd1 : 2'd0;
    e.value[13] = in_active_bank;
    e.value[6:0] = addr;
    return e;
  endfunction

  task run();
    forever begin
      @(negedge vif.clk);
      step();
    end
  endtask

  function void step();
    status_snap_t s;
    bit was_done;
    bit copy_cycle;
    bit decide;
    int idx;
    region_e region;
    bit write_ok;
    int host_shadow_idx;
    int host_coef_idx;
    bit commit_req;

    if (!vif.rst_n) begin
      if (vif.pready !== 1'b0 || vif.pslverr !== 1'b0) fail("PREADY or PSLVERR high in reset");
      if (vif.cfg_prot_event.valid !== 1'b0) fail("event in reset");
      model.reset();
      clear();
      return;
    end

    // Unit configs follow the active words two cycles later
    if (check_configs && !any_active_double()) check_unit_configs(active_history[1]);

    // Voted registers agree unless a test strikes one
    if (!tmr_err_allowed && vif.cfg_scrub_tmr_err !== 1'b0) fail("voted register disagreement");

    // Command pulses
    if (vif.cfg_all_cmd !== exp_cmd) begin
      fail($sformatf("cfg_all_cmd %h expected %h", vif.cfg_all_cmd, exp_cmd));
    end
    exp_cmd  = '0;

    // Transfer completion
    was_done = (xfer == XFER_DONE);
    if (vif.pready !== was_done) fail($sformatf("PREADY %b expected %b", vif.pready, was_done));
    if (was_done) begin
      transfers++;
      if (vif.pslverr !== exp_slverr)
        fail($sformatf("PSLVERR %b expected %b at %h", vif.pslverr, exp_slverr, vif.paddr));
      if (exp_slverr) slverr_seen++;
      if ((vif.pwrite || exp_slverr) && vif.prdata !== 32'h0) begin
        fail($sformatf("PRDATA %h on a write or an error", vif.prdata));
      end
      if (exp_read && !exp_slverr && vif.prdata !== exp_rdata) begin
        fail($sformatf("PRDATA %h expected %h at %h", vif.prdata, exp_rdata, vif.paddr));
      end
      xfer = XFER_IDLE;
    end else if (vif.pslverr !== 1'b0) begin
      fail("PSLVERR without PREADY");
    end
    if (xfer == XFER_WAIT) waits_seen++;

    // Scrub response
    if (exp_scrub.valid) begin
      if (vif.cfg_scrub_rsp.done !== exp_scrub.rsp.done
          || vif.cfg_scrub_rsp.dropped !== exp_scrub.rsp.dropped
          || vif.cfg_scrub_rsp.corrected !== exp_scrub.rsp.corrected
          || vif.cfg_scrub_rsp.uncorrectable !== exp_scrub.rsp.uncorrectable
          || (exp_scrub.data_known && vif.cfg_scrub_rsp.data !== exp_scrub.rsp.data)) begin
        fail($sformatf("scrub response %p expected %p", vif.cfg_scrub_rsp, exp_scrub.rsp));
      end
      if (exp_scrub.rsp.done) scrub_done++;
      if (exp_scrub.rsp.dropped) scrub_dropped++;
      if (exp_scrub.rsp.corrected) scrub_corrected++;
      if (exp_scrub.rsp.uncorrectable) scrub_uncorrectable++;
    end else if (vif.cfg_scrub_rsp.done !== 1'b0 || vif.cfg_scrub_rsp.dropped !== 1'b0) begin
      fail("scrub response without request");
    end
    exp_scrub.valid = 0;

    // Coefficient read port
    if (exp_coef_valid && vif.cfg_vloop_coef_data !== exp_coef) begin
      fail($sformatf("coefficient %h expected %h", vif.cfg_vloop_coef_data, exp_coef));
    end
    exp_coef_valid = 0;

    // Events
    foreach (exp_events[i]) exp_events[i].age++;
    if (vif.cfg_prot_event.valid === 1'b1) begin
      events_seen++;
      if (exp_events.size() == 0) begin
        fail($sformatf("unexpected event %p", vif.cfg_prot_event));
      end else begin
        if (vif.cfg_prot_event !== exp_events[0].event_value) begin
          fail($sformatf("event %p expected %p", vif.cfg_prot_event, exp_events[0].event_value));
        end
        // Two cycles after the request, a read-port event one more behind a
        // scrub-port event
        if (exp_events[0].age != 2 && !(exp_events[0].from_read && exp_events[0].age == 3)) begin
          fail($sformatf("event after %0d cycles", exp_events[0].age));
        end
        void'(exp_events.pop_front());
      end
    end
    if (exp_events.size() > 0 && exp_events[0].age > 3) begin
      fail("expected event missing");
      void'(exp_events.pop_front());
    end

    // Read port requests
    if (vif.cfg_telem_rd !== (telem_phase == 1)) begin
      fail($sformatf("telemetry read %b in wait cycle %0d", vif.cfg_telem_rd, telem_phase));
    end else if (telem_phase == 1 && vif.cfg_telem_addr !== telem_index) begin
      fail($sformatf("telemetry index %0d expected %0d", vif.cfg_telem_addr, telem_index));
    end
    if (vif.cfg_prot_log_rd.valid !== exp_log_rd) begin
      fail($sformatf("log read %b expected %b", vif.cfg_prot_log_rd.valid, exp_log_rd));
    end else if (exp_log_rd && (vif.cfg_prot_log_rd.slot !== exp_log_slot ||
                                vif.cfg_prot_log_rd.word !== exp_log_word)) begin
      fail($sformatf("log read of slot %0d word %0d, expected %0d %0d", vif.cfg_prot_log_rd.slot,
                     vif.cfg_prot_log_rd.word, exp_log_slot, exp_log_word));
    end
    exp_log_rd = 0;

    // Everything below acts at the coming rising edge
    s = snap();
    copy_cycle = model.pending && vif.vloop_cfg_idle;
    decide = vif.psel && !was_done;
    write_ok = 0;
    host_shadow_idx = -1;
    host_coef_idx = -1;
    commit_req = 0;
    region = model.decode(vif.paddr, idx);

    // Telemetry reads wait two cycles, fault log reads until the answer
    if (decide && !vif.pwrite && region == REGION_TELEM && telem_phase < 2) begin
      telem_phase++;
      telem_index = 5'(idx);
      xfer = XFER_WAIT;
    end else if (decide && !vif.pwrite && region == REGION_LOG && !vif.prot_cfg_log_rsp.ready) begin
      exp_log_rd = 1;
      exp_log_slot = 6'(idx);
      exp_log_word = vif.paddr[2];
      xfer = XFER_WAIT;
    end else if (decide && !model.held(vif.pwrite, vif.paddr)) begin
      bit err;
      err = (region == REGION_NONE);
      if (vif.pwrite) begin
        case (region)
          REGION_GLOBAL: err = !(idx == 2 || idx == 3 || idx == 4);
          REGION_CHAN, REGION_ACTIVE, REGION_TELEM, REGION_LOG, REGION_LOG_STATUS, REGION_LOST,
              REGION_XS_ERRORS, REGION_XS_COUNTS:
          err = 1;
          REGION_COEF: begin
            err = cfg_model::rail_running(s.seq.state) && (idx[3] == model.active_bank());
          end
          default: ;
        endcase
      end
      exp_slverr = err;
      exp_read   = !vif.pwrite;
      exp_rdata  = 0;
      if (!vif.pwrite && !err) begin
        case (region)
          REGION_GLOBAL: exp_rdata = global_value(idx, s);
          REGION_SHADOW: exp_rdata = model.shadow[idx];
          REGION_ACTIVE: exp_rdata = model.active[idx];
          REGION_COEF: exp_rdata = 32'(model.coef[idx]);
          REGION_TELEM: exp_rdata = telem_answer(5'(idx));
          REGION_LOG: exp_rdata = log_answer(6'(idx), vif.paddr[2]);
          REGION_XS_ERRORS: begin
            exp_rdata[7:0]   = s.xs.errors.crc;
            exp_rdata[15:8]  = s.xs.errors.framing;
            exp_rdata[23:16] = s.xs.errors.length_type;
            exp_rdata[31:24] = s.xs.errors.stray;
          end
          REGION_XS_COUNTS: begin
            exp_rdata[15:0]  = s.xs.totals.frames;
            exp_rdata[23:16] = s.xs.totals.sets;
            exp_rdata[31:24] = s.xs.totals.takeovers;
          end
          REGION_LOG_STATUS: begin
            exp_rdata[7:0]   = s.prot.log.wr_ptr;
            exp_rdata[15:8]  = s.prot.log.count;
            exp_rdata[31:16] = s.prot.log.overflow;
          end
          REGION_LOST: begin
            for (int f = 0; f < 10; f++) exp_rdata[3*f+:3] = s.prot.lost[10*idx+f];
          end
          REGION_CHAN: begin
            exp_rdata[9:0]   = s.iavg[idx];
            exp_rdata[23:16] = s.temp[idx];
            exp_rdata[26:24] = s.role[idx];
          end
          default: ;
        endcase
        if (region == REGION_SHADOW && model.shadow_upset[idx] == UPSET_DOUBLE) exp_read = 0;
        if (region == REGION_ACTIVE && model.active_upset[idx] == UPSET_DOUBLE) exp_read = 0;
        if (region == REGION_COEF && model.coef_upset[idx] == UPSET_DOUBLE) exp_read = 0;
      end
      write_ok = vif.pwrite && !err;
      telem_phase = 0;
      if (write_ok && region == REGION_SHADOW) host_shadow_idx = idx;
      if (write_ok && region == REGION_COEF) host_coef_idx = idx;
      xfer = XFER_DONE;
    end else if (decide) begin
      xfer = XFER_WAIT;
    end else if (!vif.psel) begin
      xfer = XFER_IDLE;
    end

    // Scrub step against the same cycle's host write and copy
    if (vif.scrub_cfg_req) begin
      bit [6:0] a;
      int w;
      bit conflict;
      upset_e u;
      a = vif.scrub_cfg_addr;
      w = a[4:0];
      exp_scrub.valid = 1;
      exp_scrub.rsp = '0;
      exp_scrub.data_known = 1;
      conflict = 0;
      u = UPSET_NONE;
      if (a[6:5] == 2'b00 && w < NUM_REGS) begin
        conflict = (host_shadow_idx == w);
        u = model.shadow_upset[w];
        exp_scrub.rsp.data = model.shadow[w];
      end else if (a[6:5] == 2'b01 && w < NUM_REGS) begin
        conflict = copy_cycle;
        u = model.active_upset[w];
        exp_scrub.rsp.data = model.active[w];
      end else if (a[6:4] == 3'b100) begin
        w = a[3:0];
        conflict = (host_coef_idx == w);
        u = model.coef_upset[w];
        exp_scrub.rsp.data = 32'(model.coef[w]);
      end
      if (conflict) begin
        exp_scrub.rsp = '0;
        exp_scrub.rsp.dropped = 1;
      end else begin
        exp_scrub.rsp.done = 1;
        exp_scrub.rsp.corrected = (u == UPSET_SINGLE);
        exp_scrub.rsp.uncorrectable = (u == UPSET_DOUBLE);
        if (u == UPSET_DOUBLE) begin
          exp_scrub.data_known = 0;
          exp_events.push_back('{ded_event(a[6], a[6] && (a[3] == model.active_bank()), a), 0, 0});
        end
        if (u == UPSET_SINGLE) begin
          if (a[6:5] == 2'b00) model.shadow_upset[w] = UPSET_NONE;
          else if (a[6:5] == 2'b01) model.active_upset[w] = UPSET_NONE;
          else model.coef_upset[w] = UPSET_NONE;
        end
      end
    end

    // Coefficient read port
    if (vif.vloop_cfg_coef_rd) begin
      int c;
      coef_reads++;
      c = {model.active_bank(), vif.vloop_cfg_coef_addr};
      exp_coef_valid = (model.coef_upset[c] != UPSET_DOUBLE);
      exp_coef = model.coef[c];
      if (model.coef_upset[c] == UPSET_DOUBLE) begin
        exp_events.push_back('{ded_event(1, 1, 7'(8'h40 + c)), 0, 1});
      end
    end

    // Host write effects
    if (write_ok) begin
      bit [31:0] m;
      m = model.byte_mask(vif.pstrb);
      case (region)
        REGION_SHADOW: begin
          model.shadow[idx] = ((model.shadow[idx] & ~m) | (vif.pwdata & m)) & model.write_mask(idx);
          if (model.shadow_upset[idx] == UPSET_SINGLE || vif.pstrb == 4'hf) begin
            model.shadow_upset[idx] = UPSET_NONE;
          end
        end
        REGION_COEF: begin
          model.coef[idx] = (model.coef[idx] & ~m[17:0]) | (vif.pwdata[17:0] & m[17:0]);
          if (model.coef_upset[idx] == UPSET_SINGLE || vif.pstrb[2:0] == 3'h7) begin
            model.coef_upset[idx] = UPSET_NONE;
          end
        end
        REGION_GLOBAL: begin
          bit [31:0] d;
          d = vif.pwdata & m;
          if (idx == 2 && d[0]) commit_req = 1;
          if (idx == 3) begin
            exp_cmd.clear_latch = d[0];
            exp_cmd.handover = d[1];
            exp_cmd.clear_counters = d[2];
            exp_cmd.clear_telem = d[3];
            for (int k = 0; k < model.num_ch; k++) exp_cmd.clear_retired[k] = d[8+k];
          end
          if (idx == 4) exp_cmd.fault_clear = {d[21:1], 1'b0};
        end
        default: ;
      endcase
    end

    // Commit copy in an idle cycle, all words or none
    if (copy_cycle) begin
      if (any_shadow_double()) begin
        model.commit_error = 1;
        commit_aborts++;
      end else begin
        for (int i = 0; i < NUM_REGS; i++) begin
          model.active[i] = model.shadow[i];
          model.active_upset[i] = UPSET_NONE;
        end
        model.commit_error = 0;
        commits++;
      end
      model.pending = 0;
    end
    if (commit_req) model.pending = 1;

    active_history[1] = active_history[0];
    active_history[0] = model.active;
  endfunction

  function void report();
    $display("scoreboard: %0d transfers, %0d wait cycles, %0d PSLVERR, %0d commits (%0d abandoned)",
             transfers, waits_seen, slverr_seen, commits, commit_aborts);
    $display(
        "scoreboard: scrub %0d done %0d dropped %0d corrected %0d uncorrectable, %0d events, %0d coef reads",
        scrub_done, scrub_dropped, scrub_corrected, scrub_uncorrectable, events_seen, coef_reads);
    if (exp_events.size() != 0) fail("expected events never seen");
  endfunction
endclass

// Protection unit testbench
`timescale 1ns / 1ps

// Event path reference: one slot per source, drained lowest source first
class tk_prot_event_model;
  int unsigned num_src;
  bit pending[];
  tk_pkg::fault_event_t held[];
  int lost;
  int lost_count[];

  function new(int unsigned sources);
    num_src = sources;
    pending = new[sources];
    held = new[sources];
    lost_count = new[sources];
    lost = 0;
  endfunction

  // Host clear of the lost counts, before the cycle's raises
  function void clear_lost();
    foreach (lost_count[src]) lost_count[src] = 0;
  endfunction

  // The count the host reads, saturating at 7
  function int lost_read(int src);
    return (lost_count[src] > 7) ? 7 : lost_count[src];
  endfunction

  // One cycle: drain first, then take the raised events
  function void step(tk_pkg::fault_event_t raised[], output bit drained,
                     output tk_pkg::fault_event_t drained_event);
    int grant;
    grant = -1;
    drained = 1'b0;
    drained_event = '0;
    for (int src = 0; src < num_src; src++) begin
      if (pending[src]) begin
        grant = src;
        break;
      end
    end
    for (int src = 0; src < num_src; src++) begin
      if (raised[src].valid) begin
        if (pending[src] && src != grant) begin
          lost++;
          lost_count[src]++;
        end else begin
          if (src == grant) begin
            drained = 1'b1;
            drained_event = held[src];
          end
          pending[src] = 1'b1;
          held[src] = raised[src];
          if (src == grant) grant = -2;
        end
      end
    end
    if (grant >= 0) begin
      drained = 1'b1;
      drained_event = held[grant];
      pending[grant] = 1'b0;
    end
  endfunction
endclass

module tb_tk_protect;
  import tk_pkg::*;

  parameter int unsigned NUM_CH = LARGE_NUM_CH;
  parameter int unsigned LOG_DEPTH = (NUM_CH == SMALL_NUM_CH) ? SMALL_LOG_DEPTH : LARGE_LOG_DEPTH;
  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned NUM_SRC = 2 * NUM_CH + 11;
  localparam int unsigned SPARES = (NUM_CH == LARGE_NUM_CH) ? 2 : 1;

  logic clk = 1'b0;
  logic rst_n;

  always #6.25 clk = ~clk;

  cfg_protect_t cfg;
  host_cmd_t cmd;
  logic tick;
  timestamp_t timestamp;
  err_sample_t err_s2;
  seq_ctrl_t seq_ctrl;
  seq_status_t seq_status;
  itot_t itotal;
  temp_t [NUM_CH-1:0] temp;
  fault_event_t [NUM_CH-1:0] bal_event;
  fault_event_t pm_event;
  logic last_phase;
  role_e [NUM_CH-1:0] role;
  fault_event_t cfg_event;
  fault_event_t scrub_event;
  fault_event_t xs_event;
  logic [NUM_CH-1:0] switching;
  log_rd_req_t log_rd;
  log_rd_rsp_t log_rsp;
  logic log_scrub_req;
  logic [LOG_SLOT_W-1:0] log_scrub_addr;
  scrub_rsp_t log_scrub_rsp;

  prot_ctrl_t prot;
  logic [NUM_CH-1:0] phase_fault;
  prot_status_t status;
  logic irq;
  logic tmr_err;
  xs_ctrl_t xs_ctrl;
  xs_mirror_t xs_mirror;
  logic [3:0] xs_retry;

  tk_protect #(
      .NUM_CH(NUM_CH),
      .LOG_DEPTH(LOG_DEPTH)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_prot_cfg(cfg),
      .cfg_all_cmd(cmd),
      .tb_all_tick_us(tick),
      .tb_all_timestamp(timestamp),
      .vloop_all_err_s2(err_s2),
      .seq_all_ctrl(seq_ctrl),
      .seq_all_status(seq_status),
      .bal_all_itotal(itotal),
      .bal_all_temp(temp),
      .bal_prot_event(bal_event),
      .pm_prot_event(pm_event),
      .pm_prot_last_phase(last_phase),
      .pm_all_role(role),
      .cfg_prot_event(cfg_event),
      .scrub_prot_event(scrub_event),
      .xs_prot_event(xs_event),
      .dpwm_all_switching(switching),
      .xs_all_ctrl(xs_ctrl),
      .xs_all_mirror(xs_mirror),
      .cfg_prot_log_rd(log_rd),
      .prot_cfg_log_rsp(log_rsp),
      .scrub_prot_req(log_scrub_req),
      .scrub_prot_addr(log_scrub_addr),
      .prot_scrub_rsp(log_scrub_rsp),
      .prot_all_ctrl(prot),
      .prot_pm_phase_fault(phase_fault),
      .prot_cfg_status(status),
      .prot_xs_retry(xs_retry),
      .irq(irq),
      .prot_scrub_tmr_err(tmr_err)
  );

  int errors;
  longint cycle;
  string test_name;

  task automatic fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endtask

  // Timebase
  always @(negedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick <= 1'b0;
      timestamp <= '0;
    end else begin
      tick <= (cycle % CLK_PER_US) == 0;
      if (tick) timestamp <= timestamp + 1;
    end
  end

  // Sequencer model: follows the hiccup and latch pulses one cycle later
  int hiccup_cycles;
  bit restart_to_regulate;
  int hiccup_count;
  int latch_count;
  bit seq_pending_hiccup;
  bit seq_pending_latch;
  int seq_timer;

  task automatic set_state(seq_state_e state);
    seq_ctrl.state = state;
    seq_status.state = state;
    seq_ctrl.run = state inside {SEQ_RAMP, SEQ_REGULATE, SEQ_STOP};
    seq_ctrl.hold = !seq_ctrl.run;
    if (state != SEQ_REGULATE) seq_status.pgood = 1'b0;
  endtask

  host_cmd_t cmd_sampled;

  always @(posedge clk) cmd_sampled <= cmd;

  always @(negedge clk) begin
    if (rst_n) begin
      if (seq_pending_latch) begin
        set_state(SEQ_LATCHED);
      end else if (seq_pending_hiccup && seq_ctrl.state != SEQ_LATCHED) begin
        set_state(SEQ_HICCUP);
        seq_timer = 0;
      end else if (seq_ctrl.state == SEQ_HICCUP) begin
        seq_timer++;
        if (seq_timer >= hiccup_cycles) set_state(restart_to_regulate ? SEQ_REGULATE : SEQ_PREBIAS);
      end else if (seq_ctrl.state == SEQ_LATCHED && cmd_sampled.clear_latch) begin
        set_state(SEQ_OFF);
      end
      seq_pending_hiccup = prot.hiccup;
      seq_pending_latch  = prot.latch;
      if (prot.hiccup) hiccup_count++;
      if (prot.latch) latch_count++;
    end
  end

  // Log monitor and event path scoreboard
  tk_prot_event_model model;
  fault_event_t log_seen[$];
  timestamp_t log_time[$];
  longint log_cycle[$];
  fault_event_t model_log[$];
  bit check_path;
  int log_writes_total;
  logic [FAULT_CODES-1:0] model_sticky;

  function automatic fault_event_t own_event(fault_code_e code, int channel, int value);
    fault_event_t ev;
    ev.valid = 1'b1;
    ev.code = code;
    ev.channel = 4'(channel);
    ev.value = 16'(value);
    return ev;
  endfunction

  always @(negedge clk) begin
    if (rst_n) begin
      cycle++;
      if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
      if (dut.log_wr_valid_q) begin
        fault_event_t ev;
        ev.valid = 1'b1;
        ev.code = dut.log_wr_entry_q.code;
        ev.channel = dut.log_wr_entry_q.channel;
        ev.value = dut.log_wr_entry_q.value;
        log_seen.push_back(ev);
        log_time.push_back(dut.log_wr_entry_q.timestamp);
        log_cycle.push_back(cycle);
        log_writes_total++;
      end
      if (prot.ov_hold && prot.shutdown) fail("ov_hold together with shutdown");
      if (seq_ctrl.state inside {SEQ_HICCUP, SEQ_LATCHED} && !prot.shutdown) begin
        fail("shutdown low in HICCUP or LATCHED");
      end
    end
  end

  // Stimulus helpers
  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  // One filtered sample of the given output voltage, then the rest of its period
  task automatic sample (int vout_mv);
    int code;
    code = (int'(seq_status.ref_mv) - vout_mv) / 2;
    if (code > 255) code = 255;
    if (code < -256) code = -256;
    err_s2 = '{valid: 1'b1, seed: 1'b0, err: adc_err_t'(code)};
    @(negedge clk);
    err_s2 = '0;
    wait_cycles(ADC_SAMPLE_CYCLES - 1);
  endtask

  task automatic pulse_cmd_clear_latch();
    cmd.clear_latch = 1'b1;
    @(negedge clk);
    cmd.clear_latch = 1'b0;
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    cfg = '0;
    cfg.ov_mv = 10'd880;
    cfg.uv_mv = 10'd720;
    cfg.uv_count = 8'd8;
    cfg.ov_hold_us = 16'd50;
    cfg.oc_total_limit = 13'd1200;
    cfg.oc_total_count = 8'd4;
    cfg.ot_limit = 8'd125;
    cfg.ot_count = 8'd8;
    cfg.retry_limit = 4'd3;
    cfg.retry_clear_ms = 12'd1;
    cfg.irq_mask = 32'h0000_7e7e;
    cmd = '0;
    xs_ctrl = '0;
    xs_mirror = '0;
    err_s2 = '0;
    seq_ctrl = '0;
    seq_status = '0;
    seq_status.ref_mv = 10'd800;
    set_state(SEQ_OFF);
    itotal = 13'sd600;
    temp   = '0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      temp[ch] = 8'd60;
      role[ch] = (ch < NUM_CH - SPARES) ? ROLE_ACTIVE : ROLE_SPARE;
    end
    bal_event = '0;
    pm_event = '0;
    cfg_event = '0;
    scrub_event = '0;
    xs_event = '0;
    log_rd = '0;
    log_scrub_req = 1'b0;
    log_scrub_addr = '0;
    last_phase = 1'b0;
    switching = '1;
    hiccup_cycles = 20 * CLK_PER_US;
    restart_to_regulate = 1'b0;
    hiccup_count = 0;
    latch_count = 0;
    seq_pending_hiccup = 1'b0;
    seq_pending_latch = 1'b0;
    log_seen.delete();
    log_time.delete();
    log_cycle.delete();
    log_writes_total = 0;
    cycle = 0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
  endtask

  task automatic expect_log(fault_code_e code, int channel, int index);
    if (index >= log_seen.size()) begin
      fail($sformatf("log entry %0d missing, expected %s", index, code.name()));
    end else if (log_seen[index].code != code || int'(log_seen[index].channel) != channel) begin
      fail($sformatf(
           "log entry %0d is %s ch %0d, expected %s ch %0d",
           index,
           log_seen[index].code.name(),
           log_seen[index].channel,
           code.name(),
           channel
           ));
    end
  endtask

  task automatic run_regulate();
    set_state(SEQ_REGULATE);
    seq_ctrl.ramping  = 1'b0;
    seq_status.ref_mv = 10'd800;
  endtask

  // Let the sequencer model come back to regulation after a hiccup
  task automatic wait_restart();
    int count;
    count = 0;
    while (prot.shutdown || seq_ctrl.state != SEQ_PREBIAS) begin
      @(negedge clk);
      count++;
      if (count > 100 * CLK_PER_US) begin
        fail("no restart after the hiccup");
        return;
      end
    end
    run_regulate();
    @(negedge clk);
  endtask

  // Scenarios
  task automatic test_ov();
    run_regulate();
    wait_cycles(20);

    // One sample above the limit is not OV
    sample (900);
    sample (800);
    if (prot.ov_hold || prot.shutdown) fail("OV after a single sample");

    // Two samples: low side held until Vout falls below target, then hiccup
    sample (900);
    if (prot.ov_hold) fail("OV hold after one sample");
    err_s2 = '{valid: 1'b1, seed: 1'b0, err: adc_err_t'(-50)};
    @(negedge clk);
    err_s2 = '0;
    if (!prot.ov_hold) fail("no OV hold the cycle after the second sample");
    wait_cycles(ADC_SAMPLE_CYCLES - 1);
    sample (870);
    if (!prot.ov_hold) fail("OV hold ended above target");
    if (hiccup_count != 0) fail("hiccup during the OV hold");
    err_s2 = '{valid: 1'b1, seed: 1'b0, err: adc_err_t'(2)};
    @(negedge clk);
    err_s2 = '0;
    if (prot.ov_hold || !prot.shutdown || !prot.hiccup)
      fail("no hiccup when Vout fell below target");
    wait_cycles(5);
    if (hiccup_count != 1 || status.retry_count != 4'd1) fail("hiccup not counted");
    expect_log(FLT_OV, 15, 0);
    expect_log(FLT_HICCUP, 15, 1);
    if (log_seen.size() > 0 && log_seen[0].value != 16'd900) begin
      fail($sformatf("OV value %0d, expected 900", log_seen[0].value));
    end

    // OV hold time-out
    wait_restart();
    sample (950);
    sample (950);
    if (!prot.ov_hold) fail("no OV hold");
    begin
      longint start;
      start = cycle;
      while (prot.ov_hold) begin
        if ((cycle - start) % ADC_SAMPLE_CYCLES == 0) begin
          err_s2 = '{valid: 1'b1, seed: 1'b0, err: adc_err_t'(-60)};
        end
        @(negedge clk);
        err_s2 = '0;
        if (cycle - start > 60 * CLK_PER_US) break;
      end
      if (cycle - start < 49 * CLK_PER_US || cycle - start > 51 * CLK_PER_US + 2) begin
        fail($sformatf("OV hold lasted %0d cycles for 50 us", cycle - start));
      end
    end
    wait_cycles(3);
    if (hiccup_count != 2) fail("no hiccup after the OV hold time");
  endtask

  // OV with no channel switching, counted as a failed start
  // No ACTIVE or JOINING channel to discharge through, so the start fails at once
  task automatic test_ov_start_fail();
    set_state(SEQ_PREBIAS);
    seq_status.ref_mv = 10'd512;
    switching = '0;
    for (int ch = 0; ch < NUM_CH; ch++) role[ch] = (ch == 0) ? ROLE_RETIRED : ROLE_SPARE;
    wait_cycles(20);
    sample (900);
    sample (900);
    if (prot.ov_hold) fail("OV hold with nothing switching");
    wait_cycles(5);
    if (hiccup_count != 1 || status.retry_count != 4'd1) fail("failed start not counted");
    expect_log(FLT_OV, 15, 0);
    expect_log(FLT_HICCUP, 15, 1);
    expect_log(FLT_START_FAIL, 15, 2);
    if (!status.fault_sticky[FLT_START_FAIL]) fail("START_FAIL sticky bit low");
  endtask

  // With nothing switching the OV waits for the waking stages, then discharges
  // through the low sides and counts a failed start when the hold ends
  task automatic test_ov_discharge();
    longint start;
    int entry;
    set_state(SEQ_PREBIAS);
    seq_status.ref_mv = 10'd512;
    switching = '0;
    for (int ch = 0; ch < NUM_CH; ch++) role[ch] = (ch < 2) ? ROLE_WAKING : ROLE_SPARE;
    wait_cycles(20);

    // Held back while a stage wakes
    for (int i = 0; i < 6; i++) sample (950);
    if (prot.ov_hold || prot.shutdown || log_seen.size() != 0) fail("OV acted while waking");

    // Hold in the cycle after the last WAKING role changes, with no new sample
    @(negedge clk);
    role[0] = ROLE_ACTIVE;
    @(negedge clk);
    if (prot.ov_hold) fail("OV hold with a stage still waking");
    role[1] = ROLE_ACTIVE;
    @(negedge clk);
    if (!prot.ov_hold) fail("no OV discharge the cycle after the stages were ready");
    if (prot.shutdown || hiccup_count != 0) fail("shutdown at the start of the discharge");

    // Ends below the reference, then a hiccup and a failed start
    wait_cycles(ADC_SAMPLE_CYCLES);
    sample (700);
    if (!prot.ov_hold) fail("discharge ended above the reference");
    err_s2 = '{valid: 1'b1, seed: 1'b0, err: adc_err_t'(2)};
    @(negedge clk);
    err_s2 = '0;
    if (prot.ov_hold || !prot.shutdown || !prot.hiccup) fail("no hiccup at the end of the discharge");
    wait_cycles(5);
    if (hiccup_count != 1 || status.retry_count != 4'd1) fail("failed start not counted");
    expect_log(FLT_OV, 15, 0);
    expect_log(FLT_HICCUP, 15, 1);
    expect_log(FLT_START_FAIL, 15, 2);
    if (log_seen.size() > 2 && log_seen[2].value != 16'd508) begin
      fail($sformatf("START_FAIL value %0d, expected 508", log_seen[2].value));
    end

    // Discharge time-out, also a failed start
    wait_restart();
    set_state(SEQ_PREBIAS);
    seq_status.ref_mv = 10'd512;
    entry = log_seen.size();
    sample (950);
    sample (950);
    if (!prot.ov_hold) fail("no OV discharge with the stages ready");
    start = cycle;
    while (prot.ov_hold && cycle - start < 100 * CLK_PER_US) begin
      if ((cycle - start) % ADC_SAMPLE_CYCLES == 0) begin
        err_s2 = '{valid: 1'b1, seed: 1'b0, err: adc_err_t'(-200)};
      end
      @(negedge clk);
      err_s2 = '0;
    end
    if (prot.ov_hold) fail("discharge not ended by the time limit");
    if (cycle - start < 49 * CLK_PER_US) begin
      fail($sformatf("discharge ended after %0d cycles", cycle - start));
    end
    wait_cycles(5);
    if (hiccup_count != 2 || status.retry_count != 4'd2) fail("timed-out discharge not counted");
    expect_log(FLT_OV, 15, entry);
    expect_log(FLT_HICCUP, 15, entry + 1);
    expect_log(FLT_START_FAIL, 15, entry + 2);

    // Outside PREBIAS a waking stage does not hold the OV back
    wait_restart();
    role[1] = ROLE_WAKING;
    sample (950);
    sample (950);
    if (!prot.ov_hold) fail("OV held back in REGULATE by a waking stage");
    role[1] = ROLE_ACTIVE;
  endtask

  // Start time-outs from the sequencer follow the retry rules
  task automatic pulse_start_fail();
    seq_ctrl.start_fail = 1'b1;
    @(negedge clk);
    seq_ctrl.start_fail = 1'b0;
  endtask

  task automatic test_start_timeout();
    int entry;
    set_state(SEQ_PREBIAS);
    seq_status.ref_mv = 10'd512;
    seq_status.vout_sensed = 10'd431;
    switching = '0;
    wait_cycles(20);
    for (int attempt = 1; attempt <= 4; attempt++) begin
      entry = log_seen.size();
      pulse_start_fail();
      wait_cycles(5);
      if (attempt <= 3) begin
        if (hiccup_count != attempt || status.retry_count != 4'(attempt)) begin
          fail($sformatf("time-out %0d: %0d hiccups, count %0d", attempt, hiccup_count,
                         status.retry_count));
        end
        expect_log(FLT_HICCUP, 15, entry);
        expect_log(FLT_START_FAIL, 15, entry + 1);
        if (log_seen.size() > entry + 1 && log_seen[entry+1].value != 16'd431) begin
          fail($sformatf("START_FAIL value %0d, expected 431", log_seen[entry+1].value));
        end
        // A second pulse during the shutdown makes no request
        pulse_start_fail();
        wait_cycles(3);
        if (hiccup_count != attempt || latch_count != 0) fail("time-out during shutdown acted");
        while (prot.shutdown || seq_ctrl.state != SEQ_PREBIAS) @(negedge clk);
        wait_cycles(2);
      end else begin
        if (latch_count != 1 || hiccup_count != 3 || !status.latched) begin
          fail("no latch on the fourth time-out");
        end
        expect_log(FLT_LATCHED, 15, entry);
        expect_log(FLT_START_FAIL, 15, entry + 1);
      end
    end
    if (!status.fault_sticky[FLT_START_FAIL]) fail("START_FAIL sticky bit low");
  endtask

  // UV: only in regulation, not while ramping, after uv_count samples in a row
  task automatic test_uv();
    set_state(SEQ_RAMP);
    seq_ctrl.ramping = 1'b1;
    repeat (12) sample (600);
    run_regulate();
    seq_ctrl.ramping = 1'b1;
    repeat (12) sample (600);
    if (hiccup_count != 0) fail("UV while ramping");
    seq_ctrl.ramping = 1'b0;
    repeat (7) sample (700);
    sample (760);
    repeat (7) sample (700);
    if (hiccup_count != 0) fail("UV count not restarted by a good sample");
    sample (700);
    wait_cycles(3);
    if (hiccup_count != 1) fail("no UV after 8 samples");
    expect_log(FLT_UV, 15, 0);
    expect_log(FLT_HICCUP, 15, 1);
  endtask

  // Total OC for oc_total_count samples
  task automatic test_oc_total();
    run_regulate();
    itotal = 13'sd1200;
    repeat (6) sample (800);
    if (hiccup_count != 0) fail("OC at the limit");
    itotal = 13'sd1201;
    repeat (3) sample (800);
    if (hiccup_count != 0) fail("OC after 3 samples");
    sample (800);
    wait_cycles(3);
    if (hiccup_count != 1) fail("no OC after 4 samples");
    expect_log(FLT_OC_TOTAL, 15, 0);
    if (log_seen.size() > 0 && log_seen[0].value != 16'd1201) fail("OC value wrong");
  endtask

  // OT in regulation, during the ramp and in pre-bias, then at the last phase
  task automatic ot_case(seq_state_e state, int channel);
    int first_entry;
    int ticks;
    bit seen;
    set_state(state);
    first_entry = log_seen.size();
    temp[channel] = 8'd130;
    seen = 1'b0;
    ticks = 0;
    while (!seen && ticks < 20) begin
      @(negedge clk);
      if (tick) ticks++;
      if (phase_fault != '0) begin
        seen = 1'b1;
        if (phase_fault != (NUM_CH)'(1) << channel) fail("phase fault on the wrong channel");
        if (ticks != 8) fail($sformatf("phase fault after %0d ticks, expected 8", ticks));
      end
    end
    if (!seen) fail($sformatf("no OT phase fault in %s", state.name()));
    temp[channel] = 8'd60;
    wait_cycles(5);
    expect_log(FLT_OT, channel, first_entry);
    if (log_seen.size() > first_entry && log_seen[first_entry].value != 16'd130)
      fail("OT value wrong");
  endtask

  task automatic test_ot();
    // A hot spare with no bias is not watched
    temp[NUM_CH-1] = 8'd200;
    run_regulate();
    wait_cycles(20 * CLK_PER_US);
    if (phase_fault != '0 || log_seen.size() != 0) fail("OT on an unpowered spare");
    temp[NUM_CH-1] = 8'd60;
    ot_case(SEQ_REGULATE, 0);
    ot_case(SEQ_RAMP, 1);
    ot_case(SEQ_PREBIAS, 2);
    if (hiccup_count != 0) fail("hiccup for a phase OT");
    last_phase = 1'b1;
    set_state(SEQ_REGULATE);
    temp[0] = 8'd130;
    repeat (10 * CLK_PER_US) begin
      @(negedge clk);
      if (phase_fault != '0) fail("phase fault at the last phase");
    end
    if (hiccup_count != 1) fail("no hiccup for OT at the last phase");
    temp[0] = 8'd60;
  endtask

  // Bounded retries, latch-off, host clear
  task automatic test_retry_latch();
    run_regulate();
    for (int attempt = 1; attempt <= 3; attempt++) begin
      repeat (8) sample (600);
      wait_cycles(3);
      if (hiccup_count != attempt || status.retry_count != 4'(attempt)) begin
        fail($sformatf(
             "attempt %0d: %0d hiccups, count %0d", attempt, hiccup_count, status.retry_count));
      end
      wait_restart();
    end
    repeat (8) sample (600);
    wait_cycles(3);
    if (latch_count != 1 || hiccup_count != 3) fail("no latch after the retry limit");
    if (!status.latched || !prot.shutdown) fail("latched status or shutdown low");
    if (!status.fault_sticky[FLT_LATCHED] || !irq) fail("LATCHED not in status or irq");
    wait_cycles(200 * CLK_PER_US);
    if (seq_ctrl.state != SEQ_LATCHED || !prot.shutdown) fail("latch did not hold");
    pulse_cmd_clear_latch();
    wait_cycles(4);
    if (status.latched || status.retry_count != 0) fail("clear_latch left latch or count");
    if (prot.shutdown) fail("shutdown held after clear_latch");
    if (seq_ctrl.state != SEQ_OFF) fail("sequencer model not OFF");
    run_regulate();
    repeat (8) sample (600);
    wait_cycles(3);
    if (hiccup_count != 4) fail("a fault after clear_latch did not hiccup");
  endtask

  // The retry count clears after pgood holds for retry_clear_ms
  task automatic test_retry_clear();
    run_regulate();
    repeat (8) sample (600);
    wait_restart();
    repeat (8) sample (600);
    wait_restart();
    if (status.retry_count != 4'd2) fail("two hiccups not counted");
    seq_status.pgood = 1'b1;
    wait_cycles(900 * CLK_PER_US);
    seq_status.pgood = 1'b0;
    wait_cycles(10);
    if (status.retry_count != 4'd2) fail("count cleared after 0.9 ms of pgood");
    seq_status.pgood = 1'b1;
    wait_cycles(995 * CLK_PER_US);
    if (status.retry_count != 4'd2) fail("count cleared first_entry 1 ms");
    wait_cycles(10 * CLK_PER_US);
    if (status.retry_count != 4'd0) fail("count not cleared after 1 ms of pgood");
  endtask

  // Retry count exported and continued from the mirror at a takeover
  task automatic xs_takeover(bit resume_ok, int retry);
    xs_mirror.retry = 4'(retry);
    xs_ctrl.takeover = 1'b1;
    xs_ctrl.resume_ok = resume_ok;
    @(negedge clk);
    xs_ctrl = '0;
  endtask

  task automatic test_xs_retry();
    run_regulate();
    repeat (8) sample (600);
    wait_cycles(3);
    if (xs_retry != 4'd1 || status.retry_count != 4'd1) fail("exported count after one hiccup");
    wait_restart();

    // Without a valid image the count stays
    xs_takeover(1'b0, 0);
    wait_cycles(2);
    if (xs_retry != 4'd1) fail("count changed at a takeover without an image");

    // Loaded count, one hiccup on top, then the latch at the limit
    xs_takeover(1'b1, 2);
    wait_cycles(2);
    if (xs_retry != 4'd2 || status.retry_count != 4'd2) fail("count not loaded at the takeover");
    repeat (8) sample (600);
    wait_cycles(3);
    if (xs_retry != 4'd3 || hiccup_count != 2) fail("hiccup after the load not counted from it");
    wait_restart();
    repeat (8) sample (600);
    wait_cycles(3);
    if (latch_count != 1 || !status.latched) fail("no latch at the limit after the load");
    pulse_cmd_clear_latch();
    wait_cycles(4);

    // A loaded count above the limit latches at the next request
    run_regulate();
    xs_takeover(1'b1, 5);
    wait_cycles(2);
    repeat (8) sample (600);
    wait_cycles(3);
    if (latch_count != 2 || hiccup_count != 2) fail("loaded count above the limit did not latch");
    pulse_cmd_clear_latch();
    wait_cycles(4);

    // A latched image latches at the takeover, and the host clear ends it
    run_regulate();
    xs_mirror.set_valid = 1'b1;
    xs_mirror.seq.state = SEQ_LATCHED;
    xs_takeover(1'b1, 1);
    set_state(SEQ_LATCHED);
    wait_cycles(2);
    if (!status.latched || !prot.shutdown) fail("latched image did not latch protection");
    wait_cycles(100);
    if (!prot.shutdown) fail("shutdown dropped while latched");
    pulse_cmd_clear_latch();
    wait_cycles(4);
    if (status.latched || prot.shutdown) fail("clear_latch did not end a latched takeover");
    xs_mirror = '0;
  endtask

  // Uncorrectable store words
  task automatic test_store_ded();
    run_regulate();
    cfg_event = own_event(FLT_STORE_DED, 15, {STORE_COEF, 1'b0, 13'h48});
    @(negedge clk);
    cfg_event = '0;
    wait_cycles(5);
    if (hiccup_count != 0) fail("hiccup for a word in the inactive bank");
    scrub_event = own_event(FLT_STORE_DED, 15, {STORE_CFG, 1'b1, 13'h21});
    @(negedge clk);
    scrub_event = '0;
    wait_cycles(5);
    if (hiccup_count != 0) fail("hiccup for a configuration word");
    cfg_event = own_event(FLT_STORE_DED, 15, {STORE_COEF, 1'b1, 13'h41});
    @(negedge clk);
    cfg_event = '0;
    wait_cycles(5);
    if (hiccup_count != 1) fail("no hiccup for the active bank");
    expect_log(FLT_STORE_DED, 15, 0);
    expect_log(FLT_STORE_DED, 15, 1);
    expect_log(FLT_HICCUP, 15, 2);
    expect_log(FLT_STORE_DED, 15, 3);
    wait_restart();
    scrub_event = own_event(FLT_STORE_DED, 15, {STORE_COEF, 1'b1, 13'h4a});
    @(negedge clk);
    scrub_event = '0;
    wait_cycles(5);
    if (hiccup_count != 2) fail("no hiccup for the active bank from scrub");
  endtask

  // Every source at once, against the event path model
  task automatic test_events_all();
    fault_event_t raised[];
    int base;
    int raised_count;
    raised = new[NUM_SRC];
    model  = new(NUM_SRC);
    model_log.delete();
    run_regulate();
    switching = '0;

    // SHED keeps OT armed and leaves no channel to discharge through, so the
    // OV with nothing switching fails the start in the same cycle
    for (int ch = 0; ch < NUM_CH; ch++) role[ch] = ROLE_SHED;
    cfg.ot_count = 8'd1;
    cfg.uv_count = 8'd1;
    cfg.oc_total_count = 8'd1;
    cfg.ov_mv = 10'd100;
    cfg.retry_limit = 4'd0;

    // OV needs a first sample above its limit
    sample (900);

    // One cycle with every source raising: a tick for OT, a sample for the rest
    while (!tick) @(negedge clk);
    wait_cycles(CLK_PER_US - 2);
    cfg.uv_mv = 10'd1000;
    itotal = 13'sd2000;
    for (int ch = 0; ch < NUM_CH; ch++) temp[ch] = 8'd130 + 8'(ch);
    @(negedge clk);
    err_s2 = '{valid: 1'b1, seed: 1'b0, err: adc_err_t'((800 - 900) / 2)};
    for (int ch = 0; ch < NUM_CH; ch++) begin
      bal_event[ch] = own_event(ch % 2 == 0 ? FLT_OC_PHASE : FLT_NEG_CURRENT, ch, 100 + ch);
    end
    pm_event = own_event(FLT_READY, 5, 77);
    cfg_event = own_event(FLT_STORE_DED, 15, {STORE_COEF, 1'b0, 13'h44});
    scrub_event = own_event(FLT_STORE_DED, 15, {STORE_CFG, 1'b0, 13'h05});
    xs_event = own_event(FLT_XS_LINK, 15, 9);
    @(negedge clk);
    if (!tick) fail("burst missed the timebase tick");
    err_s2 = '0;
    bal_event = '0;
    pm_event = '0;
    cfg_event = '0;
    scrub_event = '0;
    xs_event = '0;
    for (int ch = 0; ch < NUM_CH; ch++) temp[ch] = 8'd60;
    wait_cycles(2 * NUM_SRC);

    // Expected raises in the specification's source order
    for (int src = 0; src < NUM_SRC; src++) raised[src] = '0;
    raised[0] = own_event(FLT_OV, 15, 900);
    raised[1] = own_event(FLT_UV, 15, 900);
    raised[2] = own_event(FLT_OC_TOTAL, 15, 2000);
    for (int ch = 0; ch < NUM_CH; ch++) raised[3+ch] = own_event(FLT_OT, ch, 130 + ch);
    raised[3+NUM_CH+1] = own_event(FLT_LATCHED, 15, 0);
    raised[3+NUM_CH+2] = own_event(FLT_START_FAIL, 15, 900);
    base = 3 + NUM_CH + 3;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      raised[base+ch] = own_event(ch % 2 == 0 ? FLT_OC_PHASE : FLT_NEG_CURRENT, ch, 100 + ch);
    end
    raised[base+NUM_CH] = own_event(FLT_READY, 5, 77);
    raised[base+NUM_CH+1] = own_event(FLT_STORE_DED, 15, {STORE_COEF, 1'b0, 13'h44});
    raised[base+NUM_CH+3] = own_event(FLT_STORE_DED, 15, {STORE_CFG, 1'b0, 13'h05});
    raised[base+NUM_CH+4] = own_event(FLT_XS_LINK, 15, 9);
    raised_count = 0;
    for (int src = 0; src < NUM_SRC; src++) if (raised[src].valid) raised_count++;
    begin
      bit drained;
      fault_event_t ev;
      model.step(raised, drained, ev);
      if (drained) model_log.push_back(ev);
      for (int src = 0; src < NUM_SRC; src++) raised[src] = '0;
      for (int i = 0; i < 2 * NUM_SRC; i++) begin
        model.step(raised, drained, ev);
        if (drained) model_log.push_back(ev);
      end
    end

    if (log_seen.size() != model_log.size() || log_seen.size() != raised_count) begin
      fail($sformatf(
           "%0d log writes, model %0d, raised %0d", log_seen.size(), model_log.size(), raised_count
           ));
    end
    for (int i = 0; i < log_seen.size() && i < model_log.size(); i++) begin
      if (log_seen[i] !== model_log[i]) begin
        fail($sformatf(
             "log %0d: %s ch %0d value %0d, model %s ch %0d value %0d",
             i,
             log_seen[i].code.name(),
             log_seen[i].channel,
             log_seen[i].value,
             model_log[i].code.name(),
             model_log[i].channel,
             model_log[i].value
             ));
      end
      if (i > 0 && log_cycle[i] != log_cycle[i-1] + 1) fail("burst not drained one per cycle");
      if (i > 0 && log_time[i] < log_time[i-1]) fail("log timestamps out of order");
    end
    $display("event burst: %0d raised in one cycle, %0d logged", raised_count, log_seen.size());
    // With nothing lost, overflow is flagged only once the log has wrapped
    if (status.fault_sticky[FLT_LOG_OVERFLOW] != (log_writes_total > LOG_DEPTH)) begin
      fail($sformatf("overflow %0b with nothing lost after %0d log writes",
                     status.fault_sticky[FLT_LOG_OVERFLOW], log_writes_total));
    end
    for (int i = 0; i < model_log.size(); i++) begin
      if (!status.fault_sticky[model_log[i].code]) begin
        fail($sformatf("sticky bit %0d low", model_log[i].code));
      end
    end

    // A source raising in the cycle its slot drains keeps both events
    log_seen.delete();
    pm_event = own_event(FLT_READY, 1, 1);
    @(negedge clk);
    pm_event = own_event(FLT_READY, 1, 2);
    @(negedge clk);
    pm_event = '0;
    wait_cycles(4);
    if (log_seen.size() != 2)
      fail($sformatf("%0d entries for two back-to-back events", log_seen.size()));
    if (status.fault_sticky[FLT_LOG_OVERFLOW] != (log_writes_total > LOG_DEPTH)) begin
      fail($sformatf("overflow %0b for a drained slot after %0d log writes",
                     status.fault_sticky[FLT_LOG_OVERFLOW], log_writes_total));
    end

    // A source raising again while its slot waits keeps the first event and counts the loss
    log_seen.delete();
    if (status.lost != '0) fail("lost count with nothing lost");
    for (int ch = 0; ch < NUM_CH; ch++) bal_event[ch] = own_event(FLT_OC_PHASE, ch, 1);
    @(negedge clk);
    for (int ch = 0; ch < NUM_CH; ch++) bal_event[ch] = '0;
    bal_event[NUM_CH-1] = own_event(FLT_OC_PHASE, NUM_CH - 1, 2);
    @(negedge clk);
    bal_event = '0;
    wait_cycles(2 * NUM_CH);
    if (log_seen.size() != NUM_CH)
      fail($sformatf("%0d entries after the overrun", log_seen.size()));
    else if (log_seen[NUM_CH-1].value != 16'd1) fail("overrun replaced the waiting event");
    for (int src = 0; src < LOST_FIELDS; src++) begin
      if (int'(status.lost[src]) != ((src == base + NUM_CH - 1) ? 1 : 0)) begin
        fail($sformatf("lost count of source %0d is %0d after the overrun", src, status.lost[src]));
      end
    end
    if (status.fault_sticky[FLT_LOG_OVERFLOW] != (log_writes_total > LOG_DEPTH))
      fail("LOG_OVERFLOW for an overrun");
  endtask

  // Repeated raises while the slots wait, counted per source
  task automatic test_events_lost();
    int base;
    int bal_src;
    int cfg_src;
    int xs_src;
    base = 3 + NUM_CH + 3;
    bal_src = base + NUM_CH - 1;
    cfg_src = base + NUM_CH + 1;
    xs_src = base + NUM_CH + 4;

    // Every balance channel raises for four cycles in a row, and the last
    // channel, configuration and the cross-strap source wait behind the others
    for (int n = 0; n < 4; n++) begin
      for (int ch = 0; ch < NUM_CH; ch++) bal_event[ch] = own_event(FLT_OC_PHASE, ch, 10 * n + ch);
      cfg_event = own_event(FLT_STORE_DED, 15, {STORE_CFG, 1'b0, 13'(n)});
      xs_event = own_event(FLT_XS_LINK, 15, n);
      @(negedge clk);
    end
    bal_event = '0;
    cfg_event = '0;
    xs_event = '0;
    wait_cycles(4 * NUM_SRC);
    $display("lost counts: bal %0d cfg %0d xs %0d, %0d entries", status.lost[bal_src],
             status.lost[cfg_src], status.lost[xs_src], log_seen.size());
    if (status.lost[base] != 3'd0) fail("balance channel 0 lost an event at the head");
    if (status.lost[bal_src] == 3'd0) fail("no lost count for the last balance channel");
    if (int'(status.lost[cfg_src]) + int'(status.lost[xs_src]) < 4)
      fail("configuration and cross-strap losses not counted");
    if (status.fault_sticky[FLT_LOG_OVERFLOW]) fail("LOG_OVERFLOW set with the log not full");
    if (log_seen.size() >= LOG_DEPTH) fail("log filled, test case too long");
    begin
      int expect_total;
      int got_total;
      expect_total = 4 * (NUM_CH + 2);
      got_total = log_seen.size();
      for (int src = 0; src < LOST_FIELDS; src++) got_total += int'(status.lost[src]);
      if (got_total != expect_total)
        fail($sformatf("%0d logged or counted, %0d raised", got_total, expect_total));
    end

    // Saturation at 7, then the clear
    for (int n = 0; n < 12; n++) begin
      for (int ch = 0; ch < NUM_CH; ch++) bal_event[ch] = own_event(FLT_OC_PHASE, ch, n);
      xs_event = own_event(FLT_XS_LINK, 15, n);
      @(negedge clk);
    end
    bal_event = '0;
    xs_event = '0;
    wait_cycles(4 * NUM_SRC);
    if (status.lost[xs_src] != 3'd7) fail($sformatf("xs lost count %0d, expected 7", status.lost[xs_src]));
    cmd.clear_counters = 1'b1;
    xs_event = own_event(FLT_XS_LINK, 15, 1);
    @(negedge clk);
    cmd.clear_counters = 1'b0;
    xs_event = '0;
    wait_cycles(4);
    if (status.lost != '0) fail("lost counts left after clear_counters");
    if (status.fault_sticky[FLT_LOG_OVERFLOW] != (log_writes_total > LOG_DEPTH))
      fail("LOG_OVERFLOW does not follow the log fill");
  endtask

  // Random events from every outside source, compared with the event path model
  task automatic test_events_random();
    fault_event_t raised[];
    int base;
    int seed;
    int percent;
    int raised_total;
    bit drained;
    fault_event_t ev;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    raised = new[NUM_SRC];
    model  = new(NUM_SRC);
    model_log.delete();
    base = 3 + NUM_CH + 3;
    raised_total = 0;

    // Rail off, so only the outside sources raise events
    for (int burst = 0; burst < 40; burst++) begin
      percent = (burst % 4 == 0) ? 60 : 4;
      repeat (200) begin
        for (int src = 0; src < NUM_SRC; src++) raised[src] = '0;
        for (int src = base; src < NUM_SRC; src++) begin
          // The fault log's own source raises only on a double error
          if (src == base + NUM_CH + 2) continue;
          if ($urandom_range(99) < percent) begin
            raised[src] = own_event(
                fault_code_e'($urandom_range(
                    FAULT_CODES - 1, 1
                )),
                $urandom_range(
                    15
                ),
                $urandom_range(
                    16'hffff)
            );
            raised_total++;
          end
        end
        for (int ch = 0; ch < NUM_CH; ch++) bal_event[ch] = raised[base+ch];
        pm_event = raised[base+NUM_CH];
        cfg_event = raised[base+NUM_CH+1];
        scrub_event = raised[base+NUM_CH+3];
        xs_event = raised[base+NUM_CH+4];
        model.step(raised, drained, ev);
        if (drained) model_log.push_back(ev);
        @(negedge clk);
      end
    end
    bal_event = '0;
    pm_event = '0;
    cfg_event = '0;
    scrub_event = '0;
    xs_event = '0;
    for (int src = 0; src < NUM_SRC; src++) raised[src] = '0;
    repeat (2 * NUM_SRC) begin
      model.step(raised, drained, ev);
      if (drained) model_log.push_back(ev);
      @(negedge clk);
    end
    wait_cycles(4);

    if (log_seen.size() != model_log.size()) begin
      fail($sformatf("%0d log writes, model %0d", log_seen.size(), model_log.size()));
    end
    for (int i = 0; i < log_seen.size() && i < model_log.size(); i++) begin
      if (log_seen[i] !== model_log[i]) begin
        fail($sformatf(
             "log %0d: %s ch %0d value %0d, model %s ch %0d value %0d",
             i,
             log_seen[i].code.name(),
             log_seen[i].channel,
             log_seen[i].value,
             model_log[i].code.name(),
             model_log[i].channel,
             model_log[i].value
             ));
        break;
      end
    end
    for (int src = 0; src < LOST_FIELDS; src++) begin
      if (int'(status.lost[src]) != ((src < NUM_SRC) ? model.lost_read(src) : 0)) begin
        fail($sformatf("lost count of source %0d is %0d, model %0d", src, status.lost[src],
                       (src < NUM_SRC) ? model.lost_read(src) : 0));
      end
    end
    if (status.fault_sticky[FLT_LOG_OVERFLOW] != (log_writes_total > LOG_DEPTH)) begin
      fail($sformatf("LOG_OVERFLOW %0b after %0d log writes", status.fault_sticky[FLT_LOG_OVERFLOW],
                     log_writes_total));
    end
    if (hiccup_count != 0 || latch_count != 0) fail("fault response with the rail off");
    $display("random events: %0d raised, %0d logged, %0d dropped by the model", raised_total,
             log_seen.size(), model.lost);
  endtask

  // Sticky bits, fault_clear and irq
  task automatic test_sticky_irq();
    pm_event = own_event(FLT_READY, 2, 1);
    @(negedge clk);
    pm_event = '0;
    wait_cycles(3);
    if (!status.fault_sticky[FLT_READY] || !irq) fail("READY sticky or irq low");
    cmd.fault_clear[FLT_READY] = 1'b1;
    @(negedge clk);
    cmd.fault_clear = '0;
    wait_cycles(2);
    if (status.fault_sticky[FLT_READY] || irq) fail("fault_clear did not clear");

    // Masked code sets the bit without irq
    pm_event = own_event(FLT_STUCK, 15, 0);
    @(negedge clk);
    pm_event = '0;
    wait_cycles(3);
    if (!status.fault_sticky[FLT_STUCK]) fail("STUCK sticky low");
    if (irq) fail("irq for a masked code");
    cfg.irq_mask[FLT_STUCK] = 1'b1;
    wait_cycles(2);
    if (!irq) fail("irq low after unmasking");

    // A set in the clear's cycle wins
    pm_event = own_event(FLT_READY, 2, 1);
    @(negedge clk);
    pm_event = '0;
    cmd.fault_clear[FLT_READY] = 1'b1;
    @(negedge clk);
    cmd.fault_clear = '0;
    wait_cycles(2);
    if (!status.fault_sticky[FLT_READY]) fail("clear in the set cycle won");
  endtask

  // One upset in one copy of each voted register, against an undisturbed run
  int trace[$];
  bit trace_on;

  always @(negedge clk) begin
    if (rst_n && trace_on) begin
      trace.push_back({prot, phase_fault, status.retry_count, status.latched, status.ov_hold});
    end
  end

  task automatic upset_run(bit inject);
    trace.delete();
    trace_on = 1'b1;
    run_regulate();
    repeat (5) sample (600);
    if (inject) force dut.u_timers_reg.copy0_q = '1;
    #1;
    if (inject) release dut.u_timers_reg.copy0_q;
    @(negedge clk);
    repeat (2) sample (600);
    if (inject) force dut.u_ctrl_reg.copy1_q = '1;
    #1;
    if (inject) release dut.u_ctrl_reg.copy1_q;
    @(negedge clk);
    repeat (4) sample (600);
    wait_restart();
    temp[0] = 8'd130;
    wait_cycles(3 * CLK_PER_US);
    if (inject) force dut.u_ot_reg.copy2_q = '1;
    #1;
    if (inject) release dut.u_ot_reg.copy2_q;
    @(negedge clk);
    wait_cycles(10 * CLK_PER_US);
    temp[0] = 8'd60;
    sample (950);
    sample (950);
    wait_cycles(10 * CLK_PER_US);
    if (inject) force dut.u_timers_reg.copy2_q = '1;
    #1;
    if (inject) release dut.u_timers_reg.copy2_q;
    @(negedge clk);
    wait_cycles(60 * CLK_PER_US);
    trace_on = 1'b0;
  endtask

  // Events waiting in their slots, undisturbed (mode 0), with one bit of one
  // copy flipped in each voted event register (mode 1), or with one bit of a
  // held value flipped (mode 2)
  int event_trace[$];
  bit event_trace_on;

  always @(negedge clk) begin
    if (rst_n && event_trace_on) event_trace.push_back({phase_fault, irq, status.fault_sticky});
  end

`define PROT_FLIP(PATH, BIT) \
  begin \
    prot_flipped = 1024'(PATH) ^ (1024'(1) << (BIT)); \
    force PATH = prot_flipped; \
  end

  logic [1023:0] prot_flipped;

  task automatic events_upset_run(int mode);
    int tag_w;
    int src_pm;
    tag_w  = $bits(dut.slot_q[0]);
    src_pm = 2 * NUM_CH + 6;
    cfg.irq_mask = '1;
    event_trace.delete();
    event_trace_on = 1'b1;
    wait_cycles(3);

    // One event from balance, the phase manager, configuration, scrub and the
    // cross-strap source in one cycle
    for (int ch = 0; ch < NUM_CH; ch++) bal_event[ch] = own_event(FLT_OC_PHASE, ch, 300 + ch);
    pm_event = own_event(FLT_READY, 5, 77);
    cfg_event = own_event(FLT_STORE_DED, 15, {STORE_COEF, 1'b0, 13'h44});
    scrub_event = own_event(FLT_STORE_DED, 15, {STORE_CFG, 1'b0, 13'h05});
    xs_event = own_event(FLT_XS_LINK, 15, 9);
    @(negedge clk);
    bal_event = '0;
    cfg_event = '0;
    scrub_event = '0;
    xs_event = '0;
    pm_event = '0;

    // Upsets while the phase manager's slot waits behind balance
    if (mode == 1) begin
      `PROT_FLIP(dut.u_slot_reg.copy0_q, src_pm * tag_w + tag_w - 1)
      `PROT_FLIP(dut.u_lost_reg.copy1_q, src_pm * LOST_COUNT_W)
      `PROT_FLIP(dut.u_sticky_reg.copy2_q, FLT_OV)
      `PROT_FLIP(dut.u_phase_fault_reg.copy1_q, 0)
      #3;
      release dut.u_slot_reg.copy0_q;
      release dut.u_lost_reg.copy1_q;
      release dut.u_sticky_reg.copy2_q;
      release dut.u_phase_fault_reg.copy1_q;
      @(negedge clk);
      if (!tmr_err) fail("event register upset not reported");
    end else if (mode == 2) begin
      `PROT_FLIP(dut.u_held_reg.copy1_q, src_pm * 16 + 3)
      `PROT_FLIP(dut.u_log_port_reg.copy2_q, 5)
      #3;
      release dut.u_held_reg.copy1_q;
      release dut.u_log_port_reg.copy2_q;
      @(negedge clk);
      if (!tmr_err) fail("held value or log port upset not reported");
    end else begin
      @(negedge clk);
    end

    // The phase manager and the cross-strap source raise again while their
    // slots wait, so both lose events
    for (int n = 0; n < 3; n++) begin
      pm_event = own_event(FLT_READY, 6, 80 + n);
      xs_event = own_event(FLT_XS_LINK, 15, 10 + n);
      @(negedge clk);
    end
    pm_event = '0;
    xs_event = '0;
    wait_cycles(3 * NUM_SRC);
    event_trace_on = 1'b0;
  endtask

`undef PROT_FLIP

  function automatic bit same_entries(fault_event_t a[$], fault_event_t b[$]);
    if (a.size() != b.size()) return 1'b0;
    foreach (a[i]) if (a[i] != b[i]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit same_trace(int a[$], int b[$]);
    if (a.size() != b.size()) return 1'b0;
    foreach (a[i]) if (a[i] != b[i]) return 1'b0;
    return 1'b1;
  endfunction

  task automatic test_upset_events();
    fault_event_t golden_log[$];
    int golden_trace[$];
    lost_count_t [LOST_FIELDS-1:0] golden_lost;
    int src_pm;
    src_pm = 2 * NUM_CH + 6;
    events_upset_run(0);
    golden_log = log_seen;
    golden_trace = event_trace;
    golden_lost = status.lost;
    if (golden_lost[src_pm] == 0 || golden_lost[src_pm+4] == 0) fail("the burst lost no event");
    if (golden_log.size() != NUM_CH + 4) fail($sformatf("%0d entries logged", golden_log.size()));

    // Voted copies: nothing may differ
    reset_dut();
    events_upset_run(1);
    if (!same_entries(log_seen, golden_log)) fail("logged entries differ after voted upsets");
    if (!same_trace(event_trace, golden_trace)) fail("sticky bits or irq differ after voted upsets");
    if (status.lost != golden_lost) fail("lost counts differ after voted upsets");

    // A held value and the log port are voted too: nothing may differ
    reset_dut();
    events_upset_run(2);
    if (!same_entries(log_seen, golden_log)) fail("logged entries differ after value upsets");
    if (!same_trace(event_trace, golden_trace)) fail("sticky bits or irq differ after value upsets");
    if (status.lost != golden_lost) fail("lost counts differ after value upsets");
  endtask

  // Host read of one log word, held until the answer
  task automatic log_read(int slot, bit word, output reg_word_t data);
    int waits;
    log_rd = '{valid: 1'b1, slot: 6'(slot), word: word};
    waits = 0;
    do begin
      @(negedge clk);
      waits++;
    end while (!log_rsp.ready && waits < 100);
    if (!log_rsp.ready) fail("log read not answered");
    data = log_rsp.data;
    log_rd = '0;
    @(negedge clk);
  endtask

  // Flip bits of a stored log word, like a struck RAM cell. The word sits in
  // the SRAM macros of the wrapper (see tk_ram_1p) when the log holds 4,096
  // bits or more and in its flop array otherwise.
  localparam int unsigned BANK_W = 64;

  logic [LOG_CODE_W-1:0] strike_mask;
  int strike_slot;
  event strike_event;

  if (LOG_CODE_W * LOG_DEPTH >= 4096) begin : g_store
    localparam int unsigned BANKS = (LOG_CODE_W + BANK_W - 1) / BANK_W;

    for (genvar slot = 0; slot < LOG_DEPTH; slot++) begin : g_strike
      for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
        logic [BANK_W-1:0] struck;

        always @(strike_event) begin
          if (strike_slot == slot) begin
            struck = dut.u_log.u_ram.g_macro.g_bank[bank].u_sram.memory[slot] ^
                BANK_W'((BANKS * BANK_W)'(strike_mask) >> (bank * BANK_W));
            force dut.u_log.u_ram.g_macro.g_bank[bank].u_sram.memory[slot] = struck;
            #1 release dut.u_log.u_ram.g_macro.g_bank[bank].u_sram.memory[slot];
          end
        end
      end
    end

  end else begin : g_store
    for (genvar slot = 0; slot < LOG_DEPTH; slot++) begin : g_strike
      logic [LOG_CODE_W-1:0] struck;

      always @(strike_event) begin
        if (strike_slot == slot) begin
          struck = dut.u_log.u_ram.g_flop.mem[slot] ^ strike_mask;
          force dut.u_log.u_ram.g_flop.mem[slot] = struck;
          #1 release dut.u_log.u_ram.g_flop.mem[slot];
        end
      end
    end
  end

  task automatic strike_log(int slot, logic [LOG_CODE_W-1:0] mask);
    strike_slot = slot;
    strike_mask = mask;
    ->strike_event;
    #2;
  endtask

  // Drained events read back from the log, and a double error in a log word
  // raised as an event of its own
  task automatic test_log();
    reg_word_t word0;
    reg_word_t word1;
    reg_word_t expect1;
    for (int n = 0; n < 8; n++) begin
      pm_event = own_event(FLT_READY, n, 100 + n);
      @(negedge clk);
      pm_event = '0;
      wait_cycles(1 + n * 7);
    end
    wait_cycles(4);
    if (log_seen.size() != 8) fail($sformatf("%0d entries drained", log_seen.size()));
    if (status.log.count != 8 || status.log.wr_ptr != 8 || status.log.overflow != 0) begin
      fail($sformatf("log status %p after 8 entries", status.log));
    end
    for (int n = 0; n < 8 && n < log_seen.size(); n++) begin
      log_read(n, 1'b0, word0);
      log_read(n, 1'b1, word1);
      expect1 = {7'd0, 5'(FLT_READY), 4'(n), 16'(100 + n)};
      if (word0 != log_time[n] || word1 != expect1) begin
        fail($sformatf("slot %0d reads %h %h, expected %h %h", n, word0, word1, log_time[n], expect1));
      end
    end

    // Two flipped bits in slot 3: flagged on the read and raised through the drain
    strike_log(3, LOG_CODE_W'(64'h0000_0100_0000_0010));
    log_read(3, 1'b1, word1);
    wait_cycles(4);
    if (!word1[31]) fail("double error not flagged in word 1");
    if (log_seen.size() != 9) begin
      fail($sformatf("%0d entries after the double error", log_seen.size()));
    end else if (log_seen[8] != own_event(FLT_STORE_DED, 15, {STORE_LOG, 8'd0, 6'd3})) begin
      fail($sformatf("double error logged as %p", log_seen[8]));
    end
    if (!status.fault_sticky[FLT_STORE_DED]) fail("STORE_DED sticky bit low");
    if (hiccup_count != 0) fail("hiccup for a log word");

    // One flipped bit in slot 5, repaired by a scrub step
    strike_log(5, LOG_CODE_W'(64'h0000_0000_0040_0000));
    log_scrub_req = 1'b1;
    log_scrub_addr = 6'd5;
    @(negedge clk);
    log_scrub_req = 1'b0;
    @(negedge clk);
    if (!log_scrub_rsp.done || !log_scrub_rsp.corrected) fail("scrub step did not correct slot 5");
    log_read(5, 1'b1, word1);
    if (word1 != {7'd0, 5'(FLT_READY), 4'd5, 16'd105}) fail("slot 5 after the repair");
    log_scrub_req = 1'b1;
    @(negedge clk);
    log_scrub_req = 1'b0;
    @(negedge clk);
    if (!log_scrub_rsp.done || log_scrub_rsp.corrected) fail("slot 5 not clean after the repair");
  endtask

  // Host reads during an event stream that writes the log in every cycle
  task automatic test_log_read_stream();
    int pm_src;
    int raised;
    int reads_done;
    int worst;
    bit streaming;
    pm_src = 3 + NUM_CH + 3 + NUM_CH;
    raised = 0;
    reads_done = 0;
    worst = 0;
    streaming = 1'b1;
    fork
      begin
        for (int n = 0; n < 400; n++) begin
          pm_event = own_event(FLT_READY, 1, n);
          raised++;
          @(negedge clk);
        end
        pm_event = '0;
        streaming = 1'b0;
      end
      begin
        wait_cycles(40);
        for (int r = 0; r < 6; r++) begin
          int waits;
          log_rd = '{valid: 1'b1, slot: 6'(r), word: 1'b1};
          waits = 0;
          do begin
            @(negedge clk);
            waits++;
          end while (!log_rsp.ready && waits < 100);
          log_rd = '0;
          if (!log_rsp.ready) fail($sformatf("read %0d not answered in 100 cycles", r));
          else reads_done++;
          if (waits > worst) worst = waits;
          if (waits > 3) fail($sformatf("read %0d answered %0d cycles after its request", r, waits));
          wait_cycles(30 + r);
        end
      end
    join
    wait_cycles(10);
    $display("log reads in a stream: %0d answered, longest %0d cycles, %0d logged, %0d lost",
             reads_done, worst, log_seen.size(), status.lost[pm_src]);
    if (reads_done != 6) fail("not every read answered");
    if (log_seen.size() + int'(status.lost[pm_src]) != raised) begin
      fail($sformatf("%0d raised, %0d logged and %0d counted lost", raised, log_seen.size(),
                     status.lost[pm_src]));
    end
    for (int i = 1; i < log_seen.size(); i++) begin
      if (log_seen[i].value <= log_seen[i-1].value) fail("stream logged out of order");
    end
  endtask

  task automatic test_upset();
    int golden[$];
    upset_run(1'b0);
    golden = trace;
    reset_dut();
    upset_run(1'b1);
    if (trace.size() != golden.size()) begin
      fail($sformatf("trace length %0d, undisturbed %0d", trace.size(), golden.size()));
    end else begin
      for (int i = 0; i < trace.size(); i++) begin
        if (trace[i] != golden[i]) begin
          fail($sformatf("trace differs at %0d: %0h, undisturbed %0h", i, trace[i], golden[i]));
          break;
        end
      end
    end
    if (hiccup_count != 2)
      fail($sformatf("%0d hiccups in the upset run, expected 2", hiccup_count));
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    trace_on = 1'b0;
    event_trace_on = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "ov";
    reset_dut();
    case (test_name)
      "ov": test_ov();
      "ov_start_fail": test_ov_start_fail();
      "ov_discharge": test_ov_discharge();
      "start_timeout": test_start_timeout();
      "uv": test_uv();
      "oc_total": test_oc_total();
      "ot": test_ot();
      "retry_latch": test_retry_latch();
      "retry_clear": test_retry_clear();
      "xs_retry": test_xs_retry();
      "store_ded": test_store_ded();
      "events_all": test_events_all();
      "events_lost": test_events_lost();
      "sticky_irq": test_sticky_irq();
      "events_random": test_events_random();
      "upset": test_upset();
      "upset_events": test_upset_events();
      "log": test_log();
      "log_read_stream": test_log_read_stream();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    wait_cycles(10);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "%s failed", test_name);
    end
    $finish;
  end

endmodule

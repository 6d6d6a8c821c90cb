// Unit testbench for the phase manager
`timescale 1ns / 1ps

module tb_phase_mgr;
  import tk_pkg::*;

  parameter int unsigned NUM_CH = LARGE_NUM_CH;

  localparam int unsigned PERIOD = 64;
  localparam int unsigned READY_DELAY = 150;
  localparam int unsigned READY_HOLD = 40;
  localparam int unsigned WATCHDOG = 400000;
  localparam int unsigned FIRST_SPARE = (NUM_CH == SMALL_NUM_CH) ? 3 : 6;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  cfg_phase_t cfg;
  host_cmd_t cmd;
  seq_ctrl_t seq;
  seq_status_t seq_status;
  logic [NUM_CH-1:0] ready;
  logic tick_us;
  itot_t itotal;
  logic [NUM_CH-1:0] bal_fault;
  logic [NUM_CH-1:0] prot_fault;
  logic period_tick;
  err_sample_t err_s2;
  duty_preload_t duty_s6;
  trans_ctrl_t trans;

  role_e [NUM_CH-1:0] role;
  logic [NUM_CH-1:0] bias;
  logic [3:0] n_active;
  pm_dpwm_t dpwm_ctrl;
  logic vloop_hold;
  duty_preload_t preload;
  fault_event_t event_out;
  logic last_phase;
  logic phases_ready;
  pm_status_t status;
  logic tmr_err;
  xs_ctrl_t xs_ctrl;
  xs_mirror_t xs_mirror;
  pm_xs_state_t xs_state;

  tk_phase_mgr #(
      .NUM_CH(NUM_CH)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_pm_cfg(cfg),
      .cfg_all_cmd(cmd),
      .seq_all_ctrl(seq),
      .seq_all_status(seq_status),
      .sync_all_ready(ready),
      .tb_all_tick_us(tick_us),
      .bal_all_itotal(itotal),
      .bal_pm_phase_fault(bal_fault),
      .prot_pm_phase_fault(prot_fault),
      .dpwm_all_period_tick(period_tick),
      .vloop_all_err_s2(err_s2),
      .vloop_dpwm_duty_s6(duty_s6),
      .trans_all_ctrl(trans),
      .xs_all_ctrl(xs_ctrl),
      .xs_all_mirror(xs_mirror),
      .pm_all_role(role),
      .pm_all_bias_en(bias),
      .pm_dpwm_n_active(n_active),
      .pm_dpwm_ctrl(dpwm_ctrl),
      .pm_vloop_hold(vloop_hold),
      .pm_vloop_preload(preload),
      .pm_prot_event(event_out),
      .pm_prot_last_phase(last_phase),
      .pm_seq_phases_ready(phases_ready),
      .pm_cfg_status(status),
      .pm_xs_state(xs_state),
      .pm_scrub_tmr_err(tmr_err)
  );

  always #6.25 clk = ~clk;

  // Clock-derived ticks
  int unsigned cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  assign period_tick = (cycle % PERIOD) == 0;
  assign tick_us = (cycle % CLK_PER_US) == 0;

  // Stage ready model
  int unsigned bias_on_cycles[NUM_CH];
  int unsigned bias_off_cycles[NUM_CH];
  logic [NUM_CH-1:0] ready_kill;
  logic [NUM_CH-1:0] ready_never;

  always @(posedge clk) begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (bias[ch]) begin
        bias_on_cycles[ch]  <= bias_on_cycles[ch] + 1;
        bias_off_cycles[ch] <= 0;
      end else begin
        bias_off_cycles[ch] <= bias_off_cycles[ch] + 1;
        if (bias_off_cycles[ch] >= READY_HOLD) begin
          bias_on_cycles[ch] <= 0;
        end
      end
    end
  end

  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      ready[ch] = (bias_on_cycles[ch] >= READY_DELAY) && !ready_kill[ch] && !ready_never[ch];
    end
  end

  // Events seen
  int unsigned event_count;
  fault_event_t event_log[$];

  always @(posedge clk) begin
    if (event_out.valid) begin
      event_log.push_back(event_out);
    end
  end

  // Checking
  int unsigned errors = 0;
  string test_name;

  task automatic fail(input string msg);
    errors++;
    $error("%0t %s: %s", $time, test_name, msg);
  endtask

  task automatic step(input int unsigned count = 1);
    repeat (count) @(posedge clk);
    #1;
  endtask

  // Period decisions land one cycle after the tick
  task automatic wait_tick();
    @(posedge clk iff period_tick);
    step();
  endtask

  function automatic string role_text(input role_e r);
    case (r)
      ROLE_OFF: return "OFF";
      ROLE_SPARE: return "SPARE";
      ROLE_WAKING: return "WAKING";
      ROLE_JOINING: return "JOINING";
      ROLE_ACTIVE: return "ACTIVE";
      ROLE_SHED: return "SHED";
      ROLE_RETIRED: return "RETIRED";
      default: return "?";
    endcase
  endfunction

  function automatic logic powered(input role_e r);
    return r inside {ROLE_WAKING, ROLE_JOINING, ROLE_ACTIVE, ROLE_SHED};
  endfunction

  task automatic expect_roles(input string tag, input role_e expected[NUM_CH]);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (role[ch] !== expected[ch]) begin
        fail($sformatf(
             "%s: channel %0d is %s, expected %s",
             tag,
             ch,
             role_text(
                 role[ch]
             ),
             role_text(
                 expected[ch]
             )
             ));
      end
    end
  endtask

  task automatic expect_n(input string tag, input int unsigned expected);
    if (n_active !== 4'(expected)) begin
      fail($sformatf("%s: N is %0d, expected %0d", tag, n_active, expected));
    end
  endtask

  task automatic expect_role(input string tag, input int unsigned ch, input role_e expected);
    if (role[ch] !== expected) begin
      fail($sformatf(
           "%s: channel %0d is %s, expected %s", tag, ch, role_text(role[ch]), role_text(expected)
           ));
    end
  endtask

  // Invariants checked every cycle, independent of the scenario
  role_e [NUM_CH-1:0] role_prev;
  logic rst_prev_n = 1'b0;
  logic takeover_prev = 1'b0;

  always @(negedge clk) begin
    if (rst_n) begin
      int unsigned counted;
      logic waking_prev;
      logic active_prev;
      counted = 0;
      waking_prev = 1'b0;
      active_prev = 1'b0;
      for (int ch = 0; ch < NUM_CH; ch++) begin
        waking_prev = waking_prev || (role_prev[ch] == ROLE_WAKING);
        active_prev = active_prev || (role_prev[ch] == ROLE_ACTIVE);
      end
      if (rst_prev_n && (phases_ready !== (!waking_prev && active_prev && !takeover_prev))) begin
        fail($sformatf("phases_ready %b does not follow the roles of the cycle before", phases_ready
             ));
      end
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (role[ch] inside {ROLE_ACTIVE, ROLE_JOINING}) begin
          counted++;
        end
        if (bias[ch] !== powered(role[ch])) begin
          fail($sformatf("bias of channel %0d is %b with role %s", ch, bias[ch], role_text(role[ch])
               ));
        end
      end
      if (n_active !== 4'(counted)) begin
        fail($sformatf("N %0d differs from the role count %0d", n_active, counted));
      end
    end
    role_prev  = role;
    rst_prev_n = rst_n;
    takeover_prev = xs_ctrl.takeover;
  end

  // Stimulus helpers
  task automatic set_defaults();
    cfg = '0;
    cfg.active_count = (NUM_CH == SMALL_NUM_CH) ? 4'd3 : 4'd6;
    cfg.spare_count = (NUM_CH == SMALL_NUM_CH) ? 2'd1 : 2'd2;
    cfg.n_max = 4'(NUM_CH);
    cfg.dwell_periods = 8'd4;
    cfg.ready_timeout_us = 12'd20;
    cfg.shed_en = 1'b0;
    cfg.skip_en = 1'b0;
    cfg.i_add = 10'd160;
    cfg.i_shed = 10'd100;
    cfg.skip_thr = 10'd40;
    cfg.skip_on = 8'd24;
    cfg.skip_band = 9'd4;
    cfg.skip_exit = 4'd4;
    cfg.join_rate = 8'd64;
    cfg.vin_recip = 16'd40265;
    cmd = '0;
    seq = '0;
    seq.state = SEQ_OFF;
    seq.hold = 1'b1;
    seq_status = '0;
    seq_status.ref_mv = 10'd800;
    itotal = '0;
    bal_fault = '0;
    prot_fault = '0;
    err_s2 = '0;
    duty_s6 = '0;
    trans = '0;
    ready_kill = '0;
    ready_never = '0;
    xs_ctrl = '0;
    xs_mirror = '0;
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    step(3);
    rst_n = 1'b1;
    step(2);
  endtask

  // Expected initial roles, from the configuration rule
  function automatic void initial_roles(output role_e expected[NUM_CH], input int unsigned active,
                                        input int unsigned spares, input logic [NUM_CH-1:0] retired,
                                        input role_e first);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (retired[ch]) begin
        expected[ch] = ROLE_RETIRED;
      end else if (ch < active) begin
        expected[ch] = first;
      end else if (ch < active + spares) begin
        expected[ch] = ROLE_SPARE;
      end else begin
        expected[ch] = ROLE_OFF;
      end
    end
  endfunction

  // Start the rail and bring the primaries to ACTIVE in PREBIAS
  task automatic start_rail();
    role_e expected[NUM_CH];
    seq.state = SEQ_PREBIAS;
    step();
    initial_roles(expected, cfg.active_count, cfg.spare_count, '0, ROLE_WAKING);
    expect_roles("after start", expected);
    expect_n("after start", 0);
    if (phases_ready) fail("phases ready while waking");
    wait (phases_ready === 1'b1);
    #1;
    initial_roles(expected, cfg.active_count, cfg.spare_count, '0, ROLE_ACTIVE);
    expect_roles("primaries ready", expected);
  endtask

  task automatic run_rail();
    seq.state = SEQ_REGULATE;
    seq.run   = 1'b1;
    seq.hold  = 1'b0;
    step();
  endtask

  task automatic send_sample(input int err, input int unsigned duty);
    err_s2.valid = 1'b1;
    err_s2.seed = 1'b0;
    err_s2.err = adc_err_t'(err);
    duty_s6.valid = 1'b1;
    duty_s6.duty = duty_t'(duty);
    step();
    err_s2  = '0;
    duty_s6 = '0;
  endtask

  // Pre-bias duty from the specification: the sensed output voltage, floored
  // at zero, times vin_recip over 2^16, rounded down
  function automatic int unsigned prebias_duty(input int ref_mv, input int err,
                                               input int unsigned recip);
    longint vout;
    vout = longint'(ref_mv) - 2 * longint'(err);
    if (vout < 0) vout = 0;
    return int'((vout * longint'(recip)) >>> 16);
  endfunction

  // Decisions from the first one after joining until ACTIVE, for a constant common duty
  function automatic int unsigned join_decisions(input int unsigned start, input int unsigned rate,
                                                 input int unsigned common);
    int unsigned duty;
    duty = start;
    for (int unsigned k = 1; k < 4096; k++) begin
      if (duty >= common) return k;
      duty = (duty + rate > 4095) ? 4095 : duty + rate;
    end
    return 4096;
  endfunction

  task automatic wait_cycle_in_period(input int unsigned phase);
    do step(); while ((cycle % PERIOD) != phase);
  endtask

  // Force one copy of a voted register for one cycle
  `define UPSET_COPY(path, value) \
    force path = value; \
    step(); \
    release path;

  // Scenarios
  task automatic test_init();
    role_e expected[NUM_CH];
    int unsigned active;
    int unsigned spares;

    start_rail();
    expect_n("init", cfg.active_count);
    if (status.spares_left != 2'(cfg.spare_count)) fail("spares_left after init");

    // Back at OFF every bias drops
    seq.state = SEQ_OFF;
    step();
    for (int ch = 0; ch < NUM_CH; ch++) expected[ch] = ROLE_OFF;
    expect_roles("back at OFF", expected);
    if (bias != '0) fail("bias left on at OFF");

    // Counts beyond the build are clamped
    cfg.active_count = 4'(NUM_CH - 1);
    cfg.spare_count  = 2'd2;
    step(READY_HOLD + 2);
    seq.state = SEQ_PREBIAS;
    step();
    active = NUM_CH - 1;
    spares = 1;
    initial_roles(expected, active, spares, '0, ROLE_WAKING);
    expect_roles("clamped start", expected);
    seq.state = SEQ_OFF;
    step();
  endtask

  task automatic test_retire_running();
    role_e expected[NUM_CH];
    int unsigned n_before;
    int unsigned spare_ch;
    int unsigned fault_ch;

    start_rail();
    run_rail();
    n_before = cfg.active_count;
    spare_ch = cfg.active_count;
    fault_ch = 1;

    // Running channel retires in one cycle
    bal_fault[fault_ch] = 1'b1;
    step();
    bal_fault = '0;
    expect_role("retire running", fault_ch, ROLE_RETIRED);
    expect_n("retire running", n_before - 1);
    if (bias[fault_ch]) fail("bias still on after retirement");

    // Lowest spare wakes next
    step();
    expect_role("spare wakes", spare_ch, ROLE_WAKING);
    if (!bias[spare_ch]) fail("spare bias off while waking");

    // Ready, then JOINING at a period tick with N back up, the ramp starting
    // from the pre-bias duty of the latest sample (600 mV sensed)
    send_sample(100, 700);
    wait (ready[spare_ch] === 1'b1);
    wait_tick();
    expect_role("spare joins", spare_ch, ROLE_JOINING);
    expect_n("spare joins", n_before);
    if (!dpwm_ctrl.join_valid) fail("join_valid low while joining");
    if (dpwm_ctrl.join_duty !== duty_t'(prebias_duty(800, 100, cfg.vin_recip)))
      fail($sformatf("join ramp starts at %0d", dpwm_ctrl.join_duty));

    // Ramp reaches the common duty, then ACTIVE
    begin
      int unsigned start;
      int unsigned done_at;
      start   = prebias_duty(800, 100, cfg.vin_recip);
      done_at = join_decisions(start, cfg.join_rate, 700);
      for (int unsigned k = 1; k <= done_at; k++) begin
        wait_tick();
        if (k < done_at) begin
          expect_role("ramping", spare_ch, ROLE_JOINING);
          if (dpwm_ctrl.join_duty !== duty_t'(start + k * cfg.join_rate)) begin
            fail($sformatf("join duty %0d after %0d periods", dpwm_ctrl.join_duty, k));
          end
        end
      end
    end
    expect_role("spare active", spare_ch, ROLE_ACTIVE);
    expect_n("spare active", n_before);
    if (dpwm_ctrl.join_valid) fail("join_valid high after the join");
  endtask

  // A join rate of 0 ramps by 1 duty LSB per decision and the join ends
  task automatic test_join_rate_zero();
    int unsigned spare_ch;
    int unsigned fault_ch;
    int unsigned start;
    int unsigned common;
    int unsigned done_at;

    cfg.join_rate = 8'd0;
    start_rail();
    run_rail();
    spare_ch = cfg.active_count;
    fault_ch = 1;
    bal_fault[fault_ch] = 1'b1;
    step();
    bal_fault = '0;
    step();
    expect_role("spare wakes", spare_ch, ROLE_WAKING);

    start  = prebias_duty(800, 100, cfg.vin_recip);
    common = start + 5;
    send_sample(100, common);
    wait (ready[spare_ch] === 1'b1);
    wait_tick();
    expect_role("spare joins", spare_ch, ROLE_JOINING);
    if (dpwm_ctrl.join_duty !== duty_t'(start))
      fail($sformatf("join ramp starts at %0d, expected %0d", dpwm_ctrl.join_duty, start));

    done_at = join_decisions(start, 1, common);
    for (int unsigned k = 1; k <= done_at; k++) begin
      wait_tick();
      if (k < done_at) begin
        expect_role("ramping", spare_ch, ROLE_JOINING);
        if (dpwm_ctrl.join_duty !== duty_t'(start + k)) begin
          fail($sformatf("join duty %0d after %0d decisions, expected %0d", dpwm_ctrl.join_duty, k,
                         start + k));
        end
      end
    end
    expect_role("join done", spare_ch, ROLE_ACTIVE);
    if (dpwm_ctrl.join_valid) fail("join_valid high after the join");
  endtask

  task automatic test_retire_waking_joining();
    int unsigned n_before;
    int unsigned first_spare;

    if (cfg.spare_count < 2) begin
      cfg.spare_count  = 2'd2;
      cfg.active_count = 4'(NUM_CH - 2);
    end
    start_rail();
    run_rail();
    n_before = cfg.active_count;
    first_spare = cfg.active_count;

    // Fault a running channel to start a swap
    prot_fault[0] = 1'b1;
    step();
    prot_fault = '0;
    expect_n("first fault", n_before - 1);
    step();
    expect_role("spare waking", first_spare, ROLE_WAKING);

    // The waking spare faults too and the next one wakes
    prot_fault[first_spare] = 1'b1;
    step();
    prot_fault = '0;
    expect_role("waking retired", first_spare, ROLE_RETIRED);
    if (bias[first_spare]) fail("waking spare keeps bias");
    expect_n("waking retired", n_before - 1);
    step();
    expect_role("second spare waking", first_spare + 1, ROLE_WAKING);

    // It joins, then loses ready while joining
    wait (ready[first_spare+1] === 1'b1);
    wait_tick();
    expect_role("second spare joins", first_spare + 1, ROLE_JOINING);
    expect_n("second spare joins", n_before);
    event_log.delete();
    ready_kill[first_spare+1] = 1'b1;
    step();
    expect_role("joining retired", first_spare + 1, ROLE_RETIRED);
    expect_n("joining retired", n_before - 1);
    step(3);
    if (event_log.size() != 2) begin
      fail($sformatf(
           "%0d events after the joiner's fault, expected READY and SPARE_EXHAUSTED",
           event_log.size()
           ));
    end else begin
      if (event_log[0].code != FLT_READY || event_log[0].channel != 4'(first_spare + 1) ||
          event_log[0].value[0] != 1'b0 || event_log[0].value[6:4] != 3'(ROLE_JOINING)) begin
        fail("READY event fields");
      end
      if (event_log[1].code != FLT_SPARE_EXHAUSTED) fail("SPARE_EXHAUSTED missing");
    end
  endtask

  task automatic test_two_faults();
    int unsigned n_before;
    int unsigned first_spare;
    int unsigned ready_events;
    int unsigned exhausted_events;

    start_rail();
    run_rail();
    n_before = cfg.active_count;
    first_spare = cfg.active_count;

    // Two ready losses in one cycle, two events in channel order
    event_log.delete();
    ready_kill[0] = 1'b1;
    ready_kill[1] = 1'b1;
    step();
    expect_role("two ready losses", 0, ROLE_RETIRED);
    expect_role("two ready losses", 1, ROLE_RETIRED);
    expect_n("two ready losses", n_before - 2);
    step();
    expect_role("first spare wakes", first_spare, ROLE_WAKING);
    step(4);
    ready_events = 0;
    foreach (event_log[i]) begin
      if (event_log[i].code == FLT_READY) begin
        if (event_log[i].channel != 4'(ready_events)) fail("READY event order");
        ready_events++;
      end
    end
    if (ready_events != 2) fail($sformatf("%0d READY events, expected 2", ready_events));

    // A running and a waking channel fault in one cycle
    event_log.delete();
    bal_fault[2] = 1'b1;
    prot_fault[first_spare] = 1'b1;
    step();
    bal_fault  = '0;
    prot_fault = '0;
    expect_role("running and waking", 2, ROLE_RETIRED);
    expect_role("running and waking", first_spare, ROLE_RETIRED);
    expect_n("running and waking", n_before - 3);

    // Wake-ups run one at a time, then the pool runs dry
    step(2);
    if (cfg.spare_count >= 2) begin
      expect_role("next spare", first_spare + 1, ROLE_WAKING);
      wait (role[first_spare+1] == ROLE_ACTIVE);
      expect_n("after the second swap", n_before - 2);
    end
    step(4);
    exhausted_events = 0;
    foreach (event_log[i]) begin
      if (event_log[i].code == FLT_SPARE_EXHAUSTED) exhausted_events++;
    end
    if (exhausted_events != 1) begin
      fail($sformatf("%0d SPARE_EXHAUSTED events, expected 1", exhausted_events));
    end
  endtask

  task automatic test_nmax();
    int unsigned n_before;
    role_e expected[NUM_CH];

    start_rail();
    run_rail();
    n_before  = cfg.active_count;

    // Lower the limit, the highest channels shed at the next tick
    cfg.n_max = 4'(n_before - 2);
    wait_tick();
    initial_roles(expected, cfg.active_count, cfg.spare_count, '0, ROLE_ACTIVE);
    expected[n_before-1] = ROLE_SHED;
    expected[n_before-2] = ROLE_SHED;
    expect_roles("n_max lowered", expected);
    expect_n("n_max lowered", n_before - 2);
    if (!bias[n_before-1]) fail("SHED channel lost bias");

    // Raise it, they come back lowest first, one per tick
    cfg.n_max = 4'(NUM_CH);
    wait_tick();
    expected[n_before-2] = ROLE_ACTIVE;
    expect_roles("first add back", expected);
    wait_tick();
    expected[n_before-1] = ROLE_ACTIVE;
    expect_roles("second add back", expected);
    expect_n("n_max raised", n_before);

    // A limit of zero keeps one phase
    cfg.n_max = 4'd0;
    wait_tick();
    expect_n("n_max zero", 1);
    expect_role("n_max zero", 0, ROLE_ACTIVE);
  endtask

  task automatic test_rescue();
    start_rail();
    run_rail();
    cfg.n_max = 4'd1;
    wait_tick();
    expect_n("one phase", 1);
    if (last_phase) fail("last_phase high with ready SHED channels");

    // The only running phase faults, the lowest ready SHED takes over in the same cycle
    bal_fault[0] = 1'b1;
    step();
    bal_fault = '0;
    expect_role("rescue", 0, ROLE_RETIRED);
    expect_role("rescue", 1, ROLE_ACTIVE);
    expect_n("rescue", 1);

    // Two faults at once, including the lowest SHED
    prot_fault[1] = 1'b1;
    prot_fault[2] = 1'b1;
    step();
    prot_fault = '0;
    expect_role("double rescue", 1, ROLE_RETIRED);
    expect_role("double rescue", 2, ROLE_RETIRED);
    if (NUM_CH == LARGE_NUM_CH) begin
      expect_role("double rescue", 3, ROLE_ACTIVE);
      expect_n("double rescue", 1);
    end else begin
      // Nothing left to rescue in the small build, the spare is woken instead
      expect_n("nothing to rescue", 0);
      step();
      expect_role("spare after the last phase", 3, ROLE_WAKING);
      if (!last_phase) fail("last_phase low with no phase left");
    end

    // A SHED channel without ready is never chosen
    if (NUM_CH == LARGE_NUM_CH) begin
      ready_kill[4] = 1'b1;
      bal_fault[3]  = 1'b1;
      step();
      bal_fault  = '0;
      ready_kill = '0;
      expect_role("rescue skips unready", 4, ROLE_RETIRED);
      expect_role("rescue skips unready", 5, ROLE_ACTIVE);
      expect_n("rescue skips unready", 1);
      step();
      if (!last_phase) fail("last_phase low with no SHED channel left");
    end
  endtask

  task automatic test_clear();
    role_e expected[NUM_CH];
    start_rail();
    run_rail();
    cfg.spare_count = 2'd0;
    bal_fault[2] = 1'b1;
    step();
    bal_fault = '0;
    expect_role("retire for clear", 2, ROLE_RETIRED);
    step(READY_HOLD + 2);

    // Clear while the rail runs gives a spare
    cmd.clear_retired[2] = 1'b1;
    step();
    cmd = '0;
    expect_role("clear while running", 2, ROLE_SPARE);

    // RETIRED survives OFF and a restart, a clear at OFF gives OFF
    bal_fault[1] = 1'b1;
    step();
    bal_fault = '0;
    seq = '0;
    seq.state = SEQ_OFF;
    step();
    expect_role("retired at OFF", 1, ROLE_RETIRED);
    step(READY_HOLD + 2);
    seq.state = SEQ_PREBIAS;
    step();
    initial_roles(expected, cfg.active_count, cfg.spare_count, NUM_CH'(2), ROLE_WAKING);
    expect_roles("restart with a retired channel", expected);
    seq.state = SEQ_OFF;
    step();
    cmd.clear_retired[1] = 1'b1;
    step();
    cmd = '0;
    expect_role("clear at OFF", 1, ROLE_OFF);
  endtask

  task automatic test_timeout();
    int unsigned start_cycle;
    int unsigned retire_cycle;
    int unsigned spare_ch;

    spare_ch = cfg.active_count;
    ready_never[1] = 1'b1;
    seq.state = SEQ_PREBIAS;
    step();
    start_cycle = cycle;
    event_log.delete();
    wait (role[1] == ROLE_RETIRED);
    retire_cycle = cycle;
    #1;

    // Window of one microsecond tick
    if ((retire_cycle - start_cycle) > cfg.ready_timeout_us * CLK_PER_US + 2 ||
        (retire_cycle - start_cycle) + CLK_PER_US < cfg.ready_timeout_us * CLK_PER_US) begin
      fail($sformatf(
           "ready timeout after %0d cycles for %0d us",
           retire_cycle - start_cycle,
           cfg.ready_timeout_us
           ));
    end
    step(3);
    if (event_log.size() < 1 || event_log[0].code != FLT_READY || event_log[0].channel != 4'd1 ||
        event_log[0].value[0] != 1'b1 || event_log[0].value[6:4] != 3'(ROLE_WAKING)) begin
      fail("timeout event");
    end

    // The spare replaces the primary before the rail reports ready
    expect_role("spare for the timeout", spare_ch, ROLE_WAKING);
    if (phases_ready) fail("phases ready while a spare wakes");
    wait (phases_ready === 1'b1);
    #1;
    expect_role("spare active at start", spare_ch, ROLE_ACTIVE);
    expect_n("after the timeout swap", cfg.active_count);
  endtask

  task automatic test_upset();
    int unsigned spare_ch;
    start_rail();
    run_rail();

    // One copy of a running channel's role
    `UPSET_COPY(dut.g_chan[2].u_role.copy1_q, 3'(ROLE_RETIRED))
    expect_role("role upset masked", 2, ROLE_ACTIVE);
    expect_n("role upset masked", cfg.active_count);
    if (!tmr_err) fail("tmr error not reported");
    step();
    if (dut.g_chan[2].u_role.copy1_q !== 3'(ROLE_ACTIVE)) fail("role copy not repaired");
    step();
    if (tmr_err) fail("tmr error stays after repair");

    // The role output is the vote, so no single flop moves it. Each copy in
    // turn is held wrong for two cycles.
    for (int copy = 0; copy < 3; copy++) begin
      case (copy)
        0: force dut.g_chan[1].u_role.copy0_q = 3'(ROLE_RETIRED);
        1: force dut.g_chan[1].u_role.copy1_q = 3'(ROLE_OFF);
        default: force dut.g_chan[1].u_role.copy2_q = 3'(ROLE_SPARE);
      endcase
      repeat (2) begin
        #1;
        expect_role("role output with one copy upset", 1, ROLE_ACTIVE);
        if (bias[1] !== 1'b1) fail("bias dropped with one role copy upset");
        step();
      end
      release dut.g_chan[1].u_role.copy0_q;
      release dut.g_chan[1].u_role.copy1_q;
      release dut.g_chan[1].u_role.copy2_q;
      step(2);
      expect_role("role copy repaired", 1, ROLE_ACTIVE);
    end

    // One copy of a waking spare's ready timer
    spare_ch = cfg.active_count;
    bal_fault[0] = 1'b1;
    step();
    bal_fault = '0;
    step();
    expect_role("spare waking for upset", spare_ch, ROLE_WAKING);
    `UPSET_COPY(dut.g_chan[FIRST_SPARE].u_timer.copy0_q, 12'hfff)
    step();
    expect_role("timer upset masked", spare_ch, ROLE_WAKING);

    // One copy of the spare demand
    `UPSET_COPY(dut.u_demand.copy2_q, 4'hf)
    step(2);
    if (NUM_CH == LARGE_NUM_CH) expect_role("demand upset masked", spare_ch + 1, ROLE_SPARE);
    wait (role[spare_ch] == ROLE_ACTIVE);
    step(2);
    if (NUM_CH == LARGE_NUM_CH) expect_role("no extra wake", spare_ch + 1, ROLE_SPARE);

    // One copy of the period decision flags, away from a tick
    begin
      role_e snapshot[NUM_CH];
      // With no dwell, a spurious decision on light load would shed at once
      cfg.shed_en = 1'b1;
      cfg.dwell_periods = 8'd0;
      itotal = '0;
      @(posedge clk iff (cycle % PERIOD) == PERIOD / 2);
      #1;
      for (int ch = 0; ch < NUM_CH; ch++) snapshot[ch] = role[ch];
      `UPSET_COPY(dut.u_flags.copy1_q, 5'b10100)
      step(2);
      expect_roles("decision flags upset masked", snapshot);
    end
  endtask

  task automatic test_shed_add();
    int unsigned n_before;
    int unsigned shed_tick;
    start_rail();
    run_rail();
    n_before = cfg.active_count;
    cfg.shed_en = 1'b1;

    // Light load: one shed after the dwell, highest channel first
    itotal = itot_t'((n_before - 1) * cfg.i_shed - 1);
    shed_tick = 0;
    for (int t = 1; t <= cfg.dwell_periods + 2; t++) begin
      wait_tick();
      if (role[n_before-1] == ROLE_SHED) begin
        shed_tick = t;
        break;
      end
    end
    if (shed_tick != cfg.dwell_periods + 1) begin
      fail($sformatf("shed after %0d ticks, expected %0d", shed_tick, cfg.dwell_periods + 1));
    end
    expect_n("after the shed", n_before - 1);

    // Inside the hysteresis band nothing moves
    itotal = itot_t'((n_before - 1) * cfg.i_add);
    repeat (cfg.dwell_periods + 2) wait_tick();
    expect_n("inside the band", n_before - 1);

    // Above N * i_add the lowest SHED comes back at once
    itotal = itot_t'((n_before - 1) * cfg.i_add + 1);
    wait_tick();
    expect_role("add", n_before - 1, ROLE_ACTIVE);
    expect_n("add", n_before);
  endtask

  // After an all-on the next decision brings back every ready SHED channel up to the limit
  task automatic test_allon_restore();
    int unsigned active;
    start_rail();
    run_rail();
    active = cfg.active_count;
    cfg.shed_en = 1'b1;
    cfg.dwell_periods = 8'd0;
    itotal = itot_t'(cfg.i_shed / 2);
    for (int t = 0; t < 4 * NUM_CH && n_active != 4'd1; t++) wait_tick();
    expect_n("shed to one phase", 1);

    // The load stays below the add threshold, so only the all-on adds
    itotal = itot_t'(cfg.i_add - 1);
    wait_tick();
    expect_n("no add without an all-on", 1);
    cfg.n_max = 4'(active - 1);
    step(2);
    trans.allon = 1'b1;
    trans.hold  = 1'b1;
    step(3);
    trans = '0;
    wait_tick();
    expect_n("all-on restore up to the limit", active - 1);
    for (int ch = 0; ch < active - 1; ch++) expect_role("restored", ch, ROLE_ACTIVE);
    expect_role("over the limit", active - 1, ROLE_SHED);

    // Without another all-on, the next decision adds nothing (load inside the hysteresis band)
    cfg.n_max = 4'(NUM_CH);
    itotal = itot_t'((active - 2) * cfg.i_shed + 1);
    step(2);
    wait_tick();
    expect_n("one all-on restores once", active - 1);
  endtask

  task automatic test_skip();
    int unsigned fires;
    int unsigned expected;
    start_rail();
    run_rail();
    cfg.n_max   = 4'd1;
    cfg.skip_en = 1'b1;
    wait_tick();
    expect_n("one phase for skip", 1);

    // Light load enters skip after the dwell
    itotal = itot_t'(cfg.skip_thr - 1);
    repeat (cfg.dwell_periods + 1) wait_tick();
    if (!vloop_hold || !dpwm_ctrl.skip_mode) fail("skip not entered");
    step();
    if (status.mode != LOOP_SKIP) fail("status mode not SKIP");

    // skip_fire follows the error band
    send_sample(cfg.skip_band, 300);
    if (dpwm_ctrl.skip_fire) fail("skip_fire at the band");
    cfg.vin_recip = 16'd45000;
    seq_status.ref_mv = 10'd760;
    send_sample(cfg.skip_band + 1, 300);
    expected = prebias_duty(760, int'(cfg.skip_band) + 1, 45000);
    cfg.vin_recip = 16'd40265;
    seq_status.ref_mv = 10'd800;
    step();
    if (!dpwm_ctrl.skip_fire) fail("skip_fire low above the band");

    // Consecutive fires leave skip, and the loop restarts from the pre-bias duty
    fires = 0;
    while (dpwm_ctrl.skip_mode && fires < 20) begin
      wait_tick();
      fires++;
    end
    if (fires != cfg.skip_exit) fail($sformatf("skip left after %0d fires", fires));
    if (preload.valid || !vloop_hold) fail("preload or hold drop with skip_mode");
    step();
    if (!preload.valid || preload.duty !== duty_t'(expected)) begin
      fail($sformatf("skip exit preload %b %0d, expected the pre-bias duty %0d", preload.valid,
                     preload.duty, expected));
    end
    if (vloop_hold) fail("hold after skip exit");

    // A transient event also leaves skip. A sample too late for its product
    // to finish does not reach the preload.
    send_sample(0, 300);
    repeat (cfg.dwell_periods + 2) wait_tick();
    if (!dpwm_ctrl.skip_mode) fail("skip not re-entered");
    seq_status.ref_mv = 10'd820;
    send_sample(-3, 300);
    expected = prebias_duty(820, -3, 40265);
    seq_status.ref_mv = 10'd800;
    step(12);
    send_sample(2, 300);
    step(9);
    trans.event_pulse = 1'b1;
    step();
    trans.event_pulse = 1'b0;
    if (dpwm_ctrl.skip_mode) fail("transient did not end skip");
    step();
    if (vloop_hold || !preload.valid) fail("no handback after the transient");
    if (preload.duty !== duty_t'(expected)) begin
      fail($sformatf("transient exit preload %0d, expected %0d", preload.duty, expected));
    end
  endtask

  // The skip comparison is strict, so a total at skip_thr is not light
  task automatic test_skip_threshold();
    start_rail();
    run_rail();
    cfg.n_max   = 4'd1;
    cfg.skip_en = 1'b1;
    wait_tick();
    expect_n("one phase for skip", 1);

    itotal = itot_t'(cfg.skip_thr);
    repeat (cfg.dwell_periods + 3) wait_tick();
    if (dpwm_ctrl.skip_mode || status.mode == LOOP_SKIP) fail("skip entered at skip_thr");

    itotal = itot_t'(cfg.skip_thr - 1);
    repeat (cfg.dwell_periods + 1) wait_tick();
    if (!dpwm_ctrl.skip_mode) fail("skip not entered one under skip_thr");
  endtask

  task automatic test_reset();
    role_e expected[NUM_CH];
    start_rail();
    run_rail();
    bal_fault[0] = 1'b1;
    step();
    bal_fault = '0;
    step();
    expect_role("swap before reset", FIRST_SPARE, ROLE_WAKING);

    // Reset in the middle of a swap drops every role and bias at once
    #2;
    rst_n = 1'b0;
    #1;
    for (int ch = 0; ch < NUM_CH; ch++) expected[ch] = ROLE_OFF;
    expect_roles("in reset", expected);
    if (bias != '0 || n_active != '0 || event_out.valid || phases_ready || tmr_err) begin
      fail("outputs not cleared by reset");
    end
    step(3);
    rst_n = 1'b1;

    // The sequencer is still on, so the first cycle after reset starts the rail again
    step();
    initial_roles(expected, cfg.active_count, cfg.spare_count, '0, ROLE_WAKING);
    expect_roles("first cycle after reset", expected);
    // With the rail running the primaries join one at a time
    while (n_active != 4'(cfg.active_count) || dpwm_ctrl.join_valid) begin
      step();
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (role[ch] == ROLE_JOINING && role[(ch+1)%NUM_CH] == ROLE_JOINING) fail("two joiners");
      end
    end
    initial_roles(expected, cfg.active_count, cfg.spare_count, '0, ROLE_ACTIVE);
    expect_roles("restart after reset", expected);
  endtask

  // Swap helpers for the join tests
  function automatic int lowest_role(input role_e which);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (role[ch] == which) return ch;
    end
    return -1;
  endfunction

  task automatic end_join(input int unsigned spare_ch, input int unsigned fault_ch);
    int unsigned waited;
    send_sample(0, 0);
    waited = 0;
    while (role[spare_ch] != ROLE_ACTIVE && waited < 4 * PERIOD) begin
      step();
      waited++;
    end
    expect_role("join ended", spare_ch, ROLE_ACTIVE);
    cmd.clear_retired[fault_ch] = 1'b1;
    step();
    cmd = '0;
    expect_role("cleared to spare", fault_ch, ROLE_SPARE);
    step(READY_HOLD + 2);
  endtask

  // The join ramp starts at the pre-bias duty of the latest sample, for
  // corner and random voltages and reciprocals
  task automatic test_join_prebias();
    int unsigned iterations;
    start_rail();
    run_rail();
    iterations = (NUM_CH == SMALL_NUM_CH) ? 16 : 24;
    for (int i = 0; i < iterations; i++) begin
      int ref_mv;
      int err;
      int unsigned recip;
      int unsigned expected;
      int fault_ch;
      int spare_ch;
      case (i)
        0: begin
          ref_mv = 1023;
          err = -256;
          recip = 65535;
        end
        1: begin
          ref_mv = 0;
          err = 255;
          recip = 65535;
        end
        2: begin
          ref_mv = 800;
          err = 0;
          recip = 40265;
        end
        3: begin
          ref_mv = 512;
          err = -1;
          recip = 0;
        end
        4: begin
          ref_mv = 100;
          err = 50;
          recip = 65535;
        end
        default: begin
          ref_mv = $urandom_range(0, 1023);
          err = $urandom_range(0, 511) - 256;
          recip = $urandom_range(0, 65535);
        end
      endcase
      expected = prebias_duty(ref_mv, err, recip);

      fault_ch = lowest_role(ROLE_ACTIVE);
      bal_fault[fault_ch] = 1'b1;
      step();
      bal_fault = '0;
      step();
      spare_ch = lowest_role(ROLE_WAKING);
      if (spare_ch < 0) begin
        fail("no spare woke");
        return;
      end

      // Only the values in the cycle of the sample count
      cfg.vin_recip = 16'(recip);
      seq_status.ref_mv = 10'(ref_mv);
      send_sample(err, 4095);
      cfg.vin_recip = 16'($urandom());
      seq_status.ref_mv = 10'($urandom());

      wait (role[spare_ch] == ROLE_JOINING);
      #1;
      if (dpwm_ctrl.join_duty !== duty_t'(expected)) begin
        fail($sformatf(
             "ref %0d mV, error %0d, vin_recip %0d: join starts at %0d, expected %0d",
             ref_mv,
             err,
             recip,
             dpwm_ctrl.join_duty,
             expected
             ));
      end

      // First step a period later
      wait_tick();
      expect_role("still joining", spare_ch, ROLE_JOINING);
      if (dpwm_ctrl.join_duty !== duty_t'(expected + cfg.join_rate)) begin
        fail($sformatf(
             "join duty %0d one period after the start at %0d", dpwm_ctrl.join_duty, expected));
      end
      end_join(spare_ch, fault_ch);
    end
    cfg.vin_recip = 16'd40265;
    seq_status.ref_mv = 10'd800;
  endtask

  // A sample is used from the twelfth cycle after its valid on
  task automatic test_join_latency();
    start_rail();
    run_rail();
    for (int lead = 9; lead <= 12; lead++) begin
      int fault_ch;
      int spare_ch;
      int unsigned early;
      int unsigned late;
      int unsigned expected;

      spare_ch = lowest_role(ROLE_SPARE);
      fault_ch = lowest_role(ROLE_ACTIVE);
      ready_never[spare_ch] = 1'b1;
      bal_fault[fault_ch] = 1'b1;
      step();
      bal_fault = '0;
      step();
      expect_role("spare waking", spare_ch, ROLE_WAKING);

      early = prebias_duty(800, 40, cfg.vin_recip);
      late  = prebias_duty(800, -30, cfg.vin_recip);
      send_sample(40, 4095);
      step(READY_DELAY + 10);

      // Ready well before the tick, the second sample lead cycles before it
      wait_cycle_in_period(5);
      ready_never[spare_ch] = 1'b0;
      wait_cycle_in_period(PERIOD - lead);
      send_sample(-30, 4095);
      expect_role("waiting for the tick", spare_ch, ROLE_WAKING);
      wait_tick();
      expect_role("joined at the tick", spare_ch, ROLE_JOINING);
      expected = (lead >= 11) ? late : early;
      if (dpwm_ctrl.join_duty !== duty_t'(expected)) begin
        fail($sformatf(
             "sample %0d cycles before the tick: join starts at %0d, expected %0d",
             lead,
             dpwm_ctrl.join_duty,
             expected
             ));
      end
      end_join(spare_ch, fault_ch);
    end
  endtask

  // Outputs of a decision appear two cycles after the tick, never one
  task automatic test_decision_timing();
    role_e at_tick[NUM_CH];
    role_e expected[NUM_CH];
    int unsigned n_before;
    start_rail();
    run_rail();
    n_before = cfg.active_count;
    wait_cycle_in_period(10);
    cfg.n_max = 4'(n_before - 1);
    wait_cycle_in_period(0);
    if (!period_tick) fail("not in the tick cycle");
    for (int ch = 0; ch < NUM_CH; ch++) at_tick[ch] = role[ch];
    step();
    expect_roles("decision cycle", at_tick);
    expect_n("decision cycle", n_before);
    step();
    for (int ch = 0; ch < NUM_CH; ch++) expected[ch] = at_tick[ch];
    expected[n_before-1] = ROLE_SHED;
    expect_roles("two cycles after the tick", expected);
    expect_n("two cycles after the tick", n_before - 1);
  endtask

  // The decision that sheds down to one phase does not count toward the skip dwell
  task automatic test_skip_after_shed();
    int unsigned shed_decision;
    int unsigned skip_decision;
    start_rail();
    run_rail();
    cfg.n_max = 4'd2;
    wait_tick();
    wait_tick();
    expect_n("two phases", 2);
    cfg.shed_en = 1'b1;
    cfg.skip_en = 1'b1;
    cfg.dwell_periods = (NUM_CH == SMALL_NUM_CH) ? 8'd0 : 8'd3;
    itotal = itot_t'(cfg.skip_thr - 1);
    shed_decision = 0;
    for (int t = 1; t <= 20; t++) begin
      wait_tick();
      if (n_active == 4'd1) begin
        shed_decision = t;
        break;
      end
    end
    if (shed_decision == 0) fail("no shed to one phase");
    if (dpwm_ctrl.skip_mode) fail("skip entered at the shed decision");
    skip_decision = 0;
    for (int t = 1; t <= 20; t++) begin
      wait_tick();
      if (dpwm_ctrl.skip_mode) begin
        skip_decision = t;
        break;
      end
    end
    if (skip_decision != cfg.dwell_periods + 1) begin
      fail($sformatf(
           "skip %0d decisions after the shed, expected %0d", skip_decision, cfg.dwell_periods + 1
           ));
    end
  endtask

  // A decision in which a spare joins adds no SHED channel, the next one does
  task automatic test_add_during_join();
    int unsigned active;
    int spare_ch;
    active = cfg.active_count;
    start_rail();
    run_rail();
    cfg.shed_en = 1'b1;
    cfg.i_shed = 10'd0;
    itotal = '0;
    cfg.n_max = 4'(active - 1);
    wait_tick();
    wait_tick();
    expect_role("limit sheds", active - 1, ROLE_SHED);
    cfg.n_max = 4'(NUM_CH);
    wait_tick();
    expect_role("no add at light load", active - 1, ROLE_SHED);

    spare_ch = lowest_role(ROLE_SPARE);
    ready_never[spare_ch] = 1'b1;
    bal_fault[0] = 1'b1;
    step();
    bal_fault = '0;
    step();
    expect_role("spare waking", spare_ch, ROLE_WAKING);
    expect_n("after the fault", active - 2);
    step(READY_DELAY + 10);

    // Ready and heavy load at the same decision
    wait_cycle_in_period(5);
    ready_never[spare_ch] = 1'b0;
    itotal = itot_t'(1500);
    send_sample(0, 4095);
    wait_tick();
    expect_role("spare joins", spare_ch, ROLE_JOINING);
    expect_role("no add while joining starts", active - 1, ROLE_SHED);
    expect_n("join alone", active - 1);
    wait_tick();
    expect_role("added a period later", active - 1, ROLE_ACTIVE);
    expect_role("still joining", spare_ch, ROLE_JOINING);
    expect_n("join and add", active);
  endtask

  // Random faults, ready losses, limits and clears against the fault rules
  task automatic test_random();
    role_e role_before[NUM_CH];
    logic [NUM_CH-1:0] fault_before;
    logic [NUM_CH-1:0] ready_before;
    logic [NUM_CH-1:0] clear_before;
    seq_state_e state_before;
    seq_state_e state_prev;
    int unsigned retirements;
    int unsigned rescues;

    retirements = 0;
    rescues = 0;
    start_rail();
    run_rail();
    state_prev = seq.state;
    for (int i = 0; i < 30000; i++) begin
      // New stimulus for this cycle
      bal_fault = '0;
      prot_fault = '0;
      cmd = '0;
      if ($urandom_range(0, 199) == 0) bal_fault[$urandom_range(0, NUM_CH-1)] = 1'b1;
      if ($urandom_range(0, 299) == 0) prot_fault[$urandom_range(0, NUM_CH-1)] = 1'b1;
      if ($urandom_range(0, 499) == 0) ready_kill[$urandom_range(0, NUM_CH-1)] = 1'b1;
      if ($urandom_range(0, 99) == 0) ready_kill = '0;
      if ($urandom_range(0, 149) == 0) cmd.clear_retired = NUM_CH'($urandom());
      if ($urandom_range(0, 999) == 0) cfg.n_max = 4'($urandom_range(0, NUM_CH));
      if ($urandom_range(0, 499) == 0) cfg.shed_en = $urandom_range(0, 1);
      if ($urandom_range(0, 299) == 0) itotal = itot_t'($urandom_range(0, 1500));
      if ($urandom_range(0, 4999) == 0) begin
        seq.state = SEQ_OFF;
        seq.run   = 1'b0;
      end else if (seq.state == SEQ_OFF && $urandom_range(0, 199) == 0) begin
        seq.state = SEQ_REGULATE;
        seq.run   = 1'b1;
      end
      #1;
      for (int ch = 0; ch < NUM_CH; ch++) role_before[ch] = role[ch];
      fault_before = bal_fault | prot_fault;
      ready_before = ready;
      clear_before = cmd.clear_retired;
      state_before = seq.state;
      step();

      // Fault rules, checked only where the rail neither starts nor stops
      if (state_before != SEQ_OFF && state_prev != SEQ_OFF) begin
        int unsigned n_now;
        logic any_retired;
        logic ready_shed_before;
        n_now = 0;
        any_retired = 1'b0;
        ready_shed_before = 1'b0;
        for (int ch = 0; ch < NUM_CH; ch++) begin
          logic expect_retire;
          expect_retire = (fault_before[ch] && !(role_before[ch] inside {ROLE_OFF, ROLE_RETIRED})) ||
              (!ready_before[ch] && (role_before[ch] inside {ROLE_JOINING, ROLE_ACTIVE, ROLE_SHED}));
          if (expect_retire) begin
            any_retired = 1'b1;
            retirements++;
            if (role[ch] != ROLE_RETIRED) begin
              fail($sformatf(
                   "channel %0d %s with a fault is %s",
                   ch,
                   role_text(
                       role_before[ch]
                   ),
                   role_text(
                       role[ch]
                   )
                   ));
            end
          end else if (role_before[ch] == ROLE_SHED && ready_before[ch]) begin
            ready_shed_before = 1'b1;
          end
          if (role_before[ch] == ROLE_RETIRED && role[ch] != ROLE_RETIRED && !clear_before[ch]) begin
            fail($sformatf("channel %0d left RETIRED without a clear", ch));
          end
          if (role[ch] inside {ROLE_ACTIVE, ROLE_JOINING}) n_now++;
        end
        if (any_retired && n_now == 0 && ready_shed_before) begin
          fail("nothing switching after a retirement with a ready SHED channel");
        end
        if (any_retired && ready_shed_before && n_now > 0) rescues++;
      end
      state_prev = state_before;
    end
    $display("random: %0d retirements checked", retirements);
    if (retirements < 20) fail("too few retirements to mean anything");
  endtask

  // Cross-strap: standby ignores ready faults, takeover loads the mirrored roles
  function automatic role_e mirror_pattern(input int unsigned ch);
    role_e pattern[8];
    pattern = '{ROLE_ACTIVE, ROLE_JOINING, ROLE_SHED, ROLE_RETIRED, ROLE_ACTIVE, ROLE_SPARE,
                ROLE_ACTIVE, ROLE_OFF};
    return pattern[ch];
  endfunction

  task automatic check_export(input string tag);
    for (int ch = 0; ch < MAX_CH; ch++) begin
      role_e want;
      want = (ch < NUM_CH) ? role[ch] : ROLE_OFF;
      if (xs_state.role[ch] != want || xs_state.phase_fault[ch] != (want == ROLE_RETIRED)) begin
        fail($sformatf("%s: exported channel %0d is %s fault %b", tag, ch,
                       role_text(xs_state.role[ch]), xs_state.phase_fault[ch]));
      end
    end
    if (xs_state.n_active != n_active) fail($sformatf("%s: exported N differs", tag));
    if (xs_state.skip != dpwm_ctrl.skip_mode) fail($sformatf("%s: exported mode differs", tag));
    if (xs_state.join_duty != dpwm_ctrl.join_duty) fail($sformatf("%s: exported join duty", tag));
    if (xs_state.demand != dut.demand_q) fail($sformatf("%s: exported demand differs", tag));
  endtask

  // Standby controller with its rail requested and the roles it found
  task automatic enter_standby();
    role_e expected[NUM_CH];
    logic [NUM_CH-1:0] retired;
    for (int ch = 0; ch < NUM_CH; ch++) retired[ch] = role[ch] == ROLE_RETIRED;
    xs_ctrl.standby = 1'b1;
    seq.state = SEQ_STANDBY;
    step();
    wait (phases_ready === 1'b1);
    #1;
    initial_roles(expected, cfg.active_count, cfg.spare_count, retired, ROLE_ACTIVE);
    expect_roles("standby roles", expected);
  endtask

  task automatic takeover(input bit planned, input bit resume_ok);
    xs_ctrl.standby = 1'b0;
    xs_ctrl.takeover = 1'b1;
    xs_ctrl.planned = planned;
    xs_ctrl.resume_ok = resume_ok;
    step();
    xs_ctrl = '0;
  endtask

  task automatic set_mirror();
    xs_mirror = '0;
    xs_mirror.set_valid = 1'b1;
    xs_mirror.pm.demand = 4'd1;
    xs_mirror.pm.join_duty = 12'd300;
    for (int ch = 0; ch < NUM_CH; ch++) xs_mirror.pm.role[ch] = mirror_pattern(ch);
  endtask

  task automatic test_xs_standby();
    int unsigned events_before;
    enter_standby();
    check_export("standby");

    // Ready lost and a ready timeout while standby retire nothing
    events_before = event_log.size();
    ready_kill[0] = 1'b1;
    step(READY_HOLD + 200);
    expect_role("ready lost in standby", 0, ROLE_ACTIVE);
    ready_kill = '0;
    seq.state = SEQ_OFF;
    step(READY_HOLD + 2);
    ready_never[1] = 1'b1;
    seq.state = SEQ_STANDBY;
    step(30 * CLK_PER_US);
    expect_role("ready timeout in standby", 1, ROLE_WAKING);
    if (event_log.size() != events_before) fail("event raised for a ready fault in standby");
    ready_never = '0;

    // A phase fault from balance still retires, and the export shows it
    bal_fault[2] = 1'b1;
    step();
    bal_fault = '0;
    expect_role("phase fault in standby", 2, ROLE_RETIRED);
    step();
    check_export("after a retirement");

    // Owner again: ready loss retires at once
    xs_ctrl.standby = 1'b0;
    step(READY_DELAY + 2 * PERIOD);
    ready_kill[0] = 1'b1;
    step(2);
    expect_role("ready lost as owner", 0, ROLE_RETIRED);
  endtask

  task automatic test_xs_takeover();
    logic [NUM_CH-1:0] retired;
    role_e expected[NUM_CH];
    role_e loaded[NUM_CH];
    int unsigned count;
    int unsigned events_before;

    // Planned: the mirrored roles as they are, even with every ready lost
    enter_standby();
    set_mirror();
    ready_kill = '1;
    events_before = event_log.size();
    takeover(1'b1, 1'b1);
    ready_kill = '0;
    count = 0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      expected[ch] = mirror_pattern(ch);
      if (expected[ch] inside {ROLE_ACTIVE, ROLE_JOINING}) count++;
    end
    expect_roles("planned takeover", expected);
    expect_n("planned takeover", count);
    check_export("planned takeover");
    if (xs_state.demand != 4'd1 || dpwm_ctrl.join_duty != 12'd300 || !dpwm_ctrl.join_valid) begin
      fail("demand or join ramp not loaded at a planned takeover");
    end
    if (event_log.size() != events_before) fail("event raised at the takeover");
    seq.state = SEQ_OFF;
    step(READY_HOLD + 2);

    // Unplanned: powered phases wake, the rest as mirrored, then the normal rules
    enter_standby();
    set_mirror();
    ready_never[0] = 1'b1;
    takeover(1'b0, 1'b1);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      loaded[ch] = mirror_pattern(ch);
      if (loaded[ch] inside {ROLE_ACTIVE, ROLE_JOINING, ROLE_SHED}) loaded[ch] = ROLE_WAKING;
    end
    expect_roles("unplanned takeover", loaded);
    expect_n("unplanned takeover", 0);
    check_export("unplanned takeover");
    if (xs_state.demand != 4'd1 || dpwm_ctrl.join_valid) begin
      fail("demand not loaded or a joiner left at an unplanned takeover");
    end
    if (phases_ready) fail("phases ready right after an unplanned takeover");
    step(READY_DELAY + 2 * PERIOD);
    for (int ch = 1; ch < NUM_CH; ch++) begin
      if (loaded[ch] == ROLE_WAKING) expect_role("woken after the takeover", ch, ROLE_ACTIVE);
      else expect_role("kept after the takeover", ch, loaded[ch]);
    end
    expect_role("waiting for ready", 0, ROLE_WAKING);
    step(int'(cfg.ready_timeout_us) * CLK_PER_US + 2 * PERIOD);
    expect_role("ready timeout after the takeover", 0, ROLE_RETIRED);
    wait (phases_ready === 1'b1);
    ready_never = '0;
    seq.state = SEQ_OFF;
    step(READY_HOLD + 2);

    // A skip image: the loop restarts from the pre-bias duty as at a skip exit
    for (int k = 0; k < 2; k++) begin
      int unsigned skip_duty;
      enter_standby();
      set_mirror();
      xs_mirror.pm.skip = 1'b1;
      send_sample(-3, 300);
      skip_duty = prebias_duty(800, -3, cfg.vin_recip);
      step(12);
      takeover(k == 0, 1'b1);
      if (preload.valid || !vloop_hold) fail("no hold right after a takeover of a skip image");
      step();
      if (!preload.valid || preload.duty !== duty_t'(skip_duty)) begin
        fail($sformatf("takeover of a skip image: preload %b %0d, expected the pre-bias duty %0d",
                       preload.valid, preload.duty, skip_duty));
      end
      if (vloop_hold) fail("hold after the preload of a skip image");
      seq.state = SEQ_OFF;
      step(READY_HOLD + 2);
    end

    // No valid image: the configured start, retirements kept
    enter_standby();
    set_mirror();
    bal_fault[1] = 1'b1;
    step();
    bal_fault = '0;
    for (int ch = 0; ch < NUM_CH; ch++) retired[ch] = role[ch] == ROLE_RETIRED;
    takeover(1'b0, 1'b0);
    initial_roles(expected, cfg.active_count, cfg.spare_count, retired, ROLE_WAKING);
    expect_roles("takeover without an image", expected);
    seq.state = SEQ_OFF;
    step(READY_HOLD + 2);

    // Unplanned from an image with no powered phase (the owner's rail was off):
    // the configured start, with the image's retirements and the own ones
    enter_standby();
    set_mirror();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      xs_mirror.pm.role[ch] = (ch == NUM_CH - 1) ? ROLE_RETIRED : ROLE_OFF;
      retired[ch] = (role[ch] == ROLE_RETIRED) || (ch == NUM_CH - 1);
    end
    takeover(1'b0, 1'b1);
    initial_roles(expected, cfg.active_count, cfg.spare_count, retired, ROLE_WAKING);
    expect_roles("unplanned takeover of an image with no powered phase", expected);
    if (xs_state.demand != 4'd0) fail("demand loaded from an image with no powered phase");
    step(READY_DELAY + 2 * PERIOD);
    if (phases_ready !== 1'b1) fail("phases not ready after a takeover of an image with no powered phase");
    seq.state = SEQ_OFF;
    step(READY_HOLD + 2);

    // Rail off: nothing to load
    set_mirror();
    takeover(1'b1, 1'b1);
    for (int ch = 0; ch < NUM_CH; ch++) expected[ch] = retired[ch] ? ROLE_RETIRED : ROLE_OFF;
    expect_roles("takeover with the rail off", expected);
  endtask

  // A phase fault in the takeover cycle itself. Expected roles, N and demand
  // follow the takeover paragraph of the phase manager's specification.
  logic [NUM_CH-1:0] watch_retired = '0;

  always @(negedge clk) begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (watch_retired[ch] && (role[ch] !== ROLE_RETIRED || bias[ch] !== 1'b0)) begin
        fail($sformatf("channel %0d faulted at the takeover is %s with bias %b", ch,
                       role_text(role[ch]), bias[ch]));
      end
    end
  end

  task automatic test_xs_fault();
    role_e expected[NUM_CH];
    int unsigned active;
    int unsigned spare;

    active = cfg.active_count;
    spare  = FIRST_SPARE;

    // Planned, ACTIVE primaries and spares, no demand: a balance fault on channel 0
    for (int run = 0; run < 2; run++) begin
      logic planned;
      int unsigned faulted;
      planned = run == 0;
      faulted = planned ? 0 : 1;
      enter_standby();
      set_mirror();
      xs_mirror.pm.demand = '0;
      xs_mirror.pm.join_duty = '0;
      initial_roles(expected, active, cfg.spare_count, '0, ROLE_ACTIVE);
      for (int ch = 0; ch < NUM_CH; ch++) xs_mirror.pm.role[ch] = expected[ch];
      if (planned) bal_fault[faulted] = 1'b1;
      else prot_fault[faulted] = 1'b1;
      takeover(planned, 1'b1);
      bal_fault = '0;
      prot_fault = '0;
      watch_retired[faulted] = 1'b1;

      if (!planned) begin
        for (int ch = 0; ch < active; ch++) expected[ch] = ROLE_WAKING;
      end
      expected[faulted] = ROLE_RETIRED;
      expect_roles(planned ? "planned takeover with a fault" : "unplanned takeover with a fault",
                   expected);
      expect_n("takeover with a fault", planned ? active - 1 : 0);
      if (dut.demand_q !== 4'd1)
        fail($sformatf("demand %0d after a fault at the takeover", dut.demand_q));

      // Planned: the spare wakes in the next cycle. Unplanned: once the
      // primaries are ACTIVE again.
      if (planned) begin
        step();
        expect_role("spare after the takeover fault", spare, ROLE_WAKING);
      end else begin
        for (int k = 0; k < READY_DELAY + 3 * PERIOD && role[spare] != ROLE_WAKING; k++) step();
        for (int ch = 0; ch < active; ch++) begin
          if (ch != faulted) expect_role("woken before the spare", ch, ROLE_ACTIVE);
        end
        expect_role("spare after the woken primaries", spare, ROLE_WAKING);
      end
      step(READY_DELAY + 2 * PERIOD);
      expect_role("spare in service", spare, ROLE_ACTIVE);
      expect_n("spare in service", active);

      watch_retired = '0;
      seq.state = SEQ_OFF;
      step(READY_HOLD + 2);
      cmd.clear_retired[faulted] = 1'b1;
      step();
      cmd = '0;
      step();
    end
  endtask

  // The standby's sticky retired mask at a takeover, with and without an
  // image and with the rail off
  task automatic test_xs_retired();
    role_e expected[NUM_CH];
    logic [NUM_CH-1:0] retired;
    int unsigned mask_ch;
    // ACTIVE in the image; the small build has only channel 0
    mask_ch = (NUM_CH == SMALL_NUM_CH) ? 0 : 4;

    // No valid image: the configured start without the channel in the mask
    enter_standby();
    set_mirror();
    xs_mirror.set_valid = 1'b0;
    xs_mirror.retired = '0;
    xs_mirror.retired[0] = 1'b1;
    for (int ch = 0; ch < NUM_CH; ch++) retired[ch] = (role[ch] == ROLE_RETIRED) || (ch == 0);
    takeover(1'b0, 1'b0);
    initial_roles(expected, cfg.active_count, cfg.spare_count, retired, ROLE_WAKING);
    expect_roles("takeover without an image", expected);
    xs_mirror.retired = '0;
    step(4);
    expect_role("kept after the takeover", 0, ROLE_RETIRED);
    seq.state = SEQ_OFF;
    step(READY_HOLD + 2);
    cmd.clear_retired[0] = 1'b1;
    step();
    cmd = '0;
    step();

    // Planned, with an image that still shows the channel ACTIVE
    enter_standby();
    set_mirror();
    xs_mirror.retired[mask_ch] = 1'b1;
    takeover(1'b1, 1'b1);
    for (int ch = 0; ch < NUM_CH; ch++) expected[ch] = mirror_pattern(ch);
    if (mirror_pattern(mask_ch) != ROLE_ACTIVE) fail("masked channel not ACTIVE in the image");
    expected[mask_ch] = ROLE_RETIRED;
    expect_roles("planned takeover with the mask", expected);
    xs_mirror.retired = '0;
    seq.state = SEQ_OFF;
    step(READY_HOLD + 2);

    // Rail off: nothing is loaded but the mask
    set_mirror();
    xs_mirror.retired[NUM_CH-2] = 1'b1;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      expected[ch] = (role[ch] == ROLE_RETIRED || ch == NUM_CH - 2) ? ROLE_RETIRED : ROLE_OFF;
    end
    takeover(1'b0, 1'b1);
    expect_roles("takeover with the rail off", expected);
    xs_mirror.retired = '0;
    step(4);
    expect_role("kept with the rail off", NUM_CH - 2, ROLE_RETIRED);
  endtask

  // Host retire mask
  task automatic test_retire_mask();
    role_e expected[NUM_CH];
    role_e loaded[NUM_CH];
    int unsigned spare_ch;
    int unsigned n_before;
    int unsigned events_before;
    spare_ch = cfg.active_count;

    // Set with the rail off: RETIRED in the next cycle without an event, kept at the start
    cfg.retire_mask = '0;
    cfg.retire_mask[1] = 1'b1;
    step();
    expect_role("masked at OFF", 1, ROLE_RETIRED);
    seq.state = SEQ_PREBIAS;
    step();
    initial_roles(expected, cfg.active_count, cfg.spare_count, NUM_CH'(2), ROLE_WAKING);
    expect_roles("start with a masked channel", expected);
    wait (phases_ready === 1'b1);
    #1;
    run_rail();
    expect_n("start with a masked channel", cfg.active_count - 1);
    if (event_log.size() != 0) fail("event for a channel masked at OFF");

    // A host clear of a masked channel does nothing
    cmd.clear_retired[1] = 1'b1;
    step();
    cmd = '0;
    expect_role("clear of a masked channel", 1, ROLE_RETIRED);

    // Set on an ACTIVE channel: retired in the next cycle, the spare wakes a
    // cycle later and the RETIRE_MASK event comes with it
    events_before = event_log.size();
    n_before = n_active;
    cfg.retire_mask[2] = 1'b1;
    step();
    expect_role("masked while running", 2, ROLE_RETIRED);
    expect_n("masked while running", n_before - 1);
    step();
    expect_role("spare woken for the mask", spare_ch, ROLE_WAKING);
    if (!event_out.valid || event_out.code != FLT_RETIRE_MASK || event_out.channel != 4'd2 ||
        event_out.value[1:0] != 2'b00 || role_e'(event_out.value[6:4]) != ROLE_ACTIVE)
    begin
      fail($sformatf("mask event: valid %b code %0d channel %0d value 0x%04h", event_out.valid,
                     event_out.code, event_out.channel, event_out.value));
    end
    step(4);
    if (event_log.size() != events_before + 1) fail("not exactly one event for the mask");

    // A cleared bit leaves the channel RETIRED, and the host clear then acts
    cfg.retire_mask[2] = 1'b0;
    step(READY_HOLD + 2);
    expect_role("mask bit cleared", 2, ROLE_RETIRED);
    cmd.clear_retired[2] = 1'b1;
    step();
    cmd = '0;
    expect_role("host clear after the bit cleared", 2, ROLE_SPARE);

    // A masked spare goes to RETIRED as well
    cfg.retire_mask[2] = 1'b1;
    step();
    expect_role("masked spare", 2, ROLE_RETIRED);

    // Stop and takeover: masked channels stay RETIRED in every row
    seq = '0;
    seq.state = SEQ_OFF;
    step(READY_HOLD + 2);
    expect_role("masked after stop", 1, ROLE_RETIRED);
    enter_standby();
    set_mirror();
    cfg.retire_mask = '0;
    cfg.retire_mask[0] = 1'b1;
    step();
    takeover(1'b1, 1'b1);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      loaded[ch] = mirror_pattern(ch);
      if (ch == 0) loaded[ch] = ROLE_RETIRED;
    end
    expect_roles("planned takeover with a mask", loaded);
    if (bias[0]) fail("masked channel biased after the takeover");
    cfg.retire_mask = '0;
  endtask

  // Main
  initial begin
    fork
      begin
        repeat (WATCHDOG) @(posedge clk);
        $fatal(1, "TEST FAILED: watchdog");
      end
    join_none

    if (!$value$plusargs("test=%s", test_name)) test_name = "init";
    set_defaults();
    reset_dut();

    case (test_name)
      "init": test_init();
      "retire_running": test_retire_running();
      "join_rate_zero": test_join_rate_zero();
      "retire_waking_joining": test_retire_waking_joining();
      "two_faults": test_two_faults();
      "nmax": test_nmax();
      "rescue": test_rescue();
      "clear": test_clear();
      "timeout": test_timeout();
      "upset": test_upset();
      "shed_add": test_shed_add();
      "skip": test_skip();
      "allon_restore": test_allon_restore();
      "skip_threshold": test_skip_threshold();
      "reset": test_reset();
      "random": test_random();
      "join_prebias": test_join_prebias();
      "join_latency": test_join_latency();
      "decision_timing": test_decision_timing();
      "skip_after_shed": test_skip_after_shed();
      "add_during_join": test_add_during_join();
      "xs_standby": test_xs_standby();
      "xs_retired": test_xs_retired();
      "xs_takeover": test_xs_takeover();
      "xs_fault": test_xs_fault();
      "retire_mask": test_retire_mask();
      default: fail("unknown test");
    endcase

    step(4);
    if (errors == 0) begin
      $display("TEST PASSED %s NUM_CH=%0d", test_name, NUM_CH);
    end else begin
      $display("TEST FAILED %s NUM_CH=%0d errors=%0d", test_name, NUM_CH, errors);
    end
    $finish;
  end

endmodule

// Phase manager: channel roles, phase count, spare swap, shedding and skip
//
// Each channel's role lives in its own voted register, together with every
// timer, counter and flag that moves a role (ready timeout, phase count, shed
// and skip dwell, skip exit count, spare demand, join ramp, period decision).
// Faults retire a channel in the cycle they are seen. Everything that depends
// on load is decided once per switching period, in the cycle after
// dpwm_all_period_tick, from load comparisons registered at the tick. The
// role outputs are the voted role registers, N is a registered copy of the
// next state, and the bias enables, which leave the chip, are a voted copy.
// The DPWM reads the next roles and bias too, to decide its pin flops in the
// same cycle as its own gate.
module tk_phase_mgr
  import tk_pkg::*;
#(
    parameter int unsigned NUM_CH = LARGE_NUM_CH
) (
    input logic clk,
    input logic rst_n,

    input cfg_phase_t cfg_pm_cfg,
    /* verilator lint_off UNUSEDSIGNAL */  // only clear_retired of the host commands acts here
    input host_cmd_t cfg_all_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */  // state, run and ramping are the fields needed here
    input seq_ctrl_t seq_all_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */  // only the reference is needed, for the sensed output voltage
    input seq_status_t seq_all_status,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NUM_CH-1:0] sync_all_ready,
    input logic tb_all_tick_us,
    input itot_t bal_all_itotal,
    input logic [NUM_CH-1:0] bal_pm_phase_fault,
    input logic [NUM_CH-1:0] prot_pm_phase_fault,
    input logic dpwm_all_period_tick,
    /* verilator lint_off UNUSEDSIGNAL */  // the seed flag does not matter to the skip band
    input err_sample_t vloop_all_err_s2,
    /* verilator lint_on UNUSEDSIGNAL */
    input duty_preload_t vloop_dpwm_duty_s6,
    /* verilator lint_off UNUSEDSIGNAL */  // blank acts in the DPWM, not here
    input trans_ctrl_t trans_all_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */  // the phase manager reads its own part of the image
    input xs_ctrl_t xs_all_ctrl,
    input xs_mirror_t xs_all_mirror,
    /* verilator lint_on UNUSEDSIGNAL */

    output role_e [NUM_CH-1:0] pm_all_role,
    output logic [NUM_CH-1:0] pm_all_bias_en,
    output role_e [NUM_CH-1:0] pm_dpwm_role_next,
    output logic [NUM_CH-1:0] pm_dpwm_bias_next,
    output logic [3:0] pm_dpwm_n_active,
    output pm_dpwm_t pm_dpwm_ctrl,
    output logic pm_vloop_hold,
    output duty_preload_t pm_vloop_preload,
    output fault_event_t pm_prot_event,
    output logic pm_prot_last_phase,
    output logic pm_seq_phases_ready,
    output pm_status_t pm_cfg_status,
    output pm_xs_state_t pm_xs_state,
    output logic pm_scrub_tmr_err
);

  localparam int unsigned ROLE_W = $bits(role_e);
  localparam int unsigned TIMER_W = 12;
  localparam int unsigned DWELL_W = 8;
  localparam int unsigned NUM_W = 4;
  localparam int unsigned LOAD_W = ITOT_W + 2;

  typedef logic [NUM_W-1:0] num_t;
  typedef logic [TIMER_W-1:0] timer_t;
  typedef logic [DWELL_W-1:0] dwell_t;
  typedef logic signed [LOAD_W-1:0] load_t;

  // Voted state
  role_e [NUM_CH-1:0] role_q;
  role_e [NUM_CH-1:0] role_next;
  timer_t [NUM_CH-1:0] timer_q;
  timer_t [NUM_CH-1:0] timer_next;
  loop_mode_e mode_q;
  loop_mode_e mode_next;
  dwell_t shed_dwell_q;
  dwell_t shed_dwell_next;
  dwell_t skip_dwell_q;
  dwell_t skip_dwell_next;
  num_t skip_run_q;
  num_t skip_run_next;
  num_t demand_q;
  num_t demand_next;
  duty_t join_duty_q;
  duty_t join_duty_next;

  logic [NUM_CH-1:0] role_err;
  logic [NUM_CH-1:0] timer_err;
  logic mode_err;
  logic shed_dwell_err;
  logic skip_dwell_err;
  logic skip_run_err;
  logic demand_err;
  logic join_err;

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_chan
    logic [ROLE_W-1:0] role_vote;

    tk_tmr_reg #(
        .W(ROLE_W),
        .RESET(ROLE_OFF)
    ) u_role (
        .clk(clk),
        .rst_n(rst_n),
        .en(1'b1),
        .d(role_next[ch]),
        .q(role_vote),
        .err(role_err[ch])
    );

    assign role_q[ch] = role_e'(role_vote);

    tk_tmr_reg #(
        .W(TIMER_W),
        .RESET('0)
    ) u_timer (
        .clk(clk),
        .rst_n(rst_n),
        .en(1'b1),
        .d(timer_next[ch]),
        .q(timer_q[ch]),
        .err(timer_err[ch])
    );
  end

  logic [1:0] mode_vote;

  tk_tmr_reg #(
      .W(2),
      .RESET(LOOP_OFF)
  ) u_mode (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(mode_next),
      .q(mode_vote),
      .err(mode_err)
  );

  assign mode_q = loop_mode_e'(mode_vote);

  tk_tmr_reg #(
      .W(DWELL_W),
      .RESET('0)
  ) u_shed_dwell (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(shed_dwell_next),
      .q(shed_dwell_q),
      .err(shed_dwell_err)
  );

  tk_tmr_reg #(
      .W(DWELL_W),
      .RESET('0)
  ) u_skip_dwell (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(skip_dwell_next),
      .q(skip_dwell_q),
      .err(skip_dwell_err)
  );

  tk_tmr_reg #(
      .W(NUM_W),
      .RESET('0)
  ) u_skip_run (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(skip_run_next),
      .q(skip_run_q),
      .err(skip_run_err)
  );

  tk_tmr_reg #(
      .W(NUM_W),
      .RESET('0)
  ) u_demand (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(demand_next),
      .q(demand_q),
      .err(demand_err)
  );

  // N is voted beside the roles, so the period decision starts from a flop
  // rather than from a count of the voted roles
  num_t n_q;
  num_t n_out;
  logic count_err;

  tk_tmr_reg #(
      .W(NUM_W),
      .RESET('0)
  ) u_count (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(n_out),
      .q(n_q),
      .err(count_err)
  );

  tk_tmr_reg #(
      .W(DUTY_W),
      .RESET('0)
  ) u_join_duty (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(join_duty_next),
      .q(join_duty_q),
      .err(join_err)
  );

  // Loop inputs
  logic  skip_fire_q;
  duty_t common_duty_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skip_fire_q <= 1'b0;
    end else if (vloop_all_err_s2.valid) begin
      skip_fire_q <= 10'(vloop_all_err_s2.err) > $signed({1'b0, cfg_pm_cfg.skip_band});
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      common_duty_q <= '0;
    end else if (vloop_dpwm_duty_s6.valid) begin
      common_duty_q <= vloop_dpwm_duty_s6.duty;
    end
  end

  // Pre-bias duty of the latest sample
  duty_t prebias_duty_q;

  tk_pm_prebias u_prebias (
      .clk(clk),
      .rst_n(rst_n),
      .seq_pm_ref_mv(seq_all_status.ref_mv),
      .vloop_pm_err_s2(vloop_all_err_s2),
      .cfg_pm_vin_recip(cfg_pm_cfg.vin_recip),
      .prebias_pm_duty(prebias_duty_q)
  );

  // Configuration limits. The phase limit is registered to keep the
  // configuration wiring out of the decision path, and it only changes with a
  // commit. The counts are used at the start alone and stay combinational, so
  // a start in the first cycle after reset already sees them.
  num_t   active_count;
  num_t   spare_end;
  num_t   n_limit;
  timer_t ready_timeout_q;
  logic [NUM_CH-1:0] masked;

  assign masked = cfg_pm_cfg.retire_mask[NUM_CH-1:0];

  always_comb begin
    active_count = (cfg_pm_cfg.active_count > num_t'(NUM_CH)) ? num_t'(NUM_CH) :
        cfg_pm_cfg.active_count;
    spare_end = (32'(active_count) + 32'(cfg_pm_cfg.spare_count) > NUM_CH) ? num_t'(NUM_CH) :
        active_count + num_t'(cfg_pm_cfg.spare_count);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_timeout_q <= '1;
    end else begin
      ready_timeout_q <= cfg_pm_cfg.ready_timeout_us;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      n_limit <= num_t'(1);
    end else if (cfg_pm_cfg.n_max == '0) begin
      n_limit <= num_t'(1);
    end else if (cfg_pm_cfg.n_max > num_t'(NUM_CH)) begin
      n_limit <= num_t'(NUM_CH);
    end else begin
      n_limit <= cfg_pm_cfg.n_max;
    end
  end

  // Load thresholds
  function automatic load_t scale_current(input num_t count, input logic [9:0] per_phase);
    return load_t'(count) * load_t'(per_phase);
  endfunction

  function automatic logic is_powered(input role_e role);
    return (role == ROLE_WAKING) || (role == ROLE_JOINING) || (role == ROLE_ACTIVE) ||
        (role == ROLE_SHED);
  endfunction

  // Period inputs, registered and voted at the tick so the decision a cycle
  // later starts from flops
  logic  rail_on;
  logic  rail_start;
  logic  rail_stop;
  logic  regulating;
  logic  decide_q;
  logic  add_load_q;
  logic  shed_load_q;
  logic  skip_load_q;
  logic  join_done_q;
  load_t itotal;

  assign rail_on = seq_all_ctrl.state != SEQ_OFF;
  assign rail_start = rail_on && (mode_q == LOOP_OFF);
  assign rail_stop = !rail_on && (mode_q != LOOP_OFF);
  assign regulating = (seq_all_ctrl.state == SEQ_REGULATE) && !seq_all_ctrl.ramping;
  assign itotal = load_t'(bal_all_itotal);

  logic flags_err;

  tk_tmr_reg #(
      .W(5),
      .RESET('0)
  ) u_flags (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d({
        dpwm_all_period_tick && rail_on && (mode_q != LOOP_OFF),
        itotal > scale_current(n_q, cfg_pm_cfg.i_add),
        (n_q > num_t'(1)) && (itotal < scale_current(n_q - num_t'(1), cfg_pm_cfg.i_shed)),
        itotal < load_t'({1'b0, cfg_pm_cfg.skip_thr}),
        join_duty_q >= common_duty_q
      }),
      .q({decide_q, add_load_q, shed_load_q, skip_load_q, join_done_q}),
      .err(flags_err)
  );

  // An all-on since the last decision means the load has jumped, so the next
  // decision brings back every ready SHED channel rather than one
  logic allon_seen_q;
  logic allon_seen_err;

  tk_tmr_reg #(
      .W(1),
      .RESET(1'b0)
  ) u_allon_seen (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d((mode_q != LOOP_OFF) && (trans_all_ctrl.allon || (allon_seen_q && !decide_q))),
      .q(allon_seen_q),
      .err(allon_seen_err)
  );

  // Role summaries at the start of the cycle
  logic [NUM_CH-1:0] active_q;
  logic [NUM_CH-1:0] waking_ready_q;
  logic [NUM_CH-1:0] shed_ready_q;
  logic [NUM_CH-1:0] spare_q;
  logic [NUM_CH-1:0] powered_q;
  logic any_waking_q;
  logic any_joining_q;

  always_comb begin
    any_waking_q  = 1'b0;
    any_joining_q = 1'b0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      active_q[ch] = role_q[ch] == ROLE_ACTIVE;
      waking_ready_q[ch] = (role_q[ch] == ROLE_WAKING) && sync_all_ready[ch];
      shed_ready_q[ch] = (role_q[ch] == ROLE_SHED) && sync_all_ready[ch];
      spare_q[ch] = role_q[ch] == ROLE_SPARE;
      powered_q[ch] = is_powered(role_q[ch]);
      any_waking_q = any_waking_q || (role_q[ch] == ROLE_WAKING);
      any_joining_q = any_joining_q || (role_q[ch] == ROLE_JOINING);
    end
  end

  // Phase faults
  logic [NUM_CH-1:0] fault;
  logic [NUM_CH-1:0] ready_event;
  logic [NUM_CH-1:0] ready_timeout;
  logic [NUM_CH-1:0] mask_event;
  logic any_fault;
  logic ready_ignored;
  num_t demand_added;

  assign ready_ignored = xs_all_ctrl.standby || xs_all_ctrl.takeover;

  always_comb begin
    demand_added = '0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      ready_timeout[ch] = (role_q[ch] == ROLE_WAKING) && !sync_all_ready[ch] &&
          (timer_q[ch] >= ready_timeout_q);
      ready_event[ch] = (mode_q != LOOP_OFF) && rail_on && !ready_ignored &&
          (ready_timeout[ch] || ((role_q[ch] == ROLE_JOINING) || (role_q[ch] == ROLE_ACTIVE) ||
                                 (role_q[ch] == ROLE_SHED)) && !sync_all_ready[ch]);
      mask_event[ch] = (mode_q != LOOP_OFF) && rail_on && masked[ch] &&
          (role_q[ch] != ROLE_OFF) && (role_q[ch] != ROLE_RETIRED);
      fault[ch] = ready_event[ch] || mask_event[ch] || ((mode_q != LOOP_OFF) && rail_on &&
          (bal_pm_phase_fault[ch] || prot_pm_phase_fault[ch]) &&
          (role_q[ch] != ROLE_OFF) && (role_q[ch] != ROLE_RETIRED));
      demand_added = demand_added + num_t'(fault[ch] && powered_q[ch]);
    end
    any_fault = |fault;
  end

  // Takeover roles. A planned takeover keeps the mirrored roles. After an
  // unplanned one the stages have lost their bias, so every powered phase
  // wakes again. Without a valid image the start is the configured one, and
  // so is an unplanned start from an image with no powered phase (an owner
  // whose rail was off), which keeps the image's retired channels. A phase
  // fault of the takeover cycle retires the loaded role, and a powered one
  // adds to the loaded spare demand.
  logic xs_load;
  logic xs_image_powered;
  logic xs_fresh;
  role_e [NUM_CH-1:0] xs_role;
  num_t xs_count;
  num_t xs_added;
  logic xs_joining;

  assign xs_load = xs_all_ctrl.takeover && rail_on;

  always_comb begin
    xs_image_powered = 1'b0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      xs_image_powered = xs_image_powered || is_powered(xs_all_mirror.pm.role[ch]);
    end
  end

  assign xs_fresh = !xs_all_ctrl.resume_ok || (!xs_all_ctrl.planned && !xs_image_powered);

  always_comb begin
    xs_count   = '0;
    xs_added   = '0;
    xs_joining = 1'b0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (masked[ch] || xs_all_mirror.retired[ch]) begin
        xs_role[ch] = ROLE_RETIRED;
      end else if (xs_fresh) begin
        if ((role_q[ch] == ROLE_RETIRED) ||
            (xs_all_ctrl.resume_ok && (xs_all_mirror.pm.role[ch] == ROLE_RETIRED))) begin
          xs_role[ch] = ROLE_RETIRED;
        end else if (num_t'(ch) < active_count) begin
          xs_role[ch] = ROLE_WAKING;
        end else if (num_t'(ch) < spare_end) begin
          xs_role[ch] = ROLE_SPARE;
        end else begin
          xs_role[ch] = ROLE_OFF;
        end
      end else if (!xs_all_ctrl.planned && ((xs_all_mirror.pm.role[ch] == ROLE_ACTIVE) ||
                                            (xs_all_mirror.pm.role[ch] == ROLE_JOINING) ||
                                            (xs_all_mirror.pm.role[ch] == ROLE_SHED))) begin
        xs_role[ch] = ROLE_WAKING;
      end else begin
        xs_role[ch] = xs_all_mirror.pm.role[ch];
      end

      if (fault[ch]) begin
        xs_added = xs_added + num_t'(is_powered(xs_role[ch]));
        xs_role[ch] = ROLE_RETIRED;
      end

      xs_count   = xs_count + num_t'((xs_role[ch] == ROLE_ACTIVE) || (xs_role[ch] == ROLE_JOINING));
      xs_joining = xs_joining || (xs_role[ch] == ROLE_JOINING);
    end
  end

  // Period decision, from the roles at the start of the cycle
  role_e [NUM_CH-1:0] period_role;
  logic period_add;
  logic period_shed;
  logic period_skip;
  logic join_start;
  num_t slots;
  num_t taken;
  num_t excess;
  num_t add_limit;
  num_t added;
  logic light_ok;

  num_t [NUM_CH-1:0] active_above;
  num_t [NUM_CH-1:0] waking_below;

  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      active_above[ch] = '0;
      waking_below[ch] = '0;
      for (int other = 0; other < NUM_CH; other++) begin
        if ((other > ch) && active_q[other]) begin
          active_above[ch] = active_above[ch] + num_t'(1);
        end
        if ((other < ch) && waking_ready_q[other]) begin
          waking_below[ch] = waking_below[ch] + num_t'(1);
        end
      end
    end
  end

  always_comb begin
    period_role = role_q;
    period_add = 1'b0;
    period_shed = 1'b0;
    period_skip = 1'b0;
    join_start = 1'b0;
    taken = '0;
    added = '0;
    excess = (n_q > n_limit) ? n_q - n_limit : '0;
    slots = (n_q < n_limit) ? n_limit - n_q : '0;
    light_ok = regulating && (mode_q == LOOP_LINEAR) && !any_waking_q && !any_joining_q;
    add_limit = allon_seen_q ? slots : num_t'(1);

    if (decide_q) begin
      if (excess != '0) begin
        // Over the limit, highest channels first
        for (int ch = 0; ch < NUM_CH; ch++) begin
          if (active_q[ch] && (active_above[ch] < excess)) begin
            period_role[ch] = ROLE_SHED;
          end
        end
      end else begin
        // Woken channels. While the rail runs only the lowest one joins,
        // because joiners share one ramp.
        for (int ch = 0; ch < NUM_CH; ch++) begin
          if (waking_ready_q[ch]) begin
            if (waking_below[ch] >= slots) begin
              period_role[ch] = ROLE_SHED;
            end else if (!seq_all_ctrl.run) begin
              period_role[ch] = ROLE_ACTIVE;
            end else if (!any_joining_q && (waking_below[ch] == '0)) begin
              period_role[ch] = ROLE_JOINING;
            end
          end
        end
        join_start = seq_all_ctrl.run && !any_joining_q && (slots != '0) && (waking_ready_q != '0);
        if (waking_ready_q != '0) begin
          taken = (slots != '0) ? num_t'(1) : '0;
        end

        // Add back the lowest ready SHED channel, or after an all-on as many as fit
        if ((taken == '0) && (slots != '0) && (mode_q == LOOP_LINEAR) &&
            (!cfg_pm_cfg.shed_en || add_load_q || (n_q == '0) || allon_seen_q)) begin
          for (int ch = 0; ch < NUM_CH; ch++) begin
            if ((added < add_limit) && shed_ready_q[ch]) begin
              period_role[ch] = ROLE_ACTIVE;
              period_add = 1'b1;
              added = added + num_t'(1);
            end
          end
        end

        // Shed the highest ACTIVE channel on light load after the dwell
        if (!period_add && (taken == '0) && cfg_pm_cfg.shed_en && light_ok && shed_load_q &&
            (n_q > num_t'(1)) && (shed_dwell_q >= cfg_pm_cfg.dwell_periods)) begin
          for (int ch = NUM_CH - 1; ch >= 0; ch--) begin
            if (!period_shed && active_q[ch]) begin
              period_role[ch] = ROLE_SHED;
              period_shed = 1'b1;
            end
          end
        end

        // Pulse skipping at one phase after the dwell. A retirement in the
        // same cycle would end skip at once, so it keeps the mode LINEAR.
        if (!period_add && !period_shed && (taken == '0) && cfg_pm_cfg.skip_en && light_ok &&
            !any_fault && skip_load_q && (n_q == num_t'(1)) &&
            (skip_dwell_q >= cfg_pm_cfg.dwell_periods)) begin
          period_skip = 1'b1;
        end
      end

      // Join done
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if ((role_q[ch] == ROLE_JOINING) && join_done_q) begin
          period_role[ch] = ROLE_ACTIVE;
        end
      end
    end
  end

  // Merge faults, rescue and spare wake-ups
  role_e [NUM_CH-1:0] merged_role;
  logic [NUM_CH-1:0] rescue_pick;
  logic [NUM_CH-1:0] wake_pick;
  logic nothing_counted;
  logic wake_due;
  logic exhausted_event;

  always_comb begin
    nothing_counted = 1'b1;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      merged_role[ch] = fault[ch] ? ROLE_RETIRED : period_role[ch];
      if ((merged_role[ch] == ROLE_ACTIVE) || (merged_role[ch] == ROLE_JOINING)) begin
        nothing_counted = 1'b0;
      end
    end

    // Never leave the rail with nothing switching while a ready SHED phase
    // waits for the next load decision
    rescue_pick = '0;
    for (int ch = NUM_CH - 1; ch >= 0; ch--) begin
      if ((merged_role[ch] == ROLE_SHED) && sync_all_ready[ch]) begin
        rescue_pick = '0;
        rescue_pick[ch] = 1'b1;
      end
    end
    if (!any_fault || !nothing_counted) begin
      rescue_pick = '0;
    end

    // Spare wake-ups, one at a time in channel order
    wake_due  = (demand_q != '0) && !any_waking_q && !any_joining_q;
    wake_pick = '0;
    for (int ch = NUM_CH - 1; ch >= 0; ch--) begin
      if (spare_q[ch] && !fault[ch]) begin
        wake_pick = '0;
        wake_pick[ch] = 1'b1;
      end
    end
    if (!wake_due) begin
      wake_pick = '0;
    end
    exhausted_event = wake_due && (wake_pick == '0);
  end

  // A join rate of 0 would hold the ramp at the pre-bias duty for ever
  duty_t join_step;

  assign join_step = (cfg_pm_cfg.join_rate == '0) ? duty_t'(1) : duty_t'(cfg_pm_cfg.join_rate);

  // Next state
  logic skip_exit;
  logic skip_preload;
  logic skip_preload_q;

  always_comb begin
    role_next = merged_role;
    timer_next = timer_q;
    mode_next = mode_q;
    shed_dwell_next = shed_dwell_q;
    skip_dwell_next = skip_dwell_q;
    skip_run_next = skip_run_q;
    demand_next = demand_q;
    join_duty_next = join_duty_q;
    skip_exit = 1'b0;
    skip_preload = 1'b0;

    if (xs_load) begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        role_next[ch]  = xs_role[ch];
        timer_next[ch] = '0;
      end
      mode_next = LOOP_LINEAR;
      shed_dwell_next = '0;
      skip_dwell_next = '0;
      skip_run_next = '0;
      if (xs_fresh) begin
        demand_next = xs_added;
        join_duty_next = '0;
      end else begin
        demand_next = xs_all_mirror.pm.demand + xs_added;
        join_duty_next = xs_all_ctrl.planned ? xs_all_mirror.pm.join_duty : '0;
      end

      // The image's compensator states were frozen at the owner's skip entry
      skip_preload = xs_all_ctrl.resume_ok && xs_all_mirror.pm.skip;
    end else if (rail_stop) begin
      // Back at OFF
      for (int ch = 0; ch < NUM_CH; ch++) begin
        role_next[ch]  = (role_q[ch] == ROLE_RETIRED) ? ROLE_RETIRED : ROLE_OFF;
        timer_next[ch] = '0;
      end
      mode_next = LOOP_OFF;
      shed_dwell_next = '0;
      skip_dwell_next = '0;
      skip_run_next = '0;
      demand_next = '0;
      join_duty_next = '0;
    end else if (rail_start) begin
      // Initial roles from the committed configuration
      for (int ch = 0; ch < NUM_CH; ch++) begin
        timer_next[ch] = '0;
        if (role_q[ch] == ROLE_RETIRED) begin
          role_next[ch] = ROLE_RETIRED;
        end else if (num_t'(ch) < active_count) begin
          role_next[ch] = ROLE_WAKING;
        end else if (num_t'(ch) < spare_end) begin
          role_next[ch] = ROLE_SPARE;
        end else begin
          role_next[ch] = ROLE_OFF;
        end
      end
      mode_next = LOOP_LINEAR;
      shed_dwell_next = '0;
      skip_dwell_next = '0;
      skip_run_next = '0;
      demand_next = '0;
      join_duty_next = '0;
    end else if (mode_q != LOOP_OFF) begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (rescue_pick[ch]) begin
          role_next[ch] = ROLE_ACTIVE;
        end
        if (wake_pick[ch]) begin
          role_next[ch] = ROLE_WAKING;
        end
        if (cfg_all_cmd.clear_retired[ch] && (role_q[ch] == ROLE_RETIRED)) begin
          role_next[ch] = ROLE_SPARE;
        end

        // Ready timer in microseconds while WAKING
        if (role_q[ch] != ROLE_WAKING) begin
          timer_next[ch] = '0;
        end else if (tb_all_tick_us && (timer_q[ch] != timer_t'('1))) begin
          timer_next[ch] = timer_q[ch] + timer_t'(1);
        end
      end

      // Spare demand
      if (wake_due) begin
        demand_next = (wake_pick != '0) ? demand_q - num_t'(1) + demand_added : demand_added;
      end else begin
        demand_next = demand_q + demand_added;
      end

      if (decide_q) begin
        // Dwell counters count consecutive light ticks
        if (period_shed || period_add || (taken != '0) || !cfg_pm_cfg.shed_en || !light_ok ||
            !shed_load_q || (n_q <= num_t'(1))) begin
          shed_dwell_next = '0;
        end else begin
          shed_dwell_next = shed_dwell_q + dwell_t'(1);
        end

        if (period_skip || period_add || period_shed || (taken != '0) || !cfg_pm_cfg.skip_en ||
            !light_ok || any_fault || !skip_load_q || (n_q != num_t'(1))) begin
          skip_dwell_next = '0;
        end else begin
          skip_dwell_next = skip_dwell_q + dwell_t'(1);
        end

        if (period_skip) begin
          mode_next = LOOP_SKIP;
          skip_run_next = '0;
        end

        // Consecutive fired periods in SKIP
        if (mode_q == LOOP_SKIP) begin
          skip_run_next = skip_fire_q ? skip_run_q + num_t'(1) : '0;
          if (skip_fire_q && (skip_run_q + num_t'(1) >= cfg_pm_cfg.skip_exit)) begin
            skip_exit = 1'b1;
          end
        end

        // Join ramp
        if (any_joining_q) begin
          join_duty_next = (32'(join_duty_q) + 32'(join_step) > 32'(duty_t'('1))) ?
              duty_t'('1) : join_duty_q + join_step;
        end
      end

      // A new joiner starts from the pre-bias duty and first steps a period later
      if (join_start) begin
        join_duty_next = prebias_duty_q;
      end

      // Skip ends on a transient, a fault or the loop leaving regulation
      if (mode_q == LOOP_SKIP) begin
        if (trans_all_ctrl.event_pulse || any_fault || !regulating || !cfg_pm_cfg.skip_en) begin
          skip_exit = 1'b1;
        end
        if (skip_exit) begin
          mode_next = LOOP_LINEAR;
          skip_run_next = '0;
          skip_preload = 1'b1;
        end
      end
    end else begin
      // Rail off: a host clear returns a channel to OFF
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (cfg_all_cmd.clear_retired[ch] && (role_q[ch] == ROLE_RETIRED)) begin
          role_next[ch] = ROLE_OFF;
        end
      end
    end

    // Host retire mask in every state, and at a takeover the standby's sticky mask
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (masked[ch] || (xs_all_ctrl.takeover && xs_all_mirror.retired[ch])) begin
        role_next[ch] = ROLE_RETIRED;
      end
    end
  end

  // Fault events
  logic events_err;

  tk_pm_events #(
      .NUM_CH(NUM_CH)
  ) u_events (
      .clk(clk),
      .rst_n(rst_n),
      .pm_ready_event(ready_event),
      .pm_ready_timeout(ready_timeout),
      .pm_mask_event(mask_event),
      .pm_role(role_q),
      .pm_exhausted_event(exhausted_event),
      .pm_prot_event(pm_prot_event),
      .events_tmr_err(events_err)
  );

  // Registered outputs. N is counted on the merged roles and corrected for
  // the rescue, which only ever turns zero into one.
  num_t n_merged;
  logic any_joining_next;

  always_comb begin
    n_merged = '0;
    any_joining_next = 1'b0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      n_merged = n_merged + num_t'((merged_role[ch] == ROLE_ACTIVE) ||
                                   (merged_role[ch] == ROLE_JOINING));
      any_joining_next = any_joining_next || (merged_role[ch] == ROLE_JOINING);
    end
    if (xs_load) begin
      n_out = xs_count;
      any_joining_next = xs_joining;
    end else if (rail_start || rail_stop || (mode_q == LOOP_OFF)) begin
      n_out = '0;
      any_joining_next = 1'b0;
    end else if (rescue_pick != '0) begin
      n_out = num_t'(1);
    end else begin
      n_out = n_merged;
    end
  end

  // Bias enables
  logic bias_err;

  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      pm_dpwm_bias_next[ch] = is_powered(role_next[ch]);
    end
  end

  assign pm_dpwm_role_next = role_next;

  // The roles leave through the voter, so an upset of one flop cannot close a
  // channel's gate
  assign pm_all_role = role_q;

  tk_tmr_reg #(
      .W(NUM_CH),
      .RESET('0)
  ) u_bias (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(pm_dpwm_bias_next),
      .q(pm_all_bias_en),
      .err(bias_err)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pm_dpwm_n_active <= '0;
      pm_dpwm_ctrl <= '0;
      pm_vloop_hold <= 1'b0;
      skip_preload_q <= 1'b0;
      pm_vloop_preload <= '0;
      pm_scrub_tmr_err <= 1'b0;
    end else begin
      pm_dpwm_n_active <= n_out;
      pm_dpwm_ctrl.skip_mode <= mode_next == LOOP_SKIP;
      pm_dpwm_ctrl.skip_fire <= skip_fire_q;
      pm_dpwm_ctrl.skip_on <= cfg_pm_cfg.skip_on;
      pm_dpwm_ctrl.skip_band <= cfg_pm_cfg.skip_band;
      pm_dpwm_ctrl.join_valid <= any_joining_next;
      pm_dpwm_ctrl.join_duty <= join_duty_next;
      // The loop leaves skip in continuous conduction, so it restarts from the
      // pre-bias duty a cycle after the exit, with the hold stretched to meet it.
      pm_vloop_hold <= (mode_next == LOOP_SKIP) || skip_preload;
      skip_preload_q <= skip_preload;
      pm_vloop_preload.valid <= skip_preload_q;
      pm_vloop_preload.duty <= prebias_duty_q;
      pm_scrub_tmr_err <= (|role_err) || (|timer_err) || mode_err || shed_dwell_err ||
          skip_dwell_err || skip_run_err || demand_err || join_err || count_err || flags_err ||
          allon_seen_err || events_err || bias_err;
    end
  end

  // Mirror source. A retired channel is one whose phase fault was reported
  // and not yet cleared by the host.
  always_comb begin
    pm_xs_state = '0;
    pm_xs_state.n_active = n_q;
    pm_xs_state.skip = mode_q == LOOP_SKIP;
    pm_xs_state.demand = demand_q;
    pm_xs_state.join_duty = join_duty_q;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      pm_xs_state.role[ch] = role_q[ch];
      pm_xs_state.phase_fault[ch] = role_q[ch] == ROLE_RETIRED;
    end
  end

  // Summaries for the sequencer, protection and status, a cycle after the roles
  num_t spare_count_q;
  logic shed_usable_q;
  logic waking_out_q;
  logic active_out_q;

  always_comb begin
    spare_count_q = '0;
    shed_usable_q = 1'b0;
    waking_out_q  = 1'b0;
    active_out_q  = 1'b0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      spare_count_q = spare_count_q + num_t'(pm_all_role[ch] == ROLE_SPARE);
      shed_usable_q = shed_usable_q || ((pm_all_role[ch] == ROLE_SHED) && sync_all_ready[ch]);
      waking_out_q  = waking_out_q || (pm_all_role[ch] == ROLE_WAKING);
      active_out_q  = active_out_q || (pm_all_role[ch] == ROLE_ACTIVE);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pm_prot_last_phase <= 1'b0;
      pm_seq_phases_ready <= 1'b0;
      pm_cfg_status <= '0;
    end else begin
      pm_prot_last_phase <= (mode_q != LOOP_OFF) && (pm_dpwm_n_active <= num_t'(1)) &&
          !shed_usable_q;
      // The summary still shows the old roles in the takeover cycle
      pm_seq_phases_ready <= !waking_out_q && active_out_q && !xs_all_ctrl.takeover;
      pm_cfg_status.mode <= (trans_all_ctrl.hold && (mode_q != LOOP_OFF)) ? LOOP_OVERRIDE : mode_q;
      pm_cfg_status.n_active <= pm_dpwm_n_active;
      pm_cfg_status.spares_left <= (spare_count_q > num_t'(3)) ? 2'd3 : spare_count_q[1:0];
    end
  end

endmodule

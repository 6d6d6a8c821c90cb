// Random event sequences on two controllers

typedef enum int {
  XS_EVENT_LOAD,
  XS_EVENT_HANDOVER,
  XS_EVENT_OWNER_OFF,
  XS_EVENT_STANDBY_OFF,
  XS_EVENT_POWER_UP,
  XS_EVENT_RESET,
  XS_EVENT_BER,
  XS_EVENT_DROP,
  XS_EVENT_CUT,
  XS_EVENT_STUCK,
  XS_EVENT_PHASE_FAULT
} xs_event_e;

localparam int unsigned XS_EVENT_KINDS = 11;
localparam int unsigned XS_LINK_BER_PPM = 1000;
localparam real XS_STEADY_US = 150.0;
localparam int XS_OPEN_BAND = 10;
localparam real XS_PGOOD_WINDOW_MV = 24.0;
localparam real XS_ADC_LSB_MV = 2.0;
localparam real XS_RECOVERY_US = 1500.0;
localparam real XS_SWAP_US = 500.0;
localparam real XS_STEP_SETTLE_US = 25.0;
localparam real XS_STEP_EXCURSION_MV = 35.0;
localparam int unsigned XS_PLANNED_GAP_CYCLES = 72;
// From the drop to the reclaimed drive, past the reclaim wait W
localparam int unsigned XS_RECLAIM_GAP_MARGIN = 32;

// One drawn event and the gap that follows it
class tk_xs_event;
  xs_event_e kind;
  int target;
  real amps;
  real duration_us;
  int unsigned count;
  bit level;
  stage_fault_e fault;
  real gap_us;

  function string show();
    case (kind)
      XS_EVENT_LOAD: return $sformatf("load %.1f A", amps);
      XS_EVENT_HANDOVER: return $sformatf("CMD.handover to ctrl%0d", target);
      XS_EVENT_OWNER_OFF: return "owner power-off";
      XS_EVENT_STANDBY_OFF: return "standby power-off";
      XS_EVENT_POWER_UP: return "power-up of the unpowered controller";
      XS_EVENT_RESET: return $sformatf("reset of ctrl%0d for %0d cycles", target, count);
      XS_EVENT_BER: return $sformatf("%0d flips per million bit times both ways for %.0f us", XS_LINK_BER_PPM,
                                     duration_us);
      XS_EVENT_DROP: return $sformatf("%0d frames dropped from ctrl%0d", count, target);
      XS_EVENT_CUT: return $sformatf("%0d frames cut from ctrl%0d", count, target);
      XS_EVENT_STUCK: return $sformatf("line from ctrl%0d stuck at %0d for %.0f us", target, level, duration_us);
      default: return $sformatf("phase fault %s on an ACTIVE channel", fault.name());
    endcase
  endfunction
endclass

class tk_xs_test_random extends tk_xs_test;

  tk_xs_event events[$];
  real full_load_a;
  real load_a;
  int unsigned spare_count;
  bit powered_plan[2];

  // Event bookkeeping for the window rules
  int unsigned event_number;
  realtime event_time;
  realtime steady_since;
  bit steady_at_event;

  // Results XS_STATUS may show, as a bit mask per controller
  int unsigned result_mask[2];
  realtime command_time[2];

  // Ownership gaps
  realtime gap_start;
  bit in_gap;
  realtime last_release;
  int last_releaser;
  real worst_planned_gap_cycles;
  real worst_unplanned_gap_us;
  int unsigned gap_violations;
  int unsigned gaps_planned;
  int unsigned gaps_unplanned;

  // Power-good against the window
  int unsigned pgood_outside_run[2];
  int unsigned pgood_outside_events;
  int unsigned longest_pgood_outside;

  // Failed phases the host writes into RETIRE after a lone reset, and the case where it forgets
  logic [31:0] host_retire_mask;
  int unsigned seed;
  int unsigned forget_every;
  int unsigned forgotten_resets;

  // Phase faults
  int fault_channel[$];
  stage_fault_e fault_kind[$];
  int fault_frozen[$];
  realtime fault_retired_at[$];

  function new(tk_xs_env env);
    reg_phase_t phase;
    super.new(env, "random");
    phase = env.side[0].regs.get(REG_PHASE);
    spare_count = phase.spare_count;
    full_load_a = env.num_ch >= 8 ? 48.0 : 24.0;
    command_time[0] = -1.0e12;
    command_time[1] = -1.0e12;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("forget_every=%d", forget_every)) forget_every = 3;
    host_retire_mask = '0;
    last_release = -1.0e12;
    last_releaser = -1;
  endfunction

  function real draw_real(real low, real high, real step);
    int unsigned steps;
    steps = $rtoi((high - low) / step + 0.5);
    return low + step * real'($urandom_range(steps, 0));
  endfunction

  // Power events keep at least one controller powered, and phase faults stop at the spares
  function void draw();
    int unsigned count;
    int unsigned faults;
    powered_plan[0] = 1'b1;
    powered_plan[1] = 1'b1;
    count = $urandom_range(10, 4);
    while (events.size() < count) begin
      tk_xs_event e;
      e = new();
      e.kind = xs_event_e'($urandom_range(XS_EVENT_KINDS - 1, 0));
      e.target = $urandom_range(1, 0);
      e.gap_us = draw_real(20.0, 800.0, 1.0);
      case (e.kind)
        XS_EVENT_LOAD: e.amps = draw_real(1.0, full_load_a, 0.5);
        XS_EVENT_OWNER_OFF, XS_EVENT_STANDBY_OFF: begin
          if (!(powered_plan[0] && powered_plan[1])) continue;
          powered_plan[e.kind == XS_EVENT_OWNER_OFF ? 0 : 1] = 1'b0;
        end
        XS_EVENT_POWER_UP: begin
          if (powered_plan[0] && powered_plan[1]) continue;
          powered_plan[0] = 1'b1;
          powered_plan[1] = 1'b1;
        end
        XS_EVENT_RESET: e.count = $urandom_range(16, 1);
        XS_EVENT_BER: e.duration_us = draw_real(100.0, 1000.0, 10.0);
        XS_EVENT_DROP, XS_EVENT_CUT: e.count = $urandom_range(3, 1);
        XS_EVENT_STUCK: begin
          e.level = $urandom_range(1, 0);
          e.duration_us = draw_real(5.0, 300.0, 1.0);
        end
        XS_EVENT_PHASE_FAULT: begin
          if (faults >= spare_count) continue;
          faults++;
          case ($urandom_range(2, 0))
            0: e.fault = STAGE_FAULT_OPEN;
            1: e.fault = STAGE_FAULT_SHORT;
            default: e.fault = STAGE_FAULT_STUCK_SENSOR;
          endcase
        end
        default: ;
      endcase
      events.push_back(e);
    end
  endfunction

  // Fixed sequence for +script=lone_restart: an open phase at +load_a (with +short_first=1 a
  // shorted phase before it), the standby powered off and the lone owner reset for +reset_cycles
  // cycles, after which the host writes RETIRE at once
  function bit script_events();
    string script;
    int unsigned cycles;
    bit short_first;
    tk_xs_event e;
    if (!$value$plusargs("script=%s", script)) return 1'b0;
    if (script != "lone_restart") $fatal(1, "unknown event script %s", script);
    if (!$value$plusargs("reset_cycles=%d", cycles)) cycles = 4;
    if (!$value$plusargs("short_first=%d", short_first)) short_first = 1'b0;

    if (short_first) begin
      e = new();
      e.kind = XS_EVENT_PHASE_FAULT;
      e.fault = STAGE_FAULT_SHORT;
      e.gap_us = 400.0;
      events.push_back(e);
    end

    e = new();
    e.kind = XS_EVENT_PHASE_FAULT;
    e.fault = STAGE_FAULT_OPEN;
    e.gap_us = 600.0;
    events.push_back(e);

    e = new();
    e.kind = XS_EVENT_STANDBY_OFF;
    e.gap_us = 100.0;
    events.push_back(e);

    e = new();
    e.kind = XS_EVENT_RESET;
    e.target = 0;
    e.count = cycles;
    e.gap_us = 400.0;
    events.push_back(e);
    return 1'b1;
  endfunction

  function int owner_now();
    if (env.bif.pad_oe[0] === 1'b1) return 0;
    if (env.bif.pad_oe[1] === 1'b1) return 1;
    return env.model.oe_rise[0] > env.model.oe_rise[1] ? 0 : 1;
  endfunction

  function bit running(int c);
    return env.side[c].powered && env.rif[c].rst_n === 1'b1;
  endfunction

  // One owner with power-good for the settling time the test plan gives a load, and no event in it
  function bit steady();
    int c;
    c = owner_now();
    return $realtime - event_time >= XS_STEADY_US * 1us && env.bif.pad_oe[c] === 1'b1 &&
           env.rif[c].pgood === 1'b1 && steady_since >= 0 && $realtime - steady_since >= XS_STEADY_US * 1us;
  endfunction

  // Ownership, power-good and results, every plant cycle
  task automatic monitor();
    bit oe_before[2];
    int unsigned armed_before[2];
    forever begin
      int owners;
      env.wait_cycles(1);
      owners = 0;
      for (int c = 0; c < 2; c++) begin
        bit oe_now;
        oe_now = env.bif.pad_oe[c] === 1'b1;
        owners += oe_now ? 1 : 0;
        if (oe_now && !oe_before[c]) begin
          if (env.model.armed_claims[c] != armed_before[c]) result_mask[c] = 1 << 2;
          else if (last_releaser == c && $realtime - last_release < 3us) result_mask[c] = (1 << 1) | (1 << 6);
          else result_mask[c] = 1 << 6;
          armed_before[c] = env.model.armed_claims[c];
          check_carried(c);
          if (in_gap && last_releaser >= 0 && last_releaser != c && gap_start - last_release < 1ns &&
              $realtime - last_release > XS_PLANNED_GAP_CYCLES * 12.5ns) begin
            gap_violations++;
            $display("[%0t] ctrl%0d took the drive %.0f cycles after the planned release", $realtime, c,
                     ($realtime - last_release) / 12.5ns);
          end
        end
        if (!oe_now && oe_before[c] && running(c)) begin
          result_mask[c] = 1 << 1;
          last_release = $realtime;
          last_releaser = c;
        end
        if (!oe_now && oe_before[c] && !running(c)) begin
          last_release = -1.0e12;
          last_releaser = -1;
        end
        oe_before[c] = oe_now;
        check_pgood_window(c);
      end
      check_gap(owners);
      if (owners == 1) mark_retired(owner_now());
      if (owners == 1 && env.rif[owner_now()].pgood === 1'b1) begin
        if (steady_since < 0) steady_since = $realtime;
      end else steady_since = -1.0;
    end
  endtask

  // Power-good high says the owner's samples lie inside the window; one ADC step and 1 us of
  // sample and conversion delay are allowed
  function void check_pgood_window(int c);
    real error_mv;
    if (!running(c) || env.rif[c].pgood !== 1'b1) begin
      pgood_outside_run[c] = 0;
      return;
    end
    error_mv = (env.plant.vout_v - target_v) * 1000.0;
    if (error_mv < 0.0) error_mv = -error_mv;
    if (error_mv > XS_PGOOD_WINDOW_MV + XS_ADC_LSB_MV) pgood_outside_run[c]++;
    else pgood_outside_run[c] = 0;
    if (pgood_outside_run[c] > longest_pgood_outside) longest_pgood_outside = pgood_outside_run[c];
    if (pgood_outside_run[c] == CLK_PER_US) begin
      pgood_outside_events++;
      $display("[%0t] ctrl%0d pgood high with Vout %.1f mV for 1 us", $realtime, c, env.plant.vout_v * 1000.0);
    end
  endfunction

  // No owner is allowed only from a planned release until the armed standby or the old owner's
  // reclaim takes the line, or from the owner's loss until the first running controller may claim
  function void check_gap(int owners);
    realtime now;
    realtime allowed;
    bit planned;
    now = $realtime;
    if (owners != 0 || (!running(0) && !running(1))) begin
      if (in_gap && owners != 0) begin
        real took;
        took = (now - gap_start) / 12.5ns;
        if (last_releaser >= 0 && now - last_release < 10us) begin
          gaps_planned++;
          if (took > worst_planned_gap_cycles) worst_planned_gap_cycles = took;
        end else begin
          gaps_unplanned++;
          if (took * 0.0125 > worst_unplanned_gap_us) worst_unplanned_gap_us = took * 0.0125;
        end
      end
      in_gap = 1'b0;
      return;
    end
    if (!in_gap) begin
      in_gap = 1'b1;
      gap_start = now;
    end
    planned = last_releaser >= 0 && gap_start - last_release < 1ns;
    if (planned) begin
      allowed = last_release + (env.model.reclaim_start(last_releaser) + XS_RECLAIM_GAP_MARGIN) * 12.5ns;
    end else begin
      allowed = 1.0e15;
      for (int c = 0; c < 2; c++) begin
        realtime may_claim;
        if (!running(c)) continue;
        may_claim = env.model.line_fall + (XS_HB_TIMEOUT_US + 1.2) * 1us;
        if (env.model.release_time[c] + (XS_HB_TIMEOUT_US + XS_HOLDOFF_US + 1) * 1us > may_claim)
          may_claim = env.model.release_time[c] + (XS_HB_TIMEOUT_US + XS_HOLDOFF_US + 1) * 1us;
        if (may_claim + 2us < allowed) allowed = may_claim + 2us;
      end
    end
    if (now > allowed && now - 12.5ns <= allowed) begin
      gap_violations++;
      $display("[%0t] no owner since %0t, allowed until %0t (%s)", now, gap_start, allowed,
               planned ? "planned release" : "owner lost");
    end
  endfunction

  // The board-level rule of the environment holds a faulted channel as never to be driven while
  // the owner reads it RETIRED and every running twin holds a live image that keeps it so, because
  // only then does every takeover keep it RETIRED
  function void mark_retired(int owner);
    // The roles a new owner took from the image are read back by the next poll only
    if ($realtime - env.model.oe_rise[owner] < 10us) return;
    foreach (fault_channel[i]) begin
      int k;
      bit carried;
      k = fault_channel[i];
      carried = env.bif.retired_read[owner][k] === 1'b1;
      for (int c = 0; c < 2; c++) begin
        if (c == owner || !running(c)) continue;
        if (!env.rx[c].set_valid || $realtime - env.rx[c].last_adopt_time > XS_IMAGE_AGE - 10us ||
            env.rx[c].image_role(k) != 3'd6)
          carried = 1'b0;
      end
      env.retired[k] = carried;
    end
  endfunction

  // A set adopted after a retirement carries it, so the new owner keeps the phase RETIRED
  function void check_carried(int c);
    tk_xs_decoder rx;
    rx = env.rx[c];
    foreach (fault_channel[i]) begin
      if (fault_retired_at[i] < 0.0 || !rx.set_valid || rx.last_adopt_time < fault_retired_at[i] + 80us ||
          $realtime - rx.last_adopt_time > XS_IMAGE_AGE)
        continue;
      sb.check(rx.image_role(fault_channel[i]) == 3'd6, $sformatf("takeover_keeps_channel%0d_retired", fault_channel[i]),
               $sformatf("ctrl%0d took over with an image that shows role %0d", c, rx.image_role(fault_channel[i])));
    end
  endfunction

  // Lightest rail load at which the balance part promises to find an open phase
  function real open_load_a();
    return env.num_ch >= 8 ? 12.0 : 6.0;
  endfunction

  // A frozen sensor outside the open band is found at any load, a short always
  function bit found_now(int i);
    int frozen;
    frozen = fault_frozen[i] < 0 ? -fault_frozen[i] : fault_frozen[i];
    return fault_kind[i] == STAGE_FAULT_SHORT || load_a >= open_load_a() ||
           (fault_kind[i] == STAGE_FAULT_STUCK_SENSOR && frozen > XS_OPEN_BAND);
  endfunction

  function bit faulted(int k);
    foreach (fault_channel[i]) if (fault_channel[i] == k) return 1'b1;
    return 1'b0;
  endfunction

  // Every running controller against the ownership model, and the handover result it may show
  task automatic check_status(string label);
    for (int c = 0; c < 2; c++) begin
      xs_status_t s;
      logic [31:0] word;
      if (!running(c)) continue;
      check_xs(c, $sformatf("%s_ctrl%0d", label, c));
      if (!running(c)) continue;
      env.side[c].read_xs(s, word);
      if ($realtime - command_time[c] < 350us) continue;
      sb.check(result_mask[c][s.handover_result], $sformatf("%s_ctrl%0d_result", label, c),
               $sformatf("handover_result %0d, allowed mask 0x%02h", s.handover_result, result_mask[c]));
    end
  endtask

  // XS_STATUS read in the first cycle after a reset shows a controller that has seen nothing
  task automatic first_cycle_read(int c, int unsigned cycles, string label);
    xs_status_t s;
    logic [31:0] word;
    int unsigned completed;
    completed = env.side[c].apb.driver.completed_count;
    repeat (cycles + 1) @(negedge env.rif[c].clk);
    env.side[c].apb.read(ADDR_XS_STATUS, word, 0);
    s = tk_xs_unpack(word);
    $display("[%0t] XS_STATUS ctrl%0d first cycle after %s: 0x%08h", $realtime, c, label, word);
    sb.check(env.side[c].apb.driver.completed_count == completed + 1, {label, "_first_read_done"},
             "the read did not complete");
    sb.check(word == 32'(c) << 13, {label, "_first_read_value"}, $sformatf(
             "0x%08h, expected LISTEN with ctrl_id %0d and nothing else", word, c));
    result_mask[c] = 1;
  endtask

  // Vout extremes over a window that ends early at the given time
  task automatic watch_rail(real window_us, realtime stop_at, output real low_mv, output real high_mv,
                            output bit cut_short);
    realtime stop;
    stop = $realtime + window_us * 1us;
    cut_short = stop > stop_at;
    if (cut_short) stop = stop_at;
    low_mv = 1.0e6;
    high_mv = -1.0e6;
    while ($realtime < stop) begin
      real v;
      env.wait_cycles(1);
      v = env.plant.vout_v * 1000.0;
      if (v < low_mv) low_mv = v;
      if (v > high_mv) high_mv = v;
    end
  endtask

  task automatic do_load(tk_xs_event e, int n, realtime next_at);
    real from_a;
    real step;
    bit covered;
    bit cut_short;
    real low_mv;
    real high_mv;
    from_a = load_a;
    step = e.amps - from_a;
    covered = steady_at_event && env.num_ch >= 8 && from_a >= 12.0 && e.amps > from_a && e.amps <= 36.0;
    load_a = e.amps;
    env.plant.set_load(e.amps, (step < 0.0 ? -step : step) + 0.1);
    watch_rail(1.0 + XS_STEP_SETTLE_US, next_at, low_mv, high_mv, cut_short);
    sb.info($sformatf("event%0d_step_low_mv", n), low_mv, "mV");
    sb.info($sformatf("event%0d_step_high_mv", n), high_mv, "mV");
    if (!covered || cut_short) begin
      $display("EVENT %0d load step %.1f A to %.1f A: no figure for this case, invariants only", n, from_a, e.amps);
      return;
    end
    sb.measure_min($sformatf("event%0d_step_low_mv", n), low_mv, target_v * 1000.0 - XS_STEP_EXCURSION_MV, "mV");
    watch_rail(50.0, next_at, low_mv, high_mv, cut_short);
    if (high_mv < low_mv) return;
    if (cut_short) $display("EVENT %0d settled window cut short by the next event", n);
    band_limits($sformatf("event%0d_settled", n), low_mv, high_mv, 0.01);
  endtask

  function void band_limits(string label, real low_mv, real high_mv, real fraction);
    sb.measure_min({label, "_min_mv"}, low_mv, target_v * 1000.0 - band_mv(fraction), "mV");
    sb.measure_max({label, "_max_mv"}, high_mv, target_v * 1000.0 + band_mv(fraction), "mV");
  endfunction

  function bit link_clean();
    for (int d = 0; d < 2; d++)
      if (env.lnk[d].ber_ppm != 0 || env.lnk[d].stuck_en || env.lnk[d].drop_next != 0 || env.lnk[d].cut_next != 0)
        return 1'b0;
    return 1'b1;
  endfunction

  // Whole periods between the old owner's last turn-on before the release and the new owner's
  // first, less one, summed over the channels the old owner switched
  function int unsigned lost_pulses(int old_owner, int new_owner, realtime released, string label);
    int unsigned total;
    for (int k = 0; k < env.num_ch; k++) begin
      realtime last_old;
      realtime first_new;
      int gap;
      last_old = -1.0;
      first_new = -1.0;
      for (int i = 0; i < env.pulses.rise[k].size(); i++) begin
        if (env.pulses.driver[k][i] == old_owner && env.pulses.rise[k][i] <= released &&
            env.pulses.rise[k][i] > released - 20us)
          last_old = env.pulses.rise[k][i];
        if (env.pulses.driver[k][i] == new_owner && env.pulses.rise[k][i] > released && first_new < 0.0)
          first_new = env.pulses.rise[k][i];
      end
      if (last_old < 0.0) continue;
      if (first_new < 0.0) begin
        $display("%s channel %0d has no pulse from the new owner", label, k);
        total += 100;
        continue;
      end
      gap = $rtoi((first_new - last_old) / XS_PERIOD + 0.5) - 1;
      if (gap > 0) total += gap;
    end
    return total;
  endfunction

  task automatic do_handover(tk_xs_event e, int n, realtime next_at);
    bit covered;
    int c;
    bit ok;
    real low_mv;
    real high_mv;
    bit cut_short;
    realtime start;
    int unsigned board_low;
    int unsigned run;
    bit must_complete;
    bit first_pgood;
    c = e.target;
    covered = steady_at_event && env.bif.pad_oe[c] === 1'b1 && running(1 - c);

    // A standby with an image, an equal CRC and a clean link must take the handover
    must_complete = 1'b0;
    if (covered) begin
      xs_status_t s;
      logic [31:0] word;
      env.side[1 - c].read_xs(s, word);
      must_complete = s.role == XS_STANDBY && s.set_valid && !s.cfg_mismatch && link_clean();
    end
    command_time[c] = $realtime;
    if (env.bif.pad_oe[c] === 1'b1) result_mask[c] |= (1 << 3) | (1 << 4) | (1 << 5);
    else result_mask[c] |= 1 << 3;
    handover_command(c);
    if (!covered) begin
      $display("EVENT %0d handover to ctrl%0d outside steady regulation or not to the owner: invariants only", n, c);
      return;
    end

    // Rail and board pgood from the command to 200 us after the new owner's drive
    start = $realtime;
    low_mv = 1.0e6;
    high_mv = -1.0e6;
    board_low = 0;
    run = 0;
    ok = 1'b0;
    while ($realtime < next_at && !(ok && $realtime - env.model.oe_rise[1 - c] > 200us) && $realtime - start < 600us) begin
      real v;
      env.wait_cycles(1);
      v = env.plant.vout_v * 1000.0;
      if (v < low_mv) low_mv = v;
      if (v > high_mv) high_mv = v;
      if (env.rif[0].pgood !== 1'b1 && env.rif[1].pgood !== 1'b1) begin
        run++;
        if (run > board_low) board_low = run;
      end else run = 0;
      if (env.bif.pad_oe[1 - c] === 1'b1 && !ok) begin
        ok = 1'b1;
        first_pgood = env.rif[1 - c].pgood === 1'b1;
      end
    end
    if (must_complete && $realtime - start >= 300us)
      sb.check(ok, $sformatf("event%0d_handover_done", n), "the standby did not take the drive within 300 us");
    if (!ok || $realtime - env.model.oe_rise[1 - c] < 200us) begin
      $display("EVENT %0d handover to ctrl%0d not completed or not judged before the next event, after %.1f us", n,
               c, ($realtime - start) / 1us);
      return;
    end
    band_limits($sformatf("event%0d_handover", n), low_mv, high_mv, 0.01);
    sb.measure_max($sformatf("event%0d_handover_lost_pulses", n),
                   real'(lost_pulses(c, 1 - c, env.model.oe_fall[c], $sformatf("EVENT %0d", n))), 1.0, "pulses");
    sb.info($sformatf("event%0d_drive_gap_cycles", n), (env.model.oe_rise[1 - c] - env.model.oe_fall[c]) / 12.5ns,
            "cycles");
    sb.check(first_pgood, $sformatf("event%0d_new_owner_pgood", n),
             "the new owner's pgood was low in its first drive_oe cycle, after a handover in regulation");
    sb.measure_max($sformatf("event%0d_board_pgood_low_cycles", n), real'(board_low),
                   (env.model.oe_rise[1 - c] - env.model.oe_fall[c]) / 12.5ns + 4.0, "cycles");
  endtask

  // The twin claims by the unplanned rules, and power-good returns within the recovery time
  task automatic after_loss(int c, int n, realtime t_loss, realtime next_at);
    int twin;
    realtime start;
    realtime pgood_at;
    twin = 1 - c;
    start = $realtime;
    while (env.bif.pad_oe[twin] !== 1'b1 && $realtime < next_at) env.wait_cycles(1);
    if (env.bif.pad_oe[twin] !== 1'b1) return;
    sb.info($sformatf("event%0d_loss_to_claim_us", n), (env.model.claim_rise[twin] - t_loss) / 1us, "us");
    sb.info($sformatf("event%0d_loss_to_drive_us", n), (env.model.oe_rise[twin] - t_loss) / 1us, "us");
    pgood_at = -1.0;
    while ($realtime < next_at && $realtime - t_loss < XS_RECOVERY_US * 1us) begin
      if (env.rif[twin].pgood === 1'b1) begin
        pgood_at = $realtime;
        break;
      end
      env.wait_cycles(8);
    end
    if (pgood_at > 0.0) sb.info($sformatf("event%0d_loss_to_pgood_us", n), (pgood_at - t_loss) / 1us, "us");
    else if ($realtime - t_loss >= XS_RECOVERY_US * 1us)
      sb.check(1'b0, $sformatf("event%0d_pgood_after_takeover", n), "no power-good within 1.5 ms of the loss");
    else $display("EVENT %0d next event before power-good returned: pgood not judged", n);
  endtask

  task automatic do_power_off(int c, int n, realtime next_at);
    bit was_owner;
    was_owner = env.bif.pad_oe[c] === 1'b1;
    env.power_off(c);
    if (was_owner) after_loss(c, n, $realtime, next_at);
  endtask

  task automatic do_power_up(int n);
    int c;
    c = env.side[0].powered ? 1 : 0;
    polling = 1'b0;
    fork
      env.power_on(c);
      first_cycle_read(c, 9, $sformatf("event%0d_power_up", n));
    join
    polling = 1'b1;
    if (host_retire_mask != 0) begin
      env.side[c].apb.write_reg(REG_RETIRE, host_retire_mask);
      env.side[c].apb.commit();
    end
    configure(c);
  endtask

  task automatic do_reset(tk_xs_event e, int n, realtime next_at);
    bit was_owner;
    realtime t_reset;
    int c;
    c = env.side[e.target].powered ? e.target : 1 - e.target;
    $display("EVENT %0d resets ctrl%0d, the %s", n, c, env.bif.pad_oe[c] === 1'b1 ? "owner" : "standby");
    polling = 1'b0;
    env.wait_us(6.0);
    was_owner = env.bif.pad_oe[c] === 1'b1;
    t_reset = $realtime;
    fork
      env.reset(c, e.count);
      first_cycle_read(c, e.count, $sformatf("event%0d_reset", n));
    join
    polling = 1'b1;
    if (!running(1 - c)) lone_restart(c, n);
    else configure(c);
    if (was_owner && running(1 - c)) after_loss(c, n, t_reset, next_at);
  endtask

  // A controller reset with no twin running has lost its RETIRED roles, so the host writes the
  // phases it has seen retired into RETIRE and commits it before it enables the rail. In a drawn
  // share of these restarts the host forgets, and the detectors must retire each phase again.
  // The draw hashes the seed and the event number, so that the other draws keep their sequence.
  task automatic lone_restart(int c, int n);
    bit forget;
    logic [31:0] mask;
    mask = '0;
    foreach (fault_channel[i]) if (fault_retired_at[i] >= 0.0) mask[fault_channel[i]] = 1'b1;
    forget = forget_every != 0 && ((seed * 7 + n) % forget_every) == 0;
    $display("EVENT %0d lone restart of ctrl%0d, failed phases 0x%02h, host %s RETIRE", n, c, mask,
             forget ? "forgets" : "writes");
    if (mask != 0 && !forget) begin
      host_retire_mask |= mask;
      env.side[c].apb.write_reg(REG_RETIRE, host_retire_mask);
      env.side[c].apb.commit();
    end
    if (mask != 0 && forget) begin
      forgotten_resets++;
      foreach (fault_channel[i]) begin
        if (fault_retired_at[i] < 0.0) continue;
        env.retired[fault_channel[i]] = 1'b0;
        fork
          automatic int k = fault_channel[i];
          automatic stage_fault_e kind = fault_kind[i];
          automatic int frozen = fault_frozen[i];
          redetect(c, k, kind, n, frozen);
        join_none
      end
    end
    configure(c);
  endtask

  // Cycles from the channel's first pulse after the restart until its bias falls, a short within
  // 43 cycles of the balance part, an open phase or a stuck sensor within the re-detection bound
  task automatic redetect(int c, int k, stage_fault_e kind, int n, int frozen);
    realtime start;
    realtime first_pulse;
    start = $realtime;
    first_pulse = -1.0;
    while ($realtime - start < XS_SWAP_US * 1us && running(c)) begin
      env.wait_cycles(1);
      if (first_pulse < 0.0 && env.bif.pad_oe[c] === 1'b1 && env.bif.pin_pwm_en[k] === 1'b1 &&
          env.bif.pin_pwm[k] === 1'b1)
        first_pulse = $realtime;
      if (first_pulse >= 0.0 && env.bif.pin_bias_en[k] !== 1'b1) break;
    end
    if (!running(c)) return;
    if (first_pulse < 0.0) begin
      $display("EVENT %0d channel %0d not driven after the restart, no re-detection judged", n, k);
      return;
    end
    if (kind == STAGE_FAULT_SHORT)
      sb.measure_max($sformatf("event%0d_redetect_ch%0d_cycles", n, k), ($realtime - first_pulse) / 12.5ns, 43.0,
                     "cycles");
    else
      check_redetect($sformatf("event%0d_redetect_ch%0d", n, k), c, k, first_pulse, $realtime,
                     found_as_open(kind, frozen));
  endtask

  task automatic do_link(tk_xs_event e, realtime next_at);
    case (e.kind)
      XS_EVENT_BER: begin
        env.lnk[0].ber_ppm = XS_LINK_BER_PPM;
        env.lnk[1].ber_ppm = XS_LINK_BER_PPM;
        while ($realtime - event_time < e.duration_us * 1us) env.wait_cycles(8);
        env.lnk[0].ber_ppm = 0;
        env.lnk[1].ber_ppm = 0;
      end
      XS_EVENT_DROP: env.lnk[e.target].drop_next = e.count;
      XS_EVENT_CUT: env.lnk[e.target].cut_next = e.count;
      default: begin
        env.lnk[e.target].stuck_level = e.level;
        env.lnk[e.target].stuck_en = 1'b1;
        while ($realtime - event_time < e.duration_us * 1us) env.wait_cycles(8);
        env.lnk[e.target].stuck_en = 1'b0;
      end
    endcase
  endtask

  // Faults the balance part promises to find: a short always, an open phase or a stuck sensor
  // from 12 A (6 A in the small build), where the other phases carry current
  task automatic do_phase_fault(tk_xs_event e, int n, realtime next_at);
    logic [31:0] roles;
    int c;
    int active[$];
    int ch;
    bit covered;
    bit detectable;
    realtime start;
    real low_mv;
    real high_mv;
    int unsigned now_active;
    c = owner_now();
    env.side[c].apb.read(ADDR_ROLES, roles);
    for (int k = 0; k < env.num_ch; k++) if (roles[4*k+:3] == 3'd4 && !faulted(k)) active.push_back(k);
    if (active.size() == 0) begin
      $display("EVENT %0d no ACTIVE channel on ctrl%0d, no fault made", n, c);
      return;
    end
    ch = active[$urandom_range(active.size() - 1, 0)];
    detectable = e.fault == STAGE_FAULT_SHORT || load_a >= open_load_a();
    covered = steady_at_event && detectable;
    env.stages.inject(ch, e.fault);

    // Both controllers read the one sensor of the stage
    if (e.fault == STAGE_FAULT_STUCK_SENSOR) begin
      isense_t frozen;
      frozen = tk_stage_model::current_code(env.plant.phase_a[ch]);
      for (int side = 0; side < 2; side++) begin
        env.side[side].sense.inject(ch, STAGE_FAULT_STUCK_SENSOR);
        env.side[side].sense.stuck_value[ch] = frozen;
      end
    end
    fault_channel.push_back(ch);
    fault_kind.push_back(e.fault);
    fault_frozen.push_back(int'(env.side[0].sense.stuck_value[ch]));
    fault_retired_at.push_back(-1.0);
    $display("EVENT %0d %s on channel %0d at %.1f A, owner ctrl%0d", n, e.fault.name(), ch, load_a, c);

    start = $realtime;
    low_mv = 1.0e6;
    high_mv = -1.0e6;
    while ($realtime - start < XS_SWAP_US * 1us && $realtime < next_at) begin
      real v;
      env.wait_cycles(1);
      v = env.plant.vout_v * 1000.0;
      if (v < low_mv) low_mv = v;
      if (v > high_mv) high_mv = v;
      if (fault_retired_at[$] < 0.0 && env.bif.retired_read[owner_now()][ch] === 1'b1) fault_retired_at[$] = $realtime;
    end
    sb.info($sformatf("event%0d_fault_low_mv", n), low_mv, "mV");
    sb.info($sformatf("event%0d_fault_high_mv", n), high_mv, "mV");
    if (fault_retired_at[$] > 0.0) sb.info($sformatf("event%0d_retired_after_us", n), (fault_retired_at[$] - start) / 1us, "us");
    if (!covered || $realtime - start < XS_SWAP_US * 1us) begin
      $display("EVENT %0d fault outside steady regulation, undetectable at this load or cut short: invariants only", n);
      return;
    end
    band_limits($sformatf("event%0d_fault", n), low_mv, high_mv, 0.03);
    sb.check(fault_retired_at[$] > 0.0, $sformatf("event%0d_retired", n),
             $sformatf("channel %0d not RETIRED on the owner within 500 us", ch));
    env.side[owner_now()].apb.read(ADDR_ROLES, roles);
    now_active = 0;
    for (int k = 0; k < env.num_ch; k++) if (roles[4*k+:3] == 3'd4) now_active++;
    $display("ROLES ctrl%0d 0x%08h", owner_now(), roles);
    sb.measure_min($sformatf("event%0d_active_after_swap", n), real'(now_active), real'(active_count), "channels");
  endtask

  task automatic run_event(tk_xs_event e, int n);
    realtime next_at;
    steady_at_event = steady();
    event_time = $realtime;
    event_number = n;
    next_at = event_time + e.gap_us * 1us;
    $display("[%0t] EVENT %0d %s, next in %.0f us", $realtime, n, e.show(), e.gap_us);
    case (e.kind)
      XS_EVENT_LOAD: do_load(e, n, next_at);
      XS_EVENT_HANDOVER: do_handover(e, n, next_at);
      XS_EVENT_OWNER_OFF: do_power_off(owner_now(), n, next_at);
      XS_EVENT_STANDBY_OFF: do_power_off(1 - owner_now(), n, next_at);
      XS_EVENT_POWER_UP: do_power_up(n);
      XS_EVENT_RESET: do_reset(e, n, next_at);
      XS_EVENT_PHASE_FAULT: do_phase_fault(e, n, next_at);
      default: do_link(e, next_at);
    endcase
    while ($realtime < next_at - 20us) env.wait_cycles(8);
    check_status($sformatf("event%0d", n));
    while ($realtime < next_at) env.wait_cycles(8);
  endtask

  virtual task run();
    real took_us;
    int c;
    logic [31:0] roles;
    if (script_events()) begin
      if (!$value$plusargs("load_a=%f", load_a)) load_a = full_load_a / 2.0;
    end else begin
      draw();
      load_a = draw_real(1.0, full_load_a, 0.5);
    end
    $display("RANDOM start at %.1f A, %0d events, full load %.0f A, %0d spares", load_a, events.size(), full_load_a,
             spare_count);
    foreach (events[i]) $display("RANDOM event %0d: %s, then %.0f us", i, events[i].show(), events[i].gap_us);
    steady_since = -1.0;
    event_time = -1.0e12;
    result_mask[0] = 1 << 0;
    result_mask[1] = 1 << 0;
    fork
      monitor();
    join_none
    standard_start(load_a);
    check_status("start");
    foreach (events[i]) run_event(events[i], i);

    // Power-good within the recovery time of the last event, then regulation and one owner
    event_time = $realtime;
    c = owner_now();
    wait_pgood(c, XS_RECOVERY_US, took_us);
    sb.info("end_to_pgood_us", took_us, "us");
    env.wait_us(XS_STEADY_US);
    measure_regulation("end", 50.0);
    check_owner(owner_now(), "end");
    check_status("end");
    foreach (fault_channel[i]) begin
      if (!found_now(i)) begin
        $display("END fault %0d on channel %0d not judged at %.1f A", i, fault_channel[i], load_a);
        continue;
      end
      c = owner_now();
      env.side[c].apb.read(ADDR_ROLES, roles);
      sb.check(roles[4*fault_channel[i]+:3] == 3'd6, $sformatf("end_fault%0d_retired", i),
               $sformatf("channel %0d reads role %0d on the owner", fault_channel[i], roles[4*fault_channel[i]+:3]));
    end

    sb.info("lone_restarts_without_retire", real'(forgotten_resets), "count");
    sb.measure_max("ownership_gap_violations", real'(gap_violations), 0.0, "count");
    sb.info("planned_gaps", real'(gaps_planned), "count");
    sb.info("worst_planned_gap_cycles", worst_planned_gap_cycles, "cycles");
    sb.info("unplanned_gaps", real'(gaps_unplanned), "count");
    sb.info("worst_unplanned_gap_us", worst_unplanned_gap_us, "us");
    sb.measure_max("pgood_outside_window", real'(pgood_outside_events), 0.0, "count");
    sb.info("longest_pgood_outside_cycles", real'(longest_pgood_outside), "cycles");
  endtask

endclass

function automatic tk_xs_test tk_xs_make_random_test(string name, tk_xs_env env);
  if (name == "random") begin
    tk_xs_test_random t = new(env);
    return t;
  end
  return null;
endfunction

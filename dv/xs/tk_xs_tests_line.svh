// Two-controller cases: claim race over a delayed line, link events around a planned handover

// Claim race from reset with +line_delay_ns on the line and ID 1 released +id1_lead cycles before
// ID 0 (negative: after)
class tk_xs_test_line_race extends tk_xs_test;

  function new(tk_xs_env env);
    super.new(env, "line_race");
  endfunction

  virtual task run();
    int lead;
    realtime released_at;
    realtime deadline;
    realtime first_owner;
    longint unsigned both_cycles;
    longint unsigned owned_cycles;
    int winner;
    if (!$value$plusargs("id1_lead=%d", lead)) lead = 0;
    sb.info("line_delay_ns", env.bif.line_delay_ns, "ns");
    sb.info("id1_lead_cycles", real'(lead), "cycles");

    start_pollers();
    fork
      env.power_on(0, 10 + (lead > 0 ? lead : 0));
      env.power_on(1, 10 + (lead < 0 ? -lead : 0));
    join
    released_at = $realtime;
    fork
      configure(0);
      configure(1);
    join

    // Both listen for the heartbeat timeout plus the holdoff. A claim takes well under a
    // microsecond, and when both back off they retry after one more holdoff.
    deadline = released_at + (XS_HB_TIMEOUT_US + 2 * XS_HOLDOFF_US + 1) * 1us;
    first_owner = 0;
    both_cycles = 0;
    owned_cycles = 0;
    while ($realtime < deadline + 60us) begin
      env.wait_cycles(1);
      if (env.bif.pad_oe === 2'b11) both_cycles++;
      if (env.bif.pad_oe[0] === 1'b1 || env.bif.pad_oe[1] === 1'b1) begin
        owned_cycles++;
        if (first_owner == 0) first_owner = $realtime;
      end
    end
    sb.measure_max("both_drive_oe_cycles", real'(both_cycles), 0.0, "cycles");
    sb.check(first_owner > 0, "race_owner", "neither controller took the drive");
    if (first_owner > 0)
      sb.measure_max("release_to_owner_us", (first_owner - released_at) / 1us, (deadline - released_at) / 1us,
                     "us");
    sb.info("owned_cycles", real'(owned_cycles), "cycles");
    for (int c = 0; c < 2; c++) sb.info($sformatf("claims_ctrl%0d", c), real'(env.model.claims[c]), "count");
    winner = env.bif.pad_oe[0] === 1'b1 ? 0 : 1;
    sb.info("race_winner", real'(winner), "id");
    check_owner(winner, "race_end");
  endtask

endclass

// A standby behind a regulating owner receives the OFFER and the HANDING_OVER owner's frames, each
// started at a period start, and must raise no XS_LINK. The handover then runs back the other way.
class tk_xs_test_offer_link extends tk_xs_test;

  function new(tk_xs_env env);
    super.new(env, "offer_link");
  endfunction

  task automatic clear_faults(int c);
    bit err;
    env.side[c].apb.write(ADDR_FAULT_STATUS, 32'h001f_fffe, 4'hf, err);
  endtask

  // Largest time between the ends of two valid frames at the receiver of c, in a window
  function automatic real largest_gap_us(int c, realtime from, realtime to);
    real worst;
    realtime last;
    last = 0;
    worst = 0.0;
    foreach (env.rx[c].frames[i]) begin
      realtime t;
      t = env.rx[c].frames[i].end_time;
      if (t < from || t > to) continue;
      if (last > 0 && (t - last) / 1us > worst) worst = (t - last) / 1us;
      last = t;
    end
    return worst;
  endfunction

  task automatic one_handover(int owner, string label);
    int standby;
    realtime t_cmd;
    realtime start;
    xs_status_t s;
    logic [31:0] word;
    logic [31:0] faults;
    int unsigned polls;
    int unsigned dead_polls;
    int unsigned dropped_before;
    bit ok;
    standby = 1 - owner;
    dropped_before = env.rx[standby].crc_errors + env.rx[standby].framing_errors + env.rx[standby].cut_frames;
    for (int c = 0; c < 2; c++) clear_faults(c);
    env.side[standby].apb.read(ADDR_FAULT_STATUS, faults);
    sb.check(!faults[FLT_XS_LINK], {label, "_no_xs_link_before"}, $sformatf("FAULT_STATUS 0x%08h", faults));

    // peer_alive polled from the command until the standby drives
    t_cmd = $realtime;
    handover_command(owner);
    polls = 0;
    dead_polls = 0;
    start = $realtime;
    while (env.bif.pad_oe[standby] !== 1'b1 && $realtime - start < 300us) begin
      env.wait_us(2.0);
      env.side[standby].read_xs(s, word);
      polls++;
      if (!s.peer_alive && $realtime - env.rx[standby].last_frame_time < (XS_HB_TIMEOUT_US - 2) * 1us) begin
        dead_polls++;
        if (dead_polls <= 3)
          $display("[%0t] ctrl%0d peer_alive 0, last valid frame %.3f us ago", $realtime, standby,
                   ($realtime - env.rx[standby].last_frame_time) / 1us);
      end
    end
    wait_drive(standby, 1.0, ok);
    sb.check(ok, {label, "_handover_done"}, $sformatf("controller %0d did not take the drive", standby));
    sb.info({label, "_command_to_drive_us"}, ($realtime - t_cmd) / 1us, "us");
    sb.info({label, "_peer_alive_polls"}, real'(polls), "polls");
    sb.measure_max({label, "_peer_dead_with_frames"}, real'(dead_polls), 0.0, "polls");
    sb.info({label, "_largest_frame_gap_us"}, largest_gap_us(standby, t_cmd, $realtime), "us");
    sb.measure_max({label, "_frames_dropped"},
                   real'(env.rx[standby].crc_errors + env.rx[standby].framing_errors + env.rx[standby].cut_frames -
                         dropped_before), 0.0, "frames");

    // Neither side may have logged a lost link
    env.wait_us(30.0);
    for (int c = 0; c < 2; c++) begin
      env.side[c].apb.read(ADDR_FAULT_STATUS, faults);
      sb.check(!faults[FLT_XS_LINK], $sformatf("%s_no_xs_link_ctrl%0d", label, c),
               $sformatf("FAULT_STATUS 0x%08h", faults));
    end
  endtask

  virtual task run();
    bit ok;
    real load_a;
    if (!$value$plusargs("load_a=%f", load_a)) load_a = 12.0;
    standard_start(load_a);
    one_handover(0, "to_ctrl1");
    env.wait_us(150.0);
    wait_set_valid(0, 300.0, ok);
    one_handover(1, "to_ctrl0");
    env.wait_us(50.0);
    check_owner(0, "end");
    measure_regulation("end", 20.0);
  endtask

endclass

function automatic tk_xs_test tk_xs_make_line_test(string name, tk_xs_env env);
  if (name == "line_race") begin
    tk_xs_test_line_race t = new(env);
    return t;
  end
  if (name == "offer_link") begin
    tk_xs_test_offer_link t = new(env);
    return t;
  end
  return null;
endfunction

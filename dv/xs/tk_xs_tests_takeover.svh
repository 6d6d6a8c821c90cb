// Unplanned takeover cases beyond the plain death in regulation

// The owner's rail is off when it dies, so its image has no powered phase,
// while the standby's own rail request is still up
class tk_xs_test_off_image extends tk_xs_test;

  function new(tk_xs_env env);
    super.new(env, "off_image");
  endfunction

  virtual task run();
    bit ok;
    real took_us;
    reg_ctrl_t ctrl;
    logic [31:0] roles;
    int powered;
    standard_start(2.0);

    // Host 0 alone stops its rail, and the mirror carries the OFF roles
    ctrl = env.side[0].regs.get(REG_CTRL);
    ctrl.sw_en = 1'b0;
    env.side[0].apb.write_reg(REG_CTRL, ctrl);
    env.side[0].apb.commit();
    env.side[0].regs.rail_running = 1'b0;
    env.wait_us(600.0);
    env.side[0].apb.read(ADDR_ROLES, roles);
    powered = 0;
    for (int k = 0; k < env.num_ch; k++) if (roles[4*k+:3] inside {3'd2, 3'd3, 3'd4, 3'd5}) powered++;
    sb.measure_max("owner_powered_phases_before_death", real'(powered), 0.0, "channels");

    env.power_off(0);
    wait_drive(1, 200.0, ok);
    sb.check(ok, "takeover", "controller 1 did not take the drive within 200 us");
    takeover_at = $realtime;
    if (ok) begin
      wait_pgood(1, 1500.0, took_us);
      sb.info("takeover_to_pgood_us", took_us, "us");
      measure_regulation("after_takeover", 50.0);
      check_owner(1, "after");
    end
  endtask

endclass

// Both controllers power up with the same configuration, so neither may see a
// configuration mismatch, not even before its scrub engine has a CRC
class tk_xs_test_cfg_power_up extends tk_xs_test;

  function new(tk_xs_env env);
    super.new(env, "cfg_power_up");
  endfunction

  virtual task run();
    xs_status_t s;
    logic [31:0] word;
    logic [31:0] faults;
    standard_start(1.0);
    env.wait_us(200.0);
    for (int c = 0; c < 2; c++) begin
      env.side[c].read_xs(s, word);
      sb.check(!s.cfg_mismatch, $sformatf("no_cfg_mismatch_ctrl%0d", c), $sformatf("XS_STATUS 0x%08h", word));
      env.side[c].apb.read(ADDR_FAULT_STATUS, faults);
      sb.check(!faults[18], $sformatf("no_cfg_mismatch_event_ctrl%0d", c),
               $sformatf("FAULT_STATUS 0x%08h", faults));
    end
    check_owner(0, "after");
  endtask

endclass

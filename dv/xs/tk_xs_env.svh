// Two controllers on one plant: per-controller host and sensors, shared stages, link receivers

// Cross-strap fields that the specification gives and the register header does not have yet
localparam apb_addr_t ADDR_XS_ERRORS = 12'h610;
localparam apb_addr_t ADDR_XS_COUNTS = 12'h614;
localparam int unsigned XS_HB_TIMEOUT_US = 19;
localparam int unsigned XS_HOLDOFF_US = 7;
localparam int unsigned XS_OFFER_TIMEOUT_US = 20;
localparam int unsigned XS_RELEASE_PERIODS = 32;

// Cycles of the planned drop and the reclaim, from the redundancy part. The
// drop lies in cycles 20 to L + 1 after the release instant and the reclaim
// pulse starts W = L + 77 cycles after the drop, with L the drop limit of the
// owner's DPWM fields.
localparam int unsigned XS_DROP_FIRST = 20;
localparam int unsigned XS_DROP_GAP_MAX = 10;
localparam int unsigned XS_RECLAIM_EXTRA = 77;

// Period in counts, at least the DPWM's shortest
function automatic int unsigned xs_period(reg_dpwm_t dpwm);
  return dpwm.period < 96 ? 96 : int'(dpwm.period);
endfunction

// Longest on-time of a pulse, in counts
function automatic int unsigned xs_on_max(reg_dpwm_t dpwm);
  int dead;
  int min_off;
  int on_max;
  dead = int'(dpwm.dead_time);
  min_off = int'(dpwm.min_off) < dead ? dead : int'(dpwm.min_off);
  on_max = int'(xs_period(dpwm)) - 2 * dead - min_off - 2;
  return on_max < 0 ? 0 : on_max;
endfunction

// Stop span of the OFFER, the longest on-time plus the dead time
function automatic int unsigned xs_stop_span(reg_dpwm_t dpwm);
  return xs_on_max(dpwm) + int'(dpwm.dead_time);
endfunction

function automatic int unsigned xs_drop_limit(reg_dpwm_t dpwm);
  return (xs_stop_span(dpwm) + 4 < 19) ? 19 : xs_stop_span(dpwm) + 4;
endfunction
localparam logic [31:0] XS_RESET_VALUE = 32'h0713_1420;
localparam int unsigned CMD_HANDOVER = 32'h2;
localparam int unsigned CMD_CLEAR_COUNTERS = 32'h4;

typedef struct {
  bit owner;
  int unsigned role;
  bit peer_alive;
  int unsigned peer_role;
  bit set_valid;
  bit cfg_mismatch;
  int unsigned handover_result;
  bit ctrl_id;
  int unsigned tmr_count;
} xs_status_t;

function automatic xs_status_t tk_xs_unpack(logic [31:0] word);
  xs_status_t s;
  s.owner = word[0];
  s.role = word[3:1];
  s.peer_alive = word[4];
  s.peer_role = word[7:5];
  s.set_valid = word[8];
  s.cfg_mismatch = word[9];
  s.handover_result = word[12:10];
  s.ctrl_id = word[13];
  s.tmr_count = word[19:16];
  return s;
endfunction

// One controller: its host, window ADC and the sense outputs of the stages towards it
class tk_xs_side;

  int unsigned id;
  virtual tk_rail_if rif;
  virtual tk_apb_if aif;
  tk_reg_model regs;
  tk_apb_agent apb;
  tk_adc_model adc;
  tk_stage_model sense;
  longint unsigned cycle;
  bit powered;

  function new(int unsigned id, virtual tk_rail_if rif, virtual tk_apb_if aif, int unsigned num_ch,
               tk_plant plant, tk_scoreboard sb);
    this.id = id;
    this.rif = rif;
    this.aif = aif;
    regs = new(num_ch);
    apb = new(aif, regs, sb);
    adc = new();
    sense = new(num_ch, plant);
  endfunction

  task automatic tick_loop(tk_plant plant);
    forever begin
      @(negedge rif.clk);
      step(plant);
    end
  endtask

  function void step(tk_plant plant);
    bit valid;
    adc_err_t code;
    bit no_bias[MAX_CH];
    if (!powered || rif.rst_n !== 1'b1) begin
      adc.reset();
      rif.adc_valid = 1'b0;
      rif.stage_isense_valid = '0;
      rif.stage_temp_valid = '0;
      cycle++;
      return;
    end
    adc.step(cycle, int'(rif.adc_ref_code), plant.vout_v, valid, code);
    rif.adc_valid = valid;
    rif.adc_error = code;
    sense.step(cycle, no_bias);
    for (int k = 0; k < MAX_CH; k++) begin
      rif.stage_isense_valid[k] = sense.isense_valid[k];
      rif.stage_isense[k] = sense.isense[k];
      rif.stage_temp_valid[k] = sense.temp_valid[k];
      rif.stage_temp[k] = sense.temp[k];
    end
    cycle++;
  endfunction

  // A register the host model does not know yet, checked for an error response only
  task automatic read_raw(apb_addr_t addr, output logic [31:0] data, output bit ok);
    tk_apb_transfer tr;
    tr = new();
    tr.write = 1'b0;
    tr.addr = addr;
    tr.strb = 4'h0;
    apb.driver.run(tr);
    data = tr.rdata;
    ok = tr.completed && !tr.slverr;
  endtask

  task automatic read_xs(output xs_status_t status, output logic [31:0] word);
    apb.read(ADDR_XS_STATUS, word);
    status = tk_xs_unpack(word);
  endtask

  task automatic command(logic [31:0] bits);
    bit err;
    apb.write(ADDR_CMD, bits, 4'hf, err);
  endtask

endclass

// Decisions on the drive line that the specification allows, checked at every claim
class tk_xs_model;

  tk_scoreboard sb;
  tk_xs_decoder rx[2];
  tk_xs_decoder tx[2];

  bit powered[2];
  bit running[2];
  realtime release_time[2];
  bit claim[2];
  bit oe[2];
  realtime claim_rise[2];
  realtime first_claim_rise[2];
  realtime claim_fall[2];
  realtime oe_rise[2];
  realtime oe_fall[2];
  bit line;
  realtime line_fall;
  realtime line_change;

  // The line at each controller's own pin, which differs from the wired OR when the line has a delay
  bit view[2];
  realtime view_fall[2];
  realtime view_change[2];
  int unsigned claims[2];
  int unsigned armed_claims[2];
  int unsigned unplanned_claims[2];
  int unsigned first_pulse_cycles[2];
  bit pulse_open[2];

  realtime handover_cmd[2];
  int unsigned drop_limit[2];
  int unsigned releases[2];

  // Period and release periods that the hosts committed, for the release instant
  int unsigned period_counts = 192;
  int unsigned release_periods = XS_RELEASE_PERIODS;

  // Old owner's reclaim after a planned drop
  bit reclaim_due[2];
  realtime dropped_at[2];
  int unsigned reclaims[2];

  // A released line that nobody claims although a controller has listened long enough
  int unsigned unclaimed_line;
  bit unclaimed_reported;

  function new(tk_scoreboard sb, tk_xs_decoder rx[2], tk_xs_decoder tx[2]);
    this.sb = sb;
    this.rx = rx;
    this.tx = tx;
    foreach (powered[c]) begin
      release_time[c] = 0;
      claim_rise[c] = -1.0e12;
      claim_fall[c] = -1.0e12;
      oe_rise[c] = -1.0e12;
      oe_fall[c] = -1.0e12;
      handover_cmd[c] = 1.0e15;
    end
    line_fall = 0;
    line_change = 0;
    view_fall = '{0, 0};
    view_change = '{0, 0};
  endfunction

  function void step(realtime now, bit power_now[2], bit rst_now[2], bit claim_now[2], bit oe_now[2], bit line_now,
                     bit view_now[2]);
    for (int c = 0; c < 2; c++) begin
      bit run_now;
      run_now = power_now[c] && rst_now[c];
      if (run_now && !running[c]) release_time[c] = now;
      powered[c] = power_now[c];
      running[c] = run_now;
      if (claim_now[c] && !claim[c]) begin
        claim_rise[c] = now;
        if (first_claim_rise[c] == 0) first_claim_rise[c] = now;
        check_claim(c, now);
      end
      if (!claim_now[c] && claim[c]) begin
        claim_fall[c] = now;
        if (pulse_open[c]) begin
          pulse_open[c] = 1'b0;
          first_pulse_cycles[c] = $rtoi((now - claim_rise[c]) / 12.5ns + 0.5);
          sb.measure_band($sformatf("claim_pulse_ctrl%0d_cycles", c), real'(first_pulse_cycles[c]),
                          c == 0 ? 20.0 : 4.0, c == 0 ? 20.0 : 4.0, "cycles");
        end
      end
      if (oe_now[c] && !oe[c]) begin
        oe_rise[c] = now;
        sb.check(claim_now[c] && line_now, $sformatf("oe_with_claim_ctrl%0d", c),
                 "drive_oe rose without the claim and the line");
      end
      if (!oe_now[c] && oe[c]) begin
        oe_fall[c] = now;
        if (run_now) check_release(c, now);
      end
      claim[c] = claim_now[c];
      oe[c] = oe_now[c];
      rx[c].set_receiver_owner(oe_now[c]);
    end
    if (line_now != line) line_change = now;
    if (!line_now && line) line_fall = now;
    line = line_now;
    for (int c = 0; c < 2; c++) begin
      if (view_now[c] != view[c]) view_change[c] = now;
      if (!view_now[c] && view[c]) view_fall[c] = now;
      view[c] = view_now[c];
    end
    if (line) unclaimed_reported = 1'b0;
    for (int c = 0; c < 2; c++) check_reclaim_missed(c, now);
    for (int c = 0; c < 2; c++) begin
      realtime limit;
      limit = (XS_HB_TIMEOUT_US + XS_HOLDOFF_US + 2) * 1us;
      if (running[c] && !line && !unclaimed_reported && now - line_fall > limit &&
          now - release_time[c] > limit) begin
        unclaimed_line++;
        unclaimed_reported = 1'b1;
        sb.check(1'b0, "line_claimed", $sformatf("ctrl%0d running and the line released for %.3f us",
                 c, (now - line_fall) / 1us));
      end
    end
  endfunction

  function int unsigned reclaim_start(int c);
    return drop_limit[c] + XS_RECLAIM_EXTRA;
  endfunction

  // The old owner decides once after its drop, on its synchronized samples in cycles W - 2 and
  // W - 1, which show the line of cycles W - 4 and W - 3, or a cycle earlier when late. A line
  // released from cycle W - 5 on allows the reclaim pulse in cycle W, and one asserted from cycle
  // W - 3 on forbids it.
  function bit reclaim_allowed(int c, realtime now);
    realtime since;
    since = now - dropped_at[c];
    if (!reclaim_due[c]) return 1'b0;
    if (since < (reclaim_start(c) - 1) * 12.5ns || since > (reclaim_start(c) + 1) * 12.5ns) return 1'b0;
    return !view[c] && view_change[c] <= dropped_at[c] + (reclaim_start(c) - 4) * 12.5ns;
  endfunction

  // A line left released through the decision must see the reclaim
  function void check_reclaim_missed(int c, realtime now);
    if (!reclaim_due[c] || now - dropped_at[c] < (reclaim_start(c) + 2) * 12.5ns) return;
    reclaim_due[c] = 1'b0;
    if (!running[c]) return;
    sb.check(view[c] || view_change[c] > dropped_at[c] + (reclaim_start(c) - 5) * 12.5ns,
             $sformatf("reclaim_ctrl%0d", c), "the line stayed released and the old owner did not claim again");
  endfunction

  // The confirm phase reasserts the claim shortly after the arbitration pulse, which is not a new claim
  function void check_claim(int c, realtime now);
    realtime listen;
    realtime quiet;
    realtime released;
    if (now - claim_fall[c] < 0.5us && claim_fall[c] > claim_rise[c] - 1us) return;
    claims[c]++;
    if (reclaim_allowed(c, now)) begin
      reclaim_due[c] = 1'b0;
      reclaims[c]++;
      pulse_open[c] = 1'b1;
      $display("[%0t] MODEL ctrl%0d reclaims %.1f cycles after its drop", now, c, (now - dropped_at[c]) / 12.5ns);
      return;
    end
    reclaim_due[c] = 1'b0;
    // A claimer sees the line through a two-flop synchronizer whose first flop
    // may resolve a cycle late, so a claim may start up to four of its cycles
    // after the twin's claim reached its pin
    released = now - view_fall[c];
    if (view[c] && view_change[c] < now)
      released = (now - view_change[c] <= 52.5ns) ? view_change[c] - view_fall[c] : 0;
    if (tx[c].last_role == XS_ARMED) begin
      armed_claims[c]++;
      sb.check(released >= 20ns, $sformatf("armed_claim_ctrl%0d", c), $sformatf(
               "claimed with the line released for %.3f us", released / 1us));
      sb.check(rx[c].last_offer != null && tx[c].last_accept != null &&
               tx[c].last_accept.end_time > rx[c].last_offer.end_time, $sformatf("armed_claim_token_ctrl%0d", c),
               "armed without an OFFER received and an ACCEPT sent after it");
      return;
    end
    unplanned_claims[c]++;
    pulse_open[c] = 1'b1;
    listen = now - release_time[c];
    quiet = now - rx[c].last_heartbeat;
    sb.check(listen >= (XS_HB_TIMEOUT_US + XS_HOLDOFF_US - 1) * 1us, $sformatf("claim_listen_ctrl%0d", c),
             $sformatf("claimed %.3f us after leaving reset", listen / 1us));
    sb.check(quiet >= (XS_HB_TIMEOUT_US - 1) * 1us, $sformatf("claim_heartbeat_ctrl%0d", c),
             $sformatf("claimed %.3f us after the last heartbeat", quiet / 1us));
    sb.check(released >= (XS_HOLDOFF_US - 1) * 1us, $sformatf("claim_holdoff_ctrl%0d", c),
             $sformatf("claimed with the line released for %.3f us", released / 1us));
    $display("[%0t] MODEL ctrl%0d claims, listened %.3f us, no heartbeat for %.3f us, line released for %.3f us",
             now, c, listen / 1us, quiet / 1us, released / 1us);
  endfunction

  // A running owner gives up the drive only at the release instant of a handover the host asked for
  function void check_release(int c, realtime now);
    realtime offer_start;
    realtime release_at;
    tk_xs_frame offer;
    offer = tx[c].last_offer;
    if (offer == null) begin
      sb.check(1'b0, $sformatf("release_ctrl%0d", c), "drive released without an OFFER");
      return;
    end
    offer_start = offer.end_time - (5 + offer.len) * 80 * 12.5ns;
    release_at = offer_start + release_periods * period_counts * 12.5ns;
    sb.check(handover_cmd[c] < offer_start, $sformatf("release_command_ctrl%0d", c),
             "OFFER sent with no CMD.handover before it");
    sb.check(now >= release_at - 1us, $sformatf("release_instant_ctrl%0d", c), $sformatf(
             "drive released %.3f us before the release instant", (release_at - now) / 1us));
    // The frame start is taken from the decoder, within a few cycles of the owner's count 0
    sb.check(now <= release_at + (drop_limit[c] + 5) * 12.5ns, $sformatf("release_limit_ctrl%0d", c),
             $sformatf("drive released %.1f cycles after the release instant", (now - release_at) / 12.5ns));
    releases[c]++;
    reclaim_due[c] = 1'b1;
    dropped_at[c] = now;
  endfunction

  // The testbench's drop limit of the owner's fields at the command
  function void host_handover(int c, int unsigned limit);
    handover_cmd[c] = $realtime;
    drop_limit[c] = limit;
  endfunction

  // Roles XS_STATUS may show now, as a bit mask; zero when the specification does not decide it
  function int unsigned allowed_roles(int c, realtime now);
    if (!running[c]) return 0;
    if (now - claim_rise[c] < 2us || now - claim_fall[c] < 2us || now - oe_fall[c] < 2us ||
        now - oe_rise[c] < 2us || now - rx[c].last_frame_time < 2us)
      return 0;
    if (oe[c]) return (1 << XS_OWNER) | (1 << XS_HANDING_OVER);
    if (claim[c]) return 0;
    if (rx[c].heard_owner) return (1 << XS_STANDBY) | (1 << XS_ARMED);
    if (now - release_time[c] < (XS_HB_TIMEOUT_US + XS_HOLDOFF_US - 1) * 1us) return 1 << XS_LISTEN;
    return 0;
  endfunction

endclass

// Rise times and driver of every high-side pulse at the shared pins
class tk_xs_pulse_log;
  realtime rise[MAX_CH][$];
  int driver[MAX_CH][$];
  duty_t duty[MAX_CH][$];
  realtime width[MAX_CH][$];  // high-side width, negative while the pulse runs
  bit high[MAX_CH];

  function void sample(int unsigned ch, bit now_high, int drv, duty_t word, realtime now);
    if (now_high && !high[ch]) begin
      rise[ch].push_back(now);
      driver[ch].push_back(drv);
      duty[ch].push_back(word);
      width[ch].push_back(-1.0);
      if (rise[ch].size() > 4096) begin
        void'(rise[ch].pop_front());
        void'(driver[ch].pop_front());
        void'(duty[ch].pop_front());
        void'(width[ch].pop_front());
      end
    end
    if (!now_high && high[ch] && width[ch].size() > 0) width[ch][$] = now - rise[ch][$];
    high[ch] = now_high;
  endfunction

  function realtime first_rise_after(realtime t, output int ch);
    realtime best;
    best = 1.0e15;
    ch = -1;
    for (int k = 0; k < MAX_CH; k++) begin
      for (int i = 0; i < rise[k].size(); i++) begin
        if (rise[k][i] > t) begin
          if (rise[k][i] < best) begin
            best = rise[k][i];
            ch = k;
          end
          break;
        end
      end
    end
    return best;
  endfunction
endclass

class tk_xs_env;

  virtual tk_xs_board_if bif;
  virtual tk_xs_link_if lnk[2];
  virtual tk_rail_if rif[2];
  int unsigned num_ch;

  tk_scoreboard sb;
  tk_plant plant;
  tk_stage_model stages;
  tk_xs_side side[2];
  tk_xs_decoder rx[2];
  tk_xs_decoder tx[2];
  tk_xs_model model;
  tk_vout_monitor vmon;
  tk_xs_pulse_log pulses;
  // Built by the tests that use it, so that the other tests keep their random draws
  tk_share_monitor share;

  longint unsigned cycle;
  longint unsigned watchdog_cycles = 400000;

  // Power-good of a controller that does not drive
  int unsigned pgood_without_drive[2];
  int unsigned pgood_low_run[2];

  // Reference of a standby against the adopted image
  bit ref_checking;
  int unsigned ref_mismatch_cycles[2];
  int unsigned ref_checked_cycles[2];

  // STATUS frames against the sender's own adoptions
  int unsigned status_frames_checked[2];
  int unsigned status_frame_mismatch[2];

  // Channels that must never be driven again
  bit retired[MAX_CH];
  int unsigned retired_violations;

  function new(virtual tk_xs_board_if bif, virtual tk_xs_link_if lnk0, virtual tk_xs_link_if lnk1,
               virtual tk_rail_if rif0, virtual tk_rail_if rif1, virtual tk_apb_if aif0,
               virtual tk_apb_if aif1, int unsigned num_ch);
    this.bif = bif;
    lnk[0] = lnk0;
    lnk[1] = lnk1;
    rif[0] = rif0;
    rif[1] = rif1;
    this.num_ch = num_ch;
    sb = new();
    plant = new();
    stages = new(num_ch, plant);
    side[0] = new(0, rif0, aif0, num_ch, plant, sb);
    side[1] = new(1, rif1, aif1, num_ch, plant, sb);
    foreach (rx[c]) begin
      rx[c] = new($sformatf("rx%0d", c));
      tx[c] = new($sformatf("tx%0d", c));
    end
    model = new(sb, rx, tx);
    vmon = new();
    pulses = new();
  endfunction

  task start();
    for (int c = 0; c < 2; c++) begin
      rif[c].rst_n = 1'b0;
      rif[c].ctrl_id = c[0];
      rif[c].rail_en = 1'b0;
      rif[c].trk_valid = 1'b0;
      rif[c].trk_code = '0;
      rif[c].adc_valid = 1'b0;
      rif[c].adc_error = '0;
      rif[c].stage_isense_valid = '0;
      rif[c].stage_isense = '0;
      rif[c].stage_temp_valid = '0;
      rif[c].stage_temp = '0;
      rif[c].stage_ready = '0;
      rif[c].upset_req = 1'b0;
      bif.retired_read[c] = '0;
    end
    bif.power = 2'b00;
    bif.loopback = 1'b0;
    bif.loop_line = 1'b1;
    side[0].apb.driver.idle();
    side[1].apb.driver.idle();
    fork
      side[0].apb.monitor.run();
      side[1].apb.monitor.run();
      side[0].tick_loop(plant);
      side[1].tick_loop(plant);
      decode_loop(0);
      decode_loop(1);
      plant_loop();
      watchdog();
    join_none
  endtask

  task watchdog();
    forever begin
      @(negedge bif.plant_clk);
      if (cycle >= watchdog_cycles) begin
        $display("TEST FAILED");
        $fatal(1, "cycle watchdog: %0d cycles", cycle);
      end
    end
  endtask

  // Each end decodes what it receives on its own clock, and what it sends
  task automatic decode_loop(int c);
    int unsigned sent;
    forever begin
      @(negedge rif[c].clk);
      if ((!side[c].powered || rif[c].rst_n !== 1'b1) && !(c == 1 && bif.loopback === 1'b1)) begin
        rx[c].reset();
        tx[c].reset();
        continue;
      end
      rx[c].step(rif[c].xs_rx !== 1'b0, $realtime);
      sent = tx[c].good;
      tx[c].step(rif[c].xs_tx !== 1'b0, $realtime);
      if (tx[c].good != sent) check_sent(c, tx[c].frames[$]);
    end
  endtask

  // A STATUS frame acknowledges what its sender has adopted, so it must agree with the frames the
  // sender received
  function void check_sent(int c, tk_xs_frame f);
    realtime now;
    now = $realtime;
    if (f.frame_type != XS_STATUS_FRAME || !rx[c].set_valid_known || now - rx[c].last_adopt_time < 10us ||
        rx[c].ages_between(now - 10us, now + 1us) || now - model.oe_fall[c] < 100us)
      return;
    status_frames_checked[c]++;
    if (f.payload[0][4] != rx[c].set_valid || (rx[c].set_valid && f.payload[0][3:0] != rx[c].adopted_set)) begin
      status_frame_mismatch[c]++;
      if (status_frame_mismatch[c] <= 3)
        $display("[%0t] ctrl%0d STATUS acknowledges set %0d valid %0d, its received frames give set %0d valid %0d",
                 now, c, f.payload[0][3:0], f.payload[0][4], rx[c].adopted_set, rx[c].set_valid);
    end
  endfunction

  task plant_loop();
    forever begin
      @(negedge bif.plant_clk);
      plant_step();
    end
  endtask

  function void plant_step();
    int drive[MAX_CH];
    bit bias[MAX_CH];
    bit power_now[2];
    bit rst_now[2];
    bit claim_now[2];
    bit oe_now[2];
    bit view_now[2];
    realtime now;
    now = $realtime;

    for (int k = 0; k < MAX_CH; k++) begin
      bias[k] = k < num_ch && bif.pin_bias_en[k] === 1'b1;
      if (k >= num_ch || bif.pin_pwm_en[k] !== 1'b1 || stages.forced_off(k)) drive[k] = 0;
      else drive[k] = bif.pin_pwm[k] === 1'b1 ? 2 : 1;
    end
    plant.step(drive, bias);
    stages.step(cycle, bias);
    for (int k = 0; k < MAX_CH; k++) begin
      rif[0].stage_ready[k] = stages.ready[k];
      rif[1].stage_ready[k] = stages.ready[k];
      bif.stage_ready[k] = stages.ready[k];
    end

    for (int c = 0; c < 2; c++) begin
      power_now[c] = bif.power[c] === 1'b1;
      rst_now[c] = rif[c].rst_n === 1'b1;
      claim_now[c] = bif.pad_claim[c] === 1'b1;
      oe_now[c] = bif.pad_oe[c] === 1'b1;
    end
    view_now[0] = bif.line_seen[0] === 1'b1;
    view_now[1] = bif.line_seen[1] === 1'b1;
    model.step(now, power_now, rst_now, claim_now, oe_now, bif.drive_line === 1'b1, view_now);

    for (int k = 0; k < num_ch; k++) begin
      int drv;
      duty_t word;
      drv = oe_now[0] ? 0 : (oe_now[1] ? 1 : -1);
      word = drv >= 0 ? rif[drv].chan_duty[k] : '0;
      pulses.sample(k, drive[k] == 2, drv, word, now);
      if (retired[k] && (bias[k] || bif.pin_pwm_en[k] === 1'b1)) begin
        retired_violations++;
        if (retired_violations <= 4) $display("[%0t] retired channel %0d biased or driven", now, k);
      end
    end

    // Power-good comes from REGULATE, which needs the drive, so a controller without it must show
    // pgood low within a few cycles of losing it
    for (int c = 0; c < 2; c++) begin
      if (power_now[c] && rst_now[c] && !oe_now[c] && rif[c].pgood === 1'b1) begin
        pgood_low_run[c]++;
        if (pgood_low_run[c] == 5) begin
          pgood_without_drive[c]++;
          $display("[%0t] ctrl%0d pgood high without the drive", now, c);
        end
      end else pgood_low_run[c] = 0;

      // A standby drives adc_ref_code from the adopted reference while set_valid, else 512 mV
      if (ref_checking && power_now[c] && rst_now[c] && !oe_now[c] && !claim_now[c] &&
          rx[c].set_valid_known && now - rx[c].last_adopt_time > 2us && now - model.oe_fall[c] > 100us &&
          !rx[c].ages_between(now - 2us, now + 2us) && rx[c].heard_owner) begin
        int unsigned expected;
        expected = rx[c].set_valid ? rx[c].image_ref_mv() : 512;
        ref_checked_cycles[c]++;
        if (int'(rif[c].adc_ref_code) != int'(expected)) begin
          ref_mismatch_cycles[c]++;
          if (ref_mismatch_cycles[c] <= 3)
            $display("[%0t] ctrl%0d adc_ref_code %0d, adopted reference gives %0d", now, c,
                     rif[c].adc_ref_code, expected);
        end
      end
    end

    vmon.sample(cycle, plant.vout_v);
    if (share != null) share.sample(plant);
    cycle++;
  endfunction

  task wait_cycles(longint unsigned n);
    repeat (n) @(negedge bif.plant_clk);
  endtask

  task wait_us(real us);
    wait_cycles(longint'(us * real'(CLK_PER_US)));
  endtask

  // Power removed: every output released and the logic held in reset
  task power_off(int c);
    rif[c].rst_n = 1'b0;
    bif.power[c] = 1'b0;
    side[c].powered = 1'b0;
    bif.retired_read[c] = '0;
    $display("[%0t] ctrl%0d power off", $realtime, c);
  endtask

  // Power applied, and a power-on reset of ten cycles
  task power_on(int c, int unsigned reset_cycles = 10);
    bif.power[c] = 1'b1;
    side[c].powered = 1'b1;
    side[c].regs.reset();
    repeat (reset_cycles) @(negedge rif[c].clk);
    rif[c].rst_n = 1'b1;
    $display("[%0t] ctrl%0d power on, reset released", $realtime, c);
  endtask

  // Reset alone, asserted part-way into a cycle
  task reset(int c, int unsigned cycles);
    @(negedge rif[c].clk);
    #(3ns);
    rif[c].rst_n = 1'b0;
    bif.retired_read[c] = '0;
    $display("[%0t] ctrl%0d reset", $realtime, c);
    repeat (cycles) @(negedge rif[c].clk);
    side[c].regs.reset();
    rif[c].rst_n = 1'b1;
  endtask

endclass

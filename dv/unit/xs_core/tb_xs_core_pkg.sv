// Tests of the two-controller cross-strap testbench
package tb_xs_core_pkg;
  import tk_pkg::*;

  // Numbers of the redundancy part of the specification
  localparam int unsigned CYCLES_US = 80;
  localparam int unsigned PULSE_ID0 = 20;
  localparam int unsigned PULSE_ID1 = 4;
  localparam int unsigned DRAIN = 11;
  localparam int unsigned WINDOW = 2;
  localparam int unsigned CONFIRM_MAX = 8;
  localparam int unsigned SYNC_DEPTH = 2;
  localparam int unsigned HB_TIMEOUT_US = 19;
  localparam int unsigned HOLDOFF_US = 10;
  localparam int unsigned OFFER_TIMEOUT_US = 20;
  localparam int unsigned RELEASE_PERIODS = 32;
  localparam int unsigned PERIOD = 192;
  localparam int unsigned DISARM_EXTRA = 21;
  localparam int unsigned RECLAIM_EXTRA = 77;
  localparam int unsigned ACK_AGE_MIN = 656;
  localparam int unsigned ALIGN_TOLERANCE = 2;
  localparam int unsigned FRAME_MAX_CYCLES = 14 * 80 + 16;

  // Retirement bounds, from the cycle the owner's roles show a retirement
  // to the first cycle the standby's image holds it
  localparam int unsigned RETIRE_MASK_BOUND = 2110;
  localparam int unsigned RETIRE_MASK_BOUND_LOST = 3250;
  localparam int unsigned RETIRE_ROLES_BOUND_LOST = 4230;
  localparam int unsigned RESET_MASK_BOUND = 3400;
  localparam int unsigned SET_CYCLES = 5 * FRAME_MAX_CYCLES;
  localparam logic [15:0] CRC_DEFAULT = 16'h5a3c;

  // Link roles and frame types
  localparam logic [3:0] ROLE_LISTEN = 4'd0;
  localparam logic [3:0] ROLE_STANDBY = 4'd1;
  localparam logic [3:0] ROLE_ARMED = 4'd2;
  localparam logic [3:0] ROLE_OWNER = 4'd4;
  localparam logic [3:0] ROLE_HANDING = 4'd5;
  localparam logic [3:0] TYPE_STATUS = 4'd1;
  localparam logic [3:0] TYPE_MIRROR = 4'd2;
  localparam logic [3:0] TYPE_OFFER = 4'd3;
  localparam logic [3:0] TYPE_ACCEPT = 4'd4;
  localparam logic [3:0] TYPE_RETIRE = 4'd5;

  // Handover results and OWNER event values
  localparam logic [2:0] RESULT_RELEASED = 3'd1;
  localparam logic [2:0] RESULT_ARMED_CLAIM = 3'd2;
  localparam logic [2:0] RESULT_REFUSED = 3'd3;
  localparam logic [2:0] RESULT_NO_ACCEPT = 3'd4;
  localparam logic [2:0] RESULT_CANCELLED = 3'd5;
  localparam logic [2:0] RESULT_UNPLANNED = 3'd6;
  localparam int unsigned EVENT_CLAIMED = 1;
  localparam int unsigned EVENT_ARMED_CLAIM = 2;
  localparam int unsigned EVENT_RELEASED = 3;
  localparam int unsigned EVENT_CANCELLED = 4;
  localparam int unsigned EVENT_REFUSED = 5;

  class xs_core_test;
    virtual tb_xs_core_if vif;
    string name;
    int unsigned errors;
    int unsigned checks;
    bit tmr_watch;
    bit pulse_watch;
    bit confirm_may_fail;
    int unsigned period_cfg = PERIOD;
    bit xs_reset_fields;

    // Upsets and forced images, served by the testbench module
    event request;
    event request_done;
    string request_kind;
    int upset_who;
    string upset_path;
    int unsigned upset_bit;

    // Event log of each controller
    fault_event_t events[2][$];

    // Owner frame log for the schedule checks
    logic [3:0] sent_type[$];
    logic [7:0] sent_byte0[$];
    realtime set_end_time;
    realtime offer_start_time;

    function new(virtual tb_xs_core_if vif, string name);
      this.vif = vif;
      this.name = name;
      tmr_watch = 1'b1;
      pulse_watch = 1'b1;
    endfunction

    function void fail(string what);
      errors++;
      $display("ERROR %0t: %s", $realtime, what);
    endfunction

    function void check(bit ok, string what);
      checks++;
      if (!ok) fail(what);
    endfunction

    function real cycles_since(realtime t);
      return ($realtime - t) / 12.5;
    endfunction

    // Both end on a falling edge, so that a control written next never races
    // the rising edge that samples it
    task automatic cycles(int who, int unsigned n);
      repeat (n) @(posedge vif.clk[who]);
      @(negedge vif.clk[who]);
    endtask

    task automatic us(int unsigned n);
      repeat (n * CYCLES_US) @(posedge vif.clk[0]);
      @(negedge vif.clk[0]);
    endtask

    // Waits for a level on a controller, false on time-out
    task automatic wait_oe(int who, logic level, int unsigned limit_cycles, output bit seen);
      seen = 1'b0;
      for (int unsigned c = 0; c < limit_cycles; c++) begin
        if (vif.drive_oe[who] === level) begin
          seen = 1'b1;
          return;
        end
        @(posedge vif.clk[who]);
      end
    endtask

    task automatic wait_state(int who, logic [3:0] state, int unsigned limit_cycles,
                              output bit seen);
      seen = 1'b0;
      for (int unsigned c = 0; c < limit_cycles; c++) begin
        if (vif.own_state[who] == state) begin
          seen = 1'b1;
          return;
        end
        @(posedge vif.clk[who]);
      end
    endtask

    task automatic wait_role(int who, logic [2:0] role, int unsigned limit_cycles, output bit seen);
      seen = 1'b0;
      for (int unsigned c = 0; c < limit_cycles; c++) begin
        if (vif.status[who].state.role == role) begin
          seen = 1'b1;
          return;
        end
        @(posedge vif.clk[who]);
      end
    endtask

    function bit has_event(int who, fault_code_e code, int value);
      for (int k = 0; k < events[who].size(); k++) begin
        if (events[who][k].code == code && (value < 0 || events[who][k].value == 16'(value))) begin
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // Drop limit of the owner's fields: the longest on-time plus the dead
    // time plus 4, at least 19 cycles
    function automatic int unsigned drop_limit(int who);
      int period;
      int dead;
      int min_off;
      int on_max;
      period = vif.period[who] < 96 ? 96 : int'(vif.period[who]);
      dead = int'(vif.dead_time[who]);
      min_off = int'(vif.min_off[who]) < dead ? dead : int'(vif.min_off[who]);
      on_max = period - 2 * dead - min_off - 2;
      if (on_max < 0) on_max = 0;
      return (on_max + dead + 4 < 19) ? 19 : on_max + dead + 4;
    endfunction

    // Reset values of the controls
    task automatic init();
      for (int i = 0; i < 2; i++) begin
        vif.rst_n[i] = 1'b0;
        vif.dead[i] = 1'b0;
        vif.handover[i] = 1'b0;
        vif.clear_counters[i] = 1'b0;
        vif.period[i] = 8'(period_cfg);
        vif.dead_time[i] = 4'd2;
        vif.min_off[i] = 6'd4;
        vif.crc[i] = CRC_DEFAULT;
        vif.crc_valid[i] = 1'b1;
        vif.seq_state[i] = SEQ_REGULATE;
        vif.phase_fault[i] = '0;
        for (int ch = 0; ch < MAX_CH; ch++) begin
          vif.role[i][ch] = (ch < 6) ? ROLE_ACTIVE : ROLE_SPARE;
        end
        vif.n_active[i] = 4'd6;
        vif.demand[i] = 4'd0;
        vif.on_time[i] = 8'd40;
        vif.cfg[i] = '{
            holdoff_us: 8'(HOLDOFF_US),
            hb_timeout_us: 8'(HB_TIMEOUT_US),
            offer_timeout_us: 8'(OFFER_TIMEOUT_US),
            release_periods: 8'(RELEASE_PERIODS)
        };
        // The register's own reset word, as a host that never writes XS leaves it
        if (xs_reset_fields) vif.cfg[i] = cfg_redund_t'(cfg_reset_value(REG_XS, MAX_CH));
        vif.drop_type[i] = '0;
        vif.drop_count[i] = 0;
        vif.cut[i] = 1'b0;
        vif.stuck_low[i] = 1'b0;
        vif.flip[i] = 1'b0;
        vif.idle_off[i] = 1'b0;
        events[i].delete();
      end
      vif.line_stuck_low = 1'b0;
    endtask

    task automatic serve(string kind);
      request_kind = kind;
      ->request;
      @(request_done);
    endtask

    task automatic release_reset(int who);
      @(negedge vif.clk[who]);
      vif.rst_n[who] = 1'b1;
    endtask

    task automatic reset_pulse(int who);
      @(negedge vif.clk[who]);
      vif.rst_n[who] = 1'b0;
      repeat (4) @(negedge vif.clk[who]);
      vif.rst_n[who] = 1'b1;
    endtask

    task automatic command(int who, string what);
      @(negedge vif.clk[who]);
      if (what == "handover") vif.handover[who] = 1'b1;
      else vif.clear_counters[who] = 1'b1;
      @(negedge vif.clk[who]);
      vif.handover[who] = 1'b0;
      vif.clear_counters[who] = 1'b0;
    endtask

    // Power-up of both, controller 0 first; it becomes owner after its listen
    // time, controller 1 standby with an adopted image
    task automatic start_pair();
      bit seen;
      init();
      #100ns;
      release_reset(0);
      release_reset(1);
      wait_oe(0, 1'b1, 40 * CYCLES_US, seen);
      check(seen, "controller 0 never became owner");
      wait_role(1, 3'(ROLE_STANDBY), 20 * CYCLES_US, seen);
      check(seen, "controller 1 never became standby");
      for (int c = 0; c < 200 * CYCLES_US && !vif.mirror_valid[1]; c++) @(posedge vif.clk[1]);
      check(vif.mirror_valid[1], "standby adopted no image");
      us(20);
    endtask

    // Monitors
    task automatic watch();
      fork
        forever begin
          @(posedge vif.clk[0]);
          if (vif.drive_oe[0] === 1'b1 && vif.drive_oe[1] === 1'b1) fail("two owners");
        end
        watch_one(0);
        watch_one(1);
        watch_owner_frames();
      join
    endtask

    task automatic watch_one(int who);
      int unsigned high_cycles;
      bit was_high;
      forever begin
        @(posedge vif.clk[who]);
        if (vif.rst_n[who] !== 1'b1) begin
          was_high = 1'b0;
          continue;
        end
        if (vif.drive_oe[who] && !vif.drive_claim[who])
          fail($sformatf("%0d drive_oe without drive_claim", who));
        if (vif.event_out[who].valid) events[who].push_back(vif.event_out[who]);
        if (tmr_watch && vif.tmr_err[who])
          fail($sformatf("%0d voted disagreement without upset", who));

        // A claim that ends without drive_oe was an arbitration pulse
        if (vif.drive_claim[who] && !vif.drive_oe[who]) begin
          high_cycles++;
          was_high = 1'b1;
        end else begin
          if (was_high && !vif.drive_claim[who] && pulse_watch) begin
            check(
                high_cycles == (who == 0 ? PULSE_ID0 : PULSE_ID1) ||
                  (confirm_may_fail && high_cycles == CONFIRM_MAX),
                $sformatf("%0d claim pulse of %0d cycles", who, high_cycles));
          end
          high_cycles = 0;
          was_high = 1'b0;
        end
      end
    endtask

    task automatic watch_owner_frames();
      bit last_part4[2];
      forever begin
        @(posedge vif.clk[0]);
        if (vif.tx_take[0]) begin
          sent_type.push_back(vif.tx_type[0]);
          sent_byte0.push_back(vif.tx_byte0[0]);
          last_part4[0] = (vif.tx_type[0] == TYPE_MIRROR && vif.tx_byte0[0][3:0] == 4'd4);
        end
        if (vif.tx_sent[0] && last_part4[0]) begin
          set_end_time  = $realtime - 12.5;
          last_part4[0] = 1'b0;
        end
        if (vif.tx_start[0] && sent_type.size() > 0 && sent_type[$] == TYPE_OFFER) begin
          offer_start_time = $realtime - 12.5;
        end
      end
    endtask

    // Claim timing of power-up: the listen time is the heartbeat timeout plus
    // the holdoff, counted in microsecond ticks, and drive_oe follows after the
    // pulse, drain, window and the synchronizer
    task automatic test_powerup(int unsigned late_cycles, int late_who);
      bit seen;
      realtime t0;
      real took;
      int unsigned lo;
      int unsigned hi;
      int winner;
      init();
      #100ns;
      fork
        begin
          if (late_who == 0) cycles(1, late_cycles);
          release_reset(0);
        end
        begin
          if (late_who == 1) cycles(0, late_cycles);
          release_reset(1);
        end
      join
      t0 = $realtime;
      for (int c = 0; c < 40 * CYCLES_US; c++) begin
        @(posedge vif.clk[0]);
        if (vif.drive_oe[0] || vif.drive_oe[1]) break;
      end
      winner = vif.drive_oe[0] ? 0 : vif.drive_oe[1] ? 1 : -1;
      check(winner >= 0, "nobody became owner");
      took = cycles_since(t0);
      lo = (HB_TIMEOUT_US + HOLDOFF_US - 1) * CYCLES_US;
      hi = (HB_TIMEOUT_US + HOLDOFF_US) * CYCLES_US + late_cycles + PULSE_ID0 + DRAIN + WINDOW +
          CONFIRM_MAX + 4;
      $display("power-up: owner %0d after %0.1f cycles (window %0d to %0d)", winner, took, lo, hi);
      check(took >= lo && took <= hi, $sformatf("owner after %0.1f cycles", took));
      us(100);
      check(vif.drive_oe[winner] && !vif.drive_oe[1-winner], "ownership changed after the race");
      check(vif.status[winner].state.role == 3'(ROLE_OWNER), "winner role not OWNER");
      check(vif.status[1-winner].state.role == 3'(ROLE_STANDBY), "loser role not STANDBY");
      check(vif.status[1-winner].state.peer_alive && vif.status[winner].state.peer_alive,
            "peer not alive");
      check(has_event(winner, FLT_OWNER, EVENT_CLAIMED), "no OWNER event for the claim");
      check(vif.status[winner].state.handover_result == RESULT_UNPLANNED, "result not unplanned");
    endtask

    // Claim race at every offset of the two resets
    task automatic test_race_sweep();
      for (int offset = -16; offset <= 16; offset++) begin
        bit seen;
        init();
        #100ns;
        fork
          begin
            if (offset < 0) cycles(1, -offset);
            release_reset(0);
          end
          begin
            if (offset > 0) cycles(0, offset);
            release_reset(1);
          end
        join
        us(HB_TIMEOUT_US + HOLDOFF_US + 5);
        check(vif.drive_oe[0] ^ vif.drive_oe[1], $sformatf(
              "offset %0d: owners %0d %0d", offset, vif.drive_oe[0], vif.drive_oe[1]));
        us(10);
        check(vif.drive_oe[0] ^ vif.drive_oe[1], $sformatf("offset %0d: owner lost", offset));
      end
    endtask

    // Death of the owner: its pins float and its frames stop
    task automatic test_owner_death(bit holdoff_last);
      bit seen;
      realtime t_hb;
      realtime t_dead;
      real took;
      real claim_lo;
      real claim_hi;
      start_pair();
      // Right after a heartbeat arrived at the standby
      @(posedge vif.clk[1] iff (vif.rx_valid[1] && vif.rx_role[1] == ROLE_OWNER));
      t_hb = $realtime;
      if (holdoff_last) begin
        // Link cut first, pins released 8 us later, so the holdoff decides
        vif.cut[0] = 1'b1;
        us(8);
      end
      // A controller that loses power is held in reset with its pads released
      vif.dead[0] = 1'b1;
      vif.rst_n[0] = 1'b0;
      t_dead = $realtime;
      wait_oe(1, 1'b1, 40 * CYCLES_US, seen);
      check(seen, "standby never took over");
      took = cycles_since(t_dead);
      // Claim start from the later of the two timers, each up to one tick
      // short because the first tick comes within a microsecond
      claim_lo = (t_hb - t_dead) / 12.5 + (HB_TIMEOUT_US - 1) * CYCLES_US;
      if (claim_lo < (HOLDOFF_US - 1) * CYCLES_US) claim_lo = (HOLDOFF_US - 1) * CYCLES_US;
      claim_hi = (t_hb - t_dead) / 12.5 + HB_TIMEOUT_US * CYCLES_US;
      if (claim_hi < HOLDOFF_US * CYCLES_US + SYNC_DEPTH + 1) begin
        claim_hi = HOLDOFF_US * CYCLES_US + SYNC_DEPTH + 1;
      end
      claim_lo += PULSE_ID1 + DRAIN + WINDOW + SYNC_DEPTH;
      claim_hi += PULSE_ID1 + DRAIN + WINDOW + SYNC_DEPTH + 4;
      $display(
          "takeover: drive_oe %0.1f cycles (%0.2f us) after the death, expected %0.1f to %0.1f",
          took, took / 80.0, claim_lo, claim_hi);
      check(took >= claim_lo && took <= claim_hi, "takeover time outside the timeout rules");
      check(vif.status[1].state.handover_result == RESULT_UNPLANNED, "result not unplanned");
      us(1);
      check(has_event(1, FLT_XS_LINK, ROLE_OWNER), "no XS_LINK event with the owner role");
      check(has_event(1, FLT_OWNER, EVENT_CLAIMED), "no OWNER event for the takeover");
      check(vif.ctrl[1].standby == 1'b0, "new owner still standby");
    endtask

    // Link cut with the owner alive on the line: nobody claims
    task automatic test_link_cut();
      start_pair();
      vif.cut[0] = 1'b1;
      us(100);
      check(!vif.drive_oe[1] && vif.drive_oe[0], "standby claimed against a live owner");
      check(!vif.status[1].state.peer_alive, "peer still alive after the cut");
      check(has_event(1, FLT_XS_LINK, ROLE_OWNER), "no XS_LINK event");
      // The first whole frame after the repair ends within two frame times
      vif.cut[0] = 1'b0;
      cycles(1, 2 * FRAME_MAX_CYCLES + 2);
      check(vif.status[1].state.peer_alive, "peer not alive after the repair");
      check(vif.status[1].state.role == 3'(ROLE_STANDBY), "standby left STANDBY");
    endtask

    // A planned handover from controller 0 to controller 1
    task automatic handover(output realtime t_drop, output realtime t_new);
      bit seen;
      command(0, "handover");
      wait_state(0, 4'd12, 200 * CYCLES_US, seen);
      check(seen, "owner never started handing over");
      // A second request is refused and leaves the running handover alone
      command(0, "handover");
      cycles(0, 4);
      check(vif.own_state[0] == 4'd12, "second request disturbed the handover");
      check(has_event(0, FLT_OWNER, EVENT_REFUSED), "second request not refused");
      wait_oe(0, 1'b0, (RELEASE_PERIODS + 4) * period_cfg, seen);
      check(seen, "owner never dropped");
      t_drop = $realtime;
      wait_oe(1, 1'b1, 200, seen);
      check(seen, "armed standby never took the drive");
      t_new = $realtime;
    endtask

    task automatic test_handover();
      realtime t_drop;
      realtime t_new;
      realtime t_stop;
      realtime t_armed_release;
      bit armed_release_seen;
      bit seen;
      int unsigned align_checks;
      int unsigned worst;
      int pending_count;
      pending_count = -1;
      start_pair();
      fork
        handover(t_drop, t_new);
        begin
          // Alignment of the armed standby to the owner's count
          wait_state(1, 4'd2, 300 * CYCLES_US, seen);
          repeat (20) @(posedge vif.clk[1]);
          while (vif.own_state[1] == 4'd2) begin
            int d;
            @(posedge vif.clk[0]);
            #1ps;
            d = int'(vif.count[0]) - int'(vif.count[1]);
            if (d < 0) d += PERIOD;
            if (d > PERIOD / 2) d = PERIOD - d;
            if (d > worst) worst = d;
            align_checks++;
            if (vif.own_aligned[1] && vif.own_release[1] == '0 && !armed_release_seen) begin
              armed_release_seen = 1'b1;
              t_armed_release = $realtime;
            end
          end
        end
        begin
          // The pending claim starts in the cycle after the standby's own
          // period start at its release instant, so its own count reads 1
          wait_state(1, 4'd2, 300 * CYCLES_US, seen);
          // Both are read at the edge that ends the first pending cycle,
          // before the counter moves on
          @(posedge vif.clk[1] iff vif.pending[1] === 1'b1);
          pending_count = int'(vif.count[1]);
        end
        begin
          @(posedge vif.stop[0]);
          t_stop = $realtime;
        end
      join
      $display("handover: alignment worst %0d cycles over %0d samples", worst, align_checks);
      check(align_checks > 1000, "alignment checked too briefly");
      check(worst <= ALIGN_TOLERANCE, $sformatf("alignment off by %0d cycles", worst));
      // Release instant of the owner: stop in the cycle after the period start
      // that ends release_periods periods from the OFFER's start
      $display("handover: stop %0.1f cycles after the OFFER started (expected %0d)",
               (t_stop - offer_start_time) / 12.5, RELEASE_PERIODS * PERIOD + 1);
      check((t_stop - offer_start_time) / 12.5 == RELEASE_PERIODS * PERIOD + 1,
            "release instant not release_periods periods after the OFFER");
      // The owner's release instant is the period start one cycle before its
      // stop; the standby's is sampled up to one cycle late on the owner's clock
      check(armed_release_seen, "standby never reached its release instant");
      if (armed_release_seen) begin
        real diff;
        diff = (t_armed_release - (t_stop - 12.5)) / 12.5;
        $display("handover: standby's release instant %0.1f cycles from the owner's", diff);
        check(diff <= ALIGN_TOLERANCE + 1 && diff >= -real'(ALIGN_TOLERANCE),
              "release instants differ");
      end
      check(pending_count == 1, $sformatf("pending claim began at the standby's count %0d", pending_count));
      $display("handover: drive off for %0.1f cycles", (t_new - t_drop) / 12.5);
      check((t_new - t_drop) / 12.5 <= 12.0, "drive off too long");
      us(30);
      check(vif.drive_oe[1] && !vif.drive_oe[0], "ownership not with controller 1");
      check(vif.status[0].state.handover_result == RESULT_RELEASED, "old owner result");
      check(vif.status[1].state.handover_result == RESULT_ARMED_CLAIM, "new owner result");
      check(has_event(0, FLT_OWNER, EVENT_RELEASED), "no release event");
      check(has_event(1, FLT_OWNER, EVENT_ARMED_CLAIM), "no armed claim event");
      check(vif.status[0].state.role == 3'(ROLE_STANDBY), "old owner not standby");
      check_offer_mid_set();
      check(vif.status[1].totals.takeovers == 8'd1, "takeover count");
    endtask

    // A handing-over owner starts every frame at a period start, so the gap
    // between two of its frames grows by up to a period. With the reset XS
    // fields the standby must still see its peer alive through the whole
    // handover, and neither side may log XS_LINK.
    task automatic test_handover_peer_alive();
      realtime t_drop;
      realtime t_new;
      realtime t_last_sent;
      real gap_worst;
      int unsigned alive_low;
      int unsigned frames;
      bit seen;
      xs_reset_fields = 1'b1;
      start_pair();
      check(vif.cfg[1].hb_timeout_us == cfg_reset_value(REG_XS, MAX_CH)[23:16],
            "standby does not run the reset XS fields");
      events[0].delete();
      events[1].delete();
      fork
        handover(t_drop, t_new);
        begin
          wait_state(0, 4'd12, 200 * CYCLES_US, seen);
          while (vif.own_state[0] == 4'd12 || vif.own_state[0] == 4'd13) begin
            @(posedge vif.clk[1]);
            if (vif.status[1].state.peer_alive !== 1'b1) alive_low++;
          end
        end
        begin
          wait_state(0, 4'd12, 200 * CYCLES_US, seen);
          t_last_sent = 0;
          while (vif.own_state[0] == 4'd12 || vif.own_state[0] == 4'd13) begin
            @(posedge vif.clk[0]);
            if (vif.tx_sent[0]) begin
              if (t_last_sent > 0 && ($realtime - t_last_sent) / 12.5 > gap_worst)
                gap_worst = ($realtime - t_last_sent) / 12.5;
              t_last_sent = $realtime;
              frames++;
            end
          end
        end
      join
      us(30);
      $display("handover_peer_alive: period %0d, hb_timeout_us %0d, %0d owner frames while handing over, longest gap %0.0f cycles",
               period_cfg, vif.cfg[1].hb_timeout_us, frames, gap_worst);
      check(frames >= 4, "too few frames while handing over");
      check(vif.drive_oe[1] && !vif.drive_oe[0], "handover did not complete");
      check(alive_low == 0, $sformatf("standby showed its peer lost for %0d cycles", alive_low));
      check(!has_event(0, FLT_XS_LINK, -1), "old owner logged XS_LINK");
      check(!has_event(1, FLT_XS_LINK, -1), "standby logged XS_LINK");
    endtask

    // The OFFER sits between two parts and the set goes on after it
    function void check_offer_mid_set();
      int at = -1;
      int prior = -1;
      int later = -1;
      foreach (sent_type[k]) if (sent_type[k] == TYPE_OFFER) at = k;
      check(at > 0, "no OFFER sent");
      if (at <= 0) return;
      for (int k = at - 1; k >= 0 && prior < 0; k--) if (sent_type[k] == TYPE_MIRROR) prior = k;
      for (int k = at + 1; k < sent_type.size() && later < 0; k++)
      if (sent_type[k] == TYPE_MIRROR) later = k;
      check(prior >= 0 && later >= 0, "no MIRROR frames around the OFFER");
      if (prior < 0 || later < 0) return;
      $display("offer: sent behind part %0d of set %0d, followed by part %0d of set %0d",
               sent_byte0[prior][3:0], sent_byte0[prior][7:4], sent_byte0[later][3:0],
               sent_byte0[later][7:4]);
      check(sent_byte0[prior][3:0] != 4'd4, "OFFER waited for a set boundary");
      check(
          sent_byte0[later][3:0] == sent_byte0[prior][3:0] + 4'd1 &&
            sent_byte0[later][7:4] == sent_byte0[prior][7:4],
          "set did not continue later the OFFER");
    endfunction

    // A handover that must fall back; the owner keeps the drive throughout
    task automatic expect_fallback(logic [2:0] result, int unsigned limit_us);
      bit seen;
      for (int c = 0; c < limit_us * CYCLES_US; c++) begin
        @(posedge vif.clk[0]);
        check(vif.drive_oe[0] === 1'b1, "owner lost the drive in a failed handover");
        if (vif.own_state[0] == 4'd7 && vif.status[0].state.handover_result == result) break;
      end
      check(vif.status[0].state.handover_result == result, $sformatf(
            "result %0d, expected %0d", vif.status[0].state.handover_result, result));
      check(!vif.stop[0], "stop left set");
      cycles(0, 4);
      check(has_event(0, FLT_OWNER, EVENT_CANCELLED), "no cancel event");
      us(40);
      check(vif.drive_oe[0] && !vif.drive_oe[1], "ownership changed");
      check(
          vif.status[1].state.role == 3'(ROLE_STANDBY) ||
            vif.status[1].state.role == 3'(ROLE_LISTEN),
          "standby still armed");
    endtask

    task automatic test_offer_lost();
      start_pair();
      vif.drop_type[0]  = TYPE_OFFER;
      vif.drop_count[0] = 1;
      command(0, "handover");
      expect_fallback(RESULT_NO_ACCEPT, 300);
      check(vif.drop_count[0] == 0, "no OFFER was dropped");
    endtask

    task automatic test_accept_lost();
      bit seen;
      realtime t;
      start_pair();
      vif.drop_type[1]  = TYPE_ACCEPT;
      vif.drop_count[1] = 1;
      command(0, "handover");
      wait_state(1, 4'd2, 300 * CYCLES_US, seen);
      check(seen, "standby never armed");
      // The owner's first OWNER frame after its fall-back disarms the standby
      wait_state(0, 4'd7, 60 * CYCLES_US, seen);
      check(seen, "owner never returned to OWNER");
      t = $realtime;
      wait_state(1, 4'd1, 3 * FRAME_MAX_CYCLES, seen);
      check(seen, "an OWNER frame did not disarm the armed standby");
      expect_fallback(RESULT_NO_ACCEPT, 10);
    endtask

    task automatic test_accept_late();
      bit seen;
      start_pair();
      command(0, "handover");
      wait_state(0, 4'd12, 200 * CYCLES_US, seen);
      check(seen, "no OFFER");
      // Shortened after the rule check, so the ACCEPT comes after the timeout
      @(negedge vif.clk[0]);
      vif.cfg[0].offer_timeout_us = 8'd1;
      expect_fallback(RESULT_NO_ACCEPT, 60);
    endtask

    // X2: the armed standby is reset after its ACCEPT
    task automatic test_release_needs_armed_status();
      bit seen;
      start_pair();
      command(0, "handover");
      wait_state(1, 4'd2, 300 * CYCLES_US, seen);
      check(seen, "standby never armed");
      us(20);
      reset_pulse(1);
      expect_fallback(RESULT_CANCELLED, RELEASE_PERIODS * 3);
    endtask

    task automatic test_armed_image_invalid();
      bit seen;
      start_pair();
      command(0, "handover");
      wait_state(1, 4'd2, 300 * CYCLES_US, seen);
      check(seen, "standby never armed");
      us(5);
      serve("invalid");
      cycles(1, 4);
      check(vif.own_state[1] == 4'd1, "armed standby kept its arm without an image");
      expect_fallback(RESULT_CANCELLED, RELEASE_PERIODS * 3);
      serve("release");
    endtask

    // X3: a period change between the OFFER and the release
    task automatic test_period_change(int who);
      bit seen;
      start_pair();
      command(0, "handover");
      wait_state(1, 4'd2, 300 * CYCLES_US, seen);
      check(seen, "standby never armed");
      us(5);
      vif.period[who] = 8'd200;
      if (who == 1) begin
        // The standby withdraws and its next STATUS makes the owner cancel
        cycles(1, 4);
        check(vif.own_state[1] == 4'd2, "standby left its claim duty on its own commit");
        check(vif.status[1].state.role == 3'(ROLE_STANDBY), "withdrawn standby still reports ARMED");
      end
      expect_fallback(RESULT_CANCELLED, RELEASE_PERIODS * 3);
    endtask

    // X7: a state change at the release instant or after it, before the drop
    task automatic test_cancel_state_change(bit after_release);
      bit seen;
      start_pair();
      if (after_release) vif.on_time[0] = 8'd150;
      command(0, "handover");
      wait_state(1, 4'd2, 300 * CYCLES_US, seen);
      check(seen, "standby never armed");
      if (after_release) begin
        @(posedge vif.stop[0]);
        cycles(0, 5);
        check(vif.drive_oe[0], "owner dropped before the test could change its state");
        vif.phase_fault[0] = 8'h04;
      end else begin
        us(5);
        vif.phase_fault[0] = 8'h04;
      end
      expect_fallback(RESULT_CANCELLED, RELEASE_PERIODS * 3);
    endtask

    // X16, R14: the channel at offset 0 is high from the cycle after the
    // release instant for on_time cycles, on_time relative to the drop limit
    // L of dead time 15 and min_off 15 (L 164). The owner may decide to drop
    // up to cycle L and cancels in that cycle when a channel is still high,
    // so L - 1 cycles drop and L cancel. The testbench's pulse is not bound by
    // on_max, as a stretched pulse would not be.
    task automatic test_drop_limit(int offset);
      bit seen;
      realtime t_stop;
      real stop_cycles;
      int unsigned on_time;
      int unsigned stop_max;
      start_pair();
      for (int i = 0; i < 2; i++) begin
        vif.dead_time[i] = 4'd15;
        vif.min_off[i] = 6'd15;
      end
      stop_max = drop_limit(0);
      on_time = stop_max + offset;
      us(2);
      vif.on_time[0] = 8'(on_time);
      vif.on_time[1] = 8'(on_time);
      command(0, "handover");
      wait_state(1, 4'd2, 300 * CYCLES_US, seen);
      check(seen, "standby never armed");
      @(posedge vif.stop[0]);
      t_stop = $realtime;
      @(negedge vif.stop[0]);
      stop_cycles = cycles_since(t_stop);
      $display("drop limit: on-time %0d, stop for %0.1f cycles", on_time, stop_cycles);
      check(stop_cycles <= stop_max + 0.5, $sformatf("stop lasted %0.1f cycles", stop_cycles));
      if (on_time + 1 <= stop_max) begin
        wait_oe(1, 1'b1, 40, seen);
        check(seen, "standby did not take the drive after a drop inside the limit");
        check(!vif.drive_oe[0], "owner kept the drive");
      end else begin
        check(stop_cycles >= stop_max - 0.5, $sformatf("cancelled after %0.1f cycles", stop_cycles));
        expect_fallback(RESULT_CANCELLED, 10);
        check(vif.status[0].state.handover_result == RESULT_CANCELLED, "no cancelled result");
      end
    endtask

    // R14, D1: a commit on the armed standby. With many periods left its
    // STATUS reaches the owner, which cancels. With three or fewer left (576
    // cycles, less than one STATUS frame) the owner drops first, and the
    // withdrawn standby must still claim within the gap, counting its release
    // instant on the period of the ACCEPT.
    task automatic test_standby_commit(string field, int unsigned periods_before);
      bit seen;
      realtime t_drop;
      real gap;
      start_pair();
      command(0, "handover");
      wait_state(1, 4'd2, 300 * CYCLES_US, seen);
      check(seen, "standby never armed");
      for (int c = 0; c < 200 * CYCLES_US && !(vif.own_aligned[1] && vif.own_release[1] == 8'(periods_before));
           c++)
        @(posedge vif.clk[1]);
      check(vif.own_aligned[1] && vif.own_release[1] == 8'(periods_before), "release count never seen");
      @(negedge vif.clk[1]);
      if (field == "period") vif.period[1] = 8'd96;
      else vif.min_off[1] = 6'd20;
      cycles(1, 4);
      check(vif.status[1].state.role == 3'(ROLE_STANDBY), "withdrawn standby still reports ARMED");
      if (periods_before > 6) begin
        expect_fallback(RESULT_CANCELLED, RELEASE_PERIODS * 3);
      end else begin
        wait_oe(0, 1'b0, (periods_before + 2) * PERIOD + drop_limit(0), seen);
        check(seen, "owner did not drop");
        t_drop = $realtime;
        wait_oe(1, 1'b1, 40, seen);
        check(seen, "withdrawn standby did not claim after the drop");
        gap = cycles_since(t_drop);
        $display("standby commit: drive gap %0.1f cycles", gap);
        check(gap <= 11.0, $sformatf("drive gap of %0.1f cycles", gap));
        us(40);
        check(vif.drive_oe[1] && !vif.drive_oe[0], "not one owner after the handover");
      end
    endtask

    // R14: a commit on the owner in its stop cancels the handover
    task automatic test_owner_commit_stop();
      bit seen;
      start_pair();
      vif.on_time[0] = 8'd150;
      command(0, "handover");
      wait_state(1, 4'd2, 300 * CYCLES_US, seen);
      check(seen, "standby never armed");
      @(posedge vif.stop[0]);
      cycles(0, 5);
      check(vif.drive_oe[0], "owner dropped before the commit");
      vif.min_off[0] = 6'd20;
      expect_fallback(RESULT_CANCELLED, RELEASE_PERIODS * 3);
    endtask

    // X8: handover requests that must be refused
    task automatic test_refused();
      // Fewest periods of 96 counts that pass the handover rule
      int unsigned need;
      need = ((HB_TIMEOUT_US + OFFER_TIMEOUT_US + 9) * CYCLES_US + 95) / 96;
      start_pair();
      vif.period[0] = 8'd96;
      vif.period[1] = 8'd96;
      vif.cfg[0].release_periods = 8'(need - 1);
      vif.cfg[1].release_periods = 8'(need);
      us(5);
      command(0, "handover");
      cycles(0, 4);
      check(vif.status[0].state.handover_result == RESULT_REFUSED,
            $sformatf("%0d periods of 96 taken", need - 1));
      check(vif.own_state[0] == 4'd7, "owner left OWNER on a refused request");
      vif.cfg[0].release_periods = 8'(need);
      command(0, "handover");
      cycles(0, 4);
      check(vif.own_state[0] != 4'd7, $sformatf("%0d periods of 96 refused", need));
      expect_fallback_quiet();
      vif.seq_state[0] = SEQ_RAMP;
      command(0, "handover");
      cycles(0, 4);
      check(vif.status[0].state.handover_result == RESULT_REFUSED,
            "request outside REGULATE taken");
      vif.seq_state[0] = SEQ_REGULATE;
      // A scrub engine before its first pass has no CRC, and no mismatch is
      // reported on either side, but a handover is refused
      vif.crc[1] = 16'h0000;
      vif.crc_valid[1] = 1'b0;
      us(20);
      check(!vif.status[1].state.cfg_mismatch && !vif.status[0].state.cfg_mismatch,
            "mismatch reported against a CRC not yet valid");
      check(!has_event(0, FLT_CFG_MISMATCH, 16'h0000), "CFG_MISMATCH event for a CRC not yet valid");
      command(0, "handover");
      cycles(0, 4);
      check(vif.status[0].state.handover_result == RESULT_REFUSED,
            "request taken against a CRC not yet valid");
      vif.crc_valid[1] = 1'b1;
      vif.crc[1] = 16'h1111;
      us(20);
      check(vif.status[1].state.cfg_mismatch && vif.status[0].state.cfg_mismatch, "no mismatch");
      check(has_event(0, FLT_CFG_MISMATCH, 16'h1111), "no CFG_MISMATCH event");
      command(0, "handover");
      cycles(0, 4);
      check(vif.status[0].state.handover_result == RESULT_REFUSED,
            "request with a CRC mismatch taken");
      vif.crc[1] = CRC_DEFAULT;
      command(1, "handover");
      cycles(1, 4);
      check(vif.status[1].state.handover_result == RESULT_REFUSED, "standby took a request");
      check(has_event(0, FLT_OWNER, EVENT_REFUSED) && has_event(1, FLT_OWNER, EVENT_REFUSED),
            "no refusal events");
      check(vif.drive_oe[0] && !vif.drive_oe[1], "ownership changed");
    endtask

    // A configuration whose CRC is 0 is compared like any other
    task automatic test_crc_zero();
      start_pair();
      us(20);
      check(!vif.status[0].state.cfg_mismatch && !vif.status[1].state.cfg_mismatch,
            "mismatch between equal CRCs");
      vif.crc[1] = 16'h0000;
      us(20);
      check(vif.status[0].state.cfg_mismatch && vif.status[1].state.cfg_mismatch,
            "no mismatch against a valid CRC of 0");
      check(has_event(0, FLT_CFG_MISMATCH, 16'h0000), "no CFG_MISMATCH event with the peer's 0");
      check(has_event(1, FLT_CFG_MISMATCH, CRC_DEFAULT), "no CFG_MISMATCH event at the standby");
      command(0, "handover");
      cycles(0, 4);
      check(vif.status[0].state.handover_result == RESULT_REFUSED,
            "handover taken against a CRC of 0");
      vif.crc[0] = 16'h0000;
      us(160);
      check(!vif.status[0].state.cfg_mismatch && !vif.status[1].state.cfg_mismatch,
            "mismatch between two valid CRCs of 0");
      check(vif.drive_oe[0] && !vif.drive_oe[1], "ownership changed");
    endtask

    // Retirements on the link. The testbench plays the owner's phase manager:
    // a channel retires, a spare wakes, N falls by one and the demand rises,
    // all in one cycle.
    int unsigned retire_channel;
    int unsigned retire_spare;

    task automatic retire_on(int who, int unsigned ch, int unsigned spare);
      @(negedge vif.clk[who]);
      vif.role[who][ch] = ROLE_RETIRED;
      vif.role[who][spare] = ROLE_WAKING;
      vif.n_active[who] = vif.n_active[who] - 4'd1;
      vif.demand[who] = 4'd1;
      retire_channel = ch;
      retire_spare = spare;
    endtask

    // The host clears the channel after the spare has joined
    task automatic clear_on(int who, int unsigned ch, int unsigned spare);
      @(negedge vif.clk[who]);
      vif.role[who][ch] = ROLE_SPARE;
      vif.role[who][spare] = ROLE_ACTIVE;
      vif.n_active[who] = 4'd6;
      vif.demand[who] = 4'd0;
    endtask

    function bit standby_has_mask(int who, int unsigned ch);
      return vif.mirror[who].retired[ch] === 1'b1 && vif.mirror[who].pm.role[ch] == ROLE_RETIRED &&
          vif.mirror[who].pm.phase_fault[ch] === 1'b1;
    endfunction

    function bit standby_has_roles(int who, int unsigned ch, int unsigned spare);
      return vif.mirror[who].set_valid && vif.mirror[who].pm.role[ch] == ROLE_RETIRED &&
          vif.mirror[who].pm.role[spare] == ROLE_WAKING && vif.mirror[who].pm.n_active == 4'd5 &&
          vif.mirror[who].pm.demand == 4'd1;
    endfunction

    // Waits for the owner to take a MIRROR part
    task automatic wait_part(int unsigned part);
      do @(posedge vif.clk[0]);
      while (!(vif.tx_take[0] && vif.tx_type[0] == TYPE_MIRROR && vif.tx_byte0[0][3:0] == 4'(part)));
    endtask

    // Measures how long after the retirement the standby holds the mask and
    // the roles, and fails when either bound is missed
    task automatic measure_retirement(realtime t0, int unsigned mask_bound,
                                      int unsigned roles_bound, string label);
      real mask_cycles;
      real roles_cycles;
      mask_cycles  = -1.0;
      roles_cycles = -1.0;
      while (cycles_since(t0) <= real'(roles_bound + mask_bound)) begin
        @(negedge vif.clk[1]);
        if (mask_cycles < 0.0 && standby_has_mask(1, retire_channel)) mask_cycles = cycles_since(t0);
        if (roles_cycles < 0.0 && standby_has_roles(1, retire_channel, retire_spare)) begin
          roles_cycles = cycles_since(t0);
        end
        if (mask_cycles >= 0.0 && roles_cycles >= 0.0) break;
      end
      $display("%s: mask after %0.1f cycles (bound %0d), roles after %0.1f cycles (bound %0d)",
               label, mask_cycles, mask_bound, roles_cycles, roles_bound);
      check(mask_cycles >= 0.0 && mask_cycles <= real'(mask_bound),
            $sformatf("%s: mask after %0.1f cycles", label, mask_cycles));
      check(roles_cycles >= 0.0 && roles_cycles <= real'(roles_bound),
            $sformatf("%s: roles after %0.1f cycles", label, roles_cycles));
    endtask

    // Once held, the retirement stays through later sets until the clear
    task automatic hold_retirement(int unsigned us_count, string label);
      int unsigned adoptions;
      bit ok;
      ok = 1'b1;
      adoptions = 0;
      repeat (us_count * CYCLES_US) begin
        @(negedge vif.clk[1]);
        if (vif.ctrl[1].adopt) adoptions++;
        if (!standby_has_mask(1, retire_channel) ||
            !standby_has_roles(1, retire_channel, retire_spare)) ok = 1'b0;
      end
      check(ok, $sformatf("%s: a later set undid the retirement", label));
      check(adoptions >= 2, $sformatf("%s: only %0d sets adopted while held", label, adoptions));
    endtask

    // After the host clear the bit stays until an adoption and is gone
    // within two set times and a frame
    task automatic expect_clear(realtime t_clear, string label);
      bit seen;
      bit adopt_before;
      adopt_before = 1'b0;
      seen = 1'b0;
      while (cycles_since(t_clear) <= real'(2 * SET_CYCLES + FRAME_MAX_CYCLES)) begin
        @(negedge vif.clk[1]);
        if (!vif.mirror[1].retired[retire_channel]) begin
          seen = 1'b1;
          adopt_before = vif.ctrl[1].adopt;
          break;
        end
      end
      check(seen, $sformatf("%s: sticky bit not cleared %0.1f cycles after the clear", label,
                            cycles_since(t_clear)));
      check(!seen || adopt_before, $sformatf("%s: sticky bit cleared outside an adoption", label));
      check(vif.mirror[1].pm.role[retire_channel] == ROLE_SPARE,
            $sformatf("%s: channel reads %s after the clear", label,
                      vif.mirror[1].pm.role[retire_channel].name()));
    endtask

    // Retirements at spread moments of the mirror sets, each with the given
    // frame lost, held and cleared again
    task automatic test_retire(string variant);
      realtime t0;
      int unsigned mask_bound;
      int unsigned roles_bound;
      string label;
      start_pair();
      us(30);
      for (int n = 0; n < 8; n++) begin
        label = $sformatf("%s %0d", variant, n);
        wait_part(n % 5);
        cycles(0, $urandom_range(FRAME_MAX_CYCLES, 0));
        mask_bound  = RETIRE_MASK_BOUND;
        roles_bound = RETIRE_MASK_BOUND;
        case (variant)
          "lost_retire": begin
            vif.drop_type[0]  = TYPE_RETIRE;
            vif.drop_count[0] = 1;
            mask_bound = RETIRE_MASK_BOUND_LOST;
            roles_bound = RETIRE_ROLES_BOUND_LOST;
          end
          "lost_part": begin
            vif.drop_type[0]  = TYPE_MIRROR;
            vif.drop_count[0] = 1;
          end
          default: ;
        endcase
        retire_on(0, n % 6, 6 + (n % 2));
        t0 = $realtime;
        measure_retirement(t0, mask_bound, roles_bound, label);
        vif.drop_count[0] = 0;
        hold_retirement(240, label);
        clear_on(0, n % 6, 6 + (n % 2));
        expect_clear($realtime, label);
        us(20);
      end
      check(vif.drive_oe[0] && !vif.drive_oe[1], "ownership changed");
    endtask

    // The owner dies or is reset after a retirement. The new owner must hold
    // the channel in its mask in the takeover cycle, also when it has just
    // left reset itself.
    task automatic test_retire_takeover(string variant);
      bit seen;
      realtime t0;
      start_pair();
      us(30);
      if (variant == "standby_reset") begin
        reset_pulse(1);
        us(5);
      end else begin
        wait_part(2);
        cycles(0, 300);
      end
      if (variant == "lost_retire" || variant == "mask_only") begin
        vif.drop_type[0]  = TYPE_RETIRE;
        vif.drop_count[0] = (variant == "mask_only") ? 2 : 1;
      end
      retire_on(0, 3, 6);
      t0 = $realtime;
      if (variant == "mask_only") begin
        // Both copies lost: the owner dies once the mask has come with a
        // later frame, before a set with the retirement is adopted
        while (cycles_since(t0) <= real'(RETIRE_MASK_BOUND_LOST)) begin
          @(negedge vif.clk[1]);
          if (standby_has_mask(1, 3)) break;
        end
        check(standby_has_mask(1, 3), "mask not held with both RETIRE copies lost");
      end else if (variant == "standby_reset") begin
        // A standby out of reset has no image, so only the mask is due
        while (cycles_since(t0) <= real'(RETIRE_MASK_BOUND)) begin
          @(negedge vif.clk[1]);
          if (standby_has_mask(1, 3)) break;
        end
        check(standby_has_mask(1, 3), $sformatf("mask not held %0.1f cycles after the retirement",
                                                cycles_since(t0)));
      end else begin
        measure_retirement(t0, variant == "lost_retire" ? RETIRE_MASK_BOUND_LOST : RETIRE_MASK_BOUND,
                           variant == "lost_retire" ? RETIRE_ROLES_BOUND_LOST : RETIRE_MASK_BOUND,
                           variant);
      end
      // A controller that loses power is held in reset with its pads released
      @(negedge vif.clk[0]);
      vif.rst_n[0] = 1'b0;
      if (variant != "owner_reset") vif.dead[0] = 1'b1;
      seen = 1'b0;
      for (int c = 0; c < 40 * CYCLES_US; c++) begin
        @(posedge vif.clk[1]);
        #1ps;
        if (vif.ctrl[1].takeover) begin
          seen = 1'b1;
          check(standby_has_mask(1, 3), "channel not in the mask in the takeover cycle");
          check(variant == "standby_reset" || vif.mirror[1].pm.demand == 4'd1,
                $sformatf("demand %0d at the takeover, expected 1 for the retirement",
                          vif.mirror[1].pm.demand));
          if (variant != "standby_reset" && variant != "mask_only") begin
            check(standby_has_roles(1, 3, 6), "woken spare not in the image at the takeover");
          end
          break;
        end
      end
      check(seen, "no takeover");
      cycles(1, 4);
      check(vif.mirror[1].retired == '0, "sticky mask of the new owner does not follow its roles");
      if (variant == "owner_reset") vif.rst_n[0] = 1'b1;
      us(30);
      check(vif.drive_oe[1] && !vif.drive_oe[0], "new owner lost the drive");
    endtask

    // The standby is reset while the owner holds a retired channel; the first
    // frame after the release gives it the mask again
    task automatic test_retire_standby_reset();
      realtime t0;
      bit seen;
      start_pair();
      retire_on(0, 1, 6);
      us(40);
      for (int n = 0; n < 12; n++) begin
        cycles(1, $urandom_range(FRAME_MAX_CYCLES, 0));
        @(negedge vif.clk[1]);
        vif.rst_n[1] = 1'b0;
        repeat (4) @(negedge vif.clk[1]);
        check(vif.mirror[1].retired == '0, "sticky mask kept in reset");
        vif.rst_n[1] = 1'b1;
        t0 = $realtime;
        seen = 1'b0;
        while (cycles_since(t0) <= real'(RESET_MASK_BOUND)) begin
          @(negedge vif.clk[1]);
          if (standby_has_mask(1, 1)) begin
            seen = 1'b1;
            break;
          end
        end
        $display("reset %0d: mask after %0.1f cycles (bound %0d)", n, cycles_since(t0),
                 RESET_MASK_BOUND);
        check(seen, $sformatf("mask not held %0.1f cycles after the release", cycles_since(t0)));
        us(30);
      end
      check(vif.drive_oe[0] && !vif.drive_oe[1], "ownership changed");
    endtask

    // Two retirements a set apart each discard a set at the standby, and the
    // image must stay valid through both
    task automatic test_retire_twice();
      bit valid_ok;
      start_pair();
      us(30);
      fork
        begin
          wait_part(3);
          cycles(0, 200);
          retire_on(0, 1, 6);
          wait_part(3);
          cycles(0, 200);
          retire_on(0, 4, 7);
        end
        begin
          valid_ok = 1'b1;
          repeat (600 * CYCLES_US) begin
            @(negedge vif.clk[1]);
            if (!vif.mirror_valid[1]) valid_ok = 1'b0;
          end
        end
      join
      check(valid_ok, "set_valid fell between the two retirements");
      check(standby_has_mask(1, 1) && standby_has_mask(1, 4), "retired channels not in the mask");
      check(vif.mirror[1].pm.role[7] == ROLE_WAKING, "second spare not woken in the image");
    endtask

    // A retired channel on the owner, a planned handover, and the new owner
    // dies before its sets arrive. The old owner takes the drive back with
    // the channel still in its mask.
    task automatic test_retire_handover_death();
      bit seen;
      start_pair();
      retire_on(0, 2, 6);
      us(200);
      command(0, "handover");
      wait_oe(1, 1'b1, 400 * CYCLES_US, seen);
      check(seen, "handover did not complete");
      check(standby_has_mask(0, 2), "old owner lost its retired channel at the drop");
      us(5);
      @(negedge vif.clk[1]);
      vif.rst_n[1] = 1'b0;
      vif.dead[1] = 1'b1;
      seen = 1'b0;
      for (int c = 0; c < 40 * CYCLES_US; c++) begin
        @(posedge vif.clk[0]);
        #1ps;
        if (vif.ctrl[0].takeover) begin
          seen = 1'b1;
          check(standby_has_mask(0, 2), "channel not in the mask at the takeover back");
          break;
        end
      end
      check(seen, "old owner did not take the drive back");
    endtask

    // Lets a handover started by the refusal test run out before going on
    task automatic expect_fallback_quiet();
      bit seen;
      wait_oe(1, 1'b1, 400 * CYCLES_US, seen);
      check(seen, "handover at the shortest allowed period did not complete");
      // Hand back, so controller 0 is owner again
      us(30);
      command(1, "handover");
      wait_oe(0, 1'b1, 400 * CYCLES_US, seen);
      check(seen, "handover back did not complete");
      us(30);
    endtask

    // X11: the standby names the fresh set before it has ended
    task automatic test_stale_ack();
      bit seen;
      start_pair();
      // From the request on, every STATUS frame of the standby names the set
      // that the owner will offer, valid, also before that set has ended
      serve("stale");
      command(0, "handover");
      wait_state(0, 4'd11, 200 * CYCLES_US, seen);
      check(seen, "no acknowledgement taken");
      $display("stale ack: acknowledgement taken %0.1f cycles after the set ended", cycles_since(
               set_end_time));
      check(cycles_since(set_end_time) >= ACK_AGE_MIN, "acknowledgement taken too early");
      serve("release");
    endtask

    // With no loop-idle cycle the owner takes no fresh snapshot, so no set
    // follows the request and the owner gives up after 255 us
    task automatic test_no_set();
      bit seen;
      start_pair();
      vif.idle_off[0] = 1'b1;
      command(0, "handover");
      cycles(0, 4);
      check(vif.own_state[0] == 4'd9, "request not taken");
      us(250);
      check(vif.own_state[0] == 4'd9, "gave up before 255 us");
      expect_fallback(RESULT_NO_ACCEPT, 100);
    endtask

    // One released sample at the armed standby starts no claim
    task automatic test_armed_glitch();
      realtime t_drop;
      realtime t_new;
      bit seen;
      start_pair();
      fork
        handover(t_drop, t_new);
        begin
          wait_state(1, 4'd2, 300 * CYCLES_US, seen);
          check(seen, "standby never armed");
          us(10);
          serve("armed_glitch");
          cycles(1, 8);
          check(vif.own_state[1] == 4'd2 && !vif.drive_claim[1],
                "armed standby claimed on one released sample");
        end
      join
      us(20);
      check(vif.drive_oe[1] && !vif.drive_oe[0], "handover did not complete after the glitch");
    endtask

    // Resets of either side
    task automatic test_reset(int who);
      bit seen;
      start_pair();
      reset_pulse(who);
      if (who == 0) begin
        check(!vif.drive_oe[0], "reset owner still drives");
        wait_oe(1, 1'b1, 20 * CYCLES_US, seen);
        check(seen, "standby did not take over after the owner's reset");
        check(vif.status[1].state.handover_result == RESULT_UNPLANNED, "result not unplanned");
        wait_role(0, 3'(ROLE_STANDBY), 30 * CYCLES_US, seen);
        check(seen, "reset controller did not become standby");
      end else begin
        wait_role(1, 3'(ROLE_STANDBY), 2 * FRAME_MAX_CYCLES, seen);
        check(seen, "reset standby did not become standby at the first heartbeat");
        check(vif.drive_oe[0], "owner lost the drive on the standby's reset");
      end
      us(50);
      check(vif.drive_oe[0] ^ vif.drive_oe[1], "not exactly one owner after the reset");
    endtask

    // The armed standby dies just before the release, so the old owner
    // reclaims L + 77 cycles after its drop
    task automatic test_reclaim();
      bit seen;
      realtime t_drop;
      real took;
      start_pair();
      command(0, "handover");
      wait_state(1, 4'd2, 300 * CYCLES_US, seen);
      check(seen, "standby never armed");
      @(posedge vif.stop[0]);
      @(negedge vif.clk[1]);
      // Its claim never shows on the line, so its confirm step runs out
      confirm_may_fail = 1'b1;
      vif.dead[1] = 1'b1;
      wait_oe(0, 1'b0, 400, seen);
      check(seen, "owner did not drop");
      t_drop = $realtime;
      wait_oe(0, 1'b1, 400, seen);
      check(seen, "old owner did not reclaim");
      took = cycles_since(t_drop);
      $display("reclaim: drive_oe back %0.1f cycles after the drop", took);
      check(
          took >= drop_limit(0) + RECLAIM_EXTRA + PULSE_ID0 + DRAIN + WINDOW + SYNC_DEPTH &&
            took <= drop_limit(0) + RECLAIM_EXTRA + PULSE_ID0 + DRAIN + WINDOW + CONFIRM_MAX + 4,
          "reclaim time");
    endtask

    // Upsets in one copy of each voted register change nothing
    task automatic test_upsets();
      string paths[6] = '{"own", "claim", "oe", "sched", "align", "line"};
      int unsigned widths[6] = '{150, 1, 1, 20, 12, 1};
      start_pair();
      tmr_watch = 1'b0;
      fork
        forever begin
          @(posedge vif.clk[0]);
          if (vif.drive_oe[0] !== 1'b1 || vif.drive_claim[0] !== 1'b1) fail("owner pads moved");
        end
        forever begin
          @(posedge vif.clk[1]);
          if (vif.drive_oe[1] !== 1'b0 || vif.drive_claim[1] !== 1'b0) fail("standby pads moved");
        end
        begin
          for (int round = 0; round < 8; round++) begin
            for (int p = 0; p < 6; p++) begin
              for (int who = 0; who < 2; who++) begin
                upset_who  = who;
                upset_path = paths[p];
                upset_bit  = $urandom_range(0, widths[p] - 1);
                serve("upset");
                cycles(who, 3);
                check(!vif.tmr_err[who], $sformatf("%0d %s not repaired", who, paths[p]));
                us(3);
              end
            end
          end
        end
      join_any
      disable fork;
      us(50);
      check(vif.drive_oe[0] && !vif.drive_oe[1], "ownership changed by an upset");
      check(vif.status[0].state.tmr_count != 0, "upsets not counted");
      tmr_watch = 1'b1;
    endtask

    task automatic run();
      case (name)
        "powerup_same_edge": test_powerup(0, 1);
        "powerup_id1_late": test_powerup(3, 1);
        "powerup_id0_late": test_powerup(3, 0);
        "race_sweep": test_race_sweep();
        "owner_death": test_owner_death(1'b0);
        "holdoff": test_owner_death(1'b1);
        "link_cut": test_link_cut();
        "handover": test_handover();
        "handover_peer_alive": test_handover_peer_alive();
        "offer_lost": test_offer_lost();
        "accept_lost": test_accept_lost();
        "accept_late": test_accept_late();
        "release_needs_armed_status": test_release_needs_armed_status();
        "armed_image_invalid": test_armed_image_invalid();
        "period_change_owner": test_period_change(0);
        "period_change_standby": test_period_change(1);
        "cancel_at_release": test_cancel_state_change(1'b0);
        "cancel_after_release": test_cancel_state_change(1'b1);
        "refused": test_refused();
        "crc_zero": test_crc_zero();
        "retire": test_retire("clean");
        "retire_lost_retire": test_retire("lost_retire");
        "retire_lost_part": test_retire("lost_part");
        "retire_death": test_retire_takeover("death");
        "retire_death_lost": test_retire_takeover("lost_retire");
        "retire_owner_reset": test_retire_takeover("owner_reset");
        "retire_death_mask_only": test_retire_takeover("mask_only");
        "retire_standby_reset_death": test_retire_takeover("standby_reset");
        "retire_standby_reset": test_retire_standby_reset();
        "retire_twice": test_retire_twice();
        "retire_handover_death": test_retire_handover_death();
        "stale_ack": test_stale_ack();
        "reset_owner": test_reset(0);
        "reset_standby": test_reset(1);
        "reclaim": test_reclaim();
        "drop_limit_inside": test_drop_limit(-1);
        "drop_limit_at": test_drop_limit(0);
        "standby_commit_early": test_standby_commit("min_off", 12);
        "standby_min_off_late": test_standby_commit("min_off", 2);
        "standby_period_commit": test_standby_commit("period", 3);
        "owner_commit_stop": test_owner_commit_stop();
        "upsets": test_upsets();
        "armed_glitch": test_armed_glitch();
        "no_set": test_no_set();
        default: fail($sformatf("unknown test %s", name));
      endcase
    endtask

    function void finish();
      if (checks == 0) fail("no check ran");
      if (errors == 0) begin
        $display("TEST PASSED: %s, %0d checks", name, checks);
      end else begin
        $display("TEST FAILED: %s, %0d errors in %0d checks", name, errors, checks);
      end
      $finish;
    endfunction

  endclass

endpackage

// Two controllers on one set of stages, with the cross-strap link between them
`timescale 1ns / 1ps

module tk_xs_tb_top;
  import tk_pkg::*;
  import tk_tb_pkg::*;
  import tk_xs_tb_pkg::*;

  parameter int unsigned NUM_CH = LARGE_NUM_CH;
  parameter int unsigned LOG_DEPTH = LARGE_LOG_DEPTH;

  // Clocks: the plant on an exact 80 MHz, controller 1 off by +ppm and started at a random phase
  logic plant_clk;
  logic clk0;
  logic clk1;
  real half_ns[2];
  real phase_ns[2];

  initial begin
    int unsigned seed;
    int ppm;
    int phase_ps;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("ppm=%d", ppm)) ppm = 200;
    half_ns[0] = 6.25;
    half_ns[1] = 6.25 * (1.0 + real'(ppm) * 1.0e-6);
    phase_ns[0] = 0.0;
    if ($value$plusargs("phase_ps=%d", phase_ps)) phase_ns[1] = real'(phase_ps) / 1000.0;
    else phase_ns[1] = real'($urandom_range(12499, 0)) / 1000.0;
    $display("CLOCKS ctrl1 %0d ppm from ctrl0, phase %.3f ns", ppm, phase_ns[1]);
  end

  initial begin
    plant_clk = 1'b0;
    forever #6.25 plant_clk = ~plant_clk;
  end

  // Edges are placed from the start time, so the 1 ps resolution does not accumulate
  initial begin
    longint n;
    realtime start;
    clk0 = 1'b0;
    #0.001;
    #(phase_ns[0] * 1ns);
    start = $realtime;
    n = 0;
    forever begin
      n++;
      #(start + real'(n) * half_ns[0] * 1ns - $realtime);
      clk0 = ~clk0;
    end
  end

  initial begin
    longint n;
    realtime start;
    clk1 = 1'b0;
    #0.001;
    #(phase_ns[1] * 1ns);
    start = $realtime;
    n = 0;
    forever begin
      n++;
      #(start + real'(n) * half_ns[1] * 1ns - $realtime);
      clk1 = ~clk1;
    end
  end

  tk_apb_if apb0 (.clk(clk0));
  tk_apb_if apb1 (.clk(clk1));
  tk_rail_if rail0 (.clk(clk0));
  tk_rail_if rail1 (.clk(clk1));
  tk_xs_board_if board (.plant_clk(plant_clk));
  tk_xs_link_if link01 ();
  tk_xs_link_if link10 ();

  assign apb0.presetn = rail0.rst_n;
  assign apb1.presetn = rail1.rst_n;

  logic [NUM_CH-1:0] pwm0, pwm_en0, bias_en0;
  logic [NUM_CH-1:0] pwm1, pwm_en1, bias_en1;
  isense_t [NUM_CH-1:0] isense0, isense1;
  temp_t [NUM_CH-1:0] temp0, temp1;

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_sense
    assign isense0[ch] = rail0.stage_isense[ch];
    assign isense1[ch] = rail1.stage_isense[ch];
    assign temp0[ch] = rail0.stage_temp[ch];
    assign temp1[ch] = rail1.stage_temp[ch];
  end

  tk_dpc_top #(
      .NUM_CH(NUM_CH),
      .LOG_DEPTH(LOG_DEPTH)
  ) dut0 (
      .clk(clk0),
      .rst_n(rail0.rst_n),
      .psel(apb0.psel),
      .penable(apb0.penable),
      .pwrite(apb0.pwrite),
      .paddr(apb0.paddr),
      .pwdata(apb0.pwdata),
      .pstrb(apb0.pstrb),
      .pprot(apb0.pprot),
      .prdata(apb0.prdata),
      .pready(apb0.pready),
      .pslverr(apb0.pslverr),
      .adc_valid(rail0.adc_valid),
      .adc_error(rail0.adc_error),
      .adc_ref_code(rail0.adc_ref_code),
      .stage_pwm(pwm0),
      .stage_pwm_en(pwm_en0),
      .stage_bias_en(bias_en0),
      .stage_ready(rail0.stage_ready[NUM_CH-1:0]),
      .stage_isense_valid(rail0.stage_isense_valid[NUM_CH-1:0]),
      .stage_isense(isense0),
      .stage_temp_valid(rail0.stage_temp_valid[NUM_CH-1:0]),
      .stage_temp(temp0),
      .drive_oe(rail0.drive_oe),
      .drive_claim(rail0.drive_claim),
      .drive_line(board.line_seen[0]),
      .ctrl_id(rail0.ctrl_id),
      .xs_tx(rail0.xs_tx),
      .xs_rx(rail0.xs_rx),
      .rail_en(rail0.rail_en),
      .trk_valid(rail0.trk_valid),
      .trk_code(rail0.trk_code),
      .pgood(rail0.pgood),
      .irq(rail0.irq)
  );

  tk_dpc_top #(
      .NUM_CH(NUM_CH),
      .LOG_DEPTH(LOG_DEPTH)
  ) dut1 (
      .clk(clk1),
      .rst_n(rail1.rst_n),
      .psel(apb1.psel),
      .penable(apb1.penable),
      .pwrite(apb1.pwrite),
      .paddr(apb1.paddr),
      .pwdata(apb1.pwdata),
      .pstrb(apb1.pstrb),
      .pprot(apb1.pprot),
      .prdata(apb1.prdata),
      .pready(apb1.pready),
      .pslverr(apb1.pslverr),
      .adc_valid(rail1.adc_valid),
      .adc_error(rail1.adc_error),
      .adc_ref_code(rail1.adc_ref_code),
      .stage_pwm(pwm1),
      .stage_pwm_en(pwm_en1),
      .stage_bias_en(bias_en1),
      .stage_ready(rail1.stage_ready[NUM_CH-1:0]),
      .stage_isense_valid(rail1.stage_isense_valid[NUM_CH-1:0]),
      .stage_isense(isense1),
      .stage_temp_valid(rail1.stage_temp_valid[NUM_CH-1:0]),
      .stage_temp(temp1),
      .drive_oe(rail1.drive_oe),
      .drive_claim(rail1.drive_claim),
      .drive_line(board.line_seen[1]),
      .ctrl_id(rail1.ctrl_id),
      .xs_tx(rail1.xs_tx),
      .xs_rx(rail1.xs_rx),
      .rail_en(rail1.rail_en),
      .trk_valid(rail1.trk_valid),
      .trk_code(rail1.trk_code),
      .pgood(rail1.pgood),
      .irq(rail1.irq)
  );

  // Detector terms of each controller for the re-detection bound
  tk_xs_detect_terms #(
      .NUM_CH(NUM_CH),
      .CTRL  (0)
  ) u_detect_terms0 (
      .clk(clk0),
      .rst_n(rail0.rst_n),
      .period_tick(dut0.dpwm_all_period_tick),
      .diode_emul(dut0.seq_all_ctrl.diode_emul),
      .allon(dut0.trans_all_ctrl.allon),
      .blank(dut0.trans_all_ctrl.blank),
      .role(dut0.pm_all_role),
      .isense_valid(rail0.stage_isense_valid[NUM_CH-1:0]),
      .isense(isense0),
      .chan_duty(dut0.dpwm_all_chan_duty),
      .board(board)
  );

  tk_xs_detect_terms #(
      .NUM_CH(NUM_CH),
      .CTRL  (1)
  ) u_detect_terms1 (
      .clk(clk1),
      .rst_n(rail1.rst_n),
      .period_tick(dut1.dpwm_all_period_tick),
      .diode_emul(dut1.seq_all_ctrl.diode_emul),
      .allon(dut1.trans_all_ctrl.allon),
      .blank(dut1.trans_all_ctrl.blank),
      .role(dut1.pm_all_role),
      .isense_valid(rail1.stage_isense_valid[NUM_CH-1:0]),
      .isense(isense1),
      .chan_duty(dut1.dpwm_all_chan_duty),
      .board(board)
  );

  // Pads: an unpowered controller releases every pin, and drive_oe gates its stage pins
  assign board.pad_oe[0] = board.power[0] === 1'b1 && rail0.drive_oe === 1'b1;
  assign board.pad_oe[1] = board.power[1] === 1'b1 && rail1.drive_oe === 1'b1;
  assign board.pad_claim[0] = board.power[0] === 1'b1 && rail0.drive_claim === 1'b1;
  assign board.pad_claim[1] = board.power[1] === 1'b1 && rail1.drive_claim === 1'b1;

  // The drive-enable line is the wired OR of both claims, pulled low
  assign board.drive_line = board.pad_claim[0] | board.pad_claim[1];

  // With +line_delay_ns each controller sees its own claim at once and the twin's claim that much
  // later. The delay is a transport delay: every edge is queued with its due time, so a claim pulse
  // shorter than the delay still arrives whole. An edge lands 1 ps after its due time, so one that
  // falls on a clock edge is sampled at the next edge in every simulator, as a flop that resolves to
  // the old level would.
  logic [1:0] claim_late;
  realtime edge_due[2][$];
  logic edge_level[2][$];
  int unsigned edges_pending[2];
  int unsigned edges_shown;

  initial begin
    claim_late = 2'b00;
    edges_pending = '{0, 0};
    edges_shown = 0;
    if (!$value$plusargs("line_delay_ns=%f", board.line_delay_ns)) board.line_delay_ns = 0.0;
    if (board.line_delay_ns > 0.0) $display("LINE one-way delay %.3f ns", board.line_delay_ns);
  end

  for (genvar c = 0; c < 2; c++) begin : g_line_delay
    always @(board.pad_claim[c]) begin
      if (board.line_delay_ns > 0.0) begin
        edge_due[c].push_back($realtime + board.line_delay_ns * 1ns + 1ps);
        edge_level[c].push_back(board.pad_claim[c]);
        edges_pending[c]++;
      end
    end

    initial begin
      forever begin
        wait (edges_pending[c] != 0);
        #(edge_due[c][0] - $realtime);
        claim_late[c] = edge_level[c].pop_front();
        void'(edge_due[c].pop_front());
        edges_pending[c]--;
        if (edges_shown < 8) begin
          edges_shown++;
          $display("[%0t] LINE ctrl%0d claim %0b reaches ctrl%0d", $realtime, c, claim_late[c], 1 - c);
        end
      end
    end
  end

  assign board.line_seen[0] = board.line_delay_ns > 0.0 ? board.pad_claim[0] | claim_late[1] : board.drive_line;
  assign board.line_seen[1] = board.line_delay_ns > 0.0 ? board.pad_claim[1] | claim_late[0] : board.drive_line;

  // Shared stage pins, unknown where two drivers disagree and low where none drives
  function automatic logic pin(logic oe0, logic v0, logic oe1, logic v1);
    if (oe0 && oe1) return v0 === v1 ? v0 : 1'bx;
    if (oe0) return v0;
    if (oe1) return v1;
    return 1'b0;
  endfunction

  for (genvar ch = 0; ch < MAX_CH; ch++) begin : g_pin
    if (ch < NUM_CH) begin : g_used
      assign board.pin_pwm[ch] = pin(board.pad_oe[0], pwm0[ch], board.pad_oe[1], pwm1[ch]);
      assign board.pin_pwm_en[ch] = pin(board.pad_oe[0], pwm_en0[ch], board.pad_oe[1], pwm_en1[ch]);
      assign board.pin_bias_en[ch] = pin(board.pad_oe[0], bias_en0[ch], board.pad_oe[1], bias_en1[ch]);
      assign rail0.chan_duty[ch] = dut0.dpwm_all_chan_duty[ch];
      assign rail1.chan_duty[ch] = dut1.dpwm_all_chan_duty[ch];
      assign rail0.chan_trim[ch] = dut0.bal_dpwm_trim[ch];
      assign rail1.chan_trim[ch] = dut1.bal_dpwm_trim[ch];
      assign rail0.stage_pwm[ch] = pwm0[ch];
      assign rail0.stage_pwm_en[ch] = pwm_en0[ch];
      assign rail0.stage_bias_en[ch] = bias_en0[ch];
      assign rail1.stage_pwm[ch] = pwm1[ch];
      assign rail1.stage_pwm_en[ch] = pwm_en1[ch];
      assign rail1.stage_bias_en[ch] = bias_en1[ch];
    end else begin : g_unused
      assign board.pin_pwm[ch] = 1'b0;
      assign board.pin_pwm_en[ch] = 1'b0;
      assign board.pin_bias_en[ch] = 1'b0;
      assign rail0.chan_duty[ch] = '0;
      assign rail1.chan_duty[ch] = '0;
      assign rail0.chan_trim[ch] = '0;
      assign rail1.chan_trim[ch] = '0;
      assign rail0.stage_pwm[ch] = 1'b0;
      assign rail0.stage_pwm_en[ch] = 1'b0;
      assign rail0.stage_bias_en[ch] = 1'b0;
      assign rail1.stage_pwm[ch] = 1'b0;
      assign rail1.stage_pwm_en[ch] = 1'b0;
      assign rail1.stage_bias_en[ch] = 1'b0;
    end
  end

  for (genvar ch = 0; ch < MAX_CH; ch++) begin : g_pad_view
    assign rail0.pad_pwm[ch] = board.pin_pwm[ch];
    assign rail0.pad_pwm_en[ch] = board.pin_pwm_en[ch];
    assign rail0.pad_bias_en[ch] = board.pin_bias_en[ch];
    assign rail1.pad_pwm[ch] = board.pin_pwm[ch];
    assign rail1.pad_pwm_en[ch] = board.pin_pwm_en[ch];
    assign rail1.pad_bias_en[ch] = board.pin_bias_en[ch];
  end

  assign rail0.vloop_gate_en = dut0.vloop_gate_en;
  assign rail0.bal_gate_en = dut0.bal_gate_en;
  assign rail0.scrub_gate_en = dut0.scrub_gate_en;
  assign rail0.telem_gate_en = dut0.telem_gate_en;
  assign rail1.vloop_gate_en = dut1.vloop_gate_en;
  assign rail1.bal_gate_en = dut1.bal_gate_en;
  assign rail1.scrub_gate_en = dut1.scrub_gate_en;
  assign rail1.telem_gate_en = dut1.telem_gate_en;

  // Cross-strap link, an unpowered sender leaves its line to the pull-up
  logic tx0_pad;
  logic tx1_pad;
  assign tx0_pad = board.loopback === 1'b1 ? board.loop_line : (board.power[0] === 1'b1 ? rail0.xs_tx : 1'b1);
  assign tx1_pad = board.power[1] === 1'b1 ? rail1.xs_tx : 1'b1;

  tk_xs_link u_link01 (
      .tx_clk(clk0),
      .tx(tx0_pad),
      .rx(rail1.xs_rx),
      .ctl(link01)
  );

  tk_xs_link u_link10 (
      .tx_clk(clk1),
      .tx(tx1_pad),
      .rx(rail0.xs_rx),
      .ctl(link10)
  );

  logic [NUM_CH-1:0] role_retired0;
  logic [NUM_CH-1:0] role_retired1;

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_role_retired
    assign role_retired0[ch] = dut0.pm_all_role[ch] === ROLE_RETIRED;
    assign role_retired1[ch] = dut1.pm_all_role[ch] === ROLE_RETIRED;
  end

  tk_xs_checker #(
      .NUM_CH(NUM_CH)
  ) u_xs_checker (
      .clk(plant_clk),
      .pad_oe(board.pad_oe),
      .drive_en0(pwm_en0),
      .drive_en1(pwm_en1),
      .pin_pwm(board.pin_pwm[NUM_CH-1:0]),
      .pin_pwm_en(board.pin_pwm_en[NUM_CH-1:0]),
      .pin_bias_en(board.pin_bias_en[NUM_CH-1:0]),
      .stage_ready(board.stage_ready[NUM_CH-1:0]),
      .retired0(board.retired_read[0][NUM_CH-1:0]),
      .retired1(board.retired_read[1][NUM_CH-1:0]),
      .role_retired0(role_retired0),
      .role_retired1(role_retired1),
      .contention(board.contention),
      .double_driven(board.double_driven),
      .no_bias(board.no_bias),
      .no_ready(board.no_ready),
      .retired_driven(board.retired_driven),
      .role_retired_driven(board.role_retired_driven),
      .runt_on(board.runt_on),
      .runt_off(board.runt_off),
      .cut_pulses(board.cut_pulses)
  );

  // Late sample of the drive line at controller 1. All three first flops hold
  // the old level through the next clock edge, as a metastable flop that
  // resolves to the old level would, and the voter passes it on.
  initial begin : late_sample
    logic old_level;
    board.late_sample_req = 1'b0;
    board.late_samples = 0;
    forever begin
      wait (board.late_sample_req);
      old_level = board.drive_line;
      wait (board.drive_line !== old_level);
      force dut1.u_drive_line_sync.g_copy[0].u_sync.meta_q = old_level;
      force dut1.u_drive_line_sync.g_copy[1].u_sync.meta_q = old_level;
      force dut1.u_drive_line_sync.g_copy[2].u_sync.meta_q = old_level;
      @(posedge clk1);
      @(negedge clk1);
      release dut1.u_drive_line_sync.g_copy[0].u_sync.meta_q;
      release dut1.u_drive_line_sync.g_copy[1].u_sync.meta_q;
      release dut1.u_drive_line_sync.g_copy[2].u_sync.meta_q;
      board.late_samples++;
      board.late_sample_req = 1'b0;
    end
  end

  // Upsets on the paths named by TK_UPSET_PATH<n>, for example dut1.u_drive_line_sync...
  tk_upset u_upset (.rif(rail0));

  initial begin
    tk_xs_env env;
    tk_xs_test test;
    string test_name;
    int unsigned max_cycles;

    // Each reset starts high and falls in env.start(), before the first clock edge. Verilator starts the
    // reset synchronizers at 0 rather than X, so we hold them high until then to give the flops behind
    // them a falling edge in both simulators.
    rail0.rst_n = 1'b1;
    rail1.rst_n = 1'b1;
    force dut0.u_rst_sync.g_copy[0].sync_q = 1'b1;
    force dut0.u_rst_sync.g_copy[1].sync_q = 1'b1;
    force dut0.u_rst_sync.g_copy[2].sync_q = 1'b1;
    force dut1.u_rst_sync.g_copy[0].sync_q = 1'b1;
    force dut1.u_rst_sync.g_copy[1].sync_q = 1'b1;
    force dut1.u_rst_sync.g_copy[2].sync_q = 1'b1;
    #0.0005;
    release dut0.u_rst_sync.g_copy[0].sync_q;
    release dut0.u_rst_sync.g_copy[1].sync_q;
    release dut0.u_rst_sync.g_copy[2].sync_q;
    release dut1.u_rst_sync.g_copy[0].sync_q;
    release dut1.u_rst_sync.g_copy[1].sync_q;
    release dut1.u_rst_sync.g_copy[2].sync_q;
    env = new(board, link01, link10, rail0, rail1, apb0, apb1, NUM_CH);
    if ($value$plusargs("max_cycles=%d", max_cycles)) env.watchdog_cycles = max_cycles;
    if (!$value$plusargs("test=%s", test_name)) test_name = "handover";
    test = tk_xs_make_test(test_name, env);
    if (test == null) test = tk_xs_make_upset_test(test_name, env);
    if (test == null) test = tk_xs_make_review_test(test_name, env);
    if (test == null) test = tk_xs_make_random_test(test_name, env);
    if (test == null) test = tk_xs_make_verify_test(test_name, env);
    if (test == null) test = tk_xs_make_twin_test(test_name, env);
    if (test == null) test = tk_xs_make_line_test(test_name, env);
    if (test == null) begin
      $display("TEST FAILED");
      $fatal(1, "unknown test %s", test_name);
    end
    env.start();
    $display("TEST xs_%s on %0d channels", test_name, NUM_CH);
    test.run();
    test.final_checks();
    env.sb.final_report({"xs_", test_name});
    $finish;
  end

  // Upset of one copy of controller 1's ownership state around its takeover
  // strobe. The cycle before the strobe is the one in which the state stays
  // in CONFIRM and the first synchronizer flops already hold the line high.
  initial begin : strobe_upset
    logic [1023:0] forced;
    int unsigned state_bit;
    bit line_next;
    bit strobe_next;
    bit strobe_now;
    board.strobe_upsets = 0;
    board.strobe_repair_cycles = 0;
    board.strobe_upset_done = 1'b0;
    wait (board.strobe_upset_req);
    state_bit = $bits(dut1.u_redund.u_own.u_ctrl.copy0_q) - 4 + board.strobe_upset_bit;
    forever begin
      @(negedge clk1);
      line_next = (dut1.u_drive_line_sync.g_copy[0].u_sync.meta_q &
                   dut1.u_drive_line_sync.g_copy[1].u_sync.meta_q) |
          (dut1.u_drive_line_sync.g_copy[1].u_sync.meta_q &
           dut1.u_drive_line_sync.g_copy[2].u_sync.meta_q) |
          (dut1.u_drive_line_sync.g_copy[0].u_sync.meta_q &
           dut1.u_drive_line_sync.g_copy[2].u_sync.meta_q);
      strobe_next = (dut1.u_redund.u_own.ctrl_d.state == 4'd6) && line_next;
      strobe_now = dut1.u_redund.u_own.own_all_takeover;
      if (strobe_next || strobe_now) begin
        case (board.strobe_upset_copy)
          0: begin
            forced = 1024'(dut1.u_redund.u_own.u_ctrl.copy0_q) ^ (1024'(1) << state_bit);
            force dut1.u_redund.u_own.u_ctrl.copy0_q = forced;
            #3ns;
            release dut1.u_redund.u_own.u_ctrl.copy0_q;
          end
          1: begin
            forced = 1024'(dut1.u_redund.u_own.u_ctrl.copy1_q) ^ (1024'(1) << state_bit);
            force dut1.u_redund.u_own.u_ctrl.copy1_q = forced;
            #3ns;
            release dut1.u_redund.u_own.u_ctrl.copy1_q;
          end
          default: begin
            forced = 1024'(dut1.u_redund.u_own.u_ctrl.copy2_q) ^ (1024'(1) << state_bit);
            force dut1.u_redund.u_own.u_ctrl.copy2_q = forced;
            #3ns;
            release dut1.u_redund.u_own.u_ctrl.copy2_q;
          end
        endcase
        board.strobe_upsets++;
      end
      if (strobe_now) break;
    end

    // First cycle after the strobe in which the three copies agree again
    for (int unsigned cycle = 1; cycle <= 4096; cycle++) begin
      @(negedge clk1);
      if (dut1.u_redund.u_own.u_ctrl.copy0_q == dut1.u_redund.u_own.u_ctrl.copy1_q &&
          dut1.u_redund.u_own.u_ctrl.copy1_q == dut1.u_redund.u_own.u_ctrl.copy2_q) begin
        board.strobe_repair_cycles = cycle;
        break;
      end
    end
    board.strobe_upset_done = 1'b1;
  end

  // Upsets on controller 1's planned-claim path, at the claim. A voted
  // register takes the flip in one copy, which lasts until the register is
  // next written.
`define TK_FLIP_COPY(REG, COPY, BIT) \
  case (COPY) \
    0: begin \
      forced = 1024'(REG.copy0_q) ^ (1024'(1) << (BIT)); \
      force REG.copy0_q = forced; \
      #3ns; \
      release REG.copy0_q; \
    end \
    1: begin \
      forced = 1024'(REG.copy1_q) ^ (1024'(1) << (BIT)); \
      force REG.copy1_q = forced; \
      #3ns; \
      release REG.copy1_q; \
    end \
    default: begin \
      forced = 1024'(REG.copy2_q) ^ (1024'(1) << (BIT)); \
      force REG.copy2_q = forced; \
      #3ns; \
      release REG.copy2_q; \
    end \
  endcase

  localparam int unsigned DUE_BIT = 7;

  initial begin : claim_upset
    logic [1023:0] forced;
    bit pending_seen;
    bit due_flipped;
    bit busy_before;
    board.claim_upsets = 0;
    board.claim_upsets_voted = 0;
    board.claim_upset_done = 1'b0;
    pending_seen = 1'b0;
    due_flipped = 1'b0;
    busy_before = 1'b0;
    wait (board.claim_upset_req);
    forever begin
      @(negedge clk1);
      case (board.claim_upset_kind)
        // One copy of the registered strobe of the planned claim reads low
        // in its cycle
        1: begin
          if (dut1.u_redund.u_own.takeover_q === 1'b1 && dut1.u_redund.u_own.ctrl_q.planned) begin
            `TK_FLIP_COPY(dut1.u_redund.u_own.u_takeover, board.claim_upset_copy, 0)
            board.claim_upsets++;
            board.claim_upsets_voted++;
            break;
          end
        end
        // One copy of the first-drive hold, in each cycle of its count
        2: begin
          if (dut1.u_redund.first_hold_q != '0) begin
            `TK_FLIP_COPY(dut1.u_redund.u_first_hold, board.claim_upset_copy, dut1.u_redund.first_hold_q == 2'd2)
            // The unit counts one disagreement for the three consecutive cycles
            if (board.claim_upsets == 0) board.claim_upsets_voted++;
            board.claim_upsets++;
            if (dut1.u_redund.first_hold_q == 2'd1) break;
          end
        end
        // One copy of channel 1's due start, set while the claim is pending
        // and cleared once a start is due
        3: begin
          if (dut1.u_redund.own_dpwm_pending && !dut1.drive_oe) begin
            if (dut1.u_dpwm.g_chan[1].u_channel.state_bits_q[DUE_BIT] !==
                dut1.u_dpwm.g_chan[1].u_channel.state_q.due)
              $fatal(1, "due flag is not bit %0d of the channel state", DUE_BIT);
            if (!pending_seen || (dut1.u_dpwm.g_chan[1].u_channel.state_q.due && !due_flipped)) begin
              `TK_FLIP_COPY(dut1.u_dpwm.g_chan[1].u_channel.u_state_tmr, board.claim_upset_copy, DUE_BIT)
              board.claim_upsets++;
              due_flipped = pending_seen;
              pending_seen = 1'b1;
            end
          end
          if (dut1.u_redund.u_own.takeover_q === 1'b1) break;
        end
        // One copy of the alignment count at the start of every alignment
        // of the armed standby, and one copy of the master count when the
        // claim turns pending and at the strobe
        4: begin
          if (dut1.u_redund.u_align.ctrl_q.busy && !busy_before) begin
            `TK_FLIP_COPY(dut1.u_redund.u_align.u_ctrl, board.claim_upset_copy, 5)
            board.claim_upsets++;
            board.claim_upsets_voted++;
          end
          busy_before = dut1.u_redund.u_align.ctrl_q.busy;
          if ((dut1.u_redund.own_dpwm_pending && !pending_seen) || dut1.u_redund.u_own.takeover === 1'b1) begin
            `TK_FLIP_COPY(dut1.u_dpwm.u_master.u_count_tmr, board.claim_upset_copy, 1)
            board.claim_upsets++;
            pending_seen = 1'b1;
          end
          if (dut1.u_redund.u_own.takeover_q === 1'b1) break;
        end
        // One copy of the registered strobe reads high once, 1,000 cycles
        // into the new owner's drive
        5: begin
          if (dut1.drive_oe === 1'b1 && dut1.u_redund.u_own.ctrl_q.planned) begin
            repeat (1000) @(negedge clk1);
            `TK_FLIP_COPY(dut1.u_redund.u_own.u_takeover, board.claim_upset_copy, 0)
            board.claim_upsets++;
            board.claim_upsets_voted++;
            break;
          end
        end
        default: break;
      endcase
    end
    board.claim_upset_done = 1'b1;
  end

endmodule

// Unit testbench of the configuration unit
`timescale 1ns / 1ps

module tk_cfg_tb
  import tk_pkg::*;
  import tk_cfg_tb_pkg::*;
#(
    parameter int unsigned NUM_CH = LARGE_NUM_CH,
    parameter int unsigned LOG_DEPTH = LARGE_LOG_DEPTH
);

  localparam int unsigned WATCHDOG_CYCLES = 200_000;

  logic clk = 1'b0;
  always #6.25 clk = ~clk;

  tk_cfg_if bus (.clk(clk));

  tk_cfg #(
      .NUM_CH(NUM_CH),
      .LOG_DEPTH(LOG_DEPTH)
  ) dut (
      .clk(clk),
      .rst_n(bus.rst_n),
      .psel(bus.psel),
      .penable(bus.penable),
      .pwrite(bus.pwrite),
      .paddr(bus.paddr),
      .pwdata(bus.pwdata),
      .pstrb(bus.pstrb),
      .pprot(bus.pprot),
      .prdata(bus.prdata),
      .pready(bus.pready),
      .pslverr(bus.pslverr),
      .cfg_vloop_cfg(bus.cfg_vloop_cfg),
      .cfg_trans_cfg(bus.cfg_trans_cfg),
      .cfg_bal_cfg(bus.cfg_bal_cfg),
      .cfg_dpwm_cfg(bus.cfg_dpwm_cfg),
      .cfg_pm_cfg(bus.cfg_pm_cfg),
      .cfg_seq_cfg(bus.cfg_seq_cfg),
      .cfg_prot_cfg(bus.cfg_prot_cfg),
      .cfg_telem_cfg(bus.cfg_telem_cfg),
      .cfg_xs_cfg(bus.cfg_xs_cfg),
      .cfg_all_cmd(bus.cfg_all_cmd),
      .vloop_cfg_coef_rd(bus.vloop_cfg_coef_rd),
      .vloop_cfg_coef_addr(bus.vloop_cfg_coef_addr),
      .cfg_vloop_coef_data(bus.cfg_vloop_coef_data),
      .vloop_cfg_idle(bus.vloop_cfg_idle),
      .scrub_cfg_req(bus.scrub_cfg_req),
      .scrub_cfg_addr(bus.scrub_cfg_addr),
      .cfg_scrub_rsp(bus.cfg_scrub_rsp),
      .cfg_prot_event(bus.cfg_prot_event),
      .cfg_telem_rd(bus.cfg_telem_rd),
      .cfg_telem_addr(bus.cfg_telem_addr),
      .telem_cfg_data(bus.telem_cfg_data),
      .cfg_prot_log_rd(bus.cfg_prot_log_rd),
      .prot_cfg_log_rsp(bus.prot_cfg_log_rsp),
      .vloop_cfg_status(bus.vloop_cfg_status),
      .trans_cfg_status(bus.trans_cfg_status),
      .seq_all_status(bus.seq_all_status),
      .pm_cfg_status(bus.pm_cfg_status),
      .prot_cfg_status(bus.prot_cfg_status),
      .scrub_cfg_status(bus.scrub_cfg_status),
      .bal_all_itotal(bus.bal_all_itotal),
      .bal_all_iavg(bus.bal_all_iavg[NUM_CH-1:0]),
      .bal_all_temp(bus.bal_all_temp[NUM_CH-1:0]),
      .pm_all_role(bus.pm_all_role[NUM_CH-1:0]),
      .own_all_drive(bus.own_all_drive),
      .xs_cfg_status(bus.xs_cfg_status),
      .cfg_scrub_tmr_err(bus.cfg_scrub_tmr_err)
  );

  // The stand-ins draw their noise from an LFSR of their own, so they leave
  // the test's random sequence as it is
  logic [31:0] noise = 32'h1d87_2b41;

  always @(posedge clk) noise <= {noise[30:0], noise[31] ^ noise[21] ^ noise[1] ^ noise[0]};

  // Telemetry stand-in: the word of the read index in the next cycle, noise otherwise
  always @(posedge clk) begin
    if (bus.cfg_telem_rd === 1'b1) bus.telem_cfg_data <= telem_answer(bus.cfg_telem_addr);
    else bus.telem_cfg_data <= noise;
  end

  // Fault log stand-in: answers a request after 2 to 6 cycles, as protection
  // does behind a burst of log writes, and ignores the request while busy
  int log_delay;
  log_rd_req_t log_held;

  always @(posedge clk) begin
    bus.prot_cfg_log_rsp <= '{ready: 1'b0, data: ~noise};
    if (!bus.rst_n) begin
      log_delay <= 0;
    end else if (log_delay > 1) begin
      log_delay <= log_delay - 1;
    end else if (log_delay == 1) begin
      log_delay <= 0;
      bus.prot_cfg_log_rsp <= '{ready: 1'b1, data: log_answer(log_held.slot, log_held.word)};
    end else if (bus.cfg_prot_log_rd.valid === 1'b1 && !bus.prot_cfg_log_rsp.ready) begin
      log_held <= bus.cfg_prot_log_rd;
      log_delay <= 2 + int'(noise[2:0]) % 5;
    end
  end

  // Environment
  cfg_model model;
  cfg_apb_driver driver;
  cfg_scoreboard scoreboard;
  int test_errors;
  int cycle;

  function automatic void check(bit ok, string what);
    if (!ok) begin
      test_errors++;
      $display("%0t CHECK FAILED: %s", $time, what);
    end
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED");
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  // Data half of every stored register codeword
  logic [NUM_REGS-1:0][31:0] stored_shadow;
  logic [NUM_REGS-1:0][31:0] stored_active;

  for (genvar i = 0; i < NUM_REGS; i++) begin : g_stored
    assign stored_shadow[i] = dut.u_regs.g_word[i].shadow_code_q[31:0];
    assign stored_active[i] = dut.u_regs.g_word[i].active_code_q[31:0];
  end

  // Upsets by force and release. A released variable keeps the forced value
  // until its next write, which is what a struck flop does.
  event upset_event;
  int upset_store;
  int upset_index;
  logic [63:0] upset_mask;

  for (genvar i = 0; i < CFG_REGS; i++) begin : g_upset_reg
    logic [REG_CODE_W-1:0] struck;
    always @(upset_event) begin
      if (upset_store == 0 && upset_index == i) begin
        struck = dut.u_regs.g_word[i].shadow_code_q ^ upset_mask[REG_CODE_W-1:0];
        force dut.u_regs.g_word[i].shadow_code_q = struck;
        #1 release dut.u_regs.g_word[i].shadow_code_q;
      end
      if (upset_store == 1 && upset_index == i) begin
        struck = dut.u_regs.g_word[i].active_code_q ^ upset_mask[REG_CODE_W-1:0];
        force dut.u_regs.g_word[i].active_code_q = struck;
        #1 release dut.u_regs.g_word[i].active_code_q;
      end
    end
  end

  for (genvar i = 0; i < COEF_BANKS * COEF_WORDS; i++) begin : g_upset_coef
    logic [COEF_CODE_W-1:0] struck;
    always @(upset_event) begin
      if (upset_store == 2 && upset_index == i) begin
        struck = dut.u_coef.g_word[i].coef_code_q ^ upset_mask[COEF_CODE_W-1:0];
        force dut.u_coef.g_word[i].coef_code_q = struck;
        #1 release dut.u_coef.g_word[i].coef_code_q;
      end
    end
  end

  // Strike one or two bits of a stored word just after a rising edge, so the
  // scoreboard's next sample and the design's next edge both see it. Store 0
  // is the shadow, 1 the active view, 2 the coefficient banks.
  task automatic strike(int store, int index, int bits, int bit_pos = -1);
    int width;
    int first;
    int second;
    width = (store == 2) ? COEF_CODE_W : REG_CODE_W;
    first = (bit_pos >= 0) ? bit_pos : $urandom_range(width - 1);
    second = (first + 1 + $urandom_range(width - 2)) % width;
    upset_mask = 64'd1 << first;
    if (bits == 2) upset_mask |= 64'd1 << second;
    @(posedge clk);
    #2;
    upset_store = store;
    upset_index = index;
    ->upset_event;
    #2;
    case (store)
      0:
      model.shadow_upset[index] = upset_e'((bits == 2) ? UPSET_DOUBLE : (model.shadow_upset[index] == UPSET_NONE ? UPSET_SINGLE : UPSET_DOUBLE));
      1:
      model.active_upset[index] = upset_e'((bits == 2) ? UPSET_DOUBLE : (model.active_upset[index] == UPSET_NONE ? UPSET_SINGLE : UPSET_DOUBLE));
      default:
      model.coef_upset[index] = upset_e'((bits == 2) ? UPSET_DOUBLE : (model.coef_upset[index] == UPSET_NONE ? UPSET_SINGLE : UPSET_DOUBLE));
    endcase
  endtask

  // Strike one copy of a voted register just after a rising edge. Unit 0 is
  // the APB state, unit 1 the commit state.
  logic [2:0] apb_copy;
  logic [2:0] voted_mask;

  task automatic strike_voted(int unit, int copy, int bit_pos);
    @(posedge clk);
    #2;
    voted_mask = 3'(1 << bit_pos);
    case (unit * 3 + copy)
      0: begin
        apb_copy = dut.u_apb.u_fsm.copy0_q ^ 3'(voted_mask);
        force dut.u_apb.u_fsm.copy0_q = 3'(apb_copy);
        #1 release dut.u_apb.u_fsm.copy0_q;
      end
      1: begin
        apb_copy = dut.u_apb.u_fsm.copy1_q ^ 3'(voted_mask);
        force dut.u_apb.u_fsm.copy1_q = 3'(apb_copy);
        #1 release dut.u_apb.u_fsm.copy1_q;
      end
      2: begin
        apb_copy = dut.u_apb.u_fsm.copy2_q ^ 3'(voted_mask);
        force dut.u_apb.u_fsm.copy2_q = 3'(apb_copy);
        #1 release dut.u_apb.u_fsm.copy2_q;
      end
      3: begin
        apb_copy = dut.u_commit.u_fsm.copy0_q ^ 2'(voted_mask);
        force dut.u_commit.u_fsm.copy0_q = 2'(apb_copy);
        #1 release dut.u_commit.u_fsm.copy0_q;
      end
      4: begin
        apb_copy = dut.u_commit.u_fsm.copy1_q ^ 2'(voted_mask);
        force dut.u_commit.u_fsm.copy1_q = 2'(apb_copy);
        #1 release dut.u_commit.u_fsm.copy1_q;
      end
      5: begin
        apb_copy = dut.u_commit.u_fsm.copy2_q ^ 2'(voted_mask);
        force dut.u_commit.u_fsm.copy2_q = 2'(apb_copy);
        #1 release dut.u_commit.u_fsm.copy2_q;
      end
      default: ;
    endcase
    #1;
  endtask

  // Loop and scrub stand-ins
  typedef enum int {
    IDLE_HIGH,
    IDLE_SAMPLES,
    IDLE_RANDOM,
    IDLE_HELD
  } idle_mode_e;

  idle_mode_e idle_mode;
  bit scrub_walk_en;
  bit coef_read_en;
  int idle_phase;

  always @(posedge clk) begin
    #1;
    idle_phase = (idle_phase + 1) % 16;
    case (idle_mode)
      IDLE_HIGH: bus.vloop_cfg_idle = 1'b1;
      IDLE_SAMPLES: bus.vloop_cfg_idle = idle_phase >= 7;
      IDLE_RANDOM: bus.vloop_cfg_idle = ($urandom_range(2) == 0);
      default: ;
    endcase
    if (coef_read_en) begin
      bus.vloop_cfg_coef_rd   = ($urandom_range(2) == 0);
      bus.vloop_cfg_coef_addr = 3'($urandom);
    end
  end

  // Scrub walk with retries, one request at most every other cycle
  initial begin
    bit [6:0] walk_addr;
    walk_addr = '0;
    forever begin
      @(posedge clk);
      #1;
      if (scrub_walk_en && bus.rst_n && $urandom_range(1) == 0) begin
        bus.scrub_cfg_req  = 1'b1;
        bus.scrub_cfg_addr = walk_addr;
        @(posedge clk);
        #1;
        bus.scrub_cfg_req = 1'b0;
        @(negedge clk);
        if (!bus.cfg_scrub_rsp.dropped) walk_addr = walk_addr + 1;
      end
    end
  end

  // Status inputs
  task automatic randomize_status(bit keep_seq = 0);
    seq_state_e state;
    state = bus.seq_all_status.state;
    bus.vloop_cfg_status = vloop_status_t'({$urandom, $urandom});
    bus.trans_cfg_status = trans_status_t'($urandom);
    bus.seq_all_status = seq_status_t'({$urandom, $urandom});
    if (keep_seq) bus.seq_all_status.state = state;
    bus.pm_cfg_status = pm_status_t'($urandom);
    bus.prot_cfg_status = prot_status_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                                            $urandom});
    bus.scrub_cfg_status = scrub_status_t'({$urandom, $urandom, $urandom, $urandom});
    bus.bal_all_itotal = itot_t'($urandom);
    for (int k = 0; k < MAX_CH; k++) begin
      bus.bal_all_iavg[k] = isense_t'($urandom);
      bus.bal_all_temp[k] = temp_t'($urandom);
      bus.pm_all_role[k]  = role_e'($urandom_range(6));
    end
    bus.own_all_drive = 1'($urandom);
    bus.xs_cfg_status = xs_status_t'({$urandom, $urandom, $urandom});
  endtask

  task automatic set_seq_state(seq_state_e state);
    @(posedge clk);
    #1;
    bus.seq_all_status.state = state;
  endtask

  // Reset, released just after a rising edge like the reset synchronizer
  task automatic reset_dut(int cycles = 4);
    #3;
    bus.rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #1;
    bus.rst_n = 1'b1;
  endtask

  // With now set the request goes out in the current cycle, else in the next
  task automatic scrub_step(bit [6:0] addr, output scrub_rsp_t rsp, input bit now = 0);
    if (!now) begin
      @(posedge clk);
      #1;
    end
    bus.scrub_cfg_req  = 1'b1;
    bus.scrub_cfg_addr = addr;
    @(posedge clk);
    #1;
    bus.scrub_cfg_req = 1'b0;
    @(negedge clk);
    rsp = bus.cfg_scrub_rsp;
    @(posedge clk);
    #1;
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
    #1;
  endtask

  task automatic idle_to(idle_mode_e mode, bit level = 1'b1);
    idle_mode = mode;
    if (mode == IDLE_HELD) bus.vloop_cfg_idle = level;
  endtask

  `include "tk_cfg_tests.svh"

  initial begin
    string test_name;
    int seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "reset_values";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    test_errors = 0;
    cycle = 0;

    // A random start state must be visible in the stores before reset, or the
    // simulator was not asked for one
    if ($test$plusargs("random_init")) begin
      logic [4*REG_CODE_W-1:0] start;
      start = {
        dut.u_regs.g_word[0].shadow_code_q,
        dut.u_regs.g_word[1].shadow_code_q,
        dut.u_regs.g_word[2].active_code_q,
        dut.u_regs.g_word[3].active_code_q
      };
      check(!$isunknown(start) && start != '0, "random start state applied");
    end

    model = new(NUM_CH, LOG_DEPTH);
    driver = new(bus);
    scoreboard = new(bus, model, NUM_CH);
    idle_phase = 0;
    idle_mode = IDLE_HIGH;
    scrub_walk_en = 0;
    coef_read_en = 0;

    // Reset falls after time zero so that an edge reaches every flop, also
    // from a random start state
    driver.idle_bus();
    bus.rst_n = 1'b1;
    #1;
    bus.rst_n = 1'b0;
    bus.vloop_cfg_idle = 1'b1;
    bus.vloop_cfg_coef_rd = 1'b0;
    bus.vloop_cfg_coef_addr = '0;
    bus.scrub_cfg_req = 1'b0;
    bus.scrub_cfg_addr = '0;
    randomize_status();
    bus.seq_all_status.state = SEQ_OFF;

    fork
      scoreboard.run();
    join_none

    repeat (3) @(posedge clk);
    #1;
    bus.rst_n = 1'b1;
    wait_cycles(2);

    $display("test %s, seed %0d, NUM_CH %0d", test_name, seed, NUM_CH);
    case (test_name)
      "reset_values": test_reset_values();
      "reset_codes": test_reset_codes();
      "access": test_access();
      "slverr": test_slverr();
      "commit_atomic": test_commit_atomic();
      "commit_busy": test_commit_busy();
      "scrub_race": test_scrub_race();
      "bank_select": test_bank_select();
      "reset_mid": test_reset_mid();
      "upset": test_upset();
      "random": test_random();
      "tmr": test_tmr();
      "read_ports": test_read_ports();
      default: check(0, {"unknown test ", test_name});
    endcase

    scrub_walk_en = 0;
    coef_read_en  = 0;
    wait_cycles(8);
    scoreboard.report();
    if (scoreboard.errors == 0 && test_errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $error("%0d scoreboard mismatches, %0d failed checks", scoreboard.errors, test_errors);
    end
    $finish;
  end

endmodule

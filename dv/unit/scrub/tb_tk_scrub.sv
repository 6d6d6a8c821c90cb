// Unit test of the scrub engine against behavioural configuration and log stores
module tb_tk_scrub;
  import tk_pkg::*;

  parameter int unsigned LOG_DEPTH = LARGE_LOG_DEPTH;
  localparam int unsigned WATCHDOG = 60000;
  localparam int unsigned CFG_WALK_LEN = 2 * CFG_REGS + COEF_BANKS * COEF_WORDS;
  localparam int unsigned WALK_LEN = CFG_WALK_LEN + LOG_DEPTH;
  // Log slot s is word LOG_WORD + s of the behavioural store
  localparam int unsigned LOG_WORD = 128;
  localparam int unsigned PASS_LIMIT = 4096;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  host_cmd_t cfg_all_cmd;
  logic [TMR_UNITS-1:0] all_scrub_tmr_err;
  logic scrub_cfg_req;
  logic [SCRUB_ADDR_W-1:0] scrub_cfg_addr;
  scrub_rsp_t cfg_scrub_rsp;
  logic scrub_prot_req;
  logic [LOG_SLOT_W-1:0] scrub_prot_addr;
  scrub_rsp_t prot_scrub_rsp = '0;
  scrub_rsp_t log_rsp_next = '0;
  scrub_status_t scrub_cfg_status;
  fault_event_t scrub_prot_event;
  logic scrub_gate_en;
  logic [15:0] scrub_xs_crc;
  logic scrub_xs_crc_valid;

  always #5 clk = ~clk;

  tk_scrub #(
      .LOG_DEPTH(LOG_DEPTH)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_all_cmd(cfg_all_cmd),
      .all_scrub_tmr_err(all_scrub_tmr_err),
      .scrub_cfg_req(scrub_cfg_req),
      .scrub_cfg_addr(scrub_cfg_addr),
      .cfg_scrub_rsp(cfg_scrub_rsp),
      .scrub_prot_req(scrub_prot_req),
      .scrub_prot_addr(scrub_prot_addr),
      .prot_scrub_rsp(prot_scrub_rsp),
      .scrub_cfg_status(scrub_cfg_status),
      .scrub_xs_crc(scrub_xs_crc),
      .scrub_xs_crc_valid(scrub_xs_crc_valid),
      .scrub_prot_event(scrub_prot_event),
      .scrub_gate_en(scrub_gate_en)
  );

  int unsigned errors = 0;

  task automatic fail(input string what);
    errors++;
    $error("%s at %0t", what, $time);
  endtask

  // Cycle watchdog
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("TEST FAILED: watchdog");
    $fatal(1, "watchdog");
  end

  // Walk order from the stores' word maps, the log slots last
  int unsigned walk_order[WALK_LEN];

  initial begin
    for (int index = 0; index < CFG_REGS; index++) begin
      walk_order[index] = SCRUB_ADDR_W'(SCRUB_SHADOW_BASE + index);
      walk_order[CFG_REGS+index] = SCRUB_ADDR_W'(SCRUB_ACTIVE_BASE + index);
    end
    for (int index = 0; index < COEF_BANKS * COEF_WORDS; index++) begin
      walk_order[2*CFG_REGS+index] = SCRUB_ADDR_W'(SCRUB_COEF_BASE + index);
    end
    for (int index = 0; index < LOG_DEPTH; index++) begin
      walk_order[CFG_WALK_LEN+index] = LOG_WORD + index;
    end
  end

  // Reference CRC-16-CCITT, bit serial over bytes, most significant first
  function automatic logic [15:0] crc_bytes(input logic [15:0] crc_in, input logic [7:0] data);
    logic [15:0] crc;
    crc = crc_in;
    for (int bit_idx = 7; bit_idx >= 0; bit_idx--) begin
      if (crc[15] ^ data[bit_idx]) begin
        crc = (crc << 1) ^ 16'h1021;
      end else begin
        crc = crc << 1;
      end
    end
    return crc;
  endfunction

  // Behavioural store: each word keeps its true value and an injected fault of
  // none, one or two flipped bits
  logic [31:0] store_true[256];
  int unsigned store_fault[256];
  logic [31:0] store_mask[256];
  int unsigned drop_percent = 0;
  int unsigned store_corrected = 0;
  int unsigned store_uncorrectable = 0;
  int unsigned store_drops = 0;
  int unsigned last_req_cycle = 0;
  int unsigned cycle = 0;
  int unsigned last_dropped;
  logic retry_due = 1'b0;
  logic event_due = 1'b0;
  logic event_next = 1'b0;
  logic event_later = 1'b0;
  logic [15:0] event_value;
  logic [15:0] event_next_value;
  logic [15:0] event_later_value;
  int unsigned req_word;
  scrub_rsp_t answer;

  function automatic logic [15:0] active_crc();
    logic [15:0] crc;
    crc = 16'hffff;
    for (int index = 0; index < CFG_REGS; index++) begin
      for (int byte_idx = 3; byte_idx >= 0; byte_idx--) begin
        crc = crc_bytes(crc, store_true[SCRUB_ACTIVE_BASE+index][8*byte_idx+:8]);
      end
    end
    return crc;
  endfunction

  // Walk tracking
  int unsigned walk_index = 0;
  int unsigned passes = 0;
  int unsigned pass_start = 0;
  int unsigned longest_pass = 0;
  int unsigned gate_cycles = 0;
  int unsigned counted_cycles = 0;

  always @(posedge clk) begin
    cycle++;
    cfg_scrub_rsp <= '0;
    prot_scrub_rsp <= log_rsp_next;
    log_rsp_next <= '0;

    if (rst_n) begin
      counted_cycles++;
      if (scrub_gate_en) gate_cycles++;
    end

    // Event check, in the cycle after the engine reads an uncorrectable answer
    if (event_due) begin
      if (!scrub_prot_event.valid || scrub_prot_event.code != FLT_STORE_DED ||
          scrub_prot_event.value != event_value ||
          scrub_prot_event.channel != FAULT_CH_NONE) begin
        fail($sformatf("event %p, expected value %h", scrub_prot_event, event_value));
      end
    end else if (rst_n && scrub_prot_event.valid) begin
      fail("event without an uncorrectable word");
    end
    event_due = event_next;
    event_value = event_next_value;
    event_next = event_later;
    event_next_value = event_later_value;
    event_later = 1'b0;

    if (rst_n && scrub_cfg_req && scrub_prot_req) fail("requests to both stores");
    if (rst_n && (scrub_cfg_req || scrub_prot_req)) begin
      req_word = scrub_prot_req ? LOG_WORD + scrub_prot_addr : scrub_cfg_addr;
      if (last_req_cycle != 0 && cycle - last_req_cycle != 8) begin
        fail($sformatf("request %0d cycles after the last one", cycle - last_req_cycle));
      end
      last_req_cycle = cycle;

      if (retry_due && req_word != last_dropped) begin
        fail($sformatf("dropped step at %h not retried, got %h", last_dropped, req_word));
      end
      if (req_word != walk_order[walk_index]) begin
        fail($sformatf("walk at %h, expected %h", req_word, walk_order[walk_index]));
      end
      if (walk_index == 0 && !retry_due) begin
        pass_start = cycle;
      end

      // The log answers one cycle later than the configuration store, and its
      // answer carries no data word
      answer = '0;
      if ($urandom_range(0, 99) < drop_percent) begin
        answer.dropped = 1'b1;
        store_drops++;
        retry_due = 1'b1;
        last_dropped = req_word;
      end else begin
        retry_due = 1'b0;
        answer.done = 1'b1;
        case (store_fault[req_word])
          0: answer.data = store_true[req_word];
          1: begin
            answer.data = store_true[req_word];
            answer.corrected = 1'b1;
            store_fault[req_word] = 0;
            store_corrected++;
          end
          default: begin
            answer.data = store_true[req_word] ^ store_mask[req_word];
            answer.uncorrectable = 1'b1;
            store_uncorrectable++;
            if (scrub_prot_req) begin
              event_later = 1'b1;
              event_later_value = {STORE_LOG, 7'd0, 7'(scrub_prot_addr)};
            end else begin
              event_next = 1'b1;
              event_next_value = {
                (scrub_cfg_addr >= SCRUB_COEF_BASE) ? STORE_COEF : STORE_CFG, 7'd0, scrub_cfg_addr
              };
            end
          end
        endcase
        walk_index = (walk_index + 1) % WALK_LEN;
        if (walk_index == 0) begin
          passes++;
          if (cycle - pass_start + 2 > longest_pass) longest_pass = cycle - pass_start + 2;
        end
      end
      if (scrub_prot_req) begin
        answer.data = '0;
        log_rsp_next <= answer;
      end else begin
        cfg_scrub_rsp <= answer;
      end
    end else if (rst_n) begin
      // Make a stray read of the response visible
      cfg_scrub_rsp.data <= $urandom;
    end
  end

  // TMR pulse reference
  logic [3:0] tmr_expect[TMR_UNITS];
  logic [TMR_UNITS-1:0] tmr_prev = '0;

  always @(posedge clk) begin
    if (!rst_n || cfg_all_cmd.clear_counters) begin
      for (int unit = 0; unit < TMR_UNITS; unit++) tmr_expect[unit] = '0;
    end else begin
      for (int unit = 0; unit < TMR_UNITS; unit++) begin
        if (all_scrub_tmr_err[unit] && !tmr_prev[unit] && tmr_expect[unit] != 4'hf) begin
          tmr_expect[unit]++;
        end
      end
    end
    tmr_prev = rst_n ? all_scrub_tmr_err : '0;
  end

  task automatic check_tmr();
    for (int unit = 0; unit < TMR_UNITS; unit++) begin
      if (scrub_cfg_status.tmr_counts[4*unit+:4] != tmr_expect[unit]) begin
        fail($sformatf(
             "TMR nibble %0d is %0d, expected %0d",
             unit,
             scrub_cfg_status.tmr_counts[4*unit+:4],
             tmr_expect[unit]
             ));
      end
    end
  endtask

  task automatic wait_passes(input int unsigned count);
    int unsigned target;
    target = passes + count;
    while (passes < target) @(posedge clk);
    repeat (2) @(posedge clk);
  endtask

  task automatic inject(input int unsigned addr, input int unsigned flips);
    int unsigned first;
    int unsigned second;
    first = $urandom_range(0, 31);
    second = (first + $urandom_range(1, 31)) % 32;
    store_fault[addr] = flips;
    store_mask[addr] = (32'd1 << first) | (32'd1 << second);
  endtask

  task automatic pulse_clear();
    @(negedge clk);
    cfg_all_cmd.clear_counters = 1'b1;
    @(negedge clk);
    cfg_all_cmd.clear_counters = 1'b0;
    @(negedge clk);
  endtask

  logic [SCRUB_ADDR_W-1:0] walk_upset;
  logic [2:0] slot_upset;

  // Random TMR pulses while enabled
  logic tmr_traffic = 1'b0;

  always @(negedge clk) begin
    if (tmr_traffic) begin
      all_scrub_tmr_err <= TMR_UNITS'($urandom) & TMR_UNITS'($urandom) & TMR_UNITS'($urandom);
    end else begin
      all_scrub_tmr_err <= '0;
    end
  end

  initial begin
    int unsigned seed;
    int unsigned injected_at[256];
    logic [15:0] expect_crc;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    cfg_all_cmd = '0;
    for (int addr = 0; addr < 256; addr++) begin
      store_true[addr]  = $urandom;
      store_fault[addr] = 0;
      store_mask[addr]  = '0;
    end

    // Reference CRC against the catalogue check value of "123456789"
    expect_crc = 16'hffff;
    for (int index = 0; index < 9; index++) expect_crc = crc_bytes(expect_crc, 8'h31 + 8'(index));
    if (expect_crc != 16'h29b1) fail($sformatf("reference CRC check value %h", expect_crc));

    repeat (4) @(posedge clk);
    if (scrub_cfg_req || scrub_prot_req || scrub_gate_en || scrub_cfg_status != '0 ||
        scrub_prot_event != '0 || scrub_xs_crc_valid) begin
      fail("outputs not idle in reset");
    end
    @(negedge clk);
    rst_n = 1'b1;

    // Clean walk. The CRC is valid from the end of the first pass on.
    wait_passes(1);
    if (!scrub_xs_crc_valid) fail("CRC not valid after the first pass");
    wait_passes(1);
    if (scrub_cfg_status.pass_count != 2) fail("pass count after two passes");
    if (scrub_cfg_status.cfg_crc != active_crc()) begin
      fail($sformatf("CRC %h, expected %h", scrub_cfg_status.cfg_crc, active_crc()));
    end
    if (scrub_xs_crc != active_crc()) begin
      fail($sformatf("mirror CRC %h, expected %h", scrub_xs_crc, active_crc()));
    end
    if (scrub_cfg_status.corrected != 0 || scrub_cfg_status.uncorrectable != 0) begin
      fail("counts on a clean store");
    end

    // Single and double errors with dropped steps and TMR pulses
    drop_percent = 30;
    tmr_traffic  = 1'b1;
    for (int count = 0; count < 12; count++) begin
      int unsigned addr;
      addr = walk_order[$urandom_range(0, WALK_LEN-1)];
      inject(addr, 1);
      injected_at[addr] = cycle;
    end
    inject(SCRUB_SHADOW_BASE + 5, 2);
    inject(SCRUB_COEF_BASE + 9, 2);
    inject(LOG_WORD + LOG_DEPTH - 3, 2);

    for (int wait_cycle = 0; wait_cycle < PASS_LIMIT; wait_cycle++) @(posedge clk);
    for (int addr = 0; addr < 256; addr++) begin
      if (store_fault[addr] == 1)
        fail($sformatf("single error at %h not repaired in a pass", addr));
    end
    wait_passes(2);
    tmr_traffic = 1'b0;
    repeat (3) @(posedge clk);
    check_tmr();

    if (store_drops < 20) fail("too few dropped steps to test retries");
    if (longest_pass > PASS_LIMIT) fail($sformatf("pass took %0d cycles", longest_pass));
    if (scrub_cfg_status.corrected != store_corrected) begin
      fail($sformatf(
           "corrected %0d, store corrected %0d", scrub_cfg_status.corrected, store_corrected));
    end
    if (scrub_cfg_status.uncorrectable != store_uncorrectable || store_uncorrectable < 4) begin
      fail($sformatf(
           "uncorrectable %0d, store flagged %0d",
           scrub_cfg_status.uncorrectable,
           store_uncorrectable
           ));
    end
    if (scrub_cfg_status.cfg_crc != active_crc()) fail("CRC after repairs");
    if (scrub_xs_crc != active_crc()) fail("mirror CRC after repairs");

    // Light-load share of the gated clock
    if (gate_cycles * 100 > counted_cycles * 15) begin
      fail($sformatf("gate enabled in %0d of %0d cycles", gate_cycles, counted_cycles));
    end

    // Clear
    pulse_clear();
    @(posedge clk);
    #1;
    if (scrub_cfg_status.corrected != 0 || scrub_cfg_status.uncorrectable != 0 ||
        scrub_cfg_status.pass_count != 0 || scrub_cfg_status.tmr_counts != '0) begin
      fail("counters not cleared");
    end
    check_tmr();

    // Upsets in one copy of the walker and of the slot timer, spaced wider than
    // two gated clock periods so that each one is a single upset
    drop_percent = 10;
    for (int count = 0; count < 20; count++) begin
      repeat ($urandom_range(20, 60)) @(negedge clk);
      walk_upset = u_dut.u_walk.copy1_q ^ 7'h11;
      force u_dut.u_walk.copy1_q = walk_upset;
      #1 release u_dut.u_walk.copy1_q;
      repeat ($urandom_range(20, 60)) @(negedge clk);
      slot_upset = u_dut.u_slot.copy2_q ^ 3'h5;
      force u_dut.u_slot.copy2_q = slot_upset;
      #1 release u_dut.u_slot.copy2_q;
    end
    wait_passes(1);

    // Reset in the middle of a pass, then a clean restart at the first word
    repeat ($urandom_range(100, 300)) @(negedge clk);
    rst_n = 1'b0;
    #1;
    if (scrub_cfg_req || scrub_prot_req || scrub_gate_en || scrub_cfg_status != '0) begin
      fail("outputs after reset");
    end
    repeat (3) @(negedge clk);
    walk_index = 0;
    retry_due = 1'b0;
    log_rsp_next <= '0;
    last_req_cycle = 0;
    rst_n = 1'b1;
    wait_passes(1);
    if (scrub_cfg_status.pass_count != 1) fail("pass count after the restart");

    $display(
        "tk_scrub: %0d passes, longest %0d cycles, %0d drops, %0d corrected, %0d flagged, gate %0d/%0d, %0d errors",
        passes, longest_pass, store_drops, store_corrected, store_uncorrectable, gate_cycles,
        counted_cycles, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
    $finish;
  end

endmodule

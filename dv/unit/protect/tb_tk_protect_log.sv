// Fault log storage testbench, against a cycle model written from the specification
`timescale 1ns / 1ps

module tb_tk_protect_log;
  import tk_pkg::*;

  parameter int unsigned LOG_DEPTH = LARGE_LOG_DEPTH;
  localparam int unsigned WATCHDOG_CYCLES = 400_000;

  logic clk = 1'b0;
  logic rst_n;

  always #6.25 clk = ~clk;

  logic wr_valid;
  log_entry_t wr_entry;
  log_rd_req_t rd_req;
  log_rd_rsp_t rd_rsp;
  logic scrub_req;
  logic [LOG_SLOT_W-1:0] scrub_addr;
  scrub_rsp_t scrub_rsp;
  log_status_t status;
  logic overflow;
  fault_event_t ded_event;
  logic tmr_err;
  logic drain_hold;

  tk_protect_log #(
      .LOG_DEPTH(LOG_DEPTH)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .log_wr_valid(wr_valid),
      .log_wr_entry(wr_entry),
      .cfg_prot_log_rd(rd_req),
      .prot_cfg_log_rsp(rd_rsp),
      .scrub_prot_req(scrub_req),
      .scrub_prot_addr(scrub_addr),
      .prot_scrub_rsp(scrub_rsp),
      .log_status(status),
      .log_overflow(overflow),
      .log_drain_hold(drain_hold),
      .log_event(ded_event),
      .log_tmr_err(tmr_err)
  );

  int errors;
  longint cycle;

  function automatic void fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endfunction

  // Model state: stored entries, flipped bits per slot and the pointers
  log_entry_t mem[LOG_DEPTH];
  logic [LOG_CODE_W-1:0] flip_mask[LOG_DEPTH];
  int wr_ptr;
  int count;
  int overflow_count;

  // Model pipeline registers
  bit m_host_busy;
  bit m_host_empty;
  bit m_host_word;
  int m_host_slot;
  int m_host_flips;
  int m_scrub_flips;
  bit m_scrub_empty;
  bit m_clear_done;
  int m_clear_ptr;
  bit m_rsp_ready;
  reg_word_t m_rsp_data;
  reg_word_t m_rsp_mask;
  bit m_scrub_busy;
  bit m_scrub_skip;
  bit m_scrub_drop;
  int m_scrub_slot;
  scrub_rsp_t m_scrub_rsp;
  fault_event_t m_event;

  // Statistics for the directed checks
  int host_reads;
  int scrub_done_count;
  int scrub_drop_count;
  int overflow_pulses;

  function automatic int flips(int slot);
    return $countones(flip_mask[slot]);
  endfunction

  function automatic bit occupied(int slot);
    int age;
    if (slot >= LOG_DEPTH) return 1'b0;
    age = (wr_ptr - 1 - slot + 2 * LOG_DEPTH) % LOG_DEPTH;
    return age < count;
  endfunction

  function automatic reg_word_t host_word(log_entry_t entry, bit word, bit ded);
    reg_word_t value;
    if (!word) return entry.timestamp;
    value = '0;
    value[31] = ded;
    value[24:20] = entry.code;
    value[19:16] = entry.channel;
    value[15:0] = entry.value;
    return value;
  endfunction

  function automatic void model_reset();
    wr_ptr = 0;
    count = 0;
    overflow_count = 0;
    m_host_busy = 0;
    m_host_empty = 0;
    m_host_word = 0;
    m_host_slot = 0;
    m_rsp_ready = 0;
    m_rsp_data = '0;
    m_rsp_mask = '1;
    m_scrub_busy = 0;
    m_scrub_skip = 0;
    m_scrub_drop = 0;
    m_scrub_slot = 0;
    m_scrub_empty = 0;
    m_clear_done = 0;
    m_clear_ptr = 0;
    m_scrub_rsp = '0;
    m_event = '0;
    for (int slot = 0; slot < LOG_DEPTH; slot++) flip_mask[slot] = '0;
  endfunction

  // One rising edge of the model, from this cycle's inputs
  function automatic void model_step();
    bit full;
    bit host_issue;
    bit port_taken;
    bit scrub_wants;
    bit scrub_issue;
    bit scrub_done;
    bit host_ded;
    bit scrub_ded;
    bit clear_write;
    int ded_slot;

    full = count == LOG_DEPTH;
    host_issue = rd_req.valid && !m_host_busy && !m_rsp_ready && !wr_valid;
    port_taken = wr_valid || host_issue;
    // An empty slot is scrubbed once the clearing walk has passed it
    scrub_wants = scrub_req && int'(scrub_addr) < LOG_DEPTH && (occupied(int'(scrub_addr)) ||
        m_clear_done || int'(scrub_addr) < m_clear_ptr);
    // A step in its write-back cycle keeps the port from a new one
    scrub_issue = scrub_wants && !port_taken && !m_scrub_busy;
    scrub_done = m_scrub_busy && !port_taken;
    clear_write = !m_clear_done && !port_taken && !scrub_issue && !m_scrub_busy;

    // Answers of the reads issued last cycle
    m_rsp_ready = m_host_busy;
    m_rsp_data = '0;
    m_rsp_mask = '1;
    host_ded = 0;
    if (m_host_busy && !m_host_empty) begin
      host_ded = m_host_flips >= 2;
      m_rsp_data = host_word(mem[m_host_slot], m_host_word, host_ded);
      // A double error passes the data on as read, so only the flag is known
      if (host_ded) m_rsp_mask = m_host_word ? 32'h8000_0000 : 32'h0;
    end
    if (m_host_busy) host_reads++;

    // A word struck after its read is overwritten by the write-back
    // An empty slot with a double error is replaced by the empty word
    scrub_ded = scrub_done && !m_scrub_empty && m_scrub_flips >= 2;
    m_scrub_rsp = '0;
    m_scrub_rsp.done = m_scrub_skip || scrub_done;
    m_scrub_rsp.dropped = m_scrub_drop || (m_scrub_busy && port_taken);
    m_scrub_rsp.corrected = scrub_done && (m_scrub_empty ? m_scrub_flips >= 1 : m_scrub_flips == 1);
    m_scrub_rsp.uncorrectable = scrub_ded;
    if (m_scrub_rsp.done) scrub_done_count++;
    if (m_scrub_rsp.dropped) scrub_drop_count++;
    if (scrub_done && !scrub_ded) flip_mask[m_scrub_slot] = '0;
    if (scrub_done && m_scrub_empty && m_scrub_flips >= 2) mem[m_scrub_slot] = '0;

    // Clearing walk after reset
    if (clear_write) begin
      if (!occupied(m_clear_ptr)) begin
        mem[m_clear_ptr] = '0;
        flip_mask[m_clear_ptr] = '0;
      end
      if (m_clear_ptr == LOG_DEPTH - 1) m_clear_done = 1;
      else m_clear_ptr++;
    end

    m_event = '0;
    if (host_ded || scrub_ded) begin
      ded_slot = m_host_busy ? m_host_slot : m_scrub_slot;
      m_event.valid = 1'b1;
      m_event.code = FLT_STORE_DED;
      m_event.channel = FAULT_CH_NONE;
      m_event.value = {STORE_LOG, 8'd0, 6'(ded_slot)};
    end

    // New reads
    if (host_issue) begin
      m_host_slot = int'(rd_req.slot);
      m_host_word = rd_req.word;
      m_host_empty = !occupied(int'(rd_req.slot));
      m_host_flips = (int'(rd_req.slot) < LOG_DEPTH) ? flips(int'(rd_req.slot)) : 0;
    end
    m_host_busy = host_issue;
    if (scrub_issue) begin
      m_scrub_slot  = int'(scrub_addr);
      m_scrub_flips = flips(int'(scrub_addr));
      m_scrub_empty = !occupied(int'(scrub_addr));
    end
    m_scrub_skip = scrub_req && !scrub_wants;
    m_scrub_drop = scrub_wants && (port_taken || m_scrub_busy);
    m_scrub_busy = scrub_issue;

    // Log write
    if (wr_valid) begin
      mem[wr_ptr] = wr_entry;
      flip_mask[wr_ptr] = '0;
      wr_ptr = (wr_ptr + 1) % LOG_DEPTH;
      if (full) begin
        if (overflow_count < 65535) overflow_count++;
      end else begin
        count++;
      end
    end
  endfunction

  // Compare the registered outputs with the model after each rising edge
  function automatic void compare();
    if (rd_rsp.ready !== m_rsp_ready) fail($sformatf("read ready %b, model %b", rd_rsp.ready, m_rsp_ready));
    if (((rd_rsp.data ^ m_rsp_data) & m_rsp_mask) != 0 || $isunknown(rd_rsp.data & m_rsp_mask)) begin
      fail($sformatf("read data %h, model %h (mask %h)", rd_rsp.data, m_rsp_data, m_rsp_mask));
    end
    if (scrub_rsp !== m_scrub_rsp) fail($sformatf("scrub answer %p, model %p", scrub_rsp, m_scrub_rsp));
    if (ded_event !== m_event) fail($sformatf("event %p, model %p", ded_event, m_event));
    if (int'(status.wr_ptr) != wr_ptr || int'(status.count) != count ||
        int'(status.overflow) != overflow_count) begin
      fail($sformatf("status ptr %0d count %0d overflow %0d, model %0d %0d %0d", status.wr_ptr,
                     status.count, status.overflow, wr_ptr, count, overflow_count));
    end
    if (tmr_err !== 1'b0) fail("voted pointer disagreement");
  endfunction

  // Clocking: inputs change just after the falling edge, the model steps and
  // the overflow pulse is checked before the rising edge, outputs are compared after it
  bit model_on;

  always @(posedge clk) begin
    if (rst_n && model_on) begin
      if (overflow !== (wr_valid && count == LOG_DEPTH)) fail("overflow pulse");
      if (overflow) overflow_pulses++;
      model_step();
      #1 compare();
    end
  end

  always @(negedge clk) begin
    if (rst_n) begin
      cycle++;
      if (cycle > WATCHDOG_CYCLES) begin
        $display("TEST FAILED");
        $fatal(1, "watchdog: %0d cycles", cycle);
      end
    end
  end

  // Stimulus
  int seq_number;

  function automatic log_entry_t next_entry();
    log_entry_t entry;
    seq_number++;
    entry.timestamp = 32'(seq_number) * 32'd7 + 32'($urandom_range(3));
    entry.code = fault_code_e'(1 + (seq_number % (FAULT_CODES - 1)));
    entry.channel = 4'($urandom);
    entry.value = 16'($urandom);
    return entry;
  endfunction

  task automatic idle_inputs();
    wr_valid = 1'b0;
    wr_entry = '0;
    rd_req = '0;
    scrub_req = 1'b0;
    scrub_addr = '0;
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    model_on = 0;
    idle_inputs();
    repeat (3) @(negedge clk);
    model_reset();
    rst_n = 1'b1;
    model_on = 1;
  endtask

  task automatic write_entry();
    wr_valid = 1'b1;
    wr_entry = next_entry();
    @(negedge clk);
    wr_valid = 1'b0;
  endtask

  // Host read the way the configuration unit asks: the request stays up
  // until the answer arrives
  task automatic host_read(int slot, bit word, output reg_word_t data, output int waits);
    rd_req = '{valid: 1'b1, slot: 6'(slot), word: word};
    waits = 0;
    forever begin
      @(negedge clk);
      if (rd_rsp.ready) break;
      waits++;
      if (waits > 1000) begin
        fail("host read never answered");
        break;
      end
    end
    data = rd_rsp.data;
    rd_req = '0;
  endtask

  // Flip bits of a stored word, like a struck RAM cell
  task automatic strike(int slot, int bits);
    logic [LOG_CODE_W-1:0] mask;
    int position;
    mask = '0;
    for (int b = 0; b < bits; b++) begin
      do position = $urandom_range(LOG_CODE_W - 1); while (mask[position] || flip_mask[slot][position]);
      mask[position] = 1'b1;
    end
    force_word(slot, g_store.stored_word(slot) ^ mask);
    flip_mask[slot] ^= mask;
  endtask

  logic [LOG_CODE_W-1:0] struck_word;
  int struck_slot;
  event strike_event;

  // Stored words, in the SRAM macros of the wrapper (see tk_ram_1p) when the
  // log holds 4,096 bits or more and in its flop array otherwise
  localparam int unsigned BANK_W = 64;

  if (LOG_CODE_W * LOG_DEPTH >= 4096) begin : g_store
    localparam int unsigned BANKS = (LOG_CODE_W + BANK_W - 1) / BANK_W;

    logic [BANKS*BANK_W-1:0] stored[LOG_DEPTH];

    function automatic logic [LOG_CODE_W-1:0] stored_word(int slot);
      return LOG_CODE_W'(stored[slot]);
    endfunction

    for (genvar slot = 0; slot < LOG_DEPTH; slot++) begin : g_strike
      logic [BANKS*BANK_W-1:0] struck;

      for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
        assign stored[slot][bank*BANK_W+:BANK_W] = dut.u_ram.g_macro.g_bank[bank].u_sram.memory[slot];

        always @(strike_event) begin
          if (struck_slot == slot) begin
            struck = stored[slot];
            struck[LOG_CODE_W-1:0] = struck_word;
            force dut.u_ram.g_macro.g_bank[bank].u_sram.memory[slot] = struck[bank*BANK_W+:BANK_W];
            #1 release dut.u_ram.g_macro.g_bank[bank].u_sram.memory[slot];
          end
        end
      end
    end

  end else begin : g_store
    function automatic logic [LOG_CODE_W-1:0] stored_word(int slot);
      return dut.u_ram.g_flop.mem[slot];
    endfunction

    for (genvar slot = 0; slot < LOG_DEPTH; slot++) begin : g_strike
      always @(strike_event) begin
        if (struck_slot == slot) begin
          force dut.u_ram.g_flop.mem[slot] = struck_word;
          #1 release dut.u_ram.g_flop.mem[slot];
        end
      end
    end
  end

  task automatic force_word(int slot, logic [LOG_CODE_W-1:0] value);
    struck_slot = slot;
    struck_word = value;
    ->strike_event;
    #2;
  endtask

  task automatic scrub_step(int slot);
    scrub_req = 1'b1;
    scrub_addr = 6'(slot);
    @(negedge clk);
    scrub_req = 1'b0;
  endtask

  // Scenarios
  task automatic test_wrap();
    reg_word_t data;
    int waits;
    int total;
    total = 2 * LOG_DEPTH + 5;
    for (int n = 0; n < total; n++) begin
      write_entry();
      if ($urandom_range(3) == 0) @(negedge clk);
    end
    @(negedge clk);
    if (int'(status.count) != LOG_DEPTH) fail("count not at the depth after a wrap");
    if (int'(status.overflow) != total - LOG_DEPTH) begin
      fail($sformatf("overflow count %0d, expected %0d", status.overflow, total - LOG_DEPTH));
    end
    if (overflow_pulses != total - LOG_DEPTH) fail("overflow pulses");
    if (int'(status.wr_ptr) != total % LOG_DEPTH) fail("write pointer after a wrap");

    // Oldest first: the oldest entry sits at the write pointer once full
    for (int age = 0; age < LOG_DEPTH; age++) begin
      int slot;
      int number;
      slot = (int'(status.wr_ptr) + age) % LOG_DEPTH;
      number = total - LOG_DEPTH + age + 1;
      host_read(slot, 1'b1, data, waits);
      if (int'(data[24:20]) != 1 + (number % (FAULT_CODES - 1))) begin
        fail($sformatf("slot %0d holds code %0d, expected entry %0d", slot, data[24:20], number));
      end
      host_read(slot, 1'b0, data, waits);
      if (data < 32'(number) * 7 || data > 32'(number) * 7 + 3) begin
        fail($sformatf("slot %0d timestamp %0d, expected entry %0d", slot, data, number));
      end
    end
  endtask

  task automatic test_read_wait();
    reg_word_t data;
    int waits;
    int burst;
    for (int n = 0; n < 4; n++) write_entry();

    // A read asked in the first cycle of a write burst waits for the burst
    burst = 12;
    fork
      begin
        for (int n = 0; n < burst; n++) begin
          wr_valid = 1'b1;
          wr_entry = next_entry();
          @(negedge clk);
        end
        wr_valid = 1'b0;
      end
      host_read(1, 1'b1, data, waits);
    join
    // Burst cycles, then the RAM read and the registered answer
    if (waits != burst + 1) fail($sformatf("read waited %0d cycles behind %0d writes", waits, burst));

    // A free port answers in two cycles
    @(negedge clk);
    host_read(2, 1'b0, data, waits);
    if (waits != 1) fail($sformatf("read on a free port waited %0d cycles", waits));

    // An empty slot reads zero
    if (LOG_DEPTH > 16 + 1) begin
      host_read(LOG_DEPTH - 1, 1'b1, data, waits);
      if (data != 0) fail("empty slot not zero");
    end
  endtask

  task automatic test_scrub_write();
    reg_word_t data;
    int waits;
    int drops;
    for (int n = 0; n < 6; n++) write_entry();

    // A write in the request cycle drops the step
    drops = scrub_drop_count;
    wr_valid = 1'b1;
    wr_entry = next_entry();
    scrub_req = 1'b1;
    scrub_addr = 6'd2;
    @(negedge clk);
    wr_valid = 1'b0;
    scrub_req = 1'b0;
    repeat (2) @(negedge clk);
    if (scrub_drop_count != drops + 1) fail("step not dropped by a write in its request cycle");

    // A write in the write-back cycle drops it too
    strike(3, 1);
    scrub_step(3);
    write_entry();
    @(negedge clk);
    if (scrub_drop_count != drops + 2) fail("step not dropped by a write in its write-back cycle");
    if (flips(3) != 1) fail("dropped step repaired the word");

    // A host read taking the write-back cycle wins the port as well
    scrub_step(3);
    host_read(1, 1'b0, data, waits);
    if (waits != 1) fail("host read delayed by a scrub step");
    @(negedge clk);
    if (scrub_drop_count != drops + 3) fail("step not dropped by a host read in its write-back cycle");

    // The retried step on a free port repairs the word
    scrub_step(3);
    repeat (2) @(negedge clk);
    if (flips(3) != 0) fail("step on a free port did not repair the word");
    scrub_step(3);
    @(negedge clk);
    if (scrub_rsp.corrected) fail("repaired word still corrected on the next pass");

    // A slot that holds no entry and one past the depth are done at once
    scrub_step(LOG_DEPTH - 1);
    scrub_step(63);
    repeat (2) @(negedge clk);
    host_read(0, 1'b0, data, waits);
  endtask

  task automatic test_ecc();
    reg_word_t data;
    reg_word_t clean;
    int waits;
    for (int n = 0; n < 8; n++) write_entry();

    // Single error: every read corrects it, the scrub step repairs it
    host_read(4, 1'b1, clean, waits);
    strike(4, 1);
    host_read(4, 1'b1, data, waits);
    if (data != clean) fail("single error not corrected on a host read");
    scrub_step(4);
    @(negedge clk);
    if (!scrub_rsp.corrected) fail("scrub did not report the corrected word");
    if (flips(4) != 0) fail("single error not written back");

    // Double error on a host read: flagged in word 1 and raised
    strike(5, 2);
    host_read(5, 1'b1, data, waits);
    @(negedge clk);
    if (!data[31]) fail("double error not flagged in word 1");

    // Double error on a scrub step: raised and left as read
    strike(6, 2);
    scrub_step(6);
    @(negedge clk);
    if (!scrub_rsp.uncorrectable) fail("scrub did not report the double error");
    @(negedge clk);
    scrub_step(6);
    @(negedge clk);
    if (!scrub_rsp.uncorrectable) fail("double error written back");

    // A new entry over the slot clears it
    for (int n = 0; n < LOG_DEPTH; n++) write_entry();
    host_read(6, 1'b1, data, waits);
    if (data[31]) fail("overwritten slot still flagged");
  endtask

  task automatic test_random();
    int injected;
    for (int n = 0; n < 20000; n++) begin
      wr_valid = ($urandom_range(99) < 25);
      if (wr_valid) wr_entry = next_entry();
      if (!rd_req.valid && $urandom_range(99) < 10) begin
        rd_req = '{valid: 1'b1, slot: 6'($urandom_range(LOG_DEPTH - 1)), word: 1'($urandom)};
      end else if (rd_req.valid && rd_rsp.ready) begin
        rd_req = '0;
      end
      scrub_req = ($urandom_range(99) < 15);
      scrub_addr = 6'($urandom_range(LOG_DEPTH));
      if ($urandom_range(999) < 5 && count > 0) begin
        int slot;
        slot = (wr_ptr + LOG_DEPTH - 1 - $urandom_range(count - 1)) % LOG_DEPTH;
        if (flips(slot) < 2) begin
          strike(slot, 1);
          injected++;
        end
      end
      @(negedge clk);
    end
    idle_inputs();
    repeat (4) @(negedge clk);
    $display("random: %0d host reads, %0d scrub steps done, %0d dropped, %0d upsets", host_reads,
             scrub_done_count, scrub_drop_count, injected);
    if (scrub_drop_count < 100 || host_reads < 100 || injected < 10) fail("random traffic too thin");
  endtask

  // Empty slots: cleared after reset, then upsets in them repaired by one scrub step
  task automatic test_scrub_empty();
    int slots[$];
    // The walk clears every slot, and an empty slot is scrubbed clean
    repeat (LOG_DEPTH + 2) @(negedge clk);
    for (int slot = 0; slot < LOG_DEPTH; slot++) begin
      scrub_step(slot);
      @(negedge clk);
      if (!scrub_rsp.done || scrub_rsp.corrected || scrub_rsp.uncorrectable) begin
        fail($sformatf("empty slot %0d after the walk answers %p", slot, scrub_rsp));
      end
    end

    // Upsets in slots past the fill level
    for (int n = 0; n < 4; n++) write_entry();
    slots = '{5, LOG_DEPTH - 2, LOG_DEPTH - 1};
    foreach (slots[i]) begin
      strike(slots[i], (i == 0) ? 1 : 2);
      if (i == 2) strike(slots[i] - 8, 1);
    end
    slots.push_back(LOG_DEPTH - 9);
    @(negedge clk);
    foreach (slots[i]) begin
      scrub_step(slots[i]);

      @(negedge clk);
      if (!scrub_rsp.done || !scrub_rsp.corrected || scrub_rsp.uncorrectable) begin
        fail($sformatf("upset in empty slot %0d answered %p", slots[i], scrub_rsp));
      end
      @(negedge clk);
      if (ded_event.valid) fail("event raised for an empty slot");
      if (flips(slots[i]) != 0) fail($sformatf("empty slot %0d not repaired", slots[i]));
      scrub_step(slots[i]);
      @(negedge clk);
      if (!scrub_rsp.done || scrub_rsp.corrected) fail($sformatf("slot %0d not clean after the step", slots[i]));
    end
  endtask

  // Reset in the middle of traffic empties the log, and a read right after answers zero
  task automatic test_reset();
    reg_word_t data;
    int waits;
    for (int n = 0; n < 10; n++) write_entry();
    wr_valid = 1'b1;
    wr_entry = next_entry();
    rd_req = '{valid: 1'b1, slot: 6'd1, word: 1'b1};
    @(posedge clk);
    #2;
    rst_n = 1'b0;
    model_on = 0;
    #1;
    if (rd_rsp.ready || scrub_rsp.done || ded_event.valid || status != '0) fail("outputs in reset");
    @(negedge clk);
    idle_inputs();
    @(negedge clk);
    model_reset();
    rst_n = 1'b1;
    model_on = 1;
    host_read(1, 1'b1, data, waits);
    if (data != 0) fail("log not empty after reset");
  endtask

  initial begin
    string test_name;
    int unsigned seed;
    errors = 0;
    seq_number = 0;
    host_reads = 0;
    scrub_done_count = 0;
    scrub_drop_count = 0;
    overflow_pulses = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "wrap";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    reset_dut();
    case (test_name)
      "wrap": test_wrap();
      "read_wait": test_read_wait();
      "scrub_write": test_scrub_write();
      "scrub_empty": test_scrub_empty();
      "ecc": test_ecc();
      "random": test_random();
      "reset": test_reset();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    repeat (4) @(negedge clk);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%s failed", test_name);
    end
    $finish;
  end

endmodule

// Test scenarios of the configuration unit testbench, included in its top

localparam bit [11:0] SHADOW = 12'h040;
localparam bit [11:0] ACTIVE = 12'h140;
localparam bit [11:0] CHAN = 12'h0c0;
localparam bit [11:0] COEF = 12'h200;
// Bank selected at reset: bank 1 in the small build
localparam int RESET_BANK = (NUM_CH == 4) ? 1 : 0;

function automatic bit [11:0] shadow_addr(int idx);
  return SHADOW + 12'(4 * idx);
endfunction

function automatic bit [11:0] active_addr(int idx);
  return ACTIVE + 12'(4 * idx);
endfunction

function automatic bit [11:0] coef_addr(int bank, int word);
  return COEF + 12'(64 * bank + 4 * word);
endfunction

task automatic rd(bit [11:0] addr, output bit [31:0] data);
  driver.read(addr, data);
endtask

task automatic wr(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hf);
  driver.write(addr, data, strb);
endtask

task automatic xfer(bit write, bit [11:0] addr, bit [31:0] data, bit [3:0] strb,
                    output bit [31:0] rdata, output bit slverr, output int waits);
  driver.transfer(write, addr, data, strb, rdata, slverr, waits);
endtask

// Host view of every stored word
task automatic dump(output bit [31:0] image[2*NUM_REGS+16]);
  for (int i = 0; i < NUM_REGS; i++) rd(shadow_addr(i), image[i]);
  for (int i = 0; i < NUM_REGS; i++) rd(active_addr(i), image[NUM_REGS+i]);
  for (int i = 0; i < 16; i++) rd(coef_addr(i / 8, i % 8), image[2*NUM_REGS+i]);
endtask

function automatic bit [11:0] random_addr();
  int pick;
  pick = $urandom_range(99);
  if (pick < 30) return shadow_addr($urandom_range(NUM_REGS - 1));
  if (pick < 38) return active_addr($urandom_range(NUM_REGS - 1));
  if (pick < 55) return 12'(4 * $urandom_range(15));
  if (pick < 60) return CHAN + 12'(4 * $urandom_range(NUM_CH));
  if (pick < 80) return coef_addr($urandom_range(1), $urandom_range(7));
  case ($urandom_range(
      7
  ))
    0: return 12'h0a0 + 12'(4 * $urandom_range(7));
    1: return 12'h1a0 + 12'(4 * $urandom_range(23));
    2: return 12'h220 + 12'(4 * $urandom_range(7));
    3: return 12'h260 + 12'(4 * $urandom_range(39));
    4: return 12'h300 + 12'(4 * $urandom_range(63));
    5: return 12'h400 + 12'(4 * $urandom_range(191));
    6: return 12'h700 + 12'(4 * $urandom_range(575));
    default: return 12'($urandom);
  endcase
endfunction

function automatic bit [3:0] random_strobe();
  return ($urandom_range(2) == 0) ? 4'($urandom) : 4'hf;
endfunction

// Reset values of both builds
task automatic test_reset_values();
  scrub_rsp_t rsp;
  bit [31:0] d;
  bit [31:0] id;
  int count;
  id = {16'h544b, 8'h01, 4'(NUM_CH), 4'((LOG_DEPTH == 64) ? 6 : 4)};
  rd(12'h000, d);
  check(d == id, $sformatf("ID %h expected %h", d, id));
  count = 1;
  for (int i = 0; i < 16; i++) begin
    rd(12'(4 * i), d);
    count++;
  end
  for (int i = 0; i < NUM_REGS; i++) begin
    rd(shadow_addr(i), d);
    check(d == model.reset_value(i), $sformatf("shadow %0d reset %h", i, d));
    rd(active_addr(i), d);
    check(d == model.reset_value(i), $sformatf("active %0d reset %h", i, d));
    count += 2;
  end
  for (int k = 0; k < NUM_CH; k++) begin
    rd(CHAN + 12'(4 * k), d);
    count++;
  end
  for (int i = 0; i < 16; i++) begin
    rd(coef_addr(i / 8, i % 8), d);
    count++;
  end
  wait_cycles(2);
  check(scoreboard.transfers == count, "every read completed");

  // Reset codewords must be clean codewords
  for (int a = 0; a < 128; a++) begin
    scrub_step(7'(a), rsp);
    check(rsp.done && !rsp.corrected && !rsp.uncorrectable, $sformatf("reset word %h clean", a));
  end
endtask

// Undefined bits are stored as zero, so after reset the data half of every
// codeword ({check, data}) must equal the register's reset value, also where
// the read path would hide a bit
task automatic test_reset_codes();
  for (int i = 0; i < NUM_REGS; i++) begin
    check(stored_shadow[i] == model.reset_value(i),
          $sformatf("shadow %0d stored %h, reset %h", i, stored_shadow[i], model.reset_value(i)));
    check(stored_active[i] == model.reset_value(i),
          $sformatf("active %0d stored %h, reset %h", i, stored_active[i], model.reset_value(i)));
  end
  test_reset_values();
endtask

// Random traffic over the whole map, then every word read back
task automatic test_access();
  bit [31:0] d;
  bit slverr;
  int waits;
  bit [31:0] image[2*NUM_REGS+16];
  driver.read_noise = 1;
  for (int n = 0; n < 800; n++) begin
    bit write;
    write = $urandom_range(1);
    if (n % 50 == 0) begin
      randomize_status();
      bus.seq_all_status.state = seq_state_e'($urandom_range(7));
    end
    xfer(write, random_addr() | 12'($urandom_range(3) == 0 ? $urandom_range(3) : 0), $urandom,
         random_strobe(), d, slverr, waits);
    // Only telemetry and fault log reads wait, for their read ports
    begin
      int index;
      region_e region;
      region = model.decode(bus.paddr, index);
      if (!write && region == REGION_TELEM) check(waits == 2, "telemetry read waits two cycles");
      else if (!write && region == REGION_LOG) check(waits >= 3, "log read waits for its answer");
      else check(waits == 0, "no wait state with idle high");
    end
  end

  // Reads of COMMIT and CMD with data and strobes on the bus do nothing
  wr(shadow_addr(REG_VOUT), 32'd555);
  idle_to(IDLE_HELD, 1'b0);
  xfer(0, 12'h008, 32'hffff_ffff, 4'hf, d, slverr, waits);
  xfer(0, 12'h00c, 32'hffff_ffff, 4'hf, d, slverr, waits);
  xfer(0, 12'h010, 32'hffff_ffff, 4'hf, d, slverr, waits);
  rd(12'h004, d);
  check(!d[0], "read of COMMIT starts no commit");
  idle_to(IDLE_HIGH);
  driver.read_noise = 0;
  dump(image);
  check(scoreboard.slverr_seen > 100, "error responses exercised");
endtask

// Each error response leaves every register as it was
task automatic test_slverr();
  error_case_t cases[$];
  bit [31:0] snapshot[2*NUM_REGS+16];
  bit [31:0] readback[2*NUM_REGS+16];
  bit [31:0] d;
  bit slverr;
  int waits;

  cases.push_back('{1, 12'h0b0});
  cases.push_back('{0, 12'h0bc});
  cases.push_back('{1, 12'h000});
  cases.push_back('{1, 12'h004});
  cases.push_back('{1, 12'h014});
  cases.push_back('{1, 12'h03c});
  cases.push_back('{1, active_addr(3)});
  cases.push_back('{1, active_addr(0)});
  cases.push_back('{1, 12'h0c0});
  cases.push_back('{1, 12'h0c0 + 12'(4 * NUM_CH)});
  cases.push_back('{0, 12'h0c0 + 12'(4 * NUM_CH)});
  cases.push_back('{1, 12'h1a8});
  cases.push_back('{1, 12'h1ac});
  cases.push_back('{0, 12'h1b0});
  cases.push_back('{1, coef_addr(RESET_BANK, 0)});
  cases.push_back('{1, coef_addr(RESET_BANK, 7)});
  cases.push_back('{1, 12'h220});
  cases.push_back('{0, 12'h23c});
  cases.push_back('{1, 12'h300});
  cases.push_back('{1, 12'h37c});
  cases.push_back('{0, 12'h380});
  cases.push_back('{0, 12'h3fc});
  cases.push_back('{1, 12'h400});
  cases.push_back('{1, 12'h600});
  cases.push_back('{1, 12'h604});
  cases.push_back('{1, 12'h60c});
  cases.push_back('{1, 12'h610});
  cases.push_back('{1, 12'h614});
  cases.push_back('{0, 12'h618});
  if (LOG_DEPTH < 64) cases.push_back('{0, 12'h400 + 12'(8 * LOG_DEPTH)});
  cases.push_back('{1, 12'h6fc});
  cases.push_back('{0, 12'h6fc});
  cases.push_back('{1, 12'hffc});

  set_seq_state(SEQ_REGULATE);
  wait_cycles(1);
  foreach (cases[c]) begin
    dump(snapshot);
    xfer(cases[c].write, cases[c].addr, 32'hffff_ffff, 4'hf, d, slverr, waits);
    check(slverr, $sformatf("PSLVERR for %s at %h", cases[c].write ? "write" : "read", cases[c].addr
          ));
    check(waits == 0, "error without wait states");
    check(cases[c].write || d == 0, "error read returns zero");
    dump(readback);
    check(snapshot == readback, $sformatf("no change after error at %h", cases[c].addr));
  end

  // The same coefficient write is accepted once the rail is off
  set_seq_state(SEQ_OFF);
  xfer(1, coef_addr(RESET_BANK, 7), 32'h0001_2345, 4'hf, d, slverr, waits);
  check(!slverr, "active bank writable with the rail off");
endtask

// Back-to-back COMMIT and shadow writes
task automatic test_commit_atomic();
  bit [31:0] d;
  bit slverr;
  int waits;
  bit [31:0] first;
  bit [31:0] second;

  // Idle loop: the copy lands before the next transfer
  first  = 32'h0505_03c0;
  second = 32'h0606_04b0;
  wr(shadow_addr(REG_DPWM), first);
  wr(12'h008, 32'h1);
  xfer(1, shadow_addr(REG_DPWM), second, 4'hf, d, slverr, waits);
  check(waits == 0, "no wait when the copy is done");
  wr(shadow_addr(REG_CTRL), model.reset_value(REG_CTRL) | 32'h20);
  rd(active_addr(REG_DPWM), d);
  check(d == (first & 32'h3f3f_0fff), "first commit kept its own value");
  rd(active_addr(REG_CTRL), d);
  check(d[5] == 1'b0, "bank select waits for its own commit");
  wr(12'h008, 32'h1);
  rd(active_addr(REG_DPWM), d);
  check(d == (second & 32'h3f3f_0fff), "second commit");

  // Busy loop: the later shadow write waits for the copy
  idle_to(IDLE_HELD, 1'b0);
  wr(shadow_addr(REG_VOUT), 32'd700);
  wr(shadow_addr(REG_LOOP), 32'h0004_3050);
  wr(shadow_addr(REG_RAMP), 32'd55);
  wr(12'h008, 32'h1);
  rd(12'h004, d);
  check(d[0], "commit pending shown");
  fork
    begin
      xfer(1, shadow_addr(REG_VOUT), 32'd900, 4'hf, d, slverr, waits);
    end
    begin
      wait_cycles(40);
      bus.vloop_cfg_idle = 1'b1;
    end
  join
  check(waits >= 38 && waits <= 42, $sformatf("held write waited %0d cycles", waits));
  wr(shadow_addr(REG_RAMP), 32'd66);
  rd(active_addr(REG_VOUT), d);
  check(d == 700, "active VOUT from before the later write");
  rd(active_addr(REG_RAMP), d);
  check(d == 55, "active RAMP from before the later write");
  rd(active_addr(REG_LOOP), d);
  check(d == 32'h0004_3050, "active LOOP committed");
  rd(shadow_addr(REG_VOUT), d);
  check(d == 900, "held write landed in the shadow");

  // COMMIT, then shadow writes with no gap, while busy
  bus.vloop_cfg_idle = 1'b0;
  fork
    begin
      wr(12'h008, 32'h1);
      wr(shadow_addr(REG_VOUT), 32'd810);
      wr(shadow_addr(REG_VOUT), 32'd820);
    end
    begin
      wait_cycles(12);
      bus.vloop_cfg_idle = 1'b1;
    end
  join
  rd(active_addr(REG_VOUT), d);
  check(d == 900, "active VOUT from the shadow at COMMIT time");

  // Random mix with a loop that is busy now and then
  idle_to(IDLE_RANDOM);
  for (int n = 0; n < 400; n++) begin
    case ($urandom_range(
        3
    ))
      0: wr(12'h008, 32'h1);
      1: rd(active_addr($urandom_range(NUM_REGS - 1)), d);
      default: wr(shadow_addr($urandom_range(NUM_REGS - 1)), $urandom, random_strobe());
    endcase
  end
  check(scoreboard.commits > 50, "commits exercised");
  check(scoreboard.waits_seen > 20, "held writes exercised");
endtask

// A commit waits for the loop and completes right after it goes idle
task automatic test_commit_busy();
  bit [31:0] d;
  int latency;
  int hold;

  idle_to(IDLE_HELD, 1'b0);
  wr(shadow_addr(REG_VOUT), 32'd750);
  wr(12'h008, 32'h1);
  hold = 30 + $urandom_range(40);
  for (int n = 0; n < hold / 4; n++) begin
    rd(12'h004, d);
    check(d[0], "pending while busy");
    rd(active_addr(REG_VOUT), d);
    check(d == 800, "active unchanged while busy");
  end
  @(posedge clk);
  #1;
  bus.vloop_cfg_idle = 1'b1;
  latency = 0;
  while (bus.cfg_seq_cfg.target_mv != 10'd750 && latency < 40) begin
    @(negedge clk);
    latency++;
  end
  check(latency <= 16, $sformatf("commit reached the units %0d cycles after idle", latency));
  wait_cycles(1);
  rd(12'h004, d);
  check(!d[0], "pending clear");

  // A loop with a sample in flight for 7 of every 16 cycles
  idle_to(IDLE_SAMPLES);
  for (int n = 0; n < 40; n++) begin
    bit [9:0] target;
    target = 10'(600 + $urandom_range(300));
    wait_cycles($urandom_range(15));
    wr(shadow_addr(REG_VOUT), 32'(target));
    wr(12'h008, 32'h1);
    latency = 0;
    while (bus.cfg_seq_cfg.target_mv != target && latency < 40) begin
      @(negedge clk);
      latency++;
    end
    check(latency <= 16, $sformatf("commit took %0d cycles after the write", latency));
    wait_cycles(1);
  end
endtask

// Host writes and commits against scrub steps on the same word
task automatic test_scrub_race();
  bit [31:0] d;
  bit slverr;
  int waits;
  scrub_rsp_t rsp;
  int dropped;

  // Shadow word, same cycle as the write
  for (int k = 0; k < 3; k++) begin
    int w;
    bit [31:0] value;
    w = (k == 0) ? 0 : (k == 1) ? 7 : 23;
    value = $urandom;
    dropped = scoreboard.scrub_dropped;
    fork
      wr(shadow_addr(w), value);
      scrub_step(7'(w), rsp, 1);
    join
    check(rsp.dropped && !rsp.done, $sformatf("scrub of shadow %0d dropped", w));
    scrub_step(7'(w), rsp);
    check(rsp.done && rsp.data == (value & model.write_mask(w)), "retried scrub done");
  end

  // One cycle later the step is not dropped
  fork
    wr(shadow_addr(9), 32'h1234);
    scrub_step(7'd9, rsp);
  join
  check(rsp.done && rsp.data == 32'h1234, "scrub in the access cycle sees the write");

  // Held write: a scrub while it waits is done, one in its deciding cycle is dropped
  idle_to(IDLE_HELD, 1'b0);
  wr(12'h008, 32'h1);
  fork
    xfer(1, shadow_addr(4), 32'h0000_7777, 4'hf, d, slverr, waits);
    begin
      wait_cycles(5);
      scrub_step(7'd4, rsp);
      check(rsp.done, "scrub of a word whose write waits");
      @(posedge clk);
      #1;
      bus.vloop_cfg_idle = 1'b1;
      scrub_step(7'd4, rsp);
      check(rsp.dropped, "scrub in the deciding cycle of a held write");
    end
  join

  // Active word in the copy cycle
  bus.vloop_cfg_idle = 1'b0;
  wr(12'h008, 32'h1);
  wait_cycles(3);
  fork
    begin
      @(posedge clk);
      #1;
      bus.vloop_cfg_idle = 1'b1;
    end
    scrub_step(7'h25, rsp);
  join
  check(rsp.dropped, "scrub of an active word in the copy cycle");
  scrub_step(7'h25, rsp);
  check(rsp.done, "active scrub retried");
  scrub_step(7'h04, rsp);
  check(rsp.done && !rsp.dropped, "shadow scrub in a quiet cycle");

  // Coefficient word
  fork
    wr(coef_addr(1, 3), 32'h0002_aaaa);
    scrub_step(7'h4b, rsp, 1);
  join
  check(rsp.dropped, "scrub of a coefficient word being written");
  scrub_step(7'h4b, rsp);
  check(rsp.done && rsp.data == 32'h0002_aaaa, "coefficient scrub retried");

  // Addresses outside the stores
  for (int k = 0; k < 6; k++) begin
    bit [6:0] a;
    a = (k == 0) ? 7'h1c : (k == 1) ? 7'h1f : (k == 2) ? 7'h3c : (k == 3) ? 7'h3f
        : (k == 4) ? 7'h50 : 7'h7f;
    scrub_step(a, rsp);
    check(rsp.done && rsp.data == 0 && !rsp.corrected, $sformatf("no action at %h", a));
  end
  check(scoreboard.scrub_dropped >= 6, "drops exercised");
endtask

// Committed bank select against coefficient writes and reads
task automatic test_bank_select();
  bit [31:0] d;
  bit slverr;
  int waits;
  bit [17:0] bank1[8];

  coef_read_en = 1;
  set_seq_state(SEQ_REGULATE);
  for (int w = 0; w < 8; w++) begin
    bank1[w] = 18'($urandom);
    xfer(1, coef_addr(1, w), 32'(bank1[w]), 4'hf, d, slverr, waits);
    check(!slverr, "inactive bank writable while running");
  end
  xfer(1, coef_addr(0, 1), 32'h1, 4'hf, d, slverr, waits);
  check(slverr, "active bank refused while running");

  // A coefficient write that waits behind a bank switch is checked after it
  wr(shadow_addr(REG_CTRL), model.reset_value(REG_CTRL) | 32'h20);
  idle_to(IDLE_HELD, 1'b0);
  wr(12'h008, 32'h1);
  fork
    xfer(1, coef_addr(1, 2), 32'h0000_0bad, 4'hf, d, slverr, waits);
    begin
      wait_cycles(20);
      bus.vloop_cfg_idle = 1'b1;
    end
  join
  check(waits >= 18, "coefficient write held behind the commit");
  check(slverr, "bank 1 is active once the held write is decided");
  rd(coef_addr(1, 2), d);
  check(d == 32'(bank1[2]), "refused write changed nothing");
  rd(12'h004, d);
  check(d[14], "STATUS shows bank 1 active");
  xfer(1, coef_addr(0, 2), 32'h0000_1111, 4'hf, d, slverr, waits);
  check(!slverr, "bank 0 writable once inactive");

  // States in which the rail does not run
  for (int k = 0; k < 3; k++) begin
    seq_state_e state;
    state = (k == 0) ? SEQ_OFF : (k == 1) ? SEQ_LATCHED : SEQ_STANDBY;
    set_seq_state(state);
    xfer(1, coef_addr(1, 2), 32'(k + 5), 4'hf, d, slverr, waits);
    check(!slverr, $sformatf("active bank writable in state %s", state.name()));
  end
  for (int k = 0; k < 4; k++) begin
    seq_state_e state;
    state = (k == 0) ? SEQ_PREBIAS : (k == 1) ? SEQ_RAMP : (k == 2) ? SEQ_STOP : SEQ_HICCUP;
    set_seq_state(state);
    xfer(1, coef_addr(1, 2), 32'(k + 9), 4'hf, d, slverr, waits);
    check(slverr, $sformatf("active bank refused in state %s", state.name()));
  end

  // Switch back and forth with the loop reading every cycle
  idle_to(IDLE_SAMPLES);
  for (int n = 0; n < 30; n++) begin
    wr(shadow_addr(REG_CTRL), model.reset_value(REG_CTRL) | (n[0] ? 32'h20 : 32'h0));
    wr(12'h008, 32'h1);
    wr(coef_addr(n[0], $urandom_range(7)), $urandom);
    wait_cycles($urandom_range(20));
  end
  check(scoreboard.coef_reads > 100, "coefficient reads exercised");
endtask

// Reset in the middle of transfers and the first access after it
task automatic test_reset_mid();
  bit [31:0] d;
  bit slverr;
  int waits;

  // A held write survives the reset on the bus and lands afterwards
  idle_to(IDLE_HELD, 1'b0);
  wr(12'h008, 32'h1);
  fork
    xfer(1, shadow_addr(REG_RAMP), 32'd321, 4'hf, d, slverr, waits);
    begin
      wait_cycles(5);
      reset_dut(3);
    end
  join
  check(!slverr, "held write completed after reset");
  rd(shadow_addr(REG_RAMP), d);
  check(d == 321, "held write landed after reset");
  rd(active_addr(REG_RAMP), d);
  check(d == 32'h01f4_0064, "reset dropped the pending commit");
  rd(12'h004, d);
  check(!d[0], "no commit pending after reset");

  // Reset in the setup cycle
  fork
    xfer(1, shadow_addr(REG_JOIN), 32'h42, 4'hf, d, slverr, waits);
    reset_dut(2);
  join
  rd(shadow_addr(REG_JOIN), d);
  check(d == 32'h42, "write held over reset in setup");

  // Reset in a zero-wait access cycle
  fork
    xfer(0, 12'h000, 32'h0, 4'h0, d, slverr, waits);
    begin
      @(negedge clk);
      reset_dut(2);
    end
  join
  check(d[31:16] == 16'h544b && waits > 0, "read served again after reset");

  // Master gives up during reset
  #3;
  bus.rst_n = 1'b0;
  @(posedge clk);
  #1;
  bus.psel = 1'b1;
  bus.penable = 1'b0;
  bus.pwrite = 1'b1;
  bus.paddr = shadow_addr(REG_BAL);
  bus.pwdata = 32'hffff;
  bus.pstrb = 4'hf;
  @(posedge clk);
  #1;
  bus.penable = 1'b1;
  @(posedge clk);
  #1;
  bus.psel = 1'b0;
  bus.penable = 1'b0;
  @(posedge clk);
  #1;
  bus.rst_n = 1'b1;
  wait_cycles(4);
  rd(shadow_addr(REG_BAL), d);
  check(d == model.reset_value(REG_BAL), "abandoned transfer changed nothing");

  // Accesses in the first cycle after reset ends
  for (int n = 0; n < 3; n++) begin
    #3;
    bus.rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    bus.rst_n = 1'b1;
    case (n)
      0: begin
        rd(12'h000, d);
        check(d[31:16] == 16'h544b, "ID read in the first cycle");
      end
      1: begin
        xfer(1, shadow_addr(REG_OT), 32'h0000_0990, 4'hf, d, slverr, waits);
        check(!slverr && waits == 0, "write in the first cycle");
        rd(shadow_addr(REG_OT), d);
        check(d == 32'h0990, "first-cycle write landed");
      end
      default: begin
        wr(12'h008, 32'h1);
        rd(active_addr(REG_OT), d);
        check(d == 32'h087d, "commit in the first cycle copies reset values");
      end
    endcase
  end
  idle_to(IDLE_HIGH);
endtask

// Single and double upsets in every store
task automatic test_upset();
  bit [31:0] d;
  bit slverr;
  int waits;
  scrub_rsp_t rsp;
  bit [31:0] snapshot;

  coef_read_en = 1;

  // Shadow word: corrected on read, repaired by one scrub step
  strike(0, REG_DUTY, 1);
  rd(shadow_addr(REG_DUTY), d);
  check(d == model.reset_value(REG_DUTY), "shadow read corrected");
  scrub_step(7'(REG_DUTY), rsp);
  check(rsp.done && rsp.corrected, "shadow scrub corrected");
  scrub_step(7'(REG_DUTY), rsp);
  check(rsp.done && !rsp.corrected, "shadow repaired");

  // Upset shadow word is committed corrected, with a data bit struck
  strike(0, REG_VOUT, 1, 4);
  wr(12'h008, 32'h1);
  rd(active_addr(REG_VOUT), d);
  check(d == 800, "commit copies the corrected shadow");
  scrub_step(7'h20 + 7'(REG_VOUT), rsp);
  check(rsp.done && !rsp.corrected, "active copy is clean");
  scrub_step(7'(REG_VOUT), rsp);
  check(rsp.corrected, "shadow still holds its upset until scrubbed");

  // Partial write to an upset word merges with corrected bytes
  strike(0, REG_SKIP, 1);
  wr(shadow_addr(REG_SKIP), 32'h0000_00ff, 4'b0001);
  rd(shadow_addr(REG_SKIP), d);
  check(d == ((model.reset_value(REG_SKIP) & 32'hffff_ff00) | 32'hff), "byte write on upset word");

  // Active word: units keep the decoded value
  strike(1, REG_DPWM, 1);
  rd(active_addr(REG_DPWM), d);
  check(d == model.reset_value(REG_DPWM), "active read corrected");
  check(bus.cfg_dpwm_cfg.period == 8'd192, "unit config unaffected");
  scrub_step(7'h20 + 7'(REG_DPWM), rsp);
  check(rsp.done && rsp.corrected, "active scrub corrected");

  // Coefficient words, both banks
  strike(2, 2, 1);
  strike(2, 13, 1);
  wait_cycles(10);
  scrub_step(7'h42, rsp);
  check(rsp.corrected, "bank 0 word 2 corrected");
  scrub_step(7'h4d, rsp);
  check(rsp.corrected, "bank 1 word 5 corrected");
  scrub_step(7'h4d, rsp);
  check(!rsp.corrected, "bank 1 word 5 repaired");

  // Every bit position of the codeword, data and check bits
  for (int n = 0; n < REG_CODE_W; n++) begin
    strike(0, n % 24, 1, n);
    scrub_step(7'(n % 24), rsp);
    check(rsp.corrected && rsp.data == model.shadow[n%24], $sformatf("bit %0d corrected", n));
  end
  for (int n = 0; n < COEF_CODE_W; n++) begin
    strike(2, n % 16, 1, n);
    scrub_step(7'h40 + 7'(n % 16), rsp);
    check(rsp.corrected && rsp.data == 32'(model.coef[n%16]), $sformatf("coef bit %0d corrected", n
          ));
  end
  for (int n = 0; n < 8; n++) begin
    strike(0, 12 + n, 1);
    scrub_step(7'(12 + n), rsp);
    check(rsp.corrected && rsp.data == model.shadow[12+n], "random single bit corrected");
  end

  // Double error in a shadow word: reported, and a commit is abandoned
  strike(0, REG_PGOOD, 2);
  scrub_step(7'(REG_PGOOD), rsp);
  check(rsp.done && rsp.uncorrectable, "shadow double error reported");
  wait_cycles(4);
  rd(active_addr(REG_VOUT), snapshot);
  wr(shadow_addr(REG_VOUT), 32'd780);
  wr(12'h008, 32'h1);
  rd(12'h004, d);
  check(d[1] && !d[0], "commit abandoned and flagged");
  rd(active_addr(REG_VOUT), d);
  check(d == snapshot, "abandoned commit copied nothing");
  wr(shadow_addr(REG_PGOOD), model.reset_value(REG_PGOOD));
  wr(12'h008, 32'h1);
  rd(12'h004, d);
  check(!d[1], "commit error cleared by a good commit");
  rd(active_addr(REG_VOUT), d);
  check(d == 780, "good commit copied");

  // Double error in an active word
  strike(1, REG_OCT, 2);
  scoreboard.check_configs = 0;
  scrub_step(7'h20 + 7'(REG_OCT), rsp);
  check(rsp.uncorrectable, "active double error reported");
  wait_cycles(4);
  wr(12'h008, 32'h1);
  wait_cycles(3);
  scoreboard.check_configs = 1;

  // Double error in the active coefficient bank, seen by the loop and the scrub
  coef_read_en = 0;
  strike(2, 8 * RESET_BANK + 1, 2);
  @(posedge clk);
  #1;
  bus.vloop_cfg_coef_rd   = 1'b1;
  bus.vloop_cfg_coef_addr = 3'd1;
  @(posedge clk);
  #1;
  bus.vloop_cfg_coef_rd = 1'b0;
  wait_cycles(4);
  scrub_step(7'(8'h41 + 8 * RESET_BANK), rsp);
  check(rsp.uncorrectable, "active bank double error by scrub");
  strike(2, 8 * (1 - RESET_BANK) + 1, 2);
  scrub_step(7'(8'h41 + 8 * (1 - RESET_BANK)), rsp);
  check(rsp.uncorrectable, "inactive bank double error by scrub");
  wait_cycles(4);
  wr(coef_addr(0, 1), 32'h0000_0123);
  wr(coef_addr(1, 1), 32'h0000_0456);
  scrub_step(7'h41, rsp);
  check(rsp.done && !rsp.uncorrectable, "rewritten word clean");
  check(scoreboard.events_seen == 5, $sformatf("%0d double-error events", scoreboard.events_seen));
endtask

// Everything at once, with resets in the middle of traffic
task automatic test_random();
  bit [31:0] d;
  bit slverr;
  int waits;

  scrub_walk_en = 1;
  coef_read_en  = 1;
  idle_to(IDLE_RANDOM);
  for (int n = 0; n < 2500; n++) begin
    int pick;
    pick = $urandom_range(99);
    if (n % 100 == 0) begin
      randomize_status();
      idle_mode = idle_mode_e'($urandom_range(2));
    end
    if (n % 40 == 20) begin
      int store;
      int index;
      store = $urandom_range(2);
      index = $urandom_range(store == 2 ? 15 : NUM_REGS - 1);
      if ((store == 0 && model.shadow_upset[index] == UPSET_NONE)
          || (store == 1 && model.active_upset[index] == UPSET_NONE)
          || (store == 2 && model.coef_upset[index] == UPSET_NONE)) begin
        strike(store, index, 1);
      end
    end
    if (n == 800 || n == 1900) begin
      fork
        xfer(1, random_addr(), $urandom, random_strobe(), d, slverr, waits);
        begin
          wait_cycles($urandom_range(3));
          reset_dut(2 + $urandom_range(3));
        end
      join
    end else if (pick < 10) begin
      wr(12'h008, 32'h1);
    end else if (pick < 15) begin
      wr(12'h00c, $urandom);
    end else if (pick < 20) begin
      wr(12'h010, $urandom);
    end else begin
      xfer($urandom_range(1), random_addr(), $urandom, random_strobe(), d, slverr, waits);
    end
  end
  check(scoreboard.commits > 100, "commits exercised");
  check(scoreboard.scrub_done > 1000, "scrub steps exercised");
  check(scoreboard.scrub_corrected > 10, "repairs exercised");
endtask

// Upsets in one copy of the voted APB and commit state
// Telemetry window, every log slot and LOG_STATUS through their read ports
task automatic test_read_ports();
  bit [31:0] d;
  bit slverr;
  int waits;
  int reads;
  reads = scoreboard.transfers;
  for (int i = 0; i < 32; i++) begin
    xfer(0, 12'h300 + 12'(4 * i), 0, 4'h0, d, slverr, waits);
    check(!slverr && waits == 2 && d == telem_answer(5'(i)), $sformatf("telemetry word %0d", i));
  end
  for (int slot = 0; slot < LOG_DEPTH; slot++) begin
    for (int word = 0; word < 2; word++) begin
      xfer(0, 12'h400 + 12'(8 * slot + 4 * word), 0, 4'h0, d, slverr, waits);
      check(!slverr && waits >= 3 && d == log_answer(6'(slot), 1'(word)),
            $sformatf("log slot %0d word %0d", slot, word));
    end
  end
  for (int n = 0; n < 4; n++) begin
    randomize_status(1);
    xfer(0, 12'h600, 0, 4'h0, d, slverr, waits);
    check(!slverr && waits == 0 && d == {bus.prot_cfg_status.log.overflow,
          bus.prot_cfg_status.log.count, bus.prot_cfg_status.log.wr_ptr}, "LOG_STATUS");
    for (int w = 0; w < 3; w++) begin
      xfer(0, 12'h604 + 12'(4 * w), 0, 4'h0, d, slverr, waits);
      check(!slverr && waits == 0 && d == {2'b00, bus.prot_cfg_status.lost[10*w+:10]},
            $sformatf("LOST_EVENTS word %0d", w));
    end
  end

  // Telemetry clear through CMD bit 3, checked as a pulse by the scoreboard
  wr(12'h00c, 32'h0000_0008);
  wr(12'h00c, 32'h0000_000c);
  wait_cycles(2);
  check(scoreboard.transfers == reads + 32 + 2 * LOG_DEPTH + 18, "every transfer completed");
endtask

task automatic test_tmr();
  bit [31:0] d;
  bit slverr;
  int waits;
  int flagged;

  scoreboard.tmr_err_allowed = 1;
  for (int n = 0; n < 60; n++) begin
    int unit;
    unit = n % 2;
    fork
      begin
        if (unit == 1) begin
          idle_to(IDLE_HELD, 1'b0);
          wr(12'h008, 32'h1);
        end
        xfer($urandom_range(1), random_addr(), $urandom, 4'hf, d, slverr, waits);
        wr(shadow_addr($urandom_range(NUM_REGS - 1)), $urandom);
      end
      begin
        wait_cycles($urandom_range(3));
        strike_voted(unit, $urandom_range(2), (unit == 0) ? $urandom_range(2) : $urandom_range(1));
        flagged = 0;
        repeat (3) begin
          @(negedge clk);
          if (bus.cfg_scrub_tmr_err) flagged++;
        end
        check(flagged == 1, $sformatf("disagreement flagged for one cycle, %0d seen", flagged));
        if (unit == 1) begin
          wait_cycles(2);
          bus.vloop_cfg_idle = 1'b1;
        end
      end
    join
    idle_to(IDLE_HIGH);
    wait_cycles(2);
  end
  scoreboard.tmr_err_allowed = 0;
  rd(12'h000, d);
  check(d[31:16] == 16'h544b, "bus works after the upsets");
endtask

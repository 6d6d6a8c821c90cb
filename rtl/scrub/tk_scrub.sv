// Scrub engine for the configuration store and the fault log
//
// A voted slot timer asks a store to scrub one word every eight cycles, and
// the walker steps through the shadow words, the active words, both
// coefficient banks and the log slots, repeating a word whose step was
// dropped. The walker, the word counters and the CRC over the active words sit
// behind a clock gate that opens only in the response cycle, so the gated
// logic clocks one cycle in eight. The log answers one cycle later than the
// configuration store, because its step holds the RAM port for two cycles.
// TMR disagreement pulses last a single cycle, so they are counted on the
// free-running clock.
module tk_scrub
  import tk_pkg::*;
#(
    parameter int unsigned LOG_DEPTH = LARGE_LOG_DEPTH
) (
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only clear_counters concerns the scrub engine
    input host_cmd_t cfg_all_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [TMR_UNITS-1:0] all_scrub_tmr_err,
    output logic scrub_cfg_req,
    output logic [SCRUB_ADDR_W-1:0] scrub_cfg_addr,
    input scrub_rsp_t cfg_scrub_rsp,
    output logic scrub_prot_req,
    output logic [LOG_SLOT_W-1:0] scrub_prot_addr,
    /* verilator lint_off UNUSEDSIGNAL */  // the log answer carries no data word
    input scrub_rsp_t prot_scrub_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    output scrub_status_t scrub_cfg_status,
    output logic [15:0] scrub_xs_crc,
    output logic scrub_xs_crc_valid,
    output fault_event_t scrub_prot_event,
    output logic scrub_gate_en
);

  localparam int unsigned SLOT_W = 3;
  localparam logic [SLOT_W-1:0] SLOT_REQ = '0;
  localparam logic [SLOT_W-1:0] SLOT_RSP = SLOT_W'(1);
  localparam logic [SLOT_W-1:0] SLOT_LOG_RSP = SLOT_W'(2);

  typedef logic [SCRUB_ADDR_W-1:0] scrub_addr_t;

  typedef struct packed {
    logic in_log;
    scrub_addr_t addr;
  } walk_t;

  localparam scrub_addr_t SHADOW_FIRST = scrub_addr_t'(SCRUB_SHADOW_BASE);
  localparam scrub_addr_t SHADOW_LAST = scrub_addr_t'(SCRUB_SHADOW_BASE + CFG_REGS - 1);
  localparam scrub_addr_t ACTIVE_FIRST = scrub_addr_t'(SCRUB_ACTIVE_BASE);
  localparam scrub_addr_t ACTIVE_LAST = scrub_addr_t'(SCRUB_ACTIVE_BASE + CFG_REGS - 1);
  localparam scrub_addr_t COEF_FIRST = scrub_addr_t'(SCRUB_COEF_BASE);
  localparam scrub_addr_t COEF_LAST = scrub_addr_t'(SCRUB_COEF_BASE + COEF_BANKS * COEF_WORDS - 1);
  localparam scrub_addr_t LOG_LAST = scrub_addr_t'(LOG_DEPTH - 1);

  localparam logic [15:0] CRC_POLY = 16'h1021;
  localparam logic [15:0] CRC_INIT = 16'hffff;

  // CRC-16-CCITT of one word, most significant bit first
  function automatic logic [15:0] crc_word(input logic [15:0] crc_in, input reg_word_t word);
    logic [15:0] crc;
    logic feedback;
    crc = crc_in;
    for (int bit_idx = REG_W - 1; bit_idx >= 0; bit_idx--) begin
      feedback = crc[15] ^ word[bit_idx];
      crc = {crc[14:0], 1'b0} ^ (feedback ? CRC_POLY : 16'h0000);
    end
    return crc;
  endfunction

  function automatic walk_t walk_next(input walk_t walk);
    scrub_addr_t addr;
    addr = walk.addr;
    if (walk.in_log && addr >= LOG_LAST) begin
      return '{in_log: 1'b0, addr: SHADOW_FIRST};
    end else if (walk.in_log) begin
      return '{in_log: 1'b1, addr: addr + 1'b1};
    end else if (addr >= COEF_LAST) begin
      return '{in_log: 1'b1, addr: '0};
    end else if (addr == SHADOW_LAST) begin
      return '{in_log: 1'b0, addr: ACTIVE_FIRST};
    end else if (addr == ACTIVE_LAST) begin
      return '{in_log: 1'b0, addr: COEF_FIRST};
    end
    return '{in_log: 1'b0, addr: addr + 1'b1};
  endfunction

  function automatic logic [15:0] count_up(input logic [15:0] count);
    return (count == '1) ? count : count + 1'b1;
  endfunction

  // Slot timer, free-running
  logic [SLOT_W-1:0] slot_q;
  logic [SLOT_W-1:0] slot_d;

  // The status word has no nibble for the engine itself, so the disagreement
  // flags of its own voted registers are left open.
  /* verilator lint_off PINCONNECTEMPTY */  // no status nibble for the engine's own registers
  tk_tmr_reg #(
      .W(SLOT_W),
      .RESET(SLOT_W'(2))
  ) u_slot (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(slot_d),
      .q(slot_q),
      .err()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign slot_d = slot_q + 1'b1;

  // Request and response cycles decode the voted slot
  logic  step_req;
  logic  step_rsp;
  logic  log_step_rsp;
  walk_t walk_q;
  walk_t walk_d;

  assign step_req = (slot_q == SLOT_REQ);
  assign step_rsp = (slot_q == SLOT_RSP);
  assign log_step_rsp = (slot_q == SLOT_LOG_RSP);

  // Gate enable, registered ahead of the response and clear cycles
  logic gate_en_q;
  logic clear_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_en_q <= 1'b0;
      clear_q   <= 1'b0;
    end else begin
      gate_en_q <= (walk_q.in_log ? step_rsp : step_req) | cfg_all_cmd.clear_counters;
      clear_q   <= cfg_all_cmd.clear_counters;
    end
  end

  logic scrub_gclk;

  tk_clk_gate u_clk_gate (
      .clk(clk),
      .en(gate_en_q),
      .test_en(1'b0),
      .gclk(scrub_gclk)
  );

  // Response of the store
  logic step_done;
  logic step_corrected;
  logic step_uncorrectable;

  assign step_done = step_rsp & cfg_scrub_rsp.done & ~cfg_scrub_rsp.dropped;
  assign step_corrected = step_done & cfg_scrub_rsp.corrected;
  assign step_uncorrectable = step_done & cfg_scrub_rsp.uncorrectable;

  logic log_step_done;
  logic word_done;
  logic word_corrected;
  logic word_uncorrectable;

  assign log_step_done = log_step_rsp & prot_scrub_rsp.done & ~prot_scrub_rsp.dropped;
  assign word_done = step_done | log_step_done;
  assign word_corrected = step_corrected | (log_step_done & prot_scrub_rsp.corrected);
  assign word_uncorrectable = step_uncorrectable | (log_step_done & prot_scrub_rsp.uncorrectable);

  // Walker, gated
  /* verilator lint_off PINCONNECTEMPTY */  // no status nibble for the engine's own registers
  tk_tmr_reg #(
      .W($bits(walk_t)),
      .RESET({1'b0, SHADOW_FIRST})
  ) u_walk (
      .clk(scrub_gclk),
      .rst_n(rst_n),
      .en(word_done),
      .d(walk_d),
      .q(walk_q),
      .err()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign walk_d = walk_next(walk_q);

  // Word counters and pass count, gated
  logic [15:0] corrected_q;
  logic [15:0] uncorrectable_q;
  logic [15:0] pass_q;
  logic pass_end;

  assign pass_end = log_step_done & walk_q.in_log & (walk_q.addr == LOG_LAST);

  always_ff @(posedge scrub_gclk or negedge rst_n) begin
    if (!rst_n) begin
      corrected_q <= '0;
      uncorrectable_q <= '0;
      pass_q <= '0;
    end else if (clear_q) begin
      corrected_q <= '0;
      uncorrectable_q <= '0;
      pass_q <= '0;
    end else begin
      if (word_corrected) begin
        corrected_q <= count_up(corrected_q);
      end
      if (word_uncorrectable) begin
        uncorrectable_q <= count_up(uncorrectable_q);
      end
      if (pass_end) begin
        pass_q <= pass_q + 1'b1;
      end
    end
  end

  // CRC over the active words, published at the last one
  logic [15:0] crc_acc_q;
  logic [15:0] cfg_crc_q;
  logic cfg_crc_valid_q;
  logic [15:0] crc_in;
  logic [15:0] crc_out;
  logic crc_step;

  assign crc_step = step_done & (walk_q.addr >= ACTIVE_FIRST) & (walk_q.addr <= ACTIVE_LAST);
  assign crc_in   = (walk_q.addr == ACTIVE_FIRST) ? CRC_INIT : crc_acc_q;
  assign crc_out  = crc_word(crc_in, cfg_scrub_rsp.data);

  always_ff @(posedge scrub_gclk or negedge rst_n) begin
    if (!rst_n) begin
      crc_acc_q <= CRC_INIT;
      cfg_crc_q <= '0;
      cfg_crc_valid_q <= 1'b0;
    end else if (crc_step) begin
      crc_acc_q <= crc_out;
      if (walk_q.addr == ACTIVE_LAST) begin
        cfg_crc_q <= crc_out;
        cfg_crc_valid_q <= 1'b1;
      end
    end
  end

  // Double-error event, on the free clock so that it lasts one cycle, and
  // voted so that one upset cannot drop, change or invent a log entry
  fault_event_t event_d;
  fault_event_t event_q;
  store_e event_store;

  assign event_store = walk_q.in_log ? STORE_LOG :
      (walk_q.addr >= COEF_FIRST) ? STORE_COEF : STORE_CFG;

  always_comb begin
    event_d.valid = word_uncorrectable;
    event_d.code = word_uncorrectable ? FLT_STORE_DED : FLT_NONE;
    event_d.channel = FAULT_CH_NONE;
    // The engine cannot tell which coefficient bank is active, so bit 13
    // stays 0 here and the store's own event carries it.
    event_d.value = word_uncorrectable ? {event_store, 1'b0, 6'd0, walk_q.addr} : '0;
  end

  /* verilator lint_off PINCONNECTEMPTY */  // no status nibble for the engine's own registers
  tk_tmr_reg #(
      .W(FAULT_EVENT_W),
      .RESET('0)
  ) u_event (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(event_d),
      .q(event_q),
      .err()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // TMR disagreement pulses per unit, 4-bit saturating
  logic [TMR_UNITS-1:0] tmr_err_prev_q;
  logic [TMR_UNITS-1:0][3:0] tmr_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tmr_err_prev_q <= '0;
    end else begin
      tmr_err_prev_q <= all_scrub_tmr_err;
    end
  end

  for (genvar unit = 0; unit < TMR_UNITS; unit++) begin : g_tmr_count
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tmr_count_q[unit] <= '0;
      end else if (cfg_all_cmd.clear_counters) begin
        tmr_count_q[unit] <= '0;
      end else if (all_scrub_tmr_err[unit] && !tmr_err_prev_q[unit] && tmr_count_q[unit] != 4'hf) begin
        tmr_count_q[unit] <= tmr_count_q[unit] + 1'b1;
      end
    end
  end

  // Outputs
  assign scrub_cfg_req = step_req & ~walk_q.in_log;
  assign scrub_cfg_addr = walk_q.addr;
  assign scrub_prot_req = step_req & walk_q.in_log;
  assign scrub_prot_addr = walk_q.addr[LOG_SLOT_W-1:0];
  assign scrub_gate_en = gate_en_q;
  assign scrub_prot_event = event_q;

  assign scrub_cfg_status.corrected = corrected_q;
  assign scrub_cfg_status.uncorrectable = uncorrectable_q;
  assign scrub_cfg_status.tmr_counts = tmr_count_q;
  assign scrub_cfg_status.cfg_crc = cfg_crc_q;
  assign scrub_xs_crc = cfg_crc_q;
  assign scrub_xs_crc_valid = cfg_crc_valid_q;
  assign scrub_cfg_status.pass_count = pass_q;

endmodule

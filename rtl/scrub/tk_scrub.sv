// Scrub engine for the configuration store
//
// A voted slot timer asks the store to scrub one word every eight cycles, and
// the walker steps through the shadow words, the active words and both
// coefficient banks, repeating a word whose step was dropped. The walker, the
// word counters and the CRC over the active words sit behind a clock gate that
// opens only in the response cycle, so the gated logic clocks one cycle in
// eight. TMR disagreement pulses last a single cycle, so they are counted on
// the free-running clock.
module tk_scrub
  import tk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only clear_counters concerns the scrub engine
    input host_cmd_t cfg_all_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [TMR_UNITS-1:0] all_scrub_tmr_err,
    output logic scrub_cfg_req,
    output logic [SCRUB_ADDR_W-1:0] scrub_cfg_addr,
    input scrub_rsp_t cfg_scrub_rsp,
    output scrub_status_t scrub_cfg_status,
    output fault_event_t scrub_prot_event,
    output logic scrub_gate_en
);

  localparam int unsigned SLOT_W = 3;
  localparam logic [SLOT_W-1:0] SLOT_REQ = '0;
  localparam logic [SLOT_W-1:0] SLOT_RSP = SLOT_W'(1);

  typedef logic [SCRUB_ADDR_W-1:0] scrub_addr_t;

  localparam scrub_addr_t SHADOW_FIRST = scrub_addr_t'(SCRUB_SHADOW_BASE);
  localparam scrub_addr_t SHADOW_LAST = scrub_addr_t'(SCRUB_SHADOW_BASE + CFG_REGS - 1);
  localparam scrub_addr_t ACTIVE_FIRST = scrub_addr_t'(SCRUB_ACTIVE_BASE);
  localparam scrub_addr_t ACTIVE_LAST = scrub_addr_t'(SCRUB_ACTIVE_BASE + CFG_REGS - 1);
  localparam scrub_addr_t COEF_FIRST = scrub_addr_t'(SCRUB_COEF_BASE);
  localparam scrub_addr_t COEF_LAST = scrub_addr_t'(SCRUB_COEF_BASE + COEF_BANKS * COEF_WORDS - 1);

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

  function automatic scrub_addr_t walk_next(input scrub_addr_t addr);
    if (addr >= COEF_LAST) begin
      return SHADOW_FIRST;
    end else if (addr == SHADOW_LAST) begin
      return ACTIVE_FIRST;
    end else if (addr == ACTIVE_LAST) begin
      return COEF_FIRST;
    end
    return addr + 1'b1;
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
  logic step_req;
  logic step_rsp;

  assign step_req = (slot_q == SLOT_REQ);
  assign step_rsp = (slot_q == SLOT_RSP);

  // Gate enable, registered ahead of the response and clear cycles
  logic gate_en_q;
  logic clear_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_en_q <= 1'b0;
      clear_q   <= 1'b0;
    end else begin
      gate_en_q <= step_req | cfg_all_cmd.clear_counters;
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

  // Walker, gated
  scrub_addr_t walk_q;
  scrub_addr_t walk_d;

  /* verilator lint_off PINCONNECTEMPTY */  // no status nibble for the engine's own registers
  tk_tmr_reg #(
      .W(SCRUB_ADDR_W),
      .RESET(SHADOW_FIRST)
  ) u_walk (
      .clk(scrub_gclk),
      .rst_n(rst_n),
      .en(step_done),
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

  assign pass_end = step_done & (walk_q == COEF_LAST);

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
      if (step_corrected) begin
        corrected_q <= count_up(corrected_q);
      end
      if (step_uncorrectable) begin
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
  logic [15:0] crc_in;
  logic [15:0] crc_out;
  logic crc_step;

  assign crc_step = step_done & (walk_q >= ACTIVE_FIRST) & (walk_q <= ACTIVE_LAST);
  assign crc_in   = (walk_q == ACTIVE_FIRST) ? CRC_INIT : crc_acc_q;
  assign crc_out  = crc_word(crc_in, cfg_scrub_rsp.data);

  always_ff @(posedge scrub_gclk or negedge rst_n) begin
    if (!rst_n) begin
      crc_acc_q <= CRC_INIT;
      cfg_crc_q <= '0;
    end else if (crc_step) begin
      crc_acc_q <= crc_out;
      if (walk_q == ACTIVE_LAST) begin
        cfg_crc_q <= crc_out;
      end
    end
  end

  // Double-error event, on the free clock so that it lasts one cycle
  fault_event_t event_q;
  store_e event_store;

  assign event_store = (walk_q >= COEF_FIRST) ? STORE_COEF : STORE_CFG;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_q <= '0;
    end else begin
      event_q.valid <= step_uncorrectable;
      event_q.code <= step_uncorrectable ? FLT_STORE_DED : FLT_NONE;
      event_q.channel <= FAULT_CH_NONE;
      // The engine cannot tell which coefficient bank is active, so bit 13
      // stays 0 here and the store's own event carries it.
      event_q.value <= step_uncorrectable ? {event_store, 1'b0, 6'd0, walk_q} : '0;
    end
  end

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
  assign scrub_cfg_req = step_req;
  assign scrub_cfg_addr = walk_q;
  assign scrub_gate_en = gate_en_q;
  assign scrub_prot_event = event_q;

  assign scrub_cfg_status.corrected = corrected_q;
  assign scrub_cfg_status.uncorrectable = uncorrectable_q;
  assign scrub_cfg_status.tmr_counts = tmr_count_q;
  assign scrub_cfg_status.cfg_crc = cfg_crc_q;
  assign scrub_cfg_status.pass_count = pass_q;

endmodule

// Scrub port and store error events
//
// A scrub request names one word of the shadow, active or coefficient store.
// In the request cycle the word's decoder output is taken and, unless it is
// uncorrectable, written back re-encoded. A host write to the same word or a
// commit copy (for the active words) in that cycle wins, and the step is
// reported as dropped so that the scrub engine retries it. Double errors seen
// here or on the loop's coefficient read port become FLT_STORE_DED events.
module tk_cfg_scrub_port
  import tk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Scrub request
    input logic scrub_cfg_req,
    input logic [SCRUB_ADDR_W-1:0] scrub_cfg_addr,

    // Competing writes in the request cycle
    input logic host_shadow_we,
    input logic [CFG_IDX_W-1:0] host_shadow_idx,
    input logic host_coef_we,
    input logic host_coef_bank,
    input coef_addr_t host_coef_word,
    input logic commit_cycle,

    // Decoded words
    input reg_word_t [CFG_REGS-1:0] shadow_data,
    input logic [CFG_REGS-1:0] shadow_corrected,
    input logic [CFG_REGS-1:0] shadow_uncorrectable,
    input reg_word_t [CFG_REGS-1:0] active_data,
    input logic [CFG_REGS-1:0] active_corrected,
    input logic [CFG_REGS-1:0] active_uncorrectable,
    input coef_t [COEF_BANKS*COEF_WORDS-1:0] coef_data,
    input logic [COEF_BANKS*COEF_WORDS-1:0] coef_corrected,
    input logic [COEF_BANKS*COEF_WORDS-1:0] coef_uncorrectable,

    // Loop read port double error
    input logic active_bank,
    input logic coef_read_ded,
    input coef_addr_t vloop_cfg_coef_addr,

    // Write-back
    output logic scrub_shadow_we,
    output logic scrub_active_we,
    output logic scrub_coef_we,
    output logic [CFG_IDX_W-1:0] scrub_idx,
    output logic [COEF_ADDR_W:0] scrub_coef_idx,

    output scrub_rsp_t   cfg_scrub_rsp,
    output fault_event_t cfg_prot_event,
    output logic events_tmr_err
);

  // Address decode
  localparam logic [CFG_IDX_W-1:0] WORD_LIMIT = CFG_IDX_W'(CFG_REGS);

  logic target_shadow;
  logic target_active;
  logic target_coef;

  assign scrub_idx = scrub_cfg_addr[CFG_IDX_W-1:0];
  assign scrub_coef_idx = scrub_cfg_addr[COEF_ADDR_W:0];

  assign target_shadow = (scrub_cfg_addr[6:5] == 2'b00) && (scrub_idx < WORD_LIMIT);
  assign target_active = (scrub_cfg_addr[6:5] == 2'b01) && (scrub_idx < WORD_LIMIT);
  assign target_coef = scrub_cfg_addr[6:4] == 3'b100;

  // We pad the arrays to the whole index range so that no select can read
  // past the end. The padding reads zero.
  localparam int unsigned INDEX_SPAN = 1 << CFG_IDX_W;

  reg_word_t [INDEX_SPAN-1:0] shadow_span;
  reg_word_t [INDEX_SPAN-1:0] active_span;
  logic [INDEX_SPAN-1:0] shadow_corrected_span;
  logic [INDEX_SPAN-1:0] shadow_uncorrectable_span;
  logic [INDEX_SPAN-1:0] active_corrected_span;
  logic [INDEX_SPAN-1:0] active_uncorrectable_span;

  assign shadow_span = (INDEX_SPAN * REG_W)'(shadow_data);
  assign active_span = (INDEX_SPAN * REG_W)'(active_data);
  assign shadow_corrected_span = INDEX_SPAN'(shadow_corrected);
  assign shadow_uncorrectable_span = INDEX_SPAN'(shadow_uncorrectable);
  assign active_corrected_span = INDEX_SPAN'(active_corrected);
  assign active_uncorrectable_span = INDEX_SPAN'(active_uncorrectable);

  // Word under scrub
  logic conflict;
  logic word_corrected;
  logic word_uncorrectable;
  reg_word_t word_data;

  always_comb begin
    conflict = 1'b0;
    word_corrected = 1'b0;
    word_uncorrectable = 1'b0;
    word_data = '0;
    if (target_shadow) begin
      conflict = host_shadow_we && (host_shadow_idx == scrub_idx);
      word_corrected = shadow_corrected_span[scrub_idx];
      word_uncorrectable = shadow_uncorrectable_span[scrub_idx];
      word_data = shadow_span[scrub_idx];
    end else if (target_active) begin
      conflict = commit_cycle;
      word_corrected = active_corrected_span[scrub_idx];
      word_uncorrectable = active_uncorrectable_span[scrub_idx];
      word_data = active_span[scrub_idx];
    end else if (target_coef) begin
      conflict = host_coef_we && ({host_coef_bank, host_coef_word} == scrub_coef_idx);
      word_corrected = coef_corrected[scrub_coef_idx];
      word_uncorrectable = coef_uncorrectable[scrub_coef_idx];
      word_data = REG_W'($unsigned(coef_data[scrub_coef_idx]));
    end
  end

  logic step_done;
  logic step_dropped;
  logic write_back;

  assign step_dropped = scrub_cfg_req && conflict;
  assign step_done = scrub_cfg_req && !conflict;
  assign write_back = step_done && !word_uncorrectable;

  assign scrub_shadow_we = write_back && target_shadow;
  assign scrub_active_we = write_back && target_active;
  assign scrub_coef_we = write_back && target_coef;

  // Response
  scrub_rsp_t rsp_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_q <= '0;
    end else begin
      rsp_q.done <= step_done;
      rsp_q.dropped <= step_dropped;
      rsp_q.corrected <= step_done && word_corrected;
      rsp_q.uncorrectable <= step_done && word_uncorrectable;
      rsp_q.data <= step_done ? word_data : '0;
    end
  end

  assign cfg_scrub_rsp = rsp_q;

  // Double error events
  fault_event_t scrub_event;
  fault_event_t read_event;
  logic [SCRUB_ADDR_W-1:0] read_scrub_addr;

  assign read_scrub_addr = SCRUB_ADDR_W'(SCRUB_COEF_BASE) + SCRUB_ADDR_W'({active_bank, vloop_cfg_coef_addr});

  always_comb begin
    scrub_event = '0;
    scrub_event.valid = step_done && word_uncorrectable;
    scrub_event.code = FLT_STORE_DED;
    scrub_event.channel = FAULT_CH_NONE;
    scrub_event.value[15:14] = target_coef ? STORE_COEF : STORE_CFG;
    scrub_event.value[13] = target_coef && (scrub_cfg_addr[COEF_ADDR_W] == active_bank);
    scrub_event.value[SCRUB_ADDR_W-1:0] = scrub_cfg_addr;

    read_event = '0;
    read_event.valid = coef_read_ded;
    read_event.code = FLT_STORE_DED;
    read_event.channel = FAULT_CH_NONE;
    read_event.value[15:14] = STORE_COEF;
    read_event.value[13] = 1'b1;
    read_event.value[SCRUB_ADDR_W-1:0] = read_scrub_addr;
  end

  // Scrub events leave first, and a read-port event waits one cycle behind
  // one. Each source holds one event, and a newer one from the same source
  // replaces a held one that has not left yet. The held events and the port
  // are voted, so one upset cannot drop, change or invent a log entry.
  typedef struct packed {
    fault_event_t scrub_held;
    fault_event_t read_held;
    fault_event_t port;
  } event_regs_t;

  event_regs_t events_q;
  event_regs_t events_d;

  always_comb begin
    events_d.scrub_held = scrub_event;
    if (read_event.valid) begin
      events_d.read_held = read_event;
    end else if (!events_q.scrub_held.valid) begin
      events_d.read_held = '0;
    end else begin
      events_d.read_held = events_q.read_held;
    end
    if (events_q.scrub_held.valid) begin
      events_d.port = events_q.scrub_held;
    end else begin
      events_d.port = events_q.read_held;
    end
  end

  tk_tmr_reg #(
      .W($bits(event_regs_t)),
      .RESET('0)
  ) u_events (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(events_d),
      .q(events_q),
      .err(events_tmr_err)
  );

  assign cfg_prot_event = events_q.port;

endmodule

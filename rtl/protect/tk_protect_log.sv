// Fault log storage
//
// Entries are SECDED words in a one-port RAM used as a circular buffer, with
// the write pointer, fill count and overflow count voted. Each cycle the port
// goes to a log write first, then to a host read, and a scrub step only gets
// a cycle that neither uses. A host read that loses its first cycle to a write
// asks the event drain to hold for that cycle, so it waits at most one cycle.
// A scrub step holds the port for two cycles (read, then write back the
// corrected word), and it is dropped if a write or a host read takes either.
// The RAM has no reset, so after a reset a walk writes the empty word into
// every slot that holds no entry, in cycles nothing else wants, and only then
// are the empty slots scrubbed.
module tk_protect_log
  import tk_pkg::*;
#(
    parameter int unsigned LOG_DEPTH = LARGE_LOG_DEPTH
) (
    input logic clk,
    input logic rst_n,

    // Write port from the event drain
    input logic log_wr_valid,
    input log_entry_t log_wr_entry,

    // Host read
    input  log_rd_req_t cfg_prot_log_rd,
    output log_rd_rsp_t prot_cfg_log_rsp,

    // Scrub port
    input logic scrub_prot_req,
    input logic [LOG_SLOT_W-1:0] scrub_prot_addr,
    output scrub_rsp_t prot_scrub_rsp,

    output log_status_t log_status,
    output logic log_overflow,
    output logic log_drain_hold,
    output fault_event_t log_event,
    output logic log_tmr_err
);

  localparam int unsigned ADDR_W = $clog2(LOG_DEPTH);
  localparam int unsigned COUNT_W = ADDR_W + 1;

  typedef logic [ADDR_W-1:0] slot_t;
  typedef logic [LOG_CODE_W-1:0] log_code_t;

  if ((1 << ADDR_W) != LOG_DEPTH || LOG_DEPTH > (1 << LOG_SLOT_W)) begin : g_depth_check
    $error(
        "tk_protect_log: LOG_DEPTH %0d must be a power of two up to %0d", LOG_DEPTH, 1 << LOG_SLOT_W
    );
  end

  typedef struct packed {
    logic clear_done;
    slot_t clear_ptr;
    logic [15:0] overflow;
    logic [COUNT_W-1:0] count;
    slot_t wr_ptr;
  } pointers_t;

  // Pointers, voted
  pointers_t ptr_q;
  pointers_t ptr_d;
  logic full;

  assign full = ptr_q.count == COUNT_W'(LOG_DEPTH);

  logic clear_write;

  always_comb begin
    ptr_d = ptr_q;
    if (clear_write) begin
      ptr_d.clear_ptr  = ptr_q.clear_ptr + 1'b1;
      ptr_d.clear_done = ptr_q.clear_ptr == slot_t'(LOG_DEPTH - 1);
    end
    if (log_wr_valid) begin
      ptr_d.wr_ptr = ptr_q.wr_ptr + 1'b1;
      if (full) begin
        ptr_d.overflow = (ptr_q.overflow == '1) ? ptr_q.overflow : ptr_q.overflow + 1'b1;
      end else begin
        ptr_d.count = ptr_q.count + 1'b1;
      end
    end
  end

  logic ptr_err;
  logic event_err;

  tk_tmr_reg #(
      .W($bits(pointers_t)),
      .RESET('0)
  ) u_ptr_reg (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(ptr_d),
      .q(ptr_q),
      .err(ptr_err)
  );

  assign log_overflow = log_wr_valid && full;

  // A slot holds an entry when it is one of the count newest
  function automatic logic occupied(input logic [LOG_SLOT_W-1:0] slot, input slot_t wr_ptr,
                                    input logic [COUNT_W-1:0] count);
    slot_t age;
    age = wr_ptr - 1'b1 - slot_t'(slot);
    return ({1'b0, slot} < (LOG_SLOT_W + 1)'(LOG_DEPTH)) && (COUNT_W'(age) < count);
  endfunction

  // Port arbitration
  logic host_busy_q;
  logic host_issue;
  logic host_empty;
  logic scrub_busy_q;
  logic scrub_wants;
  logic scrub_issue;
  logic scrub_write_back;
  logic port_taken;

  assign host_issue = cfg_prot_log_rd.valid && !host_busy_q && !prot_cfg_log_rsp.ready &&
      !log_wr_valid;
  assign host_empty = !occupied(cfg_prot_log_rd.slot, ptr_q.wr_ptr, ptr_q.count);
  assign port_taken = log_wr_valid || host_issue;

  // A read held off by this cycle's write gets the next cycle
  assign log_drain_hold = cfg_prot_log_rd.valid && !host_busy_q && !prot_cfg_log_rsp.ready &&
      log_wr_valid;

  // An empty slot is scrubbed once the clearing walk has passed it
  logic scrub_in_range;
  logic scrub_occupied;
  logic scrub_cleared;

  assign scrub_in_range = {1'b0, scrub_prot_addr} < (LOG_SLOT_W + 1)'(LOG_DEPTH);
  assign scrub_occupied = occupied(scrub_prot_addr, ptr_q.wr_ptr, ptr_q.count);
  assign scrub_cleared = ptr_q.clear_done || (slot_t'(scrub_prot_addr) < ptr_q.clear_ptr);
  assign scrub_wants = scrub_prot_req && scrub_in_range && (scrub_occupied || scrub_cleared);
  assign scrub_issue = scrub_wants && !port_taken && !scrub_busy_q;

  // Clearing walk, in cycles that no other access takes
  logic clear_empty;

  assign clear_write = !ptr_q.clear_done && !port_taken && !scrub_issue && !scrub_busy_q;
  assign clear_empty = !occupied(LOG_SLOT_W'(ptr_q.clear_ptr), ptr_q.wr_ptr, ptr_q.count);

  // Decoded word of the read issued in the previous cycle
  log_code_t ram_rdata;
  log_entry_t read_entry;
  logic read_corrected;
  logic read_uncorrectable;

  tk_secded_dec #(
      .DATA_W(LOG_ENTRY_W)
  ) u_dec (
      .code(ram_rdata),
      .data(read_entry),
      .corrected(read_corrected),
      .uncorrectable(read_uncorrectable)
  );

  // The write back takes every second scrub cycle that the port leaves free.
  // A double error in an occupied slot is written back as it was read, which
  // leaves the word unchanged, and in an empty slot as the empty word. The
  // enables therefore never wait for the decoder, because the SRAM macro's
  // read data comes late in the cycle.
  logic scrub_empty_q;
  logic scrub_keep_word;

  assign scrub_write_back = scrub_busy_q && !port_taken;
  assign scrub_keep_word  = scrub_write_back && read_uncorrectable && !scrub_empty_q;

  // RAM port
  slot_t scrub_slot_q;
  slot_t ram_addr;
  log_entry_t ram_wentry;
  log_code_t ram_wdata;
  logic ram_en;
  logic ram_we;

  always_comb begin
    ram_addr = scrub_slot_q;
    if (log_wr_valid) begin
      ram_addr = ptr_q.wr_ptr;
    end else if (host_issue) begin
      ram_addr = slot_t'(cfg_prot_log_rd.slot);
    end else if (scrub_issue) begin
      ram_addr = slot_t'(scrub_prot_addr);
    end else if (clear_write) begin
      ram_addr = ptr_q.clear_ptr;
    end
  end

  always_comb begin
    if (log_wr_valid) begin
      ram_wentry = log_wr_entry;
    end else if (scrub_write_back && !read_uncorrectable) begin
      ram_wentry = read_entry;
    end else begin
      ram_wentry = '0;
    end
  end

  assign ram_en = port_taken || scrub_issue || scrub_write_back || (clear_write && clear_empty);
  assign ram_we = log_wr_valid || scrub_write_back || (clear_write && clear_empty);

  log_code_t ram_wcode;

  tk_secded_enc #(
      .DATA_W(LOG_ENTRY_W)
  ) u_enc (
      .data(ram_wentry),
      .code(ram_wcode)
  );

  assign ram_wdata = scrub_keep_word ? ram_rdata : ram_wcode;

  tk_ram_1p #(
      .WIDTH(LOG_CODE_W),
      .DEPTH(LOG_DEPTH)
  ) u_ram (
      .clk(clk),
      .en(ram_en),
      .we(ram_we),
      .addr(ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // Host read answer, one cycle after the RAM read
  logic host_empty_q;
  logic host_word_q;
  logic [LOG_SLOT_W-1:0] host_slot_q;
  log_rd_rsp_t rsp_q;
  reg_word_t word_data;

  always_comb begin
    if (host_word_q) begin
      word_data = '0;
      word_data[31] = read_uncorrectable;
      word_data[24:20] = read_entry.code;
      word_data[19:16] = read_entry.channel;
      word_data[15:0] = read_entry.value;
    end else begin
      word_data = read_entry.timestamp;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_busy_q <= 1'b0;
      host_empty_q <= 1'b0;
      host_word_q <= 1'b0;
      host_slot_q <= '0;
      rsp_q <= '0;
    end else begin
      host_busy_q <= host_issue;
      if (host_issue) begin
        host_empty_q <= host_empty;
        host_word_q  <= cfg_prot_log_rd.word;
        host_slot_q  <= cfg_prot_log_rd.slot;
      end
      rsp_q.ready <= host_busy_q;
      rsp_q.data  <= (host_busy_q && !host_empty_q) ? word_data : '0;
    end
  end

  assign prot_cfg_log_rsp = rsp_q;

  // Scrub step, answered two cycles after the request
  logic scrub_skip_q;
  logic scrub_drop_q;
  scrub_rsp_t scrub_rsp_q;
  logic scrub_done;
  logic scrub_repaired;

  assign scrub_done = scrub_busy_q && !port_taken;
  assign scrub_repaired = read_corrected || (scrub_empty_q && read_uncorrectable);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_busy_q  <= 1'b0;
      scrub_empty_q <= 1'b0;
      scrub_skip_q  <= 1'b0;
      scrub_drop_q  <= 1'b0;
      scrub_slot_q  <= '0;
      scrub_rsp_q   <= '0;
    end else begin
      scrub_busy_q <= scrub_issue;
      scrub_skip_q <= scrub_prot_req && !scrub_wants;
      scrub_drop_q <= scrub_wants && (port_taken || scrub_busy_q);
      if (scrub_issue) begin
        scrub_slot_q  <= slot_t'(scrub_prot_addr);
        scrub_empty_q <= !scrub_occupied;
      end
      scrub_rsp_q <= '0;
      scrub_rsp_q.done <= scrub_skip_q || scrub_done;
      scrub_rsp_q.dropped <= scrub_drop_q || (scrub_busy_q && port_taken);
      scrub_rsp_q.corrected <= scrub_done && scrub_repaired;
      scrub_rsp_q.uncorrectable <= scrub_done && read_uncorrectable && !scrub_empty_q;
    end
  end

  assign prot_scrub_rsp = scrub_rsp_q;

  // Double errors on a host read or a scrub step
  logic host_ded;
  logic scrub_ded;
  logic [LOG_SLOT_W-1:0] ded_slot;
  fault_event_t event_q;
  fault_event_t event_d;

  always_comb begin
    event_d = '0;
    if (host_ded || scrub_ded) begin
      event_d.valid = 1'b1;
      event_d.code = FLT_STORE_DED;
      event_d.channel = FAULT_CH_NONE;
      event_d.value = {STORE_LOG, 8'd0, ded_slot};
    end
  end

  assign host_ded  = host_busy_q && !host_empty_q && read_uncorrectable;
  assign scrub_ded = scrub_done && read_uncorrectable && !scrub_empty_q;
  assign ded_slot  = host_busy_q ? host_slot_q : LOG_SLOT_W'(scrub_slot_q);

  // Voted, so that one upset cannot drop or invent a log entry
  tk_tmr_reg #(
      .W(FAULT_EVENT_W),
      .RESET('0)
  ) u_event_reg (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(event_d),
      .q(event_q),
      .err(event_err)
  );

  assign log_event = event_q;
  assign log_tmr_err = ptr_err || event_err;

  assign log_status.overflow = ptr_q.overflow;
  assign log_status.count = 8'(ptr_q.count);
  assign log_status.wr_ptr = 8'(ptr_q.wr_ptr);

endmodule

// APB4 front end of the configuration unit
//
// A transfer is decided in the cycle its setup phase is seen and completes in
// the next cycle, so the bus runs with zero wait states and registered
// PREADY, PSLVERR and PRDATA. A shadow or coefficient write seen while a
// commit is pending stays in the wait state and is decided again every cycle
// until the copy is done. A telemetry read waits two cycles for the read port,
// and a fault log read waits until protection answers. The write strobes to
// the stores fire in the deciding cycle.
module tk_cfg_apb
  import tk_pkg::*;
#(
    parameter int unsigned NUM_CH = LARGE_NUM_CH,
    parameter int unsigned LOG_DEPTH = LARGE_LOG_DEPTH
) (
    input logic clk,
    input logic rst_n,

    // APB4 slave
    input logic psel,
    /* verilator lint_off UNUSEDSIGNAL */  // decided on PSEL alone, so a transfer held over reset is served
    input logic penable,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic pwrite,
    input apb_addr_t paddr,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    output logic [31:0] prdata,
    output logic pready,
    output logic pslverr,

    // Store and commit state
    input logic commit_pending,
    input logic rail_running,
    input logic active_bank,
    input reg_word_t read_data,

    // Telemetry and fault log read ports
    output logic cfg_telem_rd,
    output telem_addr_t cfg_telem_addr,
    output log_rd_req_t cfg_prot_log_rd,
    input logic log_ready,

    // Host write strobes, valid in the deciding cycle
    output logic host_shadow_we,
    output logic [CFG_IDX_W-1:0] host_shadow_idx,
    output logic host_coef_we,
    output logic host_coef_bank,
    output coef_addr_t host_coef_word,
    output reg_word_t host_wdata,
    output reg_word_t host_byte_mask,
    output logic host_commit_req,
    output logic host_cmd_we,
    output logic host_fault_clear_we,

    output logic apb_tmr_err
);

  typedef enum logic [1:0] {
    APB_IDLE = 2'd0,
    APB_WAIT = 2'd1,
    APB_DONE = 2'd2
  } apb_state_e;

  typedef struct packed {
    apb_state_e state;
    logic slverr;
  } apb_fsm_t;

  apb_fsm_t fsm_q;
  apb_fsm_t fsm_d;
  logic [31:0] prdata_q;

  // Address decode, byte lanes [1:0] ignored
  localparam logic [4:0] SHADOW_LIMIT = 5'(CFG_REGS);
  localparam logic [4:0] CHAN_LIMIT = 5'(NUM_CH);
  localparam apb_addr_t ADDR_ACTIVE_END = ADDR_ACTIVE_BASE + apb_addr_t'(4 * CFG_REGS);

  logic [4:0] window_idx;
  logic in_global;
  logic in_shadow;
  logic in_chan;
  logic in_active;
  logic in_coef;
  logic in_telem;
  logic in_log_slot;
  logic in_log_status;
  logic in_lost;
  logic in_xs_counts;
  logic mapped;
  logic writable;
  logic hold_write;

  // The shadow, channel and active windows all start 0x40 past a multiple of
  // 0x80, so one offset gives the index in each of them.
  assign window_idx = 5'((paddr - ADDR_CFG_BASE) >> 2);

  // The active window is 48 words long, so its upper half is cut off by
  // address rather than by the 5-bit index, which would wrap there.
  assign in_global = paddr < ADDR_CFG_BASE;
  assign in_shadow = (paddr >= ADDR_CFG_BASE) && (paddr < ADDR_CHAN_BASE) && (window_idx < SHADOW_LIMIT);
  assign in_chan = (paddr >= ADDR_CHAN_BASE) && (paddr < ADDR_ACTIVE_BASE) && (window_idx < CHAN_LIMIT);
  assign in_active = (paddr >= ADDR_ACTIVE_BASE) && (paddr < ADDR_ACTIVE_END);
  assign in_coef = (paddr[APB_ADDR_W-1:7] == ADDR_COEF_BASE[APB_ADDR_W-1:7]) && !paddr[5];

  assign in_telem = paddr[APB_ADDR_W-1:7] == ADDR_TELEM_BASE[APB_ADDR_W-1:7];
  assign in_log_slot = (paddr[APB_ADDR_W-1:9] == ADDR_LOG_BASE[APB_ADDR_W-1:9])
      && ({1'b0, paddr[8:3]} < (LOG_SLOT_W + 1)'(LOG_DEPTH));
  assign in_log_status = paddr[APB_ADDR_W-1:2] == ADDR_LOG_STATUS[APB_ADDR_W-1:2];
  assign in_lost = (paddr[APB_ADDR_W-1:2] >= ADDR_LOST_EVENTS[APB_ADDR_W-1:2])
      && (paddr[APB_ADDR_W-1:2] < ADDR_LOST_EVENTS[APB_ADDR_W-1:2] + (APB_ADDR_W - 2)'(LOST_WORDS));
  assign in_xs_counts = (paddr[APB_ADDR_W-1:2] == ADDR_XS_ERRORS[APB_ADDR_W-1:2])
      || (paddr[APB_ADDR_W-1:2] == ADDR_XS_COUNTS[APB_ADDR_W-1:2]);

  assign mapped = in_global || in_shadow || in_chan || in_active || in_coef || in_telem
      || in_log_slot || in_log_status || in_lost || in_xs_counts;

  always_comb begin
    writable = 1'b0;
    if (in_shadow) begin
      writable = 1'b1;
    end else if (in_coef) begin
      writable = !(rail_running && (paddr[6] == active_bank));
    end else if (in_global) begin
      writable = (paddr[5:2] == ADDR_COMMIT[5:2])
          || (paddr[5:2] == ADDR_CMD[5:2])
          || (paddr[5:2] == ADDR_FAULT_STATUS[5:2]);
    end
  end

  assign hold_write = pwrite && commit_pending && (in_shadow || in_coef);

  // Read port handshakes
  logic telem_rd_q;
  logic telem_ready_q;
  telem_addr_t telem_addr_q;
  logic hold_read;
  log_rd_req_t log_rd_q;

  assign hold_read = !pwrite && ((in_telem && !telem_ready_q) || (in_log_slot && !log_ready));

  // Transfer decision
  logic decide;
  logic complete;
  logic access_error;

  assign decide = psel && ((fsm_q.state == APB_IDLE) || (fsm_q.state == APB_WAIT));
  assign complete = decide && !hold_write && !hold_read;
  assign access_error = !mapped || (pwrite && !writable);

  always_comb begin
    fsm_d = fsm_q;
    case (fsm_q.state)
      APB_IDLE, APB_WAIT: begin
        if (!psel) begin
          fsm_d = '{state: APB_IDLE, slverr: 1'b0};
        end else if (hold_write || hold_read) begin
          fsm_d = '{state: APB_WAIT, slverr: 1'b0};
        end else begin
          fsm_d = '{state: APB_DONE, slverr: access_error};
        end
      end
      default: begin
        fsm_d = '{state: APB_IDLE, slverr: 1'b0};
      end
    endcase
  end

  tk_tmr_reg #(
      .W($bits(apb_fsm_t)),
      .RESET('0)
  ) u_fsm (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(fsm_d),
      .q(fsm_q),
      .err(apb_tmr_err)
  );

  // Response flops, loaded from the next state so that every APB output is a flop
  logic pready_q;
  logic pslverr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prdata_q  <= '0;
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
    end else begin
      prdata_q  <= (complete && !pwrite && !access_error) ? read_data : '0;
      pready_q  <= fsm_d.state == APB_DONE;
      pslverr_q <= (fsm_d.state == APB_DONE) && fsm_d.slverr;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      telem_rd_q <= 1'b0;
      telem_ready_q <= 1'b0;
      telem_addr_q <= '0;
      log_rd_q <= '0;
    end else begin
      telem_rd_q <= decide && !pwrite && in_telem && !telem_rd_q && !telem_ready_q;
      telem_ready_q <= telem_rd_q;
      telem_addr_q <= paddr[6:2];
      log_rd_q.valid <= decide && !pwrite && in_log_slot && !log_ready;
      log_rd_q.slot <= paddr[8:3];
      log_rd_q.word <= paddr[2];
    end
  end

  assign cfg_telem_rd = telem_rd_q;
  assign cfg_telem_addr = telem_addr_q;
  assign cfg_prot_log_rd = log_rd_q;

  assign prdata = prdata_q;
  assign pready = pready_q;
  assign pslverr = pslverr_q;

  // Write strobes
  logic write_ok;

  assign write_ok = complete && pwrite && !access_error;

  for (genvar b = 0; b < 4; b++) begin : g_byte_mask
    assign host_byte_mask[8*b+:8] = {8{pstrb[b]}};
  end

  assign host_wdata = pwdata;
  assign host_shadow_we = write_ok && in_shadow;
  assign host_shadow_idx = window_idx;
  assign host_coef_we = write_ok && in_coef;
  assign host_coef_bank = paddr[6];
  assign host_coef_word = paddr[4:2];
  assign host_commit_req = write_ok && in_global && (paddr[5:2] == ADDR_COMMIT[5:2])
      && pstrb[0] && pwdata[0];
  assign host_cmd_we = write_ok && in_global && (paddr[5:2] == ADDR_CMD[5:2]);
  assign host_fault_clear_we = write_ok && in_global && (paddr[5:2] == ADDR_FAULT_STATUS[5:2]);

endmodule

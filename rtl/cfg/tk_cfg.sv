// Configuration unit and host interface
//
// The APB4 slave writes shadow registers and both coefficient banks, and a
// commit copies the shadow words into the active words in the loop's next
// idle cycle. Every stored word is SECDED protected and has its own decoder,
// and the unit configs are registered from the decoded active words every
// cycle. The scrub engine repairs the stores through the scrub port, and host
// reads of telemetry and the fault log go out through their read ports.
module tk_cfg
  import tk_pkg::*;
#(
    parameter int unsigned NUM_CH = LARGE_NUM_CH,
    parameter int unsigned LOG_DEPTH = LARGE_LOG_DEPTH
) (
    input logic clk,
    input logic rst_n,

    // APB4 slave
    input logic psel,
    input logic penable,
    input logic pwrite,
    input apb_addr_t paddr,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    input logic [2:0] pprot,
    output logic [31:0] prdata,
    output logic pready,
    output logic pslverr,

    // Unit configs and host commands
    output cfg_vloop_t cfg_vloop_cfg,
    output cfg_transient_t cfg_trans_cfg,
    output cfg_balance_t cfg_bal_cfg,
    output cfg_dpwm_t cfg_dpwm_cfg,
    output cfg_phase_t cfg_pm_cfg,
    output cfg_seq_t cfg_seq_cfg,
    output cfg_protect_t cfg_prot_cfg,
    output cfg_telem_t cfg_telem_cfg,
    output cfg_redund_t cfg_xs_cfg,
    output host_cmd_t cfg_all_cmd,

    // Coefficient read port
    input logic vloop_cfg_coef_rd,
    input coef_addr_t vloop_cfg_coef_addr,
    output coef_t cfg_vloop_coef_data,
    input logic vloop_cfg_idle,

    // Scrub port and store events
    input logic scrub_cfg_req,
    input logic [SCRUB_ADDR_W-1:0] scrub_cfg_addr,
    output scrub_rsp_t cfg_scrub_rsp,
    output fault_event_t cfg_prot_event,

    // Telemetry and fault log read ports
    output logic cfg_telem_rd,
    output telem_addr_t cfg_telem_addr,
    input reg_word_t telem_cfg_data,
    output log_rd_req_t cfg_prot_log_rd,
    input log_rd_rsp_t prot_cfg_log_rsp,

    // Status readback
    input vloop_status_t vloop_cfg_status,
    input trans_status_t trans_cfg_status,
    input seq_status_t seq_all_status,
    input pm_status_t pm_cfg_status,
    input prot_status_t prot_cfg_status,
    input scrub_status_t scrub_cfg_status,
    input itot_t bal_all_itotal,
    input isense_t [NUM_CH-1:0] bal_all_iavg,
    input temp_t [NUM_CH-1:0] bal_all_temp,
    input role_e [NUM_CH-1:0] pm_all_role,
    input logic own_all_drive,
    input xs_status_t xs_cfg_status,

    output logic cfg_scrub_tmr_err
);

  localparam logic [FAULT_CODES-1:0] FAULT_BITS = {{(FAULT_CODES - 1) {1'b1}}, 1'b0};
  localparam logic [MAX_CH-1:0] CHANNEL_BITS = MAX_CH'((1 << NUM_CH) - 1);

  // PPROT accepted and ignored
  logic unused_pprot;

  assign unused_pprot = ^pprot;

  // Store state
  reg_word_t [CFG_REGS-1:0] shadow_data;
  logic [CFG_REGS-1:0] shadow_corrected;
  logic [CFG_REGS-1:0] shadow_uncorrectable;
  reg_word_t [CFG_REGS-1:0] active_data;
  logic [CFG_REGS-1:0] active_corrected;
  logic [CFG_REGS-1:0] active_uncorrectable;
  coef_t [COEF_BANKS*COEF_WORDS-1:0] coef_data;
  logic [COEF_BANKS*COEF_WORDS-1:0] coef_corrected;
  logic [COEF_BANKS*COEF_WORDS-1:0] coef_uncorrectable;

  logic active_bank;
  logic rail_running;
  /* verilator lint_off UNUSEDSIGNAL */  // only bank_sel is needed here
  reg_ctrl_t active_ctrl;
  /* verilator lint_on UNUSEDSIGNAL */

  assign active_ctrl = reg_ctrl_t'(active_data[REG_CTRL]);
  assign active_bank = active_ctrl.bank_sel;
  assign rail_running = !((seq_all_status.state == SEQ_OFF)
      || (seq_all_status.state == SEQ_LATCHED)
      || (seq_all_status.state == SEQ_STANDBY));

  // Host interface
  reg_word_t read_data;
  logic commit_pending;
  logic commit_error;
  logic commit_cycle;
  logic commit_copy;

  logic host_shadow_we;
  logic [CFG_IDX_W-1:0] host_shadow_idx;
  logic host_coef_we;
  logic host_coef_bank;
  coef_addr_t host_coef_word;
  reg_word_t host_wdata;
  reg_word_t host_byte_mask;
  logic host_commit_req;
  logic host_cmd_we;
  logic host_fault_clear_we;
  logic apb_tmr_err;
  logic commit_tmr_err;
  logic port_tmr_err;

  tk_cfg_apb #(
      .NUM_CH(NUM_CH),
      .LOG_DEPTH(LOG_DEPTH)
  ) u_apb (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .commit_pending(commit_pending),
      .rail_running(rail_running),
      .active_bank(active_bank),
      .read_data(read_data),
      .cfg_telem_rd(cfg_telem_rd),
      .cfg_telem_addr(cfg_telem_addr),
      .cfg_prot_log_rd(cfg_prot_log_rd),
      .log_ready(prot_cfg_log_rsp.ready),
      .host_shadow_we(host_shadow_we),
      .host_shadow_idx(host_shadow_idx),
      .host_coef_we(host_coef_we),
      .host_coef_bank(host_coef_bank),
      .host_coef_word(host_coef_word),
      .host_wdata(host_wdata),
      .host_byte_mask(host_byte_mask),
      .host_commit_req(host_commit_req),
      .host_cmd_we(host_cmd_we),
      .host_fault_clear_we(host_fault_clear_we),
      .apb_tmr_err(apb_tmr_err)
  );

  tk_cfg_readback #(
      .NUM_CH(NUM_CH),
      .LOG_DEPTH(LOG_DEPTH)
  ) u_readback (
      .paddr(paddr),
      .shadow_data(shadow_data),
      .active_data(active_data),
      .coef_data(coef_data),
      .commit_pending(commit_pending),
      .commit_error(commit_error),
      .rail_running(rail_running),
      .active_bank(active_bank),
      .vloop_cfg_status(vloop_cfg_status),
      .trans_cfg_status(trans_cfg_status),
      .seq_all_status(seq_all_status),
      .pm_cfg_status(pm_cfg_status),
      .prot_cfg_status(prot_cfg_status),
      .scrub_cfg_status(scrub_cfg_status),
      .bal_all_itotal(bal_all_itotal),
      .bal_all_iavg(bal_all_iavg),
      .bal_all_temp(bal_all_temp),
      .pm_all_role(pm_all_role),
      .own_all_drive(own_all_drive),
      .xs_cfg_status(xs_cfg_status),
      .telem_cfg_data(telem_cfg_data),
      .log_data(prot_cfg_log_rsp.data),
      .read_data(read_data)
  );

  // Commit
  tk_cfg_commit u_commit (
      .clk(clk),
      .rst_n(rst_n),
      .host_commit_req(host_commit_req),
      .vloop_cfg_idle(vloop_cfg_idle),
      .shadow_any_ded(|shadow_uncorrectable),
      .commit_pending(commit_pending),
      .commit_error(commit_error),
      .commit_cycle(commit_cycle),
      .commit_copy(commit_copy),
      .commit_tmr_err(commit_tmr_err)
  );

  // Stores
  logic scrub_shadow_we;
  logic scrub_active_we;
  logic scrub_coef_we;
  logic [CFG_IDX_W-1:0] scrub_idx;
  logic [COEF_ADDR_W:0] scrub_coef_idx;
  logic coef_read_ded;

  tk_cfg_regs #(
      .NUM_CH(NUM_CH)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .host_shadow_we(host_shadow_we),
      .host_shadow_idx(host_shadow_idx),
      .host_wdata(host_wdata),
      .host_byte_mask(host_byte_mask),
      .commit_copy(commit_copy),
      .scrub_shadow_we(scrub_shadow_we),
      .scrub_active_we(scrub_active_we),
      .scrub_idx(scrub_idx),
      .shadow_data(shadow_data),
      .shadow_corrected(shadow_corrected),
      .shadow_uncorrectable(shadow_uncorrectable),
      .active_data(active_data),
      .active_corrected(active_corrected),
      .active_uncorrectable(active_uncorrectable)
  );

  tk_cfg_coef u_coef (
      .clk(clk),
      .rst_n(rst_n),
      .host_coef_we(host_coef_we),
      .host_coef_bank(host_coef_bank),
      .host_coef_word(host_coef_word),
      .host_wdata(host_wdata[COEF_W-1:0]),
      .host_byte_mask(host_byte_mask[COEF_W-1:0]),
      .scrub_coef_we(scrub_coef_we),
      .scrub_coef_idx(scrub_coef_idx),
      .active_bank(active_bank),
      .vloop_cfg_coef_rd(vloop_cfg_coef_rd),
      .vloop_cfg_coef_addr(vloop_cfg_coef_addr),
      .cfg_vloop_coef_data(cfg_vloop_coef_data),
      .coef_read_ded(coef_read_ded),
      .coef_data(coef_data),
      .coef_corrected(coef_corrected),
      .coef_uncorrectable(coef_uncorrectable)
  );

  tk_cfg_scrub_port u_scrub_port (
      .clk(clk),
      .rst_n(rst_n),
      .scrub_cfg_req(scrub_cfg_req),
      .scrub_cfg_addr(scrub_cfg_addr),
      .host_shadow_we(host_shadow_we),
      .host_shadow_idx(host_shadow_idx),
      .host_coef_we(host_coef_we),
      .host_coef_bank(host_coef_bank),
      .host_coef_word(host_coef_word),
      .commit_cycle(commit_cycle),
      .shadow_data(shadow_data),
      .shadow_corrected(shadow_corrected),
      .shadow_uncorrectable(shadow_uncorrectable),
      .active_data(active_data),
      .active_corrected(active_corrected),
      .active_uncorrectable(active_uncorrectable),
      .coef_data(coef_data),
      .coef_corrected(coef_corrected),
      .coef_uncorrectable(coef_uncorrectable),
      .active_bank(active_bank),
      .coef_read_ded(coef_read_ded),
      .vloop_cfg_coef_addr(vloop_cfg_coef_addr),
      .scrub_shadow_we(scrub_shadow_we),
      .scrub_active_we(scrub_active_we),
      .scrub_coef_we(scrub_coef_we),
      .scrub_idx(scrub_idx),
      .scrub_coef_idx(scrub_coef_idx),
      .cfg_scrub_rsp(cfg_scrub_rsp),
      .cfg_prot_event(cfg_prot_event),
      .events_tmr_err(port_tmr_err)
  );

  // Unit configs
  tk_cfg_unpack #(
      .NUM_CH(NUM_CH)
  ) u_unpack (
      .clk(clk),
      .rst_n(rst_n),
      .active_data(active_data),
      .cfg_vloop_cfg(cfg_vloop_cfg),
      .cfg_trans_cfg(cfg_trans_cfg),
      .cfg_bal_cfg(cfg_bal_cfg),
      .cfg_dpwm_cfg(cfg_dpwm_cfg),
      .cfg_pm_cfg(cfg_pm_cfg),
      .cfg_seq_cfg(cfg_seq_cfg),
      .cfg_prot_cfg(cfg_prot_cfg),
      .cfg_telem_cfg(cfg_telem_cfg),
      .cfg_xs_cfg(cfg_xs_cfg)
  );

  // Host command pulses
  /* verilator lint_off UNUSEDSIGNAL */  // bits above the fault codes are reserved
  reg_word_t host_written;
  /* verilator lint_on UNUSEDSIGNAL */
  host_cmd_t cmd_q;

  assign host_written = host_wdata & host_byte_mask;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_q <= '0;
    end else begin
      cmd_q <= '0;
      if (host_cmd_we) begin
        cmd_q.clear_latch <= host_written[0];
        cmd_q.handover <= host_written[1];
        cmd_q.clear_counters <= host_written[2];
        cmd_q.clear_telem <= host_written[3];
        cmd_q.clear_retired <= host_written[15:8] & CHANNEL_BITS;
      end
      if (host_fault_clear_we) begin
        cmd_q.fault_clear <= host_written[FAULT_CODES-1:0] & FAULT_BITS;
      end
    end
  end

  assign cfg_all_cmd = cmd_q;

  // Voted register disagreement
  logic tmr_err_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tmr_err_q <= 1'b0;
    end else begin
      tmr_err_q <= apb_tmr_err || commit_tmr_err || port_tmr_err;
    end
  end

  assign cfg_scrub_tmr_err = tmr_err_q;

endmodule

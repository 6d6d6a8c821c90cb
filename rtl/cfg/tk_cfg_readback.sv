// Host read data for every mapped address
module tk_cfg_readback
  import tk_pkg::*;
#(
    parameter int unsigned NUM_CH = LARGE_NUM_CH,
    parameter int unsigned LOG_DEPTH = LARGE_LOG_DEPTH
) (
    input apb_addr_t paddr,

    // Stores
    input reg_word_t [CFG_REGS-1:0] shadow_data,
    input reg_word_t [CFG_REGS-1:0] active_data,
    input coef_t [COEF_BANKS*COEF_WORDS-1:0] coef_data,

    // Local state
    input logic commit_pending,
    input logic commit_error,
    input logic rail_running,
    input logic active_bank,

    // Unit status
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

    // Telemetry and fault log answers
    input reg_word_t telem_cfg_data,
    input reg_word_t log_data,

    output reg_word_t read_data
);

  localparam logic [15:0] ID_MAGIC = 16'h544b;
  localparam logic [7:0] ID_VERSION = 8'd1;
  localparam logic [FAULT_CODES-1:0] FAULT_BITS = {{(FAULT_CODES - 1) {1'b1}}, 1'b0};

  // The shadow, channel and active windows all start 0x40 past a multiple of
  // 0x80, so one offset gives the index in each of them.
  localparam logic [4:0] SHADOW_LIMIT = 5'(CFG_REGS);

  logic [4:0] window_idx;

  assign window_idx = 5'((paddr - ADDR_CFG_BASE) >> 2);

  // Global registers
  reg_word_t id_word;
  reg_word_t status_word;
  reg_word_t roles_word;

  assign id_word = {ID_MAGIC, ID_VERSION, 4'(NUM_CH), 4'($clog2(LOG_DEPTH))};

  always_comb begin
    status_word = '0;
    status_word[0] = commit_pending;
    status_word[1] = commit_error;
    status_word[2] = rail_running;
    status_word[3] = seq_all_status.pgood;
    status_word[4] = own_all_drive;
    status_word[7:5] = seq_all_status.state;
    status_word[11:8] = pm_cfg_status.n_active;
    status_word[13:12] = pm_cfg_status.mode;
    status_word[14] = active_bank;
    status_word[15] = prot_cfg_status.latched;
    status_word[19:16] = prot_cfg_status.retry_count;
    status_word[21:20] = pm_cfg_status.spares_left;
    status_word[22] = trans_cfg_status.allon_active;
    status_word[23] = trans_cfg_status.blank_active;
    status_word[24] = prot_cfg_status.ov_hold;
  end

  always_comb begin
    roles_word = '0;
    for (int k = 0; k < NUM_CH; k++) begin
      roles_word[4*k+:3] = pm_all_role[k];
    end
  end

  reg_word_t xs_word;

  always_comb begin
    xs_word = '0;
    xs_word[0] = xs_cfg_status.state.owner;
    xs_word[3:1] = xs_cfg_status.state.role;
    xs_word[4] = xs_cfg_status.state.peer_alive;
    xs_word[7:5] = xs_cfg_status.state.peer_role;
    xs_word[8] = xs_cfg_status.state.set_valid;
    xs_word[9] = xs_cfg_status.state.cfg_mismatch;
    xs_word[12:10] = xs_cfg_status.state.handover_result;
    xs_word[13] = xs_cfg_status.state.ctrl_id;
    xs_word[19:16] = xs_cfg_status.state.tmr_count;
  end

  reg_word_t global_word;

  always_comb begin
    global_word = '0;
    case (paddr[5:2])
      ADDR_ID[5:2]: global_word = id_word;
      ADDR_STATUS[5:2]: global_word = status_word;
      ADDR_FAULT_STATUS[5:2]: global_word = REG_W'(prot_cfg_status.fault_sticky & FAULT_BITS);
      ADDR_FAULT_RAW[5:2]: global_word = REG_W'(prot_cfg_status.fault_raw & FAULT_BITS);
      ADDR_STORE_STATUS[5:2]: begin
        global_word = {scrub_cfg_status.uncorrectable, scrub_cfg_status.corrected};
      end
      ADDR_TMR_STATUS[5:2]: global_word = scrub_cfg_status.tmr_counts;
      ADDR_ROLES[5:2]: global_word = roles_word;
      ADDR_LOOP_STATUS[5:2]: begin
        global_word = {
          vloop_cfg_status.sat_count,
          vloop_cfg_status.bank_active,
          vloop_cfg_status.busy,
          vloop_cfg_status.clamp_lo,
          vloop_cfg_status.clamp_hi,
          vloop_cfg_status.duty
        };
      end
      ADDR_VOUT_STATUS[5:2]: begin
        global_word = {6'd0, seq_all_status.vout_sensed, 6'd0, seq_all_status.ref_mv};
      end
      ADDR_IOUT_STATUS[5:2]: begin
        global_word = {trans_cfg_status.event_count, 3'd0, bal_all_itotal};
      end
      ADDR_PROT_STATUS[5:2]: begin
        global_word = {
          26'd0, prot_cfg_status.ov_hold, prot_cfg_status.latched, prot_cfg_status.retry_count
        };
      end
      ADDR_TIMESTAMP[5:2]: global_word = prot_cfg_status.timestamp;
      ADDR_XS_STATUS[5:2]: global_word = xs_word;
      ADDR_CFG_CRC[5:2]: global_word = {scrub_cfg_status.pass_count, scrub_cfg_status.cfg_crc};
      default: global_word = '0;
    endcase
  end

  // Channel status
  reg_word_t chan_word;

  always_comb begin
    chan_word = '0;
    for (int k = 0; k < NUM_CH; k++) begin
      if (window_idx == 5'(k)) begin
        chan_word = {5'd0, pm_all_role[k], bal_all_temp[k], 6'd0, bal_all_iavg[k]};
      end
    end
  end

  // Lost event counts, ten to a word
  reg_word_t lost_word;

  always_comb begin
    lost_word = '0;
    for (int w = 0; w < LOST_WORDS; w++) begin
      if (paddr[3:2] == 2'(w + 1)) begin
        lost_word = REG_W'(prot_cfg_status.lost[LOST_PER_WORD*w+:LOST_PER_WORD]);
      end
    end
  end

  // Window select
  always_comb begin
    read_data = '0;
    if (paddr < ADDR_CFG_BASE) begin
      read_data = global_word;
    end else if (paddr < ADDR_CHAN_BASE) begin
      if (window_idx < SHADOW_LIMIT) read_data = shadow_data[window_idx];
    end else if (paddr < ADDR_ACTIVE_BASE) begin
      read_data = chan_word;
    end else if (paddr < ADDR_COEF_BASE) begin
      if (window_idx < SHADOW_LIMIT) read_data = active_data[window_idx];
    end else if (paddr < ADDR_TELEM_BASE) begin
      read_data = REG_W'($unsigned(coef_data[{paddr[6], paddr[4:2]}]));
    end else if (paddr < ADDR_LOG_BASE) begin
      read_data = telem_cfg_data;
    end else if (paddr < ADDR_LOG_STATUS) begin
      read_data = log_data;
    end else if (paddr < ADDR_LOST_EVENTS) begin
      read_data = {
        prot_cfg_status.log.overflow, prot_cfg_status.log.count, prot_cfg_status.log.wr_ptr
      };
    end else if (paddr[APB_ADDR_W-1:2] == ADDR_XS_ERRORS[APB_ADDR_W-1:2]) begin
      read_data = xs_cfg_status.errors;
    end else if (paddr[APB_ADDR_W-1:2] == ADDR_XS_COUNTS[APB_ADDR_W-1:2]) begin
      read_data = xs_cfg_status.totals;
    end else begin
      read_data = lost_word;
    end
  end

endmodule

// Register model of the host interface

class tk_reg_model;

  int unsigned num_ch;
  reg_word_t shadow[CFG_REGS];
  reg_word_t active[CFG_REGS];
  logic [COEF_W-1:0] coef[COEF_BANKS][COEF_WORDS];
  bit coef_known[COEF_BANKS][COEF_WORDS];
  bit rail_running;

  function new(int unsigned num_ch);
    this.num_ch = num_ch;
    reset();
  endfunction

  function void reset();
    for (int i = 0; i < CFG_REGS; i++) begin
      shadow[i] = cfg_reset_value(i, num_ch);
      active[i] = shadow[i];
    end
    for (int w = 0; w < COEF_WORDS; w++) begin
      coef[0][w] = tk_coef_pkg::COEF_BANK0_RESET[w];
      coef[1][w] = tk_coef_pkg::COEF_BANK1_RESET[w];
      coef_known[0][w] = 1'b1;
      coef_known[1][w] = 1'b1;
    end
    rail_running = 1'b0;
  endfunction

  function logic [31:0] id_value();
    return num_ch == SMALL_NUM_CH ? 32'h544b_0144 : 32'h544b_0186;
  endfunction

  static function logic [31:0] strobe_mask(logic [3:0] strb);
    logic [31:0] mask;
    for (int b = 0; b < 4; b++) mask[8*b+:8] = {8{strb[b]}};
    return mask;
  endfunction

  function int active_bank();
    reg_ctrl_t ctrl;
    ctrl = active[REG_CTRL];
    return int'(ctrl.bank_sel);
  endfunction

  static function bit is_shadow(apb_addr_t addr, output int unsigned idx);
    idx = (int'(addr) - int'(ADDR_CFG_BASE)) / 4;
    return addr >= ADDR_CFG_BASE && addr < ADDR_CFG_BASE + 4 * CFG_REGS;
  endfunction

  static function bit is_active(apb_addr_t addr, output int unsigned idx);
    idx = (int'(addr) - int'(ADDR_ACTIVE_BASE)) / 4;
    return addr >= ADDR_ACTIVE_BASE && addr < ADDR_ACTIVE_BASE + 4 * CFG_REGS;
  endfunction

  static function bit is_coef(apb_addr_t addr, output int unsigned bank, output int unsigned word);
    int offset;
    offset = int'(addr) - int'(ADDR_COEF_BASE);
    bank   = offset / int'(ADDR_COEF_BANK_STRIDE);
    word   = (offset % int'(ADDR_COEF_BANK_STRIDE)) / 4;
    return offset >= 0 && bank < COEF_BANKS && word < COEF_WORDS;
  endfunction

  // Fault log slots of the build: 64 with eight channels, 16 with four
  function int unsigned log_depth();
    return num_ch == SMALL_NUM_CH ? SMALL_LOG_DEPTH : LARGE_LOG_DEPTH;
  endfunction

  // Addresses that answer PSLVERR whatever the access: unmapped, the channel status of missing
  // channels and the log slots past the build's depth
  function bit is_error_window(apb_addr_t addr);
    if (addr >= 12'h0b0 && addr <= 12'h0bf) return 1'b1;
    if (addr >= ADDR_CHAN_BASE && addr < ADDR_ACTIVE_BASE)
      return (addr - ADDR_CHAN_BASE) / 4 >= num_ch;
    if (addr >= 12'h1b0 && addr <= 12'h1ff) return 1'b1;
    if (addr >= 12'h220 && addr <= 12'h23f) return 1'b1;
    if (addr >= 12'h260 && addr <= 12'h2ff) return 1'b1;
    if (addr >= 12'h380 && addr <= 12'h3ff) return 1'b1;
    if (addr >= ADDR_LOG_BASE && addr < ADDR_LOG_STATUS)
      return (addr - ADDR_LOG_BASE) / 8 >= log_depth();
    if (is_xs_counter(addr)) return 1'b0;
    if (addr > ADDR_LOG_STATUS && addr < ADDR_LOST_EVENTS) return 1'b1;
    return addr >= ADDR_LOST_EVENTS + apb_addr_t'(4 * LOST_WORDS);
  endfunction

  static function bit is_telemetry(apb_addr_t addr);
    return addr >= ADDR_TELEM_BASE && addr <= 12'h37c;
  endfunction

  // XS_ERRORS and XS_COUNTS, decoded by word
  static function bit is_xs_counter(apb_addr_t addr);
    return addr[11:2] == ADDR_XS_ERRORS[11:2] || addr[11:2] == ADDR_XS_COUNTS[11:2];
  endfunction

  static function bit is_log(apb_addr_t addr);
    return addr >= ADDR_LOG_BASE && addr < ADDR_LOST_EVENTS + apb_addr_t'(4 * LOST_WORDS);
  endfunction

  // Status registers, telemetry and the fault log, which only the host may read
  function bit is_read_only(apb_addr_t addr);
    if (addr <= 12'h03c)
      return addr != ADDR_COMMIT && addr != ADDR_CMD && addr != ADDR_FAULT_STATUS;
    if (is_telemetry(addr) || is_log(addr) || is_xs_counter(addr)) return 1'b1;
    return addr >= ADDR_CHAN_BASE && addr < ADDR_ACTIVE_BASE;
  endfunction

  // Expected PSLVERR of a write, and the model update when it is accepted
  function bit write(apb_addr_t addr, logic [31:0] data, logic [3:0] strb);
    int unsigned idx;
    int unsigned bank;
    int unsigned word;
    logic [31:0] mask;
    logic [31:0] merged;
    addr[1:0] = 2'b00;
    mask = strobe_mask(strb);
    if (is_error_window(addr) || is_read_only(addr)) return 1'b1;
    if (is_shadow(addr, idx)) begin
      shadow[idx] = ((shadow[idx] & ~mask) | (data & mask)) & cfg_wmask(idx);
      return 1'b0;
    end
    if (is_active(addr, idx)) return 1'b1;
    if (is_coef(addr, bank, word)) begin
      if (rail_running && int'(bank) == active_bank()) return 1'b1;
      merged = (32'(coef[bank][word]) & ~mask) | (data & mask);
      coef[bank][word] = merged[COEF_W-1:0];
      return 1'b0;
    end
    if (addr == ADDR_COMMIT && data[0] && strb[0]) begin
      active = shadow;
    end
    return 1'b0;
  endfunction

  // Expected read value, with known low where the model does not predict the data
  function bit read(apb_addr_t addr, output logic [31:0] value, output bit known);
    int unsigned idx;
    int unsigned bank;
    int unsigned word;
    addr[1:0] = 2'b00;
    known = 1'b1;
    value = '0;
    if (is_error_window(addr)) return 1'b1;
    if (is_shadow(addr, idx)) value = shadow[idx];
    else if (is_active(addr, idx)) value = active[idx];
    else if (is_coef(addr, bank, word)) begin
      value = 32'(coef[bank][word]);
      known = coef_known[bank][word];
    end else if (addr == ADDR_ID) value = id_value();
    else if (addr == ADDR_COMMIT || addr == ADDR_CMD) value = '0;
    else known = 1'b0;
    return 1'b0;
  endfunction

  function reg_word_t get(int unsigned idx);
    return shadow[idx];
  endfunction

endclass

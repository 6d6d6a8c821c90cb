// Register model, APB driver and scoreboard of the configuration unit testbench
package tk_cfg_tb_pkg;
  import tk_pkg::*;
  import tk_coef_pkg::*;

  typedef enum int {
    REGION_GLOBAL,
    REGION_SHADOW,
    REGION_CHAN,
    REGION_ACTIVE,
    REGION_COEF,
    REGION_TELEM,
    REGION_LOG,
    REGION_LOG_STATUS,
    REGION_LOST,
    REGION_XS_ERRORS,
    REGION_XS_COUNTS,
    REGION_NONE
  } region_e;

  // Answers of the telemetry and fault log stand-ins, so the scoreboard can
  // tell which word the unit passed on
  function automatic bit [31:0] telem_answer(bit [4:0] index);
    return {8'h7e, 3'd0, index, 16'(index * 16'd2477 + 16'd91)};
  endfunction

  function automatic bit [31:0] log_answer(bit [5:0] slot, bit word);
    return {word, 5'd0, slot, 20'(slot * 20'd40503 + 20'(word) * 20'd777)};
  endfunction

  typedef enum int {
    UPSET_NONE   = 0,
    UPSET_SINGLE = 1,
    UPSET_DOUBLE = 2
  } upset_e;

  // Configuration registers in the register description
  localparam int NUM_REGS = 28;

  // Register model, written from the register description
  class cfg_model;
    int num_ch;
    int log_depth;
    bit [31:0] shadow[NUM_REGS];
    bit [31:0] active[NUM_REGS];
    bit [17:0] coef[16];
    bit pending;
    bit commit_error;
    upset_e shadow_upset[NUM_REGS];
    upset_e active_upset[NUM_REGS];
    upset_e coef_upset[16];

    function new(int num_ch, int log_depth);
      this.num_ch = num_ch;
      this.log_depth = log_depth;
      reset();
    endfunction

    // Reset values from the register table
    function bit [31:0] reset_value(int idx);
      case (idx)
        0: return (num_ch == 4) ? 32'h0000_0ca0 : 32'h0000_0c80;
        1: return 32'h0000_0320;
        2: return 32'h01f4_0064;
        3: return 32'h0000_6418;
        4: return 32'h0000_9d49;
        5: return 32'h0003_203c;
        6: return 32'h0000_0600;
        7: return 32'h0000_0000;
        8: return (num_ch == 4) ? 32'h0046_0401 : 32'h0048_0401;
        9: return 32'h0040_40a0;
        10: return 32'h0404_02c0;
        11: return (num_ch == 4) ? 32'h0c81_0413 : 32'h0c81_0826;
        12: return 32'h0064_00a0;
        13: return 32'h2010_6028;
        14: return 32'h0000_0008;
        15: return 32'h0000_40b3;
        16: return 32'h0320_2118;
        17: return (num_ch == 4) ? 32'h0004_02d0 : 32'h0004_05a0;
        18: return 32'h02d0_0370;
        19: return 32'h0032_0008;
        20: return 32'h0000_087d;
        21: return 32'h0023_03e8;
        22: return 32'h0000_7e7e;
        23: return 32'h0713_1420;
        24: return 32'h0000_0014;
        25: return 32'h1e0a_2210;
        26: return 32'h7100_0804;
        default: return 32'h0;
      endcase
    endfunction

    function bit [31:0] write_mask(int idx);
      bit [31:0] masks[NUM_REGS] = '{
          32'h0000_0fff,
          32'h0000_03ff,
          32'hffff_ffff,
          32'h00ff_ffff,
          32'h0000_ffff,
          32'h000f_f1ff,
          32'h0fff_0fff,
          32'h0003_ffff,
          32'h1fff_ffff,
          32'h00ff_ffff,
          32'h3f3f_0fff,
          32'hffff_ff3f,
          32'h03ff_03ff,
          32'h7fff_ffff,
          32'h0000_00ff,
          32'h0000_ffff,
          32'h0fff_ffff,
          32'h00ff_1fff,
          32'h03ff_03ff,
          32'hffff_00ff,
          32'h0000_ffff,
          32'hffff_ffff,
          32'h003f_fffe,
          32'hffff_ffff,
          32'h0000_001f,
          32'hffff_ffff,
          32'h7fff_ffff,
          32'h0000_00ff
      };
      return masks[idx];
    endfunction

    function void reset();
      for (int i = 0; i < NUM_REGS; i++) begin
        shadow[i] = reset_value(i);
        active[i] = reset_value(i);
        shadow_upset[i] = UPSET_NONE;
        active_upset[i] = UPSET_NONE;
      end
      for (int w = 0; w < 8; w++) begin
        coef[w]   = COEF_BANK0_RESET[w];
        coef[8+w] = COEF_BANK1_RESET[w];
      end
      for (int i = 0; i < 16; i++) coef_upset[i] = UPSET_NONE;
      pending = 0;
      commit_error = 0;
    endfunction

    function region_e decode(bit [11:0] addr, output int idx);
      int word;
      word = int'(addr >> 2);
      idx  = 0;
      if (addr < 12'h040) begin
        idx = word;
        return REGION_GLOBAL;
      end
      if (addr < 12'h0c0) begin
        idx = word - 16;
        return (idx < NUM_REGS) ? REGION_SHADOW : REGION_NONE;
      end
      if (addr < 12'h140) begin
        idx = word - 48;
        return (idx < num_ch) ? REGION_CHAN : REGION_NONE;
      end
      if (addr < 12'h200) begin
        idx = word - 80;
        return (idx < NUM_REGS) ? REGION_ACTIVE : REGION_NONE;
      end
      if (addr >= 12'h200 && addr < 12'h280 && addr[5] == 1'b0) begin
        idx = {addr[6], addr[4:2]};
        return REGION_COEF;
      end
      if (addr >= 12'h300 && addr < 12'h380) begin
        idx = word - 192;
        return REGION_TELEM;
      end
      if (addr >= 12'h400 && addr < 12'h600) begin
        idx = (word - 256) / 2;
        return (idx < log_depth) ? REGION_LOG : REGION_NONE;
      end
      if (word == 384) return REGION_LOG_STATUS;
      if (word >= 385 && word <= 387) begin
        idx = word - 385;
        return REGION_LOST;
      end
      if (word == 388) return REGION_XS_ERRORS;
      if (word == 389) return REGION_XS_COUNTS;
      return REGION_NONE;
    endfunction

    function bit active_bank();
      return active[0][5];
    endfunction

    static function bit rail_running(bit [2:0] state);
      return !(state == 3'd0 || state == 3'd6 || state == 3'd7);
    endfunction

    function bit held(bit write, bit [11:0] addr);
      int idx;
      region_e region;
      region = decode(addr, idx);
      return write && pending && (region == REGION_SHADOW || region == REGION_COEF);
    endfunction

    function bit [31:0] byte_mask(bit [3:0] strb);
      for (int b = 0; b < 4; b++) byte_mask[8*b+:8] = {8{strb[b]}};
    endfunction
  endclass

  // Status inputs seen in one cycle
  typedef struct {
    vloop_status_t vloop;
    trans_status_t trans;
    seq_status_t seq;
    pm_status_t pm;
    prot_status_t prot;
    scrub_status_t scrub;
    itot_t itotal;
    isense_t iavg[MAX_CH];
    temp_t temp[MAX_CH];
    role_e role[MAX_CH];
    bit own;
    xs_status_t xs;
  } status_snap_t;

  typedef struct {
    bit write;
    bit [11:0] addr;
  } error_case_t;

  // Expected scrub response
  typedef struct {
    bit valid;
    scrub_rsp_t rsp;
    bit data_known;
  } scrub_expect_t;

  typedef struct {
    fault_event_t event_value;
    int age;
    bit from_read;
  } event_expect_t;

  // APB master
  class cfg_apb_driver;
    virtual tk_cfg_if vif;
    // Write data and strobes driven on reads too, which the slave must ignore
    bit read_noise;

    function new(virtual tk_cfg_if vif);
      this.vif = vif;
    endfunction

    task idle_bus();
      vif.psel = 0;
      vif.penable = 0;
      vif.pwrite = 0;
      vif.paddr = '0;
      vif.pwdata = '0;
      vif.pstrb = '0;
      vif.pprot = '0;
    endtask

    // Called just after a rising edge; returns just after the rising edge
    // that ends the access phase, so calls run back to back.
    task transfer(input bit write, input bit [11:0] addr, input bit [31:0] data,
                  input bit [3:0] strb, output bit [31:0] rdata, output bit slverr,
                  output int waits);
      vif.psel = 1;
      vif.penable = 0;
      vif.pwrite = write;
      vif.paddr = addr;
      vif.pwdata = data;
      vif.pstrb = (write || read_noise) ? strb : 4'h0;
      vif.pprot = 3'($urandom);
      @(posedge vif.clk);
      #1;
      vif.penable = 1;
      waits = 0;
      forever begin
        @(negedge vif.clk);
        if (vif.pready) break;
        waits++;
      end
      rdata  = vif.prdata;
      slverr = vif.pslverr;
      @(posedge vif.clk);
      #1;
      vif.psel = 0;
      vif.penable = 0;
    endtask

    task write(input bit [11:0] addr, input bit [31:0] data, input bit [3:0] strb = 4'hf);
      bit [31:0] rdata;
      bit slverr;
      int waits;
      transfer(1, addr, data, strb, rdata, slverr, waits);
    endtask

    task read(input bit [11:0] addr, output bit [31:0] rdata);
      bit slverr;
      int waits;
      transfer(0, addr, 32'h0, 4'h0, rdata, slverr, waits);
    endtask
  endclass

  `include "tk_cfg_scoreboard.svh"

endpackage

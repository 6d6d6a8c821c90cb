// Tikopia-DPC shared definitions
package tk_pkg;

  // Build limits
  localparam int unsigned MAX_CH = 8;
  localparam int unsigned LARGE_NUM_CH = 8;
  localparam int unsigned LARGE_LOG_DEPTH = 64;
  localparam int unsigned SMALL_NUM_CH = 4;
  localparam int unsigned SMALL_LOG_DEPTH = 16;
  localparam int unsigned CH_IDX_W = 3;

  // Clock and timebase
  localparam int unsigned CLK_PER_US = 80;
  localparam int unsigned ADC_SAMPLE_CYCLES = 16;
  localparam int unsigned TS_W = 32;

  // Number formats
  localparam int unsigned CNT_W = 8;
  localparam int unsigned DUTY_W = 12;
  localparam int unsigned DUTY_FRAC_W = 4;
  localparam int unsigned ADC_W = 9;
  localparam int unsigned REF_W = 10;
  localparam int unsigned ISENSE_W = 10;
  localparam int unsigned ITOT_W = 13;
  localparam int unsigned TEMP_W = 8;
  localparam int unsigned TRK_W = 10;

  typedef logic [CNT_W-1:0] count_t;
  typedef logic [DUTY_W-1:0] duty_t;
  typedef logic signed [ADC_W-1:0] adc_err_t;
  typedef logic [REF_W-1:0] ref_mv_t;
  typedef logic signed [ISENSE_W-1:0] isense_t;
  typedef logic signed [ITOT_W-1:0] itot_t;
  typedef logic [TEMP_W-1:0] temp_t;
  typedef logic [TS_W-1:0] timestamp_t;
  typedef logic signed [DUTY_W:0] trim_t;

  // Compensator arithmetic
  localparam int unsigned COEF_W = 18;
  localparam int unsigned ACC_W = 24;
  localparam int unsigned COEF_WORDS = 8;
  localparam int unsigned COEF_ADDR_W = 3;
  localparam int unsigned COEF_BANKS = 2;

  typedef logic signed [COEF_W-1:0] coef_t;
  typedef logic [COEF_ADDR_W-1:0] coef_addr_t;

  // Coefficient word layout inside a bank
  localparam coef_addr_t COEF_KD = 3'd0;
  localparam coef_addr_t COEF_KI = 3'd1;
  localparam coef_addr_t COEF_P1 = 3'd2;
  localparam coef_addr_t COEF_R1 = 3'd3;
  localparam coef_addr_t COEF_P2 = 3'd4;
  localparam coef_addr_t COEF_R2 = 3'd5;
  localparam coef_addr_t COEF_SHIFT = 3'd6;
  localparam coef_addr_t COEF_SPARE = 3'd7;

  // SECDED word widths
  function automatic int unsigned secded_check_w(input int unsigned data_w);
    int unsigned r;
    r = 1;
    while ((1 << r) < data_w + r + 1) begin
      r++;
    end
    return r + 1;
  endfunction

  localparam int unsigned REG_W = 32;
  localparam int unsigned REG_CODE_W = REG_W + secded_check_w(REG_W);
  localparam int unsigned COEF_CODE_W = COEF_W + secded_check_w(COEF_W);

  // Channel roles
  typedef enum logic [2:0] {
    ROLE_OFF = 3'd0,
    ROLE_SPARE = 3'd1,
    ROLE_WAKING = 3'd2,
    ROLE_JOINING = 3'd3,
    ROLE_ACTIVE = 3'd4,
    ROLE_SHED = 3'd5,
    ROLE_RETIRED = 3'd6
  } role_e;

  // Sequencer states
  typedef enum logic [2:0] {
    SEQ_OFF = 3'd0,
    SEQ_PREBIAS = 3'd1,
    SEQ_RAMP = 3'd2,
    SEQ_REGULATE = 3'd3,
    SEQ_STOP = 3'd4,
    SEQ_HICCUP = 3'd5,
    SEQ_LATCHED = 3'd6,
    SEQ_STANDBY = 3'd7
  } seq_state_e;

  // Loop modes
  typedef enum logic [1:0] {
    LOOP_OFF = 2'd0,
    LOOP_LINEAR = 2'd1,
    LOOP_SKIP = 2'd2,
    LOOP_OVERRIDE = 2'd3
  } loop_mode_e;

  typedef enum logic [1:0] {
    MARGIN_NONE = 2'd0,
    MARGIN_UP = 2'd1,
    MARGIN_DOWN = 2'd2
  } margin_e;

  // Cross-strap roles
  typedef enum logic [1:0] {
    XS_STANDBY = 2'd0,
    XS_OWNER = 2'd1,
    XS_HANDING_OVER = 2'd2,
    XS_CLAIMING = 2'd3
  } xs_role_e;

  // Fault codes, also the bit positions of FAULT_STATUS and IRQ_MASK
  typedef enum logic [4:0] {
    FLT_NONE = 5'd0,
    FLT_OV = 5'd1,
    FLT_UV = 5'd2,
    FLT_OC_TOTAL = 5'd3,
    FLT_OC_PHASE = 5'd4,
    FLT_NEG_CURRENT = 5'd5,
    FLT_OT = 5'd6,
    FLT_STUCK = 5'd7,
    FLT_OPEN = 5'd8,
    FLT_SHORT = 5'd9,
    FLT_READY = 5'd10,
    FLT_SPARE_EXHAUSTED = 5'd11,
    FLT_STORE_DED = 5'd12,
    FLT_HICCUP = 5'd13,
    FLT_LATCHED = 5'd14,
    FLT_TMR = 5'd15,
    FLT_XS_LINK = 5'd16,
    FLT_OWNER = 5'd17,
    FLT_CFG_MISMATCH = 5'd18,
    FLT_LOG_OVERFLOW = 5'd19,
    FLT_START_FAIL = 5'd20,
    FLT_RETIRE_MASK = 5'd21
  } fault_code_e;

  localparam int unsigned FAULT_CODES = 22;
  localparam logic [3:0] FAULT_CH_NONE = 4'hf;

  typedef struct packed {
    logic valid;
    fault_code_e code;
    logic [3:0] channel;
    logic [15:0] value;
  } fault_event_t;

  localparam int unsigned FAULT_EVENT_W = $bits(fault_event_t);

  typedef struct packed {
    timestamp_t timestamp;
    fault_code_e code;
    logic [3:0] channel;
    logic [15:0] value;
  } log_entry_t;

  localparam int unsigned LOG_ENTRY_W = $bits(log_entry_t);
  localparam int unsigned LOG_CODE_W = LOG_ENTRY_W + secded_check_w(LOG_ENTRY_W);
  localparam int unsigned LOG_SLOT_W = 6;

  // Host read of one log word, and its answer
  typedef struct packed {
    logic valid;
    logic [LOG_SLOT_W-1:0] slot;
    logic word;
  } log_rd_req_t;

  typedef struct packed {
    logic [15:0] overflow;
    logic [7:0] count;
    logic [7:0] wr_ptr;
  } log_status_t;

  // Store identifiers for scrub and fault values
  typedef enum logic [1:0] {
    STORE_CFG = 2'd0,
    STORE_COEF = 2'd1,
    STORE_LOG = 2'd2
  } store_e;

  // APB register map, byte addresses
  localparam int unsigned APB_ADDR_W = 12;
  typedef logic [APB_ADDR_W-1:0] apb_addr_t;

  localparam apb_addr_t ADDR_ID = 12'h000;
  localparam apb_addr_t ADDR_STATUS = 12'h004;
  localparam apb_addr_t ADDR_COMMIT = 12'h008;
  localparam apb_addr_t ADDR_CMD = 12'h00c;
  localparam apb_addr_t ADDR_FAULT_STATUS = 12'h010;
  localparam apb_addr_t ADDR_FAULT_RAW = 12'h014;
  localparam apb_addr_t ADDR_STORE_STATUS = 12'h018;
  localparam apb_addr_t ADDR_TMR_STATUS = 12'h01c;
  localparam apb_addr_t ADDR_ROLES = 12'h020;
  localparam apb_addr_t ADDR_LOOP_STATUS = 12'h024;
  localparam apb_addr_t ADDR_VOUT_STATUS = 12'h028;
  localparam apb_addr_t ADDR_IOUT_STATUS = 12'h02c;
  localparam apb_addr_t ADDR_PROT_STATUS = 12'h030;
  localparam apb_addr_t ADDR_TIMESTAMP = 12'h034;
  localparam apb_addr_t ADDR_XS_STATUS = 12'h038;
  localparam apb_addr_t ADDR_CFG_CRC = 12'h03c;
  localparam apb_addr_t ADDR_CFG_BASE = 12'h040;
  localparam apb_addr_t ADDR_CHAN_BASE = 12'h0c0;
  localparam apb_addr_t ADDR_ACTIVE_BASE = 12'h140;
  localparam apb_addr_t ADDR_COEF_BASE = 12'h200;
  localparam apb_addr_t ADDR_COEF_BANK_STRIDE = 12'h040;
  localparam apb_addr_t ADDR_TELEM_BASE = 12'h300;
  localparam apb_addr_t ADDR_LOG_BASE = 12'h400;
  localparam apb_addr_t ADDR_LOG_STATUS = 12'h600;
  localparam apb_addr_t ADDR_LOST_EVENTS = 12'h604;
  localparam apb_addr_t ADDR_XS_ERRORS = 12'h610;
  localparam apb_addr_t ADDR_XS_COUNTS = 12'h614;

  // Configuration registers, word index from ADDR_CFG_BASE
  localparam int unsigned CFG_REGS = 28;
  localparam int unsigned CFG_IDX_W = 5;

  localparam int unsigned REG_CTRL = 0;
  localparam int unsigned REG_VOUT = 1;
  localparam int unsigned REG_RAMP = 2;
  localparam int unsigned REG_PGOOD = 3;
  localparam int unsigned REG_VIN = 4;
  localparam int unsigned REG_LOOP = 5;
  localparam int unsigned REG_DUTY = 6;
  localparam int unsigned REG_AVP = 7;
  localparam int unsigned REG_TRANS = 8;
  localparam int unsigned REG_TRANS_TIME = 9;
  localparam int unsigned REG_DPWM = 10;
  localparam int unsigned REG_PHASE = 11;
  localparam int unsigned REG_PHASE_THR = 12;
  localparam int unsigned REG_SKIP = 13;
  localparam int unsigned REG_JOIN = 14;
  localparam int unsigned REG_BAL = 15;
  localparam int unsigned REG_OCP = 16;
  localparam int unsigned REG_OCT = 17;
  localparam int unsigned REG_OVUV = 18;
  localparam int unsigned REG_PROT_TIME = 19;
  localparam int unsigned REG_OT = 20;
  localparam int unsigned REG_HICCUP = 21;
  localparam int unsigned REG_IRQ_MASK = 22;
  localparam int unsigned REG_XS = 23;
  localparam int unsigned REG_TELEM = 24;
  localparam int unsigned REG_DETECT = 25;
  localparam int unsigned REG_DETECT_TIME = 26;
  localparam int unsigned REG_RETIRE = 27;

  typedef struct packed {
    logic [19:0] reserved;
    logic transient_en;
    logic dither_en;
    logic skip_en;
    logic shed_en;
    logic trim_en;
    logic avp_en;
    logic bank_sel;
    margin_e margin;
    logic track_en;
    logic en_pin_sel;
    logic sw_en;
  } reg_ctrl_t;

  typedef struct packed {
    logic [21:0] reserved;
    ref_mv_t target_mv;
  } reg_vout_t;

  typedef struct packed {
    logic [15:0] prebias_max_us;
    logic [15:0] ramp_div;
  } reg_ramp_t;

  typedef struct packed {
    logic [7:0] reserved;
    logic [15:0] pg_delay_us;
    logic [7:0] pg_window_mv;
  } reg_pgood_t;

  typedef struct packed {
    logic [15:0] reserved;
    logic [15:0] vin_recip;
  } reg_vin_t;

  typedef struct packed {
    logic [11:0] reserved_hi;
    logic [3:0] settle_samples;
    logic [3:0] spike_max;
    logic [2:0] reserved_lo;
    logic [8:0] spike_thr;
  } reg_loop_t;

  typedef struct packed {
    logic [3:0] reserved_hi;
    duty_t duty_min;
    logic [3:0] reserved_lo;
    duty_t duty_max;
  } reg_duty_t;

  typedef struct packed {
    logic [13:0] reserved;
    logic [17:0] avp_gain;
  } reg_avp_t;

  typedef struct packed {
    logic [2:0] reserved;
    logic [7:0] span_thr;
    logic [3:0] load_shift;
    logic [8:0] level_thr;
    logic [7:0] slope_thr;
  } reg_trans_t;

  typedef struct packed {
    logic [7:0] reserved;
    logic [7:0] rearm_samples;
    logic [7:0] blank_max;
    logic [7:0] allon_max;
  } reg_trans_time_t;

  typedef struct packed {
    logic [1:0] reserved_hi;
    logic [5:0] min_off;
    logic [1:0] reserved_mid;
    logic [5:0] min_on;
    logic [3:0] reserved_lo;
    logic [3:0] dead_time;
    count_t period;
  } reg_dpwm_t;

  typedef struct packed {
    logic [11:0] ready_timeout_us;
    logic [7:0] dwell_periods;
    logic [3:0] n_max;
    logic [1:0] reserved;
    logic [1:0] spare_count;
    logic [3:0] active_count;
  } reg_phase_t;

  typedef struct packed {
    logic [5:0] reserved_hi;
    logic [9:0] i_shed;
    logic [5:0] reserved_lo;
    logic [9:0] i_add;
  } reg_phase_thr_t;

  typedef struct packed {
    logic reserved;
    logic [3:0] skip_exit;
    logic [8:0] skip_band;
    logic [7:0] skip_on;
    logic [9:0] skip_thr;
  } reg_skip_t;

  typedef struct packed {
    logic [23:0] reserved;
    logic [7:0] join_rate;
  } reg_join_t;

  typedef struct packed {
    logic [15:0] reserved;
    logic [7:0] trim_max;
    logic [3:0] trim_shift;
    logic [3:0] avg_shift;
  } reg_bal_t;

  typedef struct packed {
    logic [3:0] reserved;
    logic [9:0] neg_limit;
    logic [7:0] oc_persist;
    logic [9:0] oc_phase_limit;
  } reg_ocp_t;

  typedef struct packed {
    logic [7:0] reserved_hi;
    logic [7:0] oc_total_count;
    logic [2:0] reserved_lo;
    logic [12:0] oc_total_limit;
  } reg_oct_t;

  typedef struct packed {
    logic [5:0] reserved_hi;
    ref_mv_t uv_mv;
    logic [5:0] reserved_lo;
    ref_mv_t ov_mv;
  } reg_ovuv_t;

  typedef struct packed {
    logic [15:0] ov_hold_us;
    logic [7:0] reserved;
    logic [7:0] uv_count;
  } reg_prot_time_t;

  typedef struct packed {
    logic [15:0] reserved;
    logic [7:0] ot_count;
    temp_t ot_limit;
  } reg_ot_t;

  typedef struct packed {
    logic [11:0] retry_clear_ms;
    logic [3:0] retry_limit;
    logic [15:0] hiccup_delay_us;
  } reg_hiccup_t;

  typedef struct packed {
    logic [31:0] mask;
  } reg_irq_mask_t;

  typedef struct packed {
    logic [7:0] holdoff_us;
    logic [7:0] hb_timeout_us;
    logic [7:0] offer_timeout_us;
    logic [7:0] release_periods;
  } reg_xs_t;

  typedef struct packed {
    logic [26:0] reserved;
    logic enable;
    logic [3:0] avg_shift;
  } reg_telem_t;

  typedef struct packed {
    logic [7:0] open_current;
    logic [7:0] open_band;
    logic [3:0] stuck_band;
    logic [3:0] short_count;
    logic [7:0] short_rise;
  } reg_detect_t;

  typedef struct packed {
    logic reserved;
    logic short_en;
    logic open_en;
    logic stuck_en;
    duty_t open_duty;
    logic [7:0] open_periods;
    logic [7:0] stuck_periods;
  } reg_detect_time_t;

  typedef struct packed {
    logic [23:0] reserved;
    logic [7:0]  mask;
  } reg_retire_t;

  typedef logic [REG_W-1:0] reg_word_t;
  typedef reg_word_t [CFG_REGS-1:0] cfg_regs_t;

  typedef struct packed {
    logic ready;
    reg_word_t data;
  } log_rd_rsp_t;

  // Writable bits of each configuration register
  function automatic reg_word_t cfg_wmask(input int unsigned idx);
    case (idx)
      REG_CTRL: return 32'h0000_0fff;
      REG_VOUT: return 32'h0000_03ff;
      REG_RAMP: return 32'hffff_ffff;
      REG_PGOOD: return 32'h00ff_ffff;
      REG_VIN: return 32'h0000_ffff;
      REG_LOOP: return 32'h000f_f1ff;
      REG_DUTY: return 32'h0fff_0fff;
      REG_AVP: return 32'h0003_ffff;
      REG_TRANS: return 32'h1fff_ffff;
      REG_TRANS_TIME: return 32'h00ff_ffff;
      REG_DPWM: return 32'h3f3f_0fff;
      REG_PHASE: return 32'hffff_ff3f;
      REG_PHASE_THR: return 32'h03ff_03ff;
      REG_SKIP: return 32'h7fff_ffff;
      REG_JOIN: return 32'h0000_00ff;
      REG_BAL: return 32'h0000_ffff;
      REG_OCP: return 32'h0fff_ffff;
      REG_OCT: return 32'h00ff_1fff;
      REG_OVUV: return 32'h03ff_03ff;
      REG_PROT_TIME: return 32'hffff_00ff;
      REG_OT: return 32'h0000_ffff;
      REG_HICCUP: return 32'hffff_ffff;
      REG_IRQ_MASK: return 32'h003f_fffe;
      REG_XS: return 32'hffff_ffff;
      REG_TELEM: return 32'h0000_001f;
      REG_DETECT: return 32'hffff_ffff;
      REG_DETECT_TIME: return 32'h7fff_ffff;
      REG_RETIRE: return 32'h0000_00ff;
      default: return '0;
    endcase
  endfunction

  // Reset value of each configuration register for a build
  function automatic reg_word_t cfg_reset_value(input int unsigned idx, input int unsigned num_ch);
    reg_word_t word;
    word = '0;
    case (idx)
      REG_CTRL: begin
        // The small build starts on bank 1, which is designed for three phases
        if (num_ch == SMALL_NUM_CH) begin
          word = 32'h0000_0ca0;
        end else begin
          word = 32'h0000_0c80;
        end
      end
      REG_VOUT: word = 32'd800;
      REG_RAMP: word = {16'd500, 16'd100};
      REG_PGOOD: word = {8'd0, 16'd100, 8'd24};
      REG_VIN: word = 32'd40265;
      REG_LOOP: word = {12'd0, 4'd3, 4'd2, 3'd0, 9'd60};
      REG_DUTY: word = {4'd0, 12'd0, 4'd0, 12'd1536};
      REG_AVP: word = 32'd0;
      REG_TRANS: begin
        // The handback load shift follows the rail's duty slope, twice as steep on three phases
        if (num_ch == SMALL_NUM_CH) begin
          word = {3'd0, 8'd2, 4'd3, 9'd4, 8'd1};
        end else begin
          word = {3'd0, 8'd2, 4'd4, 9'd4, 8'd1};
        end
      end
      REG_TRANS_TIME: word = {8'd0, 8'd64, 8'd64, 8'd160};
      REG_DPWM: word = {2'd0, 6'd4, 2'd0, 6'd4, 4'd0, 4'd2, 8'd192};
      REG_PHASE: begin
        if (num_ch == SMALL_NUM_CH) begin
          word = {12'd200, 8'd16, 4'(num_ch), 2'd0, 2'd1, 4'd3};
        end else begin
          word = {12'd200, 8'd16, 4'(num_ch), 2'd0, 2'd2, 4'd6};
        end
      end
      REG_PHASE_THR: word = {6'd0, 10'd100, 6'd0, 10'd160};
      REG_SKIP: word = {1'b0, 4'd4, 9'd4, 8'd24, 10'd40};
      REG_JOIN: word = 32'd8;
      REG_BAL: word = {16'd0, 8'd64, 4'd11, 4'd3};
      REG_OCP: word = {4'd0, 10'd200, 8'd8, 10'd280};
      REG_OCT: word = {8'd0, 8'd4, 3'd0, 13'(num_ch * 180)};
      REG_OVUV: word = {6'd0, 10'd720, 6'd0, 10'd880};
      REG_PROT_TIME: word = {16'd50, 8'd0, 8'd8};
      REG_OT: word = {16'd0, 8'd8, 8'd125};
      REG_HICCUP: word = {12'd2, 4'd3, 16'd1000};
      REG_IRQ_MASK: word = 32'h0000_7e7e;
      REG_XS: word = {8'd7, 8'd19, 8'd20, 8'd32};
      REG_TELEM: word = {27'd0, 1'b1, 4'd4};
      REG_DETECT: word = {8'd30, 8'd10, 4'd2, 4'd2, 8'd16};
      REG_DETECT_TIME: word = {1'b0, 1'b1, 1'b1, 1'b1, 12'd256, 8'd8, 8'd4};
      default: word = '0;
    endcase
    return word & cfg_wmask(idx);
  endfunction

  // Decoded active configuration per unit
  typedef struct packed {
    logic bank_sel;
    logic avp_en;
    logic [17:0] avp_gain;
    logic [3:0] settle_samples;
    logic [3:0] spike_max;
    logic [8:0] spike_thr;
    duty_t duty_max;
    duty_t duty_min;
  } cfg_vloop_t;

  typedef struct packed {
    logic enable;
    logic [8:0] level_thr;
    logic [7:0] slope_thr;
    logic [7:0] span_thr;
    logic [3:0] load_shift;
    logic [7:0] allon_max;
    logic [7:0] blank_max;
    logic [7:0] rearm_samples;
  } cfg_transient_t;

  typedef struct packed {
    logic trim_en;
    logic [3:0] avg_shift;
    logic [3:0] trim_shift;
    logic [7:0] trim_max;
    logic [9:0] oc_phase_limit;
    logic [7:0] oc_persist;
    logic [9:0] neg_limit;
    logic short_en;
    logic open_en;
    logic stuck_en;
    logic [7:0] short_rise;
    logic [3:0] short_count;
    logic [3:0] stuck_band;
    logic [7:0] stuck_periods;
    logic [7:0] open_band;
    logic [7:0] open_current;
    duty_t open_duty;
    logic [7:0] open_periods;
  } cfg_balance_t;

  typedef struct packed {
    count_t period;
    logic [3:0] dead_time;
    logic [5:0] min_on;
    logic [5:0] min_off;
    logic dither_en;
  } cfg_dpwm_t;

  typedef struct packed {
    logic [3:0] active_count;
    logic [1:0] spare_count;
    logic [3:0] n_max;
    logic [7:0] dwell_periods;
    logic [11:0] ready_timeout_us;
    logic shed_en;
    logic skip_en;
    logic [9:0] i_add;
    logic [9:0] i_shed;
    logic [9:0] skip_thr;
    logic [7:0] skip_on;
    logic [8:0] skip_band;
    logic [3:0] skip_exit;
    logic [7:0] join_rate;
    logic [15:0] vin_recip;
    logic [MAX_CH-1:0] retire_mask;
  } cfg_phase_t;

  typedef struct packed {
    logic sw_en;
    logic en_pin_sel;
    logic track_en;
    margin_e margin;
    ref_mv_t target_mv;
    logic [15:0] ramp_div;
    logic [15:0] prebias_max_us;
    logic [7:0] pg_window_mv;
    logic [15:0] pg_delay_us;
    logic [15:0] vin_recip;
    logic [15:0] hiccup_delay_us;
    count_t period;
    logic [3:0] dead_time;
  } cfg_seq_t;

  typedef struct packed {
    ref_mv_t ov_mv;
    ref_mv_t uv_mv;
    logic [7:0] uv_count;
    logic [15:0] ov_hold_us;
    logic [12:0] oc_total_limit;
    logic [7:0] oc_total_count;
    temp_t ot_limit;
    logic [7:0] ot_count;
    logic [3:0] retry_limit;
    logic [11:0] retry_clear_ms;
    logic [31:0] irq_mask;
  } cfg_protect_t;

  typedef struct packed {
    logic [7:0] holdoff_us;
    logic [7:0] hb_timeout_us;
    logic [7:0] offer_timeout_us;
    logic [7:0] release_periods;
  } cfg_redund_t;

  // Cross-strap status, the fields of XS_STATUS, XS_ERRORS and XS_COUNTS
  typedef struct packed {
    logic [3:0] tmr_count;
    logic ctrl_id;
    logic [2:0] handover_result;
    logic cfg_mismatch;
    logic set_valid;
    logic [2:0] peer_role;
    logic peer_alive;
    logic [2:0] role;
    logic owner;
  } xs_state_status_t;

  typedef struct packed {
    logic [7:0] stray;
    logic [7:0] length_type;
    logic [7:0] framing;
    logic [7:0] crc;
  } xs_errors_t;

  typedef struct packed {
    logic [7:0] takeovers;
    logic [7:0] sets;
    logic [15:0] frames;
  } xs_totals_t;

  typedef struct packed {
    xs_state_status_t state;
    xs_errors_t errors;
    xs_totals_t totals;
  } xs_status_t;

  typedef struct packed {
    logic enable;
    logic [3:0] avg_shift;
  } cfg_telem_t;

  // Host commands, one-cycle pulses from the CMD register
  typedef struct packed {
    logic clear_latch;
    logic handover;
    logic clear_counters;
    logic clear_telem;
    logic [MAX_CH-1:0] clear_retired;
    logic [FAULT_CODES-1:0] fault_clear;
  } host_cmd_t;

  // Main-path sample stream after spike rejection
  typedef struct packed {
    logic valid;
    logic seed;
    adc_err_t err;
  } err_sample_t;

  typedef struct packed {
    logic valid;
    duty_t duty;
  } duty_preload_t;

  // Sequencer to loop, duty change of a 1 mV reference step in 2^-10 duty LSB
  localparam int unsigned REF_FF_W = 12;

  typedef struct packed {
    logic valid;
    logic signed [REF_FF_W-1:0] step;
  } ref_ff_t;

  // Sequencer to loop, DPWM and protection
  typedef struct packed {
    logic ref_step;
    logic hold;
    logic run;
    logic diode_emul;
    logic ramping;
    logic start_fail;
    seq_state_e state;
  } seq_ctrl_t;

  typedef struct packed {
    logic shutdown;
    logic ov_hold;
    logic hiccup;
    logic latch;
  } prot_ctrl_t;

  typedef struct packed {
    logic allon;
    logic blank;
    logic hold;
    logic event_pulse;
  } trans_ctrl_t;

  typedef struct packed {
    logic skip_mode;
    logic skip_fire;
    count_t skip_on;
    logic [8:0] skip_band;
    logic join_valid;
    duty_t join_duty;
  } pm_dpwm_t;

  // Status readback
  typedef struct packed {
    duty_t duty;
    logic clamp_hi;
    logic clamp_lo;
    logic busy;
    logic bank_active;
    logic [15:0] sat_count;
  } vloop_status_t;

  typedef struct packed {
    seq_state_e state;
    ref_mv_t ref_mv;
    ref_mv_t vout_sensed;
    logic pgood;
  } seq_status_t;

  typedef struct packed {
    loop_mode_e mode;
    logic [3:0] n_active;
    logic [1:0] spares_left;
  } pm_status_t;

  // Lost fault event counts, ten 3-bit counts per status word
  localparam int unsigned LOST_COUNT_W = 3;
  localparam int unsigned LOST_PER_WORD = 10;
  localparam int unsigned LOST_WORDS = 3;
  localparam int unsigned LOST_FIELDS = LOST_PER_WORD * LOST_WORDS;

  typedef logic [LOST_COUNT_W-1:0] lost_count_t;

  typedef struct packed {
    log_status_t log;
    lost_count_t [LOST_FIELDS-1:0] lost;
    logic [3:0] retry_count;
    logic latched;
    logic ov_hold;
    logic [FAULT_CODES-1:0] fault_sticky;
    logic [FAULT_CODES-1:0] fault_raw;
    timestamp_t timestamp;
  } prot_status_t;

  // Units whose voted registers report disagreements, nibble order of TMR_STATUS
  localparam int unsigned TMR_UNITS = 8;
  localparam int unsigned TMR_CFG = 0;
  localparam int unsigned TMR_VLOOP = 1;
  localparam int unsigned TMR_TRANS = 2;
  localparam int unsigned TMR_BAL = 3;
  localparam int unsigned TMR_DPWM = 4;
  localparam int unsigned TMR_PM = 5;
  localparam int unsigned TMR_SEQ = 6;
  localparam int unsigned TMR_PROT = 7;

  // Scrub walk over the configuration store, word address space
  localparam int unsigned SCRUB_ADDR_W = 7;
  localparam int unsigned SCRUB_SHADOW_BASE = 'h00;
  localparam int unsigned SCRUB_ACTIVE_BASE = 'h20;
  localparam int unsigned SCRUB_COEF_BASE = 'h40;

  typedef struct packed {
    logic done;
    logic dropped;
    logic corrected;
    logic uncorrectable;
    reg_word_t data;
  } scrub_rsp_t;

  typedef struct packed {
    logic [15:0] corrected;
    logic [15:0] uncorrectable;
    logic [TMR_UNITS*4-1:0] tmr_counts;
    logic [15:0] cfg_crc;
    logic [15:0] pass_count;
  } scrub_status_t;

  typedef struct packed {
    logic allon_active;
    logic blank_active;
    logic [15:0] event_count;
  } trans_status_t;

  typedef struct packed {
    itot_t itotal;
  } bal_status_t;

  // Telemetry window, word index from ADDR_TELEM_BASE
  localparam int unsigned TELEM_ADDR_W = 5;
  localparam int unsigned TELEM_VOUT_AVG = 0;
  localparam int unsigned TELEM_VOUT_RANGE = 1;
  localparam int unsigned TELEM_IOUT_AVG = 2;
  localparam int unsigned TELEM_IOUT_RANGE = 3;
  localparam int unsigned TELEM_ENERGY_LO = 4;
  localparam int unsigned TELEM_ENERGY_HI = 5;
  localparam int unsigned TELEM_CHARGE_LO = 6;
  localparam int unsigned TELEM_CHARGE_HI = 7;
  localparam int unsigned TELEM_SAMPLES = 8;
  localparam int unsigned TELEM_PHASE_BASE = 16;

  typedef logic [TELEM_ADDR_W-1:0] telem_addr_t;

  // Cross-strap mirror
  typedef struct packed {
    logic signed [ACC_W-1:0] x0;
    logic signed [ACC_W-1:0] x1;
    logic signed [ACC_W-1:0] x2;
    logic bank;
  } vloop_xs_state_t;

  typedef struct packed {
    seq_state_e state;
    ref_mv_t ref_mv;
    margin_e margin;
    logic trk_en;
    logic pgood;
  } seq_xs_state_t;

  typedef struct packed {
    role_e [MAX_CH-1:0] role;
    logic [3:0] n_active;
    logic [MAX_CH-1:0] phase_fault;
    logic skip;
    logic [3:0] demand;
    duty_t join_duty;
  } pm_xs_state_t;

  typedef struct packed {
    logic set_valid;
    logic [3:0] set_id;
    vloop_xs_state_t vloop;
    seq_xs_state_t seq;
    pm_xs_state_t pm;
    logic [3:0] retry;
    trim_t [MAX_CH-1:0] trim;
    logic [CNT_W-1:0] dpwm_count;
    logic [15:0] cfg_crc;
    logic cfg_crc_valid;
    logic [MAX_CH-1:0] retired;
  } xs_mirror_t;

  typedef struct packed {
    logic standby;
    logic adopt;
    logic peer_frame;
    logic set_start;
    logic takeover;
    logic planned;
    logic resume_ok;
  } xs_ctrl_t;

  typedef struct packed {
    logic stop;
    logic pending;
    logic align;
    logic [CNT_W-1:0] count;
    logic layout;
    role_e [MAX_CH-1:0] role;
    logic [3:0] n_active;
  } xs_dpwm_ctrl_t;

  typedef struct packed {
    logic valid;
    logic [7:0][7:0] payload;
  } xs_part_t;

endpackage

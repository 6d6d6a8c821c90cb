// DPWM master period counter and the timing values derived from the config
//
// The master counter runs from 0 to PERIOD - 1 and places every channel's
// period start through the offset table. The derived limits are registered
// here once, so the channels compare against ready-made values and carry no
// adders in their counter path.
module tk_dpwm_master
  import tk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input cfg_dpwm_t cfg_dpwm_cfg,
    input logic xs_master_align,
    input count_t xs_master_count,
    output count_t master_all_count,
    output count_t master_all_period,
    output count_t master_all_half,
    output logic [3:0] master_all_dead,
    output logic [5:0] master_all_min_on,
    output logic [5:0] master_all_min_off,
    output count_t master_all_on_max,
    output logic master_all_dither_en,
    output logic dpwm_all_period_tick,
    output logic master_tmr_err
);

  localparam count_t PERIOD_MIN = 8'd96;
  localparam count_t PERIOD_RESET = 8'd192;

  // Config limits
  count_t period_in;
  logic [5:0] min_off_in;
  logic signed [9:0] on_max_in;

  always_comb begin
    period_in = (cfg_dpwm_cfg.period < PERIOD_MIN) ? PERIOD_MIN : cfg_dpwm_cfg.period;
    min_off_in = (cfg_dpwm_cfg.min_off < 6'(cfg_dpwm_cfg.dead_time)) ?
        6'(cfg_dpwm_cfg.dead_time) : cfg_dpwm_cfg.min_off;
    on_max_in = signed'({2'b00, period_in}) - signed'({5'd0, cfg_dpwm_cfg.dead_time, 1'b0}) -
        signed'({4'd0, min_off_in}) - 10'sd2;
  end

  // Limits, voted because the guard of every channel reads them
  typedef struct packed {
    count_t period;
    count_t last;
    count_t half;
    logic [3:0] dead;
    logic [5:0] min_on;
    logic [5:0] min_off;
    count_t on_max;
    logic dither_en;
  } limits_t;

  localparam limits_t LIMITS_RESET = '{
      period: PERIOD_RESET,
      last: PERIOD_RESET - 8'd1,
      half: (PERIOD_RESET - 8'd1) >> 1,
      dead: '0,
      min_on: '0,
      min_off: '0,
      on_max: '0,
      dither_en: 1'b0
  };

  limits_t limits_d;
  limits_t limits_q;
  logic [$bits(limits_t)-1:0] limits_bits_q;
  logic limits_err;

  always_comb begin
    limits_d.period = period_in;
    limits_d.last = period_in - 8'd1;
    // An offset change of exactly P / 2 takes the shorter period
    limits_d.half = limits_d.last >> 1;
    limits_d.dead = cfg_dpwm_cfg.dead_time;
    limits_d.min_on = cfg_dpwm_cfg.min_on;
    limits_d.min_off = min_off_in;
    limits_d.on_max = (on_max_in < 0) ? '0 : on_max_in[CNT_W-1:0];
    limits_d.dither_en = cfg_dpwm_cfg.dither_en;
  end

  tk_tmr_reg #(
      .W($bits(limits_t)),
      .RESET(LIMITS_RESET)
  ) u_limits_tmr (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(limits_d),
      .q(limits_bits_q),
      .err(limits_err)
  );

  assign limits_q = limits_t'(limits_bits_q);

  // Voted master counter
  count_t count_q;
  count_t count_d;
  logic   count_err;
  logic   wrap;

  assign wrap = (count_q >= limits_q.last);

  // An alignment to the twin loads its count; the channels follow at their
  // next period starts
  always_comb begin
    if (xs_master_align) begin
      count_d = (xs_master_count > limits_q.last) ? '0 : xs_master_count;
    end else if (wrap) begin
      count_d = '0;
    end else begin
      count_d = count_q + 8'd1;
    end
  end

  tk_tmr_reg #(
      .W(CNT_W),
      .RESET('0)
  ) u_count_tmr (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(count_d),
      .q(count_q),
      .err(count_err)
  );

  // Period tick, high while the master count is 0. It is voted because
  // balance, the voltage loop and the phase manager count periods with it.
  logic tick_q;
  logic tick_err;

  tk_tmr_reg #(
      .W(1),
      .RESET(1'b0)
  ) u_tick_tmr (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(wrap),
      .q(tick_q),
      .err(tick_err)
  );

  assign master_all_count = count_q;
  assign master_all_period = limits_q.period;
  assign master_all_half = limits_q.half;
  assign master_all_dead = limits_q.dead;
  assign master_all_min_on = limits_q.min_on;
  assign master_all_min_off = limits_q.min_off;
  assign master_all_on_max = limits_q.on_max;
  assign master_all_dither_en = limits_q.dither_en;
  assign dpwm_all_period_tick = tick_q;
  assign master_tmr_err = count_err || limits_err || tick_err;

endmodule

// ADC capture, spike filter and reseed after a reference step
//
// The sample is registered in cycle 1 and judged against the last accepted
// value. A step larger than the threshold is replaced by the last accepted
// value for at most spike_max samples in a row. After a reference step every
// sample converted against the old reference is discarded, the next
// settle_samples samples are discarded too, and the one after them seeds the
// filter without a spike test.
module tk_vloop_capture
  import tk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic adc_valid,
    input adc_err_t adc_error,
    input logic [8:0] cfg_spike_thr,
    input logic [3:0] cfg_spike_max,
    input logic [3:0] cfg_settle_samples,
    input logic seq_ref_step,
    output err_sample_t capture_err_s2,
    output logic capture_tmr_err
);

  localparam int unsigned COUNT_W = 4;
  localparam int unsigned DIFF_W = ADC_W + 1;
  localparam int unsigned STALE_W = $clog2(ADC_SAMPLE_CYCLES + 1);

  // Sample register
  logic sample_valid_q;
  adc_err_t sample_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_valid_q <= 1'b0;
    end else begin
      sample_valid_q <= adc_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_q <= '0;
    end else if (adc_valid) begin
      sample_q <= adc_error;
    end
  end

  // Voted filter state
  logic [COUNT_W-1:0] spike_count;
  logic [COUNT_W-1:0] spike_count_next;
  logic spike_count_en;
  logic [COUNT_W-1:0] settle_count;
  logic [COUNT_W-1:0] settle_count_next;
  logic settle_count_en;
  logic seed_pending;
  logic seed_pending_next;
  logic seed_pending_en;
  logic [STALE_W-1:0] stale_count;
  logic [STALE_W-1:0] stale_count_next;
  logic stale_count_en;
  logic [3:0] vote_err;

  tk_tmr_reg #(
      .W(COUNT_W),
      .RESET('0)
  ) u_spike_count (
      .clk(clk),
      .rst_n(rst_n),
      .en(spike_count_en),
      .d(spike_count_next),
      .q(spike_count),
      .err(vote_err[0])
  );

  tk_tmr_reg #(
      .W(COUNT_W),
      .RESET('0)
  ) u_settle_count (
      .clk(clk),
      .rst_n(rst_n),
      .en(settle_count_en),
      .d(settle_count_next),
      .q(settle_count),
      .err(vote_err[1])
  );

  tk_tmr_reg #(
      .W(1),
      .RESET(1'b0)
  ) u_seed_pending (
      .clk(clk),
      .rst_n(rst_n),
      .en(seed_pending_en),
      .d(seed_pending_next),
      .q(seed_pending),
      .err(vote_err[2])
  );

  // The converter samples ADC_SAMPLE_CYCLES before it delivers, so a sample
  // that reaches cycle 1 within that many cycles after a step was converted
  // against the old reference.
  tk_tmr_reg #(
      .W(STALE_W),
      .RESET('0)
  ) u_stale_count (
      .clk(clk),
      .rst_n(rst_n),
      .en(stale_count_en),
      .d(stale_count_next),
      .q(stale_count),
      .err(vote_err[3])
  );

  assign stale_count_en   = seq_ref_step || (stale_count != '0);
  assign stale_count_next = seq_ref_step ? STALE_W'(ADC_SAMPLE_CYCLES) : stale_count - 1'b1;

  // Spike decision
  adc_err_t last_q;
  logic signed [DIFF_W-1:0] step_diff;
  logic [DIFF_W-1:0] step_size;
  logic is_spike;
  logic discard;
  logic seed;
  logic replace;
  logic accept;

  assign step_diff = DIFF_W'(sample_q) - DIFF_W'(last_q);
  assign step_size = step_diff[DIFF_W-1] ? DIFF_W'(-step_diff) : DIFF_W'(step_diff);
  assign is_spike = (step_size > DIFF_W'(cfg_spike_thr)) && (spike_count < cfg_spike_max);

  assign discard = sample_valid_q && (seq_ref_step || (settle_count != '0) || (stale_count != '0));
  assign seed = sample_valid_q && !discard && seed_pending;
  assign replace = sample_valid_q && !discard && !seed_pending && is_spike;
  assign accept = sample_valid_q && !discard && !replace;

  always_comb begin
    settle_count_en   = 1'b0;
    settle_count_next = settle_count;
    seed_pending_en   = 1'b0;
    seed_pending_next = seed_pending;
    if (seq_ref_step) begin
      settle_count_en   = 1'b1;
      settle_count_next = cfg_settle_samples;
      seed_pending_en   = 1'b1;
      seed_pending_next = 1'b1;
    end else if (discard) begin
      // A stale sample counts as a settle sample, and with none left it is dropped alone
      settle_count_en   = settle_count != '0;
      settle_count_next = settle_count - 1'b1;
    end else if (seed) begin
      seed_pending_en   = 1'b1;
      seed_pending_next = 1'b0;
    end
  end

  assign spike_count_en   = replace || accept;
  assign spike_count_next = replace ? spike_count + 1'b1 : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_q <= '0;
    end else if (accept) begin
      last_q <= sample_q;
    end
  end

  // Filtered sample, cycle 2
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_err_s2 <= '0;
    end else begin
      capture_err_s2.valid <= accept || replace;
      if (sample_valid_q) begin
        capture_err_s2.seed <= seed;
        capture_err_s2.err  <= replace ? last_q : sample_q;
      end
    end
  end

  assign capture_tmr_err = |vote_err;

endmodule

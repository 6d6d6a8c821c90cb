// Rail telemetry: averages, extremes and accumulators
//
// Each filtered sample gives Vout (reference minus twice the error) and is
// paired with the total current of the same cycle. A free-running capture
// stage holds the pair, a second one forms their product and takes the
// per-phase values, and in the cycle after that the gated logic updates the exponential averages, the minimum
// and maximum, the energy and charge sums and the per-phase averages. The
// clock gate opens only for that cycle and for a clear, so the gated logic
// clocks once per sample.
module tk_telemetry
  import tk_pkg::*;
#(
    parameter int unsigned NUM_CH = LARGE_NUM_CH
) (
    input logic clk,
    input logic rst_n,

    input cfg_telem_t cfg_telem_cfg,
    /* verilator lint_off UNUSEDSIGNAL */  // only clear_telem concerns telemetry
    input host_cmd_t cfg_all_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */  // the seed flag does not matter here
    input err_sample_t vloop_all_err_s2,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */  // only the reference is needed
    input seq_status_t seq_all_status,
    /* verilator lint_on UNUSEDSIGNAL */
    input itot_t bal_all_itotal,
    input isense_t [NUM_CH-1:0] bal_all_iavg,
    input temp_t [NUM_CH-1:0] bal_all_temp,

    // Host read port, data in the next cycle
    input logic cfg_telem_rd,
    input telem_addr_t cfg_telem_addr,
    output reg_word_t telem_cfg_data,

    output logic telem_gate_en
);

  localparam int unsigned FRAC_W = 16;
  localparam int unsigned VOUT_W = REF_W + 2;
  localparam int unsigned POWER_W = VOUT_W + ITOT_W;
  localparam int unsigned SUM_W = 64;

  typedef logic signed [VOUT_W-1:0] vout_t;
  typedef logic signed [POWER_W-1:0] power_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  // Capture stage, free-running
  logic  sample_take;
  vout_t sample_vout;
  logic  take_s1_q;
  logic  clear_s1_q;
  vout_t vout_s1_q;
  itot_t itotal_s1_q;

  assign sample_take = vloop_all_err_s2.valid && cfg_telem_cfg.enable && !cfg_all_cmd.clear_telem;
  assign sample_vout = $signed(
      {2'b00, seq_all_status.ref_mv}
  ) - $signed(
      {vloop_all_err_s2.err[ADC_W-1], vloop_all_err_s2.err, 1'b0}
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_s1_q  <= 1'b0;
      clear_s1_q <= 1'b0;
    end else begin
      take_s1_q  <= sample_take;
      clear_s1_q <= cfg_all_cmd.clear_telem;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vout_s1_q   <= '0;
      itotal_s1_q <= '0;
    end else if (sample_take) begin
      vout_s1_q   <= sample_vout;
      itotal_s1_q <= bal_all_itotal;
    end
  end

  // Product stage, free-running. The multiply and the per-phase averages
  // start from flops, because from the late input ports they missed the
  // clock period.
  vout_t                vout_q;
  itot_t                itotal_q;
  power_t               power_q;
  isense_t [NUM_CH-1:0] iavg_q;
  temp_t   [NUM_CH-1:0] temp_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vout_q   <= '0;
      itotal_q <= '0;
      power_q  <= '0;
      iavg_q   <= '0;
      temp_q   <= '0;
    end else if (take_s1_q) begin
      vout_q   <= vout_s1_q;
      itotal_q <= itotal_s1_q;
      power_q  <= POWER_W'(vout_s1_q * itotal_s1_q);
      iavg_q   <= bal_all_iavg;
      temp_q   <= bal_all_temp;
    end
  end

  // Gate enable, registered ahead of the update and clear cycles. The clear
  // takes the same two stages as a sample, so the two keep their order.
  logic gate_en_q;
  logic update_q;
  logic clear_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_en_q <= 1'b0;
      update_q  <= 1'b0;
      clear_q   <= 1'b0;
    end else begin
      gate_en_q <= take_s1_q || clear_s1_q;
      update_q  <= take_s1_q;
      clear_q   <= clear_s1_q;
    end
  end

  // Registered copy of the averaging shift, which fans out to every average
  logic [3:0] avg_shift_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      avg_shift_q <= '0;
    end else begin
      avg_shift_q <= cfg_telem_cfg.avg_shift;
    end
  end

  logic telem_gclk;

  tk_clk_gate u_clk_gate (
      .clk(clk),
      .en(gate_en_q),
      .test_en(1'b0),
      .gclk(telem_gclk)
  );

  assign telem_gate_en = gate_en_q;

  // Averages, extremes and sums, gated
  logic seen_q;
  logic signed [ITOT_W+FRAC_W-1:0] vout_avg_q;
  logic signed [ITOT_W+FRAC_W-1:0] iout_avg_q;
  vout_t vout_min_q;
  vout_t vout_max_q;
  itot_t iout_min_q;
  itot_t iout_max_q;
  sum_t energy_q;
  sum_t charge_q;
  logic [31:0] samples_q;

  always_ff @(posedge telem_gclk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q <= 1'b0;
      vout_avg_q <= '0;
      iout_avg_q <= '0;
      vout_min_q <= '0;
      vout_max_q <= '0;
      iout_min_q <= '0;
      iout_max_q <= '0;
      energy_q <= '0;
      charge_q <= '0;
      samples_q <= '0;
    end else if (clear_q) begin
      seen_q <= 1'b0;
      vout_avg_q <= '0;
      iout_avg_q <= '0;
      vout_min_q <= '0;
      vout_max_q <= '0;
      iout_min_q <= '0;
      iout_max_q <= '0;
      energy_q <= '0;
      charge_q <= '0;
      samples_q <= '0;
    end else if (update_q) begin
      seen_q <= 1'b1;
      vout_avg_q <= average(vout_avg_q, ITOT_W'(vout_q), seen_q, avg_shift_q);
      iout_avg_q <= average(iout_avg_q, itotal_q, seen_q, avg_shift_q);
      if (!seen_q || vout_q < vout_min_q) vout_min_q <= vout_q;
      if (!seen_q || vout_q > vout_max_q) vout_max_q <= vout_q;
      if (!seen_q || itotal_q < iout_min_q) iout_min_q <= itotal_q;
      if (!seen_q || itotal_q > iout_max_q) iout_max_q <= itotal_q;
      energy_q <= energy_q + SUM_W'(power_q);
      charge_q <= charge_q + SUM_W'(itotal_q);
      if (samples_q != '1) samples_q <= samples_q + 1'b1;
    end
  end

  // Exponential average with FRAC_W fraction bits. The first sample after a
  // clear loads the average. Later ones give avg - avg / 2^shift + x / 2^shift,
  // with both shifts side by side ahead of one three-input add, because a
  // subtract ahead of the shift missed the clock period. The sum always lies
  // between avg and x, so it fits the average's width.
  function automatic logic signed [ITOT_W+FRAC_W-1:0] average(
      input logic signed [ITOT_W+FRAC_W-1:0] avg, input logic signed [ITOT_W-1:0] sample,
      input logic seen, input logic [3:0] shift);
    logic signed [ITOT_W+FRAC_W-1:0] target;
    target = $signed({sample, FRAC_W'(0)});
    if (!seen) begin
      return target;
    end
    return avg - (avg >>> shift) + (target >>> shift);
  endfunction

  // Per-phase averages, gated
  logic [NUM_CH-1:0][ISENSE_W+FRAC_W-1:0] phase_iavg_q;
  logic [NUM_CH-1:0][  TEMP_W+FRAC_W-1:0] phase_temp_q;

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_phase
    /* verilator lint_off UNUSEDSIGNAL */  // an average stays within its sample's range
    logic signed [ITOT_W+FRAC_W-1:0] iavg_wide;
    logic signed [ITOT_W+FRAC_W-1:0] temp_wide;
    /* verilator lint_on UNUSEDSIGNAL */

    assign iavg_wide = average(
        (ITOT_W + FRAC_W)'($signed(
            phase_iavg_q[ch]
        )),
        ITOT_W'(iavg_q[ch]),
        seen_q,
        avg_shift_q
    );
    assign temp_wide = average(
        (ITOT_W + FRAC_W)'($unsigned(
            phase_temp_q[ch]
        )),
        ITOT_W'($unsigned(
            temp_q[ch]
        )),
        seen_q,
        avg_shift_q
    );

    always_ff @(posedge telem_gclk or negedge rst_n) begin
      if (!rst_n) begin
        phase_iavg_q[ch] <= '0;
        phase_temp_q[ch] <= '0;
      end else if (clear_q) begin
        phase_iavg_q[ch] <= '0;
        phase_temp_q[ch] <= '0;
      end else if (update_q) begin
        phase_iavg_q[ch] <= (ISENSE_W + FRAC_W)'(iavg_wide);
        phase_temp_q[ch] <= (TEMP_W + FRAC_W)'(temp_wide);
      end
    end
  end

  // Read port. Reading a low half of a sum keeps its high half for the next
  // read, so the host sees one consistent 64-bit value.
  reg_word_t [(1<<TELEM_ADDR_W)-1:0] window;
  reg_word_t energy_hi_q;
  reg_word_t charge_hi_q;
  reg_word_t read_q;

  always_comb begin
    window = '0;
    window[TELEM_VOUT_AVG] = REG_W'(vout_avg_q >>> FRAC_W);
    window[TELEM_VOUT_RANGE] = {16'(vout_max_q), 16'(vout_min_q)};
    window[TELEM_IOUT_AVG] = REG_W'(iout_avg_q >>> FRAC_W);
    window[TELEM_IOUT_RANGE] = {16'(iout_max_q), 16'(iout_min_q)};
    window[TELEM_ENERGY_LO] = energy_q[31:0];
    window[TELEM_ENERGY_HI] = energy_hi_q;
    window[TELEM_CHARGE_LO] = charge_q[31:0];
    window[TELEM_CHARGE_HI] = charge_hi_q;
    window[TELEM_SAMPLES] = samples_q;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      window[TELEM_PHASE_BASE+ch][15:0]  = 16'($signed(phase_iavg_q[ch][ISENSE_W+FRAC_W-1:FRAC_W]));
      window[TELEM_PHASE_BASE+ch][23:16] = phase_temp_q[ch][TEMP_W+FRAC_W-1:FRAC_W];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      energy_hi_q <= '0;
      charge_hi_q <= '0;
      read_q <= '0;
    end else if (cfg_telem_rd) begin
      read_q <= window[cfg_telem_addr];
      if (cfg_telem_addr == TELEM_ADDR_W'(TELEM_ENERGY_LO)) energy_hi_q <= energy_q[63:32];
      if (cfg_telem_addr == TELEM_ADDR_W'(TELEM_CHARGE_LO)) charge_hi_q <= charge_q[63:32];
    end
  end

  assign telem_cfg_data = read_q;

endmodule

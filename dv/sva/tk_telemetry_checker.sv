// Bound checker for telemetry
module tk_telemetry_checker
  import tk_pkg::*;
#(
    parameter int unsigned AVG_W = 29,
    parameter int unsigned VOUT_W = 12
) (
    input logic clk,
    input logic rst_n,
    input logic sample_take,
    input logic clear_telem,
    input logic telem_gate_en,
    input logic seen_q,
    input logic signed [AVG_W-1:0] vout_avg_q,
    input logic signed [AVG_W-1:0] iout_avg_q,
    input logic signed [VOUT_W-1:0] vout_min_q,
    input logic signed [VOUT_W-1:0] vout_max_q,
    input itot_t iout_min_q,
    input itot_t iout_max_q,
    input logic [31:0] samples_q,
    input logic cfg_telem_rd,
    input reg_word_t telem_cfg_data,
    input reg_word_t window_word
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // The gated clock runs only for a sample or a clear, once each, in the
  // second cycle after it
  a_gate_for_work :
  assert property (telem_gate_en |-> $past(sample_take || clear_telem, 2));

  a_gate_each_sample :
  assert property (sample_take || clear_telem |=> ##1 telem_gate_en);

  // Extremes and averages stay ordered
  a_range_ordered :
  assert property (seen_q |-> vout_min_q <= vout_max_q && iout_min_q <= iout_max_q);

  a_vout_avg_in_range :
  assert property (seen_q |-> (vout_avg_q >>> 16) >= AVG_W'(vout_min_q)
                   && (vout_avg_q >>> 16) <= AVG_W'(vout_max_q));

  a_iout_avg_in_range :
  assert property (seen_q |-> (iout_avg_q >>> 16) >= AVG_W'(iout_min_q)
                   && (iout_avg_q >>> 16) <= AVG_W'(iout_max_q));

  a_samples_count :
  assert property ($changed(samples_q) && !$past(clear_telem, 3) |-> samples_q == $past(samples_q) + 1);

  // Read port answers in the next cycle
  a_read_one_cycle :
  assert property (cfg_telem_rd |=> telem_cfg_data == $past(window_word));

  c_clear :
  cover property (clear_telem);

endmodule

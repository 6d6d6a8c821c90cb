// Rail-side pins of the controller, the stage pads and observation points
`timescale 1ns / 1ps
interface tk_rail_if (
    input logic clk
);
  import tk_pkg::*;

  logic rst_n;

  // Window ADC
  logic adc_valid;
  adc_err_t adc_error;
  ref_mv_t adc_ref_code;

  // Controller side of the stage pads
  logic [MAX_CH-1:0] stage_pwm;
  logic [MAX_CH-1:0] stage_pwm_en;
  logic [MAX_CH-1:0] stage_bias_en;

  // Stage side of the pads, released while drive_oe is low
  logic [MAX_CH-1:0] pad_pwm;
  logic [MAX_CH-1:0] pad_pwm_en;
  logic [MAX_CH-1:0] pad_bias_en;

  logic [MAX_CH-1:0] stage_ready;
  logic [MAX_CH-1:0] stage_isense_valid;
  isense_t [MAX_CH-1:0] stage_isense;
  logic [MAX_CH-1:0] stage_temp_valid;
  temp_t [MAX_CH-1:0] stage_temp;

  // Ownership, cross-strap and rail pins
  logic drive_oe;
  logic drive_claim;
  logic drive_line;
  logic ctrl_id;
  logic xs_tx;
  logic xs_rx;
  logic rail_en;
  logic trk_valid;
  ref_mv_t trk_code;
  logic pgood;
  logic irq;

  // Internal observation points named by the specification
  duty_t [MAX_CH-1:0] chan_duty;
  trim_t [MAX_CH-1:0] chan_trim;
  logic vloop_gate_en;
  logic bal_gate_en;
  logic scrub_gate_en;
  logic telem_gate_en;

  // Upset requests to the force helper
  logic upset_req;
  int unsigned upset_index;
  int unsigned upset_bit;
  logic upset_done;
  logic upset_ok;
  int unsigned upset_bit_used;
  int unsigned upset_repair_cycles;

  // Lockstep reference controller, present when the testbench is built with TK_LOCKSTEP
  logic lockstep_on;
  int unsigned lockstep_mismatches;
endinterface

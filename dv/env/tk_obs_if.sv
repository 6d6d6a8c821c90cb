// Internal nets of tk_dpc_top named by the specification, read by the model checker
`timescale 1ns / 1ps
interface tk_obs_if (
    input logic clk
);
  import tk_pkg::*;

  // Voltage loop inputs and outputs
  cfg_vloop_t cfg_vloop;
  seq_ctrl_t seq_ctrl;
  seq_status_t seq_status;
  trans_ctrl_t trans_ctrl;
  logic pm_hold;
  duty_preload_t seq_preload;
  ref_ff_t seq_ff;
  duty_preload_t trans_preload;
  duty_preload_t pm_preload;
  itot_t itotal;
  logic period_tick;
  err_sample_t err_s2;
  duty_preload_t duty_s6;

  // Duty mixer
  trim_t [MAX_CH-1:0] trim;
  logic signed [6:0] correction[MAX_CH];
  pm_dpwm_t pm_ctrl;
  role_e [MAX_CH-1:0] role;
  duty_t [MAX_CH-1:0] chan_duty;

  // Phase manager
  cfg_phase_t cfg_phase;
  host_cmd_t cmd;
  logic [MAX_CH-1:0] ready;
  logic tick_us;
  logic [MAX_CH-1:0] bal_fault;
  logic [MAX_CH-1:0] prot_fault;
  logic [MAX_CH-1:0] bias;
  logic [3:0] n_active;

  // DPWM cut causes other than a closed drive gate
  logic [MAX_CH-1:0] neg_limit;
  logic [MAX_CH-1:0] oc_fast;
  logic shutdown;
endinterface

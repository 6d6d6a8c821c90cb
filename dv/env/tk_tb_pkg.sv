// Testbench classes
`timescale 1ns / 1ps
package tk_tb_pkg;
  import tk_pkg::*;

  `include "tk_scoreboard.svh"
  `include "tk_reg_model.svh"
  `include "tk_ref_comp.sv"
  `include "tk_ref_pm.sv"
  `include "tk_model_check.svh"
  `include "tk_apb_agent.svh"
  `include "tk_plant.svh"
  `include "tk_adc_model.svh"
  `include "tk_stage_model.svh"
  `include "tk_monitors.svh"
  `include "tk_env.svh"
  `include "tk_tests.svh"
  `include "tk_tests_faults.svh"
  `include "tk_tests_features.svh"
  `include "tk_tests_weak.svh"
  `include "tk_tests_log_telem.svh"
  `include "tk_tests_detect.svh"
  `include "tk_tests_restart.svh"
  `include "tk_tests_extra.svh"
  `include "tk_tests_mask.svh"
  `include "tk_tests_verify.svh"
  `include "tk_tests_start_cases.svh"
  `include "tk_tests_fault_cases.svh"
  `include "tk_tests_port_sweeps.svh"
  `include "tk_tests_port_cases.svh"
endpackage

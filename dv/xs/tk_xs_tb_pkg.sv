// Two-controller testbench classes
`timescale 1ns / 1ps
package tk_xs_tb_pkg;
  import tk_pkg::*;
  import tk_tb_pkg::*;

  `include "tk_xs_frames.svh"
  `include "tk_xs_env.svh"
  `include "tk_xs_tests_base.svh"
  `include "tk_xs_loopback.svh"
  `include "tk_xs_tests_takeover.svh"
  `include "tk_xs_tests.svh"
  `include "tk_xs_tests_upset.svh"
  `include "tk_xs_tests_review.svh"
  `include "tk_xs_tests_random.svh"
  `include "tk_xs_tests_verify.svh"
  `include "tk_xs_tests_twin.svh"
  `include "tk_xs_tests_limits.svh"
  `include "tk_xs_tests_line.svh"
endpackage

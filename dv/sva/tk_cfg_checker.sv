// Commit atomicity and store write rules of the configuration unit
module tk_cfg_checker
  import tk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic vloop_cfg_idle,
    input logic commit_pending,
    input logic commit_copy,
    input logic host_commit_req,
    input logic host_shadow_we,
    input logic host_coef_we,
    input reg_word_t [CFG_REGS-1:0] shadow_data,
    input reg_word_t [CFG_REGS-1:0] active_data,
    input logic [CFG_REGS-1:0] active_uncorrectable,
    input logic scrub_active_we,
    input logic pready,
    input logic pwrite
);

  // Nothing reaches the shadow or the banks while a commit waits
  a_no_shadow_write_pending :
  assert property (@(posedge clk) disable iff (!rst_n) host_shadow_we |-> !commit_pending);

  a_no_coef_write_pending :
  assert property (@(posedge clk) disable iff (!rst_n) host_coef_we |-> !commit_pending);

  // Every shadow word lands in one cycle
  a_copy_whole :
  assert property (@(posedge clk) disable iff (!rst_n) commit_copy |=> (active_data == $past(
      shadow_data
  )));

  // Active data changes only by a copy. A double error changes the decoded
  // value without a write, so cycles that show one are left out.
  a_active_only_by_copy :
  assert property (@(posedge clk) disable iff (!rst_n) (!$stable(
      active_data
  ) && (active_uncorrectable == '0) && ($past(
      active_uncorrectable
  ) == '0)) |-> $past(
      commit_copy
  ));

  // The copy follows the first idle cycle
  a_copy_at_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    (commit_pending && vloop_cfg_idle) |=> (!commit_pending || $past(
      host_commit_req
  )));

  a_copy_not_with_scrub :
  assert property (@(posedge clk) disable iff (!rst_n) commit_copy |-> !scrub_active_we);

  c_commit_waited :
  cover property (@(posedge clk) disable iff (!rst_n) commit_pending && !vloop_cfg_idle);

  c_write_held :
  cover property (@(posedge clk) disable iff (!rst_n) commit_pending && pwrite && !pready);

endmodule

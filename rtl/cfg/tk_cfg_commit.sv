// Commit control, voted
//
// A COMMIT write sets the pending flag, and the copy runs in the first cycle
// in which the loop reports idle. If any shadow word is uncorrectable in that
// cycle the whole copy is abandoned and the error flag is set, so a broken
// word never becomes active configuration with valid check bits.
module tk_cfg_commit
  import tk_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    input  logic host_commit_req,
    input  logic vloop_cfg_idle,
    input  logic shadow_any_ded,
    output logic commit_pending,
    output logic commit_error,
    output logic commit_cycle,
    output logic commit_copy,
    output logic commit_tmr_err
);

  typedef struct packed {
    logic error;
    logic pending;
  } commit_fsm_t;

  commit_fsm_t fsm_q;
  commit_fsm_t fsm_d;

  assign commit_cycle = fsm_q.pending && vloop_cfg_idle;
  assign commit_copy  = commit_cycle && !shadow_any_ded;

  always_comb begin
    fsm_d = fsm_q;

    // Copy or abandon
    if (commit_cycle) begin
      fsm_d.pending = 1'b0;
      fsm_d.error   = shadow_any_ded;
    end

    // A new request wins over the copy of the same cycle
    if (host_commit_req) begin
      fsm_d.pending = 1'b1;
    end
  end

  tk_tmr_reg #(
      .W($bits(commit_fsm_t)),
      .RESET('0)
  ) u_fsm (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(fsm_d),
      .q(fsm_q),
      .err(commit_tmr_err)
  );

  assign commit_pending = fsm_q.pending;
  assign commit_error   = fsm_q.error;

endmodule

// Bound checker for the fault log port
module tk_protect_log_checker
  import tk_pkg::*;
#(
    parameter int unsigned LOG_DEPTH = LARGE_LOG_DEPTH,
    parameter int unsigned COUNT_W = 7
) (
    input logic clk,
    input logic rst_n,
    input logic log_wr_valid,
    input log_rd_req_t cfg_prot_log_rd,
    input log_rd_rsp_t prot_cfg_log_rsp,
    input logic scrub_prot_req,
    input scrub_rsp_t prot_scrub_rsp,
    input logic host_issue,
    input logic host_busy_q,
    input logic scrub_issue,
    input logic scrub_write_back,
    input logic clear_write,
    input logic ram_en,
    input logic ram_we,
    input logic [COUNT_W-1:0] count,
    input logic log_overflow,
    input logic log_drain_hold
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // One access per cycle, a log write first
  a_one_access :
  assert property ($onehot0({log_wr_valid, host_issue, scrub_issue, scrub_write_back, clear_write}));

  a_write_uses_port :
  assert property (log_wr_valid |-> ram_en && ram_we);

  a_port_only_for_access :
  assert property (ram_en |-> log_wr_valid || host_issue || scrub_issue || scrub_write_back ||
                   clear_write);

  // A host read waits only for writes and its own answer
  a_host_read_progress :
  assert property (cfg_prot_log_rd.valid && !log_wr_valid && !host_busy_q && !prot_cfg_log_rsp.ready
                   |-> host_issue);

  a_host_answer :
  assert property (host_issue |=> !prot_cfg_log_rsp.ready ##1 prot_cfg_log_rsp.ready);

  // Three cycles at most from a request to its answer, while the drain keeps
  // to the hold. The log's own testbench writes through it on purpose.
  logic [2:0] read_wait_q;
  logic hold_q;
  logic hold_broken_q;
  logic hold_broken;

  assign hold_broken = hold_q && log_wr_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_wait_q <= '0;
      hold_q <= 1'b0;
      hold_broken_q <= 1'b0;
    end else begin
      hold_q <= log_drain_hold;
      if (!cfg_prot_log_rd.valid || prot_cfg_log_rsp.ready) begin
        read_wait_q <= '0;
        hold_broken_q <= 1'b0;
      end else begin
        if (read_wait_q != 3'd7) begin
          read_wait_q <= read_wait_q + 3'd1;
        end
        if (hold_broken) begin
          hold_broken_q <= 1'b1;
        end
      end
    end
  end

  a_read_bound :
  assert property (cfg_prot_log_rd.valid && !prot_cfg_log_rsp.ready && read_wait_q >= 3'd3 |->
                   hold_broken_q || hold_broken);

  a_answer_from_read :
  assert property (prot_cfg_log_rsp.ready |-> $past(host_issue, 2));

  // A scrub step takes only a cycle that the write and the host read leave free
  a_scrub_free_cycle :
  assert property (scrub_issue || scrub_write_back |-> !log_wr_valid && !host_issue);

  a_scrub_answer :
  assert property (scrub_prot_req |-> ##2 (prot_scrub_rsp.done || prot_scrub_rsp.dropped));

  a_scrub_answer_asked :
  assert property (prot_scrub_rsp.done || prot_scrub_rsp.dropped |-> $past(scrub_prot_req, 2));

  // Fill level
  a_count_bound :
  assert property (count <= COUNT_W'(LOG_DEPTH));

  a_overflow_when_full :
  assert property (log_overflow |-> log_wr_valid && count == COUNT_W'(LOG_DEPTH));

  c_read_behind_write :
  cover property (cfg_prot_log_rd.valid && log_wr_valid && !host_busy_q && !prot_cfg_log_rsp.ready);

  c_scrub_dropped :
  cover property (prot_scrub_rsp.dropped);

  c_overflow :
  cover property (log_overflow);

endmodule

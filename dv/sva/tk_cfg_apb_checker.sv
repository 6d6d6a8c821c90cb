// Bound checker of the APB front end for the bound on its wait states
module tk_cfg_apb_checker
  import tk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic psel,
    input logic pready,
    input logic commit_pending,
    input log_rd_req_t cfg_prot_log_rd,
    input logic log_ready
);

  logic [2:0] wait_q;
  logic log_read_q;

  // Waiting cycles of the transfer on the bus, and whether it read the log
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
      log_read_q <= 1'b0;
    end else if (!psel || pready) begin
      wait_q <= '0;
      log_read_q <= 1'b0;
    end else begin
      if (wait_q != 3'd7) begin
        wait_q <= wait_q + 3'd1;
      end
      if (cfg_prot_log_rd.valid) begin
        log_read_q <= 1'b1;
      end
    end
  end

  // A transfer completes by its third cycle after the setup, unless a
  // commit was pending in the cycle before or a log read has no answer yet
  a_ready_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    psel && !pready && wait_q >= 3'd3 |->
      $past(commit_pending) || ((log_read_q || cfg_prot_log_rd.valid) && !$past(log_ready)));

endmodule

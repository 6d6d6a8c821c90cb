// Proof harness of the fault log port, small build, with the RAM cut out
//
// Log writes, scrub requests and host reads are free. The drain keeps its
// side of the hold, so no write follows a cycle with the hold high, and a
// host read holds its request until the answer.
module tk_protect_log_formal
  import tk_pkg::*;
#(
    parameter int unsigned LOG_DEPTH = SMALL_LOG_DEPTH
) (
    input logic clk,
    input logic rst_n,
    input logic wr_valid,
    input log_entry_t wr_entry,
    input logic rd_start,
    input logic [LOG_SLOT_W-1:0] rd_slot,
    input logic rd_word,
    input logic scrub_req,
    input logic [LOG_SLOT_W-1:0] scrub_addr
);

  logic started_q = 1'b0;
  log_rd_req_t rd_req_q;
  log_rd_rsp_t rd_rsp;
  logic drain_hold;
  logic hold_q;
  logic [2:0] age_q;
  logic first_write_q;

  // Every trace starts in reset
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      a_start_reset : assume (!rst_n);
    end
    if (hold_q) begin
      a_drain_held : assume (!wr_valid);
    end
  end

  // Host read held until its answer, then dropped for a cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_req_q <= '0;
      hold_q <= 1'b0;
      age_q <= '0;
      first_write_q <= 1'b0;
    end else begin
      hold_q <= drain_hold;
      if (rd_req_q.valid && rd_rsp.ready) begin
        rd_req_q <= '0;
      end else if (!rd_req_q.valid && rd_start) begin
        rd_req_q <= '{valid: 1'b1, slot: rd_slot, word: rd_word};
      end
      if (!rd_req_q.valid) begin
        age_q <= '0;
      end else if (age_q != 3'd7) begin
        age_q <= age_q + 3'd1;
      end
      if (rd_req_q.valid && age_q == 3'd0) begin
        first_write_q <= wr_valid;
      end
    end
  end

  tk_protect_log #(
      .LOG_DEPTH(LOG_DEPTH)
  ) u_log (
      .clk(clk),
      .rst_n(rst_n),
      .log_wr_valid(wr_valid),
      .log_wr_entry(wr_entry),
      .cfg_prot_log_rd(rd_req_q),
      .prot_cfg_log_rsp(rd_rsp),
      .scrub_prot_req(scrub_req),
      .scrub_prot_addr(scrub_addr),
      .prot_scrub_rsp(),
      .log_status(),
      .log_overflow(),
      .log_drain_hold(drain_hold),
      .log_event(),
      .log_tmr_err()
  );

  // The answer comes two cycles after the request, or three when a log
  // write took its first cycle, and the drain is held only for that write
  always_comb begin
    if (rst_n) begin
      a_ready_with_request : assert (!rd_rsp.ready || rd_req_q.valid);
      a_ready_not_early : assert (!rd_rsp.ready || age_q >= 3'd2);
      a_ready_at_two : assert (!(rd_req_q.valid && age_q == 3'd2 && !first_write_q) ||
                               rd_rsp.ready);
      a_ready_at_three : assert (!(rd_req_q.valid && age_q == 3'd3) || rd_rsp.ready);
      a_hold_for_write : assert (drain_hold == (rd_req_q.valid && age_q == 3'd0 && wr_valid));

      c_ready_at_two : cover (rd_rsp.ready && age_q == 3'd2);
      c_ready_at_three : cover (rd_rsp.ready && age_q == 3'd3);
    end
  end

endmodule

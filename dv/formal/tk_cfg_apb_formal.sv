// Proof harness of the APB front end, small build
//
// The bus follows APB4 and holds a transfer until pready. The store, commit
// and read port inputs are free, and the log answers only a pending read.
module tk_cfg_apb_formal
  import tk_pkg::*;
#(
    parameter int unsigned NUM_CH = SMALL_NUM_CH,
    parameter int unsigned LOG_DEPTH = SMALL_LOG_DEPTH
) (
    input logic clk,
    input logic rst_n,
    input logic bus_start,
    input logic bus_write,
    input apb_addr_t bus_addr,
    input logic [31:0] bus_wdata,
    input logic [3:0] bus_strb,
    input logic commit_pending,
    input logic rail_running,
    input logic active_bank,
    input reg_word_t read_data,
    input logic log_ready
);

  logic started_q = 1'b0;
  logic psel_q;
  logic penable_q;
  logic pwrite_q;
  apb_addr_t paddr_q;
  logic [31:0] pwdata_q;
  logic [3:0] pstrb_q;
  logic pready;
  log_rd_req_t log_rd;
  logic commit_q;
  logic log_ready_q;
  logic log_read_q;
  logic [2:0] wait_q;

  // Every trace starts in reset
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      a_start_reset : assume (!rst_n);
    end
    if (log_ready) begin
      a_log_answers_request : assume (log_rd.valid);
    end
  end

  // Bus master: setup, then access until pready
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      psel_q <= 1'b0;
      penable_q <= 1'b0;
      pwrite_q <= 1'b0;
      paddr_q <= '0;
      pwdata_q <= '0;
      pstrb_q <= '0;
    end else if (psel_q && !(penable_q && pready)) begin
      penable_q <= 1'b1;
    end else if (bus_start) begin
      psel_q <= 1'b1;
      penable_q <= 1'b0;
      pwrite_q <= bus_write;
      paddr_q <= bus_addr;
      pwdata_q <= bus_wdata;
      pstrb_q <= bus_strb;
    end else begin
      psel_q <= 1'b0;
      penable_q <= 1'b0;
    end
  end

  tk_cfg_apb #(
      .NUM_CH(NUM_CH),
      .LOG_DEPTH(LOG_DEPTH)
  ) u_apb (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel_q),
      .penable(penable_q),
      .pwrite(pwrite_q),
      .paddr(paddr_q),
      .pwdata(pwdata_q),
      .pstrb(pstrb_q),
      .prdata(),
      .pready(pready),
      .pslverr(),
      .commit_pending(commit_pending),
      .rail_running(rail_running),
      .active_bank(active_bank),
      .read_data(read_data),
      .cfg_telem_rd(),
      .cfg_telem_addr(),
      .cfg_prot_log_rd(log_rd),
      .log_ready(log_ready),
      .host_shadow_we(),
      .host_shadow_idx(),
      .host_coef_we(),
      .host_coef_bank(),
      .host_coef_word(),
      .host_wdata(),
      .host_byte_mask(),
      .host_commit_req(),
      .host_cmd_we(),
      .host_fault_clear_we(),
      .apb_tmr_err()
  );

  // Waiting cycles of the transfer on the bus, and what excuses them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_q <= 1'b0;
      log_ready_q <= 1'b0;
      log_read_q <= 1'b0;
      wait_q <= '0;
    end else begin
      commit_q <= commit_pending;
      log_ready_q <= log_ready;
      if (!psel_q || pready) begin
        wait_q <= '0;
        log_read_q <= 1'b0;
      end else begin
        if (wait_q != 3'd7) begin
          wait_q <= wait_q + 3'd1;
        end
        if (log_rd.valid) begin
          log_read_q <= 1'b1;
        end
      end
    end
  end

  // A transfer completes by its third cycle after the setup, unless a
  // commit was pending in the cycle before or a log read has no answer yet
  always_comb begin
    if (rst_n) begin
      a_ready_bound : assert (!(psel_q && !pready && wait_q >= 3'd3 && !commit_q &&
                                !((log_read_q || log_rd.valid) && !log_ready_q)));
      a_ready_on_bus : assert (!pready || (psel_q && penable_q));

      c_two_waits : cover (pready && wait_q == 3'd3 && !log_read_q);
      c_commit_wait : cover (pready && wait_q >= 3'd4 && !log_read_q);
      c_log_wait : cover (pready && wait_q >= 3'd4 && log_read_q);
    end
  end

endmodule

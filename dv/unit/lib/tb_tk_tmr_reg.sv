// Unit test of tk_tmr_reg: random loads and single-copy upsets
module tb_tk_tmr_reg;

  localparam int unsigned W = 8;
  localparam logic [W-1:0] RESET = 8'ha5;
  localparam int unsigned CYCLES = 4000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic en = 1'b0;
  logic [W-1:0] d = '0;
  logic [W-1:0] q;
  logic err;

  logic [W-1:0] model_q;
  int unsigned errors = 0;
  int unsigned upsets = 0;
  int unsigned err_seen = 0;
  logic [W-1:0] value;

  always #6.25 clk = ~clk;

  tk_tmr_reg #(
      .W(W),
      .RESET(RESET)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .en(en),
      .d(d),
      .q(q),
      .err(err)
  );

  // Cycle watchdog
  initial begin
    repeat (CYCLES + 1000) @(posedge clk);
    $display("TEST FAILED: watchdog");
    $fatal(1, "watchdog");
  end

  // Reference register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_q <= RESET;
    end else if (en) begin
      model_q <= d;
    end
  end

  task automatic check(input string what, input logic condition);
    if (!condition) begin
      errors++;
      $error("%s at %0t: q=%h model=%h err=%b", what, $time, q, model_q, err);
    end
  endtask

  // Flip one bit of one copy between two edges
  task automatic upset(input int unsigned copy, input int unsigned bit_idx);
    upsets++;
    case (copy)
      0: begin
        value = u_dut.copy0_q ^ (W'(1) << bit_idx);
        force u_dut.copy0_q = value;
        #1 release u_dut.copy0_q;
      end
      1: begin
        value = u_dut.copy1_q ^ (W'(1) << bit_idx);
        force u_dut.copy1_q = value;
        #1 release u_dut.copy1_q;
      end
      default: begin
        value = u_dut.copy2_q ^ (W'(1) << bit_idx);
        force u_dut.copy2_q = value;
        #1 release u_dut.copy2_q;
      end
    endcase
  endtask

  initial begin
    int unsigned seed;
    bit upset_now;
    bit upset_last;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    upset_last = 1'b0;

    repeat (3) @(posedge clk);
    #1;
    check("reset value", q == RESET && !err);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      check("q against model", q == model_q);
      check("err without upset", !err);
      en = ($urandom_range(0, 3) == 0);
      d = W'($urandom);

      // One upset in about one cycle of eight, never in two cycles in a row
      upset_now = ($urandom_range(0, 7) == 0) && !upset_last;
      upset_last = upset_now;
      if (upset_now) begin
        upset($urandom_range(0, 2), $urandom_range(0, W - 1));
        #1;
        check("upset masked", q == model_q);
        check("err set by upset", err);
        if (err) err_seen++;
      end
    end

    // Upset with en low, then with en high, each gone one cycle later
    @(negedge clk);
    en = 1'b0;
    @(negedge clk);
    upset(1, 3);
    #1 check("err set, en low", err);
    @(negedge clk);
    check("repaired with en low", !err && u_dut.copy1_q == u_dut.copy0_q && q == model_q);
    @(negedge clk);
    en = 1'b1;
    d  = 8'h3c;
    upset(2, 0);
    @(negedge clk);
    check("repaired with en high", !err && u_dut.copy2_q == 8'h3c && q == 8'h3c);
    en = 1'b0;

    @(negedge clk);
    if (upsets < 100 || err_seen != upsets - 2) begin
      errors++;
      $error("upsets %0d, err seen %0d", upsets, err_seen);
    end
    $display("tk_tmr_reg: %0d upsets injected, %0d errors", upsets, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
    $finish;
  end

endmodule

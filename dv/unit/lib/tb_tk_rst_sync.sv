// Unit test of the voted reset synchronizer under single upsets
module tb_tk_rst_sync;

  localparam int unsigned CYCLES = 2000;

  logic clk = 1'b0;
  logic rst_async_n = 1'b0;
  logic rst_sync_n;

  int unsigned errors = 0;
  int unsigned upsets = 0;
  bit expect_high = 1'b0;

  always #5 clk = ~clk;

  tk_rst_sync u_rst_sync (
      .clk(clk),
      .rst_async_n(rst_async_n),
      .rst_sync_n(rst_sync_n)
  );

  // Cycle watchdog
  initial begin
    repeat (CYCLES + 1000) @(posedge clk);
    $display("TEST FAILED: watchdog");
    $fatal(1, "watchdog");
  end

  task automatic check(input string what, input logic condition);
    if (!condition) begin
      errors++;
      $error("%s at %0t", what, $time);
    end
  endtask

  // Every change of the output, not only the values at the edges
  always @(rst_sync_n) begin
    if (expect_high && rst_sync_n !== 1'b1) begin
      errors++;
      $error("reset asserted at %0t by an upset", $time);
    end
  end

  // Clear one flop of one copy between two edges, as an upset would
  task automatic upset(input int unsigned copy, input bit second_flop);
    upsets++;
    case ({
      copy[1:0], second_flop
    })
      3'b000: begin
        force u_rst_sync.g_copy[0].meta_q = 1'b0;
        #1 release u_rst_sync.g_copy[0].meta_q;
      end
      3'b001: begin
        force u_rst_sync.g_copy[0].sync_q = 1'b0;
        #1 release u_rst_sync.g_copy[0].sync_q;
      end
      3'b010: begin
        force u_rst_sync.g_copy[1].meta_q = 1'b0;
        #1 release u_rst_sync.g_copy[1].meta_q;
      end
      3'b011: begin
        force u_rst_sync.g_copy[1].sync_q = 1'b0;
        #1 release u_rst_sync.g_copy[1].sync_q;
      end
      3'b100: begin
        force u_rst_sync.g_copy[2].meta_q = 1'b0;
        #1 release u_rst_sync.g_copy[2].meta_q;
      end
      default: begin
        force u_rst_sync.g_copy[2].sync_q = 1'b0;
        #1 release u_rst_sync.g_copy[2].sync_q;
      end
    endcase
  endtask

  function automatic logic all_copies_high();
    return u_rst_sync.g_copy[0].meta_q && u_rst_sync.g_copy[0].sync_q &&
        u_rst_sync.g_copy[1].meta_q && u_rst_sync.g_copy[1].sync_q &&
        u_rst_sync.g_copy[2].meta_q && u_rst_sync.g_copy[2].sync_q;
  endfunction

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    // Release at the second edge
    repeat (3) @(posedge clk);
    #1 check("held in reset", rst_sync_n == 1'b0);
    @(negedge clk);
    rst_async_n = 1'b1;
    @(posedge clk);
    #1 check("release after one edge", rst_sync_n == 1'b0);
    @(posedge clk);
    #1 check("release after two edges", rst_sync_n == 1'b1);

    // One copy releasing a cycle late, as after a late resolution, moves nothing
    rst_async_n = 1'b0;
    #1 check("asynchronous assert", rst_sync_n == 1'b0);
    @(negedge clk);
    rst_async_n = 1'b1;
    @(posedge clk);
    #1 force u_rst_sync.g_copy[1].meta_q = 1'b0;
    @(negedge clk);
    release u_rst_sync.g_copy[1].meta_q;
    @(posedge clk);
    #1 check("release with one copy late", rst_sync_n == 1'b1);
    check("late copy still low", u_rst_sync.g_copy[1].sync_q == 1'b0);
    @(posedge clk);
    #1 check("late copy released", all_copies_high());

    // Single upsets two cycles apart, each repaired within two edges
    expect_high = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle += 3) begin
      @(negedge clk);
      upset($urandom_range(0, 2), 1'($urandom));
      repeat (2) @(posedge clk);
      #1 check("copy repaired within two edges", all_copies_high());
    end
    expect_high = 1'b0;

    // An upset while the reset is asserted does not release it
    @(negedge clk);
    rst_async_n = 1'b0;
    #1 check("asserted again", rst_sync_n == 1'b0);
    force u_rst_sync.g_copy[2].sync_q = 1'b1;
    #1 release u_rst_sync.g_copy[2].sync_q;
    #1 check("held with one copy set", rst_sync_n == 1'b0);

    $display("tk_rst_sync: %0d upsets injected, %0d errors", upsets, errors);
    if (errors == 0 && upsets > 100) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
    $finish;
  end

endmodule

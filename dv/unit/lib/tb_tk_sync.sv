// Unit test of tk_sync, tk_sync_voted and tk_rst_sync
module tb_tk_sync;

  localparam int unsigned CYCLES = 3000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic async_in = 1'b0;
  logic sync0_out;
  logic sync1_out;
  logic voted_out;
  logic rst_async_n = 1'b0;
  logic rst_sync_n;

  logic [2:0] history;
  int unsigned errors = 0;
  int unsigned upsets = 0;
  logic flipped;

  always #5 clk = ~clk;

  tk_sync #(
      .RESET(1'b0)
  ) u_sync0 (
      .clk(clk),
      .rst_n(rst_n),
      .async_in(async_in),
      .sync_out(sync0_out)
  );

  tk_sync #(
      .RESET(1'b1)
  ) u_sync1 (
      .clk(clk),
      .rst_n(rst_n),
      .async_in(async_in),
      .sync_out(sync1_out)
  );

  tk_sync_voted u_voted (
      .clk(clk),
      .rst_n(rst_n),
      .async_in(async_in),
      .sync_out(voted_out)
  );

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

  // Input as sampled at the last three edges
  always_ff @(posedge clk) begin
    history <= {history[1:0], async_in};
  end

  // Flip one flop of one voted copy between two edges
  task automatic upset(input int unsigned copy, input bit second_flop);
    upsets++;
    case ({
      copy[1:0], second_flop
    })
      3'b000: begin
        flipped = ~u_voted.g_copy[0].u_sync.meta_q;
        force u_voted.g_copy[0].u_sync.meta_q = flipped;
        #1 release u_voted.g_copy[0].u_sync.meta_q;
      end
      3'b001: begin
        flipped = ~u_voted.g_copy[0].u_sync.sync_q;
        force u_voted.g_copy[0].u_sync.sync_q = flipped;
        #1 release u_voted.g_copy[0].u_sync.sync_q;
      end
      3'b010: begin
        flipped = ~u_voted.g_copy[1].u_sync.meta_q;
        force u_voted.g_copy[1].u_sync.meta_q = flipped;
        #1 release u_voted.g_copy[1].u_sync.meta_q;
      end
      3'b011: begin
        flipped = ~u_voted.g_copy[1].u_sync.sync_q;
        force u_voted.g_copy[1].u_sync.sync_q = flipped;
        #1 release u_voted.g_copy[1].u_sync.sync_q;
      end
      3'b100: begin
        flipped = ~u_voted.g_copy[2].u_sync.meta_q;
        force u_voted.g_copy[2].u_sync.meta_q = flipped;
        #1 release u_voted.g_copy[2].u_sync.meta_q;
      end
      default: begin
        flipped = ~u_voted.g_copy[2].u_sync.sync_q;
        force u_voted.g_copy[2].u_sync.sync_q = flipped;
        #1 release u_voted.g_copy[2].u_sync.sync_q;
      end
    endcase
  endtask

  initial begin
    int unsigned seed;
    int unsigned quiet;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    quiet = 0;

    // Reset values
    async_in = 1'b1;
    repeat (3) @(posedge clk);
    #1;
    check("reset value 0", sync0_out == 1'b0 && voted_out == 1'b0);
    check("reset value 1", sync1_out == 1'b1);
    check("reset synchronizer held", rst_sync_n == 1'b0);
    @(negedge clk);
    rst_n = 1'b1;
    async_in = 1'b0;
    repeat (3) @(negedge clk);

    // Two-cycle latency and upsets in the voted copies
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      check("tk_sync latency", sync0_out == history[1] && sync1_out == history[1]);
      check("tk_sync_voted latency", voted_out == history[1]);
      quiet++;
      if ($urandom_range(0, 5) == 0) begin
        async_in = ~async_in;
      end

      // Upsets two cycles apart at least, so no two copies are wrong at once
      if (quiet >= 3 && $urandom_range(0, 3) == 0) begin
        upset($urandom_range(0, 2), 1'($urandom));
        quiet = 0;
        #1 check("upset hidden by voter", voted_out == history[1]);
      end
    end

    // Reset synchronizer: asynchronous assert, release after two edges
    @(negedge clk);
    rst_async_n = 1'b1;
    @(posedge clk);
    #1 check("release after one edge", rst_sync_n == 1'b0);
    @(posedge clk);
    #1 check("release after two edges", rst_sync_n == 1'b1);
    #2 rst_async_n = 1'b0;
    #1 check("asynchronous assert", rst_sync_n == 1'b0);
    #1 rst_async_n = 1'b1;
    @(posedge clk);
    #1 check("held after one edge", rst_sync_n == 1'b0);
    @(posedge clk);
    #1 check("released again", rst_sync_n == 1'b1);

    $display("tk_sync: %0d upsets injected, %0d errors", upsets, errors);
    if (errors == 0 && upsets > 100) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
    $finish;
  end

endmodule

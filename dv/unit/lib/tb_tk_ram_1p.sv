// Unit test of the one-port RAM model against an array in the testbench
module tb_tk_ram_1p;

  localparam int unsigned CYCLES = 5000;

  logic clk = 1'b0;
  int unsigned errors = 0;
  int unsigned reads = 0;

  always #5 clk = ~clk;

  // Cycle watchdog
  initial begin
    repeat (CYCLES + 1000) @(posedge clk);
    $display("TEST FAILED: watchdog");
    $fatal(1, "watchdog");
  end

  // Fault-log shape and a small depth that is no power of two
  localparam int unsigned WIDE_W = 64;
  localparam int unsigned WIDE_DEPTH = 64;
  localparam int unsigned SMALL_W = 12;
  localparam int unsigned SMALL_DEPTH = 24;

  logic wide_en;
  logic wide_we;
  logic [5:0] wide_addr;
  logic [WIDE_W-1:0] wide_wdata;
  logic [WIDE_W-1:0] wide_rdata;

  logic small_en;
  logic small_we;
  logic [4:0] small_addr;
  logic [SMALL_W-1:0] small_wdata;
  logic [SMALL_W-1:0] small_rdata;

  tk_ram_1p #(
      .WIDTH(WIDE_W),
      .DEPTH(WIDE_DEPTH)
  ) u_wide (
      .clk(clk),
      .en(wide_en),
      .we(wide_we),
      .addr(wide_addr),
      .wdata(wide_wdata),
      .rdata(wide_rdata)
  );

  tk_ram_1p #(
      .WIDTH(SMALL_W),
      .DEPTH(SMALL_DEPTH)
  ) u_small (
      .clk(clk),
      .en(small_en),
      .we(small_we),
      .addr(small_addr),
      .wdata(small_wdata),
      .rdata(small_rdata)
  );

  // Reference contents and the expected read data
  logic [WIDE_W-1:0] wide_model[WIDE_DEPTH];
  logic [SMALL_W-1:0] small_model[SMALL_DEPTH];
  logic [WIDE_W-1:0] wide_expect;
  logic [SMALL_W-1:0] small_expect;
  logic wide_known;
  logic small_known;

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    wide_en = 1'b0;
    small_en = 1'b0;
    wide_we = 1'b0;
    small_we = 1'b0;
    wide_addr = '0;
    small_addr = '0;
    wide_wdata = '0;
    small_wdata = '0;
    wide_known = 1'b0;
    small_known = 1'b0;

    // Fill every word first, so later reads are all defined
    for (int addr = 0; addr < WIDE_DEPTH; addr++) begin
      @(negedge clk);
      wide_en = 1'b1;
      wide_we = 1'b1;
      wide_addr = 6'(addr);
      wide_wdata = {$urandom, $urandom};
      wide_model[addr] = wide_wdata;
      small_en = (addr < SMALL_DEPTH);
      small_we = 1'b1;
      small_addr = 5'(addr % SMALL_DEPTH);
      small_wdata = 12'($urandom);
      if (addr < SMALL_DEPTH) small_model[addr] = small_wdata;
    end

    // Random traffic
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (wide_known && wide_rdata !== wide_expect) begin
        errors++;
        $error("wide read %h, expected %h at %0t", wide_rdata, wide_expect, $time);
      end
      if (small_known && small_rdata !== small_expect) begin
        errors++;
        $error("small read %h, expected %h at %0t", small_rdata, small_expect, $time);
      end

      wide_en = 1'($urandom);
      wide_we = ($urandom_range(0, 2) == 0);
      wide_addr = 6'($urandom_range(0, WIDE_DEPTH - 1));
      wide_wdata = {$urandom, $urandom};
      if (wide_en && wide_we) begin
        wide_model[wide_addr] = wide_wdata;
      end else if (wide_en) begin
        wide_expect = wide_model[wide_addr];
        wide_known  = 1'b1;
        reads++;
      end

      small_en = 1'($urandom);
      small_we = ($urandom_range(0, 2) == 0);
      small_addr = 5'($urandom_range(0, SMALL_DEPTH - 1));
      small_wdata = 12'($urandom);
      if (small_en && small_we) begin
        small_model[small_addr] = small_wdata;
      end else if (small_en) begin
        small_expect = small_model[small_addr];
        small_known  = 1'b1;
        reads++;
      end
    end

    $display("tk_ram_1p: %0d reads, %0d errors", reads, errors);
    if (errors == 0 && reads > 1000) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
    $finish;
  end

endmodule

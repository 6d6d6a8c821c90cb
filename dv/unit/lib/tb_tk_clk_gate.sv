// Unit test of the clock gate model: whole pulses only, enable moving in both phases
module tb_tk_clk_gate;

  localparam int unsigned CYCLES = 4000;
  localparam int unsigned HALF = 10;

  logic clk = 1'b0;
  logic en = 1'b0;
  logic test_en = 1'b0;
  logic gclk;

  logic en_at_edge;
  time rise_time;
  int unsigned errors = 0;
  int unsigned pulses = 0;
  int unsigned expected_pulses = 0;

  always #(HALF) clk = ~clk;

  tk_clk_gate u_dut (
      .clk(clk),
      .en(en),
      .test_en(test_en),
      .gclk(gclk)
  );

  // Cycle watchdog
  initial begin
    repeat (CYCLES + 1000) @(posedge clk);
    $display("TEST FAILED: watchdog");
    $fatal(1, "watchdog");
  end

  // Pulse shape
  always @(posedge gclk) begin
    rise_time = $time;
    pulses++;
    if (clk !== 1'b1) begin
      errors++;
      $error("gclk rose while clk is low at %0t", $time);
    end
  end

  always @(negedge gclk) begin
    if ($time - rise_time != HALF) begin
      errors++;
      $error("gclk pulse of %0t, expected %0d, at %0t", $time - rise_time, HALF, $time);
    end
  end

  // Enable just before each rising edge against the pulse after it
  initial begin
    forever begin
      @(negedge clk);
      #(HALF - 1);
      en_at_edge = en | test_en;
      @(posedge clk);
      #1;
      if (gclk !== en_at_edge) begin
        errors++;
        $error("gclk %b with enable %b at %0t", gclk, en_at_edge, $time);
      end
      if (en_at_edge) expected_pulses++;
    end
  end

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    // Moves stay two time units clear of the edges
    for (int change = 0; change < CYCLES; change++) begin
      @(clk);
      #($urandom_range(1, HALF - 2));
      en = 1'($urandom);
      if ($urandom_range(0, 15) == 0) begin
        test_en = ~test_en;
      end
    end

    repeat (2) @(negedge clk);
    $display("tk_clk_gate: %0d pulses, %0d expected, %0d errors", pulses, expected_pulses, errors);
    if (errors == 0 && pulses > 100 && pulses == expected_pulses) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
    $finish;
  end

endmodule

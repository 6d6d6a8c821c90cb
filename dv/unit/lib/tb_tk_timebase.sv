// Unit test of tk_timebase: tick period, timestamp and a prescaler upset
module tb_tk_timebase;

  localparam int unsigned TICKS = 120;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic tick;
  logic [31:0] timestamp;

  int unsigned errors = 0;
  int unsigned ticks = 0;
  int unsigned cycle = 0;
  int unsigned last_tick_cycle = 0;
  int unsigned upsets = 0;
  logic [6:0] upset_value;
  logic upset_last = 1'b0;

  always #5 clk = ~clk;

  tk_timebase u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .tb_all_tick_us(tick),
      .tb_all_timestamp(timestamp)
  );

  // Cycle watchdog
  initial begin
    repeat (TICKS * 80 + 1000) @(posedge clk);
    $display("TEST FAILED: watchdog");
    $fatal(1, "watchdog");
  end

  // Tick spacing and timestamp
  always @(negedge clk) begin
    if (rst_n) begin
      cycle++;
      if (tick) begin
        ticks++;
        if (cycle - last_tick_cycle != 80) begin
          errors++;
          $error("tick %0d came %0d cycles after the last one", ticks, cycle - last_tick_cycle);
        end
        last_tick_cycle = cycle;
      end
      if (timestamp != ticks) begin
        errors++;
        $error("timestamp %0d after %0d ticks", timestamp, ticks);
      end
    end
  end

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    repeat (3) @(posedge clk);
    if (tick !== 1'b0 || timestamp !== '0) begin
      errors++;
      $error("reset values tick %b timestamp %h", tick, timestamp);
    end
    @(negedge clk);
    #1 rst_n = 1'b1;

    // Upsets in one prescaler copy must not move the ticks
    while (ticks < TICKS) begin
      @(negedge clk);
      #1;
      // Never in two cycles in a row, so each one is a single upset
      if ($urandom_range(0, 40) == 0 && !upset_last) begin
        upset_last = 1'b1;
        upsets++;
        upset_value = u_dut.u_prescale.copy1_q ^ 7'(1 << $urandom_range(0, 6));
        force u_dut.u_prescale.copy1_q = upset_value;
        #1 release u_dut.u_prescale.copy1_q;
      end else begin
        upset_last = 1'b0;
      end
    end

    $display("tk_timebase: %0d ticks, %0d upsets, %0d errors", ticks, upsets, errors);
    if (errors == 0 && upsets > 50) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
    $finish;
  end

endmodule

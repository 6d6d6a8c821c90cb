// Unit test of the SECDED codec: every single and double flip at widths 18, 32 and 57
module tb_tk_secded;

  localparam int unsigned WORDS = 12;

  logic clk = 1'b0;
  int unsigned errors = 0;
  int unsigned checked = 0;

  always #5 clk = ~clk;

  // Cycle watchdog, counted on a free clock
  initial begin
    repeat (2000000) @(posedge clk);
    $display("TEST FAILED: watchdog");
    $fatal(1, "watchdog");
  end

  // One encoder and decoder pair per width
  logic [17:0] data18;
  logic [18+6-1:0] code18;
  logic [18+6-1:0] rx18;
  logic [17:0] out18;
  logic corr18;
  logic unc18;

  logic [31:0] data32;
  logic [32+7-1:0] code32;
  logic [32+7-1:0] rx32;
  logic [31:0] out32;
  logic corr32;
  logic unc32;

  logic [56:0] data57;
  logic [57+7-1:0] code57;
  logic [57+7-1:0] rx57;
  logic [56:0] out57;
  logic corr57;
  logic unc57;

  tk_secded_enc #(
      .DATA_W(18)
  ) u_enc18 (
      .data(data18),
      .code(code18)
  );
  tk_secded_dec #(
      .DATA_W(18)
  ) u_dec18 (
      .code(rx18),
      .data(out18),
      .corrected(corr18),
      .uncorrectable(unc18)
  );

  tk_secded_enc #(
      .DATA_W(32)
  ) u_enc32 (
      .data(data32),
      .code(code32)
  );
  tk_secded_dec #(
      .DATA_W(32)
  ) u_dec32 (
      .code(rx32),
      .data(out32),
      .corrected(corr32),
      .uncorrectable(unc32)
  );

  tk_secded_enc #(
      .DATA_W(57)
  ) u_enc57 (
      .data(data57),
      .code(code57)
  );
  tk_secded_dec #(
      .DATA_W(57)
  ) u_dec57 (
      .code(rx57),
      .data(out57),
      .corrected(corr57),
      .uncorrectable(unc57)
  );

  // Expected outcome for a given number of flipped bits
  task automatic expect_result(input int unsigned width, input int unsigned flips,
                               input logic [63:0] sent, input logic [63:0] got,
                               input logic corrected, input logic uncorrectable);
    logic ok;
    checked++;
    case (flips)
      0: ok = (got == sent) && !corrected && !uncorrectable;
      1: ok = (got == sent) && corrected && !uncorrectable;
      default: ok = !corrected && uncorrectable;
    endcase
    if (!ok) begin
      errors++;
      if (errors < 20) begin
        $error("width %0d, %0d flips: sent %h got %h corrected %b uncorrectable %b", width, flips,
               sent, got, corrected, uncorrectable);
      end
    end
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    for (int word = 0; word < WORDS; word++) begin
      // Corner words first, then random ones
      case (word)
        0: begin
          data18 = '0;
          data32 = '0;
          data57 = '0;
        end
        1: begin
          data18 = '1;
          data32 = '1;
          data57 = '1;
        end
        default: begin
          data18 = 18'($urandom);
          data32 = $urandom;
          data57 = {25'($urandom), $urandom};
        end
      endcase
      #1;

      // Layout {check, data}
      if (code18[17:0] !== data18 || code32[31:0] !== data32 || code57[56:0] !== data57) begin
        errors++;
        $error("data bits are not the low part of the code word");
      end

      // Width 18
      for (int first = -1; first < 24; first++) begin
        for (int second = first; second < 24; second++) begin
          rx18 = code18;
          if (first >= 0) rx18[first] = ~rx18[first];
          if (second > first) rx18[second] = ~rx18[second];
          #1;
          expect_result(18, (first >= 0) + (second > first), 64'(data18), 64'(out18), corr18,
                        unc18);
        end
      end

      // Width 32
      for (int first = -1; first < 39; first++) begin
        for (int second = first; second < 39; second++) begin
          rx32 = code32;
          if (first >= 0) rx32[first] = ~rx32[first];
          if (second > first) rx32[second] = ~rx32[second];
          #1;
          expect_result(32, (first >= 0) + (second > first), 64'(data32), 64'(out32), corr32,
                        unc32);
        end
      end

      // Width 57
      for (int first = -1; first < 64; first++) begin
        for (int second = first; second < 64; second++) begin
          rx57 = code57;
          if (first >= 0) rx57[first] = ~rx57[first];
          if (second > first) rx57[second] = ~rx57[second];
          #1;
          expect_result(57, (first >= 0) + (second > first), 64'(data57), 64'(out57), corr57,
                        unc57);
        end
      end
    end

    $display("tk_secded: %0d code words checked, %0d errors", checked, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
    $finish;
  end

endmodule

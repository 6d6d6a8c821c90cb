// Single-cycle upset by force and release on the paths a test names
`timescale 1ns / 1ps

module tk_upset (
    tk_rail_if rif
);

  // Each path comes from TK_UPSET_PATH<n>. It is forced after a falling edge and released before the
  // rising edge, so the flipped value stays until the path is next written, as an upset would. Without a
  // TK_UPSET_REF<n> to agree with, the path must return to its old value, as a scrubbed word does.
  int unsigned check_cycles;

  initial begin
    if (!$value$plusargs("upset_check_cycles=%d", check_cycles)) check_cycles = 4096 + 256;
  end

`ifdef TK_UPSET_PATH0
  logic [1023:0] forced_0;

  task automatic inject_0(int unsigned bit_index, output bit repaired);
    logic [1023:0] original;
    original = 1024'(`TK_UPSET_PATH0);
    forced_0 = original ^ (1024'(1) << bit_index);
    @(negedge rif.clk);
    force `TK_UPSET_PATH0 = forced_0;
    #3ns;
    release `TK_UPSET_PATH0;
    repeat (check_cycles) @(negedge rif.clk);
`ifdef TK_UPSET_REF0
    repaired = 1024'(`TK_UPSET_PATH0) == 1024'(`TK_UPSET_REF0);
`else
    repaired = 1024'(`TK_UPSET_PATH0) == original;
`endif
  endtask
`endif
`ifdef TK_UPSET_PATH1
  logic [1023:0] forced_1;

  task automatic inject_1(int unsigned bit_index, output bit repaired);
    logic [1023:0] original;
    original = 1024'(`TK_UPSET_PATH1);
    forced_1 = original ^ (1024'(1) << bit_index);
    @(negedge rif.clk);
    force `TK_UPSET_PATH1 = forced_1;
    #3ns;
    release `TK_UPSET_PATH1;
    repeat (check_cycles) @(negedge rif.clk);
`ifdef TK_UPSET_REF1
    repaired = 1024'(`TK_UPSET_PATH1) == 1024'(`TK_UPSET_REF1);
`else
    repaired = 1024'(`TK_UPSET_PATH1) == original;
`endif
  endtask
`endif
`ifdef TK_UPSET_PATH2
  logic [1023:0] forced_2;

  task automatic inject_2(int unsigned bit_index, output bit repaired);
    logic [1023:0] original;
    original = 1024'(`TK_UPSET_PATH2);
    forced_2 = original ^ (1024'(1) << bit_index);
    @(negedge rif.clk);
    force `TK_UPSET_PATH2 = forced_2;
    #3ns;
    release `TK_UPSET_PATH2;
    repeat (check_cycles) @(negedge rif.clk);
`ifdef TK_UPSET_REF2
    repaired = 1024'(`TK_UPSET_PATH2) == 1024'(`TK_UPSET_REF2);
`else
    repaired = 1024'(`TK_UPSET_PATH2) == original;
`endif
  endtask
`endif
`ifdef TK_UPSET_PATH3
  logic [1023:0] forced_3;

  task automatic inject_3(int unsigned bit_index, output bit repaired);
    logic [1023:0] original;
    original = 1024'(`TK_UPSET_PATH3);
    forced_3 = original ^ (1024'(1) << bit_index);
    @(negedge rif.clk);
    force `TK_UPSET_PATH3 = forced_3;
    #3ns;
    release `TK_UPSET_PATH3;
    repeat (check_cycles) @(negedge rif.clk);
`ifdef TK_UPSET_REF3
    repaired = 1024'(`TK_UPSET_PATH3) == 1024'(`TK_UPSET_REF3);
`else
    repaired = 1024'(`TK_UPSET_PATH3) == original;
`endif
  endtask
`endif

  initial begin
    bit repaired;
    rif.upset_done = 1'b0;
    rif.upset_ok   = 1'b0;
    forever begin
      @(posedge rif.upset_req);
      repaired = 1'b0;
      case (rif.upset_index)
`ifdef TK_UPSET_PATH0
        0: inject_0(rif.upset_bit, repaired);
`endif
`ifdef TK_UPSET_PATH1
        1: inject_1(rif.upset_bit, repaired);
`endif
`ifdef TK_UPSET_PATH2
        2: inject_2(rif.upset_bit, repaired);
`endif
`ifdef TK_UPSET_PATH3
        3: inject_3(rif.upset_bit, repaired);
`endif
        default: $display("[%0t] upset: no path %0d in this build", $time, rif.upset_index);
      endcase
      rif.upset_ok   = repaired;
      rif.upset_done = 1'b1;
      @(negedge rif.clk);
      rif.upset_done = 1'b0;
    end
  end

endmodule

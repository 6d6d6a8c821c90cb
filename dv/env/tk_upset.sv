// Single-cycle upset by force and release on the paths a test names
`timescale 1ns / 1ps

module tk_upset (
    tk_rail_if rif
);

  // Each path comes from TK_UPSET_PATH<n>. It is forced after a falling edge and released before the
  // rising edge, so the flipped value stays until the path is next written, as an upset would. Without a
  // TK_UPSET_REF<n> to agree with, the path must return to its old value, as a scrubbed word does. A bit
  // index past the top of the path flips its top bit.
  int unsigned check_cycles;

  initial begin
    if (!$value$plusargs("upset_check_cycles=%d", check_cycles)) check_cycles = 4096 + 256;
  end

  // A path may watch longer than the others, for example a register behind a clock gate
  function automatic int unsigned path_check_cycles(int unsigned index);
    int unsigned cycles;
    if ($value$plusargs($sformatf("upset_check_cycles%0d=%%d", index), cycles)) return cycles;
    return check_cycles;
  endfunction

  // First cycle after the upset from which the path stays repaired, 0 while it is not
  function automatic int unsigned repair_mark(bit equal, int unsigned cycle, int unsigned mark);
    if (!equal) return 0;
    return mark == 0 ? cycle : mark;
  endfunction

  // One injection task a path. REFERENCE is the value the path must return to.
`define TK_UPSET_INJECT(TASK, FORCED, INDEX, PATH, REFERENCE) \
  logic [1023:0] FORCED; \
  task automatic TASK(int unsigned bit_index, output bit repaired, output int unsigned repair_cycle); \
    logic [1023:0] original; \
    bit equal; \
    if (bit_index >= $bits(PATH)) bit_index = $bits(PATH) - 1; \
    rif.upset_bit_used = bit_index; \
    @(negedge rif.clk); \
    original = 1024'(PATH); \
    FORCED = original ^ (1024'(1) << bit_index); \
    force PATH = FORCED; \
    #3ns; \
    release PATH; \
    repair_cycle = 0; \
    for (int unsigned c = 1; c <= path_check_cycles(INDEX); c++) begin \
      @(negedge rif.clk); \
      equal = 1024'(PATH) == REFERENCE; \
      repair_cycle = repair_mark(equal, c, repair_cycle); \
    end \
    repaired = repair_cycle != 0; \
  endtask

`ifdef TK_UPSET_PATH0
`ifdef TK_UPSET_REF0
  `TK_UPSET_INJECT(inject_0, forced_0, 0, `TK_UPSET_PATH0, 1024'(`TK_UPSET_REF0))
`else
  `TK_UPSET_INJECT(inject_0, forced_0, 0, `TK_UPSET_PATH0, original)
`endif
`endif

`ifdef TK_UPSET_PATH1
`ifdef TK_UPSET_REF1
  `TK_UPSET_INJECT(inject_1, forced_1, 1, `TK_UPSET_PATH1, 1024'(`TK_UPSET_REF1))
`else
  `TK_UPSET_INJECT(inject_1, forced_1, 1, `TK_UPSET_PATH1, original)
`endif
`endif

`ifdef TK_UPSET_PATH2
`ifdef TK_UPSET_REF2
  `TK_UPSET_INJECT(inject_2, forced_2, 2, `TK_UPSET_PATH2, 1024'(`TK_UPSET_REF2))
`else
  `TK_UPSET_INJECT(inject_2, forced_2, 2, `TK_UPSET_PATH2, original)
`endif
`endif

`ifdef TK_UPSET_PATH3
`ifdef TK_UPSET_REF3
  `TK_UPSET_INJECT(inject_3, forced_3, 3, `TK_UPSET_PATH3, 1024'(`TK_UPSET_REF3))
`else
  `TK_UPSET_INJECT(inject_3, forced_3, 3, `TK_UPSET_PATH3, original)
`endif
`endif

`ifdef TK_UPSET_PATH4
`ifdef TK_UPSET_REF4
  `TK_UPSET_INJECT(inject_4, forced_4, 4, `TK_UPSET_PATH4, 1024'(`TK_UPSET_REF4))
`else
  `TK_UPSET_INJECT(inject_4, forced_4, 4, `TK_UPSET_PATH4, original)
`endif
`endif

`ifdef TK_UPSET_PATH5
`ifdef TK_UPSET_REF5
  `TK_UPSET_INJECT(inject_5, forced_5, 5, `TK_UPSET_PATH5, 1024'(`TK_UPSET_REF5))
`else
  `TK_UPSET_INJECT(inject_5, forced_5, 5, `TK_UPSET_PATH5, original)
`endif
`endif

`ifdef TK_UPSET_PATH6
`ifdef TK_UPSET_REF6
  `TK_UPSET_INJECT(inject_6, forced_6, 6, `TK_UPSET_PATH6, 1024'(`TK_UPSET_REF6))
`else
  `TK_UPSET_INJECT(inject_6, forced_6, 6, `TK_UPSET_PATH6, original)
`endif
`endif

`ifdef TK_UPSET_PATH7
`ifdef TK_UPSET_REF7
  `TK_UPSET_INJECT(inject_7, forced_7, 7, `TK_UPSET_PATH7, 1024'(`TK_UPSET_REF7))
`else
  `TK_UPSET_INJECT(inject_7, forced_7, 7, `TK_UPSET_PATH7, original)
`endif
`endif

  initial begin
    bit repaired;
    int unsigned repair_cycle;
    rif.upset_done = 1'b0;
    rif.upset_ok   = 1'b0;
    rif.upset_repair_cycles = 0;
    forever begin
      @(posedge rif.upset_req);
      repaired = 1'b0;
      repair_cycle = 0;
      case (rif.upset_index)
`ifdef TK_UPSET_PATH0
        0: inject_0(rif.upset_bit, repaired, repair_cycle);
`endif
`ifdef TK_UPSET_PATH1
        1: inject_1(rif.upset_bit, repaired, repair_cycle);
`endif
`ifdef TK_UPSET_PATH2
        2: inject_2(rif.upset_bit, repaired, repair_cycle);
`endif
`ifdef TK_UPSET_PATH3
        3: inject_3(rif.upset_bit, repaired, repair_cycle);
`endif
`ifdef TK_UPSET_PATH4
        4: inject_4(rif.upset_bit, repaired, repair_cycle);
`endif
`ifdef TK_UPSET_PATH5
        5: inject_5(rif.upset_bit, repaired, repair_cycle);
`endif
`ifdef TK_UPSET_PATH6
        6: inject_6(rif.upset_bit, repaired, repair_cycle);
`endif
`ifdef TK_UPSET_PATH7
        7: inject_7(rif.upset_bit, repaired, repair_cycle);
`endif
        default: $display("[%0t] upset: no path %0d in this build", $time, rif.upset_index);
      endcase
      rif.upset_ok = repaired;
      rif.upset_repair_cycles = repair_cycle;
      rif.upset_done = 1'b1;
      @(negedge rif.clk);
      rif.upset_done = 1'b0;
    end
  end

endmodule

`undef TK_UPSET_INJECT

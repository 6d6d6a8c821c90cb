// Three two-flop synchronizers behind a majority voter
//
// An upset in any one synchronizer flop changes only that copy for at most two
// cycles, and the voter hides it. The copies can disagree for a cycle when the
// input moves near the clock edge, which only shifts the voted edge by a cycle.
// sync_next is the vote of the first flops, the value sync_out takes at the next
// edge. Logic that reads it must end in a flop, which then has a cycle less that
// logic's delay for a metastable first stage to resolve.
module tk_sync_voted #(
    parameter logic RESET = 1'b0
) (
    input  logic clk,
    input  logic rst_n,
    input  logic async_in,
    output logic sync_out,
    output logic sync_next
);

  logic [2:0] copy_out;
  logic [2:0] copy_next;

  for (genvar copy = 0; copy < 3; copy++) begin : g_copy
    tk_sync #(
        .RESET(RESET)
    ) u_sync (
        .clk(clk),
        .rst_n(rst_n),
        .async_in(async_in),
        .sync_out(copy_out[copy]),
        .sync_next(copy_next[copy])
    );
  end

  assign sync_out = (copy_out[0] & copy_out[1]) | (copy_out[1] & copy_out[2]) |
      (copy_out[0] & copy_out[2]);
  assign sync_next = (copy_next[0] & copy_next[1]) | (copy_next[1] & copy_next[2]) |
      (copy_next[0] & copy_next[2]);

endmodule

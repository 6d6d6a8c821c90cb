// Voted reset synchronizer, asynchronous assert and synchronous release
//
// Three two-flop copies clear at once with rst_async_n and each releases at
// its second rising edge. Their majority is the design's reset, so an upset in
// any one flop is outvoted and the copy reloads 1 at the next edges. A copy
// whose first flop resolves late only shifts the voted release by a cycle.
module tk_rst_sync (
    input  logic clk,
    input  logic rst_async_n,
    output logic rst_sync_n
);

  logic [2:0] copy_out;

  for (genvar copy = 0; copy < 3; copy++) begin : g_copy
    // Kept so that synthesis neither merges the copies nor moves logic between the flops
    (* keep *)logic meta_q;
    (* keep *)logic sync_q;

    always_ff @(posedge clk or negedge rst_async_n) begin
      if (!rst_async_n) begin
        meta_q <= 1'b0;
        sync_q <= 1'b0;
      end else begin
        meta_q <= 1'b1;
        sync_q <= meta_q;
      end
    end

    assign copy_out[copy] = sync_q;
  end

  // The voter drives asynchronous clears, so it must stay a sum of all three
  // pair terms. With two copies at 1 their term holds the output while the
  // third one flips, and no restructured form may glitch in that case.
  (* keep *) logic [2:0] pair_high;

  assign pair_high = {
    copy_out[0] & copy_out[1], copy_out[1] & copy_out[2], copy_out[0] & copy_out[2]
  };
  assign rst_sync_n = |pair_high;

endmodule

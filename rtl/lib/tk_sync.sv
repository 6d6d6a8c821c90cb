// Two-flop synchronizer for one asynchronous input
module tk_sync #(
    parameter logic RESET = 1'b0
) (
    input  logic clk,
    input  logic rst_n,
    input  logic async_in,
    output logic sync_out,
    output logic sync_next
);

  // Kept so that synthesis neither merges parallel synchronizers nor moves logic between the flops
  (* keep *)logic meta_q;
  (* keep *)logic sync_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_q <= RESET;
      sync_q <= RESET;
    end else begin
      meta_q <= async_in;
      sync_q <= meta_q;
    end
  end

  assign sync_out  = sync_q;
  assign sync_next = meta_q;

endmodule

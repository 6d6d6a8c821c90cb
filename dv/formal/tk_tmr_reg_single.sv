// One copy of the voted register, for harnesses that see no upsets
//
// With TK_FREE_W defined, TK_FREE_BITS bits from TK_FREE_LSB up of every
// register of that width are free in every cycle, which lets a harness drop
// a timer that only gates a transition.
module tk_tmr_reg #(
    parameter int unsigned W = 1,
    parameter logic [W-1:0] RESET = '0
) (
    input logic clk,
    input logic rst_n,
    input logic en,
    input logic [W-1:0] d,
    output logic [W-1:0] q,
    output logic err
);

`ifdef TK_FREE_W
  localparam logic [W-1:0] FREE_MASK = (W == `TK_FREE_W) ?
      W'(((W + 1)'(1) << `TK_FREE_BITS) - 1'b1) << `TK_FREE_LSB : '0;
`else
  localparam logic [W-1:0] FREE_MASK = '0;
`endif

  logic [W-1:0] held_q;
  (* anyseq *)logic [W-1:0] free_value;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= RESET;
    end else if (en) begin
      held_q <= d;
    end
  end

  assign q   = (held_q & ~FREE_MASK) | (free_value & FREE_MASK);
  assign err = 1'b0;

endmodule

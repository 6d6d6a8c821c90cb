// Triple-voted register for FSM state and the counters that decide transitions
//
// Three copies hold the same word and a bitwise majority voter gives q, which
// also feeds the owner's next-state logic. Each copy loads d when en is high
// and reloads the voted word otherwise, so an upset in one copy is masked at
// once and repaired at the next clock edge. err flags any disagreement.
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

  // Synthesis merges identical flops with identical inputs, so every copy
  // carries keep to survive as its own flop.
  (* keep *)logic [W-1:0] copy0_q;
  (* keep *)logic [W-1:0] copy1_q;
  (* keep *)logic [W-1:0] copy2_q;

  logic [W-1:0] voted;
  logic [W-1:0] next;

  // Majority vote
  assign voted = (copy0_q & copy1_q) | (copy1_q & copy2_q) | (copy0_q & copy2_q);
  assign next  = en ? d : voted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy0_q <= RESET;
    end else begin
      copy0_q <= next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy1_q <= RESET;
    end else begin
      copy1_q <= next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy2_q <= RESET;
    end else begin
      copy2_q <= next;
    end
  end

  assign q   = voted;
  assign err = |((copy0_q ^ copy1_q) | (copy1_q ^ copy2_q));

endmodule

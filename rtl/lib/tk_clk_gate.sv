// Clock gate wrapper, behavioural model of an integrated clock gate
//
// The enable is caught by a latch that is open while clk is low, so a change
// of en or test_en during the high phase cannot cut a pulse. A technology
// clock gate cell replaces this module in synthesis.
module tk_clk_gate (
    input  logic clk,
    input  logic en,
    input  logic test_en,
    output logic gclk
);

  logic en_latched;

  always_latch begin
    if (!clk) begin
      en_latched = en | test_en;
    end
  end

  assign gclk = clk & en_latched;

endmodule

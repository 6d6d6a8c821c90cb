// Simulation model of the SG13G2 one-port SRAM macro, 64 words of 64 bits
//
// Written from the macro's data sheet. An enabled port reads, writes under
// the bit mask, or writes through to the output at the rising clock edge.
// The output holds its value through idle cycles and plain writes. The BIST
// port takes over address, data, controls and clock while A_BIST_EN is high.
// A control or address pin that is unknown at an edge leaves the output, and
// for a write the addressed word, unknown.
module RM_IHPSG13_1P_64x64_c2_bm_bist (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [ 5:0] A_ADDR,
    input  logic [63:0] A_DIN,
    input  logic        A_DLY,
    output logic [63:0] A_DOUT,
    input  logic [63:0] A_BM,
    input  logic        A_BIST_CLK,
    input  logic        A_BIST_EN,
    input  logic        A_BIST_MEN,
    input  logic        A_BIST_WEN,
    input  logic        A_BIST_REN,
    input  logic [ 5:0] A_BIST_ADDR,
    input  logic [63:0] A_BIST_DIN,
    input  logic [63:0] A_BIST_BM
);

  localparam int unsigned WORDS = 64;
  localparam int unsigned BITS = 64;

  logic [BITS-1:0] memory[WORDS];
  logic [BITS-1:0] dout_q;

  // Port selection
  logic port_clk;
  logic port_men;
  logic port_wen;
  logic port_ren;
  logic [5:0] port_addr;
  logic [BITS-1:0] port_din;
  logic [BITS-1:0] port_bm;

  assign port_clk  = A_BIST_EN ? A_BIST_CLK : A_CLK;
  assign port_men  = A_BIST_EN ? A_BIST_MEN : A_MEN;
  assign port_wen  = A_BIST_EN ? A_BIST_WEN : A_WEN;
  assign port_ren  = A_BIST_EN ? A_BIST_REN : A_REN;
  assign port_addr = A_BIST_EN ? A_BIST_ADDR : A_ADDR;
  assign port_din  = A_BIST_EN ? A_BIST_DIN : A_DIN;
  assign port_bm   = A_BIST_EN ? A_BIST_BM : A_BM;

  // A_DLY only trims internal timing, so the model leaves it unused
  logic unused_dly;
  assign unused_dly = A_DLY;

  // Access
  logic [BITS-1:0] written;

  assign written = (memory[port_addr] & ~port_bm) | (port_din & port_bm);

  always_ff @(posedge port_clk) begin
    if ($isunknown({A_BIST_EN, port_men})) begin
      dout_q <= 'x;
    end else if (port_men) begin
      if ($isunknown({port_wen, port_ren})) begin
        dout_q <= 'x;
        if ($isunknown(port_addr)) begin
          for (int word = 0; word < WORDS; word++) begin
            memory[word] <= 'x;
          end
        end else if (port_wen !== 1'b0) begin
          memory[port_addr] <= 'x;
        end
      end else if ($isunknown(port_addr)) begin
        if (port_ren) begin
          dout_q <= 'x;
        end
        if (port_wen) begin
          for (int word = 0; word < WORDS; word++) begin
            memory[word] <= 'x;
          end
        end
      end else begin
        if (port_wen) begin
          memory[port_addr] <= written;
        end
        if (port_wen && port_ren) begin
          dout_q <= written;
        end else if (port_ren) begin
          dout_q <= memory[port_addr];
        end
      end
    end
  end

  assign A_DOUT = dout_q;

endmodule

// One-port RAM wrapper, flop model
//
// One access per cycle: a read (en and not we) gives rdata in the next cycle,
// and rdata holds its value through writes and idle cycles. Arrays over 4,096
// bits are to map to an SG13G2 SRAM macro (RM_IHPSG13_1P_*) behind this same
// port list, because the layout flow refuses larger flop memories.
module tk_ram_1p #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk,
    input logic en,
    input logic we,
    input logic [ADDR_W-1:0] addr,
    input logic [WIDTH-1:0] wdata,
    output logic [WIDTH-1:0] rdata
);

  // Storage has no reset, like the macro it stands for
  logic [WIDTH-1:0] mem[DEPTH];
  logic [WIDTH-1:0] rdata_q;

  always_ff @(posedge clk) begin
    if (en && we) begin
      mem[addr] <= wdata;
    end
  end

  always_ff @(posedge clk) begin
    if (en && !we) begin
      rdata_q <= mem[addr];
    end
  end

  assign rdata = rdata_q;

endmodule

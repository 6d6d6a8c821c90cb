// One-port RAM wrapper
//
// One access per cycle: a read (en and not we) gives rdata in the next cycle,
// and rdata holds its value through writes and idle cycles. Arrays of 64
// words and 4,096 bits or more are built from SG13G2 SRAM macros of 64 words
// by 64 bits placed side by side, and smaller arrays from flops. The layout
// flow refuses flop memories over 4,096 bits, and one macro takes about a
// fifth of the area of 4,096 flops, so the limit itself goes to a macro.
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

  localparam int unsigned MACRO_MIN_BITS = 4096;
  localparam int unsigned MACRO_WIDTH = 64;
  localparam int unsigned MACRO_DEPTH = 64;
  localparam int unsigned MACRO_COUNT = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned BANK_WIDTH = MACRO_COUNT * MACRO_WIDTH;

  if (WIDTH * DEPTH >= MACRO_MIN_BITS) begin : g_macro
    if (DEPTH != MACRO_DEPTH) begin : g_shape_check
      $error("tk_ram_1p: %0d words of %0d bits fit no SRAM macro", DEPTH, WIDTH);
    end

    logic [BANK_WIDTH-1:0] bank_wdata;
    logic [BANK_WIDTH-1:0] bank_rdata;

    assign bank_wdata = BANK_WIDTH'(wdata);

    // The BIST port stays off and A_DLY is tied high, as the data sheet recommends
    for (genvar bank = 0; bank < MACRO_COUNT; bank++) begin : g_bank
      RM_IHPSG13_1P_64x64_c2_bm_bist u_sram (
          .A_CLK(clk),
          .A_MEN(en),
          .A_WEN(we),
          .A_REN(!we),
          .A_ADDR(addr),
          .A_DIN(bank_wdata[bank*MACRO_WIDTH+:MACRO_WIDTH]),
          .A_DLY(1'b1),
          .A_DOUT(bank_rdata[bank*MACRO_WIDTH+:MACRO_WIDTH]),
          .A_BM({MACRO_WIDTH{1'b1}}),
          .A_BIST_CLK(1'b0),
          .A_BIST_EN(1'b0),
          .A_BIST_MEN(1'b0),
          .A_BIST_WEN(1'b0),
          .A_BIST_REN(1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN('0),
          .A_BIST_BM('0)
      );
    end

    // Bits above WIDTH are written as zero and never read
    logic unused_bank_rdata;
    assign unused_bank_rdata = ^bank_rdata;
    assign rdata = bank_rdata[WIDTH-1:0];

  end else begin : g_flop
    // Storage has no reset, like the macro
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
  end

endmodule

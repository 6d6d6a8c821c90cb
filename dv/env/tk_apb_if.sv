// APB4 host port of the testbench
`timescale 1ns / 1ps
interface tk_apb_if (
    input logic clk
);
  import tk_pkg::*;

  logic psel;
  logic penable;
  logic pwrite;
  apb_addr_t paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic presetn;
endinterface

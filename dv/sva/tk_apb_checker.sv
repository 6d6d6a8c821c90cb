// APB4 protocol checker for a slave port
module tk_apb_checker #(
    parameter int unsigned ADDR_W = 12
) (
    input logic clk,
    input logic rst_n,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [ADDR_W-1:0] paddr,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    input logic pready,
    input logic pslverr
);

  // Master sequencing
  a_enable_needs_select :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel);

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) (psel && !penable) |=> (psel && penable));

  a_stable_while_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
    (psel && penable && !pready) |=> (psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  )));

  // Slave response
  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready);

  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> (psel && penable));

  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> (!pready && !pslverr));

  // Coverage of the response kinds
  c_wait_state :
  cover property (@(posedge clk) disable iff (!rst_n) psel && penable && !pready);

  c_error :
  cover property (@(posedge clk) disable iff (!rst_n) pslverr);

endmodule

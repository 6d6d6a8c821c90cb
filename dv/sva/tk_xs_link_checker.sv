// Bound checker for the frame transmitter of the cross-strap link
module tk_xs_link_checker
  import tk_xs_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic req_valid,
    input xs_frame_t req_frame,
    input logic req_ready,
    input logic tx_sent,
    input logic tx_busy,
    input logic tx_frame_start,
    input logic xs_tx,
    input logic phy_busy,
    input logic [XS_LEN_W-1:0] frame_len
);

  localparam int unsigned BYTE_CYCLES = XS_BIT_CYCLES * XS_BYTE_BITS;

  // Low at the first edge after a reset, so that $past never reaches into it
  logic live_q;
  int unsigned frame_cycles_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
      frame_cycles_q <= 0;
    end else begin
      live_q <= 1'b1;
      frame_cycles_q <= tx_frame_start ? 1 : frame_cycles_q + 1;
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  // Line high in reset
  a_reset_line :
  assert property (!rst_n |-> xs_tx)
  else $error("tk_xs_frame_tx: line low in reset");

  default disable iff (!rst_n);

  // Request handshake
  a_ready_idle :
  assert property (req_ready == !tx_busy)
  else $error("tk_xs_frame_tx: ready while busy");

  a_take_busy :
  assert property (req_valid && req_ready |=> tx_busy)
  else $error("tk_xs_frame_tx: request taken but not busy");

  a_request_held :
  assert property (req_valid && !req_ready |=> req_valid && $stable(req_frame))
  else $error("tk_xs_frame_tx: request withdrawn or changed before it was taken");

  // Strobes
  a_sent_pulse :
  assert property (tx_sent |=> !tx_sent)
  else $error("tk_xs_frame_tx: sent longer than a cycle");

  a_start_pulse :
  assert property (tx_frame_start |=> !tx_frame_start)
  else $error("tk_xs_frame_tx: frame start longer than a cycle");

  a_start_line :
  assert property (live_q && tx_frame_start |-> !xs_tx && $past(xs_tx))
  else $error("tk_xs_frame_tx: frame start without the start bit's first cycle");

  a_sent_busy :
  assert property (tx_sent |-> tx_busy)
  else $error("tk_xs_frame_tx: sent while idle");

  // Frame length and the gap after it
  a_frame_length :
  assert property (tx_sent |-> frame_cycles_q == BYTE_CYCLES * (5 + frame_len))
  else $error("tk_xs_frame_tx: frame took %0d cycles", frame_cycles_q);

  a_gap :
  assert property (tx_sent |-> xs_tx [* XS_FRAME_GAP])
  else $error("tk_xs_frame_tx: gap after a frame shorter than %0d cycles", XS_FRAME_GAP);

  // Bytes back to back: the byte transmitter idles only at the frame's end
  a_back_to_back :
  assert property (live_q && $fell(phy_busy) |-> tx_sent)
  else $error("tk_xs_frame_tx: idle line inside a frame");

endmodule

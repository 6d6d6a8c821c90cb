// Bound checker for the frame receiver of the cross-strap link
module tk_xs_link_rx_checker
  import tk_xs_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic rx_clear_counts,
    input logic rx_frame_valid,
    input xs_frame_t rx_frame,
    input xs_counts_t rx_counts,
    input logic phy_valid,
    input logic phy_framing_err,
    input logic phy_glitch,
    input logic phy_start,
    input logic phy_busy
);

  // The shortest frame lasts 400 cycles; this leaves room for a fast sender
  localparam int unsigned FRAME_SPACING = 380;

  function automatic logic payload_clear(input xs_frame_t frame);
    for (int index = 0; index < XS_MAX_LEN; index++) begin
      if (index >= frame.header.len && frame.payload[index] != '0) return 1'b0;
    end
    return 1'b1;
  endfunction

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Byte receiver strobes
  a_phy_onehot :
  assert property ($onehot0({phy_valid, phy_framing_err, phy_glitch}))
  else $error("tk_xs_frame_rx: byte strobes together");

  a_phy_start_busy :
  assert property (phy_start |-> phy_busy)
  else $error("tk_xs_frame_rx: start edge without a byte under way");

  a_phy_end_idle :
  assert property (phy_valid || phy_framing_err || phy_glitch |-> !phy_busy)
  else $error("tk_xs_frame_rx: byte ended but the receiver is not hunting");

  // Delivered frames
  a_valid_pulse :
  assert property (rx_frame_valid |=> !rx_frame_valid [* FRAME_SPACING])
  else $error("tk_xs_frame_rx: frames closer than a frame length");

  a_valid_sound :
  assert property (rx_frame_valid |-> rx_frame.header.len <= XS_MAX_LEN &&
      xs_type_known(rx_frame.header.frame_type) && xs_role_valid(rx_frame.header.role) &&
      payload_clear(rx_frame))
  else $error("tk_xs_frame_rx: delivered frame %p breaks the frame rules", rx_frame.header);

  a_good_counted :
  assert property (rx_frame_valid && !rx_clear_counts && rx_counts.good != '1 |=>
      rx_counts.good == $past(rx_counts.good) + 1'b1)
  else $error("tk_xs_frame_rx: delivered frame not counted");

  // Counts only grow until cleared
  a_counts_grow :
  assert property (!rx_clear_counts |=> rx_counts.good >= $past(rx_counts.good) &&
      rx_counts.crc_err >= $past(rx_counts.crc_err) &&
      rx_counts.framing_err >= $past(rx_counts.framing_err) &&
      rx_counts.length_err >= $past(rx_counts.length_err) &&
      rx_counts.type_err >= $past(rx_counts.type_err) &&
      rx_counts.stray >= $past(rx_counts.stray) && rx_counts.glitch >= $past(rx_counts.glitch))
  else $error("tk_xs_frame_rx: a count went down");

  a_counts_clear :
  assert property (rx_clear_counts |=> rx_counts == '0)
  else $error("tk_xs_frame_rx: counts not cleared");

endmodule

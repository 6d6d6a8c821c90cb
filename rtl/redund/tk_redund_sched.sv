// Transmit scheduler of the cross-strap unit
//
// We keep the frame transmitter busy with one frame after the other. The
// owner sends MIRROR parts, a RETIRE and then an OFFER go out as the next
// frame when they are due, and every other role sends STATUS frames, with an
// ACCEPT next after an accepted offer. An owner's frame ends with its retired
// mask. An OFFER, and every frame while handing over, is requested
// two cycles before the master count wraps, so its start bit leaves at count 0.
module tk_redund_sched
  import tk_pkg::*;
  import tk_xs_pkg::xs_frame_t;
(
    input logic clk,
    input logic rst_n,
    input logic [3:0] own_all_role,
    input logic own_mirror_send,
    input logic own_sched_offer_due,
    input logic [3:0] own_sched_offer_set,
    input logic [7:0] own_sched_offer_span,
    input logic own_sched_accept,
    input logic [3:0] own_sched_accept_set,
    input count_t own_period,
    input logic [7:0] cfg_sched_release_periods,
    input count_t dpwm_xs_count,
    input logic [15:0] scrub_xs_crc,
    input logic scrub_xs_crc_valid,
    input logic mirror_sched_set_valid,
    input logic [3:0] mirror_sched_set_id,
    input xs_part_t mirror_sched_part,
    input xs_part_t mirror_sched_retire,
    input logic [MAX_CH-1:0] mirror_sched_mask,
    output logic sched_mirror_take,
    output logic sched_mirror_frame_take,

    // Frame transmitter
    input logic tx_sched_ready,
    input logic tx_sched_start,
    input logic tx_sched_sent,
    output logic sched_tx_valid,
    output xs_frame_t sched_tx_frame,

    // Events for the ownership state machine
    output logic sched_own_part0,
    output logic sched_own_set_end,
    output logic sched_own_offer_start,
    output logic sched_own_offer_end,
    output logic [3:0] sched_own_status_set,
    output logic sched_own_status_valid,
    output logic sched_tmr_err
);

  import tk_xs_pkg::XS_TYPE_STATUS;
  import tk_xs_pkg::XS_TYPE_MIRROR;
  import tk_xs_pkg::XS_TYPE_OFFER;
  import tk_xs_pkg::XS_TYPE_ACCEPT;
  import tk_xs_pkg::XS_TYPE_RETIRE;
  import tk_xs_pkg::XS_ROLE_OWNER;
  import tk_xs_pkg::XS_ROLE_HANDING_OVER;

  localparam logic [3:0] LEN_STATUS = 4'd3;
  localparam logic [3:0] LEN_MIRROR = 4'd8;
  localparam logic [3:0] LEN_OFFER = 4'd4;
  localparam logic [3:0] LEN_ACCEPT = 4'd1;
  localparam logic [3:0] LEN_RETIRE = 4'd6;
  localparam logic [3:0] LAST_PART = 4'd4;

  typedef struct packed {
    logic [3:0] seq;
    logic accept_due;
    logic [3:0] accept_set;
    logic set_in_flight;
    logic offer_in_flight;
    logic [3:0] status_set;
    logic status_valid;
  } sched_ctrl_t;

  sched_ctrl_t ctrl_q;
  sched_ctrl_t ctrl_d;
  logic ctrl_err;

  tk_tmr_reg #(
      .W($bits(sched_ctrl_t)),
      .RESET('0)
  ) u_ctrl (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(ctrl_d),
      .q(ctrl_q),
      .err(ctrl_err)
  );

  // Frame choice
  logic at_period_end;
  logic send_offer;
  logic send_accept;
  logic send_mirror;
  logic send_retire;
  logic owner_frame;
  logic aligned_only;
  logic take;

  assign at_period_end = (dpwm_xs_count == own_period - 8'd2);
  assign aligned_only = own_sched_offer_due || (own_all_role == XS_ROLE_HANDING_OVER);
  assign send_retire = own_mirror_send && mirror_sched_retire.valid;
  assign send_offer = own_mirror_send && own_sched_offer_due && !send_retire;
  assign send_accept = !own_mirror_send && ctrl_q.accept_due;
  assign send_mirror = own_mirror_send && !own_sched_offer_due && !send_retire &&
      mirror_sched_part.valid;
  assign owner_frame = (own_all_role == XS_ROLE_OWNER) || (own_all_role == XS_ROLE_HANDING_OVER);
  assign sched_tx_valid = tx_sched_ready && (!aligned_only || at_period_end);
  assign take = sched_tx_valid;

  always_comb begin
    sched_tx_frame = '0;
    sched_tx_frame.header.seq = ctrl_q.seq;
    sched_tx_frame.header.role = own_all_role;
    if (send_retire) begin
      sched_tx_frame.header.frame_type = XS_TYPE_RETIRE;
      sched_tx_frame.header.len = LEN_RETIRE;
      sched_tx_frame.payload[7:0] = mirror_sched_retire.payload;
    end else if (send_offer) begin
      sched_tx_frame.header.frame_type = XS_TYPE_OFFER;
      sched_tx_frame.header.len = LEN_OFFER;
      sched_tx_frame.payload[0] = {4'd0, own_sched_offer_set};
      sched_tx_frame.payload[1] = own_period;
      sched_tx_frame.payload[2] = cfg_sched_release_periods;
      sched_tx_frame.payload[3] = own_sched_offer_span;
    end else if (send_mirror) begin
      sched_tx_frame.header.frame_type = XS_TYPE_MIRROR;
      sched_tx_frame.header.len = LEN_MIRROR;
      sched_tx_frame.payload[7:0] = mirror_sched_part.payload;
    end else if (send_accept) begin
      sched_tx_frame.header.frame_type = XS_TYPE_ACCEPT;
      sched_tx_frame.header.len = LEN_ACCEPT;
      sched_tx_frame.payload[0] = {4'd0, ctrl_q.accept_set};
    end else begin
      sched_tx_frame.header.frame_type = XS_TYPE_STATUS;
      sched_tx_frame.header.len = LEN_STATUS;
      sched_tx_frame.payload[0] = {
        2'd0, scrub_xs_crc_valid, mirror_sched_set_valid, mirror_sched_set_id
      };
      sched_tx_frame.payload[1] = scrub_xs_crc[7:0];
      sched_tx_frame.payload[2] = scrub_xs_crc[15:8];
    end

    // Every frame of an owner ends with its retired mask
    if (owner_frame) begin
      sched_tx_frame.payload[sched_tx_frame.header.len] = 8'(mirror_sched_mask);
      sched_tx_frame.header.len = sched_tx_frame.header.len + 4'd1;
    end
  end

  // Bookkeeping of the frames in flight
  logic take_status;
  logic take_part0;
  logic take_last_part;

  assign take_status = take && !send_offer && !send_mirror && !send_accept && !send_retire;
  assign take_part0 = take && send_mirror && (mirror_sched_part.payload[0][3:0] == '0);
  assign take_last_part = take && send_mirror && (mirror_sched_part.payload[0][3:0] == LAST_PART);

  always_comb begin
    ctrl_d = ctrl_q;
    if (take) begin
      ctrl_d.seq = ctrl_q.seq + 1'b1;
    end

    if (own_sched_accept) begin
      ctrl_d.accept_due = 1'b1;
      ctrl_d.accept_set = own_sched_accept_set;
    end else if ((take && send_accept) || own_mirror_send) begin
      ctrl_d.accept_due = 1'b0;
    end

    if (take_status) begin
      ctrl_d.status_set   = mirror_sched_set_id;
      ctrl_d.status_valid = mirror_sched_set_valid;
    end

    if (tx_sched_sent) begin
      ctrl_d.set_in_flight   = 1'b0;
      ctrl_d.offer_in_flight = 1'b0;
    end
    if (take_last_part) begin
      ctrl_d.set_in_flight = 1'b1;
    end
    if (take && send_offer) begin
      ctrl_d.offer_in_flight = 1'b1;
    end
  end

  assign sched_mirror_take = take && send_mirror;
  assign sched_mirror_frame_take = take;
  assign sched_own_part0 = take_part0;
  assign sched_own_set_end = tx_sched_sent && ctrl_q.set_in_flight;
  assign sched_own_offer_start = tx_sched_start && ctrl_q.offer_in_flight;
  assign sched_own_offer_end = tx_sched_sent && ctrl_q.offer_in_flight;
  assign sched_own_status_set = ctrl_q.status_set;
  assign sched_own_status_valid = ctrl_q.status_valid;
  assign sched_tmr_err = ctrl_err;

endmodule

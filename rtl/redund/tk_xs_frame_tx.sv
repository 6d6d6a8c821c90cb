// Frame transmitter of the cross-strap link
//
// A request is taken only while we are idle. We then hand the SOF, the two
// header bytes, len payload bytes and the CRC to the byte transmitter, which
// sends them back to back, and the CRC is updated as each covered byte leaves.
// After the last stop bit we keep the line idle for the frame gap before we
// are ready again. Leaving reset we wait a byte and a gap, because a reset can
// cut a byte that the receiver is still sampling. A request with len above 9 is sent as it stands, with the
// payload bytes repeating, so that the receiver drops it as a length error.
module tk_xs_frame_tx
  import tk_xs_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic req_valid,
    input xs_frame_t req_frame,
    output logic req_ready,
    output logic tx_sent,
    output logic tx_busy,
    output logic tx_frame_start,
    output logic xs_tx,
    output logic tx_tmr_err
);

  localparam int unsigned INDEX_W = 5;
  localparam int unsigned BYTE_CYCLES = XS_BIT_CYCLES * XS_BYTE_BITS;
  localparam int unsigned GAP_W = $clog2(BYTE_CYCLES + XS_FRAME_GAP);
  localparam logic [INDEX_W-1:0] INDEX_SOF = '0;
  localparam logic [INDEX_W-1:0] INDEX_TYPE = INDEX_W'(1);
  localparam logic [INDEX_W-1:0] INDEX_LEN = INDEX_W'(2);
  localparam logic [INDEX_W-1:0] INDEX_PAYLOAD = INDEX_W'(3);
  // The gap timer counts down to 0, where we are ready. The request needs one
  // more cycle to reach the byte transmitter, so the idle line lasts exactly
  // XS_FRAME_GAP after a frame.
  localparam logic [GAP_W-1:0] GAP_FRAME = GAP_W'(XS_FRAME_GAP - 3);
  localparam logic [GAP_W-1:0] GAP_RESET = GAP_W'(BYTE_CYCLES + XS_FRAME_GAP - 3);

  typedef enum logic [1:0] {
    TX_IDLE,
    TX_SEND,
    TX_LAST,
    TX_GAP
  } tx_state_e;

  typedef struct packed {
    tx_state_e state;
    logic [INDEX_W-1:0] index;
    logic [XS_LEN_W-1:0] len;
    logic [GAP_W-1:0] gap;
  } frame_ctrl_t;

  localparam frame_ctrl_t CTRL_RESET = '{state: TX_GAP, index: '0, len: '0, gap: GAP_RESET};

  frame_ctrl_t ctrl_q;
  frame_ctrl_t ctrl_d;
  logic ctrl_tmr_err;

  tk_tmr_reg #(
      .W($bits(frame_ctrl_t)),
      .RESET(CTRL_RESET)
  ) u_ctrl (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(ctrl_d),
      .q(ctrl_q),
      .err(ctrl_tmr_err)
  );

  // Byte transmitter
  logic phy_byte_valid;
  logic [7:0] phy_byte_data;
  logic phy_byte_ready;
  logic phy_busy;
  logic phy_stop_end;
  logic phy_tmr_err;

  tk_xs_phy_tx u_phy (
      .clk(clk),
      .rst_n(rst_n),
      .tx_byte_valid(phy_byte_valid),
      .tx_byte_data(phy_byte_data),
      .tx_byte_ready(phy_byte_ready),
      .tx_busy(phy_busy),
      .tx_stop_end(phy_stop_end),
      .xs_tx(xs_tx),
      .tx_tmr_err(phy_tmr_err)
  );

  // Request, held for the frame
  xs_frame_t frame_q;
  logic take_req;

  assign req_ready = (ctrl_q.state == TX_IDLE);
  assign take_req = req_valid && req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_q <= '0;
    end else if (take_req) begin
      frame_q <= req_frame;
    end
  end

  // Byte select
  logic [INDEX_W-1:0] index_crc_high;
  logic [INDEX_W-1:0] index_crc_low;
  logic [XS_PAYLOAD_INDEX_W-1:0] payload_index;
  logic [15:0] crc_q;
  logic [15:0] crc_next;
  logic byte_taken;

  assign index_crc_high = INDEX_PAYLOAD + INDEX_W'(ctrl_q.len);
  assign index_crc_low = index_crc_high + 1'b1;
  assign payload_index = XS_PAYLOAD_INDEX_W'(ctrl_q.index - INDEX_PAYLOAD);

  // Every value of the index selects a byte, and an index past the payload
  // repeats it from the start, so a bad-length request still sends bytes
  logic [2**XS_PAYLOAD_INDEX_W-1:0][7:0] payload_wrap;

  for (genvar byte_index = 0; byte_index < 2 ** XS_PAYLOAD_INDEX_W; byte_index++) begin : g_wrap
    assign payload_wrap[byte_index] = frame_q.payload[byte_index%XS_MAX_LEN];
  end
  assign phy_byte_valid = (ctrl_q.state == TX_SEND);
  assign byte_taken = phy_byte_valid && phy_byte_ready;

  always_comb begin
    if (ctrl_q.index == INDEX_SOF) begin
      phy_byte_data = XS_SOF;
    end else if (ctrl_q.index == INDEX_TYPE) begin
      phy_byte_data = {frame_q.header.frame_type, frame_q.header.seq};
    end else if (ctrl_q.index == INDEX_LEN) begin
      phy_byte_data = {frame_q.header.len, frame_q.header.role};
    end else if (ctrl_q.index == index_crc_high) begin
      phy_byte_data = crc_q[15:8];
    end else if (ctrl_q.index == index_crc_low) begin
      phy_byte_data = crc_q[7:0];
    end else begin
      phy_byte_data = payload_wrap[payload_index];
    end
  end

  // CRC over the header and payload bytes as they leave
  tk_xs_crc16 u_crc (
      .crc_in(crc_q),
      .data(phy_byte_data),
      .crc_out(crc_next)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_q <= XS_CRC_INIT;
    end else if (take_req) begin
      crc_q <= XS_CRC_INIT;
    end else if (byte_taken && ctrl_q.index != INDEX_SOF && ctrl_q.index < index_crc_high) begin
      crc_q <= crc_next;
    end
  end

  // Frame sequence
  always_comb begin
    ctrl_d = ctrl_q;
    case (ctrl_q.state)
      TX_IDLE: begin
        if (take_req) begin
          ctrl_d.state = TX_SEND;
          ctrl_d.index = INDEX_SOF;
          ctrl_d.len = req_frame.header.len;
        end
      end
      TX_SEND: begin
        if (byte_taken) begin
          ctrl_d.index = ctrl_q.index + 1'b1;
          if (ctrl_q.index == index_crc_low) begin
            ctrl_d.state = TX_LAST;
          end
        end
      end
      TX_LAST: begin
        if (phy_stop_end) begin
          ctrl_d.state = TX_GAP;
          ctrl_d.gap   = GAP_FRAME;
        end
      end
      default: begin
        ctrl_d.gap = ctrl_q.gap - 1'b1;
        if (ctrl_q.gap == '0) begin
          ctrl_d.state = TX_IDLE;
        end
      end
    endcase
  end

  // Strobes
  logic sent_q;
  logic frame_start_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_q <= 1'b0;
      frame_start_q <= 1'b0;
    end else begin
      sent_q <= (ctrl_q.state == TX_LAST) && phy_stop_end;
      frame_start_q <= byte_taken && (ctrl_q.index == INDEX_SOF);
    end
  end

  assign tx_sent = sent_q;
  assign tx_busy = (ctrl_q.state != TX_IDLE) || phy_busy;
  assign tx_frame_start = frame_start_q;
  assign tx_tmr_err = ctrl_tmr_err | phy_tmr_err;

endmodule

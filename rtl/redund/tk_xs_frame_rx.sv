// Frame receiver of the cross-strap link
//
// We hunt for the SOF byte and then take the header, len payload bytes and the
// CRC, running the CRC over the CRC bytes too so that a good frame leaves a
// zero remainder. A start edge that comes more than 12 cycles after the last
// stop-bit decision cuts the frame. A dropped frame is not hunted through: we
// discard its remaining bytes until the line has been quiet for those 12
// cycles, so that a payload byte equal to the SOF never starts a frame. Only a
// complete frame with a good CRC raises the valid strobe.
module tk_xs_frame_rx
  import tk_xs_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic xs_rx,
    input logic rx_clear_counts,
    output logic rx_frame_valid,
    output xs_frame_t rx_frame,
    output xs_counts_t rx_counts,
    output logic rx_tmr_err
);

  localparam int unsigned INDEX_W = 4;
  localparam int unsigned TIMER_W = 4;
  localparam logic [INDEX_W-1:0] INDEX_TYPE = INDEX_W'(1);
  localparam logic [INDEX_W-1:0] INDEX_LEN = INDEX_W'(2);
  localparam logic [INDEX_W-1:0] INDEX_PAYLOAD = INDEX_W'(3);
  localparam logic [TIMER_W-1:0] TIMER_LIMIT = TIMER_W'(XS_BYTE_TIMEOUT);

  typedef enum logic [1:0] {
    RX_HUNT,
    RX_BODY,
    RX_DISCARD
  } rx_state_e;

  typedef struct packed {
    rx_state_e state;
    logic [INDEX_W-1:0] index;
    logic [XS_LEN_W-1:0] len;
    logic [TIMER_W-1:0] timer;
  } frame_ctrl_t;

  localparam frame_ctrl_t CTRL_RESET = '{state: RX_HUNT, index: '0, len: '0, timer: '1};

  // Byte receiver
  logic [7:0] phy_byte;
  logic phy_valid;
  logic phy_framing_err;
  logic phy_glitch;
  logic phy_start;
  logic phy_busy;
  logic phy_tmr_err;

  tk_xs_phy_rx u_phy (
      .clk(clk),
      .rst_n(rst_n),
      .xs_rx(xs_rx),
      .rx_byte_data(phy_byte),
      .rx_byte_valid(phy_valid),
      .rx_framing_err(phy_framing_err),
      .rx_glitch(phy_glitch),
      .rx_start(phy_start),
      .rx_busy(phy_busy),
      .rx_tmr_err(phy_tmr_err)
  );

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

  // Byte decode
  logic [INDEX_W-1:0] index_crc_low;
  logic [XS_PAYLOAD_INDEX_W-1:0] payload_index;
  logic [XS_LEN_W-1:0] byte_len;
  logic [3:0] byte_role;
  logic [15:0] crc_q;
  logic [15:0] crc_next;
  logic quiet;
  logic in_body;
  logic byte_type;
  logic byte_len_field;
  logic byte_payload;
  logic byte_last;
  logic length_bad;
  logic type_bad;
  logic crc_good;

  assign index_crc_low = INDEX_PAYLOAD + INDEX_W'(ctrl_q.len) + 1'b1;
  assign payload_index = XS_PAYLOAD_INDEX_W'(ctrl_q.index - INDEX_PAYLOAD);
  assign byte_len = phy_byte[7:4];
  assign byte_role = phy_byte[3:0];

  // More than 12 cycles since the last byte ended and no byte under way that
  // started in time. A glitch ends its start bit with the receiver idle, so it
  // does not hold a frame open.
  assign quiet = (ctrl_q.timer > TIMER_LIMIT) && (!phy_busy || phy_start) && !phy_valid &&
      !phy_framing_err;
  assign in_body = (ctrl_q.state == RX_BODY);

  assign byte_type = in_body && phy_valid && (ctrl_q.index == INDEX_TYPE);
  assign byte_len_field = in_body && phy_valid && (ctrl_q.index == INDEX_LEN);
  assign byte_payload = in_body && phy_valid && (ctrl_q.index >= INDEX_PAYLOAD) &&
      (ctrl_q.index < index_crc_low - 1'b1);
  assign byte_last = in_body && phy_valid && (ctrl_q.index == index_crc_low);
  assign length_bad = byte_len_field && (byte_len > XS_LEN_W'(XS_MAX_LEN));
  assign type_bad = byte_len_field && !length_bad &&
      (!xs_type_known(rx_frame.header.frame_type) || !xs_role_valid(byte_role));
  assign crc_good = (crc_next == '0);

  tk_xs_crc16 u_crc (
      .crc_in(crc_q),
      .data(phy_byte),
      .crc_out(crc_next)
  );

  // Frame sequence
  always_comb begin
    ctrl_d = ctrl_q;
    if (phy_valid || phy_framing_err) begin
      ctrl_d.timer = TIMER_W'(1);
    end else if (ctrl_q.timer != '1) begin
      ctrl_d.timer = ctrl_q.timer + 1'b1;
    end

    case (ctrl_q.state)
      RX_HUNT: begin
        if (phy_valid && phy_byte == XS_SOF) begin
          ctrl_d.state = RX_BODY;
          ctrl_d.index = INDEX_TYPE;
        end
      end
      RX_BODY: begin
        if (quiet) begin
          ctrl_d.state = RX_HUNT;
        end else if (phy_framing_err || length_bad || type_bad) begin
          ctrl_d.state = RX_DISCARD;
        end else if (byte_last) begin
          ctrl_d.state = crc_good ? RX_HUNT : RX_DISCARD;
        end else if (phy_valid) begin
          ctrl_d.index = ctrl_q.index + 1'b1;
          if (byte_len_field) begin
            ctrl_d.len = byte_len;
          end
        end
      end
      default: begin
        if (quiet) begin
          ctrl_d.state = RX_HUNT;
        end
      end
    endcase
  end

  // CRC, restarted by the SOF
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_q <= XS_CRC_INIT;
    end else if (ctrl_q.state == RX_HUNT) begin
      crc_q <= XS_CRC_INIT;
    end else if (in_body && phy_valid) begin
      crc_q <= crc_next;
    end
  end

  // Header and payload; the payload is cleared by the SOF. They are voted
  // because each byte is stored after the CRC has taken it, so an upset here
  // in the microseconds before the strobe would pass with a good CRC.
  xs_frame_t frame_q;
  xs_frame_t frame_d;
  logic frame_en;
  logic frame_tmr_err;
  logic sof_found;

  assign sof_found = (ctrl_q.state == RX_HUNT) && phy_valid && (phy_byte == XS_SOF);
  assign frame_en = sof_found || byte_type || byte_len_field || byte_payload;

  always_comb begin
    frame_d = frame_q;
    if (sof_found) begin
      frame_d.payload = '0;
    end
    if (byte_type) begin
      frame_d.header.frame_type = phy_byte[7:4];
      frame_d.header.seq = phy_byte[3:0];
    end
    if (byte_len_field) begin
      frame_d.header.len  = byte_len;
      frame_d.header.role = byte_role;
    end
    if (byte_payload) begin
      frame_d.payload[payload_index] = phy_byte;
    end
  end

  tk_tmr_reg #(
      .W($bits(xs_frame_t)),
      .RESET('0)
  ) u_frame (
      .clk(clk),
      .rst_n(rst_n),
      .en(frame_en),
      .d(frame_d),
      .q(frame_q),
      .err(frame_tmr_err)
  );

  assign rx_frame = frame_q;

  // Outcome of the frame
  logic good_q;
  logic crc_err;
  logic framing_err;
  logic stray;

  assign crc_err = byte_last && !crc_good;
  assign framing_err = (in_body && (quiet || phy_framing_err)) ||
      ((ctrl_q.state == RX_HUNT) && phy_framing_err);
  assign stray = (ctrl_q.state == RX_HUNT) && phy_valid && (phy_byte != XS_SOF);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      good_q <= 1'b0;
    end else begin
      good_q <= byte_last && crc_good;
    end
  end

  assign rx_frame_valid = good_q;

  // Saturating counts
  function automatic xs_count_t count_up(input xs_count_t count, input logic hit);
    return (hit && count != '1) ? count + 1'b1 : count;
  endfunction

  xs_counts_t counts_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counts_q <= '0;
    end else if (rx_clear_counts) begin
      counts_q <= '0;
    end else begin
      counts_q.good <= count_up(counts_q.good, good_q);
      counts_q.crc_err <= count_up(counts_q.crc_err, crc_err);
      counts_q.framing_err <= count_up(counts_q.framing_err, framing_err);
      counts_q.length_err <= count_up(counts_q.length_err, length_bad);
      counts_q.type_err <= count_up(counts_q.type_err, type_bad);
      counts_q.stray <= count_up(counts_q.stray, stray);
      counts_q.glitch <= count_up(counts_q.glitch, phy_glitch);
    end
  end

  assign rx_counts = counts_q;
  assign rx_tmr_err = ctrl_tmr_err | phy_tmr_err | frame_tmr_err;

endmodule

// Types and constants of the cross-strap link layer
package tk_xs_pkg;

  // Line timing in clock cycles
  localparam int unsigned XS_BIT_CYCLES = 8;
  localparam int unsigned XS_BYTE_BITS = 10;
  localparam int unsigned XS_FRAME_GAP = 16;
  localparam int unsigned XS_BYTE_TIMEOUT = 12;

  // Majority samples within a bit
  localparam int unsigned XS_SAMPLE_FIRST = 3;
  localparam int unsigned XS_SAMPLE_LAST = 5;

  localparam logic [7:0] XS_SOF = 8'h7e;
  localparam int unsigned XS_MAX_LEN = 9;
  localparam int unsigned XS_LEN_W = 4;
  localparam int unsigned XS_PAYLOAD_INDEX_W = 4;

  // STATUS byte 0
  localparam int unsigned STATUS_CRC_VALID_BIT = 5;

  localparam logic [15:0] XS_CRC_POLY = 16'h1021;
  localparam logic [15:0] XS_CRC_INIT = 16'hffff;

  typedef enum logic [3:0] {
    XS_TYPE_STATUS = 4'd1,
    XS_TYPE_MIRROR = 4'd2,
    XS_TYPE_OFFER  = 4'd3,
    XS_TYPE_ACCEPT = 4'd4,
    XS_TYPE_RETIRE = 4'd5
  } xs_type_e;

  typedef enum logic [3:0] {
    XS_ROLE_LISTEN       = 4'd0,
    XS_ROLE_STANDBY      = 4'd1,
    XS_ROLE_ARMED        = 4'd2,
    XS_ROLE_CLAIMING     = 4'd3,
    XS_ROLE_OWNER        = 4'd4,
    XS_ROLE_HANDING_OVER = 4'd5
  } xs_role_e;

  // Byte 1 is {type, seq} and byte 2 is {len, role}
  typedef struct packed {
    logic [3:0] frame_type;
    logic [3:0] seq;
    logic [XS_LEN_W-1:0] len;
    logic [3:0] role;
  } xs_header_t;

  typedef logic [XS_MAX_LEN-1:0][7:0] xs_payload_t;

  // Payload byte 0 is the first on the line and sits in payload[0]
  typedef struct packed {
    xs_header_t  header;
    xs_payload_t payload;
  } xs_frame_t;

  typedef logic [7:0] xs_count_t;

  typedef struct packed {
    xs_count_t good;
    xs_count_t crc_err;
    xs_count_t framing_err;
    xs_count_t length_err;
    xs_count_t type_err;
    xs_count_t stray;
    xs_count_t glitch;
  } xs_counts_t;

  function automatic logic xs_type_known(input logic [3:0] frame_type);
    return frame_type inside {
      XS_TYPE_STATUS, XS_TYPE_MIRROR, XS_TYPE_OFFER, XS_TYPE_ACCEPT, XS_TYPE_RETIRE
    };
  endfunction

  function automatic logic xs_role_valid(input logic [3:0] role);
    return role <= XS_ROLE_HANDING_OVER;
  endfunction

endpackage

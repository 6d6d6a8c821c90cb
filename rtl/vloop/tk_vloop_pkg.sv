// Voltage loop arithmetic helpers
package tk_vloop_pkg;
  import tk_pkg::*;
  import tk_coef_pkg::*;

  localparam int unsigned PROD_W = 2 * COEF_W;
  localparam int unsigned WIDE_W = PROD_W + 1;
  localparam int unsigned SHIFT_W = VLOOP_SHIFT_FIELD_W;
  localparam int unsigned WIDE_INDEX_W = $clog2(WIDE_W);

  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [VLOOP_OPERAND_W-1:0] operand_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [WIDE_W-1:0] wide_t;
  typedef logic signed [VLOOP_ERR_W-1:0] verr_t;
  typedef logic [SHIFT_W-1:0] shift_t;

  // Multiplier operand selects, decoded one step ahead
  typedef struct packed {
    logic operand1;
    logic operand2;
    logic cascade;
  } operand_sel_t;

  // Owner frame seen by a standby, for the x0 marks
  typedef struct packed {
    logic frame;
    logic set_start;
  } xs_mark_t;

  // SHIFT word fields, bit 17 reserved
  typedef struct packed {
    logic   cascade;
    shift_t r2;
    shift_t r1;
    shift_t ki;
    shift_t d;
  } shift_word_t;

  localparam acc_t ACC_MAX = {1'b0, {(ACC_W - 1) {1'b1}}};
  localparam acc_t ACC_MIN = {1'b1, {(ACC_W - 1) {1'b0}}};
  localparam operand_t OPERAND_MAX = {1'b0, {(VLOOP_OPERAND_W - 1) {1'b1}}};
  localparam operand_t OPERAND_MIN = {1'b1, {(VLOOP_OPERAND_W - 1) {1'b0}}};

  // Arithmetic right shift with round half up
  function automatic wide_t round_shift(input wide_t value, input shift_t shift);
    wide_t half;
    half = (shift == '0) ? '0 : (wide_t'(1) <<< (shift - 1'b1));
    return (value + half) >>> shift;
  endfunction

  function automatic logic acc_clips(input wide_t value);
    return (value > wide_t'(ACC_MAX)) || (value < wide_t'(ACC_MIN));
  endfunction

  function automatic acc_t sat_acc(input wide_t value);
    if (value > wide_t'(ACC_MAX)) begin
      return ACC_MAX;
    end
    if (value < wide_t'(ACC_MIN)) begin
      return ACC_MIN;
    end
    return value[ACC_W-1:0];
  endfunction

  function automatic logic operand_clips(input wide_t value);
    return (value > wide_t'(OPERAND_MAX)) || (value < wide_t'(OPERAND_MIN));
  endfunction

  function automatic operand_t sat_operand(input wide_t value);
    if (value > wide_t'(OPERAND_MAX)) begin
      return OPERAND_MAX;
    end
    if (value < wide_t'(OPERAND_MIN)) begin
      return OPERAND_MIN;
    end
    return value[VLOOP_OPERAND_W-1:0];
  endfunction

  function automatic wide_t widen(input acc_t value);
    return wide_t'(value);
  endfunction

  // A rounded and saturated product, split so that the round bit can ride
  // into the next adder as a carry
  typedef logic signed [ACC_W:0] term_t;

  typedef struct packed {
    logic  clip;
    term_t base;
    logic  round;
  } rounded_t;

  // For a value widened from prod_t this gives sat_acc(round_shift(value,
  // shift)) as base + round, and clip equals acc_clips(round_shift(value,
  // shift)). We shift first and take the bit below the cut as the round bit,
  // so no wide rounding adder sits ahead of the saturation compare.
  function automatic rounded_t round_sat(input wide_t value, input shift_t shift);
    wide_t floor_value;
    logic [WIDE_INDEX_W-1:0] round_index;
    logic round_bit;
    logic above;
    logic below;
    rounded_t result;
    floor_value = value >>> shift;
    // The index is taken in the 4-bit field, so it is at most 14
    round_index = WIDE_INDEX_W'(shift_t'(shift - 1'b1));
    round_bit = (shift == '0) ? 1'b0 : value[round_index];
    above = (floor_value > wide_t'(ACC_MAX)) || (round_bit && (floor_value == wide_t'(ACC_MAX)));
    below = (floor_value < wide_t'(ACC_MIN))
        && !(round_bit && (floor_value == wide_t'(ACC_MIN) - wide_t'(1)));
    result.clip = above || below;
    if (above) begin
      result.base = term_t'(ACC_MAX);
    end else if (below) begin
      result.base = term_t'(ACC_MIN);
    end else begin
      result.base = floor_value[ACC_W:0];
    end
    result.round = round_bit && !result.clip;
    return result;
  endfunction

  function automatic wide_t widen_term(input term_t value);
    return wide_t'(value);
  endfunction

  function automatic wide_t widen_bit(input logic value);
    return wide_t'({1'b0, value});
  endfunction

  function automatic acc_t rounded_value(input term_t base, input logic round);
    return acc_t'(widen_term(base) + widen_bit(round));
  endfunction

endpackage

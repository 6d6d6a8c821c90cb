// AVP load-line correction and the error e[n]
module tk_vloop_avp
  import tk_pkg::*;
  import tk_coef_pkg::*;
  import tk_vloop_pkg::*;
(
    input logic gclk,
    input logic rst_n,
    input logic cfg_avp_en,
    input logic sched_avp_admit,
    input logic sched_avp_update,
    input adc_err_t capture_avp_err_s2,
    input prod_t comp_avp_product_q,
    output verr_t avp_comp_err_s3
);

  localparam int unsigned AVP_FRAC = 15;
  localparam verr_t ERR_MAX = {1'b0, {(VLOOP_ERR_W - 1) {1'b1}}};
  localparam verr_t ERR_MIN = {1'b1, {(VLOOP_ERR_W - 1) {1'b0}}};

  function automatic verr_t sat_err(input wide_t value);
    if (value > wide_t'(ERR_MAX)) begin
      return ERR_MAX;
    end
    if (value < wide_t'(ERR_MIN)) begin
      return ERR_MIN;
    end
    return value[VLOOP_ERR_W-1:0];
  endfunction

  // Load-line correction, once per period
  verr_t correction_q;

  always_ff @(posedge gclk or negedge rst_n) begin
    if (!rst_n) begin
      correction_q <= '0;
    end else if (sched_avp_update) begin
      correction_q <= sat_err(round_shift(wide_t'(comp_avp_product_q), shift_t'(AVP_FRAC)));
    end
  end

  // Error e[n], cycle 3
  wide_t corrected;
  verr_t error_next;

  assign corrected  = wide_t'(capture_avp_err_s2) - wide_t'(correction_q);
  assign error_next = cfg_avp_en ? sat_err(corrected) : verr_t'(capture_avp_err_s2);

  always_ff @(posedge gclk or negedge rst_n) begin
    if (!rst_n) begin
      avp_comp_err_s3 <= '0;
    end else if (sched_avp_admit) begin
      avp_comp_err_s3 <= error_next;
    end
  end

endmodule

// Alignment of the standby's DPWM master counter to the owner's
//
// An OFFER and every frame of a handing-over owner leave at the owner's count
// 0, so at its arrival the owner has counted 80 cycles per byte plus the
// receive latency. We load that cycle count and take the period off it once per
// cycle while it runs on with the clock, which takes at most 11 cycles, and
// then load the master counter with the owner's count of the next cycle. The
// number of periods taken off is the number of owner period starts since the
// frame began.
module tk_redund_align
  import tk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic own_align_req,
    input logic [3:0] own_align_bytes,
    input count_t own_period,
    output xs_dpwm_ctrl_t align_dpwm_ctrl,
    output logic [3:0] align_own_periods,
    output logic align_tmr_err
);

  // The request comes one cycle after the receiver's strobe, which comes one
  // cycle after the last stop bit, so the first remainder is 80 cycles per
  // byte plus 3.
  localparam logic [10:0] LATENCY = 11'd3;

  typedef struct packed {
    logic busy;
    logic [10:0] rest;
    logic [3:0] periods;
  } align_ctrl_t;

  align_ctrl_t ctrl_q;
  align_ctrl_t ctrl_d;

  tk_tmr_reg #(
      .W($bits(align_ctrl_t)),
      .RESET('0)
  ) u_ctrl (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(ctrl_d),
      .q(ctrl_q),
      .err(align_tmr_err)
  );

  logic [10:0] frame_cycles;
  logic [10:0] period;
  logic done;
  logic [10:0] next_count;

  assign frame_cycles = {1'b0, own_align_bytes, 6'd0} + {3'd0, own_align_bytes, 4'd0} + LATENCY;
  assign period = 11'(own_period);
  assign done = ctrl_q.busy && (ctrl_q.rest < period);
  assign next_count = ctrl_q.rest + 11'd1;

  always_comb begin
    ctrl_d = ctrl_q;
    if (own_align_req) begin
      ctrl_d.busy = 1'b1;
      ctrl_d.rest = frame_cycles;
      ctrl_d.periods = '0;
    end else if (done) begin
      ctrl_d.busy = 1'b0;
    end else if (ctrl_q.busy) begin
      ctrl_d.rest = ctrl_q.rest - period + 11'd1;
      ctrl_d.periods = ctrl_q.periods + 1'b1;
    end
  end

  always_comb begin
    align_dpwm_ctrl = '0;
    align_dpwm_ctrl.align = done && !own_align_req;
    align_dpwm_ctrl.count = (next_count == period) ? '0 : next_count[CNT_W-1:0];
  end

  // A remainder of P - 1 puts the next cycle on a period start, which the
  // release count sees as a wrap of the master counter
  assign align_own_periods = ctrl_q.periods;

endmodule

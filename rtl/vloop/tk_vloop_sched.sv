// Sample schedule of the compensator, AVP requests and preloads
//
// A voted step counter follows each admitted sample from cycle 1 to cycle 11
// and drives the coefficient reads, the datapath strobes and the clock gate
// enable. A hold or a preload drops the sample in flight, so the states only
// move at the commit of a sample that ran with no hold. A second voted
// counter runs the once-per-period AVP product in a cycle where multiplier B
// is free.
module tk_vloop_sched
  import tk_pkg::*;
  import tk_vloop_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic adc_valid,
    input logic capture_sched_valid_s2,
    input adc_err_t capture_sched_err_s2,
    input logic seq_hold,
    input logic seq_run,
    input logic seq_ramping,
    input logic trans_hold,
    input logic pm_vloop_hold,
    input logic xs_standby,
    input logic xs_track,
    input logic xs_adopt,
    input xs_mark_t xs_mark,
    input duty_preload_t seq_vloop_preload,
    input duty_preload_t trans_vloop_preload,
    input duty_preload_t pm_vloop_preload,
    input ref_ff_t seq_vloop_ff,
    input logic dpwm_all_period_tick,
    input logic [MAX_CH-1:0] bal_vloop_oc_fast,
    input logic [MAX_CH-1:0] pm_vloop_active,
    output logic vloop_cfg_coef_rd,
    output coef_addr_t vloop_cfg_coef_addr,
    output logic [3:0] sched_comp_step,
    output operand_sel_t sched_comp_sel_q,
    output logic sched_comp_admit,
    output logic sched_comp_commit,
    output logic sched_clamp_emit,
    output logic sched_comp_avp_product,
    output logic sched_comp_avp_update,
    output duty_preload_t sched_comp_preload_q,
    output ref_ff_t sched_comp_ff_q,
    output logic sched_comp_moving,
    output logic sched_comp_limited,
    output logic sched_comp_xs_load_q,
    output logic sched_comp_xs_track_q,
    output xs_mark_t sched_comp_mark_q,
    output logic sched_comp_set_mark_valid,
    output logic sched_gate_en_q,
    output logic sched_idle_q,
    output logic sched_tmr_err
);

  localparam int unsigned STEP_W = 4;
  localparam int unsigned FF_HOLD_CYCLES = 256;
  localparam int unsigned FF_HOLD_W = 9;

  // Step of the sample in flight, 0 when idle
  localparam logic [STEP_W-1:0] STEP_IDLE = 4'd0;
  localparam logic [STEP_W-1:0] STEP_READ_KD = 4'd1;
  localparam logic [STEP_W-1:0] STEP_ADMIT = 4'd2;
  localparam logic [STEP_W-1:0] STEP_EMIT = 4'd5;
  localparam logic [STEP_W-1:0] STEP_B_R1 = 4'd7;
  localparam logic [STEP_W-1:0] STEP_B_R2 = 4'd9;
  localparam logic [STEP_W-1:0] STEP_COMMIT = 4'd10;
  localparam logic [STEP_W-1:0] STEP_LAST = 4'd11;

  typedef enum logic [2:0] {
    AVP_IDLE = 3'd0,
    AVP_WAIT = 3'd1,
    AVP_TRY = 3'd2,
    AVP_RETRY = 3'd3,
    AVP_UPDATE = 3'd4
  } avp_state_e;

  logic hold_any;
  logic preload_any;
  logic drop;

  // A standby that tracks the owner runs its samples from the loaded states
  // while its sequencer waits in STANDBY, and a mirror load drops the sample
  // in flight so that no commit of older states follows the load.
  logic xs_load;

  assign hold_any = ((seq_hold | xs_standby) & ~xs_track) | trans_hold | pm_vloop_hold;
  assign preload_any = seq_vloop_preload.valid | trans_vloop_preload.valid | pm_vloop_preload.valid;
  assign drop = hold_any | preload_any | xs_load;

  // Sample step
  logic [STEP_W-1:0] step;
  logic [STEP_W-1:0] step_next;
  logic step_ready;
  logic [5:0] vote_err;

  assign step_ready = (step == STEP_IDLE) || (step == STEP_LAST);

  always_comb begin
    if (step_ready) begin
      step_next = adc_valid ? STEP_READ_KD : STEP_IDLE;
    end else if (drop) begin
      step_next = STEP_IDLE;
    end else if ((step == STEP_ADMIT) && !capture_sched_valid_s2) begin
      step_next = STEP_IDLE;
    end else begin
      step_next = step + 1'b1;
    end
  end

  tk_tmr_reg #(
      .W(STEP_W),
      .RESET(STEP_IDLE)
  ) u_step (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(step_next),
      .q(step),
      .err(vote_err[0])
  );

  // Operand selects from the next step, so the voter and the step decode stay
  // off the multiplier path
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_comp_sel_q <= '0;
    end else begin
      sched_comp_sel_q.operand1 <= step_next == 4'd6;
      sched_comp_sel_q.operand2 <= step_next == 4'd8;
      sched_comp_sel_q.cascade  <= step_next == 4'd9;
    end
  end

  assign sched_comp_step   = step;
  assign sched_comp_admit  = (step == STEP_ADMIT) && capture_sched_valid_s2 && !drop;
  assign sched_comp_commit = (step == STEP_COMMIT) && !drop;
  assign sched_clamp_emit  = (step == STEP_EMIT) && !drop;

  // AVP request
  avp_state_e avp_state;
  avp_state_e avp_next;
  logic multiplier_b_busy;

  assign multiplier_b_busy = (step == STEP_B_R1) || (step == STEP_B_R2);

  always_comb begin
    avp_next = avp_state;
    if (avp_state != AVP_IDLE && pm_vloop_hold) begin
      avp_next = AVP_IDLE;
    end else begin
      case (avp_state)
        AVP_IDLE:  avp_next = dpwm_all_period_tick ? AVP_WAIT : AVP_IDLE;
        AVP_WAIT:  avp_next = AVP_TRY;
        AVP_TRY:   avp_next = multiplier_b_busy ? AVP_RETRY : AVP_UPDATE;
        AVP_RETRY: avp_next = AVP_UPDATE;
        default:   avp_next = AVP_IDLE;
      endcase
    end
  end

  logic [2:0] avp_state_q;

  tk_tmr_reg #(
      .W(3),
      .RESET(3'(AVP_IDLE))
  ) u_avp_state (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(3'(avp_next)),
      .q(avp_state_q),
      .err(vote_err[1])
  );

  assign avp_state = avp_state_e'(avp_state_q);
  assign sched_comp_avp_product = ((avp_state == AVP_TRY) && !multiplier_b_busy)
      || (avp_state == AVP_RETRY);
  assign sched_comp_avp_update = (avp_state == AVP_UPDATE) && !pm_vloop_hold;

  // Preload select, sequencer first
  duty_t preload_duty;

  always_comb begin
    if (seq_vloop_preload.valid) begin
      preload_duty = seq_vloop_preload.duty;
    end else if (trans_vloop_preload.valid) begin
      preload_duty = trans_vloop_preload.duty;
    end else begin
      preload_duty = pm_vloop_preload.duty;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_comp_preload_q <= '0;
    end else begin
      sched_comp_preload_q.valid <= preload_any;
      if (preload_any) begin
        sched_comp_preload_q.duty <= preload_duty;
      end
    end
  end

  // Reference feed-forward, added a cycle after the step like a preload. It
  // never drops the sample in flight, since ramp steps come every few samples.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_comp_ff_q <= '0;
    end else begin
      sched_comp_ff_q.valid <= seq_vloop_ff.valid;
      if (seq_vloop_ff.valid) begin
        sched_comp_ff_q.step <= seq_vloop_ff.step;
      end
    end
  end

  // The integrator holds while the reference moves, so the charging current
  // of a ramp leaves nothing in x0 to unwind when the ramp stops
  logic [FF_HOLD_W-1:0] moving_timer;
  logic [FF_HOLD_W-1:0] moving_timer_next;

  // Catch-up after a start in CCM
  //
  // The phases of a start in CCM begin from zero current and build the load
  // and charging current through the loop, which on one or two phases takes
  // tens of microseconds, so the output can lag the reference well after the
  // ramp has stopped. We keep the integrator held until a sample after the
  // ramp is at or above the reference, or until four hold times in a row
  // pass without a new lowest error since the ramp, so that the lag is not
  // wound into x0. A phase that is still building its current can leave the
  // output flat for a few microseconds, which one hold time does not cover.
  localparam int unsigned STALE_W = 2;

  typedef struct packed {
    logic active;
    logic fell;
    logic [STALE_W-1:0] stale;
    adc_err_t lowest;
  } catch_up_t;

  localparam adc_err_t ERR_TOP = {1'b0, {(ADC_W - 1) {1'b1}}};

  catch_up_t catch_up;
  catch_up_t catch_up_next;
  logic catch_start;
  logic catch_window;
  logic catch_low;
  logic catch_reached;

  assign catch_start = seq_vloop_preload.valid && seq_hold;
  assign catch_window = catch_up.active && moving_timer == '0;
  assign catch_low = capture_sched_valid_s2 && capture_sched_err_s2 < catch_up.lowest;
  assign catch_reached = capture_sched_valid_s2 && capture_sched_err_s2 <= 0 && !seq_ramping;

  always_comb begin
    catch_up_next = catch_up;
    if (!seq_run) begin
      catch_up_next = '0;
    end else if (catch_start || (catch_up.active && seq_ramping)) begin
      catch_up_next.active = 1'b1;
      catch_up_next.fell = 1'b1;
      catch_up_next.stale = '0;
      catch_up_next.lowest = ERR_TOP;
    end else if (catch_up.active) begin
      if (catch_low) begin
        catch_up_next.lowest = capture_sched_err_s2;
      end
      if (catch_window) begin
        catch_up_next.stale = catch_up.fell ? '0 : catch_up.stale + 1'b1;
        catch_up_next.active = (catch_up.fell || !(&catch_up.stale)) && !catch_reached;
        catch_up_next.fell = catch_low;
      end else begin
        catch_up_next.active = !catch_reached;
        catch_up_next.fell = catch_up.fell || catch_low;
      end
    end
  end

  tk_tmr_reg #(
      .W($bits(catch_up_t)),
      .RESET('0)
  ) u_catch_up (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(catch_up_next),
      .q(catch_up),
      .err(vote_err[5])
  );

  always_comb begin
    if (sched_comp_ff_q.valid || (catch_window && (catch_up.fell || !(&catch_up.stale)))) begin
      moving_timer_next = FF_HOLD_W'(FF_HOLD_CYCLES);
    end else if (moving_timer != '0) begin
      moving_timer_next = moving_timer - 1'b1;
    end else begin
      moving_timer_next = moving_timer;
    end
  end

  tk_tmr_reg #(
      .W(FF_HOLD_W),
      .RESET('0)
  ) u_moving_timer (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(moving_timer_next),
      .q(moving_timer),
      .err(vote_err[2])
  );

  assign sched_comp_moving = moving_timer != '0 || catch_up.active;

  // Pulse-by-pulse cuts of this and the previous master period
  typedef struct packed {
    logic [MAX_CH-1:0] now;
    logic [MAX_CH-1:0] last;
    logic limited;
  } cut_window_t;

  cut_window_t cut_window;
  cut_window_t cut_window_next;
  logic [MAX_CH-1:0] cut_seen;

  // A cut blocks a pulse for the rest of the channel's period, so a channel
  // that was cut in either period has had its current limited since the
  // previous tick. The loop counts as limited only when every ACTIVE channel
  // was, because the others still answer a higher duty.
  assign cut_seen = cut_window_next.now | cut_window_next.last;

  always_comb begin
    cut_window_next = cut_window;
    if (dpwm_all_period_tick) begin
      cut_window_next.now = bal_vloop_oc_fast;
      cut_window_next.last = cut_window.now | bal_vloop_oc_fast;
    end else begin
      cut_window_next.now = cut_window.now | bal_vloop_oc_fast;
    end
    cut_window_next.limited = (pm_vloop_active != '0) && ((pm_vloop_active & ~cut_seen) == '0);
  end

  tk_tmr_reg #(
      .W($bits(cut_window_t)),
      .RESET('0)
  ) u_cut_window (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(cut_window_next),
      .q(cut_window),
      .err(vote_err[4])
  );

  assign sched_comp_limited = cut_window.limited;

  // Mirror load and x0 marks a cycle after the request
  xs_mark_t standby_mark;

  assign xs_load = xs_adopt & xs_standby;
  assign standby_mark.frame = xs_mark.frame & xs_standby;
  assign standby_mark.set_start = xs_mark.frame & xs_mark.set_start & xs_standby;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_comp_xs_load_q <= 1'b0;
      sched_comp_xs_track_q <= 1'b0;
      sched_comp_mark_q <= '0;
    end else begin
      sched_comp_xs_load_q <= xs_load;
      sched_comp_xs_track_q <= xs_track;
      sched_comp_mark_q <= standby_mark;
    end
  end

  // Valid flags of the frame mark and the set mark. They live on the free
  // clock, so that they clear as soon as we stop being standby even while
  // the compensator clock stands.
  typedef struct packed {
    logic frame;
    logic set;
  } mark_valid_t;

  mark_valid_t mark_valid;
  mark_valid_t mark_valid_next;

  always_comb begin
    mark_valid_next = mark_valid;
    if (!xs_standby || sched_comp_preload_q.valid) begin
      mark_valid_next = '0;
    end else if (sched_comp_xs_load_q) begin
      mark_valid_next.set = 1'b0;
    end else if (sched_comp_mark_q.frame) begin
      mark_valid_next.frame = 1'b1;
      if (sched_comp_mark_q.set_start) begin
        mark_valid_next.set = mark_valid.frame;
      end
    end
  end

  tk_tmr_reg #(
      .W($bits(mark_valid_t)),
      .RESET('0)
  ) u_mark_valid (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(mark_valid_next),
      .q(mark_valid),
      .err(vote_err[3])
  );

  assign sched_comp_set_mark_valid = mark_valid.set;

  // Coefficient reads, one word per step
  coef_addr_t read_addr;
  logic read_en;

  always_comb begin
    read_en = 1'b1;
    case (step_next)
      4'd1: read_addr = COEF_KD;
      4'd2: read_addr = COEF_SHIFT;
      4'd3: read_addr = COEF_KI;
      4'd4: read_addr = COEF_P1;
      4'd5: read_addr = COEF_R1;
      4'd6: read_addr = COEF_P2;
      4'd7: read_addr = COEF_R2;
      default: begin
        read_en   = 1'b0;
        read_addr = COEF_KD;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vloop_cfg_coef_rd   <= 1'b0;
      vloop_cfg_coef_addr <= COEF_KD;
    end else begin
      vloop_cfg_coef_rd   <= read_en;
      vloop_cfg_coef_addr <= read_addr;
    end
  end

  // Gate enable and idle
  logic work_next;

  assign work_next = ((step_next >= STEP_ADMIT) && (step_next <= STEP_LAST))
      || (avp_next == AVP_TRY) || (avp_next == AVP_RETRY) || (avp_next == AVP_UPDATE)
      || preload_any || sched_comp_preload_q.valid || xs_load || standby_mark.frame
      || seq_vloop_ff.valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_gate_en_q <= 1'b0;
      sched_idle_q <= 1'b1;
    end else begin
      sched_gate_en_q <= work_next;
      sched_idle_q <= (step_next == STEP_IDLE) && (avp_next == AVP_IDLE) && !preload_any;
    end
  end

  assign sched_tmr_err = |vote_err;

endmodule

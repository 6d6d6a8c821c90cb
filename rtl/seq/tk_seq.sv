// Rail sequencer
//
// The sequencer owns the reference and walks the rail through pre-bias sensing,
// soft start, regulation and soft stop, and carries out the hiccup and latch-off
// that protection asks for. The state, the ramp value and every timer and counter
// that decides a transition sit in voted registers whose next values are computed
// from the voted outputs, so a single upset is written over one cycle later.
// Every output is loaded from the next values, so it lines up with the voted state.
module tk_seq
  import tk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input cfg_seq_t cfg_seq_cfg,
    /* verilator lint_off UNUSEDSIGNAL */  // only clear_latch of the host commands acts here
    input host_cmd_t cfg_all_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic sync_seq_rail_en,
    input logic trk_valid,
    input ref_mv_t trk_code,
    input logic tb_all_tick_us,
    input err_sample_t vloop_all_err_s2,
    /* verilator lint_off UNUSEDSIGNAL */  // shutdown acts in the DPWM, not here
    input prot_ctrl_t prot_all_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic pm_seq_phases_ready,
    input logic own_all_drive,
    input itot_t bal_all_itotal,
    input logic bal_seq_izero,
    input logic dpwm_all_period_tick,
    /* verilator lint_off UNUSEDSIGNAL */  // x0 is read in whole duty LSB
    input logic signed [ACC_W-1:0] vloop_seq_x0,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [12:0] cfg_seq_oc_limit,
    input logic [3:0] cfg_seq_avg_shift,
    /* verilator lint_off UNUSEDSIGNAL */  // the sequencer reads its own part of the image
    input xs_ctrl_t xs_all_ctrl,
    input xs_mirror_t xs_all_mirror,
    /* verilator lint_on UNUSEDSIGNAL */

    output ref_mv_t adc_ref_code,
    output seq_ctrl_t seq_all_ctrl,
    output duty_preload_t seq_vloop_preload,
    output ref_ff_t seq_vloop_ff,
    output seq_status_t seq_all_status,
    output seq_xs_state_t seq_xs_state,
    output logic pgood,
    output logic seq_scrub_tmr_err
);

  localparam ref_mv_t PREBIAS_REF_MV = REF_W'(512);
  localparam int unsigned AVG_SAMPLES = 16;
  localparam int unsigned SAMPLE_CNT_W = 5;
  localparam int unsigned TIMER_W = 16;
  localparam int unsigned STALL_W = 24;
  localparam adc_err_t ERR_FULL = {1'b0, {(ADC_W - 1) {1'b1}}};

  // The pin request falls in the eighth low cycle in a row
  localparam int unsigned PIN_LOW_W = 3;
  localparam logic [PIN_LOW_W-1:0] PIN_LOW_LAST = '1;

  // Sample counter: 0 waits for the seed, 1..16 fill the window, 17 means the
  // window is full and every further sample replaces the oldest one
  localparam logic [SAMPLE_CNT_W-1:0] CNT_SEED = SAMPLE_CNT_W'(0);
  localparam logic [SAMPLE_CNT_W-1:0] CNT_LAST = SAMPLE_CNT_W'(AVG_SAMPLES);
  localparam logic [SAMPLE_CNT_W-1:0] CNT_DONE = SAMPLE_CNT_W'(AVG_SAMPLES + 1);


  typedef struct packed {
    logic in_window;
    logic [TIMER_W-1:0] timer;
  } pg_state_t;

  // Takeover resume: waiting for the phases, mirrored state was REGULATE,
  // mirrored power-good, last sample inside the window, last sample below it,
  // last sample below twice the window
  typedef struct packed {
    logic pending;
    logic regulate;
    logic pgood;
    logic last_in;
    logic last_low;
    logic last_far;
  } xs_state_t;

  // First switching period of a start in CCM, counted down to the full preload
  typedef struct packed {
    logic   active;
    count_t count;
  } first_period_t;

  // Ramp start value, a start in CCM, diode emulation over for the rest of
  // RAMP, pacing and back-off given up for the rest of RAMP, a ramp already
  // held back, and zero phase current seen in this and the last period
  typedef struct packed {
    logic    zero_seen;
    logic    discontinuous;
    logic    ccm;
    logic    held;
    logic    free;
    logic    done;
    ref_mv_t start_mv;
  } diode_state_t;

  // Voted state
  seq_state_e state_q;
  seq_state_e state_d;
  logic [$bits(seq_state_e)-1:0] state_raw_q;
  ref_mv_t ramp_ref_q;
  ref_mv_t ramp_ref_d;
  ref_mv_t ramp_ref_load;
  logic [15:0] div_q;
  logic [15:0] div_d;
  pg_state_t pg_q;
  pg_state_t pg_d;
  logic [TIMER_W-1:0] hiccup_timer_q;
  logic [TIMER_W-1:0] hiccup_timer_d;
  logic [SAMPLE_CNT_W-1:0] sample_cnt_q;
  logic [SAMPLE_CNT_W-1:0] sample_cnt_d;
  xs_state_t xs_q;
  xs_state_t xs_d;

  logic [TIMER_W-1:0] prebias_timer_q;
  logic [TIMER_W-1:0] prebias_timer_d;
  first_period_t first_q;
  first_period_t first_d;
  diode_state_t diode_q;
  diode_state_t diode_d;

  logic [PIN_LOW_W-1:0] pin_low_q;
  logic [PIN_LOW_W-1:0] pin_low_d;
  logic [STALL_W-1:0] stall_q;
  logic [STALL_W-1:0] stall_d;

  logic [11:0] tmr_err;

  tk_tmr_reg #(
      .W($bits(seq_state_e)),
      .RESET(SEQ_OFF)
  ) u_state_reg (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(state_d),
      .q(state_raw_q),
      .err(tmr_err[0])
  );

  assign state_q = seq_state_e'(state_raw_q);

  tk_tmr_reg #(
      .W(REF_W),
      .RESET('0)
  ) u_ramp_ref_reg (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(ramp_ref_load),
      .q(ramp_ref_q),
      .err(tmr_err[1])
  );

  tk_tmr_reg #(
      .W(16),
      .RESET('0)
  ) u_div_reg (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(div_d),
      .q(div_q),
      .err(tmr_err[2])
  );

  tk_tmr_reg #(
      .W($bits(pg_state_t)),
      .RESET('0)
  ) u_pg_reg (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(pg_d),
      .q(pg_q),
      .err(tmr_err[3])
  );

  tk_tmr_reg #(
      .W(TIMER_W),
      .RESET('0)
  ) u_hiccup_reg (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(hiccup_timer_d),
      .q(hiccup_timer_q),
      .err(tmr_err[4])
  );

  tk_tmr_reg #(
      .W(SAMPLE_CNT_W),
      .RESET('0)
  ) u_sample_cnt_reg (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(sample_cnt_d),
      .q(sample_cnt_q),
      .err(tmr_err[5])
  );

  tk_tmr_reg #(
      .W($bits(xs_state_t)),
      .RESET('0)
  ) u_xs_reg (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(xs_d),
      .q(xs_q),
      .err(tmr_err[6])
  );

  tk_tmr_reg #(
      .W(TIMER_W),
      .RESET('0)
  ) u_prebias_reg (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(prebias_timer_d),
      .q(prebias_timer_q),
      .err(tmr_err[7])
  );

  tk_tmr_reg #(
      .W($bits(first_period_t)),
      .RESET('0)
  ) u_first_reg (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(first_d),
      .q(first_q),
      .err(tmr_err[8])
  );

  tk_tmr_reg #(
      .W($bits(diode_state_t)),
      .RESET('0)
  ) u_diode_reg (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(diode_d),
      .q(diode_q),
      .err(tmr_err[9])
  );

  tk_tmr_reg #(
      .W(PIN_LOW_W),
      .RESET(PIN_LOW_LAST)
  ) u_pin_reg (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(pin_low_d),
      .q(pin_low_q),
      .err(tmr_err[10])
  );

  tk_tmr_reg #(
      .W(STALL_W),
      .RESET('0)
  ) u_stall_reg (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(stall_d),
      .q(stall_q),
      .err(tmr_err[11])
  );

  // Enable pin low time. A glitch on the pin reaches every copy of the
  // synchronizer, so we ignore lows shorter than eight cycles.
  logic pin_request;

  always_comb begin
    if (sync_seq_rail_en) begin
      pin_low_d = '0;
    end else if (pin_low_q != PIN_LOW_LAST) begin
      pin_low_d = pin_low_q + PIN_LOW_W'(1);
    end else begin
      pin_low_d = pin_low_q;
    end
  end

  assign pin_request = sync_seq_rail_en || pin_low_q != PIN_LOW_LAST;

  // Enable
  logic request;
  logic enable;

  // The takeover strobe comes one cycle before the drive, so a resume is
  // already in REGULATE in the new owner's first drive cycle
  assign request = cfg_seq_cfg.en_pin_sel ? pin_request : cfg_seq_cfg.sw_en;
  assign enable  = request & (own_all_drive | xs_all_ctrl.takeover);

  // Takeover from the mirror, decided in OFF or STANDBY
  logic waiting;
  logic xs_image;
  logic xs_resume_now;
  logic xs_wait_now;
  logic xs_decide;
  logic xs_resume_decided;
  logic xs_latched;
  logic xs_reseed;
  logic xs_pgood_credit;
  logic xs_pending_d;
  logic xs_wait_expired;

  assign waiting = (state_q == SEQ_OFF || state_q == SEQ_STANDBY) && !prot_all_ctrl.latch &&
      !prot_all_ctrl.hiccup;
  assign xs_image = xs_all_ctrl.takeover && xs_all_ctrl.resume_ok && xs_all_mirror.set_valid &&
      enable && !xs_q.pending;
  assign xs_latched = waiting && xs_all_ctrl.takeover && xs_all_ctrl.resume_ok &&
      xs_all_mirror.set_valid && (xs_all_mirror.seq.state == SEQ_LATCHED);
  assign xs_resume_now = waiting && xs_image && xs_all_ctrl.planned &&
      (xs_all_mirror.seq.state == SEQ_REGULATE);
  assign xs_wait_now = waiting && xs_image && !xs_all_ctrl.planned;
  assign xs_decide = waiting && xs_q.pending && enable && pm_seq_phases_ready;
  assign xs_resume_decided = xs_decide && xs_q.regulate && xs_q.last_in;
  assign xs_reseed = xs_decide && xs_q.regulate && xs_q.last_low && xs_all_mirror.set_valid;
  assign xs_pgood_credit = (xs_resume_now && xs_all_mirror.seq.pgood && xs_q.last_in) ||
      (xs_resume_decided && xs_q.pgood);

  // The wait for the phases has the PREBIAS time limit, and the start then
  // goes through PREBIAS, which has its own
  assign xs_wait_expired = waiting && xs_q.pending && enable && !pm_seq_phases_ready &&
      (cfg_seq_cfg.prebias_max_us != '0) && (prebias_timer_q >= cfg_seq_cfg.prebias_max_us);

  // Tracking input
  logic trk_valid_q;
  ref_mv_t trk_code_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_valid_q <= 1'b0;
      trk_code_q  <= '0;
    end else begin
      trk_valid_q <= trk_valid;
      trk_code_q  <= trk_code;
    end
  end

  // Margined target
  ref_mv_t goal_q;

  tk_seq_goal u_goal (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_seq_target_mv(cfg_seq_cfg.target_mv),
      .cfg_seq_margin(cfg_seq_cfg.margin),
      .goal_seq_goal(goal_q)
  );

  // Sample arithmetic
  logic sample_valid;
  logic signed [ADC_W:0] err_x2;
  logic inside_window;
  ref_mv_t prebias_vout_mv;

  assign sample_valid = vloop_all_err_s2.valid;
  assign err_x2 = {vloop_all_err_s2.err, 1'b0};
  assign inside_window = (err_x2 <= $signed(
      {2'b00, cfg_seq_cfg.pg_window_mv}
  )) && (err_x2 >= -$signed(
      {2'b00, cfg_seq_cfg.pg_window_mv}
  ));

  // Below the window, or below twice the window, and inside the converter's
  // range, so the sample still measures the output
  logic below_window;
  logic below_far;

  assign below_window = (err_x2 > $signed({2'b00, cfg_seq_cfg.pg_window_mv})) &&
      (vloop_all_err_s2.err != ERR_FULL);
  assign below_far = (err_x2 > $signed({1'b0, cfg_seq_cfg.pg_window_mv, 1'b0})) &&
      (vloop_all_err_s2.err != ERR_FULL);

  // Average of the 16 latest samples
  logic prebias_done;
  logic window_shift;

  assign window_shift = state_q == SEQ_PREBIAS && sample_valid && sample_cnt_q != CNT_SEED &&
      !prebias_done;

  tk_seq_prebias_avg u_prebias_avg (
      .clk(clk),
      .rst_n(rst_n),
      .vloop_seq_err(vloop_all_err_s2.err),
      .seq_avg_clear(state_q != SEQ_PREBIAS || sample_cnt_q == CNT_SEED),
      .seq_avg_shift(window_shift),
      .seq_avg_full(sample_cnt_q == CNT_DONE),
      .avg_seq_vout_mv(prebias_vout_mv)
  );

  // Phase current without the average's lag. Each phase average moves by
  // 2^-avg_shift of its distance to the new sample, once every 16 cycles, so
  // the total plus 2^avg_shift times its change over 16 cycles is the sum of
  // the latest samples.
  localparam int unsigned WINDOW_W = $clog2(ADC_SAMPLE_CYCLES);
  localparam int unsigned LEAD_W = ITOT_W + 17;

  logic [WINDOW_W-1:0] window_q;
  itot_t window_total_q;
  logic signed [LEAD_W-1:0] total_now;
  logic signed [LEAD_W-1:0] total_change;
  logic signed [LEAD_W-1:0] phase_total;
  logic [ITOT_W-1:0] hold_limit;
  logic phases_over_q;

  assign hold_limit = ITOT_W'(cfg_seq_oc_limit) - ITOT_W'(cfg_seq_oc_limit >> 3);
  assign total_now = {{(LEAD_W - ITOT_W) {bal_all_itotal[ITOT_W-1]}}, bal_all_itotal};
  assign total_change = total_now -
      {{(LEAD_W - ITOT_W) {window_total_q[ITOT_W-1]}}, window_total_q};
  assign phase_total = total_now + (total_change <<< cfg_seq_avg_shift);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_q <= '0;
      window_total_q <= '0;
      phases_over_q <= 1'b0;
    end else begin
      window_q <= window_q + WINDOW_W'(1);
      if (window_q == '1) begin
        window_total_q <= bal_all_itotal;
        phases_over_q <= phase_total > $signed({{(LEAD_W - ITOT_W) {1'b0}}, hold_limit});
      end
    end
  end

  // Every ramp holds while the last sample is below twice the power-good
  // window and steps back down while the phases carry more than 7/8 of the
  // total overcurrent limit. Once held back, it takes its last step up to the
  // goal only from a sample that is not below the window.
  logic output_hold;
  logic current_back;
  logic last_step_up;

  assign last_step_up = {1'b0, ramp_ref_q} + (REF_W + 1)'(1) == {1'b0, goal_q};
  assign output_hold = state_q == SEQ_RAMP && !diode_q.free &&
      (xs_q.last_far || (diode_q.held && last_step_up && xs_q.last_low));
  assign current_back = state_q == SEQ_RAMP && !diode_q.free && phases_over_q;

  // A shorted output never rises and a stuck current never falls, and either
  // would hold the rail in RAMP, where undervoltage is masked. We count the
  // cycles of hold and back-off since the last step toward the goal, and at
  // 256 ramp steps' time the ramp runs free to the end of RAMP.
  logic [STALL_W-1:0] stall_limit;
  logic stall_done;

  assign stall_limit = (cfg_seq_cfg.ramp_div == '0) ? STALL_W'(256) : {cfg_seq_cfg.ramp_div, 8'h00};
  assign stall_done = stall_q >= stall_limit;

  // Ramp step
  logic running;
  ref_mv_t ramp_goal;
  logic [15:0] div_last;
  logic div_done;
  logic ramp_step;
  logic ramp_back;

  assign running   = state_q inside {SEQ_RAMP, SEQ_REGULATE, SEQ_STOP};
  assign ramp_goal = (state_q == SEQ_STOP) ? '0 : goal_q;
  assign div_last  = (cfg_seq_cfg.ramp_div == '0) ? '0 : cfg_seq_cfg.ramp_div - 16'd1;
  assign div_done  = div_q >= div_last;
  assign ramp_step = running && (ramp_ref_q != ramp_goal) && div_done && !output_hold &&
      !current_back && !first_q.active;
  assign ramp_back = current_back && div_done && (ramp_ref_q != '0);

  always_comb begin
    if (ramp_step || ramp_back) begin
      div_d = '0;
    end else if (running && (ramp_ref_q != ramp_goal || current_back) && !div_done) begin
      div_d = div_q + 16'd1;
    end else if (running && (ramp_ref_q != ramp_goal || current_back)) begin
      div_d = div_q;
    end else begin
      div_d = '0;
    end
  end

  // State transitions
  logic hiccup_done;

  // An OV discharge keeps the start in PREBIAS
  assign prebias_done = sample_cnt_q == CNT_DONE && pm_seq_phases_ready && !prot_all_ctrl.ov_hold;
  assign hiccup_done  = hiccup_timer_q > cfg_seq_cfg.hiccup_delay_us;

  always_comb begin
    state_d = state_q;

    if (prot_all_ctrl.latch) begin
      state_d = SEQ_LATCHED;
    end else if (prot_all_ctrl.hiccup && state_q != SEQ_LATCHED) begin
      state_d = SEQ_HICCUP;
    end else begin
      case (state_q)
        SEQ_OFF, SEQ_STANDBY: begin
          if (xs_latched) begin
            state_d = SEQ_LATCHED;
          end else if (xs_resume_now) begin
            state_d = SEQ_REGULATE;
          end else if (xs_wait_expired) begin
            state_d = SEQ_PREBIAS;
          end else if (xs_wait_now || (xs_q.pending && enable && !pm_seq_phases_ready)) begin
            state_d = SEQ_STANDBY;
          end else if (xs_decide) begin
            if (xs_resume_decided) begin
              state_d = SEQ_REGULATE;
            end else if (xs_reseed) begin
              state_d = SEQ_RAMP;
            end else begin
              state_d = SEQ_PREBIAS;
            end
          end else if (enable) begin
            state_d = SEQ_PREBIAS;
          end else if (request) begin
            state_d = SEQ_STANDBY;
          end else begin
            state_d = SEQ_OFF;
          end
        end
        SEQ_PREBIAS: begin
          if (!enable) begin
            state_d = (request && !own_all_drive) ? SEQ_STANDBY : SEQ_OFF;
          end else if (prebias_done) begin
            state_d = SEQ_RAMP;
          end
        end
        SEQ_RAMP: begin
          if (!own_all_drive) begin
            state_d = request ? SEQ_STANDBY : SEQ_OFF;
          end else if (!request) begin
            state_d = SEQ_STOP;
          end else if (ramp_ref_q == goal_q) begin
            state_d = SEQ_REGULATE;
          end
        end
        SEQ_REGULATE: begin
          if (!own_all_drive) begin
            state_d = request ? SEQ_STANDBY : SEQ_OFF;
          end else if (!request) begin
            state_d = SEQ_STOP;
          end
        end
        SEQ_STOP: begin
          if (!own_all_drive) begin
            state_d = request ? SEQ_STANDBY : SEQ_OFF;
          end else if (ramp_ref_q == '0) begin
            state_d = SEQ_OFF;
          end
        end
        SEQ_HICCUP: begin
          if (hiccup_done) begin
            state_d = enable ? SEQ_PREBIAS : SEQ_OFF;
          end
        end
        SEQ_LATCHED: begin
          if (cfg_all_cmd.clear_latch) begin
            state_d = SEQ_OFF;
          end
        end
      endcase
    end
  end

  // Pre-bias sample counter
  always_comb begin
    sample_cnt_d = sample_cnt_q;
    if (state_q != SEQ_PREBIAS || state_d != SEQ_PREBIAS) begin
      sample_cnt_d = CNT_SEED;
    end else if (sample_valid) begin
      if (sample_cnt_q == CNT_SEED) begin
        if (vloop_all_err_s2.seed) begin
          sample_cnt_d = SAMPLE_CNT_W'(1);
        end
      end else if (sample_cnt_q != CNT_DONE) begin
        sample_cnt_d = sample_cnt_q + SAMPLE_CNT_W'(1);
      end
    end
  end

  always_comb begin
    if (state_q != SEQ_RAMP || ramp_step || diode_q.free) begin
      stall_d = '0;
    end else if (output_hold || current_back) begin
      stall_d = stall_q + STALL_W'(1);
    end else begin
      stall_d = stall_q;
    end
  end

  // Ramp value, loaded with the sensed output at the end of the average
  logic running_d;
  logic tracking;
  logic track_limit;
  logic prebias_load;
  ref_mv_t ramp_next;

  assign running_d = state_d inside {SEQ_RAMP, SEQ_REGULATE, SEQ_STOP};
  assign tracking  = cfg_seq_cfg.track_en && trk_valid_q;

  always_comb begin
    ramp_next = ramp_ref_q;
    if (xs_resume_now || xs_wait_now) begin
      ramp_next = xs_all_mirror.seq.ref_mv;
    end else if (xs_reseed) begin
      ramp_next = seq_all_status.vout_sensed;
    end else if (state_q == SEQ_PREBIAS) begin
      ramp_next = ramp_ref_q;
    end else if (running) begin
      if (ramp_step) begin
        ramp_next = (ramp_ref_q < ramp_goal) ? ramp_ref_q + REF_W'(1) : ramp_ref_q - REF_W'(1);
      end else if (ramp_back) begin
        ramp_next = ramp_ref_q - REF_W'(1);
      end
    end else if (!xs_q.pending || (xs_decide && !xs_resume_decided) || xs_wait_expired) begin
      ramp_next = '0;
    end
  end

  // The tracking input clamps the ramp value itself, so the reference never
  // jumps up when tracking ends and rises from there at the ramp rate.
  assign track_limit = running_d && tracking && trk_code_q < ramp_next;
  assign ramp_ref_d  = track_limit ? trk_code_q : ramp_next;

  // The average goes straight into the ramp register and not through
  // ramp_ref_d. It loads only in PREBIAS cycles that stay out of RAMP, in
  // which neither the reference nor ref_step reads ramp_ref_d, so the sum and
  // its clamp stay off the path to the takeover flags.
  assign prebias_load = window_shift && sample_cnt_q >= CNT_LAST;
  assign ramp_ref_load = prebias_load ? prebias_vout_mv : ramp_ref_d;

  // Hiccup delay
  always_comb begin
    if (state_q != SEQ_HICCUP || state_d != SEQ_HICCUP || prot_all_ctrl.hiccup) begin
      hiccup_timer_d = '0;
    end else if (tb_all_tick_us && hiccup_timer_q != '1) begin
      hiccup_timer_d = hiccup_timer_q + TIMER_W'(1);
    end else begin
      hiccup_timer_d = hiccup_timer_q;
    end
  end

  // PREBIAS time limit, a limit of 0 never ends. The same timer limits a
  // takeover's wait for the phases, without a start_fail.
  logic prebias_timeout_d;
  logic timer_counts;

  assign timer_counts = (state_q == SEQ_PREBIAS && state_d == SEQ_PREBIAS) ||
      (xs_q.pending && xs_pending_d);

  always_comb begin
    prebias_timer_d   = prebias_timer_q;
    prebias_timeout_d = 1'b0;
    if (!timer_counts) begin
      prebias_timer_d = '0;
    end else if (tb_all_tick_us && cfg_seq_cfg.prebias_max_us != '0 &&
                 prebias_timer_q < cfg_seq_cfg.prebias_max_us) begin
      prebias_timer_d   = prebias_timer_q + TIMER_W'(1);
      prebias_timeout_d = (state_q == SEQ_PREBIAS) &&
          (prebias_timer_d == cfg_seq_cfg.prebias_max_us);
    end
  end

  // Power-good
  logic outside_sample;
  logic pg_good_d;

  assign outside_sample = sample_valid && !inside_window;

  // A resume with the owner's power-good and the last sample inside the
  // window keeps power-good high, so the pin does not drop at a handover
  always_comb begin
    pg_d = '0;
    if (xs_pgood_credit) begin
      pg_d.in_window = 1'b1;
      pg_d.timer = '1;
    end else if (state_q == SEQ_REGULATE && state_d == SEQ_REGULATE && !outside_sample) begin
      pg_d.in_window = pg_q.in_window | sample_valid;
      if (pg_q.in_window) begin
        pg_d.timer = pg_q.timer;
        if (tb_all_tick_us && pg_q.timer != '1) begin
          pg_d.timer = pg_q.timer + TIMER_W'(1);
        end
      end
    end
  end

  assign pg_good_d = pg_d.in_window && pg_d.timer >= cfg_seq_cfg.pg_delay_us;

  // Reference. A standby follows the mirrored reference, so its samples
  // already measure the rail against it when it takes over.
  ref_mv_t ref_d;
  logic standby_ref;
  logic xs_ref_d;
  logic xs_ref_q;
  logic [REF_W:0] ref_jump;

  assign standby_ref = xs_all_ctrl.standby && xs_all_mirror.set_valid;
  assign xs_pending_d = (state_d == SEQ_STANDBY) && (xs_wait_now || xs_q.pending) && enable;

  always_comb begin
    if (running_d || xs_pending_d) begin
      ref_d = ramp_ref_d;
    end else if (standby_ref) begin
      ref_d = xs_all_mirror.seq.ref_mv;
    end else begin
      ref_d = PREBIAS_REF_MV;
    end
  end

  assign xs_ref_d = xs_pending_d || (!running_d && standby_ref) || xs_resume_now ||
      xs_resume_decided || xs_reseed;
  assign ref_jump = (ref_d > adc_ref_code) ? {1'b0, ref_d} - {1'b0, adc_ref_code} :
      {1'b0, adc_ref_code} - {1'b0, ref_d};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xs_ref_q <= 1'b0;
    end else begin
      xs_ref_q <= xs_ref_d;
    end
  end

  // Pre-bias duty
  logic [REF_W+16-1:0] prebias_duty_prod;
  duty_t prebias_duty;

  assign prebias_duty_prod = ramp_ref_q * cfg_seq_cfg.vin_recip;
  assign prebias_duty = DUTY_W'(prebias_duty_prod >> 16);

  // A start at or near the goal runs in CCM from its first pulse, and every
  // phase starts from zero current. The first period gets half the duty with
  // the loop and the ramp held, so each phase's first pulse takes its current to
  // half the ripple and the low side carries it to the valley, then the full
  // duty follows.
  // Both words leave out the dead time, because from the second period on the
  // negative valley current of a light load lifts the switch node through the
  // leading dead time, and the lossless duty would pump the output up.
  localparam int unsigned CCM_BELOW_MV = 24;

  logic  ccm_start_d;
  logic  first_end_d;
  duty_t dead_duty;
  duty_t ccm_duty;
  duty_t full_duty_q;

  assign ccm_start_d = state_q == SEQ_PREBIAS && state_d == SEQ_RAMP &&
      {1'b0, ramp_ref_q} + (REF_W + 1)'(CCM_BELOW_MV) >= {1'b0, goal_q};
  assign first_end_d = first_q.active && first_q.count == '0 && running_d;
  assign dead_duty = DUTY_W'({cfg_seq_cfg.dead_time, {DUTY_FRAC_W{1'b0}}});
  assign ccm_duty = (prebias_duty > dead_duty) ? prebias_duty - dead_duty : '0;

  always_comb begin
    first_d = first_q;
    if (ccm_start_d) begin
      first_d.active = 1'b1;
      first_d.count  = cfg_seq_cfg.period - count_t'(1);
    end else if (!running_d || first_end_d) begin
      first_d = '0;
    end else if (first_q.active) begin
      first_d.count = first_q.count - count_t'(1);
    end
  end

  // A start in diode emulation takes half the pre-bias duty. Each of its
  // pulses starts from zero current, so at a light load the full duty already
  // gives every phase half the ripple. The output would then follow a fast ramp
  // without the loop's lag and reach the goal with the whole charging current,
  // or run ahead of a slow ramp where it cannot be pulled back. The half is
  // rounded up, so a start from 0 V (sensed at 2 mV, duty 1) keeps its word.
  duty_t de_duty;

  assign de_duty = DUTY_W'(({1'b0, prebias_duty} + (DUTY_W + 1)'(1)) >> 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_duty_q <= '0;
    end else if (ccm_start_d) begin
      full_duty_q <= ccm_duty;
    end
  end

  // Diode emulation as the DPWM has it in this cycle
  logic diode_emul_now;

  assign diode_emul_now = state_q == SEQ_RAMP && ramp_ref_q < goal_q && !diode_q.done &&
      !(diode_q.ccm && ramp_ref_q >= diode_q.start_mv);

  // Diode emulation on an up-ramp ends for the rest of RAMP when tracking
  // limits a ramp value at or above the ramp start value. From then on the
  // phases must sink, or the loop's overshoot at the end of a tracked rise
  // could decay only through the load.
  logic diode_emul_d;

  always_comb begin
    diode_d = diode_q;
    if (state_q == SEQ_PREBIAS && state_d == SEQ_RAMP) begin
      diode_d.held = 1'b0;
      diode_d.free = 1'b0;
      diode_d.done = 1'b0;
      diode_d.ccm = ccm_start_d;
      diode_d.start_mv = ramp_ref_q;
      diode_d.zero_seen = 1'b0;
      diode_d.discontinuous = 1'b0;
    end else if (dpwm_all_period_tick) begin
      diode_d.zero_seen = diode_emul_now && bal_seq_izero;
      diode_d.discontinuous = diode_q.zero_seen;
    end else if (diode_emul_now && bal_seq_izero) begin
      diode_d.zero_seen = 1'b1;
    end
    if (xs_reseed) begin
      diode_d.ccm = 1'b0;
      diode_d.held = 1'b1;
      diode_d.free = 1'b0;
      diode_d.done = 1'b1;
      diode_d.start_mv = ramp_next;
    end
    if (output_hold || current_back) begin
      diode_d.held = 1'b1;
    end
    if (state_q == SEQ_RAMP && stall_done) begin
      diode_d.free = 1'b1;
    end
    if (state_q == SEQ_RAMP && track_limit && ramp_ref_q >= diode_q.start_mv) begin
      diode_d.done = 1'b1;
    end
  end

  // A start in CCM never pulls the output below its pre-bias, so it needs
  // diode emulation only while tracking holds the ramp below its start value
  assign diode_emul_d = state_d == SEQ_RAMP && ramp_ref_d < goal_q && !diode_d.done &&
      !(diode_d.ccm && ramp_ref_d >= diode_d.start_mv);

  // Phases that reached zero current in the last period of diode emulation
  // leave x0 at the duty of pulses from zero current. Deep in discontinuous
  // operation that is far below the CCM duty, and the phases would sink up to
  // their whole ripple when CCM starts, so at the end of diode emulation x0
  // takes the CCM word of a start in CCM. Below half the CCM duty a phase
  // carries less than a quarter of its boundary current, so the word adds
  // little charge. Closer to the boundary the loop's lag carries the
  // charging current, and a raise of x0 would add to it.
  localparam int unsigned X0_SHIFT = tk_coef_pkg::VLOOP_STATE_FRAC_W;

  logic de_end_d;
  logic signed [ACC_W-X0_SHIFT-1:0] x0_duty;
  logic x0_deep_q;

  assign x0_duty = vloop_seq_x0[ACC_W-1:X0_SHIFT];

  // Registered to keep the multiplier off the preload path
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x0_deep_q <= 1'b0;
    end else begin
      x0_deep_q <= x0_duty < $signed((ACC_W - X0_SHIFT)'(ccm_duty >> 1));
    end
  end

  assign de_end_d = diode_emul_now && !diode_emul_d && diode_q.discontinuous && x0_deep_q &&
      state_d inside {SEQ_RAMP, SEQ_REGULATE};

  // Outputs. A ramp from the measured output takes its preload a cycle after
  // the ramp value, from the same pre-bias duty product as a normal start.
  logic ref_step_d;
  logic preload_d;
  logic xs_reseed_q;

  // A reference step larger than one ramp step (a falling tracking input)
  // reseeds the loop like the ramp start does
  logic ref_jump_d;

  assign ref_jump_d = running && running_d && ((REF_W + 1)'(ramp_ref_d) > (REF_W + 1)'(ramp_ref_q) +
      (REF_W + 1)'(1) || (REF_W + 1)'(ramp_ref_q) > (REF_W + 1)'(ramp_ref_d) + (REF_W + 1)'(1));

  // Duty change of one ramp step, rnd(vin_recip, 6) in 2^-10 duty LSB
  localparam int unsigned FF_SHIFT = 6;
  localparam int unsigned FF_SUM_W = 17;

  logic ff_d;
  logic ff_down_d;
  /* verilator lint_off UNUSEDSIGNAL */  // the low bits fall away in the rounding
  logic [FF_SUM_W-1:0] ff_rounded;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [FF_SUM_W-FF_SHIFT-1:0] ff_magnitude;

  // Steps go out only in CCM. In diode emulation the phases can run
  // discontinuous, far below the lossless duty, so the integrator carries that
  // ramp and its last step.
  logic ff_ccm;
  logic ff_live;

  assign ff_ccm  = !seq_all_ctrl.diode_emul && !diode_emul_d;
  assign ff_live = running && running_d && ff_ccm;

  // Reported reference. It moves 1 mV per cycle toward the reference, so a
  // fall of several millivolts goes out as that many steps of the one size
  // the port carries. Outside CCM it follows the reference and sends nothing.
  ref_mv_t ff_ref_q;
  ref_mv_t ff_ref_d;
  logic ff_ref_err;

  tk_tmr_reg #(
      .W(REF_W),
      .RESET('0)
  ) u_ff_ref_reg (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(ff_ref_d),
      .q(ff_ref_q),
      .err(ff_ref_err)
  );

  assign ff_d = ff_live && ramp_ref_d != ff_ref_q;
  assign ff_down_d = ramp_ref_d < ff_ref_q;

  always_comb begin
    if (!ff_live) begin
      ff_ref_d = ramp_ref_d;
    end else if (ff_d && ff_down_d) begin
      ff_ref_d = ff_ref_q - REF_W'(1);
    end else if (ff_d) begin
      ff_ref_d = ff_ref_q + REF_W'(1);
    end else begin
      ff_ref_d = ff_ref_q;
    end
  end

  assign ff_rounded = FF_SUM_W'(cfg_seq_cfg.vin_recip) + FF_SUM_W'(1 << (FF_SHIFT - 1));
  assign ff_magnitude = ff_rounded[FF_SUM_W-1:FF_SHIFT];

  assign preload_d = state_q == SEQ_PREBIAS && state_d == SEQ_RAMP;
  assign ref_step_d = preload_d || (state_d == SEQ_PREBIAS && state_q != SEQ_PREBIAS) || ref_jump_d ||
      ((xs_ref_d || xs_ref_q) && (ref_jump > (REF_W + 1)'(1)));

  // Resume flags. The last sample counts only when it was taken against the
  // reference now in use, so a reference step clears it.
  always_comb begin
    xs_d.pending = xs_pending_d;
    if (xs_resume_now || xs_wait_now) begin
      xs_d.regulate = xs_all_mirror.seq.state == SEQ_REGULATE;
      xs_d.pgood = xs_all_mirror.seq.pgood;
    end else begin
      xs_d.regulate = xs_q.regulate && xs_pending_d;
      xs_d.pgood = xs_q.pgood && xs_pending_d;
    end
    if (ref_step_d) begin
      xs_d.last_in  = 1'b0;
      xs_d.last_low = 1'b0;
      xs_d.last_far = 1'b0;
    end else if (sample_valid) begin
      xs_d.last_in  = inside_window;
      xs_d.last_low = below_window;
      xs_d.last_far = below_far;
    end else begin
      xs_d.last_in  = xs_q.last_in;
      xs_d.last_low = xs_q.last_low;
      xs_d.last_far = xs_q.last_far;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adc_ref_code <= '0;
      seq_all_ctrl <= '{
          ref_step: 1'b0,
          hold: 1'b1,
          run: 1'b0,
          diode_emul: 1'b0,
          ramping: 1'b0,
          start_fail: 1'b0,
          state: SEQ_OFF
      };
      seq_vloop_preload <= '0;
      seq_vloop_ff <= '0;
      pgood <= 1'b0;
      xs_reseed_q <= 1'b0;
    end else begin
      xs_reseed_q <= xs_reseed;
      adc_ref_code <= ref_d;
      seq_all_ctrl.ref_step <= ref_step_d;
      seq_all_ctrl.hold <= !running_d || first_d.active;
      seq_all_ctrl.run <= running_d;
      seq_all_ctrl.diode_emul <= diode_emul_d;
      seq_all_ctrl.ramping <= state_d inside {SEQ_RAMP, SEQ_STOP} ||
          (state_d == SEQ_REGULATE && ref_d != goal_q);
      seq_all_ctrl.start_fail <= prebias_timeout_d;
      seq_all_ctrl.state <= state_d;
      seq_vloop_preload.valid <= preload_d || first_end_d || xs_reseed_q || de_end_d;
      if (ccm_start_d) begin
        seq_vloop_preload.duty <= ccm_duty >> 1;
      end else if (preload_d) begin
        seq_vloop_preload.duty <= de_duty;
      end else if (xs_reseed_q) begin
        seq_vloop_preload.duty <= prebias_duty;
      end else if (first_end_d) begin
        seq_vloop_preload.duty <= full_duty_q;
      end else if (de_end_d) begin
        seq_vloop_preload.duty <= ccm_duty;
      end
      seq_vloop_ff.valid <= ff_d;
      if (ff_d) begin
        seq_vloop_ff.step <= ff_down_d ? -REF_FF_W'(ff_magnitude) : REF_FF_W'(ff_magnitude);
      end
      pgood <= pg_good_d;
    end
  end

  // Status
  logic signed [REF_W+1:0] sensed_vout;

  assign sensed_vout = $signed({2'b00, adc_ref_code}) - (REF_W + 2)'(err_x2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_all_status <= '{state: SEQ_OFF, ref_mv: '0, vout_sensed: '0, pgood: 1'b0};
    end else begin
      seq_all_status.state  <= state_d;
      seq_all_status.ref_mv <= ref_d;
      seq_all_status.pgood  <= pg_good_d;
      if (sample_valid) begin
        if (sensed_vout < 0) begin
          seq_all_status.vout_sensed <= '0;
        end else if (sensed_vout > $signed((REF_W + 2)'(1023))) begin
          seq_all_status.vout_sensed <= '1;
        end else begin
          seq_all_status.vout_sensed <= sensed_vout[REF_W-1:0];
        end
      end
    end
  end

  // Mirror source, as the outputs show it
  assign seq_xs_state.state = state_q;
  assign seq_xs_state.ref_mv = adc_ref_code;
  assign seq_xs_state.margin = cfg_seq_cfg.margin;
  assign seq_xs_state.trk_en = tracking;
  assign seq_xs_state.pgood = pgood;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_scrub_tmr_err <= 1'b0;
    end else begin
      seq_scrub_tmr_err <= |{tmr_err, ff_ref_err};
    end
  end

endmodule

// One DPWM channel: period counter, modulator, output guard and drive gate
//
// The channel counter restarts when the master count reaches the start value
// latched at the previous period start, which is the channel's offset with its
// fraction placed by a 4-bit sigma-delta carry. A new offset is therefore taken
// up at the next turn-on by stretching or shortening the off-time only, and a
// start that would shorten the gap below min_off waits until the gap is long
// enough. Changes that begin or end switching are sampled at the period start,
// and only the cut causes tri-state the channel at once. The pins are voted
// flops behind the guard and the drive gate.
module tk_dpwm_channel
  import tk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Timing
    input count_t master_all_count,
    input count_t master_all_half,
    input logic [3:0] master_all_dead,
    input logic [5:0] master_all_min_on,
    input logic [5:0] master_all_min_off,
    input count_t master_all_on_max,
    input logic master_all_dither_en,
    input logic [CNT_W+DUTY_FRAC_W-1:0] offset_chan_q4,
    input duty_t mixer_chan_duty,
    input logic mixer_chan_fresh,

    // Role and drive
    input role_e pm_dpwm_role,
    input role_e pm_dpwm_role_next,
    input logic  pm_dpwm_bias_en,
    input logic  pm_dpwm_bias_next,
    input logic  sync_dpwm_ready,
    input logic  sync_dpwm_ready_next,
    input logic  own_dpwm_drive,
    input logic  own_dpwm_drive_next,
    input logic  xs_dpwm_stop,
    input logic  xs_dpwm_pending,
    input logic  seq_dpwm_run,
    input logic  seq_dpwm_diode_emul,

    // Overrides
    input logic   pm_dpwm_skip_mode,
    input logic   pm_dpwm_skip_fire,
    input count_t pm_dpwm_skip_on,
    input logic   bal_dpwm_oc_fast,
    input logic   bal_dpwm_neg_limit,
    input logic   bal_dpwm_izero,
    input logic   trans_dpwm_allon,
    input logic   trans_dpwm_blank,
    input logic   prot_dpwm_shutdown,
    input logic   prot_dpwm_ov_hold,

    output logic stage_pwm,
    output logic stage_pwm_en,
    output logic chan_all_switching,
    output logic chan_mixer_latched,
    output logic chan_tmr_err
);

  localparam int unsigned COUNT_W = CNT_W + 1;
  localparam logic [1:0] LEVEL_LOW = 2'b10;

  typedef struct packed {
    logic [COUNT_W-1:0] count;
    logic [COUNT_W-1:0] on_end;
    logic [COUNT_W-1:0] earliest;
    count_t start_at;
    logic fire;
    logic switching;
    logic late;
    logic [COUNT_W-1:0] allon_run;
    logic allon_seen;
    logic due;
    logic neg_cut;
    logic oc_cut;
    logic diode_tri;
    logic blank_seen;
    logic pulse_now;
    logic pulse_last;
    logic ramp_first;
  } chan_state_t;

  localparam int unsigned STATE_W = $bits(chan_state_t);

  chan_state_t state_q;
  chan_state_t state_d;
  logic [STATE_W-1:0] state_bits_q;
  logic state_err;
  logic guard_err;
  logic gate_err;
  logic mod_err;

  assign state_q = chan_state_t'(state_bits_q);

  // Offset placement
  logic [DUTY_FRAC_W-1:0] place_acc_q;
  logic [DUTY_FRAC_W-1:0] place_acc_next_q;
  count_t place_start_q;
  logic [DUTY_FRAC_W:0] place_sum;

  assign place_sum = {1'b0, place_acc_q} + {1'b0, offset_chan_q4[DUTY_FRAC_W-1:0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      place_start_q <= '0;
      place_acc_next_q <= '0;
    end else begin
      place_start_q <= offset_chan_q4[DUTY_FRAC_W+:CNT_W] + count_t'(place_sum[DUTY_FRAC_W]);
      place_acc_next_q <= place_sum[DUTY_FRAC_W-1:0];
    end
  end

  // Period start
  //
  // While a planned claim is pending, a channel whose period starts before
  // its gate has opened keeps the start due and takes it in the cycle the
  // gate opens, so the new owner's first pulse comes late instead of a
  // period late. The owner's stop holds a start due the same way, and a
  // cancel lets it go with its full on-time. A start taken late arms the
  // next match at once, so the channel returns to its own offset.
  logic armed;
  logic match;
  logic gap_ready;
  logic gate_open;
  logic role_runs;
  logic first_hold;
  logic start;

  // At a start an idle channel takes its offset match at once. All waking
  // channels restart together on the empty table, and waiting out P / 2 after
  // that would cost the low offsets the first period of the ramp. ramp_first
  // is set while run is low and cleared at the first period start with run
  // high, so a channel that stops in regulation keeps the P / 2 rule.
  logic ramp_exempt;

  assign ramp_exempt = state_q.ramp_first && seq_dpwm_run && !state_q.switching &&
      !state_q.fire && !xs_dpwm_pending;

  // The duty registers are cleared while run is low, and the start preload
  // reaches the on-time stage a few cycles after run rises. A channel whose
  // start value comes up before that lets it pass and stays idle and
  // tri-stated until the same match one period later. Its first pulse then
  // takes the preload, and a period without a pulse would have had its low
  // side on from zero current in CCM.
  logic mod_fresh;
  logic wait_preload;

  assign wait_preload = state_q.ramp_first && seq_dpwm_run && !xs_dpwm_pending && !mod_fresh;

  assign armed = (state_q.count >= COUNT_W'(master_all_half)) || ramp_exempt || state_q.late;
  assign match = armed && (master_all_count == state_q.start_at) && !wait_preload;
  assign gap_ready = (state_q.count >= state_q.earliest);
  assign first_hold = (xs_dpwm_pending && !(gate_open && seq_dpwm_run && role_runs)) || xs_dpwm_stop;
  assign start = ((match || state_q.due) && gap_ready && !first_hold) || (&state_q.count);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      place_acc_q <= '0;
    end else if (start) begin
      place_acc_q <= place_acc_next_q;
    end
  end

  // Switching permission
  logic role_allows;
  logic cut;
  logic enable_next;
  logic allon_go;
  logic diode_mode;
  logic block;
  logic [1:0] guard_level;
  logic [1:0] guard_level_next;
  logic [1:0] request;
  logic mod_fire;
  logic [COUNT_W-1:0] mod_on_end;
  logic [COUNT_W-1:0] mod_earliest;

  assign role_runs = (pm_dpwm_role == ROLE_ACTIVE) || (pm_dpwm_role == ROLE_JOINING);
  assign role_allows = role_runs || (pm_dpwm_role == ROLE_SHED);
  assign cut = !gate_open || prot_dpwm_shutdown || bal_dpwm_neg_limit || state_q.neg_cut;
  assign enable_next = role_runs && seq_dpwm_run && gate_open && !prot_dpwm_shutdown;
  assign allon_go = trans_dpwm_allon && role_allows && seq_dpwm_run && !trans_dpwm_blank &&
      !bal_dpwm_oc_fast && !state_q.oc_cut && !xs_dpwm_stop;
  assign block = bal_dpwm_oc_fast || state_q.oc_cut || state_q.blank_seen || trans_dpwm_blank;
  assign diode_mode = seq_dpwm_diode_emul || pm_dpwm_skip_mode || (pm_dpwm_role == ROLE_JOINING);

  // A stop for the handover lets no new pulse start
  logic start_fire;

  assign start_fire = mod_fire && !xs_dpwm_stop;

  // All-on cycles in a row, up to and including this one
  logic [COUNT_W-1:0] allon_run_next;

  assign allon_run_next = !allon_go ? '0 : (&state_q.allon_run) ? state_q.allon_run :
      state_q.allon_run + 1'b1;

  // Next state
  always_comb begin
    state_d = state_q;
    state_d.allon_run = allon_run_next;
    if (start) begin
      state_d.count = '0;
      // A period that starts during an all-on counts the all-on cycles before it as on-time
      state_d.on_end = (allon_go && (allon_run_next < mod_on_end)) ? mod_on_end - allon_run_next :
          allon_go ? '0 : mod_on_end;
      state_d.earliest = mod_earliest;
      state_d.start_at = place_start_q;
      state_d.fire = start_fire;
      state_d.switching = enable_next;
      state_d.late = state_q.due && !match;
      state_d.due = 1'b0;
      state_d.neg_cut = bal_dpwm_neg_limit;
      state_d.oc_cut = bal_dpwm_oc_fast;
      // A period without a pulse keeps a tri-stated low side, so diode
      // emulation never turns the low FET on into zero current.
      state_d.diode_tri = !start_fire && (state_q.diode_tri || !state_q.switching);
      state_d.blank_seen = trans_dpwm_blank;
      state_d.allon_seen = allon_go;
      state_d.pulse_now = stage_pwm;
      state_d.pulse_last = state_q.pulse_now;
      state_d.ramp_first = !seq_dpwm_run;
    end else begin
      // An idle channel takes a new start value at once. Waiting for its next
      // period start would leave every channel that begins switching together
      // on the old start value, so their first pulses would coincide.
      if (!state_q.switching && !state_q.fire) begin
        state_d.start_at = place_start_q;
      end
      state_d.count = state_q.count + 1'b1;
      state_d.due = state_q.due || match;
      // A channel of the new owner switches from the cycle its gate opens,
      // so its low side carries the inductor current up to its first pulse.
      state_d.switching = (state_q.switching || (xs_dpwm_pending && enable_next)) && gate_open &&
          !prot_dpwm_shutdown;
      state_d.neg_cut = state_q.neg_cut || bal_dpwm_neg_limit;
      state_d.oc_cut = state_q.oc_cut || bal_dpwm_oc_fast;
      state_d.diode_tri = state_q.diode_tri ||
          (diode_mode && bal_dpwm_izero && guard_level == LEVEL_LOW);
      state_d.blank_seen = state_q.blank_seen || trans_dpwm_blank;
      state_d.allon_seen = state_q.allon_seen || allon_go;
      state_d.pulse_now = state_q.pulse_now || stage_pwm;
      state_d.ramp_first = state_q.ramp_first || !seq_dpwm_run;
    end
  end

  tk_tmr_reg #(
      .W(STATE_W),
      .RESET('0)
  ) u_state_tmr (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(state_d),
      .q(state_bits_q),
      .err(state_err)
  );

  // Modulator
  tk_dpwm_modulator #(
      .COUNT_W(COUNT_W)
  ) u_modulator (
      .clk(clk),
      .rst_n(rst_n),
      .mixer_chan_duty(mixer_chan_duty),
      .mixer_chan_fresh(mixer_chan_fresh),
      .master_all_dither_en(master_all_dither_en),
      .master_all_dead(master_all_dead),
      .master_all_min_on(master_all_min_on),
      .master_all_min_off(master_all_min_off),
      .master_all_on_max(master_all_on_max),
      .pm_dpwm_skip_mode(pm_dpwm_skip_mode),
      .pm_dpwm_skip_on(pm_dpwm_skip_on),
      .pm_dpwm_skip_fire(pm_dpwm_skip_fire),
      .chan_mod_start(start),
      .chan_mod_enable(enable_next),
      .mod_chan_fire(mod_fire),
      .mod_chan_on_end(mod_on_end),
      .mod_chan_earliest(mod_earliest),
      .mod_chan_fresh(mod_fresh),
      .chan_mod_count(state_q.count),
      .chan_mod_on_end(state_q.on_end),
      .chan_mod_fire(state_q.fire),
      .chan_mod_switching(state_q.switching),
      .chan_mod_block(block),
      .chan_mod_allon(allon_go),
      .chan_mod_allon_seen(state_q.allon_seen),
      .chan_mod_low_hold(prot_dpwm_ov_hold),
      .chan_mod_role_runs(role_runs),
      .chan_mod_diode_tri(diode_mode && state_q.diode_tri),
      .chan_mod_cut(cut),
      .mod_guard_request(request),
      .mod_tmr_err(mod_err)
  );

  // Output guard
  tk_dpwm_guard u_guard (
      .clk(clk),
      .rst_n(rst_n),
      .chan_guard_request(request),
      .chan_guard_cut(cut),
      .master_all_dead(master_all_dead),
      .master_all_min_on(master_all_min_on),
      .master_all_min_off(master_all_min_off),
      .guard_gate_level(guard_level),
      .guard_gate_level_next(guard_level_next),
      .guard_tmr_err(guard_err)
  );

  // Drive gate
  tk_dpwm_gate u_gate (
      .clk(clk),
      .rst_n(rst_n),
      .pm_dpwm_role(pm_dpwm_role),
      .pm_dpwm_role_next(pm_dpwm_role_next),
      .pm_dpwm_bias_en(pm_dpwm_bias_en),
      .pm_dpwm_bias_next(pm_dpwm_bias_next),
      .sync_dpwm_ready(sync_dpwm_ready),
      .sync_dpwm_ready_next(sync_dpwm_ready_next),
      .own_dpwm_drive(own_dpwm_drive),
      .own_dpwm_drive_next(own_dpwm_drive_next),
      .guard_gate_level_next(guard_level_next),
      .gate_chan_open(gate_open),
      .stage_pwm(stage_pwm),
      .stage_pwm_en(stage_pwm_en),
      .gate_tmr_err(gate_err)
  );

  assign chan_mixer_latched = start && mod_fire && !pm_dpwm_skip_mode;
  assign chan_all_switching = state_q.pulse_now || state_q.pulse_last;
  assign chan_tmr_err = state_err || mod_err || guard_err || gate_err;

endmodule

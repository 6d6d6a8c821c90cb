// Compensator testbench for tk_vloop
module tb_comp;
  import tk_pkg::*;
  import tk_coef_pkg::*;
  import tb_comp_pkg::*;

  localparam int unsigned SAMPLE_GAP = ADC_SAMPLE_CYCLES;
  localparam duty_t LFILTER_START = 12'd768;

  typedef enum int {
    ACT_ADC,
    ACT_HOLD_SEQ,
    ACT_HOLD_TRANS,
    ACT_HOLD_PM,
    ACT_PRELOAD_SEQ,
    ACT_PRELOAD_TRANS,
    ACT_PRELOAD_PM,
    ACT_REF_STEP,
    ACT_ITOTAL,
    ACT_TICK,
    ACT_FF
  } action_e;

  typedef struct {
    action_e kind;
    int value;
  } action_t;

  logic clk;
  logic rst_n;

  // DUT ports
  logic adc_valid;
  adc_err_t adc_error;
  cfg_vloop_t cfg_vloop_cfg;
  logic vloop_cfg_coef_rd;
  coef_addr_t vloop_cfg_coef_addr;
  coef_t cfg_vloop_coef_data;
  logic vloop_cfg_idle;
  seq_ctrl_t seq_all_ctrl;
  trans_ctrl_t trans_all_ctrl;
  logic pm_vloop_hold;
  duty_preload_t seq_vloop_preload;
  duty_preload_t trans_vloop_preload;
  duty_preload_t pm_vloop_preload;
  ref_ff_t seq_vloop_ff;
  itot_t bal_all_itotal;
  logic dpwm_all_period_tick;
  logic [MAX_CH-1:0] bal_vloop_oc_fast;
  logic [MAX_CH-1:0] pm_vloop_active;
  err_sample_t vloop_all_err_s2;
  duty_preload_t vloop_dpwm_duty_s6;
  vloop_xs_state_t vloop_xs_state;
  vloop_status_t vloop_cfg_status;
  logic vloop_gate_en;
  logic vloop_scrub_tmr_err;

  tk_vloop u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .adc_valid(adc_valid),
      .adc_error(adc_error),
      .cfg_vloop_cfg(cfg_vloop_cfg),
      .vloop_cfg_coef_rd(vloop_cfg_coef_rd),
      .vloop_cfg_coef_addr(vloop_cfg_coef_addr),
      .cfg_vloop_coef_data(cfg_vloop_coef_data),
      .vloop_cfg_idle(vloop_cfg_idle),
      .seq_all_ctrl(seq_all_ctrl),
      .trans_all_ctrl(trans_all_ctrl),
      .pm_vloop_hold(pm_vloop_hold),
      .seq_vloop_preload(seq_vloop_preload),
      .trans_vloop_preload(trans_vloop_preload),
      .pm_vloop_preload(pm_vloop_preload),
      .seq_vloop_ff(seq_vloop_ff),
      .bal_all_itotal(bal_all_itotal),
      .dpwm_all_period_tick(dpwm_all_period_tick),
      .bal_vloop_oc_fast(bal_vloop_oc_fast),
      .pm_vloop_active(pm_vloop_active),
      .xs_all_ctrl('0),
      .xs_all_mirror('0),
      .vloop_xs_state(vloop_xs_state),
      .vloop_all_err_s2(vloop_all_err_s2),
      .vloop_dpwm_duty_s6(vloop_dpwm_duty_s6),
      .vloop_cfg_status(vloop_cfg_status),
      .vloop_gate_en(vloop_gate_en),
      .vloop_scrub_tmr_err(vloop_scrub_tmr_err)
  );

  // Clock, cycle count and watchdog
  longint cycle;
  longint max_cycles;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Coefficient store: both banks, read data one cycle after the read and
  // random in every other cycle, so a word used without its read shows up
  coef_t store[COEF_BANKS][COEF_WORDS];

  always @(posedge clk) begin
    if (vloop_cfg_coef_rd)
      cfg_vloop_coef_data <= store[cfg_vloop_cfg.bank_sel][vloop_cfg_coef_addr];
    else cfg_vloop_coef_data <= coef_t'($urandom);
  end

  // Commit: the new configuration is copied in a cycle with idle high
  cfg_vloop_t cfg_request;
  logic cfg_pending;
  int unsigned cfg_wait;
  int unsigned commit_count;
  int unsigned bank_switches;
  int unsigned action_count[action_e];

  // Monitor and scoreboard
  comp_scoreboard sb;

  always @(posedge clk) begin
    comp_obs_t o;
    o.cycle = cycle;
    o.rst_n = rst_n;
    o.adc_valid = adc_valid;
    o.adc_error = adc_error;
    o.cfg = cfg_vloop_cfg;
    o.ref_step = seq_all_ctrl.ref_step;
    o.hold_any = seq_all_ctrl.hold | trans_all_ctrl.hold | pm_vloop_hold;
    o.pm_hold = pm_vloop_hold;
    o.seq_preload = seq_vloop_preload;
    o.trans_preload = trans_vloop_preload;
    o.pm_preload = pm_vloop_preload;
    o.seq_ff = seq_vloop_ff;
    o.itotal = bal_all_itotal;
    o.period_tick = dpwm_all_period_tick;
    o.oc_fast = bal_vloop_oc_fast;
    o.active = pm_vloop_active;
    o.coef_rd = vloop_cfg_coef_rd;
    o.coef_addr = vloop_cfg_coef_addr;
    o.idle = vloop_cfg_idle;
    o.err_s2 = vloop_all_err_s2;
    o.duty_s6 = vloop_dpwm_duty_s6;
    o.status = vloop_cfg_status;
    o.gate_en = vloop_gate_en;
    o.tmr_err = vloop_scrub_tmr_err;
    if (sb != null) sb.observe(o);

    if (cfg_pending && rst_n) begin
      if (vloop_cfg_idle === 1'b1) begin
        if (cfg_request.bank_sel != cfg_vloop_cfg.bank_sel) bank_switches++;
        cfg_vloop_cfg <= cfg_request;
        cfg_pending = 1'b0;
        commit_count++;
      end else if (++cfg_wait > 32) begin
        sb.fail($sformatf("cycle %0d: commit waited %0d cycles for idle", cycle, cfg_wait));
        cfg_wait = 0;
      end
    end

    cycle++;
    if (cycle > max_cycles) begin
      $display("TEST FAILED");
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  // Scheduled stimulus, applied at the falling edge of its cycle
  action_t actions[longint][$];
  logic [2:0] hold_level;
  logic [MAX_CH-1:0] cut_mask;
  logic cut_random;
  logic [MAX_CH-1:0] active_level;
  int unsigned tick_period;
  longint next_slot;

  always @(negedge clk) begin
    adc_valid = 1'b0;
    adc_error = adc_err_t'($urandom);
    seq_all_ctrl.ref_step = 1'b0;
    seq_vloop_preload = '{valid: 1'b0, duty: duty_t'($urandom)};
    trans_vloop_preload = '{valid: 1'b0, duty: duty_t'($urandom)};
    pm_vloop_preload = '{valid: 1'b0, duty: duty_t'($urandom)};
    seq_vloop_ff = '{valid: 1'b0, step: REF_FF_W'($urandom)};
    dpwm_all_period_tick = 1'b0;
    if (tick_period != 0 && (cycle % tick_period) == 0) dpwm_all_period_tick = 1'b1;

    if (actions.exists(cycle)) begin
      for (int k = 0; k < actions[cycle].size(); k++) apply(actions[cycle][k]);
      actions.delete(cycle);
    end
    // Channel k of cut_mask is cut in the k-th 16 cycles of every period, as a
    // current sample above the limit holds oc_fast until the next one. The
    // random mode draws every channel anew every 16 cycles.
    if ((cycle % 16) == 0) begin
      bal_vloop_oc_fast = '0;
      for (int k = 0; k < MAX_CH; k++) begin
        if (cut_random) begin
          bal_vloop_oc_fast[k] = $urandom_range(0, 3) == 0;
        end else if (tick_period != 0) begin
          bal_vloop_oc_fast[k] = cut_mask[k] && ((cycle % tick_period) / 16 == k);
        end
      end
    end
    pm_vloop_active = active_level;
    seq_all_ctrl.hold = hold_level[0];
    trans_all_ctrl.hold = hold_level[1];
    pm_vloop_hold = hold_level[2];
  end

  function automatic void apply(action_t a);
    case (a.kind)
      ACT_ADC: begin
        adc_valid = 1'b1;
        adc_error = adc_err_t'(a.value);
      end
      ACT_HOLD_SEQ: hold_level[0] = a.value[0];
      ACT_HOLD_TRANS: hold_level[1] = a.value[0];
      ACT_HOLD_PM: hold_level[2] = a.value[0];
      ACT_PRELOAD_SEQ: seq_vloop_preload = '{valid: 1'b1, duty: duty_t'(a.value)};
      ACT_PRELOAD_TRANS: trans_vloop_preload = '{valid: 1'b1, duty: duty_t'(a.value)};
      ACT_PRELOAD_PM: pm_vloop_preload = '{valid: 1'b1, duty: duty_t'(a.value)};
      ACT_REF_STEP: seq_all_ctrl.ref_step = 1'b1;
      ACT_ITOTAL: bal_all_itotal = itot_t'(a.value);
      ACT_TICK: dpwm_all_period_tick = 1'b1;
      ACT_FF: seq_vloop_ff = '{valid: 1'b1, step: REF_FF_W'(a.value)};
      default: ;
    endcase
  endfunction

  function automatic void schedule(longint at, action_e kind, int value);
    action_t a;
    if (at <= cycle) $fatal(1, "stimulus scheduled in the past (%0d at %0d)", at, cycle);
    if (!(kind inside {ACT_HOLD_SEQ, ACT_HOLD_TRANS, ACT_HOLD_PM}) || value != 0)
      action_count[kind]++;
    a.kind  = kind;
    a.value = value;
    actions[at].push_back(a);
  endfunction

  // Cycle of the next sample, gap cycles after the previous one
  function automatic longint take_slot(int unsigned gap = SAMPLE_GAP);
    longint at = (next_slot > cycle + 5) ? next_slot : cycle + 6;
    next_slot = at + gap;
    return at;
  endfunction

  task automatic wait_until(longint at);
    while (cycle < at) @(negedge clk);
  endtask

  // One sample in the next slot; returns its cycle 0
  task automatic send(input int value, output longint at, input int unsigned gap = SAMPLE_GAP);
    at = take_slot(gap);
    schedule(at, ACT_ADC, value);
    wait_until(at);
  endtask

  task automatic send_plain(int value, int unsigned gap = SAMPLE_GAP);
    longint at;
    send(value, at, gap);
  endtask

  task automatic idle_cycles(int unsigned count);
    next_slot = ((next_slot > cycle) ? next_slot : cycle) + count;
    wait_until(next_slot - 1);
  endtask

  // Configuration and coefficients
  function automatic cfg_vloop_t default_cfg();
    cfg_vloop_t value;
    reg_word_t  loop_word = cfg_reset_value(REG_LOOP, LARGE_NUM_CH);
    reg_word_t  duty_word = cfg_reset_value(REG_DUTY, LARGE_NUM_CH);
    value = '0;
    value.spike_thr = loop_word[8:0];
    value.spike_max = loop_word[15:12];
    value.settle_samples = loop_word[19:16];
    value.duty_max = duty_word[11:0];
    value.duty_min = duty_word[27:16];
    return value;
  endfunction

  task automatic commit(cfg_vloop_t value);
    wait_until(cycle + 1);
    cfg_request = value;
    cfg_wait = 0;
    cfg_pending = 1'b1;
    while (cfg_pending) @(negedge clk);
  endtask

  function automatic void write_bank(int bank, coef_t words[COEF_WORDS]);
    foreach (words[w]) store[bank][w] = words[w];
    sb.model.load_bank(bank, words);
  endfunction

  // The host writes only the inactive bank, and only once no sample can still read it
  task automatic write_inactive_bank(coef_t words[COEF_WORDS]);
    int bank;
    while (cfg_pending) @(negedge clk);
    idle_cycles(2 * SAMPLE_GAP);
    bank = cfg_vloop_cfg.bank_sel ? 0 : 1;
    write_bank(bank, words);
  endtask

  function automatic void reset_banks();
    coef_t words[COEF_WORDS];
    for (int w = 0; w < COEF_WORDS; w++) words[w] = COEF_BANK0_RESET[w];
    write_bank(0, words);
    for (int w = 0; w < COEF_WORDS; w++) words[w] = COEF_BANK1_RESET[w];
    write_bank(1, words);
  endfunction

  function automatic void random_bank(output coef_t words[COEF_WORDS], input int style);
    for (int w = 0; w < COEF_WORDS; w++) words[w] = coef_t'($urandom);
    case (style)
      // Large gains and poles near the rails of the pole range
      0:
      words[COEF_SHIFT] = coef_t'({
        1'b0,
        1'($urandom),
        4'($urandom_range(0, 3)),
        4'($urandom_range(0, 3)),
        4'($urandom_range(0, 6)),
        4'($urandom_range(0, 3))
      });
      // Anything at all
      1: ;
      // Stable poles, moderate gains
      default: begin
        words[COEF_P1] = coef_t'($urandom_range(0, 120000));
        words[COEF_P2] = coef_t'(-$urandom_range(0, 120000));
        words[COEF_SHIFT] = coef_t'({
          1'b0,
          1'($urandom),
          4'($urandom_range(4, 15)),
          4'($urandom_range(4, 15)),
          4'($urandom_range(10, 15)),
          4'($urandom_range(4, 15))
        });
      end
    endcase
  endfunction

  task automatic do_reset(int unsigned cycles_low);
    @(negedge clk);
    rst_n = 1'b0;
    hold_level = '0;
    repeat (cycles_low) @(negedge clk);
    rst_n = 1'b1;
  endtask

  function automatic logic finish(string name);
    sb.report();
    if (sb.errors == 0) begin
      $display("TEST PASSED (%s)", name);
      return 1'b1;
    end
    $display("TEST FAILED (%s)", name);
    $error("%0d mismatches", sb.errors);
    return 1'b0;
  endfunction

  `include "tb_comp_tests.svh"

  initial begin
    string test;
    int seed;
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 4_000_000;
    void'($urandom(seed));

    cycle = 0;
    next_slot = 0;
    tick_period = 0;
    hold_level = '0;
    cut_mask = '0;
    cut_random = 1'b0;
    active_level = '0;
    bal_vloop_oc_fast = '0;
    cfg_pending = 1'b0;
    commit_count = 0;
    bank_switches = 0;
    sb = new();
    cfg_vloop_cfg = default_cfg();
    seq_all_ctrl = '0;
    trans_all_ctrl = '0;
    bal_all_itotal = '0;
    reset_banks();
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    case (test)
      "latency": test_latency();
      "random": test_random();
      "clamp": test_clamp();
      "ff_clamp": test_ff_clamp();
      "lfilter": test_lfilter();
      "offsets": test_offsets();
      "rounding": test_rounding();
      "gating": test_gating();
      "avp": test_avp();
      "early_sample": test_early_sample();
      "current_limit": test_current_limit();
      default: begin
        $display("TEST FAILED");
        $fatal(1, "unknown test %s", test);
      end
    endcase
    $finish;
  end

endmodule

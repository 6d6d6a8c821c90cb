// Top-level testbench of tk_dpc_top
`timescale 1ns / 1ps

module tk_tb_top;
  import tk_pkg::*;
  import tk_tb_pkg::*;

  parameter int unsigned NUM_CH = LARGE_NUM_CH;
  parameter int unsigned LOG_DEPTH = LARGE_LOG_DEPTH;

  logic clk;

  initial clk = 1'b0;
  always #6.25 clk = ~clk;

  tk_apb_if apb_if (.clk(clk));
  tk_rail_if rail_if (.clk(clk));
  tk_obs_if obs_if (.clk(clk));

  logic [NUM_CH-1:0] stage_pwm;
  logic [NUM_CH-1:0] stage_pwm_en;
  logic [NUM_CH-1:0] stage_bias_en;
  isense_t [NUM_CH-1:0] stage_isense;
  temp_t [NUM_CH-1:0] stage_temp;

  assign apb_if.presetn = rail_if.rst_n;

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_stage_in
    assign stage_isense[ch] = rail_if.stage_isense[ch];
    assign stage_temp[ch]   = rail_if.stage_temp[ch];
  end

  // TK_GATE puts the routed netlist of the large build in place of the RTL.
  // Its parameters are fixed, and the observation points inside it are gone.
`ifdef TK_GATE
  tk_dpc_top dut (
`else
  tk_dpc_top #(
      .NUM_CH(NUM_CH),
      .LOG_DEPTH(LOG_DEPTH)
  ) dut (
`endif
      .clk(clk),
      .rst_n(rail_if.rst_n),
      .psel(apb_if.psel),
      .penable(apb_if.penable),
      .pwrite(apb_if.pwrite),
      .paddr(apb_if.paddr),
      .pwdata(apb_if.pwdata),
      .pstrb(apb_if.pstrb),
      .pprot(apb_if.pprot),
      .prdata(apb_if.prdata),
      .pready(apb_if.pready),
      .pslverr(apb_if.pslverr),
      .adc_valid(rail_if.adc_valid),
      .adc_error(rail_if.adc_error),
      .adc_ref_code(rail_if.adc_ref_code),
      .stage_pwm(stage_pwm),
      .stage_pwm_en(stage_pwm_en),
      .stage_bias_en(stage_bias_en),
      .stage_ready(rail_if.stage_ready[NUM_CH-1:0]),
      .stage_isense_valid(rail_if.stage_isense_valid[NUM_CH-1:0]),
      .stage_isense(stage_isense),
      .stage_temp_valid(rail_if.stage_temp_valid[NUM_CH-1:0]),
      .stage_temp(stage_temp),
      .drive_oe(rail_if.drive_oe),
      .drive_claim(rail_if.drive_claim),
      .drive_line(rail_if.drive_line),
      .ctrl_id(rail_if.ctrl_id),
      .xs_tx(rail_if.xs_tx),
      .xs_rx(rail_if.xs_rx),
      .rail_en(rail_if.rail_en),
      .trk_valid(rail_if.trk_valid),
      .trk_code(rail_if.trk_code),
      .pgood(rail_if.pgood),
      .irq(rail_if.irq)
  );

  // Pads: a released pad leaves the stage unbiased and tri-stated
  for (genvar ch = 0; ch < MAX_CH; ch++) begin : g_pad
    if (ch < NUM_CH) begin : g_used
      assign rail_if.stage_pwm[ch] = stage_pwm[ch];
      assign rail_if.stage_pwm_en[ch] = stage_pwm_en[ch];
      assign rail_if.stage_bias_en[ch] = stage_bias_en[ch];
      assign rail_if.pad_pwm[ch] = rail_if.drive_oe === 1'b1 ? stage_pwm[ch] : 1'b0;
      assign rail_if.pad_pwm_en[ch] = rail_if.drive_oe === 1'b1 ? stage_pwm_en[ch] : 1'b0;
      assign rail_if.pad_bias_en[ch] = rail_if.drive_oe === 1'b1 ? stage_bias_en[ch] : 1'b0;
`ifndef TK_GATE
      assign rail_if.chan_duty[ch] = dut.dpwm_all_chan_duty[ch];
      assign rail_if.chan_trim[ch] = dut.bal_dpwm_trim[ch];
      assign obs_if.chan_duty[ch] = dut.dpwm_all_chan_duty[ch];
      assign obs_if.trim[ch] = dut.bal_dpwm_trim[ch];
      assign obs_if.correction[ch] = dut.u_dpwm.u_mixer.equal_corr[ch];
      assign obs_if.role[ch] = dut.pm_all_role[ch];
      assign obs_if.ready[ch] = dut.sync_all_ready[ch];
      assign obs_if.bal_fault[ch] = dut.bal_pm_phase_fault[ch];
      assign obs_if.prot_fault[ch] = dut.prot_pm_phase_fault[ch];
      assign obs_if.bias[ch] = dut.pm_all_bias_en[ch];
      assign obs_if.neg_limit[ch] = dut.bal_dpwm_neg_limit[ch];
      assign obs_if.oc_fast[ch] = dut.bal_dpwm_oc_fast[ch];
`else
      assign rail_if.chan_duty[ch] = '0;
      assign rail_if.chan_trim[ch] = '0;
`endif
    end else begin : g_unused
      assign rail_if.stage_pwm[ch] = 1'b0;
      assign rail_if.stage_pwm_en[ch] = 1'b0;
      assign rail_if.stage_bias_en[ch] = 1'b0;
      assign rail_if.pad_pwm[ch] = 1'b0;
      assign rail_if.pad_pwm_en[ch] = 1'b0;
      assign rail_if.pad_bias_en[ch] = 1'b0;
      assign rail_if.chan_duty[ch] = '0;
      assign rail_if.chan_trim[ch] = '0;
      assign obs_if.chan_duty[ch] = '0;
      assign obs_if.trim[ch] = '0;
      assign obs_if.correction[ch] = '0;
      assign obs_if.role[ch] = ROLE_OFF;
      assign obs_if.ready[ch] = 1'b0;
      assign obs_if.bal_fault[ch] = 1'b0;
      assign obs_if.prot_fault[ch] = 1'b0;
      assign obs_if.bias[ch] = 1'b0;
      assign obs_if.neg_limit[ch] = 1'b0;
      assign obs_if.oc_fast[ch] = 1'b0;
    end
  end

`ifndef TK_GATE
  // Observation points of the model checker
  assign obs_if.cfg_vloop = dut.cfg_vloop_cfg;
  assign obs_if.seq_ctrl = dut.seq_all_ctrl;
  assign obs_if.seq_status = dut.seq_all_status;
  assign obs_if.trans_ctrl = dut.trans_all_ctrl;
  assign obs_if.pm_hold = dut.pm_vloop_hold;
  assign obs_if.seq_preload = dut.seq_vloop_preload;
  assign obs_if.seq_ff = dut.seq_vloop_ff;
  assign obs_if.trans_preload = dut.trans_vloop_preload;
  assign obs_if.pm_preload = dut.pm_vloop_preload;
  assign obs_if.itotal = dut.bal_all_itotal;
  assign obs_if.period_tick = dut.dpwm_all_period_tick;
  assign obs_if.err_s2 = dut.vloop_all_err_s2;
  assign obs_if.duty_s6 = dut.vloop_dpwm_duty_s6;
  assign obs_if.pm_ctrl = dut.pm_dpwm_ctrl;
  assign obs_if.cfg_phase = dut.cfg_pm_cfg;
  assign obs_if.cmd = dut.cfg_all_cmd;
  assign obs_if.tick_us = dut.tb_all_tick_us;
  assign obs_if.n_active = dut.pm_dpwm_n_active;
  assign obs_if.shutdown = dut.prot_all_ctrl.shutdown;

`endif

  // Shared drive-enable line with no twin on it
  assign rail_if.drive_line = rail_if.drive_claim;

`ifndef TK_GATE
  assign rail_if.vloop_gate_en = dut.vloop_gate_en;
  assign rail_if.bal_gate_en = dut.bal_gate_en;
  assign rail_if.scrub_gate_en = dut.scrub_gate_en;
  assign rail_if.telem_gate_en = dut.telem_gate_en;
`endif

`ifdef TK_LOCKSTEP
  // Reference controller in lockstep on the same inputs. It is never upset, so any difference at its
  // outputs is caused by an upset in dut.
  logic [NUM_CH-1:0] ref_stage_pwm;
  logic [NUM_CH-1:0] ref_stage_pwm_en;
  logic [NUM_CH-1:0] ref_stage_bias_en;
  logic [31:0] ref_prdata;
  logic ref_pready;
  logic ref_pslverr;
  ref_mv_t ref_adc_ref_code;
  logic ref_drive_oe;
  logic ref_drive_claim;
  logic ref_xs_tx;
  logic ref_pgood;
  logic ref_irq;

  tk_dpc_top #(
      .NUM_CH(NUM_CH),
      .LOG_DEPTH(LOG_DEPTH)
  ) dut_ref (
      .clk(clk),
      .rst_n(rail_if.rst_n),
      .psel(apb_if.psel),
      .penable(apb_if.penable),
      .pwrite(apb_if.pwrite),
      .paddr(apb_if.paddr),
      .pwdata(apb_if.pwdata),
      .pstrb(apb_if.pstrb),
      .pprot(apb_if.pprot),
      .prdata(ref_prdata),
      .pready(ref_pready),
      .pslverr(ref_pslverr),
      .adc_valid(rail_if.adc_valid),
      .adc_error(rail_if.adc_error),
      .adc_ref_code(ref_adc_ref_code),
      .stage_pwm(ref_stage_pwm),
      .stage_pwm_en(ref_stage_pwm_en),
      .stage_bias_en(ref_stage_bias_en),
      .stage_ready(rail_if.stage_ready[NUM_CH-1:0]),
      .stage_isense_valid(rail_if.stage_isense_valid[NUM_CH-1:0]),
      .stage_isense(stage_isense),
      .stage_temp_valid(rail_if.stage_temp_valid[NUM_CH-1:0]),
      .stage_temp(stage_temp),
      .drive_oe(ref_drive_oe),
      .drive_claim(ref_drive_claim),
      .drive_line(rail_if.drive_line),
      .ctrl_id(rail_if.ctrl_id),
      .xs_tx(ref_xs_tx),
      .xs_rx(rail_if.xs_rx),
      .rail_en(rail_if.rail_en),
      .trk_valid(rail_if.trk_valid),
      .trk_code(rail_if.trk_code),
      .pgood(ref_pgood),
      .irq(ref_irq)
  );

  // Read data of the status registers that count upsets (FAULT_STATUS, FAULT_RAW, STORE_STATUS,
  // TMR_STATUS and XS_STATUS) is allowed to differ. Every other output must match in every cycle.
  function automatic bit counts_upsets(logic [11:0] addr);
    return (addr[11:2] >= 10'(ADDR_FAULT_STATUS >> 2) && addr[11:2] <= 10'(ADDR_TMR_STATUS >> 2)) ||
        addr[11:2] == 10'(ADDR_XS_STATUS >> 2);
  endfunction

  initial begin
    rail_if.lockstep_on = 1'b1;
    rail_if.lockstep_mismatches = 0;
  end

  always @(negedge clk) begin
    string diff;
    diff = "";
    if (stage_pwm !== ref_stage_pwm || stage_pwm_en !== ref_stage_pwm_en) diff = {diff, " stage_pwm"};
    if (stage_bias_en !== ref_stage_bias_en) diff = {diff, " stage_bias_en"};
    if (rail_if.adc_ref_code !== ref_adc_ref_code) diff = {diff, " adc_ref_code"};
    if (rail_if.drive_oe !== ref_drive_oe || rail_if.drive_claim !== ref_drive_claim) diff = {diff, " drive"};
    if (rail_if.xs_tx !== ref_xs_tx) diff = {diff, " xs_tx"};
    if (rail_if.pgood !== ref_pgood || rail_if.irq !== ref_irq) diff = {diff, " pgood_irq"};
    if (apb_if.pready !== ref_pready || apb_if.pslverr !== ref_pslverr) diff = {diff, " pready"};
    if (apb_if.psel === 1'b1 && apb_if.penable === 1'b1 && apb_if.pready === 1'b1 &&
        !counts_upsets(apb_if.paddr) && apb_if.prdata !== ref_prdata) begin
      diff = {diff, $sformatf(" prdata at 0x%03h", apb_if.paddr)};
    end
    if (diff != "") begin
      rail_if.lockstep_mismatches++;
      if (rail_if.lockstep_mismatches <= 8) $display("[%0t] LOCKSTEP outputs differ:%s", $time, diff);
    end
  end
`else
  initial rail_if.lockstep_on = 1'b0;
`endif

  // With TK_UPSET_SCOPE the helper is bound into that unit instead
`ifndef TK_UPSET_SCOPE
  tk_upset u_upset (.rif(rail_if));
`endif

  initial begin
    tk_env env;
    tk_test test;
    string test_name;
    int unsigned max_cycles;
    int unsigned seed;

    // Every class object draws from this thread's generator, so one plusarg fixes the run
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));

    // A real falling edge, so asynchronous resets act before the first clock. Verilator starts the
    // reset synchronizer at 0 rather than X, so its output would not fall with rst_n and the flops
    // behind it would keep their start values until the first clock edge. We hold its three copies
    // high until rst_n falls, which gives those flops the same edge in both simulators.
    rail_if.rst_n = 1'b1;
`ifndef TK_GATE
    force dut.u_rst_sync.g_copy[0].sync_q = 1'b1;
    force dut.u_rst_sync.g_copy[1].sync_q = 1'b1;
    force dut.u_rst_sync.g_copy[2].sync_q = 1'b1;
`endif
`ifdef TK_LOCKSTEP
    force dut_ref.u_rst_sync.g_copy[0].sync_q = 1'b1;
    force dut_ref.u_rst_sync.g_copy[1].sync_q = 1'b1;
    force dut_ref.u_rst_sync.g_copy[2].sync_q = 1'b1;
`endif
    #1ns;
`ifndef TK_GATE
    release dut.u_rst_sync.g_copy[0].sync_q;
    release dut.u_rst_sync.g_copy[1].sync_q;
    release dut.u_rst_sync.g_copy[2].sync_q;
`endif
`ifdef TK_LOCKSTEP
    release dut_ref.u_rst_sync.g_copy[0].sync_q;
    release dut_ref.u_rst_sync.g_copy[1].sync_q;
    release dut_ref.u_rst_sync.g_copy[2].sync_q;
`endif
    rail_if.rst_n = 1'b0;
    env = new(rail_if, apb_if, NUM_CH);
    // The checker's objects would take seeds from this thread and move every later random draw, so the
    // generator state is put back after they are built
`ifndef TK_GATE
    begin
      tk_model_check #(NUM_CH) check;
      process self;
      string state;
      self = process::self();
      state = self.get_randstate();
      check = new(obs_if, env.regs);
      env.model = check;
      env.oif = obs_if;
      self.set_randstate(state);
    end
`endif
    if ($value$plusargs("max_cycles=%d", max_cycles)) env.watchdog_cycles = max_cycles;
    if (!$value$plusargs("test=%s", test_name)) test_name = "startup";
    case (test_name)
      "startup": begin
        tk_test_startup t;
        t = new(env);
        test = t;
      end
      "log_telem": begin
        tk_test_log_telem t;
        t = new(env);
        test = t;
      end
      "telem_phases": begin
        tk_test_telem_phases t;
        t = new(env);
        test = t;
      end
      "load_step": begin
        tk_test_load_step t;
        t = new(env);
        test = t;
      end
      "latency": begin
        tk_test_latency t;
        t = new(env);
        test = t;
      end
      "interleave": begin
        tk_test_interleave t;
        t = new(env);
        test = t;
      end
      "phase_fault": begin
        tk_test_phase_fault t;
        t = new(env);
        test = t;
      end
      "spare_swap": begin
        tk_test_spare_swap t;
        t = new(env);
        test = t;
      end
      "random": begin
        tk_test_random t;
        t = new(env);
        test = t;
      end
      "reset": begin
        tk_test_reset t;
        t = new(env);
        test = t;
      end
      "retire_mask": begin
        tk_test_retire_mask t;
        t = new(env);
        test = t;
      end
      "verify": begin
        tk_test_verify t;
        t = new(env);
        test = t;
      end
      "commit": begin
        tk_test_commit t;
        t = new(env);
        test = t;
      end
      "upset": begin
        tk_test_upset t;
        t = new(env);
        test = t;
      end
      "light_load": begin
        tk_test_light_load t;
        t = new(env);
        test = t;
      end
      "ov": begin
        tk_test_ov t;
        t = new(env);
        test = t;
      end
      "restart": begin
        tk_test_restart t;
        t = new(env);
        test = t;
      end
      "n_change": begin
        tk_test_n_change t;
        t = new(env);
        test = t;
      end
      "ready_timeout": begin
        tk_test_ready_timeout t;
        t = new(env);
        test = t;
      end
      "latch": begin
        tk_test_latch t;
        t = new(env);
        test = t;
      end
      "margin": begin
        tk_test_margin t;
        t = new(env);
        test = t;
      end
      "tracking": begin
        tk_test_tracking t;
        t = new(env);
        test = t;
      end
      "soft_stop": begin
        tk_test_soft_stop t;
        t = new(env);
        test = t;
      end
      "protect": begin
        tk_test_protect t;
        t = new(env);
        test = t;
      end
      "transient": begin
        tk_test_transient t;
        t = new(env);
        test = t;
      end
      "bank_switch": begin
        tk_test_bank_switch t;
        t = new(env);
        test = t;
      end
      "load_sweep": begin
        tk_test_load_sweep t;
        t = new(env);
        test = t;
      end
      "prebias_above": begin
        tk_test_prebias_above t;
        t = new(env);
        test = t;
      end
      "detect": test = tk_detect_make(env);
      "first_pulse": test = tk_first_pulse_make(env);
      "extra": test = tk_extra_make(env);
      "start_case": test = tk_start_case_make(env);
      "fault_case": test = tk_fault_case_make(env);
      "port_sweep": test = tk_port_sweep_make(env);
      "port_case": test = tk_port_case_make(env);
      default: begin
        $display("TEST FAILED");
        $fatal(1, "unknown test %s", test_name);
      end
    endcase

    env.start();
    repeat (10) @(negedge clk);
    rail_if.rst_n = 1'b1;
    env.wait_owner();
    $display("TEST %s on %0d channels", test_name, NUM_CH);
    test.run();
`ifdef TK_GATE
    $display("MODEL not run: the netlist has no observation points");
`else
    env.model.report(env.sb);
`endif
    env.sb.final_report(test_name);
    $finish;
  end

endmodule

// Testbench environment: models, monitors and the per-cycle step

class tk_env;

  virtual tk_rail_if rif;
  virtual tk_apb_if aif;
  virtual tk_obs_if oif;
  int unsigned num_ch;

  tk_scoreboard sb;
  tk_reg_model regs;
  tk_apb_agent apb;
  tk_plant plant;
  tk_adc_model adc;
  tk_stage_model stages;
  tk_pulse_monitor pulses;
  tk_vout_monitor vmon;
  tk_share_monitor share;
  tk_model_check_base model;

  longint unsigned cycle;
  longint unsigned watchdog_cycles = 400000;

  // Channels that must never be biased or driven again
  bit retired[MAX_CH];
  int unsigned retired_violations;

  // Gated-group enable counts
  bit gate_counting;
  longint unsigned gate_cycles;
  longint unsigned gate_high[4];

  bit prev_bias[MAX_CH];
  bit prev_drive_oe;
  bit prev_cut[MAX_CH];
  bit prev_rst_n;

  function new(virtual tk_rail_if rif, virtual tk_apb_if aif, int unsigned num_ch);
    this.rif = rif;
    this.aif = aif;
    this.num_ch = num_ch;
    sb = new();
    regs = new(num_ch);
    apb = new(aif, regs, sb);
    plant = new();
    adc = new();
    stages = new(num_ch, plant);
    pulses = new(num_ch);
    vmon = new();
    share = new();
  endfunction

  task start();
    drive_idle_pins();
    apb.driver.idle();
    fork
      apb.monitor.run();
      tick_loop();
      watchdog();
      trace();
    join_none
  endtask

  // Rail trace for reading a failing log, every +trace_us microseconds
  task trace();
    real every_us;
    if (!$value$plusargs("trace_us=%f", every_us)) return;
    forever begin
      wait_us(every_us);
      $display("TRACE %0d cycles ref %0d mV vout %.1f mV load %.2f A duty0 %0d pgood %0b bias %b en %b pulses0 %0d i0 %.2f A",
               cycle, rif.adc_ref_code, plant.vout_v * 1000.0, plant.load_a, rif.chan_duty[0], rif.pgood,
               rif.pad_bias_en, rif.pad_pwm_en, pulses.pulses[0], plant.phase_a[0]);
    end
  endtask

  task drive_idle_pins();
    rif.adc_valid = 1'b0;
    rif.adc_error = '0;
    rif.stage_ready = '0;
    rif.stage_isense_valid = '0;
    rif.stage_isense = '0;
    rif.stage_temp_valid = '0;
    rif.stage_temp = '0;
    rif.ctrl_id = 1'b0;
    rif.xs_rx = 1'b1;
    rif.rail_en = 1'b0;
    rif.trk_valid = 1'b0;
    rif.trk_code = '0;
    rif.upset_req = 1'b0;
  endtask

  // The cycle watchdog ends a hung test
  task watchdog();
    forever begin
      @(negedge rif.clk);
      if (cycle >= watchdog_cycles) begin
        $display("TEST FAILED");
        $fatal(1, "cycle watchdog: %0d cycles", cycle);
      end
    end
  endtask

  task tick_loop();
    forever begin
      @(negedge rif.clk);
      step();
    end
  endtask

  function void step();
    int drive[MAX_CH];
    bit bias[MAX_CH];
    bit valid;
    adc_err_t code;
    bit released;
    bit cut;
    pin_state_e pin;

    // Stage inputs behind the pads
    for (int k = 0; k < MAX_CH; k++) begin
      bias[k] = rif.pad_bias_en[k] === 1'b1;
      if (rif.pad_pwm_en[k] !== 1'b1 || stages.forced_off(k)) drive[k] = 0;
      else drive[k] = rif.pad_pwm[k] === 1'b1 ? 2 : 1;
    end

    // Power train, stages and ADC
    plant.step(drive, bias);
    stages.step(cycle, bias);
    for (int k = 0; k < MAX_CH; k++) begin
      rif.stage_ready[k] = stages.ready[k];
      rif.stage_isense_valid[k] = stages.isense_valid[k];
      rif.stage_isense[k] = stages.isense[k];
      rif.stage_temp_valid[k] = stages.temp_valid[k];
      rif.stage_temp[k] = stages.temp[k];
    end
    adc.step(cycle, int'(rif.adc_ref_code), plant.vout_v, valid, code);
    rif.adc_valid = valid;
    rif.adc_error = code;
    if (model != null) model.observe(longint'(cycle), rif.rst_n, valid, code);

    // Pins as the stages see them
    pulses.set_bounds(cycle, regs.active[REG_DPWM]);
    for (int k = 0; k < num_ch; k++) begin
      released = rif.rst_n !== 1'b1 || (prev_bias[k] && !bias[k]) || (prev_drive_oe && rif.drive_oe !== 1'b1);
      cut = prev_cut[k];
      if (rif.pad_pwm_en[k] !== 1'b1) pin = PIN_TRI;
      else pin = rif.pad_pwm[k] === 1'b1 ? PIN_HIGH : PIN_LOW;
      pulses.sample(cycle, k, pin, released, cut);
      if (retired[k] && (bias[k] || rif.pad_pwm_en[k] === 1'b1)) begin
        retired_violations++;
        if (retired_violations <= 4) begin
          $display("[%0t] retired channel %0d biased %0d or driven %0d", $time, k, bias[k],
                   rif.pad_pwm_en[k]);
        end
      end
    end
    for (int k = 0; k < MAX_CH; k++) prev_bias[k] = bias[k];
    // A cut cause takes the pins to tri-state in the next cycle
    for (int k = 0; k < MAX_CH; k++)
    prev_cut[k] = oif != null && (oif.neg_limit[k] === 1'b1 || oif.shutdown === 1'b1);
    prev_drive_oe = rif.drive_oe === 1'b1;
    prev_rst_n = rif.rst_n === 1'b1;

    vmon.sample(cycle, plant.vout_v);
    share.sample(plant);

    if (gate_counting) begin
      gate_cycles++;
      if (rif.vloop_gate_en === 1'b1) gate_high[0]++;
      if (rif.bal_gate_en === 1'b1) gate_high[1]++;
      if (rif.scrub_gate_en === 1'b1) gate_high[2]++;
      if (rif.telem_gate_en === 1'b1) gate_high[3]++;
    end
    cycle++;
  endfunction

  // Reset asserted asynchronously part-way into a cycle
  task reset(int unsigned cycles, int unsigned offset_ps = 3000);
    @(negedge rif.clk);
    #(offset_ps * 1ps);
    rif.rst_n = 1'b0;
    repeat (cycles) @(negedge rif.clk);
    regs.reset();
    rif.rst_n = 1'b1;
  endtask

  // With no twin the controller owns the drive once its listen time (heartbeat
  // timeout plus holdoff, 25 us at reset) and its claim are over
  task wait_owner(real timeout_us = 40.0);
    longint unsigned start;
    start = cycle;
    while (rif.drive_oe !== 1'b1 && cycle - start < longint'(timeout_us * CLK_PER_US)) begin
      @(negedge rif.clk);
    end
    sb.check(rif.drive_oe === 1'b1, "owner_after_listen",
             $sformatf("no drive ownership within %.1f us of reset", timeout_us));
  endtask

  task wait_cycles(longint unsigned n);
    repeat (n) @(negedge rif.clk);
  endtask

  task wait_us(real us);
    wait_cycles(longint'(us * real'(CLK_PER_US)));
  endtask

endclass

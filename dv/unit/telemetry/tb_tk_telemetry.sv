// Telemetry unit testbench, against a model written from the specification
`timescale 1ns / 1ps

module tb_tk_telemetry;
  import tk_pkg::*;

  parameter int unsigned NUM_CH = LARGE_NUM_CH;
  localparam int unsigned WATCHDOG_CYCLES = 300_000;

  logic clk = 1'b0;
  logic rst_n;

  always #6.25 clk = ~clk;

  cfg_telem_t cfg;
  host_cmd_t cmd;
  err_sample_t err_s2;
  seq_status_t seq_status;
  itot_t itotal;
  isense_t [NUM_CH-1:0] iavg;
  temp_t [NUM_CH-1:0] temp;
  logic rd;
  telem_addr_t rd_addr;
  reg_word_t rd_data;
  logic gate_en;

  tk_telemetry #(
      .NUM_CH(NUM_CH)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_telem_cfg(cfg),
      .cfg_all_cmd(cmd),
      .vloop_all_err_s2(err_s2),
      .seq_all_status(seq_status),
      .bal_all_itotal(itotal),
      .bal_all_iavg(iavg),
      .bal_all_temp(temp),
      .cfg_telem_rd(rd),
      .cfg_telem_addr(rd_addr),
      .telem_cfg_data(rd_data),
      .telem_gate_en(gate_en)
  );

  int errors;
  longint cycle;

  task automatic fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endtask

  // Model of the specification: averages with 16 fraction bits, the first
  // sample after a clear loads them
  bit seen;
  longint vout_avg;
  longint iout_avg;
  longint vout_min;
  longint vout_max;
  longint iout_min;
  longint iout_max;
  longint energy;
  longint charge;
  longint samples;
  longint phase_iavg[NUM_CH];
  longint phase_temp[NUM_CH];
  longint energy_hi_held;
  longint charge_hi_held;

  // Samples and clears of the last two cycles, stage 2 the older
  bit pending[2];
  longint pending_vout[2];
  longint pending_itotal[2];
  bit pending_clear[2];
  bit exp_gate;

  // Averaging shift and per-phase inputs of the previous cycle
  int shift_prev;
  longint iavg_prev[NUM_CH];
  longint temp_prev[NUM_CH];

  // Read answer expected in this cycle
  bit read_due;
  reg_word_t read_expect;
  int gate_cycles;
  int counted_cycles;
  int updates;

  function automatic longint average(longint avg, longint sample, bit loaded, int shift);
    longint target;
    target = sample * 65536;
    if (!loaded) return target;
    return avg - (avg >>> shift) + (target >>> shift);
  endfunction

  function automatic void model_clear();
    seen = 0;
    vout_avg = 0;
    iout_avg = 0;
    vout_min = 0;
    vout_max = 0;
    iout_min = 0;
    iout_max = 0;
    energy = 0;
    charge = 0;
    samples = 0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      phase_iavg[ch] = 0;
      phase_temp[ch] = 0;
    end
  endfunction

  function automatic reg_word_t word16(longint low, longint high);
    return {16'(high), 16'(low)};
  endfunction

  function automatic reg_word_t window(int index);
    reg_word_t value;
    value = '0;
    case (index)
      TELEM_VOUT_AVG: value = 32'(vout_avg >>> 16);
      TELEM_VOUT_RANGE: value = word16(vout_min, vout_max);
      TELEM_IOUT_AVG: value = 32'(iout_avg >>> 16);
      TELEM_IOUT_RANGE: value = word16(iout_min, iout_max);
      TELEM_ENERGY_LO: value = energy[31:0];
      TELEM_ENERGY_HI: value = 32'(energy_hi_held);
      TELEM_CHARGE_LO: value = charge[31:0];
      TELEM_CHARGE_HI: value = 32'(charge_hi_held);
      TELEM_SAMPLES: value = 32'(samples);
      default: begin
        if (index >= TELEM_PHASE_BASE && index < TELEM_PHASE_BASE + NUM_CH) begin
          value[15:0] = 16'(phase_iavg[index-TELEM_PHASE_BASE] >>> 16);
          value[23:16] = 8'(phase_temp[index-TELEM_PHASE_BASE] >>> 16);
        end
      end
    endcase
    return value;
  endfunction

  // Model step at each rising edge, with this cycle's inputs
  always @(posedge clk) begin
    if (!rst_n) begin
      model_clear();
      pending = '{0, 0};
      pending_clear = '{0, 0};
      exp_gate = 0;
      read_due = 0;
      energy_hi_held = 0;
      charge_hi_held = 0;
    end else begin
      cycle++;
      if (cycle > WATCHDOG_CYCLES) begin
        $display("TEST FAILED");
        $fatal(1, "watchdog: %0d cycles", cycle);
      end

      // Outputs of the previous edge
      if (gate_en !== exp_gate) fail($sformatf("gate enable %b, expected %b", gate_en, exp_gate));
      if (gate_en) gate_cycles++;
      counted_cycles++;
      if (read_due && rd_data !== read_expect) begin
        fail($sformatf("read of word %0d gave %h, expected %h", rd_addr, rd_data, read_expect));
      end

      // Reads see the values before this edge's update
      read_due = rd;
      if (rd) begin
        read_expect = window(int'(rd_addr));
        if (rd_addr == TELEM_ENERGY_LO) energy_hi_held = longint'(energy[63:32]);
        if (rd_addr == TELEM_CHARGE_LO) charge_hi_held = longint'(charge[63:32]);
      end

      // Update from the sample taken two cycles earlier, with the previous
      // cycle's phase values and shift
      if (pending_clear[1]) begin
        model_clear();
      end else if (pending[1]) begin
        updates++;
        vout_avg = average(vout_avg, pending_vout[1], seen, shift_prev);
        iout_avg = average(iout_avg, pending_itotal[1], seen, shift_prev);
        for (int ch = 0; ch < NUM_CH; ch++) begin
          phase_iavg[ch] = average(phase_iavg[ch], iavg_prev[ch], seen, shift_prev);
          phase_temp[ch] = average(phase_temp[ch], temp_prev[ch], seen, shift_prev);
        end
        if (!seen || pending_vout[1] < vout_min) vout_min = pending_vout[1];
        if (!seen || pending_vout[1] > vout_max) vout_max = pending_vout[1];
        if (!seen || pending_itotal[1] < iout_min) iout_min = pending_itotal[1];
        if (!seen || pending_itotal[1] > iout_max) iout_max = pending_itotal[1];
        energy += pending_vout[1] * pending_itotal[1];
        charge += pending_itotal[1];
        if (samples < 64'hffff_ffff) samples++;
        seen = 1;
      end

      // Sample of this cycle; a clear in the same cycle wins
      pending_clear[1] = pending_clear[0];
      pending[1] = pending[0];
      pending_vout[1] = pending_vout[0];
      pending_itotal[1] = pending_itotal[0];
      pending_clear[0] = cmd.clear_telem;
      pending[0] = err_s2.valid && cfg.enable && !cmd.clear_telem;
      pending_vout[0] = longint'(seq_status.ref_mv) - 2 * longint'(err_s2.err);
      pending_itotal[0] = longint'(itotal);
      exp_gate = pending[1] || pending_clear[1];
    end
    shift_prev = int'(cfg.avg_shift);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      iavg_prev[ch] = longint'(iavg[ch]);
      temp_prev[ch] = longint'(temp[ch]);
    end
  end

  // Stimulus
  task automatic idle_inputs();
    cmd = '0;
    err_s2 = '0;
    rd = 1'b0;
    rd_addr = '0;
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    idle_inputs();
    cfg = '{enable: 1'b1, avg_shift: 4'd4};
    seq_status = '0;
    seq_status.ref_mv = 10'd800;
    itotal = '0;
    iavg = '0;
    temp = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
  endtask

  // One ADC period: a sample in its first cycle, random reads and phase values after it
  task automatic adc_period(int err_value, int itotal_value, bit read_traffic = 1);
    err_s2 = '{valid: 1'b1, seed: 1'($urandom), err: adc_err_t'(err_value)};
    itotal = itot_t'(itotal_value);
    for (int cyc = 0; cyc < ADC_SAMPLE_CYCLES; cyc++) begin
      rd = read_traffic && ($urandom_range(3) == 0);
      rd_addr = telem_addr_t'($urandom);
      if ($urandom_range(7) == 0) begin
        for (int ch = 0; ch < NUM_CH; ch++) begin
          iavg[ch] = isense_t'($urandom_range(300) - 40);
          temp[ch] = temp_t'($urandom_range(30, 110));
        end
      end
      @(negedge clk);
      err_s2 = '0;
      itotal = itot_t'(itotal_value + $urandom_range(20) - 10);
    end
    rd = 1'b0;
  endtask

  // Read one word through the port, as the configuration unit does
  task automatic read_word(int index, output reg_word_t value);
    rd = 1'b1;
    rd_addr = telem_addr_t'(index);
    @(negedge clk);
    rd = 1'b0;
    value = rd_data;
  endtask

  // Scenarios
  task automatic test_average();
    reg_word_t value;
    for (int n = 0; n < 600; n++) begin
      if (n == 200) cfg.avg_shift = 4'd0;
      if (n == 260) cfg.avg_shift = 4'd9;
      adc_period($urandom_range(60) - 30 - (n > 400 ? 100 : 0), 200 + 5 * (n % 50));
    end

    // Settled average of a constant input equals the input
    cfg.avg_shift = 4'd2;
    for (int n = 0; n < 80; n++) adc_period(-10, 500, 0);
    read_word(TELEM_VOUT_AVG, value);
    if (value != 820) fail($sformatf("settled Vout %0d mV, expected 820", value));
    read_word(TELEM_SAMPLES, value);
    if (value != updates) fail("sample count");
  endtask

  task automatic test_extremes();
    reg_word_t value;
    reg_word_t low;
    reg_word_t high;
    int vout_mv[$];
    int current[$];
    for (int n = 0; n < 200; n++) begin
      int err_value;
      err_value = $urandom_range(400) - 200;
      vout_mv.push_back(800 - 2 * err_value);
      current.push_back(-100 + $urandom_range(1500));
      adc_period(err_value, current[$]);
    end
    read_word(TELEM_VOUT_RANGE, value);
    if ($signed(value[15:0]) != vout_mv.min()[0] || $signed(value[31:16]) != vout_mv.max()[0]) begin
      fail($sformatf("Vout range %0d..%0d", $signed(value[15:0]), $signed(value[31:16])));
    end

    // Energy and charge read low half first, which keeps the high half
    read_word(TELEM_ENERGY_LO, low);
    read_word(TELEM_ENERGY_HI, high);
    begin
      longint sum;
      sum = 0;
      foreach (vout_mv[i]) sum += longint'(vout_mv[i]) * longint'(current[i]);
      if ({high, low} != 64'(sum)) fail($sformatf("energy %0d, expected %0d", {high, low}, sum));
    end

    // Clear, and a sample in the clear's cycle is dropped
    cmd.clear_telem = 1'b1;
    adc_period(5, 100);
    cmd.clear_telem = 1'b0;
    read_word(TELEM_SAMPLES, value);
    if (value != 0) fail("sample in the clear cycle counted");
    adc_period(5, 100);
    read_word(TELEM_SAMPLES, value);
    if (value != 1) fail("first sample after the clear");
    read_word(TELEM_VOUT_RANGE, value);
    if (value != {16'd790, 16'd790}) fail("range after the clear");
  endtask

  // Negative and saturated inputs, and enable low stops every update
  task automatic test_limits();
    reg_word_t value;
    for (int n = 0; n < 50; n++) adc_period(255, -4096);
    for (int n = 0; n < 50; n++) adc_period(-256, 4095);
    seq_status.ref_mv = 10'd0;
    for (int n = 0; n < 20; n++) adc_period(255, -4096);
    cfg.enable = 1'b0;
    read_word(TELEM_SAMPLES, value);
    for (int n = 0; n < 40; n++) adc_period(3, 3);
    read_word(TELEM_SAMPLES, value);
    if (value != 120) fail($sformatf("%0d samples counted with enable low", value));
    cfg.enable = 1'b1;
    adc_period(3, 3);

    // After a clear the extremes start from the first sample, even a negative one
    cmd.clear_telem = 1'b1;
    @(negedge clk);
    cmd.clear_telem = 1'b0;
    for (int n = 0; n < 10; n++) adc_period(100, -50 - n);
    read_word(TELEM_VOUT_RANGE, value);
    if (value != {-16'sd200, -16'sd200}) fail($sformatf("negative Vout range %h", value));
    read_word(TELEM_IOUT_RANGE, value);
    if (value != {-16'sd50, -16'sd59}) fail($sformatf("negative Iout range %h", value));
  endtask

  // Gate enable duty with a sample every 16 cycles
  task automatic test_gate();
    gate_cycles = 0;
    counted_cycles = 0;
    for (int n = 0; n < 2000; n++) adc_period(0, 20, 1);
    $display("gate enable high in %0d of %0d cycles", gate_cycles, counted_cycles);
    if (gate_cycles * 100 > counted_cycles * 15) fail("gate enable above 15 % of cycles");
    if (gate_cycles != 2000) fail("gate enable not exactly once per sample");
  endtask

  // Reset alone in mid-traffic, and a read in the first cycle after it
  task automatic test_reset();
    reg_word_t value;
    for (int n = 0; n < 30; n++) adc_period(-3, 300);
    err_s2 = '{valid: 1'b1, seed: 1'b0, err: adc_err_t'(7)};
    @(posedge clk);
    #2;
    rst_n = 1'b0;
    #1;
    if (gate_en || rd_data != 0) fail("outputs in reset");
    @(negedge clk);
    idle_inputs();
    @(negedge clk);
    rst_n = 1'b1;
    read_word(TELEM_SAMPLES, value);
    if (value != 0) fail("samples after reset");
    for (int n = 0; n < 30; n++) adc_period(-3, 300);
  endtask

  initial begin
    string test_name;
    int unsigned seed;
    errors = 0;
    cycle = 0;
    updates = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "average";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    reset_dut();
    case (test_name)
      "average": test_average();
      "extremes": test_extremes();
      "limits": test_limits();
      "gate": test_gate();
      "reset": test_reset();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    repeat (4) @(negedge clk);
    $display("%0d updates, %0d errors", updates, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%s failed", test_name);
    end
    $finish;
  end

endmodule

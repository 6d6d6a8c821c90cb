// Reset of the synthesized top from unknown register state
`timescale 1ns / 1ps

module tk_gate_reset_tb;
  import tk_pkg::*;

  parameter int unsigned NUM_CH = LARGE_NUM_CH;
  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned CHECK_CYCLES = 64;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #6.25 clk = ~clk;

  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  ref_mv_t adc_ref_code;
  logic [NUM_CH-1:0] stage_pwm;
  logic [NUM_CH-1:0] stage_pwm_en;
  logic [NUM_CH-1:0] stage_bias_en;
  logic drive_oe;
  logic drive_claim;
  logic xs_tx;
  logic pgood;
  logic irq;

  // Every input is held at a known idle value; the drive line sees only
  // our own claim, as with no twin on it
  tk_dpc_top dut (
      .clk(clk),
      .rst_n(rst_n),
      .psel(1'b0),
      .penable(1'b0),
      .pwrite(1'b0),
      .paddr('0),
      .pwdata('0),
      .pstrb('0),
      .pprot('0),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .adc_valid(1'b0),
      .adc_error('0),
      .adc_ref_code(adc_ref_code),
      .stage_pwm(stage_pwm),
      .stage_pwm_en(stage_pwm_en),
      .stage_bias_en(stage_bias_en),
      .stage_ready('0),
      .stage_isense_valid('0),
      .stage_isense('0),
      .stage_temp_valid('0),
      .stage_temp('0),
      .drive_oe(drive_oe),
      .drive_claim(drive_claim),
      .drive_line(drive_claim),
      .ctrl_id(1'b0),
      .xs_tx(xs_tx),
      .xs_rx(1'b1),
      .rail_en(1'b0),
      .trk_valid(1'b0),
      .trk_code('0),
      .pgood(pgood),
      .irq(irq)
  );

  // Control outputs, each of which must be known once reset is released
  logic [3*NUM_CH+6:0] control;
  assign control = {
    stage_pwm,
    stage_pwm_en,
    stage_bias_en,
    drive_oe,
    drive_claim,
    xs_tx,
    pgood,
    irq,
    pready,
    pslverr
  };

  int unsigned unknown_cycles;

  initial begin
    unknown_cycles = 0;
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (CHECK_CYCLES) begin
      @(negedge clk);
      if ($isunknown(control)) begin
        unknown_cycles++;
        $error(
            "control outputs unknown after reset: pwm %b pwm_en %b bias_en %b oe %b claim %b tx %b pgood %b irq %b pready %b pslverr %b",
            stage_pwm, stage_pwm_en, stage_bias_en, drive_oe, drive_claim, xs_tx, pgood, irq,
            pready, pslverr);
      end
    end
    $display("gate reset: %0d of %0d cycles after reset with an unknown control output",
             unknown_cycles, CHECK_CYCLES);
    if ($isunknown(prdata) || $isunknown(adc_ref_code)) begin
      $display("gate reset: data outputs unknown: prdata %h adc_ref_code %h", prdata, adc_ref_code);
    end
    $finish;
  end

endmodule

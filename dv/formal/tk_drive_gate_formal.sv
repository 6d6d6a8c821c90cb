// Proof harness of the phase manager and the drive gates of its channels
//
// Every input of the phase manager is free in every cycle (faults, ready,
// host commands, configuration and the mirror image), and so are the drive
// permission of the ownership machine and the guard level of each channel.
// Ready and the drive permission enter as next values into flops that stand
// for their source registers, as the pin flops read them. PIN_DELAY is the
// number of cycles from the gate's inputs to the pin.
module tk_drive_gate_formal
  import tk_pkg::*;
#(
    parameter int unsigned NUM_CH = SMALL_NUM_CH,
    parameter int unsigned PIN_DELAY = 0,
    // Check only that a phase fault quiets the pins a cycle later
    parameter bit FAULT = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input cfg_phase_t cfg,
    input host_cmd_t cmd,
    input seq_ctrl_t seq_ctrl,
    input seq_status_t seq_status,
    input logic [NUM_CH-1:0] ready_next,
    input logic tick_us,
    input itot_t itotal,
    input logic [NUM_CH-1:0] bal_fault,
    input logic [NUM_CH-1:0] prot_fault,
    input logic period_tick,
    input err_sample_t err_s2,
    input duty_preload_t duty_s6,
    input trans_ctrl_t trans_ctrl,
    input xs_ctrl_t xs_ctrl,
    input xs_mirror_t xs_mirror,
    input logic own_drive_next,
    input logic [NUM_CH-1:0][1:0] guard_level_next
);

  // Source flops of ready and the drive permission
  logic [NUM_CH-1:0] ready;
  logic own_drive;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready <= '0;
      own_drive <= 1'b0;
    end else begin
      ready <= ready_next;
      own_drive <= own_drive_next;
    end
  end

  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      a_start_reset : assume (!rst_n);
    end
  end

  role_e [NUM_CH-1:0] role;
  role_e [NUM_CH-1:0] role_next;
  logic  [NUM_CH-1:0] bias_en;
  logic  [NUM_CH-1:0] bias_next;
  logic  [NUM_CH-1:0] stage_pwm;
  logic  [NUM_CH-1:0] stage_pwm_en;

  tk_phase_mgr #(
      .NUM_CH(NUM_CH)
  ) u_pm (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_pm_cfg(cfg),
      .cfg_all_cmd(cmd),
      .seq_all_ctrl(seq_ctrl),
      .seq_all_status(seq_status),
      .sync_all_ready(ready),
      .tb_all_tick_us(tick_us),
      .bal_all_itotal(itotal),
      .bal_pm_phase_fault(bal_fault),
      .prot_pm_phase_fault(prot_fault),
      .dpwm_all_period_tick(period_tick),
      .vloop_all_err_s2(err_s2),
      .vloop_dpwm_duty_s6(duty_s6),
      .trans_all_ctrl(trans_ctrl),
      .xs_all_ctrl(xs_ctrl),
      .xs_all_mirror(xs_mirror),
      .pm_all_role(role),
      .pm_all_bias_en(bias_en),
      .pm_dpwm_role_next(role_next),
      .pm_dpwm_bias_next(bias_next),
      .pm_dpwm_n_active(),
      .pm_dpwm_ctrl(),
      .pm_vloop_hold(),
      .pm_vloop_preload(),
      .pm_prot_event(),
      .pm_prot_last_phase(),
      .pm_seq_phases_ready(),
      .pm_cfg_status(),
      .pm_xs_state(),
      .pm_scrub_tmr_err()
  );

  function automatic logic role_switches(input role_e value);
    return (value == ROLE_JOINING) || (value == ROLE_ACTIVE) || (value == ROLE_SHED);
  endfunction

  function automatic logic role_powered(input role_e value);
    return (value == ROLE_WAKING) || role_switches(value);
  endfunction

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_chan
    logic gate_open;
    logic pin_high;
    logic bias_q;
    logic allowed;
    logic [PIN_DELAY:0] allowed_line;
    logic fault_q;

    tk_dpwm_gate u_gate (
        .clk(clk),
        .rst_n(rst_n),
        .pm_dpwm_role(role[ch]),
        .pm_dpwm_role_next(role_next[ch]),
        .pm_dpwm_bias_en(bias_en[ch]),
        .pm_dpwm_bias_next(bias_next[ch]),
        .sync_dpwm_ready(ready[ch]),
        .sync_dpwm_ready_next(ready_next[ch]),
        .own_dpwm_drive(own_drive),
        .own_dpwm_drive_next(own_drive_next),
        .guard_gate_level_next(guard_level_next[ch]),
        .gate_chan_open(gate_open),
        .stage_pwm(stage_pwm[ch]),
        .stage_pwm_en(stage_pwm_en[ch]),
        .gate_tmr_err()
    );

    assign pin_high = stage_pwm[ch] || stage_pwm_en[ch];

    // What the gate's inputs allow, delayed to the pin
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bias_q  <= 1'b0;
        fault_q <= 1'b0;
      end else begin
        bias_q  <= bias_en[ch];
        fault_q <= u_pm.fault[ch];
      end
    end

    assign allowed = role_switches(role[ch]) && bias_en[ch] && bias_q && ready[ch] && own_drive;
    assign allowed_line[0] = allowed;

    for (genvar stage = 1; stage <= PIN_DELAY; stage++) begin : g_delay
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          allowed_line[stage] <= 1'b0;
        end else begin
          allowed_line[stage] <= allowed_line[stage-1];
        end
      end
    end

    always_comb begin
      if (rst_n && !FAULT) begin
        a_pin_allowed : assert (!pin_high || allowed_line[PIN_DELAY]);
        a_role_voted : assert (role[ch] == u_pm.role_q[ch]);
        a_bias_role : assert (bias_en[ch] == role_powered(role[ch]));
      end
      if (rst_n && FAULT) begin
        a_fault_quiet : assert (!fault_q || !pin_high);
      end
      c_pin_high : cover (rst_n && pin_high);
      c_fault : cover (rst_n && fault_q);
    end
  end

endmodule

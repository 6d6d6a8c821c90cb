// Output guard, the last stage of a channel
//
// The guard holds every high-side interval for at least min_on counts, every
// gap between two high intervals for at least min_off counts, and a tri-state
// interval of at least the dead time on both sides of a high interval, whatever
// the request does. Only the cut input ends a high interval early. The state
// and run counters are voted, so an upset cannot shorten a pulse or a gap.
module tk_dpwm_guard (
    input logic clk,
    input logic rst_n,
    input logic [1:0] chan_guard_request,
    input logic chan_guard_cut,
    input logic [3:0] master_all_dead,
    input logic [5:0] master_all_min_on,
    input logic [5:0] master_all_min_off,
    output logic [1:0] guard_gate_level,
    output logic [1:0] guard_gate_level_next,
    output logic guard_tmr_err
);

  // Levels as {enable, pwm}
  localparam logic [1:0] LEVEL_TRI = 2'b00;
  localparam logic [1:0] LEVEL_LOW = 2'b10;
  localparam logic [1:0] LEVEL_HIGH = 2'b11;

  typedef struct packed {
    logic [1:0] level;
    logic [5:0] run;
    logic [3:0] tri_run;
  } guard_state_t;

  localparam int unsigned STATE_W = $bits(guard_state_t);

  guard_state_t state_q;
  guard_state_t state_d;
  logic [STATE_W-1:0] state_bits_q;

  assign state_q = guard_state_t'(state_bits_q);

  logic is_high;
  logic is_tri;
  logic want_high;
  logic on_done;
  logic gap_done;
  logic dead_done;
  logic [1:0] level_d;

  assign is_high = (state_q.level == LEVEL_HIGH);
  assign is_tri = !state_q.level[1];
  assign want_high = (chan_guard_request == LEVEL_HIGH);
  assign on_done = (state_q.run >= master_all_min_on);
  assign gap_done = (state_q.run >= master_all_min_off);
  assign dead_done = (state_q.tri_run >= master_all_dead);

  // Next level
  always_comb begin
    level_d = LEVEL_TRI;
    if (chan_guard_cut) begin
      level_d = LEVEL_TRI;
    end else if (is_high) begin
      if (want_high || !on_done) begin
        level_d = LEVEL_HIGH;
      end else if (master_all_dead != '0) begin
        level_d = LEVEL_TRI;
      end else begin
        level_d = chan_guard_request;
      end
    end else if (is_tri) begin
      if (want_high) begin
        level_d = (gap_done && dead_done) ? LEVEL_HIGH : LEVEL_TRI;
      end else if (chan_guard_request == LEVEL_LOW) begin
        level_d = dead_done ? LEVEL_LOW : LEVEL_TRI;
      end
    end else begin
      if (want_high) begin
        level_d = (gap_done && master_all_dead == '0) ? LEVEL_HIGH : LEVEL_TRI;
      end else begin
        level_d = (chan_guard_request == LEVEL_LOW) ? LEVEL_LOW : LEVEL_TRI;
      end
    end
  end

  // Run counters
  always_comb begin
    state_d.level = level_d;

    if ((level_d == LEVEL_HIGH) != is_high) begin
      state_d.run = 6'd1;
    end else begin
      state_d.run = (&state_q.run) ? state_q.run : state_q.run + 6'd1;
    end

    if (level_d[1]) begin
      state_d.tri_run = '0;
    end else if (!is_tri) begin
      state_d.tri_run = 4'd1;
    end else begin
      state_d.tri_run = (&state_q.tri_run) ? state_q.tri_run : state_q.tri_run + 4'd1;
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
      .err(guard_tmr_err)
  );

  assign guard_gate_level = {state_q.level[1], state_q.level[1] & state_q.level[0]};
  assign guard_gate_level_next = {state_d.level[1], state_d.level[1] & state_d.level[0]};

endmodule

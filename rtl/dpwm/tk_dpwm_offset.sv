// Interleave offset table and its recompute sequencer
//
// Each channel's turn-on offset is k * PERIOD / N, where k is its position
// among the switching channels in channel order, kept with four fractional
// bits. The sequencer forms PERIOD / N once from a reciprocal table and then
// walks the channels, adding one step per switching channel, so the table is
// rewritten within 16 cycles of any change. It also rewrites the table on a
// fixed refresh interval, because N can stay constant for days and an upset in
// the unvoted table would otherwise stay.
module tk_dpwm_offset
  import tk_pkg::*;
#(
    parameter int unsigned NUM_CH = LARGE_NUM_CH
) (
    input logic clk,
    input logic rst_n,
    input count_t master_offset_period,
    input logic [3:0] pm_dpwm_n_active,
    input logic [NUM_CH-1:0] dpwm_offset_counted,
    output logic [NUM_CH-1:0][CNT_W+DUTY_FRAC_W-1:0] offset_chan_q4,
    output logic offset_tmr_err
);

  localparam int unsigned RECIP_W = 17;
  localparam int unsigned STEP_W = CNT_W + RECIP_W;
  localparam int unsigned ACC_SHIFT = 16 - DUTY_FRAC_W;
  localparam int unsigned OFFSET_W = CNT_W + DUTY_FRAC_W;
  localparam int unsigned TIMER_W = 12;
  localparam logic [STEP_W-1:0] ROUND_HALF = STEP_W'(1 << (ACC_SHIFT - 1));
  localparam int unsigned INDEX_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;

  // Rewrites start at least every 2,016 cycles. A channel takes a repaired
  // entry at its second period start, which can be 1,024 cycles later, so
  // this leaves the pins right again within one 4,096-cycle scrub pass.
  localparam logic [TIMER_W-1:0] REFRESH_LAST = 12'd2015;

  typedef enum logic [1:0] {
    SEQ_IDLE = 2'd0,
    SEQ_STEP = 2'd1,
    SEQ_WALK = 2'd2
  } seq_phase_e;

  typedef struct packed {
    seq_phase_e phase;
    logic [INDEX_W-1:0] index;
    logic [3:0] position;
    logic [TIMER_W-1:0] timer;
    logic [3:0] n_snap;
    count_t period_snap;
    logic [NUM_CH-1:0] counted_snap;
  } seq_state_t;

  localparam int unsigned SEQ_W = $bits(seq_state_t);

  // 1/N with 16 fractional bits, rounded
  function automatic logic [RECIP_W-1:0] reciprocal(input logic [3:0] n);
    case (n)
      4'd2: return 17'd32768;
      4'd3: return 17'd21845;
      4'd4: return 17'd16384;
      4'd5: return 17'd13107;
      4'd6: return 17'd10923;
      4'd7: return 17'd9362;
      4'd8: return 17'd8192;
      default: return 17'd65536;
    endcase
  endfunction

  // Active count, limited to the build
  logic [3:0] n_in;

  always_comb begin
    if (pm_dpwm_n_active == 4'd0) begin
      n_in = 4'd1;
    end else if (pm_dpwm_n_active > 4'(NUM_CH)) begin
      n_in = 4'(NUM_CH);
    end else begin
      n_in = pm_dpwm_n_active;
    end
  end

  // Voted sequencer
  seq_state_t state_q;
  seq_state_t state_d;
  logic [SEQ_W-1:0] state_bits_q;
  logic changed;
  logic refresh;
  logic walk_add;
  logic walk_last;

  assign state_q = seq_state_t'(state_bits_q);
  assign changed = (n_in != state_q.n_snap) || (master_offset_period != state_q.period_snap) ||
      (dpwm_offset_counted != state_q.counted_snap);
  assign refresh = (state_q.timer >= REFRESH_LAST);
  assign walk_add = state_q.counted_snap[state_q.index] &&
      ({1'b0, state_q.position} + 5'd1 < {1'b0, state_q.n_snap});
  assign walk_last = (32'(state_q.index) == NUM_CH - 1);

  always_comb begin
    state_d = state_q;
    if (state_q.timer < REFRESH_LAST) begin
      state_d.timer = state_q.timer + 1'b1;
    end

    if (changed || refresh) begin
      state_d.phase = SEQ_STEP;
      state_d.timer = '0;
      state_d.n_snap = n_in;
      state_d.period_snap = master_offset_period;
      state_d.counted_snap = dpwm_offset_counted;
    end else begin
      case (state_q.phase)
        SEQ_STEP: begin
          state_d.phase = SEQ_WALK;
          state_d.index = '0;
          state_d.position = '0;
        end
        SEQ_WALK: begin
          if (walk_add) begin
            state_d.position = state_q.position + 4'd1;
          end
          if (walk_last) begin
            state_d.phase = SEQ_IDLE;
          end else begin
            state_d.index = state_q.index + 1'b1;
          end
        end
        SEQ_IDLE: begin
          state_d.phase = SEQ_IDLE;
        end
        default: begin
          state_d.phase = SEQ_IDLE;
        end
      endcase
    end
  end

  tk_tmr_reg #(
      .W(SEQ_W),
      .RESET('0)
  ) u_seq_tmr (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(state_d),
      .q(state_bits_q),
      .err(offset_tmr_err)
  );

  // Step and running sum
  logic [  STEP_W-1:0] step_q;
  logic [  STEP_W-1:0] sum_q;
  logic [OFFSET_W-1:0] sum_rounded;

  // Rounded to the offset's four fractional bits
  assign sum_rounded = OFFSET_W'((sum_q + ROUND_HALF) >> ACC_SHIFT);

  // The reciprocal is looked up as the snapshot is taken, to keep the table
  // out of the multiply's path.
  logic [RECIP_W-1:0] recip_q;
  count_t period_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recip_q  <= '0;
      period_q <= '0;
    end else if (changed || refresh) begin
      recip_q  <= reciprocal(n_in);
      period_q <= master_offset_period;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= '0;
      sum_q  <= '0;
    end else if (state_q.phase == SEQ_STEP) begin
      step_q <= STEP_W'(period_q) * STEP_W'(recip_q);
      sum_q  <= '0;
    end else if (state_q.phase == SEQ_WALK && walk_add) begin
      sum_q <= sum_q + step_q;
    end
  end

  // Offset table
  logic [NUM_CH-1:0][OFFSET_W-1:0] table_q;

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_table
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        table_q[ch] <= '0;
      end else if (state_q.phase == SEQ_WALK && 32'(state_q.index) == ch) begin
        table_q[ch] <= sum_rounded;
      end
    end
  end

  assign offset_chan_q4 = table_q;

endmodule

// Behavioural stand-in for the state mirror, used by this testbench only
//
// It follows the shared mirror interface closely enough for the ownership and
// schedule tests: a snapshot at a loop-idle cycle before part 0, five parts
// per set, adoption of a complete in-order set, set_valid cleared after four
// set times without an adoption, and the kept fields compared while keep is
// high. It has no parity and packs the image from the live inputs directly.
module tk_redund_mirror
  import tk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic vloop_cfg_idle,
    input vloop_xs_state_t vloop_xs_state,
    input seq_xs_state_t seq_xs_state,
    input pm_xs_state_t pm_xs_state,
    input trim_t [MAX_CH-1:0] bal_xs_trim,
    input logic [3:0] prot_xs_retry,
    input logic [CNT_W-1:0] dpwm_xs_count,
    input logic [15:0] scrub_xs_crc,
    input logic own_mirror_send,
    input logic own_mirror_keep,
    input logic sched_mirror_take,
    output xs_part_t mirror_sched_part,
    output logic [3:0] mirror_own_set_id,
    output logic mirror_own_set_done,
    output logic mirror_own_same,
    input logic rx_frame_valid,
    input logic [3:0] rx_frame_type,
    input logic [3:0] rx_frame_role,
    input logic [7:0][7:0] rx_frame_payload,
    output xs_mirror_t xs_all_mirror,
    output logic mirror_adopt,
    output logic mirror_parity_err,
    output logic mirror_tmr_err
);

  localparam int unsigned STALE_CYCLES = 21120;

  typedef struct packed {
    role_e [MAX_CH-1:0] role;
    seq_state_e state;
    logic [MAX_CH-1:0] phase_fault;
  } kept_t;

  logic [34:0][7:0] snap_q;
  kept_t snap_kept_q;
  kept_t sent_kept_q;
  kept_t keep_q;
  logic have_snap_q;
  logic [2:0] part_q;
  logic [3:0] set_q;
  logic [3:0] sent_set_q;
  logic done_q;
  logic keep_prev_q;
  kept_t live;

  assign live = '{role: pm_xs_state.role, state: seq_xs_state.state,
                  phase_fault: pm_xs_state.phase_fault};

  // Owner side
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_q <= '0;
      snap_kept_q <= '0;
      sent_kept_q <= '0;
      keep_q <= '0;
      have_snap_q <= 1'b0;
      part_q <= '0;
      set_q <= '0;
      sent_set_q <= '0;
      done_q <= 1'b0;
      keep_prev_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      keep_prev_q <= own_mirror_keep;
      if (own_mirror_keep && !keep_prev_q) begin
        keep_q <= sent_kept_q;
      end
      if (!own_mirror_send) begin
        have_snap_q <= 1'b0;
        part_q <= '0;
      end else if (!have_snap_q && part_q == '0 && vloop_cfg_idle) begin
        have_snap_q <= 1'b1;
        snap_kept_q <= live;
        for (int b = 0; b < 35; b++) begin
          snap_q[b] <= 8'(b) ^ vloop_xs_state.x0[7:0] ^ 8'(seq_xs_state.ref_mv) ^
              8'(dpwm_xs_count) ^ 8'(prot_xs_retry) ^ bal_xs_trim[0][7:0];
        end
        snap_q[9] <= {5'd0, seq_xs_state.state};
        snap_q[31] <= scrub_xs_crc[7:0];
        snap_q[32] <= scrub_xs_crc[15:8];
      end else if (sched_mirror_take && have_snap_q) begin
        if (part_q == 3'd4) begin
          part_q <= '0;
          have_snap_q <= 1'b0;
          done_q <= 1'b1;
          sent_set_q <= set_q;
          sent_kept_q <= snap_kept_q;
          set_q <= set_q + 1'b1;
        end else begin
          part_q <= part_q + 1'b1;
        end
      end
    end
  end

  always_comb begin
    mirror_sched_part = '0;
    mirror_sched_part.valid = own_mirror_send && have_snap_q;
    mirror_sched_part.payload[0] = {set_q, 1'b0, part_q};
    for (int b = 1; b < 8; b++) begin
      mirror_sched_part.payload[b] = snap_q[7*part_q+b-1];
    end
  end

  assign mirror_own_set_id = sent_set_q;
  assign mirror_own_set_done = done_q;
  assign mirror_own_same = (live == keep_q);

  // Standby side
  logic [34:0][7:0] stage_q;
  logic [2:0] rx_part_q;
  logic [3:0] rx_set_q;
  logic adopt_q;
  logic [15:0] stale_q;
  logic from_owner;

  assign from_owner = rx_frame_valid && rx_frame_type == 4'd2 &&
      (rx_frame_role == 4'd4 || rx_frame_role == 4'd5) && !own_mirror_send;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= '0;
      rx_part_q <= '0;
      rx_set_q <= '0;
      adopt_q <= 1'b0;
      stale_q <= '0;
      xs_all_mirror <= '0;
    end else begin
      adopt_q <= 1'b0;
      if (stale_q != '1) stale_q <= stale_q + 1'b1;
      if (stale_q >= 16'(STALE_CYCLES)) xs_all_mirror.set_valid <= 1'b0;
      if (from_owner) begin
        if (rx_frame_payload[0][2:0] == '0 ||
            (rx_frame_payload[0][2:0] == rx_part_q && rx_frame_payload[0][7:4] == rx_set_q)) begin
          for (int b = 1; b < 8; b++) begin
            stage_q[7*rx_frame_payload[0][2:0]+b-1] <= rx_frame_payload[b];
          end
          rx_set_q <= rx_frame_payload[0][7:4];
          if (rx_frame_payload[0][2:0] == 3'd4) begin
            rx_part_q <= '0;
            adopt_q <= 1'b1;
            stale_q <= '0;
            xs_all_mirror.set_valid <= 1'b1;
            xs_all_mirror.set_id <= rx_frame_payload[0][7:4];
            xs_all_mirror.seq.state <= seq_state_e'(stage_q[9][2:0]);
            xs_all_mirror.cfg_crc <= {rx_frame_payload[5], rx_frame_payload[4]};
          end else begin
            rx_part_q <= rx_frame_payload[0][2:0] + 1'b1;
          end
        end else begin
          rx_part_q <= '0;
        end
      end
    end
  end

  assign mirror_adopt = adopt_q;
  assign mirror_parity_err = 1'b0;
  assign mirror_tmr_err = 1'b0;

endmodule

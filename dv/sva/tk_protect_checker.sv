// Bound checker for protection
module tk_protect_checker
  import tk_pkg::*;
#(
    parameter int unsigned NUM_SRC = 1,
    parameter int unsigned SLOT_TAG_W = 1
) (
    input logic clk,
    input logic rst_n,
    input cfg_protect_t cfg_prot_cfg,
    input seq_ctrl_t seq_all_ctrl,
    input prot_ctrl_t prot_all_ctrl,
    input prot_status_t prot_cfg_status,
    input logic irq,
    input logic [NUM_SRC-1:0] raise,
    input logic [NUM_SRC-1:0] pending_q,
    input logic [NUM_SRC-1:0] grant,
    input logic [NUM_SRC-1:0] slot_full,
    input logic log_wr_valid_q,
    input log_entry_t log_wr_entry_q,
    input timestamp_t tb_all_timestamp,
    input logic log_drain_hold,
    input logic [NUM_SRC-1:0][SLOT_TAG_W-1:0] slot_tag,
    input fault_event_t [NUM_SRC-1:0] held
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Fault response
  a_shutdown_in_hiccup :
  assert property (seq_all_ctrl.state inside {SEQ_HICCUP, SEQ_LATCHED} |-> prot_all_ctrl.shutdown);

  a_pulse_with_shutdown :
  assert property (prot_all_ctrl.hiccup || prot_all_ctrl.latch |-> prot_all_ctrl.shutdown);

  a_hiccup_or_latch :
  assert property (!(prot_all_ctrl.hiccup && prot_all_ctrl.latch));

  a_hiccup_pulse :
  assert property (prot_all_ctrl.hiccup |=> !prot_all_ctrl.hiccup);

  a_latch_pulse :
  assert property (prot_all_ctrl.latch |=> !prot_all_ctrl.latch && prot_cfg_status.latched);

  a_ov_hold_not_shutdown :
  assert property (!(prot_all_ctrl.ov_hold && prot_all_ctrl.shutdown));

  // Event path: one grant, to the lowest pending source
  a_grant_lowest :
  assert property (grant == (log_drain_hold ? '0 : (pending_q & ~(pending_q - NUM_SRC'(1)))));

  // A host read held off by a log write finds the next cycle free
  a_read_hold :
  assert property (log_drain_hold |=> !log_wr_valid_q);

  // No pending event lost: a slot clears only through its grant
  a_pending_kept :
  assert property (1'b1 |=> ((($past(pending_q) & ~$past(grant)) & ~pending_q) == '0));

  // A waiting event keeps its code, channel and value until the drain takes it
  for (genvar src = 0; src < NUM_SRC; src++) begin : g_slot
    a_slot_contents :
    assert property (pending_q[src] && !grant[src] |=> slot_tag[src] == $past(slot_tag[src]) &&
        held[src].value == $past(held[src].value));
  end

  a_raise_queued :
  assert property (1'b1 |=> ((($past(raise) & ~$past(slot_full)) & ~pending_q) == '0));

  // An event that finds its slot full is counted, and the status shows it a cycle later
  for (genvar src = 0; src < NUM_SRC; src++) begin : g_lost
    a_lost_counted :
    assert property (raise[src] && slot_full[src] |-> ##2 prot_cfg_status.lost[src] != '0);
  end

  a_grant_logged :
  assert property (|grant |=> log_wr_valid_q);

  a_log_from_grant :
  assert property (log_wr_valid_q |-> $past(|grant));

  // A drained slot empties unless a new event refills it, so no event is
  // logged twice
  a_grant_clears :
  assert property (1'b1 |=> (($past(grant) & ~$past(raise) & pending_q) == '0));

  // Log order: every entry carries the time of its drain cycle, never older
  // than the entry before it
  timestamp_t last_time_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_time_q <= '0;
    end else if (log_wr_valid_q) begin
      last_time_q <= log_wr_entry_q.timestamp;
    end
  end

  a_log_time :
  assert property (log_wr_valid_q |-> log_wr_entry_q.timestamp == $past(tb_all_timestamp));

  a_log_order :
  assert property (log_wr_valid_q |-> log_wr_entry_q.timestamp >= last_time_q);

  // Interrupt
  a_irq_mask :
  assert property (irq == |(prot_cfg_status.fault_sticky & $past(
      cfg_prot_cfg.irq_mask[FAULT_CODES-1:0]
  )));

endmodule

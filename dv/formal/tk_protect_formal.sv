// Proof harness of the fault event path of protection, small build
//
// We follow one event of one outside source, picked freely. It is the only
// event with its code, which protection never raises itself. Every input is free, the timestamp counts
// cycles, and the log RAM is cut out by the script, so its read data is free.
module tk_protect_formal
  import tk_pkg::*;
#(
    parameter int unsigned NUM_CH = SMALL_NUM_CH,
    parameter int unsigned LOG_DEPTH = SMALL_LOG_DEPTH,
    parameter fault_code_e TRACK_CODE = FLT_OWNER
) (
    input logic clk,
    input logic rst_n,

    input cfg_protect_t cfg,
    input host_cmd_t cmd,
    input logic tick_us,
    input err_sample_t err_sample,
    input seq_ctrl_t seq_ctrl,
    input seq_status_t seq_status,
    input itot_t itotal,
    input temp_t [NUM_CH-1:0] temp,
    input fault_event_t [NUM_CH-1:0] bal_event,
    input fault_event_t pm_event,
    input logic pm_last_phase,
    input role_e [NUM_CH-1:0] role,
    input fault_event_t cfg_event,
    input fault_event_t scrub_event,
    input fault_event_t xs_event,
    input logic [NUM_CH-1:0] switching,
    input xs_ctrl_t xs_ctrl,
    input xs_mirror_t xs_mirror,
    input logic rd_start,
    input logic [LOG_SLOT_W-1:0] rd_slot,
    input logic rd_word,
    input logic scrub_req,
    input logic [LOG_SLOT_W-1:0] scrub_addr,

    // The followed event: its outside source (0 to NUM_CH - 1 balance, then
    // phase manager, configuration, scrub and cross-strap), contents and cycle
    input logic [3:0] track_pick,
    input fault_event_t track_event,
    input logic track_now
);

  localparam int unsigned OUTSIDE = NUM_CH + 4;
  localparam int unsigned TRACK_W = 5;
  localparam int unsigned NUM_SRC = 2 * NUM_CH + 11;

  logic started_q = 1'b0;
  cfg_protect_t cfg_q = '0;
  logic [3:0] track_pick_q = '0;
  fault_event_t track_event_q = '0;
  timestamp_t cycle_q;
  fault_event_t [OUTSIDE-1:0] outside;
  logic [OUTSIDE-1:0][4:0] lost_index;
  log_rd_req_t rd_req_q;
  log_rd_rsp_t rd_rsp;
  prot_status_t status;
  logic log_write;
  log_entry_t log_entry;
  logic log_hold;
  logic write_match;
  logic raise_match;
  lost_count_t lost_now;

  // Follow-up of the followed event
  logic raised_q;
  logic [1:0] age_q;
  lost_count_t lost_before_q;
  logic lost_q;
  logic written_q;
  logic write_seen_q;
  timestamp_t write_time_q;
  logic hold_q;
  logic held_q;

  // Every trace starts in reset, the pick and contents fixed from there
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    cfg_q <= cfg;
    track_pick_q <= track_pick;
    track_event_q <= track_event;
  end

  always_comb begin
    if (!started_q) begin
      a_start_reset : assume (!rst_n);
    end else begin
      a_cfg_held : assume (cfg == cfg_q);
      a_pick_held : assume (track_pick == track_pick_q);
      a_event_held : assume (track_event == track_event_q);
    end
    a_pick_outside : assume (track_pick < 4'(OUTSIDE));

    a_event_valid : assume (track_event.valid && track_event.code == TRACK_CODE);

    // A lost count that is cleared cannot show a loss
    a_no_clear : assume (!cmd.clear_counters);
  end

  assign outside = {xs_event, scrub_event, cfg_event, pm_event, bal_event};

  for (genvar src = 0; src < OUTSIDE; src++) begin : g_outside
    logic same;

    assign same = outside[src].valid && outside[src].code == TRACK_CODE;

    // The followed event is raised once, by its source, when track_now says
    always_comb begin
      if (same) begin
        a_raised_once : assume (track_now && !raised_q && 4'(src) == track_pick);
      end
      if (track_now && 4'(src) == track_pick) begin
        a_raised_now : assume (outside[src] == track_event && !raised_q);
      end
    end

    // Source order of the lost counts
    if (src < NUM_CH) begin : g_bal
      assign lost_index[src] = 5'(NUM_CH + 6 + src);
    end else if (src < NUM_CH + 3) begin : g_pm_cfg_scrub
      assign lost_index[src] = 5'(2 * NUM_CH + 6 + (src - NUM_CH) + (src == NUM_CH + 2));
    end else begin : g_xs
      assign lost_index[src] = 5'(2 * NUM_CH + 10);
    end
  end

  // A host read holds its request until the answer, as the APB front end does
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_req_q <= '0;
    end else if (rd_req_q.valid && rd_rsp.ready) begin
      rd_req_q <= '0;
    end else if (!rd_req_q.valid && rd_start) begin
      rd_req_q <= '{valid: 1'b1, slot: rd_slot, word: rd_word};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q <= '0;
    end else begin
      cycle_q <= cycle_q + 1'b1;
    end
  end

  tk_protect #(
      .NUM_CH(NUM_CH),
      .LOG_DEPTH(LOG_DEPTH)
  ) u_protect (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_prot_cfg(cfg),
      .cfg_all_cmd(cmd),
      .tb_all_tick_us(tick_us),
      .tb_all_timestamp(cycle_q),
      .vloop_all_err_s2(err_sample),
      .seq_all_ctrl(seq_ctrl),
      .seq_all_status(seq_status),
      .bal_all_itotal(itotal),
      .bal_all_temp(temp),
      .bal_prot_event(bal_event),
      .pm_prot_event(pm_event),
      .pm_prot_last_phase(pm_last_phase),
      .pm_all_role(role),
      .cfg_prot_event(cfg_event),
      .scrub_prot_event(scrub_event),
      .xs_prot_event(xs_event),
      .dpwm_all_switching(switching),
      .xs_all_ctrl(xs_ctrl),
      .xs_all_mirror(xs_mirror),
      .cfg_prot_log_rd(rd_req_q),
      .prot_cfg_log_rsp(rd_rsp),
      .scrub_prot_req(scrub_req),
      .scrub_prot_addr(scrub_addr),
      .prot_scrub_rsp(),
      .prot_all_ctrl(),
      .prot_pm_phase_fault(),
      .prot_cfg_status(status),
      .prot_xs_retry(),
      .irq(),
      .prot_scrub_tmr_err()
  );

  // The log write port and the drain hold, named in the specification
  assign log_write = u_protect.log_wr_valid_q;
  assign log_entry = u_protect.log_wr_entry_q;
  assign log_hold = u_protect.u_log.log_drain_hold;

  assign write_match = log_write && log_entry.code == TRACK_CODE;
  assign raise_match = track_now;
  assign lost_now = status.lost[lost_index[track_pick]];

  // The lost count shows a loss two cycles after the raise
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      raised_q <= 1'b0;
      age_q <= '0;
      lost_before_q <= '0;
      lost_q <= 1'b0;
      written_q <= 1'b0;
      write_seen_q <= 1'b0;
      write_time_q <= '0;
      hold_q <= 1'b0;
      held_q <= 1'b0;
    end else begin
      hold_q <= log_hold;
      if (raised_q && !written_q && log_hold) begin
        held_q <= 1'b1;
      end
      if (raise_match) begin
        raised_q <= 1'b1;
      end
      if (raised_q && age_q != 2'd3) begin
        age_q <= age_q + 2'd1;
      end
      if (raised_q && age_q == 2'd0) begin
        lost_before_q <= lost_now;
      end
      if (raised_q && age_q == 2'd1 && lost_now != lost_before_q) begin
        lost_q <= 1'b1;
      end
      if (write_match) begin
        written_q <= 1'b1;
      end
      if (log_write) begin
        write_seen_q <= 1'b1;
        write_time_q <= log_entry.timestamp;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      // Nothing written before it was raised, nothing written twice
      a_no_early : assert (!write_match || raised_q);
      a_no_twice : assert (!write_match || !written_q);
      a_contents_kept : assert (!write_match || (log_entry.channel == track_event.channel &&
                                                 log_entry.value == track_event.value));

      // A counted loss is never written, a saturated count aside
      a_lost_gone : assert (!(lost_q && (written_q || write_match)));

      // Until it is written or counted, the drain never idles: every cycle
      // from the second after the raise has a log write, or follows a hold
      a_no_idle : assert (!(raised_q && age_q >= 2'd2 && !lost_q && !written_q &&
                            lost_before_q != '1 && !log_write && !hold_q));

      // Log order kept: each entry carries its drain cycle, one cycle back
      a_drain_time : assert (!log_write || log_entry.timestamp == cycle_q - 1'b1);
      a_in_order : assert (!(log_write && write_seen_q) ||
                           log_entry.timestamp > write_time_q);

      c_written : cover (write_match);
      c_lost : cover (lost_q);
      c_written_after_hold : cover (write_match && held_q);
    end
  end

  // Slot invariants: the followed code sits in no other slot, and its own
  // slot holds it only until the drain takes it, contents unchanged
  for (genvar src = 0; src < NUM_SRC; src++) begin : g_slot
    logic holds;

    assign holds = u_protect.slot_q[src].pending && u_protect.slot_q[src].code == TRACK_CODE;

    always_comb begin
      if (rst_n && holds) begin
        a_slot_owner : assert (5'(src) == lost_index[track_pick]);
        a_slot_open : assert (raised_q && !written_q && !write_match);
        a_slot_contents : assert (u_protect.slot_q[src].channel == track_event.channel &&
                                  u_protect.held_value_q[src] == track_event.value);
      end
    end
  end

endmodule

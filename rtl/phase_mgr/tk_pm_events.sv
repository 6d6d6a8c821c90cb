// Fault-event queue of the phase manager
//
// A lost ready raises a READY event for its channel, a host mask a
// RETIRE_MASK event, and a spare demand with no spare left raises
// SPARE_EXHAUSTED. Each waits in its own slot and the slots drain one a
// cycle, channels first in channel order.
// The slots and the event output are voted, so one upset can neither drop,
// change nor invent a log entry.
module tk_pm_events
  import tk_pkg::*;
#(
    parameter int unsigned NUM_CH = LARGE_NUM_CH
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_CH-1:0] pm_ready_event,
    input logic [NUM_CH-1:0] pm_ready_timeout,
    input logic [NUM_CH-1:0] pm_mask_event,
    input role_e [NUM_CH-1:0] pm_role,
    input logic pm_exhausted_event,

    output fault_event_t pm_prot_event,
    output logic events_tmr_err
);

  localparam int unsigned ROLE_W = $bits(role_e);

  // Event value fields
  localparam int unsigned EVT_CAUSE_BIT = 0;
  localparam int unsigned EVT_ROLE_LSB = 4;

  typedef struct packed {
    logic [NUM_CH-1:0] ready_pend;
    logic [NUM_CH-1:0] ready_cause;
    logic [NUM_CH-1:0] ready_mask;
    role_e [NUM_CH-1:0] ready_role;
    logic exhausted_pend;
  } queue_t;

  localparam queue_t QUEUE_RESET = '{
      ready_pend: '0,
      ready_cause: '0,
      ready_mask: '0,
      ready_role: {NUM_CH{ROLE_OFF}},
      exhausted_pend: 1'b0
  };

  queue_t queue_q;
  queue_t queue_d;
  logic [NUM_CH-1:0] ready_grant;
  logic exhausted_grant;

  // Fixed-order grant
  always_comb begin
    ready_grant = '0;
    exhausted_grant = 1'b0;
    for (int ch = NUM_CH - 1; ch >= 0; ch--) begin
      if (queue_q.ready_pend[ch]) begin
        ready_grant = '0;
        ready_grant[ch] = 1'b1;
      end
    end
    if (queue_q.ready_pend == '0) begin
      exhausted_grant = queue_q.exhausted_pend;
    end
  end

  // Slots
  always_comb begin
    queue_d = queue_q;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (pm_ready_event[ch] || pm_mask_event[ch]) begin
        queue_d.ready_pend[ch] = 1'b1;
        queue_d.ready_cause[ch] = pm_ready_timeout[ch] && !pm_mask_event[ch];
        queue_d.ready_mask[ch] = pm_mask_event[ch];
        queue_d.ready_role[ch] = pm_role[ch];
      end else if (ready_grant[ch]) begin
        queue_d.ready_pend[ch] = 1'b0;
      end
    end
    if (pm_exhausted_event) begin
      queue_d.exhausted_pend = 1'b1;
    end else if (exhausted_grant) begin
      queue_d.exhausted_pend = 1'b0;
    end
  end

  logic queue_err;

  tk_tmr_reg #(
      .W($bits(queue_t)),
      .RESET(QUEUE_RESET)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(queue_d),
      .q(queue_q),
      .err(queue_err)
  );

  // Drained event
  fault_event_t event_next;

  always_comb begin
    event_next = '0;
    event_next.channel = FAULT_CH_NONE;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (ready_grant[ch]) begin
        event_next.valid = 1'b1;
        event_next.code = queue_q.ready_mask[ch] ? FLT_RETIRE_MASK : FLT_READY;
        event_next.channel = 4'(ch);
        event_next.value[EVT_CAUSE_BIT] = queue_q.ready_cause[ch];
        event_next.value[EVT_ROLE_LSB+:ROLE_W] = queue_q.ready_role[ch];
      end
    end
    if (exhausted_grant) begin
      event_next.valid = 1'b1;
      event_next.code  = FLT_SPARE_EXHAUSTED;
    end
  end

  logic event_err;

  tk_tmr_reg #(
      .W($bits(fault_event_t)),
      .RESET('0)
  ) u_event (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(event_next),
      .q(pm_prot_event),
      .err(event_err)
  );

  assign events_tmr_err = queue_err || event_err;

endmodule

// Controls and observations of the two-controller testbench
interface tb_xs_core_if;
  import tk_pkg::*;

  logic clk[2];
  logic rst_n[2];

  // Controls of each controller and of the path it sends on
  logic dead[2];
  logic handover[2];
  logic clear_counters[2];
  count_t period[2];
  logic [3:0] dead_time[2];
  logic [5:0] min_off[2];
  logic [15:0] crc[2];
  logic crc_valid[2];
  seq_state_e seq_state[2];
  logic [MAX_CH-1:0] phase_fault[2];
  role_e [MAX_CH-1:0] role[2];
  logic [3:0] n_active[2];
  logic [3:0] demand[2];
  count_t on_time[2];
  cfg_redund_t cfg[2];
  logic [3:0] drop_type[2];
  int drop_count[2];
  logic cut[2];
  logic stuck_low[2];
  logic flip[2];
  logic line_stuck_low;
  logic idle_off[2];

  // Observations
  logic drive_oe[2];
  logic drive_claim[2];
  logic line;
  xs_status_t status[2];
  count_t count[2];
  logic stop[2];
  logic pending[2];
  logic align[2];
  xs_ctrl_t ctrl[2];
  fault_event_t event_out[2];
  logic tx_take[2];
  logic [3:0] tx_type[2];
  logic [7:0] tx_byte0[2];
  logic tx_start[2];
  logic tx_sent[2];
  logic rx_valid[2];
  logic [3:0] rx_type[2];
  logic [3:0] rx_role[2];
  logic [7:0] rx_byte0[2];
  logic tmr_err[2];
  logic [3:0] own_state[2];
  logic [7:0] own_release[2];
  logic own_aligned[2];
  logic mirror_valid[2];
  xs_mirror_t mirror[2];
  logic [MAX_CH-1:0] high[2];

endinterface

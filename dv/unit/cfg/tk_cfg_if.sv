// Pins of the configuration unit as seen by its testbench
interface tk_cfg_if (
    input logic clk
);
  import tk_pkg::*;

  logic rst_n;

  // APB4
  logic psel;
  logic penable;
  logic pwrite;
  apb_addr_t paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  // Loop side
  logic vloop_cfg_idle;
  logic vloop_cfg_coef_rd;
  coef_addr_t vloop_cfg_coef_addr;
  coef_t cfg_vloop_coef_data;

  // Scrub side
  logic scrub_cfg_req;
  logic [SCRUB_ADDR_W-1:0] scrub_cfg_addr;
  scrub_rsp_t cfg_scrub_rsp;
  fault_event_t cfg_prot_event;
  logic cfg_scrub_tmr_err;

  // Telemetry and fault log read ports
  logic cfg_telem_rd;
  telem_addr_t cfg_telem_addr;
  reg_word_t telem_cfg_data;
  log_rd_req_t cfg_prot_log_rd;
  log_rd_rsp_t prot_cfg_log_rsp;

  // Unit configs and commands
  cfg_vloop_t cfg_vloop_cfg;
  cfg_transient_t cfg_trans_cfg;
  cfg_balance_t cfg_bal_cfg;
  cfg_dpwm_t cfg_dpwm_cfg;
  cfg_phase_t cfg_pm_cfg;
  cfg_seq_t cfg_seq_cfg;
  cfg_protect_t cfg_prot_cfg;
  cfg_telem_t cfg_telem_cfg;
  cfg_redund_t cfg_xs_cfg;
  host_cmd_t cfg_all_cmd;

  // Status inputs, all channels wide
  vloop_status_t vloop_cfg_status;
  trans_status_t trans_cfg_status;
  seq_status_t seq_all_status;
  pm_status_t pm_cfg_status;
  prot_status_t prot_cfg_status;
  scrub_status_t scrub_cfg_status;
  itot_t bal_all_itotal;
  isense_t [MAX_CH-1:0] bal_all_iavg;
  temp_t [MAX_CH-1:0] bal_all_temp;
  role_e [MAX_CH-1:0] pm_all_role;
  logic own_all_drive;
  xs_status_t xs_cfg_status;
endinterface

// Two coefficient banks as SECDED words, with the loop's read port
//
// The host writes any word directly (read-modify-write through the decoder).
// The loop's read port returns the corrected word of the active bank one
// cycle after the request, and the active bank follows the committed
// CTRL.bank_sel, so it only changes between samples.
module tk_cfg_coef
  import tk_pkg::*;
  import tk_coef_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Host write
    input logic host_coef_we,
    input logic host_coef_bank,
    input coef_addr_t host_coef_word,
    input coef_t host_wdata,
    input coef_t host_byte_mask,

    // Scrub write-back, word index {bank, word}
    input logic scrub_coef_we,
    input logic [COEF_ADDR_W:0] scrub_coef_idx,

    // Loop read port
    input logic active_bank,
    input logic vloop_cfg_coef_rd,
    input coef_addr_t vloop_cfg_coef_addr,
    output coef_t cfg_vloop_coef_data,
    output logic coef_read_ded,

    // Decoded words, index {bank, word}
    output coef_t [COEF_BANKS*COEF_WORDS-1:0] coef_data,
    output logic  [COEF_BANKS*COEF_WORDS-1:0] coef_corrected,
    output logic  [COEF_BANKS*COEF_WORDS-1:0] coef_uncorrectable
);

  localparam int unsigned COEF_TOTAL = COEF_BANKS * COEF_WORDS;

  localparam int unsigned COEF_CHECK_W = COEF_CODE_W - COEF_W;
  localparam coef_t [COEF_TOTAL-1:0] RESET_DATA = {COEF_BANK1_RESET, COEF_BANK0_RESET};

  typedef logic [COEF_CODE_W-1:0] coef_code_t;

  // An asynchronous reset value must be a constant rather than an encoder
  // output, so we build the reset codewords here from the library's Hsiao
  // columns.
  function automatic coef_code_t reset_codeword(input int unsigned idx);
    coef_t data;
    logic [COEF_CHECK_W-1:0] check;
    data  = RESET_DATA[idx];
    check = '0;
    for (int unsigned index = 0; index < COEF_W; index++) begin
      if (data[index]) begin
        check ^= COEF_CHECK_W'(tk_secded_pkg::hsiao_column(COEF_CHECK_W, index));
      end
    end
    return {check, data};
  endfunction

  // Host merge
  logic [COEF_ADDR_W:0] host_idx;
  coef_t host_merged;
  coef_code_t host_code;

  assign host_idx = {host_coef_bank, host_coef_word};
  assign host_merged = (coef_data[host_idx] & ~host_byte_mask) | (host_wdata & host_byte_mask);

  tk_secded_enc #(
      .DATA_W(COEF_W)
  ) u_host_enc (
      .data(host_merged),
      .code(host_code)
  );

  // Scrub write-back
  coef_code_t scrub_code;

  tk_secded_enc #(
      .DATA_W(COEF_W)
  ) u_scrub_enc (
      .data(coef_data[scrub_coef_idx]),
      .code(scrub_code)
  );

  // Words
  for (genvar i = 0; i < COEF_TOTAL; i++) begin : g_word
    coef_code_t coef_code_q;

    localparam coef_code_t RESET_CODE = reset_codeword(i);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        coef_code_q <= RESET_CODE;
      end else if (host_coef_we && (host_idx == i)) begin
        coef_code_q <= host_code;
      end else if (scrub_coef_we && (scrub_coef_idx == i)) begin
        coef_code_q <= scrub_code;
      end
    end

    tk_secded_dec #(
        .DATA_W(COEF_W)
    ) u_dec (
        .code(coef_code_q),
        .data(coef_data[i]),
        .corrected(coef_corrected[i]),
        .uncorrectable(coef_uncorrectable[i])
    );
  end

  // Loop read port
  logic [COEF_ADDR_W:0] read_idx;
  coef_t read_data_q;

  assign read_idx = {active_bank, vloop_cfg_coef_addr};
  assign coef_read_ded = vloop_cfg_coef_rd && coef_uncorrectable[read_idx];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_data_q <= '0;
    end else if (vloop_cfg_coef_rd) begin
      read_data_q <= coef_data[read_idx];
    end
  end

  assign cfg_vloop_coef_data = read_data_q;

endmodule

// Shadow and active configuration registers as SECDED words
//
// The host writes the shadow words (read-modify-write through the decoder, so
// the untouched bytes come out corrected) and a commit copies every shadow
// word into its active word in one cycle. We copy the corrected shadow data
// and re-encode it, because copying the raw codeword would carry an upset bit
// into the active configuration with fresh check bits. Every word has its own
// decoder, so the unit configs, the readback and the scrub port see corrected
// data at all times.
module tk_cfg_regs
  import tk_pkg::*;
#(
    parameter int unsigned NUM_CH = LARGE_NUM_CH
) (
    input logic clk,
    input logic rst_n,

    // Host write
    input logic host_shadow_we,
    input logic [CFG_IDX_W-1:0] host_shadow_idx,
    input reg_word_t host_wdata,
    input reg_word_t host_byte_mask,

    // Commit copy
    input logic commit_copy,

    // Scrub write-back
    input logic scrub_shadow_we,
    input logic scrub_active_we,
    input logic [CFG_IDX_W-1:0] scrub_idx,

    // Decoded words
    output reg_word_t [CFG_REGS-1:0] shadow_data,
    output logic [CFG_REGS-1:0] shadow_corrected,
    output logic [CFG_REGS-1:0] shadow_uncorrectable,
    output reg_word_t [CFG_REGS-1:0] active_data,
    output logic [CFG_REGS-1:0] active_corrected,
    output logic [CFG_REGS-1:0] active_uncorrectable
);

  localparam int unsigned REG_CHECK_W = REG_CODE_W - REG_W;
  localparam int unsigned INDEX_SPAN = 1 << CFG_IDX_W;

  typedef logic [REG_CODE_W-1:0] reg_code_t;

  // An asynchronous reset value must be a constant rather than an encoder
  // output, so we build the reset codewords here from the library's Hsiao
  // columns.
  function automatic reg_code_t reset_codeword(input int unsigned idx);
    reg_word_t data;
    logic [REG_CHECK_W-1:0] check;
    data  = cfg_reset_value(idx, NUM_CH);
    check = '0;
    for (int unsigned index = 0; index < REG_W; index++) begin
      if (data[index]) begin
        check ^= REG_CHECK_W'(tk_secded_pkg::hsiao_column(REG_CHECK_W, index));
      end
    end
    return {check, data};
  endfunction

  reg_word_t [  CFG_REGS-1:0] write_mask;
  reg_code_t [  CFG_REGS-1:0] commit_code;

  // We pad the arrays to the whole index range so that no select can read
  // past the end. The padding reads zero.
  reg_word_t [INDEX_SPAN-1:0] shadow_span;
  reg_word_t [INDEX_SPAN-1:0] active_span;
  reg_word_t [INDEX_SPAN-1:0] mask_span;

  assign shadow_span = (INDEX_SPAN * REG_W)'(shadow_data);
  assign active_span = (INDEX_SPAN * REG_W)'(active_data);
  assign mask_span   = (INDEX_SPAN * REG_W)'(write_mask);

  // Host merge
  reg_word_t host_merged;
  reg_code_t host_code;

  assign host_merged = ((shadow_span[host_shadow_idx] & ~host_byte_mask)
      | (host_wdata & host_byte_mask)) & mask_span[host_shadow_idx];

  tk_secded_enc #(
      .DATA_W(REG_W)
  ) u_host_enc (
      .data(host_merged),
      .code(host_code)
  );

  // Scrub write-back
  reg_word_t scrub_data;
  reg_code_t scrub_code;

  assign scrub_data = scrub_active_we ? active_span[scrub_idx] : shadow_span[scrub_idx];

  tk_secded_enc #(
      .DATA_W(REG_W)
  ) u_scrub_enc (
      .data(scrub_data),
      .code(scrub_code)
  );

  // Words
  for (genvar i = 0; i < CFG_REGS; i++) begin : g_word
    reg_code_t shadow_code_q;
    reg_code_t active_code_q;

    assign write_mask[i] = cfg_wmask(i);

    localparam reg_code_t RESET_CODE = reset_codeword(i);

    tk_secded_enc #(
        .DATA_W(REG_W)
    ) u_commit_enc (
        .data(shadow_data[i] & write_mask[i]),
        .code(commit_code[i])
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        shadow_code_q <= RESET_CODE;
      end else if (host_shadow_we && (host_shadow_idx == i)) begin
        shadow_code_q <= host_code;
      end else if (scrub_shadow_we && (scrub_idx == i)) begin
        shadow_code_q <= scrub_code;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        active_code_q <= RESET_CODE;
      end else if (commit_copy) begin
        active_code_q <= commit_code[i];
      end else if (scrub_active_we && (scrub_idx == i)) begin
        active_code_q <= scrub_code;
      end
    end

    tk_secded_dec #(
        .DATA_W(REG_W)
    ) u_shadow_dec (
        .code(shadow_code_q),
        .data(shadow_data[i]),
        .corrected(shadow_corrected[i]),
        .uncorrectable(shadow_uncorrectable[i])
    );

    tk_secded_dec #(
        .DATA_W(REG_W)
    ) u_active_dec (
        .code(active_code_q),
        .data(active_data[i]),
        .corrected(active_corrected[i]),
        .uncorrectable(active_uncorrectable[i])
    );
  end

endmodule

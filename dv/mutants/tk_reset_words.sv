// Reset words of every configuration register in both builds, for the reset-word proofs
module tk_reset_words
  import tk_pkg::*;
(
    output reg_word_t [CFG_REGS-1:0] large_words,
    output reg_word_t [CFG_REGS-1:0] small_words
);

  for (genvar idx = 0; idx < CFG_REGS; idx++) begin : g_word
    assign large_words[idx] = cfg_reset_value(idx, LARGE_NUM_CH);
    assign small_words[idx] = cfg_reset_value(idx, SMALL_NUM_CH);
  end

endmodule

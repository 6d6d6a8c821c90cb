// Reset coefficient banks, for the proofs of rows that touch tk_coef_pkg
module tk_coef_words
  import tk_pkg::*;
  import tk_coef_pkg::*;
(
    output coef_t [COEF_WORDS-1:0] bank0,
    output coef_t [COEF_WORDS-1:0] bank1
);

  assign bank0 = COEF_BANK0_RESET;
  assign bank1 = COEF_BANK1_RESET;

endmodule

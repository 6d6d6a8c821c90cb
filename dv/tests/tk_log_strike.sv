// Flips bits of a stored fault log word when a test asks through tk_log_strike_request
`timescale 1ns / 1ps

module tk_log_strike #(
    parameter int unsigned LOG_DEPTH = 64
) (
    input logic clk
);

  int served = 0;

  // The struck value is taken first, because a forced word that reads itself
  // would feed back on every change
  for (genvar slot = 0; slot < LOG_DEPTH; slot++) begin : g_slot
    logic [tk_pkg::LOG_CODE_W-1:0] struck;

    always @(negedge clk) begin
      if (tk_tb_pkg::tk_log_strike_request::serial != served &&
          tk_tb_pkg::tk_log_strike_request::slot == slot) begin
        served = tk_tb_pkg::tk_log_strike_request::serial;
        struck = tk_tb_top.dut.u_protect.u_log.u_ram.mem[slot] ^
            tk_tb_pkg::tk_log_strike_request::mask;
        force tk_tb_top.dut.u_protect.u_log.u_ram.mem[slot] = struck;
        #1 release tk_tb_top.dut.u_protect.u_log.u_ram.mem[slot];
      end
    end
  end

endmodule

bind tk_tb_top tk_log_strike #(.LOG_DEPTH(LOG_DEPTH)) u_log_strike (.clk(clk));

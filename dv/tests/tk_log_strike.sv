// Flips bits of a stored fault log word when a test asks through tk_log_strike_request
`timescale 1ns / 1ps

module tk_log_strike #(
    parameter int unsigned LOG_DEPTH = 64
) (
    input logic clk
);

  localparam int unsigned CODE_W = tk_pkg::LOG_CODE_W;
  localparam int unsigned BANK_W = 64;

  int served = 0;

  function automatic bit requested(int slot);
    return tk_tb_pkg::tk_log_strike_request::serial != served &&
        tk_tb_pkg::tk_log_strike_request::slot == slot;
  endfunction

  // The struck value is taken first, because a forced word that reads itself
  // would feed back on every change. At 4,096 bits and more the log sits in
  // SRAM macros of 64-bit words (see tk_ram_1p), and each macro takes its part.
  if (CODE_W * LOG_DEPTH >= 4096) begin : g_macro
    localparam int unsigned BANKS = (CODE_W + BANK_W - 1) / BANK_W;

    for (genvar slot = 0; slot < LOG_DEPTH; slot++) begin : g_slot
      logic [BANKS*BANK_W-1:0] stored;
      logic [BANKS*BANK_W-1:0] struck;
      event strike_now;

      for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
        assign stored[bank*BANK_W+:BANK_W] =
            tk_tb_top.dut.u_protect.u_log.u_ram.g_macro.g_bank[bank].u_sram.memory[slot];

        always @(strike_now) begin
          force tk_tb_top.dut.u_protect.u_log.u_ram.g_macro.g_bank[bank].u_sram.memory[slot] =
              struck[bank*BANK_W+:BANK_W];
          #1 release tk_tb_top.dut.u_protect.u_log.u_ram.g_macro.g_bank[bank].u_sram.memory[slot];
        end
      end

      always @(negedge clk) begin
        if (requested(slot)) begin
          served = tk_tb_pkg::tk_log_strike_request::serial;
          struck = stored ^ (BANKS * BANK_W)'(tk_tb_pkg::tk_log_strike_request::mask);
          ->strike_now;
        end
      end
    end

  end else begin : g_flop
    for (genvar slot = 0; slot < LOG_DEPTH; slot++) begin : g_slot
      logic [CODE_W-1:0] struck;

      always @(negedge clk) begin
        if (requested(slot)) begin
          served = tk_tb_pkg::tk_log_strike_request::serial;
          struck = tk_tb_top.dut.u_protect.u_log.u_ram.g_flop.mem[slot] ^
              tk_tb_pkg::tk_log_strike_request::mask;
          force tk_tb_top.dut.u_protect.u_log.u_ram.g_flop.mem[slot] = struck;
          #1 release tk_tb_top.dut.u_protect.u_log.u_ram.g_flop.mem[slot];
        end
      end
    end
  end

endmodule

bind tk_tb_top tk_log_strike #(.LOG_DEPTH(LOG_DEPTH)) u_log_strike (.clk(clk));

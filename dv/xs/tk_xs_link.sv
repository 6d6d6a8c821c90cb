// One direction of the cross-strap link: delay, bit flips, dropped, cut, corrupted and late frames, stuck line
`timescale 1ns / 1ps
module tk_xs_link (
    input logic tx_clk,
    input wire tx,
    output logic rx,
    tk_xs_link_if ctl
);

  localparam int unsigned BIT_CYCLES = 8;
  localparam int unsigned BYTE_CYCLES = 80;
  localparam int unsigned GAP_CYCLES = 16;

  // Byte and frame tracking at the sender, one step per sender cycle
  bit in_byte;
  int unsigned byte_cycle;
  int unsigned idle_cycles = GAP_CYCLES;
  bit in_frame;
  int unsigned byte_index;
  logic [7:0] data;
  int unsigned frame_type;
  int unsigned frame_len;
  realtime frame_start_time;

  // Frame faults
  bit masking;
  bit cut_armed;
  int unsigned cut_byte;
  int unsigned cut_cycle;
  bit corrupt_armed;
  int unsigned corrupt_byte;
  bit holding;
  logic [7:0] held[$];
  realtime release_at;
  bit replay[$];
  int unsigned replay_cycle;

  // Bit flips over windows of one bit time, and a stuck line, both on the sender's bit grid
  int unsigned window_cycle;
  bit flipping;
  bit stuck;
  bit stuck_level;

  initial rx = 1'b1;

  function automatic void start_frame();
    ctl.frames++;
    frame_start_time = $realtime;
    cut_armed = 1'b0;
    corrupt_armed = 1'b0;

    // A held frame goes out in place of the first frame that starts after its release time
    if (held.size() > 0 && !holding && $realtime >= release_at) begin
      foreach (held[i]) begin
        replay.push_back(1'b0);
        for (int b = 0; b < 8; b++) replay.push_back(held[i][b]);
        replay.push_back(1'b1);
      end
      held.delete();
      ctl.replay_start = $realtime;
      replay_cycle = 0;
      masking = 1'b1;
      ctl.delayed++;
      return;
    end
    if (ctl.drop_next > 0 || (ctl.drop_ppm > 0 && $urandom_range(999999, 0) < ctl.drop_ppm)) begin
      if (ctl.drop_next > 0) ctl.drop_next--;
      masking = 1'b1;
      ctl.dropped++;
      return;
    end
    if (ctl.cut_next > 0) begin
      ctl.cut_next--;
      cut_armed = 1'b1;
      cut_byte = $urandom_range(3, 1);
      cut_cycle = BIT_CYCLES * $urandom_range(8, 2);
    end
  endfunction

  function automatic void byte_done();
    if (byte_index == 1) begin
      frame_type = data[7:4];
      ctl.type_start[frame_type] = frame_start_time;
      ctl.type_count[frame_type]++;
      if (!masking && int'(frame_type) == ctl.corrupt_type && ctl.corrupt_count > 0) begin
        ctl.corrupt_count--;
        corrupt_armed = 1'b1;
      end
      if (!masking && int'(frame_type) == ctl.late_type && ctl.late_count > 0) begin
        ctl.late_count--;
        holding = 1'b1;
        held.delete();
        held.push_back(8'h7e);
        held.push_back(data);
        release_at = frame_start_time + ctl.late_us * 1us;
        ctl.held_start = frame_start_time;
        masking = 1'b1;
      end
    end else if (holding) begin
      held.push_back(data);
    end
    if (byte_index == 2) begin
      frame_len = data[7:4];
      corrupt_byte = 4 + frame_len;
    end
  endfunction

  always @(negedge tx_clk) begin
    bit level;
    bit out;
    level = tx !== 1'b0;

    if (!in_byte && !level) begin
      in_byte = 1'b1;
      byte_cycle = 0;
      if (idle_cycles >= GAP_CYCLES) begin
        in_frame = 1'b1;
        byte_index = 0;
        start_frame();
      end else begin
        byte_index++;
      end
      idle_cycles = 0;
    end else if (!in_byte) begin
      if (idle_cycles < GAP_CYCLES) idle_cycles++;

      // The sender never idles inside a frame, so the first idle cycle ends it
      if (idle_cycles == 1 && in_frame) begin
        in_frame = 1'b0;
        if (holding) holding = 1'b0;
        if (replay.size() == 0) masking = 1'b0;
        ctl.type_end[frame_type] = $realtime;
      end
    end

    if (in_byte && byte_cycle % BIT_CYCLES == 4 && byte_cycle >= BIT_CYCLES &&
        byte_cycle < 9 * BIT_CYCLES) begin
      data[byte_cycle/BIT_CYCLES-1] = level;
    end
    if (in_byte && cut_armed && byte_index == cut_byte && byte_cycle == cut_cycle) begin
      cut_armed = 1'b0;
      masking = 1'b1;
      ctl.cut++;
    end

    out = masking ? 1'b1 : level;
    if (in_byte && corrupt_armed && byte_index == corrupt_byte && byte_cycle >= BIT_CYCLES &&
        byte_cycle < 2 * BIT_CYCLES) begin
      out = !out;
      if (byte_cycle == BIT_CYCLES) ctl.corrupted++;
    end
    if (replay.size() > 0) begin
      out = replay[0];
      replay_cycle++;
      if (replay_cycle % BIT_CYCLES == 0) void'(replay.pop_front());
      if (replay.size() == 0 && !in_frame) masking = 1'b0;
    end

    // Bit-time windows follow the byte timing inside a byte and run free outside
    if (in_byte && byte_cycle % BIT_CYCLES == 0) window_cycle = 0;
    if (window_cycle % BIT_CYCLES == 0) begin
      stuck = ctl.stuck_en;
      stuck_level = ctl.stuck_level;
      flipping = ctl.ber_ppm > 0 && (in_frame || ctl.ber_idle) && $urandom_range(999999, 0) < ctl.ber_ppm;
      if (flipping) begin
        ctl.flips++;
        if (in_frame) ctl.flips_in_frame++;
      end
    end
    window_cycle++;
    if (flipping) out = !out;
    if (stuck) out = stuck_level;

    if (in_byte) begin
      byte_cycle++;
      if (byte_cycle == BYTE_CYCLES) begin
        in_byte = 1'b0;
        byte_done();
      end
    end

    rx <= #(ctl.delay_ns * 1ns) out;
  end

endmodule

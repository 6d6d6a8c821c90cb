// Unit test of the cross-strap link: a transmitter and a receiver on their own clocks
`timescale 1ns / 1fs
module tb_xs_link;
  import tk_xs_pkg::*;
  import tb_xs_link_pkg::*;

  localparam realtime RX_PERIOD = 12.5;
  // A glitch inside a bit is caught by one sample at most. One on the idle
  // line is caught by one or two samples, so it always starts a byte.
  localparam realtime GLITCH_BIT_WIDTH = 3.0;
  localparam realtime GLITCH_IDLE_WIDTH = 1.5 * RX_PERIOD;
  localparam int unsigned WATCHDOG = 2_000_000;

  // Clocks: the transmitter's period is off by +ppm=N, and it starts at a
  // random phase
  int ppm;
  realtime tx_period;
  logic clk_rx = 1'b0;
  logic clk_tx = 1'b0;
  logic rst_rx_n = 1'b0;
  logic rst_tx_n = 1'b0;
  logic tx_clock_on = 1'b0;

  initial begin
    if (!$value$plusargs("ppm=%d", ppm)) ppm = 0;
    tx_period = RX_PERIOD * (1.0 + ppm * 1.0e-6);
  end

  always #(RX_PERIOD / 2.0) clk_rx = ~clk_rx;

  initial begin
    #($urandom_range(0, 999) * RX_PERIOD / 1000.0);
    tx_clock_on = 1'b1;
    forever #(tx_period / 2.0) clk_tx = ~clk_tx;
  end

  // Link under test
  logic req_valid = 1'b0;
  xs_frame_t req_frame = '0;
  logic req_ready;
  logic tx_sent;
  logic tx_busy;
  logic tx_frame_start;
  logic xs_tx;
  logic tx_tmr_err;
  logic xs_rx;
  logic rx_clear_counts = 1'b0;
  logic rx_frame_valid;
  xs_frame_t rx_frame;
  xs_counts_t rx_counts;
  logic rx_tmr_err;

  tk_xs_frame_tx u_tx (
      .clk(clk_tx),
      .rst_n(rst_tx_n),
      .req_valid(req_valid),
      .req_frame(req_frame),
      .req_ready(req_ready),
      .tx_sent(tx_sent),
      .tx_busy(tx_busy),
      .tx_frame_start(tx_frame_start),
      .xs_tx(xs_tx),
      .tx_tmr_err(tx_tmr_err)
  );

  tk_xs_frame_rx u_rx (
      .clk(clk_rx),
      .rst_n(rst_rx_n),
      .xs_rx(xs_rx),
      .rx_clear_counts(rx_clear_counts),
      .rx_frame_valid(rx_frame_valid),
      .rx_frame(rx_frame),
      .rx_counts(rx_counts),
      .rx_tmr_err(rx_tmr_err)
  );

  // Channel: bit flips and forced levels change on transmitter clock edges,
  // glitches at any time
  logic chan_flip = 1'b0;
  logic chan_high = 1'b0;
  logic chan_low = 1'b0;
  logic chan_glitch = 1'b0;

  // The testbench can also drive the line itself, to set the idle time
  // between the bytes of a frame
  logic tb_drive = 1'b0;
  logic tb_line = 1'b1;

  assign xs_rx = tb_drive ? tb_line : chan_low ? 1'b0 : chan_high ? 1'b1 :
      (xs_tx ^ chan_flip ^ chan_glitch);

  // Byte layer on its own, wired straight
  logic phy_tx_valid = 1'b0;
  logic [7:0] phy_tx_data = '0;
  logic phy_tx_ready;
  logic phy_tx_busy;
  logic phy_tx_stop_end;
  logic phy_line;
  logic phy_tx_tmr_err;
  logic [7:0] phy_rx_data;
  logic phy_rx_valid;
  logic phy_rx_framing_err;
  logic phy_rx_glitch;
  logic phy_rx_start;
  logic phy_rx_busy;
  logic phy_rx_tmr_err;

  tk_xs_phy_tx u_phy_tx (
      .clk(clk_tx),
      .rst_n(rst_tx_n),
      .tx_byte_valid(phy_tx_valid),
      .tx_byte_data(phy_tx_data),
      .tx_byte_ready(phy_tx_ready),
      .tx_busy(phy_tx_busy),
      .tx_stop_end(phy_tx_stop_end),
      .xs_tx(phy_line),
      .tx_tmr_err(phy_tx_tmr_err)
  );

  tk_xs_phy_rx u_phy_rx (
      .clk(clk_rx),
      .rst_n(rst_rx_n),
      .xs_rx(phy_line ^ chan_glitch),
      .rx_byte_data(phy_rx_data),
      .rx_byte_valid(phy_rx_valid),
      .rx_framing_err(phy_rx_framing_err),
      .rx_glitch(phy_rx_glitch),
      .rx_start(phy_rx_start),
      .rx_busy(phy_rx_busy),
      .rx_tmr_err(phy_rx_tmr_err)
  );

  // CRC byte update under test
  logic [15:0] crc_in = '0;
  logic [ 7:0] crc_data = '0;
  logic [15:0] crc_out;

  tk_xs_crc16 u_crc (
      .crc_in(crc_in),
      .data(crc_data),
      .crc_out(crc_out)
  );

  xs_scoreboard sb;
  int unsigned errors = 0;

  task automatic fail(input string what);
    errors++;
    $error("%s at %0t", what, $realtime);
  endtask

  // Cycle watchdog
  initial begin
    repeat (WATCHDOG) @(posedge clk_rx);
    $display("TEST FAILED: watchdog");
    $fatal(1, "watchdog");
  end

  // Receiver monitor; times are those of the cycles that hold the strobes
  logic tmr_watch = 1'b1;

  always @(posedge clk_rx) begin
    if (rst_rx_n && rx_frame_valid && sb != null) begin
      sb.delivered(rx_frame, $realtime - RX_PERIOD);
    end
    if (rst_rx_n && tmr_watch && (rx_tmr_err || phy_rx_tmr_err)) begin
      fail("receiver TMR disagreement without an upset");
    end
  end

  always @(posedge clk_tx) begin
    if (rst_tx_n && tmr_watch && (tx_tmr_err || phy_tx_tmr_err)) begin
      fail("transmitter TMR disagreement without an upset");
    end
  end

  // Frame sender and channel
  int unsigned tx_position;
  bit verbose;
  int unsigned hold_left = 0;

  task automatic wait_tx_position(input int unsigned position);
    while (tx_position < position) begin
      @(posedge clk_tx);
      tx_position++;
    end
  endtask

  task automatic glitch_now(input realtime width);
    #(0.4 * tx_period);
    chan_glitch = 1'b1;
    #(width);
    chan_glitch = 1'b0;
  endtask

  // The sent cycle began one period before the edge that samples it
  realtime frame_sent_time;

  task automatic wait_sent();
    @(posedge clk_tx iff tx_sent);
    frame_sent_time = $realtime - tx_period;
  endtask

  // Receiver items of one frame after the channel
  function automatic void frame_items(input xs_frame_item item, ref item_t items[$]);
    byte unsigned data[$];
    item_t one;
    items.delete();
    item.line_bytes(data);
    foreach (data[index]) begin
      one.kind = ITEM_BYTE;
      one.value = data[index];
      case (item.action)
        ACT_FLIP: begin
          if (index == item.at_byte) one.value = data[index] ^ (8'd1 << (item.at_bit - 1));
        end
        ACT_DROP: begin
          if (index == item.at_byte) begin
            one.kind = ITEM_QUIET;
          end
        end
        ACT_CUT, ACT_STUCK_HIGH, ACT_RESET_TX: begin
          if (index > item.at_byte) break;
          if (index == item.at_byte) begin
            if (item.at_bit == 0) break;
            one.value = data[index] | (8'hff << (item.at_bit - 1));
          end
        end
        ACT_STUCK_LOW: begin
          if (index > item.at_byte) break;
          if (index == item.at_byte) one.kind = ITEM_FRAMING;
        end
        default: ;
      endcase
      items.push_back(one);
    end
    if (item.action == ACT_GLITCH_GAP) begin
      one.kind = ITEM_GLITCH;
      items.push_back(one);
    end
    one.kind = ITEM_QUIET;
    items.push_back(one);
  endfunction

  // Sends one frame through the channel; the next request follows at once
  // unless the action needs a quiet line first
  task automatic send_frame(input xs_frame_item item);
    item_t items[$];
    int unsigned bit_start;
    bit loose;
    bit held;
    int unsigned hold_cycles;

    loose = item.action inside {ACT_FLIP_FRAMING, ACT_RESET_RX};
    held = (hold_left > 0);
    if (held) begin
      items.delete();
    end else begin
      frame_items(item, items);
    end
    if (loose) begin
      // A receiver reset clears the counts, so it leaves none behind
      sb.feed_loose(item.action != ACT_RESET_RX);
    end else begin
      sb.feed(items, item);
    end

    @(negedge clk_tx);
    req_valid = 1'b1;
    req_frame = item.request();
    @(posedge clk_tx iff req_ready);
    @(negedge clk_tx);
    req_valid = 1'b0;
    req_frame = '0;

    @(posedge clk_tx iff tx_frame_start);
    tx_position = 1;
    if (verbose) $display("%0t: %s", $realtime, item.describe());
    bit_start = 80 * item.at_byte + 8 * item.at_bit;

    if (held) begin
      wait_sent();
      hold_left--;
      if (hold_left == 0) begin
        chan_low  <= 1'b0;
        chan_high <= 1'b0;
      end
    end else begin
      case (item.action)
        ACT_FLIP, ACT_FLIP_FRAMING: begin
          wait_tx_position(bit_start);
          chan_flip <= 1'b1;
          wait_tx_position(bit_start + 8);
          chan_flip <= 1'b0;
          wait_sent();
        end
        ACT_DROP: begin
          wait_tx_position(bit_start);
          chan_high <= 1'b1;
          wait_tx_position(bit_start + 80);
          chan_high <= 1'b0;
          wait_sent();
        end
        ACT_CUT, ACT_STUCK_HIGH, ACT_STUCK_LOW: begin
          wait_tx_position(bit_start);
          if (item.action == ACT_STUCK_LOW) chan_low <= 1'b1;
          else chan_high <= 1'b1;
          wait_sent();
          hold_left = item.span;
          if (hold_left == 0) begin
            chan_low  <= 1'b0;
            chan_high <= 1'b0;
          end
        end
        ACT_GLITCH_BIT: begin
          // Anywhere over samples 3 to 5 of the bit
          wait_tx_position(bit_start + $urandom_range(2, 5));
          #($urandom_range(0, 99) * tx_period / 100.0);
          chan_glitch = 1'b1;
          #(GLITCH_BIT_WIDTH);
          chan_glitch = 1'b0;
          wait_sent();
        end
        ACT_GLITCH_GAP: begin
          wait_sent();
          repeat (3) @(posedge clk_tx);
          glitch_now(GLITCH_IDLE_WIDTH);
        end
        ACT_RESET_RX: begin
          wait_tx_position($urandom_range(10, 80 * item.byte_count() - 10));
          @(negedge clk_rx);
          rst_rx_n = 1'b0;
          repeat (3) @(negedge clk_rx);
          rst_rx_n = 1'b1;
          check_counts_zero();
          wait_sent();
        end
        ACT_RESET_TX: begin
          wait_tx_position(bit_start);
          #(1ps);
          rst_tx_n = 1'b0;
          #(1ps);
          if (xs_tx !== 1'b1) fail("line not high in transmitter reset");
          repeat (3) @(negedge clk_tx);
          rst_tx_n = 1'b1;
          // The cut byte and a frame gap must pass before the next frame
          hold_cycles = 0;
          while (!req_ready) begin
            @(negedge clk_tx);
            hold_cycles++;
          end
          if (hold_cycles < 80 + XS_FRAME_GAP - 2) begin
            fail($sformatf("transmitter ready %0d cycles after reset", hold_cycles));
          end
        end
        default: wait_sent();
      endcase
    end

    item.sent_time = frame_sent_time;

    // A frame the model cannot follow is let die out before the next
    if (loose) repeat (250) @(posedge clk_tx);
  endtask

  task automatic check_counts_zero();
    @(posedge clk_rx);
    if (rx_counts !== '0) fail($sformatf("counts %p after reset", rx_counts));
  endtask

  // Lets the line go quiet, compares the counts and clears them
  task automatic checkpoint();
    while (tx_busy) @(posedge clk_tx);
    repeat (200) @(posedge clk_rx);
    $display("counts %p", rx_counts);
    sb.check_counts(rx_counts);
    @(negedge clk_rx);
    rx_clear_counts = 1'b1;
    @(negedge clk_rx);
    rx_clear_counts = 1'b0;
    if (rx_counts !== '0) fail("counts not cleared");
    sb.clear();
  endtask

  // Random frame with a random channel action from the allowed set
  function automatic xs_frame_item random_frame(input action_e allowed[$]);
    xs_frame_item item;
    int unsigned last_byte;
    item = new();
    item.make_good();
    item.action = allowed[$urandom_range(0, allowed.size() - 1)];
    last_byte = item.byte_count() - 1;
    item.span = 0;
    case (item.action)
      ACT_FLIP: begin
        item.at_byte = $urandom_range(0, last_byte);
        item.at_bit  = $urandom_range(1, 8);
      end
      ACT_DROP: begin
        item.at_byte = $urandom_range(1, last_byte);
        item.at_bit  = 0;
      end
      ACT_CUT, ACT_RESET_TX: begin
        item.at_byte = $urandom_range(0, last_byte - 1);
        item.at_bit  = $urandom_range(1, 8);
      end
      ACT_STUCK_HIGH, ACT_STUCK_LOW: begin
        item.at_byte = $urandom_range(0, last_byte);
        item.at_bit  = (item.at_byte == 0) ? 1 : $urandom_range(0, 8);
        item.span = ($urandom_range(0, 3) == 0) ? $urandom_range(1, 4) : 0;
      end
      ACT_GLITCH_BIT: begin
        item.at_byte = $urandom_range(0, last_byte);
        item.at_bit  = $urandom_range(0, 9);
      end
      ACT_FLIP_FRAMING: begin
        if ($urandom_range(0, 1) == 0) begin
          item.at_byte = $urandom_range(0, last_byte - 1);
          item.at_bit  = 9;
        end else begin
          item.at_byte = $urandom_range(1, last_byte);
          item.at_bit  = 0;
        end
      end
      default: begin
        item.at_byte = 0;
        item.at_bit  = 0;
      end
    endcase
    return item;
  endfunction

  // Frames that the transmitter sends as asked but the receiver must drop
  function automatic xs_frame_item bad_header_frame();
    xs_frame_item item;
    item = new();
    item.make_good();
    case ($urandom_range(0, 2))
      0: item.frame_type = ($urandom_range(0, 1) == 0) ? 4'd0 : 4'($urandom_range(6, 15));
      1: item.role = 4'($urandom_range(6, 15));
      default: begin
        item.len = 4'($urandom_range(10, 15));
        if ($urandom_range(0, 1) == 0) item.frame_type = 4'd0;
      end
    endcase
    return item;
  endfunction

  // Tests
  task automatic test_crc();
    byte unsigned text[$];
    bit [15:0] reference;
    string check_text = "123456789";
    for (int index = 0; index < check_text.len(); index++) text.push_back(check_text[index]);
    if (xs_crc_model::over(text) != 16'h29b1) begin
      fail($sformatf("model check value %h", xs_crc_model::over(text)));
    end
    reference = 16'hffff;
    crc_in = 16'hffff;
    foreach (text[index]) begin
      crc_data = text[index];
      #1;
      reference = xs_crc_model::update(reference, text[index]);
      if (crc_out !== reference) fail($sformatf("crc %h, expected %h", crc_out, reference));
      crc_in = crc_out;
    end
    if (crc_in !== 16'h29b1) fail($sformatf("check value %h", crc_in));
    repeat (5000) begin
      crc_in = 16'($urandom);
      crc_data = 8'($urandom);
      #1;
      if (crc_out !== xs_crc_model::update(crc_in, crc_data)) begin
        fail($sformatf("crc of %h from %h is %h", crc_data, crc_in, crc_out));
      end
    end
  endtask

  // Byte layer: random bytes with random idle between them, and glitches on
  // the idle line that must be counted and never make a byte
  task automatic test_phy();
    byte unsigned sent[$];
    int unsigned received = 0;
    int unsigned framing = 0;
    int unsigned glitches = 0;
    int unsigned glitches_sent = 0;
    fork
      begin
        repeat (2000) begin
          @(negedge clk_tx);
          phy_tx_valid = 1'b1;
          phy_tx_data  = 8'($urandom);
          sent.push_back(phy_tx_data);
          @(posedge clk_tx iff phy_tx_ready);
          @(negedge clk_tx);
          phy_tx_valid = 1'b0;
          case ($urandom_range(0, 3))
            0: ;
            1: repeat ($urandom_range(1, 20)) @(posedge clk_tx);
            default: begin
              // Quiet line: wait for the stop bit, then glitch it
              @(posedge clk_tx iff !phy_tx_busy);
              repeat (3) @(posedge clk_tx);
              glitch_now(GLITCH_IDLE_WIDTH);
              glitches_sent++;
              repeat (12) @(posedge clk_tx);
            end
          endcase
        end
        @(posedge clk_tx iff !phy_tx_busy);
        repeat (100) @(posedge clk_rx);
      end
      forever begin
        @(posedge clk_rx);
        if (phy_rx_framing_err) framing++;
        if (phy_rx_glitch) glitches++;
        if (phy_rx_start && !phy_rx_busy) fail("start without busy");
        if (phy_rx_valid) begin
          if (sent.size() == 0) begin
            fail("byte without a sent byte");
          end else begin
            if (phy_rx_data !== sent[0]) fail($sformatf("byte %h, expected %h", phy_rx_data,
                                                        sent[0]));
            void'(sent.pop_front());
            received++;
          end
        end
      end
    join_any
    disable fork;
    if (sent.size() != 0) fail($sformatf("%0d bytes not received", sent.size()));
    if (framing != 0) fail($sformatf("%0d framing errors", framing));
    if (glitches != glitches_sent) fail($sformatf("%0d glitches, %0d sent", glitches, glitches_sent));
    $display("phy: %0d bytes, %0d glitches", received, glitches);
  endtask

  task automatic test_clean(input int unsigned count);
    action_e allowed[$];
    allowed.push_back(ACT_NONE);
    repeat (count) send_frame(random_frame(allowed));
    checkpoint();
  endtask

  task automatic test_errors(input int unsigned count);
    action_e allowed[$];
    allowed = '{ACT_NONE, ACT_NONE, ACT_FLIP, ACT_DROP, ACT_CUT, ACT_STUCK_HIGH, ACT_STUCK_LOW,
                ACT_GLITCH_BIT, ACT_GLITCH_GAP};
    repeat (count) begin
      if ($urandom_range(0, 7) == 0) begin
        send_frame(bad_header_frame());
      end else begin
        send_frame(random_frame(allowed));
      end
      if ($urandom_range(0, 49) == 0) checkpoint();
    end
    while (hold_left > 0) send_frame(random_frame('{ACT_NONE}));
    send_frame(random_frame('{ACT_NONE}));
    checkpoint();
  endtask

  task automatic test_messy(input int unsigned count);
    repeat (count) begin
      send_frame(random_frame('{ACT_FLIP_FRAMING}));
      repeat (3) send_frame(random_frame('{ACT_NONE}));
    end
    checkpoint();
  endtask

  task automatic test_reset(input int unsigned count);
    repeat (count) begin
      repeat (3) send_frame(random_frame('{ACT_NONE}));
      checkpoint();
      send_frame(random_frame('{ACT_RESET_RX}));
      // First frame after the receiver's reset
      send_frame(random_frame('{ACT_NONE}));
      checkpoint();
      send_frame(random_frame('{ACT_RESET_TX}));
      send_frame(random_frame('{ACT_NONE}));
      checkpoint();
    end
  endtask

  // Single-copy upsets of the voted registers, forced after a falling edge
  // and released before the rising one, so the flip stays until the copy is
  // next written
  // Widths of the voted control words
  localparam int unsigned RX_CTRL_W = 14;
  localparam int unsigned RX_PHY_CTRL_W = 9;
  localparam int unsigned TX_CTRL_W = 18;
  localparam int unsigned TX_PHY_CTRL_W = 8;
  logic [63:0] upset_value;
  int unsigned upsets = 0;

`define XS_UPSET(CLK, PATH, WIDTH, ERR) \
  begin \
    @(negedge CLK); \
    upset_value = 64'(PATH) ^ (64'(1) << ($urandom % WIDTH)); \
    force PATH = upset_value[WIDTH-1:0]; \
    #(1.0); \
    release PATH; \
    @(posedge CLK); \
    if (ERR !== 1'b1) fail("upset not flagged"); \
    upsets++; \
  end

  task automatic upset_random();
    case ($urandom_range(0, 11))
      0: `XS_UPSET(clk_rx, u_rx.u_ctrl.copy0_q, RX_CTRL_W, rx_tmr_err)
      1: `XS_UPSET(clk_rx, u_rx.u_ctrl.copy1_q, RX_CTRL_W, rx_tmr_err)
      2: `XS_UPSET(clk_rx, u_rx.u_ctrl.copy2_q, RX_CTRL_W, rx_tmr_err)
      3: `XS_UPSET(clk_rx, u_rx.u_phy.u_ctrl.copy0_q, RX_PHY_CTRL_W, rx_tmr_err)
      4: `XS_UPSET(clk_rx, u_rx.u_phy.u_ctrl.copy1_q, RX_PHY_CTRL_W, rx_tmr_err)
      5: `XS_UPSET(clk_rx, u_rx.u_phy.u_ctrl.copy2_q, RX_PHY_CTRL_W, rx_tmr_err)
      6: `XS_UPSET(clk_tx, u_tx.u_ctrl.copy0_q, TX_CTRL_W, tx_tmr_err)
      7: `XS_UPSET(clk_tx, u_tx.u_ctrl.copy1_q, TX_CTRL_W, tx_tmr_err)
      8: `XS_UPSET(clk_tx, u_tx.u_ctrl.copy2_q, TX_CTRL_W, tx_tmr_err)
      9: `XS_UPSET(clk_tx, u_tx.u_phy.u_ctrl.copy0_q, TX_PHY_CTRL_W, tx_tmr_err)
      10: `XS_UPSET(clk_tx, u_tx.u_phy.u_ctrl.copy1_q, TX_PHY_CTRL_W, tx_tmr_err)
      default: `XS_UPSET(clk_tx, u_tx.u_phy.u_ctrl.copy2_q, TX_PHY_CTRL_W, tx_tmr_err)
    endcase
  endtask

  // Clean frames while single copies flip; every frame must still arrive
  task automatic test_upset(input int unsigned count);
    bit traffic_done = 1'b0;
    tmr_watch = 1'b0;
    fork
      begin
        test_clean(count);
        traffic_done = 1'b1;
      end
      while (!traffic_done) begin
        repeat ($urandom_range(20, 200)) @(posedge clk_rx);
        if (!traffic_done) upset_random();
      end
    join
    $display("%0d upsets", upsets);
    if (upsets < count) fail($sformatf("only %0d upsets", upsets));
  endtask

  // Single-copy upsets of the stored header and payload between the byte's
  // store and the strobe. The CRC has already taken those bytes, so only the
  // vote can keep the delivered frame right.
`ifndef TK_XS_FRAME_COPY0
`define TK_XS_FRAME_COPY0 u_rx.u_frame.copy0_q
`endif
`ifndef TK_XS_FRAME_COPY1
`define TK_XS_FRAME_COPY1 u_rx.u_frame.copy1_q
`endif
`ifndef TK_XS_FRAME_COPY2
`define TK_XS_FRAME_COPY2 u_rx.u_frame.copy2_q
`endif

  localparam int unsigned FRAME_W = $bits(xs_frame_t);
  localparam int unsigned PAYLOAD_W = $bits(xs_payload_t);

  logic [FRAME_W-1:0] frame_upset_value;

`define XS_FRAME_UPSET(PATH, BIT) \
  begin \
    frame_upset_value = PATH ^ (FRAME_W'(1) << BIT); \
    force PATH = frame_upset_value; \
    #(1.0); \
    release PATH; \
  end

  task automatic frame_upset_once();
    int unsigned stored;
    int unsigned pick;
    int unsigned bit_index;
    // Inside a frame whose header is stored
    @(posedge clk_rx iff u_rx.ctrl_q.index > 4'd2 && u_rx.ctrl_q.index < 4'd11);
    repeat ($urandom_range(0, 79)) @(posedge clk_rx);
    @(negedge clk_rx);
    if (u_rx.ctrl_q.index < 4'd3) return;
    stored = 8 * (int'(u_rx.ctrl_q.index) - 3);
    if (stored > int'(u_rx.ctrl_q.len) * 8) stored = int'(u_rx.ctrl_q.len) * 8;
    pick = $urandom_range(0, 16 + stored - 1);
    bit_index = (pick < 16) ? PAYLOAD_W + pick : pick - 16;
    case ($urandom_range(0, 2))
      0: `XS_FRAME_UPSET(`TK_XS_FRAME_COPY0, bit_index)
      1: `XS_FRAME_UPSET(`TK_XS_FRAME_COPY1, bit_index)
      default: `XS_FRAME_UPSET(`TK_XS_FRAME_COPY2, bit_index)
    endcase
    @(posedge clk_rx);
    if (rx_tmr_err !== 1'b1) fail($sformatf("frame upset of bit %0d not flagged", bit_index));
    upsets++;
  endtask

  // Clean frames while single copies of the stored header and payload flip;
  // every frame must arrive as sent
  task automatic test_frame_upset(input int unsigned count);
    bit traffic_done = 1'b0;
    tmr_watch = 1'b0;
    fork
      begin
        test_clean(count);
        traffic_done = 1'b1;
      end
      while (!traffic_done) frame_upset_once();
    join_any
    disable fork;
    $display("%0d upsets", upsets);
    if (upsets < count / 2) fail($sformatf("only %0d upsets", upsets));
  endtask

  // Bytes driven by the testbench on the transmitter clock
  task automatic drive_bit(input bit value);
    @(posedge clk_tx);
    tb_line <= value;
    repeat (XS_BIT_CYCLES - 1) @(posedge clk_tx);
  endtask

  task automatic drive_byte(input byte unsigned value);
    drive_bit(1'b0);
    for (int bit_idx = 0; bit_idx < 8; bit_idx++) drive_bit(value[bit_idx]);
    drive_bit(1'b1);
  endtask

  // Idle inserted after one byte of a frame. With equal clocks the start
  // edge comes 3 + idle cycles after the stop-bit decision, so an idle of 10
  // or more cuts the frame.
  task automatic test_gap(input int unsigned count);
    xs_frame_item item;
    byte unsigned data[$];
    item_t items[$];
    item_t one;
    int unsigned cut_after;
    int unsigned idle;
    if (ppm != 0) fail("the gap test needs equal clocks");
    tb_drive = 1'b1;
    repeat (count) begin
      item = new();
      item.make_good();
      item.action = ACT_GAP;
      item.line_bytes(data);
      cut_after = $urandom_range(0, data.size() - 2);
      idle = $urandom_range(0, 3) == 0 ? $urandom_range(0, 20) : $urandom_range(8, 11);
      item.at_byte = cut_after;
      item.at_bit = idle;
      items.delete();
      foreach (data[index]) begin
        one.kind = ITEM_BYTE;
        one.value = data[index];
        items.push_back(one);
        if (index == cut_after && 3 + idle > XS_BYTE_TIMEOUT) begin
          one.kind = ITEM_QUIET;
          items.push_back(one);
        end
      end
      one.kind = ITEM_QUIET;
      items.push_back(one);
      sb.feed(items, item);
      if (verbose) $display("%0t: %s", $realtime, item.describe());
      foreach (data[index]) begin
        drive_byte(data[index]);
        if (index == cut_after) repeat (idle) @(posedge clk_tx);
      end
      repeat (XS_FRAME_GAP + $urandom_range(0, 20)) @(posedge clk_tx);
      if ($urandom_range(0, 39) == 0) checkpoint();
    end
    checkpoint();
    tb_drive = 1'b0;
  endtask

  initial begin
    string test;
    int unsigned seed;
    int unsigned count;
    if (!$value$plusargs("test=%s", test)) test = "clean";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("count=%d", count)) count = 200;
    verbose = $test$plusargs("verbose");
    void'($urandom(seed));
    #1;
    // Latency from the sender's sent cycle to the receiver's valid cycle:
    // the synchronizer's first capture plus 80 times the period difference
    sb = new(RX_PERIOD);
    sb.latency_limit = RX_PERIOD + 80.0 * (RX_PERIOD - tx_period) + 0.001;
    sb.latency_floor = 80.0 * (RX_PERIOD - tx_period) - 0.001;
    wait (tx_clock_on);
    repeat (3) @(posedge clk_rx);
    rst_rx_n = 1'b1;
    @(negedge clk_tx);
    rst_tx_n = 1'b1;
    repeat (3) @(posedge clk_tx);
    check_counts_zero();

    case (test)
      "crc": test_crc();
      "phy": test_phy();
      "clean": test_clean(count);
      "errors": test_errors(count);
      "messy": test_messy(count);
      "reset": test_reset(count);
      "upset": test_upset(count);
      "frame_upset": test_frame_upset(count);
      "gap": test_gap(count);
      default: fail($sformatf("unknown test %s", test));
    endcase

    errors += sb.errors;
    $display("ppm %0d: %0d frames matched", ppm, sb.matched);
    if (sb.latency_max >= sb.latency_min) begin
      $display("latency %0.3f to %0.3f rx cycles", sb.latency_min / RX_PERIOD,
               sb.latency_max / RX_PERIOD);
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule

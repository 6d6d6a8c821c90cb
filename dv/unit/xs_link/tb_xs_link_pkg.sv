// Frame generator, reference receiver and scoreboard of the link testbench
package tb_xs_link_pkg;
  import tk_xs_pkg::*;

  // CRC-16-CCITT from its definition, one message bit at a time
  class xs_crc_model;
    static function bit [15:0] update(bit [15:0] crc, byte unsigned data);
      bit feedback;
      for (int bit_idx = 7; bit_idx >= 0; bit_idx--) begin
        feedback = crc[15] ^ data[bit_idx];
        crc = crc << 1;
        if (feedback) crc = crc ^ 16'h1021;
      end
      return crc;
    endfunction

    static function bit [15:0] over(byte unsigned data[$]);
      bit [15:0] crc;
      crc = 16'hffff;
      foreach (data[index]) crc = update(crc, data[index]);
      return crc;
    endfunction
  endclass

  // What the channel does to one frame
  typedef enum int {
    ACT_NONE,
    ACT_FLIP,
    ACT_DROP,
    ACT_CUT,
    ACT_STUCK_LOW,
    ACT_STUCK_HIGH,
    ACT_GLITCH_BIT,
    ACT_GLITCH_GAP,
    ACT_FLIP_FRAMING,
    ACT_RESET_RX,
    ACT_RESET_TX,
    ACT_GAP
  } action_e;

  // Receiver input at byte level: a byte, a stop bit read low, or a quiet
  // line of more than 12 cycles
  typedef enum int {
    ITEM_BYTE,
    ITEM_FRAMING,
    ITEM_QUIET,
    ITEM_GLITCH
  } item_kind_e;

  typedef struct {
    item_kind_e kind;
    byte unsigned value;
  } item_t;

  class xs_frame_item;
    rand bit [3:0] frame_type;
    rand bit [3:0] seq;
    rand bit [3:0] len;
    rand bit [3:0] role;
    rand byte unsigned payload[9];
    // Channel action and where it lands: byte, bit (0 start, 1 to 8 data,
    // 9 stop) and for a stuck line the number of further frames it spans
    action_e action;
    int unsigned at_byte;
    int unsigned at_bit;
    int unsigned span;
    realtime sent_time;

    function new();
      action = ACT_NONE;
    endfunction

    // A frame the receiver must deliver
    function void make_good();
      frame_type = 4'($urandom_range(1, 5));
      seq = 4'($urandom);
      len = 4'($urandom_range(0, 9));
      role = 4'($urandom_range(0, 5));
      foreach (payload[index]) payload[index] = 8'($urandom);
      // Some payloads carry the SOF value
      if ($urandom_range(0, 3) == 0) payload[$urandom_range(0, 8)] = 8'h7e;
    endfunction

    function int unsigned byte_count();
      return 5 + len;
    endfunction

    // Bytes on the line, from the frame definition
    function void line_bytes(ref byte unsigned data[$]);
      byte unsigned covered[$];
      bit [15:0] crc;
      covered.push_back({frame_type, seq});
      covered.push_back({len, role});
      for (int index = 0; index < len; index++) covered.push_back(payload[index%9]);
      crc = xs_crc_model::over(covered);
      data.delete();
      data.push_back(8'h7e);
      foreach (covered[index]) data.push_back(covered[index]);
      data.push_back(crc[15:8]);
      data.push_back(crc[7:0]);
    endfunction

    function xs_frame_t request();
      xs_frame_t frame;
      frame.header.frame_type = frame_type;
      frame.header.seq = seq;
      frame.header.len = len;
      frame.header.role = role;
      foreach (payload[index]) frame.payload[index] = payload[index];
      return frame;
    endfunction

    function string describe();
      return $sformatf("type %0d seq %0d len %0d role %0d action %s at byte %0d bit %0d",
                       frame_type, seq, len, role, action.name(), at_byte, at_bit);
    endfunction
  endclass

  // Byte-level receiver written from the frame rules
  class xs_rx_model;
    typedef enum int {
      HUNT,
      BODY,
      DISCARD
    } state_e;

    state_e state;
    byte unsigned body[$];
    int unsigned good;
    int unsigned crc_err;
    int unsigned framing_err;
    int unsigned length_err;
    int unsigned type_err;
    int unsigned stray;
    int unsigned glitch;
    xs_frame_t delivered[$];

    function new();
      reset();
    endfunction

    function void reset();
      state = HUNT;
      body.delete();
      clear_counts();
    endfunction

    function void clear_counts();
      good = 0;
      crc_err = 0;
      framing_err = 0;
      length_err = 0;
      type_err = 0;
      stray = 0;
      glitch = 0;
    endfunction

    function void take(item_t item);
      case (item.kind)
        ITEM_GLITCH: glitch++;
        ITEM_QUIET: begin
          if (state == BODY) framing_err++;
          state = HUNT;
        end
        ITEM_FRAMING: begin
          if (state == DISCARD) return;
          framing_err++;
          if (state == BODY) state = DISCARD;
        end
        default: take_byte(item.value);
      endcase
    endfunction

    function void take_byte(byte unsigned value);
      int unsigned len;
      byte unsigned covered[$];
      xs_frame_t frame;
      if (state == DISCARD) return;
      if (state == HUNT) begin
        if (value == 8'h7e) begin
          state = BODY;
          body.delete();
        end else begin
          stray++;
        end
        return;
      end
      body.push_back(value);
      if (body.size() == 2) begin
        len = body[1] >> 4;
        if (len > 9) begin
          length_err++;
          state = DISCARD;
        end else if (!((body[0] >> 4) inside {[1 : 5]}) || (body[1] & 8'h0f) > 5) begin
          type_err++;
          state = DISCARD;
        end
        return;
      end
      if (body.size() < 2) return;
      len = body[1] >> 4;
      if (body.size() < len + 4) return;
      covered = body;
      if (xs_crc_model::over(covered) != 16'h0000) begin
        crc_err++;
        state = DISCARD;
        return;
      end
      frame = '0;
      frame.header.frame_type = body[0][7:4];
      frame.header.seq = body[0][3:0];
      frame.header.len = body[1][7:4];
      frame.header.role = body[1][3:0];
      for (int index = 0; index < len; index++) frame.payload[index] = body[2+index];
      delivered.push_back(frame);
      good++;
      state = HUNT;
    endfunction
  endclass

  // Compares the delivered frames and the counts with the reference receiver
  class xs_scoreboard;
    xs_rx_model model;
    xs_frame_t expected[$];
    xs_frame_item expected_item[$];
    xs_frame_item delivered_item[$];
    realtime delivered_time[$];
    int unsigned errors;
    int unsigned matched;
    int unsigned loose_frames;
    bit loose;
    realtime rx_period;
    realtime latency_min;
    realtime latency_max;
    realtime latency_floor;
    realtime latency_limit;

    function new(realtime rx_period);
      model = new();
      errors = 0;
      matched = 0;
      loose_frames = 0;
      loose = 1'b0;
      this.rx_period = rx_period;
      latency_floor = 0.0;
      latency_limit = 0.0;
      latency_min = 1.0e9;
      latency_max = -1.0e9;
    endfunction

    function void fail(string what);
      errors++;
      $error("%s at %0t", what, $realtime);
    endfunction

    // Items of one frame go to the model before the frame is sent, and every
    // frame that the model delivers is expected from the receiver in order
    function void feed(item_t items[$], xs_frame_item item);
      foreach (items[index]) begin
        model.take(items[index]);
        while (model.delivered.size() > 0) begin
          expected.push_back(model.delivered.pop_front());
          expected_item.push_back(item);
        end
      end
    endfunction

    // A frame whose effect the model cannot tell; the line must be quiet and
    // the receiver hunting before the next one starts
    function void feed_loose(bit counted);
      if (counted) loose_frames++;
      loose = 1'b1;
      model.state = xs_rx_model::HUNT;
    endfunction

    function void delivered(xs_frame_t frame, realtime now);
      if (expected.size() == 0) begin
        fail($sformatf("unexpected frame %p", frame.header));
        return;
      end
      if (frame !== expected[0]) begin
        fail($sformatf("frame %h, expected %h", frame, expected[0]));
      end
      delivered_item.push_back(expected_item[0]);
      delivered_time.push_back(now);
      void'(expected.pop_front());
      void'(expected_item.pop_front());
      matched++;
    endfunction

    // Latency from the start of the sender's sent cycle to the start of the
    // receiver's valid cycle, for frames that left the channel untouched
    function void check_latency();
      realtime latency;
      foreach (delivered_item[index]) begin
        if (delivered_item[index].action inside {ACT_NONE, ACT_GLITCH_BIT, ACT_GLITCH_GAP}) begin
          latency = delivered_time[index] - delivered_item[index].sent_time;
          if (latency < latency_min) latency_min = latency;
          if (latency > latency_max) latency_max = latency;
          if (latency <= latency_floor || latency > latency_limit) begin
            fail($sformatf("latency %0.3f rx cycles", latency / rx_period));
          end
        end
      end
      delivered_item.delete();
      delivered_time.delete();
    endfunction

    // At a quiet point: nothing outstanding and the counts agree
    function void check_counts(xs_counts_t counts);
      int unsigned error_sum;
      if (expected.size() != 0) begin
        fail($sformatf("%0d expected frames never delivered", expected.size()));
        expected.delete();
        expected_item.delete();
      end
      check_latency();
      if (counts.good != 8'(model.good > 255 ? 255 : model.good)) begin
        fail($sformatf("good count %0d, expected %0d", counts.good, model.good));
      end
      if (!loose) begin
        compare_count("crc", counts.crc_err, model.crc_err);
        compare_count("framing", counts.framing_err, model.framing_err);
        compare_count("length", counts.length_err, model.length_err);
        compare_count("type", counts.type_err, model.type_err);
        compare_count("stray", counts.stray, model.stray);
        compare_count("glitch", counts.glitch, model.glitch);
      end else begin
        error_sum = counts.crc_err + counts.framing_err + counts.length_err + counts.type_err +
            counts.stray;
        if (error_sum < model.crc_err + model.framing_err + model.length_err + model.type_err +
            model.stray + loose_frames) begin
          fail($sformatf("error counts %p too low for %0d unpredictable frames", counts,
                         loose_frames));
        end
      end
    endfunction

    function void compare_count(string name, xs_count_t count, int unsigned expected_count);
      if (count != 8'(expected_count > 255 ? 255 : expected_count)) begin
        fail($sformatf("%s count %0d, expected %0d", name, count, expected_count));
      end
    endfunction

    function void clear();
      model.clear_counts();
      loose_frames = 0;
      loose = 1'b0;
    endfunction
  endclass

endpackage

// Self-test of the link model and the receiver model, with test frames in place of controller 0

class tk_xs_test_loopback extends tk_xs_test;

  tk_xs_frame sent[$];
  int unsigned next_seq;
  int unsigned next_set;
  int unsigned next_part;

  function new(tk_xs_env env);
    super.new(env, "loopback");
  endfunction

  // Frames as the transmit schedule of the specification builds them
  function tk_xs_frame make_frame(int unsigned frame_type = 0);
    tk_xs_frame f;
    f = new();
    f.frame_type = frame_type != 0 ? frame_type : $urandom_range(4, 1);
    f.seq = next_seq;
    next_seq = (next_seq + 1) % 16;
    f.role = $urandom_range(5, 0);
    case (f.frame_type)
      XS_STATUS_FRAME: f.len = 3;
      XS_MIRROR_FRAME: f.len = 8;
      XS_OFFER_FRAME: f.len = 4;
      default: f.len = 1;
    endcase
    for (int i = 0; i < f.len; i++) f.payload.push_back(8'($urandom));
    if (f.frame_type == XS_MIRROR_FRAME) begin
      f.role = XS_OWNER;
      f.payload[0] = {4'(next_set), 4'(next_part)};
      next_part++;
      if (next_part == XS_PARTS) begin
        next_part = 0;
        next_set = (next_set + 1) % 16;
      end
    end
    return f;
  endfunction

  task automatic send_bit(bit level);
    repeat (8) begin
      @(posedge env.rif[0].clk);
      env.bif.loop_line <= level;
    end
  endtask

  task automatic send(tk_xs_frame f);
    logic [7:0] bytes[$];
    logic [7:0] covered[$];
    logic [15:0] crc;
    covered.push_back({4'(f.frame_type), 4'(f.seq)});
    covered.push_back({4'(f.len), 4'(f.role)});
    foreach (f.payload[i]) covered.push_back(f.payload[i]);
    crc = tk_xs_crc(covered);
    bytes.push_back(8'(XS_SOF));
    foreach (covered[i]) bytes.push_back(covered[i]);
    bytes.push_back(crc[15:8]);
    bytes.push_back(crc[7:0]);
    foreach (bytes[i]) begin
      send_bit(1'b0);
      for (int b = 0; b < 8; b++) send_bit(bytes[i][b]);
      send_bit(1'b1);
    end
    repeat (16 + $urandom_range(8, 0)) @(posedge env.rif[0].clk);
    sent.push_back(f);
  endtask

  function bit same(tk_xs_frame a, tk_xs_frame b);
    return a.frame_type == b.frame_type && a.seq == b.seq && a.len == b.len && a.role == b.role &&
           a.payload == b.payload;
  endfunction

  // Every delivered frame must be one that was sent, unchanged, and in order
  function int unsigned unmatched(int unsigned from_sent, int unsigned from_rx);
    int unsigned s;
    int unsigned bad;
    s = from_sent;
    for (int r = from_rx; r < env.rx[1].frames.size(); r++) begin
      tk_xs_frame got;
      bit found;
      got = env.rx[1].frames[r];
      found = 1'b0;
      while (s < sent.size() && !found) begin
        found = same(sent[s], got);
        s++;
      end

      // A held frame arrives out of order
      if (!found) begin
        s = from_sent;
        while (s < sent.size() && !found) begin
          found = same(sent[s], got);
          s++;
        end
        s = from_sent;
      end
      if (!found) bad++;
    end
    return bad;
  endfunction

  task automatic phase(string label, int unsigned frames, output int unsigned delivered,
                       output int unsigned dropped, input int unsigned first_type = 0);
    int unsigned sent_before;
    int unsigned rx_before;
    int unsigned good_before;
    int unsigned dropped_before;
    sent_before = sent.size();
    rx_before = env.rx[1].frames.size();
    good_before = env.rx[1].good;
    dropped_before = env.rx[1].dropped_in_frame();
    send(make_frame(first_type));
    repeat (frames - 1) send(make_frame());
    repeat (200) @(posedge env.rif[0].clk);
    delivered = env.rx[1].good - good_before;
    dropped = env.rx[1].dropped_in_frame() - dropped_before;
    sb.measure_max({label, "_unmatched_frames"}, real'(unmatched(sent_before, rx_before)), 0.0, "frames");
    $display("LOOPBACK %s: %0d sent, %0d delivered, %0d dropped", label, frames, delivered, dropped);
  endtask

  virtual task run();
    logic [7:0] vector[$];
    int unsigned delivered;
    int unsigned dropped;
    int unsigned flips;
    int unsigned sets_before;
    realtime late_sent;
    int unsigned late_first;
    bit late_found;
    env.bif.loopback = 1'b1;
    env.wait_us(1.0);

    // CRC-16-CCITT check value of the ASCII digits 1 to 9
    for (int i = 1; i <= 9; i++) vector.push_back(8'h30 + 8'(i));
    sb.check(tk_xs_crc(vector) == 16'h29b1, "crc_check_value", $sformatf("0x%04h", tk_xs_crc(vector)));

    sets_before = env.rx[1].sets_adopted;
    phase("clean", 100, delivered, dropped);
    sb.measure_band("clean_delivered", real'(delivered), 100.0, 100.0, "frames");
    sb.measure_max("clean_errors", real'(env.rx[1].dropped_in_frame() + env.rx[1].stray_bytes +
                   env.rx[1].framing_outside + env.rx[1].glitches), 0.0, "count");
    sb.measure_min("clean_sets_adopted", real'(env.rx[1].sets_adopted - sets_before), 1.0, "sets");

    env.lnk[0].drop_next = 5;
    phase("drop", 40, delivered, dropped);
    sb.measure_band("drop_delivered", real'(delivered), 35.0, 35.0, "frames");
    sb.measure_band("drop_counted", real'(dropped), 0.0, 0.0, "frames");

    env.lnk[0].cut_next = 5;
    phase("cut", 40, delivered, dropped);
    sb.measure_band("cut_delivered", real'(delivered), 35.0, 35.0, "frames");
    sb.measure_band("cut_counted", real'(dropped), 5.0, 5.0, "frames");

    env.lnk[0].corrupt_type = XS_ACCEPT_FRAME;
    env.lnk[0].corrupt_count = 3;
    phase("corrupt", 60, delivered, dropped);
    sb.measure_band("corrupted_frames", real'(env.lnk[0].corrupted), 3.0, 3.0, "frames");
    sb.measure_band("corrupt_delivered", real'(delivered), 57.0, 57.0, "frames");
    sb.measure_band("corrupt_counted", real'(env.rx[1].crc_errors), 3.0, 3.0, "frames");

    // One ACCEPT held back for 30 us: the original is cut, and the frame in whose place it goes is lost
    env.lnk[0].late_type = XS_ACCEPT_FRAME;
    env.lnk[0].late_us = 30.0;
    env.lnk[0].late_count = 1;
    late_first = sent.size();
    phase("late", 40, delivered, dropped, XS_ACCEPT_FRAME);
    late_sent = env.lnk[0].held_start;
    late_found = 1'b0;
    foreach (env.rx[1].frames[i]) begin
      if (same(env.rx[1].frames[i], sent[late_first]) && env.rx[1].frames[i].end_time > late_sent + 30us)
        late_found = 1'b1;
    end
    sb.measure_band("late_frames_replayed", real'(env.lnk[0].delayed), 1.0, 1.0, "frames");
    sb.measure_band("late_delivered", real'(delivered), 39.0, 39.0, "frames");
    sb.check(late_found, "late_accept_arrival", "the held ACCEPT did not arrive 30 us late");
    sb.info("late_hold_us", (env.lnk[0].replay_start - late_sent) / 1us, "us");

    env.lnk[0].ber_ppm = 2000;
    flips = env.lnk[0].flips;
    phase("ber", 200, delivered, dropped);
    env.lnk[0].ber_ppm = 0;
    flips = env.lnk[0].flips - flips;
    sb.info("ber_flips", real'(flips), "bits");
    sb.check(flips > 0, "ber_flips_made", "no bit was flipped");
    sb.measure_max("ber_frames_lost_per_flip", flips > 0 ? real'(200 - delivered) / real'(flips) : 99.0, 2.0,
                   "frames");
    sb.measure_min("ber_frames_lost", real'(200 - delivered), 1.0, "frames");

    env.lnk[0].stuck_level = 1'b0;
    env.lnk[0].stuck_en = 1'b1;
    phase("stuck", 4, delivered, dropped);
    env.lnk[0].stuck_en = 1'b0;
    env.wait_us(1.0);
    sb.measure_band("stuck_delivered", real'(delivered), 0.0, 0.0, "frames");
    phase("after_stuck", 20, delivered, dropped);
    sb.measure_band("after_stuck_delivered", real'(delivered), 20.0, 20.0, "frames");
  endtask

endclass

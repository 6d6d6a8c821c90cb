// Cross-strap frames as a receiver following the link rules sees them

typedef enum int {
  XS_LISTEN = 0,
  XS_STANDBY = 1,
  XS_ARMED = 2,
  XS_CLAIMING = 3,
  XS_OWNER = 4,
  XS_HANDING_OVER = 5
} xs_role_e;

typedef enum int {
  XS_STATUS_FRAME = 1,
  XS_MIRROR_FRAME = 2,
  XS_OFFER_FRAME = 3,
  XS_ACCEPT_FRAME = 4,
  XS_RETIRE_FRAME = 5
} xs_frame_type_e;

localparam int unsigned XS_SOF = 8'h7e;
localparam int unsigned XS_IMAGE_BYTES = 35;
localparam int unsigned XS_PARTS = 5;
localparam realtime XS_IMAGE_AGE = 350us;
localparam int unsigned XS_MAX_LEN = 9;

// CRC-16-CCITT, polynomial 0x1021, initial 0xFFFF, no reflection and no final XOR
function automatic logic [15:0] tk_xs_crc(logic [7:0] bytes[$]);
  logic [15:0] crc;
  crc = 16'hffff;
  foreach (bytes[i]) begin
    crc ^= {bytes[i], 8'h00};
    for (int b = 0; b < 8; b++) crc = crc[15] ? ((crc << 1) ^ 16'h1021) : (crc << 1);
  end
  return crc;
endfunction

class tk_xs_frame;
  int unsigned frame_type;
  int unsigned seq;
  int unsigned len;
  int unsigned role;
  logic [7:0] payload[$];
  realtime end_time;

  function string show();
    return $sformatf("type %0d seq %0d len %0d role %0d", frame_type, seq, len, role);
  endfunction
endclass

// Byte and frame receiver of one link end, one sample per receiver clock cycle
class tk_xs_decoder;

  string name;

  // Byte receiver
  bit prev_level;
  bit in_byte;
  int unsigned sample_index;
  int unsigned ones;
  logic [7:0] data;

  // Frame receiver
  bit in_frame;
  logic [7:0] bytes[$];
  bit waiting_start;
  bit discarding;
  int unsigned since_stop;

  // Counts of frames and errors
  int unsigned good;
  int unsigned crc_errors;
  int unsigned framing_errors;
  int unsigned cut_frames;
  int unsigned header_errors;
  int unsigned role_errors;
  int unsigned stray_bytes;
  int unsigned framing_outside;
  int unsigned glitches;

  // Frames delivered and what follows from them
  tk_xs_frame frames[$];
  realtime last_frame_time;
  int last_role = -1;
  realtime last_heartbeat;
  bit heard_owner;
  tk_xs_frame last_offer;
  tk_xs_frame last_accept;
  realtime role_time[8];

  // Mirror sets: staging, adoption and the adopted image
  bit receiver_owner;
  bit staging;
  int unsigned staging_set;
  int unsigned expected_part;
  logic [7:0] stage_image[XS_IMAGE_BYTES];
  logic [7:0] image[XS_IMAGE_BYTES];
  bit set_valid;

  // Retirements: the sticky mask, the masks since the staged part 0, and
  // the last retirement number
  logic [7:0] sticky;
  logic [7:0] since;
  bit number_valid;
  int unsigned retire_number;
  bit set_valid_known;
  int unsigned adopted_set;
  int unsigned sets_adopted;
  realtime last_adopt_time;

  function new(string name);
    this.name = name;
    reset();
  endfunction

  // A receiver that powers up or leaves reset has seen nothing
  function void reset();
    prev_level = 1'b1;
    in_byte = 1'b0;
    in_frame = 1'b0;
    waiting_start = 1'b0;
    discarding = 1'b0;
    bytes.delete();
    last_frame_time = -1.0e12;
    last_heartbeat = -1.0e12;
    last_role = -1;
    heard_owner = 1'b0;
    foreach (role_time[r]) role_time[r] = -1.0e12;
    staging = 1'b0;
    set_valid = 1'b0;
    set_valid_known = 1'b1;
    last_adopt_time = -1.0e12;
    sticky = '0;
    since = '0;
    number_valid = 1'b0;
  endfunction

  function void clear_counts();
    good = 0;
    crc_errors = 0;
    framing_errors = 0;
    cut_frames = 0;
    header_errors = 0;
    role_errors = 0;
    stray_bytes = 0;
    framing_outside = 0;
    glitches = 0;
    sets_adopted = 0;
  endfunction

  function void step(bit level, realtime now);
    if (set_valid && now - last_adopt_time >= XS_IMAGE_AGE) set_valid = 1'b0;

    // The rest of a dropped frame is discarded until no start edge has come for more than 12 cycles
    if (discarding) begin
      since_stop++;
      if (!in_byte && !(prev_level && !level) && since_stop > 12) discarding = 1'b0;
    end

    if (in_frame && waiting_start) begin
      since_stop++;
      if (!in_byte && prev_level && !level) waiting_start = 1'b0;
      else if (since_stop > 12) begin
        cut_frames++;
        in_frame = 1'b0;
        waiting_start = 1'b0;
      end
    end

    if (!in_byte) begin
      if (prev_level && !level) begin
        in_byte = 1'b1;
        sample_index = 0;
        ones = 0;
      end
    end else begin
      sample_index++;
    end

    if (in_byte) begin
      int unsigned bit_index;
      int unsigned offset;
      bit_index = sample_index / 8;
      offset = sample_index % 8;
      if (offset >= 3 && offset <= 5 && level) ones++;
      if (offset == 5) begin
        if (bit_index == 0) begin
          if (ones >= 2) begin
            glitches++;
            in_byte = 1'b0;
          end
        end else if (bit_index <= 8) begin
          data[bit_index-1] = ones >= 2;
        end else begin
          in_byte = 1'b0;
          byte_done(ones >= 2, now);
        end
        ones = 0;
      end
    end
    prev_level = level;
  endfunction

  function void byte_done(bit stop_ok, realtime now);
    if (discarding) begin
      since_stop = 0;
      return;
    end
    if (!in_frame) begin
      if (!stop_ok) framing_outside++;
      else if (data == XS_SOF) begin
        in_frame = 1'b1;
        bytes.delete();
        waiting_start = 1'b1;
        since_stop = 0;
      end else stray_bytes++;
      return;
    end
    if (!stop_ok) begin
      framing_errors++;
      drop();
      return;
    end
    bytes.push_back(data);
    if (bytes.size() == 2) begin
      if (bytes[1][7:4] > XS_MAX_LEN || bytes[0][7:4] < 1 || bytes[0][7:4] > 5) begin
        header_errors++;
        drop();
        return;
      end
      if (bytes[1][3:0] > 5) begin
        role_errors++;
        drop();
        return;
      end
    end
    if (bytes.size() >= 2 && bytes.size() == 4 + bytes[1][7:4]) begin
      in_frame = 1'b0;
      waiting_start = 1'b0;
      frame_done(now);
      return;
    end
    waiting_start = 1'b1;
    since_stop = 0;
  endfunction

  function void drop();
    in_frame = 1'b0;
    waiting_start = 1'b0;
    discarding = 1'b1;
    since_stop = 0;
  endfunction

  function void frame_done(realtime now);
    logic [7:0] covered[$];
    logic [15:0] crc;
    tk_xs_frame f;
    int unsigned len;
    len = bytes[1][7:4];
    for (int i = 0; i < 2 + len; i++) covered.push_back(bytes[i]);
    crc = tk_xs_crc(covered);
    if (crc != {bytes[2+len], bytes[3+len]}) begin
      crc_errors++;
      drop();
      return;
    end
    good++;
    f = new();
    f.frame_type = bytes[0][7:4];
    f.seq = bytes[0][3:0];
    f.len = len;
    f.role = bytes[1][3:0];
    for (int i = 0; i < len; i++) f.payload.push_back(bytes[2+i]);
    f.end_time = now;
    deliver(f);
  endfunction

  function void deliver(tk_xs_frame f);
    frames.push_back(f);
    if (frames.size() > 256) void'(frames.pop_front());
    last_frame_time = f.end_time;
    last_role = f.role;
    if (f.role < 8) role_time[f.role] = f.end_time;
    if (f.role == XS_OWNER) begin
      last_heartbeat = f.end_time;
      heard_owner = 1'b1;
    end
    if (f.frame_type == XS_OFFER_FRAME) last_offer = f;
    if (f.frame_type == XS_ACCEPT_FRAME) last_accept = f;
    if (!receiver_owner && (f.role == XS_OWNER || f.role == XS_HANDING_OVER) && f.len > 0) begin
      sticky |= f.payload[f.len-1];
      if (f.frame_type == XS_MIRROR_FRAME && f.payload[0][3:0] == 0) since = f.payload[f.len-1];
      else since |= f.payload[f.len-1];
    end
    if (f.frame_type == XS_MIRROR_FRAME) mirror_part(f);
    if (f.frame_type == XS_RETIRE_FRAME) retire(f);
  endfunction

  // A RETIRE with a new number discards a partial set, and every RETIRE
  // replaces the roles, N, demand and phase faults of a valid image
  function void retire(tk_xs_frame f);
    if (receiver_owner || !(f.role == XS_OWNER || f.role == XS_HANDING_OVER)) return;
    if (!number_valid || f.payload[5][3:0] != retire_number) staging = 1'b0;
    number_valid = 1'b1;
    retire_number = f.payload[5][3:0];
    if (set_valid) begin
      image[12] = f.payload[0];
      image[13] = f.payload[1];
      image[14] = f.payload[2];
      image[15][3:0] = f.payload[3][3:0];
      image[16] = f.payload[4];
      image[33][3:0] = f.payload[3][7:4];
    end
  endfunction

  // Five parts in order, one set number, from an OWNER or HANDING_OVER sender
  function void mirror_part(tk_xs_frame f);
    int unsigned set_number;
    int unsigned part;
    if (receiver_owner) begin
      staging = 1'b0;
      return;
    end
    set_number = f.payload[0][7:4];
    part = f.payload[0][3:0];
    if (!(f.role == XS_OWNER || f.role == XS_HANDING_OVER) || part >= XS_PARTS) begin
      staging = 1'b0;
      return;
    end
    if (part == 0) begin
      staging = 1'b1;
      staging_set = set_number;
      expected_part = 0;
    end
    if (!staging || part != expected_part || set_number != staging_set) begin
      staging = 1'b0;
      return;
    end
    for (int i = 0; i < 7; i++) stage_image[7*part+i] = f.payload[1+i];
    expected_part++;
    if (expected_part == XS_PARTS) begin
      image = stage_image;
      sticky = since;
      for (int ch = 0; ch < 8; ch++) begin
        if (image_role_bits(ch) == 3'd6) sticky[ch] = 1'b1;
      end
      set_valid = 1'b1;
      set_valid_known = 1'b1;
      adopted_set = set_number;
      sets_adopted++;
      last_adopt_time = f.end_time;
      staging = 1'b0;
    end
  endfunction

  // While this end owns, the specification does not say what happens to its adopted image
  function void set_receiver_owner(bit owner);
    if (owner && !receiver_owner) set_valid_known = 1'b0;
    if (owner) begin
      since = '0;
      number_valid = 1'b0;
    end
    receiver_owner = owner;
  endfunction

  // The adopted image ages out somewhere in this interval
  function bit ages_between(realtime from, realtime to);
    realtime at;
    at = last_adopt_time + XS_IMAGE_AGE;
    return at >= from && at <= to;
  endfunction

  function int unsigned image_ref_mv();
    return {image[11][1:0], image[10]};
  endfunction

  function int unsigned image_seq_state();
    return image[9][3:1];
  endfunction

  function logic [2:0] image_role_bits(int unsigned ch);
    logic [23:0] roles;
    roles = {image[14], image[13], image[12]};
    return roles[3*ch+:3];
  endfunction

  // The adopted role with the sticky retired mask applied
  function int unsigned image_role(int unsigned ch);
    logic [23:0] roles;
    roles = {image[14], image[13], image[12]};
    return sticky[ch] ? 6 : roles[3*ch+:3];
  endfunction

  // Channel trim of the adopted image, bytes 17 to 29
  function int image_trim(int unsigned ch);
    logic [103:0] trims;
    for (int i = 0; i < 13; i++) trims[8*i+:8] = image[17+i];
    return int'($signed(trims[13*ch+:13]));
  endfunction

  function int unsigned dropped_in_frame();
    return crc_errors + framing_errors + cut_frames + header_errors + role_errors;
  endfunction

endclass

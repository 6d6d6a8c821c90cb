// Cross-strap state mirror
//
// On the owner we snapshot the dynamic state of the other units in a loop-idle
// cycle, keep refreshing it until the scheduler takes part 0, and then send the
// frozen 35-byte image in five MIRROR parts under one set number. On the
// standby we stage the parts of one set in order and adopt the image in one
// cycle when part 4 completes it. All three images carry even parity per byte.
// Retirements travel faster than sets: the owner sends two RETIRE copies, and
// the standby keeps a sticky retired mask from every owner frame, which it
// applies to the image it shows.
module tk_redund_mirror
  import tk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Owner side
    input logic vloop_cfg_idle,
    input vloop_xs_state_t vloop_xs_state,
    input seq_xs_state_t seq_xs_state,
    input pm_xs_state_t pm_xs_state,
    input trim_t [MAX_CH-1:0] bal_xs_trim,
    input logic [3:0] prot_xs_retry,
    input logic [CNT_W-1:0] dpwm_xs_count,
    input logic [15:0] scrub_xs_crc,
    input logic scrub_xs_crc_valid,
    input logic own_mirror_send,
    input logic own_mirror_keep,
    input logic sched_mirror_take,
    input logic sched_mirror_frame_take,
    output xs_part_t mirror_sched_part,
    output xs_part_t mirror_sched_retire,
    output logic [MAX_CH-1:0] mirror_sched_mask,
    output logic [3:0] mirror_own_set_id,
    output logic mirror_own_set_done,
    output logic mirror_own_same,

    // Standby side
    input logic rx_frame_valid,
    input logic [3:0] rx_frame_type,
    input logic [3:0] rx_frame_role,
    input logic [3:0] rx_frame_len,
    input tk_xs_pkg::xs_payload_t rx_frame_payload,
    output xs_mirror_t xs_all_mirror,
    output logic mirror_adopt,
    output logic mirror_peer_frame,
    output logic mirror_set_start,
    output logic mirror_parity_err,
    output logic mirror_tmr_err
);

  localparam int unsigned IMAGE_BYTES = 35;
  localparam int unsigned PART_BYTES = 7;
  localparam int unsigned PARTS = 5;
  localparam int unsigned ROLE_W = $bits(role_e);
  localparam int unsigned TRIM_W = $bits(trim_t);
  localparam logic [3:0] TYPE_MIRROR = 4'd2;
  localparam logic [3:0] TYPE_RETIRE = 4'd5;
  localparam logic [3:0] ROLE_OWNER = 4'd4;
  localparam logic [3:0] ROLE_HANDING_OVER = 4'd5;
  localparam logic [2:0] PART_LAST = 3'(PARTS - 1);

  // An adopted image older than this is dropped. Two discarded sets with
  // their RETIRE and OFFER frames age it to about 340 us, and a stale set
  // number can match again only after 16 sets (1.14 ms).
  localparam int unsigned AGE_W = 15;
  localparam logic [AGE_W-1:0] AGE_LIMIT = AGE_W'(350 * CLK_PER_US);

  typedef logic [IMAGE_BYTES-1:0][7:0] image_t;
  typedef logic [IMAGE_BYTES-1:0] parity_t;

  // Fields compared at the release instant
  typedef struct packed {
    role_e [MAX_CH-1:0] role;
    seq_state_e state;
    logic [MAX_CH-1:0] phase_fault;
    logic [3:0] demand;
    logic skip;
  } compare_t;

  function automatic parity_t parity_of(input image_t image);
    parity_t parity;
    for (int i = 0; i < IMAGE_BYTES; i++) begin
      parity[i] = ^image[i];
    end
    return parity;
  endfunction

  // Image layout
  function automatic image_t pack_image(input vloop_xs_state_t vloop, input seq_xs_state_t seq,
                                        input pm_xs_state_t pm, input trim_t [MAX_CH-1:0] trim,
                                        input logic [3:0] retry, input logic [CNT_W-1:0] count,
                                        input logic [15:0] crc, input logic crc_valid);
    image_t image;
    logic [MAX_CH*ROLE_W-1:0] roles;
    logic [MAX_CH*TRIM_W-1:0] trims;
    for (int ch = 0; ch < MAX_CH; ch++) begin
      roles[ROLE_W*ch+:ROLE_W] = pm.role[ch];
      trims[TRIM_W*ch+:TRIM_W] = trim[ch];
    end
    image = '0;
    {image[2], image[1], image[0]} = vloop.x0;
    {image[5], image[4], image[3]} = vloop.x1;
    {image[8], image[7], image[6]} = vloop.x2;
    image[9] = {pm.skip, seq.trk_en, seq.margin, seq.state, vloop.bank};
    {image[11], image[10]} = {seq.pgood, crc_valid, 4'd0, seq.ref_mv};
    {image[14], image[13], image[12]} = roles;
    image[15] = {retry, pm.n_active};
    image[16] = pm.phase_fault;
    for (int i = 0; i < 13; i++) begin
      image[17+i] = trims[8*i+:8];
    end
    image[30] = count;
    {image[32], image[31]} = crc;
    {image[34], image[33]} = {pm.join_duty, pm.demand};
    return image;
  endfunction

  // Owner: snapshot and send position
  typedef struct packed {
    logic snap_ok;
    logic active;
    logic [2:0] part;
    logic [3:0] set;
  } send_state_t;

  send_state_t send_q;
  send_state_t send_d;
  image_t snap_q;
  parity_t snap_parity_q;
  logic snap_bad;
  logic snap_take;
  logic part_taken;
  logic set_done;
  logic snap_skip;
  logic retire_rise;
  logic [6:0] tmr_err;

  tk_tmr_reg #(
      .W($bits(send_state_t)),
      .RESET('0)
  ) u_send_reg (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(send_d),
      .q(send_q),
      .err(tmr_err[0])
  );

  assign snap_bad   = (parity_of(snap_q) != snap_parity_q) && send_q.snap_ok;
  assign part_taken = sched_mirror_take && mirror_sched_part.valid;
  assign set_done   = part_taken && (send_q.part == PART_LAST);
  assign snap_skip  = own_mirror_send && snap_bad;

  // The snapshot is refreshed in every idle cycle until part 0 goes out,
  // but never in the cycle in which the scheduler takes it
  assign snap_take  = own_mirror_send && !send_q.active && vloop_cfg_idle && !part_taken;

  always_comb begin
    send_d = send_q;
    if (!own_mirror_send) begin
      // A set cut short is given up, so its number is never reused
      send_d.snap_ok = 1'b0;
      send_d.active = 1'b0;
      send_d.part = '0;
      if (send_q.active) begin
        send_d.set = send_q.set + 4'd1;
      end
    end else if (snap_skip) begin
      send_d.snap_ok = 1'b0;
      send_d.active = 1'b0;
      send_d.part = '0;
      if (send_q.active) begin
        send_d.set = send_q.set + 4'd1;
      end
    end else if (set_done) begin
      send_d.snap_ok = 1'b0;
      send_d.active = 1'b0;
      send_d.part = '0;
      send_d.set = send_q.set + 4'd1;
    end else if (part_taken) begin
      send_d.active = 1'b1;
      send_d.part   = send_q.part + 3'd1;
    end else if (snap_take) begin
      send_d.snap_ok = 1'b1;
    end else if (retire_rise && !send_q.active) begin
      // The next part 0 waits for a snapshot that shows the retirement
      send_d.snap_ok = 1'b0;
    end
  end

  image_t live_image;

  assign live_image = pack_image(
      vloop_xs_state,
      seq_xs_state,
      pm_xs_state,
      bal_xs_trim,
      prot_xs_retry,
      dpwm_xs_count,
      scrub_xs_crc,
      scrub_xs_crc_valid
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_q <= '0;
      snap_parity_q <= '0;
    end else if (snap_take) begin
      snap_q <= live_image;
      snap_parity_q <= parity_of(live_image);
    end
  end

  // Part payload
  always_comb begin
    mirror_sched_part.valid = own_mirror_send && send_q.snap_ok && !snap_bad;
    mirror_sched_part.payload = '0;
    mirror_sched_part.payload[0] = {send_q.set, 1'b0, send_q.part};
    for (int i = 0; i < PART_BYTES; i++) begin
      for (int p = 0; p < PARTS; p++) begin
        if (send_q.part == 3'(p)) begin
          mirror_sched_part.payload[1+i] = snap_q[PART_BYTES*p+i];
        end
      end
    end
  end

  // Owner: retirements. A retirement makes a RETIRE due at once and a repeat
  // after one frame of another type, both with the live roles at their take.
  typedef struct packed {
    logic [MAX_CH-1:0] seen;
    logic [3:0] number;
    logic [1:0] copies;
    logic spacer;
  } retire_state_t;

  localparam logic [1:0] RETIRE_COPIES = 2'd2;

  retire_state_t retire_q;
  retire_state_t retire_d;
  logic [MAX_CH-1:0] live_retired;
  logic [MAX_CH*ROLE_W-1:0] live_roles;
  logic retire_due;
  logic retire_taken;

  always_comb begin
    for (int ch = 0; ch < MAX_CH; ch++) begin
      live_retired[ch] = pm_xs_state.role[ch] == ROLE_RETIRED;
      live_roles[ROLE_W*ch+:ROLE_W] = pm_xs_state.role[ch];
    end
  end

  assign retire_rise  = own_mirror_send && ((live_retired & ~retire_q.seen) != '0);
  assign retire_due   = own_mirror_send && (retire_q.copies != '0) && !retire_q.spacer;
  assign retire_taken = sched_mirror_frame_take && retire_due;

  always_comb begin
    retire_d = retire_q;
    retire_d.seen = live_retired;
    if (!own_mirror_send) begin
      retire_d.copies = '0;
      retire_d.spacer = 1'b0;
    end else if (retire_rise) begin
      retire_d.number = retire_q.number + 4'd1;
      retire_d.copies = RETIRE_COPIES;
      retire_d.spacer = 1'b0;
    end else if (retire_taken) begin
      retire_d.copies = retire_q.copies - 2'd1;
      retire_d.spacer = 1'b1;
    end else if (sched_mirror_frame_take) begin
      retire_d.spacer = 1'b0;
    end
  end

  tk_tmr_reg #(
      .W($bits(retire_state_t)),
      .RESET('0)
  ) u_retire_reg (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(retire_d),
      .q(retire_q),
      .err(tmr_err[5])
  );

  always_comb begin
    mirror_sched_retire = '0;
    mirror_sched_retire.valid = retire_due;
    {mirror_sched_retire.payload[2], mirror_sched_retire.payload[1],
     mirror_sched_retire.payload[0]} = live_roles;
    mirror_sched_retire.payload[3] = {pm_xs_state.demand, pm_xs_state.n_active};
    mirror_sched_retire.payload[4] = pm_xs_state.phase_fault;
    mirror_sched_retire.payload[5] = {4'd0, retire_q.number};
  end

  assign mirror_sched_mask = live_retired;

  // Last sent set and its compared fields, frozen while the core keeps them
  typedef struct packed {
    logic [3:0] set;
    compare_t   fields;
  } sent_t;

  sent_t sent_q;
  sent_t sent_d;
  compare_t snap_fields;
  compare_t live_fields;

  logic [MAX_CH*ROLE_W-1:0] snap_roles;

  assign snap_roles = {snap_q[14], snap_q[13], snap_q[12]};

  always_comb begin
    for (int ch = 0; ch < MAX_CH; ch++) begin
      snap_fields.role[ch] = role_e'(snap_roles[ROLE_W*ch+:ROLE_W]);
    end
    snap_fields.phase_fault = snap_q[16];
    snap_fields.state = seq_state_e'(snap_q[9][3:1]);
    snap_fields.demand = snap_q[33][3:0];
    snap_fields.skip = snap_q[9][7];
  end

  assign live_fields.role = pm_xs_state.role;
  assign live_fields.state = seq_xs_state.state;
  assign live_fields.phase_fault = pm_xs_state.phase_fault;
  assign live_fields.demand = pm_xs_state.demand;
  assign live_fields.skip = pm_xs_state.skip;

  always_comb begin
    sent_d = sent_q;
    if (set_done) begin
      sent_d.set = send_q.set;
      if (!own_mirror_keep) begin
        sent_d.fields = snap_fields;
      end
    end
  end

  tk_tmr_reg #(
      .W($bits(sent_t)),
      .RESET('0)
  ) u_sent_reg (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(sent_d),
      .q(sent_q),
      .err(tmr_err[1])
  );

  assign mirror_own_set_id = sent_q.set;
  assign mirror_own_same   = live_fields == sent_q.fields;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mirror_own_set_done <= 1'b0;
    end else begin
      mirror_own_set_done <= set_done;
    end
  end

  // Standby: staging of one set, parts in order
  typedef struct packed {
    logic active;
    logic complete;
    logic [2:0] next_part;
    logic [3:0] set;
  } rx_state_t;

  rx_state_t rx_q;
  rx_state_t rx_d;
  image_t stage_q;
  parity_t stage_parity_q;
  logic rx_mirror;
  logic [3:0] rx_set;
  logic [3:0] rx_part;
  logic rx_store;
  logic stage_bad;

  logic rx_peer;
  logic rx_retire;
  logic retire_new;
  logic [MAX_CH-1:0] rx_mask;

  // Standby: sticky retired mask, the masks collected from the staged set's
  // part 0 on, and the last retirement number taken
  typedef struct packed {
    logic [MAX_CH-1:0] sticky;
    logic [MAX_CH-1:0] since;
    logic number_valid;
    logic [3:0] number;
  } hold_t;

  hold_t hold_q;
  hold_t hold_d;

  assign rx_peer = rx_frame_valid && !own_mirror_send &&
      ((rx_frame_role == ROLE_OWNER) || (rx_frame_role == ROLE_HANDING_OVER));
  assign rx_mirror = rx_peer && (rx_frame_type == TYPE_MIRROR);
  assign rx_retire = rx_peer && (rx_frame_type == TYPE_RETIRE);
  assign rx_set = rx_frame_payload[0][7:4];
  assign rx_part = rx_frame_payload[0][3:0];
  assign retire_new = rx_retire &&
      (!hold_q.number_valid || (rx_frame_payload[5][3:0] != hold_q.number));

  // An owner's frame ends with its retired mask
  always_comb begin
    rx_mask = '0;
    for (int i = 0; i < tk_xs_pkg::XS_MAX_LEN; i++) begin
      if (rx_frame_len == 4'(i + 1)) begin
        rx_mask = rx_frame_payload[i];
      end
    end
  end

  always_comb begin
    rx_d = rx_q;
    rx_d.complete = 1'b0;
    rx_store = 1'b0;
    if (own_mirror_send) begin
      rx_d.active = 1'b0;
    end else if (rx_mirror) begin
      if (rx_part == 4'd0) begin
        rx_store = 1'b1;
        rx_d.active = 1'b1;
        rx_d.next_part = 3'd1;
        rx_d.set = rx_set;
      end else if (rx_q.active && (rx_part == {1'b0, rx_q.next_part}) && (rx_set == rx_q.set)) begin
        rx_store = 1'b1;
        rx_d.next_part = rx_q.next_part + 3'd1;
        if (rx_q.next_part == PART_LAST) begin
          rx_d.active   = 1'b0;
          rx_d.complete = 1'b1;
        end
      end else begin
        // A missing part, a part out of order or a new set number
        rx_d.active = 1'b0;
      end
    end else if (retire_new) begin
      // A partial set is older than the retirement
      rx_d.active = 1'b0;
    end
  end

  tk_tmr_reg #(
      .W($bits(rx_state_t)),
      .RESET('0)
  ) u_rx_reg (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(rx_d),
      .q(rx_q),
      .err(tmr_err[2])
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= '0;
      stage_parity_q <= '0;
    end else if (rx_store) begin
      for (int i = 0; i < PART_BYTES; i++) begin
        for (int p = 0; p < PARTS; p++) begin
          if (rx_part == 4'(p)) begin
            stage_q[PART_BYTES*p+i] <= rx_frame_payload[1+i];
            stage_parity_q[PART_BYTES*p+i] <= ^rx_frame_payload[1+i];
          end
        end
      end
    end
  end

  assign stage_bad = parity_of(stage_q) != stage_parity_q;

  // Adoption in the cycle after part 4
  typedef struct packed {
    logic valid;
    logic [3:0] set;
  } adopted_t;

  adopted_t adopted_q;
  adopted_t adopted_d;
  logic [AGE_W-1:0] age_q;
  logic [AGE_W-1:0] age_d;
  image_t image_q;
  parity_t image_parity_q;
  logic adopt;
  logic image_bad;
  logic parity_err;

  assign adopt = rx_q.complete && !own_mirror_send && !stage_bad;
  assign image_bad = adopted_q.valid && (parity_of(image_q) != image_parity_q);

  always_comb begin
    adopted_d = adopted_q;
    if (adopt) begin
      adopted_d.valid = 1'b1;
      adopted_d.set   = rx_q.set;
    end else if (image_bad || (age_q >= AGE_LIMIT)) begin
      adopted_d.valid = 1'b0;
    end
  end

  always_comb begin
    if (adopt || !adopted_q.valid) begin
      age_d = '0;
    end else if (age_q < AGE_LIMIT) begin
      age_d = age_q + AGE_W'(1);
    end else begin
      age_d = age_q;
    end
  end

  tk_tmr_reg #(
      .W($bits(adopted_t)),
      .RESET('0)
  ) u_adopted_reg (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(adopted_d),
      .q(adopted_q),
      .err(tmr_err[3])
  );

  tk_tmr_reg #(
      .W(AGE_W),
      .RESET('0)
  ) u_age_reg (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(age_d),
      .q(age_q),
      .err(tmr_err[4])
  );

  // Sticky mask. While we send sets it follows our own roles. Otherwise every
  // owner frame adds its mask, and an adoption keeps only the channels that
  // the set's snapshot or a frame from its part 0 on shows retired.
  logic [MAX_CH*ROLE_W-1:0] stage_roles;
  logic [MAX_CH-1:0] stage_retired;

  assign stage_roles = {stage_q[14], stage_q[13], stage_q[12]};

  always_comb begin
    for (int ch = 0; ch < MAX_CH; ch++) begin
      stage_retired[ch] = role_e'(stage_roles[ROLE_W*ch+:ROLE_W]) == ROLE_RETIRED;
    end
  end

  always_comb begin
    hold_d = hold_q;
    if (own_mirror_send) begin
      hold_d.sticky = live_retired;
      hold_d.since = '0;
      hold_d.number_valid = 1'b0;
    end else begin
      if (adopt) begin
        hold_d.sticky = stage_retired | hold_q.since;
      end
      if (rx_peer) begin
        hold_d.sticky = hold_d.sticky | rx_mask;
        hold_d.since  = (rx_mirror && rx_part == 4'd0) ? rx_mask : (hold_q.since | rx_mask);
      end
      if (retire_new) begin
        hold_d.number_valid = 1'b1;
        hold_d.number = rx_frame_payload[5][3:0];
      end
    end
  end

  tk_tmr_reg #(
      .W($bits(hold_t)),
      .RESET('0)
  ) u_hold_reg (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .d(hold_d),
      .q(hold_q),
      .err(tmr_err[6])
  );

  // A RETIRE replaces the roles, N, demand and phase faults of a valid image
  // in one cycle. The parity bits follow the bytes' change, so that an
  // earlier upset in a replaced byte stays visible.
  localparam int unsigned BYTE_ROLES = 12;
  localparam int unsigned BYTE_COUNTS = 15;
  localparam int unsigned BYTE_FAULTS = 16;
  localparam int unsigned BYTE_DEMAND = 33;

  logic patch;
  image_t patch_base;
  parity_t patch_base_parity;
  image_t patched;
  parity_t patched_parity;

  // A RETIRE in the adoption cycle itself applies to the image adopted
  assign patch = rx_retire && (adopted_q.valid || adopt);
  assign patch_base = adopt ? stage_q : image_q;
  assign patch_base_parity = adopt ? stage_parity_q : image_parity_q;

  always_comb begin
    patched = patch_base;
    patched[BYTE_ROLES] = rx_frame_payload[0];
    patched[BYTE_ROLES+1] = rx_frame_payload[1];
    patched[BYTE_ROLES+2] = rx_frame_payload[2];
    patched[BYTE_COUNTS][3:0] = rx_frame_payload[3][3:0];
    patched[BYTE_FAULTS] = rx_frame_payload[4];
    patched[BYTE_DEMAND][3:0] = rx_frame_payload[3][7:4];
    for (int i = 0; i < IMAGE_BYTES; i++) begin
      patched_parity[i] = patch_base_parity[i] ^ (^(patch_base[i] ^ patched[i]));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      image_q <= '0;
      image_parity_q <= '0;
    end else if (patch) begin
      image_q <= patched;
      image_parity_q <= patched_parity;
    end else if (adopt) begin
      image_q <= stage_q;
      image_parity_q <= stage_parity_q;
    end
  end

  // A bad snapshot, a bad staged set and a bad adopted image are all reported
  assign parity_err = snap_skip || (rx_q.complete && stage_bad) || image_bad;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mirror_adopt <= 1'b0;
      mirror_parity_err <= 1'b0;
      mirror_tmr_err <= 1'b0;
    end else begin
      mirror_adopt <= adopt;
      mirror_parity_err <= parity_err;
      mirror_tmr_err <= |tmr_err;
    end
  end

  // Owner frames for the loop's x0 marks. The owner snapshots right after
  // the frame before part 0 has left.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mirror_peer_frame <= 1'b0;
      mirror_set_start  <= 1'b0;
    end else begin
      mirror_peer_frame <= rx_peer;
      mirror_set_start  <= rx_mirror && (rx_part == 4'd0);
    end
  end

  // Adopted image
  logic [MAX_CH*ROLE_W-1:0] image_roles;
  logic [MAX_CH*TRIM_W-1:0] image_trims;
  logic [4:0] demand_sum;
  logic [3:0] demand_shown;

  assign image_roles = {image_q[14], image_q[13], image_q[12]};

  // A channel that the sticky mask retires while the image still shows it
  // powered owes the spare that its retirement woke on the owner
  always_comb begin
    role_e role;
    demand_sum = 5'(image_q[33][3:0]);
    for (int ch = 0; ch < MAX_CH; ch++) begin
      role = role_e'(image_roles[ROLE_W*ch+:ROLE_W]);
      if (hold_q.sticky[ch] && (role inside {ROLE_WAKING, ROLE_JOINING, ROLE_ACTIVE, ROLE_SHED})) begin
        demand_sum = demand_sum + 5'd1;
      end
    end
    demand_shown = demand_sum[4] ? 4'hf : demand_sum[3:0];
  end

  always_comb begin
    for (int i = 0; i < 13; i++) begin
      image_trims[8*i+:8] = image_q[17+i];
    end
  end

  always_comb begin
    xs_all_mirror.set_valid = adopted_q.valid;
    xs_all_mirror.set_id = adopted_q.set;
    xs_all_mirror.vloop.x0 = {image_q[2], image_q[1], image_q[0]};
    xs_all_mirror.vloop.x1 = {image_q[5], image_q[4], image_q[3]};
    xs_all_mirror.vloop.x2 = {image_q[8], image_q[7], image_q[6]};
    xs_all_mirror.vloop.bank = image_q[9][0];
    xs_all_mirror.seq.state = seq_state_e'(image_q[9][3:1]);
    xs_all_mirror.seq.margin = margin_e'(image_q[9][5:4]);
    xs_all_mirror.seq.trk_en = image_q[9][6];
    xs_all_mirror.seq.ref_mv = {image_q[11][1:0], image_q[10]};
    xs_all_mirror.seq.pgood = image_q[11][7];
    for (int ch = 0; ch < MAX_CH; ch++) begin
      xs_all_mirror.pm.role[ch] = hold_q.sticky[ch] ? ROLE_RETIRED :
          role_e'(image_roles[ROLE_W*ch+:ROLE_W]);
      xs_all_mirror.trim[ch] = image_trims[TRIM_W*ch+:TRIM_W];
    end
    xs_all_mirror.pm.n_active = image_q[15][3:0];
    xs_all_mirror.pm.phase_fault = image_q[16] | hold_q.sticky;
    xs_all_mirror.retired = hold_q.sticky;
    xs_all_mirror.pm.skip = image_q[9][7];
    xs_all_mirror.pm.demand = demand_shown;
    xs_all_mirror.pm.join_duty = {image_q[34], image_q[33][7:4]};
    xs_all_mirror.retry = image_q[15][7:4];
    xs_all_mirror.dpwm_count = image_q[30];
    xs_all_mirror.cfg_crc = {image_q[32], image_q[31]};
    xs_all_mirror.cfg_crc_valid = image_q[11][6];
  end

endmodule

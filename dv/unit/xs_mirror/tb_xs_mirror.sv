// Unit testbench for the cross-strap state mirror
`timescale 1ns / 1ps

package tb_xs_mirror_pkg;
  import tk_pkg::*;

  typedef logic [34:0][7:0] image_t;

  // Live state of the owner's units
  typedef struct {
    vloop_xs_state_t vloop;
    seq_xs_state_t seq;
    pm_xs_state_t pm;
    trim_t [MAX_CH-1:0] trim;
    logic [3:0] retry;
    logic [CNT_W-1:0] count;
    logic [15:0] crc;
    logic crc_valid;
  } live_t;

  // A frame on the link, with the serial number of the set it came from
  typedef struct {
    logic [3:0] kind;
    logic [3:0] role;
    logic [3:0] len;
    logic [8:0][7:0] payload;
    int serial;
  } frame_t;

  function automatic logic [MAX_CH-1:0] retired_of(pm_xs_state_t pm);
    logic [MAX_CH-1:0] mask;
    for (int ch = 0; ch < MAX_CH; ch++) mask[ch] = pm.role[ch] == ROLE_RETIRED;
    return mask;
  endfunction

  // The mask that an owner's frame ends with
  function automatic logic [MAX_CH-1:0] mask_of(frame_t frame);
    if (!(frame.role inside {4'd4, 4'd5}) || frame.len == 0) return '0;
    return frame.payload[frame.len-1];
  endfunction

  class xs_state_gen;
    live_t state;
    logic [MAX_CH-1:0] retired;
    int retire_permille;

    function new();
      retired = '0;
      retire_permille = 1;
    endfunction

    function automatic logic [31:0] word();
      return $urandom();
    endfunction

    function void randomize_all();
      state.vloop.x0   = 24'(word());
      state.vloop.x1   = 24'(word());
      state.vloop.x2   = 24'(word());
      state.vloop.bank = 1'(word());
      state.seq.state  = seq_state_e'(3'(word()));
      state.seq.ref_mv = 10'(word());
      state.seq.margin = margin_e'($urandom_range(2, 0));
      state.seq.trk_en = 1'(word());
      state.seq.pgood  = 1'(word());
      // Retirements come and go rarely, so that sets still complete
      if ($urandom_range(999, 0) < retire_permille) retired[$urandom_range(MAX_CH - 1, 0)] ^= 1'b1;
      for (int ch = 0; ch < MAX_CH; ch++) begin
        state.pm.role[ch] = retired[ch] ? ROLE_RETIRED : role_e'($urandom_range(5, 0));
        state.trim[ch] = 13'(word());
      end
      state.pm.n_active = 4'($urandom_range(8, 0));
      state.pm.phase_fault = 8'(word());
      state.pm.skip = 1'(word());
      state.pm.demand = 4'(word());
      state.pm.join_duty = 12'(word());
      state.retry = 4'(word());
      state.count = 8'(word());
      state.crc = 16'(word());
      state.crc_valid = 1'(word());
    endfunction

    // Byte layout of the image, written from the table of the specification
    function automatic image_t pack(live_t s);
      image_t image;
      logic [23:0] roles;
      logic [103:0] trims;
      image = '0;
      for (int b = 0; b < 3; b++) begin
        image[b]   = s.vloop.x0[8*b+:8];
        image[3+b] = s.vloop.x1[8*b+:8];
        image[6+b] = s.vloop.x2[8*b+:8];
      end
      image[9][0] = s.vloop.bank;
      image[9][3:1] = s.seq.state;
      image[9][5:4] = s.seq.margin;
      image[9][6] = s.seq.trk_en;
      image[9][7] = s.pm.skip;
      image[10] = s.seq.ref_mv[7:0];
      image[11][1:0] = s.seq.ref_mv[9:8];
      image[11][6] = s.crc_valid;
      image[11][7] = s.seq.pgood;
      for (int ch = 0; ch < 8; ch++) begin
        roles[3*ch+:3]   = s.pm.role[ch];
        trims[13*ch+:13] = s.trim[ch];
      end
      for (int b = 0; b < 3; b++) image[12+b] = roles[8*b+:8];
      image[15] = {s.retry, s.pm.n_active};
      image[16] = s.pm.phase_fault;
      for (int b = 0; b < 13; b++) image[17+b] = trims[8*b+:8];
      image[30] = s.count;
      image[31] = s.crc[7:0];
      image[32] = s.crc[15:8];
      image[33] = {s.pm.join_duty[3:0], s.pm.demand};
      image[34] = s.pm.join_duty[11:4];
      return image;
    endfunction
  endclass

  // Link between the twins: fixed latency, drops, swaps of neighbours,
  // duplicates and frames of other kinds or roles
  class xs_link;
    int latency;
    int drop_pct;
    int swap_pct;
    int dup_pct;
    int foreign_pct;
    frame_t queue[$];
    longint due[$];
    int sent;
    int dropped;
    int swapped;
    int duplicated;
    int foreign;

    function new();
      latency = 30;
      drop_pct = 0;
      swap_pct = 0;
      dup_pct = 0;
      foreign_pct = 0;
    endfunction

    function void push(frame_t frame, longint now);
      frame_t extra;
      sent++;
      if ($urandom_range(99, 0) < foreign_pct) begin
        extra = frame;
        extra.serial = -1;
        if ($urandom_range(1, 0) == 0) begin
          extra.kind = 4'($urandom_range(4, 1));
          if (extra.kind == 4'd2) extra.kind = 4'd3;
        end else begin
          extra.role = 4'($urandom_range(3, 0));
        end
        queue.push_back(extra);
        due.push_back(now + latency / 2);
        foreign++;
      end
      if ($urandom_range(99, 0) < drop_pct) begin
        dropped++;
        return;
      end
      queue.push_back(frame);
      due.push_back(now + latency);
      if ($urandom_range(99, 0) < dup_pct) begin
        queue.push_back(frame);
        due.push_back(now + latency + 3);
        duplicated++;
      end
      if (queue.size() >= 2 && $urandom_range(99, 0) < swap_pct) begin
        frame_t last;
        last = queue[queue.size()-1];
        queue[queue.size()-1] = queue[queue.size()-2];
        queue[queue.size()-2] = last;
        swapped++;
      end
    endfunction

    function bit pop(longint now, output frame_t frame);
      if (due.size() == 0 || due[0] > now) return 1'b0;
      frame = queue.pop_front();
      void'(due.pop_front());
      return 1'b1;
    endfunction
  endclass

  // Expected images by set serial, and the receiver rule of the standby
  class xs_scoreboard;
    live_t snapshots[int];
    int set_of[int];
    bit active;
    int next_part;
    int set_id;
    int serials[5];
    bit number_valid;
    logic [3:0] number;

    function void start();
      active = 1'b0;
    endfunction

    // Returns the serial of a set that a delivered frame completes, or -1
    function int receive(frame_t frame, output bit mixed);
      int part;
      int set;
      mixed = 1'b0;
      if (frame.kind == 4'd5 && frame.role inside {4'd4, 4'd5}) begin
        if (!number_valid || frame.payload[5][3:0] != number) active = 1'b0;
        number_valid = 1'b1;
        number = frame.payload[5][3:0];
        return -1;
      end
      if (frame.kind != 4'd2 || !(frame.role inside {4'd4, 4'd5})) return -1;
      part = int'(frame.payload[0][3:0]);
      set  = int'(frame.payload[0][7:4]);
      if (part == 0) begin
        active = 1'b1;
        next_part = 1;
        set_id = set;
        serials[0] = frame.serial;
      end else if (active && part == next_part && set == set_id) begin
        serials[part] = frame.serial;
        next_part++;
        if (part == 4) begin
          active = 1'b0;
          for (int p = 1; p < 5; p++) if (serials[p] != serials[0]) mixed = 1'b1;
          return serials[0];
        end
      end else begin
        active = 1'b0;
      end
      return -1;
    endfunction

    function xs_mirror_t expected(int serial);
      xs_mirror_t image;
      live_t s;
      s = snapshots[serial];
      image.set_valid = 1'b1;
      image.set_id = 4'(set_of[serial]);
      image.vloop = s.vloop;
      image.seq = s.seq;
      image.pm = s.pm;
      image.retry = s.retry;
      image.trim = s.trim;
      image.dpwm_count = s.count;
      image.cfg_crc = s.crc;
      image.cfg_crc_valid = s.crc_valid;
      return image;
    endfunction
  endclass

endpackage

module tb_xs_mirror;
  import tk_pkg::*;
  import tb_xs_mirror_pkg::*;

  localparam longint WATCHDOG = 400_000;
  localparam int FRAME_CYCLES = 40;
  localparam int AGE_LIMIT = 350 * CLK_PER_US;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #6.25 clk = ~clk;

  // Owner side
  logic idle;
  live_t live;
  logic owner_send;
  logic owner_keep;
  logic take;
  logic take_retire;
  xs_part_t part;
  xs_part_t owner_retire;
  logic [MAX_CH-1:0] owner_mask;
  logic [3:0] owner_set_id;
  logic owner_set_done;
  logic owner_same;
  xs_mirror_t owner_mirror;
  logic owner_adopt;
  logic owner_parity_err;
  logic owner_tmr_err;

  // Standby side
  logic standby_send;
  logic rx_valid;
  logic [3:0] rx_type;
  logic [3:0] rx_role;
  logic [3:0] rx_len;
  logic [8:0][7:0] rx_payload;
  xs_part_t standby_part;
  xs_part_t standby_retire;
  logic [MAX_CH-1:0] standby_mask;
  logic [3:0] standby_set_id;
  logic standby_set_done;
  logic standby_same;
  xs_mirror_t mirror;
  logic adopt;
  logic peer_frame;
  logic set_start;
  logic parity_err;
  logic tmr_err;

  tk_redund_mirror u_owner (
      .clk(clk),
      .rst_n(rst_n),
      .vloop_cfg_idle(idle),
      .vloop_xs_state(live.vloop),
      .seq_xs_state(live.seq),
      .pm_xs_state(live.pm),
      .bal_xs_trim(live.trim),
      .prot_xs_retry(live.retry),
      .dpwm_xs_count(live.count),
      .scrub_xs_crc(live.crc),
      .scrub_xs_crc_valid(live.crc_valid),
      .own_mirror_send(owner_send),
      .own_mirror_keep(owner_keep),
      .sched_mirror_take(take),
      .sched_mirror_frame_take(take || take_retire),
      .mirror_sched_part(part),
      .mirror_sched_retire(owner_retire),
      .mirror_sched_mask(owner_mask),
      .mirror_own_set_id(owner_set_id),
      .mirror_own_set_done(owner_set_done),
      .mirror_own_same(owner_same),
      .rx_frame_valid(rx_valid),
      .rx_frame_type(rx_type),
      .rx_frame_role(rx_role),
      .rx_frame_len(rx_len),
      .rx_frame_payload(rx_payload),
      .xs_all_mirror(owner_mirror),
      .mirror_adopt(owner_adopt),
      .mirror_peer_frame(),
      .mirror_set_start(),
      .mirror_parity_err(owner_parity_err),
      .mirror_tmr_err(owner_tmr_err)
  );

  tk_redund_mirror u_standby (
      .clk(clk),
      .rst_n(rst_n),
      .vloop_cfg_idle(idle),
      .vloop_xs_state(live.vloop),
      .seq_xs_state(live.seq),
      .pm_xs_state(live.pm),
      .bal_xs_trim(live.trim),
      .prot_xs_retry(live.retry),
      .dpwm_xs_count(live.count),
      .scrub_xs_crc(live.crc),
      .scrub_xs_crc_valid(live.crc_valid),
      .own_mirror_send(standby_send),
      .own_mirror_keep(1'b0),
      .sched_mirror_take(1'b0),
      .sched_mirror_frame_take(1'b0),
      .mirror_sched_part(standby_part),
      .mirror_sched_retire(standby_retire),
      .mirror_sched_mask(standby_mask),
      .mirror_own_set_id(standby_set_id),
      .mirror_own_set_done(standby_set_done),
      .mirror_own_same(standby_same),
      .rx_frame_valid(rx_valid),
      .rx_frame_type(rx_type),
      .rx_frame_role(rx_role),
      .rx_frame_len(rx_len),
      .rx_frame_payload(rx_payload),
      .xs_all_mirror(mirror),
      .mirror_adopt(adopt),
      .mirror_peer_frame(peer_frame),
      .mirror_set_start(set_start),
      .mirror_parity_err(parity_err),
      .mirror_tmr_err(tmr_err)
  );

  xs_state_gen gen;
  xs_link link;
  xs_scoreboard board;

  int errors;
  longint cycle;
  string test_name;

  function automatic void fail(string msg);
    errors++;
    $error("cycle %0d %s: %s", cycle, test_name, msg);
  endfunction

  // Knobs and counts
  int change_pct;
  int idle_pct;
  bit taking;
  int next_take;
  int take_part;
  int take_set;
  int serial;
  live_t pending_snap;
  bit pending_ok;
  int sets_sent;
  int sets_done;
  int adoptions;
  int expected_adoptions;
  bit peer_due;
  bit start_due;
  int set_starts;
  int owner_skips;
  int standby_parity;
  int adopted_serial;
  longint adopt_due[$];
  int adopt_serial[$];
  bit skip_stage_set;
  bit expect_invalid;
  longint last_adopt_cycle;
  bit kept_valid;
  pm_xs_state_t kept_pm;
  seq_state_e kept_state;
  bit owner_send_prev;

  // Model of the retirement rules: the owner's RETIRE copies, and the
  // standby's sticky mask, its masks since part 0 and the replaced fields
  logic [MAX_CH-1:0] owner_seen;
  logic [3:0] model_number;
  int model_copies;
  bit model_spacer;
  logic [MAX_CH-1:0] model_sticky;
  logic [MAX_CH-1:0] model_since;
  logic [MAX_CH-1:0] since_after;
  logic [MAX_CH-1:0] complete_since[int];
  bit patched;
  pm_xs_state_t patch_pm;
  int retires_sent;
  int retires_taken;

  // Stimulus that must line up with the scheduler is applied by the
  // per-cycle process, so no two processes race on one edge
  typedef enum int {
    ACT_NONE,
    ACT_SEND_ON,
    ACT_SEND_OFF,
    ACT_STANDBY_SEND_ON,
    ACT_STANDBY_SEND_OFF,
    ACT_KEEP_ON,
    ACT_KEEP_OFF,
    ACT_FLIP_SNAP,
    ACT_FLIP_STAGE,
    ACT_FLIP_IMAGE
  } action_e;

  action_e action;
  int action_byte;
  int action_bit;
  int forced;
  bit suppress_take;

  // Fields compared at the release instant, from the specification
  function automatic bit same_fields(live_t s, pm_xs_state_t pm, seq_state_e state);
    return s.pm.role == pm.role && s.seq.state == state && s.pm.phase_fault == pm.phase_fault &&
        s.pm.demand == pm.demand && s.pm.skip == pm.skip;
  endfunction

  // One process per cycle: observe what the last edge produced, then drive
  // the inputs of the next edge
  always @(negedge clk) begin
    if (rst_n) begin
      frame_t frame;
      logic [34:0][7:0] value;
      // A staged upset is held until its set is judged (see ACT_FLIP_STAGE)
      case (forced)
        1: release u_owner.snap_q;
        3: release u_standby.image_q;
        default: ;
      endcase
      if (forced != 2) forced = 0;
      suppress_take = 1'b0;
      cycle++;
      if (cycle > WATCHDOG) $fatal(1, "TEST FAILED: watchdog at cycle %0d", cycle);

      // Owner: RETIRE copies after the edge just passed
      begin
        logic [MAX_CH-1:0] now_retired;
        bit due_before;
        bit any_take;
        now_retired = retired_of(live.pm);
        due_before = owner_send && model_copies != 0 && !model_spacer;
        any_take = take || take_retire;
        if (!owner_send) begin
          model_copies = 0;
          model_spacer = 1'b0;
        end else if ((now_retired & ~owner_seen) != '0) begin
          model_number = model_number + 4'd1;
          model_copies = 2;
          model_spacer = 1'b0;
        end else if (any_take && due_before) begin
          model_copies--;
          model_spacer = 1'b1;
        end else if (any_take) begin
          model_spacer = 1'b0;
        end
        owner_seen = now_retired;
        if (owner_retire.valid !== (owner_send && model_copies != 0 && !model_spacer)) begin
          fail($sformatf("RETIRE due %b, expected %0d copies with spacer %b", owner_retire.valid,
                         model_copies, model_spacer));
        end
        if (owner_mask !== now_retired) fail("owner's retired mask differs from its roles");
      end

      // Standby that sends sets itself: the mask follows its own roles
      if (standby_send) begin
        model_sticky = retired_of(live.pm);
        model_since = '0;
        board.number_valid = 1'b0;
      end

      // Owner: set done and number, compared fields
      if (owner_set_done) begin
        sets_done++;
        if (owner_set_id != 4'(take_set - 1)) begin
          fail($sformatf("set %0d done, expected %0d", owner_set_id, 4'(take_set - 1)));
        end
      end
      if (owner_parity_err) begin
        owner_skips++;
        if (take_part != 0) take_set++;
        take_part = 0;
      end
      if (kept_valid && owner_same != same_fields(live, kept_pm, kept_state)) begin
        fail($sformatf("mirror_own_same %0b against the kept fields", owner_same));
      end
      if (owner_adopt && owner_send_prev) fail("the owner adopted a set while sending");
      owner_send_prev = owner_send;
      if (parity_err) standby_parity++;

      // Standby: adoption exactly when the receiver rule completes a set
      if (adopt_due.size() > 0 && adopt_due[0] == cycle) begin
        int s;
        void'(adopt_due.pop_front());
        s = adopt_serial.pop_front();
        if (skip_stage_set) begin
          skip_stage_set = 1'b0;
          if (forced == 2) begin
            release u_standby.stage_q;
            forced = 0;
          end
          if (adopt) fail("a set with a staging parity error was adopted");
          if (!parity_err) fail("no parity error for a bad staged set");
        end else begin
          if (!adopt) fail($sformatf("set of serial %0d not adopted", s));
          model_sticky = retired_of(board.snapshots[s].pm) | complete_since[s] | since_after;
          patched = 1'b0;
          adopted_serial   = s;
          expect_invalid   = 1'b0;
          last_adopt_cycle = cycle;
        end
      end else if (adopt) begin
        fail("adoption without a complete set");
      end
      if (adopt) adoptions++;

      // Owner frames for the loop's x0 marks, one cycle after the frame
      if (peer_frame !== peer_due || set_start !== start_due) begin
        fail($sformatf("peer_frame %b set_start %b, expected %b %b", peer_frame, set_start, peer_due,
                       start_due));
      end
      if (set_start) set_starts++;

      // Adopted image equal to one snapshot of the owner
      if (mirror.set_valid) begin
        xs_mirror_t want;
        if (adopted_serial < 0 || expect_invalid) begin
          fail("set_valid without a good adopted set");
        end else begin
          want = board.expected(adopted_serial);
          if (patched) begin
            want.pm.role = patch_pm.role;
            want.pm.n_active = patch_pm.n_active;
            want.pm.demand = patch_pm.demand;
            want.pm.phase_fault = patch_pm.phase_fault;
          end
          begin
            int demand;
            demand = int'(want.pm.demand);
            for (int ch = 0; ch < MAX_CH; ch++) begin
              if (model_sticky[ch] && want.pm.role[ch] inside {ROLE_WAKING, ROLE_JOINING,
                                                                ROLE_ACTIVE, ROLE_SHED}) begin
                demand++;
              end
              if (model_sticky[ch]) want.pm.role[ch] = ROLE_RETIRED;
            end
            want.pm.demand = (demand > 15) ? 4'hf : 4'(demand);
          end
          want.pm.phase_fault = want.pm.phase_fault | model_sticky;
          want.retired = model_sticky;
          if (mirror != want) begin
            fail($sformatf("adopted image differs from the snapshot of serial %0d", adopted_serial
                 ));
          end
        end
        if (cycle - last_adopt_cycle > AGE_LIMIT + 1) fail("image older than the age limit");
      end else if (adopted_serial >= 0 && !expect_invalid &&
                   cycle - last_adopt_cycle < AGE_LIMIT - 1) begin
        fail("set_valid low with a fresh adopted set");
      end

      if (mirror.retired !== model_sticky) begin
        fail($sformatf("sticky mask %02h, expected %02h", mirror.retired, model_sticky));
      end

      // Requested stimulus
      case (action)
        ACT_SEND_ON: owner_send = 1'b1;
        ACT_SEND_OFF: begin
          owner_send = 1'b0;
          if (take_part != 0) take_set++;
          take_part = 0;
          pending_ok = 1'b0;
          suppress_take = 1'b1;
        end
        ACT_STANDBY_SEND_ON: begin
          // A set that completes in the coming cycle is no longer adopted
          standby_send = 1'b1;
          if (adopt_due.size() > 0 && adopt_due[0] == cycle + 1) begin
            void'(adopt_due.pop_front());
            void'(adopt_serial.pop_front());
            expected_adoptions--;
          end
        end
        ACT_STANDBY_SEND_OFF: standby_send = 1'b0;
        ACT_KEEP_ON: owner_keep = 1'b1;
        ACT_KEEP_OFF: owner_keep = 1'b0;
        ACT_FLIP_SNAP: begin
          value = u_owner.snap_q;
          value[action_byte][action_bit] = !value[action_byte][action_bit];
          force u_owner.snap_q = value;
          forced = 1;
          suppress_take = 1'b1;
        end
        ACT_FLIP_STAGE: begin
          // Held until the set is judged: on release the simulator keeps the
          // forced value but Verilator goes back to the stored one. The held
          // force also hides the bytes of parts 3 and 4, which can only add
          // parity errors.
          value = u_standby.stage_q;
          value[action_byte][action_bit] = !value[action_byte][action_bit];
          force u_standby.stage_q = value;
          forced = 2;
          skip_stage_set = 1'b1;
        end
        ACT_FLIP_IMAGE: begin
          value = u_standby.image_q;
          value[action_byte][action_bit] = !value[action_byte][action_bit];
          force u_standby.image_q = value;
          forced = 3;
          expect_invalid = 1'b1;
        end
        default: ;
      endcase
      action   = ACT_NONE;

      // Deliver a frame from the link
      rx_valid = 1'b0;
      if (link.pop(cycle, frame)) begin
        bit mixed;
        int done;
        rx_valid = 1'b1;
        rx_type = frame.kind;
        rx_role = frame.role;
        rx_len = frame.len;
        rx_payload = frame.payload;
        if (!standby_send) begin
          logic [MAX_CH-1:0] mask;
          done = board.receive(frame, mixed);
          if (mixed) fail("the frames of two sets completed one set");
          if (done >= 0) begin
            adopt_due.push_back(cycle + 2);
            adopt_serial.push_back(done);
            expected_adoptions++;
          end
          if (frame.role inside {4'd4, 4'd5}) begin
            mask = mask_of(frame);
            model_sticky = model_sticky | mask;
            if (frame.kind == 4'd2 && frame.payload[0][3:0] == 4'd0) model_since = mask;
            else model_since = model_since | mask;
            if (done >= 0) begin
              complete_since[done] = model_since;
              since_after = '0;
            end else begin
              since_after = since_after | mask;
            end
            if (frame.kind == 4'd5) begin
              retires_taken++;
              if (mirror.set_valid) begin
                logic [23:0] roles;
                patched = 1'b1;
                roles = {frame.payload[2], frame.payload[1], frame.payload[0]};
                for (int ch = 0; ch < MAX_CH; ch++) patch_pm.role[ch] = role_e'(roles[3*ch+:3]);
                patch_pm.n_active = frame.payload[3][3:0];
                patch_pm.demand = frame.payload[3][7:4];
                patch_pm.phase_fault = frame.payload[4];
              end
            end
          end
        end else begin
          board.start();
        end
      end
      peer_due = rx_valid && !standby_send && (rx_role == 4'd4 || rx_role == 4'd5);
      start_due = peer_due && rx_type == 4'd2 && rx_payload[0][3:0] == 4'd0;

      // Scheduler: a RETIRE first, else the next part, once the previous
      // frame has gone
      take = 1'b0;
      take_retire = 1'b0;
      if (taking && owner_send && !suppress_take && cycle >= next_take && owner_retire.valid) begin
        logic [23:0] roles;
        take_retire = 1'b1;
        next_take = cycle + FRAME_CYCLES;
        for (int ch = 0; ch < MAX_CH; ch++) roles[3*ch+:3] = live.pm.role[ch];
        if ({owner_retire.payload[2], owner_retire.payload[1], owner_retire.payload[0]} != roles ||
            owner_retire.payload[3] != {live.pm.demand, live.pm.n_active} ||
            owner_retire.payload[4] != live.pm.phase_fault ||
            owner_retire.payload[5] != {4'd0, model_number}) begin
          fail($sformatf("RETIRE payload %h, expected roles %h, counts %02h, faults %02h, number %0d",
                         owner_retire.payload, roles, {live.pm.demand, live.pm.n_active},
                         live.pm.phase_fault, model_number));
        end
        frame.kind = 4'd5;
        frame.role = ($urandom_range(3, 0) == 0) ? 4'd5 : 4'd4;
        frame.len = 4'd7;
        frame.payload = '0;
        for (int i = 0; i < 6; i++) frame.payload[i] = owner_retire.payload[i];
        frame.payload[6] = owner_mask;
        frame.serial = -1;
        link.push(frame, cycle);
        retires_sent++;
      end else if (taking && owner_send && !suppress_take && cycle >= next_take && part.valid) begin
        image_t want;
        take = 1'b1;
        next_take = cycle + FRAME_CYCLES;
        if (take_part == 0) begin
          if (!pending_ok) fail("part 0 offered without a snapshot in an idle cycle");
          serial++;
          board.snapshots[serial] = pending_snap;
          board.set_of[serial] = take_set % 16;
          sets_sent++;
        end
        want = gen.pack(board.snapshots[serial]);
        if (part.payload[0] != {4'(take_set), 4'(take_part)}) begin
          fail($sformatf(
               "part header %02h, expected set %0d part %0d",
               part.payload[0],
               take_set % 16,
               take_part
               ));
        end
        for (int i = 0; i < 7; i++) begin
          if (part.payload[1+i] != want[7*take_part+i]) begin
            fail($sformatf(
                 "set %0d part %0d byte %0d is %02h, expected %02h",
                 take_set % 16,
                 take_part,
                 i,
                 part.payload[1+i],
                 want[7*take_part+i]
                 ));
          end
        end
        frame.kind = 4'd2;
        frame.role = ($urandom_range(3, 0) == 0) ? 4'd5 : 4'd4;
        frame.len = 4'd9;
        frame.payload[7:0] = part.payload;
        frame.payload[8] = owner_mask;
        frame.serial = serial;
        link.push(frame, cycle);
        if (take_part == 4) begin
          take_part = 0;
          take_set++;
          if (!owner_keep) begin
            kept_valid = 1'b1;
            kept_pm = board.snapshots[serial].pm;
            kept_state = board.snapshots[serial].seq.state;
          end
        end else begin
          take_part++;
        end
      end

      // Live state and loop idle for the next edge. The owner refreshes its
      // snapshot in every idle cycle until part 0 leaves, except in the take
      // cycle.
      // The state stays put across a take, so that a frame's mask and RETIRE
      // payload are those seen when the take was decided
      if ($urandom_range(99, 0) < change_pct && !take && !take_retire) gen.randomize_all();
      live = gen.state;
      idle = $urandom_range(99, 0) < idle_pct;
      if (owner_send && take_part == 0 && idle && !take) begin
        pending_snap = live;
        pending_ok   = 1'b1;
      end
      if (take && take_part == 1) pending_ok = 1'b0;
    end
  end

  // Helpers
  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic reset_all();
    rst_n = 1'b0;
    idle = 1'b0;
    owner_send = 1'b0;
    owner_keep = 1'b0;
    standby_send = 1'b0;
    take = 1'b0;
    take_retire = 1'b0;
    rx_valid = 1'b0;
    rx_type = '0;
    rx_role = '0;
    rx_len = '0;
    rx_payload = '0;
    owner_seen = '0;
    model_number = '0;
    model_copies = 0;
    model_spacer = 1'b0;
    model_sticky = '0;
    model_since = '0;
    since_after = '0;
    patched = 1'b0;
    board.number_valid = 1'b0;
    gen.retired = '0;
    gen.randomize_all();
    live = gen.state;
    board.start();
    taking = 1'b1;
    action = ACT_NONE;
    forced = 0;
    owner_send_prev = 1'b0;
    next_take = 0;
    take_part = 0;
    take_set = 0;
    serial = 0;
    pending_ok = 1'b0;
    adopted_serial = -1;
    expect_invalid = 1'b0;
    skip_stage_set = 1'b0;
    kept_valid = 1'b0;
    cycle = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
  endtask

  task automatic request(action_e code, int byte_index = 0, int bit_index = 0);
    action = code;
    action_byte = byte_index;
    action_bit = bit_index;
    while (action != ACT_NONE) @(negedge clk);
  endtask

  task automatic report();
    $display(
        "%s: %0d sets sent, %0d done, %0d adopted of %0d expected, %0d owner skips, %0d standby parity errors",
        test_name, sets_sent, sets_done, adoptions, expected_adoptions, owner_skips,
        standby_parity);
    $display("link: %0d frames, %0d dropped, %0d swapped, %0d duplicated, %0d foreign", link.sent,
             link.dropped, link.swapped, link.duplicated, link.foreign);
    $display("retirements: %0d RETIRE frames sent, %0d taken by the standby", retires_sent,
             retires_taken);
  endtask

  // Scenarios
  task automatic start_sending();
    request(ACT_SEND_ON);
  endtask

  task automatic test_clean();
    // A retirement costs two RETIRE slots and the set in flight, so the
    // count of sets below is taken without one
    gen.retire_permille = 0;
    start_sending();
    wait_cycles(60 * 5 * FRAME_CYCLES);
    if (adoptions < 55) fail($sformatf("only %0d sets adopted on a clean link", adoptions));
    if (adoptions != expected_adoptions) fail("adoptions differ from the receiver rule");
    if (set_starts < adoptions) fail($sformatf("%0d set starts for %0d adoptions", set_starts, adoptions));
    gen.retire_permille = 1;

    // No idle cycle, no snapshot and no part
    idle_pct = 0;
    wait_cycles(6 * FRAME_CYCLES);
    request(ACT_SEND_OFF);
    wait_cycles(3);
    request(ACT_SEND_ON);
    wait_cycles(200);
    if (part.valid) fail("part valid without an idle cycle since sending started");
    idle_pct = 30;
    wait_cycles(20 * 5 * FRAME_CYCLES);
  endtask

  task automatic test_link();
    link.drop_pct = 12;
    link.swap_pct = 8;
    link.dup_pct = 5;
    link.foreign_pct = 10;
    start_sending();
    wait_cycles(300 * 5 * FRAME_CYCLES);
    if (adoptions < 30) fail($sformatf("only %0d sets adopted", adoptions));
    if (adoptions != expected_adoptions) fail("adoptions differ from the receiver rule");
  endtask

  // Standby taking over: it ignores frames while it sends itself
  task automatic test_roles();
    start_sending();
    wait_cycles(10 * 5 * FRAME_CYCLES);
    request(ACT_STANDBY_SEND_ON);
    wait_cycles(10 * 5 * FRAME_CYCLES);
    request(ACT_STANDBY_SEND_OFF);
    wait_cycles(10 * 5 * FRAME_CYCLES);
    if (adoptions < 12) fail($sformatf("only %0d sets adopted", adoptions));
  endtask

  task automatic test_parity();
    start_sending();
    wait_cycles(5 * 5 * FRAME_CYCLES);

    // Snapshot upsets in the middle of a set and while waiting for part 0
    for (int k = 0; k < 6; k++) begin
      int skips;
      skips = owner_skips;
      while (take_part != ((k % 2 == 0) ? 2 : 0) || !u_owner.send_q.snap_ok ||
             next_take < cycle + 5) begin
        @(negedge clk);
      end
      request(ACT_FLIP_SNAP, $urandom_range(34, 0), $urandom_range(7, 0));
      wait_cycles(3);
      if (owner_skips != skips + 1) fail("snapshot parity error not reported");
      wait_cycles(7 * 5 * FRAME_CYCLES);
    end

    // A staged byte upset in the middle of a set
    for (int k = 0; k < 4; k++) begin
      while (!(u_standby.rx_q.active && u_standby.rx_q.next_part == 3)) @(negedge clk);
      request(ACT_FLIP_STAGE, $urandom_range(13, 0), $urandom_range(7, 0));
      wait_cycles(5 * 5 * FRAME_CYCLES);
      if (skip_stage_set) fail("bad staged set never completed");
    end

    // An adopted image upset clears set_valid until the next adoption
    for (int k = 0; k < 4; k++) begin
      int parity_before;
      while (!mirror.set_valid || board.active || adopt_due.size() != 0) @(negedge clk);
      parity_before = standby_parity;
      request(ACT_FLIP_IMAGE, $urandom_range(34, 0), $urandom_range(7, 0));
      wait_cycles(3);
      if (mirror.set_valid) fail("set_valid high with a bad adopted image");
      if (standby_parity != parity_before + 1) fail("adopted image parity error not reported once");
      wait_cycles(5 * 5 * FRAME_CYCLES);
      if (!mirror.set_valid) fail("set_valid not back after the next adoption");
    end
  endtask

  // Release comparison on the kept fields
  task automatic test_keep();
    start_sending();
    wait_cycles(5 * 5 * FRAME_CYCLES);
    change_pct = 0;
    begin
      int done_before;
      done_before = sets_done;
      while (sets_done < done_before + 2) @(negedge clk);
    end
    request(ACT_KEEP_ON);
    wait_cycles(10);
    if (!owner_same) fail("kept fields differ from an unchanged state");
    gen.state.pm.demand = gen.state.pm.demand + 4'd1;
    wait_cycles(3);
    if (owner_same) fail("a demand change not seen");
    gen.state.pm.demand = gen.state.pm.demand - 4'd1;
    gen.state.pm.skip   = !gen.state.pm.skip;
    wait_cycles(3);
    if (owner_same) fail("a mode change not seen");
    gen.state.pm.skip = !gen.state.pm.skip;
    gen.state.pm.role[3] = role_e'((int'(gen.state.pm.role[3]) + 1) % 7);
    wait_cycles(3);
    if (owner_same) fail("a role change not seen");
    change_pct = 30;
    wait_cycles(10 * 5 * FRAME_CYCLES);
    request(ACT_KEEP_OFF);
    wait_cycles(10 * 5 * FRAME_CYCLES);
  endtask

  // An image without a new set ages out, and comes back with the next set
  task automatic test_age();
    // No retirement before the pause, so that a set completes just before it
    gen.retire_permille = 0;
    start_sending();
    wait_cycles(5 * 5 * FRAME_CYCLES);
    taking = 1'b0;
    gen.retire_permille = 1;
    wait_cycles(AGE_LIMIT + 50);
    if (mirror.set_valid) fail("image did not age out");
    if (cycle - last_adopt_cycle > AGE_LIMIT + 60) fail("no adoption before the pause");
    if (standby_parity != 0) fail("ageing reported as a parity error");
    expect_invalid = 1'b1;
    taking = 1'b1;
    wait_cycles(3 * 5 * FRAME_CYCLES);
    if (!mirror.set_valid) fail("no adoption after the pause");
  endtask

  // Flip one random bit of one copy for a single time step
`define XS_MIRROR_FLIP(COPY) \
  begin \
    logic [$bits(COPY)-1:0] value; \
    value = COPY; \
    value[$urandom_range($bits(COPY)-1, 0)] ^= 1'b1; \
    force COPY = value; \
    #1; \
    release COPY; \
  end

  // One-copy upsets in the voted registers of both instances
  task automatic test_upset();
    int flagged;
    start_sending();
    flagged = 0;
    for (int k = 0; k < 40; k++) begin
      wait_cycles($urandom_range(300, 20));
      case (k % 7)
        0: `XS_MIRROR_FLIP(u_owner.u_send_reg.copy1_q)
        1: `XS_MIRROR_FLIP(u_owner.u_sent_reg.copy0_q)
        2: `XS_MIRROR_FLIP(u_standby.u_rx_reg.copy2_q)
        3: `XS_MIRROR_FLIP(u_standby.u_adopted_reg.copy1_q)
        4: `XS_MIRROR_FLIP(u_owner.u_retire_reg.copy2_q)
        5: `XS_MIRROR_FLIP(u_standby.u_hold_reg.copy0_q)
        default: `XS_MIRROR_FLIP(u_standby.u_age_reg.copy0_q)
      endcase
      @(negedge clk);
      if (owner_tmr_err || tmr_err) flagged++;
    end
    wait_cycles(10 * 5 * FRAME_CYCLES);
    if (flagged != 40) fail($sformatf("%0d of 40 upsets flagged", flagged));
    if (owner_skips != 0 || standby_parity != 0)
      fail("an upset in a voted copy changed the mirror");
  endtask

`undef XS_MIRROR_FLIP

  task automatic test_random();
    link.drop_pct = $urandom_range(20, 0);
    link.swap_pct = $urandom_range(10, 0);
    link.dup_pct = $urandom_range(10, 0);
    link.foreign_pct = $urandom_range(20, 0);
    start_sending();
    for (int k = 0; k < 40; k++) begin
      wait_cycles($urandom_range(3000, 100));
      case ($urandom_range(
          5, 0
      ))
        0: begin
          while (!u_owner.send_q.snap_ok || next_take < cycle + 5) @(negedge clk);
          request(ACT_FLIP_SNAP, $urandom_range(34, 0), $urandom_range(7, 0));
        end
        1: begin
          if (mirror.set_valid && !board.active && adopt_due.size() == 0) begin
            request(ACT_FLIP_IMAGE, $urandom_range(34, 0), $urandom_range(7, 0));
          end
        end
        2: begin
          request(ACT_SEND_OFF);
          wait_cycles($urandom_range(400, 1));
          request(ACT_SEND_ON);
        end
        default: idle_pct = $urandom_range(60, 5);
      endcase
    end
    wait_cycles(20 * 5 * FRAME_CYCLES);
    if (adoptions < 20) fail($sformatf("only %0d sets adopted", adoptions));
  endtask

  // Frequent retirements on a lossy link: the sticky mask, the replaced
  // fields and the discarded sets against the model in every cycle
  task automatic test_retire();
    link.drop_pct = 8;
    link.swap_pct = 4;
    link.dup_pct = 4;
    link.foreign_pct = 8;
    gen.retire_permille = 12;
    start_sending();
    for (int k = 0; k < 6; k++) begin
      wait_cycles(30 * 5 * FRAME_CYCLES);
      request(ACT_STANDBY_SEND_ON);
      wait_cycles($urandom_range(400, 20));
      request(ACT_STANDBY_SEND_OFF);
    end
    if (adoptions < 20) fail($sformatf("only %0d sets adopted", adoptions));
    if (retires_taken < 40) fail($sformatf("only %0d RETIRE frames taken", retires_taken));
  endtask

  initial begin
    int seed;
    gen = new();
    link = new();
    board = new();
    errors = 0;
    change_pct = 30;
    idle_pct = 30;
    if (!$value$plusargs("test=%s", test_name)) test_name = "clean";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    reset_all();
    case (test_name)
      "clean": test_clean();
      "link": test_link();
      "roles": test_roles();
      "parity": test_parity();
      "keep": test_keep();
      "age": test_age();
      "upset": test_upset();
      "random": test_random();
      "retire": test_retire();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    wait_cycles(10);
    report();
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "%s failed", test_name);
    end
    $finish;
  end

endmodule

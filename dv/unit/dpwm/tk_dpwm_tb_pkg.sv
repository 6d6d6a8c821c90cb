// Pin monitor and stimulus helpers of the DPWM unit testbench
package tk_dpwm_tb_pkg;

  localparam int LEVEL_TRI = 0;
  localparam int LEVEL_LOW = 1;
  localparam int LEVEL_HIGH = 2;

  typedef struct {
    longint rise;
    int width;
    int lead;
    int trail;
    int gap;
    bit exempt;
  } pulse_t;

  // Seeded xorshift, so every simulator draws the same stimulus
  class tb_random;
    longint unsigned state;

    function new(int unsigned seed);
      state = 64'h9e37_79b9_7f4a_7c15 ^ longint'(seed);
      if (state == 0) begin
        state = 1;
      end
    endfunction

    function int unsigned next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return int'(state[31:0]);
    endfunction

    // Uniform in [low, high]
    function int range(int low, int high);
      if (high <= low) begin
        return low;
      end
      return low + int'(next() % (high - low + 1));
    endfunction
  endclass

  // Measures every pulse, gap and tri-state interval of one channel
  class dpwm_pin_monitor;
    int channel;
    int dead;
    int min_on;
    int min_off;
    int level;
    int high_run;
    int gap_run;
    int tri_run;
    int lead_tri;
    int lead_gap;
    bit after_high;
    bit trail_open;
    longint rise_cycle;
    pulse_t pulses[$];
    int errors;
    int min_width;
    int min_gap;
    int min_lead;
    int min_trail;

    function new(int channel);
      this.channel = channel;
      reset();
    endfunction

    function void reset();
      level = LEVEL_TRI;
      high_run = 0;
      gap_run = 0;
      tri_run = 0;
      after_high = 0;
      trail_open = 0;
      pulses.delete();
      min_width = 1 << 30;
      min_gap   = 1 << 30;
      min_lead  = 1 << 30;
      min_trail = 1 << 30;
    endfunction

    function void fail(longint cycle, string what);
      errors++;
      $error("monitor ch%0d cycle %0d: %s", channel, cycle, what);
    endfunction

    // One call per cycle with the pins of that cycle. cut_recent marks an
    // immediate tri-state cause in this or the previous cycle.
    function void sample (longint cycle, bit pwm, bit en, bit cut_recent);
      int now;
      now = !en ? LEVEL_TRI : (pwm ? LEVEL_HIGH : LEVEL_LOW);
      if (pwm && !en) begin
        fail(cycle, "stage_pwm high while tri-stated");
      end

      // High interval begins
      if (now == LEVEL_HIGH && level != LEVEL_HIGH) begin
        if (gap_run < min_off) begin
          fail(cycle, $sformatf("gap of %0d counts below min_off %0d", gap_run, min_off));
        end
        if (dead > 0 && (level != LEVEL_TRI || tri_run < dead)) begin
          fail(cycle, $sformatf(
               "dead time before high is %0d, needs %0d", (level == LEVEL_TRI) ? tri_run : 0, dead
               ));
        end
        if (trail_open && pulses.size() > 0) begin
          pulses[$].trail = tri_run;
          trail_open = 0;
        end
        rise_cycle = cycle;
        lead_tri   = tri_run;
        lead_gap   = gap_run;
        if (pulses.size() > 0 && gap_run < min_gap) begin
          min_gap = gap_run;
        end
      end

      // High interval ends
      if (now != LEVEL_HIGH && level == LEVEL_HIGH) begin
        pulse_t p;
        p.rise = rise_cycle;
        p.width = high_run;
        p.lead = lead_tri;
        p.gap = lead_gap;
        p.trail = -1;
        p.exempt = cut_recent;
        if (high_run < min_on && !cut_recent) begin
          fail(cycle, $sformatf("high of %0d counts below min_on %0d", high_run, min_on));
        end
        if (now == LEVEL_LOW && dead > 0) begin
          fail(cycle, "low side right after high with no dead time");
        end
        if (!cut_recent && high_run < min_width) begin
          min_width = high_run;
        end
        if (lead_tri < min_lead) begin
          min_lead = lead_tri;
        end
        pulses.push_back(p);
        trail_open = 1;
      end

      // Low side after the trailing tri-state
      if (now == LEVEL_LOW && level == LEVEL_TRI && after_high) begin
        if (tri_run < dead) begin
          fail(cycle, $sformatf("dead time after high is %0d, needs %0d", tri_run, dead));
        end
        if (trail_open && pulses.size() > 0) begin
          pulses[$].trail = tri_run;
          if (tri_run < min_trail) begin
            min_trail = tri_run;
          end
          trail_open = 0;
        end
      end

      // Run lengths
      high_run = (now == LEVEL_HIGH) ? high_run + 1 : 0;
      gap_run  = (now == LEVEL_HIGH) ? 0 : gap_run + 1;
      tri_run  = (now == LEVEL_TRI) ? tri_run + 1 : 0;
      if (now == LEVEL_HIGH) begin
        after_high = 1;
      end else if (now == LEVEL_LOW) begin
        after_high = 0;
      end
      level = now;
    endfunction
  endclass

endpackage

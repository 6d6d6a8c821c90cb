// Top-level tests of the start above target

// A start above target must never lift the output above its pre-biased value
class tk_test_prebias_above extends tk_test;

  function new(tk_env env);
    super.new(env, "prebias_above");
  endfunction

  virtual task run();
    int unsigned prebias_mv;
    real prebias_load_a;
    real took_us;
    real prebias_v;
    if (!$value$plusargs("prebias_mv=%d", prebias_mv)) prebias_mv = 860;
    if (!$value$plusargs("prebias_load_a=%f", prebias_load_a)) prebias_load_a = 0.1;

    env.plant.vout_v = real'(prebias_mv) / 1000.0;
    env.plant.set_load(prebias_load_a, 1000.0);
    env.wait_us(2.0);
    prebias_v = env.plant.vout_v;
    env.vmon.start(env.cycle, 0.0, 10.0, prebias_v);
    start_rail();
    wait_pgood(2000.0, took_us);
    sb.info("prebias_above_start_mv", prebias_v * 1000.0, "mV");
    sb.measure_max("prebias_above_peak_rise_mv", (env.vmon.window_max_v - prebias_v) * 1000.0, 2.0,
                   "mV");
    sb.info("prebias_above_lowest_mv", env.vmon.window_min_v * 1000.0, "mV");
    check_no_faults("prebias_above");
  endtask

endclass

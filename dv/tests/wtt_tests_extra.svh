// =============================================================================
// wtt_tests_extra.svh : servo and periphery tests by name
// =============================================================================

  // With run clear only reports whether the name is known
  task automatic run_extra_test(input string name, input bit run, output bit known);
    /*verilator no_inline_task*/
    known = 1'b1;
    case (name)
      "lock_10km":          if (run) test_lock_10km();
      "lock_full_ratio":    if (run) test_lock_full_ratio();
      "steady_state":       if (run) test_steady_state();
      "holdover_relink":    if (run) test_holdover_relink();
      "master_step_relock": if (run) test_master_step_relock();
      "master_step_bound":  if (run) test_master_step_bound();
      "master_freq_change": if (run) test_master_freq_change();
      "lock_long_interval": if (run) test_lock_long_interval();
      "dac_saturation":     if (run) test_dac_saturation(1'b0);
      "dac_saturation_high": if (run) test_dac_saturation(1'b1);
      "coarse_holdover":    if (run) test_coarse_holdover();
      "freq_lock_kept":     if (run) test_freq_lock_kept();
      "servo_one_lock":     if (run) test_servo_one_lock();
      "marker_bit_error":   if (run) test_marker_bit_error();
      "pps":                if (run) test_pps();
      "events":             if (run) test_events();
      "irq":                if (run) test_irq();
      "reset_each_domain":  if (run) test_reset_each_domain();
      "collisions":         if (run) test_collisions();
      "build_options":      if (run) test_build_options();
      default:              known = 1'b0;
    endcase
  endtask

// =============================================================================
// wtt_tests_reset.svh : reset, reset-window and build-option tests by name
// =============================================================================

  // With run clear only reports whether the name is known
  task automatic run_reset_test(input string name, input bit run, output bit known);
    known = 1'b1;
    case (name)
      default: known = 1'b0;
    endcase
  endtask

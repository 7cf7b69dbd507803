// =============================================================================
// wtt_tests_fault.svh : directed single-fault tests by name
// =============================================================================

  // With run clear only reports whether the name is known
  task automatic run_fault_test(input string name, input bit run, output bit known);
    known = 1'b1;
    case (name)
      default: known = 1'b0;
    endcase
  endtask

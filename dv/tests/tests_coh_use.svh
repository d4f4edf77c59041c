// Shared-extent use case

// Run the checker on recorded event sequences, each with one event corrupted
task automatic test_coh_check_selftest();
  /*verilator no_inline_task*/
  int failures;
  progress("coherence checker self-test");
  failures = coh_self_test();
  if (failures != 0) fail($sformatf("%0d checker self-test scenarios did not end as expected", failures));
endtask

task automatic run_coh_use_test(string name, output bit handled);
  handled = 1;
  case (name)
    "coh_use_selftest": test_coh_check_selftest();
    default: handled = 0;
  endcase
endtask

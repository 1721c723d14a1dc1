// Coherent top-level tests, selected by +test=coh_*
class csw_tests_coh extends csw_test_base;

  function new(csw_env e, virtual csw_clk_if clock, string name, longint test_seed);
    super.new(e, clock, name, test_seed);
  endfunction

  task run_coh_test(string name, output bit found);
    found = 1'b0;
  endtask
endclass

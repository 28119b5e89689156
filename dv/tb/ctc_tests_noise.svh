// ===========================================================================
// ctc_tests_noise.svh : noise monitor and automatic mask tests
// ===========================================================================
class ctc_tests_noise extends ctc_tests_failover;

  function new(virtual ctc_tb_if vif, int n_boards, string test_name);
    super.new(vif, n_boards, test_name);
  endfunction

  virtual task automatic run_more(string name, output bit found);
    super.run_more(name, found);
  endtask

endclass

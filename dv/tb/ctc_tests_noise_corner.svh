// ===========================================================================
// ctc_tests_noise_corner.svh : noise monitor corner cases
// ===========================================================================
class ctc_tests_noise_corner extends ctc_tests_noise;

  function new(virtual ctc_tb_if vif, int n_boards, string test_name);
    super.new(vif, n_boards, test_name);
  endfunction

  virtual task automatic run_more(string name, output bit found);
    super.run_more(name, found);
  endtask

endclass

// ===========================================================================
// ctc_gls_pkg.sv : top-level tests run on the synthesized netlist
// ===========================================================================
package ctc_gls_pkg;
  import ctc_model_pkg::*;
  import ctc_tb_pkg::*;

  class ctc_gls_tests extends ctc_tests;

    function new(virtual ctc_tb_if vif, int n_boards, string test_name);
      super.new(vif, n_boards, test_name);
    endfunction

    task automatic run_gls();
      if (test_name != "cfg_copy_upset") begin
        run();
        return;
      end
      $display("TEST STARTED %s boards=%0d", test_name, n_boards);
      i2c.idle();
      vif.i2c_addr = i2c.address;
      fork
        clock_loop();
      join_none
      test_cfg_copy_upset();
      finish();
      $finish;
    endtask

    // -------------------------------------------------------------------------
    // Copy upsets: one bit of one copy at a time, each repaired by the scrub
    // -------------------------------------------------------------------------
    task automatic copy_flip(int target, int position);
      vif.cfg_flip_target  = target;
      vif.cfg_flip_bit     = position;
      vif.cfg_flip_request = 1'b1;
      while (vif.cfg_flip_request) @(posedge vif.clk);
      model.cfg.scrub_cnt++;
    endtask

    task automatic test_cfg_copy_upset();
      int width;
      max_cycles = 400_000;
      // Configuration vector: 149 bits of globals, then 186 bits per board
      width = 149 + 186 * n_boards;
      if (!this.randomize()) fail("knob randomization failed");
      hits.enable = 0;
      calibrate(k0);
      apply_knobs();
      fc_flush();
      fc_commit_now();
      hits.enable    = 1;
      hits.noise_ppm = 20000;
      hits.track_ppm = 30000;
      l1a_enable     = 1;

      // Bits of PHASE, DEAD_TIME and L1_LATENCY, one in each copy
      wait_crossings(40);
      copy_flip(1, 0);
      wait_crossings(40);
      copy_flip(2, 7);
      wait_crossings(40);
      copy_flip(3, 30);
      wait_crossings(20);
      i2c_check(A_SCRUB_CNT, 1);
      i2c_check(A_ACTIVE | A_PHASE, 7);

      // Then random bits of random copies
      for (int i = 0; i < 6; i++) begin
        wait_crossings($urandom_range(20, 60));
        copy_flip($urandom_range(1, 3), $urandom_range(0, width - 1));
      end
      wait_crossings(20);
      i2c_check(A_SCRUB_CNT, 1);
      i2c_check(A_ACTIVE | A_PHASE, 17);
      drain();
      final_reads();
    endtask

  endclass
endpackage

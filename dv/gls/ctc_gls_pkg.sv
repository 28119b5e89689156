// ===========================================================================
// ctc_gls_pkg.sv : top-level tests run on the synthesized netlist
// ===========================================================================
package ctc_gls_pkg;
  import ctc_model_pkg::*;
  import ctc_tb_pkg::*;

  class ctc_gls_tests extends ctc_tests;
    int copy_width;
    int map_width;

    // Copy width as found in the netlist, and the static bits of the register map
    function new(virtual ctc_tb_if vif, int n_boards, string test_name, int copy_width, int map_width);
      super.new(vif, n_boards, test_name);
      this.copy_width = copy_width;
      this.map_width  = map_width;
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

    // After three fixed flips, every copy bit is flipped once in a random
    // order, each in a copy drawn at random, which makes 906 flips at four
    // boards. +FLIPS=N stops after the first N bits of that order. The run
    // closes by reading the voted value of every static register, and then
    // the final reads.
    task automatic test_cfg_copy_upset();
      int flips;
      int order[$];
      int requested;
      max_cycles = 800_000;
      if (copy_width != map_width)
        fail($sformatf("the netlist's copies hold %0d bits, the register map %0d", copy_width, map_width));
      if (!$value$plusargs("FLIPS=%d", flips)) flips = copy_width;
      if (flips < 1 || flips > copy_width) begin
        fail($sformatf("+FLIPS=%0d is outside 1 to %0d", flips, copy_width));
        flips = copy_width;
      end
      $display("RUN %0d random flips drawn from bits 0 to %0d of a copy", flips, copy_width - 1);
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
      requested      = 0;

      // Bits of PHASE, DEAD_TIME and L1_LATENCY, one in each copy
      wait_crossings(40);
      copy_flip(1, 0);
      wait_crossings(40);
      copy_flip(2, 7);
      wait_crossings(40);
      copy_flip(3, 30);
      requested += 3;
      wait_crossings(20);
      i2c_check(A_SCRUB_CNT, 1);
      i2c_check(A_ACTIVE | A_PHASE, 7);

      // Then each bit once in a random copy
      for (int i = 0; i < copy_width; i++) order.push_back(i);
      order.shuffle();
      for (int i = 0; i < flips; i++) begin
        wait_crossings($urandom_range(10, 30));
        copy_flip($urandom_range(1, 3), order[i]);
        requested++;
        if (i % 100 == 99) i2c_check(A_SCRUB_CNT, 1);
      end
      wait_crossings(20);
      $display("RUN %0d copy flips requested", requested);

      // Voted value of every static register
      i2c_check(A_ACTIVE | A_PHASE, A_R3_BUFFERS - A_PHASE + 1);
      i2c_check(A_ACTIVE | A_TP_DELAY, n_boards);
      i2c_check(A_ACTIVE | A_CH_CFG, 16 * n_boards);
      drain();
      final_reads();
    endtask

  endclass
endpackage

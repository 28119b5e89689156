// ===========================================================================
// tb_gls_ctc.sv : top-level testbench of the synthesized netlist
// ===========================================================================
module tb_gls_ctc;
  import ctc_tb_pkg::*;
  import ctc_gls_pkg::*;

  // The netlist is built at four boards and has no parameter
  localparam int N_BOARDS = 4;
  localparam int N_CH = 16 * N_BOARDS;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  // The cells have no delays, so the netlist's clock is taken 1 ns after the
  // testbench's. Outputs then settle after the testbench has sampled them.
  wire dut_clk;
  assign #1 dut_clk = clk;

  ctc_tb_if vif (.clk(clk));

  // Open-drain SDA: low when either side pulls
  wire sda = ~(vif.sda_drive_low | vif.sda_oe);

  ctc_top dut (
      .clk            (dut_clk),
      .rst_n          (vif.rst_n),
      .i_bc_strobe    (vif.bc_strobe),
      .i_samples      (vif.samples[4*N_CH-1:0]),
      .s_fcmd_valid   (vif.fcmd_valid),
      .s_fcmd_frame   (vif.fcmd_frame),
      .s_fcmd_b_valid (vif.fcmd_b_valid),
      .s_fcmd_b_frame (vif.fcmd_b_frame),
      .i_i2c_addr     (vif.i2c_addr),
      .i_scl          (vif.scl),
      .i_sda          (sda),
      .o_sda_oe       (vif.sda_oe),
      .m_trig_valid   (vif.trig_valid),
      .m_trig_bcid    (vif.trig_bcid),
      .m_trig_count   (vif.trig_count),
      .m_trig_strip   (vif.trig_strip),
      .m_trig_layers  (vif.trig_layers),
      .m_trig_overflow(vif.trig_overflow),
      .m_data         (vif.data),
      .m_data_valid   (vif.data_valid),
      .m_data_last    (vif.data_last),
      .m_data_ready   (vif.data_ready),
      .m_busy         (vif.busy),
      .m_tp_samples   (vif.tp_samples[4*N_BOARDS-1:0])
  );

  `include "copy_flips.svh"

  // ---------------------------------------------------------------------------
  // Configuration copy upsets
  // ---------------------------------------------------------------------------
  // The captured data of one copy bit is forced to the opposite of its next
  // value for one clock edge and released after it, which leaves the flop
  // holding a wrong bit exactly as an upset would. The flop is read before
  // and after, so that a flip that did not land fails.
  logic flip_before;
  logic flip_held;
  logic flip_after;
  logic flip_repaired;

  initial begin
    vif.flip_request     = 1'b0;
    vif.cfg_flip_request = 1'b0;
  end

  always @(negedge clk) begin
    if (vif.flip_request) begin
      $error("level-1 storage upsets are not run on the netlist");
      vif.flip_request = 1'b0;
    end
  end

  always @(negedge clk) begin
    if (vif.cfg_flip_request) begin
      if (vif.cfg_flip_target < 1 || vif.cfg_flip_target > 3 ||
          vif.cfg_flip_bit < 0 || vif.cfg_flip_bit >= COPY_WIDTH) begin
        $error("no configuration copy bit %0d of target %0d in the netlist", vif.cfg_flip_bit,
               vif.cfg_flip_target);
      end else begin
        flip_before = copy_bit_capture(vif.cfg_flip_target, vif.cfg_flip_bit);
        flip_held   = copy_bit_state(vif.cfg_flip_target, vif.cfg_flip_bit);
        if ($isunknown(flip_before) || flip_before !== flip_held) begin
          $error("copy %0d bit %0d is not steady before its flip", vif.cfg_flip_target,
                 vif.cfg_flip_bit);
        end
        copy_bit_force(vif.cfg_flip_target, vif.cfg_flip_bit, ~flip_before);
        @(negedge clk);
        copy_bit_release(vif.cfg_flip_target, vif.cfg_flip_bit);
        flip_after = copy_bit_state(vif.cfg_flip_target, vif.cfg_flip_bit);
        @(negedge clk);
        flip_repaired = copy_bit_state(vif.cfg_flip_target, vif.cfg_flip_bit);
        if (flip_after !== ~flip_before) begin
          $error("copy %0d bit %0d did not flip", vif.cfg_flip_target, vif.cfg_flip_bit);
        end else if (flip_repaired !== flip_before) begin
          $error("copy %0d bit %0d was not repaired one cycle after its flip", vif.cfg_flip_target,
                 vif.cfg_flip_bit);
        end else begin
          $display("FLIP copy %0d bit %0d: flop output %b, then %b, repaired to %b",
                   vif.cfg_flip_target, vif.cfg_flip_bit, flip_before, flip_after, flip_repaired);
        end
      end
      vif.cfg_flip_request = 1'b0;
    end
  end

  initial begin
    string        name;
    ctc_gls_tests test;
    vif.samples = '0;
    if (!$value$plusargs("TEST=%s", name)) name = "smoke";
    test = new(vif, N_BOARDS, name, COPY_WIDTH, MAP_WIDTH);
    test.run_gls();
  end
endmodule

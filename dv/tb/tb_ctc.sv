// ===========================================================================
// tb_ctc.sv : top-level testbench of ctc_top
// ===========================================================================
module tb_ctc #(
    parameter int N_BOARDS = 4
);
  import ctc_tb_pkg::*;

  localparam int N_CH = 16 * N_BOARDS;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  ctc_tb_if vif (.clk(clk));

  // Open-drain SDA: low when either side pulls
  wire sda = ~(vif.sda_drive_low | vif.sda_oe);

  ctc_top #(
      .N_BOARDS(N_BOARDS)
  ) dut (
      .clk            (clk),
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

  // Level-1 storage upsets
  initial vif.flip_request = 1'b0;
  always @(negedge clk) begin
    if (vif.flip_request) begin
      dut.u_l1buf.u_ram.g_array.memory[vif.flip_slot][vif.flip_bit] =
          ~dut.u_l1buf.u_ram.g_array.memory[vif.flip_slot][vif.flip_bit];
      vif.flip_request = 1'b0;
    end
  end

  // Configuration upsets, one-time assignments that the design repairs
  initial vif.cfg_flip_request = 1'b0;
  always @(negedge clk) begin
    if (vif.cfg_flip_request) begin
      case (vif.cfg_flip_target)
        0: dut.u_cfg.u_regs.shadow_reg[vif.cfg_flip_bit] = ~dut.u_cfg.u_regs.shadow_reg[vif.cfg_flip_bit];
        1: dut.u_cfg.u_copy_a.copy_reg[vif.cfg_flip_bit] = ~dut.u_cfg.u_copy_a.copy_reg[vif.cfg_flip_bit];
        2: dut.u_cfg.u_copy_b.copy_reg[vif.cfg_flip_bit] = ~dut.u_cfg.u_copy_b.copy_reg[vif.cfg_flip_bit];
        default:
        dut.u_cfg.u_copy_c.copy_reg[vif.cfg_flip_bit] = ~dut.u_cfg.u_copy_c.copy_reg[vif.cfg_flip_bit];
      endcase
      vif.cfg_flip_request = 1'b0;
    end
  end

  initial vif.cfg_copy_width = $bits(dut.u_cfg.u_copy_a.copy_reg);

  initial begin
    string    name;
    ctc_tests_readout_i2c test;
    vif.samples    = '0;
    if (!$value$plusargs("TEST=%s", name)) name = "smoke";
    test = new(vif, N_BOARDS, name);
    test.run();
  end

  // Copy A is read only on request. A continuous assignment of it nearly
  // doubled the simulator's CPU time at 16 boards. The block stands last so
  // that the processes above keep their random seeds.
  always @(posedge vif.cfg_copy_request) begin
    vif.cfg_copy_a = 4096'(dut.u_cfg.u_copy_a.copy_reg);
    vif.cfg_copy_request = 1'b0;
  end

  // Gap-setting upsets in the test-pulse generator. The copies are read
  // before and just after the flip, and again one time unit after the next
  // rising edge, by which the scrub must have repaired them. These blocks
  // also stand last to keep the seeds of the processes above.
  function automatic logic [2:0][255:0] gap_copies();
    return {256'(dut.u_tpgen.u_gap_copy_c.copy_reg), 256'(dut.u_tpgen.u_gap_copy_b.copy_reg),
            256'(dut.u_tpgen.u_gap_copy_a.copy_reg)};
  endfunction

  initial vif.gap_flip_request = 1'b0;
  initial vif.gap_copy_width = $bits(dut.u_tpgen.u_gap_copy_a.copy_reg);
  always @(negedge clk) begin
    if (vif.gap_flip_request) begin
      vif.gap_before = gap_copies();
      case (vif.gap_flip_copy)
        0: dut.u_tpgen.u_gap_copy_a.copy_reg[vif.gap_flip_bit] = ~dut.u_tpgen.u_gap_copy_a.copy_reg[vif.gap_flip_bit];
        1: dut.u_tpgen.u_gap_copy_b.copy_reg[vif.gap_flip_bit] = ~dut.u_tpgen.u_gap_copy_b.copy_reg[vif.gap_flip_bit];
        default:
        dut.u_tpgen.u_gap_copy_c.copy_reg[vif.gap_flip_bit] = ~dut.u_tpgen.u_gap_copy_c.copy_reg[vif.gap_flip_bit];
      endcase
      vif.gap_landed = gap_copies();
      @(posedge clk);
      #1;
      vif.gap_repaired = gap_copies();
      vif.gap_flip_request = 1'b0;
    end
  end

  // AUTO_MASK copy upsets in the configuration unit, read and repaired as
  // the gap copies are
  function automatic logic [2:0][255:0] am_copies();
    return {256'(dut.u_cfg.u_automask.u_am_copy_c.copy_reg), 256'(dut.u_cfg.u_automask.u_am_copy_b.copy_reg),
            256'(dut.u_cfg.u_automask.u_am_copy_a.copy_reg)};
  endfunction

  initial vif.am_flip_request = 1'b0;
  always @(negedge clk) begin
    if (vif.am_flip_request) begin
      vif.am_before = am_copies();
      case (vif.am_flip_copy)
        0: dut.u_cfg.u_automask.u_am_copy_a.copy_reg[vif.am_flip_bit] = ~dut.u_cfg.u_automask.u_am_copy_a.copy_reg[vif.am_flip_bit];
        1: dut.u_cfg.u_automask.u_am_copy_b.copy_reg[vif.am_flip_bit] = ~dut.u_cfg.u_automask.u_am_copy_b.copy_reg[vif.am_flip_bit];
        default:
        dut.u_cfg.u_automask.u_am_copy_c.copy_reg[vif.am_flip_bit] = ~dut.u_cfg.u_automask.u_am_copy_c.copy_reg[vif.am_flip_bit];
      endcase
      vif.am_landed = am_copies();
      @(posedge clk);
      #1;
      vif.am_repaired = am_copies();
      vif.am_flip_request = 1'b0;
    end
  end

  // Descriptor handshakes between the derandomizer and the packer, last to
  // keep the seeds of the processes above
  initial vif.handshakes_wired = 1'b1;
  assign vif.desc_valid = dut.desc_valid;
  assign vif.desc_ready = dut.desc_ready;
  assign vif.pkt_valid  = dut.pkt_valid;
  assign vif.pkt_ready  = dut.pkt_ready;
endmodule

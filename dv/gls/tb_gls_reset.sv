// ===========================================================================
// tb_gls_reset.sv : netlist started from X, checked out of reset
// ===========================================================================
module tb_gls_reset;

  localparam int N_BOARDS = 4;
  localparam int N_CH = 16 * N_BOARDS;
  localparam int RESET_CYCLES = 16;
  localparam int QUIET_CYCLES = 200;
  localparam int RUN_CYCLES = 400;
  localparam int PHASES = 10;
  localparam int SHOW = 20;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  // The cells have no delays, so the netlist's clock is taken 1 ns after the
  // testbench's. Outputs are read at the falling edge, well clear of both.
  wire dut_clk;
  assign #1 dut_clk = clk;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  logic                  rst_n;
  logic                  bc_strobe;
  logic [    4*N_CH-1:0] samples;
  logic                  fcmd_valid;
  logic [          15:0] fcmd_frame;
  logic                  fcmd_b_valid;
  logic [          15:0] fcmd_b_frame;
  logic                  scl;
  logic                  sda_drive_low;
  logic                  data_ready;
  wire                   sda_oe;
  wire                   trig_valid;
  wire  [          11:0] trig_bcid;
  wire  [           2:0] trig_count;
  wire  [          23:0] trig_strip;
  wire  [          15:0] trig_layers;
  wire                   trig_overflow;
  wire  [          31:0] data;
  wire                   data_valid;
  wire                   data_last;
  wire                   busy;
  wire  [4*N_BOARDS-1:0] tp_samples;

  // Open-drain SDA: low when either side pulls
  wire                   sda = ~(sda_drive_low | sda_oe);

  ctc_top dut (
      .clk            (dut_clk),
      .rst_n          (rst_n),
      .i_bc_strobe    (bc_strobe),
      .i_samples      (samples),
      .s_fcmd_valid   (fcmd_valid),
      .s_fcmd_frame   (fcmd_frame),
      .s_fcmd_b_valid (fcmd_b_valid),
      .s_fcmd_b_frame (fcmd_b_frame),
      .i_i2c_addr     (7'h3A),
      .i_scl          (scl),
      .i_sda          (sda),
      .o_sda_oe       (sda_oe),
      .m_trig_valid   (trig_valid),
      .m_trig_bcid    (trig_bcid),
      .m_trig_count   (trig_count),
      .m_trig_strip   (trig_strip),
      .m_trig_layers  (trig_layers),
      .m_trig_overflow(trig_overflow),
      .m_data         (data),
      .m_data_valid   (data_valid),
      .m_data_last    (data_last),
      .m_data_ready   (data_ready),
      .m_busy         (busy),
      .m_tp_samples   (tp_samples)
  );

  `include "reset_flops.svh"

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  int errors;
  int data_unknown_cycles;
  bit data_unknown_ports  [string];

  function automatic void fail(string message);
    errors++;
    if (errors <= 40) $error("%s", message);
  endfunction

  // Held at 0 from the first edge with reset low
  function automatic void check_reset_outputs(int cycle);
    if (data_valid !== 1'b0)
      fail($sformatf("reset cycle %0d: m_data_valid is %b", cycle, data_valid));
    if (trig_valid !== 1'b0)
      fail($sformatf("reset cycle %0d: m_trig_valid is %b", cycle, trig_valid));
    if (tp_samples !== '0)
      fail($sformatf("reset cycle %0d: m_tp_samples is %b", cycle, tp_samples));
    if (busy !== 1'b0) fail($sformatf("reset cycle %0d: m_busy is %b", cycle, busy));
    if (sda_oe !== 1'b0) fail($sformatf("reset cycle %0d: o_sda_oe is %b", cycle, sda_oe));
  endfunction

  // Control outputs always known, data outputs known when qualified
  function automatic void check_outputs(int cycle);
    logic [4*N_BOARDS+3:0] control;
    logic [          55:0] fields;
    logic [          32:0] word;
    control = {sda_oe, trig_valid, data_valid, busy, tp_samples};
    fields = {trig_bcid, trig_count, trig_strip, trig_layers, trig_overflow};
    word = {data, data_last};

    if ($isunknown(control)) begin
      fail($sformatf("cycle %0d after reset: unknown control output %b", cycle, control));
    end
    if (trig_valid === 1'b1 && $isunknown(fields)) begin
      fail($sformatf("cycle %0d after reset: unknown trigger primitive fields %b", cycle, fields));
    end
    if (data_valid === 1'b1 && $isunknown(word)) begin
      fail($sformatf("cycle %0d after reset: unknown readout word %b", cycle, word));
    end

    if ($isunknown({fields, word})) data_unknown_cycles++;
    if ($isunknown(trig_bcid)) data_unknown_ports["m_trig_bcid"] = 1'b1;
    if ($isunknown(trig_count)) data_unknown_ports["m_trig_count"] = 1'b1;
    if ($isunknown(trig_strip)) data_unknown_ports["m_trig_strip"] = 1'b1;
    if ($isunknown(trig_layers)) data_unknown_ports["m_trig_layers"] = 1'b1;
    if ($isunknown(trig_overflow)) data_unknown_ports["m_trig_overflow"] = 1'b1;
    if ($isunknown(data)) data_unknown_ports["m_data"] = 1'b1;
    if ($isunknown(data_last)) data_unknown_ports["m_data_last"] = 1'b1;
  endfunction

  function automatic int unknown_reset_flops(string when, bit show);
    int count;
    count = 0;
    for (int i = 0; i < N_RESET_FLOPS; i++) begin
      if ($isunknown(reset_state[i])) begin
        count++;
        if (show && count <= SHOW) $display("  unknown %s: %s", when, reset_flop_name[i]);
      end
    end
    return count;
  endfunction

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int unknown;
    errors              = 0;
    data_unknown_cycles = 0;
    rst_n               = 1'b0;
    bc_strobe           = 1'b0;
    samples             = '0;
    fcmd_valid          = 1'b0;
    fcmd_frame          = '0;
    fcmd_b_valid        = 1'b0;
    fcmd_b_frame        = '0;
    scl                 = 1'b1;
    sda_drive_low       = 1'b0;
    data_ready          = 1'b1;
    $display("TEST STARTED gls_reset boards=%0d reset_flops=%0d", N_BOARDS, N_RESET_FLOPS);

    // Every reset flop unknown before the first edge
    #2;
    unknown = unknown_reset_flops("at the start", 0);
    $display("START %0d of %0d reset flip-flops unknown before the first clock edge", unknown,
             N_RESET_FLOPS);
    if (unknown != N_RESET_FLOPS) fail("the netlist did not start from X");

    // Reset from an unknown state
    for (int cycle = 1; cycle <= RESET_CYCLES; cycle++) begin
      @(negedge clk);
      check_reset_outputs(cycle);
    end
    unknown = unknown_reset_flops("at the end of reset", 1);
    $display("RESET %0d of %0d reset flip-flops unknown after %0d reset cycles", unknown,
             N_RESET_FLOPS, RESET_CYCLES);
    if (unknown != 0) fail($sformatf("%0d reset flip-flops unknown at the end of reset", unknown));

    // Released with no strobe, then with regular strobes
    rst_n = 1'b1;
    for (int cycle = 1; cycle <= QUIET_CYCLES + RUN_CYCLES; cycle++) begin
      bc_strobe = cycle > QUIET_CYCLES && (cycle - QUIET_CYCLES) % PHASES == 1;
      @(negedge clk);
      check_outputs(cycle);
    end
    unknown = unknown_reset_flops("after the run", 1);
    $display("RUN %0d reset flip-flops unknown after %0d cycles out of reset", unknown,
             QUIET_CYCLES + RUN_CYCLES);
    $display("RUN data outputs held an unknown bit while unqualified in %0d of %0d cycles",
             data_unknown_cycles, QUIET_CYCLES + RUN_CYCLES);
    foreach (data_unknown_ports[port]) $display("RUN unknown while unqualified: %s", port);

    if (errors == 0) $display("TEST PASSED gls_reset");
    else $display("TEST FAILED gls_reset errors=%0d", errors);
    $finish;
  end
endmodule

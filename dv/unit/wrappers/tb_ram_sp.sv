// =============================================================================
// tb_ram_sp.sv : random traffic test of ctc_ram_sp
// =============================================================================

module tb_ram_sp #(
    parameter WIDTH  = 864,
    parameter DEPTH  = 512,
    parameter ADDR_W = 9,
    parameter CYCLES = 20000
);

  localparam WATCHDOG_CYCLES = CYCLES + 4 * DEPTH + 100;

  // ---------------------------------------------------------------------------
  // Clock and device under test
  // ---------------------------------------------------------------------------
  logic              clk = 1'b0;
  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;

  always #5 clk = ~clk;

  ctc_ram_sp #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) dut (
      .clk    (clk),
      .i_en   (en),
      .i_we   (we),
      .i_addr (addr),
      .i_wdata(wdata),
      .o_rdata(rdata)
  );

  // ---------------------------------------------------------------------------
  // Reference array
  // ---------------------------------------------------------------------------
  logic [WIDTH-1:0] reference             [DEPTH];
  bit               written               [DEPTH];
  logic [WIDTH-1:0] expected;
  bit               expected_known = 1'b0;

  int               checks = 0;
  int               errors = 0;
  int               reads = 0;
  int               writes = 0;
  int               beyond_reads = 0;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i += 32) word = (word << 32) | WIDTH'($urandom);
    return word;
  endfunction

  // Read data is compared every cycle after the first read of a written word
  always @(posedge clk) begin
    if (expected_known) begin
      checks++;
      if (rdata !== expected) begin
        errors++;
        if (errors < 10) $error("rdata %h expected %h", rdata, expected);
      end
    end
    if (en && !we) begin
      expected_known <= written[addr];
      expected       <= reference[addr];
      reads++;
    end
    if (en && we) begin
      reference[addr] <= wdata;
      written[addr]   <= 1'b1;
      writes++;
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  task automatic drive(bit enable, bit write, int address);
    en    <= enable;
    we    <= write;
    addr  <= ADDR_W'(address);
    wdata <= random_word();
    @(posedge clk);
  endtask

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $error("TEST FAILED tb_ram_sp: watchdog");
    $fatal(1);
  end

  initial begin
    $display("TEST STARTED tb_ram_sp WIDTH=%0d DEPTH=%0d", WIDTH, DEPTH);
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    @(posedge clk);

    // Fill, then read back in order
    for (int a = 0; a < DEPTH; a++) drive(1'b1, 1'b1, a);
    for (int a = 0; a < DEPTH; a++) drive(1'b1, 1'b0, a);

`ifdef EXPECT_MACRO
    // The macro path must be the one built
    drive(1'b0, 1'b0, 0);
    checks++;
    if (dut.g_macro.g_row[0].g_column[0].u_macro.memory[0][31:0] !== reference[0][31:0]) begin
      errors++;
      $error("macro word 0 does not hold the data written");
    end
`endif

    // Random traffic, half of it in a small window to meet recent writes
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      int address;
      address = ($urandom_range(1) == 1) ? $urandom_range(DEPTH - 1) :
          $urandom_range((DEPTH < 8) ? DEPTH - 1 : 7);
      drive($urandom_range(3) != 0, $urandom_range(2) == 0, address);
    end
    drive(1'b0, 1'b0, 0);
    drive(1'b0, 1'b0, 0);

`ifndef EXPECT_MACRO
    // Reads past the end of a register array return zeros. The bound range
    // check is paused, since no user may issue them.
    if (DEPTH < (1 << ADDR_W)) begin
      $assertoff(0, dut.u_ctc_ram_sp_sva);
      for (int a = DEPTH; a < (1 << ADDR_W); a++) begin
        drive(1'b1, 1'b0, a);
        drive(1'b0, 1'b0, 0);
        checks++;
        beyond_reads++;
        if (rdata !== '0) begin
          errors++;
          $error("read of %0d past the end gives %h", a, rdata);
        end
      end
      $asserton(0, dut.u_ctc_ram_sp_sva);
    end
`endif

    if (errors == 0 && reads > CYCLES / 4 && writes > CYCLES / 8 && checks > CYCLES / 2) begin
      $display("TEST PASSED tb_ram_sp checks=%0d reads=%0d writes=%0d beyond=%0d", checks, reads,
               writes, beyond_reads);
    end else begin
      $error("TEST FAILED tb_ram_sp errors=%0d checks=%0d reads=%0d writes=%0d", errors, checks,
             reads, writes);
    end
    $finish;
  end

endmodule

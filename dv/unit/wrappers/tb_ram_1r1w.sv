// =============================================================================
// tb_ram_1r1w.sv : random traffic test of ctc_ram_1r1w
// =============================================================================

module tb_ram_1r1w #(
    parameter WIDTH  = 45,
    parameter DEPTH  = 128,
    parameter ADDR_W = 7,
    parameter CYCLES = 20000
);

  localparam WATCHDOG_CYCLES = CYCLES + 4 * DEPTH + 100;
  localparam LOW_W = (WIDTH < 64) ? WIDTH : 64;

  // ---------------------------------------------------------------------------
  // Clock and device under test
  // ---------------------------------------------------------------------------
  logic              clk = 1'b0;
  logic              we;
  logic [ADDR_W-1:0] waddr;
  logic [ WIDTH-1:0] wdata;
  logic              re;
  logic [ADDR_W-1:0] raddr;
  logic [ WIDTH-1:0] rdata;

  always #5 clk = ~clk;

  ctc_ram_1r1w #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) dut (
      .clk    (clk),
      .i_we   (we),
      .i_waddr(waddr),
      .i_wdata(wdata),
      .i_re   (re),
      .i_raddr(raddr),
      .o_rdata(rdata)
  );

  // ---------------------------------------------------------------------------
  // Reference array
  // ---------------------------------------------------------------------------
  // A read and a write of one address in one cycle return the old word.
  logic [WIDTH-1:0] reference             [DEPTH];
  bit               written               [DEPTH];
  logic [WIDTH-1:0] expected;
  bit               expected_known = 1'b0;

  int               checks = 0;
  int               errors = 0;
  int               reads = 0;
  int               writes = 0;
  int               collisions = 0;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i += 32) word = (word << 32) | WIDTH'($urandom);
    return word;
  endfunction

  always @(posedge clk) begin
    if (expected_known) begin
      checks++;
      if (rdata !== expected) begin
        errors++;
        if (errors < 10) $error("rdata %h expected %h", rdata, expected);
      end
    end
    if (re) begin
      expected_known <= written[raddr];
      expected       <= reference[raddr];
      reads++;
      if (we && waddr == raddr && written[raddr]) collisions++;
    end
    if (we) begin
      reference[waddr] <= wdata;
      written[waddr]   <= 1'b1;
      writes++;
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  task automatic drive(bit write, int write_address, bit read, int read_address);
    we    <= write;
    waddr <= ADDR_W'(write_address);
    wdata <= random_word();
    re    <= read;
    raddr <= ADDR_W'(read_address);
    @(posedge clk);
  endtask

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $error("TEST FAILED tb_ram_1r1w: watchdog");
    $fatal(1);
  end

  initial begin
    $display("TEST STARTED tb_ram_1r1w WIDTH=%0d DEPTH=%0d", WIDTH, DEPTH);
    we = 1'b0;
    re = 1'b0;
    waddr = '0;
    raddr = '0;
    wdata = '0;
    @(posedge clk);

    // Fill while reading the previous word back
    for (int a = 0; a < DEPTH; a++) drive(1'b1, a, a > 0, (a > 0) ? a - 1 : 0);
    drive(1'b0, 0, 1'b1, DEPTH - 1);

`ifdef EXPECT_MACRO
    // The macro path must be the one built
    drive(1'b0, 0, 1'b0, 0);
    checks++;
    if (dut.g_macro.g_row[0].g_column[0].u_macro.memory[0][LOW_W-1:0] !== reference[0][LOW_W-1:0]) begin
      errors++;
      $error("macro word 0 does not hold the data written");
    end
`endif

    // Random traffic, a quarter of the reads on the address being written
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      int write_address;
      int read_address;
      write_address = $urandom_range(DEPTH - 1);
      read_address  = ($urandom_range(3) == 0) ? write_address : $urandom_range(DEPTH - 1);
      drive($urandom_range(2) != 0, write_address, $urandom_range(2) != 0, read_address);
    end
    drive(1'b0, 0, 1'b0, 0);
    drive(1'b0, 0, 1'b0, 0);

    if (errors == 0 && reads > CYCLES / 2 && writes > CYCLES / 2 && collisions > CYCLES / 16) begin
      $display("TEST PASSED tb_ram_1r1w checks=%0d reads=%0d writes=%0d collisions=%0d", checks,
               reads, writes, collisions);
    end else begin
      $error("TEST FAILED tb_ram_1r1w errors=%0d checks=%0d reads=%0d writes=%0d collisions=%0d",
             errors, checks, reads, writes, collisions);
    end
    $finish;
  end

endmodule

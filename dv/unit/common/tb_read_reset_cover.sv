// =============================================================================
// tb_read_reset_cover.sv : buffer reads in flight at reset, counted
// =============================================================================

module tb_read_reset_cover #(
    parameter string NAME         = "tb",
    parameter int    READ_LATENCY = 3,
    parameter int    MINIMUM      = 0
) (
    input wire clk,
    input wire rst_n,
    input wire read_accept
);

  // Reads in flight at the first reset edge, by the cycles since their
  // acceptance (1 to READ_LATENCY) and by the reset's length in edges (1, 2,
  // 3, longer). A reset clears the reads, as it does in the testbench.
  int unsigned counts[1:READ_LATENCY][4];
  bit          accepted[1:READ_LATENCY];
  bit          flight[1:READ_LATENCY];
  bit          in_reset = 1'b1;
  int          edges = 0;

  function automatic int length_class(int count);
    return (count > 3) ? 3 : count - 1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      if (!in_reset) begin
        flight = accepted;
        edges  = 0;
      end
      edges++;
      in_reset = 1'b1;
      for (int age = 1; age <= READ_LATENCY; age++) accepted[age] = 1'b0;
    end else begin
      if (in_reset) begin
        for (int age = 1; age <= READ_LATENCY; age++) begin
          if (flight[age]) counts[age][length_class(edges)]++;
          flight[age] = 1'b0;
        end
      end
      in_reset = 1'b0;
      for (int age = READ_LATENCY; age > 1; age--) accepted[age] = accepted[age-1];
      accepted[1] = read_accept;
    end
  end

  function automatic bit done();
    for (int age = 1; age <= READ_LATENCY; age++) begin
      for (int length = 0; length < 4; length++) begin
        if (counts[age][length] < MINIMUM) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic print();
    $display("%s: reads in flight at reset, by offset and reset length 1/2/3/longer", NAME);
    for (int age = 1; age <= READ_LATENCY; age++)
      $display("%s:   offset %0d   %6d %6d %6d %6d", NAME, age, counts[age][0], counts[age][1],
               counts[age][2], counts[age][3]);
  endtask

endmodule

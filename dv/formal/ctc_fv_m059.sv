// ===========================================================================
// ctc_fv_m059.sv : region count sum against mutant M059
// ===========================================================================
`include "ctc_defs.vh"

module ctc_fv_m059 #(
    parameter N_BOARDS = 4
) (
    input wire [((N_BOARDS + 3) / 4)*7-1:0] group_count_reg
);

  // Sizes of the derandomizer's region count
  localparam COUNT_W = `CTC_COUNT_W;
  localparam GROUPS = (N_BOARDS + 3) / 4;
  localparam GROUP_COUNT_W = 7;

  reg     [COUNT_W-1:0] region_count;
  reg     [COUNT_W-1:0] region_count_mutant;
  integer               group;

  // The derandomizer's sum
  always @(*) begin
    region_count = {COUNT_W{1'b0}};
    for (group = 0; group < GROUPS; group = group + 1) begin
      region_count = region_count + {{(COUNT_W - GROUP_COUNT_W) {1'b0}},
                                     group_count_reg[GROUP_COUNT_W*group+:GROUP_COUNT_W]};
    end
  end

  // The same sum with the mutant's wider zero extension
  always @(*) begin
    region_count_mutant = {COUNT_W{1'b0}};
    for (group = 0; group < GROUPS; group = group + 1) begin
      region_count_mutant = region_count_mutant + {{(COUNT_W + GROUP_COUNT_W) {1'b0}},
                                                   group_count_reg[GROUP_COUNT_W*group+:GROUP_COUNT_W]};
    end
  end

  always @(*) begin
    assert (region_count == region_count_mutant);
  end

endmodule

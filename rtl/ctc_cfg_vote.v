// ===========================================================================
// ctc_cfg_vote.v : majority vote of the three active copies
// ===========================================================================

module ctc_cfg_vote #(
    parameter WIDTH = 8
) (
    input  wire [WIDTH-1:0] i_copy_a,
    input  wire [WIDTH-1:0] i_copy_b,
    input  wire [WIDTH-1:0] i_copy_c,
    output wire [WIDTH-1:0] o_vote,
    output wire [WIDTH-1:0] o_differ
);

  assign o_vote   = (i_copy_a & i_copy_b) | (i_copy_a & i_copy_c) | (i_copy_b & i_copy_c);
  assign o_differ = (i_copy_a ^ o_vote) | (i_copy_b ^ o_vote) | (i_copy_c ^ o_vote);

endmodule

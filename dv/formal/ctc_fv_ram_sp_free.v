// =============================================================================
// ctc_fv_ram_sp_free.v : slot store with free read data for proofs
// =============================================================================
// Stands in for ctc_ram_sp where the stored records are data that no
// property depends on. The read data is left undriven, so the proof treats
// it as a free input in every cycle.
module ctc_ram_sp #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 64,
    parameter ADDR_W = 6
) (
    input  wire              clk,
    input  wire              i_en,
    input  wire              i_we,
    input  wire [ADDR_W-1:0] i_addr,
    input  wire [ WIDTH-1:0] i_wdata,
    output wire [ WIDTH-1:0] o_rdata
);

  wire [WIDTH-1:0] free_rdata;

  assign o_rdata = free_rdata;

endmodule

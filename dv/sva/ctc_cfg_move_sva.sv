// =============================================================================
// ctc_cfg_move_sva.sv : drift move checker bound into ctc_cfg
// =============================================================================
`include "ctc_defs.vh"

module ctc_cfg_move_sva #(
    parameter N_BOARDS = 16
) (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     i_run,
    input wire                     i_orbit,
    input wire                     i_move_ready,
    input wire [  16*N_BOARDS-1:0] i_move_up,
    input wire [  16*N_BOARDS-1:0] i_move_dn,
    input wire                     o_move_take,
    input wire [6*16*N_BOARDS-1:0] o_ch_fine,
    input wire [4*16*N_BOARDS-1:0] o_ch_coarse,

    // Internals
    input wire                     deskew_load,
    input wire [6*16*N_BOARDS-1:0] shadow_fine,
    input wire [4*16*N_BOARDS-1:0] shadow_coarse
);

  localparam N_CH = 16 * N_BOARDS;

  // ---------------------------------------------------------------------------
  // Taken moves and previous cycle
  // ---------------------------------------------------------------------------
  // deskew_load is high in (B, 0) + 2 of a boundary that accepted a commit
  // whose deskew group passes its check, and the shadow offsets are then the
  // values the group loads. Moves taken with the boundary mark in (B, 0) + 1
  // apply in (B, 0) + 2. Either shows on the outputs a cycle later.
  logic              take;
  logic [  N_CH-1:0] up;
  logic [  N_CH-1:0] dn;
  logic              checking;
  logic              load_prev;
  logic              apply_prev;
  logic [  N_CH-1:0] up_prev;
  logic [  N_CH-1:0] dn_prev;
  logic [6*N_CH-1:0] fine_prev;
  logic [4*N_CH-1:0] coarse_prev;
  logic [6*N_CH-1:0] loaded_fine;
  logic [4*N_CH-1:0] loaded_coarse;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take       <= 1'b0;
      checking   <= 1'b0;
      load_prev  <= 1'b0;
      apply_prev <= 1'b0;
    end else begin
      take       <= o_move_take;
      checking   <= 1'b1;
      load_prev  <= deskew_load;
      apply_prev <= take;
    end
    up            <= i_move_up;
    dn            <= i_move_dn;
    up_prev       <= up;
    dn_prev       <= dn;
    fine_prev     <= o_ch_fine;
    coarse_prev   <= o_ch_coarse;
    loaded_fine   <= shadow_fine;
    loaded_coarse <= shadow_coarse;
  end

  function automatic logic [10:0] offset_bins(input logic [5:0] fine, input logic [3:0] coarse);
    offset_bins = 11'd40 * {7'd0, coarse} + {5'd0, fine};
  endfunction

  // ---------------------------------------------------------------------------
  // Moves are taken at a boundary only
  // ---------------------------------------------------------------------------
  a_take_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) o_move_take |-> i_run && i_orbit && i_move_ready)
  else $error("ctc_cfg: moves taken away from a boundary");

  // ---------------------------------------------------------------------------
  // Offsets change at a commit load or by one bin at a taken move
  // ---------------------------------------------------------------------------
  genvar channel;
  generate
    for (channel = 0; channel < N_CH; channel = channel + 1) begin : g_channel
      wire [ 9:0] now_offset = {o_ch_coarse[4*channel+:4], o_ch_fine[6*channel+:6]};
      wire [ 9:0] prev_offset = {coarse_prev[4*channel+:4], fine_prev[6*channel+:6]};
      wire [ 9:0] loaded_offset = {loaded_coarse[4*channel+:4], loaded_fine[6*channel+:6]};
      wire [10:0] now_bins = offset_bins(now_offset[5:0], now_offset[9:6]);
      wire [10:0] prev_bins = offset_bins(prev_offset[5:0], prev_offset[9:6]);
      wire [10:0] loaded_bins = offset_bins(loaded_offset[5:0], loaded_offset[9:6]);
      wire        up_taken = apply_prev && up_prev[channel];
      wire        dn_taken = apply_prev && dn_prev[channel];
      wire        changed = checking && now_offset != prev_offset;

      a_move_when :
      assert property (@(posedge clk) disable iff (!rst_n) changed |-> load_prev || apply_prev)
      else $error("ctc_cfg: offsets of channel %0d changed outside a load or move cycle", channel);

      a_move_step :
      assert property (@(posedge clk) disable iff (!rst_n) changed && !load_prev |->
          (up_taken && now_bins == prev_bins + 11'd1) ||
          (dn_taken && now_bins == prev_bins - 11'd1))
      else $error("ctc_cfg: channel %0d moved from %0d to %0d bins", channel, $sampled(prev_bins),
             $sampled(now_bins));

      a_move_load :
      assert property (@(posedge clk) disable iff (!rst_n) changed && load_prev |->
          now_offset == loaded_offset || (up_taken && now_bins == loaded_bins + 11'd1) ||
          (dn_taken && now_bins == loaded_bins - 11'd1))
      else $error("ctc_cfg: channel %0d loaded %0d bins against %0d committed", channel,
                  $sampled(now_bins), $sampled(loaded_bins));
    end
  endgenerate

endmodule

bind ctc_cfg ctc_cfg_move_sva #(
    .N_BOARDS(N_BOARDS)
) u_ctc_cfg_move_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .i_run        (i_run),
    .i_orbit      (i_orbit),
    .i_move_ready (i_move_ready),
    .i_move_up    (i_move_up),
    .i_move_dn    (i_move_dn),
    .o_move_take  (o_move_take),
    .o_ch_fine    (o_ch_fine),
    .o_ch_coarse  (o_ch_coarse),
    .deskew_load  (load_deskew),
    .shadow_fine  (shadow[F_CH_FINE+:6*16*N_BOARDS]),
    .shadow_coarse(shadow[F_CH_COARSE+:4*16*N_BOARDS])
);

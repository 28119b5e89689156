// ===========================================================================
// ctc_deskew.v : deskew, pending queues, trigger map and crossing records
// ===========================================================================
`include "ctc_defs.vh"

module ctc_deskew #(
    parameter N_BOARDS = 16
) (
    input wire clk,
    input wire rst_n,

    // Time base
    input wire                    i_run,
    input wire [`CTC_PHASE_W-1:0] i_phase,
    input wire [ `CTC_XING_W-1:0] i_xing,

    // Edge events
    input wire [            16*N_BOARDS-1:0] i_hit,
    input wire [`CTC_FINE_W*16*N_BOARDS-1:0] i_hit_fine,
    /* verilator lint_off UNUSEDSIGNAL */
    // Hits need only the tag bits of their raw crossing
    input wire [            `CTC_XING_W-1:0] i_hit_xing,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [            16*N_BOARDS-1:0] i_done,
    input wire [ `CTC_TOT_W*16*N_BOARDS-1:0] i_done_tot,
    input wire [            16*N_BOARDS-1:0] i_done_double,

    // Configuration, group DESKEW
    input wire [  `CTC_FINE_W*16*N_BOARDS-1:0] i_ch_fine,
    input wire [`CTC_COARSE_W*16*N_BOARDS-1:0] i_ch_coarse,
    input wire [              `CTC_FINE_W-1:0] i_phase_off,

    // BCID history lookup
    output reg  [`CTC_XING_W-1:0] o_hist_xing,
    input  wire [`CTC_BCID_W-1:0] i_hist_bcid,

    // Trigger map
    output reg                   m_map_valid,
    output reg [`CTC_XING_W-1:0] m_map_xing,
    output reg [`CTC_BCID_W-1:0] m_map_bcid,
    output reg [16*N_BOARDS-1:0] m_map,

    // Crossing record
    output reg                                m_rec_valid,
    output reg  [            `CTC_XING_W-1:0] m_rec_xing,
    output wire [`CTC_REC_W(16*N_BOARDS)-1:0] m_rec,

    // Entries removed by the record close
    output reg                                m_pop_valid,
    output reg  [            `CTC_XING_W-1:0] m_pop_xing,
    output wire [            16*N_BOARDS-1:0] m_pop_hit,
    output wire [`CTC_FINE_W*16*N_BOARDS-1:0] m_pop_fine,

    // Register read bus
    input  wire                   i_clear,
    input  wire                   i_reg_rd,
    input  wire [`CTC_REG_AW-1:0] i_reg_addr,
    output wire                   o_reg_ack,
    output wire [`CTC_REG_DW-1:0] o_reg_rdata
);

  localparam N_CH = 16 * N_BOARDS;
  localparam TAG_W = `CTC_TAG_W;
  localparam XING_W = `CTC_XING_W;
  localparam FINE_W = `CTC_FINE_W;
  localparam TOT_W = `CTC_TOT_W;
  localparam SLOT_W = `CTC_SLOT_W;
  localparam SNAP_DELAY = 6;
  localparam REC_DELAY = 9;
  localparam BCID_W = `CTC_BCID_W;
  localparam RING_ADDR_W = 5;
  localparam RING_DEPTH = 1 << RING_ADDR_W;
  localparam [1:0] STARTED_MAX = 2'd3;

  // -------------------------------------------------------------------------
  // Queue stage time base
  // -------------------------------------------------------------------------
  // The queue stage works on words four cycles after their port cycle, so
  // the phase 0 mark of the time base is delayed three cycles to meet it.
  reg              mark1_reg;
  reg              mark2_reg;
  reg              q_mark_reg;
  reg [XING_W-1:0] xing1_reg;
  reg [XING_W-1:0] xing2_reg;
  reg [XING_W-1:0] q_xing_reg;
  reg [       1:0] started_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      mark1_reg   <= 1'b0;
      mark2_reg   <= 1'b0;
      q_mark_reg  <= 1'b0;
      xing1_reg   <= {XING_W{1'b0}};
      xing2_reg   <= {XING_W{1'b0}};
      q_xing_reg  <= {XING_W{1'b0}};
      started_reg <= 2'd0;
    end else begin
      mark1_reg  <= i_run && (i_phase == {`CTC_PHASE_W{1'b0}});
      mark2_reg  <= mark1_reg;
      q_mark_reg <= mark2_reg;
      xing1_reg  <= i_xing;
      xing2_reg  <= xing1_reg;
      q_xing_reg <= xing2_reg;
      if (q_mark_reg && started_reg != STARTED_MAX) started_reg <= started_reg + 2'd1;
    end
  end

  // Record close of crossing X-3 at (X, 0), applied at the end of the queue
  // cycle before it
  wire                  close_next = mark1_reg && (started_reg == STARTED_MAX);

  // -------------------------------------------------------------------------
  // Read schedule: close, map and snapshot share one tag match per channel
  // -------------------------------------------------------------------------
  // Snapshots, pops and records count their crossing from 0, one per mark,
  // so a crossing cut short by a strobe can neither repeat nor skip one.
  reg                   map_rd_reg;
  reg  [    XING_W-1:0] map_xing_reg;
  reg  [SNAP_DELAY-1:0] snap_pipe_reg;
  reg  [    XING_W-1:0] snap_xing_reg;
  reg  [     TAG_W-1:0] rd_tag_next;

  wire                  snap_rd = snap_pipe_reg[SNAP_DELAY-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      map_rd_reg    <= 1'b0;
      map_xing_reg  <= {XING_W{1'b0}};
      snap_pipe_reg <= {SNAP_DELAY{1'b0}};
      snap_xing_reg <= {XING_W{1'b0}};
      o_hist_xing   <= {XING_W{1'b0}};
    end else begin
      map_rd_reg    <= q_mark_reg && (started_reg != 2'd0);
      snap_pipe_reg <= {snap_pipe_reg[SNAP_DELAY-2:0], q_mark_reg && started_reg[1]};
      if (q_mark_reg) begin
        map_xing_reg <= q_xing_reg - 16'd1;
        o_hist_xing  <= q_xing_reg - 16'd1;
      end
      if (snap_rd) snap_xing_reg <= snap_xing_reg + 16'd1;
    end
  end

  // The record of A is void when crossing A+2 was cut short, because its
  // snapshot, compaction and record registers then meet those of A+1. The
  // mark that cut it is still in the time-base pipeline at the snapshot.
  wire snap_void;

  assign snap_void = (i_run && (i_phase == {`CTC_PHASE_W{1'b0}})) || mark1_reg || mark2_reg ||
      q_mark_reg || (|snap_pipe_reg[SNAP_DELAY-2:0]);

  // Tag and close copies per board keep the fan-out of each one small
  reg     [TAG_W-1:0] rd_tag_reg[0:N_BOARDS-1];
  reg                 close_reg [0:N_BOARDS-1];
  integer             board;

  always @* begin
    rd_tag_next = rd_tag_reg[0];
    if (mark1_reg) rd_tag_next = xing1_reg[TAG_W-1:0] - 5'd3;
    else if (q_mark_reg) rd_tag_next = q_xing_reg[TAG_W-1:0] - 5'd1;
    else if (snap_pipe_reg[SNAP_DELAY-2])
      rd_tag_next = snap_xing_reg[TAG_W-1:0] + {{(TAG_W - 1) {1'b0}}, snap_rd};
  end

  always @(posedge clk) begin
    for (board = 0; board < N_BOARDS; board = board + 1) begin
      if (!rst_n) begin
        rd_tag_reg[board] <= {TAG_W{1'b0}};
        close_reg[board]  <= 1'b0;
      end else begin
        rd_tag_reg[board] <= rd_tag_next;
        close_reg[board]  <= close_next;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Channels: corrected time and pending queue
  // -------------------------------------------------------------------------
  wire [       N_CH-1:0] rd_hit;
  wire [SLOT_W*N_CH-1:0] rd_data;
  wire [       N_CH-1:0] drop;
  wire [ TAG_W*N_CH-1:0] drop_tag;

  genvar ch;
  generate
    for (ch = 0; ch < N_CH; ch = ch + 1) begin : g_ch
      wire              q_hit;
      wire [ TAG_W-1:0] q_hit_tag;
      wire [FINE_W-1:0] q_hit_fine;
      wire              q_done;
      wire [ TOT_W-1:0] q_done_tot;
      wire              q_done_double;
      wire [FINE_W-1:0] rd_fine;
      wire [ TOT_W-1:0] rd_tot;
      wire              rd_double;

      ctc_deskew_calc u_calc (
          .clk          (clk),
          .rst_n        (rst_n),
          .i_hit        (i_hit[ch]),
          .i_hit_fine   (i_hit_fine[FINE_W*ch+:FINE_W]),
          .i_hit_xing   (i_hit_xing[TAG_W-1:0]),
          .i_done       (i_done[ch]),
          .i_done_tot   (i_done_tot[TOT_W*ch+:TOT_W]),
          .i_done_double(i_done_double[ch]),
          .i_fine_off   (i_ch_fine[FINE_W*ch+:FINE_W]),
          .i_coarse_off (i_ch_coarse[`CTC_COARSE_W*ch+:`CTC_COARSE_W]),
          .i_phase_off  (i_phase_off),
          .o_hit        (q_hit),
          .o_hit_tag    (q_hit_tag),
          .o_hit_fine   (q_hit_fine),
          .o_done       (q_done),
          .o_done_tot   (q_done_tot),
          .o_done_double(q_done_double)
      );

      ctc_deskew_queue u_queue (
          .clk          (clk),
          .rst_n        (rst_n),
          .i_hit        (q_hit),
          .i_hit_tag    (q_hit_tag),
          .i_hit_fine   (q_hit_fine),
          .i_done       (q_done),
          .i_done_tot   (q_done_tot),
          .i_done_double(q_done_double),
          .i_close      (close_reg[ch/16]),
          .i_rd_tag     (rd_tag_reg[ch/16]),
          .o_rd_hit     (rd_hit[ch]),
          .o_rd_fine    (rd_fine),
          .o_rd_tot     (rd_tot),
          .o_rd_double  (rd_double),
          .o_drop       (drop[ch])
      );

      assign rd_data[SLOT_W*ch+:SLOT_W] = {rd_double, rd_tot, rd_fine};
      assign drop_tag[TAG_W*ch+:TAG_W]  = q_hit_tag;
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Trigger map of crossing X-1, read in (X, 5)
  // -------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      m_map_valid <= 1'b0;
      m_map_xing  <= {XING_W{1'b0}};
      m_map_bcid  <= {`CTC_BCID_W{1'b0}};
      m_map       <= {N_CH{1'b0}};
    end else begin
      m_map_valid <= map_rd_reg;
      if (map_rd_reg) begin
        m_map_xing <= map_xing_reg;
        m_map_bcid <= i_hist_bcid;
        m_map      <= rd_hit;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Snapshot of crossing X-3 in (X, 0), compaction and pops
  // -------------------------------------------------------------------------
  // Entries of a crossing are final from (X, 0) on, four cycles ahead of
  // their removal, so the snapshot is taken then.
  wire [                 N_CH-1:0] snap_hit;
  wire [          FINE_W*N_CH-1:0] snap_fine;
  wire [`CTC_REC_SLOTS*SLOT_W-1:0] slots;
  wire [         `CTC_COUNT_W-1:0] count;

  ctc_deskew_compact #(
      .N_CH(N_CH)
  ) u_compact (
      .clk        (clk),
      .rst_n      (rst_n),
      .i_load     (snap_rd),
      .i_hit      (rd_hit),
      .i_data     (rd_data),
      .o_snap_hit (snap_hit),
      .o_snap_fine(snap_fine),
      .o_slots    (slots),
      .o_count    (count)
  );

  reg pop_void_reg;

  assign m_pop_hit  = snap_hit & {N_CH{~pop_void_reg}};
  assign m_pop_fine = snap_fine;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_pop_valid  <= 1'b0;
      m_pop_xing   <= {XING_W{1'b0}};
      pop_void_reg <= 1'b0;
    end else begin
      m_pop_valid <= snap_rd;
      if (snap_rd) begin
        m_pop_xing   <= snap_xing_reg;
        pop_void_reg <= snap_void;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Drops and overflow flags
  // -------------------------------------------------------------------------
  wire ovf;

  ctc_deskew_drop #(
      .N_BOARDS(N_BOARDS)
  ) u_drop (
      .clk        (clk),
      .rst_n      (rst_n),
      .i_drop     (drop),
      .i_drop_tag (drop_tag),
      .i_ovf_read (m_pop_valid),
      .i_ovf_tag  (m_pop_xing[TAG_W-1:0]),
      .o_ovf      (ovf),
      .i_clear    (i_clear),
      .i_reg_rd   (i_reg_rd),
      .i_reg_addr (i_reg_addr),
      .o_reg_ack  (o_reg_ack),
      .o_reg_rdata(o_reg_rdata)
  );

  // -------------------------------------------------------------------------
  // BCID of each crossing, from its map lookup
  // -------------------------------------------------------------------------
  // The map lookup of crossing A is served in every case, and the record of
  // A leaves less than 17 marks later, so a ring of 32 always holds BCID(A).
  reg [BCID_W-1:0] bcid_ring[0:RING_DEPTH-1];

  always @(posedge clk) begin
    if (map_rd_reg) bcid_ring[map_xing_reg[RING_ADDR_W-1:0]] <= i_hist_bcid;
  end

  // -------------------------------------------------------------------------
  // Crossing record, leaving in (A+4, 1)
  // -------------------------------------------------------------------------
  // A void record leaves with no hits and the overflow flag, its crossing
  // and BCID still its own.
  reg [     N_CH-1:0] rec_map_reg;
  reg [   BCID_W-1:0] rec_bcid_reg;
  reg                 rec_ovf_reg;
  reg [   XING_W-1:0] rec_xing_reg;
  reg [REC_DELAY-1:0] rec_pipe_reg;
  reg [REC_DELAY-1:0] rec_void_pipe_reg;
  reg                 rec_void_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rec_pipe_reg      <= {REC_DELAY{1'b0}};
      rec_void_pipe_reg <= {REC_DELAY{1'b0}};
      rec_void_reg      <= 1'b0;
      rec_ovf_reg       <= 1'b0;
      rec_xing_reg      <= {XING_W{1'b0}};
      rec_bcid_reg      <= {BCID_W{1'b0}};
      rec_map_reg       <= {N_CH{1'b0}};
      m_rec_valid       <= 1'b0;
      m_rec_xing        <= {XING_W{1'b0}};
    end else begin
      rec_pipe_reg      <= {rec_pipe_reg[REC_DELAY-2:0], m_pop_valid};
      rec_void_pipe_reg <= {rec_void_pipe_reg[REC_DELAY-2:0], m_pop_valid && pop_void_reg};
      if (m_pop_valid) begin
        rec_ovf_reg <= ovf;
        rec_map_reg <= snap_hit;
      end
      m_rec_valid <= rec_pipe_reg[REC_DELAY-1];
      if (rec_pipe_reg[REC_DELAY-1]) begin
        m_rec_xing   <= rec_xing_reg;
        rec_xing_reg <= rec_xing_reg + 16'd1;
        rec_bcid_reg <= bcid_ring[rec_xing_reg[RING_ADDR_W-1:0]];
        rec_void_reg <= rec_void_pipe_reg[REC_DELAY-1];
      end
    end
  end

  assign m_rec = rec_void_reg ?
      {1'b1, 1'b0, {`CTC_COUNT_W{1'b0}}, rec_bcid_reg, {(`CTC_REC_SLOTS * SLOT_W) {1'b0}}, {N_CH{1'b0}}} :
      {rec_ovf_reg, count > `CTC_REC_SLOTS, count, rec_bcid_reg, slots, rec_map_reg};

endmodule

// =============================================================================
// ctc_fv_stream_sva.sv : outcome and order of stream requests
// =============================================================================
`include "ctc_defs.vh"

module ctc_fv_stream_sva #(
    // Port phase at which the read of STREAM_LOST_CNT first shows the count
    // of a decision taken at (r,2)
    parameter [`CTC_PHASE_W-1:0] LOST_PHASE = 4'd4
) (
    input wire                        clk,
    input wire                        rst_n,
    input wire [  `CTC_PHASE_W-1:0]   phase_reg,
    input wire                        str_valid,
    input wire [`CTC_FRAME_NUM_W-1:0] frame_num_reg,
    input wire                        l1a_valid,
    input wire [    `CTC_L1ID_W-1:0]  l1id_reg,
    input wire [    `CTC_WORD_W-1:0]  data,
    input wire                        data_valid,
    input wire                        data_ready,
    input wire                        data_last,
    input wire                        reg_ack,
    input wire [    `CTC_REG_DW-1:0]  reg_rdata,
    input wire                        pick
);

  localparam WORD_W = `CTC_WORD_W;
  // A stalled port lets 16 busy runs of up to 2^32 L1As each build up, so
  // the owed and ahead counts take the 40 bits of the derandomizer's own
  // count of waiting requests
  localparam OWED_W = 40;

  localparam [1:0] W_IDLE = 2'd0;
  localparam [1:0] W_PENDING = 2'd1;
  localparam [1:0] W_FRAME = 2'd2;
  localparam [1:0] W_LOST = 2'd3;

  localparam PHASE_W = `CTC_PHASE_W;
  localparam [PHASE_W-1:0] STREAM_PHASE = 4'd1;

  // ---------------------------------------------------------------------------
  // Header 0 words and lost frames at the ports
  // ---------------------------------------------------------------------------
  // The first word after reset or after a trailer is a header 0.
  reg                    in_packet_reg;
  reg  [`CTC_REG_DW-1:0] lost_seen_reg;
  reg                    stream_here_reg;

  wire                   transfer = data_valid && data_ready;
  wire                   header = transfer && !in_packet_reg;
  wire [`CTC_REG_DW-1:0] lost_step = reg_rdata - lost_seen_reg;
  wire                   lost = reg_ack && lost_step != {`CTC_REG_DW{1'b0}};

  wire [           3:0] header_type = data[31:28];
  wire                  header_form = (header_type == `CTC_WT_HDR0 && data[26:24] == 3'd0) ||
      (header_type == `CTC_WT_FRAME_HDR0 && data[27:24] == 4'd0);

  always @(posedge clk) begin
    if (!rst_n) begin
      in_packet_reg   <= 1'b0;
      lost_seen_reg   <= {`CTC_REG_DW{1'b0}};
      stream_here_reg <= 1'b0;
    end else begin
      if (transfer) in_packet_reg <= !data_last;
      if (reg_ack) lost_seen_reg <= reg_rdata;
      if (str_valid) stream_here_reg <= 1'b1;
      else if (phase_reg == STREAM_PHASE) stream_here_reg <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Requests owed a header 0
  // ---------------------------------------------------------------------------
  // Every release adds one, every header 0 and every lost frame takes one.
  // A lost frame is shown in the crossing of its release, before the next
  // stream request, so it always belongs to the newest one.
  reg  [OWED_W-1:0] owed_reg;

  wire              release_now = str_valid || l1a_valid;
  wire [OWED_W-1:0] owed_now = owed_reg - {{(OWED_W - 1) {1'b0}}, header} -
      {{(OWED_W - 1) {1'b0}}, lost};

  always @(posedge clk) begin
    if (!rst_n) begin
      owed_reg <= {OWED_W{1'b0}};
    end else begin
      owed_reg <= owed_now + {{(OWED_W - 1) {1'b0}}, release_now};
    end
  end

  // ---------------------------------------------------------------------------
  // Watched request
  // ---------------------------------------------------------------------------
  // Any release with pick high is watched, so the properties hold for every
  // request. A new watch starts only once the last one has its outcome.
  // ahead counts the header 0 words still due from requests
  // released before it. A watched L1A can still see the lost frame of the
  // stream request released ahead of it in its own crossing.
  reg  [       1:0] watch_reg;
  reg               watch_frame_reg;
  reg  [WORD_W-1:0] watch_word_reg;
  reg  [OWED_W-1:0] ahead_reg;
  reg               own_crossing_reg;

  wire              take = release_now && pick && watch_reg != W_PENDING;
  wire [WORD_W-1:0] take_word = str_valid ? {`CTC_WT_FRAME_HDR0, 4'd0, frame_num_reg} :
      {`CTC_WT_HDR0, 4'd0, l1id_reg};
  wire              pending = watch_reg == W_PENDING;
  wire              own_lost = pending && watch_frame_reg && own_crossing_reg && lost;
  wire              earlier_lost = pending && !watch_frame_reg && own_crossing_reg && lost;
  wire              watch_header = header && data == watch_word_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      watch_reg        <= W_IDLE;
      own_crossing_reg <= 1'b0;
    end else if (take) begin
      watch_reg        <= W_PENDING;
      watch_frame_reg  <= str_valid;
      watch_word_reg   <= take_word;
      ahead_reg        <= owed_now;
      own_crossing_reg <= 1'b1;
    end else begin
      if (phase_reg == STREAM_PHASE) own_crossing_reg <= 1'b0;
      if (pending) begin
        if (own_lost) begin
          watch_reg <= W_LOST;
        end else if (header && ahead_reg == {OWED_W{1'b0}}) begin
          watch_reg <= W_FRAME;
        end else begin
          ahead_reg <= ahead_reg - {{(OWED_W - 1) {1'b0}}, header} -
              {{(OWED_W - 1) {1'b0}}, earlier_lost};
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Every header 0 is owed, and lost frames are counted one at a time
  // ---------------------------------------------------------------------------
  a_fv_stream_header_form :
  assert property (@(posedge clk) disable iff (!rst_n) !header || header_form)
  else $error("stream: header 0 expected, word %h", $sampled(data));

  a_fv_stream_header_owed :
  assert property (@(posedge clk) disable iff (!rst_n) !header || owed_reg != {OWED_W{1'b0}})
  else $error("stream: header 0 %h without a request", $sampled(data));

  a_fv_stream_lost_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      !reg_ack || lost_step == {`CTC_REG_DW{1'b0}} || lost_step == {{(`CTC_REG_DW - 1) {1'b0}}, 1'b1})
  else $error("stream: STREAM_LOST_CNT stepped by %0d", $sampled(lost_step));

  a_fv_stream_lost_decision :
  assert property (@(posedge clk) disable iff (!rst_n)
      !lost || (stream_here_reg && phase_reg == LOST_PHASE))
  else $error("stream: lost frame counted at phase %0d without a stream request", $sampled(phase_reg));

  // ---------------------------------------------------------------------------
  // The watched request: one header 0 in its place, or one lost frame
  // ---------------------------------------------------------------------------
  a_fv_stream_in_place :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(pending && header && ahead_reg == {OWED_W{1'b0}} && !own_lost) || data == watch_word_reg)
  else $error("stream: header 0 %h where %h was due", $sampled(data), $sampled(watch_word_reg));

  a_fv_stream_not_early :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(pending && ahead_reg != {OWED_W{1'b0}}) || !watch_header)
  else $error("stream: header 0 %h ahead of %0d earlier requests", $sampled(data), $sampled(ahead_reg));

  a_fv_stream_once :
  assert property (@(posedge clk) disable iff (!rst_n) !(watch_reg == W_FRAME) || !watch_header)
  else $error("stream: header 0 %h sent twice", $sampled(data));

  a_fv_stream_lost_or_frame :
  assert property (@(posedge clk) disable iff (!rst_n) !(watch_reg == W_LOST) || !watch_header)
  else $error("stream: frame %h sent after it was counted lost", $sampled(data));

  a_fv_stream_lost_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(watch_reg == W_FRAME || watch_reg == W_LOST) || !(own_crossing_reg && watch_frame_reg && lost))
  else $error("stream: frame %h counted lost after its outcome", $sampled(watch_word_reg));

endmodule

bind ctc_fv_stream ctc_fv_stream_sva u_ctc_fv_stream_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .phase_reg    (phase_reg),
    .str_valid    (str_valid),
    .frame_num_reg(frame_num_reg),
    .l1a_valid    (l1a_valid),
    .l1id_reg     (l1id_reg),
    .data         (data),
    .data_valid   (data_valid),
    .data_ready   (data_ready),
    .data_last    (data_last),
    .reg_ack      (reg_ack),
    .reg_rdata    (reg_rdata),
    .pick         (pick)
);

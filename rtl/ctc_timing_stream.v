// =============================================================================
// ctc_timing_stream.v : stream frames, request release and frame counter
// =============================================================================
`include "ctc_defs.vh"

module ctc_timing_stream (
    input wire clk,
    input wire rst_n,

    // Time base
    input wire                   i_run,
    input wire                   i_slot,
    input wire [`CTC_XING_W-1:0] i_xing,
    input wire [`CTC_BCID_W-1:0] i_bcid,

    // Command step, one per crossing
    input wire                   i_step,
    // Only the low bits of the step crossing address the ring.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`CTC_XING_W-1:0] i_step_xing,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                   i_stream_en,

    // Stream requests
    output reg                        m_str_valid,
    output reg [     `CTC_XING_W-1:0] m_str_first,
    output reg [`CTC_FRAME_LEN_W-1:0] m_str_len,
    output reg [     `CTC_BCID_W-1:0] m_str_bcid,
    output reg [`CTC_FRAME_NUM_W-1:0] m_str_num,

    // Next frame number
    output wire [`CTC_FRAME_NUM_W-1:0] o_frame_num
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  // A frame closes in the step of L+1 and leaves at the slot of L+LAG, so the
  // ring only has to cover LAG-1 crossings ahead of the step.
  localparam XING_W = `CTC_XING_W;
  localparam BCID_W = `CTC_BCID_W;
  localparam LEN_W = `CTC_FRAME_LEN_W;
  localparam NUM_W = `CTC_FRAME_NUM_W;
  localparam LAG = `CTC_STREAM_LAG;
  localparam RING_W = 4;
  localparam RING_DEPTH = 1 << RING_W;
  localparam ALIGN_W = $clog2(`CTC_FRAME_XINGS);

  localparam [RING_W-1:0] STEP_AHEAD = LAG - 1;
  localparam [XING_W-1:0] FIRST_BACK = LAG - 1;
  localparam [LEN_W-1:0] LEN_ONE = 1;

  // ---------------------------------------------------------------------------
  // BCID of the step crossing
  // ---------------------------------------------------------------------------
  // The bunch counter moves on at the next slot, which can come before the
  // step after a wrong-phase strobe, so the BCID follows the step pipeline.
  reg              slot1_reg;
  reg [BCID_W-1:0] step_bcid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      slot1_reg     <= 1'b0;
      step_bcid_reg <= {BCID_W{1'b0}};
    end else begin
      slot1_reg <= i_slot;
      if (slot1_reg) step_bcid_reg <= i_bcid;
    end
  end

  // ---------------------------------------------------------------------------
  // Open frame
  // ---------------------------------------------------------------------------
  reg               open_reg;
  reg  [ LEN_W-1:0] open_len_reg;
  reg  [BCID_W-1:0] open_bcid_reg;

  wire              boundary;
  wire              close;

  assign boundary = (step_bcid_reg[ALIGN_W-1:0] == {ALIGN_W{1'b0}});
  assign close    = i_step && boundary && open_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg      <= 1'b0;
      open_len_reg  <= {LEN_W{1'b0}};
      open_bcid_reg <= {BCID_W{1'b0}};
    end else if (i_step) begin
      if (boundary) begin
        open_reg      <= i_stream_en;
        open_len_reg  <= LEN_ONE;
        open_bcid_reg <= step_bcid_reg;
      end else if (open_reg) begin
        open_len_reg <= open_len_reg + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Release ring
  // ---------------------------------------------------------------------------
  // Entries are indexed by the low bits of the release crossing. The slot
  // runs exactly once per crossing index, wrong-phase strobes included.
  reg  [RING_DEPTH-1:0] pending_reg;
  reg  [     LEN_W-1:0] len_mem     [0:RING_DEPTH-1];
  reg  [    BCID_W-1:0] bcid_mem    [0:RING_DEPTH-1];

  wire [    RING_W-1:0] write_index;
  wire [    XING_W-1:0] slot_xing;
  wire [    RING_W-1:0] read_index;
  wire                  due;

  assign write_index = i_step_xing[RING_W-1:0] + STEP_AHEAD;
  assign slot_xing   = i_run ? i_xing + 1'b1 : {XING_W{1'b0}};
  assign read_index  = slot_xing[RING_W-1:0];
  assign due         = i_slot && pending_reg[read_index];

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg <= {RING_DEPTH{1'b0}};
    end else begin
      if (due) pending_reg[read_index] <= 1'b0;
      if (close) pending_reg[write_index] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (close) begin
      len_mem[write_index]  <= open_len_reg;
      bcid_mem[write_index] <= open_bcid_reg;
    end
  end

  // ---------------------------------------------------------------------------
  // Requests and frame counter
  // ---------------------------------------------------------------------------
  // The counter takes each request one cycle after its release, so the late
  // release strobe only selects the number and never enters the increment.
  reg  [NUM_W-1:0] frame_base_reg;
  wire [NUM_W-1:0] frame_num;

  assign frame_num = frame_base_reg + {{(NUM_W - 1) {1'b0}}, m_str_valid};

  always @(posedge clk) begin
    if (!rst_n) begin
      frame_base_reg <= {NUM_W{1'b0}};
      m_str_valid    <= 1'b0;
      m_str_first    <= {XING_W{1'b0}};
      m_str_len      <= {LEN_W{1'b0}};
      m_str_bcid     <= {BCID_W{1'b0}};
      m_str_num      <= {NUM_W{1'b0}};
    end else begin
      frame_base_reg <= frame_num;
      m_str_valid    <= due;
      if (due) begin
        m_str_first <= slot_xing - FIRST_BACK - {{(XING_W - LEN_W) {1'b0}}, len_mem[read_index]};
        m_str_len   <= len_mem[read_index];
        m_str_bcid  <= bcid_mem[read_index];
        m_str_num   <= frame_num;
      end
    end
  end

  assign o_frame_num = frame_num;

endmodule

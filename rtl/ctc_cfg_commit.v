// ===========================================================================
// ctc_cfg_commit.v : commit at the orbit boundary and group switching
// ===========================================================================
`include "ctc_defs.vh"

module ctc_cfg_commit (
    input wire clk,
    input wire rst_n,

    // Time base
    input wire i_run,
    input wire i_orbit,

    // Requests
    input wire i_commit,
    input wire i_clear,

    // Shadow parity, whole and by group
    input wire i_parity_err,
    input wire i_edge_err,
    input wire i_deskew_err,
    input wire i_coinc_err,
    input wire i_scan_err,

    // Group switches
    output wire o_load_edge,
    output wire o_load_deskew,
    output wire o_load_coinc,
    output wire o_load_scan,
    output wire o_load_now,
    output wire o_hold,

    // Status
    output wire        o_pending,
    output wire        o_refused,
    output wire        o_load_err,
    output wire [15:0] o_commit_cnt,
    output wire [15:0] o_refused_cnt,
    output wire [15:0] o_load_err_cnt
);

  // -------------------------------------------------------------------------
  // Group delays
  // -------------------------------------------------------------------------
  localparam DELAY_EDGE = `CTC_CDLY_EDGE;
  localparam DELAY_DESKEW = `CTC_CDLY_DESKEW;
  localparam DELAY_COINC = `CTC_CDLY_COINC;
  localparam DELAY_SCAN = `CTC_CDLY_SCAN;
  localparam DELAY_MAX_12 = (DELAY_EDGE > DELAY_DESKEW) ? DELAY_EDGE : DELAY_DESKEW;
  localparam DELAY_MAX_34 = (DELAY_COINC > DELAY_SCAN) ? DELAY_COINC : DELAY_SCAN;
  localparam DELAY_MAX = (DELAY_MAX_12 > DELAY_MAX_34) ? DELAY_MAX_12 : DELAY_MAX_34;
  localparam COUNT_W = $clog2(DELAY_MAX + 2);

  localparam [COUNT_W-1:0] COUNT_EDGE = DELAY_EDGE[COUNT_W-1:0];
  localparam [COUNT_W-1:0] COUNT_DESKEW = DELAY_DESKEW[COUNT_W-1:0];
  localparam [COUNT_W-1:0] COUNT_COINC = DELAY_COINC[COUNT_W-1:0];
  localparam [COUNT_W-1:0] COUNT_SCAN = DELAY_SCAN[COUNT_W-1:0];
  localparam [COUNT_W-1:0] COUNT_LAST = DELAY_MAX[COUNT_W-1:0];

  // -------------------------------------------------------------------------
  // Boundary decision
  // -------------------------------------------------------------------------
  // A boundary that meets a commit still switching takes nothing, and the
  // armed request waits for the next one.
  reg                armed_reg;
  reg                switching_reg;
  reg  [COUNT_W-1:0] count_reg;

  wire               take;
  wire               accept;
  wire               refuse;

  assign take   = i_run && i_orbit && armed_reg && !switching_reg;
  assign accept = take && !i_parity_err;
  assign refuse = take && i_parity_err;

  always @(posedge clk) begin
    if (!rst_n) begin
      armed_reg <= 1'b0;
    end else if (i_commit) begin
      armed_reg <= 1'b1;
    end else if (take) begin
      armed_reg <= 1'b0;
    end
  end

  // -------------------------------------------------------------------------
  // Group sequence
  // -------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      switching_reg <= 1'b0;
      count_reg     <= {COUNT_W{1'b0}};
    end else if (accept) begin
      switching_reg <= DELAY_MAX > 0;
      count_reg     <= {{(COUNT_W - 1) {1'b0}}, 1'b1};
    end else if (switching_reg) begin
      switching_reg <= count_reg != COUNT_LAST;
      count_reg     <= count_reg + {{(COUNT_W - 1) {1'b0}}, 1'b1};
    end
  end

  wire due_edge;
  wire due_deskew;
  wire due_coinc;
  wire due_scan;

  // Constant delays, so each selection keeps one side
  // verilator coverage_off
  assign due_edge = (DELAY_EDGE == 0) ? accept : (switching_reg && count_reg == COUNT_EDGE);
  assign due_deskew = (DELAY_DESKEW == 0) ? accept : (switching_reg && count_reg == COUNT_DESKEW);
  assign due_coinc = (DELAY_COINC == 0) ? accept : (switching_reg && count_reg == COUNT_COINC);
  assign due_scan = (DELAY_SCAN == 0) ? accept : (switching_reg && count_reg == COUNT_SCAN);
  // verilator coverage_on

  // A group whose shadow fails its own check keeps its active values
  assign o_load_edge = due_edge && !i_edge_err;
  assign o_load_deskew = due_deskew && !i_deskew_err;
  assign o_load_coinc = due_coinc && !i_coinc_err;
  assign o_load_scan = due_scan && !i_scan_err;
  assign o_load_now = accept;

  // Writes are held in every boundary cycle that takes a commit, refused or
  // not, to keep the parity check of every register out of the write path.
  // After a refusal the held write lands one cycle later.
  assign o_hold = take || switching_reg;

  // -------------------------------------------------------------------------
  // Status
  // -------------------------------------------------------------------------
  reg        refused_reg;
  reg [15:0] commit_cnt_reg;
  reg [15:0] refused_cnt_reg;

  always @(posedge clk) begin
    if (!rst_n || i_clear) begin
      refused_reg     <= 1'b0;
      commit_cnt_reg  <= 16'd0;
      refused_cnt_reg <= 16'd0;
    end else begin
      if (accept) begin
        refused_reg <= 1'b0;
        if (commit_cnt_reg != 16'hFFFF) begin
          commit_cnt_reg <= commit_cnt_reg + 16'd1;
        end
      end
      if (refuse) begin
        refused_reg <= 1'b1;
        if (refused_cnt_reg != 16'hFFFF) begin
          refused_cnt_reg <= refused_cnt_reg + 16'd1;
        end
      end
    end
  end

  // -------------------------------------------------------------------------
  // Groups not loaded
  // -------------------------------------------------------------------------
  // The events are registered before the count, to keep the adder off the
  // parity trees.
  reg  [ 2:0] skip_events_reg;
  reg         load_err_reg;
  reg  [15:0] load_err_cnt_reg;
  wire [16:0] load_err_sum;

  // A clear keeps the events still in the register, so they count after it
  assign load_err_sum = {1'b0, load_err_cnt_reg & {16{~i_clear}}} + {14'd0, skip_events_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      skip_events_reg  <= 3'd0;
      load_err_reg     <= 1'b0;
      load_err_cnt_reg <= 16'd0;
    end else begin
      skip_events_reg <= {2'd0, due_edge && i_edge_err} + {2'd0, due_deskew && i_deskew_err} +
                         {2'd0, due_coinc && i_coinc_err} + {2'd0, due_scan && i_scan_err};
      load_err_reg <= (load_err_reg && !i_clear) || (skip_events_reg != 3'd0);
      load_err_cnt_reg <= load_err_sum[16] ? 16'hFFFF : load_err_sum[15:0];
    end
  end

  assign o_pending      = armed_reg;
  assign o_refused      = refused_reg;
  assign o_load_err     = load_err_reg;
  assign o_commit_cnt   = commit_cnt_reg;
  assign o_refused_cnt  = refused_cnt_reg;
  assign o_load_err_cnt = load_err_cnt_reg;

endmodule

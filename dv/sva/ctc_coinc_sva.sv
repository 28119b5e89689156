// =============================================================================
// ctc_coinc_sva.sv : checker bound into ctc_coinc
// =============================================================================
`include "ctc_defs.vh"

module ctc_coinc_sva #(
    parameter N_BOARDS = 16
) (
    input wire                                  clk,
    input wire                                  rst_n,
    input wire                                  s_map_valid,
    input wire [             `CTC_ROAD_W_W-1:0] i_road_width,
    input wire                                  m_trig_valid,
    input wire [               `CTC_BCID_W-1:0] m_trig_bcid,
    input wire [                           2:0] m_trig_count,
    input wire [`CTC_MAX_CAND*`CTC_STRIP_W-1:0] m_trig_strip,
    input wire [ `CTC_MAX_CAND*`CTC_LAYERS-1:0] m_trig_layers,
    input wire                                  m_trig_overflow
);

  localparam N_STRIPS = 4 * N_BOARDS;
  localparam DEPTH = `CTC_TRIG_LATENCY - `CTC_MAP_DELAY;

  // ---------------------------------------------------------------------------
  // Map input
  // ---------------------------------------------------------------------------
  a_map_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(s_map_valid))
  else $error("ctc_coinc: s_map_valid unknown");

  a_road_width_legal :
  assert property (@(posedge clk) disable iff (!rst_n) s_map_valid |-> i_road_width <= 2'd2)
  else $error("ctc_coinc: road width %0d with a map", i_road_width);

  // ---------------------------------------------------------------------------
  // Constant latency
  // ---------------------------------------------------------------------------
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) s_map_valid |-> ##DEPTH m_trig_valid)
  else $error("ctc_coinc: no primitive %0d cycles after a map", DEPTH);

  a_no_extra :
  assert property (@(posedge clk) disable iff (!rst_n) m_trig_valid |-> $past(s_map_valid, DEPTH))
  else $error("ctc_coinc: primitive without a map %0d cycles before", DEPTH);

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !m_trig_valid)
  else $error("ctc_coinc: primitive in the cycle after reset");

  // ---------------------------------------------------------------------------
  // Primitive fields
  // ---------------------------------------------------------------------------
  a_fields_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {m_trig_valid, m_trig_bcid, m_trig_count, m_trig_strip, m_trig_layers, m_trig_overflow}
  ))
  else $error("ctc_coinc: unknown primitive output");

  a_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !m_trig_valid |-> ({
    m_trig_bcid, m_trig_count, m_trig_strip, m_trig_layers, m_trig_overflow
  } == '0))
  else $error("ctc_coinc: primitive fields not 0 between primitives");

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) m_trig_valid |-> m_trig_count <= 3'd4)
  else $error("ctc_coinc: count %0d", m_trig_count);

  a_overflow_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_trig_valid && m_trig_overflow |-> m_trig_count == 3'd4)
  else $error("ctc_coinc: overflow with count %0d", m_trig_count);

  genvar slot;

  for (slot = 0; slot < `CTC_MAX_CAND; slot = slot + 1) begin : g_slot
    wire [`CTC_STRIP_W-1:0] strip = m_trig_strip[slot*`CTC_STRIP_W+:`CTC_STRIP_W];
    wire [ `CTC_LAYERS-1:0] layers = m_trig_layers[slot*`CTC_LAYERS+:`CTC_LAYERS];

    a_unused_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_trig_valid && m_trig_count <= slot |-> strip == '0 && layers == '0)
    else $error("ctc_coinc: unused candidate %0d not 0", slot);

    a_strip_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_trig_valid && m_trig_count > slot |-> strip < N_STRIPS)
    else $error("ctc_coinc: candidate %0d at strip %0d", slot, strip);

    a_three_layers :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_trig_valid && m_trig_count > slot |-> $countones(
        layers
    ) >= 3)
    else $error("ctc_coinc: candidate %0d with layers %b", slot, layers);

    if (slot > 0) begin : g_order
      wire [`CTC_STRIP_W-1:0] below = m_trig_strip[(slot-1)*`CTC_STRIP_W+:`CTC_STRIP_W];

      a_lowest_first :
      assert property (@(posedge clk) disable iff (!rst_n)
          m_trig_valid && m_trig_count > slot |-> strip > below)
      else $error("ctc_coinc: candidate %0d at %0d not above %0d", slot, strip, below);
    end
  end

endmodule

bind ctc_coinc ctc_coinc_sva #(
    .N_BOARDS(N_BOARDS)
) u_ctc_coinc_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_map_valid    (s_map_valid),
    .i_road_width   (i_road_width),
    .m_trig_valid   (m_trig_valid),
    .m_trig_bcid    (m_trig_bcid),
    .m_trig_count   (m_trig_count),
    .m_trig_strip   (m_trig_strip),
    .m_trig_layers  (m_trig_layers),
    .m_trig_overflow(m_trig_overflow)
);

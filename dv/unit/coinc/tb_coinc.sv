// =============================================================================
// tb_coinc.sv : road finding and primitive test of ctc_coinc
// =============================================================================
`include "ctc_defs.vh"

module tb_coinc #(
    parameter N_BOARDS = 4,
    parameter N_RANDOM = 3000
);

  localparam N_STRIPS = 4 * N_BOARDS;
  localparam N_CH = 16 * N_BOARDS;
  localparam LAYERS = `CTC_LAYERS;
  localparam MAX_CAND = `CTC_MAX_CAND;
  localparam STRIP_W = `CTC_STRIP_W;
  localparam LATENCY = `CTC_TRIG_LATENCY - `CTC_MAP_DELAY;
  localparam WATCHDOG_CYCLES = 40 * N_RANDOM + 20000;

  // ---------------------------------------------------------------------------
  // Clock and device under test
  // ---------------------------------------------------------------------------
  logic                        clk = 1'b0;
  logic                        rst_n;
  logic                        map_valid;
  logic [     `CTC_BCID_W-1:0] map_bcid;
  logic [            N_CH-1:0] map_bits;
  logic [                 1:0] road_width;
  logic                        trig_valid;
  logic [     `CTC_BCID_W-1:0] trig_bcid;
  logic [                 2:0] trig_count;
  logic [MAX_CAND*STRIP_W-1:0] trig_strip;
  logic [ MAX_CAND*LAYERS-1:0] trig_layers;
  logic                        trig_overflow;

  always #5 clk = ~clk;

  ctc_coinc #(
      .N_BOARDS(N_BOARDS)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_map_valid    (map_valid),
      .s_map_bcid     (map_bcid),
      .s_map          (map_bits),
      .i_road_width   (road_width),
      .m_trig_valid   (trig_valid),
      .m_trig_bcid    (trig_bcid),
      .m_trig_count   (trig_count),
      .m_trig_strip   (trig_strip),
      .m_trig_layers  (trig_layers),
      .m_trig_overflow(trig_overflow)
  );

  // ---------------------------------------------------------------------------
  // Reference model (interface specification, road finding)
  // ---------------------------------------------------------------------------
  typedef struct {
    longint                      due;
    logic [`CTC_BCID_W-1:0]      bcid;
    int                          count;
    logic [MAX_CAND*STRIP_W-1:0] strip;
    logic [MAX_CAND*LAYERS-1:0]  layers;
    bit                          overflow;
    int                          total;
    int                          width;
    bit                          split;
  } primitive_t;

  function automatic primitive_t model(input logic [N_CH-1:0] map, input int width);
    bit         match     [  LAYERS] [N_STRIPS];
    bit         fire      [N_STRIPS];
    int         found     [       $];
    int         strip;
    int         run_first;
    int         run_last;
    int         length;
    primitive_t result;

    result.split = 1'b0;
    for (int layer = 0; layer < LAYERS; layer++) begin
      for (int s = 0; s < N_STRIPS; s++) begin
        match[layer][s] = 1'b0;
        for (int t = s - width; t <= s + width; t++) begin
          if (t >= 0 && t < N_STRIPS && map[layer*N_STRIPS+t]) match[layer][s] = 1'b1;
        end
      end
    end
    for (int s = 0; s < N_STRIPS; s++) begin
      int layers_matched = 0;
      for (int layer = 0; layer < LAYERS; layer++) layers_matched += match[layer][s];
      fire[s] = (layers_matched >= 3);
    end

    // Runs of firing roads, cut into segments of 2W+1 from the lowest strip
    strip = 0;
    while (strip < N_STRIPS) begin
      if (!fire[strip]) begin
        strip++;
      end else begin
        run_first = strip;
        while (strip < N_STRIPS && fire[strip]) strip++;
        run_last = strip - 1;
        for (int first = run_first; first <= run_last; first += 2 * width + 1) begin
          length = run_last - first + 1;
          if (length > 2 * width + 1) length = 2 * width + 1;
          found.push_back(first + (length - 1) / 2);
          if (first > run_first) result.split = 1'b1;
        end
      end
    end

    result.strip    = '0;
    result.layers   = '0;
    result.total    = found.size();
    result.count    = (found.size() > MAX_CAND) ? MAX_CAND : found.size();
    result.overflow = (found.size() > MAX_CAND);
    result.width    = width;
    for (int slot = 0; slot < result.count; slot++) begin
      result.strip[slot*STRIP_W+:STRIP_W] = STRIP_W'(found[slot]);
      for (int layer = 0; layer < LAYERS; layer++) begin
        result.layers[slot*LAYERS+layer] = match[layer][found[slot]];
      end
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
  // Inputs and outputs are both read at the clock edge, so a map seen at edge
  // n must give its primitive at edge n + LATENCY.
  primitive_t expected           [         $];
  longint     cycle = 0;
  int         checks = 0;
  int         errors = 0;
  int         primitives = 0;
  int         idle_checks = 0;
  int         resets = 0;
  int         dropped = 0;
  int         count_seen         [MAX_CAND+1];
  int         width_seen         [         3];
  int         overflow_seen = 0;
  int         edge_low_seen = 0;
  int         edge_high_seen = 0;
  int         split_seen = 0;

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $error("cycle %0d: %s", cycle, message);
  endtask

  bit reset_seen = 1'b0;

  always @(posedge clk) begin
    cycle++;

    // Output side, from the first reset on
    if (!reset_seen) begin
      if (rst_n === 1'b0) reset_seen = 1'b1;
    end else if (expected.size() > 0 && expected[0].due == cycle) begin
      primitive_t want;
      want = expected.pop_front();
      checks++;
      if (trig_valid !== 1'b1) begin
        fail("primitive missing");
      end else begin
        primitives++;
        if (trig_bcid !== want.bcid) fail($sformatf("bcid %0d expected %0d", trig_bcid, want.bcid));
        if (trig_count !== 3'(want.count)) begin
          fail($sformatf("count %0d expected %0d (W=%0d)", trig_count, want.count, want.width));
        end
        if (trig_strip !== want.strip) begin
          fail($sformatf("strips %h expected %h (W=%0d)", trig_strip, want.strip, want.width));
        end
        if (trig_layers !== want.layers) begin
          fail($sformatf("layers %h expected %h (W=%0d)", trig_layers, want.layers, want.width));
        end
        if (trig_overflow !== want.overflow) begin
          fail($sformatf("overflow %b expected %b", trig_overflow, want.overflow));
        end
        count_seen[want.count]++;
        width_seen[want.width]++;
        if (want.overflow) overflow_seen++;
        if (want.split) split_seen++;
        for (int slot = 0; slot < want.count; slot++) begin
          if (want.strip[slot*STRIP_W+:STRIP_W] == 0) edge_low_seen++;
          if (want.strip[slot*STRIP_W+:STRIP_W] == N_STRIPS - 1) edge_high_seen++;
        end
      end
    end else begin
      idle_checks++;
      if (trig_valid !== 1'b0) fail("primitive without a map");
      if ({trig_bcid, trig_count, trig_strip, trig_layers, trig_overflow} !== '0) begin
        fail("fields not 0 between primitives");
      end
    end

    // Input side; reset abandons every map in flight
    if (rst_n !== 1'b1) begin
      dropped += expected.size();
      expected.delete();
    end else if (map_valid === 1'b1) begin
      primitive_t want;
      want      = model(map_bits, int'(road_width));
      want.due  = cycle + LATENCY;
      want.bcid = map_bcid;
      expected.push_back(want);
    end
  end

  // ---------------------------------------------------------------------------
  // Map builders
  // ---------------------------------------------------------------------------
  function automatic void set_hit(inout logic [N_CH-1:0] map, input int layer, input int strip);
    if (strip >= 0 && strip < N_STRIPS) map[layer*N_STRIPS+strip] = 1'b1;
  endfunction

  // Track through all layers with a slope in strips per layer, one layer
  // optionally missing
  function automatic void add_track(inout logic [N_CH-1:0] map, input int strip, input int slope,
                                    input int missing);
    for (int layer = 0; layer < LAYERS; layer++) begin
      if (layer != missing) set_hit(map, layer, strip + slope * (layer - 1));
    end
  endfunction

  function automatic logic [N_CH-1:0] random_map(input int percent);
    logic [N_CH-1:0] map = '0;
    for (int c = 0; c < N_CH; c++) map[c] = ($urandom_range(99) < percent);
    return map;
  endfunction

  function automatic logic [N_CH-1:0] track_map(input int tracks, input int noise_percent);
    logic [N_CH-1:0] map = random_map(noise_percent);
    for (int track = 0; track < tracks; track++) begin
      add_track(map, $urandom_range(N_STRIPS - 1), $urandom_range(2) - 1, ($urandom_range(2
                ) == 0) ? $urandom_range(LAYERS - 1) : -1);
    end
    return map;
  endfunction

  // ---------------------------------------------------------------------------
  // Driver
  // ---------------------------------------------------------------------------
  int gap_mode = 0;

  task automatic idle(input int cycles);
    repeat (cycles) begin
      @(posedge clk);
      #1;
      map_valid = 1'b0;
      map_bits  = N_CH'($urandom);
      map_bcid  = `CTC_BCID_W'($urandom);
      if ($urandom_range(3) == 0) road_width = 2'($urandom_range(2));
    end
  endtask

  // One map, after the gap of the current mode: a crossing apart or closer
  task automatic send(input logic [N_CH-1:0] map, input int width);
    case (gap_mode)
      0: idle(`CTC_PHASES - 1);
      1: idle($urandom_range(0, 3));
      default: idle($urandom_range(0, 2 * `CTC_PHASES));
    endcase
    @(posedge clk);
    #1;
    map_valid  = 1'b1;
    map_bits   = map;
    map_bcid   = `CTC_BCID_W'($urandom_range(3563));
    road_width = 2'(width);
  endtask

  task automatic send_all_widths(input logic [N_CH-1:0] map);
    for (int width = 0; width <= 2; width++) send(map, width);
  endtask

  task automatic pulse_reset(input int cycles);
    @(posedge clk);
    #1;
    rst_n     = 1'b0;
    map_valid = 1'b0;
    resets++;
    repeat (cycles) begin
      @(posedge clk);
      #1;
      // Maps presented in reset must be ignored
      map_valid = ($urandom_range(1) == 1);
      map_bits  = N_CH'($urandom);
    end
    rst_n     = 1'b1;
    map_valid = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Directed cases
  // ---------------------------------------------------------------------------
  task automatic directed();
    logic [N_CH-1:0] map;
    int              middle = N_STRIPS / 2;

    // Empty and full maps
    send_all_widths('0);
    send_all_widths('1);

    // Straight tracks at both edges and in the middle, every layer missing
    for (int missing = -1; missing < LAYERS; missing++) begin
      map = '0;
      add_track(map, 0, 0, missing);
      send_all_widths(map);
      map = '0;
      add_track(map, N_STRIPS - 1, 0, missing);
      send_all_widths(map);
      map = '0;
      add_track(map, middle, 1, missing);
      send_all_widths(map);
    end

    // Sloped tracks that only fire with a wide road
    for (int slope = -2; slope <= 2; slope++) begin
      map = '0;
      add_track(map, middle, slope, -1);
      send_all_widths(map);
    end

    // Two tracks whose roads touch, and two whose roads overlap
    for (int width = 0; width <= 2; width++) begin
      for (int apart = 1; apart <= 2 * width + 3; apart++) begin
        map = '0;
        add_track(map, 3, 0, -1);
        add_track(map, 3 + apart, 0, -1);
        send(map, width);
      end
    end

    // Exactly four and exactly five isolated tracks
    for (int width = 0; width <= 2; width++) begin
      for (int tracks = 3; tracks <= 6; tracks++) begin
        map = '0;
        for (int track = 0; track < tracks && track * (2 * width + 2) < N_STRIPS; track++) begin
          add_track(map, track * (2 * width + 2), 0, track % LAYERS);
        end
        send(map, width);
      end
    end

    // Two of four layers never fire, whatever the width
    for (int first = 0; first < LAYERS; first++) begin
      for (int second = first + 1; second < LAYERS; second++) begin
        map = '0;
        for (int strip = 0; strip < N_STRIPS; strip++) begin
          set_hit(map, first, strip);
          set_hit(map, second, strip);
        end
        send_all_widths(map);
      end
    end

    // Three layers just outside the road
    for (int width = 0; width <= 2; width++) begin
      map = '0;
      set_hit(map, 0, middle);
      set_hit(map, 1, middle + width + 1);
      set_hit(map, 2, middle + 2 * width + 2);
      send(map, width);
    end

    // Long runs ending at the top strip, of every length up to twelve
    for (int width = 0; width <= 2; width++) begin
      for (int length = 1; length <= 12 && length <= N_STRIPS; length++) begin
        map = '0;
        for (int strip = N_STRIPS - length; strip < N_STRIPS; strip++) begin
          add_track(map, strip, 0, -1);
        end
        send(map, width);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $error("TEST FAILED tb_coinc: watchdog after %0d cycles", WATCHDOG_CYCLES);
    $fatal(1);
  end

  initial begin
    $display("TEST STARTED tb_coinc N_BOARDS=%0d", N_BOARDS);
    rst_n      = 1'b0;
    map_valid  = 1'b0;
    map_bits   = '0;
    map_bcid   = '0;
    road_width = 2'd1;
    repeat (4) @(posedge clk);
    #1;
    rst_n     = 1'b1;

    // A map in the first cycle after reset
    map_valid = 1'b1;
    map_bits  = '1;
    map_bcid  = 12'd7;

    gap_mode  = 0;
    directed();
    gap_mode = 1;
    directed();

    for (int index = 0; index < N_RANDOM; index++) begin
      gap_mode = (index / 200) % 3;
      case ($urandom_range(
          3
      ))
        0: send(random_map($urandom_range(1, 60)), $urandom_range(2));
        1: send(track_map($urandom_range(0, 8), 0), $urandom_range(2));
        default: send(track_map($urandom_range(0, 8), $urandom_range(0, 8)), $urandom_range(2));
      endcase

      // Reset in mid-stream, then a map in the first cycle after it
      if (index % 500 == 250) begin
        idle($urandom_range(0, LATENCY));
        pulse_reset($urandom_range(1, 3));
        map_valid  = 1'b1;
        map_bits   = track_map(4, 2);
        road_width = 2'($urandom_range(2));
      end
    end
    idle(2 * LATENCY);

    if (errors == 0 && expected.size() == 0 && primitives > N_RANDOM && checks == primitives &&
        resets >= 2 && dropped > 0 && overflow_seen > 0 && edge_low_seen > 0 && edge_high_seen > 0 &&
        split_seen > 0 && count_seen[4] > 0 && count_seen[0] > 0 && width_seen[0] > 0 &&
        width_seen[1] > 0 && width_seen[2] > 0) begin
      $display("TEST PASSED tb_coinc N_BOARDS=%0d primitives=%0d idle=%0d resets=%0d dropped=%0d",
               N_BOARDS, primitives, idle_checks, resets, dropped);
      $display("  counts 0..4: %0d %0d %0d %0d %0d, overflow %0d, W 0/1/2: %0d %0d %0d",
               count_seen[0], count_seen[1], count_seen[2], count_seen[3], count_seen[4],
               overflow_seen, width_seen[0], width_seen[1], width_seen[2]);
    end else begin
      $error("TEST FAILED tb_coinc errors=%0d checks=%0d primitives=%0d pending=%0d resets=%0d",
             errors, checks, primitives, expected.size(), resets);
      $error("  counts 0..4: %0d %0d %0d %0d %0d, overflow %0d, edges %0d/%0d, split %0d",
             count_seen[0], count_seen[1], count_seen[2], count_seen[3], count_seen[4],
             overflow_seen, edge_low_seen, edge_high_seen, split_seen);
    end
    $finish;
  end

endmodule

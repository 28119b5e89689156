// ===========================================================================
// ctc_hit_gen.svh : channel pulse generator and sample renderer
// ===========================================================================
// Pulses are kept per channel as merged spans of absolute testbench bins
// (bin 40*g+f of testbench crossing g), so that overlapping pulses form one
// continuous high level as the sampler would deliver it.

class ctc_span_list;
  longint span_start[$];
  longint span_end[$];

  function void add(longint s, longint e);
    int i;
    if (e <= s) return;
    i = 0;
    while (i < span_start.size() && span_end[i] < s) i++;
    if (i == span_start.size() || span_start[i] > e) begin
      span_start.insert(i, s);
      span_end.insert(i, e);
      return;
    end
    if (span_start[i] > s) span_start[i] = s;
    if (span_end[i] < e) span_end[i] = e;
    while (i + 1 < span_start.size() && span_start[i + 1] <= span_end[i]) begin
      if (span_end[i + 1] > span_end[i]) span_end[i] = span_end[i + 1];
      span_start.delete(i + 1);
      span_end.delete(i + 1);
    end
  endfunction
endclass

class ctc_hit_gen;
  int             n_ch;
  int             n_strips;
  ctc_span_list   spans[];
  bit [39:0]      vec[];
  int             active_ch[$];

  // Cable and flight time per channel, in bins (65 to 116 ns), a shift of
  // every arrival and a drift per board
  int             cable[];
  int             shift;
  int             drift[16];

  // Knobs, in parts per million per crossing unless named otherwise
  int             noise_ppm;
  int             track_ppm;
  int             double_pct;
  int             long_pct;
  int             jitter_bins;
  bit             enable;

  // Counts for the log and the cover points
  int             noise_pulses;
  int             tracks;

  // Colliding bunches only, for the noise monitor's quiet crossings. The
  // assigned crossing of a pulse is estimated with offset_bins and the bunch
  // counter extrapolated from bcid_ref, so a BCR in between moves it.
  localparam int  COLLIDING_LAST = 3443;
  bit             colliding_only;
  int             offset_bins[];
  longint         bcid_ref_g;
  int             bcid_ref;

  // Noise floor on every channel and noisy channels, short pulses in every
  // crossing
  int             floor_ppm;
  int             noisy_ppm[int];
  longint         noisy_first[int];
  longint         noisy_last[int];
  int             floor_pulses;
  int             noisy_pulses;

  function new(int n_ch);
    this.n_ch  = n_ch;
    n_strips   = n_ch / 4;
    spans      = new[n_ch];
    vec        = new[n_ch];
    cable      = new[n_ch];
    offset_bins = new[n_ch];
    foreach (spans[c]) spans[c] = new();
    noise_ppm   = 20000;
    track_ppm   = 20000;
    double_pct  = 5;
    long_pct    = 3;
    jitter_bins = 3;
    enable      = 1;
    // 65 to 116 ns in 0.624 ns bins
    foreach (cable[c]) cable[c] = $urandom_range(104, 186);
    foreach (drift[b]) drift[b] = 0;
    bcid_ref_g = -1;
  endfunction

  // ---------------------------------------------------------------------------
  // Noise monitor stimulus
  // ---------------------------------------------------------------------------
  function int bcid_estimate(longint g);
    longint d;
    if (bcid_ref_g < 0) return 0;
    d = (longint'(bcid_ref) + g - bcid_ref_g) % 3564;
    if (d < 0) d += 3564;
    return int'(d);
  endfunction

  // Whether a pulse of channel c starting at absolute bin t is assigned to
  // a colliding bunch
  function bit colliding(int c, longint t);
    longint a;
    if (!colliding_only) return 1;
    a = (t + offset_bins[c]) / 40;
    return bcid_estimate(a) <= COLLIDING_LAST;
  endfunction

  function void add_noisy(int c, longint first_g, int ppm);
    noisy_ppm[c]   = ppm;
    noisy_first[c] = first_g;
    noisy_last[c]  = 64'h7FFF_FFFF_FFFF_FFFF;
  endfunction

  function void stop_noisy(int c, longint last_g);
    if (noisy_ppm.exists(c)) noisy_last[c] = last_g;
  endfunction

  function void clear_noisy();
    noisy_ppm.delete();
    noisy_first.delete();
    noisy_last.delete();
  endfunction

  // Floor and noisy pulses starting in crossing g
  function void generate_noise(longint g);
    if (floor_ppm > 0)
      for (int c = 0; c < n_ch; c++)
        if ($urandom_range(0, 999999) < floor_ppm) begin
          add_pulse(c, 40 * g + $urandom_range(0, 39), $urandom_range(2, 6));
          floor_pulses++;
        end
    foreach (noisy_ppm[c])
      if (g >= noisy_first[c] && g <= noisy_last[c] && $urandom_range(0, 999999) < noisy_ppm[c]) begin
        add_pulse(c, 40 * g + $urandom_range(0, 33), $urandom_range(2, 6));
        noisy_pulses++;
      end
  endfunction

  function void add_pulse(int c, longint start, int width);
    spans[c].add(start, start + width);
  endfunction

  // A pulse of ordinary, long or double shape
  function void add_shaped(int c, longint start);
    int width;
    width = $urandom_range(3, 24);
    if ($urandom_range(99) < long_pct) width = $urandom_range(60, 130);
    add_pulse(c, start, width);
    if ($urandom_range(99) < double_pct)
      add_pulse(c, start + width + $urandom_range(1, 12), $urandom_range(1, 8));
  endfunction

  // A track of bunch g at strip s: one hit per layer, some layers missing
  function void add_track(longint g, int strip, int layers_mask);
    bit made;
    made = 0;
    for (int l = 0; l < 4; l++) begin
      int s, c;
      longint t;
      if (!layers_mask[l]) continue;
      s = strip + $urandom_range(0, 2) - 1;
      if (s < 0) s = 0;
      if (s >= n_strips) s = n_strips - 1;
      c = l * n_strips + s;
      t = 40 * g + delay(c) + int'($urandom_range(0, jitter_bins));
      if (!colliding(c, t)) continue;
      add_shaped(c, t);
      made = 1;
    end
    if (made) tracks++;
  endfunction

  // Arrival delay of channel c in bins
  function int delay(int c);
    return cable[c] + shift + drift[c / 16];
  endfunction

  // A test-pulse strobe high over bins start to end - 1 of board b reaches
  // every channel of the board through its own delay
  function void add_strobe(int b, longint start, longint stop);
    for (int c = 16 * b; c < 16 * b + 16 && c < n_ch; c++)
      spans[c].add(start + delay(c), stop + delay(c));
  endfunction

  // A pulse that the calibration of aligned_ch_cfg puts at bin 20 to 23 of
  // crossing g + k0
  function void add_aligned(int c, longint g, int width);
    add_pulse(c, 40 * g + delay(c) + int'($urandom_range(0, jitter_bins)), width);
  endfunction

  // A straight track of bunch g: every layer of the mask hit at the strip
  function void add_straight_track(longint g, int strip, int layers_mask);
    for (int l = 0; l < 4; l++)
      if (layers_mask[l]) add_aligned(l * n_strips + strip, g, $urandom_range(3, 24));
    tracks++;
  endfunction

  // Stimulus whose pulses start two or more crossings after g
  function void generate_for(longint g);
    if (!enable) return;
    for (int c = 0; c < n_ch; c++) begin
      if ($urandom_range(0, 999999) < noise_ppm) begin
        longint t;
        t = 40 * (g + 2) + $urandom_range(0, 39);
        if (!colliding(c, t)) continue;
        add_shaped(c, t);
        noise_pulses++;
      end
    end
    generate_noise(g + 2);
    if ($urandom_range(0, 999999) < track_ppm) begin
      int mask;
      mask = ($urandom_range(0, 3) == 0) ? (4'hF & ~(1 << $urandom_range(0, 3))) : 4'hF;
      add_track(g, $urandom_range(0, n_strips - 1), mask);
    end
  endfunction

  // The 40 bins of every channel in testbench crossing g
  function void render(longint g);
    longint lo, hi;
    foreach (active_ch[i]) vec[active_ch[i]] = '0;
    active_ch.delete();
    lo = 40 * g;
    hi = lo + 40;
    for (int c = 0; c < n_ch; c++) begin
      ctc_span_list sl;
      sl = spans[c];
      if (sl.span_start.size() == 0 || sl.span_start[0] >= hi) continue;
      for (int i = 0; i < sl.span_start.size() && sl.span_start[i] < hi; i++) begin
        longint s, e;
        s = (sl.span_start[i] < lo) ? lo : sl.span_start[i];
        e = (sl.span_end[i] > hi) ? hi : sl.span_end[i];
        for (longint b = s; b < e; b++) vec[c][b - lo] = 1'b1;
      end
      while (sl.span_start.size() > 0 && sl.span_end[0] <= hi) begin
        void'(sl.span_start.pop_front());
        void'(sl.span_end.pop_front());
      end
      if (vec[c] != 0) active_ch.push_back(c);
    end
  endfunction

  function void clear();
    foreach (spans[c]) begin
      spans[c].span_start.delete();
      spans[c].span_end.delete();
    end
  endfunction
endclass

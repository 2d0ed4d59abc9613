// Bit-exact datapath reference model with a coefficient timeline

// One change of the coefficient set: the switch beat is known, or lies in [low, high]
class elb_coef_event;
  longint unsigned low;
  longint unsigned high;
  longint unsigned switch_beat;
  bit              resolved;
  bit              constrained;
  int unsigned     candidates;
  tb_coef_t        set_after;
  string           what;
endclass

class elb_ref_model;

  elb_tb_cfg cfg;
  elb_conv_model conv;

  // Differentiator taps H_m, m = 1..13, and scale F
  localparam int unsigned TAPS_HALF = 13;
  localparam int unsigned DIFF_SCALE = 12;
  static const
  int
  TAP[TAPS_HALF] = '{4062, -1968, 1264, -864, 656, -464, 380, -248, 216, -126, 116, -50, 69};

  tb_coef_t initial_set;
  elb_coef_event events[$];

  // Events placed from an access window; without any, every switch beat is known
  int unsigned windowed_events;

  // Results of the last resolve
  int unsigned unresolvable;
  int unsigned unique_switches;
  int unsigned ambiguous_switches;
  int unsigned unconstrained_switches;

  function new(elb_tb_cfg cfg, elb_conv_model conv);
    this.cfg = cfg;
    this.conv = conv;
    initial_set = identity();
    windowed_events = 0;
    unresolvable = 0;
    unique_switches = 0;
    ambiguous_switches = 0;
    unconstrained_switches = 0;
  endfunction

  static function tb_coef_t identity();
    tb_coef_t set;
    for (int k = 0; k < SUBADCS; k++) begin
      set.gain[k]   = GAIN_ONE;
      set.offset[k] = '0;
      set.skew[k]   = '0;
    end
    return set;
  endfunction

  // Coefficient set after every event so far
  function tb_coef_t latest();
    return events.size() == 0 ? initial_set : events[events.size()-1].set_after;
  endfunction

  // A store word takes a new register value; only coefficient words touch the datapath
  static function tb_coef_t apply_word(tb_coef_t set, int unsigned word, bit [31:0] value);
    if (word >= WORD_GAIN && word < WORD_GAIN + SUBADCS)
      set.gain[word-WORD_GAIN] = value[GAIN_W-1:0];
    else if (word >= WORD_OFFSET && word < WORD_OFFSET + SUBADCS)
      set.offset[word-WORD_OFFSET] = value[OFFSET_W-1:0];
    else if (word >= WORD_SKEW && word < WORD_SKEW + SUBADCS)
      set.skew[word-WORD_SKEW] = value[SKEW_W-1:0];
    return set;
  endfunction

  static function bit is_coef_word(int unsigned word);
    return word < WORD_SKEW + SUBADCS;
  endfunction

  // A write that landed on an unknown edge w with t_start < time(w) < t_end applies from beat w+1
  function void add_write(int unsigned word, bit [31:0] value, realtime t_start, realtime t_end,
                          string what = "");
    elb_coef_event ev;
    if (!is_coef_word(word)) return;
    ev = new();
    ev.low = conv.first_edge_after(t_start) + 1;
    ev.high = conv.last_edge_before(t_end) + 1;
    if (ev.high < ev.low) ev.high = ev.low;
    ev.set_after = apply_word(latest(), word, value);
    ev.resolved = 1'b0;
    ev.switch_beat = ev.low;
    ev.what = what == "" ? $sformatf("word %0d <= 0x%08h", word, value) : what;
    windowed_events++;
    add_event(ev);
  endfunction

  // A change whose first beat is known, such as the identity set after a converter reset
  function void add_switch(longint unsigned beat, tb_coef_t set, string what = "switch");
    elb_coef_event ev;
    ev = new();
    ev.low = beat;
    ev.high = beat;
    ev.switch_beat = beat;
    ev.set_after = set;
    ev.resolved = 1'b1;
    ev.constrained = 1'b1;
    ev.candidates = 1;
    ev.what = what;
    add_event(ev);
  endfunction

  local function void add_event(elb_coef_event ev);
    if (events.size() > 0 && events[events.size()-1].low > ev.low)
      $error("elb_ref_model: coefficient events out of order (%s)", ev.what);
    events.push_back(ev);
  endfunction

  // Set of beat n. An open switch counts as done for beats at or past the end of its window
  // and as not yet done inside it, where only resolve() decides.
  function tb_coef_t coef_of(longint unsigned beat);
    tb_coef_t set;
    int low;
    int high;
    int middle;
    // Known switch beats are in order, so the last one at or before the beat is found by halving
    if (windowed_events == 0) begin
      low  = 0;
      high = events.size();
      while (low < high) begin
        middle = (low + high) / 2;
        if (events[middle].switch_beat > beat) high = middle;
        else low = middle + 1;
      end
      return low == 0 ? initial_set : events[low-1].set_after;
    end
    set = initial_set;
    foreach (events[j]) begin
      if (events[j].resolved ? events[j].switch_beat > beat : events[j].high > beat) break;
      set = events[j].set_after;
    end
    return set;
  endfunction

  // Datapath copies
  static function longint gain_dp(bit [GAIN_W-1:0] gain);
    return (longint'(gain) + 16) >> 5;
  endfunction

  static function longint skew_dp(bit [SKEW_W-1:0] skew);
    return (sign_extend(skew, SKEW_W) + 8) >>> 4;
  endfunction

  static function longint sat16(longint value);
    if (value > 32767) return 32767;
    if (value < -32768) return -32768;
    return value;
  endfunction

  // Gain and offset stage of one sample, 4 fraction bits, unsaturated
  static function longint correct_go(int x, tb_coef_t set, int unsigned subadc);
    longint product;
    longint full;
    product = longint'(x) * gain_dp(set.gain[subadc]);
    full = product - sign_extend(set.offset[subadc], OFFSET_W) * 64;
    return (full + 1024) >>> 11;
  endfunction

  function void v_beat(longint unsigned beat, output longint v[LANES]);
    tb_coef_t set;
    set = coef_of(beat);
    for (int i = 0; i < LANES; i++) v[i] = correct_go(conv.sample_of(beat, i), set, i % SUBADCS);
  endfunction

  // Whether beat n can be predicted from what the converter has presented so far
  function bit can_predict(longint unsigned beat);
    if (cfg.is_gos()) return beat >= 1 && beat + 1 < conv.beats.size();
    return beat < conv.beats.size();
  endfunction

  function tb_out_beat_t predict(longint unsigned beat);
    tb_out_beat_t out;
    longint v_prev[LANES];
    longint v_this[LANES];
    longint v_next[LANES];
    longint window[3*LANES];
    longint sum;
    longint deriv;
    longint corr;
    tb_coef_t set;
    out = '0;
    v_beat(beat, v_this);
    if (!cfg.is_gos()) begin
      for (int i = 0; i < LANES; i++) out[OUT_W*i+:OUT_W] = OUT_W'(sat16(v_this[i]));
      return out;
    end
    v_beat(beat - 1, v_prev);
    v_beat(beat + 1, v_next);
    for (int i = 0; i < LANES; i++) begin
      window[i] = v_prev[i];
      window[LANES+i] = v_this[i];
      window[2*LANES+i] = v_next[i];
    end
    set = coef_of(beat);
    for (int i = 0; i < LANES; i++) begin
      sum = 0;
      for (int m = 1; m <= TAPS_HALF; m++)
      sum += longint'(TAP[m-1]) * (window[LANES+i+m] - window[LANES+i-m]);
      deriv = (sum + (longint'(1) << (DIFF_SCALE - 1))) >>> DIFF_SCALE;
      corr = (skew_dp(set.skew[i%SUBADCS]) * deriv + (longint'(1) << 15)) >>> 16;
      out[OUT_W*i+:OUT_W] = OUT_W'(sat16(v_this[i] + corr));
    end
    return out;
  endfunction

  // Beats whose prediction depends on where event j switches
  function void affected_range(int j, output longint unsigned first, output longint unsigned last);
    first = events[j].low > 0 ? events[j].low - 1 : 0;
    last  = events[j].high;
  endfunction

  // Resolve every open switch against the observed beats, in order; returns failures
  function int unsigned resolve(ref tb_out_beat_t observed[longint unsigned]);
    longint unsigned first;
    longint unsigned last;
    longint unsigned limit;
    longint unsigned chosen;
    longint unsigned candidate;
    int unsigned consistent;
    int unsigned checked;
    int unsigned best_errors;
    int unsigned errors;
    longint unsigned best;
    unresolvable = 0;
    unique_switches = 0;
    ambiguous_switches = 0;
    unconstrained_switches = 0;
    foreach (events[j]) begin
      if (events[j].resolved) continue;
      affected_range(j, first, last);
      // Beats that the next open switch can also reach are left to that one
      limit = last;
      if (j + 1 < events.size() && !events[j+1].resolved && events[j+1].low <= last + 2)
        limit = events[j+1].low >= 2 ? events[j+1].low - 2 : 0;
      consistent = 0;
      chosen = events[j].low;
      best = events[j].low;
      best_errors = '1;
      checked = 0;
      for (candidate = events[j].low; candidate <= events[j].high; candidate++) begin
        if (j > 0 && candidate < events[j-1].switch_beat) continue;
        events[j].switch_beat = candidate;
        events[j].resolved = 1'b1;
        errors = 0;
        checked = 0;
        for (longint unsigned n = first; n <= limit; n++) begin
          if (!observed.exists(n) || !can_predict(n)) continue;
          checked++;
          if (predict(n) != observed[n]) errors++;
        end
        events[j].resolved = 1'b0;
        if (errors == 0) begin
          if (consistent == 0) chosen = candidate;
          consistent++;
        end
        if (errors < best_errors) begin
          best_errors = errors;
          best = candidate;
        end
      end
      events[j].candidates  = consistent;
      events[j].constrained = checked > 0;
      if (checked == 0) begin
        unconstrained_switches++;
        events[j].switch_beat = events[j].low;
      end else if (consistent == 0) begin
        unresolvable++;
        events[j].switch_beat = best;
        $error("elb_ref_model: no switch beat in [%0d, %0d] matches the output for %s",
               events[j].low, events[j].high, events[j].what);
      end else begin
        events[j].switch_beat = chosen;
        if (consistent == 1) unique_switches++;
        else ambiguous_switches++;
      end
      events[j].resolved = 1'b1;
    end
    return unresolvable;
  endfunction

endclass

// Estimator model: vote windows, step sequences and coefficient states, checked write by write

typedef struct {
  bit          locked;
  int unsigned gear;
  bit          last_up;
  int unsigned alt_run;
  int unsigned block_steps;
  int          net;
  int unsigned clamp_run;
} elb_lms_state_t;

typedef struct {
  longint unsigned edge_number;
  bit [31:0]       value;
} elb_lms_history_t;

typedef struct {
  longint unsigned edge_number;
  int unsigned     index;
  bit [31:0]       value;
} elb_lms_write_t;

class elb_lms_model;

  elb_tb_cfg cfg;
  elb_conv_model conv;
  elb_ref_model ref_model;
  elb_mon_model mon_model;
  virtual elb_adc_if adc_vif;
  virtual elb_probe_if probe_vif;

  // While set, the model checks every estimator write and feeds every coefficient write,
  // its own and those seen at the probe, into the datapath model's timeline
  bit active;

  // Voted store words in the form a read returns
  bit [31:0] store[STORE_WORDS];

  // Window of each loop type
  int unsigned window_count[LOOP_TYPES];
  int window_sum[LOOP_TYPES][SUBADCS];

  elb_lms_state_t state[COEFS];

  // Step sequence in progress
  bit seq_running;
  longint unsigned seq_close;
  int seq_slots[$];
  bit slot_snapshot;
  int seq_sign[COEFS];
  bit settle_valid;
  longint unsigned settle_end;

  // Last edge processed, and LOOP_CTRL after each recent edge
  longint unsigned last_edge;
  bit [31:0] ctrl_after[longint unsigned];

  // Writes seen at the probe from the bridge and from recovery
  elb_lms_write_t bridge_writes[$];
  elb_lms_write_t recovery_writes[$];

  // LOOP_STATE and the lock bits of LOOP_SUMMARY, each value with the edge it took effect
  elb_lms_history_t state_history[COEFS][$];
  elb_lms_history_t lock_history[$];

  // Output beats predicted for the decisions
  local tb_out_beat_t y_cache[longint unsigned];

  local bit reset_pending;

  // Store words and coefficient states as they stood one cycle earlier, for the parts of a
  // slot that are prepared a cycle ahead (common-mode sums and step sizes)
  bit [31:0] store_lag[STORE_WORDS];
  elb_lms_state_t state_lag[COEFS];
  local bit [31:0] store_seen[STORE_WORDS];
  local elb_lms_state_t state_seen[COEFS];

  // Gate of the design next to the monitor model's, to tell a monitor mismatch from a loop one
  int unsigned gate_disagreements;
  longint unsigned first_gate_disagreement;

  // Counters
  int unsigned errors;
  int unsigned max_reports;
  longint unsigned beats_counted;
  longint unsigned beats_over_range;
  longint unsigned beats_gated;
  longint unsigned beats_held;
  longint unsigned beats_settling;
  longint unsigned beats_cleared;
  int unsigned windows[LOOP_TYPES];
  int unsigned sequences;
  int unsigned steps;
  int unsigned zero_slots;
  int unsigned idle_slots;
  int unsigned clamped_steps;
  int unsigned snapshots;
  int unsigned runaways;
  int unsigned locks;
  int unsigned unlocks;
  int unsigned drops_same;
  int unsigned waits_other;
  int unsigned snapshot_drops;
  int unsigned writes_checked;
  int unsigned scrub_rewrites;

  function new(elb_tb_cfg cfg, elb_conv_model conv, elb_ref_model ref_model,
               elb_mon_model mon_model, virtual elb_adc_if adc_vif,
               virtual elb_probe_if probe_vif);
    this.cfg = cfg;
    this.conv = conv;
    this.ref_model = ref_model;
    this.mon_model = mon_model;
    this.adc_vif = adc_vif;
    this.probe_vif = probe_vif;
    active = 1'b0;
    gate_disagreements = 0;
    first_gate_disagreement = 0;
    errors = 0;
    max_reports = 20;
    last_edge = 0;
    reset_pending = 1'b0;
    beats_counted = 0;
    beats_over_range = 0;
    beats_gated = 0;
    beats_held = 0;
    beats_settling = 0;
    beats_cleared = 0;
    sequences = 0;
    steps = 0;
    zero_slots = 0;
    idle_slots = 0;
    clamped_steps = 0;
    snapshots = 0;
    runaways = 0;
    locks = 0;
    unlocks = 0;
    drops_same = 0;
    waits_other = 0;
    snapshot_drops = 0;
    writes_checked = 0;
    scrub_rewrites = 0;
    foreach (windows[t]) windows[t] = 0;
    reset_all();
  endfunction

  function void fail(string msg);
    errors++;
    if (errors <= max_reports) $error("elb_lms_model: %s", msg);
    else if (errors == max_reports + 1) $error("elb_lms_model: further errors not shown");
  endfunction

  function int unsigned dp_stages();
    return cfg.is_gos() ? DP_STAGES_GOS : DP_STAGES_GO;
  endfunction

  // Beats entering up to W + S after the last slot ends on edge W are settling. GOS waits one
  // beat more, since the differentiator of the next beat still reaches into the old one.
  function int unsigned settle_span();
    return cfg.is_gos() ? DP_STAGES_GOS + 3 : DP_STAGES_GO + 2;
  endfunction

  function int unsigned loop_types();
    return cfg.is_gos() ? LOOP_TYPES : LOOP_TYPES - 1;
  endfunction

  // Converter reset: store, windows, states and sequence back to reset
  function void reset_all();
    for (int unsigned i = 0; i < STORE_WORDS; i++) store[i] = word_reset(STORE_ADDR_W'(i));
    foreach (window_count[t]) begin
      window_count[t] = 0;
      for (int k = 0; k < SUBADCS; k++) window_sum[t][k] = 0;
    end
    foreach (state[c]) reset_state(c);
    store_lag = store;
    state_lag = state;
    store_seen = store;
    state_seen = state;
    seq_running = 1'b0;
    seq_slots.delete();
    slot_snapshot = 1'b0;
    settle_valid = 1'b0;
    settle_end = 0;
  endfunction

  function void reset_state(int c);
    state[c].locked = 1'b0;
    state[c].gear = 0;
    state[c].last_up = 1'b0;
    state[c].alt_run = 0;
    state[c].block_steps = 0;
    state[c].net = 0;
    state[c].clamp_run = 0;
  endfunction

  // Coefficient values and ranges
  static function longint coef_low(int c);
    case (c / SUBADCS)
      LOOP_OFFSET: return OFFSET_MIN;
      LOOP_GAIN: return longint'(GAIN_MIN);
      default: return SKEW_MIN;
    endcase
  endfunction

  static function longint coef_high(int c);
    case (c / SUBADCS)
      LOOP_OFFSET: return OFFSET_MAX;
      LOOP_GAIN: return longint'(GAIN_MAX);
      default: return SKEW_MAX;
    endcase
  endfunction

  static function longint word_value(int unsigned index, bit [31:0] value);
    if (word_kind(STORE_ADDR_W'(index)) == KIND_GAIN) return longint'(value[GAIN_W-1:0]);
    return longint'($signed(value));
  endfunction

  function longint coef_value(int c);
    return word_value(coef_index(c), store[coef_index(c)]);
  endfunction

  // Coefficient as it stood in the cycle before this one
  function longint lag_value(int c);
    return word_value(coef_index(c), store_lag[coef_index(c)]);
  endfunction

  function longint snap_value(int c);
    return word_value(snap_index(c), store[snap_index(c)]);
  endfunction

  static function bit [31:0] read_form(longint value);
    return 32'(value);
  endfunction

  static function longint limit(longint value, longint low, longint high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  static function int sgn(longint value);
    return value > 0 ? 1 : (value < 0 ? -1 : 0);
  endfunction

  // Configuration fields
  function int unsigned acq_exponent(int t);
    return store[WORD_LOOP_ACQ][8*t+:EXPONENT_W];
  endfunction

  function int unsigned track_exponent(int t);
    return store[WORD_LOOP_TRACK][8*t+:EXPONENT_W];
  endfunction

  static function int unsigned exponent_of(bit [31:0] acq, bit [31:0] track, int unsigned gear,
                                           int t);
    int unsigned a;
    int unsigned limit_track;
    int unsigned n;
    a = acq[8*t+:EXPONENT_W];
    limit_track = track[8*t+:EXPONENT_W];
    n = a + gear < limit_track ? a + gear : limit_track;
    return n > a ? n : a;
  endfunction

  // Exponent in use now, as LOOP_STATE shows it
  function int unsigned exponent(int c);
    return exponent_of(store[WORD_LOOP_ACQ], store[WORD_LOOP_TRACK], state[c].gear, c / SUBADCS);
  endfunction

  // Exponent of a step, prepared in the cycle before the slot's cycle
  function int unsigned step_exponent(int c);
    return exponent_of(store_lag[WORD_LOOP_ACQ], store_lag[WORD_LOOP_TRACK], state_lag[c].gear,
                       c / SUBADCS);
  endfunction

  function int unsigned lock_steps();
    return store[WORD_LOCK_CFG][7:0];
  endfunction

  function int unsigned lock_balance();
    return store[WORD_LOCK_CFG][15:8];
  endfunction

  function int unsigned lock_drop();
    return store[WORD_LOCK_CFG][23:16];
  endfunction

  function int unsigned lock_alternation();
    return store[WORD_LOCK_CFG][31:24];
  endfunction

  function int unsigned runaway_limit();
    return store[WORD_RUNAWAY_CFG][7:0];
  endfunction

  // LOOP_STATE of coefficient c and the lock bits of LOOP_SUMMARY, as they read now
  function bit [31:0] loop_state_word(int c);
    bit [31:0] value;
    value = '0;
    value[0] = state[c].locked;
    value[12:8] = exponent(c);
    value[23:16] = state[c].alt_run;
    value[31:24] = state[c].clamp_run;
    return value;
  endfunction

  function bit type_locked(int t);
    if (t >= loop_types() || !store[WORD_LOOP_CTRL][t]) return 1'b0;
    for (int k = 0; k < SUBADCS; k++) if (!state[t*SUBADCS+k].locked) return 1'b0;
    return 1'b1;
  endfunction

  function bit [2:0] lock_bits();
    bit [2:0] bits;
    for (int t = 0; t < LOOP_TYPES; t++) bits[t] = type_locked(t);
    return bits;
  endfunction

  // Whether a read over the edges [low, high] may have returned value: any value current at
  // some edge of the interval, or just before it
  local function bit history_matches(elb_lms_history_t history[$], bit [31:0] value,
                                     longint unsigned low, longint unsigned high);
    int last_before;
    last_before = -1;
    foreach (history[i]) begin
      if (history[i].edge_number < low) last_before = i;
      else if (history[i].edge_number <= high && history[i].value == value) return 1'b1;
    end
    if (last_before >= 0 && history[last_before].value == value) return 1'b1;
    return 1'b0;
  endfunction

  function bit loop_state_matches(int c, bit [31:0] value, longint unsigned low,
                                  longint unsigned high);
    return history_matches(state_history[c], value, low, high);
  endfunction

  function bit lock_bits_match(bit [2:0] value, longint unsigned low, longint unsigned high);
    return history_matches(lock_history, 32'(value), low, high);
  endfunction

  // Timeline of the datapath model: a coefficient write on edge w applies from beat w+1
  local function void coef_written(longint unsigned edge_number, int unsigned index,
                                   bit [31:0] value, string what);
    tb_coef_t set;
    if (!active || !elb_ref_model::is_coef_word(index)) return;
    set = elb_ref_model::apply_word(ref_model.latest(), index, value);
    if (set != ref_model.latest())
      ref_model.add_switch(edge_number + 1, set, $sformatf("%s word %0d <= 0x%08h on edge %0d",
                                                            what, index, value, edge_number));
  endfunction

  // Predicted output beat, kept until its decisions are in
  function tb_out_beat_t y_of(longint unsigned beat);
    if (!y_cache.exists(beat)) begin
      if (!ref_model.can_predict(beat)) begin
        fail($sformatf("beat %0d is counted but cannot be predicted", beat));
        return '0;
      end
      y_cache[beat] = ref_model.predict(beat);
    end
    return y_cache[beat];
  endfunction

  static function int out_sample(tb_out_beat_t y, int lane);
    return int'(sign_extend(y[OUT_W*lane+:OUT_W], OUT_W));
  endfunction

  static function int absolute(int value);
    return value < 0 ? -value : value;
  endfunction

  // Decisions of beat c for every sub-converter of loop type t
  function void decisions(longint unsigned beat, int t, output int decision[SUBADCS]);
    tb_out_beat_t y;
    int sample[LANES+1];
    int left;
    int right;
    y = y_of(beat);
    for (int i = 0; i < LANES; i++) sample[i] = out_sample(y, i);
    sample[LANES] = (t == LOOP_SKEW) ? out_sample(y_of(beat + 1), 0) : 0;
    foreach (decision[k]) decision[k] = 0;
    for (int j = 0; j < GROUPS; j++) begin
      for (int k = 0; k < SUBADCS; k++) begin
        case (t)
          LOOP_OFFSET: decision[k] += sgn(sample[4*j+k]);
          LOOP_GAIN:
          if (k != 0) decision[k] += sgn(absolute(sample[4*j]) - absolute(sample[4*j+k]));
          default:
          if (k != 0) begin
            left = absolute(sample[4*j+k] - sample[4*j+k-1]);
            right = absolute(sample[4*j+k+1] - sample[4*j+k]);
            decision[k] += sgn(left - right);
          end
        endcase
      end
    end
  endfunction

  // Direction of the slot of coefficient c, from the voted words now
  function int direction(int c);
    int k;
    longint sum;
    k = c % SUBADCS;
    case (c / SUBADCS)
      LOOP_OFFSET: return seq_sign[c];
      LOOP_GAIN: begin
        if (k != 0) return seq_sign[c];
        sum = 0;
        for (int i = 0; i < SUBADCS; i++)
          sum += lag_value(COEF_GAIN0 + i) - longint'(GAIN_ONE);
        return -sgn(sum);
      end
      default: begin
        if (k != 0) return -seq_sign[c];
        sum = 0;
        for (int i = 0; i < SUBADCS; i++) sum += lag_value(COEF_SKEW0 + i);
        return -sgn(sum);
      end
    endcase
  endfunction

  // State update of a step that was made and was no runaway; returns whether a snapshot is due
  function bit update_state(int c, int dir, bit clamped);
    bit block_end;
    bit pass;
    bit excessive;
    bit due;
    int unsigned a;
    int unsigned t;
    elb_lms_state_t s;
    s = state[c];
    a = acq_exponent(c / SUBADCS);
    t = track_exponent(c / SUBADCS);

    if (s.alt_run == 0 || (dir > 0) == s.last_up) s.alt_run = 1;
    else if (s.alt_run < 255) s.alt_run++;
    s.last_up = dir > 0;
    if (clamped) s.clamp_run = s.clamp_run < 255 ? s.clamp_run + 1 : 255;
    else s.clamp_run = 0;

    s.block_steps++;
    s.net += dir;
    block_end = s.block_steps >= lock_steps();
    pass = block_end && absolute(s.net) <= int'(lock_balance());
    excessive = block_end && absolute(s.net) > int'(lock_drop());
    if (block_end) begin
      s.block_steps = 0;
      s.net = 0;
    end

    due = 1'b0;
    if (!s.locked) begin
      if (s.alt_run >= lock_alternation() || pass) begin
        s.locked = 1'b1;
        s.gear = 0;
        s.block_steps = 0;
        s.net = 0;
        due = 1'b1;
        locks++;
      end
    end else if (pass) begin
      if (a + s.gear < t) s.gear++;
      due = 1'b1;
    end else if (excessive) begin
      s.locked = 1'b0;
      s.gear = 0;
      s.alt_run = 0;
      unlocks++;
    end
    state[c] = s;
    return due && !clamped;
  endfunction

  local function void end_slot(longint unsigned edge_number);
    slot_snapshot = 1'b0;
    void'(seq_slots.pop_front());
    if (seq_slots.size() == 0) begin
      seq_running = 1'b0;
      settle_valid = 1'b1;
      settle_end = edge_number + settle_span();
    end
  endfunction

  // Compares the estimator write of this edge with the one predicted
  local function void check_write(longint unsigned edge_number, bit est_valid,
                                  int unsigned est_index, bit [31:0] est_data,
                                  int unsigned index, bit [31:0] value, string what);
    writes_checked++;
    if (!est_valid)
      fail($sformatf("edge %0d: no estimator write, expected %s word %0d <= 0x%08h", edge_number,
                     what, index, value));
    else if (est_index != index || est_data != value)
      fail($sformatf("edge %0d: estimator wrote word %0d <= 0x%08h, expected %s word %0d <= 0x%08h",
                     edge_number, est_index, est_data, what, index, value));
  endfunction

  // The slot at the head of the sequence on this edge
  local function void run_slot(longint unsigned edge_number, bit high_valid,
                               int unsigned high_index, bit est_valid, int unsigned est_index,
                               bit [31:0] est_data);
    int c;
    int dir;
    int unsigned index;
    longint value;
    longint stepped;
    longint step;
    bit clamped;
    bit runaway;
    int unsigned run;
    c = seq_slots[0];

    // A type that is off or held in the slot's cycle leaves the slot idle
    if (!store[WORD_LOOP_CTRL][LOOP_CTRL_ENABLE_LSB+c/SUBADCS] ||
        store[WORD_LOOP_CTRL][LOOP_CTRL_HOLD_LSB+c/SUBADCS]) begin
      idle_slots++;
      if (cfg.verbose)
        $display("elb_lms_model: edge %0d: slot of coefficient %0d idle", edge_number, c);
      if (est_valid)
        fail($sformatf("edge %0d: estimator wrote word %0d <= 0x%08h in an idle slot of coefficient %0d",
                       edge_number, est_index, est_data, c));
      end_slot(edge_number);
      return;
    end

    if (slot_snapshot) begin
      index = snap_index(c);
      value = coef_value(c);
      if (high_valid) begin
        if (high_index == index) begin
          snapshot_drops++;
          end_slot(edge_number);
        end else begin
          waits_other++;
        end
        return;
      end
      check_write(edge_number, est_valid, est_index, est_data, index, read_form(value),
                  "snapshot");
      store[index] = read_form(value);
      snapshots++;
      end_slot(edge_number);
      return;
    end

    dir = direction(c);
    if (dir == 0) begin
      zero_slots++;
      if (est_valid)
        fail($sformatf("edge %0d: estimator wrote word %0d <= 0x%08h in the zero slot of coefficient %0d",
                       edge_number, est_index, est_data, c));
      end_slot(edge_number);
      return;
    end

    index = coef_index(c);
    step = longint'(1) << (STEP_UNIT_SHIFT - step_exponent(c));
    stepped = limit(coef_value(c) + dir * step, coef_low(c), coef_high(c));
    clamped = stepped == coef_low(c) || stepped == coef_high(c);
    run = clamped ? (state[c].clamp_run < 255 ? state[c].clamp_run + 1 : 255) : 0;
    runaway = clamped && run >= runaway_limit();
    value = runaway ? limit(snap_value(c), coef_low(c), coef_high(c)) : stepped;

    if (high_valid) begin
      if (high_index == index) begin
        drops_same++;
        end_slot(edge_number);
      end else begin
        waits_other++;
        if (cfg.verbose)
          $display("elb_lms_model: edge %0d: slot of coefficient %0d waits for word %0d",
                   edge_number, c, high_index);
      end
      return;
    end

    check_write(edge_number, est_valid, est_index, est_data, index, read_form(value),
                runaway ? "runaway restore of" : "step of");
    store[index] = read_form(value);
    coef_written(edge_number, index, read_form(value), "estimator");
    steps++;
    if (clamped) clamped_steps++;
    if (runaway) begin
      runaways++;
      reset_state(c);
      end_slot(edge_number);
      return;
    end
    if (update_state(c, dir, clamped)) slot_snapshot = 1'b1;
    else end_slot(edge_number);
  endfunction

  // One beat's entry into the windows: the beat sampled on edge c enters on edge c + DP + 2
  local function void enter_beat(longint unsigned edge_number, ref bit closed[LOOP_TYPES]);
    longint unsigned beat;
    longint unsigned seen;
    bit [31:0] ctrl;
    bit gate;
    bit settling;
    bit over_range;
    int decision[SUBADCS];
    foreach (closed[t]) closed[t] = 1'b0;
    if (edge_number < dp_stages() + 2 + 1) return;
    beat = edge_number - dp_stages() - 2;
    seen = edge_number - 3;
    ctrl = ctrl_after.exists(seen) ? ctrl_after[seen] : LOOP_CTRL_RESET;
    gate = mon_model.gate_after(seen);
    settling = seq_running || (settle_valid && edge_number <= settle_end);
    over_range = beat < conv.beats.size() && conv.beats[beat].over_range != '0;
    for (int t = 0; t < loop_types(); t++) begin
      if (!ctrl[LOOP_CTRL_ENABLE_LSB+t]) begin
        if (window_count[t] != 0) beats_cleared++;
        window_count[t] = 0;
        for (int k = 0; k < SUBADCS; k++) window_sum[t][k] = 0;
        for (int k = 0; k < SUBADCS; k++) reset_state(t * SUBADCS + k);
      end else if (settling) begin
        beats_settling++;
      end else if (ctrl[LOOP_CTRL_HOLD_LSB+t]) begin
        beats_held++;
      end else if (over_range) begin
        beats_over_range++;
      end else if (gate) begin
        beats_gated++;
      end else begin
        if (window_count[t] == VOTE_WINDOW) begin
          window_count[t] = 0;
          for (int k = 0; k < SUBADCS; k++) window_sum[t][k] = 0;
        end
        decisions(beat, t, decision);
        for (int k = 0; k < SUBADCS; k++) window_sum[t][k] += decision[k];
        window_count[t]++;
        beats_counted++;
        if (window_count[t] == VOTE_WINDOW) closed[t] = 1'b1;
      end
    end
  endfunction

  local function void start_sequence(longint unsigned edge_number, bit closed[LOOP_TYPES]);
    if (closed.sum() with (int'(item)) == 0) return;
    if (seq_running) fail($sformatf("edge %0d: a window closed during a step sequence", edge_number));
    seq_slots.delete();
    for (int t = 0; t < LOOP_TYPES; t++) begin
      if (!closed[t]) continue;
      windows[t]++;
      for (int k = 0; k < SUBADCS; k++) begin
        seq_sign[t*SUBADCS+k] = sgn(window_sum[t][k]);
        seq_slots.push_back(t * SUBADCS + k);
      end
    end
    if (seq_slots.size() == 0) return;
    sequences++;
    seq_running = 1'b1;
    seq_close = edge_number;
    slot_snapshot = 1'b0;
    if (cfg.verbose)
      $display("elb_lms_model: windows close on edge %0d, %0d slots", edge_number, seq_slots.size());
  endfunction

  local function void record_history(longint unsigned edge_number);
    bit [31:0] value;
    for (int c = 0; c < COEFS; c++) begin
      value = loop_state_word(c);
      if (state_history[c].size() == 0 || state_history[c][$].value != value)
        state_history[c].push_back(elb_lms_history_t'{edge_number, value});
    end
    value = 32'(lock_bits());
    if (lock_history.size() == 0 || lock_history[$].value != value)
      lock_history.push_back(elb_lms_history_t'{edge_number, value});
  endfunction

  // Everything that happens on one adc_clk edge, in the order the estimator sees it
  function void advance(longint unsigned edge_number, bit in_reset, bit write_valid,
                        int unsigned write_index, bit [31:0] write_data, int unsigned write_source,
                        logic probe_gate = 1'bx);
    bit closed[LOOP_TYPES];
    bit high_valid;
    bit est_valid;
    last_edge = edge_number;

    // What stood after edge e - 2, and what stands after edge e - 1 for the next edge
    store_lag = store_seen;
    state_lag = state_seen;
    store_seen = store;
    state_seen = state;

    if (in_reset) begin
      if (active && ref_model.latest() != elb_ref_model::identity())
        ref_model.add_switch(edge_number, elb_ref_model::identity(), "converter reset");
      reset_all();
      ctrl_after[edge_number] = store[WORD_LOOP_CTRL];
      record_history(edge_number);
      return;
    end

    if (write_index >= STORE_WORDS) write_valid = 1'b0;
    high_valid = write_valid && (write_source == REQ_RECOVERY || write_source == REQ_BRIDGE);
    est_valid = write_valid && write_source == REQ_LMS;

    // Slot of a running sequence
    // The close is registered, so the first slot writes on edge C + 2 at the earliest
    if (active && seq_running && edge_number >= seq_close + 2) begin
      run_slot(edge_number, high_valid, write_index, est_valid, write_index, write_data);
    end else if (active && est_valid) begin
      fail($sformatf("edge %0d: estimator wrote word %0d <= 0x%08h with no step due", edge_number,
                     write_index, write_data));
    end

    // Writes of the other sources
    if (high_valid) begin
      store[write_index] = write_data;
      coef_written(edge_number, write_index, write_data,
                   write_source == REQ_BRIDGE ? "bridge" : "recovery");
      if (write_source == REQ_BRIDGE) bridge_writes.push_back(elb_lms_write_t'{edge_number, write_index, write_data});
      else recovery_writes.push_back(elb_lms_write_t'{edge_number, write_index, write_data});
    end else if (write_valid && write_source == REQ_SCRUB) begin
      scrub_rewrites++;
      if (active && write_data != store[write_index])
        fail($sformatf("edge %0d: scrub rewrite of word %0d <= 0x%08h, voted value 0x%08h",
                       edge_number, write_index, write_data, store[write_index]));
    end
    ctrl_after[edge_number] = store[WORD_LOOP_CTRL];
    if (ctrl_after.exists(edge_number - 8)) ctrl_after.delete(edge_number - 8);

    // The probe shows the gate of the cycle that ends at this edge
    if (active && edge_number > 0 && probe_gate !== 1'bx &&
        probe_gate !== mon_model.gate_after(edge_number - 1)) begin
      if (gate_disagreements == 0) begin
        first_gate_disagreement = edge_number - 1;
        $display("elb_lms_model: the design's monitor gate after edge %0d is %b, the monitor model's %b; the windows follow the model",
                 edge_number - 1, probe_gate, mon_model.gate_after(edge_number - 1));
      end
      gate_disagreements++;
    end

    // Beat entry and window close
    if (active) begin
      enter_beat(edge_number, closed);
      start_sequence(edge_number, closed);
      if (edge_number >= dp_stages() + 2 + 2) begin
        if (y_cache.exists(edge_number - dp_stages() - 4))
          y_cache.delete(edge_number - dp_stages() - 4);
      end
    end
    record_history(edge_number);
  endfunction

  // Follows the probe on every edge from time zero
  task run();
    fork
      forever begin
        @(negedge adc_vif.rst_n);
        reset_pending = 1'b1;
      end
      forever begin
        @(probe_vif.mon_cb);
        advance(probe_vif.mon_cb.edge_count, adc_vif.rst_n !== 1'b1 || reset_pending,
             probe_vif.mon_cb.store_write_valid === 1'b1,
             int'(probe_vif.mon_cb.store_write_index), probe_vif.mon_cb.store_write_data,
             int'(probe_vif.mon_cb.store_write_source), probe_vif.mon_cb.mon_gate);
        reset_pending = 1'b0;
      end
    join_none
  endtask

  // Edge on which loop type t would close if every beat from now on counts, or 0 when a
  // sequence or its settling is in the way. A type that is off or held is a full window away.
  function longint unsigned close_estimate(int t);
    bit [31:0] ctrl;
    ctrl = store[WORD_LOOP_CTRL];
    if (!ctrl[LOOP_CTRL_ENABLE_LSB+t] || ctrl[LOOP_CTRL_HOLD_LSB+t]) return last_edge + VOTE_WINDOW;
    if (seq_running || (settle_valid && last_edge + 1 <= settle_end)) return 0;
    if (window_count[t] >= VOTE_WINDOW) return last_edge + VOTE_WINDOW;
    return last_edge + (VOTE_WINDOW - window_count[t]);
  endfunction

  function string summary();
    return $sformatf(
        "gate disagreements %0d (first after edge %0d), windows %0d/%0d/%0d, sequences %0d, steps %0d (clamped %0d), zero slots %0d, idle slots %0d, snapshots %0d, runaways %0d, locks %0d, unlocks %0d, same-word drops %0d, waits %0d, snapshot drops %0d, writes checked %0d; beats counted %0d, over range %0d, gated %0d, held %0d, settling %0d, cleared %0d; lock bits %03b",
        gate_disagreements, first_gate_disagreement, windows[LOOP_OFFSET], windows[LOOP_GAIN],
        windows[LOOP_SKEW], sequences, steps,
        clamped_steps, zero_slots, idle_slots, snapshots, runaways, locks, unlocks, drops_same, waits_other,
        snapshot_drops, writes_checked, beats_counted, beats_over_range, beats_gated, beats_held,
        beats_settling, beats_cleared, lock_bits());
  endfunction

endclass

// Estimator model: vote windows, step sequences, centring and coefficient states, checked write
// by write

// Estimator timing in converter edges: a beat sampled on edge c is at the datapath output in the
// cycle after edge c + DP - 1 and its decisions enter on edge c + DP + 4
localparam int unsigned TB_LMS_DP_GOS = 10;
localparam int unsigned TB_LMS_DP_GO = 5;
localparam int unsigned TB_LMS_ENTRY = 4;
localparam int unsigned TB_LMS_SETTLE_GOS = TB_LMS_DP_GOS + 5;
localparam int unsigned TB_LMS_SETTLE_GO = TB_LMS_DP_GO + 4;
localparam int unsigned TB_LMS_GAIN_ONE = 1048576;
localparam int unsigned TB_LMS_GEAR_MAX = 15;
localparam int unsigned TB_LMS_DROP_COUNT_MAX = 15;

// Why a beat is not clean for skew, first reason that applies
localparam int TB_LMS_CLEAN = -1;
localparam int TB_LMS_UNCLEAN_DISABLED = 0;
localparam int TB_LMS_UNCLEAN_HELD = 1;
localparam int TB_LMS_UNCLEAN_GATED = 2;
localparam int TB_LMS_UNCLEAN_OVER_RANGE = 3;
localparam int TB_LMS_UNCLEAN_SETTLING = 4;
localparam int TB_LMS_UNCLEAN_CAUSES = 5;

typedef struct {
  bit          locked;
  bit          last_up;
  int unsigned alt_run;
  int unsigned clamp_run;
  int unsigned lock_steps;
  int          lock_net;
  int unsigned gear;
  int unsigned dwell;
  int unsigned change_steps;
  int          change_net;
  int unsigned drop_count;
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

// One slot of a step sequence: a decision slot of a decision-driven coefficient, or a centring
// slot of any gain or skew
typedef struct {
  int c;
  bit centring;
} elb_lms_slot_t;

// One gear change, drop or lock event of the model, for the tests
typedef struct {
  longint unsigned edge_number;
  int              c;
  int unsigned     gear_before;
  int unsigned     gear_after;
} elb_lms_event_t;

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
  bit [31:0] store[TB_STORE_WORDS];

  // Window of each loop type; the skew sum is a signed 28-bit number, which never wraps
  int unsigned window_count[LOOP_TYPES];
  longint window_sum[LOOP_TYPES][SUBADCS];

  elb_lms_state_t state[COEFS];

  // Step sequence in progress, with the centring direction and exponent registered at the close
  bit seq_running;
  longint unsigned seq_close;
  elb_lms_slot_t seq_slots[$];
  bit slot_snapshot;
  int seq_sign[COEFS];
  int centre_dir[LOOP_TYPES];
  int unsigned centre_exponent[LOOP_TYPES];
  bit settle_valid;
  longint unsigned settle_end;

  // Last edge processed, and LOOP_CTRL after each recent edge
  longint unsigned last_edge;
  bit [31:0] ctrl_after[longint unsigned];
  bit [31:0] alpha_after[longint unsigned];

  // Writes seen at the probe from the bridge and from recovery
  elb_lms_write_t bridge_writes[$];
  elb_lms_write_t recovery_writes[$];

  // LOOP_STATE, LOOP_GEAR and the lock bits of LOOP_SUMMARY, each value with the edge it took
  // effect
  elb_lms_history_t state_history[COEFS][$];
  elb_lms_history_t gear_history[COEFS][$];
  elb_lms_history_t lock_history[$];

  // Events for the directed tests: gear changes (up and down), drops, locks, runaways
  elb_lms_event_t gear_events[$];
  elb_lms_event_t drop_events[$];
  elb_lms_event_t lock_events[$];
  elb_lms_event_t runaway_events[$];
  elb_lms_event_t centre_events[$];

  // Output beats predicted for the decisions
  local tb_out_beat_t y_cache[longint unsigned];

  local bit reset_pending;

  // Whether the beat that entered on the previous edge was clean for skew, for the boundary part
  // of s_0 in the next beat
  bit skew_previous_clean;
  int skew_previous_cause;

  // Store words and coefficient states as they stood one cycle earlier, for the step size of a
  // decision slot, which is prepared a cycle ahead
  bit [31:0] store_lag[TB_STORE_WORDS];
  elb_lms_state_t state_lag[COEFS];
  local bit [31:0] store_seen[TB_STORE_WORDS];
  local elb_lms_state_t state_seen[COEFS];

  // Gate of the design next to the monitor model's, to tell a monitor mismatch from a loop one
  int unsigned gate_disagreements;
  longint unsigned first_gate_disagreement;

  // Counters
  int unsigned errors;
  int unsigned max_reports;
  longint unsigned beats_counted;
  longint unsigned beats_over_range;
  longint unsigned beats_neighbour;
  longint unsigned beats_gated;
  longint unsigned beats_held;
  longint unsigned beats_settling;
  longint unsigned beats_cleared;
  longint unsigned boundary_drops;
  longint unsigned first_drops;
  longint unsigned last_drops;
  // Dropped boundary parts by part (0 of s_0, 1 of s_3) and by why the neighbour was not clean
  longint unsigned part_drops[2][TB_LMS_UNCLEAN_CAUSES];
  int unsigned windows[LOOP_TYPES];
  int unsigned sequences;
  int unsigned steps;
  int unsigned centring_steps;
  int unsigned centre_blocks;
  int unsigned zero_slots;
  int unsigned idle_slots;
  int unsigned clamped_steps;
  int unsigned snapshots;
  int unsigned runaways;
  int unsigned locks;
  int unsigned unlocks;
  int unsigned gear_ups;
  int unsigned gear_downs;
  int unsigned drops;
  int unsigned drops_same;
  int unsigned centre_drops_same;
  longint unsigned last_centre_drop;
  int unsigned waits_other;
  int unsigned snapshot_drops;
  int unsigned writes_checked;
  int unsigned scrub_rewrites;
  int unsigned apb_restarts;

  // Coverage of the loop events, sampled by the model
  covergroup lms_gear_cg with function sample (int loop_type, bit up);
    type_cp: coverpoint loop_type {bins offset = {0}; bins gain = {1}; bins skew = {2};}
    direction_cp: coverpoint up {bins down = {0}; bins up = {1};}
    type_direction_cx: cross type_cp, direction_cp;
  endgroup

  covergroup lms_drop_cg with function sample (int loop_type, bit at_gear_zero);
    type_cp: coverpoint loop_type {bins offset = {0}; bins gain = {1}; bins skew = {2};}
    gear_cp: coverpoint at_gear_zero {bins above_zero = {0}; bins zero = {1};}
    type_gear_cx: cross type_cp, gear_cp;
  endgroup

  covergroup lms_centre_cg with function sample (int loop_type, int direction);
    type_cp: coverpoint loop_type {bins gain = {1}; bins skew = {2};}
    move_cp: coverpoint direction {
      bins down = {-1}; bins dead_band = {0}; bins up = {1}; bins at_bound = {2};
    }
    type_move_cx: cross type_cp, move_cp;
  endgroup

  // Dropped boundary parts: part 0 of s_0, 1 of s_3, by the neighbour's first reason
  covergroup lms_part_drop_cg with function sample (int part, int cause);
    part_cp: coverpoint part {bins s0_first = {0}; bins s3_last = {1};}
    cause_cp: coverpoint cause {bins held = {TB_LMS_UNCLEAN_HELD}; bins gated = {TB_LMS_UNCLEAN_GATED};
                                bins settling = {TB_LMS_UNCLEAN_SETTLING};}
    part_cause_cx: cross part_cp, cause_cp;
  endgroup

  // Event 0 lock, 1 loss of lock by a drop, 2 runaway, 3 snapshot
  covergroup lms_event_cg with function sample (int loop_type, int unsigned kind);
    type_cp: coverpoint loop_type {bins offset = {0}; bins gain = {1}; bins skew = {2};}
    event_cp: coverpoint kind {bins lock = {0}; bins unlock = {1}; bins runaway = {2};
                               bins snapshot = {3};}
    type_event_cx: cross type_cp, event_cp;
  endgroup

  function new(elb_tb_cfg cfg, elb_conv_model conv, elb_ref_model ref_model,
               elb_mon_model mon_model, virtual elb_adc_if adc_vif,
               virtual elb_probe_if probe_vif);
    this.cfg = cfg;
    this.conv = conv;
    this.ref_model = ref_model;
    this.mon_model = mon_model;
    this.adc_vif = adc_vif;
    this.probe_vif = probe_vif;
    lms_gear_cg = new();
    lms_drop_cg = new();
    lms_centre_cg = new();
    lms_event_cg = new();
    lms_part_drop_cg = new();
    active = 1'b0;
    gate_disagreements = 0;
    first_gate_disagreement = 0;
    errors = 0;
    max_reports = 20;
    last_edge = 0;
    reset_pending = 1'b0;
    beats_counted = 0;
    beats_over_range = 0;
    beats_neighbour = 0;
    beats_gated = 0;
    beats_held = 0;
    beats_settling = 0;
    beats_cleared = 0;
    boundary_drops = 0;
    first_drops = 0;
    last_drops = 0;
    foreach (part_drops[p, c]) part_drops[p][c] = 0;
    sequences = 0;
    steps = 0;
    centring_steps = 0;
    centre_blocks = 0;
    zero_slots = 0;
    idle_slots = 0;
    clamped_steps = 0;
    snapshots = 0;
    runaways = 0;
    locks = 0;
    unlocks = 0;
    gear_ups = 0;
    gear_downs = 0;
    drops = 0;
    drops_same = 0;
    centre_drops_same = 0;
    last_centre_drop = 0;
    waits_other = 0;
    snapshot_drops = 0;
    writes_checked = 0;
    scrub_rewrites = 0;
    apb_restarts = 0;
    foreach (windows[t]) windows[t] = 0;
    reset_all();
  endfunction

  function void fail(string msg);
    errors++;
    if (errors <= max_reports) $error("elb_lms_model: %s", msg);
    else if (errors == max_reports + 1) $error("elb_lms_model: further errors not shown");
  endfunction

  function int unsigned dp_stages();
    return cfg.is_gos() ? TB_LMS_DP_GOS : TB_LMS_DP_GO;
  endfunction

  // Beats entering up to W + S after the last slot ends on edge W are settling
  function int unsigned settle_span();
    return cfg.is_gos() ? TB_LMS_SETTLE_GOS : TB_LMS_SETTLE_GO;
  endfunction

  function int unsigned loop_types();
    return cfg.is_gos() ? LOOP_TYPES : LOOP_TYPES - 1;
  endfunction

  function int unsigned coefs();
    return cfg.is_gos() ? COEFS : COEFS - SUBADCS;
  endfunction

  // g_0 is moved by centring only; every offset and every skew takes its own decision
  static function bit decision_driven(int c);
    return c / SUBADCS != LOOP_GAIN || c % SUBADCS != 0;
  endfunction

  // Converter reset: store, windows, states and sequence back to reset
  function void reset_all();
    for (int unsigned i = 0; i < TB_STORE_WORDS; i++) store[i] = tb_word_reset(i, cfg.is_gos());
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
    skew_previous_clean = 1'b0;
    skew_previous_cause = TB_LMS_UNCLEAN_DISABLED;
  endfunction

  function void reset_state(int c);
    state[c].locked = 1'b0;
    state[c].last_up = 1'b0;
    state[c].alt_run = 0;
    state[c].clamp_run = 0;
    state[c].lock_steps = 0;
    state[c].lock_net = 0;
    state[c].gear = 0;
    state[c].dwell = 0;
    state[c].change_steps = 0;
    state[c].change_net = 0;
    state[c].drop_count = 0;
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
    if (tb_word_is_gain(index)) return longint'(value[GAIN_W-1:0]);
    return longint'($signed(value));
  endfunction

  function longint coef_value(int c);
    return word_value(tb_coef_word(c), store[tb_coef_word(c)]);
  endfunction

  function longint snap_value(int c);
    return word_value(tb_snap_word(c), store[tb_snap_word(c)]);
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

  static function int absolute(int value);
    return value < 0 ? -value : value;
  endfunction

  // Configuration fields
  function int unsigned acq_exponent(int t);
    return store[TB_WORD_LOOP_ACQ][8*t+:5];
  endfunction

  function int unsigned track_exponent(int t);
    return store[TB_WORD_LOOP_TRACK][8*t+:5];
  endfunction

  function int unsigned lock_steps();
    return store[TB_WORD_LOCK_CFG][7:0];
  endfunction

  function int unsigned lock_balance();
    return store[TB_WORD_LOCK_CFG][15:8];
  endfunction

  function int unsigned lock_alternation();
    return store[TB_WORD_LOCK_CFG][31:24];
  endfunction

  function int unsigned runaway_limit();
    return store[TB_WORD_RUNAWAY_CFG][7:0];
  endfunction

  function int unsigned dwell_steps(int t);
    return store[TB_WORD_DWELL_CFG][10*t+:10];
  endfunction

  function int unsigned change_steps();
    return store[TB_WORD_CHANGE_CFG][11:0];
  endfunction

  function int unsigned change_bound();
    return store[TB_WORD_CHANGE_CFG][27:16];
  endfunction

  function longint centre_band(int t);
    return longint'(t == LOOP_GAIN ? store[TB_WORD_CENTRE_CFG][15:0] :
                    store[TB_WORD_CENTRE_CFG][31:16]);
  endfunction

  // n = max(a, min(a + gear, t))
  static function int unsigned exponent_of(bit [31:0] acq, bit [31:0] track, int unsigned gear,
                                           int t);
    int unsigned a;
    int unsigned limit_track;
    int unsigned n;
    a = acq[8*t+:5];
    limit_track = track[8*t+:5];
    n = a + gear < limit_track ? a + gear : limit_track;
    return n > a ? n : a;
  endfunction

  // Exponent in use now, as LOOP_STATE shows it
  function int unsigned exponent(int c);
    return exponent_of(store[TB_WORD_LOOP_ACQ], store[TB_WORD_LOOP_TRACK], state[c].gear,
                       c / SUBADCS);
  endfunction

  // Exponent of a decision step, prepared in the cycle before the slot's cycle
  function int unsigned step_exponent(int c);
    return exponent_of(store_lag[TB_WORD_LOOP_ACQ], store_lag[TB_WORD_LOOP_TRACK],
                       state_lag[c].gear, c / SUBADCS);
  endfunction

  // LOOP_STATE and LOOP_GEAR of coefficient c and the lock bits of LOOP_SUMMARY, as they read now
  function bit [31:0] loop_state_word(int c);
    bit [31:0] value;
    value = '0;
    if (!decision_driven(c)) return value;
    value[0] = state[c].locked;
    value[12:8] = exponent(c);
    value[23:16] = state[c].alt_run;
    value[31:24] = state[c].clamp_run;
    return value;
  endfunction

  function bit [31:0] loop_gear_word(int c);
    bit [31:0] value;
    value = '0;
    if (!decision_driven(c)) return value;
    value[3:0] = state[c].gear;
    value[7:4] = state[c].drop_count;
    value[29:12] = state[c].dwell;
    return value;
  endfunction

  function bit type_locked(int t);
    if (t >= loop_types() || !store[TB_WORD_LOOP_CTRL][LOOP_CTRL_ENABLE_LSB+t]) return 1'b0;
    for (int k = 0; k < SUBADCS; k++)
      if (decision_driven(t * SUBADCS + k) && !state[t*SUBADCS+k].locked) return 1'b0;
    return 1'b1;
  endfunction

  function bit [2:0] lock_bits();
    bit [2:0] bits;
    for (int t = 0; t < LOOP_TYPES; t++) bits[t] = type_locked(t);
    return bits;
  endfunction

  // Whether a drop alarm was raised on an edge in [low, high]
  function bit drop_between(longint unsigned low, longint unsigned high);
    foreach (drop_events[i])
      if (drop_events[i].edge_number >= low && drop_events[i].edge_number <= high) return 1'b1;
    return 1'b0;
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

  function bit loop_gear_matches(int c, bit [31:0] value, longint unsigned low,
                                 longint unsigned high);
    return history_matches(gear_history[c], value, low, high);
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

  // Value of one skew part of sub-converter k over groups first..last: the gap sum plus the alpha
  // value from ALPHA_CFG. Lane i of the beat is sample[i + 1], with lane 15 of the previous beat
  // in sample[0] and lane 0 of the next one in sample[LANES + 1].
  static function longint part_value(const ref int sample[LANES+2], input int k, int first,
                                     int last, bit [31:0] alpha);
    longint gaps;
    longint right_level;
    longint left_level;
    longint term;
    longint alpha_value;
    int lane;
    gaps = 0;
    right_level = 0;
    left_level = 0;
    for (int j = first; j <= last; j++) begin
      lane = 4 * j + k + 1;
      gaps += longint'(absolute(sample[lane] - sample[lane-1]) -
                       absolute(sample[lane+1] - sample[lane]));
      right_level += longint'(absolute(sample[lane+1]));
      left_level += longint'(absolute(sample[lane-1]));
    end
    alpha_value = 0;
    for (int t = 0; t < 3; t++) begin
      if (!alpha[8*t+7]) continue;
      term = (right_level >>> alpha[8*t+:4]) - (left_level >>> alpha[8*t+:4]);
      alpha_value += alpha[8*t+6] ? -term : term;
    end
    return gaps + alpha_value;
  endfunction

  // Decisions of one beat for every sub-converter of loop type t. A skew decision is the sum of
  // the values of its parts: s_1 and s_2 one part of groups 0..3, s_0 an inner part of groups
  // 1..3 and a boundary part of group 0, s_3 an inner part of groups 0..2 and a boundary part of
  // group 3. drop_first drops the boundary part of s_0, drop_last that of s_3.
  function void decisions(longint unsigned beat, int t, bit drop_first, bit drop_last,
                          bit [31:0] alpha, output longint decision[SUBADCS]);
    tb_out_beat_t y;
    int sample[LANES+2];
    y = y_of(beat);
    for (int i = 0; i < LANES; i++) sample[i+1] = out_sample(y, i);
    sample[0] = (t == LOOP_SKEW) ? out_sample(y_of(beat - 1), LANES - 1) : 0;
    sample[LANES+1] = (t == LOOP_SKEW) ? out_sample(y_of(beat + 1), 0) : 0;
    foreach (decision[k]) decision[k] = 0;
    case (t)
      LOOP_OFFSET: begin
        for (int j = 0; j < GROUPS; j++)
          for (int k = 0; k < SUBADCS; k++) decision[k] += sgn(sample[4*j+k+1]);
      end
      LOOP_GAIN: begin
        for (int j = 0; j < GROUPS; j++)
          for (int k = 1; k < SUBADCS; k++)
            decision[k] += sgn(absolute(sample[4*j+1]) - absolute(sample[4*j+k+1]));
      end
      default: begin
        decision[0] = part_value(sample, 0, 1, GROUPS - 1, alpha);
        if (!drop_first) decision[0] += part_value(sample, 0, 0, 0, alpha);
        decision[1] = part_value(sample, 1, 0, GROUPS - 1, alpha);
        decision[2] = part_value(sample, 2, 0, GROUPS - 1, alpha);
        decision[3] = part_value(sample, 3, 0, GROUPS - 2, alpha);
        if (!drop_last) decision[3] += part_value(sample, 3, GROUPS - 1, GROUPS - 1, alpha);
      end
    endcase
  endfunction

  // Direction of a decision slot: a positive sum raises offset and gain and lowers skew
  function int decision_direction(int c);
    return c / SUBADCS == LOOP_SKEW ? -seq_sign[c] : seq_sign[c];
  endfunction

  function void record_event(ref elb_lms_event_t queue[$], input longint unsigned edge_number,
                             int c, int unsigned gear_before, int unsigned gear_after);
    elb_lms_event_t item;
    item.edge_number = edge_number;
    item.c = c;
    item.gear_before = gear_before;
    item.gear_after = gear_after;
    queue.push_back(item);
  endfunction

  // State update of a decision step that was made and was no runaway, in the specification's
  // order. ACQUIRE, LOCKED and the gear are tested as they were before the step, every count and
  // net movement after this step's own increment. Returns whether a snapshot is due.
  function bit update_state(longint unsigned edge_number, int c, int dir, bit clamped);
    elb_lms_state_t prior;
    elb_lms_state_t s;
    bit lock_end;
    bit lock_pass;
    bit change_end;
    bit drop;
    bit due;
    int t;
    int unsigned a;
    int unsigned track;
    t = c / SUBADCS;
    prior = state[c];
    s = prior;
    a = acq_exponent(t);
    track = track_exponent(t);

    // Alternation and clamp runs
    if (prior.alt_run == 0 || (dir > 0) == prior.last_up) s.alt_run = 1;
    else if (prior.alt_run < 255) s.alt_run = prior.alt_run + 1;
    s.last_up = dir > 0;
    if (clamped) s.clamp_run = prior.clamp_run < 255 ? prior.clamp_run + 1 : 255;
    else s.clamp_run = 0;

    // Lock block
    s.lock_steps = prior.lock_steps + 1;
    s.lock_net = prior.lock_net + dir;
    lock_end = s.lock_steps >= lock_steps();
    lock_pass = lock_end && absolute(s.lock_net) <= int'(lock_balance());
    if (lock_end) begin
      s.lock_steps = 0;
      s.lock_net = 0;
    end

    due = 1'b0;
    drop = 1'b0;
    if (!prior.locked) begin
      // Lock
      if (s.alt_run >= lock_alternation() || lock_pass) begin
        s.locked = 1'b1;
        s.gear = 0;
        s.dwell = 0;
        s.lock_steps = 0;
        s.lock_net = 0;
        s.change_steps = 0;
        s.change_net = 0;
        due = 1'b1;
        locks++;
        record_event(lock_events, edge_number, c, prior.gear, 0);
        lms_event_cg.sample(t, 0);
      end
    end else begin
      // Change block
      s.change_steps = prior.change_steps + 1;
      s.change_net = prior.change_net + dir;
      change_end = s.change_steps >= change_steps();
      drop = change_end && absolute(s.change_net) > int'(change_bound());
      if (change_end) begin
        s.change_steps = 0;
        s.change_net = 0;
      end

      if (drop) begin
        // A drop climbs one gear, or at gear 0 returns to acquisition
        s.drop_count = prior.drop_count < TB_LMS_DROP_COUNT_MAX ? prior.drop_count + 1 :
            TB_LMS_DROP_COUNT_MAX;
        drops++;
        record_event(drop_events, edge_number, c, prior.gear,
                     prior.gear > 0 ? prior.gear - 1 : 0);
        lms_drop_cg.sample(t, prior.gear == 0);
        if (prior.gear > 0) begin
          s.gear = prior.gear - 1;
          s.dwell = 0;
          gear_downs++;
          record_event(gear_events, edge_number, c, prior.gear, s.gear);
          lms_gear_cg.sample(t, 1'b0);
        end else begin
          s.locked = 1'b0;
          s.alt_run = 0;
          s.lock_steps = 0;
          s.lock_net = 0;
          s.dwell = 0;
          s.change_steps = 0;
          s.change_net = 0;
          unlocks++;
          lms_event_cg.sample(t, 1);
        end
      end else if (a + prior.gear < track) begin
        // Dwell schedule
        s.dwell = prior.dwell + 1;
        if (longint'(s.dwell) >= longint'(dwell_steps(t)) << prior.gear) begin
          s.gear = prior.gear + 1;
          s.dwell = 0;
          gear_ups++;
          record_event(gear_events, edge_number, c, prior.gear, s.gear);
          lms_gear_cg.sample(t, 1'b1);
        end
      end else begin
        s.dwell = 0;
      end

      // A lock block that ends in LOCKED makes a snapshot due
      if (lock_end && !drop) due = 1'b1;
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

  local function void no_write(longint unsigned edge_number, bit est_valid,
                               int unsigned est_index, bit [31:0] est_data, string what);
    if (est_valid)
      fail($sformatf("edge %0d: estimator wrote word %0d <= 0x%08h in %s", edge_number, est_index,
                     est_data, what));
  endfunction

  // The centring slot of g_0 is followed by a snapshot cycle when every decision-driven
  // coefficient of its type is LOCKED and the value it leaves is not at a bound. s_0 takes its
  // snapshots in its own decision slots.
  function bit centre_snapshot_due(int c, longint value);
    int t;
    t = c / SUBADCS;
    if (decision_driven(c)) return 1'b0;
    for (int k = 0; k < SUBADCS; k++)
      if (decision_driven(t * SUBADCS + k) && !state[t*SUBADCS+k].locked) return 1'b0;
    return value != coef_low(c) && value != coef_high(c);
  endfunction

  // The slot at the head of the sequence on this edge
  local function void run_slot(longint unsigned edge_number, bit high_valid,
                               int unsigned high_index, bit est_valid, int unsigned est_index,
                               bit [31:0] est_data);
    elb_lms_slot_t slot;
    int c;
    int t;
    int dir;
    int unsigned index;
    longint value;
    longint stepped;
    longint step;
    bit clamped;
    bit runaway;
    int unsigned run;
    slot = seq_slots[0];
    c = slot.c;
    t = c / SUBADCS;

    // A type that is off or held in the slot's cycle leaves the slot idle
    if (!store[TB_WORD_LOOP_CTRL][LOOP_CTRL_ENABLE_LSB+t] ||
        store[TB_WORD_LOOP_CTRL][LOOP_CTRL_HOLD_LSB+t]) begin
      idle_slots++;
      if (cfg.verbose)
        $display("elb_lms_model: edge %0d: slot of coefficient %0d idle", edge_number, c);
      no_write(edge_number, est_valid, est_index, est_data,
               $sformatf("an idle slot of coefficient %0d", c));
      end_slot(edge_number);
      return;
    end

    // Snapshot cycle of a decision slot
    if (slot_snapshot) begin
      index = tb_snap_word(c);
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
      lms_event_cg.sample(t, 3);
      end_slot(edge_number);
      return;
    end

    dir = slot.centring ? centre_dir[t] : decision_direction(c);
    if (dir == 0) begin
      zero_slots++;
      no_write(edge_number, est_valid, est_index, est_data,
               $sformatf("the zero %s slot of coefficient %0d",
                         slot.centring ? "centring" : "decision", c));
      if (slot.centring && centre_snapshot_due(c, coef_value(c))) slot_snapshot = 1'b1;
      else end_slot(edge_number);
      return;
    end

    index = tb_coef_word(c);
    step = longint'(1) << (STEP_UNIT_SHIFT -
                           (slot.centring ? centre_exponent[t] : step_exponent(c)));
    stepped = limit(coef_value(c) + dir * step, coef_low(c), coef_high(c));
    clamped = !slot.centring && (stepped == coef_low(c) || stepped == coef_high(c));
    run = clamped ? (state[c].clamp_run < 255 ? state[c].clamp_run + 1 : 255) : 0;
    runaway = clamped && run >= runaway_limit();
    value = runaway ? limit(snap_value(c), coef_low(c), coef_high(c)) : stepped;

    if (high_valid) begin
      if (high_index == index) begin
        drops_same++;
        if (slot.centring) begin
          centre_drops_same++;
          last_centre_drop = edge_number;
        end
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
                runaway ? "runaway restore of" : (slot.centring ? "centring of" : "step of"));
    store[index] = read_form(value);
    coef_written(edge_number, index, read_form(value), "estimator");
    if (slot.centring) begin
      centring_steps++;
      if (centre_snapshot_due(c, value)) slot_snapshot = 1'b1;
      else end_slot(edge_number);
      return;
    end
    steps++;
    if (clamped) clamped_steps++;
    if (runaway) begin
      runaways++;
      record_event(runaway_events, edge_number, c, state[c].gear, 0);
      lms_event_cg.sample(t, 2);
      reset_state(c);
      end_slot(edge_number);
      return;
    end
    if (update_state(edge_number, c, dir, clamped)) slot_snapshot = 1'b1;
    else end_slot(edge_number);
  endfunction

  function bit beat_over_range(longint unsigned beat);
    return beat < conv.beats.size() && conv.beats[beat].over_range != '0;
  endfunction

  function bit [31:0] ctrl_of(longint unsigned seen);
    return ctrl_after.exists(seen) ? ctrl_after[seen] : TB_RESET_LOOP_CTRL;
  endfunction

  // Why a beat is not clean for skew, or TB_LMS_CLEAN: the loop enabled and not held and the
  // gate down in the cycle after edge `seen`, no over-range bit, and not settling
  function int skew_unclean(longint unsigned beat, longint unsigned seen, bit settling);
    bit [31:0] ctrl;
    ctrl = ctrl_of(seen);
    if (!ctrl[LOOP_CTRL_ENABLE_LSB+LOOP_SKEW]) return TB_LMS_UNCLEAN_DISABLED;
    if (ctrl[LOOP_CTRL_HOLD_LSB+LOOP_SKEW]) return TB_LMS_UNCLEAN_HELD;
    if (mon_model.gate_after(seen)) return TB_LMS_UNCLEAN_GATED;
    if (beat_over_range(beat)) return TB_LMS_UNCLEAN_OVER_RANGE;
    if (settling) return TB_LMS_UNCLEAN_SETTLING;
    return TB_LMS_CLEAN;
  endfunction

  // One beat's entry into the windows: the beat sampled on edge c enters on edge c + DP + 4,
  // with the gate and LOOP_CTRL of the cycle after edge c + DP - 1
  local function void enter_beat(longint unsigned edge_number, ref bit closed[LOOP_TYPES]);
    longint unsigned beat;
    longint unsigned seen;
    bit [31:0] ctrl;
    bit gate;
    bit settling;
    bit settling_next;
    bit over_range;
    bit neighbour_over_range;
    bit drop_first;
    bit drop_last;
    int cause;
    int next_cause;
    bit [31:0] alpha;
    longint decision[SUBADCS];
    foreach (closed[t]) closed[t] = 1'b0;
    if (edge_number < dp_stages() + TB_LMS_ENTRY + 2) begin
      skew_previous_clean = 1'b0;
      skew_previous_cause = TB_LMS_UNCLEAN_DISABLED;
      return;
    end
    beat = edge_number - dp_stages() - TB_LMS_ENTRY;
    seen = beat + dp_stages() - 1;
    ctrl = ctrl_of(seen);
    gate = mon_model.gate_after(seen);
    settling = seq_running || (settle_valid && edge_number <= settle_end);
    over_range = beat_over_range(beat);
    neighbour_over_range = beat_over_range(beat - 1) || beat_over_range(beat + 1);
    cause = skew_unclean(beat, seen, settling);
    alpha = alpha_after.exists(seen) ? alpha_after[seen] : TB_RESET_ALPHA_CFG;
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
      end else if (t == LOOP_SKEW && neighbour_over_range) begin
        beats_neighbour++;
      end else begin
        if (window_count[t] == VOTE_WINDOW) begin
          window_count[t] = 0;
          for (int k = 0; k < SUBADCS; k++) window_sum[t][k] = 0;
        end
        drop_first = 1'b0;
        drop_last = 1'b0;
        if (t == LOOP_SKEW) begin
          // A boundary part is dropped whole when the beat across the boundary is not clean.
          // The next beat settles when any window closes on this edge.
          settling_next = seq_running || closed[LOOP_OFFSET] || closed[LOOP_GAIN] ||
              window_count[t] + 1 == VOTE_WINDOW || (settle_valid && edge_number + 1 <= settle_end);
          next_cause = skew_unclean(beat + 1, seen + 1, settling_next);
          drop_first = !skew_previous_clean;
          drop_last = next_cause != TB_LMS_CLEAN;
          if (drop_first) begin
            first_drops++;
            part_drops[0][skew_previous_cause]++;
            lms_part_drop_cg.sample(0, skew_previous_cause);
          end
          if (drop_last) begin
            last_drops++;
            part_drops[1][next_cause]++;
            lms_part_drop_cg.sample(1, next_cause);
          end
          if (drop_first || drop_last) boundary_drops++;
        end
        decisions(beat, t, drop_first, drop_last, alpha, decision);
        for (int k = 0; k < SUBADCS; k++) window_sum[t][k] += decision[k];
        window_count[t]++;
        beats_counted++;
        if (window_count[t] == VOTE_WINDOW) closed[t] = 1'b1;
      end
    end
    skew_previous_clean = cause == TB_LMS_CLEAN;
    skew_previous_cause = cause;
  endfunction

  // Smallest exponent in use among the decision-driven coefficients of a type
  function int unsigned common_exponent(int t);
    int unsigned n;
    int unsigned smallest;
    smallest = 255;
    for (int k = 0; k < SUBADCS; k++) begin
      if (!decision_driven(t * SUBADCS + k)) continue;
      n = exponent(t * SUBADCS + k);
      if (n < smallest) smallest = n;
    end
    return smallest;
  endfunction

  // Summed deviation of a gain or skew set from the voted words
  function longint set_deviation(int t);
    longint sum;
    sum = 0;
    for (int k = 0; k < SUBADCS; k++) begin
      sum += coef_value(t * SUBADCS + k);
      if (t == LOOP_GAIN) sum -= longint'(TB_LMS_GAIN_ONE);
    end
    return sum;
  endfunction

  local function void push_slot(int c, bit centring);
    elb_lms_slot_t slot;
    slot.c = c;
    slot.centring = centring;
    seq_slots.push_back(slot);
  endfunction

  local function void start_sequence(longint unsigned edge_number, bit closed[LOOP_TYPES]);
    longint deviation;
    longint moved;
    bit centre_blocked;
    elb_lms_event_t centre_item;
    if (closed.sum() with (int'(item)) == 0) return;
    if (seq_running) fail($sformatf("edge %0d: a window closed during a step sequence", edge_number));
    seq_slots.delete();
    for (int t = 0; t < LOOP_TYPES; t++) begin
      if (!closed[t]) continue;
      windows[t]++;
      for (int k = 0; k < SUBADCS; k++) seq_sign[t*SUBADCS+k] = sgn(window_sum[t][k]);
      for (int k = 0; k < SUBADCS; k++)
        if (decision_driven(t * SUBADCS + k)) push_slot(t * SUBADCS + k, 1'b0);
      if (t == LOOP_OFFSET) continue;

      // Centring direction and common exponent, registered with the close
      deviation = set_deviation(t);
      if (deviation > centre_band(t)) centre_dir[t] = -1;
      else if (deviation < -centre_band(t)) centre_dir[t] = 1;
      else centre_dir[t] = 0;
      centre_exponent[t] = common_exponent(t);

      // No centring in a window where one of the set would end at or beyond a bound
      centre_blocked = 1'b0;
      if (centre_dir[t] != 0) begin
        for (int k = 0; k < SUBADCS; k++) begin
          moved = coef_value(t * SUBADCS + k) +
              centre_dir[t] * (longint'(1) << (STEP_UNIT_SHIFT - centre_exponent[t]));
          if (moved <= coef_low(t * SUBADCS + k) || moved >= coef_high(t * SUBADCS + k))
            centre_blocked = 1'b1;
        end
      end
      lms_centre_cg.sample(t, centre_blocked ? 2 : centre_dir[t]);
      if (centre_blocked) begin
        centre_dir[t] = 0;
        centre_blocks++;
      end
      centre_item.edge_number = edge_number;
      centre_item.c = t * SUBADCS;
      centre_item.gear_before = centre_exponent[t];
      centre_item.gear_after = 32'(centre_dir[t]);
      centre_events.push_back(centre_item);
      for (int k = 0; k < SUBADCS; k++) push_slot(t * SUBADCS + k, 1'b1);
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
      value = loop_gear_word(c);
      if (gear_history[c].size() == 0 || gear_history[c][$].value != value)
        gear_history[c].push_back(elb_lms_history_t'{edge_number, value});
    end
    value = 32'(lock_bits());
    if (lock_history.size() == 0 || lock_history[$].value != value)
      lock_history.push_back(elb_lms_history_t'{edge_number, value});
  endfunction

  // Coefficient number of a store word, or -1
  static function int coef_of_word(int unsigned index);
    for (int c = 0; c < COEFS; c++) if (tb_coef_word(c) == index) return c;
    return -1;
  endfunction

  // Everything that happens on one adc_clk edge, in the order the estimator sees it
  function void advance(longint unsigned edge_number, bit in_reset, bit write_valid,
                        int unsigned write_index, bit [31:0] write_data, int unsigned write_source,
                        logic probe_gate = 1'bx);
    bit closed[LOOP_TYPES];
    bit high_valid;
    bit est_valid;
    int c;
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
      ctrl_after[edge_number] = store[TB_WORD_LOOP_CTRL];
      alpha_after[edge_number] = store[TB_WORD_ALPHA_CFG];
      record_history(edge_number);
      return;
    end

    if (write_index >= TB_STORE_WORDS) write_valid = 1'b0;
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

    // Writes of the other sources; an APB write of a coefficient restarts its loop state
    if (high_valid) begin
      store[write_index] = write_data;
      coef_written(edge_number, write_index, write_data,
                   write_source == REQ_BRIDGE ? "bridge" : "recovery");
      if (write_source == REQ_BRIDGE) begin
        bridge_writes.push_back(elb_lms_write_t'{edge_number, write_index, write_data});
        c = coef_of_word(write_index);
        if (c >= 0 && decision_driven(c)) begin
          reset_state(c);
          apb_restarts++;
        end
      end else begin
        recovery_writes.push_back(elb_lms_write_t'{edge_number, write_index, write_data});
      end
    end else if (write_valid && write_source == REQ_SCRUB) begin
      scrub_rewrites++;
      if (active && write_data != store[write_index])
        fail($sformatf("edge %0d: scrub rewrite of word %0d <= 0x%08h, voted value 0x%08h",
                       edge_number, write_index, write_data, store[write_index]));
    end
    ctrl_after[edge_number] = store[TB_WORD_LOOP_CTRL];
    alpha_after[edge_number] = store[TB_WORD_ALPHA_CFG];
    if (ctrl_after.exists(edge_number - 12)) ctrl_after.delete(edge_number - 12);
    if (alpha_after.exists(edge_number - 12)) alpha_after.delete(edge_number - 12);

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
    if (!active) begin
      skew_previous_clean = 1'b0;
      skew_previous_cause = TB_LMS_UNCLEAN_DISABLED;
    end
    if (active) begin
      enter_beat(edge_number, closed);
      start_sequence(edge_number, closed);
      if (edge_number >= dp_stages() + TB_LMS_ENTRY + 4) begin
        if (y_cache.exists(edge_number - dp_stages() - TB_LMS_ENTRY - 2))
          y_cache.delete(edge_number - dp_stages() - TB_LMS_ENTRY - 2);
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
    ctrl = store[TB_WORD_LOOP_CTRL];
    if (!ctrl[LOOP_CTRL_ENABLE_LSB+t] || ctrl[LOOP_CTRL_HOLD_LSB+t]) return last_edge + VOTE_WINDOW;
    if (seq_running || (settle_valid && last_edge + 1 <= settle_end)) return 0;
    if (window_count[t] >= VOTE_WINDOW) return last_edge + VOTE_WINDOW;
    return last_edge + (VOTE_WINDOW - window_count[t]);
  endfunction

  function string summary();
    return {$sformatf(
        "gate disagreements %0d (first after edge %0d), windows %0d/%0d/%0d, sequences %0d, steps %0d (clamped %0d), centring steps %0d (blocked windows %0d), zero slots %0d, idle slots %0d, snapshots %0d, runaways %0d, locks %0d, gears up %0d down %0d, drops %0d, unlocks %0d, APB restarts %0d, same-word drops %0d, waits %0d, snapshot drops %0d, writes checked %0d; beats counted %0d, over range %0d, skew neighbour %0d, gated %0d, held %0d, settling %0d, cleared %0d, boundary terms dropped %0d (first group %0d, last group %0d); lock bits %03b",
        gate_disagreements, first_gate_disagreement, windows[LOOP_OFFSET], windows[LOOP_GAIN],
        windows[LOOP_SKEW], sequences, steps, clamped_steps, centring_steps, centre_blocks, zero_slots,
        idle_slots, snapshots, runaways, locks, gear_ups, gear_downs, drops, unlocks, apb_restarts,
        drops_same, waits_other, snapshot_drops, writes_checked, beats_counted, beats_over_range,
        beats_neighbour, beats_gated, beats_held, beats_settling, beats_cleared, boundary_drops,
        first_drops, last_drops, lock_bits()), $sformatf(
        "; boundary parts dropped for s_0 held %0d gated %0d settling %0d, for s_3 held %0d gated %0d settling %0d",
        part_drops[0][TB_LMS_UNCLEAN_HELD], part_drops[0][TB_LMS_UNCLEAN_GATED],
        part_drops[0][TB_LMS_UNCLEAN_SETTLING], part_drops[1][TB_LMS_UNCLEAN_HELD],
        part_drops[1][TB_LMS_UNCLEAN_GATED], part_drops[1][TB_LMS_UNCLEAN_SETTLING]), $sformatf(
        "; coverage gear %0.1f%%, drop %0.1f%%, centring %0.1f%%, events %0.1f%%, boundary parts %0.1f%%",
        lms_gear_cg.get_coverage(), lms_drop_cg.get_coverage(), lms_centre_cg.get_coverage(),
        lms_event_cg.get_coverage(), lms_part_drop_cg.get_coverage())};
  endfunction

endclass

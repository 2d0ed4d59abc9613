// Health monitor model

// Leaky counter level that trips the over-range rate condition by itself
localparam int unsigned MON_LEAKY_TRIP = 240;

// Monitor timing in edges after the edge that samples a beat b, or a window's first beat s.
// A store word read "before edge e" includes the writes landing up to edge e - 1.
localparam int unsigned MON_SHORT_EVAL = 5;  // gate and events; compares one edge earlier
localparam int unsigned MON_LONG_EVAL = 3;
localparam int unsigned MON_SHORT_LENGTH_READ = 1;  // MON_CFG before edge s + 1
localparam int unsigned MON_LONG_LENGTH_READ = 0;  // MON_CFG before edge s
localparam int unsigned MON_LEAKY_LIMIT_READ = 2;  // MON_OVR before edge b + 2

// What the monitor shows in the cycle after one adc_clk edge
typedef struct packed {
  bit [LEAKY_W-1:0]    leaky;
  bit [2:0]            conditions;
  bit [MON_EVENTS-1:0] events;
  bit                  gate;
} elb_mon_cycle_t;

// Stuck bits and missing codes from one long-window evaluation on
typedef struct {
  longint unsigned                edge_number;
  bit [SUBADCS-1:0][SAMPLE_W-1:0] stuck;
  bit [SUBADCS-1:0][7:0]          missing;
} elb_mon_long_flags_t;

typedef struct {
  longint unsigned eval_edge;
  longint unsigned last_beat;
  longint          level[SUBADCS];
  longint          in_phase;
  longint          quadrature;
  int unsigned     over_range_beats;
  int unsigned     leaky;
  int unsigned     log_length;
  bit [2:0]        conditions;
} elb_mon_short_eval_t;

typedef struct {
  longint unsigned                eval_edge;
  bit [SUBADCS-1:0][SAMPLE_W-1:0] seen_zero;
  bit [SUBADCS-1:0][SAMPLE_W-1:0] seen_one;
  int unsigned                    code_counts[SUBADCS][8];
  int unsigned                    log_length;
} elb_mon_long_eval_t;

// Monitor state, advanced one adc_clk edge at a time
class elb_mon_core;

  // Monitor words and offsets as stored before the edge being processed
  bit [31:0] mon_cfg;
  bit [31:0] mon_level;
  bit [31:0] mon_ovr;
  int offset[SUBADCS];

  // Reset
  bit started;
  bit in_reset;
  longint unsigned first_beat;

  // Short window
  bit short_open;
  longint unsigned short_start;
  int unsigned short_log;
  longint level[SUBADCS];
  longint in_phase;
  longint quadrature;
  int unsigned over_range_beats;

  // Long window
  bit long_open;
  longint unsigned long_start;
  int unsigned long_log;
  bit [SUBADCS-1:0][SAMPLE_W-1:0] seen_zero;
  bit [SUBADCS-1:0][SAMPLE_W-1:0] seen_one;
  int unsigned code_counts[SUBADCS][8];

  // Over-range flags of beats the leaky counter has still to take
  longint unsigned leaky_beats[$];
  bit leaky_flags[$];

  // Decisions
  int unsigned leaky;
  bit gate;
  int unsigned clean_count;
  bit over_range_previous;
  bit [2:0] conditions;
  bit [SUBADCS-1:0][SAMPLE_W-1:0] stuck;
  bit [SUBADCS-1:0][7:0] missing;

  elb_mon_short_eval_t short_pending[$];
  elb_mon_long_eval_t long_pending[$];

  // Per-edge outputs, the oldest dropped past history_limit
  elb_mon_cycle_t history[$];
  longint unsigned history_base;
  int unsigned history_limit;
  elb_mon_long_flags_t long_history[$];

  // Events by kind: the edges after which each pulse shows
  longint unsigned event_edges[MON_EVENTS][$];
  int unsigned gate_rises;
  int unsigned gate_falls;

  function new();
    started = 1'b0;
    in_reset = 1'b0;
    first_beat = 0;
    history_base = 0;
    history_limit = 1 << 21;
    gate_rises = 0;
    gate_falls = 0;
    reset_state();
  endfunction

  function void reset_state();
    mon_cfg = MON_CFG_RESET;
    mon_level = MON_LEVEL_RESET;
    mon_ovr = MON_OVR_RESET;
    foreach (offset[k]) offset[k] = 0;
    short_open = 1'b0;
    long_open = 1'b0;
    leaky = 0;
    gate = 1'b1;
    clean_count = 0;
    over_range_previous = 1'b0;
    conditions = '0;
    stuck = '0;
    missing = '0;
    short_pending.delete();
    long_pending.delete();
    leaky_beats.delete();
    leaky_flags.delete();
    clear_short();
    clear_long();
  endfunction

  function void clear_short();
    foreach (level[k]) level[k] = 0;
    in_phase = 0;
    quadrature = 0;
    over_range_beats = 0;
  endfunction

  function void clear_long();
    seen_zero = '0;
    seen_one = '0;
    foreach (code_counts[k, j]) code_counts[k][j] = 0;
  endfunction

  function bit has_edge(longint unsigned edge_number);
    return history.size() != 0 && edge_number >= history_base &&
        edge_number < history_base + history.size();
  endfunction

  function elb_mon_cycle_t cycle_after(longint unsigned edge_number);
    if (has_edge(edge_number)) return history[edge_number-history_base];
    return current_cycle('0);
  endfunction

  function elb_mon_cycle_t current_cycle(bit [MON_EVENTS-1:0] events);
    elb_mon_cycle_t cycle;
    cycle.gate = gate;
    cycle.events = events;
    cycle.conditions = conditions;
    cycle.leaky = LEAKY_W'(leaky);
    return cycle;
  endfunction

  local function void record(longint unsigned edge_number, elb_mon_cycle_t cycle);
    if (history.size() == 0) history_base = edge_number;
    // A lost edge would shift every later entry
    while (history_base + history.size() < edge_number) history.push_back(cycle);
    history.push_back(cycle);
    if (history.size() > history_limit) begin
      void'(history.pop_front());
      history_base++;
    end
  endfunction

  local function void note_long_flags(longint unsigned edge_number);
    elb_mon_long_flags_t flags;
    flags.edge_number = edge_number;
    flags.stuck = stuck;
    flags.missing = missing;
    long_history.push_back(flags);
    if (long_history.size() > 4096) void'(long_history.pop_front());
  endfunction

  // Short window compares one edge before its evaluation, with the thresholds before it
  local function bit [2:0] compare_short(elb_mon_short_eval_t window);
    longint dead_level;
    longint total;
    longint tone;
    bit dead;
    bit over_rate;
    bit fs4;
    dead_level = longint'(mon_level[MON_LEVEL_DEAD_LSB+:MON_LEVEL_DEAD_W]) << (window.log_length + 2);
    dead = 1'b0;
    total = 0;
    foreach (window.level[k]) begin
      if (window.level[k] < dead_level) dead = 1'b1;
      total += window.level[k];
    end
    over_rate = window.over_range_beats >= mon_ovr[MON_OVR_COUNT_LSB+:8] ||
        window.leaky >= MON_LEAKY_TRIP || (over_range_previous && window.leaky != 0);
    tone = (window.in_phase < 0 ? -window.in_phase : window.in_phase) +
        (window.quadrature < 0 ? -window.quadrature : window.quadrature);
    fs4 = 256 * tone > longint'(mon_level[MON_LEVEL_FS4_LSB+:8]) * total;
    over_range_previous = over_rate;
    return {fs4, over_rate, dead};
  endfunction

  // Gate decision on the evaluation edge, with the hold-off in the store before it
  local function bit [2:0] decide_short(bit [2:0] window_conditions);
    int unsigned holdoff;
    conditions = window_conditions;
    holdoff = mon_cfg[MON_CFG_HOLDOFF_LSB+:8];
    if (conditions != 0) begin
      if (!gate) gate_rises++;
      gate = 1'b1;
      clean_count = 0;
    end else if (gate) begin
      clean_count++;
      if (clean_count >= holdoff) begin
        gate = 1'b0;
        gate_falls++;
        clean_count = 0;
      end
    end
    return conditions;
  endfunction

  local function bit [1:0] evaluate_long(elb_mon_long_eval_t window);
    int unsigned floor_count;
    floor_count = 1 << (window.log_length - 3);
    for (int k = 0; k < SUBADCS; k++) begin
      stuck[k] = ~(window.seen_zero[k] & window.seen_one[k]);
      for (int j = 0; j < 8; j++) missing[k][j] = window.code_counts[k][j] < floor_count;
    end
    return {|missing, |stuck};
  endfunction

  // Leaky counter: takes every beat whose limit read is due by this edge, with the limit
  // as stored after this edge's write
  local function void take_leaky(longint unsigned edge_number);
    int unsigned limit;
    longint unsigned beat_number;
    while (leaky_beats.size() != 0 && leaky_beats[0] + MON_LEAKY_LIMIT_READ <= edge_number + 1) begin
      beat_number = leaky_beats.pop_front();
      limit = mon_ovr[MON_OVR_LIMIT_LSB+:16];
      if (leaky_flags.pop_front()) leaky += LEAKY_GAIN;
      else if (leaky != 0) leaky--;
      if (leaky > limit) leaky = limit;
      foreach (short_pending[i]) if (short_pending[i].last_beat == beat_number) short_pending[i].leaky = leaky;
    end
  endfunction

  // cfg_before holds MON_CFG before this edge, mon_cfg the value after its write
  local function void add_beat(longint unsigned edge_number, tb_beat_t beat,
                               bit [31:0] cfg_before);
    int x[LANES];
    int free;
    bit [SAMPLE_W-1:0] code;
    elb_mon_short_eval_t short_done;
    elb_mon_long_eval_t long_done;

    if (!short_open) begin
      short_open = 1'b1;
      short_log = (MON_SHORT_LENGTH_READ == 0 ? cfg_before : mon_cfg) >> MON_CFG_SHORT_LSB & 32'hF;
      short_start = edge_number;
      clear_short();
    end
    if (!long_open) begin
      long_open = 1'b1;
      long_log = (MON_LONG_LENGTH_READ == 0 ? cfg_before : mon_cfg) >> MON_CFG_LONG_LSB & 32'hF;
      long_start = edge_number;
      clear_long();
    end

    // Short-window sums on offset-free samples, long-window records on the raw code
    for (int i = 0; i < LANES; i++) begin
      code = beat.sample[i];
      free = int'(sign_extend(code, SAMPLE_W)) - (offset[i%SUBADCS] >>> OFFSET_FRAC);
      x[i] = free;
      level[i%SUBADCS] += longint'(free < 0 ? -free : free);
      seen_one[i%SUBADCS] |= code;
      seen_zero[i%SUBADCS] |= ~code;
      code_counts[i%SUBADCS][code[2:0]]++;
    end
    for (int g = 0; g < GROUPS; g++) begin
      in_phase += longint'(x[4*g] - x[4*g+2]);
      quadrature += longint'(x[4*g+1] - x[4*g+3]);
    end
    if (|beat.over_range) over_range_beats++;
    leaky_beats.push_back(edge_number);
    leaky_flags.push_back(|beat.over_range);

    // Window ends; the leaky counter fills in its value after this beat when it takes it
    if (edge_number == short_start + (longint'(1) << short_log) - 1) begin
      short_done.eval_edge = edge_number + MON_SHORT_EVAL;
      short_done.last_beat = edge_number;
      short_done.level = level;
      short_done.in_phase = in_phase;
      short_done.quadrature = quadrature;
      short_done.over_range_beats = over_range_beats;
      short_done.leaky = leaky;
      short_done.log_length = short_log;
      short_done.conditions = '0;
      short_pending.push_back(short_done);
      short_open = 1'b0;
    end
    if (edge_number == long_start + (longint'(1) << long_log) - 1) begin
      long_done.eval_edge = edge_number + MON_LONG_EVAL;
      long_done.seen_zero = seen_zero;
      long_done.seen_one = seen_one;
      long_done.code_counts = code_counts;
      long_done.log_length = long_log;
      long_pending.push_back(long_done);
      long_open = 1'b0;
    end
  endfunction

  // One adc_clk edge: reset seen at this edge, the beat sampled on it and the store write
  // that lands on it
  function void step(longint unsigned edge_number, bit reset_low, bit reset_pulse,
                     tb_beat_t beat, bit write_valid, bit [STORE_ADDR_W-1:0] write_index,
                     bit [31:0] write_data);
    bit [MON_EVENTS-1:0] events;
    bit [31:0] cfg_before;
    bit [2:0] short_events;
    bit [1:0] long_events;

    if (reset_low || reset_pulse) begin
      reset_state();
      started = 1'b1;
      // The pin fell before this edge, so the cycle that ends here already shows reset
      if (has_edge(edge_number - 1)) history[edge_number-1-history_base] = current_cycle('0);
      in_reset = reset_low;
      if (!reset_low) first_beat = edge_number + 2;
      record(edge_number, current_cycle('0));
      return;
    end
    if (!started) return;
    if (in_reset) begin
      in_reset   = 1'b0;
      first_beat = edge_number + 2;
    end

    events = '0;
    cfg_before = mon_cfg;
    if (edge_number >= first_beat) begin
      if (short_pending.size() != 0 && short_pending[0].eval_edge == edge_number + 1)
        short_pending[0].conditions = compare_short(short_pending[0]);
      if (short_pending.size() != 0 && short_pending[0].eval_edge == edge_number) begin
        short_events = decide_short(short_pending[0].conditions);
        void'(short_pending.pop_front());
        events[MON_EVENT_DEAD] = short_events[0];
        events[MON_EVENT_OVR_RATE] = short_events[1];
        events[MON_EVENT_FS4] = short_events[2];
      end
      if (long_pending.size() != 0 && long_pending[0].eval_edge == edge_number) begin
        long_events = evaluate_long(long_pending[0]);
        void'(long_pending.pop_front());
        events[MON_EVENT_STUCK] = long_events[0];
        events[MON_EVENT_MISSING] = long_events[1];
        note_long_flags(edge_number);
      end
    end

    // Store write landing on this edge
    if (write_valid) begin
      case (write_index)
        STORE_ADDR_W'(WORD_MON_CFG): mon_cfg = write_data;
        STORE_ADDR_W'(WORD_MON_LEVEL): mon_level = write_data;
        STORE_ADDR_W'(WORD_MON_OVR): mon_ovr = write_data;
        default:
        if (write_index >= STORE_ADDR_W'(WORD_OFFSET) && write_index < STORE_ADDR_W'(WORD_SKEW))
          offset[write_index-WORD_OFFSET] = int'(write_data);
      endcase
    end

    if (edge_number >= first_beat) begin
      take_leaky(edge_number);
      add_beat(edge_number, beat, cfg_before);
      take_leaky(edge_number);
    end

    for (int kind = 0; kind < MON_EVENTS; kind++)
      if (events[kind]) event_edges[kind].push_back(edge_number);
    record(edge_number, current_cycle(events));
  endfunction

  function bit [SUBADCS-1:0][SAMPLE_W-1:0] stuck_after(longint unsigned edge_number);
    for (int i = long_history.size() - 1; i >= 0; i--)
      if (long_history[i].edge_number <= edge_number) return long_history[i].stuck;
    return '0;
  endfunction

  function bit [SUBADCS-1:0][7:0] missing_after(longint unsigned edge_number);
    for (int i = long_history.size() - 1; i >= 0; i--)
      if (long_history[i].edge_number <= edge_number) return long_history[i].missing;
    return '0;
  endfunction

endclass

class elb_mon_model;

  elb_tb_cfg cfg;
  virtual elb_adc_if adc_vif;
  virtual elb_probe_if probe_vif;

  elb_mon_core core;

  // Checker results
  int unsigned errors;
  int unsigned max_reports;
  longint unsigned edges_checked;
  longint unsigned gate_mismatches;
  longint unsigned event_mismatches;
  longint unsigned events_seen[MON_EVENTS];

  // Last store write seen per word, for the tests
  bit [31:0] store_value[STORE_WORDS];

  local bit reset_pulse_seen;
  local bit started;

  function new(elb_tb_cfg cfg, virtual elb_adc_if adc_vif, virtual elb_probe_if probe_vif);
    this.cfg = cfg;
    this.adc_vif = adc_vif;
    this.probe_vif = probe_vif;
    core = new();
    errors = 0;
    max_reports = 10;
    edges_checked = 0;
    gate_mismatches = 0;
    event_mismatches = 0;
    foreach (events_seen[k]) events_seen[k] = 0;
    foreach (store_value[i]) store_value[i] = word_reset(STORE_ADDR_W'(i));
    reset_pulse_seen = 1'b0;
    started = 1'b0;
  endfunction

  function void fail(string msg);
    errors++;
    if (errors <= max_reports) $error("elb_mon_model: %s", msg);
    else if (errors == max_reports + 1) $error("elb_mon_model: further errors not shown");
  endfunction

  // Follows every converter beat and every store write from time zero
  task run();
    if (started) return;
    started = 1'b1;
    fork
      follow();
      forever begin
        @(negedge adc_vif.rst_n);
        reset_pulse_seen = 1'b1;
      end
    join_none
  endtask

  local task follow();
    tb_beat_t beat;
    bit reset_low;
    bit reset_pulse;
    longint unsigned edge_number;
    bit write_valid;
    forever begin
      @(adc_vif.mon_cb);
      edge_number = adc_vif.mon_cb.edge_count;
      reset_low = adc_vif.mon_cb.rst_n !== 1'b1;
      reset_pulse = reset_pulse_seen;
      reset_pulse_seen = 1'b0;
      beat = '0;
      beat.sample = adc_vif.mon_cb.sample;
      beat.over_range = adc_vif.mon_cb.over_range;
      write_valid = !reset_low && probe_vif.mon_cb.store_write_valid === 1'b1;
      if (write_valid && probe_vif.mon_cb.store_write_index < STORE_WORDS)
        store_value[probe_vif.mon_cb.store_write_index] = probe_vif.mon_cb.store_write_data;
      if (reset_low || reset_pulse)
        foreach (store_value[i]) store_value[i] = word_reset(STORE_ADDR_W'(i));
      core.step(edge_number, reset_low, reset_pulse, beat, write_valid,
                probe_vif.mon_cb.store_write_index, probe_vif.mon_cb.store_write_data);

      // Monitor outputs in the cycle that ends at this edge
      if (edge_number != 0 && core.started && core.has_edge(edge_number - 1))
        check(edge_number - 1, probe_vif.mon_cb.mon_gate, probe_vif.mon_cb.mon_events);
    end
  endtask

  local function void check(longint unsigned edge_number, logic seen_gate,
                            logic [MON_EVENTS-1:0] seen_events);
    elb_mon_cycle_t expected;
    edges_checked++;
    for (int kind = 0; kind < MON_EVENTS; kind++) if (seen_events[kind] === 1'b1) events_seen[kind]++;
    expected = core.cycle_after(edge_number);
    if (seen_gate !== expected.gate) begin
      gate_mismatches++;
      fail($sformatf("gate after edge %0d is %b, expected %b", edge_number, seen_gate,
                     expected.gate));
    end
    if (seen_events !== expected.events) begin
      event_mismatches++;
      fail($sformatf("events after edge %0d are %b, expected %b", edge_number, seen_events,
                     expected.events));
    end
  endfunction

  // Monitor gate in the cycle after edge e; an edge not yet seen gets the current gate
  function bit gate_after(longint unsigned edge_number);
    return core.cycle_after(edge_number).gate;
  endfunction

  function elb_mon_cycle_t cycle_after(longint unsigned edge_number);
    return core.cycle_after(edge_number);
  endfunction

  function bit [SUBADCS-1:0][SAMPLE_W-1:0] stuck_after(longint unsigned edge_number);
    return core.stuck_after(edge_number);
  endfunction

  function bit [SUBADCS-1:0][7:0] missing_after(longint unsigned edge_number);
    return core.missing_after(edge_number);
  endfunction

  // MON_STATUS as it reads after edge e
  function bit [31:0] mon_status_after(longint unsigned edge_number);
    elb_mon_cycle_t cycle;
    bit [SUBADCS-1:0][SAMPLE_W-1:0] stuck;
    bit [SUBADCS-1:0][7:0] missing;
    bit [31:0] value;
    cycle = cycle_after(edge_number);
    stuck = stuck_after(edge_number);
    missing = missing_after(edge_number);
    value = '0;
    value[2:0] = cycle.conditions;
    value[3] = cycle.gate;
    for (int k = 0; k < SUBADCS; k++) begin
      value[4+k] = |stuck[k];
      value[8+k] = |missing[k];
    end
    value[31:16] = cycle.leaky;
    return value;
  endfunction

  // First event of a kind on or after edge e, or -1
  function longint first_event_after(int unsigned kind, longint unsigned edge_number);
    for (int i = 0; i < core.event_edges[kind].size(); i++)
      if (core.event_edges[kind][i] >= edge_number) return longint'(core.event_edges[kind][i]);
    return -1;
  endfunction

  function int unsigned events_between(int unsigned kind, longint unsigned first,
                                       longint unsigned last);
    int unsigned count;
    count = 0;
    for (int i = 0; i < core.event_edges[kind].size(); i++)
      if (core.event_edges[kind][i] >= first && core.event_edges[kind][i] <= last) count++;
    return count;
  endfunction

  function string summary();
    string text;
    text = $sformatf("monitor: %0d edges checked, %0d gate and %0d event mismatches; model events",
                     edges_checked, gate_mismatches, event_mismatches);
    for (int kind = 0; kind < MON_EVENTS; kind++)
      text = {text, $sformatf(" %0d/%0d", core.event_edges[kind].size(), events_seen[kind])};
    text = {text, $sformatf(" (model/seen: dead, over-range rate, fs/4, stuck, missing); gate rises %0d, falls %0d",
                            core.gate_rises, core.gate_falls)};
    return text;
  endfunction

endclass

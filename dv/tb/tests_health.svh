// Top-level tests of the health monitor, and the loops' robustness against bad input

// Mailbox slack: adc_clk edges from a converter-side change to the system-side copy
localparam int unsigned HEALTH_MAILBOX_EDGES = 64;

// Alarm bit of each monitor event
function automatic int unsigned health_alarm_bit(int unsigned kind);
  case (kind)
    MON_EVENT_DEAD: return ALARM_DEAD;
    MON_EVENT_OVR_RATE: return ALARM_OVR_RATE;
    MON_EVENT_FS4: return ALARM_FS4;
    MON_EVENT_STUCK: return ALARM_STUCK;
    default: return ALARM_MISSING;
  endcase
endfunction

function automatic string health_event_name(int unsigned kind);
  case (kind)
    MON_EVENT_DEAD: return "dead input";
    MON_EVENT_OVR_RATE: return "over-range rate";
    MON_EVENT_FS4: return "fs/4 tone";
    MON_EVENT_STUCK: return "stuck bit";
    default: return "missing code";
  endcase
endfunction

// Sample patches applied to each beat just after the converter model drives it; the model's
// copy of the beat is patched too, so the datapath reference sees what the port saw
class health_patch;
  elb_env env;
  bit stuck_enable;
  int unsigned stuck_subadc;
  int unsigned stuck_bit;
  bit stuck_value;
  bit starve_enable;
  int unsigned starve_subadc;
  int unsigned starve_code;
  longint unsigned patched;

  function new(elb_env env);
    this.env = env;
    stuck_enable = 1'b0;
    starve_enable = 1'b0;
    patched = 0;
  endfunction

  task run();
    fork
      forever begin
        @(negedge env.adc_vif.clk);
        #1ps;
        apply();
      end
    join_none
  endtask

  local function void apply();
    tb_beat_t beat;
    int unsigned last;
    if (!stuck_enable && !starve_enable) return;
    if (env.conv.beats.size() == 0) return;
    last = env.conv.beats.size() - 1;
    beat = env.conv.beats[last];
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (stuck_enable && lane % SUBADCS == stuck_subadc)
        beat.sample[lane][stuck_bit] = stuck_value;
      if (starve_enable && lane % SUBADCS == starve_subadc && beat.sample[lane][2:0] == starve_code)
        beat.sample[lane][0] = ~beat.sample[lane][0];
    end
    env.conv.beats[last] = beat;
    env.adc_vif.sample = beat.sample;
    patched++;
  endfunction
endclass

// Register access helpers: the adc_clk edges an access may have sampled its value on
task automatic health_read(elb_env env, bit [APB_ADDR_W-1:0] addr, output bit [31:0] data,
                           output longint unsigned first_edge, output longint unsigned last_edge);
  bit slverr;
  elb_apb_access_t item;
  env.apb.read(addr, data, slverr);
  item = env.apb.last();
  if (slverr || item.timed_out) env.fail($sformatf("health: read of 0x%03h failed", addr));
  first_edge = env.conv.first_edge_after(item.start_time);
  if (first_edge > 0) first_edge--;
  last_edge = env.conv.last_edge_before(item.ready_time);
  if (last_edge < first_edge) last_edge = first_edge;
endtask

task automatic health_write(elb_env env, bit [APB_ADDR_W-1:0] addr, bit [31:0] data);
  bit slverr;
  env.apb.write(addr, data, slverr);
  if (slverr) env.fail($sformatf("health: write of 0x%08h to 0x%03h refused", data, addr));
endtask

function automatic longint unsigned health_edge_now(elb_env env);
  return env.conv.edge_time.size() == 0 ? 0 : env.conv.edge_time.size() - 1;
endfunction

// MON_STATUS, the stuck and missing registers and the gate in LOOP_SUMMARY against the
// model at the edges the read may have sampled. The leaky counter may trail its beat by a
// few edges, since the specification fixes no register stage for it.
task automatic health_check_registers(elb_env env, string when);
  bit [31:0] value;
  bit [31:0] expected;
  longint unsigned first;
  longint unsigned last;
  bit found;
  int unsigned leaky_low;
  int unsigned leaky_high;
  elb_mon_cycle_t cycle;
  bit [SUBADCS-1:0][SAMPLE_W-1:0] stuck;
  bit [SUBADCS-1:0][7:0] missing;

  health_read(env, REG_MON_STATUS, value, first, last);
  found = 1'b0;
  for (longint unsigned e = first; e <= last; e++) begin
    expected = env.mon_model.mon_status_after(e);
    if (value[15:0] == expected[15:0]) found = 1'b1;
  end
  leaky_low = 32'hFFFF_FFFF;
  leaky_high = 0;
  for (longint unsigned e = (first > 4 ? first - 4 : 0); e <= last; e++) begin
    cycle = env.mon_model.cycle_after(e);
    if (cycle.leaky < leaky_low) leaky_low = cycle.leaky;
    if (cycle.leaky > leaky_high) leaky_high = cycle.leaky;
  end
  if (!found || value[31:16] < leaky_low || value[31:16] > leaky_high)
    env.fail($sformatf("health: %s: MON_STATUS 0x%08h, model 0x%08h (edges %0d..%0d, leaky %0d..%0d)",
                       when, value, env.mon_model.mon_status_after(last), first, last, leaky_low,
                       leaky_high));

  for (int unsigned pair = 0; pair < 2; pair++) begin
    health_read(env, pair == 0 ? REG_MON_STUCK01 : REG_MON_STUCK23, value, first, last);
    found = 1'b0;
    for (longint unsigned e = first; e <= last; e++) begin
      stuck = env.mon_model.stuck_after(e);
      expected = {4'd0, stuck[2*pair+1], 4'd0, stuck[2*pair]};
      if (value == expected) found = 1'b1;
    end
    if (!found)
      env.fail($sformatf("health: %s: MON_STUCK%0d%0d 0x%08h, model 0x%08h", when, 2 * pair,
                         2 * pair + 1, value, expected));
  end

  health_read(env, REG_MON_MISSING, value, first, last);
  found = 1'b0;
  for (longint unsigned e = first; e <= last; e++) begin
    missing = env.mon_model.missing_after(e);
    if (value == 32'(missing)) found = 1'b1;
  end
  if (!found)
    env.fail($sformatf("health: %s: MON_MISSING 0x%08h, model 0x%08h", when, value,
                       32'(env.mon_model.missing_after(last))));

  health_read(env, REG_LOOP_SUMMARY, value, first, last);
  found = 1'b0;
  for (longint unsigned e = first; e <= last; e++)
    if (value[3] == env.mon_model.gate_after(e)) found = 1'b1;
  if (!found)
    env.fail($sformatf("health: %s: LOOP_SUMMARY 0x%08h, model gate %0b", when, value,
                       env.mon_model.gate_after(last)));
endtask

// Monitor fields of the status port and of CONV_STATUS, which trail the converter side by
// the mailbox delay
function automatic bit [5:0] health_port_fields(elb_env env, longint unsigned edge_number);
  elb_mon_cycle_t cycle;
  cycle = env.mon_model.cycle_after(edge_number);
  return {|env.mon_model.missing_after(edge_number), |env.mon_model.stuck_after(edge_number),
          cycle.conditions, cycle.gate};
endfunction

task automatic health_check_status_port(elb_env env, string when);
  bit [31:0] status;
  bit [31:0] conv_status;
  bit [5:0] seen;
  bit found;
  longint unsigned first;
  longint unsigned last;
  longint unsigned now;

  now = health_edge_now(env);
  status = env.sys_vif.status;
  seen = {status[STATUS_MISSING], status[STATUS_STUCK], status[STATUS_FS4:STATUS_DEAD],
          status[STATUS_GATE]};
  found = 1'b0;
  for (longint unsigned e = (now > HEALTH_MAILBOX_EDGES ? now - HEALTH_MAILBOX_EDGES : 0);
       e <= now; e++)
    if (seen == health_port_fields(env, e)) found = 1'b1;
  if (!found)
    env.fail($sformatf("health: %s: status port 0x%08h, model fields %b", when, status,
                       health_port_fields(env, now)));

  health_read(env, REG_CONV_STATUS, conv_status, first, last);
  seen = {conv_status[14], conv_status[13], conv_status[12:10], conv_status[9]};
  found = 1'b0;
  for (longint unsigned e = (first > HEALTH_MAILBOX_EDGES ? first - HEALTH_MAILBOX_EDGES : 0);
       e <= last; e++)
    if (seen == health_port_fields(env, e)) found = 1'b1;
  if (!found)
    env.fail($sformatf("health: %s: CONV_STATUS 0x%08h, model fields %b", when, conv_status,
                       health_port_fields(env, last)));
endtask

// Clears every alarm and returns the last edge before the clear
task automatic health_clear_alarms(elb_env env, output longint unsigned clear_edge);
  bit slverr;
  env.apb.write(REG_ALARM, 32'h0000_07FF, slverr);
  if (slverr) env.fail("health: ALARM clear refused");
  clear_edge = env.conv.last_edge_before(env.apb.last().ready_time);
endtask

// Monitor alarm bits against the model's events since the clear: an event well inside the
// interval must have set its bit, and a bit may be set only by an event near or inside it
task automatic health_check_alarms(elb_env env, longint unsigned clear_edge, string when);
  bit [31:0] alarm;
  longint unsigned first;
  longint unsigned last;
  int unsigned must;
  int unsigned may;
  health_read(env, REG_ALARM, alarm, first, last);
  for (int unsigned kind = 0; kind < MON_EVENTS; kind++) begin
    must = (first > clear_edge + HEALTH_MAILBOX_EDGES) ?
        env.mon_model.events_between(kind, clear_edge + 1, first - HEALTH_MAILBOX_EDGES) : 0;
    may = env.mon_model.events_between(
        kind, clear_edge > HEALTH_MAILBOX_EDGES ? clear_edge - HEALTH_MAILBOX_EDGES : 0, last);
    if (must != 0 && !alarm[health_alarm_bit(kind)])
      env.fail($sformatf("health: %s: %s alarm clear after %0d model events", when,
                         health_event_name(kind), must));
    if (may == 0 && alarm[health_alarm_bit(kind)])
      env.fail($sformatf("health: %s: %s alarm set with no model event", when,
                         health_event_name(kind)));
  end
endtask

// Waits until the model's gate has the given value, or fails after the given beats
task automatic health_wait_gate(elb_env env, bit value, int unsigned beats, string when);
  for (int unsigned waited = 0; waited < beats; waited++) begin
    if (env.mon_model.gate_after(health_edge_now(env)) == value) return;
    env.wait_adc(1);
  end
  env.fail($sformatf("health: %s: the model gate never went to %0b in %0d beats", when, value, beats));
endtask

// After a condition the gate falls once the leaky counter has drained and the hold-off of
// clean windows has passed
task automatic health_wait_recovery(elb_env env, string when);
  int unsigned leaky;
  leaky = env.mon_model.cycle_after(health_edge_now(env)).leaky;
  health_wait_gate(env, 1'b0, leaky + 24 * 64, when);
endtask

// Gate of the model over a span of edges: 1 when it is up on every edge
function automatic bit health_gate_held(elb_env env, longint unsigned first, longint unsigned last,
                                        bit value);
  for (longint unsigned e = first; e <= last; e++)
    if (env.mon_model.gate_after(e) != value) return 1'b0;
  return 1'b1;
endfunction

// Convergence multitone at -6 dBFS composite peak. The worst set puts every mismatch at its
// limit and the offsets in the pattern with the most fs/4 content.
function automatic void health_signal(elb_env env, bit worst, int unsigned tones = 12);
  if (worst) begin
    env.conv.gain_error = '{0.03, -0.03, 0.03, -0.03};
    env.conv.offset_error = '{48.0, 48.0, -48.0, -48.0};
    env.conv.skew_error = '{0.01, -0.01, 0.01, -0.01};
    env.conv.noise_rms = 0.5;
  end else begin
    env.conv.randomize_mismatch();
  end
  env.conv.set_multitone(tones, -6.0);
endfunction

function automatic void health_scale_tones(elb_env env, real scale);
  foreach (env.conv.tone_amp[t]) env.conv.tone_amp[t] = env.conv.tone_amp[t] * scale;
endfunction

// A lone tone at exactly fs/4
function automatic void health_fs4_tone(elb_env env);
  env.conv.tone_freq.delete();
  env.conv.tone_amp.delete();
  env.conv.tone_phase.delete();
  env.conv.tone_freq.push_back(0.25);
  env.conv.tone_amp.push_back(1024.0);
  env.conv.tone_phase.push_back(elb_conv_model::uniform(0.3, 1.2));
endfunction

// Over-range patterns on beats [first, first + count): one flagged lane per flagged beat
typedef enum int {
  HEALTH_OVR_EVEN15,
  HEALTH_OVR_RANDOM12,
  HEALTH_OVR_EVEN16,
  HEALTH_OVR_BURSTS
} health_ovr_e;

function automatic void health_over_range(elb_env env, health_ovr_e pattern, longint unsigned first,
                                          longint unsigned count);
  bit flag;
  for (longint unsigned n = 0; n < count; n++) begin
    case (pattern)
      HEALTH_OVR_EVEN15: flag = (n % 15) == 0;
      HEALTH_OVR_RANDOM12: flag = $urandom_range(11) == 0;
      HEALTH_OVR_EVEN16: flag = (n % 16) == 0;
      default: flag = (n % 1500) < 100;
    endcase
    if (flag) env.conv.force_over_range[first+n] = LANES'(1) << $urandom_range(LANES - 1);
  end
endfunction

// Clipping bursts: the multitone grows eightfold for 60 beats in every 1,000
task automatic health_clip_bursts(elb_env env, longint unsigned beats);
  longint unsigned start;
  longint unsigned clipped_before;
  start = env.conv.beats_driven();
  clipped_before = env.conv.clipped_samples;
  while (env.conv.beats_driven() < start + beats) begin
    health_scale_tones(env, 8.0);
    env.wait_adc(60);
    health_scale_tones(env, 1.0 / 8.0);
    env.wait_adc(940);
  end
  if (env.conv.clipped_samples == clipped_before) env.fail("health: the bursts did not clip; stimulus error");
endtask

// Monitor checks that close every test
task automatic health_finish(elb_env env, longint unsigned clear_edge);
  env.wait_adc(200);
  health_check_registers(env, "at the end");
  health_check_status_port(env, "at the end");
  health_check_alarms(env, clear_edge, "at the end");
  $display("%s", env.mon_model.summary());
  if (env.mon_model.edges_checked == 0) env.fail("health: the monitor checker compared nothing");
  if (env.mon_model.errors != 0)
    env.fail($sformatf("health: %0d monitor checker failures", env.mon_model.errors));
endtask

// Power-up with a clean multitone until the gate has fallen
task automatic health_bring_up(elb_env env, bit worst, output longint unsigned clear_edge);
  health_signal(env, worst);
  env.power_up();
  health_wait_gate(env, 1'b0, 12 * 64 + 64, "after power-up");
  health_check_registers(env, "clean input");
  health_clear_alarms(env, clear_edge);
endtask

// One input condition that must gate: its event within 4,096 cycles, the gate up while
// it lasts, status and alarm, then the gate down again after the hold-off
task automatic health_condition(elb_env env, string condition);
  longint unsigned clear_edge;
  longint unsigned start;
  longint unsigned length;
  longint first_event;
  int unsigned kind;

  health_bring_up(env, 1'b0, clear_edge);
  env.wait_adc($urandom_range(63));
  start = env.conv.beats_driven() + 2;
  length = 6000;
  case (condition)
    "dead": begin
      kind = MON_EVENT_DEAD;
      env.conv.clear_mismatch();
      env.conv.noise_rms = 1.0;
      start = env.conv.beats_driven();
      health_scale_tones(env, 0.0);
    end
    "fs4": begin
      kind = MON_EVENT_FS4;
      start = env.conv.beats_driven();
      health_fs4_tone(env);
    end
    "clip": kind = MON_EVENT_OVR_RATE;
    default: begin
      kind = MON_EVENT_OVR_RATE;
      health_over_range(env, condition == "ovr15" ? HEALTH_OVR_EVEN15 :
                        condition == "ovr12" ? HEALTH_OVR_RANDOM12 :
                        condition == "ovr16" ? HEALTH_OVR_EVEN16 : HEALTH_OVR_BURSTS,
                        start, length);
    end
  endcase
  if (condition == "clip") begin
    start = env.conv.beats_driven();
    health_clip_bursts(env, length);
  end else begin
    env.wait_adc(length / 2);
    health_check_registers(env, {condition, ", mid-condition"});
    health_check_status_port(env, {condition, ", mid-condition"});
    health_check_alarms(env, clear_edge, {condition, ", mid-condition"});
    env.wait_adc(length / 2);
  end

  // Event in time, gate up from there to the end of the condition
  first_event = env.mon_model.first_event_after(kind, start);
  if (first_event < 0 || first_event > longint'(start + 4096))
    env.fail($sformatf("health: %s: first %s event at %0d, condition from beat %0d", condition,
                       health_event_name(kind), first_event, start));
  else if (!health_gate_held(env, first_event, start + length - 1, 1'b1))
    env.fail($sformatf("health: %s: the gate fell during the condition", condition));
  else
    $display("health: %s: %s event %0d edges after the condition started, gate up to beat %0d",
             condition, health_event_name(kind), first_event - longint'(start), start + length - 1);

  // Input back to normal
  health_signal(env, 1'b0);
  health_wait_recovery(env, {condition, ", after the condition"});
  health_finish(env, clear_edge);
endtask

// Level exactly at the dead-input threshold: a constant -3 and then +3 on every lane gives
// A_k = 4 x 64 x 3 = 768 per window, which is not below D 2^(w+2) for D = 3 and is below it for
// D = 4. The gate and events are checked edge for edge by the monitor model throughout.
task automatic health_level_edge(elb_env env);
  longint unsigned clear_edge;
  health_bring_up(env, 1'b0, clear_edge);
  env.conv.clear_mismatch();
  env.conv.noise_rms = 0.0;
  foreach (env.conv.lane_pattern[i]) env.conv.lane_pattern[i] = -3;
  env.conv.source = SRC_LANE_PATTERN;
  health_write(env, REG_MON_LEVEL, 32'h0080_0003);
  env.wait_adc(12 * 64);
  health_check_registers(env, "level -3 at the threshold");
  health_write(env, REG_MON_LEVEL, 32'h0080_0004);
  env.wait_adc(12 * 64);
  health_check_registers(env, "level -3 under the threshold");
  foreach (env.conv.lane_pattern[i]) env.conv.lane_pattern[i] = 3;
  health_write(env, REG_MON_LEVEL, 32'h0080_0003);
  env.wait_adc(12 * 64);
  health_check_registers(env, "level +3 at the threshold");
  health_write(env, REG_MON_LEVEL, TB_RESET_MON_LEVEL);
  health_signal(env, 1'b0);
  health_wait_recovery(env, "after the level edge");
  health_finish(env, clear_edge);
endtask

// The convergence multitone with every mismatch at its worst must never gate
task automatic health_multitone_clean(elb_env env);
  longint unsigned clear_edge;
  longint unsigned start;
  health_bring_up(env, 1'b1, clear_edge);
  start = health_edge_now(env);
  env.wait_adc(3 * 4096 + 200);
  if (!health_gate_held(env, start, health_edge_now(env), 1'b0))
    env.fail("health: the gate rose on the convergence multitone");
  for (int unsigned kind = 0; kind < MON_EVENTS; kind++)
    if (env.mon_model.events_between(kind, start, health_edge_now(env)) != 0)
      env.fail($sformatf("health: %s event on the convergence multitone", health_event_name(kind)));
  health_finish(env, clear_edge);
endtask

// A stuck bit or a starved code: its own alarm and status, and no gate
task automatic health_flag(elb_env env, bit stuck);
  health_patch patch;
  longint unsigned clear_edge;
  longint unsigned start;
  longint first_event;
  int unsigned kind;
  bit [31:0] value;
  longint unsigned first;
  longint unsigned last;

  patch = new(env);
  patch.run();
  health_bring_up(env, 1'b0, clear_edge);
  start = health_edge_now(env);
  kind = stuck ? MON_EVENT_STUCK : MON_EVENT_MISSING;
  if (stuck) begin
    patch.stuck_subadc = $urandom_range(SUBADCS - 1);
    // A low bit, so that the shift it gives the samples cannot gate by itself
    patch.stuck_bit = $urandom_range(6, 3);
    patch.stuck_value = $urandom_range(1);
    patch.stuck_enable = 1'b1;
    $display("health: bit %0d of sub-converter %0d stuck at %0d", patch.stuck_bit,
             patch.stuck_subadc, patch.stuck_value);
  end else begin
    patch.starve_subadc = $urandom_range(SUBADCS - 1);
    patch.starve_code = $urandom_range(7);
    patch.starve_enable = 1'b1;
    $display("health: code %0d of sub-converter %0d starved", patch.starve_code,
             patch.starve_subadc);
  end
  env.wait_adc(2 * 4096 + 100);

  first_event = env.mon_model.first_event_after(kind, start);
  if (first_event < 0 || first_event > longint'(start + 2 * 4096 + 3))
    env.fail($sformatf("health: no %s event within two long windows", health_event_name(kind)));
  if (!health_gate_held(env, start, health_edge_now(env), 1'b0))
    env.fail($sformatf("health: the gate rose with a %s", health_event_name(kind)));
  health_check_registers(env, health_event_name(kind));
  health_check_status_port(env, health_event_name(kind));
  health_check_alarms(env, clear_edge, health_event_name(kind));

  // The flag names the right sub-converter and bit
  if (stuck) begin
    health_read(env, patch.stuck_subadc < 2 ? REG_MON_STUCK01 : REG_MON_STUCK23, value, first, last);
    if (!value[16*(patch.stuck_subadc%2)+patch.stuck_bit])
      env.fail($sformatf("health: the stuck bit is not flagged: 0x%08h", value));
  end else begin
    health_read(env, REG_MON_MISSING, value, first, last);
    if (!value[8*patch.starve_subadc+patch.starve_code])
      env.fail($sformatf("health: the starved code is not flagged: 0x%08h", value));
  end

  // Gone again after the next full long window
  patch.stuck_enable = 1'b0;
  patch.starve_enable = 1'b0;
  env.wait_adc(2 * 4096 + 100);
  if (env.mon_model.stuck_after(health_edge_now(env)) != 0 ||
      env.mon_model.missing_after(health_edge_now(env)) != 0)
    env.fail("health: flags left after the input was repaired; stimulus error");
  health_finish(env, clear_edge);
endtask

// MON_CFG, MON_LEVEL and MON_OVR: read-back, and each field's effect edge by edge through
// the checker. Short windows only show their edges through events, so the length changes
// are made while every window is bad.
task automatic health_config(elb_env env);
  longint unsigned clear_edge;
  bit [31:0] value;
  longint unsigned first;
  longint unsigned last;
  bit [31:0] written;
  bit slverr;
  longint unsigned start;
  int unsigned dead_before;

  health_bring_up(env, 1'b0, clear_edge);
  foreach (env.mon_model.store_value[i]) begin
    if (i == WORD_MON_CFG || i == WORD_MON_LEVEL || i == WORD_MON_OVR) begin
      health_read(env, REG_CONV_BASE + APB_ADDR_W'(4 * i), value, first, last);
      if (value !== tb_word_reset(i, env.cfg.is_gos()))
        env.fail($sformatf("health: word %0d reads 0x%08h after reset", i, value));
    end
  end

  // Dead level above the multitone's mean level: every window is bad
  health_write(env, REG_MON_LEVEL, 32'h0080_07FF);
  health_wait_gate(env, 1'b1, 300, "dead level raised");

  // Window lengths while the dead events mark every evaluation, written at random points
  // and mostly short, so that some writes land next to a window start
  for (int unsigned round = 0; round < 24; round++) begin
    env.wait_adc($urandom_range(120, 10));
    written = 32'h0008_0000 | ($urandom_range(MON_LONG_LOG_MAX, MON_LONG_LOG_MIN) << 8) |
        ($urandom_range(3) == 0 ? $urandom_range(MON_SHORT_LOG_MAX, MON_SHORT_LOG_MIN) :
                                  $urandom_range(5, 4));
    health_write(env, REG_MON_CFG, written);
    health_read(env, REG_MON_CFG, value, first, last);
    if (value !== written) env.fail($sformatf("health: MON_CFG reads 0x%08h after 0x%08h", value, written));
  end
  health_write(env, REG_MON_CFG, 32'h0008_0804);
  env.wait_adc(600);
  start = health_edge_now(env);
  env.wait_adc(320);
  dead_before = env.mon_model.events_between(MON_EVENT_DEAD, start, health_edge_now(env));
  if (dead_before < 18 || dead_before > 21)
    env.fail($sformatf("health: %0d dead events in 320 beats of 16-beat windows", dead_before));

  // Dead level back, hold-off of two windows: the gate falls after two clean windows
  health_write(env, REG_MON_CFG, 32'h0002_0C06);
  health_write(env, REG_MON_LEVEL, TB_RESET_MON_LEVEL);
  health_wait_gate(env, 1'b0, 1000, "hold-off of two");

  // fs/4 ratio at its lowest: the multitone's own fs/4 content gates
  health_write(env, REG_MON_LEVEL, 32'h0001_0010);
  health_wait_gate(env, 1'b1, 600, "fs/4 ratio 1");
  health_write(env, REG_MON_LEVEL, TB_RESET_MON_LEVEL);
  health_wait_gate(env, 1'b0, 1000, "fs/4 ratio back");

  // One over-range beat per window gates, and the leaky counter stops at a low limit
  health_write(env, REG_MON_OVR, 32'h0014_0001);
  start = env.conv.beats_driven() + 4;
  for (longint unsigned n = 0; n < 2000; n += 97) env.conv.force_over_range[start+n] = 16'h0100;
  env.wait_adc(1000);
  health_check_registers(env, "over-range count 1, limit 20");
  if (!health_gate_held(env, start + 200, start + 1900, 1'b1))
    env.fail("health: one over-range beat per window did not hold the gate up");
  env.wait_adc(1200);
  health_write(env, REG_MON_OVR, TB_RESET_MON_OVR);
  health_wait_gate(env, 1'b0, 1000, "over-range back");

  // Out-of-range fields are refused with no change
  env.apb.write(REG_MON_CFG, 32'h0008_0C03, slverr);
  if (!slverr) env.fail("health: MON_CFG short window 2^3 accepted");
  env.apb.write(REG_MON_CFG, 32'h0008_1006, slverr);
  if (!slverr) env.fail("health: MON_CFG long window 2^16 accepted");
  env.apb.write(REG_MON_LEVEL, 32'h0000_0010, slverr);
  if (!slverr) env.fail("health: MON_LEVEL ratio 0 accepted");
  env.apb.write(REG_MON_OVR, 32'h0000_0003, slverr);
  if (!slverr) env.fail("health: MON_OVR limit 0 accepted");
  health_read(env, REG_MON_CFG, value, first, last);
  if (value !== 32'h0002_0C06) env.fail($sformatf("health: MON_CFG 0x%08h after refused writes", value));
  health_finish(env, clear_edge);
endtask

// A single upset in one copy of every monitor register changes no sample and no gate
// decision; the checker compares the gate and events edge for edge
task automatic health_upsets(elb_env env);
  int sites[$];
  string words[$];
  bit [31:0] values_before[$];
  bit [31:0] values_after[$];
  int unsigned applied;

  health_signal(env, 1'b0);
  stream_tb_setup(env, 8, 3);
  health_signal(env, 1'b0);
  env.sb.drops_forbidden = 1'b1;
  stream_tb_ready(env, 100);
  void'(stream_tb_start_train(env, 24));

  words.push_back("u_health_mon");
  upset_find(UPSET_TMR, words, sites);
  $display("health: %0d monitor registers with upset taps", sites.size());
  if (sites.size() == 0) env.fail("health: no upset site below u_health_mon");

  // Two passes: the first while the gate is still up and the clean windows are counted,
  // the second with the gate down, then a dead stretch so that the gate rises and falls
  for (int unsigned pass = 0; pass < 3; pass++) begin
    if (pass == 2) health_write(env, REG_MON_LEVEL, 32'h0080_07FF);
    sites.shuffle();
    foreach (sites[i]) begin
      applied = upset_done;
      upset_inject(sites[i], $urandom_range(2), $urandom);
      if (upset_done == applied) env.fail($sformatf("health: upset of %s not applied", upset_paths[sites[i]]));
      env.wait_adc(pass == 0 ? 4 + $urandom_range(12) : 10 + $urandom_range(60));
    end
    if (pass == 0) begin
      stream_tb_wait_lock(env, 300);
      health_wait_gate(env, 1'b0, 1200, "before the second pass");
      upset_snapshot(env, values_before);
    end
    if (pass == 2) begin
      health_write(env, REG_MON_LEVEL, TB_RESET_MON_LEVEL);
      health_wait_gate(env, 1'b0, 1200, "after the third pass");
    end
  end
  env.wait_adc(200);
  upset_snapshot(env, values_after);
  foreach (values_before[i])
    if (values_after[i] !== values_before[i] && i != values_before.size() - 2)
      env.fail($sformatf("health: register %0d read 0x%08h before the upsets, 0x%08h after", i,
                         values_before[i], values_after[i]));
  stream_tb_finish(env);
  $display("%s", env.mon_model.summary());
  if (env.mon_model.edges_checked == 0) env.fail("health: the monitor checker compared nothing");
  if (env.mon_model.errors != 0)
    env.fail($sformatf("health: %0d monitor checker failures", env.mon_model.errors));
endtask

// Converter reset in mid-window, short and long, then accesses in the first system cycle
// after the release: the windows restart on the third edge and the gate is up until the
// hold-off has passed again
task automatic health_adc_reset(elb_env env);
  longint unsigned clear_edge;
  bit [31:0] value;
  bit slverr;
  longint unsigned first;
  longint unsigned last;
  elb_apb_access_t item;

  health_bring_up(env, 1'b0, clear_edge);
  for (int unsigned round = 0; round < 3; round++) begin
    env.wait_adc(100 + $urandom_range(600));
    #($urandom_range(6000) * 1ps);
    env.clear_of_edges();
    env.set_adc_reset(1'b1);
    case (round)
      0: #(3ns);
      1: #(12.5ns);
      default: begin
        env.wait_adc(40);
        #($urandom_range(12000) * 1ps);
      end
    endcase
    env.clear_of_edges();
    env.set_adc_reset(1'b0);

    // First system cycle after the release: PSLVERR, or the reset value of MON_STATUS
    env.apb.read(REG_MON_STATUS, value, slverr);
    item = env.apb.last();
    if (item.timed_out) env.fail("health: MON_STATUS read after the reset never completed");
    else if (!slverr && value !== 32'h0000_0008)
      env.fail($sformatf("health: MON_STATUS 0x%08h in the first access after reset", value));
    env.apb.write(REG_MON_CFG, 32'h0008_0C05, slverr);
    $display("health: reset %0d: read %s, write %s", round, item.slverr ? "pslverr" : "okay",
             slverr ? "pslverr" : "okay");
    env.wait_adc(20);
    health_read(env, REG_MON_CFG, value, first, last);
    if (value !== (slverr ? TB_RESET_MON_CFG : 32'h0008_0C05))
      env.fail($sformatf("health: MON_CFG 0x%08h after a write that returned %0b", value, slverr));

    // Once linked, the write must land, and the next window takes 32 beats
    for (int unsigned attempt = 0; attempt < 8 && slverr; attempt++) begin
      env.wait_adc(64);
      env.apb.write(REG_MON_CFG, 32'h0008_0C05, slverr);
    end
    if (slverr) env.fail("health: MON_CFG write refused long after the converter reset");
    health_wait_gate(env, 1'b0, 20 * 64, "after the converter reset");
    health_check_registers(env, "after the converter reset");
  end
  health_finish(env, clear_edge);
endtask

// Converged coefficient set for the converter model's mismatch: gains centred on one,
// offsets at the output mean, skews centred on zero
function automatic tb_coef_t health_converged_set(elb_env env);
  tb_coef_t set;
  real inverse_sum;
  real common;
  real gain;
  real mean_skew;
  inverse_sum = 0.0;
  mean_skew = 0.0;
  for (int k = 0; k < SUBADCS; k++) begin
    inverse_sum += 1.0 / (1.0 + env.conv.gain_error[k]);
    mean_skew += env.conv.skew_error[k] / 4.0;
  end
  common = 4.0 / inverse_sum;
  for (int k = 0; k < SUBADCS; k++) begin
    gain = common / (1.0 + env.conv.gain_error[k]);
    set.gain[k] = GAIN_W'($rtoi(gain * 1048576.0 + 0.5));
    set.offset[k] = OFFSET_W'($rtoi($floor(gain * env.conv.offset_error[k] * 512.0 + 0.5)));
    set.skew[k] = env.cfg.is_gos() ?
        SKEW_W'($rtoi($floor((mean_skew - env.conv.skew_error[k]) * 1048576.0 + 0.5))) : '0;
  end
  return set;
endfunction

// Estimator writes to coefficient words, and the value of every coefficient word
class health_step_count;
  elb_env env;
  int unsigned writes[WORD_SNAP_GAIN];
  int value_now[WORD_SNAP_GAIN];
  int value_start[WORD_SNAP_GAIN];
  int unsigned snapshot_writes;
  longint unsigned first_edge;
  longint unsigned last_edge;

  function new(elb_env env);
    this.env = env;
    for (int i = 0; i < WORD_SNAP_GAIN; i++) begin
      writes[i] = 0;
      value_now[i] = int'(env.mon_model.store_value[i]);
      value_start[i] = value_now[i];
    end
    snapshot_writes = 0;
    first_edge = '1;
    last_edge = '1;
  endfunction

  // Counts from the first edge to the last, both included
  task run();
    longint unsigned e;
    int unsigned index;
    fork
      forever begin
        @(env.probe_vif.mon_cb);
        e = env.probe_vif.mon_cb.edge_count;
        if (e == first_edge) value_start = value_now;
        if (env.probe_vif.mon_cb.store_write_valid === 1'b1 && env.adc_vif.rst_n === 1'b1) begin
          index = env.probe_vif.mon_cb.store_write_index;
          if (index < WORD_SNAP_GAIN) begin
            value_now[index] = int'(env.probe_vif.mon_cb.store_write_data);
            if (env.probe_vif.mon_cb.store_write_source == REQ_LMS && e >= first_edge && e <= last_edge)
              writes[index]++;
          end else if (env.probe_vif.mon_cb.store_write_source == REQ_LMS && e >= first_edge && e <= last_edge) begin
            snapshot_writes++;
          end
        end
      end
    join_none
  endtask

  function int unsigned total();
    int unsigned sum;
    sum = 0;
    foreach (writes[i]) sum += writes[i];
    return sum;
  endfunction
endclass

// Robustness: loops running from a converged set, then 2^16 beats of bad input. No
// coefficient may take more than 4 steps, and the matching alarm must rise within 4,096
// cycles of the condition starting.
task automatic health_robust(elb_env env, string condition);
  tb_coef_t set;
  health_step_count warm_up;
  health_step_count count;
  longint unsigned clear_edge;
  longint unsigned start;
  longint unsigned length;
  longint first_event;
  int unsigned kind;
  int unsigned step_raw;
  int unsigned largest_writes;
  int unsigned largest_net;
  int unsigned net;
  int unsigned coef_words;
  realtime alarm_time;
  real delay;
  bit alarm_seen;
  string label;

  length = 65536;
  coef_words = env.cfg.is_gos() ? WORD_SKEW + SUBADCS : WORD_SKEW;
  health_signal(env, condition == "dead_offset48");
  if (condition == "dead_offset48") begin
    env.conv.offset_error = '{48.0, -48.0, 48.0, -48.0};
  end
  $display("health: mismatch gain %f %f %f %f, offset %f %f %f %f", env.conv.gain_error[0],
           env.conv.gain_error[1], env.conv.gain_error[2], env.conv.gain_error[3],
           env.conv.offset_error[0], env.conv.offset_error[1], env.conv.offset_error[2],
           env.conv.offset_error[3]);
  env.power_up();
  set = health_converged_set(env);
  dp_write_set(env, set);
  health_wait_gate(env, 1'b0, 12 * 64 + 64, "after power-up");

  // Loops on, and running for a few windows on clean input
  warm_up = new(env);
  warm_up.first_edge = health_edge_now(env) + 1;
  warm_up.last_edge = warm_up.first_edge + 6 * VOTE_WINDOW + 200;
  warm_up.run();
  health_write(env, REG_LOOP_CTRL, env.cfg.is_gos() ? 32'h7 : 32'h3);
  env.wait_adc(6 * VOTE_WINDOW + 220);
  if (warm_up.total() == 0)
    env.fail("health: the estimator took no step on clean input, so the robustness result says nothing");

  // Only the matching alarm reaches alarm_irq
  case (condition)
    "fs4": kind = MON_EVENT_FS4;
    "dead", "dead_offset48": kind = MON_EVENT_DEAD;
    default: kind = MON_EVENT_OVR_RATE;
  endcase
  health_write(env, REG_ALARM_MASK, 32'(1) << health_alarm_bit(kind));
  health_clear_alarms(env, clear_edge);
  env.wait_sys(20);
  if (env.sys_vif.alarm_irq !== 1'b0)
    env.fail($sformatf("health: alarm_irq up before the %s condition", condition));

  // Anywhere in the vote window
  env.wait_adc($urandom_range(VOTE_WINDOW - 1));
  count = new(env);
  start = env.conv.beats_driven() + 2;
  count.first_edge = start;
  count.last_edge = start + length - 1;
  count.run();
  alarm_seen = 1'b0;
  fork
    begin
      while (env.sys_vif.alarm_irq !== 1'b1 && health_edge_now(env) < start + length)
        @(posedge env.sys_vif.clk);
      if (env.sys_vif.alarm_irq === 1'b1) begin
        alarm_seen = 1'b1;
        alarm_time = $realtime;
      end
    end
  join_none

  case (condition)
    "dead", "dead_offset48": begin
      while (env.conv.beats_driven() < start) #1ns;
      start = env.conv.beats_driven();
      health_scale_tones(env, 0.0);
      env.conv.noise_rms = 1.0;
      label = condition == "dead" ? "input removed" : "input removed, offsets 48 LSB";
    end
    "fs4": begin
      while (env.conv.beats_driven() < start) #1ns;
      start = env.conv.beats_driven();
      health_fs4_tone(env);
      label = "lone tone at fs/4";
    end
    "clip": label = "clipping bursts";
    "ovr15": begin
      health_over_range(env, HEALTH_OVR_EVEN15, start, length);
      label = "over-range 1 in 15";
    end
    "ovr12": begin
      health_over_range(env, HEALTH_OVR_RANDOM12, start, length);
      label = "over-range random 1 in 12";
    end
    default: begin
      health_over_range(env, HEALTH_OVR_BURSTS, start, length);
      label = "over-range bursts 100 in 1,500";
    end
  endcase
  count.first_edge = start;
  count.last_edge = start + length - 1;
  if (condition == "clip") begin
    while (env.conv.beats_driven() < start) #1ns;
    start = env.conv.beats_driven();
    count.first_edge = start;
    count.last_edge = start + length - 1;
    health_clip_bursts(env, length);
  end
  while (health_edge_now(env) < start + length + 4) env.wait_adc(64);

  // Movement of every coefficient in the condition, in steps of the acquisition exponent
  step_raw = 1 << (STEP_UNIT_SHIFT - TB_RESET_LOOP_ACQ[4:0]);
  largest_writes = 0;
  largest_net = 0;
  for (int i = 0; i < coef_words; i++) begin
    net = count.value_now[i] > count.value_start[i] ? count.value_now[i] - count.value_start[i] :
        count.value_start[i] - count.value_now[i];
    net = (net + step_raw - 1) / step_raw;
    if (count.writes[i] > largest_writes) largest_writes = count.writes[i];
    if (net > largest_net) largest_net = net;
    if (count.writes[i] > 4 || net > 4)
      env.fail($sformatf("health: %s: word %0d took %0d estimator writes, net %0d steps", condition, i,
                         count.writes[i], net));
  end
  first_event = env.mon_model.first_event_after(kind, start);
  if (first_event < 0 || !health_gate_held(env, first_event, start + length - 1, 1'b1))
    env.fail($sformatf("health: %s: the gate was not up from the first %s event to the end", condition,
                       health_event_name(kind)));
  delay = alarm_seen ? (alarm_time - env.conv.edge_time[start]) / 12.5ns : -1.0;
  if (!alarm_seen || delay > 4096.0)
    env.fail($sformatf("health: %s: %s alarm %s", condition, health_event_name(kind),
                       alarm_seen ? $sformatf("after %0.1f cycles", delay) : "never rose"));
  $display("robustness: | %s | %s | %0d | %0d | %0d |", env.cfg.is_gos() ? "GOS" : "GO", label,
           largest_writes, largest_net, alarm_seen ? $rtoi($ceil(delay)) : -1);
  $display("health: %s: %0d estimator writes in warm-up, %0d coefficient and %0d snapshot writes in the condition",
           condition, warm_up.total(), count.total(), count.snapshot_writes);

  health_write(env, REG_LOOP_CTRL, 32'h0);
  health_write(env, REG_ALARM_MASK, TB_RESET_ALARM_MASK);
  health_signal(env, 1'b0);
  health_wait_recovery(env, "after the condition");
  health_finish(env, clear_edge);
endtask

task automatic health_run_test(string name, elb_env env, output bit known);
  known = 1'b1;
  case (name)
    "mon_dead_input": health_condition(env, "dead");
    "mon_ovr_even15": health_condition(env, "ovr15");
    "mon_ovr_random12": health_condition(env, "ovr12");
    "mon_ovr_even16": health_condition(env, "ovr16");
    "mon_ovr_bursts": health_condition(env, "bursts");
    "mon_fs4_tone": health_condition(env, "fs4");
    "mon_clip_bursts": health_condition(env, "clip");
    "mon_multitone_clean": health_multitone_clean(env);
    "mon_level_edge": health_level_edge(env);
    "mon_stuck_bit": health_flag(env, 1'b1);
    "mon_missing_code": health_flag(env, 1'b0);
    "mon_config": health_config(env);
    "mon_upsets": health_upsets(env);
    "mon_adc_reset": health_adc_reset(env);
    "robust_dead_input": health_robust(env, "dead");
    "robust_dead_offset48": health_robust(env, "dead_offset48");
    "robust_ovr_even15": health_robust(env, "ovr15");
    "robust_ovr_random12": health_robust(env, "ovr12");
    "robust_ovr_bursts": health_robust(env, "bursts");
    "robust_fs4_tone": health_robust(env, "fs4");
    "robust_clip_bursts": health_robust(env, "clip");
    default: known = 1'b0;
  endcase
endtask

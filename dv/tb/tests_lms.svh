// Top-level tests of the estimator

// Register access that must succeed, retried while the converter side links up
task automatic lms_tb_write(elb_env env, bit [APB_ADDR_W-1:0] addr, bit [31:0] value);
  bit slverr;
  slverr = 1'b1;
  for (int unsigned attempt = 0; attempt < 8 && slverr; attempt++) begin
    env.write_reg(addr, value, slverr);
    if (slverr) env.wait_adc(64);
  end
  if (slverr) env.fail($sformatf("lms: write of 0x%08h to 0x%03h refused", value, addr));
endtask

task automatic lms_tb_read(elb_env env, bit [APB_ADDR_W-1:0] addr, output bit [31:0] value);
  bit slverr;
  env.read_reg(addr, value, slverr);
  if (slverr) env.fail($sformatf("lms: read of 0x%03h returned pslverr", addr));
endtask

function automatic bit [31:0] lms_tb_ctrl(bit [2:0] enable, bit [2:0] hold = 3'b000);
  bit [31:0] value;
  value = '0;
  value[LOOP_CTRL_ENABLE_LSB+:3] = enable;
  value[LOOP_CTRL_HOLD_LSB+:3] = hold;
  return value;
endfunction

function automatic bit [2:0] lms_tb_all_types(elb_env env);
  return env.cfg.is_gos() ? 3'b111 : 3'b011;
endfunction

function automatic bit [APB_ADDR_W-1:0] lms_tb_coef_addr(int c);
  return REG_CONV_BASE + APB_ADDR_W'(4 * tb_coef_word(c));
endfunction

function automatic string lms_tb_type_name(int t);
  case (t)
    LOOP_OFFSET: return "offset";
    LOOP_GAIN: return "gain";
    default: return "skew";
  endcase
endfunction

// Multitone at -6 dBFS composite peak with the mismatch already set, the model in charge of the
// coefficient timeline, and the stream at full rate from frame lock on
task automatic lms_tb_setup(elb_env env, int unsigned tones = 7, bit start_stream = 1'b1);
  env.lms_model.active = 1'b1;
  env.frame_model.set_variant(env.cfg.is_gos());
  // Zero tones keeps a multitone the test has set up itself
  if (tones != 0) env.conv.set_multitone(tones, -6.0);
  env.power_up();
  env.cfg.block_len = 16;
  env.cfg.blocks_per_frame = 1;
  env.sb.drops_forbidden = 1'b1;
  stream_tb_ready(env, 100);
  if (start_stream) begin
    void'(stream_tb_start_train(env, 16));
    stream_tb_wait_lock(env, 400);
  end
  lms_tb_wait_gate_down(env);
endtask

// The monitor gate is up after reset. The loops are started once it has been down a while, so
// the edge on which it first falls, which is the monitor's business, does not shift every window.
task automatic lms_tb_wait_gate_down(elb_env env, int unsigned clear_edges = 64);
  int unsigned down;
  longint unsigned limit;
  down  = 0;
  limit = env.conv.next_beat() + 4000;
  while (down < clear_edges && env.conv.next_beat() < limit) begin
    @(posedge env.adc_vif.clk);
    #1;
    if (env.mon_model.gate_after(env.conv.next_beat() - 1)) down = 0;
    else down++;
  end
  if (down < clear_edges) env.fail("lms: the monitor model's gate never fell; stimulus error");
endtask

// Until loop type t has closed `count` more windows
task automatic lms_tb_wait_windows(elb_env env, int t, int unsigned count,
                                   longint unsigned limit_beats = 0);
  int unsigned target;
  longint unsigned limit;
  target = env.lms_model.windows[t] + count;
  if (limit_beats == 0) limit_beats = longint'(count) * 2 * VOTE_WINDOW + 2000;
  limit = env.conv.next_beat() + limit_beats;
  while (env.lms_model.windows[t] < target && env.conv.next_beat() < limit)
    @(posedge env.adc_vif.clk);
  if (env.lms_model.windows[t] < target)
    env.fail($sformatf("lms: the model closed %0d of %0d %s windows in %0d beats", count -
                       (target - env.lms_model.windows[t]), count, lms_tb_type_name(t),
                       limit_beats));
endtask

// Until no step can land for a while: no sequence, no settling, and every window far from its end
task automatic lms_tb_wait_quiet(elb_env env, int unsigned margin = 80);
  bit quiet;
  longint unsigned close;
  longint unsigned limit;
  quiet = 1'b0;
  limit = env.conv.next_beat() + 4000;
  while (!quiet && env.conv.next_beat() < limit) begin
    @(posedge env.adc_vif.clk);
    #1;
    quiet = 1'b1;
    for (int t = 0; t < env.lms_model.loop_types(); t++) begin
      close = env.lms_model.close_estimate(t);
      if (close == 0 || close < env.lms_model.last_edge + margin) quiet = 1'b0;
    end
  end
  if (!quiet) env.fail("lms: no quiet stretch for register reads in 4000 beats");
endtask

// LOOP_STATE[c] and LOOP_GEAR[c] against the model's history over each read
task automatic lms_tb_read_loop(elb_env env, int c, output bit [31:0] state_value,
                                output bit [31:0] gear_value, input string when);
  elb_apb_access_t item;
  longint unsigned low;
  longint unsigned high;
  lms_tb_read(env, TB_REG_LOOP_STATE0 + APB_ADDR_W'(4 * c), state_value);
  item = env.apb.last();
  low  = env.conv.first_edge_after(item.start_time);
  high = env.conv.last_edge_before(item.ready_time);
  if (!env.lms_model.loop_state_matches(c, state_value, low > 0 ? low - 1 : 0, high))
    env.fail($sformatf("lms: %s: LOOP_STATE[%0d] reads 0x%08h, model 0x%08h", when, c,
                       state_value, env.lms_model.loop_state_word(c)));
  lms_tb_read(env, TB_REG_LOOP_GEAR0 + APB_ADDR_W'(4 * c), gear_value);
  item = env.apb.last();
  low  = env.conv.first_edge_after(item.start_time);
  high = env.conv.last_edge_before(item.ready_time);
  if (!env.lms_model.loop_gear_matches(c, gear_value, low > 0 ? low - 1 : 0, high))
    env.fail($sformatf("lms: %s: LOOP_GEAR[%0d] reads 0x%08h, model 0x%08h", when, c, gear_value,
                       env.lms_model.loop_gear_word(c)));
endtask

// Coefficients read over APB against the model, then LOOP_STATE and LOOP_SUMMARY against the
// model's history over each read
task automatic lms_tb_check_registers(elb_env env, string when);
  bit [31:0] value;
  bit [31:0] expected;
  elb_apb_access_t item;
  longint unsigned low;
  longint unsigned high;
  int unsigned coefs;
  coefs = env.cfg.is_gos() ? COEFS : COEF_SKEW0;
  lms_tb_wait_quiet(env);
  // A read takes a dozen converter cycles and the whole check several windows' worth of
  // hundreds, so a step may land during a read: the value before or after it is accepted
  for (int c = 0; c < coefs; c++) begin
    expected = env.lms_model.store[tb_coef_word(c)];
    lms_tb_read(env, lms_tb_coef_addr(c), value);
    if (value !== expected && value !== env.lms_model.store[tb_coef_word(c)])
      env.fail($sformatf("lms: %s: coefficient %0d reads 0x%08h, model 0x%08h", when, c, value,
                         env.lms_model.store[tb_coef_word(c)]));
    expected = env.lms_model.store[tb_snap_word(c)];
    lms_tb_read(env, lms_tb_coef_addr(c) + APB_ADDR_W'(4 * TB_WORD_SNAP0), value);
    if (value !== expected && value !== env.lms_model.store[tb_snap_word(c)])
      env.fail($sformatf("lms: %s: snapshot %0d reads 0x%08h, model 0x%08h", when, c, value,
                         env.lms_model.store[tb_snap_word(c)]));
  end
  for (int c = 0; c < coefs; c++) begin
    bit [31:0] state_value;
    bit [31:0] gear_value;
    lms_tb_read_loop(env, c, state_value, gear_value, when);
  end
  lms_tb_read(env, REG_LOOP_SUMMARY, value);
  item = env.apb.last();
  low  = env.conv.first_edge_after(item.start_time);
  high = env.conv.last_edge_before(item.ready_time);
  if (!env.lms_model.lock_bits_match(value[2:0], low > 0 ? low - 1 : 0, high))
    env.fail($sformatf("lms: %s: LOOP_SUMMARY reads 0x%08h, model lock bits %03b", when, value,
                       env.lms_model.lock_bits()));
endtask

// Stops the loops' stimulus checks, drains and compares the stream
task automatic lms_tb_finish(elb_env env, bit check_overflow = 1'b1);
  if (env.lms_model.writes_checked == 0) env.fail("lms: no estimator write was checked");
  stream_tb_finish(env, check_overflow);
  $display("lms: %s", env.lms_model.summary());
endtask

// Gain and skew are centred on their set, so a coefficient's move is measured against the mean
// of the other three of its type
function automatic longint lms_tb_relative(elb_env env, int c);
  longint others;
  int t;
  t = c / SUBADCS;
  if (t == LOOP_OFFSET) return env.lms_model.coef_value(c);
  others = 0;
  for (int k = 0; k < SUBADCS; k++)
    if (t * SUBADCS + k != c) others += env.lms_model.coef_value(t * SUBADCS + k);
  return env.lms_model.coef_value(c) - others / 3;
endfunction

// One known mismatch: the coefficient that corrects it must move the right way
task automatic lms_direction(elb_env env, int t, bit full_band = 1'b0, int sub = -1);
  int k;
  int sign;
  int c;
  int unsigned window_count;
  int unsigned threshold;
  longint start_value;
  longint end_value;
  longint moved;
  longint step;
  longint other;
  string what;

  if (t == LOOP_SKEW && !env.cfg.is_gos()) begin
    env.fail("lms: the skew loop exists only in GOS");
    return;
  end
  k = (t == LOOP_OFFSET) ? $urandom_range(3) : $urandom_range(3, 1);
  if (sub >= 0) k = sub;
  sign = $urandom_range(1) ? 1 : -1;
  env.conv.clear_mismatch();
  env.conv.noise_rms = 0.5;
  // The gain and skew votes of one window lean only weakly towards the mismatch, so those
  // loops get more windows and a lower bar than offset
  case (t)
    LOOP_OFFSET: begin
      env.conv.offset_error[k] = sign * 20.0;
      window_count = 8;
      threshold = 4;
    end
    LOOP_GAIN: begin
      env.conv.gain_error[k] = sign * 0.03;
      window_count = 48;
      threshold = 8;
    end
    default: begin
      env.conv.skew_error[k] = sign * 0.01;
      window_count = 96;
      threshold = 8;
    end
  endcase
  c = t * SUBADCS + k;
  what = $sformatf("%s of sub-converter %0d", lms_tb_type_name(t), k);
  $display("lms: %s mismatch %0d", what, sign);

  // The gap decision of the skew loop reads the sample order correctly only while neighbouring
  // differences keep their sign, which tones above fs/4 break, so its direction is shown on
  // tones below fs/5
  if (t == LOOP_SKEW) begin
    env.conv.set_multitone(7, -6.0);
    // The full band gets one tone in each seventh of 0.05 to 0.45 fs. A tone on a simple
    // fraction of fs (0.05 or 0.45 exactly) repeats its phases across the four sub-converters
    // every few beats, which biases the gap magnitudes more than a 1% skew does, so the edges
    // are avoided.
    foreach (env.conv.tone_freq[i])
      env.conv.tone_freq[i] = full_band ?
          elb_conv_model::uniform(0.051 + 0.398 * i / 7.0, 0.051 + 0.398 * (i + 1) / 7.0) :
          elb_conv_model::uniform(0.05, 0.2);
    lms_tb_setup(env, 0);
  end else begin
    lms_tb_setup(env);
  end
  start_value = lms_tb_relative(env, c);
  lms_tb_write(env, REG_LOOP_CTRL, lms_tb_ctrl(3'b001 << t));
  lms_tb_wait_windows(env, t, window_count);
  end_value = lms_tb_relative(env, c);

  // The correction has the sign of the error for offset, the opposite one for gain and skew
  step = longint'(1) << (STEP_UNIT_SHIFT - env.lms_model.acq_exponent(t));
  moved = (end_value - start_value) / step;
  if (t != LOOP_OFFSET) moved = -moved;
  moved = moved * sign;
  $display("lms: %s moved %0d steps the right way in %0d windows (%0d to %0d)", what, moved,
           window_count, start_value, end_value);
  $display("lms: %s coefficients at the end: %0d %0d %0d %0d", lms_tb_type_name(t),
           env.lms_model.coef_value(t * SUBADCS), env.lms_model.coef_value(t * SUBADCS + 1),
           env.lms_model.coef_value(t * SUBADCS + 2), env.lms_model.coef_value(t * SUBADCS + 3));
  foreach (env.conv.tone_freq[i]) $display("lms: tone %0d at %0.4f fs", i, env.conv.tone_freq[i]);
  if (moved < longint'(threshold))
    env.fail($sformatf("lms: %s moved %0d steps the right way in %0d windows", what, moved,
                       window_count));
  // Offsets without mismatch wander less than the one with it
  if (t == LOOP_OFFSET) begin
    for (int i = 0; i < SUBADCS; i++) begin
      if (i == k) continue;
      other = env.lms_model.coef_value(t * SUBADCS + i) / step;
      if (other < 0) other = -other;
      if (other >= moved)
        env.fail($sformatf("lms: offset %0d moved %0d steps with no mismatch", i, other));
    end
  end
  lms_tb_check_registers(env, "after the windows");
  lms_tb_finish(env);
endtask

// Over-range beats and disabled loops do not count towards a window
task automatic lms_gating(elb_env env);
  longint unsigned first;
  longint unsigned skipped_before;
  longint unsigned gated_before;
  env.conv.randomize_mismatch(0.02, 30.0, 0.006, 0.5);
  lms_tb_setup(env);

  // One loop type alone first, the others cleared
  lms_tb_write(env, REG_LOOP_CTRL, lms_tb_ctrl(3'b010));
  lms_tb_wait_windows(env, LOOP_GAIN, 3);
  if (env.lms_model.windows[LOOP_OFFSET] != 0)
    env.fail("lms: the model closed an offset window with the loop disabled; stimulus error");

  // An over-range beat every 40, too sparse to raise the monitor gate, never counts
  lms_tb_write(env, REG_LOOP_CTRL, lms_tb_ctrl(lms_tb_all_types(env)));
  skipped_before = env.lms_model.beats_over_range;
  first = env.conv.next_beat() + 64;
  for (longint unsigned beat = first; beat < first + 4000; beat += 37 + $urandom_range(6))
    env.conv.force_over_range[beat] = 16'(1) << $urandom_range(LANES - 1);
  lms_tb_wait_windows(env, LOOP_OFFSET, 12);
  if (env.lms_model.beats_over_range == skipped_before)
    env.fail("lms: no over-range beat reached the windows; stimulus error");

  // Types enabled one after another close apart
  lms_tb_write(env, REG_LOOP_CTRL, lms_tb_ctrl(3'b001));
  env.wait_adc(100 + $urandom_range(100));
  lms_tb_write(env, REG_LOOP_CTRL, lms_tb_ctrl(lms_tb_all_types(env)));
  lms_tb_wait_windows(env, LOOP_GAIN, 4);

  // A burst of over-range beats raises the monitor gate for its hold-off
  gated_before = env.lms_model.beats_gated;
  first = env.conv.next_beat() + 64;
  for (longint unsigned beat = first; beat < first + 6; beat++)
    env.conv.force_over_range[beat] = 16'(1) << $urandom_range(LANES - 1);
  lms_tb_wait_windows(env, LOOP_OFFSET, 4);
  if (env.lms_model.beats_gated == gated_before)
    env.fail("lms: the over-range burst gated no beat; stimulus error");
  lms_tb_check_registers(env, "after the gating");
  $display("lms: %0d over-range beats skipped, %0d beats gated by the monitor",
           env.lms_model.beats_over_range - skipped_before, env.lms_model.beats_gated - gated_before);
  lms_tb_finish(env);
endtask

// A coefficient pushed into its clamp runs away and is restored from its snapshot, twice: first
// from a snapshot near the clamp, then from one at the clamp itself
task automatic lms_runaway(elb_env env);
  int k;
  int sign;
  int c;
  bit [31:0] alarm;
  longint limit_beat;
  k = $urandom_range(3);
  sign = $urandom_range(1) ? 1 : -1;
  c = COEF_OFFSET0 + k;
  env.conv.clear_mismatch();
  env.conv.noise_rms = 0.5;
  env.conv.offset_error[k] = sign * 100.0;
  $display("lms: offset %0d pushed towards %0d LSB", k, sign * 100);
  lms_tb_setup(env);
  lms_tb_write(env, lms_tb_coef_addr(c), 32'(sign * 30000));
  lms_tb_write(env, lms_tb_coef_addr(c) + APB_ADDR_W'(4 * TB_WORD_SNAP0), 32'(sign * 31500));
  lms_tb_write(env, REG_ALARM, 32'h1 << ALARM_RUNAWAY);
  lms_tb_write(env, REG_LOOP_CTRL, lms_tb_ctrl(3'b001));

  limit_beat = env.conv.next_beat() + 40 * VOTE_WINDOW;
  while (env.lms_model.runaways == 0 && env.conv.next_beat() < limit_beat)
    @(posedge env.adc_vif.clk);
  if (env.lms_model.runaways == 0) env.fail("lms: no runaway in the model; stimulus error");
  env.wait_adc(200);
  lms_tb_read(env, REG_ALARM, alarm);
  if (!alarm[ALARM_RUNAWAY]) env.fail($sformatf("lms: ALARM 0x%08h after a runaway", alarm));
  lms_tb_check_registers(env, "after the first runaway");

  // Snapshot at the bound, written while the coefficient climbs again
  lms_tb_write(env, lms_tb_coef_addr(c) + APB_ADDR_W'(4 * TB_WORD_SNAP0),
               32'(sign > 0 ? OFFSET_MAX : OFFSET_MIN));
  lms_tb_write(env, REG_ALARM, 32'h1 << ALARM_RUNAWAY);
  limit_beat = env.conv.next_beat() + 40 * VOTE_WINDOW;
  while (env.lms_model.runaways < 3 && env.conv.next_beat() < limit_beat)
    @(posedge env.adc_vif.clk);
  if (env.lms_model.runaways < 3)
    env.fail($sformatf("lms: %0d runaways in the model; stimulus error", env.lms_model.runaways));
  env.wait_adc(200);
  lms_tb_read(env, REG_ALARM, alarm);
  if (!alarm[ALARM_RUNAWAY]) env.fail($sformatf("lms: ALARM 0x%08h after a runaway", alarm));
  lms_tb_check_registers(env, "after the last runaway");
  lms_tb_finish(env);
endtask

// APB writes aimed at the first slot of an offset sequence, two edges after the close: on the stepped word itself (the
// write wins, the step is dropped) and on another word (the slot waits a cycle)
task automatic lms_apb_collision(elb_env env);
  int unsigned delay_votes[int];
  int unsigned attempts;
  int unsigned hits_same;
  int unsigned hits_other;
  int unsigned tries_same;
  int unsigned tries_other;
  int delay;
  int best;
  int observed;
  bit same;
  int c;
  longint value;
  longint unsigned close;
  longint unsigned target;
  longint unsigned call_edge;
  longint unsigned landed;
  int unsigned drops_before;
  int unsigned waits_before;
  int unsigned bridge_before;

  env.conv.clear_mismatch();
  env.conv.noise_rms = 0.5;
  for (int k = 0; k < SUBADCS; k++) env.conv.offset_error[k] = ((k % 2) ? -1.0 : 1.0) * 40.0;
  lms_tb_setup(env);
  lms_tb_write(env, REG_LOOP_CTRL, lms_tb_ctrl(3'b011));
  lms_tb_wait_windows(env, LOOP_OFFSET, 1);

  delay = 6;
  hits_same = 0;
  hits_other = 0;
  tries_same = 0;
  tries_other = 0;
  for (attempts = 0; attempts < 80 && (hits_same < 6 || hits_other < 6); attempts++) begin
    same = (hits_same < 6) && (hits_other >= 6 || attempts % 2 == 0);
    c = same ? COEF_OFFSET0 : COEF_OFFSET0 + 2;

    // Start the write so that it lands on the edge of the first slot
    do begin
      @(posedge env.adc_vif.clk);
      #1;
      close = env.lms_model.close_estimate(LOOP_OFFSET);
    end while (close == 0 || close < env.lms_model.last_edge + delay + 20);
    target = close + 2;
    while (env.conv.next_beat() + longint'(delay) < target) @(posedge env.adc_vif.clk);
    #($urandom_range(10000) * 1ps);

    value = env.lms_model.coef_value(c) + (($urandom_range(1) ? 1 : -1) * 512);
    value = elb_lms_model::limit(value, OFFSET_MIN, OFFSET_MAX);
    drops_before = env.lms_model.drops_same;
    waits_before = env.lms_model.waits_other;
    bridge_before = env.lms_model.bridge_writes.size();
    call_edge = env.conv.next_beat();
    lms_tb_write(env, lms_tb_coef_addr(c), 32'(value));
    if (env.lms_model.bridge_writes.size() == bridge_before) begin
      env.fail("lms: an accepted coefficient write never reached the store probe");
      continue;
    end
    landed = env.lms_model.bridge_writes[$].edge_number;
    observed = int'(landed - call_edge);
    if (delay_votes.exists(observed)) delay_votes[observed]++;
    else delay_votes[observed] = 1;
    best = 0;
    foreach (delay_votes[d]) if (best == 0 || delay_votes[d] > delay_votes[best]) best = d;
    delay = best;

    if (same) tries_same++;
    else tries_other++;
    if (landed == target && same && env.lms_model.drops_same != drops_before) hits_same++;
    if (landed == target && !same && env.lms_model.waits_other != waits_before) hits_other++;
    if (env.cfg.verbose)
      $display("lms: write to coefficient %0d landed on edge %0d, slot on %0d", c, landed, target);
    env.wait_adc(20);
  end
  $display("lms: aimed writes: same word %0d hits in %0d tries, other word %0d hits in %0d tries, landing delay %0d edges",
           hits_same, tries_same, hits_other, tries_other, delay);
  if (hits_same == 0 || hits_other == 0)
    env.fail($sformatf("lms: aimed writes hit the slot %0d times on the same word and %0d on another",
                       hits_same, hits_other));
  lms_tb_check_registers(env, "after the aimed writes");
  lms_tb_finish(env);
endtask

// Hold one type in mid-window while the others run, then disable one in mid-window
task automatic lms_hold_disable(elb_env env);
  bit [2:0] all;
  int unsigned gain_count;
  int unsigned gain_windows;
  env.conv.randomize_mismatch(0.02, 30.0, 0.006, 0.5);
  lms_tb_setup(env);
  all = lms_tb_all_types(env);
  lms_tb_write(env, REG_LOOP_CTRL, lms_tb_ctrl(all));
  lms_tb_wait_windows(env, LOOP_GAIN, 2);

  // Hold gain halfway through its window
  while (env.lms_model.window_count[LOOP_GAIN] < 100 || env.lms_model.window_count[LOOP_GAIN] > 150)
    @(posedge env.adc_vif.clk);
  lms_tb_write(env, REG_LOOP_CTRL, lms_tb_ctrl(all, 3'b010));
  env.wait_adc(20);
  gain_count = env.lms_model.window_count[LOOP_GAIN];
  gain_windows = env.lms_model.windows[LOOP_GAIN];
  lms_tb_wait_windows(env, LOOP_OFFSET, 3);
  if (env.lms_model.window_count[LOOP_GAIN] != gain_count ||
      env.lms_model.windows[LOOP_GAIN] != gain_windows)
    env.fail("lms: the model counted gain beats on hold; stimulus error");
  lms_tb_check_registers(env, "with gain held");

  // Release: gain now closes out of step with offset
  lms_tb_write(env, REG_LOOP_CTRL, lms_tb_ctrl(all));
  lms_tb_wait_windows(env, LOOP_GAIN, 3);

  // Disable offset halfway through its window, then enable it again
  while (env.lms_model.window_count[LOOP_OFFSET] < 60 || env.lms_model.window_count[LOOP_OFFSET] > 200 ||
         env.lms_model.seq_running)
    @(posedge env.adc_vif.clk);
  lms_tb_write(env, REG_LOOP_CTRL, lms_tb_ctrl(all & ~3'b001));
  env.wait_adc(300);
  lms_tb_check_registers(env, "with offset disabled");
  for (int k = 0; k < SUBADCS; k++)
    if (env.lms_model.loop_state_word(COEF_OFFSET0 + k) != 32'h0000_0C00)
      env.fail("lms: the model kept an offset state with the loop disabled; stimulus error");
  lms_tb_write(env, REG_LOOP_CTRL, lms_tb_ctrl(all));
  lms_tb_wait_windows(env, LOOP_OFFSET, 3);
  lms_tb_check_registers(env, "after the release");
  lms_tb_finish(env);
endtask

// Converter reset in mid-window, or inside a step sequence after its first slot, a converter-side
// write in the first system cycle after it, and the loops running again from identity
task automatic lms_adc_reset(elb_env env, bit in_sequence = 1'b0);
  bit [2:0] all;
  bit slverr;
  bit [31:0] value;
  env.conv.randomize_mismatch(0.02, 30.0, 0.006, 0.5);
  lms_tb_setup(env);
  env.sb.drops_forbidden = 1'b0;
  all = lms_tb_all_types(env);
  lms_tb_write(env, REG_LOOP_CTRL, lms_tb_ctrl(all));
  lms_tb_wait_windows(env, LOOP_OFFSET, 3);

  for (int unsigned round = 0; round < 2; round++) begin
    // Pulses stop first, so no pulse is in flight at the reset
    env.conv.sync_enable = 1'b0;
    env.wait_adc(100);
    if (in_sequence)
      while (!env.lms_model.seq_running ||
             env.lms_model.last_edge < env.lms_model.seq_close + 2 + longint'(round))
        @(posedge env.adc_vif.clk);
    else
      while (env.lms_model.window_count[LOOP_OFFSET] < 60 || env.lms_model.window_count[LOOP_OFFSET] > 200 ||
             env.lms_model.seq_running)
        @(posedge env.adc_vif.clk);
    #($urandom_range(6000) * 1ps);
    env.clear_of_edges();
    env.set_adc_reset(1'b1);
    if (round == 0) #(12.5ns);
    else env.wait_adc(40 + $urandom_range(40));
    env.clear_of_edges();
    env.set_adc_reset(1'b0);

    // First system cycle after the release: PSLVERR with no change, or the write lands. The
    // round 0 write enables the loops on hold, the round 1 write is a configuration word, and
    // the loops run once the gate has fallen.
    @(posedge env.sys_vif.clk);
    if (round == 0) begin
      env.write_reg(REG_LOOP_CTRL, lms_tb_ctrl(all, all), slverr);
      $display("lms: round 0: LOOP_CTRL write in the first cycle after the reset: %s",
               slverr ? "pslverr" : "okay");
    end else begin
      env.write_reg(REG_LOOP_ACQ, TB_RESET_LOOP_ACQ, slverr);
      $display("lms: round 1: LOOP_ACQ write in the first cycle after the reset: %s",
               slverr ? "pslverr" : "okay");
    end
    env.read_reg(REG_LOOP_CTRL, value, slverr);
    if (!slverr && value !== env.lms_model.store[TB_WORD_LOOP_CTRL])
      env.fail($sformatf("lms: LOOP_CTRL reads 0x%08h after the reset, model 0x%08h", value,
                         env.lms_model.store[TB_WORD_LOOP_CTRL]));
    void'(stream_tb_start_train(env, 16));
    stream_tb_wait_lock(env, 400);
    lms_tb_wait_gate_down(env);
    lms_tb_write(env, REG_LOOP_CTRL, lms_tb_ctrl(all));
    lms_tb_wait_windows(env, LOOP_OFFSET, 3, 16000);
    lms_tb_check_registers(env, $sformatf("after reset %0d", round));
  end
  lms_tb_finish(env, 1'b0);
endtask

// Single upsets in one copy of the estimator's protected registers change no step and no sample
task automatic lms_upset(elb_env env);
  int sites[$];
  string words[$];
  int unsigned applied;
  int unsigned done;
  env.conv.randomize_mismatch(0.03, 48.0, 0.01, 0.5);
  lms_tb_setup(env);
  lms_tb_write(env, REG_LOOP_CTRL, lms_tb_ctrl(lms_tb_all_types(env)));
  lms_tb_wait_windows(env, LOOP_OFFSET, 2);

  words.push_back("u_lms");
  upset_find(UPSET_TMR, words, sites);
  $display("lms: %0d estimator registers to upset", sites.size());
  if (sites.size() == 0) env.fail("lms: no protected register below u_lms");
  done = 0;
  for (int unsigned pass = 0; pass < 3; pass++) begin
    sites.shuffle();
    foreach (sites[i]) begin
      applied = upset_done;
      upset_inject(sites[i], $urandom_range(2), $urandom);
      if (upset_done == applied) env.fail($sformatf("lms: upset of %s not applied", upset_paths[sites[i]]));
      done++;
      env.wait_adc(3 + $urandom_range(12));
    end
  end
  $display("lms: %0d upsets injected over %0d windows", done, env.lms_model.windows[LOOP_OFFSET]);
  lms_tb_wait_windows(env, LOOP_OFFSET, 2);
  lms_tb_check_registers(env, "after the upsets");
  lms_tb_finish(env);
endtask

// Worst mismatch corners on a multitone with noise: every loop type locks within 2^17 beats
task automatic lms_converge(elb_env env);
  int signs[SUBADCS];
  longint unsigned enabled_beat;
  longint unsigned limit_beat;
  longint unsigned locked_beat[LOOP_TYPES];
  bit [2:0] all;
  bit [2:0] locked;
  bit [31:0] alarm;
  int unsigned types;

  // Opposite signs across the sub-converters, in a seed-dependent order
  signs = '{1, -1, 1, -1};
  signs.shuffle();
  env.conv.clear_mismatch();
  env.conv.noise_rms = 0.5;
  for (int k = 0; k < SUBADCS; k++) begin
    env.conv.gain_error[k] = signs[k] * 0.03;
    env.conv.offset_error[k] = -signs[(k+1)%SUBADCS] * 48.0;
    env.conv.skew_error[k] = signs[(k+2)%SUBADCS] * 0.01;
  end
  lms_tb_setup(env, 9);
  all = lms_tb_all_types(env);
  types = env.lms_model.loop_types();
  lms_tb_write(env, REG_ALARM, 32'h1 << ALARM_RUNAWAY);
  lms_tb_write(env, REG_LOOP_CTRL, lms_tb_ctrl(all));
  enabled_beat = env.conv.next_beat();
  limit_beat = enabled_beat + (longint'(1) << 17);
  foreach (locked_beat[t]) locked_beat[t] = 0;

  locked = '0;
  while (env.conv.next_beat() < limit_beat && (locked & all) != all) begin
    env.wait_adc(256);
    for (int t = 0; t < types; t++) begin
      if (!locked[t] && env.lms_model.type_locked(t)) begin
        locked[t] = 1'b1;
        locked_beat[t] = env.conv.next_beat() - enabled_beat;
        $display("lms: %s loop locked %0d beats after enable", lms_tb_type_name(t), locked_beat[t]);
      end
    end
  end
  for (int t = 0; t < types; t++)
    if (!locked[t])
      env.fail($sformatf("lms: %s loop not locked within 2^17 beats", lms_tb_type_name(t)));
  if (env.lms_model.runaways != 0) env.fail($sformatf("lms: %0d runaways", env.lms_model.runaways));
  lms_tb_read(env, REG_ALARM, alarm);
  if (alarm[ALARM_RUNAWAY]) env.fail("lms: runaway alarm raised while converging");

  // Corrections against the mismatch, for the log
  for (int k = 0; k < SUBADCS; k++)
    $display("lms: sub-converter %0d: gain error %0.4f g %0.6f, offset %0.1f LSB o %0.2f LSB, skew %0.4f s %0.5f",
             k, env.conv.gain_error[k], real'(env.lms_model.coef_value(COEF_GAIN0 + k)) / 1048576.0,
             env.conv.offset_error[k], real'(env.lms_model.coef_value(COEF_OFFSET0 + k)) / 512.0,
             env.conv.skew_error[k], real'(env.lms_model.coef_value(COEF_SKEW0 + k)) / 1048576.0);
  lms_tb_wait_windows(env, LOOP_OFFSET, 2);
  lms_tb_check_registers(env, "after convergence");
  lms_tb_finish(env);
endtask

// Short lock and a fast gear ladder: two alternating steps lock a coefficient, the lock block is
// 8 steps with a bound of 2, gear g is held for D * 2^g steps and the gears stop `gears` above
// acquisition. The change block defaults to one that never drops.
task automatic lms_tb_short_ladder(elb_env env, int unsigned dwell, int unsigned gears,
                                   int unsigned change_length = 4095,
                                   int unsigned change_bound = 4094);
  bit [31:0] acquisition;
  bit [31:0] track;
  acquisition = env.lms_model.store[TB_WORD_LOOP_ACQ];
  track = '0;
  for (int t = 0; t < LOOP_TYPES; t++) track[8*t+:5] = 5'(acquisition[8*t+:5] + gears);
  lms_tb_write(env, REG_LOCK_CFG, 32'h0200_0208);
  lms_tb_write(env, TB_REG_DWELL_CFG, {2'b00, 10'(dwell), 10'(dwell), 10'(dwell)});
  lms_tb_write(env, REG_LOOP_TRACK, track);
  lms_tb_write(env, TB_REG_CHANGE_CFG, {4'h0, 12'(change_bound), 4'h0, 12'(change_length)});
endtask

// Until the model's coefficient c is locked at the given gear or above, or the beats run out
task automatic lms_tb_wait_gear(elb_env env, int c, int unsigned gear, longint unsigned beats,
                                string what);
  longint unsigned limit;
  limit = env.conv.next_beat() + beats;
  while (!(env.lms_model.state[c].locked && env.lms_model.state[c].gear >= gear) &&
         env.conv.next_beat() < limit)
    @(posedge env.adc_vif.clk);
  if (!(env.lms_model.state[c].locked && env.lms_model.state[c].gear >= gear))
    env.fail($sformatf("lms: %s: coefficient %0d not at gear %0d in %0d beats; stimulus error",
                       what, c, gear, beats));
endtask

// Small mismatches of every kind, so the loops settle within a few dozen windows
function automatic void lms_tb_small_mismatch(elb_env env);
  env.conv.clear_mismatch();
  env.conv.noise_rms = 0.5;
  for (int k = 0; k < SUBADCS; k++) begin
    env.conv.offset_error[k] = ($urandom_range(1) ? 1.0 : -1.0) * real'($urandom_range(12, 4));
    if (k != 0) env.conv.gain_error[k] = elb_conv_model::uniform(-0.004, 0.004);
  end
endfunction

// Every gear change of one loop type is read back at once: LOOP_GEAR shows the new gear with the
// dwell at zero and LOOP_STATE the exponent a + gear, and at the top gear the dwell stays at zero
task automatic lms_gear_ladder(elb_env env, int t);
  int unsigned gears;
  int unsigned dwell;
  int unsigned count;
  longint unsigned lock_edge;
  elb_lms_write_t step_writes[$];
  bit watching;
  int unsigned seen;
  int unsigned checked;
  int unsigned acquisition;
  longint unsigned limit;
  elb_lms_event_t change;
  bit [31:0] state_value;
  bit [31:0] gear_value;
  bit all_top;

  gears = 3;
  dwell = (t == LOOP_OFFSET) ? 2 : 1;
  lms_tb_small_mismatch(env);
  lms_tb_setup(env);
  lms_tb_short_ladder(env, dwell, gears);
  acquisition = env.lms_model.acq_exponent(t);

  // Estimator writes of every word as the store probe shows them, to count the offset steps
  // between lock and each gear change without the model
  watching = 1'b1;
  fork
    while (watching) begin
      @(env.probe_vif.mon_cb);
      if (env.probe_vif.mon_cb.store_write_valid === 1'b1 &&
          env.probe_vif.mon_cb.store_write_source == REQ_LMS)
        step_writes.push_back(elb_lms_write_t'{env.probe_vif.mon_cb.edge_count,
                                               int'(env.probe_vif.mon_cb.store_write_index),
                                               env.probe_vif.mon_cb.store_write_data});
    end
  join_none
  lms_tb_write(env, REG_LOOP_CTRL, lms_tb_ctrl(3'b001 << t));

  seen = env.lms_model.gear_events.size();
  checked = 0;
  limit = env.conv.next_beat() + 90 * VOTE_WINDOW;
  all_top = 1'b0;
  while ((!all_top || env.lms_model.gear_events.size() > seen) && env.conv.next_beat() < limit) begin
    if (env.lms_model.gear_events.size() > seen) begin
      change = env.lms_model.gear_events[seen];
      seen++;
      // The read ends a few dozen edges after the change, long before the next step
      lms_tb_read_loop(env, change.c, state_value, gear_value, "after a gear change");
      if (gear_value[3:0] != 4'(change.gear_after) || gear_value[29:12] != 0)
        env.fail($sformatf("lms: coefficient %0d went from gear %0d to %0d, LOOP_GEAR reads 0x%08h",
                           change.c, change.gear_before, change.gear_after, gear_value));
      if (state_value[12:8] != 5'(acquisition + change.gear_after) || !state_value[0])
        env.fail($sformatf("lms: coefficient %0d at gear %0d, LOOP_STATE reads 0x%08h", change.c,
                           change.gear_after, state_value));
      if (change.gear_after != change.gear_before + 1)
        env.fail($sformatf("lms: coefficient %0d changed from gear %0d to %0d with no drop",
                           change.c, change.gear_before, change.gear_after));

      // Offsets have no centring, so every write of the word after the lock is a step, and gear
      // g is reached on step D * (2^g - 1) after the lock
      if (t == LOOP_OFFSET) begin
        lock_edge = 0;
        foreach (env.lms_model.lock_events[i])
          if (env.lms_model.lock_events[i].c == change.c &&
              env.lms_model.lock_events[i].edge_number <= change.edge_number)
            lock_edge = env.lms_model.lock_events[i].edge_number;
        count = 0;
        foreach (step_writes[i])
          if (step_writes[i].index == tb_coef_word(change.c) &&
              step_writes[i].edge_number > lock_edge &&
              step_writes[i].edge_number <= change.edge_number)
            count++;
        if (count != dwell * ((1 << change.gear_after) - 1))
          env.fail($sformatf("lms: offset %0d reached gear %0d on step %0d after its lock, expected %0d",
                             change.c, change.gear_after, count,
                             dwell * ((1 << change.gear_after) - 1)));
      end
      checked++;
    end else begin
      @(posedge env.adc_vif.clk);
    end
    all_top = 1'b1;
    for (int k = 0; k < SUBADCS; k++) begin
      if (!elb_lms_model::decision_driven(t * SUBADCS + k)) continue;
      if (env.lms_model.state[t*SUBADCS+k].gear < gears) all_top = 1'b0;
    end
  end
  watching = 1'b0;
  $display("lms: %0d gear changes read back, %0d gear events in the model", checked, seen);
  if (!all_top) env.fail($sformatf("lms: the %s loop did not reach gear %0d; stimulus error",
                                   lms_tb_type_name(t), gears));

  // At the tracking exponent the dwell stays at zero
  lms_tb_wait_windows(env, t, 3);
  for (int k = 0; k < SUBADCS; k++) begin
    if (!elb_lms_model::decision_driven(t * SUBADCS + k)) continue;
    lms_tb_read_loop(env, t * SUBADCS + k, state_value, gear_value, "at the top gear");
    if (env.lms_model.state[t*SUBADCS+k].locked &&
        (gear_value[3:0] != 4'(gears) || gear_value[29:12] != 0))
      env.fail($sformatf("lms: coefficient %0d at the top gear, LOOP_GEAR reads 0x%08h",
                         t * SUBADCS + k, gear_value));
  end
  lms_tb_check_registers(env, "after the ladder");
  lms_tb_finish(env);
endtask

// A real mismatch step after the ladder: the change block of 16 steps ends over its bound of 8,
// the gear falls one with the dwell restarted, and a drop at gear 0 returns to ACQUIRE. Both
// raise the drop alarm.
task automatic lms_drop(elb_env env);
  int k;
  int c;
  int sign;
  int unsigned seen;
  int unsigned acquisition;
  longint unsigned limit;
  bit found_above;
  bit found_zero;
  elb_lms_event_t drop;
  bit [31:0] state_value;
  bit [31:0] gear_value;
  bit [31:0] alarm;

  k = $urandom_range(3);
  c = COEF_OFFSET0 + k;
  sign = $urandom_range(1) ? 1 : -1;
  lms_tb_small_mismatch(env);
  lms_tb_setup(env);
  // A dwell longer than the change block, so that one-way steps drop before the gear can climb
  // back
  lms_tb_short_ladder(env, 17, 1, 16, 8);
  acquisition = env.lms_model.acq_exponent(LOOP_OFFSET);
  lms_tb_write(env, REG_LOOP_CTRL, lms_tb_ctrl(3'b001));
  lms_tb_wait_gear(env, c, 1, 90 * VOTE_WINDOW, "ladder before the step");

  // The mismatch jumps across zero to 60 LSB on the other side. The offset vote leans only
  // weakly on an error of a few LSB, so a smaller step does not make the steps go one way.
  lms_tb_wait_quiet(env);
  lms_tb_write(env, REG_ALARM, 32'h1 << TB_ALARM_DROP);
  sign = env.conv.offset_error[k] > 0.0 ? -1 : 1;
  $display("lms: offset %0d at gear %0d, mismatch from %0.1f to %0d LSB", k,
           env.lms_model.state[c].gear, env.conv.offset_error[k], sign * 60);
  seen = env.lms_model.drop_events.size();
  env.conv.offset_error[k] = sign * 60.0;

  found_above = 1'b0;
  found_zero = 1'b0;
  limit = env.conv.next_beat() + 90 * VOTE_WINDOW;
  while (!found_zero && env.conv.next_beat() < limit) begin
    if (env.lms_model.drop_events.size() <= seen) begin
      @(posedge env.adc_vif.clk);
      continue;
    end
    drop = env.lms_model.drop_events[seen];
    seen++;
    $display("lms: drop of coefficient %0d at gear %0d on edge %0d", drop.c, drop.gear_before,
             drop.edge_number);
    if (drop.c != c) continue;
    lms_tb_read_loop(env, c, state_value, gear_value, "after a drop");
    if (gear_value[7:4] != 4'(env.lms_model.state[c].drop_count))
      env.fail($sformatf("lms: drop count of coefficient %0d reads %0d, model %0d", c,
                         gear_value[7:4], env.lms_model.state[c].drop_count));
    if (drop.gear_before > 0) begin
      if (gear_value[3:0] != 4'(drop.gear_before - 1) || gear_value[29:12] != 0 ||
          !state_value[0])
        env.fail($sformatf("lms: drop at gear %0d: LOOP_GEAR 0x%08h LOOP_STATE 0x%08h",
                           drop.gear_before, gear_value, state_value));
      if (!found_above) begin
        env.wait_adc(100);
        lms_tb_read(env, REG_ALARM, alarm);
        if (!alarm[TB_ALARM_DROP])
          env.fail($sformatf("lms: ALARM 0x%08h after a drop at gear %0d", alarm,
                             drop.gear_before));
        lms_tb_write(env, REG_ALARM, 32'h1 << TB_ALARM_DROP);
      end
      found_above = 1'b1;
    end else begin
      if (state_value[0] || state_value[12:8] != 5'(acquisition) || gear_value[3:0] != 0 ||
          gear_value[29:12] != 0)
        env.fail($sformatf("lms: drop at gear 0: LOOP_STATE 0x%08h LOOP_GEAR 0x%08h", state_value,
                           gear_value));
      env.wait_adc(100);
      lms_tb_read(env, REG_ALARM, alarm);
      if (!alarm[TB_ALARM_DROP])
        env.fail($sformatf("lms: ALARM 0x%08h after a drop at gear 0", alarm));
      found_zero = 1'b1;
    end
  end
  $display("lms: drops %0d, gears down %0d, unlocks %0d", env.lms_model.drops,
           env.lms_model.gear_downs, env.lms_model.unlocks);
  for (int i = 0; i < SUBADCS; i++)
    $display("lms: offset %0d at %0d (mismatch %0.1f LSB), LOOP_STATE 0x%08h LOOP_GEAR 0x%08h", i,
             env.lms_model.coef_value(COEF_OFFSET0 + i), env.conv.offset_error[i],
             env.lms_model.loop_state_word(COEF_OFFSET0 + i),
             env.lms_model.loop_gear_word(COEF_OFFSET0 + i));
  if (!found_above) env.fail("lms: no drop above gear 0 after the mismatch step; stimulus error");
  if (!found_zero) env.fail("lms: no drop at gear 0 after the mismatch step; stimulus error");
  lms_tb_check_registers(env, "after the drops");
  lms_tb_finish(env);
endtask

// An APB write of a coefficient in the middle of its dwell returns it to ACQUIRE with gear,
// dwell and drop count at zero
task automatic lms_apb_restart(elb_env env);
  int k;
  int c;
  int t;
  longint value;
  longint limit;
  bit [31:0] state_value;
  bit [31:0] gear_value;

  // +LOOP_TYPE=<t> picks the loop type, so that every type can be given a list line
  t = env.cfg.is_gos() ? $urandom_range(2) : $urandom_range(1);
  if ($value$plusargs("LOOP_TYPE=%d", t) && (t > (env.cfg.is_gos() ? 2 : 1)))
    env.fail($sformatf("lms: LOOP_TYPE=%0d is not a loop type of this variant", t));
  k = (t == LOOP_OFFSET) ? $urandom_range(3) : $urandom_range(3, 1);
  // +SUB=<k> picks the sub-converter; every skew, s_0 included, has a loop state
  if ($value$plusargs("SUB=%d", k) && (k > 3 || !elb_lms_model::decision_driven(t * SUBADCS + k)))
    env.fail($sformatf("lms: SUB=%0d has no loop state in loop type %0d", k, t));
  c = t * SUBADCS + k;
  lms_tb_small_mismatch(env);
  lms_tb_setup(env);
  lms_tb_short_ladder(env, 2, 4);
  lms_tb_write(env, REG_LOOP_CTRL, lms_tb_ctrl(lms_tb_all_types(env)));
  lms_tb_wait_gear(env, c, 1, 100 * VOTE_WINDOW, "ladder");

  // Mid-dwell: at gear 1 or above with some dwell counted, and far from the next close
  limit = env.conv.next_beat() + 40 * VOTE_WINDOW;
  while (env.lms_model.state[c].dwell == 0 && env.conv.next_beat() < limit)
    @(posedge env.adc_vif.clk);
  lms_tb_wait_quiet(env, 200);
  lms_tb_read_loop(env, c, state_value, gear_value, "before the write");
  $display("lms: coefficient %0d before the write: LOOP_STATE 0x%08h LOOP_GEAR 0x%08h", c,
           state_value, gear_value);
  if (gear_value[29:12] == 0 || gear_value[3:0] == 0)
    env.fail("lms: coefficient not in the middle of a dwell; stimulus error");

  value = env.lms_model.coef_value(c) + (($urandom_range(1) ? 1 : -1) * 64);
  value = elb_lms_model::limit(value, elb_lms_model::coef_low(c), elb_lms_model::coef_high(c));
  lms_tb_write(env, lms_tb_coef_addr(c), 32'(value));
  lms_tb_read_loop(env, c, state_value, gear_value, "after the write");
  if (state_value != {19'd0, 5'(env.lms_model.acq_exponent(t)), 8'd0} || gear_value != 0)
    env.fail($sformatf("lms: after the write of coefficient %0d: LOOP_STATE 0x%08h LOOP_GEAR 0x%08h",
                       c, state_value, gear_value));
  lms_tb_wait_windows(env, t, 3);
  lms_tb_check_registers(env, "after the write");
  lms_tb_finish(env);
endtask

// Aims a write of one coefficient at the edge `slot_offset` after the close of loop type t and
// reports whether it landed there
task automatic lms_tb_aim_write(elb_env env, int t, int unsigned slot_offset, int c,
                                ref int delay, output bit on_target);
  longint unsigned close;
  longint unsigned target;
  longint unsigned call_edge;
  longint unsigned landed;
  int unsigned bridge_before;
  longint value;
  do begin
    @(posedge env.adc_vif.clk);
    #1;
    close = env.lms_model.close_estimate(t);
  end while (close == 0 || close < env.lms_model.last_edge + delay + 20);
  target = close + slot_offset;
  while (env.conv.next_beat() + longint'(delay) < target) @(posedge env.adc_vif.clk);
  #($urandom_range(10000) * 1ps);
  value = env.lms_model.coef_value(c) + (($urandom_range(1) ? 1 : -1) * 300);
  value = elb_lms_model::limit(value, elb_lms_model::coef_low(c), elb_lms_model::coef_high(c));
  bridge_before = env.lms_model.bridge_writes.size();
  call_edge = env.conv.next_beat();
  lms_tb_write(env, lms_tb_coef_addr(c), 32'(value));
  on_target = 1'b0;
  if (env.lms_model.bridge_writes.size() == bridge_before) begin
    env.fail("lms: an accepted coefficient write never reached the store probe");
    return;
  end
  landed = env.lms_model.bridge_writes[$].edge_number;
  // Next time, aim with the delay just seen
  delay = int'(landed - call_edge);
  on_target = landed == target;
endtask

// Centring direction the model registered at the last close of loop type t, or 2 when none
function automatic int lms_tb_last_centring(elb_env env, int t);
  for (int i = env.lms_model.centre_events.size() - 1; i >= 0; i--)
    if (env.lms_model.centre_events[i].c == t * SUBADCS)
      return int'($signed(env.lms_model.centre_events[i].gear_after));
  return 2;
endfunction

// Common centring of the gain set (and of the skew set in GOS): outside the dead band all four
// coefficients move by the common step, inside it none does, and a bridge write that lands on one
// coefficient's centring slot wins while the other three move
task automatic lms_centring(elb_env env);
  bit [31:0] value;
  int unsigned blocks_before;
  longint g0;
  longint s0;
  int unsigned gain_windows;
  int unsigned skew_windows;
  int delay;
  bit on_target;
  int unsigned hits;
  int unsigned drops_before;
  int k;
  longint unsigned drop_edge;

  lms_tb_small_mismatch(env);
  lms_tb_setup(env);
  // No lock, so no snapshot cycle moves the centring slots
  lms_tb_write(env, REG_LOCK_CFG, 32'hFF00_00FF);
  lms_tb_write(env, REG_GAIN0 + 4, 32'(TB_LMS_GAIN_ONE + 4000));
  if (env.cfg.is_gos()) lms_tb_write(env, REG_SKEW0 + 4, 32'd3000);

  // Outside the dead band: g_0 moves down by one step of the acquisition exponent, and the skew
  // set is centred downwards. s_0 also takes its own decision step, so its value is the model's.
  g0 = env.lms_model.coef_value(COEF_GAIN0);
  s0 = env.lms_model.coef_value(COEF_SKEW0);
  lms_tb_write(env, REG_LOOP_CTRL, lms_tb_ctrl(lms_tb_all_types(env) & 3'b110));
  // Gain and skew count the same beats here, so they close together, and the reads end long
  // before the next close
  lms_tb_wait_windows(env, LOOP_GAIN, 1);
  env.wait_adc(40);
  lms_tb_read(env, REG_GAIN0, value);
  if (longint'(value) != g0 - (longint'(1) << (STEP_UNIT_SHIFT - 12)))
    env.fail($sformatf("lms: g_0 reads %0d after one window outside the dead band, from %0d", value,
                       g0));
  if (env.cfg.is_gos()) begin
    lms_tb_read(env, REG_SKEW0, value);
    if (longint'($signed(value)) != env.lms_model.coef_value(COEF_SKEW0))
      env.fail($sformatf("lms: s_0 reads %0d after one window outside the dead band, model %0d",
                         $signed(value), env.lms_model.coef_value(COEF_SKEW0)));
    if (lms_tb_last_centring(env, LOOP_SKEW) != -1)
      env.fail($sformatf("lms: skew centring direction %0d outside the dead band",
                         lms_tb_last_centring(env, LOOP_SKEW)));
  end
  lms_tb_wait_windows(env, LOOP_GAIN, 2);

  // Inside a wide dead band g_0 and s_0 stay put
  lms_tb_write(env, TB_REG_CENTRE_CFG, 32'hFFFF_FFFF);
  lms_tb_wait_quiet(env);
  g0 = env.lms_model.coef_value(COEF_GAIN0);
  s0 = env.lms_model.coef_value(COEF_SKEW0);
  gain_windows = env.lms_model.windows[LOOP_GAIN];
  skew_windows = env.lms_model.windows[LOOP_SKEW];
  lms_tb_wait_windows(env, LOOP_GAIN, 3);
  lms_tb_wait_quiet(env);
  lms_tb_read(env, REG_GAIN0, value);
  if (longint'(value) != g0) env.fail($sformatf("lms: g_0 moved inside the dead band: %0d to %0d", g0, value));
  if (env.cfg.is_gos() && env.lms_model.windows[LOOP_SKEW] > skew_windows) begin
    lms_tb_read(env, REG_SKEW0, value);
    if (longint'($signed(value)) != env.lms_model.coef_value(COEF_SKEW0))
      env.fail($sformatf("lms: s_0 reads %0d inside the dead band, model %0d", $signed(value),
                         env.lms_model.coef_value(COEF_SKEW0)));
    if (lms_tb_last_centring(env, LOOP_SKEW) != 0)
      env.fail($sformatf("lms: skew centring direction %0d inside the dead band",
                         lms_tb_last_centring(env, LOOP_SKEW)));
  end

  // Bridge writes aimed at a centring slot of the gain set: offsets off, so the sequence is
  // three gain decision slots and then the centring slots of g_0..g_3
  lms_tb_write(env, TB_REG_CENTRE_CFG, 32'h0000_0000);
  lms_tb_write(env, REG_LOOP_CTRL, lms_tb_ctrl(3'b010));
  lms_tb_wait_windows(env, LOOP_GAIN, 1);
  delay = 6;
  hits = 0;
  for (int attempt = 0; attempt < 40 && hits < 4; attempt++) begin
    k = $urandom_range(3);
    drops_before = env.lms_model.centre_drops_same;
    lms_tb_aim_write(env, LOOP_GAIN, 2 + 3 + k, COEF_GAIN0 + k, delay, on_target);
    if (on_target && env.lms_model.centre_drops_same != drops_before) begin
      hits++;
      drop_edge = env.lms_model.last_centre_drop;
      $display("lms: bridge write of g_%0d won its centring slot on edge %0d", k, drop_edge);
    end
    env.wait_adc(20);
  end
  if (hits == 0) env.fail("lms: no bridge write landed on a centring slot");

  // A set that would step past a bound is not centred: g_3 just under the upper clamp and a
  // summed deviation under minus the dead band, so the common step would take g_3 up to the
  // bound. g_0 stays where it is in that window.
  lms_tb_write(env, REG_LOOP_CTRL, 32'd0);
  lms_tb_write(env, TB_REG_CENTRE_CFG, TB_RESET_CENTRE_CFG);
  lms_tb_write(env, REG_GAIN0, 32'(TB_LMS_GAIN_ONE));
  lms_tb_write(env, REG_GAIN0 + 12, 32'(GAIN_MAX - 100));
  lms_tb_write(env, REG_GAIN0 + 4, 32'(longint'(TB_LMS_GAIN_ONE) - (longint'(GAIN_MAX) - TB_LMS_GAIN_ONE) / 2 - 2000));
  lms_tb_write(env, REG_GAIN0 + 8, 32'(longint'(TB_LMS_GAIN_ONE) - (longint'(GAIN_MAX) - TB_LMS_GAIN_ONE) / 2 - 2000));
  blocks_before = env.lms_model.centre_blocks;
  g0 = env.lms_model.coef_value(COEF_GAIN0);
  $display("lms: deviation of the gain set %0d before the bound window",
           env.lms_model.set_deviation(LOOP_GAIN));
  lms_tb_write(env, REG_LOOP_CTRL, lms_tb_ctrl(3'b010));
  lms_tb_wait_windows(env, LOOP_GAIN, 1);
  env.wait_adc(40);
  lms_tb_read(env, REG_GAIN0, value);
  if (env.lms_model.centre_blocks == blocks_before)
    env.fail("lms: the model saw no centring window stopped at a bound; stimulus error");
  else if (longint'(value) != g0)
    env.fail($sformatf("lms: g_0 moved from %0d to %0d in a window stopped at a bound", g0, value));
  lms_tb_wait_windows(env, LOOP_GAIN, 3);
  lms_tb_check_registers(env, "after the centring");
  lms_tb_finish(env);
endtask

// Hold, disable and converter reset of a coefficient in the middle of its dwell: a hold freezes
// the dwell, a disable and a reset return the state to reset
task automatic lms_dwell_events(elb_env env);
  int c;
  bit [31:0] state_value;
  bit [31:0] gear_value;
  bit [31:0] held_value;
  bit [2:0] all;
  longint limit;

  c = COEF_OFFSET0 + $urandom_range(3);
  lms_tb_small_mismatch(env);
  lms_tb_setup(env);
  env.sb.drops_forbidden = 1'b0;
  all = lms_tb_all_types(env);
  lms_tb_short_ladder(env, 2, 4);
  lms_tb_write(env, REG_LOOP_CTRL, lms_tb_ctrl(3'b011));
  lms_tb_wait_gear(env, c, 1, 100 * VOTE_WINDOW, "ladder");
  limit = env.conv.next_beat() + 40 * VOTE_WINDOW;
  while (env.lms_model.state[c].dwell == 0 && env.conv.next_beat() < limit)
    @(posedge env.adc_vif.clk);

  // Hold offsets for three gain windows: the dwell stays where it was
  lms_tb_write(env, REG_LOOP_CTRL, lms_tb_ctrl(3'b011, 3'b001));
  env.wait_adc(40);
  lms_tb_read_loop(env, c, state_value, held_value, "on hold");
  lms_tb_wait_windows(env, LOOP_GAIN, 3);
  lms_tb_read_loop(env, c, state_value, gear_value, "after the hold");
  if (gear_value != held_value || held_value[29:12] == 0)
    env.fail($sformatf("lms: LOOP_GEAR[%0d] 0x%08h on hold, 0x%08h three windows later", c,
                       held_value, gear_value));

  // Disable mid-dwell: every offset state returns to reset
  lms_tb_write(env, REG_LOOP_CTRL, lms_tb_ctrl(3'b011));
  lms_tb_wait_windows(env, LOOP_OFFSET, 1);
  while (env.lms_model.state[c].dwell == 0 || !env.lms_model.state[c].locked)
    @(posedge env.adc_vif.clk);
  lms_tb_write(env, REG_LOOP_CTRL, lms_tb_ctrl(3'b010));
  env.wait_adc(40);
  for (int k = 0; k < SUBADCS; k++) begin
    lms_tb_read_loop(env, COEF_OFFSET0 + k, state_value, gear_value, "after the disable");
    if (state_value != {19'd0, 5'(env.lms_model.acq_exponent(LOOP_OFFSET)), 8'd0} ||
        gear_value != 0)
      env.fail($sformatf("lms: offset %0d disabled: LOOP_STATE 0x%08h LOOP_GEAR 0x%08h", k,
                         state_value, gear_value));
  end

  // Converter reset mid-dwell, then every loop register reads its reset value
  lms_tb_write(env, REG_LOOP_CTRL, lms_tb_ctrl(3'b011));
  lms_tb_wait_gear(env, c, 1, 100 * VOTE_WINDOW, "ladder after the disable");
  env.conv.sync_enable = 1'b0;
  env.wait_adc(100);
  env.clear_of_edges();
  env.set_adc_reset(1'b1);
  env.wait_adc(20);
  env.clear_of_edges();
  env.set_adc_reset(1'b0);
  env.wait_adc(400);
  for (int cc = 0; cc < env.lms_model.coefs(); cc++) begin
    lms_tb_read_loop(env, cc, state_value, gear_value, "after the converter reset");
    if (gear_value != 0 || state_value[0] || state_value[31:16] != 0)
      env.fail($sformatf("lms: coefficient %0d after the reset: LOOP_STATE 0x%08h LOOP_GEAR 0x%08h",
                         cc, state_value, gear_value));
  end
  void'(stream_tb_start_train(env, 16));
  stream_tb_wait_lock(env, 400);
  lms_tb_wait_gate_down(env);
  lms_tb_write(env, REG_LOOP_CTRL, lms_tb_ctrl(all));
  lms_tb_wait_windows(env, LOOP_OFFSET, 3, 16000);
  lms_tb_check_registers(env, "after the reset");
  lms_tb_finish(env, 1'b0);
endtask

// A locked coefficient in the middle of a dwell driven into its clamp runs away: the snapshot is
// restored, the runaway alarm rises and the state returns to reset. The mismatch sits half an
// LSB under the clamp, so the loop locks next to it, and then moves past it.
task automatic lms_runaway_locked(elb_env env);
  int k;
  int c;
  int sign;
  bit [31:0] alarm;
  bit [31:0] state_value;
  bit [31:0] gear_value;
  longint limit;
  k = $urandom_range(3);
  c = COEF_OFFSET0 + k;
  sign = $urandom_range(1) ? 1 : -1;
  env.conv.clear_mismatch();
  env.conv.noise_rms = 0.5;
  env.conv.offset_error[k] = sign * 63.5;
  lms_tb_setup(env);
  lms_tb_write(env, lms_tb_coef_addr(c), 32'(sign * 32000));
  lms_tb_short_ladder(env, 8, 3);
  lms_tb_write(env, REG_RUNAWAY_CFG, 32'd4);
  lms_tb_write(env, REG_ALARM, 32'h1 << ALARM_RUNAWAY);
  lms_tb_write(env, REG_LOOP_CTRL, lms_tb_ctrl(3'b001));
  lms_tb_wait_gear(env, c, 1, 100 * VOTE_WINDOW, "ladder");
  limit = env.conv.next_beat() + 20 * VOTE_WINDOW;
  while (env.lms_model.state[c].dwell == 0 && env.conv.next_beat() < limit)
    @(posedge env.adc_vif.clk);
  $display("lms: offset %0d locked at gear %0d, dwell %0d, runaways so far %0d", k,
           env.lms_model.state[c].gear, env.lms_model.state[c].dwell,
           env.lms_model.runaway_events.size());

  // The mismatch moves past the clamp
  env.conv.offset_error[k] = sign * 72.0;
  limit = env.conv.next_beat() + 60 * VOTE_WINDOW;
  while (!(env.lms_model.runaway_events.size() != 0 &&
           env.lms_model.runaway_events[$].gear_before >= 1) && env.conv.next_beat() < limit)
    @(posedge env.adc_vif.clk);
  if (env.lms_model.runaway_events.size() == 0 || env.lms_model.runaway_events[$].gear_before == 0) begin
    env.fail("lms: no runaway of a locked coefficient in the model; stimulus error");
  end else begin
    $display("lms: runaway of coefficient %0d at gear %0d on edge %0d",
             env.lms_model.runaway_events[$].c, env.lms_model.runaway_events[$].gear_before,
             env.lms_model.runaway_events[$].edge_number);
    lms_tb_read_loop(env, c, state_value, gear_value, "after the runaway");
    if (gear_value[3:0] != 0 || gear_value[29:12] != 0)
      env.fail($sformatf("lms: LOOP_GEAR[%0d] 0x%08h after the runaway", c, gear_value));
    env.wait_adc(100);
    lms_tb_read(env, REG_ALARM, alarm);
    if (!alarm[ALARM_RUNAWAY]) env.fail($sformatf("lms: ALARM 0x%08h after a runaway", alarm));
  end
  lms_tb_check_registers(env, "after the runaway");
  lms_tb_finish(env);
endtask

// Sparse clipping of one lane under the gate's rate: the clipped beat and, for skew, its
// neighbours do not count, so neither s_0 nor s_3 drifts. Lane 0 of a beat is the right
// neighbour of s_3 in the beat before, lane 15 the left neighbour of s_0 in the beat after. The
// model checks every step; the test bounds the net movement of s_0 and s_3 against the mean of
// the other three skews.
task automatic lms_clip_lane(elb_env env, int lane);
  longint unsigned first;
  longint unsigned beat;
  longint start_s0;
  longint start_s3;
  longint moved_s0;
  longint moved_s3;
  longint step;
  int unsigned clipped;
  int unsigned window_count;

  if (!env.cfg.is_gos()) begin
    env.fail("lms: the skew loop exists only in GOS");
    return;
  end
  env.conv.clear_mismatch();
  env.conv.noise_rms = 0.5;
  lms_tb_setup(env);
  lms_tb_write(env, TB_REG_CENTRE_CFG, 32'hFFFF_FFFF);

  // The lane of every 30th to 50th beat at full scale of a random sign with its over-range bit,
  // built ahead of the port
  first = env.conv.next_beat() + 64;
  window_count = 40;
  clipped = 0;
  beat = first;
  while (beat < first + window_count * (VOTE_WINDOW + 40)) begin
    while (env.conv.beats.size() <= beat)
      env.conv.beats.push_back(env.conv.make_beat(env.conv.beats.size()));
    env.conv.beats[beat].sample[lane] = $urandom_range(1) ? 12'h7FF : 12'h800;
    env.conv.beats[beat].over_range[lane] = 1'b1;
    clipped++;
    beat += 30 + $urandom_range(20);
  end
  start_s0 = lms_tb_relative(env, COEF_SKEW0);
  start_s3 = lms_tb_relative(env, COEF_SKEW0 + 3);
  lms_tb_write(env, REG_LOOP_CTRL, lms_tb_ctrl(3'b100));
  lms_tb_wait_windows(env, LOOP_SKEW, window_count);
  step = longint'(1) << (STEP_UNIT_SHIFT - env.lms_model.acq_exponent(LOOP_SKEW));
  moved_s0 = (lms_tb_relative(env, COEF_SKEW0) - start_s0) / step;
  moved_s3 = (lms_tb_relative(env, COEF_SKEW0 + 3) - start_s3) / step;
  $display("lms: %0d beats clipped on lane %0d, s_0 moved %0d and s_3 %0d steps against the other skews in %0d windows, %0d skew beats skipped next to over-range, %0d gated",
           clipped, lane, moved_s0, moved_s3, window_count, env.lms_model.beats_neighbour,
           env.lms_model.beats_gated);
  if (env.lms_model.beats_neighbour == 0)
    env.fail("lms: no skew beat was skipped next to an over-range beat; stimulus error");
  if (moved_s0 > 16 || moved_s0 < -16)
    env.fail($sformatf("lms: s_0 drifted %0d steps under sparse clipping of lane %0d", moved_s0, lane));
  if (moved_s3 > 16 || moved_s3 < -16)
    env.fail($sformatf("lms: s_3 drifted %0d steps under sparse clipping of lane %0d", moved_s3, lane));
  lms_tb_check_registers(env, "after the clipping");
  lms_tb_finish(env);
endtask

// Boundary parts of s_0 and s_3 dropped for each reason the neighbour beat can be unclean while
// the beat itself counts: the gate up (over-range bursts), the skew loop held (hold toggled in
// mid-window) and the settling after every step sequence. With no skew mismatch, s_0 and s_3 do
// not drift against the other skews, and the model checks every step.
task automatic lms_skew0_boundary(elb_env env);
  longint unsigned first;
  longint start_s0;
  longint start_s3;
  longint moved_s0;
  longint moved_s3;
  longint step;
  int unsigned rounds;
  if (!env.cfg.is_gos()) begin
    env.fail("lms: the skew loop exists only in GOS");
    return;
  end
  lms_tb_small_mismatch(env);
  lms_tb_setup(env);
  lms_tb_write(env, TB_REG_CENTRE_CFG, 32'hFFFF_FFFF);
  start_s0 = lms_tb_relative(env, COEF_SKEW0);
  start_s3 = lms_tb_relative(env, COEF_SKEW0 + 3);
  lms_tb_write(env, REG_LOOP_CTRL, lms_tb_ctrl(3'b111));
  rounds = 10;
  for (int unsigned round = 0; round < rounds; round++) begin
    lms_tb_wait_windows(env, LOOP_SKEW, 1, 8000);
    if (round % 2 == 0) begin
      // A burst that raises the gate for its hold-off
      first = env.conv.next_beat() + 40 + $urandom_range(100);
      for (longint unsigned beat = first; beat < first + 4; beat++)
        env.conv.force_over_range[beat] = 16'(1) << $urandom_range(LANES - 1);
    end else begin
      // The skew loop held for a stretch in mid-window, offset and gain running on
      env.wait_adc(30 + $urandom_range(60));
      lms_tb_write(env, REG_LOOP_CTRL, lms_tb_ctrl(3'b111, 3'b100));
      env.wait_adc(20 + $urandom_range(80));
      lms_tb_write(env, REG_LOOP_CTRL, lms_tb_ctrl(3'b111));
    end
  end
  lms_tb_wait_windows(env, LOOP_SKEW, 2, 8000);
  step = longint'(1) << (STEP_UNIT_SHIFT - env.lms_model.acq_exponent(LOOP_SKEW));
  moved_s0 = (lms_tb_relative(env, COEF_SKEW0) - start_s0) / step;
  moved_s3 = (lms_tb_relative(env, COEF_SKEW0 + 3) - start_s3) / step;
  $display("lms: s_0 moved %0d and s_3 %0d steps against the other skews in %0d skew windows",
           moved_s0, moved_s3, env.lms_model.windows[LOOP_SKEW]);
  foreach (env.lms_model.part_drops[p]) begin
    for (int cause = TB_LMS_UNCLEAN_HELD; cause <= TB_LMS_UNCLEAN_SETTLING; cause++) begin
      if (cause == TB_LMS_UNCLEAN_OVER_RANGE) continue;
      if (env.lms_model.part_drops[p][cause] == 0)
        env.fail($sformatf("lms: no boundary part of s_%0d dropped for reason %0d; stimulus error",
                           p == 0 ? 0 : 3, cause));
    end
  end
  if (moved_s0 > 16 || moved_s0 < -16) env.fail($sformatf("lms: s_0 drifted %0d steps", moved_s0));
  if (moved_s3 > 16 || moved_s3 < -16) env.fail($sformatf("lms: s_3 drifted %0d steps", moved_s3));
  lms_tb_check_registers(env, "after the dropped boundary parts");
  lms_tb_finish(env);
endtask

// s_0 pushed into its clamp runs away and is restored from its snapshot. A skew of 3% of Ts on
// sub-converter 0 alone is past the 2% clamp, and with centring off s_0 steps down against the
// other three until it sits at the bound.
task automatic lms_runaway_skew0(elb_env env);
  int c;
  bit [31:0] alarm;
  bit [31:0] state_value;
  bit [31:0] gear_value;
  longint limit_beat;
  if (!env.cfg.is_gos()) begin
    env.fail("lms: the skew loop exists only in GOS");
    return;
  end
  c = COEF_SKEW0;
  env.conv.clear_mismatch();
  env.conv.noise_rms = 0.5;
  env.conv.skew_error[0] = 0.03;
  env.conv.set_multitone(7, -6.0);
  foreach (env.conv.tone_freq[i]) env.conv.tone_freq[i] = elb_conv_model::uniform(0.05, 0.2);
  lms_tb_setup(env, 0);
  lms_tb_write(env, TB_REG_CENTRE_CFG, 32'hFFFF_FFFF);
  lms_tb_write(env, lms_tb_coef_addr(c), 32'(SKEW_MIN + 2000));
  lms_tb_write(env, lms_tb_coef_addr(c) + APB_ADDR_W'(4 * TB_WORD_SNAP0), 32'(SKEW_MIN + 1500));
  lms_tb_write(env, REG_RUNAWAY_CFG, 32'd4);
  lms_tb_write(env, REG_ALARM, 32'h1 << ALARM_RUNAWAY);
  lms_tb_write(env, REG_LOOP_CTRL, lms_tb_ctrl(3'b100));

  limit_beat = env.conv.next_beat() + 80 * VOTE_WINDOW;
  while (!(env.lms_model.runaway_events.size() >= 2) && env.conv.next_beat() < limit_beat)
    @(posedge env.adc_vif.clk);
  foreach (env.lms_model.runaway_events[i])
    $display("lms: runaway of coefficient %0d on edge %0d", env.lms_model.runaway_events[i].c,
             env.lms_model.runaway_events[i].edge_number);
  if (env.lms_model.runaway_events.size() < 2 || env.lms_model.runaway_events[0].c != c)
    env.fail($sformatf("lms: %0d runaways in the model, the first of coefficient %0d; stimulus error",
                       env.lms_model.runaway_events.size(),
                       env.lms_model.runaway_events.size() != 0 ? env.lms_model.runaway_events[0].c : -1));
  env.wait_adc(200);
  lms_tb_read(env, REG_ALARM, alarm);
  if (!alarm[ALARM_RUNAWAY]) env.fail($sformatf("lms: ALARM 0x%08h after a runaway of s_0", alarm));
  lms_tb_read_loop(env, c, state_value, gear_value, "after the runaway of s_0");
  lms_tb_check_registers(env, "after the runaways of s_0");
  lms_tb_finish(env);
endtask

// Over-range bursts raise the monitor gate while the skew loop runs. The beat before each rise
// counts, but its boundary term reads a gated beat and is dropped.
task automatic lms_skew_gate_edge(elb_env env);
  longint unsigned first;
  longint unsigned drops_before;
  if (!env.cfg.is_gos()) begin
    env.fail("lms: the skew loop exists only in GOS");
    return;
  end
  env.conv.randomize_mismatch(0.01, 16.0, 0.005, 0.5);
  lms_tb_setup(env);
  drops_before = env.lms_model.boundary_drops;
  lms_tb_write(env, REG_LOOP_CTRL, lms_tb_ctrl(3'b111));
  for (int burst = 0; burst < 8; burst++) begin
    lms_tb_wait_windows(env, LOOP_SKEW, 1, 6000);
    first = env.conv.next_beat() + 40 + $urandom_range(200);
    for (longint unsigned beat = first; beat < first + 4; beat++)
      env.conv.force_over_range[beat] = 16'(1) << $urandom_range(LANES - 1);
  end
  lms_tb_wait_windows(env, LOOP_SKEW, 2, 6000);
  $display("lms: %0d boundary terms dropped, %0d beats gated",
           env.lms_model.boundary_drops - drops_before, env.lms_model.beats_gated);
  if (env.lms_model.boundary_drops == drops_before)
    env.fail("lms: no boundary term was dropped at a gate edge; stimulus error");
  lms_tb_check_registers(env, "after the gate edges");
  lms_tb_finish(env);
endtask

// A dwell lowered under the count already reached raises the gear on the coefficient's next step
task automatic lms_dwell_lowered(elb_env env);
  int c;
  int unsigned gear_events;
  longint unsigned write_edge;
  longint limit;
  int unsigned count;
  elb_lms_event_t change;
  bit [31:0] state_value;
  bit [31:0] gear_value;
  elb_lms_write_t step_writes[$];
  bit watching;

  c = COEF_OFFSET0 + $urandom_range(3);
  lms_tb_small_mismatch(env);
  lms_tb_setup(env);
  lms_tb_short_ladder(env, 8, 3);
  watching = 1'b1;
  fork
    while (watching) begin
      @(env.probe_vif.mon_cb);
      if (env.probe_vif.mon_cb.store_write_valid === 1'b1 &&
          env.probe_vif.mon_cb.store_write_source == REQ_LMS)
        step_writes.push_back(elb_lms_write_t'{env.probe_vif.mon_cb.edge_count,
                                               int'(env.probe_vif.mon_cb.store_write_index),
                                               env.probe_vif.mon_cb.store_write_data});
    end
  join_none
  lms_tb_write(env, REG_LOOP_CTRL, lms_tb_ctrl(3'b001));
  lms_tb_wait_gear(env, c, 1, 100 * VOTE_WINDOW, "ladder");
  limit = env.conv.next_beat() + 40 * VOTE_WINDOW;
  while (!(env.lms_model.state[c].gear == 1 && env.lms_model.state[c].dwell >= 6) &&
         env.conv.next_beat() < limit)
    @(posedge env.adc_vif.clk);
  if (!(env.lms_model.state[c].gear == 1 && env.lms_model.state[c].dwell >= 6)) begin
    env.fail("lms: no dwell of 6 or more at gear 1; stimulus error");
  end else begin
    // D of 2 makes gear 1 end at 4 steps, under the dwell already counted
    lms_tb_wait_quiet(env);
    gear_events = env.lms_model.gear_events.size();
    lms_tb_write(env, TB_REG_DWELL_CFG, {2'b00, 10'd8, 10'd8, 10'd2});
    write_edge = env.lms_model.bridge_writes[$].edge_number;
    limit = env.conv.next_beat() + 20 * VOTE_WINDOW;
    while (env.conv.next_beat() < limit) begin
      @(posedge env.adc_vif.clk);
      if (env.lms_model.gear_events.size() > gear_events &&
          env.lms_model.gear_events[$].c == c) break;
    end
    if (env.lms_model.gear_events.size() == gear_events) begin
      env.fail("lms: no gear change after the dwell was lowered");
    end else begin
      change = env.lms_model.gear_events[$];
      count = 0;
      foreach (step_writes[i])
        if (step_writes[i].index == tb_coef_word(c) && step_writes[i].edge_number > write_edge &&
            step_writes[i].edge_number <= change.edge_number)
          count++;
      lms_tb_read_loop(env, c, state_value, gear_value, "after the lowered dwell");
      $display("lms: offset %0d went to gear %0d on step %0d after the dwell was lowered", c,
               change.gear_after, count);
      if (change.c != c || change.gear_after != 2 || count != 1)
        env.fail($sformatf("lms: coefficient %0d reached gear %0d on step %0d after the dwell was lowered, expected gear 2 on step 1",
                           change.c, change.gear_after, count));
      if (gear_value[3:0] != 2 || gear_value[29:12] != 0)
        env.fail($sformatf("lms: LOOP_GEAR[%0d] 0x%08h after the lowered dwell", c, gear_value));
    end
  end
  watching = 1'b0;
  lms_tb_check_registers(env, "after the lowered dwell");
  lms_tb_finish(env);
endtask

// A constant input on every lane gives gaps of zero, so every skew window sums to exactly zero
// and no skew decision slot may step. The offsets all take the same step, so the lanes stay equal
// and the gaps stay zero while every loop runs.
task automatic lms_skew_zero_sum(elb_env env);
  bit [31:0] start_value[SUBADCS];
  bit [31:0] value;
  int unsigned windows_before;
  int unsigned window_count;
  int level;

  if (!env.cfg.is_gos()) begin
    env.fail("lms: the skew loop exists only in GOS");
    return;
  end
  env.conv.clear_mismatch();
  env.conv.source = SRC_CONSTANT;
  // Well above the dead-input level and far from over-range
  level = ($urandom_range(1) ? 1 : -1) * $urandom_range(900, 300);
  env.conv.constant_value = level;
  $display("lms: constant input of %0d LSB on every lane", level);
  lms_tb_setup(env, 0);

  for (int k = 0; k < SUBADCS; k++)
    lms_tb_read(env, REG_SKEW0 + APB_ADDR_W'(4 * k), start_value[k]);
  windows_before = env.lms_model.windows[LOOP_SKEW];
  window_count = 12;
  lms_tb_write(env, REG_LOOP_CTRL, lms_tb_ctrl(3'b111));

  // The model latches the sign of each window sum at the close
  for (int unsigned window = 0; window < window_count; window++) begin
    lms_tb_wait_windows(env, LOOP_SKEW, 1);
    for (int k = 0; k < SUBADCS; k++)
      if (env.lms_model.seq_sign[COEF_SKEW0+k] != 0)
        env.fail($sformatf("lms: skew window %0d of s_%0d did not sum to zero; stimulus error",
                           window, k));
  end
  if (env.lms_model.windows[LOOP_SKEW] < windows_before + window_count)
    env.fail($sformatf("lms: %0d skew windows closed, %0d expected",
                       env.lms_model.windows[LOOP_SKEW] - windows_before, window_count));

  lms_tb_wait_quiet(env);
  for (int k = 0; k < SUBADCS; k++) begin
    lms_tb_read(env, REG_SKEW0 + APB_ADDR_W'(4 * k), value);
    if (value != start_value[k])
      env.fail($sformatf("lms: s_%0d moved from %0d to %0d over %0d skew windows of zero sum", k,
                         $signed(start_value[k]), $signed(value),
                         env.lms_model.windows[LOOP_SKEW] - windows_before));
  end
  $display("lms: %0d skew windows of zero sum, %0d decision steps in all",
           env.lms_model.windows[LOOP_SKEW] - windows_before, env.lms_model.steps);
  lms_tb_check_registers(env, "after the zero skew windows");
  lms_tb_finish(env);
endtask

// Landing delays of converter-side writes, by phase of the two clocks (see lms_tb_delays_t)

// Fills the table from writes of LOOP_ACQ with the value it holds, which change nothing
task automatic lms_tb_learn_delays(elb_env env, ref lms_tb_delays_t delays);
  longint unsigned call_edge;
  int unsigned bridge_before;
  foreach (delays[i]) delays[i] = 4;
  for (int i = 0; i < 15; i++) begin
    env.wait_adc($urandom_range(1, 7));
    #1;
    bridge_before = env.lms_model.bridge_writes.size();
    call_edge = env.conv.next_beat();
    lms_tb_write(env, REG_LOOP_ACQ, env.lms_model.store[TB_WORD_LOOP_ACQ]);
    if (env.lms_model.bridge_writes.size() != bridge_before)
      delays[call_edge%5] = int'(env.lms_model.bridge_writes[$].edge_number - call_edge);
  end
  $display("lms: landing delays by phase %0d %0d %0d %0d %0d", delays[0], delays[1], delays[2],
           delays[3], delays[4]);
endtask

// Writes a converter register so that it lands on the target edge if the table holds, and
// returns the edge it landed on, or 0 when it never reached the store probe
task automatic lms_tb_aimed_write(elb_env env, ref lms_tb_delays_t delays,
                                  input longint unsigned target, bit [APB_ADDR_W-1:0] addr,
                                  bit [31:0] value, output longint unsigned landed);
  longint unsigned call_edge;
  int unsigned bridge_before;
  forever begin
    call_edge = env.conv.next_beat();
    if (call_edge + longint'(delays[call_edge%5]) >= target) break;
    @(posedge env.adc_vif.clk);
    #1;
  end
  bridge_before = env.lms_model.bridge_writes.size();
  lms_tb_write(env, addr, value);
  landed = 0;
  if (env.lms_model.bridge_writes.size() == bridge_before) return;
  landed = env.lms_model.bridge_writes[$].edge_number;
  delays[call_edge%5] = int'(landed - call_edge);
endtask

// Enable 0 and hold 1 of one loop type written together, in mid-window, with a coefficient of
// the type locked in the middle of its dwell. The clear wins over the hold: the window and every
// state of the type go back to reset at once, and when the type is enabled again its first step
// needs a whole window of beats that sample the new LOOP_CTRL. Each loop type in turn.
task automatic lms_clear_over_hold(elb_env env);
  bit [2:0] all;
  bit [2:0] type_bit;
  int k;
  int c;
  int unsigned count_before;
  longint sum_before;
  longint unsigned cleared_before;
  longint unsigned limit;
  longint unsigned enable_edge;
  longint unsigned first_step;
  longint unsigned earliest;
  int unsigned bridge_before;
  bit [31:0] state_value;
  bit [31:0] gear_value;
  bit [31:0] reset_state;
  elb_lms_write_t est_writes[$];
  bit watching;

  lms_tb_small_mismatch(env);
  lms_tb_setup(env);
  all = lms_tb_all_types(env);
  lms_tb_short_ladder(env, 2, 4);
  lms_tb_write(env, REG_LOOP_CTRL, lms_tb_ctrl(all));

  // Estimator writes at the store probe, independent of the model
  watching = 1'b1;
  fork
    while (watching) begin
      @(env.probe_vif.mon_cb);
      if (env.probe_vif.mon_cb.store_write_valid === 1'b1 &&
          env.probe_vif.mon_cb.store_write_source == REQ_LMS)
        est_writes.push_back(elb_lms_write_t'{env.probe_vif.mon_cb.edge_count,
                                              int'(env.probe_vif.mon_cb.store_write_index),
                                              env.probe_vif.mon_cb.store_write_data});
    end
  join_none

  for (int t = 0; t < env.lms_model.loop_types(); t++) begin
    type_bit = 3'b001 << t;
    k = (t == LOOP_OFFSET) ? $urandom_range(3) : $urandom_range(3, 1);
    c = t * SUBADCS + k;
    lms_tb_wait_gear(env, c, 1, 100 * VOTE_WINDOW, $sformatf("%s ladder", lms_tb_type_name(t)));

    // Mid-dwell and mid-window, with no sequence in the way
    limit = env.conv.next_beat() + 40 * VOTE_WINDOW;
    while ((env.lms_model.state[c].dwell == 0 || env.lms_model.seq_running ||
            env.lms_model.window_count[t] < 60 || env.lms_model.window_count[t] > 160) &&
           env.conv.next_beat() < limit)
      @(posedge env.adc_vif.clk);
    lms_tb_read_loop(env, c, state_value, gear_value, "before the clear");
    if (!state_value[0] || gear_value[3:0] == 0)
      env.fail($sformatf("lms: %s coefficient %0d not locked above gear 0 before the clear; stimulus error",
                         lms_tb_type_name(t), c));

    // Enable off and hold on together
    count_before = env.lms_model.window_count[t];
    sum_before = 0;
    for (int i = 0; i < SUBADCS; i++) sum_before += elb_lms_model::absolute(int'(env.lms_model.window_sum[t][i]));
    cleared_before = env.lms_model.beats_cleared;
    lms_tb_write(env, REG_LOOP_CTRL, lms_tb_ctrl(all & ~type_bit, type_bit));
    env.wait_adc(40);
    $display("lms: %s cleared with hold set, window count about %0d, summed |sums| %0d before; coefficient %0d LOOP_STATE 0x%08h LOOP_GEAR 0x%08h",
             lms_tb_type_name(t), count_before, sum_before, c, state_value, gear_value);
    if (env.lms_model.beats_cleared == cleared_before)
      env.fail("lms: the clear met an empty window in the model; stimulus error");
    if (env.lms_model.window_count[t] != 0)
      env.fail("lms: the model kept a window count under the clear; stimulus error");

    // Every coefficient state of the type reads its reset value
    reset_state = {19'd0, 5'(env.lms_model.acq_exponent(t)), 8'd0};
    for (int i = 0; i < SUBADCS; i++) begin
      if (!elb_lms_model::decision_driven(t * SUBADCS + i)) continue;
      lms_tb_read_loop(env, t * SUBADCS + i, state_value, gear_value, "enable 0 and hold 1");
      if (state_value != reset_state || gear_value != 0)
        env.fail($sformatf("lms: %s %0d with enable 0 and hold 1: LOOP_STATE 0x%08h LOOP_GEAR 0x%08h, expected 0x%08h and 0",
                           lms_tb_type_name(t), i, state_value, gear_value, reset_state));
    end
    env.wait_adc(300);

    // Enable again: the type's first step lands no earlier than a full window after the
    // first beat that samples the new LOOP_CTRL, which is at the datapath output in the cycle
    // after the landing edge and enters on the fifth edge after it
    bridge_before = env.lms_model.bridge_writes.size();
    lms_tb_write(env, REG_LOOP_CTRL, lms_tb_ctrl(all));
    if (env.lms_model.bridge_writes.size() == bridge_before) begin
      env.fail("lms: the LOOP_CTRL write never reached the store probe");
      continue;
    end
    enable_edge = env.lms_model.bridge_writes[$].edge_number;
    earliest = enable_edge + TB_LMS_ENTRY + 1 + VOTE_WINDOW - 1 + 2;
    lms_tb_wait_windows(env, t, 1);
    env.wait_adc(40);
    first_step = 0;
    foreach (est_writes[i]) begin
      if (est_writes[i].edge_number <= enable_edge) continue;
      for (int i2 = 0; i2 < SUBADCS; i2++)
        if (est_writes[i].index == tb_coef_word(t * SUBADCS + i2) ||
            est_writes[i].index == tb_snap_word(t * SUBADCS + i2))
          first_step = est_writes[i].edge_number;
      if (first_step != 0) break;
    end
    $display("lms: %s enabled again on edge %0d, first step on edge %0d, earliest allowed %0d",
             lms_tb_type_name(t), enable_edge, first_step, earliest);
    if (first_step == 0)
      env.fail($sformatf("lms: no %s step after the type was enabled again", lms_tb_type_name(t)));
    else if (first_step < earliest)
      env.fail($sformatf("lms: %s stepped on edge %0d, %0d edges after it was enabled again on edge %0d; a cleared window needs %0d",
                         lms_tb_type_name(t), first_step, first_step - enable_edge, enable_edge,
                         earliest - enable_edge));
  end
  watching = 1'b0;
  lms_tb_check_registers(env, "after the clears");
  lms_tb_finish(env);
endtask

// A locked coefficient whose next step ends its change block over the bound, so the step would be
// a drop, loses its slot to a bridge write of the same coefficient. The step is dropped whole:
// the written value stays, the state is that of the write (reset), and no drop alarm or drop
// count follows. Even rounds aim at the step that would drop gear 1, odd rounds let that drop
// happen, check its alarm, and aim at the next one, which would drop at gear 0. Each round moves
// the mismatch far from where the coefficient locked. +LOOP_TYPE=1 takes g_1 instead of o_0,
// with centring held off by a wide dead band so that no later slot moves the written value. Gain
// steps wander too much at gear 0 to predict a drop there, so g_1 is tried at gear 1 only.
task automatic lms_drop_bridge_write(elb_env env);
  int c;
  int k;
  int t;
  int dir;
  lms_tb_delays_t delays;
  int unsigned want_gear;
  int unsigned hits[2];
  int unsigned tries;
  int unsigned slot_drops_before;
  int unsigned seen_drops;
  bit would_drop;
  bit aimed;
  elb_lms_state_t prior;
  elb_lms_event_t drop;
  longint value;
  longint unsigned close;
  longint unsigned target;
  longint unsigned landed;
  longint unsigned clear_edge;
  longint unsigned read_edge;
  longint unsigned limit;
  bit [31:0] read_value;
  bit [31:0] state_value;
  bit [31:0] gear_value;
  bit [31:0] alarm;
  elb_apb_access_t item;

  t = LOOP_OFFSET;
  if ($value$plusargs("LOOP_TYPE=%d", t) && t != LOOP_OFFSET && t != LOOP_GAIN)
    env.fail($sformatf("lms: LOOP_TYPE=%0d, this test takes offsets (0) or gains (1)", t));
  c = t == LOOP_GAIN ? COEF_GAIN0 + 1 : COEF_OFFSET0;
  k = c % SUBADCS;
  lms_tb_small_mismatch(env);
  if (t == LOOP_GAIN) env.conv.gain_error[k] = 0.002;
  else env.conv.offset_error[k] = 6.0;
  lms_tb_setup(env);
  lms_tb_short_ladder(env, 17, 1, 16, 8);
  if (t == LOOP_GAIN) lms_tb_write(env, TB_REG_CENTRE_CFG, 32'hFFFF_FFFF);

  lms_tb_learn_delays(env, delays);

  lms_tb_write(env, REG_LOOP_CTRL, lms_tb_ctrl(3'b001 << t));
  hits[0] = 0;
  hits[1] = 0;
  tries = 0;
  for (int round = 0; round < 10 && (hits[1] == 0 || (t == LOOP_OFFSET && hits[0] == 0)); round++) begin
    want_gear = (round % 2 == 0 || t == LOOP_GAIN) ? 1 : 0;
    if (hits[want_gear] != 0) continue;
    lms_tb_wait_gear(env, c, 1, 400 * VOTE_WINDOW, "ladder before the mismatch moves");
    lms_tb_wait_quiet(env);

    // The mismatch moves between 6 and 60 LSB of offset or 0.2% and 3% of gain, so the steps go
    // one way for dozens of windows
    if (t == LOOP_GAIN) env.conv.gain_error[k] = env.conv.gain_error[k] > 0.01 ? 0.002 : 0.03;
    else env.conv.offset_error[k] = env.conv.offset_error[k] > 30.0 ? 6.0 : 60.0;
    seen_drops = env.lms_model.drop_events.size();

    // Before each close, the model's state says whether the next step ends the change block
    // over the bound. The direction is that of the window sum so far, which an error that large
    // does not turn in the last few dozen beats.
    aimed = 1'b0;
    limit = env.conv.next_beat() + 200 * VOTE_WINDOW;
    while (!aimed && env.conv.next_beat() < limit && env.lms_model.state[c].locked) begin
      do begin
        @(posedge env.adc_vif.clk);
        #1;
        close = env.lms_model.close_estimate(t);
      end while ((close == 0 || close < env.lms_model.last_edge + 30) &&
                 env.conv.next_beat() < limit);

      // A drop that was let through raises the drop alarm
      while (env.lms_model.drop_events.size() > seen_drops) begin
        drop = env.lms_model.drop_events[seen_drops];
        seen_drops++;
        if (drop.c != c) continue;
        env.wait_adc(200);
        lms_tb_read(env, REG_ALARM, alarm);
        if (!alarm[TB_ALARM_DROP])
          env.fail($sformatf("lms: ALARM 0x%08h: no drop alarm after coefficient %0d dropped at gear %0d on edge %0d",
                             alarm, c, drop.gear_before, drop.edge_number));
        $display("lms: coefficient %0d dropped at gear %0d on edge %0d, ALARM 0x%08h", c,
                 drop.gear_before, drop.edge_number, alarm);
      end
      if (!env.lms_model.state[c].locked || env.lms_model.seq_running) continue;
      close = env.lms_model.close_estimate(t);
      if (close == 0 || close < env.lms_model.last_edge + 20) continue;

      prior = env.lms_model.state[c];
      dir = elb_lms_model::sgn(env.lms_model.window_sum[t][k]);
      would_drop = dir != 0 && prior.gear == want_gear &&
          prior.change_steps + 1 >= env.lms_model.change_steps() &&
          elb_lms_model::absolute(prior.change_net + dir) > int'(env.lms_model.change_bound());
      if (!would_drop) begin
        while (env.lms_model.last_edge < close + 4) @(posedge env.adc_vif.clk);
        continue;
      end

      // Clear the drop alarm, then land a write of the coefficient on its slot, away from the step
      lms_tb_write(env, REG_ALARM, 32'h1 << TB_ALARM_DROP);
      clear_edge = env.lms_model.last_edge;
      target = close + 2;
      value = elb_lms_model::limit(env.lms_model.coef_value(c) - dir * 1024,
                                   elb_lms_model::coef_low(c), elb_lms_model::coef_high(c));
      slot_drops_before = env.lms_model.drops_same;
      lms_tb_aimed_write(env, delays, target, lms_tb_coef_addr(c), 32'(value), landed);
      aimed = 1'b1;
      tries++;
      if (landed == 0) begin
        env.fail("lms: an accepted coefficient write never reached the store probe");
        break;
      end
      $display("lms: round %0d: coefficient %0d at gear %0d, change block %0d steps net %0d, direction %0d; write landed on edge %0d, slot on %0d",
               round, c, prior.gear, prior.change_steps, prior.change_net, dir, landed, target);
      if (landed != target || env.lms_model.drops_same == slot_drops_before) begin
        // A write that missed the slot leaves the step, and a drop it made raises the alarm
        if (landed > target && env.lms_model.drop_between(target, target)) begin
          env.wait_adc(200);
          lms_tb_read(env, REG_ALARM, alarm);
          if (!alarm[TB_ALARM_DROP])
            env.fail($sformatf("lms: ALARM 0x%08h: no drop alarm after coefficient %0d dropped on edge %0d",
                               alarm, c, target));
          else $display("lms: the write missed and the step dropped, with the drop alarm");
        end
        break;
      end

      // The latched direction decides whether the step would really have dropped
      env.wait_adc(4);
      dir = env.lms_model.decision_direction(c);
      if (!(prior.change_steps + 1 >= env.lms_model.change_steps() &&
            elb_lms_model::absolute(prior.change_net + dir) > int'(env.lms_model.change_bound()))) begin
        $display("lms: the latched direction %0d makes no drop; try again", dir);
        break;
      end
      hits[want_gear]++;

      // The written value stays, and the state is the reset one of a written coefficient
      env.wait_adc(40);
      lms_tb_read(env, lms_tb_coef_addr(c), read_value);
      if (read_value != 32'(value))
        env.fail($sformatf("lms: coefficient %0d reads 0x%08h after its step was dropped, written 0x%08h",
                           c, read_value, 32'(value)));
      lms_tb_read_loop(env, c, state_value, gear_value, "after the dropped step");
      if (state_value != {19'd0, 5'(env.lms_model.acq_exponent(t)), 8'd0} ||
          gear_value != 0)
        env.fail($sformatf("lms: after the dropped step: LOOP_STATE 0x%08h LOOP_GEAR 0x%08h",
                           state_value, gear_value));

      // No drop alarm, unless the model has a drop of another offset since the clear
      env.wait_adc(200);
      lms_tb_read(env, REG_ALARM, alarm);
      item = env.apb.last();
      read_edge = env.conv.last_edge_before(item.ready_time);
      if (env.lms_model.drop_between(clear_edge, read_edge))
        $display("lms: another coefficient dropped since the clear; the alarm is not checked this round");
      else if (alarm[TB_ALARM_DROP])
        env.fail($sformatf("lms: ALARM 0x%08h: drop alarm after a step at gear %0d that lost its slot to a bridge write",
                           alarm, prior.gear));
    end
  end
  $display("lms: %0d writes aimed, a would-be drop step dropped %0d times at gear 1 and %0d at gear 0",
           tries, hits[1], hits[0]);
  if (hits[1] == 0 || (t == LOOP_OFFSET && hits[0] == 0))
    env.fail("lms: no bridge write met a step that would have dropped at gear 1 and, for offsets, at gear 0; stimulus error");
  lms_tb_check_registers(env, "after the dropped steps");
  lms_tb_finish(env);
endtask

// A bridge write that lands on the snapshot cycle of o_0's decision slot. The slot's step ended a
// lock block in LOCKED, so a snapshot is due on the edge after the step. A write of the snapshot
// word itself wins and the snapshot is dropped, so the written value stays. A write of the
// coefficient makes the snapshot wait one edge, and it then copies the written value, while the
// write returns the state to reset. Even rounds aim the first kind, odd rounds the second.
task automatic lms_snapshot_write(elb_env env);
  int c;
  int dir;
  lms_tb_delays_t delays;
  int unsigned kind;
  int unsigned hits[2];
  int unsigned tries;
  bit due;
  bit aimed;
  elb_lms_state_t prior;
  longint value;
  longint unsigned close;
  longint unsigned target;
  longint unsigned landed;
  longint unsigned limit;
  bit [APB_ADDR_W-1:0] addr;
  bit [31:0] read_value;
  bit [31:0] state_value;
  bit [31:0] gear_value;
  elb_lms_write_t est_writes[$];
  bit watching;
  bit snapshot_seen;

  c = COEF_OFFSET0;
  lms_tb_small_mismatch(env);
  lms_tb_setup(env);
  lms_tb_short_ladder(env, 2, 2);
  lms_tb_write(env, REG_LOOP_CTRL, lms_tb_ctrl(3'b001));

  watching = 1'b1;
  fork
    while (watching) begin
      @(env.probe_vif.mon_cb);
      if (env.probe_vif.mon_cb.store_write_valid === 1'b1 &&
          env.probe_vif.mon_cb.store_write_source == REQ_LMS)
        est_writes.push_back(elb_lms_write_t'{env.probe_vif.mon_cb.edge_count,
                                              int'(env.probe_vif.mon_cb.store_write_index),
                                              env.probe_vif.mon_cb.store_write_data});
    end
  join_none

  lms_tb_learn_delays(env, delays);
  hits[0] = 0;
  hits[1] = 0;
  tries = 0;
  limit = env.conv.next_beat() + 400 * VOTE_WINDOW;
  while ((hits[0] < 2 || hits[1] < 2) && env.conv.next_beat() < limit) begin
    kind = hits[0] <= hits[1] ? 0 : 1;

    // Before each close: o_0 locked, and the next step ends its lock block
    do begin
      @(posedge env.adc_vif.clk);
      #1;
      close = env.lms_model.close_estimate(LOOP_OFFSET);
    end while ((close == 0 || close < env.lms_model.last_edge + 30) &&
               env.conv.next_beat() < limit);
    prior = env.lms_model.state[c];
    dir = elb_lms_model::sgn(env.lms_model.window_sum[LOOP_OFFSET][0]);
    due = prior.locked && dir != 0 && prior.lock_steps + 1 >= env.lms_model.lock_steps();
    if (!due) begin
      while (env.lms_model.last_edge < close + 4) @(posedge env.adc_vif.clk);
      continue;
    end

    // The step lands on close + 2 and the snapshot is due on close + 3
    target = close + 3;
    if (kind == 0) begin
      addr = lms_tb_coef_addr(c) + APB_ADDR_W'(4 * TB_WORD_SNAP0);
      value = elb_lms_model::limit(env.lms_model.snap_value(c) + 4000, OFFSET_MIN, OFFSET_MAX);
    end else begin
      addr = lms_tb_coef_addr(c);
      value = elb_lms_model::limit(env.lms_model.coef_value(c) - dir * 1024, OFFSET_MIN, OFFSET_MAX);
    end
    lms_tb_aimed_write(env, delays, target, addr, 32'(value), landed);
    tries++;
    if (landed == 0) begin
      env.fail("lms: an accepted write never reached the store probe");
      break;
    end
    env.wait_adc(10);

    // The step of the slot must have landed on close + 2, and the snapshot was due
    if (landed != target || env.lms_model.seq_close != close) continue;
    if (env.lms_model.state_history[c].size() == 0) continue;
    snapshot_seen = 1'b0;
    foreach (est_writes[i])
      if (est_writes[i].edge_number > close && est_writes[i].index == tb_snap_word(c)) begin
        snapshot_seen = 1'b1;
        if (kind == 0)
          env.fail($sformatf("lms: snapshot of o_0 written on edge %0d although a bridge write of the snapshot word took edge %0d",
                             est_writes[i].edge_number, landed));
        else if (est_writes[i].edge_number != target + 1 || est_writes[i].value != 32'(value))
          env.fail($sformatf("lms: snapshot of o_0 <= 0x%08h on edge %0d, expected the written 0x%08h on edge %0d",
                             est_writes[i].value, est_writes[i].edge_number, 32'(value), target + 1));
      end
    if (kind == 1 && !snapshot_seen)
      env.fail($sformatf("lms: no snapshot of o_0 after a bridge write of o_0 on its snapshot edge %0d",
                         target));
    $display("lms: %s written on the snapshot edge %0d of o_0", kind == 0 ? "SNAP_OFFSET0" : "OFFSET0",
             target);
    hits[kind]++;

    lms_tb_read(env, lms_tb_coef_addr(c) + APB_ADDR_W'(4 * TB_WORD_SNAP0), read_value);
    if (read_value != 32'(value))
      env.fail($sformatf("lms: SNAP_OFFSET0 reads 0x%08h, expected 0x%08h", read_value, 32'(value)));
    if (kind == 1) begin
      lms_tb_read_loop(env, c, state_value, gear_value, "after a write on the snapshot edge");
      if (state_value != {19'd0, 5'(env.lms_model.acq_exponent(LOOP_OFFSET)), 8'd0} ||
          gear_value != 0)
        env.fail($sformatf("lms: o_0 written on its snapshot edge: LOOP_STATE 0x%08h LOOP_GEAR 0x%08h",
                           state_value, gear_value));
    end
  end
  watching = 1'b0;
  $display("lms: %0d writes aimed, snapshot word written on the snapshot edge %0d times, coefficient %0d times",
           tries, hits[0], hits[1]);
  if (hits[0] == 0 || hits[1] == 0)
    env.fail("lms: the writes did not meet the snapshot edge with both words; stimulus error");
  lms_tb_check_registers(env, "after the snapshot writes");
  lms_tb_finish(env);
endtask

// Coefficient writes and the loop state. A write while the coefficient's type is held, or
// disabled, lands and returns the state to reset, and the loop steps from the written value once
// released. A write of the value already held restarts the state too. A write with every byte
// strobe off changes nothing and restarts nothing, which the model's history of LOOP_STATE shows
// since the model restarts a state only on a store write. Gains, and skews as well in GOS.
task automatic lms_write_rules(elb_env env);
  int c;
  int t;
  bit [2:0] all;
  bit [2:0] type_bit;
  bit [31:0] state_value;
  bit [31:0] gear_value;
  int unsigned bridge_before;
  bit [31:0] value;
  bit [31:0] reset_state;
  bit slverr;
  longint written;
  elb_apb_access_t item;

  lms_tb_small_mismatch(env);
  lms_tb_setup(env);
  all = lms_tb_all_types(env);
  lms_tb_short_ladder(env, 2, 3);
  lms_tb_write(env, REG_LOOP_CTRL, lms_tb_ctrl(all));

  for (t = LOOP_GAIN; t < env.lms_model.loop_types(); t++) begin
    type_bit = 3'b001 << t;
    c = t * SUBADCS + $urandom_range(1, SUBADCS - 1);
    reset_state = {19'd0, 5'(env.lms_model.acq_exponent(t)), 8'd0};

    // Held, then disabled: the write lands and the state is reset
    for (int round = 0; round < 2; round++) begin
      lms_tb_wait_gear(env, c, 1, 100 * VOTE_WINDOW, $sformatf("%s ladder", lms_tb_type_name(t)));
      if (round == 0) lms_tb_write(env, REG_LOOP_CTRL, lms_tb_ctrl(all, type_bit));
      else lms_tb_write(env, REG_LOOP_CTRL, lms_tb_ctrl(all & ~type_bit));
      env.wait_adc(20);
      written = elb_lms_model::limit(env.lms_model.coef_value(c) + ($urandom_range(1) ? 600 : -600),
                                     elb_lms_model::coef_low(c), elb_lms_model::coef_high(c));
      lms_tb_write(env, lms_tb_coef_addr(c), 32'(written));
      lms_tb_read(env, lms_tb_coef_addr(c), value);
      if (value != 32'(written))
        env.fail($sformatf("lms: coefficient %0d reads 0x%08h after a write of 0x%08h with its type %s",
                           c, value, 32'(written), round == 0 ? "held" : "disabled"));
      lms_tb_read_loop(env, c, state_value, gear_value, "write with the type held or disabled");
      if (state_value != reset_state || gear_value != 0)
        env.fail($sformatf("lms: coefficient %0d written with its type %s: LOOP_STATE 0x%08h LOOP_GEAR 0x%08h",
                           c, round == 0 ? "held" : "disabled", state_value, gear_value));
      lms_tb_write(env, REG_LOOP_CTRL, lms_tb_ctrl(all));
      lms_tb_wait_windows(env, t, 2);
    end

    // The value already held
    lms_tb_wait_gear(env, c, 1, 100 * VOTE_WINDOW, $sformatf("%s ladder", lms_tb_type_name(t)));
    lms_tb_wait_quiet(env);
    lms_tb_write(env, lms_tb_coef_addr(c), env.lms_model.store[tb_coef_word(c)]);
    lms_tb_read_loop(env, c, state_value, gear_value, "write of the value held");
    if (state_value != reset_state || gear_value != 0)
      env.fail($sformatf("lms: coefficient %0d written with the value it held: LOOP_STATE 0x%08h LOOP_GEAR 0x%08h",
                         c, state_value, gear_value));

    // No byte strobe: no store write, and the state goes on as the model has it
    lms_tb_wait_gear(env, c, 1, 100 * VOTE_WINDOW, $sformatf("%s ladder", lms_tb_type_name(t)));
    lms_tb_wait_quiet(env);
    bridge_before = env.lms_model.bridge_writes.size();
    item = '{default: 0};
    item.write = 1'b1;
    item.addr = lms_tb_coef_addr(c);
    item.wdata = 32'(elb_lms_model::coef_low(c));
    item.strb = 4'h0;
    env.apb.access(item);
    if (item.slverr || item.timed_out)
      env.fail($sformatf("lms: write with no strobes to coefficient %0d did not complete normally", c));
    if (env.lms_model.bridge_writes.size() != bridge_before)
      env.fail($sformatf("lms: a write with no strobes to coefficient %0d reached the store", c));
    lms_tb_read(env, lms_tb_coef_addr(c), value);
    if (value != env.lms_model.store[tb_coef_word(c)])
      env.fail($sformatf("lms: coefficient %0d reads 0x%08h after a write with no strobes, model 0x%08h",
                         c, value, env.lms_model.store[tb_coef_word(c)]));
    lms_tb_read_loop(env, c, state_value, gear_value, "after a write with no strobes");
    if (!state_value[0])
      env.fail($sformatf("lms: coefficient %0d left LOCKED after a write with no strobes: LOOP_STATE 0x%08h",
                         c, state_value));
  end
  lms_tb_wait_windows(env, LOOP_GAIN, 2);
  lms_tb_check_registers(env, "after the writes");
  lms_tb_finish(env);
endtask

// sys_rst_n alone while every loop runs, once short and once long across a step sequence. The
// estimator is on the converter side, so it keeps stepping through the reset: every step, the
// coefficients, the loop states and frame lock come out as the model has them, and the accesses in
// the first cycle after the release behave as for any system reset.
task automatic lms_sys_reset(elb_env env);
  bit [2:0] all;
  bit [31:0] status;
  int unsigned steps_before;
  env.conv.randomize_mismatch(0.02, 30.0, 0.006, 0.5);
  lms_tb_setup(env);
  env.sb.drops_forbidden = 1'b0;
  all = lms_tb_all_types(env);
  lms_tb_short_ladder(env, 2, 3);
  lms_tb_write(env, REG_LOOP_CTRL, lms_tb_ctrl(all));
  lms_tb_wait_windows(env, LOOP_OFFSET, 3);

  for (int unsigned round = 0; round < 2; round++) begin
    // Round 0 at a random point of a window, round 1 inside a step sequence
    if (round == 0) env.wait_adc($urandom_range(50, 250));
    else
      while (!env.lms_model.seq_running || env.lms_model.last_edge < env.lms_model.seq_close + 2)
        @(posedge env.adc_vif.clk);
    #($urandom_range(10000) * 1ps);
    steps_before = env.lms_model.steps;
    env.set_sys_reset(1'b1);
    if (round == 1) env.wait_sys(300);
    else #(10.417ns);
    @(posedge env.sys_vif.clk);
    #1;
    env.set_sys_reset(1'b0);
    stream_tb_sys_access_after_reset(env, "after sys_rst_n");
    stream_tb_conv_access_after_reset(env, "after sys_rst_n");
    env.wait_adc(600);
    status = env.sys_vif.status;
    if (status[STATUS_FRAME_LOCK] !== 1'b1) env.fail("lms: frame lock lost across a system reset");
    $display("lms: round %0d: %0d steps checked since the reset", round,
             env.lms_model.steps - steps_before);
    lms_tb_check_registers(env, $sformatf("after system reset %0d", round));
  end
  if (env.lms_model.steps == 0) env.fail("lms: no step in the whole run; stimulus error");
  lms_tb_finish(env, 1'b0);
endtask

// CENTRE_CFG written so that it lands after the close, among the gain decision slots. The
// centring direction was registered with the close, so the window still centres with the old
// dead band, and the new, wide band stops centring from the next window on.
task automatic lms_centre_band_write(elb_env env);
  lms_tb_delays_t delays;
  longint unsigned close;
  longint unsigned target;
  longint unsigned landed;
  int unsigned hits;
  int unsigned centring_before;
  int unsigned windows_before;
  int dir;
  longint g0_before;

  lms_tb_small_mismatch(env);
  lms_tb_setup(env);
  // No lock, so no snapshot cycle moves the slots
  lms_tb_write(env, REG_LOCK_CFG, 32'hFF00_00FF);
  lms_tb_write(env, TB_REG_CENTRE_CFG, 32'h0000_0000);
  lms_tb_write(env, REG_GAIN0 + 4, 32'(TB_LMS_GAIN_ONE + 6000));
  lms_tb_learn_delays(env, delays);
  lms_tb_write(env, REG_LOOP_CTRL, lms_tb_ctrl(3'b010));
  lms_tb_wait_windows(env, LOOP_GAIN, 1);

  hits = 0;
  for (int attempt = 0; attempt < 12 && hits < 3; attempt++) begin
    do begin
      @(posedge env.adc_vif.clk);
      #1;
      close = env.lms_model.close_estimate(LOOP_GAIN);
    end while (close == 0 || close < env.lms_model.last_edge + 30);
    dir = elb_lms_model::sgn(env.lms_model.set_deviation(LOOP_GAIN));
    if (dir == 0) begin
      lms_tb_wait_windows(env, LOOP_GAIN, 1);
      continue;
    end

    // Land the wide band on one of the three gain decision slots
    target = close + 2 + longint'($urandom_range(2));
    g0_before = env.lms_model.coef_value(COEF_GAIN0);
    centring_before = env.lms_model.centring_steps;
    windows_before = env.lms_model.windows[LOOP_GAIN];
    lms_tb_aimed_write(env, delays, target, TB_REG_CENTRE_CFG, 32'hFFFF_FFFF, landed);
    env.wait_adc(20);
    if (landed <= close + 1 || landed > close + 4 || env.lms_model.seq_close != close) begin
      lms_tb_write(env, TB_REG_CENTRE_CFG, 32'h0000_0000);
      lms_tb_wait_windows(env, LOOP_GAIN, 1);
      continue;
    end
    if (env.lms_model.coef_value(COEF_GAIN0) == g0_before ||
        env.lms_model.centring_steps == centring_before)
      env.fail($sformatf("lms: no centring in the window that closed on edge %0d, with the dead band written on edge %0d",
                         close, landed));
    $display("lms: dead band written on edge %0d after the close on edge %0d, g_0 %0d to %0d", landed,
             close, g0_before, env.lms_model.coef_value(COEF_GAIN0));

    // The next window does not centre
    g0_before = env.lms_model.coef_value(COEF_GAIN0);
    centring_before = env.lms_model.centring_steps;
    lms_tb_wait_windows(env, LOOP_GAIN, 1);
    env.wait_adc(20);
    if (env.lms_model.centring_steps != centring_before ||
        env.lms_model.coef_value(COEF_GAIN0) != g0_before)
      env.fail("lms: the window after the wide dead band still centred");
    hits++;
    lms_tb_write(env, TB_REG_CENTRE_CFG, 32'h0000_0000);
    lms_tb_wait_windows(env, LOOP_GAIN, 1);
  end
  if (hits == 0) env.fail("lms: no dead band write landed among the gain slots; stimulus error");
  lms_tb_check_registers(env, "after the dead band writes");
  lms_tb_finish(env);
endtask

// An APB write of o_k that lands after the close of an offset window and before o_k's own
// decision slot. The slot still steps o_k, from the written value, in the direction latched at
// the close, and o_k's state is that of one step taken from reset. The loop model checks every
// estimator write and state read; the probe's own record is checked here as well.
task automatic lms_write_later_slot(elb_env env);
  lms_tb_delays_t delays;
  elb_lms_write_t est_writes[$];
  bit watching;
  int k;
  int c;
  int dir;
  int unsigned hits;
  int unsigned restarted;
  int unsigned tries;
  int unsigned exponent;
  longint value;
  longint delta;
  longint unsigned close;
  longint unsigned target;
  longint unsigned landed;
  longint unsigned stepped_on;
  bit [31:0] stepped_to;
  bit [31:0] state_value;
  bit [31:0] gear_value;
  bit found;
  bit was_reset;

  env.conv.clear_mismatch();
  env.conv.noise_rms = 0.5;
  for (int i = 0; i < SUBADCS; i++) env.conv.offset_error[i] = ((i % 2) ? -1.0 : 1.0) * 40.0;
  lms_tb_setup(env);
  lms_tb_write(env, REG_LOOP_CTRL, lms_tb_ctrl(3'b001));
  lms_tb_learn_delays(env, delays);
  lms_tb_wait_windows(env, LOOP_OFFSET, 4);

  // Estimator writes at the store probe, independent of the model
  watching = 1'b1;
  fork
    while (watching) begin
      @(env.probe_vif.mon_cb);
      if (env.probe_vif.mon_cb.store_write_valid === 1'b1 &&
          env.probe_vif.mon_cb.store_write_source == REQ_LMS)
        est_writes.push_back(elb_lms_write_t'{env.probe_vif.mon_cb.edge_count,
                                              int'(env.probe_vif.mon_cb.store_write_index),
                                              env.probe_vif.mon_cb.store_write_data});
    end
  join_none

  hits = 0;
  restarted = 0;
  tries = 0;
  while (tries < 60 && hits < 8) begin
    tries++;
    k = $urandom_range(3, 1);
    c = COEF_OFFSET0 + k;

    // Land between the close and the slot of o_k, which follows the slots of o_0..o_(k-1)
    do begin
      @(posedge env.adc_vif.clk);
      #1;
      close = env.lms_model.close_estimate(LOOP_OFFSET);
    end while (close == 0 || close < env.lms_model.last_edge + 24);
    target = close + 1 + longint'($urandom_range(k));
    was_reset = env.lms_model.state[c].alt_run == 0 && env.lms_model.state[c].lock_steps == 0 &&
        !env.lms_model.state[c].locked;
    value = env.lms_model.coef_value(c) + (($urandom_range(1) ? 1 : -1) * 300);
    value = elb_lms_model::limit(value, OFFSET_MIN, OFFSET_MAX);
    lms_tb_aimed_write(env, delays, target, lms_tb_coef_addr(c), 32'(value), landed);
    if (landed == 0) begin
      env.fail("lms: an accepted coefficient write never reached the store probe");
      continue;
    end
    env.wait_adc(16);

    // The write must fall inside the sequence of the close it was aimed at
    if (!env.lms_model.seq_running && env.lms_model.seq_close < landed &&
        env.lms_model.seq_close + 1 + longint'(k) >= landed) begin
      dir = env.lms_model.decision_direction(c);
      found = 1'b0;
      foreach (est_writes[i]) begin
        if (!found && est_writes[i].index == tb_coef_word(c) && est_writes[i].edge_number > landed &&
            est_writes[i].edge_number <= landed + 12) begin
          found = 1'b1;
          stepped_on = est_writes[i].edge_number;
          stepped_to = est_writes[i].value;
        end
      end
      if (dir == 0) begin
        if (found)
          env.fail($sformatf("lms: o_%0d written on edge %0d, its window sum was zero, and still stepped on edge %0d",
                             k, landed, stepped_on));
        continue;
      end
      if (!found) begin
        env.fail($sformatf("lms: o_%0d written on edge %0d, after the close on %0d, and its slot never stepped it",
                           k, landed, env.lms_model.seq_close));
        continue;
      end

      // From the written value, in the latched direction, by a step of an exponent in use
      delta = longint'($signed(stepped_to)) - value;
      exponent = 0;
      for (int n = 0; n <= STEP_UNIT_SHIFT; n++)
        if (delta == dir * (longint'(1) << (STEP_UNIT_SHIFT - n))) exponent = n;
      if (exponent == 0 || exponent < env.lms_model.acq_exponent(LOOP_OFFSET) ||
          exponent > env.lms_model.track_exponent(LOOP_OFFSET))
        env.fail($sformatf("lms: o_%0d written to %0d on edge %0d, stepped to %0d on edge %0d, expected one step %s from the written value",
                           k, value, landed, $signed(stepped_to), stepped_on,
                           dir > 0 ? "up" : "down"));
      if (stepped_on >= landed + 2 && exponent != env.lms_model.acq_exponent(LOOP_OFFSET))
        env.fail($sformatf("lms: o_%0d stepped with exponent %0d on edge %0d, two edges after the write reset its gear",
                           k, exponent, stepped_on));

      // One step from reset
      lms_tb_read_loop(env, c, state_value, gear_value, "after the later slot");
      if (state_value[0] || state_value[23:16] != 8'd1 ||
          gear_value != 0)
        env.fail($sformatf("lms: o_%0d after the later slot: LOOP_STATE 0x%08h LOOP_GEAR 0x%08h, expected one step from reset",
                           k, state_value, gear_value));
      hits++;
      if (!was_reset) restarted++;
      if (env.cfg.verbose)
        $display("lms: o_%0d written on edge %0d after the close on %0d, stepped on edge %0d to %0d",
                 k, landed, env.lms_model.seq_close, stepped_on, $signed(stepped_to));
    end
    env.wait_adc(20);
  end
  watching = 1'b0;
  $display("lms: writes before their own slot: %0d in %0d tries, %0d of them over a state that was not reset",
           hits, tries, restarted);
  if (hits < 4 || restarted == 0)
    env.fail($sformatf("lms: %0d writes landed before their slot, %0d over a running state; stimulus error",
                       hits, restarted));
  lms_tb_check_registers(env, "after the writes before their slot");
  lms_tb_finish(env);
endtask

// The alpha term in use: random ALPHA_CFG values with one to three terms, each written in
// mid-window, while gain and skew run on a gain mismatch of opposite signs on sub-converters 1
// and 3, which the alpha term sees. The model checks every step.
task automatic lms_skew_alpha(elb_env env);
  bit [31:0] alpha;
  int unsigned terms;
  if (!env.cfg.is_gos()) begin
    env.fail("lms: the skew loop exists only in GOS");
    return;
  end
  env.conv.clear_mismatch();
  env.conv.noise_rms = 0.5;
  env.conv.gain_error[1] = 0.01;
  env.conv.gain_error[3] = -0.01;
  env.conv.skew_error[$urandom_range(3)] = elb_conv_model::uniform(-0.005, 0.005);
  lms_tb_setup(env);
  lms_tb_write(env, REG_LOOP_CTRL, lms_tb_ctrl(3'b110));
  for (int unsigned round = 0; round < 6; round++) begin
    alpha = '0;
    terms = 0;
    for (int t = 0; t < 3; t++) begin
      if (t != 0 && $urandom_range(1)) continue;
      alpha[8*t+7] = 1'b1;
      alpha[8*t+6] = 1'($urandom_range(1));
      alpha[8*t+:4] = 4'($urandom_range(12, 1));
      terms++;
    end
    // Noise in the fields of terms not in use, which must change nothing
    for (int t = 0; t < 3; t++)
      if (!alpha[8*t+7]) begin
        alpha[8*t+6] = 1'($urandom_range(1));
        alpha[8*t+:4] = 4'($urandom);
      end
    env.wait_adc(40 + $urandom_range(150));
    lms_tb_write(env, TB_REG_ALPHA_CFG, alpha);
    $display("lms: ALPHA_CFG 0x%08h, %0d terms", alpha, terms);
    lms_tb_wait_windows(env, LOOP_SKEW, 3);
  end
  lms_tb_check_registers(env, "after the alpha terms");
  lms_tb_finish(env);
endtask

// A coefficient that locked at its clamp and has dropped a gear runs away. o_k starts one
// acquisition step inside the clamp with a mismatch far past it, so every step is clamped. A lock
// block of two steps with a bound of two locks it on its second step, a dwell of one step climbs
// the gears, and the change block of 16 one-way steps ends in a drop, so DROPS is above zero when
// the clamp run reaches RUNAWAY_CFG. The runaway restores the snapshot, raises the alarm and
// returns the state to reset, drop count included.
task automatic lms_runaway_after_drops(elb_env env);
  int k;
  int c;
  int sign;
  int unsigned drops_seen;
  int unsigned drop_count_before;
  bit locked_before;
  longint limit;
  longint snapshot;
  longint expected;
  elb_lms_event_t runaway;
  bit [31:0] acquisition;
  bit [31:0] track;
  bit [31:0] alarm;
  bit [31:0] value;
  bit [31:0] state_value;
  bit [31:0] gear_value;

  k = $urandom_range(3);
  c = COEF_OFFSET0 + k;
  sign = $urandom_range(1) ? 1 : -1;
  env.conv.clear_mismatch();
  env.conv.noise_rms = 0.5;
  env.conv.offset_error[k] = sign * 100.0;
  $display("lms: offset %0d pushed towards %0d LSB from one step inside the clamp", k, sign * 100);
  lms_tb_setup(env, 12);

  // An offset on one sub-converter alone looks like tones at fs/4 and fs/2 to the monitor
  lms_tb_write(env, REG_MON_LEVEL, 32'h00FF_0000);
  acquisition = env.lms_model.store[TB_WORD_LOOP_ACQ];
  acquisition[4:0] = 5'd12;
  track = env.lms_model.store[TB_WORD_LOOP_TRACK];
  track[4:0] = 5'd20;
  lms_tb_write(env, REG_LOOP_ACQ, acquisition);
  lms_tb_write(env, REG_LOOP_TRACK, track);
  lms_tb_write(env, TB_REG_DWELL_CFG, 32'h0010_0401);
  lms_tb_write(env, REG_LOCK_CFG, 32'h0200_0202);
  lms_tb_write(env, TB_REG_CHANGE_CFG, {4'h0, 12'd1, 4'h0, 12'd16});
  lms_tb_write(env, REG_RUNAWAY_CFG, 32'd30);
  lms_tb_write(env, lms_tb_coef_addr(c), 32'(sign * (OFFSET_MAX - 256)));
  snapshot = sign * 20480;
  lms_tb_write(env, lms_tb_coef_addr(c) + APB_ADDR_W'(4 * TB_WORD_SNAP0), 32'(snapshot));
  lms_tb_write(env, REG_ALARM, (32'h1 << ALARM_RUNAWAY) | (32'h1 << TB_ALARM_DROP));
  drops_seen = env.lms_model.drop_events.size();
  lms_tb_write(env, REG_LOOP_CTRL, lms_tb_ctrl(3'b001));

  // A drop of o_k, seen in LOOP_GEAR and ALARM well before the clamp run ends
  limit = env.conv.next_beat() + 40 * VOTE_WINDOW;
  while (env.conv.next_beat() < limit) begin
    while (drops_seen < env.lms_model.drop_events.size() &&
           env.lms_model.drop_events[drops_seen].c != c)
      drops_seen++;
    if (drops_seen < env.lms_model.drop_events.size()) break;
    @(posedge env.adc_vif.clk);
  end
  if (drops_seen >= env.lms_model.drop_events.size()) begin
    env.fail("lms: no drop of the clamped coefficient in the model; stimulus error");
  end else begin
    $display("lms: drop of coefficient %0d at gear %0d on edge %0d, clamp run %0d", c,
             env.lms_model.drop_events[drops_seen].gear_before,
             env.lms_model.drop_events[drops_seen].edge_number, env.lms_model.state[c].clamp_run);
    lms_tb_read_loop(env, c, state_value, gear_value, "after the drop");
    if (gear_value[7:4] == 0 || !state_value[0])
      env.fail($sformatf("lms: after a drop of coefficient %0d: LOOP_STATE 0x%08h LOOP_GEAR 0x%08h",
                         c, state_value, gear_value));
    lms_tb_read(env, REG_ALARM, alarm);
    if (!alarm[TB_ALARM_DROP]) env.fail($sformatf("lms: ALARM 0x%08h after a drop", alarm));
    if (alarm[ALARM_RUNAWAY])
      env.fail($sformatf("lms: ALARM 0x%08h shows a runaway before the clamp run ended", alarm));
  end

  // The runaway, with the drop count it ended
  drop_count_before = 0;
  locked_before = 1'b0;
  limit = env.conv.next_beat() + 40 * VOTE_WINDOW;
  while (env.lms_model.runaway_events.size() == 0 && env.conv.next_beat() < limit) begin
    drop_count_before = env.lms_model.state[c].drop_count;
    locked_before = env.lms_model.state[c].locked;
    @(posedge env.adc_vif.clk);
  end
  if (env.lms_model.runaway_events.size() == 0) begin
    env.fail("lms: no runaway in the model; stimulus error");
  end else begin
    runaway = env.lms_model.runaway_events[0];
    $display("lms: runaway of coefficient %0d on edge %0d, LOCKED %0b, gear %0d, drop count %0d",
             runaway.c, runaway.edge_number, locked_before, runaway.gear_before,
             drop_count_before);
    if (runaway.c != c || drop_count_before == 0 || !locked_before)
      env.fail("lms: the runaway was not of the locked coefficient with drops; stimulus error");

    // Restored from the snapshot, with the state at reset
    expected = elb_lms_model::limit(snapshot, elb_lms_model::coef_low(c), elb_lms_model::coef_high(c));
    lms_tb_read(env, lms_tb_coef_addr(c), value);
    if (value != 32'(expected) || value != env.lms_model.store[tb_coef_word(c)])
      env.fail($sformatf("lms: coefficient %0d reads 0x%08h after the runaway, snapshot 0x%08h, model 0x%08h",
                         c, value, 32'(expected), env.lms_model.store[tb_coef_word(c)]));
    lms_tb_read_loop(env, c, state_value, gear_value, "after the runaway");
    if (state_value != {19'd0, 5'(env.lms_model.acq_exponent(LOOP_OFFSET)), 8'd0} || gear_value != 0)
      env.fail($sformatf("lms: after the runaway of coefficient %0d: LOOP_STATE 0x%08h LOOP_GEAR 0x%08h",
                         c, state_value, gear_value));
    env.wait_adc(100);
    lms_tb_read(env, REG_ALARM, alarm);
    if (!alarm[ALARM_RUNAWAY]) env.fail($sformatf("lms: ALARM 0x%08h after a runaway", alarm));
  end
  lms_tb_check_registers(env, "after the runaway");
  lms_tb_finish(env);
endtask

task automatic lms_run_test(string name, elb_env env, output bit known);
  known = 1'b1;
  case (name)
    "lms_dir_offset": lms_direction(env, LOOP_OFFSET);
    "lms_dir_gain": lms_direction(env, LOOP_GAIN);
    "lms_dir_skew": lms_direction(env, LOOP_SKEW);
    "lms_gating": lms_gating(env);
    "lms_runaway": lms_runaway(env);
    "lms_apb_collision": lms_apb_collision(env);
    "lms_write_later_slot": lms_write_later_slot(env);
    "lms_hold_disable": lms_hold_disable(env);
    "lms_adc_reset": lms_adc_reset(env);
    "lms_upset": lms_upset(env);
    "lms_converge": lms_converge(env);
    "lms_gear_offset": lms_gear_ladder(env, LOOP_OFFSET);
    "lms_gear_gain": lms_gear_ladder(env, LOOP_GAIN);
    "lms_drop": lms_drop(env);
    "lms_apb_restart": lms_apb_restart(env);
    "lms_centring": lms_centring(env);
    "lms_dwell_events": lms_dwell_events(env);
    "lms_runaway_locked": lms_runaway_locked(env);
    "lms_clip_lane0": lms_clip_lane(env, 0);
    "lms_clip_lane15": lms_clip_lane(env, LANES - 1);
    "lms_skew0_boundary": lms_skew0_boundary(env);
    "lms_runaway_skew0": lms_runaway_skew0(env);
    "lms_skew_alpha": lms_skew_alpha(env);
    "lms_dir_skew0_band": lms_direction(env, LOOP_SKEW, 1'b1, 0);
    "lms_skew_gate_edge": lms_skew_gate_edge(env);
    "lms_dwell_lowered": lms_dwell_lowered(env);
    "lms_dir_skew_band": lms_direction(env, LOOP_SKEW, 1'b1);
    "lms_skew_zero_sum": lms_skew_zero_sum(env);
    "lms_clear_over_hold": lms_clear_over_hold(env);
    "lms_drop_bridge_write": lms_drop_bridge_write(env);
    "lms_snapshot_write": lms_snapshot_write(env);
    "lms_write_rules": lms_write_rules(env);
    "lms_sys_reset": lms_sys_reset(env);
    "lms_centre_band_write": lms_centre_band_write(env);
    "lms_adc_reset_sequence": lms_adc_reset(env, 1'b1);
    "lms_runaway_after_drops": lms_runaway_after_drops(env);
    default: known = 1'b0;
  endcase
endtask

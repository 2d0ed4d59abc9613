// Long runs that measure the convergence target

localparam int unsigned PERF_RECORD = 16384;
localparam int unsigned PERF_TONES = 16;
localparam longint unsigned PERF_LOCK_LIMIT = 64'd1 << 21;

// Tone tone_bins of the measurement record inside 0.05..0.45 fs. Each tone has its own pair of
// image orbits (bin mod fs/4 and its mirror), so no image lands on a tone or an offset bin.
function automatic void perf_pick_bins(output int unsigned tone_bins[$]);
  int unsigned low;
  int unsigned high;
  int unsigned quarter;
  int unsigned bin;
  int unsigned residue;
  int unsigned orbit;
  int unsigned orbits[$];
  bit clash;
  low = (PERF_RECORD + 19) / 20;
  high = PERF_RECORD * 9 / 20;
  quarter = PERF_RECORD / SUBADCS;
  tone_bins.delete();
  while (tone_bins.size() < PERF_TONES) begin
    bin = $urandom_range(high, low);
    residue = bin % quarter;
    orbit = residue < quarter - residue ? residue : quarter - residue;
    clash = orbit < 8 || (orbit > quarter / 2 - 8 && orbit < quarter / 2 + 8);
    foreach (orbits[i]) if (orbit + 2 > orbits[i] && orbit < orbits[i] + 2) clash = 1'b1;
    if (clash) continue;
    tone_bins.push_back(bin);
    orbits.push_back(orbit);
  end
endfunction

// Every sub-converter at the corner of its range, with both signs present
function automatic void perf_corner(output real values[SUBADCS], input real span);
  bit positive;
  bit negative;
  do begin
    positive = 1'b0;
    negative = 1'b0;
    foreach (values[k]) begin
      values[k] = $urandom_range(1) ? span : -span;
      if (values[k] > 0.0) positive = 1'b1;
      else negative = 1'b1;
    end
  end while (!(positive && negative));
endfunction

// Multitone at -6 dBFS composite peak. While the loops run each tone sits a random fraction of
// a bin off its measurement bin: tones exactly on tone_bins repeat every 4,096 samples of each
// sub-converter, whose four sample sets then differ in amplitude distribution, and the gain and
// skew loops settle on that difference instead of the mismatch.
function automatic void perf_source(elb_env env, int unsigned tone_bins[$]);
  real detune;
  env.conv.set_multitone(PERF_TONES, -6.0);
  foreach (tone_bins[j]) begin
    detune = elb_conv_model::uniform(0.1, 0.4) * ($urandom_range(1) ? 1.0 : -1.0);
    env.conv.tone_freq[j] = (real'(tone_bins[j]) + detune) / real'(PERF_RECORD);
  end
endfunction

function automatic int unsigned perf_types(elb_env env);
  return env.cfg.is_gos() ? 3 : 2;
endfunction

function automatic string perf_type_name(int unsigned t);
  case (t)
    0: return "offset";
    1: return "gain";
    default: return "skew";
  endcase
endfunction

task automatic perf_write(elb_env env, bit [APB_ADDR_W-1:0] addr, bit [31:0] value, string what);
  bit slverr;
  env.write_reg(addr, value, slverr);
  if (slverr) env.fail($sformatf("perf: %s write of 0x%08h refused", what, value));
endtask

task automatic perf_read(elb_env env, bit [APB_ADDR_W-1:0] addr, output bit [31:0] value);
  bit slverr;
  env.read_reg(addr, value, slverr);
  if (slverr) env.fail($sformatf("perf: read of 0x%03h refused", addr));
endtask

// Worst-corner mismatch, the multitone, and the loops enabled at their reset settings unless a
// plusarg overrides one of the words (for trying other defaults)
task automatic perf_bring_up(elb_env env, output int unsigned tone_bins[$],
                             output longint unsigned start_edge);
  int value;
  env.conv.randomize_mismatch(0.03, 48.0, 0.01, 0.5);
  perf_corner(env.conv.gain_error, 0.03);
  perf_corner(env.conv.offset_error, 48.0);
  perf_corner(env.conv.skew_error, 0.01);
  perf_pick_bins(tone_bins);
  perf_source(env, tone_bins);
  foreach (env.conv.gain_error[k])
    $display("perf: sub-converter %0d gain %.3f, offset %.1f LSB, skew %.4f Ts", k,
             env.conv.gain_error[k], env.conv.offset_error[k], env.conv.skew_error[k]);

  // Samples count from the first beat sampled out of converter reset
  env.power_up();
  start_edge = env.conv.beats_driven();
  while (start_edge > 0 && !env.conv.beats[start_edge-1].in_reset) start_edge--;

  if ($value$plusargs("PERF_LOOP_ACQ=%h", value)) perf_write(env, REG_LOOP_ACQ, value, "LOOP_ACQ");
  if ($value$plusargs("PERF_LOOP_TRACK=%h", value))
    perf_write(env, REG_LOOP_TRACK, value, "LOOP_TRACK");
  if ($value$plusargs("PERF_LOCK_CFG=%h", value)) perf_write(env, REG_LOCK_CFG, value, "LOCK_CFG");
  perf_write(env, REG_LOOP_CTRL, env.cfg.is_gos() ? 32'h7 : 32'h3, "LOOP_CTRL");
endtask

// First rise of each loop type's lock bit in the status word, as a converter edge
class elb_perf_locks;
  longint unsigned edge_number[3];

  function new();
    foreach (edge_number[t]) edge_number[t] = 0;
  endfunction

  task watch(virtual elb_sys_if sys_vif, virtual elb_adc_if adc_vif);
    fork
      forever begin
        @(posedge sys_vif.clk);
        for (int t = 0; t < 3; t++)
          if (edge_number[t] == 0 && sys_vif.status[STATUS_LOOP_LOCK_LSB+t] === 1'b1)
            edge_number[t] = adc_vif.edge_count;
      end
    join_none
  endtask
endclass

// Coefficients, loop states and alarms at the end of a run
task automatic perf_show_state(elb_env env);
  bit [31:0] value;
  bit [31:0] state;
  int unsigned coefs;
  coefs = env.cfg.is_gos() ? 12 : 8;
  // Store words run gains, offsets, skews; LOOP_STATE runs offsets, gains, skews
  for (int unsigned word = 0; word < coefs; word++) begin
    int unsigned c;
    c = word < WORD_OFFSET ? word + SUBADCS : (word < WORD_SKEW ? word - SUBADCS : word);
    perf_read(env, REG_CONV_BASE + APB_ADDR_W'(4 * word), value);
    perf_read(env, REG_LOOP_STATE0 + APB_ADDR_W'(4 * c), state);
    $display("perf: word %0d = %0d, locked %0d, exponent %0d, alternation run %0d", word,
             word < WORD_OFFSET ? longint'(value) : longint'($signed(value)), state[0],
             state[12:8], state[23:16]);
  end
  perf_read(env, REG_ALARM, value);
  $display("perf: ALARM 0x%08h (runaway %0d)", value, value[ALARM_RUNAWAY]);
endtask

task automatic perf_converge(elb_env env);
  int unsigned tone_bins[$];
  longint unsigned start_edge;
  elb_perf_locks locks;
  longint unsigned limit_edge;
  longint unsigned samples;
  bit all_locked;
  string line;

  perf_bring_up(env, tone_bins, start_edge);
  locks = new();
  locks.watch(env.sys_vif, env.adc_vif);
  limit_edge = start_edge + PERF_LOCK_LIMIT / LANES;
  do begin
    env.wait_adc(256);
    all_locked = 1'b1;
    for (int t = 0; t < perf_types(env); t++) if (locks.edge_number[t] == 0) all_locked = 1'b0;
  end while (!all_locked && env.adc_vif.edge_count <= limit_edge);

  line = "PERF lock samples:";
  for (int t = 0; t < perf_types(env); t++) begin
    if (locks.edge_number[t] == 0) begin
      line = {line, $sformatf(" %s never", perf_type_name(t))};
      env.fail($sformatf("perf: %s loop not locked after 2^21 samples", perf_type_name(t)));
    end else begin
      samples = (locks.edge_number[t] - start_edge) * LANES;
      line = {line, $sformatf(" %s %0d", perf_type_name(t), samples)};
      if (samples > PERF_LOCK_LIMIT)
        env.fail($sformatf("perf: %s loop locked after %0d samples, above 2^21",
                           perf_type_name(t), samples));
    end
  end
  $display("%s", line);
  perf_show_state(env);
endtask

task automatic perf_run_test(string name, elb_env env, output bit known);
  known = 1'b1;
  case (name)
    "perf_converge": perf_converge(env);
    default: known = 1'b0;
  endcase
endtask

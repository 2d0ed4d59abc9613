// Datapath tests: held and changing coefficients, corners, latency and the float bound

// Random coefficient values across their clamps, with the clamp ends and identity often
function automatic bit [31:0] dp_random_value(int unsigned word);
  int unsigned pick;
  int value;
  pick = $urandom_range(9);
  if (word < WORD_OFFSET) begin
    case (pick)
      0: value = int'(GAIN_MIN);
      1: value = int'(GAIN_MAX);
      2: value = int'(GAIN_ONE);
      default: value = int'($urandom_range(GAIN_MAX, GAIN_MIN));
    endcase
  end else if (word < WORD_SKEW) begin
    case (pick)
      0: value = OFFSET_MIN;
      1: value = OFFSET_MAX;
      2: value = 16 + 32 * ($urandom_range(8) - 4);
      default: value = $urandom_range(OFFSET_MAX - OFFSET_MIN) + OFFSET_MIN;
    endcase
  end else begin
    case (pick)
      0: value = SKEW_MIN;
      1: value = SKEW_MAX;
      2: value = 8 + 16 * ($urandom_range(8) - 4);
      default: value = $urandom_range(SKEW_MAX - SKEW_MIN) + SKEW_MIN;
    endcase
  end
  return value;
endfunction

function automatic int unsigned dp_coef_words(elb_env env);
  return env.cfg.is_gos() ? WORD_SKEW + SUBADCS : WORD_SKEW;
endfunction

function automatic bit [APB_ADDR_W-1:0] dp_word_addr(int unsigned word);
  return REG_CONV_BASE + APB_ADDR_W'(4 * word);
endfunction

// One coefficient word over APB; a legal value must be taken
task automatic dp_write_word(elb_env env, int unsigned word, bit [31:0] value);
  bit slverr;
  env.write_reg(dp_word_addr(word), value, slverr);
  if (slverr) env.fail($sformatf("datapath: write of 0x%08h to word %0d refused", value, word));
endtask

task automatic dp_write_set(elb_env env, tb_coef_t set);
  for (int k = 0; k < SUBADCS; k++) begin
    dp_write_word(env, WORD_GAIN + k, 32'(set.gain[k]));
    dp_write_word(env, WORD_OFFSET + k, 32'(sign_extend(set.offset[k], OFFSET_W)));
    if (env.cfg.is_gos()) dp_write_word(env, WORD_SKEW + k, 32'(sign_extend(set.skew[k], SKEW_W)));
  end
endtask

function automatic tb_coef_t dp_random_set(elb_env env);
  tb_coef_t set;
  bit [31:0] value;
  set = elb_ref_model::identity();
  for (int unsigned word = 0; word < dp_coef_words(env); word++) begin
    value = dp_random_value(word);
    set   = elb_ref_model::apply_word(set, word, value);
  end
  return set;
endfunction

// Resets, frame length, coefficients; the sync train starts after the writes
task automatic dp_bring_up(elb_env env, int unsigned len, int unsigned blocks, tb_coef_t set);
  bit slverr;
  bit [31:0] frame_cfg;
  env.power_up();
  env.cfg.block_len = len;
  env.cfg.blocks_per_frame = blocks;
  frame_cfg = elb_frame_model::cfg_pack(len, blocks);
  if (frame_cfg != FRAME_CFG_RESET) begin
    env.write_reg(REG_FRAME_CFG, frame_cfg, slverr);
    if (slverr) env.fail("datapath: FRAME_CFG write refused");
    else
      env.frame_model.cfg_write(frame_cfg, env.conv.first_edge_after(env.apb.last().start_time),
                                env.conv.last_edge_before(env.apb.last().ready_time));
  end
  dp_write_set(env, set);
  env.conv.set_sync_train(env.conv.next_beat() + 4 + $urandom_range(20), len * blocks);
endtask

// Until the stream has carried the given number of blocks
task automatic dp_wait_blocks(elb_env env, int unsigned blocks);
  longint unsigned limit;
  limit = env.conv.next_beat() + 64 * longint'(env.cfg.frame_period()) +
      longint'(blocks) * (env.cfg.block_len + 4) * 2 + 2000;
  while (env.sb.blocks_started < blocks && env.conv.next_beat() < limit) env.wait_adc(16);
  if (env.sb.blocks_started < blocks)
    env.fail($sformatf("datapath: %0d of %0d blocks on the stream", env.sb.blocks_started, blocks));
endtask

// Stop the pulses, so lock ends at the next frame start, and let the stream drain
task automatic dp_stop_and_check(elb_env env);
  env.conv.sync_enable = 1'b0;
  env.wait_adc(env.cfg.frame_period() + 64);
  env.drain();
  void'(env.check_stream());
  if (env.sb.beats_compared == 0) env.fail("datapath: no beat compared");
endtask

task automatic dp_pick_source(elb_env env);
  case ($urandom_range(
      3
  ))
    0: begin
      env.conv.randomize_mismatch();
      env.conv.set_multitone($urandom_range(12, 3));
    end
    1: begin
      env.conv.randomize_mismatch();
      env.conv.set_band_noise();
    end
    2: env.conv.source = SRC_RANDOM;
    default: begin
      env.conv.randomize_mismatch();
      env.conv.set_multitone($urandom_range(6, 1), -1.0);
    end
  endcase
endtask

// Held random coefficients, random framing and source
task automatic dp_held_random(elb_env env);
  tb_coef_t set;
  int unsigned len;
  len = $urandom_range(BLOCK_LEN_MAX, 1);
  set = dp_random_set(env);
  dp_pick_source(env);
  dp_bring_up(env, len, $urandom_range(4, 1), set);
  dp_wait_blocks(env, 6000 / len + 4);
  dp_stop_and_check(env);
endtask

// Rounding and saturation corners: directed patterns under corner coefficient sets
task automatic dp_corners(elb_env env);
  tb_coef_t set;
  elb_source_e patterns[$];
  int level;
  set = elb_ref_model::identity();
  for (int k = 0; k < SUBADCS; k++) set.offset[k] = OFFSET_W'(16 + 32 * k);
  env.conv.source = SRC_ALTERNATE;
  dp_bring_up(env, 8, 2, set);
  dp_wait_blocks(env, 4);
  patterns = '{SRC_ALTERNATE, SRC_CONSTANT, SRC_RAMP, SRC_RANDOM, SRC_LANE_PATTERN, SRC_FULL_SCALE};
  for (int round = 0; round < 60; round++) begin
    // Coefficients at the clamps or on rounding ties
    for (int unsigned word = 0; word < dp_coef_words(env); word++) begin
      if ($urandom_range(2) != 0) dp_write_word(env, word, dp_random_value(word));
    end
    env.conv.source = patterns[round%patterns.size()];
    case (env.conv.source)
      SRC_CONSTANT: env.conv.constant_value = ($urandom_range(1) != 0) ? 2047 : -2048;
      SRC_RAMP: env.conv.ramp_step = $urandom_range(64, 1);
      SRC_LANE_PATTERN: begin
        foreach (env.conv.lane_pattern[i]) begin
          level = $urandom_range(3);
          env.conv.lane_pattern[i] = level == 0 ? 2047 : level == 1 ? -2048 : level == 2 ? 0 : -1;
        end
      end
      SRC_FULL_SCALE: begin
        env.conv.set_multitone(2, 2.0);
        env.conv.source = SRC_FULL_SCALE;
      end
      default: ;
    endcase
    env.wait_adc(40 + $urandom_range(40));
  end
  dp_stop_and_check(env);
endtask

// Clipping multitone with over-range flags and gains that saturate
task automatic dp_full_scale(elb_env env);
  tb_coef_t set;
  set = dp_random_set(env);
  for (int k = 0; k < SUBADCS; k++) if ($urandom_range(1) != 0) set.gain[k] = GAIN_MAX;
  env.conv.randomize_mismatch();
  env.conv.set_multitone($urandom_range(4, 1), 1.5);
  env.conv.source = SRC_FULL_SCALE;
  dp_bring_up(env, 16, 1, set);
  dp_wait_blocks(env, 60);
  dp_stop_and_check(env);
  if (env.conv.clipped_samples == 0) env.fail("datapath: full-scale input never clipped");
endtask

// Coefficient writes during traffic: every write must switch on exactly one beat
task automatic dp_coef_writes(elb_env env);
  tb_coef_t set;
  int unsigned writes;
  int unsigned word;
  set = dp_random_set(env);
  if ($urandom_range(1) != 0) env.conv.source = SRC_RANDOM;
  else begin
    env.conv.randomize_mismatch();
    env.conv.set_multitone($urandom_range(8, 2));
  end
  dp_bring_up(env, 32, 1, set);
  dp_wait_blocks(env, 2);
  writes = 150;
  for (int unsigned i = 0; i < writes; i++) begin
    word = $urandom_range(dp_coef_words(env) - 1);
    dp_write_word(env, word, dp_random_value(word));
    if ($urandom_range(3) == 0) env.wait_sys($urandom_range(30));
  end
  dp_stop_and_check(env);
  $display("datapath: %0d writes in traffic, %0d switched on a unique beat", writes,
           env.ref_model.unique_switches);
  // An ambiguous switch means old and new sets gave equal output around it, which a
  // repeated clamp value can do; most writes must pin their beat
  if (env.ref_model.unique_switches < writes * 3 / 4)
    env.fail(
        $sformatf(
        "datapath: only %0d of %0d writes pinned to one beat", env.ref_model.unique_switches, writes
        ));
endtask

// Input-to-FIFO latency at the RAM write port
task automatic dp_latency(elb_env env);
  tb_coef_t set;
  int unsigned fits[int];
  int unsigned found;
  int unsigned unknown;
  int measured;
  longint unsigned beat;
  set = dp_random_set(env);
  env.conv.source = SRC_RANDOM;
  env.record_ram_writes = 1'b1;
  dp_bring_up(env, $urandom_range(BLOCK_LEN_MAX, 1), $urandom_range(3, 1), set);
  dp_wait_blocks(env, 20);
  dp_stop_and_check(env);
  if (env.ram_writes.size() == 0) begin
    env.fail("datapath: no RAM write seen");
    return;
  end

  // Every write against every candidate latency
  for (int latency = 1; latency <= 24; latency++) fits[latency] = 0;
  unknown = 0;
  foreach (env.ram_writes[w]) begin
    for (int latency = 1; latency <= 24; latency++) begin
      if (env.ram_writes[w].edge_number + 1 < latency) continue;
      beat = env.ram_writes[w].edge_number + 1 - latency;
      if (!env.ref_model.can_predict(beat)) continue;
      if (env.ref_model.predict(beat) == env.ram_writes[w].data) fits[latency]++;
    end
  end
  found = 0;
  measured = -1;
  foreach (fits[latency]) begin
    if (fits[latency] == env.ram_writes.size()) begin
      found++;
      measured = latency;
    end
  end
  $display("datapath: %0d RAM writes, latency %0d edges (%0d candidates fit all)",
           env.ram_writes.size(), measured, found);
  if (found != 1) env.fail($sformatf("datapath: %0d latencies fit every RAM write", found));
  else if (measured != int'(env.cfg.latency()))
    env.fail($sformatf(
             "datapath: latency %0d, the specification gives %0d", measured, env.cfg.latency()));
  if (env.ram_writes.size() != env.sb.beats_compared)
    env.fail($sformatf(
             "datapath: %0d RAM writes for %0d stream beats",
             env.ram_writes.size(),
             env.sb.beats_compared
             ));
endtask

// Long multitone run with converter mismatch
task automatic dp_multitone(elb_env env);
  tb_coef_t set;
  set = dp_random_set(env);
  env.conv.randomize_mismatch();
  env.conv.set_multitone($urandom_range(16, 4));
  dp_bring_up(env, 32, 4, set);
  dp_wait_blocks(env, 600);
  dp_stop_and_check(env);
endtask

// Band-limited noise with converter mismatch
task automatic dp_band_noise(elb_env env);
  tb_coef_t set;
  set = dp_random_set(env);
  env.conv.randomize_mismatch();
  env.conv.set_band_noise(0.02, 0.48, -14.0);
  dp_bring_up(env, $urandom_range(BLOCK_LEN_MAX, 1), 2, set);
  dp_wait_blocks(env, 8000 / env.cfg.block_len + 2);
  dp_stop_and_check(env);
endtask

// Input, held coefficients and output for the floating-point bound. In GOS the converter
// gain and offset are the inverse of the coefficients, so v holds only the in-band tones
// and the ideal derivative is defined; the skew words span their clamp.
task automatic dp_float_dump(elb_env env);
  tb_coef_t set;
  string path;
  string script;
  int file;
  int status;
  real gain;
  longint unsigned first;
  longint unsigned run;
  set = dp_random_set(env);
  env.conv.clear_mismatch();
  if (env.cfg.is_gos()) begin
    for (int k = 0; k < SUBADCS; k++) begin
      gain = real'(set.gain[k]) / 1048576.0;
      env.conv.gain_error[k] = 1.0 / gain - 1.0;
      env.conv.offset_error[k] = real'(sign_extend(set.offset[k], OFFSET_W)) / 512.0 / gain;
    end
    env.conv.noise_rms = 0.3;
    env.conv.set_multitone($urandom_range(8, 3), -6.0, 16384);
  end else begin
    env.conv.randomize_mismatch();
    env.conv.set_multitone($urandom_range(8, 3), -1.0);
  end
  dp_bring_up(env, 32, 1, set);
  dp_wait_blocks(env, 40);
  dp_stop_and_check(env);

  if (!$value$plusargs("FLOAT_DUMP=%s", path)) path = "float_dump.txt";
  file = $fopen(path, "w");
  if (file == 0) begin
    env.fail($sformatf("datapath: cannot open %s", path));
    return;
  end
  $fdisplay(file, "variant %s", env.cfg.is_gos() ? "gos" : "go");
  for (int k = 0; k < SUBADCS; k++)
    $fdisplay(
        file,
        "coef %0d %0d %0d %0d",
        k,
        set.gain[k],
        sign_extend(
            set.offset[k], OFFSET_W
        ),
        sign_extend(
            set.skew[k], SKEW_W
        )
    );
  first = 0;
  run   = 0;
  foreach (env.sb.observed[n]) begin
    string line;
    line = $sformatf("beat %0d", n);
    for (int i = 0; i < LANES; i++) line = {line, $sformatf(" %0d", env.conv.sample_of(n, i))};
    for (int i = 0; i < LANES; i++)
    line = {line, $sformatf(" %0d", sign_extend(env.sb.observed[n][OUT_W*i+:OUT_W], OUT_W))};
    $fdisplay(file, "%s", line);
  end
  $fclose(file);
  $display("datapath: dump of %0d beats in %s", env.sb.observed.num(), path);

  // The bound itself, when the run names the script
  if ($value$plusargs("FLOAT_CHECK=%s", script)) begin
    status = $system($sformatf("python3 %s %s", script, path));
    if (status != 0) env.fail($sformatf("datapath: float bound check failed (%0d)", status));
  end
endtask

// Coefficient writes while the stream is throttled; refused blocks are allowed
task automatic dp_writes_backpressure(elb_env env);
  tb_coef_t set;
  int unsigned word;
  set = dp_random_set(env);
  env.conv.source = SRC_RANDOM;
  env.sb.drops_forbidden = 1'b0;
  env.axis.ready_mode = READY_BURSTS;
  env.axis.burst_on_max = 60;
  env.axis.burst_off_max = 50;
  dp_bring_up(env, $urandom_range(BLOCK_LEN_MAX, 4), $urandom_range(4, 1), set);
  dp_wait_blocks(env, 2);
  for (int unsigned i = 0; i < 100; i++) begin
    word = $urandom_range(dp_coef_words(env) - 1);
    dp_write_word(env, word, dp_random_value(word));
    env.wait_sys($urandom_range(60));
  end
  env.axis.ready_mode = READY_ALWAYS;
  dp_stop_and_check(env);
endtask

task automatic datapath_run_test(string name, elb_env env, output bit known);
  known = 1'b1;
  case (name)
    "dp_held_random": dp_held_random(env);
    "dp_corners": dp_corners(env);
    "dp_full_scale": dp_full_scale(env);
    "dp_coef_writes": dp_coef_writes(env);
    "dp_latency": dp_latency(env);
    "dp_multitone": dp_multitone(env);
    "dp_band_noise": dp_band_noise(env);
    "dp_float": dp_float_dump(env);
    "dp_writes_backpressure": dp_writes_backpressure(env);
    default: known = 1'b0;
  endcase
endtask

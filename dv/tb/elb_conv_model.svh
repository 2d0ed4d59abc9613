// Four-way interleaved converter model and sample-port driver

typedef enum int {
  SRC_QUIET,
  SRC_MULTITONE,
  SRC_NOISE,
  SRC_RANDOM,
  SRC_FULL_SCALE,
  SRC_RAMP,
  SRC_CONSTANT,
  SRC_ALTERNATE,
  SRC_LANE_PATTERN
} elb_source_e;

class elb_conv_model;

  virtual elb_adc_if vif;
  elb_tb_cfg cfg;

  // Sub-converter mismatch: relative gain error, offset in LSB, skew in Ts
  real gain_error[SUBADCS];
  real offset_error[SUBADCS];
  real skew_error[SUBADCS];
  real noise_rms;

  // Signal source
  elb_source_e source;
  real tone_freq[$];  // cycles per aggregate sample
  real tone_amp[$];  // LSB
  real tone_phase[$];  // rad
  int constant_value;
  int ramp_step;
  int lane_pattern[LANES];

  // Frame sync: a regular train, plus per-beat additions and removals
  bit sync_enable;
  longint unsigned sync_first;
  longint unsigned sync_period;
  bit sync_extra[longint unsigned];
  bit sync_suppress[longint unsigned];

  // Per-beat over-range bits added to the clipping flags
  bit [LANES-1:0] force_over_range[longint unsigned];

  // Every beat presented, by beat number, and the time of every rising edge
  tb_beat_t beats[$];
  realtime edge_time[$];

  // Beat-level counters
  longint unsigned clipped_samples;

  local longint unsigned edges_seen;
  local bit started;

  function new(elb_tb_cfg cfg, virtual elb_adc_if vif);
    this.cfg = cfg;
    this.vif = vif;
    foreach (gain_error[k]) begin
      gain_error[k]   = 0.0;
      offset_error[k] = 0.0;
      skew_error[k]   = 0.0;
    end
    noise_rms = 0.0;
    source = SRC_QUIET;
    constant_value = 0;
    ramp_step = 1;
    foreach (lane_pattern[i]) lane_pattern[i] = 0;
    sync_enable = 1'b0;
    sync_first = 0;
    sync_period = 16;
    clipped_samples = 0;
    edges_seen = 0;
    started = 1'b0;
  endfunction

  // Random helpers
  static function real uniform(real low, real high);
    return low + (high - low) * (real'($urandom) / 4294967296.0);
  endfunction

  static function real gaussian();
    real u1;
    real u2;
    u1 = (real'($urandom) + 1.0) / 4294967297.0;
    u2 = real'($urandom) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
  endfunction

  // Mismatch within the requirement's ranges: gain 3%, offset 48 LSB, skew 1% of Ts
  function void randomize_mismatch(real gain_span = 0.03, real offset_span = 48.0,
                                   real skew_span = 0.01, real noise = 0.5);
    foreach (gain_error[k]) begin
      gain_error[k]   = uniform(-gain_span, gain_span);
      offset_error[k] = uniform(-offset_span, offset_span);
      skew_error[k]   = uniform(-skew_span, skew_span);
    end
    noise_rms = noise;
  endfunction

  function void clear_mismatch();
    foreach (gain_error[k]) begin
      gain_error[k]   = 0.0;
      offset_error[k] = 0.0;
      skew_error[k]   = 0.0;
    end
    noise_rms = 0.0;
  endfunction

  // Tones between 0.05 and 0.45 fs whose amplitudes add up to the given peak (dBFS)
  function void set_multitone(int unsigned tones, real peak_dbfs = -6.0, int unsigned record = 0);
    real peak;
    real freq;
    peak = 2048.0 * (10.0 ** (peak_dbfs / 20.0));
    tone_freq.delete();
    tone_amp.delete();
    tone_phase.delete();
    for (int unsigned t = 0; t < tones; t++) begin
      freq = uniform(0.05, 0.45);
      // Coherent bins keep a record of this length periodic for the FFT
      if (record != 0) freq = real'($rtoi(freq * real'(record))) / real'(record);
      tone_freq.push_back(freq);
      tone_amp.push_back(peak / real'(tones));
      tone_phase.push_back(uniform(0.0, 6.283185307179586));
    end
    source = SRC_MULTITONE;
  endfunction

  // Band-limited noise as many random-phase tones, scaled to an rms level (dBFS)
  function void set_band_noise(real low = 0.05, real high = 0.45, real rms_dbfs = -18.0,
                               int unsigned tones = 96);
    real rms;
    rms = 2048.0 * (10.0 ** (rms_dbfs / 20.0));
    tone_freq.delete();
    tone_amp.delete();
    tone_phase.delete();
    for (int unsigned t = 0; t < tones; t++) begin
      tone_freq.push_back(uniform(low, high));
      tone_amp.push_back(rms * $sqrt(2.0 / real'(tones)));
      tone_phase.push_back(uniform(0.0, 6.283185307179586));
    end
    source = SRC_NOISE;
  endfunction

  function void set_sync_train(longint unsigned first, longint unsigned period);
    sync_enable = 1'b1;
    sync_first  = first;
    sync_period = period;
  endfunction

  // Next beat the port will sample
  function longint unsigned next_beat();
    return vif.edge_count;
  endfunction

  // Analog value of one sample in LSB, before mismatch of amplitude
  local function real waveform(longint unsigned index, int unsigned subadc);
    real t;
    real value;
    t = real'(index) + skew_error[subadc];
    value = 0.0;
    foreach (tone_freq[j])
    value += tone_amp[j] * $sin(6.283185307179586 * tone_freq[j] * t + tone_phase[j]);
    return value;
  endfunction

  // Quantize, clip and flag one sample of sub-converter k
  local function void convert(real value, int unsigned subadc, output bit [SAMPLE_W-1:0] code,
                              output bit over_range);
    real scaled;
    longint level;
    scaled = value * (1.0 + gain_error[subadc]) + offset_error[subadc];
    if (noise_rms > 0.0) scaled += noise_rms * gaussian();
    level = $rtoi(scaled >= 0.0 ? scaled + 0.5 : scaled - 0.5);
    over_range = 1'b0;
    if (level > 2047) begin
      level = 2047;
      over_range = 1'b1;
    end else if (level < -2048) begin
      level = -2048;
      over_range = 1'b1;
    end
    if (over_range) clipped_samples++;
    code = level[SAMPLE_W-1:0];
  endfunction

  function tb_beat_t make_beat(longint unsigned beat);
    tb_beat_t b;
    longint unsigned index;
    int unsigned subadc;
    bit [SAMPLE_W-1:0] code;
    bit flag;
    int level;
    b = '0;
    for (int unsigned i = 0; i < LANES; i++) begin
      index  = beat * LANES + i;
      subadc = i % SUBADCS;
      flag   = 1'b0;
      case (source)
        SRC_QUIET: code = '0;
        SRC_MULTITONE, SRC_NOISE, SRC_FULL_SCALE:
        convert(waveform(index, subadc), subadc, code, flag);
        SRC_RANDOM: code = SAMPLE_W'($urandom);
        SRC_RAMP: begin
          level = int'((index * longint'(ramp_step)) % 4096) - 2048;
          code  = level[SAMPLE_W-1:0];
        end
        SRC_CONSTANT: code = constant_value[SAMPLE_W-1:0];
        SRC_ALTERNATE: code = (index % 2 == 0) ? 12'h7FF : 12'h800;
        SRC_LANE_PATTERN: code = lane_pattern[i][SAMPLE_W-1:0];
        default: code = '0;
      endcase
      b.sample[i] = code;
      b.over_range[i] = flag;
    end
    if (force_over_range.exists(beat)) b.over_range |= force_over_range[beat];
    if (sync_enable && beat >= sync_first && ((beat - sync_first) % sync_period) == 0)
      b.frame_sync = 1'b1;
    if (sync_extra.exists(beat)) b.frame_sync = 1'b1;
    if (sync_suppress.exists(beat)) b.frame_sync = 1'b0;
    return b;
  endfunction

  local function void drive(longint unsigned beat);
    while (beats.size() <= beat) beats.push_back(make_beat(beats.size()));
    vif.sample = beats[beat].sample;
    vif.over_range = beats[beat].over_range;
    vif.frame_sync = beats[beat].frame_sync;
  endfunction

  // Drive beat n before rising edge n, on the falling edge before it
  task run();
    if (started) return;
    started = 1'b1;
    edges_seen = vif.edge_count;
    drive(edges_seen);
    fork
      forever begin
        @(posedge vif.clk);
        edge_time.push_back($realtime);
        if (edges_seen < beats.size()) beats[edges_seen].in_reset = (vif.rst_n !== 1'b1);
        edges_seen++;
      end
      forever begin
        @(negedge vif.clk);
        drive(edges_seen);
      end
    join_none
  endtask

  // Edge numbers around a time: first edge strictly after t, last edge strictly before t
  function longint unsigned first_edge_after(realtime t);
    int low;
    int high;
    int mid;
    low  = 0;
    high = edge_time.size();
    while (low < high) begin
      mid = (low + high) / 2;
      if (edge_time[mid] > t) high = mid;
      else low = mid + 1;
    end
    return longint'(low);
  endfunction

  function longint unsigned last_edge_before(realtime t);
    longint unsigned after;
    after = first_edge_after(t);
    while (after > 0 && edge_time[after-1] >= t) after--;
    return after == 0 ? 0 : after - 1;
  endfunction

  function longint unsigned beats_driven();
    return beats.size();
  endfunction

  // Signed sample value of beat b, lane i
  function int sample_of(longint unsigned beat, int unsigned lane);
    return int'(sign_extend(beats[beat].sample[lane], SAMPLE_W));
  endfunction

endclass

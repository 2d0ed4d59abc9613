// Input stimulus: sampled signals and the block marks of the input stream

// Sum of tones and white noise at 1280 MS/s in input codes (12.4), clipped to 16 bits
class elb_chan_signal;
  real             tone_mhz[$];
  real             tone_amplitude[$];
  real             tone_phase[$];
  int unsigned     white_amplitude;
  longint unsigned sample_index;
  // Impulse mode: one sample of the given code every impulse_period samples
  int unsigned     impulse_period;
  int              impulse_code;
  int unsigned     impulse_offset;

  localparam real PI = 3.14159265358979323846;
  localparam real SAMPLE_MHZ = 1280.0;

  function new();
    clear();
    sample_index = 0;
  endfunction

  function void clear();
    tone_mhz.delete();
    tone_amplitude.delete();
    tone_phase.delete();
    white_amplitude = 0;
    impulse_period = 0;
  endfunction

  function void add_tone(real mhz, real amplitude, real phase = -1.0);
    tone_mhz.push_back(mhz);
    tone_amplitude.push_back(amplitude);
    tone_phase.push_back(phase < 0.0 ? 2.0 * PI * real'($urandom_range(9999)) / 10000.0 : phase);
  endfunction

  // Band-limited noise as many tones of random frequency and phase inside the band
  function void add_noise_band(real low_mhz, real high_mhz, real rms, int unsigned tones = 24);
    real amplitude = rms * $sqrt(2.0 / real'(tones));
    for (int t = 0; t < tones; t++)
      add_tone(low_mhz + (high_mhz - low_mhz) * real'($urandom_range(100000)) / 100000.0, amplitude);
  endfunction

  function bit [BEAT_W-1:0] next_beat();
    bit [BEAT_W-1:0] beat;
    for (int i = 0; i < LANES; i++) begin
      real value = 0.0;
      longint code;
      if (impulse_period != 0) begin
        value = ((sample_index % impulse_period) == impulse_offset) ? real'(impulse_code) : 0.0;
      end else begin
        foreach (tone_mhz[t])
          value += tone_amplitude[t] * $cos(2.0 * PI * tone_mhz[t] * real'(sample_index) / SAMPLE_MHZ
                                            + tone_phase[t]);
      end
      code = longint'(value);
      if (white_amplitude != 0)
        code += longint'($urandom_range(2 * white_amplitude)) - longint'(white_amplitude);
      if (code > 32767) code = 32767;
      if (code < -32768) code = -32768;
      beat[16*i+:16] = code[15:0];
      sample_index++;
    end
    return beat;
  endfunction
endclass

// Block marks: tuser[0] on the first beat of every block of block_len beats, tlast on the
// last, with the faults that the tests ask for
class elb_chan_framer;
  typedef enum int {
    MARK_NORMAL,
    MARK_EARLY,
    MARK_MISSING,
    MARK_LAST_MISSING,
    MARK_LAST_EXTRA,
    MARK_BREAK,
    MARK_BREAK_LAST
  } mark_e;

  int unsigned block_len;
  int unsigned position;

  function new(int unsigned block_len = BLOCK_LEN_RESET);
    this.block_len = block_len;
    position = 0;
  endfunction

  // A new block starts with the next beat
  function void restart();
    position = 0;
  endfunction

  function void next(mark_e mark, output bit [IN_USER_W-1:0] user, output bit last);
    int unsigned length = (block_len == 0) ? BLOCK_LEN_RESET : block_len;
    user = '0;
    last = (position == length - 1);
    user[USER_START] = (position == 0);
    case (mark)
      MARK_EARLY: begin
        // The source starts a new block here
        user[USER_START] = 1'b1;
        position = 0;
        last = (length == 1);
      end
      MARK_MISSING: user[USER_START] = 1'b0;
      MARK_LAST_MISSING: last = 1'b0;
      MARK_LAST_EXTRA: last = 1'b1;
      MARK_BREAK, MARK_BREAK_LAST: begin
        user = '1;
        position = 0;
        // A misplaced end on a break is no alignment error
        last = (mark == MARK_BREAK_LAST) ? (length != 1) : (length == 1);
      end
      default: ;
    endcase
    position = (position + 1) % length;
  endfunction
endclass

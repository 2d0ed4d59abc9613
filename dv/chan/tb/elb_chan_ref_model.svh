// Transaction-level reference model of the channelizer

// Configuration that the post stage and the corner turn latch for a group
class elb_chan_config;
  longint unsigned cycle;
  bit [CHANNELS-1:0] mask;
  bit [GAIN_W-1:0] gain[CHANNELS];

  function elb_chan_config copy();
    elb_chan_config other = new();
    other.cycle = cycle;
    other.mask  = mask;
    other.gain  = gain;
    return other;
  endfunction

  function bit same(elb_chan_config other);
    return mask == other.mask && gain == other.gain;
  endfunction
endclass

// One group of eight frames as the post stage receives it, before the gain. Cycles are those of
// the acceptance of the named input beat.
class elb_chan_group;
  int unsigned     id;
  int unsigned     epoch;
  int unsigned     number;
  longint unsigned first_cycle;
  longint unsigned admit_cycle;
  longint unsigned last_cycle;
  int unsigned     frames;
  bit              complete;
  bit              abandoned;
  bit              discard_known;
  longint unsigned discard_cycle;
  bit              history_ok[FRAMES_PER_GROUP];
  longint          i0[FRAMES_PER_GROUP][CHANNELS];
  longint          q0[FRAMES_PER_GROUP][CHANNELS];
  longint unsigned frame_cycle[FRAMES_PER_GROUP];

  // Set by the scoreboard once the group is seen or given up on each port
  elb_chan_config  chosen;
endclass

// A counted event with the cycle of its cause
typedef struct {
  longint unsigned cycle;
  int unsigned     kind;
} elb_chan_event_t;

class elb_chan_ref_model;

  typedef enum int {
    INGRESS_IDLE,
    INGRESS_WAITING,
    INGRESS_ALIGNED
  } ingress_e;

  // Event kinds, the alarm bits first
  localparam int unsigned EVENT_ALIGN = ALARM_ALIGN;
  localparam int unsigned EVENT_BREAK = 8;

  // Tables
  longint coef[PROTO_TAPS];
  longint w32_cos[16];
  longint w32_sin[16];
  longint w64_cos[32];
  longint w64_sin[32];

  // Cycles after the acceptance of a group's beat 1 (frame 0 formed) at which the post stage
  // latches the configuration and the corner turn admits the group or discards a slot. The
  // specification gives one cycle each; a window lo..hi makes the scoreboard accept every
  // outcome inside it.
  int unsigned latch_lo;
  int unsigned latch_hi;
  int unsigned admit_lo;
  int unsigned admit_hi;

  // Registers
  bit enable;
  bit [BLOCK_LEN_W-1:0] block_len;
  bit [CHANNELS-1:0] mask;
  bit [GAIN_W-1:0] gain[CHANNELS];
  bit [ALARM_W-1:0] alarm_mask;
  elb_chan_config configs[$];

  // Events since reset, and the cycle of the last clear of each counter and alarm bit
  elb_chan_event_t events[$];
  longint unsigned align_clear_cycle;
  longint unsigned break_clear_cycle;
  longint unsigned saturation_clear_cycle;
  longint unsigned drop_clear_cycle[PORTS];
  longint unsigned alarm_clear_cycle[ALARM_W];

  // Ingress
  ingress_e state;
  int unsigned position;
  longint unsigned beat_index;
  int unsigned epoch;
  bit [BEAT_W-1:0] history[HISTORY_BEATS];
  elb_chan_group groups[$];
  elb_chan_group current;
  int unsigned next_group_id;
  longint unsigned beats_accepted;

  // Trace of the alignment decisions, for debugging a failing test (+TRACE)
  bit trace;

  // Values past the widths of the unit interfaces
  int unsigned width_faults;
  string width_fault_text;

  function new();
    for (int i = 0; i < PROTO_TAPS; i++) coef[i] = longint'(elb_chan_table_pkg::PROTO_COEF[i]);
    for (int e = 0; e < 16; e++) begin
      w32_cos[e] = longint'(elb_chan_table_pkg::W32_COS[e]);
      w32_sin[e] = longint'(elb_chan_table_pkg::W32_SIN[e]);
    end
    for (int c = 0; c < 32; c++) begin
      w64_cos[c] = longint'(elb_chan_table_pkg::W64_COS[c]);
      w64_sin[c] = longint'(elb_chan_table_pkg::W64_SIN[c]);
    end
    latch_lo = CONFIG_CYCLES;
    latch_hi = CONFIG_CYCLES;
    admit_lo = ADMIT_CYCLES;
    admit_hi = ADMIT_CYCLES;
    width_faults = 0;
    next_group_id = 0;
    reset(0);
  endfunction

  // Arithmetic

  static function longint rnd(longint value, int unsigned shift);
    return (value + (longint'(1) <<< (shift - 1))) >>> shift;
  endfunction

  static function longint sat16(longint value, ref bit saturated);
    if (value > 32767) begin
      saturated = 1'b1;
      return 32767;
    end
    if (value < -32768) begin
      saturated = 1'b1;
      return -32768;
    end
    return value;
  endfunction

  static function int unsigned bitrev5(int unsigned k);
    int unsigned r = 0;
    for (int b = 0; b < 5; b++) if (k[b]) r |= 1 << (4 - b);
    return r;
  endfunction

  function void check_width(longint value, int unsigned width, string where);
    longint limit = longint'(1) <<< (width - 1);
    if (value >= limit || value < -limit) begin
      width_faults++;
      if (width_fault_text == "")
        width_fault_text = $sformatf("%s value %0d does not fit %0d bits", where, value, width);
    end
  endfunction

  static function void twmul(longint a, longint b, longint c, longint s, output longint re,
                             output longint im);
    re = rnd(a * c - b * s, TWIDDLE_FRAC);
    im = rnd(a * s + b * c, TWIDDLE_FRAC);
  endfunction

  // One frame from the 16 beats of its history, oldest first. Gives 2 X[c] after the
  // orientation and the commutator sign, before the gain.
  function void frame_compute(input bit [BEAT_W-1:0] beats[HISTORY_BEATS], input int unsigned frame,
                              output longint i0[CHANNELS], output longint q0[CHANNELS]);
    longint window[HISTORY_BEATS*LANES];
    longint y[BRANCHES];
    longint vre[FFT_POINTS];
    longint vim[FFT_POINTS];
    longint zre[FFT_POINTS];
    longint zim[FFT_POINTS];

    foreach (beats[b])
    for (int i = 0; i < LANES; i++) window[16*b+i] = longint'($signed(beats[b][16*i+:16]));

    // Filter: sample 32m + 31 - r of the frame is window[255 - r]
    for (int p = 0; p < BRANCHES; p++) begin
      longint acc = 0;
      for (int k = 0; k < TAPS_PER_BRANCH; k++) acc += window[255-p-64*k] * coef[p+64*k];
      y[p] = rnd(acc, BRANCH_SHIFT);
      check_width(y[p], DATA_W, "filter output");
    end

    // FFT, radix 2 decimation in frequency
    for (int n = 0; n < FFT_POINTS; n++) begin
      vre[n] = y[2*n];
      vim[n] = y[2*n+1];
    end
    for (int span = 16; span >= 1; span /= 2) begin
      for (int b = 0; b < FFT_POINTS; b += 2 * span) begin
        for (int n = 0; n < span; n++) begin
          longint pre = vre[b+n];
          longint pim = vim[b+n];
          longint qre = vre[b+n+span];
          longint qim = vim[b+n+span];
          int e = n * 16 / span;
          vre[b+n] = pre + qre;
          vim[b+n] = pim + qim;
          twmul(pre - qre, pim - qim, w32_cos[e], w32_sin[e], vre[b+n+span], vim[b+n+span]);
        end
      end
    end
    for (int k = 0; k < FFT_POINTS; k++) begin
      zre[k] = vre[bitrev5(k)];
      zim[k] = vim[bitrev5(k)];
      check_width(zre[k], DATA_W, "FFT output");
      check_width(zim[k], DATA_W, "FFT output");
    end

    // Real split, orientation and commutator sign
    for (int c = 0; c < CHANNELS; c++) begin
      longint are = zre[c];
      longint aim = zim[c];
      longint bre = zre[(32-c)%32];
      longint bim = -zim[(32-c)%32];
      longint ere = are + bre;
      longint eim = aim + bim;
      longint dre = are - bre;
      longint dim = aim - bim;
      longint tre;
      longint tim;
      longint xre;
      longint xim;
      check_width(ere, SPLIT_W, "split sum");
      check_width(eim, SPLIT_W, "split sum");
      check_width(dre, SPLIT_W, "split difference");
      check_width(dim, SPLIT_W, "split difference");
      twmul(dre, dim, w64_cos[c], w64_sin[c], tre, tim);
      xre = ere + tim;
      xim = eim - tre;
      check_width(xre, SPLIT_W, "split output");
      check_width(xim, SPLIT_W, "split output");
      i0[c] = xre;
      q0[c] = -xim;
      if ((c % 2) == 1 && (frame % 2) == 1) begin
        i0[c] = -i0[c];
        q0[c] = -q0[c];
      end
    end
  endfunction

  // Output sample {Q, I} of one channel with its gain
  static function bit [OUT_SAMPLE_W-1:0] gain_sample(longint i0, longint q0, bit [GAIN_W-1:0] g,
                                                     ref bit saturated);
    longint i;
    longint q;
    i = sat16(rnd(i0 * longint'(g), OUT_SHIFT), saturated);
    q = sat16(rnd(q0 * longint'(g), OUT_SHIFT), saturated);
    return {q[15:0], i[15:0]};
  endfunction

  // Registers and reset

  function void reset(longint unsigned cycle);
    enable = 1'b1;
    block_len = BLOCK_LEN_RESET;
    mask = '1;
    foreach (gain[c]) gain[c] = GAIN_ONE;
    alarm_mask = '1;
    configs.delete();
    log_config(cycle);
    events.delete();
    align_clear_cycle = cycle;
    break_clear_cycle = cycle;
    saturation_clear_cycle = cycle;
    foreach (drop_clear_cycle[n]) drop_clear_cycle[n] = cycle;
    foreach (alarm_clear_cycle[i]) alarm_clear_cycle[i] = cycle;
    state = INGRESS_WAITING;
    position = 0;
    beat_index = 0;
    epoch++;
    groups.delete();
    current = null;
    beats_accepted = 0;
    foreach (history[b]) history[b] = '0;
  endfunction

  function void log_config(longint unsigned cycle);
    elb_chan_config entry = new();
    entry.cycle = cycle;
    entry.mask  = mask;
    entry.gain  = gain;
    if (configs.size() > 0 && configs[$].same(entry)) return;
    configs.push_back(entry);
  endfunction

  // Expected outcome of an APB write completed at the given cycle, applied if it has no error
  function bit apb_write(longint unsigned cycle, bit [APB_ADDR_W-1:0] byte_addr, bit [31:0] wdata,
                         bit [3:0] strb);
    bit [APB_ADDR_W-1:0] addr = {byte_addr[APB_ADDR_W-1:2], 2'b00};
    bit [31:0] current_value;
    bit [31:0] fields;
    bit [31:0] merged;
    bit [31:0] strobe_mask;
    bit mapped;
    bit writable;
    int unsigned index;

    for (int b = 0; b < 4; b++) strobe_mask[8*b+:8] = {8{strb[b]}};
    reg_fields(addr, mapped, writable, fields);
    if (!mapped || !writable) return 1'b1;
    current_value = reg_value(addr);
    merged = (current_value & ~strobe_mask) | (wdata & strobe_mask);
    if ((merged & ~fields) != 0) return 1'b1;

    if (trace) $display("model: cycle %0d write 0x%03h = 0x%08h", cycle, addr, merged);
    case (addr)
      REG_CONTROL: begin
        if (merged[CONTROL_ENABLE] && !enable && state == INGRESS_IDLE) state = INGRESS_WAITING;
        enable = merged[CONTROL_ENABLE];
        if (merged[CONTROL_REALIGN] && state != INGRESS_IDLE) control_realign();
      end
      REG_BLOCK_LEN: block_len = merged[BLOCK_LEN_W-1:0];
      REG_CHAN_MASK: begin
        mask = merged;
        log_config(cycle);
      end
      REG_ALARM: begin
        for (int i = 0; i < ALARM_W; i++) if (merged[i]) alarm_clear_cycle[i] = cycle;
      end
      REG_ALARM_MASK: alarm_mask = merged[ALARM_W-1:0];
      REG_ALIGN_ERRORS: align_clear_cycle = cycle;
      REG_BREAKS: break_clear_cycle = cycle;
      REG_DROPS0: drop_clear_cycle[0] = cycle;
      REG_DROPS1: drop_clear_cycle[1] = cycle;
      REG_SATURATIONS: saturation_clear_cycle = cycle;
      default: begin
        if (addr >= REG_GAIN_BASE && addr < REG_GAIN_BASE + 4 * CHANNELS) begin
          index = (addr - REG_GAIN_BASE) / 4;
          gain[index] = merged[GAIN_W-1:0];
          log_config(cycle);
        end
      end
    endcase
    return 1'b0;
  endfunction

  // Map: mapped, writable, field bits
  static function void reg_fields(bit [APB_ADDR_W-1:0] byte_addr, output bit mapped,
                                  output bit writable, output bit [31:0] fields);
    bit [APB_ADDR_W-1:0] addr = {byte_addr[APB_ADDR_W-1:2], 2'b00};
    mapped = 1'b1;
    writable = 1'b1;
    fields = '0;
    case (addr)
      REG_ID, REG_VERSION, REG_STATUS: writable = 1'b0;
      REG_CONTROL: fields = 32'h3;
      REG_BLOCK_LEN: fields = (32'd1 << BLOCK_LEN_W) - 1;
      REG_CHAN_MASK: fields = '1;
      REG_ALARM, REG_ALARM_MASK: fields = (32'd1 << ALARM_W) - 1;
      REG_ALIGN_ERRORS, REG_BREAKS, REG_DROPS0, REG_DROPS1, REG_SATURATIONS, REG_UPSETS: fields = '1;
      default: begin
        if (addr >= REG_GAIN_BASE && addr < REG_GAIN_BASE + 4 * CHANNELS)
          fields = (32'd1 << GAIN_W) - 1;
        else mapped = 1'b0;
      end
    endcase
  endfunction

  // Value of a configuration register as read; counters, alarms and status come from the
  // environment's own accounting
  function bit [31:0] reg_value(bit [APB_ADDR_W-1:0] byte_addr);
    bit [APB_ADDR_W-1:0] addr = {byte_addr[APB_ADDR_W-1:2], 2'b00};
    case (addr)
      REG_ID: return ID_VALUE;
      REG_VERSION: return VERSION_VALUE;
      REG_CONTROL: return 32'(enable);
      REG_BLOCK_LEN: return 32'(block_len);
      REG_CHAN_MASK: return mask;
      REG_ALARM: return 32'(alarm_bits());
      REG_ALARM_MASK: return 32'(alarm_mask);
      REG_ALIGN_ERRORS: return 32'(count_events(EVENT_ALIGN, align_clear_cycle));
      REG_BREAKS: return 32'(count_events(EVENT_BREAK, break_clear_cycle));
      default: begin
        if (addr >= REG_GAIN_BASE && addr < REG_GAIN_BASE + 4 * CHANNELS)
          return 32'(gain[(addr-REG_GAIN_BASE)/4]);
        return '0;
      end
    endcase
  endfunction

  function longint unsigned count_events(int unsigned kind, longint unsigned after);
    longint unsigned count = 0;
    foreach (events[i]) if (events[i].kind == kind && events[i].cycle > after) count++;
    return count;
  endfunction

  function void add_event(longint unsigned cycle, int unsigned kind);
    events.push_back('{cycle: cycle, kind: kind});
  endfunction

  // Alarm bits from the model's own events (alignment, and saturation and overflow as the
  // environment adds them)
  function bit [ALARM_W-1:0] alarm_bits();
    bit [ALARM_W-1:0] bits = '0;
    foreach (events[i])
    if (events[i].kind < ALARM_W && events[i].cycle > alarm_clear_cycle[events[i].kind])
      bits[events[i].kind] = 1'b1;
    return bits;
  endfunction

  // Control

  function void control_realign();
    abandon_current();
    state = INGRESS_WAITING;
  endfunction

  function void abandon_current();
    if (current != null && !current.complete) current.abandoned = 1'b1;
    current = null;
  endfunction

  // Input beats

  function void accept_beat(longint unsigned cycle, bit [BEAT_W-1:0] data, bit [IN_USER_W-1:0] user,
                            bit last);
    bit anchor;
    bit start = user[USER_START];
    bit brk = user[USER_START] && user[USER_BREAK];

    beats_accepted++;
    for (int b = 0; b < HISTORY_BEATS - 1; b++) history[b] = history[b+1];
    history[HISTORY_BEATS-1] = data;

    anchor = 1'b0;
    case (state)
      INGRESS_IDLE: return;
      INGRESS_WAITING: begin
        if (!enable) begin
          if (trace) $display("model: cycle %0d stop while waiting", cycle);
          state = INGRESS_IDLE;
          return;
        end
        if (!start) return;
        if (brk) add_event(cycle, EVENT_BREAK);
        anchor = 1'b1;
      end
      default: begin
        // Enable cleared: the block stops at the first beat of the next group
        if (!enable && beat_index % BEATS_PER_GROUP == 0) begin
          if (trace) $display("model: cycle %0d stop at a group boundary", cycle);
          state = INGRESS_IDLE;
          current = null;
          return;
        end
        if (brk) begin
          add_event(cycle, EVENT_BREAK);
          anchor = 1'b1;
        end else if (block_len != 0) begin
          bit user_error = (start && position != 0) || (!start && position == 0);
          bit last_error = last != (position == block_len - 1);
          if (user_error || last_error) add_event(cycle, EVENT_ALIGN);
          if (start && position != 0) anchor = 1'b1;
        end
      end
    endcase

    if (trace)
      $display("model: cycle %0d beat user %b last %0d state %s position %0d index %0d -> %s",
               cycle, user, last, state.name(), position, beat_index, anchor ? "anchor" : "");
    if (anchor) begin
      abandon_current();
      state = INGRESS_ALIGNED;
      epoch++;
      beat_index = 0;
      position = 0;
    end

    frame_step(cycle);
    beat_index++;
    // The position count wraps at L - 1 as it stands, so a smaller BLOCK_LEN written past it
    // runs on to the end of the count
    position = (position == block_len - 1) ? 0 : (position + 1) % (1 << BLOCK_LEN_W);
  endfunction

  // Frame and group formation for the beat just accepted while aligned
  function void frame_step(longint unsigned cycle);
    longint unsigned group_number = beat_index / BEATS_PER_GROUP;
    int unsigned beat_in_group = beat_index % BEATS_PER_GROUP;
    int unsigned frame = beat_in_group / BEATS_PER_FRAME;

    if (beat_in_group == 0) begin
      current = new();
      current.id = next_group_id++;
      current.epoch = epoch;
      current.number = group_number;
      current.first_cycle = cycle;
      current.frames = 0;
    end
    if (current == null) return;

    if (beat_in_group % BEATS_PER_FRAME == 1) begin
      longint i0[CHANNELS];
      longint q0[CHANNELS];
      frame_compute(history, frame, i0, q0);
      foreach (i0[c]) begin
        current.i0[frame][c] = i0[c];
        current.q0[frame][c] = q0[c];
      end
      current.history_ok[frame] = (beat_index / BEATS_PER_FRAME) >= HISTORY_BEATS / BEATS_PER_FRAME - 1;
      current.frame_cycle[frame] = cycle;
      current.frames++;
      if (frame == 0) begin
        current.admit_cycle = cycle;
        groups.push_back(current);
        // A slot left by an abandoned group is discarded when this frame reaches the corner turn
        if (group_number == 0) begin
          foreach (groups[g])
          if (groups[g].abandoned && !groups[g].discard_known) begin
            groups[g].discard_known = 1'b1;
            groups[g].discard_cycle = cycle;
          end
        end
      end
      if (frame == FRAMES_PER_GROUP - 1) begin
        current.complete = 1'b1;
        current.last_cycle = cycle;
        current = null;
      end
    end
  endfunction

  // Configuration candidates of a group: every setting in force while its latch may happen
  function void candidates(elb_chan_group group, ref elb_chan_config list[$]);
    longint unsigned first = group.admit_cycle + latch_lo;
    longint unsigned last = group.admit_cycle + latch_hi;
    list.delete();
    if (group.chosen != null) begin
      list.push_back(group.chosen);
      return;
    end
    foreach (configs[i]) begin
      bit in_force_at_first = configs[i].cycle < first &&
          (i == configs.size() - 1 || configs[i+1].cycle >= first);
      bit starts_inside = configs[i].cycle >= first && configs[i].cycle < last;
      if (in_force_at_first || starts_inside) list.push_back(configs[i]);
    end
    if (list.size() == 0) list.push_back(configs[0]);
  endfunction

  // Beats that a port sends for a group under one configuration
  function void group_beats(elb_chan_group group, elb_chan_config setting, int unsigned port,
                            ref elb_chan_beat_t beats[$]);
    elb_chan_beat_t beat;
    int unsigned count = 0;
    int unsigned total = 0;
    beats.delete();
    for (int l = 0; l < PORT_CHANNELS; l++) if (setting.mask[PORT_CHANNELS*port+l]) total++;
    for (int l = 0; l < PORT_CHANNELS; l++) begin
      int unsigned c = PORT_CHANNELS * port + l;
      if (!setting.mask[c]) continue;
      beat.dest = DEST_W'(c);
      for (int j = 0; j < FRAMES_PER_GROUP; j++) begin
        bit saturated = 1'b0;
        beat.data[32*j+:32] = gain_sample(group.i0[j][c], group.q0[j][c], setting.gain[c], saturated);
      end
      beat.user = (count == 0);
      beat.last = (count == total - 1);
      beats.push_back(beat);
      count++;
    end
  endfunction

  // Saturated samples of a group's valid frames on its enabled channels
  function longint unsigned group_saturations(elb_chan_group group, elb_chan_config setting,
                                              longint unsigned after);
    longint unsigned count = 0;
    for (int j = 0; j < group.frames; j++) begin
      if (!group.history_ok[j] || group.frame_cycle[j] <= after) continue;
      for (int c = 0; c < CHANNELS; c++) begin
        bit saturated = 1'b0;
        if (!setting.mask[c]) continue;
        void'(gain_sample(group.i0[j][c], group.q0[j][c], setting.gain[c], saturated));
        if (saturated) count++;
      end
    end
    return count;
  endfunction

  // Saturated samples in the frames formed after the given cycle, as a range over the open
  // candidates
  function void saturation_range(longint unsigned after, output longint unsigned low,
                                 output longint unsigned high);
    elb_chan_config list[$];
    low = 0;
    high = 0;
    foreach (groups[g]) begin
      longint unsigned group_low = 0;
      longint unsigned group_high = 0;
      candidates(groups[g], list);
      foreach (list[i]) begin
        longint unsigned count = group_saturations(groups[g], list[i], after);
        if (i == 0 || count < group_low) group_low = count;
        if (i == 0 || count > group_high) group_high = count;
      end
      low += group_low;
      high += group_high;
    end
  endfunction

endclass

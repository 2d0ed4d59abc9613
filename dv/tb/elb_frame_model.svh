// Frame aligner and block admission model, with the stream-side block order check

typedef struct {
  longint unsigned first_beat;
  int unsigned     length;
  longint unsigned frame;
  int unsigned     index;
  int unsigned     epoch;
  bit              cut;
} elb_frame_block_t;

// Everything the aligner and write side hold after a beat, so a late-known FRAME_CFG
// write can be replayed from the beat it landed on
typedef struct {
  bit [31:0]             cfg_value;
  int unsigned           len_q;
  int unsigned           blocks_q;
  elb_pkg::frame_state_e state;
  int unsigned           agreements;
  longint unsigned       position;
  bit                    drop_pending;
  bit                    in_reset;
  longint unsigned       live_from;
  int unsigned           epoch;
  int unsigned           converter_resets;
  longint unsigned       frame_serial;
  bit                    block_open;
  longint unsigned       block_first_beat;
  longint unsigned       block_end_beat;
  bit                    frame_barred;
  longint unsigned       last_reset_beat;
  int unsigned           frame_alarms;
  int unsigned           ignored_pulses;
  int unsigned           release_pulses;
  int unsigned           overlap_starts;
  longint unsigned       blocks_total;
  int unsigned           locks;
  int unsigned           losses;
} elb_frame_state_t;

class elb_frame_model;

  // Beats sampled on the first two rising edges after adc_rst_n rises are still ignored
  localparam int unsigned RELEASE_EDGES = 2;

  // The aligner sits behind the datapath: a FRAME_CFG write landing on edge w acts on beat
  // w - lag, and beats younger than that are lost when the converter domain enters reset
  localparam int unsigned ALIGN_LAG_GOS = 9;
  localparam int unsigned ALIGN_LAG_GO = 4;

  int unsigned lag;
  bit variant_known;
  local bit variant_warned;

  // Beats kept for replay
  localparam longint unsigned HISTORY = 4096;

  elb_frame_state_t s;

  // Beat bookkeeping
  bit started;
  longint unsigned last_beat;
  elb_frame_state_t after_beat[longint unsigned];
  bit [1:0] input_of[longint unsigned];

  // Expected blocks not yet seen on the stream, oldest first
  elb_frame_block_t pending[$];

  // Copies of the counters in s after the last beat
  int unsigned converter_resets;
  int unsigned frame_alarms;

  // Events, by beat
  longint unsigned lock_beats[$];
  longint unsigned loss_beats[$];
  bit loss_alarm[$];

  // FRAME_CFG writes whose landing edge could not be told apart
  int unsigned ambiguous_writes;
  int unsigned replay_conflicts;

  // Blocks still being written when a new block start came; the model takes them as
  // admitted, which holds unless the stream later shows them refused
  bit assumed_admitted[longint unsigned];
  int unsigned overlap_conflicts;

  // Stream side
  bit verbose;
  int unsigned accepted_blocks;
  longint unsigned last_accepted_beat;
  int unsigned skipped_blocks;
  int unsigned skipped_frames;
  int unsigned flushed_blocks;
  int unsigned flushed_frames;
  int unsigned skipped_frames_of[int unsigned];
  int unsigned flushed_frames_of[int unsigned];
  longint unsigned last_flushed_frame;
  bit flushed_any;
  int unsigned order_errors;
  bit flush_open;
  bit flush_keeps_head;
  longint unsigned flush_from_beat;
  longint unsigned flush_beats[$];
  longint unsigned resume_beats[$];
  int unsigned flush_epoch;
  longint unsigned last_skipped_frame;
  bit skipped_any;

  function new();
    verbose = $test$plusargs("FRAME_VERBOSE");
    lag = 0;
    variant_known = 1'b0;
    variant_warned = 1'b0;
    hard_reset();
  endfunction

  function void set_variant(bit gos);
    lag = gos ? ALIGN_LAG_GOS : ALIGN_LAG_GO;
    variant_known = 1'b1;
  endfunction

  local function bit need_variant(string what);
    if (variant_known) return 1'b1;
    if (!variant_warned) $error("elb_frame_model: variant not set, cannot place %s", what);
    variant_warned = 1'b1;
    return 1'b0;
  endfunction

  // Everything back to time zero, including the stream-side counts
  function void hard_reset();
    pending.delete();
    lock_beats.delete();
    loss_beats.delete();
    loss_alarm.delete();
    after_beat.delete();
    input_of.delete();
    ambiguous_writes = 0;
    replay_conflicts = 0;
    assumed_admitted.delete();
    overlap_conflicts = 0;
    accepted_blocks = 0;
    last_accepted_beat = 0;
    skipped_blocks = 0;
    skipped_frames = 0;
    flushed_blocks = 0;
    flushed_frames = 0;
    skipped_frames_of.delete();
    flushed_frames_of.delete();
    last_flushed_frame = 0;
    flushed_any = 1'b0;
    order_errors = 0;
    flush_open = 1'b0;
    flush_keeps_head = 1'b0;
    flush_from_beat = 0;
    flush_beats.delete();
    resume_beats.delete();
    flush_epoch = 0;
    skipped_any = 1'b0;
    last_skipped_frame = 0;
    started = 1'b0;
    last_beat = 0;
    s.cfg_value = elb_pkg::FRAME_CFG_RESET;
    s.len_q = 0;
    s.blocks_q = 0;
    s.state = elb_pkg::FRAME_SEARCH;
    s.agreements = 0;
    s.position = 0;
    s.drop_pending = 1'b0;
    s.in_reset = 1'b0;
    s.live_from = 0;
    s.epoch = 0;
    s.converter_resets = 0;
    s.frame_serial = 0;
    s.block_open = 1'b0;
    s.block_first_beat = 0;
    s.block_end_beat = 0;
    s.frame_barred = 1'b0;
    s.last_reset_beat = 0;
    s.frame_alarms = 0;
    s.ignored_pulses = 0;
    s.release_pulses = 0;
    s.overlap_starts = 0;
    s.blocks_total = 0;
    s.locks = 0;
    s.losses = 0;
    converter_reset(0);
    converter_resets = 0;
    frame_alarms = 0;
  endfunction

  static function int unsigned cfg_len(bit [31:0] value);
    return int'(value[elb_pkg::FRAME_CFG_LEN_LSB+:elb_pkg::BLOCK_LEN_W]);
  endfunction

  static function int unsigned cfg_blocks(bit [31:0] value);
    return int'(value[elb_pkg::FRAME_CFG_BLOCKS_LSB+:elb_pkg::BLOCKS_W]);
  endfunction

  // A FRAME_CFG value the register accepts
  static function bit cfg_legal(bit [31:0] value);
    return cfg_len(value) >= 1 && cfg_len(value) <= elb_pkg::BLOCK_LEN_MAX &&
        cfg_blocks(value) >= 1;
  endfunction

  static function bit [31:0] cfg_pack(int unsigned len, int unsigned blocks);
    bit [31:0] value;
    value = '0;
    value[elb_pkg::FRAME_CFG_LEN_LSB+:elb_pkg::BLOCK_LEN_W] = len[elb_pkg::BLOCK_LEN_W-1:0];
    value[elb_pkg::FRAME_CFG_BLOCKS_LSB+:elb_pkg::BLOCKS_W] = blocks[elb_pkg::BLOCKS_W-1:0];
    return value;
  endfunction

  // Converter reset: aligner and FRAME_CFG to reset values. An open block is cut, and
  // every block not yet on the stream may be lost with the FIFO.
  local function void converter_reset(longint unsigned first_live);
    s.cfg_value = elb_pkg::FRAME_CFG_RESET;
    s.len_q = cfg_len(s.cfg_value);
    s.blocks_q = cfg_blocks(s.cfg_value);
    s.state = elb_pkg::FRAME_SEARCH;
    s.agreements = 0;
    s.position = 0;
    s.drop_pending = 1'b0;
    if (s.block_open && pending.size() > 0 &&
        pending[pending.size()-1].first_beat == s.block_first_beat)
      pending[pending.size()-1].cut = 1'b1;
    s.block_open = 1'b0;
    s.frame_barred = 1'b0;
    s.live_from  = first_live;
    s.epoch++;
  endfunction

  // A FRAME_CFG write to apply inside the next replayed beat, between its aligner rules and
  // its write side, so that a write on the beat that would declare lock leaves it unlocked
  local bit cfg_pending;
  local bit [31:0] cfg_pending_value;

  local function void apply_cfg(bit [31:0] value);
    s.cfg_value = value;
    if (s.state == elb_pkg::FRAME_LOCKED) begin
      s.drop_pending = 1'b1;
    end else begin
      s.state = elb_pkg::FRAME_SEARCH;
      s.agreements = 0;
    end
  endfunction

  local function void take_anchor();
    s.len_q = cfg_len(s.cfg_value);
    s.blocks_q = cfg_blocks(s.cfg_value);
    s.position = 0;
    s.agreements = 0;
    s.state = elb_pkg::FRAME_CONFIRM;
  endfunction

  local function void lose_lock(longint unsigned number, bit alarm);
    if (verbose) $display("elb_frame_model: lock lost at beat %0d, alarm %0b", number, alarm);
    loss_beats.push_back(number);
    loss_alarm.push_back(alarm);
    s.losses++;
    if (alarm) s.frame_alarms++;
  endfunction

  // The rules of one beat, from the state after the previous one
  local function void step(longint unsigned number, bit sync, bit reset);
    longint unsigned  period;
    elb_frame_block_t block;
    elb_pkg::frame_state_e prior_state;

    if (reset) begin
      if (!s.in_reset) begin
        if (need_variant("a converter reset")) lose_pipeline(number);
        s.converter_resets++;
        converter_reset(number + 1 + RELEASE_EDGES);
        open_flush(number);
        flush_keeps_head = 1'b1;
      end
      s.in_reset  = 1'b1;
      s.last_reset_beat = number;
      s.live_from = number + 1 + RELEASE_EDGES;
      return;
    end
    s.in_reset = 1'b0;
    if (number < s.live_from) begin
      if (sync) s.release_pulses++;
      return;
    end

    // Position within the frame
    period = longint'(s.len_q) * longint'(s.blocks_q);
    if (s.state != elb_pkg::FRAME_SEARCH)
      s.position = (s.position + 1 == period) ? 0 : s.position + 1;
    prior_state = s.state;

    // Aligner
    case (s.state)
      elb_pkg::FRAME_SEARCH: begin
        if (sync) take_anchor();
      end
      elb_pkg::FRAME_CONFIRM: begin
        if (s.position == 0) begin
          if (sync) begin
            s.agreements++;
            if (s.agreements == elb_pkg::LOCK_AGREEMENTS) begin
              s.state = elb_pkg::FRAME_LOCKED;
              s.locks++;
              lock_beats.push_back(number);
              if (verbose) $display("elb_frame_model: lock at beat %0d", number);
            end
          end else begin
            s.state = elb_pkg::FRAME_SEARCH;
            s.agreements = 0;
          end
        end else if (sync) begin
          take_anchor();
        end
      end
      elb_pkg::FRAME_LOCKED: begin
        if (s.drop_pending && s.position % s.len_q == 0) begin
          s.drop_pending = 1'b0;
          s.state = elb_pkg::FRAME_SEARCH;
          s.agreements = 0;
          lose_lock(number, 1'b0);
          if (sync) s.ignored_pulses++;
        end else if (s.position == 0) begin
          if (!sync) begin
            lose_lock(number, 1'b1);
            s.state = elb_pkg::FRAME_SEARCH;
            s.agreements = 0;
          end
        end else if (sync) begin
          lose_lock(number, 1'b1);
          s.drop_pending = 1'b0;
          take_anchor();
        end
      end
      default: $error("elb_frame_model: bad state");
    endcase

    // A FRAME_CFG write landing on this beat. Written while LOCKED, lock holds until the next
    // block boundary. Otherwise the aligner is in SEARCH after this beat, which takes back a
    // lock that this beat declared.
    if (cfg_pending) begin
      cfg_pending = 1'b0;
      s.cfg_value = cfg_pending_value;
      if (prior_state == elb_pkg::FRAME_LOCKED && s.state == elb_pkg::FRAME_LOCKED) begin
        s.drop_pending = 1'b1;
      end else begin
        if (s.state == elb_pkg::FRAME_LOCKED) begin
          void'(lock_beats.pop_back());
          s.locks--;
        end
        s.state = elb_pkg::FRAME_SEARCH;
        s.agreements = 0;
      end
    end

    // Write side. A locked block boundary starts a block, eligible at a frame start or
    // after an admitted block of its frame. A start while an admitted block is still being
    // written is not eligible, is no drop, and bars the rest of its frame.
    if (s.block_open && number > s.block_end_beat) s.block_open = 1'b0;
    if (s.state == elb_pkg::FRAME_LOCKED && s.position % s.len_q == 0) begin
      if (s.position == 0) begin
        s.frame_serial++;
        s.frame_barred = 1'b0;
      end
      if (s.block_open) begin
        s.frame_barred = 1'b1;
        s.overlap_starts++;
        assumed_admitted[s.block_first_beat] = 1'b1;
        if (verbose)
          $display("elb_frame_model: block start at beat %0d inside the block of beat %0d, not eligible",
                   number, s.block_first_beat);
      end
    end
    if (s.state == elb_pkg::FRAME_LOCKED && s.position % s.len_q == 0 && !s.frame_barred) begin
      block.first_beat = number;
      block.length = s.len_q;
      block.frame = s.frame_serial;
      block.index = int'(s.position / s.len_q);
      block.epoch = s.epoch;
      block.cut = 1'b0;
      pending.push_back(block);
      s.blocks_total++;
      s.block_open = 1'b1;
      s.block_first_beat = number;
      s.block_end_beat = number + s.len_q - 1;
    end
  endfunction

  // The converter domain entered reset on edge `number`: beats still in the datapath never
  // reach the aligner, so their effects are taken back
  local function void lose_pipeline(longint unsigned number);
    longint unsigned target;
    if (number <= lag + 1) return;
    target = number - lag - 1;
    if (s.converter_resets != 0 && target < s.last_reset_beat) target = s.last_reset_beat;
    if (target + 1 >= number || !after_beat.exists(target)) return;
    s = after_beat[target];
    if (accepted_blocks > 0 && last_accepted_beat > target) replay_conflicts++;
    while (pending.size() > 0 && pending[pending.size()-1].first_beat > target)
    void'(pending.pop_back());
    while (lock_beats.size() > 0 && lock_beats[lock_beats.size()-1] > target)
    void'(lock_beats.pop_back());
    while (loss_beats.size() > 0 && loss_beats[loss_beats.size()-1] > target) begin
      void'(loss_beats.pop_back());
      void'(loss_alarm.pop_back());
    end
    for (longint unsigned n = target + 1; n < number; n++) after_beat[n] = s;
  endfunction

  // One beat, numbered by the adc_clk edge that sampled it, every beat in order; reset
  // is set for a beat sampled with adc_rst_n low
  function void beat(longint unsigned number, bit sync, bit reset = 1'b0);
    if (started && number != last_beat + 1)
      $error("elb_frame_model: beat %0d follows beat %0d", number, last_beat);
    started = 1'b1;
    last_beat = number;
    input_of[number] = {reset, sync};
    step(number, sync, reset);
    after_beat[number] = s;
    converter_resets = s.converter_resets;
    frame_alarms = s.frame_alarms;
    if (number >= HISTORY && after_beat.exists(number - HISTORY)) begin
      after_beat.delete(number - HISTORY);
      input_of.delete(number - HISTORY);
    end
  endfunction

  // A FRAME_CFG write that returned OKAY and landed on one edge in [low_edge, high_edge].
  // It acts on the beat sampled lag edges earlier: we apply it after that beat and replay
  // the beats after it. When a frame pulse or, while locked, a block boundary falls in the
  // beats between the earliest and the latest landing, the outcome depends on the edge and
  // the write counts as ambiguous: the stimulus must avoid that.
  function void cfg_write(bit [31:0] value, longint unsigned low_edge, longint unsigned high_edge);
    longint unsigned low;
    longint unsigned high;
    longint unsigned replay_end;
    longint unsigned first;
    longint unsigned period;
    longint unsigned position;
    bit locked_at_low;

    if (!cfg_legal(value)) begin
      $error("elb_frame_model: illegal FRAME_CFG 0x%08h given as landed", value);
      return;
    end
    if (!need_variant("a FRAME_CFG write")) return;
    if (high_edge < low_edge) high_edge = low_edge;
    if (low_edge < lag) begin
      $error("elb_frame_model: FRAME_CFG write landing on edge %0d, before any beat", low_edge);
      return;
    end
    low  = low_edge - lag;
    high = high_edge - lag;
    if (!started || low > last_beat) begin
      $error("elb_frame_model: FRAME_CFG write at beat %0d before the model saw it", low);
      return;
    end
    if (!after_beat.exists(low)) begin
      $error("elb_frame_model: FRAME_CFG write at beat %0d is older than the replay history", low);
      return;
    end

    if (verbose)
      $display("elb_frame_model: FRAME_CFG 0x%08h landed on edges %0d..%0d, acts on beats %0d..%0d",
               value, low_edge, high_edge, low, high);

    // Ambiguity of the landing edge
    locked_at_low = after_beat[low].state == elb_pkg::FRAME_LOCKED;
    period = longint'(after_beat[low].len_q) * longint'(after_beat[low].blocks_q);
    position = after_beat[low].position;
    for (longint unsigned n = low + 1; n <= high; n++) begin
      position = (position + 1 == period) ? 0 : position + 1;
      if ((input_of.exists(
              n
          ) && input_of[n] != 2'b00) ||
              (locked_at_low && position % after_beat[low].len_q == 0)) begin
        ambiguous_writes++;
        $error(
            "elb_frame_model: FRAME_CFG write landing in beats %0d..%0d has more than one outcome",
            low, high);
        break;
      end
    end

    // Roll back to the beat before the landing beat and replay it with the write inside
    replay_end = last_beat;
    first = after_beat.exists(low - 1) ? low : low + 1;
    s = after_beat[first-1];
    while (pending.size() > 0 && pending[pending.size()-1].first_beat >= first)
    void'(pending.pop_back());
    // A block already on the stream that started after the landing beat was judged
    // under the old assumption and cannot be taken back
    if (accepted_blocks > 0 && last_accepted_beat >= first) replay_conflicts++;
    while (lock_beats.size() > 0 && lock_beats[lock_beats.size()-1] >= first)
    void'(lock_beats.pop_back());
    while (loss_beats.size() > 0 && loss_beats[loss_beats.size()-1] >= first) begin
      void'(loss_beats.pop_back());
      void'(loss_alarm.pop_back());
    end

    if (first == low) begin
      cfg_pending = 1'b1;
      cfg_pending_value = value;
      step(low, input_of[low][0], input_of[low][1]);
    end
    // A landing beat in reset or before the aligner is live, or one the history no longer holds
    if (first != low || cfg_pending) begin
      cfg_pending = 1'b0;
      apply_cfg(value);
    end
    after_beat[low] = s;
    for (longint unsigned n = low + 1; n <= replay_end; n++) begin
      step(n, input_of[n][0], input_of[n][1]);
      after_beat[n] = s;
    end
    converter_resets = s.converter_resets;
    frame_alarms = s.frame_alarms;
  endfunction

  function bit locked();
    return s.state == elb_pkg::FRAME_LOCKED;
  endfunction


  // Last beat of the block in progress at the current beat, or the current beat
  function longint unsigned block_end();
    return s.block_open ? s.block_end_beat : last_beat;
  endfunction

  // FRAME_STATUS as the register shows it after the last beat
  function bit [31:0] frame_status();
    bit [31:0] value;
    value = '0;
    value[1:0] = s.state;
    value[4:2] = s.agreements[2:0];
    value[13:8] = s.len_q[5:0];
    value[31:16] = s.blocks_q[15:0];
    return value;
  endfunction

  // Stream side. A block on the stream is the oldest pending block, or the first block
  // of a later frame when the write side refused a block and gave up the rest of that
  // frame. After flush(), only a frame start at or after the flush beat may follow.
  function void candidates(ref elb_frame_block_t list[$], input int unsigned limit = 1_000_000);
    list.delete();
    for (int unsigned i = 0; i < pending.size() && list.size() < limit; i++) begin
      if (flush_open && flush_keeps_head && i == 0 && pending[0].first_beat < flush_from_beat) begin
        list.push_back(pending[0]);
      end else if (flush_open) begin
        if (pending[i].index == 0 && pending[i].first_beat >= flush_from_beat &&
            pending[i].epoch >= flush_epoch)
          list.push_back(pending[i]);
      end else if (i == 0 || pending[i].index == 0) begin
        list.push_back(pending[i]);
      end
    end
  endfunction

  local function void skip_oldest();
    int unsigned epoch;
    epoch = pending[0].epoch;
    if (verbose)
      $display(
          "elb_frame_model: %s block at beat %0d (frame %0d, block %0d, L %0d)",
          flush_open ? "flushed" : "skipped",
          pending[0].first_beat,
          pending[0].frame,
          pending[0].index,
          pending[0].length
      );
    if (flush_open) begin
      flushed_blocks++;
      if (!flushed_any || pending[0].frame != last_flushed_frame) begin
        flushed_frames++;
        if (!flushed_frames_of.exists(epoch)) flushed_frames_of[epoch] = 0;
        flushed_frames_of[epoch]++;
      end
      flushed_any = 1'b1;
      last_flushed_frame = pending[0].frame;
    end else begin
      if (assumed_admitted.exists(pending[0].first_beat)) overlap_conflicts++;
      skipped_blocks++;
      if (!skipped_any || pending[0].frame != last_skipped_frame) begin
        skipped_frames++;
        if (!skipped_frames_of.exists(epoch)) skipped_frames_of[epoch] = 0;
        skipped_frames_of[epoch]++;
      end
      skipped_any = 1'b1;
      last_skipped_frame = pending[0].frame;
    end
    void'(pending.pop_front());
  endfunction

  // DROP_COUNT restarts with the converter domain, so only blocks of the current epoch
  // count. Blocks lost to a system reset flush may also have been refused before it, so
  // the register may lie anywhere in [low, high].
  function void drop_count_range(output int unsigned low, output int unsigned high);
    low  = skipped_frames_of.exists(s.epoch) ? skipped_frames_of[s.epoch] : 0;
    high = low + (flushed_frames_of.exists(s.epoch) ? flushed_frames_of[s.epoch] : 0);
    if (low > 65535) low = 65535;
    if (high > 65535) high = 65535;
  endfunction

  // The stream started a block at first_beat; returns 0 when no legal order gives it
  function bit accept(longint unsigned first_beat, output elb_frame_block_t block);
    elb_frame_block_t list[$];
    bit found;

    candidates(list, pending.size() + 1);
    found = 1'b0;
    foreach (list[i]) if (list[i].first_beat == first_beat) found = 1'b1;
    if (!found) begin
      order_errors++;
      block = '{default: 0};
      return 1'b0;
    end
    while (pending.size() > 0 && pending[0].first_beat != first_beat) skip_oldest();
    block = pending.pop_front();
    if (flush_open && flush_keeps_head && block.first_beat < flush_from_beat) begin
      // The beat on the stream when the converter reset came stays until taken, and the
      // rest of its block is discarded, so the block may end early
      block.cut = 1'b1;
      flush_keeps_head = 1'b0;
      accepted_blocks++;
      last_accepted_beat = first_beat;
      return 1'b1;
    end
    if (verbose)
      $display(
          "elb_frame_model: stream block at beat %0d (frame %0d, block %0d)",
          block.first_beat,
          block.frame,
          block.index
      );
    accepted_blocks++;
    last_accepted_beat = first_beat;
    if (flush_open) begin
      flush_beats.push_back(flush_from_beat);
      resume_beats.push_back(first_beat);
    end
    flush_open = 1'b0;
    return 1'b1;
  endfunction

  // The FIFO was emptied by a reset, and from_beat is the oldest beat that reached the
  // write side after it. After a system reset tvalid is low, so no block from before it
  // may follow.
  function void flush(longint unsigned from_beat);
    flush_keeps_head = 1'b0;
    open_flush(from_beat);
  endfunction

  local function void open_flush(longint unsigned from_beat);
    flush_open = 1'b1;
    flush_from_beat = from_beat;
    flush_epoch = s.epoch;
  endfunction

  // Blocks refused for lack of room: one per frame that lost blocks, since the refused
  // block ends its frame's writing
  function int unsigned expected_drop_count();
    return skipped_frames > 65535 ? 65535 : skipped_frames;
  endfunction

  // At the end, with the stream drained: every block still pending is a skip, which is
  // always a tail of its frame and so legal, or was lost with the FIFO when it started
  // before an open flush. Fails on an order error or an undefined case.
  function bit finish(output string why);
    why = "";
    while (pending.size() > 0) begin
      if (flush_open && pending[0].first_beat >= flush_from_beat) flush_open = 1'b0;
      skip_oldest();
    end
    if (overlap_conflicts != 0)
      why = $sformatf(
          "%0d blocks the model took as admitted (a later start overlapped them) were refused",
          overlap_conflicts);
    else if (ambiguous_writes != 0)
      why = $sformatf("%0d FRAME_CFG writes had more than one outcome", ambiguous_writes);
    else if (replay_conflicts != 0)
      why = $sformatf("%0d blocks were on the stream before a FRAME_CFG replay", replay_conflicts);
    else if (order_errors != 0)
      why = $sformatf("%0d stream blocks were not a legal next block", order_errors);
    return why == "";
  endfunction

  function string summary();
    return $sformatf(
        "framing: %0d blocks expected, %0d on stream, %0d skipped in %0d frames, %0d flushed, locks %0d, losses %0d, frame alarms %0d, overlapped starts %0d, release pulses %0d",
        s.blocks_total,
        accepted_blocks,
        skipped_blocks,
        skipped_frames,
        flushed_blocks,
        s.locks,
        s.losses,
        s.frame_alarms,
        s.overlap_starts,
        s.release_pulses
    );
  endfunction

endclass

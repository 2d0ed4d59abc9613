// Stream scoreboard: block order from the framing model, beat values from the datapath model

class elb_scoreboard;

  elb_tb_cfg cfg;
  elb_conv_model conv;
  elb_ref_model dp;
  elb_frame_model frame;

  // Set when no block may be refused, so every expected block must arrive
  bit drops_forbidden;

  // Observed output by beat number
  tb_out_beat_t observed[longint unsigned];

  // Counters
  int unsigned errors;
  int unsigned blocks_started;
  int unsigned blocks_unidentified;
  int unsigned blocks_cut;
  int unsigned blocks_missing;
  longint unsigned beats_compared;
  longint unsigned beats_wrong;
  int unsigned max_reports;

  // Break marks: the block last taken from the stream, and whether a system reset came after it
  bit have_previous;
  elb_frame_block_t previous_block;
  bit sys_reset_since;
  int unsigned marks_expected;
  int unsigned marks_seen;
  int unsigned marks_wrong;
  int unsigned unmarked_blocks;
  int unsigned marks_after_lock;
  int unsigned marks_after_gap;
  int unsigned marks_after_adc_reset;
  int unsigned marks_after_sys_reset;

  // Causes of a break mark, sampled per marked block: 0 first block, 1 a gap in the beats,
  // 2 converter reset, 3 system reset
  covergroup break_cg with function sample (int unsigned cause);
    cause_cp: coverpoint cause {bins first = {0}; bins gap = {1}; bins adc_reset = {2};
                                bins sys_reset = {3};}
  endgroup

  function new(elb_tb_cfg cfg, elb_conv_model conv, elb_ref_model dp, elb_frame_model frame);
    this.cfg = cfg;
    this.conv = conv;
    this.dp = dp;
    this.frame = frame;
    drops_forbidden = 1'b1;
    max_reports = 10;
    errors = 0;
    blocks_started = 0;
    blocks_unidentified = 0;
    blocks_cut = 0;
    blocks_missing = 0;
    beats_compared = 0;
    beats_wrong = 0;
    have_previous = 1'b0;
    sys_reset_since = 1'b0;
    marks_expected = 0;
    marks_seen = 0;
    marks_wrong = 0;
    unmarked_blocks = 0;
    marks_after_lock = 0;
    marks_after_gap = 0;
    marks_after_adc_reset = 0;
    marks_after_sys_reset = 0;
    break_cg = new();
  endfunction

  function void fail(string msg);
    errors++;
    if (errors <= max_reports) $error("elb_scoreboard: %s", msg);
    else if (errors == max_reports + 1) $error("elb_scoreboard: further errors not shown");
  endfunction

  // A coefficient word written over APB; the access ran from t_start to t_end
  function void expect_coef_write(int unsigned word, bit [31:0] value, realtime t_start,
                                  realtime t_end);
    dp.add_write(word, value, t_start, t_end);
  endfunction

  // A beat against the model, trying every switch beat still open around it
  function bit loose_match(longint unsigned beat, tb_out_beat_t data);
    int open_event;
    longint unsigned first;
    longint unsigned last;
    bit found;
    if (!dp.can_predict(beat)) return 1'b0;
    open_event = -1;
    foreach (dp.events[j]) begin
      if (dp.events[j].resolved) continue;
      dp.affected_range(j, first, last);
      if (beat >= first && beat <= last) begin
        open_event = j;
        break;
      end
    end
    if (open_event < 0) return dp.predict(beat) == data;
    found = 1'b0;
    for (longint unsigned s = dp.events[open_event].low; s <= dp.events[open_event].high; s++) begin
      dp.events[open_event].switch_beat = s;
      dp.events[open_event].resolved = 1'b1;
      if (dp.predict(beat) == data) found = 1'b1;
      dp.events[open_event].resolved = 1'b0;
      if (found) break;
    end
    dp.events[open_event].switch_beat = dp.events[open_event].low;
    return found;
  endfunction

  // tuser seen: find which legal next block this is from its first beat's data
  function void block_started(elb_axis_block block);
    elb_frame_block_t list[$];
    elb_frame_block_t taken;
    int pick;
    blocks_started++;
    frame.candidates(list);
    if (list.size() == 0) begin
      fail($sformatf("stream block %0d starts with no block expected", blocks_started));
      return;
    end
    pick = -1;
    foreach (list[i]) begin
      if (loose_match(list[i].first_beat, block.data[0])) begin
        pick = i;
        break;
      end
    end
    if (pick < 0) begin
      // Take the oldest and let the beat compare show what differs
      blocks_unidentified++;
      pick = 0;
    end
    if (!frame.accept(list[pick].first_beat, taken)) begin
      fail($sformatf("stream block at beat %0d is not a legal next block", list[pick].first_beat));
      return;
    end
    block.matched = 1'b1;
    block.frame_block = taken;
    block.resets_at_start = frame.converter_resets;
    check_break(block, taken);
  endfunction

  // A block carries the break mark exactly when its first beat does not follow the last beat of
  // the block before it on the stream: the first block, one after a gap (lock regained, a block
  // refused), one of a newer converter epoch, and the first after a system reset
  function void check_break(elb_axis_block block, elb_frame_block_t taken);
    bit expected;
    int unsigned cause;
    expected = 1'b1;
    cause = 0;
    if (have_previous) begin
      if (taken.epoch != previous_block.epoch) cause = 2;
      else if (sys_reset_since) cause = 3;
      else if (taken.first_beat != previous_block.first_beat + previous_block.length) cause = 1;
      else expected = 1'b0;
    end
    if (expected) begin
      marks_expected++;
      break_cg.sample(cause);
      case (cause)
        0: marks_after_lock++;
        1: marks_after_gap++;
        2: marks_after_adc_reset++;
        default: marks_after_sys_reset++;
      endcase
    end else begin
      unmarked_blocks++;
    end
    if (block.has_break) marks_seen++;
    if (block.has_break != expected) begin
      marks_wrong++;
      fail($sformatf("block at beat %0d has break mark %0b, expected %0b (%s)", taken.first_beat,
                     block.has_break, expected,
                     !have_previous ? "first block" : $sformatf(
                     "previous block at beat %0d, L %0d, epoch %0d; this epoch %0d; system reset between %0b",
                     previous_block.first_beat, previous_block.length, previous_block.epoch,
                     taken.epoch, sys_reset_since)));
    end
    have_previous = 1'b1;
    previous_block = taken;
    sys_reset_since = 1'b0;
  endfunction

  // Block ended by tlast, by the next tuser or by a system reset
  function void block_closed(elb_axis_block block);
    longint unsigned beat;
    bit may_cut;
    if (!block.has_tuser) begin
      fail($sformatf("%0d stream beats outside any block", block.data.size()));
      return;
    end
    if (!block.matched) return;
    may_cut = block.cut_by_reset || block.frame_block.cut || frame.converter_resets != block.resets_at_start;
    if (block.data.size() > block.frame_block.length) begin
      fail($sformatf(
           "block at beat %0d has %0d beats, L = %0d",
           block.frame_block.first_beat,
           block.data.size(),
           block.frame_block.length
           ));
    end else if (block.data.size() < block.frame_block.length || !block.has_tlast) begin
      if (may_cut && !block.has_tlast) blocks_cut++;
      else
        fail($sformatf(
             "block at beat %0d ends after %0d of %0d beats, tlast %0b",
             block.frame_block.first_beat,
             block.data.size(),
             block.frame_block.length,
             block.has_tlast
             ));
    end
    foreach (block.data[j]) begin
      beat = block.frame_block.first_beat + j;
      if (observed.exists(beat)) fail($sformatf("beat %0d seen twice", beat));
      observed[beat] = block.data[j];
    end
  endfunction

  // System reset: the FIFO is emptied. The datapath keeps running, so the beats already in
  // it reach the write side after a short reset has ended, and a frame start sampled up to
  // latency - 1 edges before the reset may be the first block written afterwards.
  function void stream_reset();
    longint unsigned in_flight;
    in_flight = longint'(cfg.latency() - 1);
    sys_reset_since = 1'b1;
    frame.flush(conv.vif.edge_count > in_flight ? conv.vif.edge_count - in_flight : 0);
  endfunction

  local function string lane_diff(tb_out_beat_t seen, tb_out_beat_t expected);
    string text;
    text = "";
    for (int i = 0; i < LANES; i++) begin
      if (seen[OUT_W*i+:OUT_W] != expected[OUT_W*i+:OUT_W])
        text = {
          text,
          $sformatf(
              " lane %0d seen %0d expected %0d;",
              i,
              sign_extend(
                  seen[OUT_W*i+:OUT_W], OUT_W
              ),
              sign_extend(
                  expected[OUT_W*i+:OUT_W], OUT_W
              )
          )
        };
    end
    return text;
  endfunction

  // End of test, with the stream drained. Blocks ending within drain_beats of the
  // last input beat may still be in flight and are not required.
  function int unsigned finish(longint unsigned end_beat);
    longint unsigned cutoff;
    string why;
    tb_out_beat_t model;

    cutoff = end_beat > cfg.drain_beats ? end_beat - cfg.drain_beats : 0;
    blocks_missing = 0;
    foreach (frame.pending[i]) begin
      if (frame.pending[i].first_beat + frame.pending[i].length <= cutoff) blocks_missing++;
    end
    if (drops_forbidden) begin
      if (blocks_missing != 0)
        fail($sformatf("%0d expected blocks never reached the stream", blocks_missing));
      if (frame.skipped_blocks != 0)
        fail($sformatf("%0d blocks were skipped with drops forbidden", frame.skipped_blocks));
    end
    if (blocks_unidentified != 0)
      fail($sformatf("%0d stream blocks matched no candidate's first beat", blocks_unidentified));
    if (!frame.finish(why)) fail($sformatf("framing: %s", why));

    // Coefficient switches, then every beat
    if (dp.resolve(observed) != 0)
      fail($sformatf("%0d coefficient writes have no consistent switch beat", dp.unresolvable));
    beats_compared = 0;
    beats_wrong = 0;
    foreach (observed[n]) begin
      if (!dp.can_predict(n)) begin
        fail($sformatf("beat %0d cannot be predicted", n));
        continue;
      end
      model = dp.predict(n);
      beats_compared++;
      if (model != observed[n]) begin
        beats_wrong++;
        fail($sformatf("beat %0d:%s", n, lane_diff(observed[n], model)));
      end
    end
    return errors;
  endfunction

  function string summary();
    return $sformatf(
        "blocks on stream %0d, unidentified %0d, cut %0d, missing %0d; break marks seen %0d, expected %0d (first %0d, gap %0d, converter reset %0d, system reset %0d), wrong %0d, unmarked blocks %0d; beats compared %0d, wrong %0d; switches unique %0d, ambiguous %0d, unconstrained %0d, failed %0d; %s",
        blocks_started,
        blocks_unidentified,
        blocks_cut,
        blocks_missing,
        marks_seen,
        marks_expected,
        marks_after_lock,
        marks_after_gap,
        marks_after_adc_reset,
        marks_after_sys_reset,
        marks_wrong,
        unmarked_blocks,
        beats_compared,
        beats_wrong,
        dp.unique_switches,
        dp.ambiguous_switches,
        dp.unconstrained_switches,
        dp.unresolvable,
        frame.summary()
    );
  endfunction

endclass

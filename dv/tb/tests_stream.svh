// Stream tests: framing, block admission, backpressure and frame pulse faults

// Shared helpers, also used by the reset and upset tests

// Converter clock stop, applied by a tap bound into the testbench top (tests_upset.svh):
// the clock is held low from just after a falling edge until released
bit stream_tb_clock_stop;
int unsigned stream_tb_clock_changes;
event stream_tb_clock_change;

task automatic stream_tb_adc_clock_hold(elb_env env, bit stop);
  int unsigned changes_at_call;
  changes_at_call = stream_tb_clock_changes;
  stream_tb_clock_stop = stop;
  ->stream_tb_clock_change;
  for (int unsigned steps = 0; steps < 100 && stream_tb_clock_changes == changes_at_call; steps++) #1ns;
  if (stream_tb_clock_changes == changes_at_call) env.fail("stream: converter clock tap did not answer");
endtask

// tready held high or low, or random, always changed just after a clock edge
function automatic void stream_tb_ready(elb_env env, int unsigned percent);
  env.axis.ready_mode = READY_RANDOM;
  env.axis.ready_percent = percent;
endfunction

task automatic stream_tb_wait_beat(elb_env env, longint unsigned beat);
  while (env.conv.next_beat() < beat) @(posedge env.adc_vif.clk);
endtask

// FRAME_CFG over APB; an accepted write goes to the framing model with its landing window
task automatic stream_tb_write_frame_cfg(elb_env env, int unsigned len, int unsigned blocks,
                                    output bit slverr);
  bit [31:0] value;
  elb_apb_access_t item;
  longint unsigned low;
  longint unsigned high;
  value = elb_frame_model::cfg_pack(len, blocks);
  env.apb.write(REG_FRAME_CFG, value, slverr);
  item = env.apb.last();
  if (item.aborted || item.timed_out) begin
    slverr = 1'b1;
    return;
  end
  if (!slverr) begin
    low  = env.conv.first_edge_after(item.start_time);
    high = env.conv.last_edge_before(item.ready_time);
    env.frame_model.cfg_write(value, low, high);
  end
endtask

task automatic stream_tb_read(elb_env env, bit [APB_ADDR_W-1:0] addr, output bit [31:0] data);
  bit slverr;
  env.apb.read(addr, data, slverr);
  if (slverr) env.fail($sformatf("stream: read of 0x%03h returned pslverr", addr));
endtask

// The converter side may still be linking up after a reset, when PSLVERR is legal
task automatic stream_tb_write_frame_cfg_retry(elb_env env, int unsigned len, int unsigned blocks);
  bit slverr;
  bit [31:0] value;
  slverr = 1'b1;
  for (int unsigned attempt = 0; attempt < 8 && slverr; attempt++) begin
    stream_tb_write_frame_cfg(env, len, blocks, slverr);
    if (slverr) env.wait_adc(64);
  end
  if (slverr) env.fail("stream: FRAME_CFG write refused long after reset");

  // A write that returned OKAY has landed
  env.apb.read(REG_FRAME_CFG, value, slverr);
  if (slverr || value !== elb_frame_model::cfg_pack(len, blocks))
    env.fail($sformatf(
             "stream: FRAME_CFG reads 0x%08h (pslverr %0b) after an OKAY write of 0x%08h",
             value,
             slverr,
             elb_frame_model::cfg_pack(
                 len, blocks
             )
             ));
endtask

// Gain, offset and skew away from identity, so every fraction bit of the output moves
task automatic stream_tb_random_coefs(elb_env env);
  bit slverr;
  bit [31:0] value;
  bit [APB_ADDR_W-1:0] addr;
  int unsigned words;
  words = env.cfg.is_gos() ? 3 * SUBADCS : 2 * SUBADCS;
  for (int unsigned word = 0; word < words; word++) begin
    case (word / SUBADCS)
      0: begin
        do value = $urandom_range(int'(GAIN_MAX), int'(GAIN_MIN));
        while (value == GAIN_ONE);
      end
      1: begin
        do value = 32'($urandom_range(2 * OFFSET_MAX) - OFFSET_MAX);
        while (value == 0);
      end
      default: begin
        do value = 32'($urandom_range(2 * SKEW_MAX) - SKEW_MAX);
        while (value == 0);
      end
    endcase
    addr = REG_CONV_BASE + APB_ADDR_W'(4 * word);
    slverr = 1'b1;
    for (int unsigned attempt = 0; attempt < 8 && slverr; attempt++) begin
      env.write_reg(addr, value, slverr);
      if (slverr) env.wait_adc(64);
    end
    if (slverr) env.fail($sformatf("stream: write of 0x%08h to 0x%03h refused", value, addr));
  end
endtask

// Random samples make every beat tell its own number
task automatic stream_tb_setup(elb_env env, int unsigned len, int unsigned blocks,
                               bit random_coefs = 1'b0);
  bit slverr;
  env.frame_model.set_variant(env.cfg.is_gos());
  env.conv.source = SRC_RANDOM;
  env.power_up();
  env.cfg.block_len = len;
  env.cfg.blocks_per_frame = blocks;
  if (elb_frame_model::cfg_pack(len, blocks) != FRAME_CFG_RESET)
    stream_tb_write_frame_cfg_retry(env, len, blocks);
  if (random_coefs) stream_tb_random_coefs(env);
endtask

// Starts a regular pulse train a little ahead of the converter
function automatic longint unsigned stream_tb_start_train(elb_env env, longint unsigned period);
  longint unsigned first;
  first = env.conv.next_beat() + 8 + longint'($urandom_range(int'(period)));
  env.conv.set_sync_train(first, period);
  return first;
endfunction

// Waits until the framing model has declared lock, or fails after the given beats
task automatic stream_tb_wait_lock(elb_env env, longint unsigned beats);
  longint unsigned limit;
  limit = env.conv.next_beat() + beats;
  while (!env.frame_model.locked() && env.conv.next_beat() < limit) @(posedge env.adc_vif.clk);
  if (!env.frame_model.locked()) env.fail("stream: the framing model never locked; stimulus error");
endtask

// Waits until the last beat fed to the framing model sits at the given offset in its
// block while locked
task automatic stream_tb_wait_block_offset(elb_env env, int unsigned offset, longint unsigned beats);
  longint unsigned limit;
  limit = env.conv.next_beat() + beats;
  while (env.conv.next_beat() < limit) begin
    @(posedge env.adc_vif.clk);
    #1;
    if (env.frame_model.locked() && env.frame_model.s.position % env.frame_model.s.len_q == offset)
      return;
  end
  env.fail("stream: no locked block offset reached; stimulus error");
endtask

// Counts cycles with tvalid low in_block a block while tready is high
class stream_tb_bubble_watch;
  virtual elb_axis_if vif;
  int unsigned bubbles;
  bit enable;

  function new(virtual elb_axis_if vif);
    this.vif = vif;
    bubbles  = 0;
    enable   = 1'b1;
  endfunction

  task run();
    bit in_block;
    in_block = 1'b0;
    forever begin
      @(vif.mon_cb);
      if (vif.mon_cb.rst_n !== 1'b1) begin
        in_block = 1'b0;
      end else if (vif.mon_cb.tvalid === 1'b1 && vif.mon_cb.tready === 1'b1) begin
        if (vif.mon_cb.tuser[TB_TUSER_START] === 1'b1) in_block = 1'b1;
        if (vif.mon_cb.tlast === 1'b1) in_block = 1'b0;
      end else if (in_block && enable && vif.mon_cb.tready === 1'b1) begin
        bubbles++;
      end
    end
  endtask
endclass

// Alarm bits against the models: overflow when blocks were refused, frame when the
// model lost lock to a pulse, underflow only where the test stopped the converter clock
task automatic stream_tb_check_alarms(elb_env env, bit expect_overflow, bit expect_frame, string when,
                                 bit expect_underflow = 1'b0);
  bit [31:0] alarm;
  bit [31:0] status;
  stream_tb_read(env, REG_ALARM, alarm);
  status = env.sys_vif.status;
  if (alarm[ALARM_OVERFLOW] !== expect_overflow)
    env.fail(
        $sformatf(
        "stream: %s: ALARM overflow %0b, expected %0b", when, alarm[ALARM_OVERFLOW], expect_overflow
        ));
  if (alarm[ALARM_FRAME] !== expect_frame)
    env.fail($sformatf(
             "stream: %s: ALARM frame %0b, expected %0b", when, alarm[ALARM_FRAME], expect_frame));
  if (alarm[ALARM_UNDERFLOW] !== expect_underflow)
    env.fail($sformatf(
             "stream: %s: ALARM underflow %0b, expected %0b", when, alarm[ALARM_UNDERFLOW],
             expect_underflow));
  if (status[STATUS_OVERFLOW] !== alarm[ALARM_OVERFLOW] ||
      status[STATUS_UNDERFLOW] !== alarm[ALARM_UNDERFLOW])
    env.fail($sformatf("stream: %s: status 0x%08h disagrees with ALARM 0x%08h", when, status, alarm));
endtask

// End of a stream test: stop the pulses so lock drops, drain, then check the stream,
// DROP_COUNT and the alarms against the models. After a reset the overflow alarm may
// hold a drop that the model counted as lost to the reset, so a reset test leaves it out.
task automatic stream_tb_finish(elb_env env, bit check_overflow = 1'b1, bit expect_underflow = 1'b0);
  bit [31:0] drops;
  bit [31:0] status;
  bit [31:0] alarm;
  int unsigned low;
  int unsigned high;
  longint unsigned period;

  period = longint'(env.frame_model.s.len_q) * longint'(env.frame_model.s.blocks_q);
  env.conv.sync_enable = 1'b0;
  env.conv.sync_extra.delete();
  env.wait_adc(int'(period) + 2 * BLOCK_LEN_MAX + 16);
  stream_tb_ready(env, 100);
  env.drain(400);
  env.wait_sys(64);

  void'(env.check_stream());
  env.frame_model.drop_count_range(low, high);
  stream_tb_read(env, REG_DROP_COUNT, drops);
  if (drops < low || drops > high)
    env.fail($sformatf("stream: DROP_COUNT %0d, model expects %0d..%0d", drops, low, high));
  if (check_overflow) begin
    stream_tb_check_alarms(env, env.frame_model.skipped_frames != 0, env.frame_model.frame_alarms != 0,
                      "end of test", expect_underflow);
  end else begin
    stream_tb_read(env, REG_ALARM, alarm);
    if (alarm[ALARM_UNDERFLOW] !== expect_underflow)
      env.fail($sformatf("stream: end of test: ALARM underflow %0b, expected %0b",
                         alarm[ALARM_UNDERFLOW], expect_underflow));
    if (alarm[ALARM_FRAME] !== 1'b1)
      env.fail("stream: end of test: ALARM frame not set by the lost pulse");
  end
  status = env.sys_vif.status;
  if (status[STATUS_LEVEL_LSB+:STATUS_LEVEL_W] != 0)
    env.fail($sformatf(
             "stream: FIFO level %0d after the drain", status[STATUS_LEVEL_LSB+:STATUS_LEVEL_W]));
  $display("stream: DROP_COUNT %0d, %s", drops, env.frame_model.summary());
endtask

// Random tready over a random legal framing
task automatic stream_random_ready(elb_env env);
  int unsigned len;
  int unsigned blocks;
  len = $urandom_range(BLOCK_LEN_MAX, 2);
  blocks = $urandom_range(4, 1);
  $display("stream: L %0d, M %0d", len, blocks);
  stream_tb_setup(env, len, blocks, 1'b1);
  env.sb.drops_forbidden = 1'b0;
  env.axis.ready_mode = READY_RANDOM;
  env.axis.ready_percent = $urandom_range(95, 70);
  void'(stream_tb_start_train(env, len * blocks));
  stream_tb_wait_lock(env, 8 * len * blocks + 64);
  env.wait_adc(3000);
  env.axis.ready_mode = READY_BURSTS;
  env.axis.burst_on_max = 60;
  env.axis.burst_off_max = 40;
  env.wait_adc(2000);
  stream_tb_finish(env);
endtask

// Full rate at the longest and shortest block: no drop, no bubble in_block a block
task automatic stream_full_rate(elb_env env, int unsigned len, int unsigned blocks);
  stream_tb_bubble_watch watch;
  watch = new(env.axis_vif);
  stream_tb_setup(env, len, blocks, 1'b1);
  env.sb.drops_forbidden = 1'b1;
  stream_tb_ready(env, 100);
  fork
    watch.run();
  join_none
  void'(stream_tb_start_train(env, len * blocks));
  stream_tb_wait_lock(env, 8 * len * blocks + 64);
  env.wait_adc(4000);
  stream_tb_check_alarms(env, 1'b0, 1'b0, "full rate, before the pulses stop");
  stream_tb_finish(env);
  watch.enable = 1'b0;
  if (watch.bubbles != 0)
    env.fail($sformatf("stream: %0d cycles without tvalid in_block a block", watch.bubbles));
  if (env.frame_model.accepted_blocks < 20)
    env.fail($sformatf("stream: only %0d blocks on the stream", env.frame_model.accepted_blocks));
endtask

// A long stall fills the FIFO: whole blocks dropped, overflow sticky, resume at a frame start
task automatic stream_backpressure(elb_env env);
  bit [31:0] status;
  stream_tb_setup(env, 8, 4, 1'b1);
  env.sb.drops_forbidden = 1'b0;
  stream_tb_ready(env, 100);
  void'(stream_tb_start_train(env, 32));
  stream_tb_wait_lock(env, 400);
  env.wait_adc(400);
  stream_tb_check_alarms(env, 1'b0, 1'b0, "before the stall");

  stream_tb_ready(env, 0);
  env.wait_sys(3000);
  stream_tb_ready(env, 100);
  env.wait_adc(1500);

  // Overflow stays set with the stream flowing again
  stream_tb_check_alarms(env, 1'b1, 1'b0, "after the stall");
  status = env.sys_vif.status;
  if (status[STATUS_OVERFLOW] !== 1'b1) env.fail("stream: status overflow bit not sticky");

  env.axis.ready_mode = READY_BURSTS;
  env.axis.burst_on_max = 20;
  env.axis.burst_off_max = 60;
  env.wait_adc(3000);
  stream_tb_finish(env);
  if (env.frame_model.skipped_frames == 0) env.fail("stream: the stall dropped no block");
endtask

// Frame pulses that jitter by one beat, go missing, or arrive extra in mid-block
task automatic stream_sync_faults(elb_env env);
  longint unsigned period;
  longint unsigned first;
  longint unsigned boundary;
  int unsigned len;
  int unsigned kind;
  len = 4;
  period = 16;
  stream_tb_setup(env, len, 4, 1'b1);
  env.sb.drops_forbidden = 1'b0;
  env.axis.ready_mode = READY_RANDOM;
  env.axis.ready_percent = 95;
  first = stream_tb_start_train(env, period);
  stream_tb_wait_lock(env, 200);

  for (int unsigned round = 0; round < 12; round++) begin
    env.wait_adc(int'(period) * 3);
    boundary = env.conv.next_beat() + 2 * period;
    boundary = boundary - (boundary - env.conv.sync_first) % period;
    kind = round % 6;
    case (kind)
      0: begin
        env.conv.sync_suppress[boundary] = 1'b1;
        env.conv.sync_extra[boundary+1]  = 1'b1;
      end
      1: begin
        env.conv.sync_suppress[boundary] = 1'b1;
        env.conv.sync_extra[boundary-1]  = 1'b1;
      end
      2: env.conv.sync_suppress[boundary] = 1'b1;
      3: env.conv.sync_extra[boundary+len/2+1] = 1'b1;
      4: env.conv.sync_extra[boundary+len] = 1'b1;
      default: begin
        // the whole train moves by one beat
        stream_tb_wait_beat(env, boundary - 4);
        env.conv.set_sync_train(boundary + 1, period);
      end
    endcase
    $display("stream: pulse fault %0d at beat %0d", kind, boundary);
    // Lock must come back: four more frames after the last anchor
    env.wait_adc(int'(period) * 8);
    stream_tb_wait_lock(env, period * 8);
  end
  stream_tb_finish(env);
  if (env.frame_model.frame_alarms < 12)
    env.fail(
        $sformatf(
        "stream: only %0d frame alarms in the model; stimulus error", env.frame_model.frame_alarms));
endtask

// Loss of lock and realignment on a block boundary in_block a frame
task automatic stream_realign(elb_env env);
  longint unsigned period;
  longint unsigned boundary;
  int unsigned len;
  len = 8;
  period = 24;
  stream_tb_setup(env, len, 3, 1'b1);
  env.sb.drops_forbidden = 1'b1;
  stream_tb_ready(env, 100);
  void'(stream_tb_start_train(env, period));
  stream_tb_wait_lock(env, 200);

  // The train moves forward to the second block boundary of a frame: the frame boundary
  // sees no pulse, lock drops there, and the new phase is anchored one block later
  env.wait_adc(int'(period) * 3);
  boundary = env.conv.next_beat() + 2 * period;
  boundary = boundary - (boundary - env.conv.sync_first) % period;
  stream_tb_wait_beat(env, boundary - period + 2);
  env.conv.set_sync_train(boundary + len, period);
  env.wait_adc(int'(period) * 8);
  stream_tb_wait_lock(env, period * 8);

  // The train moves back to a block boundary in_block the current frame: a moved pulse, and
  // the block that would start on it is not written
  env.wait_adc(int'(period) * 3);
  boundary = env.conv.next_beat() + 2 * period;
  boundary = boundary - (boundary - env.conv.sync_first) % period;
  stream_tb_wait_beat(env, boundary - period + 2);
  env.conv.set_sync_train(boundary + len, period);
  env.conv.sync_extra[boundary-period+len] = 1'b1;
  env.wait_adc(int'(period) * 8);
  stream_tb_wait_lock(env, period * 8);
  env.wait_adc(int'(period) * 4);
  stream_tb_finish(env);
  if (env.frame_model.lock_beats.size() < 3)
    env.fail($sformatf(
             "stream: %0d locks in the model; stimulus error", env.frame_model.lock_beats.size()));
endtask

// FRAME_CFG written in mid-block while locked and under backpressure, then in CONFIRM
task automatic stream_cfg_midblock(elb_env env, bit backpressure);
  bit slverr;
  int unsigned len;
  int unsigned blocks;
  longint unsigned period;
  int unsigned lens[4];
  int unsigned counts[4];
  longint unsigned anchor;
  lens   = '{24, 32, 20, 16};
  counts = '{3, 1, 2, 4};
  stream_tb_setup(env, 16, 2, 1'b1);
  env.sb.drops_forbidden = !backpressure;
  if (backpressure) env.axis.ready_mode = READY_BURSTS;
  else stream_tb_ready(env, 100);
  env.axis.burst_on_max  = 30;
  env.axis.burst_off_max = 30;
  void'(stream_tb_start_train(env, 32));
  stream_tb_wait_lock(env, 300);

  foreach (lens[i]) begin
    env.wait_adc(200);
    // The write acts lag beats behind its landing edge, so start it lag beats into the
    // block to have it act a few beats after the block start
    stream_tb_wait_block_offset(env, env.frame_model.lag + 1, 400);
    len = lens[i];
    blocks = counts[i];
    stream_tb_write_frame_cfg(env, len, blocks, slverr);
    if (slverr) env.fail("stream: FRAME_CFG write refused while locked");
    $display("stream: FRAME_CFG L %0d M %0d written while locked", len, blocks);

    // New train once the current block has ended
    period = len * blocks;
    stream_tb_wait_beat(env, env.frame_model.block_end() + 4);
    void'(stream_tb_start_train(env, period));
    stream_tb_wait_lock(env, 8 * period + 64);
  end

  // The train jumps (a moved pulse), and the same FRAME_CFG written in CONFIRM, away
  // from any pulse, restarts the agreement count, so lock comes one frame later
  env.wait_adc(100);
  anchor = env.conv.next_beat() + 8 + 32;
  env.conv.set_sync_train(anchor, 64);
  stream_tb_wait_beat(env, anchor + 24);
  stream_tb_write_frame_cfg(env, 16, 4, slverr);
  if (slverr) env.fail("stream: FRAME_CFG write refused in CONFIRM");
  stream_tb_wait_lock(env, 8 * 64 + 64);
  if (env.frame_model.lock_beats.size() > 0 &&
      env.frame_model.lock_beats[env.frame_model.lock_beats.size()-1] != anchor + 5 * 64)
    env.fail("stream: the model did not restart the count; stimulus error");
  env.wait_adc(400);
  stream_tb_finish(env);
endtask

// A pulse train at a multiple of the programmed period misses every other boundary in
// CONFIRM, so the aligner keeps going back to SEARCH and never locks
task automatic stream_confirm_missing(elb_env env);
  bit [31:0] frame_status;
  stream_tb_setup(env, 16, 1, 1'b1);
  env.sb.drops_forbidden = 1'b1;
  stream_tb_ready(env, 100);
  void'(stream_tb_start_train(env, 32 + 32 * $urandom_range(1)));
  for (int unsigned i = 0; i < 8; i++) begin
    env.wait_adc(400);
    stream_tb_read(env, REG_FRAME_STATUS, frame_status);
    if (frame_status[1:0] == FRAME_LOCKED || env.sys_vif.status[STATUS_FRAME_LOCK] !== 1'b0)
      env.fail(
          $sformatf(
          "stream: locked with a pulse missing every other frame, FRAME_STATUS 0x%08h", frame_status
          ));
  end
  stream_tb_finish(env);
  if (env.frame_model.lock_beats.size() != 0) env.fail("stream: the model locked; stimulus error");
endtask

// FRAME_CFG written in CONFIRM a few beats after the anchor pulse: the aligner returns to
// SEARCH after the landing beat, so the next pulse is the anchor and lock comes one frame
// later than the first train would give
task automatic stream_cfg_after_anchor(elb_env env);
  longint unsigned pulse;
  longint unsigned period;
  stream_tb_setup(env, 16, 1, 1'b1);
  env.sb.drops_forbidden = 1'b1;
  stream_tb_ready(env, 100);
  period = 64;
  for (int unsigned round = 0; round < 3; round++) begin
    void'(stream_tb_start_train(env, period));
    pulse = env.conv.sync_first;
    // Landing edges after pulse + lag act on beats after the anchor
    stream_tb_wait_beat(env, pulse + env.frame_model.lag + 1 + round);
    stream_tb_write_frame_cfg_retry(env, 16, 4);
    stream_tb_wait_lock(env, 8 * period);
    if (env.frame_model.lock_beats[env.frame_model.lock_beats.size()-1] != pulse + 5 * period)
      env.fail("stream: the model did not restart at the write; stimulus error");
    env.wait_adc(400);

    // Back to M = 1 for the next round, away from any pulse
    env.conv.sync_enable = 1'b0;
    env.wait_adc(200);
    stream_tb_write_frame_cfg_retry(env, 16, 1);
    env.wait_adc(100);
  end
  stream_tb_finish(env);
endtask

// The converter clock stops inside a released block: tvalid drops once the FIFO has run
// dry, the underflow alarm and status bit are raised, and the block ends whole once the
// clock runs again
task automatic stream_underflow(elb_env env);
  bit [31:0] alarm;
  bit [31:0] status;
  bit slverr;
  int unsigned hold;
  int unsigned idle;
  int unsigned moved;
  stream_tb_setup(env, 32, 1, 1'b1);
  env.sb.drops_forbidden = 1'b1;
  stream_tb_ready(env, 100);
  void'(stream_tb_start_train(env, 32));
  stream_tb_wait_lock(env, 400);
  env.wait_adc(300);
  stream_tb_check_alarms(env, 1'b0, 1'b0, "before the clock stops");

  for (int unsigned round = 0; round < 3; round++) begin
    // A few beats into a block on the stream
    do @(env.axis_vif.mon_cb);
    while (!(env.axis_vif.mon_cb.tvalid === 1'b1 && env.axis_vif.mon_cb.tready === 1'b1 &&
             env.axis_vif.mon_cb.tuser[TB_TUSER_START] === 1'b1));
    env.wait_sys(2 * round);
    stream_tb_adc_clock_hold(env, 1'b1);

    hold  = 150 + $urandom_range(250);
    idle  = 0;
    moved = 0;
    repeat (hold) begin
      @(env.axis_vif.mon_cb);
      if (env.axis_vif.mon_cb.tvalid === 1'b1) begin
        moved++;
        if (env.axis_vif.mon_cb.tlast === 1'b1)
          env.fail("stream: block ended while the converter clock was stopped");
      end else begin
        idle++;
      end
    end
    if (moved >= 32 || idle + 40 < hold)
      env.fail($sformatf("stream: clock stopped %0d cycles, tvalid high in %0d of them", hold, moved));

    status = env.sys_vif.status;
    stream_tb_read(env, REG_ALARM, alarm);
    if (alarm[ALARM_UNDERFLOW] !== 1'b1 || status[STATUS_UNDERFLOW] !== 1'b1)
      env.fail($sformatf(
               "stream: converter clock stopped in a block: ALARM 0x%08h, status 0x%08h",
               alarm,
               status
               ));
    if (alarm[ALARM_OVERFLOW] !== 1'b0) env.fail("stream: underflow raised the overflow alarm");
    $display("stream: clock stop %0d: %0d cycles, %0d beats streamed, ALARM 0x%08h", round, hold,
             moved, alarm);

    stream_tb_adc_clock_hold(env, 1'b0);
    env.wait_adc(200);
    // The alarm is sticky until cleared
    stream_tb_read(env, REG_ALARM, alarm);
    if (alarm[ALARM_UNDERFLOW] !== 1'b1) env.fail("stream: underflow alarm not sticky");
    if (round < 2) begin
      env.apb.write(REG_ALARM, 32'h1 << ALARM_UNDERFLOW, slverr);
      if (slverr) env.fail("stream: ALARM clear returned pslverr");
      env.wait_sys(4);
      stream_tb_read(env, REG_ALARM, alarm);
      if (alarm[ALARM_UNDERFLOW] !== 1'b0 || env.sys_vif.status[STATUS_UNDERFLOW] !== 1'b0)
        env.fail($sformatf("stream: ALARM 0x%08h after clearing the underflow bit", alarm));
    end
    env.wait_adc(100);
  end
  stream_tb_finish(env, 1'b1, 1'b1);
endtask

// Lock lost and regained inside one admitted block: the block is written whole, the
// frame starts that come while it is still being written are not eligible and are no
// drop, and writing resumes at the first frame start after it. L 32 M 1 goes to L 1 M 2,
// so a barred frame starts on the block's last beat and its second block follows it.
task automatic stream_overlap_relock(elb_env env);
  bit slverr;
  longint unsigned start;
  longint unsigned landed;
  longint unsigned moved;
  bit [31:0] drops;
  stream_tb_setup(env, 32, 1, 1'b1);
  env.sb.drops_forbidden = 1'b1;
  stream_tb_ready(env, 100);

  for (int unsigned round = 0; round < 2; round++) begin
    void'(stream_tb_start_train(env, 32));
    stream_tb_wait_lock(env, 400);
    env.wait_adc(200);

    // The write acts a beat or two after the block start and drops lock at the next one,
    // unless a moved pulse comes first
    stream_tb_wait_block_offset(env, env.frame_model.lag, 400);
    start = env.frame_model.last_beat - env.frame_model.lag;
    stream_tb_write_frame_cfg(env, 1, 2, slverr);
    if (slverr) env.fail("stream: FRAME_CFG write refused while locked");
    landed = env.conv.last_edge_before(env.apb.last().ready_time) - env.frame_model.lag;

    // Moved pulse at an odd offset, then a pulse every other beat: lock five pulses on,
    // with frame starts up to the block's last beat
    moved = env.conv.next_beat() + 2;
    if (moved <= landed) moved = landed + 1;
    if ((moved - start) % 2 == 0) moved++;
    if (moved + 8 > start + 31) begin
      env.fail($sformatf(
               "stream: FRAME_CFG write took until beat %0d, block at %0d; stimulus error",
               env.conv.next_beat(),
               start
               ));
      break;
    end
    env.conv.set_sync_train(moved, 2);
    stream_tb_wait_beat(env, start + 40);
    if (!env.frame_model.locked() || env.frame_model.s.overlap_starts == 0)
      env.fail("stream: the model saw no start inside the open block; stimulus error");
    $display("stream: block at %0d, L 1 M 2 acts by beat %0d, moved pulse at %0d, %0d starts overlapped",
             start, landed, moved, env.frame_model.s.overlap_starts);
    env.wait_adc(300);

    // Back to L 32 M 1 away from any pulse
    env.conv.sync_enable = 1'b0;
    env.wait_adc(40);
    stream_tb_write_frame_cfg(env, 32, 1, slverr);
    if (slverr) env.fail("stream: FRAME_CFG write refused in SEARCH");
    env.wait_adc(40);
  end
  stream_tb_read(env, REG_DROP_COUNT, drops);
  if (drops != 0) env.fail($sformatf("stream: DROP_COUNT %0d after overlapped block starts", drops));
  stream_tb_finish(env);
endtask

// DROP_COUNT read again and again while it counts. With L 1, M 1 and tready held low, the FIFO
// fills and then every beat is a block refused for room, so the count rises by one a beat until
// it saturates at 65535. Every read must lie between the one before and that value plus the beats
// that passed, and once saturated the count stays there.
task automatic stream_drop_count_reads(elb_env env);
  bit [31:0] value;
  bit [31:0] previous;
  longint unsigned previous_start;
  longint unsigned start_edge;
  longint unsigned end_edge;
  longint unsigned lock_beat;
  int unsigned reads;
  int unsigned saturated_reads;
  elb_apb_access_t item;

  stream_tb_setup(env, 1, 1);
  env.sb.drops_forbidden = 1'b0;
  stream_tb_ready(env, 0);
  void'(stream_tb_start_train(env, 1));
  stream_tb_wait_lock(env, 200);
  lock_beat = env.conv.next_beat();

  previous = 0;
  previous_start = 0;
  reads = 0;
  saturated_reads = 0;
  while (env.conv.next_beat() < lock_beat + 65535 + 64 + 2000) begin
    env.wait_adc($urandom_range(1, 400));
    stream_tb_read(env, REG_DROP_COUNT, value);
    item = env.apb.last();
    start_edge = env.conv.first_edge_after(item.start_time);
    end_edge = env.conv.last_edge_before(item.ready_time);
    reads++;
    if (value > 65535) env.fail($sformatf("stream: DROP_COUNT reads %0d", value));
    if (value < previous)
      env.fail($sformatf("stream: DROP_COUNT fell from %0d to %0d", previous, value));
    else if (reads > 1 && value - previous > end_edge - previous_start + 2)
      env.fail($sformatf("stream: DROP_COUNT rose from %0d to %0d in %0d beats", previous, value,
                         end_edge - previous_start));
    if (previous == 65535) saturated_reads++;
    previous = value;
    previous_start = start_edge;
  end
  $display("stream: %0d reads of DROP_COUNT, the last %0d, %0d after it first read 65535", reads,
           previous, saturated_reads);
  if (previous != 65535) env.fail($sformatf("stream: DROP_COUNT %0d, not saturated at 65535", previous));
  if (saturated_reads == 0) env.fail("stream: no read after the count saturated; stimulus error");
  stream_tb_ready(env, 100);
  stream_tb_finish(env);
endtask

// FRAME_CFG written so that it lands on the beat that would declare lock (the fifth pulse of a
// train). The write returns the aligner to SEARCH after that beat, so the beat is not locked, no
// block starts there, and lock comes five pulses later. The landing edge is taken from the store
// probe and handed to the framing model exactly.
task automatic stream_cfg_on_lock(elb_env env);
  lms_tb_delays_t delays;
  longint unsigned period;
  longint unsigned lock_beat;
  longint unsigned target;
  longint unsigned landed;
  int unsigned hits;
  bit [31:0] value;
  bit [31:0] status;
  string beats_text;
  stream_tb_setup(env, 16, 4, 1'b1);
  beats_text = "";
  env.sb.drops_forbidden = 1'b1;
  stream_tb_ready(env, 100);
  lms_tb_learn_delays(env, delays);
  period = 64;
  value = elb_frame_model::cfg_pack(16, 4);
  hits = 0;
  for (int unsigned round = 0; round < 8 && hits < 3; round++) begin
    void'(stream_tb_start_train(env, period));
    lock_beat = env.conv.sync_first + 4 * period;
    target = lock_beat + env.frame_model.lag;
    lms_tb_aimed_write(env, delays, target, REG_FRAME_CFG, value, landed);
    if (landed == 0) begin
      env.fail("stream: a FRAME_CFG write never reached the store probe");
      break;
    end
    env.frame_model.cfg_write(value, landed, landed);
    if (landed == target) begin
      hits++;
      env.wait_adc(8);
      stream_tb_read(env, REG_FRAME_STATUS, status);
      if (status[1:0] == FRAME_LOCKED)
        env.fail($sformatf("stream: FRAME_STATUS 0x%08h after a FRAME_CFG write on the lock beat %0d",
                           status, lock_beat));
      stream_tb_wait_lock(env, 8 * period);
      if (env.frame_model.lock_beats[env.frame_model.lock_beats.size()-1] != lock_beat + 5 * period)
        env.fail("stream: the model did not restart at the lock beat; stimulus error");
      $display("stream: FRAME_CFG landed on edge %0d, on the lock beat %0d", landed, lock_beat);
    end else begin
      $display("stream: FRAME_CFG landed on edge %0d, lock beat %0d", landed, lock_beat);
      stream_tb_wait_lock(env, 8 * period);
    end
    env.wait_adc(400);
    env.conv.sync_enable = 1'b0;
    env.wait_adc(300 + $urandom_range(40));
  end
  if (hits == 0) env.fail("stream: no FRAME_CFG write landed on the lock beat; stimulus error");
  foreach (env.frame_model.lock_beats[i]) beats_text = {beats_text, $sformatf(" %0d", env.frame_model.lock_beats[i])};
  $display("stream: lock declared on beats%s", beats_text);
  stream_tb_finish(env);
endtask

// FRAME_CFG written while locked, then a moved pulse before the block boundary at which lock
// would drop quietly. The moved pulse is handled as in LOCKED: lock is lost there with the frame
// alarm, the beat is a new anchor, and the pending drop is cancelled, so the aligner locks again on
// the regular train and no later boundary drops lock quietly.
task automatic stream_cfg_pending_moved(elb_env env);
  lms_tb_delays_t delays;
  longint unsigned period;
  longint unsigned boundary;
  longint unsigned landing_beat;
  longint unsigned extra;
  longint unsigned target;
  longint unsigned landed;
  int unsigned hits;
  int unsigned losses_before;
  bit [31:0] value;
  bit [31:0] alarm;
  bit slverr;
  stream_tb_setup(env, 16, 4, 1'b1);
  env.sb.drops_forbidden = 1'b1;
  stream_tb_ready(env, 100);
  lms_tb_learn_delays(env, delays);
  period = 64;
  value = elb_frame_model::cfg_pack(16, 4);
  void'(stream_tb_start_train(env, period));
  stream_tb_wait_lock(env, 8 * period);
  hits = 0;
  for (int unsigned round = 0; round < 4; round++) begin
    env.wait_adc(100 + $urandom_range(100));
    env.apb.write(REG_ALARM, 32'h1 << ALARM_FRAME, slverr);

    // Land two beats after a block boundary, with the moved pulse four beats before the next one
    if (!env.frame_model.locked()) begin
      env.fail("stream: the framing model is not locked at the start of a round; stimulus error");
      break;
    end
    boundary = env.conv.next_beat() + 40;
    while ((boundary - env.conv.sync_first) % 16 != 0) boundary++;
    landing_beat = boundary + 2;
    extra = boundary + 12;
    if ((extra - env.conv.sync_first) % period == 0) continue;
    env.conv.sync_extra[extra] = 1'b1;
    target = landing_beat + env.frame_model.lag;
    losses_before = env.frame_model.loss_beats.size();
    lms_tb_aimed_write(env, delays, target, REG_FRAME_CFG, value, landed);
    if (landed == 0) begin
      env.fail("stream: a FRAME_CFG write never reached the store probe");
      break;
    end
    env.frame_model.cfg_write(value, landed, landed);
    stream_tb_wait_beat(env, boundary + 24);
    stream_tb_wait_lock(env, 8 * period);
    if (landed - env.frame_model.lag < extra) begin
      hits++;
      if (env.frame_model.loss_beats.size() == losses_before ||
          env.frame_model.loss_beats[losses_before] != extra)
        env.fail("stream: the model did not lose lock at the moved pulse; stimulus error");
      stream_tb_read(env, REG_ALARM, alarm);
      if (!alarm[ALARM_FRAME])
        env.fail($sformatf("stream: ALARM 0x%08h after a moved pulse with a FRAME_CFG drop pending",
                           alarm));
      $display("stream: FRAME_CFG on beat %0d, moved pulse on beat %0d, boundary %0d", landed -
               env.frame_model.lag, extra, boundary + 16);
    end
  end
  if (hits == 0) env.fail("stream: no FRAME_CFG write landed before its moved pulse; stimulus error");
  stream_tb_finish(env);
endtask

// Sample index of the sys_clk edge at time t, or -1
function automatic int stream_tb_edge_index(ref realtime times[$], input realtime t);
  for (int i = times.size() - 1; i >= 0; i--)
    if (times[i] > t - 1ns && times[i] < t + 1ns) return i;
  return -1;
endfunction

// Whole-block drops under a stall and the overflow bits they set. STATUS.OVERFLOW is the ALARM
// bit one sys_clk cycle old, and alarm_irq is ALARM & ALARM_MASK registered, so with only the
// overflow alarm enabled both rise on the same edge, and both fall on the second edge after a
// clear. With the mask at zero STATUS.OVERFLOW still rises and alarm_irq stays low.
task automatic regs_overflow_status(elb_env env);
  realtime times[$];
  bit irq_seen[$];
  bit [31:0] status_seen[$];
  bit sampling;
  bit [31:0] data;
  bit [31:0] drops;
  bit slverr;
  int first;
  int rise_status;
  int rise_irq;
  int e;
  int unsigned limit;
  elb_apb_access_t item;

  stream_tb_setup(env, 8, 4, 1'b1);
  env.sb.drops_forbidden = 1'b0;
  stream_tb_ready(env, 100);
  void'(stream_tb_start_train(env, 32));
  stream_tb_wait_lock(env, 400);
  env.wait_adc(400);
  env.apb.write(REG_ALARM_MASK, 32'd1 << ALARM_OVERFLOW, slverr);
  env.apb.write(REG_ALARM, TB_ALARM_BITS, slverr);
  env.wait_sys(4);

  // status and alarm_irq as each sys_clk edge saw them, left by the edge before
  sampling = 1'b1;
  fork
    while (sampling) begin
      @(env.sys_vif.mon_cb);
      times.push_back($realtime);
      irq_seen.push_back(env.sys_vif.mon_cb.alarm_irq === 1'b1);
      status_seen.push_back(env.sys_vif.mon_cb.status);
    end
  join_none

  for (int round = 0; round < 2; round++) begin
    if (round == 1) env.apb.write(REG_ALARM_MASK, 32'd0, slverr);
    env.wait_sys(8);
    first = times.size();
    if (status_seen[first-1][STATUS_OVERFLOW] || irq_seen[first-1])
      env.fail($sformatf("stream: round %0d: status 0x%08h, alarm_irq %0b before the stall", round,
                         status_seen[first-1], irq_seen[first-1]));

    // Stall until the overflow shows, then let the stream drain
    stream_tb_ready(env, 0);
    limit = 0;
    while (env.sys_vif.status[STATUS_OVERFLOW] !== 1'b1 && limit < 20000) begin
      env.wait_sys(1);
      limit++;
    end
    env.wait_sys(4);
    stream_tb_ready(env, 100);
    env.wait_adc(1500);
    if (env.frame_model.skipped_frames == 0) env.fail($sformatf("stream: round %0d: the stall dropped no block", round));

    rise_status = -1;
    rise_irq = -1;
    for (int i = first; i < times.size(); i++) begin
      if (rise_status < 0 && status_seen[i][STATUS_OVERFLOW]) rise_status = i;
      if (rise_irq < 0 && irq_seen[i]) rise_irq = i;
      if (rise_status >= 0 && !status_seen[i][STATUS_OVERFLOW])
        env.fail($sformatf("stream: round %0d: STATUS overflow fell %0d edges after it rose, with no clear",
                           round, i - rise_status));
    end
    if (rise_status < 0) begin
      env.fail($sformatf("stream: round %0d: STATUS overflow never rose under the stall", round));
      continue;
    end
    if (round == 0 && rise_irq != rise_status)
      env.fail($sformatf("stream: STATUS overflow rose on sys_clk edge %0d, alarm_irq on %0d; both follow ALARM by one edge",
                         rise_status - first, rise_irq - first));
    if (round == 1 && rise_irq >= 0)
      env.fail($sformatf("stream: alarm_irq rose %0d edges after the stall with every alarm masked",
                         rise_irq - first));

    stream_tb_read(env, REG_ALARM, data);
    if (!data[ALARM_OVERFLOW]) env.fail($sformatf("stream: round %0d: ALARM 0x%08h after the drop", round, data));
    stream_tb_read(env, REG_STATUS, data);
    if (!data[STATUS_OVERFLOW]) env.fail($sformatf("stream: round %0d: STATUS 0x%08h after the drop", round, data));
    stream_tb_read(env, REG_DROP_COUNT, drops);
    if (drops == 0) env.fail($sformatf("stream: round %0d: DROP_COUNT 0 with the overflow bit set", round));
    $display("stream: round %0d: STATUS overflow rose %0d sys_clk edges after the stall began, alarm_irq %0d, DROP_COUNT %0d",
             round, rise_status - first, rise_irq < 0 ? -1 : rise_irq - first, drops);

    // The clear takes both down on the same edge
    if (round == 0) begin
      env.apb.write(REG_ALARM, 32'd1 << ALARM_OVERFLOW, slverr);
      item = env.apb.last();
      env.wait_sys(4);
      e = stream_tb_edge_index(times, item.ready_time);
      if (e < 0) env.fail("stream: the clear's last edge was not sampled");
      else if (!status_seen[e+1][STATUS_OVERFLOW] || !irq_seen[e+1] ||
               status_seen[e+2][STATUS_OVERFLOW] || irq_seen[e+2])
        env.fail($sformatf("stream: ALARM clear on sys_clk edge %0d: STATUS overflow %0b then %0b, alarm_irq %0b then %0b, expected 1 then 0 for both",
                           e, status_seen[e+1][STATUS_OVERFLOW], status_seen[e+2][STATUS_OVERFLOW],
                           irq_seen[e+1], irq_seen[e+2]));
    end
  end
  sampling = 1'b0;
  stream_tb_finish(env);
endtask

// Break marks: one stage of the test, checked when it ends. The stage must have added `marks`
// expected marks of its cause, and at least `following` unmarked blocks after them.
task automatic stream_tb_break_stage(elb_env env, string stage, int unsigned cause_count,
                                     input int unsigned cause_before, int unsigned marks,
                                     int unsigned unmarked_before, int unsigned following);
  $display("stream: %s: %0d break marks of its cause, %0d unmarked blocks", stage,
           cause_count - cause_before, env.sb.unmarked_blocks - unmarked_before);
  if (cause_count - cause_before < marks)
    env.fail($sformatf("stream: %s: %0d break marks expected by the model, %0d or more wanted; stimulus error",
                       stage, cause_count - cause_before, marks));
  if (env.sb.unmarked_blocks - unmarked_before < following)
    env.fail($sformatf("stream: %s: only %0d unmarked blocks followed; stimulus error", stage,
                       env.sb.unmarked_blocks - unmarked_before));
endtask

// The break mark after lock, after blocks refused for room, after lock lost to a moved pulse
// and regained, and after both at once with the first blocks after lock refused. Every block is checked by the scoreboard; the stages make sure each cause occurs
// and that unmarked blocks follow it.
task automatic stream_break_lock_drop(elb_env env);
  int unsigned cause_before;
  int unsigned unmarked_before;
  int unsigned skipped_before;
  longint unsigned period;
  longint unsigned boundary;
  period = 16;
  stream_tb_setup(env, 8, 2, 1'b1);
  env.sb.drops_forbidden = 1'b0;
  stream_tb_ready(env, 100);
  void'(stream_tb_start_train(env, period));
  stream_tb_wait_lock(env, 400);
  env.wait_adc(400);
  stream_tb_break_stage(env, "after lock", env.sb.marks_after_lock, 0, 1, 0, 20);

  // A stall long enough to refuse whole blocks
  cause_before = env.sb.marks_after_gap;
  unmarked_before = env.sb.unmarked_blocks;
  stream_tb_ready(env, 0);
  env.wait_sys(2000 + $urandom_range(1000));
  stream_tb_ready(env, 100);
  env.wait_adc(800);
  stream_tb_break_stage(env, "after the stall", env.sb.marks_after_gap, cause_before, 1,
                        unmarked_before, 20);
  if (env.frame_model.skipped_frames == 0) env.fail("stream: the stall refused no block; stimulus error");

  // The train moves by one beat: lock drops at the next frame start and returns four frames on
  cause_before = env.sb.marks_after_gap;
  unmarked_before = env.sb.unmarked_blocks;
  boundary = env.conv.next_beat() + 2 * period;
  boundary = boundary - (boundary - env.conv.sync_first) % period;
  stream_tb_wait_beat(env, boundary - 4);
  env.conv.set_sync_train(boundary + 1 + $urandom_range(3), period);
  env.wait_adc(int'(period) * 8);
  stream_tb_wait_lock(env, period * 8);
  env.wait_adc(600);
  stream_tb_break_stage(env, "after relock", env.sb.marks_after_gap, cause_before, 1,
                        unmarked_before, 20);

  // Lock lost to a moved pulse while a stall refuses blocks, and regained with the FIFO still
  // full, so the first blocks after lock are refused too. The breaks meet, and the first block
  // written after them carries one mark.
  cause_before = env.sb.marks_after_gap;
  unmarked_before = env.sb.unmarked_blocks;
  skipped_before = env.frame_model.skipped_frames;
  stream_tb_ready(env, 0);
  env.wait_sys(1000 + $urandom_range(500));
  boundary = env.conv.next_beat() + 2 * period;
  boundary = boundary - (boundary - env.conv.sync_first) % period;
  stream_tb_wait_beat(env, boundary - 4);
  env.conv.set_sync_train(boundary + 1 + $urandom_range(3), period);
  env.wait_adc(int'(period) * 8);
  stream_tb_wait_lock(env, period * 8);
  env.wait_adc(int'(period) * 2);
  stream_tb_ready(env, 100);
  env.wait_adc(600);
  stream_tb_break_stage(env, "after a stall across relock", env.sb.marks_after_gap, cause_before,
                        1, unmarked_before, 20);
  if (env.frame_model.skipped_frames == skipped_before)
    env.fail("stream: the stall across relock refused no block; stimulus error");

  // Backpressure bursts without a refusal mark nothing
  unmarked_before = env.sb.unmarked_blocks;
  env.axis.ready_mode = READY_BURSTS;
  env.axis.burst_on_max = 40;
  env.axis.burst_off_max = 8;
  env.wait_adc(1500);
  stream_tb_finish(env);
  if (env.sb.marks_wrong != 0) env.fail($sformatf("stream: %0d blocks with a wrong break mark", env.sb.marks_wrong));
endtask

// The break mark after a converter reset and after a system reset, each once short and once
// long, in mid-traffic with tready toggling
task automatic stream_break_resets(elb_env env);
  int unsigned cause_before;
  int unsigned unmarked_before;
  // A frame of 64 beats leaves room for a reset and the FRAME_CFG write between two pulses. The
  // coefficients stay at identity, which a converter reset restores.
  stream_tb_setup(env, 16, 4);
  env.sb.drops_forbidden = 1'b0;
  env.axis.ready_mode = READY_RANDOM;
  env.axis.ready_percent = 95;
  void'(stream_tb_start_train(env, 64));
  stream_tb_wait_lock(env, 400);
  env.wait_adc(500);
  stream_tb_break_stage(env, "after lock", env.sb.marks_after_lock, 0, 1, 0, 10);

  for (int unsigned round = 0; round < 2; round++) begin
    // Converter reset, away from a pulse, then FRAME_CFG again and relock
    cause_before = env.sb.marks_after_adc_reset;
    unmarked_before = env.sb.unmarked_blocks;
    stream_tb_wait_pulse_free(env, 0, 20);
    #($urandom_range(6000) * 1ps);
    env.set_adc_reset(1'b1);
    if (round == 1) begin
      env.wait_adc(200);
      #($urandom_range(12000) * 1ps);
    end else begin
      #(12.5ns);
    end
    env.set_adc_reset(1'b0);
    env.wait_sys(50);
    stream_tb_wait_pulse_free(env, 40, 20);
    stream_tb_write_frame_cfg_retry(env, 16, 4);
    stream_tb_wait_lock(env, 600);
    env.wait_adc(700);
    stream_tb_break_stage(env, $sformatf("after converter reset %0d", round),
                          env.sb.marks_after_adc_reset, cause_before, 1, unmarked_before, 10);

    // System reset; lock is kept
    cause_before = env.sb.marks_after_sys_reset;
    unmarked_before = env.sb.unmarked_blocks;
    #($urandom_range(10000) * 1ps);
    env.set_sys_reset(1'b1);
    if (round == 1) env.wait_sys(200);
    else #(10.417ns);
    @(posedge env.sys_vif.clk);
    #1;
    env.set_sys_reset(1'b0);
    env.wait_adc(700);
    stream_tb_break_stage(env, $sformatf("after system reset %0d", round),
                          env.sb.marks_after_sys_reset, cause_before, 1, unmarked_before, 10);
  end
  stream_tb_finish(env, 1'b0);
  if (env.sb.marks_wrong != 0) env.fail($sformatf("stream: %0d blocks with a wrong break mark", env.sb.marks_wrong));
endtask

// Lock lost and regained inside one admitted block, as L 32 M 1 goes to L 1 M 1. FRAME_CFG lands
// a beat or two into a block, which leaves a drop pending at the next boundary, and a moved pulse at
// offset p of the block comes first. It cancels the drop, anchors L 1 M 1, and a pulse on every
// beat after it declares lock four beats on. Every locked beat is then a frame start. Those up to
// the old block's last beat are barred, so with p up to 28 the first block written is the one
// right after the old block and carries no break mark. With p from 29 on, lock comes after the
// old block has ended, the beats in between are not written, and the first block is marked.
task automatic stream_break_relock_inside_block(elb_env env);
  lms_tb_delays_t delays;
  int unsigned offsets[$];
  int unsigned contiguous_hits;
  int unsigned skipped_hits;
  int unsigned retries;
  int unsigned gap_marks_before;
  int unsigned overlaps_before;
  int unsigned losses_before;
  longint unsigned start;
  longint unsigned moved;
  longint unsigned landed;
  longint unsigned landing_beat;
  longint unsigned lock_beat;
  longint unsigned first_block;
  bit mark_expected;
  bit [31:0] value;
  bit slverr;

  stream_tb_setup(env, 32, 1, 1'b1);
  env.sb.drops_forbidden = 1'b1;
  stream_tb_ready(env, 100);
  lms_tb_learn_delays(env, delays);
  value = elb_frame_model::cfg_pack(1, 1);
  offsets = '{4, 27, 28, 29, 31};
  offsets.push_back($urandom_range(13, 5));
  offsets.push_back($urandom_range(26, 14));
  offsets.push_back(30);
  contiguous_hits = 0;
  skipped_hits = 0;
  retries = 0;

  for (int round = 0; round < offsets.size(); round++) begin
    void'(stream_tb_start_train(env, 32));
    stream_tb_wait_lock(env, 400);
    env.wait_adc(100 + $urandom_range(31));

    // Next block start with room for the aimed write, the old train kept up to it
    start = env.conv.next_beat() + 48;
    start += (32 - (start - env.conv.sync_first) % 32) % 32;
    stream_tb_wait_beat(env, start - 20);
    moved = start + offsets[round];
    env.conv.sync_extra[start] = 1'b1;
    env.conv.set_sync_train(moved, 1);
    gap_marks_before = env.sb.marks_after_gap;
    overlaps_before = env.frame_model.s.overlap_starts;
    losses_before = env.frame_model.loss_beats.size();

    lms_tb_aimed_write(env, delays, start + 2 + env.frame_model.lag, REG_FRAME_CFG, value, landed);
    if (landed == 0) begin
      env.fail("stream: a FRAME_CFG write never reached the store probe");
      break;
    end
    env.frame_model.cfg_write(value, landed, landed);
    landing_beat = landed - env.frame_model.lag;

    // Lock back, and the first blocks after the old one on the stream
    lock_beat = moved + LOCK_AGREEMENTS;
    stream_tb_wait_beat(env, lock_beat + 96);
    $display("stream: block at %0d, FRAME_CFG L 1 M 1 on beat %0d, moved pulse at offset %0d, lock on beat %0d",
             start, landing_beat, offsets[round], lock_beat);
    // A write that misses the block leaves a round the scoreboard still checks, and is tried again
    if (landing_beat < start || landing_beat >= moved) begin
      $display("stream: the write missed the block, round checked by the scoreboard only");
      if (retries < 4) begin
        offsets.push_back(offsets[round]);
        retries++;
      end
    end else begin
      first_block = lock_beat > start + 32 ? lock_beat : start + 32;
      mark_expected = first_block != start + 32;
      if (env.frame_model.loss_beats.size() != losses_before + 1 ||
          env.frame_model.loss_beats[losses_before] != moved || !env.frame_model.loss_alarm[losses_before])
        env.fail($sformatf("stream: the model did not lose lock with an alarm at the moved pulse %0d; stimulus error",
                           moved));
      if (env.frame_model.lock_beats.size() == 0 || env.frame_model.lock_beats[$] != lock_beat)
        env.fail($sformatf("stream: the model did not lock on beat %0d; stimulus error", lock_beat));
      if ((lock_beat < start + 32) != (env.frame_model.s.overlap_starts > overlaps_before))
        env.fail($sformatf("stream: %0d starts inside the open block in the model, lock on beat %0d; stimulus error",
                           env.frame_model.s.overlap_starts - overlaps_before, lock_beat));

      // Every beat of the old block once, then nothing until the first block after it
      for (longint unsigned beat = start; beat < first_block + 4; beat++) begin
        if (env.sb.observed.exists(beat) != (beat < start + 32 || beat >= first_block))
          env.fail($sformatf("stream: beat %0d %s on the stream, old block at %0d, first block after it at %0d",
                             beat, env.sb.observed.exists(beat) ? "is" : "is not", start,
                             first_block));
      end
      if (env.sb.marks_after_gap - gap_marks_before != int'(mark_expected))
        env.fail($sformatf("stream: %0d break marks for a gap with the first block at %0d, expected %0d",
                           env.sb.marks_after_gap - gap_marks_before, first_block, mark_expected));
      if (mark_expected) skipped_hits++;
      else contiguous_hits++;
    end

    // Back to L 32 M 1 away from any pulse
    env.conv.sync_enable = 1'b0;
    env.wait_adc(40);
    stream_tb_write_frame_cfg(env, 32, 1, slverr);
    if (slverr) env.fail("stream: FRAME_CFG write refused in SEARCH");
    env.wait_adc(40);
  end
  $display("stream: %0d rounds with the first block right after the old one, %0d with beats skipped",
           contiguous_hits, skipped_hits);
  if (contiguous_hits == 0 || skipped_hits == 0)
    env.fail("stream: a kind of relock was never reached; stimulus error");
  stream_tb_finish(env);
  if (env.sb.marks_wrong != 0)
    env.fail($sformatf("stream: %0d blocks with a wrong break mark", env.sb.marks_wrong));
endtask

task automatic stream_run_test(string name, elb_env env, output bit known);
  known = 1'b1;
  case (name)
    "stream_random_ready": stream_random_ready(env);
    "stream_full_rate_l32": stream_full_rate(env, 32, 2);
    "stream_full_rate_l1": stream_full_rate(env, 1, 7);
    "stream_backpressure": stream_backpressure(env);
    "regs_overflow_status": regs_overflow_status(env);
    "stream_sync_faults": stream_sync_faults(env);
    "stream_realign": stream_realign(env);
    "stream_confirm_missing": stream_confirm_missing(env);
    "stream_cfg_after_anchor": stream_cfg_after_anchor(env);
    "stream_cfg_midblock": stream_cfg_midblock(env, 1'b1);
    "stream_cfg_midblock_full_rate": stream_cfg_midblock(env, 1'b0);
    "stream_underflow": stream_underflow(env);
    "stream_overlap_relock": stream_overlap_relock(env);
    "stream_drop_count_reads": stream_drop_count_reads(env);
    "stream_cfg_on_lock": stream_cfg_on_lock(env);
    "stream_cfg_pending_moved": stream_cfg_pending_moved(env);
    "stream_break_lock_drop": stream_break_lock_drop(env);
    "stream_break_resets": stream_break_resets(env);
    "stream_break_relock_inside_block": stream_break_relock_inside_block(env);
    default: known = 1'b0;
  endcase
endtask

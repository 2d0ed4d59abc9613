// Reset tests: each domain's reset alone, short and long, in mid-traffic

// tvalid must stay low while the system domain is in reset
class stream_tb_reset_watch;
  virtual elb_axis_if vif;
  int unsigned valid_in_reset;

  function new(virtual elb_axis_if vif);
    this.vif = vif;
    valid_in_reset = 0;
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n !== 1'b1 && vif.tvalid !== 1'b0) valid_in_reset++;
    end
  endtask
endclass

// Moves on until no frame pulse falls in the next `ahead` beats nor in the last `behind`
// beats sampled, so a reset placed here keeps its edges and the aligner's release window
// free of pulses
task automatic stream_tb_wait_pulse_free(elb_env env, int unsigned ahead, int unsigned behind = 0);
  bit clear;
  longint unsigned next;
  longint unsigned first;
  clear = 1'b0;
  while (!clear) begin
    @(posedge env.adc_vif.clk);
    #1;
    next  = env.conv.next_beat();
    first = next > behind ? next - behind : 0;
    clear = 1'b1;
    for (longint unsigned n = first; n < next + ahead; n++) begin
      if (env.conv.sync_enable && n >= env.conv.sync_first &&
          (n - env.conv.sync_first) % env.conv.sync_period == 0)
        clear = 1'b0;
      if (env.conv.sync_extra.exists(n)) clear = 1'b0;
    end
  end
endtask

// A converter register access: OKAY with the right value, or PSLVERR and no change
task automatic stream_tb_conv_access_after_reset(elb_env env, string which);
  bit [31:0] value;
  bit slverr;
  bit [31:0] expected;
  expected = env.frame_model.s.cfg_value;
  env.apb.read(REG_FRAME_CFG, value, slverr);
  if (env.apb.last().timed_out)
    env.fail($sformatf("stream: %s: FRAME_CFG read never completed", which));
  else if (!slverr && value !== expected)
    env.fail($sformatf("stream: %s: FRAME_CFG read 0x%08h, expected 0x%08h", which, value, expected));
  $display("stream: %s: FRAME_CFG read %s", which, slverr ? "pslverr" : "okay");
endtask

// A system register access completes normally
task automatic stream_tb_sys_access_after_reset(elb_env env, string which);
  bit [31:0] value;
  bit slverr;
  env.apb.read(REG_ALARM_MASK, value, slverr);
  if (slverr || value !== TB_RESET_ALARM_MASK)
    env.fail($sformatf("stream: %s: ALARM_MASK read 0x%08h pslverr %0b", which, value, slverr));
  env.apb.write(REG_ALARM_MASK, TB_RESET_ALARM_MASK, slverr);
  if (slverr) env.fail($sformatf("stream: %s: ALARM_MASK write returned pslverr", which));
endtask

// The first block on the stream after the flush that a reset opened at or after
// reset_beat, or -1 when none came
function automatic longint stream_tb_resume_after(elb_env env, longint unsigned reset_beat);
  foreach (env.frame_model.flush_beats[i]) begin
    if (env.frame_model.flush_beats[i] + 2 >= reset_beat)
      return longint'(env.frame_model.resume_beats[i]);
  end
  return -1;
endfunction

// Converter reset: one adc_clk cycle or a long one, with tready low or toggling
task automatic reset_adc(elb_env env, bit long_pulse, bit ready_low);
  stream_tb_reset_watch watch;
  bit [31:0] alarm;
  longint unsigned reset_beats[$];
  int unsigned lock_index[$];
  longint resume;
  int unsigned resets_before;

  watch = new(env.axis_vif);
  stream_tb_setup(env, 16, 4);
  resets_before = env.frame_model.converter_resets;
  env.sb.drops_forbidden = 1'b0;
  env.axis.ready_mode = READY_RANDOM;
  env.axis.ready_percent = 90;
  fork
    watch.run();
  join_none
  void'(stream_tb_start_train(env, 64));
  stream_tb_wait_lock(env, 400);

  for (int unsigned round = 0; round < 2; round++) begin
    env.wait_adc(300 + $urandom_range(40));

    // Mid-block, optionally with the stream stalled so a beat is held at the reset
    if (ready_low) begin
      stream_tb_ready(env, 0);
      env.wait_sys(40 + $urandom_range(20));
    end

    // No pulse in the beats still in the datapath when the reset asserts, since the spec
    // does not say to the beat which of them reached the aligner; pulses in reset and in
    // the release window are ignored by rule and allowed
    stream_tb_wait_pulse_free(env, 0, 20);
    #($urandom_range(6000) * 1ps);
    reset_beats.push_back(env.conv.next_beat());
    lock_index.push_back(env.frame_model.lock_beats.size());
    env.set_adc_reset(1'b1);
    if (long_pulse) begin
      env.wait_adc(300);
      #($urandom_range(12000) * 1ps);
    end else begin
      #(12.5ns);
    end
    env.set_adc_reset(1'b0);

    // First system cycle after the release
    stream_tb_conv_access_after_reset(env, "after adc_rst_n");
    env.wait_sys(50);
    if (ready_low) stream_tb_ready(env, 90);

    // FRAME_CFG is back at its reset value: program the frame again, away from a pulse
    stream_tb_wait_pulse_free(env, 40, 20);
    stream_tb_write_frame_cfg_retry(env, 16, 4);
    stream_tb_wait_lock(env, 600);
    env.wait_adc(600);

    // A reset alone raises no alarm; the framing model knows of no lost pulse
    stream_tb_read(env, REG_ALARM, alarm);
    if (alarm[ALARM_FRAME] !== (env.frame_model.frame_alarms != 0) ||
        alarm[ALARM_UNDERFLOW] !== 1'b0)
      env.fail($sformatf("stream: ALARM 0x%08h after a converter reset", alarm));
  end
  stream_tb_finish(env, 1'b0);
  if (watch.valid_in_reset != 0)
    env.fail($sformatf("stream: tvalid high in %0d cycles of system reset", watch.valid_in_reset));
  if (env.frame_model.converter_resets != resets_before + 2)
    env.fail("stream: converter resets not seen by the model");

  // After each reset the stream starts again with the first block of the new lock
  foreach (reset_beats[r]) begin
    resume = stream_tb_resume_after(env, reset_beats[r]);
    if (lock_index[r] >= env.frame_model.lock_beats.size())
      env.fail("stream: the framing model never relocked; stimulus error");
    else if (resume != longint'(env.frame_model.lock_beats[lock_index[r]]))
      env.fail($sformatf(
               "stream: after the converter reset at beat %0d the stream resumed at beat %0d, lock returned at beat %0d",
               reset_beats[r],
               resume,
               env.frame_model.lock_beats[lock_index[r]]
               ));
  end
endtask

// System reset: one sys_clk cycle or a long one, in mid-traffic
task automatic reset_sys(elb_env env, bit long_pulse, bit ready_low);
  stream_tb_reset_watch watch;
  bit [31:0] alarm;
  bit [31:0] status;
  bit [31:0] drops_before;
  bit [31:0] drops_after;
  longint unsigned reset_beats[$];
  longint unsigned release_beats[$];
  longint unsigned in_flight;
  int unsigned wait_cycles;
  int unsigned level_at_reset;
  string random_state;
  longint resume;

  watch = new(env.axis_vif);
  stream_tb_setup(env, 8, 2);
  env.sb.drops_forbidden = 1'b0;
  env.axis.ready_mode = READY_RANDOM;
  env.axis.ready_percent = 90;
  fork
    watch.run();
  join_none
  void'(stream_tb_start_train(env, 16));
  stream_tb_wait_lock(env, 200);

  in_flight = longint'(env.cfg.latency() - 1);
  for (int unsigned round = 0; round < 2; round++) begin
    // DROP_COUNT is read inside the wait, and the thread's random state is put back after
    // the access, so the reset keeps its place in the stimulus
    wait_cycles = 400 + $urandom_range(40);
    random_state = process::self().get_randstate();
    fork
      stream_tb_read(env, REG_DROP_COUNT, drops_before);
      env.wait_adc(wait_cycles);
    join
    process::self().set_randstate(random_state);
    if (ready_low) begin
      stream_tb_ready(env, 0);
      env.wait_sys(40 + $urandom_range(20));
    end
    #($urandom_range(10000) * 1ps);
    reset_beats.push_back(env.conv.next_beat());
    status = env.sys_vif.status;
    level_at_reset = status[STATUS_LEVEL_LSB+:STATUS_LEVEL_W];
    env.set_sys_reset(1'b1);
    if (long_pulse) env.wait_sys(300);
    else #(10.417ns);
    @(posedge env.sys_vif.clk);
    #1;
    env.set_sys_reset(1'b0);
    release_beats.push_back(env.conv.next_beat());

    // First cycle after the release: a system register, then a converter register
    stream_tb_sys_access_after_reset(env, "after sys_rst_n");
    stream_tb_conv_access_after_reset(env, "after sys_rst_n");
    stream_tb_ready(env, 100);
    env.wait_adc(600);

    // Registers back to reset values and lock kept. The reset raises no alarm, but a block
    // refused for room just before the write side learned of a short reset still raises
    // overflow through the status copy. That needs a counted drop and a FIFO too full for
    // a block when the reset came, allowing 2 L for the pointer synchronizers.
    stream_tb_read(env, REG_ALARM, alarm);
    stream_tb_read(env, REG_DROP_COUNT, drops_after);
    if ((alarm & ~(32'(1) << ALARM_OVERFLOW)) != 0)
      env.fail($sformatf("stream: ALARM 0x%08h after a system reset", alarm));
    if (alarm[ALARM_OVERFLOW] &&
        (drops_after == drops_before || level_at_reset + 2 * env.cfg.block_len <= FIFO_DEPTH))
      env.fail($sformatf(
               "stream: ALARM overflow after a system reset, DROP_COUNT %0d before and %0d after, FIFO level %0d at the reset",
               drops_before,
               drops_after,
               level_at_reset
               ));
    $display("stream: round %0d: FIFO level %0d at the reset, ALARM 0x%08h, DROP_COUNT %0d to %0d", round,
             level_at_reset, alarm, drops_before, drops_after);
    status = env.sys_vif.status;
    if (status[STATUS_FRAME_LOCK] !== 1'b1) env.fail("stream: frame lock lost across a system reset");
    if (env.frame_model.loss_beats.size() != 0)
      env.fail("stream: the framing model lost lock; stimulus error");
    stream_tb_ready(env, 90);
  end
  stream_tb_finish(env, 1'b0);
  if (watch.valid_in_reset != 0)
    env.fail($sformatf("stream: tvalid high in %0d cycles of system reset", watch.valid_in_reset));

  // Writing resumes at the first frame start once the system side is back, which takes
  // the synchronizers and the pointer handshake, well under one frame here. The beats in
  // the datapath at the reset reach the write side after it, so the first block may have
  // been sampled up to latency - 1 edges before the reset.
  foreach (reset_beats[r]) begin
    resume = stream_tb_resume_after(env, reset_beats[r] - in_flight);
    if (resume < longint'(reset_beats[r] - in_flight) || resume > longint'(release_beats[r] + 16 + 32))
      env.fail($sformatf(
               "stream: after the system reset released at beat %0d the stream resumed at beat %0d",
               release_beats[r],
               resume
               ));
  end
endtask

// A frame pulse sampled on the last edge with adc_rst_n low must not be taken as an
// anchor, since the logic behind the port is still in reset
task automatic reset_adc_pulse_in_reset(elb_env env);
  longint unsigned pulse;
  stream_tb_setup(env, 16, 1);
  env.sb.drops_forbidden = 1'b1;
  stream_tb_ready(env, 100);
  void'(stream_tb_start_train(env, 16));
  stream_tb_wait_lock(env, 200);
  for (int unsigned round = 0; round < 3; round++) begin
    env.wait_adc(200 + $urandom_range(40));
    env.set_adc_reset(1'b1);
    env.wait_adc(40);

    // Release just after the edge that sampled a pulse
    pulse = env.conv.next_beat() + 16;
    pulse = pulse - (pulse - env.conv.sync_first) % 16;
    stream_tb_wait_beat(env, pulse + 1);
    #1;
    env.set_adc_reset(1'b0);
    if (!env.conv.beats[pulse].in_reset || !env.conv.beats[pulse].frame_sync)
      env.fail("stream: the pulse was not sampled in reset; stimulus error");
    stream_tb_wait_lock(env, 200);
  end
  env.wait_adc(400);
  stream_tb_finish(env, 1'b0);
endtask

// After a converter reset the aligner ignores the pulses of beats sampled up to the
// second rising edge after adc_rst_n rises; a pulse on the third edge is the anchor.
// Each round presents the first pulse of a train on the second or on the third edge.
task automatic reset_adc_release_edges(elb_env env);
  longint unsigned first_live;
  longint unsigned anchor;
  longint unsigned expected_lock;
  longint unsigned reset_beat;
  int unsigned lock_index;
  int unsigned on_edge;
  longint resume;
  realtime delay;
  stream_tb_setup(env, 16, 1);
  env.sb.drops_forbidden = 1'b1;
  stream_tb_ready(env, 100);
  void'(stream_tb_start_train(env, 16));
  stream_tb_wait_lock(env, 200);

  for (int unsigned round = 0; round < 4; round++) begin
    env.wait_adc(200 + $urandom_range(40));

    // Stop the train just after a pulse and reset before the next one is due, so no
    // missing pulse raises the frame alarm
    stream_tb_wait_beat(env, env.conv.next_beat() + 16 - (env.conv.next_beat() - env.conv.sync_first) % 16 + 1);
    env.conv.sync_enable = 1'b0;
    #($urandom_range(6000) * 1ps + 1ns);
    reset_beat = env.conv.next_beat();
    lock_index = env.frame_model.lock_beats.size();
    env.set_adc_reset(1'b1);
    env.wait_adc(3 + $urandom_range(30));

    // Release between two edges, at least 1 ns from either; first_live is the third
    // rising edge after the release
    @(posedge env.adc_vif.clk);
    delay = (1000 + $urandom_range(10000)) * 1ps;
    #(delay);
    env.set_adc_reset(1'b0);
    first_live = env.conv.next_beat() + 2;
    on_edge = 2 + round % 2;
    anchor = first_live + on_edge - 3;
    env.conv.set_sync_train(anchor, 16);
    expected_lock = (on_edge == 3 ? anchor : anchor + 16) + 4 * 16;
    $display("stream: release %0t after an edge, first pulse on edge %0d after it (beat %0d)", delay,
             on_edge, anchor);

    stream_tb_wait_lock(env, 300);
    if (lock_index >= env.frame_model.lock_beats.size() ||
        env.frame_model.lock_beats[lock_index] != expected_lock)
      env.fail("stream: the framing model locked elsewhere; stimulus error");
    env.wait_adc(300);
    resume = stream_tb_resume_after(env, reset_beat);
    if (resume != longint'(expected_lock))
      env.fail($sformatf(
               "stream: first pulse on edge %0d after the release: stream resumed at beat %0d, expected %0d",
               on_edge,
               resume,
               expected_lock
               ));
  end
  stream_tb_finish(env);
endtask

// APB accesses around sys_rst_n: one held from before the release, which must not
// complete while the reset is asserted, and one whose setup phase is the first cycle
// after the release. System registers complete normally; a converter register write
// either lands or returns PSLVERR with no change.
task automatic reset_sys_apb(elb_env env);
  elb_apb_access_t item;
  bit [31:0] value;
  bit [31:0] offset_before;
  bit [31:0] offset_value;
  bit slverr;
  realtime release_time;
  int unsigned kind;
  int unsigned word;
  bit held;

  stream_tb_setup(env, 8, 2);
  env.sb.drops_forbidden = 1'b0;
  env.axis.ready_mode = READY_RANDOM;
  env.axis.ready_percent = 90;
  void'(stream_tb_start_train(env, 16));
  stream_tb_wait_lock(env, 200);

  // Kinds: system read, converter write, converter read; held from reset, then first cycle
  for (int unsigned round = 0; round < 12; round++) begin
    env.wait_adc(200 + $urandom_range(40));
    kind = round % 3;
    held = (round % 6) < 3;
    word = round % SUBADCS;
    stream_tb_read(env, REG_OFFSET0 + APB_ADDR_W'(4 * word), offset_before);
    offset_value = 32'(sign_extend($urandom_range(8191), 13));

    // Reset asserted between two edges
    #($urandom_range(10000) * 1ps);
    release_time = 0;
    env.set_sys_reset(1'b1);
    env.wait_sys(2 + $urandom_range(20));

    item = '{default: 0};
    item.write = kind == 1;
    item.addr = kind == 0 ? REG_ALARM_MASK :
        (kind == 1 ? REG_OFFSET0 + APB_ADDR_W'(4 * word) : REG_FRAME_CFG);
    item.wdata = item.write ? offset_value : '0;
    item.strb = item.write ? 4'hF : 4'h0;
    if (held) begin
      // Access started in reset and held across the release
      fork
        env.apb.access(item, 0, 1'b1);
        begin
          env.wait_sys(4 + $urandom_range(20));
          @(posedge env.sys_vif.clk);
          #1ns;
          env.set_sys_reset(1'b0);
          release_time = $realtime;
        end
      join
    end else begin
      // Setup phase in the first cycle out of reset: the agent drives it just after the
      // edge at which the reset is released
      @(posedge env.sys_vif.clk);
      #2ns;
      fork
        env.apb.access(item);
        begin
          @(posedge env.sys_vif.clk);
          #1ns;
          env.set_sys_reset(1'b0);
          release_time = $realtime;
        end
      join
    end

    if (item.timed_out || item.aborted)
      env.fail($sformatf("stream: round %0d: access to 0x%03h never completed", round, item.addr));
    else if (item.ready_time <= release_time)
      env.fail($sformatf("stream: round %0d: access to 0x%03h completed in reset", round, item.addr));
    if (!item.write && item.addr == REG_ALARM_MASK) begin
      if (item.slverr || item.rdata !== TB_RESET_ALARM_MASK)
        env.fail($sformatf("stream: round %0d: ALARM_MASK read 0x%08h pslverr %0b", round,
                           item.rdata, item.slverr));
      // Wait states are allowed on the first access after the reset, not on the next one
      env.apb.read(REG_ALARM_MASK, value, slverr);
      if (slverr || value !== TB_RESET_ALARM_MASK || env.apb.last().wait_states != 0)
        env.fail($sformatf("stream: round %0d: second ALARM_MASK read 0x%08h pslverr %0b, %0d wait states",
                           round, value, slverr, env.apb.last().wait_states));
    end else if (!item.write) begin
      if (!item.slverr && item.rdata !== env.frame_model.s.cfg_value)
        env.fail($sformatf("stream: round %0d: FRAME_CFG read 0x%08h, expected 0x%08h", round,
                           item.rdata, env.frame_model.s.cfg_value));
    end else begin
      // A write cannot land before the release; the datapath model places the switch
      if (!item.slverr)
        env.sb.expect_coef_write(WORD_OFFSET + word, offset_value,
                                 release_time > item.start_time ? release_time : item.start_time,
                                 item.ready_time);
      stream_tb_read(env, item.addr, value);
      if (value !== (item.slverr ? offset_before : offset_value))
        env.fail($sformatf(
                 "stream: round %0d: OFFSET[%0d] reads 0x%08h after a write of 0x%08h with pslverr %0b (before 0x%08h)",
                 round,
                 word,
                 value,
                 offset_value,
                 item.slverr,
                 offset_before
                 ));
    end
    $display("stream: round %0d: %s %s 0x%03h %s, %0d wait states", round,
             held ? "held from reset" : "first cycle", item.write ? "write" : "read", item.addr,
             item.slverr ? "pslverr" : "okay", item.wait_states);
  end
  env.wait_adc(300);
  stream_tb_finish(env, 1'b0);
endtask

// Converter register accesses after a converter reset alone, started one system cycle later
// after each new reset. Until the converter side is back and linked they return pslverr, so the
// access whose setup phase is the first cycle after the release must fail. The first read that
// completes normally must return the register model's value, the reset value, although the
// register held another value before the reset. A write at that delay must land or leave the
// register unchanged.
task automatic reset_adc_first_okay(elb_env env, bit long_pulse);
  localparam int unsigned MAX_DELAY = 48;
  elb_apb_access_t item;
  bit [APB_ADDR_W-1:0] addr;
  bit [31:0] written;
  bit [31:0] value;
  bit slverr;
  int okay_delay;
  realtime release_time;

  stream_tb_setup(env, 8, 2);
  okay_delay = -1;
  for (int delay = 0; delay <= MAX_DELAY && okay_delay < 0; delay++) begin
    addr = REG_GAIN0 + APB_ADDR_W'(4 * (1 + delay % 3));
    reset_tb_gain_write(env, addr);

    item = '{default: 0};
    item.addr = addr;
    reset_tb_adc_pulse_with_access(env, long_pulse, delay, item, release_time);
    if (item.aborted || item.timed_out) begin
      env.fail($sformatf("reset: read 0x%03h %0d cycles after the converter reset never completed",
                         addr, delay));
    end else if (!item.slverr) begin
      okay_delay = delay;
      if (delay == 0)
        env.fail("reset: converter read in the first cycle after the converter reset returned OKAY");
      if (item.rdata !== env.reg_model.read_value(addr))
        env.fail($sformatf("reset: read 0x%03h %0d cycles after the converter reset: 0x%08h, expected 0x%08h",
                           addr, delay, item.rdata, env.reg_model.read_value(addr)));
    end
    $display("reset: read 0x%03h with its setup phase on sys_clk edge %0d after the release: %s after %0d wait states",
             addr, delay + 1, item.slverr ? "pslverr" : "okay", item.wait_states);
    reset_tb_wait_linked(env);
    env.reg_model.conv_linked();

    // Refused reads changed nothing
    stream_tb_read(env, addr, value);
    if (value !== env.reg_model.read_value(addr))
      env.fail($sformatf("reset: 0x%03h reads 0x%08h once linked, expected 0x%08h", addr, value,
                         env.reg_model.read_value(addr)));
  end
  if (okay_delay < 0)
    env.fail($sformatf("reset: no converter read completed within %0d cycles of the converter reset",
                       MAX_DELAY));

  // A write at the same delay lands, or returns pslverr and changes nothing
  if (okay_delay >= 0) begin
    addr = REG_GAIN0 + APB_ADDR_W'(4 * 2);
    reset_tb_gain_write(env, addr);
    item = '{default: 0};
    item.write = 1'b1;
    item.addr = addr;
    item.wdata = 32'($urandom_range(GAIN_MIN, GAIN_MAX));
    item.strb = 4'hF;
    reset_tb_adc_pulse_with_access(env, long_pulse, okay_delay, item, release_time);
    if (item.aborted || item.timed_out) env.fail("reset: write after the converter reset never completed");
    else if (!item.slverr) env.reg_model.apply_write(addr, item.wdata, item.strb);
    $display("reset: write 0x%03h with its setup phase on sys_clk edge %0d after the release: %s",
             addr, okay_delay + 1, item.slverr ? "pslverr" : "okay");
    reset_tb_wait_linked(env);
    env.reg_model.conv_linked();
    stream_tb_read(env, addr, value);
    if (value !== env.reg_model.read_value(addr))
      env.fail($sformatf("reset: 0x%03h reads 0x%08h after the write, expected 0x%08h", addr, value,
                         env.reg_model.read_value(addr)));
  end
  stream_tb_finish(env);
endtask

// A gain other than its reset value, written and checked while the converter side is linked
task automatic reset_tb_gain_write(elb_env env, bit [APB_ADDR_W-1:0] addr);
  bit [31:0] value;
  bit slverr;
  value = 32'($urandom_range(GAIN_MIN, GAIN_ONE - 1));
  env.apb.write(addr, value, slverr);
  if (slverr) env.fail($sformatf("reset: write of 0x%08h to 0x%03h returned pslverr", value, addr));
  else env.reg_model.apply_write(addr, value, 4'hF);
endtask

// A converter reset pulse, one adc_clk cycle or long, released a little after a sys_clk edge.
// The access's setup phase is sampled on the first edge after the release and `delay` cycles on.
task automatic reset_tb_adc_pulse_with_access(elb_env env, bit long_pulse, int delay,
                                              inout elb_apb_access_t item,
                                              output realtime release_time);
  env.wait_sys(4);
  env.clear_of_edges();
  env.set_adc_reset(1'b1);
  env.reg_model.reset_conv();
  env.reg_model.conv_ready = 1'b0;
  if (long_pulse) env.wait_adc(10 + $urandom_range(30));
  else #(12.5ns);
  release_time = 0;
  fork
    begin
      repeat (delay) @(env.apb_vif.cb);
      env.apb.access(item);
    end
    begin
      @(env.apb_vif.cb);
      #($urandom_range(1500, 3000) * 1ps);
      env.clear_of_edges();
      release_time = $realtime;
      env.set_adc_reset(1'b0);
    end
  join
  if (item.start_time <= release_time || item.start_time - release_time > 10.5ns + delay * 10.417ns)
    env.fail($sformatf("reset: setup phase sampled at %0t, not %0d cycles after the release at %0t",
                       item.start_time, delay, release_time));
endtask

// Until STATUS shows the converter side ready, polled on system registers only
task automatic reset_tb_wait_linked(elb_env env);
  bit [31:0] status;
  int unsigned polls;
  polls = 0;
  do begin
    stream_tb_read(env, REG_STATUS, status);
    polls++;
  end while (!status[STATUS_CONV_READY] && polls < 200);
  if (!status[STATUS_CONV_READY]) env.fail("reset: converter side never linked after its reset");
endtask

// CONV_READY on the status port: low within fall_limit sys_clk cycles of the call, then high
// again within rise_limit. The system side learns of a converter reset through synchronizers, so a
// read straight after a short pulse can still find CONV_READY high from before it.
task automatic reset_tb_wait_ready_cycle(elb_env env, string what, int unsigned fall_limit,
                                         int unsigned rise_limit, output int unsigned rise_cycles);
  int unsigned cycles;
  cycles = 0;
  do begin
    @(env.sys_vif.mon_cb);
    cycles++;
  end while (env.sys_vif.mon_cb.status[STATUS_CONV_READY] !== 1'b0 && cycles < fall_limit);
  if (env.sys_vif.mon_cb.status[STATUS_CONV_READY] !== 1'b0)
    env.fail($sformatf("reset: %s: CONV_READY did not fall within %0d sys_clk cycles", what, fall_limit));
  rise_cycles = 0;
  do begin
    @(env.sys_vif.mon_cb);
    rise_cycles++;
  end while (env.sys_vif.mon_cb.status[STATUS_CONV_READY] !== 1'b1 && rise_cycles < rise_limit);
  if (env.sys_vif.mon_cb.status[STATUS_CONV_READY] !== 1'b1)
    env.fail($sformatf("reset: %s: CONV_READY did not rise within %0d sys_clk cycles of its fall", what,
                       rise_limit));
endtask

// Sub-converters of a set of over-range lanes
function automatic bit [SUBADCS-1:0] reset_tb_subs_of(bit [LANES-1:0] lanes);
  bit [SUBADCS-1:0] subs;
  subs = '0;
  for (int unsigned i = 0; i < LANES; i++) if (lanes[i]) subs[i%SUBADCS] = 1'b1;
  return subs;
endfunction

// ALARM and OVR_CAPTURE cleared, then read back once the clear has reached the status copy
task automatic reset_tb_clear_over_range(elb_env env, string what);
  bit [31:0] alarm;
  bit [31:0] capture;
  bit slverr;
  env.apb.write(REG_ALARM, TB_ALARM_BITS, slverr);
  if (slverr) env.fail($sformatf("reset: %s: ALARM clear returned pslverr", what));
  env.apb.write(REG_OVR_CAPTURE, 32'hF, slverr);
  if (slverr) env.fail($sformatf("reset: %s: OVR_CAPTURE clear returned pslverr", what));
  env.wait_adc(60);
  stream_tb_read(env, REG_ALARM, alarm);
  stream_tb_read(env, REG_OVR_CAPTURE, capture);
  if (alarm[ALARM_OVER_RANGE] !== 1'b0 || capture !== 32'h0)
    env.fail($sformatf("reset: %s: ALARM 0x%08h, OVR_CAPTURE 0x%08h after the clear", what, alarm,
                       capture));
endtask

// Over-range results of a flagged beat once the converter side is linked: OVR_CAPTURE at once, then
// 100 converter cycles later ALARM and both status copies. They show exactly the expected
// sub-converters, ALARM.OVER_RANGE is set when any is expected and clear otherwise, and alarm_irq
// follows ALARM under the reset mask.
task automatic reset_tb_check_over_range(elb_env env, bit [SUBADCS-1:0] expected, string what);
  bit [31:0] capture;
  bit [31:0] alarm;
  bit [31:0] status;
  bit [31:0] conv_status;
  bit [31:0] status_port;
  bit irq;

  stream_tb_read(env, REG_OVR_CAPTURE, capture);
  env.wait_adc(100);
  stream_tb_read(env, REG_ALARM, alarm);
  stream_tb_read(env, REG_STATUS, status);
  stream_tb_read(env, REG_CONV_STATUS, conv_status);
  @(env.sys_vif.mon_cb);
  status_port = env.sys_vif.mon_cb.status;
  irq = env.sys_vif.mon_cb.alarm_irq;

  if (capture !== 32'(expected))
    env.fail($sformatf("reset: %s: OVR_CAPTURE 0x%08h, expected 0x%08h", what, capture, 32'(expected)));
  if (alarm[ALARM_OVER_RANGE] !== (expected != 0))
    env.fail($sformatf("reset: %s: ALARM 0x%08h, OVER_RANGE expected %0b", what, alarm, expected != 0));
  if (alarm[ALARM_FRAME] !== 1'b0 || alarm[ALARM_UNDERFLOW] !== 1'b0 || alarm[ALARM_OVERFLOW] !== 1'b0)
    env.fail($sformatf("reset: %s: ALARM 0x%08h, no frame, underflow or overflow alarm expected", what,
                       alarm));
  if (irq !== |(alarm & TB_RESET_ALARM_MASK))
    env.fail($sformatf("reset: %s: alarm_irq %0b with ALARM 0x%08h", what, irq, alarm));
  if (status[STATUS_OVER_RANGE_LSB+:SUBADCS] !== expected ||
      status_port[STATUS_OVER_RANGE_LSB+:SUBADCS] !== expected ||
      conv_status[2+:SUBADCS] !== expected)
    env.fail($sformatf(
             "reset: %s: over-range fields of STATUS 0x%08h, status port 0x%08h, CONV_STATUS 0x%08h, expected 0x%01h",
             what,
             status,
             status_port,
             conv_status,
             expected
             ));
  $display("reset: %s: OVR_CAPTURE 0x%08h, ALARM 0x%08h, STATUS 0x%08h, CONV_STATUS 0x%08h", what,
           capture, alarm, status, conv_status);
endtask

// A converter reset pulse that holds adc_rst_n low over `low_edges` rising edges, asserted and
// released between edges, with over-range on the beat sampled on rising edge `flag_edge` after the
// release (0 names the last edge sampled while adc_rst_n was low). Returns the flagged beat.
task automatic reset_tb_adc_pulse_over_range(elb_env env, int unsigned low_edges, int unsigned flag_edge,
                                             bit [LANES-1:0] lanes, output longint unsigned flag_beat);
  longint unsigned first_low;
  realtime assert_delay;
  realtime release_delay;

  // Just after an edge, no pulse in the beats still in the datapath
  stream_tb_wait_pulse_free(env, 0, 14);
  first_low = env.conv.next_beat();
  flag_beat = first_low + low_edges + flag_edge - 1;
  env.conv.force_over_range[flag_beat] = lanes;
  assert_delay  = $urandom_range(500, 10000) * 1ps;
  release_delay = $urandom_range(1000, 11000) * 1ps;
  #(assert_delay);
  env.set_adc_reset(1'b1);
  repeat (low_edges) @(posedge env.adc_vif.clk);
  #(release_delay);
  env.set_adc_reset(1'b0);
  #1;
  if (env.conv.next_beat() != first_low + low_edges || !env.conv.beats[first_low].in_reset ||
      !env.conv.beats[first_low+low_edges-1].in_reset)
    env.fail("reset: the converter reset did not cover the planned edges; stimulus error");
  $display("reset: adc_rst_n low over %0d edges from beat %0d, released %.3f ns after an edge, over-range 0x%04h on edge %0d (beat %0d)",
           low_edges, first_low, release_delay / 1ns, lanes, flag_edge, flag_beat);
endtask

// A single over-range lane on the beat sampled on the third to eighth rising edge after a converter
// reset over one to three edges, every pair once. Every such beat is processed, so its
// sub-converter's capture bit and the over-range alarm must both follow.
task automatic reset_adc_alarm_ovr(elb_env env);
  localparam int unsigned FLAG_EDGES = 6;
  localparam int unsigned ROUNDS = 3 * FLAG_EDGES;
  longint unsigned flag_beat;
  bit [LANES-1:0] lanes;
  int unsigned flag_edge;
  int unsigned low_edges;
  int unsigned rise_cycles;

  stream_tb_setup(env, 16, 1);
  env.sb.drops_forbidden = 1'b1;
  stream_tb_ready(env, 100);
  void'(stream_tb_start_train(env, 16));
  stream_tb_wait_lock(env, 400);

  for (int unsigned round = 0; round < ROUNDS; round++) begin
    env.wait_adc(100 + $urandom_range(40));
    reset_tb_clear_over_range(env, $sformatf("round %0d", round));
    flag_edge = 3 + round % FLAG_EDGES;
    low_edges = 1 + round / FLAG_EDGES;
    lanes = LANES'(1) << $urandom_range(LANES - 1);
    reset_tb_adc_pulse_over_range(env, low_edges, flag_edge, lanes, flag_beat);
    reset_tb_wait_ready_cycle(env, $sformatf("round %0d", round), 32, 200, rise_cycles);
    reset_tb_check_over_range(env, reset_tb_subs_of(lanes),
                              $sformatf("round %0d, over-range on edge %0d after adc_rst_n", round, flag_edge));
    stream_tb_wait_lock(env, 600);
  end
  stream_tb_finish(env, 1'b0);
endtask

// Over-range on every lane of a beat sampled while the converter domain is still in reset: on the
// last edge with adc_rst_n low, or on the first or second rising edge after it rises, with the pin low
// over one to three edges, every pair once. No such beat may be captured, shown in a status copy or
// raise the over-range alarm.
task automatic reset_adc_ovr_in_reset(elb_env env);
  localparam int unsigned ROUNDS = 9;
  longint unsigned flag_beat;
  int unsigned flag_edge;
  int unsigned rise_cycles;

  stream_tb_setup(env, 16, 1);
  env.sb.drops_forbidden = 1'b1;
  stream_tb_ready(env, 100);
  void'(stream_tb_start_train(env, 16));
  stream_tb_wait_lock(env, 400);

  for (int unsigned round = 0; round < ROUNDS; round++) begin
    env.wait_adc(100 + $urandom_range(40));
    reset_tb_clear_over_range(env, $sformatf("round %0d", round));
    flag_edge = 2 - round % 3;
    reset_tb_adc_pulse_over_range(env, 1 + round / 3, flag_edge, '1, flag_beat);
    reset_tb_wait_ready_cycle(env, $sformatf("round %0d", round), 32, 200, rise_cycles);
    reset_tb_check_over_range(env, '0,
                              $sformatf("round %0d, over-range on edge %0d after adc_rst_n", round, flag_edge));
    stream_tb_wait_lock(env, 600);
  end
  stream_tb_finish(env, 1'b0);
endtask

// System reset pulses that hold sys_rst_n low over 0 to 6 rising edges of sys_clk while the
// converter side runs on, with one over-range lane on the beat sampled on the first, second or
// third rising edge of adc_clk after sys_rst_n rises. The system registers start again from their
// reset values, and that event comes after the release, so ALARM.OVER_RANGE must be set.
task automatic reset_sys_alarm_ovr(elb_env env);
  localparam int unsigned MAX_LOW_EDGES = 6;
  localparam int unsigned FLAG_EDGES = 3;
  localparam realtime ADC_PERIOD = 12.5ns;
  localparam realtime EDGE_MARGIN = 0.3ns;
  realtime sys_period;
  realtime sys_edge;
  realtime adc_edge;
  realtime release_time;
  realtime assert_time;
  realtime low_start;
  realtime low_end;
  realtime edge_time;
  longint unsigned next;
  longint unsigned flag_beat;
  bit [LANES-1:0] lanes;
  int unsigned low_edges;
  int unsigned flag_edge;
  int unsigned counted_edges;
  int unsigned resets_before;
  longint unsigned cycles_at_assert;

  stream_tb_setup(env, 16, 1);
  env.sb.drops_forbidden = 1'b1;
  stream_tb_ready(env, 100);
  void'(stream_tb_start_train(env, 16));
  stream_tb_wait_lock(env, 400);

  @(posedge env.sys_vif.clk);
  sys_edge = $realtime;
  @(posedge env.sys_vif.clk);
  sys_period = $realtime - sys_edge;

  for (int unsigned round = 0; round < (MAX_LOW_EDGES + 1) * FLAG_EDGES; round++) begin
    env.wait_adc(100 + $urandom_range(40));
    reset_tb_clear_over_range(env, $sformatf("round %0d", round));
    low_edges = round % (MAX_LOW_EDGES + 1);
    flag_edge = 1 + round / (MAX_LOW_EDGES + 1);
    lanes = LANES'(1) << $urandom_range(LANES - 1);

    // Release between adc_clk edges 8 and 9 from here and clear of every sys_clk edge, so the
    // first rising edge of adc_clk after it samples beat next + 8
    @(posedge env.sys_vif.clk);
    sys_edge = $realtime;
    @(posedge env.adc_vif.clk);
    adc_edge = $realtime;
    #1;
    next = env.conv.next_beat();
    do begin
      release_time = adc_edge + 8 * ADC_PERIOD + $urandom_range(1000, 11500) * 1ps;
      edge_time = sys_edge + real'($floor((release_time - sys_edge) / sys_period)) * sys_period;
    end while (release_time - edge_time < 1ns || edge_time + sys_period - release_time < EDGE_MARGIN);

    // edge_time is the last sys_clk edge before the release; the pin falls after the edge that
    // leaves exactly low_edges of them inside the pulse
    low_start = edge_time - real'(low_edges) * sys_period;
    low_end = low_edges == 0 ? release_time : low_start + sys_period;
    assert_time = low_start + EDGE_MARGIN + $urandom_range(1000) * 1.0e-3 * (low_end - low_start - 2 * EDGE_MARGIN);
    flag_beat = next + 8 + flag_edge - 1;
    env.conv.force_over_range[flag_beat] = lanes;
    resets_before = env.apb.reset_count;

    #(assert_time - $realtime);
    env.set_sys_reset(1'b1);
    cycles_at_assert = env.apb.cycle_count;
    #(release_time - $realtime);
    counted_edges = int'(env.apb.cycle_count - cycles_at_assert);
    env.set_sys_reset(1'b0);
    #1;
    if (counted_edges != low_edges || env.conv.next_beat() != next + 8 || env.apb.reset_count != resets_before + 1)
      env.fail($sformatf("reset: round %0d: sys_rst_n low over %0d sys_clk edges, planned %0d; stimulus error",
                         round, counted_edges, low_edges));
    $display("reset: round %0d: sys_rst_n low for %.3f ns over %0d sys_clk edges, over-range 0x%04h on adc_clk edge %0d after the release (beat %0d)",
             round, (release_time - assert_time) / 1ns, low_edges, lanes, flag_edge, flag_beat);

    reset_tb_wait_linked(env);
    reset_tb_check_over_range(env, reset_tb_subs_of(lanes),
                              $sformatf("round %0d, over-range on edge %0d after sys_rst_n", round, flag_edge));
  end
  stream_tb_finish(env, 1'b0);
endtask

// A legal value of a converter register other than its reset value and `other`, in the form a
// read returns
function automatic bit [31:0] reset_tb_legal_value(elb_env env, bit [APB_ADDR_W-1:0] addr,
                                                    bit [31:0] other);
  elb_reg_info_t info;
  bit [31:0] value;
  void'(env.reg_model.lookup(addr, info));
  do begin
    case (info.check)
      CHECK_GAIN: value = 32'($urandom_range(GAIN_MAX, GAIN_MIN));
      CHECK_OFFSET: value = 32'($urandom_range(2 * OFFSET_MAX) - OFFSET_MAX);
      CHECK_SKEW: value = 32'($urandom_range(2 * SKEW_MAX) - SKEW_MAX);
      default: value = $urandom & info.write_mask;
    endcase
  end while (!elb_reg_model::value_legal(info.check, value) || value == info.reset_value ||
             value == other);
  return value;
endfunction

// Store writes at the probe from every source, with the edge each landed on and its time
class reset_tb_write_log;
  virtual elb_adc_if adc_vif;
  virtual elb_probe_if probe_vif;
  longint unsigned edge_number[$];
  realtime land_time[$];
  int unsigned index[$];
  bit [31:0] data[$];
  int unsigned source[$];

  function new(virtual elb_adc_if adc_vif, virtual elb_probe_if probe_vif);
    this.adc_vif = adc_vif;
    this.probe_vif = probe_vif;
  endfunction

  task run();
    forever begin
      @(probe_vif.mon_cb);
      if (adc_vif.mon_cb.rst_n === 1'b1 && probe_vif.mon_cb.store_write_valid === 1'b1) begin
        edge_number.push_back(probe_vif.mon_cb.edge_count);
        land_time.push_back($realtime);
        index.push_back(int'(probe_vif.mon_cb.store_write_index));
        data.push_back(32'(probe_vif.mon_cb.store_write_data));
        source.push_back(int'(probe_vif.mon_cb.store_write_source));
      end
    end
  endtask

  // Writes from one source on edges first..last, of one word, or of any word when word is negative
  function int unsigned count(int word, int unsigned from_source, longint unsigned first,
                              longint unsigned last);
    int unsigned found;
    found = 0;
    foreach (edge_number[i])
      if ((word < 0 || index[i] == word) && source[i] == from_source && edge_number[i] >= first &&
          edge_number[i] <= last)
        found++;
    return found;
  endfunction

  // The first write of a word from one source on or after an edge, as its place in the log, or -1
  function int first_write(int unsigned word, int unsigned from_source, longint unsigned from_edge);
    foreach (edge_number[i])
      if (index[i] == word && source[i] == from_source && edge_number[i] >= from_edge) return i;
    return -1;
  endfunction

  // The first bridge landing of a word with a value after a time, or a negative time when none
  function realtime landing(int unsigned word, bit [31:0] value, realtime after);
    foreach (land_time[i])
      if (land_time[i] > after && index[i] == word && source[i] == REQ_BRIDGE && data[i] == value)
        return land_time[i];
    return -1.0;
  endfunction
endclass

// A converter reset whose fall is swept across a converter-side access, from the setup phase to
// a few system cycles after pready, in steps that are a fraction of either clock period and share
// no factor with them. The kinds are a read and a write of a coefficient and of a configuration
// word, each with short and long pulses. The access must complete, with pslverr when the reset came
// before the converter side could have answered (before the access phase, or before a write
// landed), and normally when the reset came after pready. A read that completes normally returns
// the value from before the reset. Afterwards CONV_READY must fall and rise again, the register
// reads its reset value, a new write lands and reads back, and an over-range beat raises its alarm.
task automatic reset_adc_during_ack(elb_env env);
  localparam int unsigned KINDS = 4;
  localparam int unsigned CALIBRATIONS = 32;
  localparam int unsigned TAIL_CYCLES = 6;
  localparam realtime STEP = 1.37ns;
  reset_tb_write_log log;
  elb_apb_access_t item;
  elb_reg_info_t info;
  bit [APB_ADDR_W-1:0] addr;
  bit [APB_ADDR_W-1:0] config_addrs[$];
  bit [31:0] old_value;
  bit [31:0] value;
  bit [31:0] next_value;
  bit [LANES-1:0] lanes;
  bit slverr;
  bit long_pulse;
  bit is_write;
  bit coefficient;
  int unsigned word;
  int unsigned coef_words;
  int unsigned rise_cycles;
  int unsigned max_rise;
  int unsigned rounds;
  int unsigned refused;
  int unsigned completed;
  int unsigned zone_count[3];
  realtime setup_time;
  realtime reset_time;
  realtime land;
  realtime span;
  realtime offset;
  realtime longest;

  stream_tb_setup(env, 16, 1);
  log = new(env.adc_vif, env.probe_vif);
  fork
    log.run();
  join_none
  config_addrs = '{REG_LOCK_CFG, REG_RUNAWAY_CFG, REG_DWELL_CFG, REG_CENTRE_CFG, REG_MON_LEVEL};
  coef_words = env.cfg.is_gos() ? 3 * SUBADCS : 2 * SUBADCS;
  max_rise = 0;
  refused = 0;
  completed = 0;
  rounds = 0;
  zone_count = '{0, 0, 0};

  // Longest undisturbed access, setup phase included, over every kind and many clock phases
  longest = 0;
  for (int unsigned n = 0; n < CALIBRATIONS; n++) begin
    is_write = n % 2;
    coefficient = (n / 2) % 2 == 0;
    addr = coefficient ? REG_CONV_BASE + APB_ADDR_W'(4 * $urandom_range(coef_words - 1)) :
        config_addrs[$urandom_range(config_addrs.size() - 1)];
    item = '{default: 0};
    item.write = is_write;
    item.addr = addr;
    item.wdata = is_write ? reset_tb_legal_value(env, addr, '0) : '0;
    item.strb = is_write ? 4'hF : 4'h0;
    env.apb.idle($urandom_range(4));
    env.apb.access(item);
    if (item.slverr || item.timed_out) env.fail($sformatf("reset: calibration access to 0x%03h failed", addr));
    if (item.ready_time - item.start_time + 10.417ns > longest)
      longest = item.ready_time - item.start_time + 10.417ns;
    void'(env.reg_model.lookup(addr, info));
    if (is_write) env.apb.write(addr, info.reset_value, slverr);
  end
  span = longest + TAIL_CYCLES * 10.417ns;
  $display("reset: longest converter-side access %.1f ns, reset swept over %.1f ns in steps of %.2f ns",
           longest / 1ns, span / 1ns, STEP / 1ns);

  for (int unsigned kind = 0; kind < 2 * KINDS; kind++) begin
    is_write = kind % 2;
    coefficient = (kind / 2) % 2 == 0;
    long_pulse = kind >= KINDS;

    for (offset = 0; offset < span; offset += STEP) begin
      rounds++;
      addr = coefficient ? REG_CONV_BASE + APB_ADDR_W'(4 * $urandom_range(coef_words - 1)) :
          config_addrs[$urandom_range(config_addrs.size() - 1)];
      void'(env.reg_model.lookup(addr, info));
      word = (addr - REG_CONV_BASE) >> 2;

      // A value other than the reset value, so the reset shows
      old_value = reset_tb_legal_value(env, addr, '0);
      env.apb.write(addr, old_value, slverr);
      if (slverr) env.fail($sformatf("reset: write of 0x%08h to 0x%03h before the reset refused", old_value, addr));

      item = '{default: 0};
      item.write = is_write;
      item.addr = addr;
      item.wdata = is_write ? reset_tb_legal_value(env, addr, old_value) : '0;
      item.strb = is_write ? 4'hF : 4'h0;
      reset_time = 0;
      setup_time = 0;
      fork
        begin
          env.apb.idle($urandom_range(3));
          env.apb.access(item);
        end
        begin
          @(posedge env.apb_vif.psel);
          setup_time = $realtime;
          #(offset);
          env.set_adc_reset(1'b1);
          reset_time = $realtime;
          if (long_pulse) begin
            env.wait_adc(10 + $urandom_range(30));
            #($urandom_range(500, 12000) * 1ps);
          end else begin
            #($urandom_range(3000, 14000) * 1ps);
          end
          env.set_adc_reset(1'b0);
        end
      join
      land = is_write ? log.landing(word, item.wdata, setup_time) : -1.0;

      // Outcome of the access against the moment of the reset
      if (item.timed_out || item.aborted) begin
        env.fail($sformatf("reset: %s 0x%03h with a converter reset %.3f ns after the setup phase never completed",
                           is_write ? "write" : "read", addr, (reset_time - setup_time) / 1ns));
      end else begin
        if (item.slverr) refused++;
        else completed++;
        if (reset_time <= item.start_time) zone_count[0]++;
        else if (reset_time <= item.ready_time) zone_count[1]++;
        else zone_count[2]++;
        if (!item.slverr && reset_time <= item.start_time)
          env.fail($sformatf("reset: %s 0x%03h: converter reset %.3f ns before the access phase, no pslverr",
                             is_write ? "write" : "read", addr, (item.start_time - reset_time) / 1ns));
        if (item.slverr && reset_time > item.ready_time)
          env.fail($sformatf("reset: %s 0x%03h: pslverr with the converter reset %.3f ns after pready",
                             is_write ? "write" : "read", addr, (reset_time - item.ready_time) / 1ns));
        if (is_write && !item.slverr && (land < 0 || land >= reset_time || land <= item.start_time))
          env.fail($sformatf(
                   "reset: write 0x%03h completed normally with the converter reset %.3f ns after the access phase began, but the value did not land before the reset (landing at %.3f ns)",
                   addr, (reset_time - item.start_time) / 1ns, land / 1ns));
        if (is_write && land >= 0 && land > reset_time)
          env.fail($sformatf("reset: write 0x%03h landed at %.3f ns, after the converter reset at %.3f ns",
                             addr, land / 1ns, reset_time / 1ns));
        if (!is_write && !item.slverr && item.rdata !== old_value)
          env.fail($sformatf(
                   "reset: read 0x%03h with a converter reset %.3f ns after the access phase began returned 0x%08h, expected 0x%08h",
                   addr, (reset_time - item.start_time) / 1ns, item.rdata, old_value));
      end

      // The link goes down and comes back
      reset_tb_wait_ready_cycle(env, $sformatf("%s 0x%03h", is_write ? "write" : "read", addr), 32,
                                200, rise_cycles);
      if (rise_cycles > max_rise) max_rise = rise_cycles;

      // The register is back at its reset value, then takes a new write
      env.apb.read(addr, value, slverr);
      if (slverr || value !== info.reset_value)
        env.fail($sformatf("reset: 0x%03h reads 0x%08h (pslverr %0b) after the converter reset, expected 0x%08h",
                           addr, value, slverr, info.reset_value));
      next_value = reset_tb_legal_value(env, addr, '0);
      env.apb.write(addr, next_value, slverr);
      if (slverr) env.fail($sformatf("reset: write of 0x%08h to 0x%03h after the link returned refused", next_value, addr));
      env.apb.read(addr, value, slverr);
      if (slverr || value !== next_value)
        env.fail($sformatf("reset: 0x%03h reads 0x%08h (pslverr %0b) after a write of 0x%08h", addr, value,
                           slverr, next_value));

      // Back to the reset value, so no monitor setting raises an alarm of its own below
      env.apb.write(addr, info.reset_value, slverr);

      // Converter-side events still reach ALARM
      reset_tb_clear_over_range(env, $sformatf("%s 0x%03h", is_write ? "write" : "read", addr));
      lanes = LANES'(1) << $urandom_range(LANES - 1);
      env.conv.force_over_range[env.conv.next_beat() + 2] = lanes;
      env.wait_adc(4);
      reset_tb_check_over_range(env, reset_tb_subs_of(lanes),
                                $sformatf("%s 0x%03h, converter reset %.3f ns after the setup phase",
                                          is_write ? "write" : "read", addr, offset / 1ns));
    end
    $display("reset: %s %s with %s pulses swept", is_write ? "write" : "read",
             coefficient ? "coefficient" : "configuration", long_pulse ? "long" : "short");
  end
  $display("reset: %0d rounds, %0d accesses refused, %0d completed, CONV_READY back within %0d sys_clk cycles",
           rounds, refused, completed, max_rise);
  $display("reset: adc_rst_n fell before the access phase in %0d rounds, inside it in %0d, after pready in %0d",
           zone_count[0], zone_count[1], zone_count[2]);
  if (refused == 0 || completed == 0 || zone_count[0] == 0 || zone_count[1] == 0 || zone_count[2] == 0)
    env.fail("reset: the sweep did not reach every outcome and zone; stimulus error");
  stream_tb_finish(env);
endtask


typedef enum int {
  HELD_FRAME_CFG,
  HELD_OVR_CAPTURE,
  HELD_SCRUB_COUNT,
  HELD_OFFSET
} reset_tb_held_kind_e;

// One write held through a system reset, and where the reset fell
class reset_tb_held;
  reset_tb_held_kind_e kind;
  elb_apb_access_t item;

  // The reset is placed after the bridge landing of `word` at the probe or, for a register outside
  // the store (word negative), after converter edge anchor_edge
  int word;
  longint unsigned anchor_edge;
  int unsigned cycle;
  int unsigned low_edges;

  // First converter edge after the pready that an undisturbed write of the same phase gets
  longint unsigned fence_edge;

  longint unsigned anchored_edge;
  realtime anchor_time;
  int unsigned used_cycle;
  bit fell;
  realtime fall_time;
  realtime release_time;
  longint unsigned release_edge;
  int unsigned upsets;

  function new(reset_tb_held_kind_e kind, bit [APB_ADDR_W-1:0] addr, bit [31:0] data);
    this.kind = kind;
    item = '{default: 0};
    item.write = 1'b1;
    item.addr = addr;
    item.wdata = data;
    item.strb = 4'hF;
    word = -1;
    anchor_edge = 0;
    cycle = 0;
    low_edges = 0;
    fence_edge = 0;
    anchored_edge = 0;
    anchor_time = 0;
    used_cycle = 0;
    fell = 1'b0;
    fall_time = 0;
    release_time = 0;
    release_edge = 0;
    upsets = 0;
  endfunction
endclass

// Rounds of converter-side writes held through a short system reset (see reset_sys_write_held)
class reset_tb_held_test;
  localparam realtime EDGE_MARGIN = 0.3ns;
  localparam int unsigned KINDS = 4;
  // Converter cycles from the release of sys_rst_n to the relink, at most
  localparam int unsigned RELINK_EDGES = 13;

  elb_env env;
  reset_tb_write_log log;
  realtime sys_edge;
  realtime sys_period;
  int sites[$];
  int unsigned site_words[$];
  longint unsigned scrub_read_edge;
  int unsigned scrub_read_word;
  bit [31:0] loop_acq;
  bit [31:0] offsets[SUBADCS];
  int unsigned frame_rounds;
  int unsigned rounds[KINDS];
  int unsigned in_window[KINDS];
  int unsigned ready_first[KINDS];
  int unsigned ordered[KINDS];
  int unsigned failed[KINDS];

  function new(elb_env env);
    this.env = env;
    log = new(env.adc_vif, env.probe_vif);
    frame_rounds = 0;
    foreach (offsets[k]) offsets[k] = '0;
    foreach (rounds[k]) begin
      rounds[k] = 0;
      in_window[k] = 0;
      ready_first[k] = 0;
      ordered[k] = 0;
      failed[k] = 0;
    end
  endfunction

  static function string kind_name(reset_tb_held_kind_e kind);
    case (kind)
      HELD_FRAME_CFG: return "FRAME_CFG";
      HELD_OVR_CAPTURE: return "OVR_CAPTURE";
      HELD_SCRUB_COUNT: return "SCRUB_COUNT";
      default: return "OFFSET";
    endcase
  endfunction

  function void fail(string msg);
    env.fail($sformatf("reset: %s", msg));
  endfunction

  // Traffic locked with L = 1, M = 4 and a pulse every 4 beats, the probe log, the system clock's
  // edges, and the store words to upset
  task setup();
    int site;
    stream_tb_setup(env, 1, 4);
    env.sb.drops_forbidden = 1'b1;
    stream_tb_ready(env, 100);
    fork
      log.run();
    join_none
    void'(stream_tb_start_train(env, 4));
    stream_tb_wait_lock(env, 200);
    stream_tb_read(env, REG_LOOP_ACQ, loop_acq);

    @(posedge env.sys_vif.clk);
    sys_edge = $realtime;
    @(posedge env.sys_vif.clk);
    sys_period = $realtime - sys_edge;

    // Every store word but FRAME_CFG, which the aligner follows, and LOOP_ACQ, which times the
    // rounds
    for (int unsigned word = 0; word < STORE_WORDS; word++) begin
      if (word == WORD_FRAME_CFG || word == WORD_LOOP_ACQ) continue;
      site = upset_store_site(word);
      if (site >= 0) begin
        sites.push_back(site);
        site_words.push_back(word);
      end
    end
    if (sites.size() < 20)
      fail($sformatf("%0d store word taps found; the taps are not bound", sites.size()));
  endtask

  // Just after converter edge call_edge - 1, which must still be ahead
  task wait_call_edge(longint unsigned call_edge);
    do begin
      @(posedge env.adc_vif.clk);
      #1;
    end while (env.conv.next_beat() < call_edge);
    if (env.conv.next_beat() != call_edge)
      fail($sformatf("call on edge %0d planned, edge %0d reached; stimulus error", call_edge,
                     env.conv.next_beat()));
  endtask

  // The next call edge on the same phase of the two clocks (5:6), 20 edges ahead or more
  function longint unsigned same_phase(longint unsigned call_edge);
    longint unsigned next;
    next = call_edge;
    while (next < env.conv.next_beat() + 20) next += 5;
    return next;
  endfunction

  // Landing edge and fence of a write of LOOP_ACQ with its own value, called like the held write,
  // both counted from the call edge
  task timing(longint unsigned call_edge, output int land_delay, output int fence_delay);
    elb_apb_access_t item;
    bit slverr;
    int position;
    wait_call_edge(call_edge);
    env.apb.write(REG_LOOP_ACQ, loop_acq, slverr);
    item = env.apb.last();
    if (slverr || item.timed_out) fail("LOOP_ACQ write for the timing refused");
    position = log.first_write(WORD_LOOP_ACQ, REQ_BRIDGE, call_edge);
    land_delay = position < 0 ? -1 : int'(log.edge_number[position] - call_edge);
    fence_delay = int'(env.conv.first_edge_after(item.ready_time) - call_edge);
    if (position < 0) fail("the LOOP_ACQ write for the timing never reached the store probe");
  endtask

  // Until every site in the list has its three copies equal again, counted in converter edges
  task wait_repaired(int list[$], int unsigned limit, output int unsigned cycles);
    bit agree;
    cycles = 0;
    forever begin
      agree = 1'b1;
      foreach (list[i]) if (!upset_word_agrees(list[i])) agree = 1'b0;
      if (agree || cycles > limit) return;
      @(posedge env.adc_vif.clk);
      #1;
      cycles++;
    end
  endtask

  // First edge at or after `from` on which the scrubber reads the copies of a word. It visits one
  // word per cycle in index order, so the reads follow from the one it made of scrub_read_word on
  // scrub_read_edge.
  function longint unsigned next_read(int unsigned word, longint unsigned from);
    longint distance;
    distance = longint'(scrub_read_edge) + longint'(word) - longint'(scrub_read_word) -
        longint'(from);
    distance = distance % longint'(STORE_WORDS);
    if (distance < 0) distance += STORE_WORDS;
    return from + longint'(distance);
  endfunction

  // The held write and the reset pulse. The reset falls in sys_clk cycle `cycle` after the anchor,
  // where cycle 0 is the one that holds the anchor edge, and is low over `low_edges` rising edges
  // of sys_clk. It is left out when pready comes first. With upsets set, one copy of every word in
  // `sites` is upset from the fence edge on, each just ahead of the scrubber's next read of it, so
  // that the rewrites land soon after.
  task held_write(reset_tb_held held, bit upsets);
    int order[$];
    int pick;
    longint unsigned soonest;
    bit finished;
    bit anchored;
    bit [31:0] flip;
    int unsigned copy;
    realtime edge_before;
    realtime low_time;
    realtime high_time;
    realtime fall;
    realtime rise;
    longint unsigned cycles_at_fall;
    int unsigned counted_edges;

    finished = 1'b0;
    anchored = 1'b0;
    for (int i = 0; i < sites.size(); i++) order.push_back(i);
    fork
      begin
        env.apb.access(held.item, 0, 1'b1);
        finished = 1'b1;
      end

      begin
        // Anchor
        while (!anchored && !finished) begin
          @(env.probe_vif.mon_cb);
          if (held.word >= 0)
            anchored = env.probe_vif.mon_cb.store_write_valid === 1'b1 &&
                env.probe_vif.mon_cb.store_write_source == REQ_BRIDGE &&
                env.probe_vif.mon_cb.store_write_index == held.word;
          else anchored = env.probe_vif.mon_cb.edge_count >= held.anchor_edge;
        end
        if (anchored) begin
          held.anchored_edge = env.probe_vif.mon_cb.edge_count;
          held.anchor_time = $realtime;

          // The models learn of a landed write at once, before its first beat reaches them
          if (held.kind == HELD_FRAME_CFG)
            env.frame_model.cfg_write(held.item.wdata, held.anchored_edge, held.anchored_edge);
          if (held.kind == HELD_OFFSET)
            env.sb.expect_coef_write(held.word, held.item.wdata, held.anchor_time - 1ns,
                                     held.anchor_time + 1ns);

          // Pulse between sys_clk edges, clear of them by EDGE_MARGIN; a cycle too short after
          // the anchor moves the fall to the next one
          edge_before = sys_edge + $floor((held.anchor_time - sys_edge) / sys_period) * sys_period;
          held.used_cycle = held.cycle;
          forever begin
            low_time = edge_before + held.used_cycle * sys_period;
            if (low_time < held.anchor_time) low_time = held.anchor_time;
            low_time += EDGE_MARGIN;
            high_time = edge_before + (held.used_cycle + 1) * sys_period - EDGE_MARGIN;
            if (high_time - low_time >= 1ns) break;
            held.used_cycle++;
          end
          if (held.low_edges == 0) begin
            fall = low_time + $urandom_range(1000) * 1.0e-3 * (high_time - low_time) / 2;
            rise = fall + EDGE_MARGIN +
                $urandom_range(1000) * 1.0e-3 * (high_time - fall - EDGE_MARGIN);
          end else begin
            fall = low_time + $urandom_range(1000) * 1.0e-3 * (high_time - low_time);
            rise = edge_before + (held.used_cycle + held.low_edges) * sys_period + EDGE_MARGIN +
                $urandom_range(1000) * 1.0e-3 * (sys_period - 2 * EDGE_MARGIN);
          end

          #(fall - $realtime);
          if (!finished) begin
            cycles_at_fall = env.apb.cycle_count;
            env.set_sys_reset(1'b1);
            held.fell = 1'b1;
            held.fall_time = $realtime;
            #(rise - $realtime);
            counted_edges = int'(env.apb.cycle_count - cycles_at_fall);
            env.set_sys_reset(1'b0);
            held.release_time = $realtime;
            held.release_edge = env.conv.next_beat();
            if (counted_edges != held.low_edges)
              fail($sformatf("sys_rst_n low over %0d sys_clk edges, planned %0d; stimulus error",
                             counted_edges, held.low_edges));
          end
        end
      end

      begin
        // Upsets once the clear has certainly been performed
        if (upsets) begin
          while (env.conv.next_beat() <= held.fence_edge) @(posedge env.adc_vif.clk);
          while (order.size() != 0) begin
            // The tap flips the copy just after the next edge
            pick = 0;
            soonest = next_read(site_words[order[0]], env.conv.next_beat() + 2);
            foreach (order[i]) begin
              if (next_read(site_words[order[i]], env.conv.next_beat() + 2) < soonest) begin
                pick = i;
                soonest = next_read(site_words[order[i]], env.conv.next_beat() + 2);
              end
            end
            copy = $urandom_range(2);
            flip = 32'd1 << $urandom_range(upset_site_width(sites[order[pick]]) - 1);
            word_upset(sites[order[pick]], copy == 0 ? flip : 0, copy == 1 ? flip : 0,
                       copy == 2 ? flip : 0);
            order.delete(pick);
            held.upsets++;
          end
        end
      end
    join
  endtask

  // The access ended with pready after the relink and without pslverr; counts the round
  function void check_access(reset_tb_held held, string what);
    rounds[held.kind]++;
    if (held.item.timed_out || held.item.aborted) begin
      fail($sformatf("%s: the held write never completed", what));
      return;
    end
    if (held.item.slverr) fail($sformatf("%s: the held write returned pslverr", what));
    if (!held.fell) begin
      ready_first[held.kind]++;
      $display("reset: %s: pready came before the planned reset, %0d wait states", what,
               held.item.wait_states);
      return;
    end
    in_window[held.kind]++;
    if (held.item.ready_time <= held.release_time)
      fail($sformatf("%s: the held write completed at %.3f ns, before the release at %.3f ns", what,
                     held.item.ready_time / 1ns, held.release_time / 1ns));
    $display("reset: %s: anchor on edge %0d, sys_rst_n low from %.3f ns after it in sys_clk cycle %0d over %0d edges, released on beat %0d, pready %.3f ns after the release, %0d wait states",
             what, held.anchored_edge, (held.fall_time - held.anchor_time) / 1ns, held.used_cycle,
             held.low_edges, held.release_edge, (held.item.ready_time - held.release_time) / 1ns,
             held.item.wait_states);
  endfunction

  // Bridge landings of the held write's word inside its access, each with the written value
  function int unsigned landings(reset_tb_held held, string what);
    longint unsigned first;
    longint unsigned last;
    first = env.conv.first_edge_after(held.item.start_time);
    last  = env.conv.last_edge_before(held.item.ready_time) + 1;
    foreach (log.edge_number[i])
      if (log.index[i] == held.word && log.source[i] == REQ_BRIDGE && log.edge_number[i] >= first &&
          log.edge_number[i] <= last && log.data[i] !== held.item.wdata)
        fail($sformatf("%s: landed as 0x%08h on edge %0d", what, log.data[i], log.edge_number[i]));
    return log.count(held.word, REQ_BRIDGE, first, last);
  endfunction

  // FRAME_CFG from L = 1, M = 4 to L = 2, M = 2 while locked, or back, with the pulse period of 4
  // kept. We see the write land at the store's write probe, which the specification names for
  // simulation, and place the reset after that edge. The framing model takes the write once, on
  // that edge, so the scoreboard expects the blocks of one restart of alignment. A system reset
  // lets the stream start again at any later frame start, so we also check that the first block
  // after it comes no later than the first frame start of the new lock that reaches the write side
  // once the link is surely back.
  task frame_cfg_round(int unsigned cycle, int unsigned low_edges);
    reset_tb_held held;
    bit [31:0] value;
    bit [31:0] read_value;
    string what;
    int unsigned locks_before;
    int unsigned flushes_before;
    int unsigned period;
    int unsigned count;
    longint unsigned lock_beat;
    longint unsigned latest;
    longint unsigned resume;

    value = frame_rounds % 2 == 0 ? elb_frame_model::cfg_pack(2, 2) :
        elb_frame_model::cfg_pack(1, 4);
    frame_rounds++;
    what = $sformatf("FRAME_CFG 0x%08h", value);
    if (!env.frame_model.locked())
      fail($sformatf("%s: the framing model is not locked; stimulus error", what));
    env.wait_adc($urandom_range(7));
    held = new(HELD_FRAME_CFG, REG_FRAME_CFG, value);
    held.word = WORD_FRAME_CFG;
    held.cycle = cycle;
    held.low_edges = low_edges;
    locks_before = env.frame_model.lock_beats.size();
    flushes_before = env.frame_model.flush_beats.size();
    held_write(held, 1'b0);
    check_access(held, what);
    env.cfg.block_len = elb_frame_model::cfg_len(value);
    env.cfg.blocks_per_frame = elb_frame_model::cfg_blocks(value);
    period = env.cfg.frame_period();

    count = landings(held, what);
    if (count != 1)
      fail($sformatf("%s: landed %0d times in the store during the access", what, count));

    stream_tb_wait_lock(env, 400);
    env.wait_adc(200);
    stream_tb_read(env, REG_FRAME_CFG, read_value);
    if (read_value !== value) fail($sformatf("%s: FRAME_CFG reads 0x%08h", what, read_value));
    if (env.frame_model.lock_beats.size() <= locks_before) begin
      fail($sformatf("%s: the framing model did not lock again; stimulus error", what));
    end else if (held.fell) begin
      lock_beat = env.frame_model.lock_beats[locks_before];
      latest = lock_beat;
      while (latest + env.cfg.latency() - 1 < held.release_edge + RELINK_EDGES + 2)
        latest += period;
      if (env.frame_model.resume_beats.size() <= flushes_before) begin
        fail($sformatf("%s: no block on the stream after the reset", what));
      end else begin
        resume = env.frame_model.resume_beats[flushes_before];
        if (resume > latest)
          fail($sformatf("%s: the stream resumed at beat %0d, the model locked again at beat %0d and the link was back for beat %0d",
                         what, resume, lock_beat, latest));
        $display("reset: %s: landed on edge %0d, lock again at beat %0d, stream resumed at beat %0d (at most %0d)",
                 what, held.anchored_edge, lock_beat, resume, latest);
      end
    end
  endtask

  // A write-one-to-clear of two OVR_CAPTURE bits, with one of them captured again on the fence
  // edge. The probe cannot show this clear, so we time it with two writes of LOOP_ACQ with its own
  // value, one just before and one just after, called on the same phase of the two clocks. When
  // both land the same number of edges after their call and get pready before the same edge (the
  // fence), the held write has reached the converter side by its landing edge, before the reset
  // falls. The converter side runs on through sys_rst_n and performs the write before the edge of
  // its undisturbed pready, as every converter-side write lands before pready. Such a round is
  // ordered, and the bit flagged again must read set. In any other round the clear may have been
  // sent again after the relink and may clear the new flag legitimately, so either value passes.
  task ovr_capture_round(int unsigned cycle, int unsigned low_edges);
    reset_tb_held held;
    bit [31:0] capture;
    bit [SUBADCS-1:0] bits;
    bit [LANES-1:0] lanes;
    string what;
    int unsigned again;
    int unsigned other;
    int land_before;
    int fence_before;
    int land_after;
    int fence_after;
    longint unsigned call_edge;
    bit is_ordered;

    again = $urandom_range(SUBADCS - 1);
    other = (again + 1 + $urandom_range(SUBADCS - 2)) % SUBADCS;
    bits = (SUBADCS'(1) << again) | (SUBADCS'(1) << other);
    what = $sformatf("OVR_CAPTURE clear of 0x%01h, sub-converter %0d flagged again", bits, again);
    reset_tb_clear_over_range(env, what);

    // Both bits captured
    lanes = (LANES'(1) << (again + SUBADCS * $urandom_range(3))) |
        (LANES'(1) << (other + SUBADCS * $urandom_range(3)));
    env.conv.force_over_range[env.conv.next_beat() + 2] = lanes;
    env.wait_adc(10);
    stream_tb_read(env, REG_OVR_CAPTURE, capture);
    if (capture !== 32'(bits))
      fail($sformatf("%s: OVR_CAPTURE 0x%08h before the clear; stimulus error", what, capture));

    call_edge = env.conv.next_beat() + 20 + $urandom_range(4);
    timing(call_edge, land_before, fence_before);
    call_edge = same_phase(call_edge);
    held = new(HELD_OVR_CAPTURE, REG_OVR_CAPTURE, 32'(bits));
    held.anchor_edge = call_edge + land_before;
    held.fence_edge = call_edge + fence_before;
    held.cycle = cycle;
    held.low_edges = low_edges;
    env.conv.force_over_range[held.fence_edge-1] =
        LANES'(1) << (again + SUBADCS * $urandom_range(3));
    wait_call_edge(call_edge);
    held_write(held, 1'b0);
    check_access(held, what);
    timing(same_phase(call_edge), land_after, fence_after);
    is_ordered = land_before >= 0 && land_before == land_after && fence_before == fence_after;
    if (held.fell && is_ordered) ordered[held.kind]++;

    stream_tb_read(env, REG_OVR_CAPTURE, capture);
    if (capture[other] !== 1'b0)
      fail($sformatf("%s: OVR_CAPTURE 0x%08h, bit %0d not cleared", what, capture, other));
    if (is_ordered && capture !== 32'(SUBADCS'(1) << again))
      fail($sformatf("%s: OVR_CAPTURE 0x%08h, expected 0x%08h: the clear came again after the flag on edge %0d",
                     what, capture, 32'(SUBADCS'(1) << again), held.fence_edge));
    if (!is_ordered && capture !== 32'(SUBADCS'(1) << again) && capture !== 32'h0)
      fail($sformatf("%s: OVR_CAPTURE 0x%08h", what, capture));
    $display("reset: %s: landing %0d and fence %0d edges after the call before, %0d and %0d after, OVR_CAPTURE 0x%08h",
             what, land_before, fence_before, land_after, fence_after, capture);
  endtask

  // A clear of SCRUB_COUNT.CORRECTIONS, which has counted one rewrite before it, with single upsets
  // in most store words from the fence edge on. Rounds are ordered as for OVR_CAPTURE, and in an
  // ordered round the count must equal the scrub rewrites that the probe showed from the fence edge
  // on. The rewrite before the clear shows that the clear was performed at least once.
  task scrub_count_round(int unsigned cycle, int unsigned low_edges);
    reset_tb_held held;
    bit [31:0] count;
    bit [31:0] flip;
    string what;
    int site;
    int choice;
    int position;
    longint unsigned upset_edge;
    int land_before;
    int fence_before;
    int land_after;
    int fence_after;
    int unsigned cycles;
    int unsigned rewrites;
    longint unsigned call_edge;
    bit slverr;
    bit is_ordered;

    what = "SCRUB_COUNT clear";
    env.apb.write(REG_SCRUB_COUNT, 32'h0001_0001, slverr);
    if (slverr) fail($sformatf("%s: first clear refused", what));

    // One correction counted, which also shows where the scrubber is: it read the copies two edges
    // before the rewrite landed
    choice = $urandom_range(sites.size() - 1);
    site = sites[choice];
    flip = 32'd1 << $urandom_range(upset_site_width(site) - 1);
    upset_edge = env.conv.next_beat();
    word_upset(site, flip, 0, 0);
    wait_repaired('{site}, 300, cycles);
    position = log.first_write(site_words[choice], REQ_SCRUB, upset_edge);
    if (cycles > 300 || position < 0)
      fail($sformatf("%s: store word %0d not rewritten by the scrubber; stimulus error", what,
                     site_words[choice]));
    else begin
      scrub_read_edge = log.edge_number[position] - 2;
      scrub_read_word = site_words[choice];
    end
    env.wait_adc(8);
    stream_tb_read(env, REG_SCRUB_COUNT, count);
    if (count !== 32'h1)
      fail($sformatf("%s: SCRUB_COUNT 0x%08h before the clear; stimulus error", what, count));

    call_edge = env.conv.next_beat() + 20 + $urandom_range(4);
    timing(call_edge, land_before, fence_before);
    call_edge = same_phase(call_edge);
    held = new(HELD_SCRUB_COUNT, REG_SCRUB_COUNT, 32'h1);
    held.anchor_edge = call_edge + land_before;
    held.fence_edge = call_edge + fence_before;
    held.cycle = cycle;
    held.low_edges = low_edges;
    wait_call_edge(call_edge);
    held_write(held, 1'b1);
    check_access(held, what);
    timing(same_phase(call_edge), land_after, fence_after);
    is_ordered = land_before >= 0 && land_before == land_after && fence_before == fence_after;
    if (held.fell && is_ordered) ordered[held.kind]++;

    wait_repaired(sites, 300, cycles);
    if (cycles > 300) fail($sformatf("%s: store words not repaired within 300 cycles", what));
    env.wait_adc(8);
    rewrites = log.count(-1, REQ_SCRUB, held.fence_edge, env.conv.next_beat());
    stream_tb_read(env, REG_SCRUB_COUNT, count);
    if (rewrites == 0) fail($sformatf("%s: no scrub rewrite after the clear; stimulus error", what));
    if (count[31:16] !== 16'h0)
      fail($sformatf("%s: SCRUB_COUNT 0x%08h, recoveries counted", what, count));
    if (is_ordered && count[15:0] !== 16'(rewrites))
      fail($sformatf("%s: SCRUB_COUNT 0x%08h, expected %0d corrections counted after the clear (%0d upsets)",
                     what, count, rewrites, held.upsets));
    if (!is_ordered && count[15:0] > 16'(rewrites))
      fail($sformatf("%s: SCRUB_COUNT 0x%08h, at most %0d corrections expected", what, count,
                     rewrites));
    $display("reset: %s: landing %0d and fence %0d edges after the call before, %0d and %0d after, %0d rewrites, SCRUB_COUNT 0x%08h",
             what, land_before, fence_before, land_after, fence_after, rewrites, count);
  endtask

  // An OFFSET write, which returns the offset's loop state to reset. The loop model follows the
  // store probe and cannot tell one return from two, so the landings are counted at the probe.
  task offset_round(int unsigned cycle, int unsigned low_edges);
    reset_tb_held held;
    bit [31:0] value;
    bit [31:0] read_value;
    string what;
    int unsigned sub;
    int unsigned count;

    sub = $urandom_range(SUBADCS - 1);
    do value = 32'(sign_extend($urandom_range(8191), 13)); while (value == offsets[sub]);
    what = $sformatf("OFFSET[%0d] 0x%08h", sub, value);
    held = new(HELD_OFFSET, REG_OFFSET0 + APB_ADDR_W'(4 * sub), value);
    held.word = WORD_OFFSET + sub;
    held.cycle = cycle;
    held.low_edges = low_edges;
    env.wait_adc($urandom_range(7));
    held_write(held, 1'b0);
    check_access(held, what);
    offsets[sub] = value;

    count = landings(held, what);
    if (count != 1)
      fail($sformatf("%s: landed %0d times in the store during the access", what, count));
    stream_tb_read(env, held.item.addr, read_value);
    if (read_value !== value)
      fail($sformatf("%s: OFFSET[%0d] reads 0x%08h", what, sub, read_value));
  endtask

  function void report();
    for (int kind = 0; kind < KINDS; kind++) begin
      $display("reset: %s: %0d rounds, %0d with sys_rst_n between the write and pready%s, %0d with pready first, %0d failed",
               kind_name(reset_tb_held_kind_e'(kind)), rounds[kind], in_window[kind],
               kind == HELD_OVR_CAPTURE || kind == HELD_SCRUB_COUNT ?
               $sformatf(" (%0d of them ordered)", ordered[kind]) : "", ready_first[kind], failed[kind]);
      if (2 * in_window[kind] < rounds[kind])
        fail($sformatf("%s: too few rounds with the reset before pready; stimulus error",
                       kind_name(reset_tb_held_kind_e'(kind))));
      if ((kind == HELD_OVR_CAPTURE || kind == HELD_SCRUB_COUNT) &&
          2 * ordered[kind] < in_window[kind])
        fail($sformatf("%s: too few ordered rounds; stimulus error",
                       kind_name(reset_tb_held_kind_e'(kind))));
    end
  endfunction
endclass

// Converter-side writes held through a sys_rst_n pulse that falls after the converter side has
// performed the write and before pready, low over 0 to 3 sys_clk edges, with adc_rst_n high. Kinds
// in turn: FRAME_CFG while locked, a write-one-to-clear of OVR_CAPTURE, a clear of SCRUB_COUNT and
// an OFFSET write, with the fall swept over the sys_clk cycles after the write. Every write must
// take effect exactly once, and the access must complete after the relink without pslverr.
task automatic reset_sys_write_held(elb_env env);
  localparam int unsigned CYCLES = 4;
  localparam int unsigned MAX_LOW_EDGES = 3;
  localparam int unsigned ROUNDS_PER_KIND = CYCLES * (MAX_LOW_EDGES + 1);
  reset_tb_held_test test;
  reset_tb_held_kind_e kind;
  int unsigned step;
  int unsigned failures_before;

  test = new(env);
  test.setup();
  for (int unsigned round = 0; round < reset_tb_held_test::KINDS * ROUNDS_PER_KIND; round++) begin
    kind = reset_tb_held_kind_e'(round % reset_tb_held_test::KINDS);
    step = round / reset_tb_held_test::KINDS;
    failures_before = env.failures();
    env.wait_adc(40 + $urandom_range(40));
    case (kind)
      HELD_FRAME_CFG: test.frame_cfg_round(step % CYCLES, step / CYCLES);
      HELD_OVR_CAPTURE: test.ovr_capture_round(step % CYCLES, step / CYCLES);
      HELD_SCRUB_COUNT: test.scrub_count_round(step % CYCLES, step / CYCLES);
      default: test.offset_round(step % CYCLES, step / CYCLES);
    endcase
    if (env.failures() != failures_before) test.failed[kind]++;
  end
  test.report();
  stream_tb_finish(env, 1'b0);
endtask

// Store word i as its copies stand after every adc_clk edge. We read the copies u_copy_a, u_copy_b
// and u_copy_c (value_q) of u_store.gen_word[i].u_word below u_tiadc, the instances named for upset
// injection, through the upset tap bound into each of them.
class reset_tb_word_watch;
  virtual elb_adc_if adc_vif;
  int site;
  bit [31:0] vote;
  longint unsigned change_edge[$];
  bit [31:0] change_value[$];

  function new(virtual elb_adc_if adc_vif, int site);
    this.adc_vif = adc_vif;
    this.site = site;
    vote = upset_word_vote(site);
  endfunction

  // Sampled 1 ps after the edge, so a reset pin moved clear of the edges never hides a landing
  task run();
    bit [31:0] value;
    forever begin
      @(posedge adc_vif.clk);
      #1ps;
      value = upset_word_vote(site);
      if (value != vote) begin
        vote = value;
        change_edge.push_back(adc_vif.edge_count - 1);
        change_value.push_back(value);
      end
    end
  endtask

  // First edge at or after `from` on which the word took `value`, or -1
  function longint landing(bit [31:0] value, longint unsigned from);
    foreach (change_edge[i])
      if (change_edge[i] >= from && change_value[i] == value) return longint'(change_edge[i]);
    return -1;
  endfunction
endclass

// A register value as its store word holds it: a coefficient in its own width, and a
// configuration word with the bits of its fields packed from bit 0 up
function automatic bit [31:0] reset_tb_stored_form(elb_env env, bit [APB_ADDR_W-1:0] addr,
                                                   bit [31:0] value);
  elb_reg_info_t info;
  bit [31:0] packed_value;
  int unsigned position;
  void'(env.reg_model.lookup(addr, info));
  case (info.check)
    CHECK_GAIN: return value & ((32'd1 << GAIN_W) - 32'd1);
    CHECK_OFFSET: return value & ((32'd1 << OFFSET_W) - 32'd1);
    CHECK_SKEW: return value & ((32'd1 << SKEW_W) - 32'd1);
    default: ;
  endcase
  packed_value = '0;
  position = 0;
  for (int b = 0; b < 32; b++) begin
    if (info.write_mask[b]) begin
      packed_value[position] = value[b];
      position++;
    end
  end
  return packed_value;
endfunction

// A write that landed on edge `land`, for the framing and datapath models
function automatic void reset_tb_tell_landing(elb_env env, bit [APB_ADDR_W-1:0] addr, bit [31:0] value,
                                              longint unsigned land);
  int unsigned word;
  tb_coef_t set;
  word = (addr - REG_CONV_BASE) >> 2;
  if (addr == REG_FRAME_CFG) begin
    env.frame_model.cfg_write(value, land, land);
  end else if (elb_ref_model::is_coef_word(word)) begin
    set = elb_ref_model::apply_word(env.ref_model.latest(), word, value);
    if (set != env.ref_model.latest())
      env.ref_model.add_switch(land + 1, set, $sformatf("word %0d <= 0x%08h on edge %0d", word, value, land));
  end
endfunction

// An ordinary write once linked: it returns OKAY, lands inside its access and reads back
task automatic reset_tb_write_lands(elb_env env, reset_tb_word_watch watch, bit [APB_ADDR_W-1:0] addr,
                                    bit [31:0] value, string what);
  elb_apb_access_t item;
  bit [31:0] read_back;
  bit slverr;
  longint land;
  env.apb.write(addr, value, slverr);
  item = env.apb.last();
  if (slverr || item.timed_out || item.aborted) begin
    env.fail($sformatf("reset: %s: write of 0x%08h to 0x%03h failed (pslverr %0b, timed out %0b)", what,
                       value, addr, slverr, item.timed_out));
    return;
  end
  land = watch.landing(reset_tb_stored_form(env, addr, value), env.conv.first_edge_after(item.start_time));
  if (land < 0 || land > longint'(env.conv.last_edge_before(item.ready_time)))
    env.fail($sformatf("reset: %s: OKAY write of 0x%08h to 0x%03h did not land inside its access (edge %0d)",
                       what, value, addr, land));
  if (land >= 0) reset_tb_tell_landing(env, addr, value, land);
  env.reg_model.apply_write(addr, value, 4'hF);
  env.apb.read(addr, read_back, slverr);
  if (slverr || read_back !== value)
    env.fail($sformatf("reset: %s: 0x%03h reads 0x%08h (pslverr %0b) after a write of 0x%08h", what, addr,
                       read_back, slverr, value));
endtask

// A converter-side write held by the master (FRAME_CFG or an OFFSET word, in turn) through resets
// of both domains, with the stream running. sys_rst_n falls at a point swept from just after penable
// rises to past the landing, or just after the write landed, and adc_rst_n pulses while sys_rst_n is
// low and is released before it, at a swept distance, or after it. An access sent before sys_rst_n
// fell must complete with pslverr and must not land after the converter reset, and the word must
// hold its reset value. One that sys_rst_n caught before the first edge of its access phase was
// not sent, and like an access started after the resets it either returns pslverr with no change
// or lands once. An ordinary write of the same register must then land. A converter-side read before some accesses moves the bridge tag that the held
// access takes.
task automatic reset_both_write_held(elb_env env);
  localparam int unsigned ROUNDS = 40;
  localparam int unsigned ADC_LAST_FROM = 32;
  localparam int unsigned LINK_LIMIT = 200;
  localparam realtime ADC_PERIOD = 12.5ns;
  localparam realtime SYS_PERIOD = 10.417ns;
  localparam realtime SWEEP_STEP = 4.11ns;
  localparam realtime SWEEP_SPAN = 37ns;
  localparam realtime GAP_STEP = 7.9ns;
  localparam realtime GAP_SPAN = 120ns;
  reset_tb_word_watch watches[int unsigned];
  reset_tb_word_watch watch;
  elb_apb_access_t item;
  bit [APB_ADDR_W-1:0] addr;
  bit [31:0] current[int unsigned];
  bit [31:0] held_value;
  bit [31:0] held_stored;
  bit [31:0] next_value;
  bit [31:0] value;
  bit slverr;
  bit is_frame;
  bit after_landing;
  bit adc_last;
  bit extra_read;
  bit completed_first;
  bit landed_before_sys;
  bit landed_before_adc;
  bit sent;
  int unsigned word;
  int unsigned low_edges;
  int unsigned sweeps;
  int unsigned held_rounds;
  int unsigned missed_rounds;
  int unsigned early_falls;
  int unsigned late_rounds;
  int unsigned class_count[2][2][2];
  int unsigned link_cycles;
  int unsigned max_link_cycles;
  int site;
  longint land;
  longint late_land;
  longint unsigned start_edge;
  longint unsigned reset_beat;
  realtime access_time;
  realtime sys_fall_time;
  realtime sys_rise_time;
  realtime adc_rise_time;
  realtime last_release;
  realtime link_time;
  realtime link_bound;
  realtime offset;

  stream_tb_setup(env, 16, 4);
  env.sb.drops_forbidden = 1'b0;
  env.axis.ready_mode = READY_RANDOM;
  env.axis.ready_percent = 90;
  env.reg_model.conv_linked();
  link_bound = 13 * ADC_PERIOD + 14 * SYS_PERIOD;

  // Watched words: FRAME_CFG and the four offsets
  current[TB_WORD_FRAME_CFG] = elb_frame_model::cfg_pack(16, 4);
  for (int unsigned k = 0; k < SUBADCS; k++) current[TB_WORD_OFFSET0+k] = '0;
  foreach (current[w]) begin
    site = upset_store_site(w);
    if (site < 0) begin
      env.fail($sformatf("reset: no upset tap on store word %0d", w));
      return;
    end
    watches[w] = new(env.adc_vif, site);
    watch = watches[w];
    fork
      reset_tb_word_watch running_watch = watch;
      running_watch.run();
    join_none
    addr = REG_CONV_BASE + APB_ADDR_W'(4 * w);
    stream_tb_read(env, addr, value);
    if (value !== current[w] || watch.vote !== reset_tb_stored_form(env, addr, value))
      env.fail($sformatf("reset: store word %0d holds 0x%08h, 0x%03h reads 0x%08h, expected 0x%08h", w,
                         watch.vote, addr, value, current[w]));
  end

  void'(stream_tb_start_train(env, 64));
  stream_tb_wait_lock(env, 400);

  sweeps = 0;
  held_rounds = 0;
  missed_rounds = 0;
  early_falls = 0;
  late_rounds = 0;
  max_link_cycles = 0;
  class_count = '{default: 0};
  for (int unsigned round = 0; round < ROUNDS; round++) begin
    is_frame = round % 2 == 0;
    after_landing = (round / 2) % 2 == 1;
    extra_read = round % 3 == 0;
    adc_last = round >= ADC_LAST_FROM;
    word = is_frame ? TB_WORD_FRAME_CFG : TB_WORD_OFFSET0 + $urandom_range(SUBADCS - 1);
    addr = REG_CONV_BASE + APB_ADDR_W'(4 * word);
    watch = watches[word];
    if (is_frame) begin
      do held_value = elb_frame_model::cfg_pack($urandom_range(BLOCK_LEN_MAX, 1), $urandom_range(8, 1));
      while (held_value == FRAME_CFG_RESET || held_value == current[word]);
    end else begin
      do held_value = 32'($urandom_range(2 * OFFSET_MAX) - OFFSET_MAX);
      while (held_value == 0 || held_value == current[word]);
    end
    held_stored = reset_tb_stored_form(env, addr, held_value);

    env.wait_adc(150 + $urandom_range(60));
    if (extra_read) begin
      stream_tb_read(env, REG_FRAME_CFG, value);
      if (value !== current[TB_WORD_FRAME_CFG])
        env.fail($sformatf("reset: round %0d: FRAME_CFG reads 0x%08h, expected 0x%08h", round, value,
                           current[TB_WORD_FRAME_CFG]));
    end

    // Bridge idle, and no frame pulse near the converter reset
    env.wait_sys(12);
    stream_tb_wait_pulse_free(env, 36, 20);

    item = '{default: 0};
    item.write = 1'b1;
    item.addr = addr;
    item.wdata = held_value;
    item.strb = 4'hF;
    start_edge = env.conv.next_beat();
    offset = 0;
    reset_beat = 0;
    low_edges = 0;
    link_time = -1.0;
    link_cycles = 0;
    fork
      env.apb.access(item, 0, 1'b1);
      begin
        // The access phase starts on the edge after the setup phase, and penable rises just after it
        @(posedge env.apb_vif.psel);
        @(posedge env.sys_vif.clk);
        access_time = $realtime;
        if (after_landing) begin
          for (int unsigned n = 0; n < 40 && watch.vote != held_stored; n++) begin
            @(posedge env.adc_vif.clk);
            #2ps;
          end
          #($urandom_range(300, 6000) * 1ps);
        end else begin
          offset = 1.5ns + (sweeps * SWEEP_STEP - SWEEP_SPAN * $floor(sweeps * SWEEP_STEP / SWEEP_SPAN));
          sweeps++;
          #(offset);
        end
        env.clear_of_edges();
        sys_fall_time = $realtime;
        env.set_sys_reset(1'b1);
        env.reg_model.reset_sys();

        #($urandom_range(500, 15000) * 1ps);
        env.clear_of_edges();

        // A landing before the converter reset counts for the models; the reset then undoes it
        land = watch.landing(held_stored, start_edge);
        if (land >= 0) reset_tb_tell_landing(env, addr, held_value, land);
        reset_beat = env.conv.next_beat();
        for (longint unsigned n = reset_beat - 20; n < reset_beat; n++)
          if (env.conv.beats[n].frame_sync)
            env.fail($sformatf("reset: round %0d: frame pulse on beat %0d before the converter reset; stimulus error",
                               round, n));
        env.set_adc_reset(1'b1);
        env.reg_model.reset_conv();
        env.reg_model.conv_ready = 1'b0;
        if (env.ref_model.latest() != elb_ref_model::identity())
          env.ref_model.add_switch(reset_beat, elb_ref_model::identity(), "converter reset");

        // Releases in either order
        low_edges = 1 + $urandom_range(3);
        if (!adc_last) begin
          repeat (low_edges) @(posedge env.adc_vif.clk);
          #($urandom_range(1000, 11000) * 1ps);
          env.clear_of_edges();
          env.set_adc_reset(1'b0);
          adc_rise_time = $realtime;
          #(0.5ns + round * GAP_STEP - GAP_SPAN * $floor(round * GAP_STEP / GAP_SPAN));
          env.clear_of_edges();
          env.set_sys_reset(1'b0);
          sys_rise_time = $realtime;
        end else begin
          env.wait_sys(1 + $urandom_range(2));
          #($urandom_range(1000, 9000) * 1ps);
          env.clear_of_edges();
          env.set_sys_reset(1'b0);
          sys_rise_time = $realtime;
          repeat (low_edges) @(posedge env.adc_vif.clk);
          #($urandom_range(1000, 11000) * 1ps);
          env.clear_of_edges();
          env.set_adc_reset(1'b0);
          adc_rise_time = $realtime;
        end
        last_release = sys_rise_time > adc_rise_time ? sys_rise_time : adc_rise_time;

        // CONV_READY back on the status port
        while (link_cycles < LINK_LIMIT) begin
          @(env.sys_vif.mon_cb);
          link_cycles++;
          if (env.sys_vif.mon_cb.status[STATUS_CONV_READY] === 1'b1) begin
            link_time = $realtime;
            break;
          end
        end
      end
    join
    env.reg_model.conv_linked();
    current[TB_WORD_FRAME_CFG] = FRAME_CFG_RESET;
    for (int unsigned k = 0; k < SUBADCS; k++) current[TB_WORD_OFFSET0+k] = '0;

    land = watch.landing(held_stored, start_edge);
    late_land = watch.landing(held_stored, reset_beat);
    completed_first = item.ready_time < sys_fall_time;
    landed_before_sys = land >= 0 && env.conv.edge_time[land] < sys_fall_time;
    landed_before_adc = land >= 0 && land < reset_beat;
    // The system side sends the access on the first edge of its access phase, the bridge being
    // linked and idle here, and one not sent before sys_rst_n is like an access started after it
    sent = sys_fall_time >= access_time + SYS_PERIOD;
    $display(
        "reset: round %0d: %s 0x%08h to 0x%03h%s, sys_rst_n fell %.3f ns into the access phase (%s), adc_rst_n low over %0d edges and released %.3f ns %s sys_rst_n; %s, %s after %0d wait states, %.3f ns after the last release, CONV_READY %0d sys_clk cycles after it",
        round, is_frame ? "FRAME_CFG" : "OFFSET", held_value, addr, extra_read ? " after a read" : "",
        (sys_fall_time - access_time) / 1ns, after_landing ? "after the landing" : "swept",
        low_edges, (adc_last ? adc_rise_time - sys_rise_time : sys_rise_time - adc_rise_time) / 1ns,
        adc_last ? "after" : "before",
        landed_before_sys ? "landed before sys_rst_n" :
            (landed_before_adc ? "landed in sys_rst_n before adc_rst_n" : "not landed before adc_rst_n"),
        item.timed_out ? "timed out" : (item.slverr ? "pslverr" : "okay"), item.wait_states,
        (item.ready_time - last_release) / 1ns, link_cycles);

    // Outcome against the rule
    if (item.timed_out || item.aborted) begin
      env.fail($sformatf("reset: round %0d: write held through both resets never completed", round));
    end else if (completed_first) begin
      missed_rounds++;
      if (item.slverr || !landed_before_sys)
        env.fail($sformatf("reset: round %0d: write completed before any reset with pslverr %0b, landed %0b",
                           round, item.slverr, landed_before_sys));
    end else begin
      held_rounds++;
      class_count[is_frame][landed_before_sys][adc_last]++;
      if (!sent) early_falls++;
      if (sent && !item.slverr)
        env.fail($sformatf("reset: round %0d: write sent before both resets completed without pslverr (%s)",
                           round, landed_before_sys ? "it had landed before sys_rst_n" :
                                                      "it had not landed before sys_rst_n"));
      if (!sent && !item.slverr && late_land < 0)
        env.fail($sformatf("reset: round %0d: write not sent before the resets completed without pslverr but never landed",
                           round));
      if (item.ready_time <= sys_rise_time)
        env.fail($sformatf("reset: round %0d: write completed while sys_rst_n was low", round));
    end
    if (late_land >= 0 && (completed_first || sent || item.slverr))
      env.fail($sformatf(
               "reset: round %0d: write of 0x%08h to 0x%03h performed after the converter reset, on edge %0d (adc_rst_n fell before edge %0d)",
               round, held_value, addr, late_land, reset_beat));
    else if (late_land >= 0) begin
      // Performed once after the resets, as an access that starts after them may be
      reset_tb_tell_landing(env, addr, held_value, late_land);
      current[word] = held_value;
      late_rounds++;
    end
    if (link_time < 0)
      env.fail($sformatf("reset: round %0d: CONV_READY not back within %0d sys_clk cycles", round, LINK_LIMIT));
    else if (link_time - last_release > link_bound)
      env.fail($sformatf("reset: round %0d: CONV_READY back %.3f ns after the last release, limit %.3f ns", round,
                         (link_time - last_release) / 1ns, link_bound / 1ns));
    if (link_cycles > max_link_cycles) max_link_cycles = link_cycles;

    // Every watched word holds its reset value, and the register reads it
    foreach (watches[w]) begin
      value = reset_tb_stored_form(env, REG_CONV_BASE + APB_ADDR_W'(4 * w), current[w]);
      if (watches[w].vote !== value)
        env.fail($sformatf("reset: round %0d: store word %0d holds 0x%08h after the converter reset, expected 0x%08h",
                           round, w, watches[w].vote, value));
    end
    env.apb.read(addr, value, slverr);
    if (slverr || value !== current[word])
      env.fail($sformatf("reset: round %0d: 0x%03h reads 0x%08h (pslverr %0b) after the resets, expected 0x%08h",
                         round, addr, value, slverr, current[word]));

    // An ordinary write of the same register lands, and the frame is set up again
    if (!is_frame) begin
      do next_value = 32'($urandom_range(2 * OFFSET_MAX) - OFFSET_MAX);
      while (next_value == 0);
      reset_tb_write_lands(env, watch, addr, next_value, $sformatf("round %0d", round));
      current[word] = next_value;
    end
    reset_tb_write_lands(env, watches[TB_WORD_FRAME_CFG], REG_FRAME_CFG, elb_frame_model::cfg_pack(16, 4),
                         $sformatf("round %0d", round));
    current[TB_WORD_FRAME_CFG] = elb_frame_model::cfg_pack(16, 4);
    stream_tb_wait_lock(env, 600);
  end

  env.wait_adc(300);
  stream_tb_finish(env, 1'b0);
  $display(
      "reset: %0d rounds held through both resets (%0d with sys_rst_n falling before the first edge of the access phase, %0d of them performed after the resets), %0d completed before them, CONV_READY back within %0d sys_clk cycles",
      held_rounds, early_falls, late_rounds, missed_rounds, max_link_cycles);
  for (int f = 0; f < 2; f++)
    for (int l = 0; l < 2; l++)
      for (int a = 0; a < 2; a++)
        if (class_count[f][l][a] == 0)
          env.fail($sformatf("reset: no held %s write %s before sys_rst_n with adc_rst_n released %s it; stimulus error",
                             f ? "FRAME_CFG" : "OFFSET", l ? "landed" : "not landed", a ? "after" : "before"));
endtask

task automatic reset_run_test(string name, elb_env env, output bit known);
  known = 1'b1;
  case (name)
    "reset_adc_short": reset_adc(env, 1'b0, 1'b0);
    "reset_adc_long": reset_adc(env, 1'b1, 1'b0);
    "reset_adc_short_stalled": reset_adc(env, 1'b0, 1'b1);
    "reset_adc_long_stalled": reset_adc(env, 1'b1, 1'b1);
    "reset_adc_pulse_in_reset": reset_adc_pulse_in_reset(env);
    "reset_sys_short": reset_sys(env, 1'b0, 1'b0);
    "reset_sys_long": reset_sys(env, 1'b1, 1'b0);
    "reset_sys_short_stalled": reset_sys(env, 1'b0, 1'b1);
    "reset_sys_long_stalled": reset_sys(env, 1'b1, 1'b1);
    "reset_adc_release_edges": reset_adc_release_edges(env);
    "reset_sys_apb": reset_sys_apb(env);
    "reset_adc_first_okay": reset_adc_first_okay(env, 1'b0);
    "reset_adc_first_okay_long": reset_adc_first_okay(env, 1'b1);
    "reset_adc_alarm_ovr": reset_adc_alarm_ovr(env);
    "reset_adc_ovr_in_reset": reset_adc_ovr_in_reset(env);
    "reset_sys_alarm_ovr": reset_sys_alarm_ovr(env);
    "reset_adc_during_ack": reset_adc_during_ack(env);
    "reset_sys_write_held": reset_sys_write_held(env);
    "reset_both_write_held": reset_both_write_held(env);
    default: known = 1'b0;
  endcase
endtask

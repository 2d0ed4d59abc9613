// Channelizer tests, selected by name

localparam real CHAN_SPACING_MHZ = 20.0;
localparam real CHAN_RATE_MHZ = 40.0;

// Reset, wait for the register port, and set the block length
task automatic chan_begin(elb_chan_env env, int unsigned block_len = BLOCK_LEN_RESET);
  env.reset();
  env.wait_ready_after_reset();
  if (block_len != BLOCK_LEN_RESET) env.write(REG_BLOCK_LEN, block_len);
  env.framer.block_len = block_len;
  env.framer.restart();
endtask

function automatic void chan_push_groups(elb_chan_env env, int unsigned groups);
  env.push_beats(groups * BEATS_PER_GROUP);
endfunction

// Waits until the model has formed frame 0 of one more group, and gives that group's cycle a
task automatic chan_wait_group(elb_chan_env env, output longint unsigned admit_cycle,
                               input int unsigned limit = 400);
  int unsigned count = env.model.groups.size();
  for (int unsigned i = 0; i < limit && env.model.groups.size() == count; i++) @(env.sys.mon_cb);
  admit_cycle = env.model.groups.size() != 0 ? env.model.groups[$].admit_cycle : env.cycle;
endtask

// Waits until the aligned model has taken the given beat of a group (0 to 15)
task automatic chan_wait_beat(elb_chan_env env, int unsigned beat, int unsigned limit = 400);
  for (int unsigned i = 0; i < limit; i++) begin
    @(env.sys.mon_cb);
    if (env.model.state == elb_chan_ref_model::INGRESS_ALIGNED &&
        env.model.beat_index % BEATS_PER_GROUP == (beat + 1) % BEATS_PER_GROUP)
      return;
  end
endtask

// Reads STATUS and ALARM now and then while the input runs; the monitor checks the status port
// and alarm_irq against every read
task automatic chan_poll_status(elb_chan_env env);
  bit [31:0] value;
  while (env.input_queue.size() > BEATS_PER_GROUP) begin
    repeat ($urandom_range(40, 5)) @(env.sys.mon_cb);
    env.read($urandom_range(1) ? REG_STATUS : REG_ALARM, value);
  end
endtask

// Every complete group has been sent on both ports
task automatic chan_expect_all_sent(elb_chan_env env, string when);
  for (int n = 0; n < PORTS; n++) begin
    int unsigned index;
    env.scoreboard.pass_over(n, env.cycle, 1'b0);
    index = env.scoreboard.next_index[n];
    if (env.scoreboard.active[n] != null)
      env.fail($sformatf("%s: port %0d is still sending group %0d", when, n,
                         env.scoreboard.active[n].number));
    else if (index < env.model.groups.size() && env.model.groups[index].complete)
      env.fail($sformatf("%s: port %0d still owes group %0d", when, n, env.model.groups[index].number));
  end
endtask

// Magnitude of the mean of a channel's samples turned by -d (or +d with mirror set)
function automatic real chan_projection(elb_chan_env env, int unsigned channel, real offset_mhz,
                                        bit mirror);
  real sum_re = 0.0;
  real sum_im = 0.0;
  int unsigned count = env.recorded_i[channel].size();
  real step = 2.0 * elb_chan_signal::PI * offset_mhz / CHAN_RATE_MHZ * (mirror ? 1.0 : -1.0);
  for (int k = 0; k < count; k++) begin
    real i = real'(env.recorded_i[channel][k]);
    real q = real'(env.recorded_q[channel][k]);
    real c = $cos(step * k);
    real s = $sin(step * k);
    sum_re += i * c - q * s;
    sum_im += i * s + q * c;
  end
  if (count == 0) return 0.0;
  return $sqrt(sum_re * sum_re + sum_im * sum_im) / real'(count);
endfunction

// Tones on every channel at centre + offset: magnitude A/2 at +offset, the mirror far below.
// With a DC level on the input, channel 0 carries it at its full value.
task automatic chan_check_tones(elb_chan_env env, real amplitude, real offsets[CHANNELS], bit dc);
  int unsigned checked = 0;
  if (dc) begin
    real level = chan_projection(env, 0, 0.0, 1'b0);
    if (level < 0.95 * amplitude || level > 1.05 * amplitude)
      env.fail($sformatf("channel 0: DC level %0.1f comes out as %0.1f", amplitude, level));
    checked++;
  end
  for (int c = 1; c < CHANNELS; c++) begin
    real main = chan_projection(env, c, offsets[c], 1'b0);
    real mirror = chan_projection(env, c, offsets[c], 1'b1);
    if (env.recorded_i[c].size() < 32) begin
      env.fail($sformatf("channel %0d: only %0d samples recorded", c, env.recorded_i[c].size()));
      continue;
    end
    checked++;
    if (main < 0.95 * amplitude / 2.0 || main > 1.05 * amplitude / 2.0)
      env.fail($sformatf("channel %0d: tone at %0.3f MHz comes out with magnitude %0.1f, expected %0.1f",
                         c, CHAN_SPACING_MHZ * c + offsets[c], main, amplitude / 2.0));
    if (offsets[c] != 0.0 && mirror > 0.15 * main)
      env.fail($sformatf("channel %0d: tone at %0.3f MHz rotates the wrong way (+d %0.1f, -d %0.1f)",
                         c, CHAN_SPACING_MHZ * c + offsets[c], main, mirror));
  end
  $display("tone check: %0d channels, magnitude and orientation", checked);
endtask

task automatic chan_test_smoke(elb_chan_env env);
  chan_begin(env);
  env.signal.add_tone(3 * CHAN_SPACING_MHZ, 3000.0);
  env.signal.add_tone(20 * CHAN_SPACING_MHZ + 3.0, 2500.0);
  env.signal.add_tone(9 * CHAN_SPACING_MHZ - 4.0, 2000.0);
  chan_push_groups(env, 20);
  env.finish();
endtask

task automatic chan_test_tones(elb_chan_env env, bit off_centre);
  real offsets[CHANNELS];
  real amplitude = 900.0;
  chan_begin(env);
  for (int c = 1; c < CHANNELS; c++) begin
    offsets[c] = 0.0;
    if (off_centre) begin
      offsets[c] = 1.0 + 6.0 * real'($urandom_range(1000)) / 1000.0;
      if ($urandom_range(1)) offsets[c] = -offsets[c];
    end
    env.signal.add_tone(CHAN_SPACING_MHZ * c + offsets[c], amplitude);
  end
  if (!off_centre) env.signal.add_tone(0.0, amplitude, 0.0);
  env.gap_percent = 10;
  env.gap_max = 3;
  env.record_samples = 1'b1;
  chan_push_groups(env, 12);
  env.finish();
  chan_check_tones(env, amplitude, offsets, !off_centre);
endtask

task automatic chan_test_multitone_gaps(elb_chan_env env);
  chan_begin(env);
  for (int t = 0; t < 12; t++)
    env.signal.add_tone(real'($urandom_range(63000)) / 100.0, 1000.0 + real'($urandom_range(1000)));
  env.signal.add_noise_band(100.0, 300.0, 2000.0);
  env.signal.white_amplitude = 8;
  env.gap_percent = 25;
  env.gap_max = 4;
  chan_push_groups(env, 60);
  chan_poll_status(env);
  env.finish();
endtask

task automatic chan_test_noise_ready(elb_chan_env env);
  chan_begin(env);
  env.signal.add_noise_band(0.0, 640.0, 4000.0, 48);
  env.signal.white_amplitude = 64;
  env.gap_percent = 15;
  env.gap_max = 3;
  env.ready_mode[0] = elb_chan_env::READY_RANDOM;
  env.ready_percent[0] = 90;
  env.ready_mode[1] = elb_chan_env::READY_RANDOM;
  env.ready_percent[1] = 70;
  chan_push_groups(env, 100);
  chan_poll_status(env);
  env.finish();
endtask

// One port held off for stretches of 10 to 90 cycles: whole groups dropped there, the other
// port untouched. Many slots free within a few cycles of an admission.
task automatic chan_test_ready_stalls(elb_chan_env env);
  int unsigned port = $urandom_range(1);
  chan_begin(env);
  env.signal.add_tone(5 * CHAN_SPACING_MHZ + 2.37, 3000.0);
  env.signal.add_tone(22 * CHAN_SPACING_MHZ - 5.13, 3000.0);
  env.signal.white_amplitude = 64;
  env.ready_mode[port] = elb_chan_env::READY_STALLS;
  env.stall_min[port] = 10;
  env.stall_max[port] = 90;
  env.stall_every[port] = 30;
  chan_push_groups(env, 150);
  chan_poll_status(env);
  env.finish();
  if (env.scoreboard.drops_low[port] == 0)
    env.fail($sformatf("no group was dropped on port %0d: the stalls missed", port));
  if (env.scoreboard.drops_high[1-port] != 0)
    env.fail($sformatf("port %0d dropped a group although always ready", 1 - port));
endtask

// The specification's stall budget: with the input back to back and all channels enabled, a
// port held off for that many cycles loses no group, whatever the phase of the stall against
// the groups. The length comes from +STALL (default 32).
task automatic chan_test_stall_budget(elb_chan_env env);
  int unsigned stall = 32;
  int unsigned port = $urandom_range(1);
  void'($value$plusargs("STALL=%d", stall));
  chan_begin(env);
  env.signal.add_noise_band(0.0, 640.0, 3000.0);
  env.signal.white_amplitude = 16;
  // One stall per burst of back-to-back input, the port drained in between. Phase 0 is the
  // cycle in which the port takes a group's first beat.
  for (int phase = 0; phase < BEATS_PER_GROUP; phase++) begin
    chan_push_groups(env, 12);
    repeat (4 * BEATS_PER_GROUP) @(env.sys.mon_cb);
    while (!(env.out[port].mon_cb.tvalid === 1'b1 && env.out[port].mon_cb.tuser === 1'b1 &&
             env.out[port].mon_cb.tready === 1'b1))
      @(env.sys.mon_cb);
    repeat (phase) @(env.sys.mon_cb);
    env.ready_hold[port] = 1'b1;
    repeat (stall) @(env.sys.mon_cb);
    env.ready_hold[port] = 1'b0;
    env.wait_input_done();
    repeat (LATENCY_LIMIT + 6 * BEATS_PER_GROUP) @(env.sys.mon_cb);
  end
  env.finish();
  if (env.scoreboard.drops_high[port] != 0)
    env.fail($sformatf("port %0d lost %0d groups to single stalls of %0d cycles", port,
                       env.scoreboard.drops_high[port], stall));
endtask

// The input stops right after a group's last beat: the group leaves in the fixed time
task automatic chan_test_input_stop(elb_chan_env env);
  chan_begin(env);
  env.signal.add_tone(7 * CHAN_SPACING_MHZ + 1.0, 4000.0);
  env.signal.add_tone(30 * CHAN_SPACING_MHZ - 2.0, 4000.0);
  chan_push_groups(env, 2);
  for (int round = 0; round < 6; round++) begin
    chan_push_groups(env, 1 + $urandom_range(2));
    env.wait_input_done();
    repeat (LATENCY_LIMIT + 40) @(env.sys.mon_cb);
    chan_expect_all_sent(env, $sformatf("input stopped, round %0d", round));
    repeat ($urandom_range(200)) @(env.sys.mon_cb);
  end
  env.finish();
  if (env.scoreboard.latency_checked < 8) env.fail("latency checked on fewer than 8 groups");
endtask

// Early, late and missing starts and misplaced ends, each in mid-group
task automatic chan_test_align_errors(elb_chan_env env);
  elb_chan_framer::mark_e marks[$];
  chan_begin(env);
  env.signal.add_noise_band(20.0, 600.0, 3000.0);
  env.gap_percent = 10;
  env.gap_max = 2;
  chan_push_groups(env, 3);
  marks = '{elb_chan_framer::MARK_EARLY, elb_chan_framer::MARK_MISSING, elb_chan_framer::MARK_EARLY,
            elb_chan_framer::MARK_LAST_MISSING, elb_chan_framer::MARK_LAST_EXTRA,
            elb_chan_framer::MARK_MISSING, elb_chan_framer::MARK_LAST_EXTRA};
  marks.shuffle();
  foreach (marks[i]) begin
    int unsigned lead;
    case (marks[i])
      elb_chan_framer::MARK_MISSING: lead = (BEATS_PER_GROUP - env.framer.position) % BEATS_PER_GROUP;
      elb_chan_framer::MARK_LAST_MISSING:
        lead = (BEATS_PER_GROUP - 1 - env.framer.position + BEATS_PER_GROUP) % BEATS_PER_GROUP;
      default: lead = 1 + $urandom_range(13);
    endcase
    env.push_beats(lead);
    env.push_beat(marks[i]);
    // A late start: the missing one followed by one a few beats on
    if (marks[i] == elb_chan_framer::MARK_MISSING && $urandom_range(1)) begin
      env.push_beats(1 + $urandom_range(6));
      env.push_beat(elb_chan_framer::MARK_EARLY);
    end
    chan_push_groups(env, 3);
  end
  chan_poll_status(env);
  env.finish();
endtask

// Breaks (tuser[1]) in mid-group and on a group boundary
task automatic chan_test_breaks(elb_chan_env env);
  chan_begin(env);
  env.signal.add_tone(11 * CHAN_SPACING_MHZ + 4.0, 5000.0);
  env.signal.add_tone(19 * CHAN_SPACING_MHZ - 3.0, 5000.0);
  env.gap_percent = 10;
  env.gap_max = 2;
  chan_push_groups(env, 3);
  for (int i = 0; i < 6; i++) begin
    int unsigned lead = (i == 2) ? (BEATS_PER_GROUP - env.framer.position) % BEATS_PER_GROUP :
        1 + $urandom_range(13);
    env.push_beats(lead);
    env.push_beat(i == 4 ? elb_chan_framer::MARK_BREAK_LAST : elb_chan_framer::MARK_BREAK);
    chan_push_groups(env, 3);
  end

  // A break while the block waits for an anchor after REALIGN is the anchor and is counted
  env.wait_input_done();
  repeat (LATENCY_LIMIT + 20) @(env.sys.mon_cb);
  env.write(REG_CONTROL, 32'h3);
  env.push_beats(5);
  env.push_beat(elb_chan_framer::MARK_BREAK);
  chan_push_groups(env, 3);
  env.finish();
endtask

// Disable and enable at random cycles under traffic, and cleared and set inside one group
task automatic chan_test_enable(elb_chan_env env);
  chan_begin(env);
  env.signal.add_tone(2 * CHAN_SPACING_MHZ + 6.0, 4000.0);
  env.signal.add_tone(25 * CHAN_SPACING_MHZ - 1.0, 4000.0);
  env.gap_percent = 10;
  env.gap_max = 3;
  env.signal.white_amplitude = 16;
  chan_push_groups(env, 120);
  repeat (60) @(env.sys.mon_cb);
  for (int i = 0; i < 12; i++) begin
    // The clear completes within a few cycles of a group's first beat
    chan_wait_beat(env, 13 + $urandom_range(2));
    env.write(REG_CONTROL, 32'h0);
    if (i % 3 == 0) begin
      // Set again inside the same group: the block carries on
      env.write(REG_CONTROL, 32'h1);
      continue;
    end
    repeat ($urandom_range(60, 1)) @(env.sys.mon_cb);
    env.write(REG_CONTROL, 32'h1);
  end
  chan_push_groups(env, 4);
  env.finish();
endtask

// REALIGN requests at random cycles, also while port 1 drops
task automatic chan_test_realign(elb_chan_env env);
  chan_begin(env);
  env.signal.add_noise_band(200.0, 500.0, 3000.0);
  env.gap_percent = 10;
  env.gap_max = 3;
  env.ready_mode[1] = elb_chan_env::READY_STALLS;
  env.stall_min[1] = 40;
  env.stall_max[1] = 120;
  env.stall_every[1] = 200;
  env.signal.white_amplitude = 16;
  chan_push_groups(env, 100);
  repeat (60) @(env.sys.mon_cb);
  for (int i = 0; i < 10; i++) begin
    if (i % 2 == 0) chan_wait_beat(env, 13 + $urandom_range(2));
    else repeat ($urandom_range(70, 10)) @(env.sys.mon_cb);
    env.write(REG_CONTROL, 32'h3);
    repeat ($urandom_range(40, 20)) @(env.sys.mon_cb);
  end
  env.finish();
endtask

// Gain and mask writes at random cycles, many near a group's latch cycle
task automatic chan_test_mask_gain(elb_chan_env env);
  chan_begin(env);
  for (int c = 0; c < CHANNELS; c += 3) env.signal.add_tone(CHAN_SPACING_MHZ * c + 2.5, 700.0);
  env.gap_percent = 15;
  env.gap_max = 3;
  env.signal.white_amplitude = 16;
  chan_push_groups(env, 130);
  repeat (40) @(env.sys.mon_cb);
  for (int i = 0; i < 60 && env.input_queue.size() > 2 * BEATS_PER_GROUP; i++) begin
    int unsigned pick = $urandom_range(9);
    longint unsigned admit_cycle;
    longint unsigned target;
    // A write takes about three cycles, so it completes near a + CONFIG_CYCLES
    chan_wait_group(env, admit_cycle);
    target = admit_cycle + CONFIG_CYCLES - 5 + $urandom_range(3);
    while (env.cycle < target) @(env.sys.mon_cb);
    if (pick < 5) env.set_gain($urandom_range(CHANNELS - 1), 16'($urandom_range(16'h3000, 16'h0400)));
    else if (pick < 8) env.write(REG_CHAN_MASK, $urandom());
    else if (pick == 8) env.write(REG_CHAN_MASK, {16'hFFFF, 16'h0000});
    else env.write(REG_CHAN_MASK, 32'hFFFF_FFFF);
  end
  env.finish();
endtask

// High gains: saturated samples counted, alarm set, cleared and masked
task automatic chan_test_saturation(elb_chan_env env);
  bit [31:0] value;
  chan_begin(env);
  env.signal.add_tone(6 * CHAN_SPACING_MHZ, 12000.0);
  env.signal.add_tone(21 * CHAN_SPACING_MHZ + 3.0, 12000.0);
  env.set_gain(6, 16'hFFFF);
  env.set_gain(21, 16'h5000);
  env.set_gain(22, 16'hC000);
  chan_push_groups(env, 16);
  env.finish();
  env.read(REG_SATURATIONS, value);
  if (value == 0) env.fail("no saturation counted with gains up to 16");
  // Clear the alarm, then mask it off: alarm_irq follows
  env.write(REG_ALARM, 32'h8);
  env.read_check(REG_ALARM, 32'h0, "ALARM after W1C");
  env.write(REG_ALARM_MASK, 32'h7);
  env.write(REG_SATURATIONS, 32'h0);
  env.read_check(REG_SATURATIONS, 32'h0, "SATURATIONS after a write");
  chan_push_groups(env, 4);
  env.wait_input_done();
  repeat (LATENCY_LIMIT + 40) @(env.sys.mon_cb);
  env.read(REG_ALARM, value);
  if (!value[ALARM_SATURATION]) env.fail("SATURATION alarm not set again");
  if (env.sys.mon_cb.alarm_irq !== 1'b0) env.fail("alarm_irq high with the saturation alarm masked");
  env.write(REG_ALARM_MASK, 32'hF);
  repeat (3) @(env.sys.mon_cb);
  if (env.sys.mon_cb.alarm_irq !== 1'b1) env.fail("alarm_irq low with the saturation alarm enabled");
  env.write(REG_ALARM, 32'h8);
  env.write(REG_SATURATIONS, 32'h0);
  env.finish();
endtask

// Reset in mid-traffic, with an access in the first cycle after each reset
task automatic chan_test_reset(elb_chan_env env);
  chan_begin(env);
  env.signal.add_noise_band(50.0, 600.0, 3000.0);
  env.gap_percent = 10;
  env.gap_max = 3;
  env.ready_mode[0] = elb_chan_env::READY_RANDOM;
  env.ready_percent[0] = 85;
  env.ready_mode[1] = elb_chan_env::READY_STALLS;
  env.stall_min[1] = 20;
  env.stall_max[1] = 80;
  env.stall_every[1] = 40;
  for (int round = 0; round < 4; round++) begin
    bit [31:0] rdata;
    bit slverr;
    int unsigned waits;
    chan_push_groups(env, 6);
    repeat ($urandom_range(16 * 5, 16 * 2)) @(env.sys.mon_cb);
    @(env.sys.cb);
    env.sys.cb.rst_n <= 1'b0;
    repeat ($urandom_range(round == 0 ? 1 : 20, 1)) @(env.sys.cb);
    env.sys.cb.rst_n <= 1'b1;
    // PSEL rises in the first cycle after the reset ends
    if (round % 2 == 0) env.apb.access(1'b0, REG_ID, '0, 4'h0, 3'b000, rdata, slverr, waits);
    else env.apb.access(1'b1, REG_GAIN_BASE + 12'h010, 32'h0000_2000, 4'hF, 3'b101, rdata, slverr,
                        waits);
    if (slverr || (round % 2 == 0 && rdata != ID_VALUE))
      env.fail($sformatf("first access after reset: data 0x%08h slverr %0d", rdata, slverr));
    $display("reset round %0d: first access after reset completed with %0d wait states", round, waits);
    env.input_queue.delete();
    env.framer.restart();
  end
  chan_push_groups(env, 6);
  env.finish();
endtask

// Register access rules
task automatic chan_test_regs(elb_chan_env env);
  bit [APB_ADDR_W-1:0] rw_regs[$];
  bit [APB_ADDR_W-1:0] unmapped[$];
  bit [31:0] value;
  bit slverr;
  chan_begin(env);

  // Reset values
  env.read_check(REG_ID, ID_VALUE, "ID");
  env.read_check(REG_VERSION, VERSION_VALUE, "VERSION");
  env.read_check(REG_CONTROL, 32'h1, "CONTROL");
  env.read_check(REG_BLOCK_LEN, 32'd16, "BLOCK_LEN");
  env.read_check(REG_CHAN_MASK, 32'hFFFF_FFFF, "CHAN_MASK");
  env.read_check(REG_STATUS, 32'h1, "STATUS");
  env.read_check(REG_ALARM, 32'h0, "ALARM");
  env.read_check(REG_ALARM_MASK, 32'hF, "ALARM_MASK");
  for (int a = REG_ALIGN_ERRORS; a <= REG_UPSETS; a += 4) env.read_check(a, 32'h0, "counter");
  for (int c = 0; c < CHANNELS; c++) env.read_check(REG_GAIN_BASE + 4 * c, 32'h1000, "GAIN");

  // Read-only words refuse writes
  env.write(REG_ID, 32'h0);
  env.write(REG_VERSION, 32'hFFFF_FFFF);
  env.write(REG_STATUS, 32'h0000_00F0);

  // Random values, strobes and address low bits; the monitor checks PSLVERR and every read
  rw_regs = '{REG_CONTROL, REG_BLOCK_LEN, REG_CHAN_MASK, REG_ALARM_MASK, REG_GAIN_BASE,
              REG_GAIN_BASE + 12'h07C, REG_GAIN_BASE + 12'h040};
  for (int i = 0; i < 120; i++) begin
    bit [APB_ADDR_W-1:0] addr = rw_regs[$urandom_range(rw_regs.size() - 1)] | 12'($urandom_range(3));
    bit [31:0] data = $urandom();
    if ($urandom_range(1)) data &= 32'h0000_FFFF;
    if ($urandom_range(1)) data &= 32'h0000_03FF;
    if (addr[APB_ADDR_W-1:2] == REG_CONTROL[APB_ADDR_W-1:2]) data &= 32'h0000_0007;
    env.write(addr, data, 4'($urandom_range(15)));
    env.read(addr, value);
  end
  env.write(REG_CONTROL, 32'h1);
  env.write(REG_BLOCK_LEN, 32'd16);
  env.write(REG_ALARM_MASK, 32'hF);

  // Unmapped addresses
  unmapped = '{12'h038, 12'h03C, 12'h080, 12'h0FC, 12'h180, 12'h200, 12'h7FC, 12'hFFC};
  foreach (unmapped[i]) begin
    env.write(unmapped[i], $urandom());
    env.read(unmapped[i], value);
  end

  // Alignment alarm: W1C, masked, and the count cleared by any write
  env.signal.add_tone(100.0, 1000.0);
  chan_push_groups(env, 2);
  env.push_beats(3);
  env.push_beat(elb_chan_framer::MARK_EARLY);
  chan_push_groups(env, 2);
  env.wait_input_done();
  repeat (10) @(env.sys.mon_cb);
  env.read_check(REG_ALIGN_ERRORS, 32'h1, "ALIGN_ERRORS after one early start");
  env.read_check(REG_ALARM, 32'h1, "ALARM after one early start");
  if (env.sys.mon_cb.alarm_irq !== 1'b1) env.fail("alarm_irq low with ALARM.ALIGN set and enabled");
  env.write(REG_ALARM, 32'h0);
  env.read_check(REG_ALARM, 32'h1, "ALARM after writing 0");
  env.write(REG_ALARM_MASK, 32'hE);
  repeat (3) @(env.sys.mon_cb);
  if (env.sys.mon_cb.alarm_irq !== 1'b0) env.fail("alarm_irq high with ALARM.ALIGN masked");
  env.write(REG_ALARM_MASK, 32'hF);
  env.write(REG_ALARM, 32'h1);
  env.read_check(REG_ALARM, 32'h0, "ALARM after W1C");
  env.write(REG_ALIGN_ERRORS, 32'h0, 4'h0);
  env.read_check(REG_ALIGN_ERRORS, 32'h0, "ALIGN_ERRORS after a write with no strobes");
  env.finish();
endtask

// One flip in one copy of every triplicated register under traffic: no output change, UPSETS
// counts each
task automatic chan_test_upset_tmr(elb_chan_env env);
  int sites[$];
  chan_begin(env);
  chan_upset_sites(CHAN_UPSET_TMR, sites);
  if (sites.size() == 0) env.fail("no triplicated register found to upset");
  $display("upset sweep over %0d triplicated registers", sites.size());
  env.signal.add_tone(4 * CHAN_SPACING_MHZ + 1.0, 3000.0);
  env.signal.add_tone(27 * CHAN_SPACING_MHZ - 2.0, 3000.0);
  env.gap_percent = 5;
  env.gap_max = 2;
  chan_push_groups(env, 5 + 3 * sites.size() * 6 / BEATS_PER_GROUP);
  repeat (60) @(env.sys.mon_cb);
  // Three passes, each site once per pass in a new order, on a different copy each time
  for (int pass = 0; pass < 3; pass++) begin
    sites.shuffle();
    foreach (sites[i]) begin
      chan_upset_inject(sites[i], (pass + i) % 3, $urandom());
      env.upsets_expected++;
      repeat (3) @(env.sys.mon_cb);
    end
  end
  env.finish();
endtask

// Flips in corner-turn RAM words: only the group in that slot may change, and only in data
task automatic chan_test_upset_ram(elb_chan_env env);
  int sites[$];
  chan_begin(env);
  chan_upset_sites(CHAN_UPSET_RAM, sites);
  if (sites.size() != 2 * BANKS) env.fail($sformatf("%0d RAM macros found, expected %0d", sites.size(), 2 * BANKS));
  env.signal.add_noise_band(0.0, 640.0, 3000.0);
  env.ready_mode[0] = elb_chan_env::READY_RANDOM;
  env.ready_percent[0] = 80;
  env.ready_mode[1] = elb_chan_env::READY_RANDOM;
  env.ready_percent[1] = 90;
  env.signal.white_amplitude = 16;
  chan_push_groups(env, 60);
  repeat (80) @(env.sys.mon_cb);
  for (int i = 0; i < 48 && sites.size() != 0; i++) begin
    repeat ($urandom_range(20, 4)) @(env.sys.mon_cb);
    env.scoreboard.upset_cycles.push_back(env.cycle + 1);
    chan_upset_inject(sites[$urandom_range(sites.size() - 1)], 0, $urandom_range(64 * 32 - 1));
  end
  env.finish();
  $display("upset_ram: %0d beats differed in data inside the upset groups", env.scoreboard.upset_mismatches);
endtask

// Flips in the datapath registers that the design notes name: only the beats of the frames in
// flight may change, in data only
task automatic chan_test_upset_data(elb_chan_env env);
  int sites[$];
  int unsigned sample_limit = 0;
  chan_begin(env);
  chan_upset_sites(CHAN_UPSET_DATA, sites);
  env.signal.add_noise_band(0.0, 640.0, 2000.0);
  env.signal.white_amplitude = 16;
  env.gap_percent = 10;
  env.gap_max = 2;
  env.saturations_open = 1'b1;
  chan_push_groups(env, 60);
  repeat (80) @(env.sys.mon_cb);
  for (int i = 0; i < 48 && sites.size() != 0; i++) begin
    int site = sites[$urandom_range(sites.size() - 1)];
    int unsigned bit_index = $urandom();
    // In the FFT, flip one of the low 16 bits of a 24-bit component. A higher bit can make a
    // later butterfly wrap, which the FFT's range checkers rightly refuse for any real input.
    if (chan_upset_paths[site] == "u_dut.u_fft.u_butterfly2.point_q")
      bit_index = DATA_W * $urandom_range(2 * POINTS_PER_CYCLE - 1) + $urandom_range(15);
    // In the history, a beat other than the newest, which the filter's checker compares with
    // the beat just taken
    if (chan_upset_paths[site] == "u_dut.u_pfb.history_q")
      bit_index = BEAT_W + $urandom_range((HISTORY_BEATS - 3) * BEAT_W - 1);
    repeat ($urandom_range(20, 4)) @(env.sys.mon_cb);
    // A history bit reaches at most 8 frames of every channel, the others one frame
    if (chan_upset_paths[site] == "u_dut.u_pfb.history_q") begin
      env.scoreboard.upset_history_cycles.push_back(env.cycle + 1);
      sample_limit += FRAMES_PER_GROUP * CHANNELS;
    end else begin
      env.scoreboard.upset_cycles.push_back(env.cycle + 1);
      sample_limit += CHANNELS;
    end
    chan_upset_inject(site, 0, bit_index);
  end
  env.finish();
  $display("upset_data: %0d beats, %0d samples differed in data inside the upset groups",
           env.scoreboard.upset_mismatches, env.scoreboard.upset_samples);
  if (env.scoreboard.upset_mismatches == 0) env.fail("no datapath upset reached the output");
  if (env.scoreboard.upset_samples > sample_limit)
    env.fail($sformatf("%0d samples changed by 48 upsets, more than the %0d of the frames they reach",
                       env.scoreboard.upset_samples, sample_limit));
endtask

// Block lengths other than the group: 5, 0 (no checks), 1 and 32
task automatic chan_test_block_len(elb_chan_env env);
  int unsigned lengths[4] = '{5, 0, 1, 32};
  chan_begin(env, lengths[0]);
  env.signal.add_tone(13 * CHAN_SPACING_MHZ + 2.0, 3000.0);
  env.signal.add_tone(29 * CHAN_SPACING_MHZ - 6.0, 3000.0);
  env.gap_percent = 10;
  env.gap_max = 2;
  foreach (lengths[i]) begin
    if (i != 0) begin
      env.wait_input_done();
      repeat (LATENCY_LIMIT + 20) @(env.sys.mon_cb);
      env.write(REG_BLOCK_LEN, lengths[i]);
      env.write(REG_CONTROL, 32'h3);
      env.framer.block_len = lengths[i];
      env.framer.restart();
    end
    chan_push_groups(env, 5);
    env.push_beats($urandom_range(7));
  end

  // A shorter length written while aligned runs on from the count as it stands
  env.push_beats(32 + (3 + $urandom_range(8) + 32 - env.framer.position) % 32);
  env.wait_input_done();
  repeat (5) @(env.sys.mon_cb);
  env.write(REG_BLOCK_LEN, 16);
  env.framer.block_len = 16;
  chan_push_groups(env, 5);
  env.finish();
endtask

// Impulses at every sample offset, so every branch and tap is seen alone
task automatic chan_test_impulse(elb_chan_env env);
  chan_begin(env);
  env.signal.impulse_period = 67;
  env.signal.impulse_code = 30000;
  env.signal.impulse_offset = 0;
  chan_push_groups(env, 20);
  env.signal.impulse_code = -32768;
  chan_push_groups(env, 4);
  env.finish();
endtask

task automatic chan_run_test(string name, elb_chan_env env, output bit known);
  known = 1'b1;
  case (name)
    "chan_smoke": chan_test_smoke(env);
    "chan_tone_centre": chan_test_tones(env, 1'b0);
    "chan_tone_offset": chan_test_tones(env, 1'b1);
    "chan_multitone_gaps": chan_test_multitone_gaps(env);
    "chan_noise_ready": chan_test_noise_ready(env);
    "chan_ready_stalls": chan_test_ready_stalls(env);
    "chan_input_stop": chan_test_input_stop(env);
    "chan_stall_budget": chan_test_stall_budget(env);
    "chan_align_errors": chan_test_align_errors(env);
    "chan_breaks": chan_test_breaks(env);
    "chan_enable": chan_test_enable(env);
    "chan_realign": chan_test_realign(env);
    "chan_mask_gain": chan_test_mask_gain(env);
    "chan_saturation": chan_test_saturation(env);
    "chan_reset": chan_test_reset(env);
    "chan_regs": chan_test_regs(env);
    "chan_upset_tmr": chan_test_upset_tmr(env);
    "chan_upset_ram": chan_test_upset_ram(env);
    "chan_upset_data": chan_test_upset_data(env);
    "chan_block_len": chan_test_block_len(env);
    "chan_impulse": chan_test_impulse(env);
    default: known = 1'b0;
  endcase
endtask

// Environment: input driver, ready drivers, the one monitor loop that feeds the model and the
// scoreboard in cycle order, resets, and the end-of-test checks

class elb_chan_env;

  typedef enum int {
    READY_HIGH,
    READY_RANDOM,
    READY_STALLS
  } ready_mode_e;

  virtual elb_chan_sys_if sys;
  virtual elb_chan_in_if  in;
  virtual elb_chan_out_if out[PORTS];
  virtual elb_chan_apb_if apb_vif;

  string test_name;
  elb_chan_ref_model model;
  elb_chan_scoreboard scoreboard;
  elb_chan_apb_agent apb;
  elb_chan_signal signal;
  elb_chan_framer framer;

  // Input
  elb_chan_in_item_t input_queue[$];
  bit input_busy;
  int unsigned gap_percent;
  int unsigned gap_max;

  // Ready patterns, per port
  ready_mode_e ready_mode[PORTS];
  int unsigned ready_percent[PORTS];
  int unsigned stall_min[PORTS];
  int unsigned stall_max[PORTS];
  int unsigned stall_every[PORTS];
  bit ready_hold[PORTS];

  // Time and checks
  longint unsigned cycle;
  bit in_reset;
  int unsigned edges_since_reset;
  int unsigned failures_count;
  int unsigned protocol_errors;
  longint unsigned watchdog_cycles;
  longint unsigned last_output_cycle;
  longint unsigned last_input_cycle;
  bit status_pending;
  bit [31:0] status_read;
  bit irq_pending;
  bit irq_expected;
  bit hold_valid[PORTS];
  elb_chan_beat_t held_beat[PORTS];

  // Output log of the physical checks: per channel, the I and Q of every sample sent
  bit record_samples;
  int signed recorded_i[CHANNELS][$];
  int signed recorded_q[CHANNELS][$];

  // Upsets applied: counted disagreements that UPSETS must show
  longint unsigned upsets_expected;
  longint unsigned upsets_clear_cycle;
  // A flipped data bit may push a sample into saturation, which the model cannot know
  bit saturations_open;

  function new(virtual elb_chan_sys_if sys, virtual elb_chan_in_if in,
               virtual elb_chan_out_if out0, virtual elb_chan_out_if out1,
               virtual elb_chan_apb_if apb_vif);
    this.sys = sys;
    this.in = in;
    this.out[0] = out0;
    this.out[1] = out1;
    this.apb_vif = apb_vif;
    model = new();
    scoreboard = new(model);
    apb = new(apb_vif);
    signal = new();
    framer = new();
    gap_percent = 0;
    gap_max = 0;
    foreach (ready_mode[n]) begin
      ready_mode[n] = READY_HIGH;
      ready_percent[n] = 100;
      stall_min[n] = 0;
      stall_max[n] = 0;
      stall_every[n] = 0;
      ready_hold[n] = 1'b0;
    end
    cycle = 0;
    in_reset = 1'b1;
    failures_count = 0;
    protocol_errors = 0;
    watchdog_cycles = 200000;
    record_samples = 1'b0;
    upsets_expected = 0;
    upsets_clear_cycle = 0;
    saturations_open = 1'b0;
    input_busy = 1'b0;
  endfunction

  function void fail(string text);
    failures_count++;
    $error("%s", text);
  endfunction

  function int unsigned failures();
    return failures_count + scoreboard.errors + protocol_errors + apb.protocol_errors +
        model.width_faults;
  endfunction

  // Pins idle, reset high, so that start() can assert it with an edge
  function void init();
    sys.rst_n = 1'b1;
    in.tvalid = 1'b0;
    in.tdata = '0;
    in.tuser = '0;
    in.tlast = 1'b0;
    in.cb.tvalid <= 1'b0;
    in.cb.tdata <= '0;
    in.cb.tuser <= '0;
    in.cb.tlast <= 1'b0;
    foreach (out[n]) begin
      out[n].tready = 1'b1;
      out[n].cb.tready <= 1'b1;
    end
    apb.init();
  endfunction

  // The reset is asserted 1 ns into the run: from a random initial state only a falling edge
  // makes the flops take their reset values before the first clock edge
  task start();
    #1;
    sys.rst_n = 1'b0;
    model.trace = $test$plusargs("TRACE");
    scoreboard.latency_ref = LATENCY_CYCLES;
    fork
      monitor_loop();
      drive_input();
      drive_ready(0);
      drive_ready(1);
    join_none
  endtask

  // Reset for the given cycles, then release
  task reset(int unsigned cycles = 8);
    @(sys.cb);
    sys.cb.rst_n <= 1'b0;
    repeat (cycles) @(sys.cb);
    sys.cb.rst_n <= 1'b1;
    @(sys.cb);
  endtask

  // Waits until the block answers the register port after a reset
  task wait_ready_after_reset(int unsigned limit = 32);
    bit [31:0] value;
    bit slverr;
    apb.read(REG_ID, value, slverr);
    if (value != ID_VALUE || slverr) fail($sformatf("ID reads 0x%08h (slverr %0d) after reset", value, slverr));
  endtask

  // Input

  function void push_beat(elb_chan_framer::mark_e mark = elb_chan_framer::MARK_NORMAL,
                          int unsigned gap = 0);
    elb_chan_in_item_t item;
    item.data = signal.next_beat();
    framer.next(mark, item.user, item.last);
    item.gap = gap;
    if (gap == 0 && gap_percent != 0 && $urandom_range(99) < gap_percent)
      item.gap = $urandom_range(gap_max, 1);
    input_queue.push_back(item);
  endfunction

  function void push_beats(int unsigned count);
    repeat (count) push_beat();
  endfunction

  task wait_input_done();
    while (input_queue.size() != 0 || input_busy) @(in.cb);
  endtask

  local task drive_input();
    bit at_edge = 1'b0;
    forever begin
      elb_chan_in_item_t item;
      if (!at_edge) @(in.cb);
      at_edge = 1'b0;
      if (input_queue.size() == 0 || in_reset) begin
        in.cb.tvalid <= 1'b0;
        continue;
      end
      input_busy = 1'b1;
      item = input_queue.pop_front();
      if (item.gap != 0) begin
        in.cb.tvalid <= 1'b0;
        repeat (item.gap) @(in.cb);
      end
      in.cb.tvalid <= 1'b1;
      in.cb.tdata <= item.data;
      in.cb.tuser <= item.user;
      in.cb.tlast <= item.last;
      // A beat offered when a reset starts is dropped with the rest of the queue
      do @(in.cb); while (!(in.cb.tready === 1'b1 && sys.mon_cb.rst_n === 1'b1) && !in_reset);
      in.cb.tvalid <= 1'b0;
      input_busy = 1'b0;
      at_edge = 1'b1;
    end
  endtask

  local task drive_ready(int unsigned port);
    int unsigned countdown = 0;
    int unsigned stall_left = 0;
    forever begin
      @(out[port].cb);
      if (ready_hold[port]) begin
        out[port].cb.tready <= 1'b0;
        continue;
      end
      case (ready_mode[port])
        READY_RANDOM: out[port].cb.tready <= ($urandom_range(99) < ready_percent[port]);
        READY_STALLS: begin
          if (stall_left != 0) begin
            stall_left--;
            out[port].cb.tready <= 1'b0;
          end else begin
            out[port].cb.tready <= 1'b1;
            if (countdown == 0) begin
              countdown = stall_every[port];
              stall_left = $urandom_range(stall_max[port], stall_min[port]);
            end else countdown--;
          end
        end
        default: out[port].cb.tready <= 1'b1;
      endcase
    end
  endtask

  // Monitor: every edge, in a fixed order, the reset, the input handshake, a completed APB write,
  // then the output ports
  local task monitor_loop();
    forever begin
      @(sys.mon_cb);
      cycle++;
      if (sys.mon_cb.rst_n !== 1'b1) begin
        if (!in_reset) begin
          in_reset = 1'b1;
          input_queue.delete();
          model.reset(cycle);
          scoreboard.flush(cycle);
          foreach (hold_valid[n]) hold_valid[n] = 1'b0;
        end
        // From a random initial state a reset net that starts low never falls, so a flop behind
        // it takes its reset value only at the first clock edge
        if (cycle > 1) check_in_reset();
        continue;
      end
      if (in_reset) begin
        in_reset = 1'b0;
        edges_since_reset = 0;
        model.reset(cycle);
        scoreboard.flush(cycle);
      end
      // The logic leaves reset on the second rising edge after rst_n rises, so the ports stay
      // closed as sampled at the first two edges
      if (edges_since_reset < 2) begin
        edges_since_reset++;
        check_in_reset();
        continue;
      end
      if (cycle > watchdog_cycles) begin
        $display("TEST FAILED");
        $fatal(1, "watchdog: test '%s' still running after %0d cycles", test_name, cycle);
      end

      if (in.mon_cb.tvalid === 1'b1 && in.mon_cb.tready === 1'b1) begin
        model.accept_beat(cycle, in.mon_cb.tdata, in.mon_cb.tuser, in.mon_cb.tlast);
        last_input_cycle = cycle;
      end
      if (in.mon_cb.tready !== 1'b1) begin
        protocol_errors++;
        $error("cycle %0d: s_axis_tready low out of reset", cycle);
      end

      // The status port shows the word of a STATUS read one edge later
      if (status_pending && sys.mon_cb.status !== status_read)
        fail($sformatf("cycle %0d: status port 0x%08h, STATUS read one edge before 0x%08h", cycle,
                       sys.mon_cb.status, status_read));
      status_pending = 1'b0;
      // alarm_irq follows every ALARM read one edge later, with the mask in force
      if (irq_pending && sys.mon_cb.alarm_irq !== irq_expected)
        fail($sformatf("cycle %0d: alarm_irq %0b, ALARM read one edge before gives %0b", cycle,
                       sys.mon_cb.alarm_irq, irq_expected));
      irq_pending = 1'b0;

      if (apb_vif.mon_cb.psel === 1'b1 && apb_vif.mon_cb.penable === 1'b1 &&
          apb_vif.mon_cb.pready === 1'b1) begin
        check_apb(apb_vif.mon_cb.pwrite, apb_vif.mon_cb.paddr, apb_vif.mon_cb.pwdata,
                  apb_vif.mon_cb.pstrb, apb_vif.mon_cb.prdata, apb_vif.mon_cb.pslverr);
      end

      for (int n = 0; n < PORTS; n++) monitor_port(n);
    end
  endtask

  local function void check_in_reset();
    if (in.mon_cb.tready !== 1'b0) begin
      protocol_errors++;
      $error("cycle %0d: s_axis_tready not low in reset", cycle);
    end
    foreach (out[n])
    if (out[n].mon_cb.tvalid !== 1'b0) begin
      protocol_errors++;
      $error("cycle %0d: m%0d_axis_tvalid not low in reset", cycle, n);
    end
    if (apb_vif.mon_cb.pready !== 1'b0) begin
      protocol_errors++;
      $error("cycle %0d: apb_pready not low in reset", cycle);
    end
  endfunction

  local function void check_apb(bit write, bit [APB_ADDR_W-1:0] addr, bit [31:0] wdata, bit [3:0] strb,
                                bit [31:0] rdata, logic slverr);
    bit expected_error;
    bit mapped;
    bit writable;
    bit [31:0] fields;
    if (write) begin
      expected_error = model.apb_write(cycle, addr, wdata, strb);
      if (!expected_error && addr == REG_UPSETS) upsets_clear_cycle = cycle;
    end else begin
      bit [APB_ADDR_W-1:0] word = {addr[APB_ADDR_W-1:2], 2'b00};
      elb_chan_ref_model::reg_fields(addr, mapped, writable, fields);
      expected_error = !mapped;
      if (word == REG_STATUS) begin
        status_pending = 1'b1;
        status_read = rdata;
      end
      if (word == REG_ALARM) begin
        irq_pending = 1'b1;
        irq_expected = |(rdata[ALARM_W-1:0] & model.alarm_mask);
      end
      if (!mapped && rdata != 0)
        fail($sformatf("cycle %0d: read of unmapped 0x%03h returns 0x%08h, not 0", cycle, addr, rdata));
      // Configuration words change only by writes, so every read of them is checked
      if (word inside {REG_ID, REG_VERSION, REG_CONTROL, REG_BLOCK_LEN, REG_CHAN_MASK, REG_ALARM_MASK} ||
          (word >= REG_GAIN_BASE && word < REG_GAIN_BASE + 4 * CHANNELS)) begin
        if (rdata != model.reg_value(word))
          fail($sformatf("cycle %0d: read of 0x%03h returns 0x%08h, expected 0x%08h", cycle, addr,
                         rdata, model.reg_value(word)));
      end
    end
    if (slverr !== expected_error)
      fail($sformatf("cycle %0d: %s of 0x%03h data 0x%08h strobes %04b: PSLVERR %0d, expected %0d",
                     cycle, write ? "write" : "read", addr, wdata, strb, slverr, expected_error));
  endfunction

  local function void monitor_port(int unsigned n);
    elb_chan_beat_t beat;
    bit valid = (out[n].mon_cb.tvalid === 1'b1);
    bit ready = (out[n].mon_cb.tready === 1'b1);
    if ($isunknown(out[n].mon_cb.tvalid)) begin
      protocol_errors++;
      $error("cycle %0d: m%0d_axis_tvalid unknown", cycle, n);
    end
    scoreboard.observe_ready(n, cycle, ready);
    if (!valid) begin
      if (hold_valid[n]) begin
        protocol_errors++;
        $error("cycle %0d: m%0d_axis_tvalid fell before the beat was taken", cycle, n);
      end
      hold_valid[n] = 1'b0;
      return;
    end
    beat.data = out[n].mon_cb.tdata;
    beat.dest = out[n].mon_cb.tdest;
    beat.user = out[n].mon_cb.tuser;
    beat.last = out[n].mon_cb.tlast;
    if ($isunknown({out[n].mon_cb.tdata, out[n].mon_cb.tdest, out[n].mon_cb.tuser, out[n].mon_cb.tlast})) begin
      protocol_errors++;
      $error("cycle %0d: m%0d_axis beat has unknown bits with tvalid high", cycle, n);
    end
    if (hold_valid[n] && beat != held_beat[n]) begin
      protocol_errors++;
      $error("cycle %0d: m%0d_axis beat changed while tvalid waited for tready", cycle, n);
    end
    scoreboard.observe_valid(n, cycle);
    if (ready) begin
      scoreboard.observe_beat(n, cycle, beat);
      last_output_cycle = cycle;
      if (record_samples) begin
        for (int j = 0; j < FRAMES_PER_GROUP; j++) begin
          recorded_i[beat.dest].push_back($signed(beat.data[32*j+:16]));
          recorded_q[beat.dest].push_back($signed(beat.data[32*j+16+:16]));
        end
      end
      hold_valid[n] = 1'b0;
    end else begin
      hold_valid[n] = 1'b1;
      held_beat[n] = beat;
    end
  endfunction

  // Registers

  task write(bit [APB_ADDR_W-1:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
    bit slverr;
    apb.write(addr, data, slverr, strb);
  endtask

  task read(bit [APB_ADDR_W-1:0] addr, output bit [31:0] data);
    bit slverr;
    apb.read(addr, data, slverr);
  endtask

  task read_check(bit [APB_ADDR_W-1:0] addr, bit [31:0] expected, string what);
    bit [31:0] value;
    read(addr, value);
    if (value !== expected)
      fail($sformatf("%s (0x%03h) reads 0x%08h, expected 0x%08h", what, addr, value, expected));
  endtask

  task read_range(bit [APB_ADDR_W-1:0] addr, longint unsigned low, longint unsigned high, string what);
    bit [31:0] value;
    read(addr, value);
    if (value < low || value > high)
      fail($sformatf("%s reads %0d, expected %0d..%0d", what, value, low, high));
  endtask

  task set_gain(int unsigned channel, bit [GAIN_W-1:0] value);
    write(REG_GAIN_BASE + APB_ADDR_W'(4 * channel), 32'(value));
  endtask

  // Runs the input out, waits for the outputs to drain and checks the scoreboard, the counters,
  // the alarms, the status word and alarm_irq against the model
  task finish(int unsigned quiet_cycles = 120);
    wait_input_done();
    foreach (ready_mode[n]) ready_mode[n] = READY_HIGH;
    while (cycle < last_input_cycle + LATENCY_LIMIT + 8 || cycle < last_output_cycle + quiet_cycles)
      @(sys.mon_cb);
    scoreboard.final_check(cycle);
    check_counters();
  endtask

  task check_counters();
    longint unsigned sat_low;
    longint unsigned sat_high;
    int unsigned drop_low;
    int unsigned drop_high;
    bit [31:0] value;
    bit [ALARM_W-1:0] alarm_low;
    bit [ALARM_W-1:0] alarm_high;
    bit [31:0] status_value;

    read_check(REG_ALIGN_ERRORS, 32'(model.count_events(model.EVENT_ALIGN, model.align_clear_cycle)),
               "ALIGN_ERRORS");
    read_check(REG_BREAKS, 32'(model.count_events(model.EVENT_BREAK, model.break_clear_cycle)),
               "BREAKS");
    for (int n = 0; n < PORTS; n++) begin
      scoreboard.drops_after(n, model.drop_clear_cycle[n], drop_low, drop_high);
      read_range(n == 0 ? REG_DROPS0 : REG_DROPS1, drop_low, drop_high, $sformatf("DROPS%0d", n));
    end
    model.saturation_range(model.saturation_clear_cycle, sat_low, sat_high);
    if (saturations_open) sat_high = 32'hFFFF_FFFF;
    read_range(REG_SATURATIONS, sat_low, sat_high, "SATURATIONS");
    read_check(REG_UPSETS, 32'(upsets_expected), "UPSETS");

    // Alarm bits: alignment from the model, overflow from the drops, saturation from the count
    alarm_low = model.alarm_bits();
    alarm_high = alarm_low;
    for (int n = 0; n < PORTS; n++) begin
      scoreboard.drops_after(n, model.alarm_clear_cycle[ALARM_OVERFLOW0+n], drop_low, drop_high);
      if (drop_low != 0) alarm_low[ALARM_OVERFLOW0+n] = 1'b1;
      if (drop_high != 0) alarm_high[ALARM_OVERFLOW0+n] = 1'b1;
    end
    model.saturation_range(model.alarm_clear_cycle[ALARM_SATURATION], sat_low, sat_high);
    if (saturations_open) sat_high = 1;
    if (sat_low != 0) alarm_low[ALARM_SATURATION] = 1'b1;
    if (sat_high != 0) alarm_high[ALARM_SATURATION] = 1'b1;
    read(REG_ALARM, value);
    if ((value[ALARM_W-1:0] & ~alarm_high) != 0 || (~value[ALARM_W-1:0] & alarm_low) != 0 ||
        value[31:ALARM_W] != 0)
      fail($sformatf("ALARM reads 0x%0h, expected between 0x%0h and 0x%0h", value, alarm_low,
                     alarm_high));
    @(sys.mon_cb);
    @(sys.mon_cb);
    if (sys.mon_cb.alarm_irq !== |(value[ALARM_W-1:0] & model.alarm_mask))
      fail($sformatf("alarm_irq %0b with ALARM 0x%0h and ALARM_MASK 0x%0h", sys.mon_cb.alarm_irq,
                     value, model.alarm_mask));

    read(REG_STATUS, status_value);
    if (status_value[STATUS_ENABLED] != model.enable)
      fail($sformatf("STATUS enabled bit %0b, CONTROL.ENABLE %0b", status_value[STATUS_ENABLED],
                     model.enable));
    if (status_value[STATUS_ALIGNED] != (model.state == elb_chan_ref_model::INGRESS_ALIGNED))
      fail($sformatf("STATUS aligned bit %0b, model state %s", status_value[STATUS_ALIGNED],
                     model.state.name()));
    if (status_value[STATUS_HISTORY_FULL] !=
        (model.state == elb_chan_ref_model::INGRESS_ALIGNED && model.beat_index >= HISTORY_BEATS))
      fail($sformatf("STATUS history-full bit %0b, model %0d beats since the anchor",
                     status_value[STATUS_HISTORY_FULL], model.beat_index));
    if (status_value[STATUS_SLOTS0_LSB+:3] != scoreboard.slots_held(0) ||
        status_value[STATUS_SLOTS1_LSB+:3] != scoreboard.slots_held(1))
      fail($sformatf("STATUS 0x%08h after the outputs drained, expected %0d and %0d slots in use",
                     status_value, scoreboard.slots_held(0), scoreboard.slots_held(1)));
    if (status_value[STATUS_ALARM_LSB+:ALARM_W] != value[ALARM_W-1:0])
      fail($sformatf("STATUS alarm bits 0x%0h, ALARM 0x%0h", status_value[STATUS_ALARM_LSB+:ALARM_W],
                     value));
  endtask

  function void report();
    $display("%s: %0d input beats, port 0 %0d groups (%0d beats), port 1 %0d groups (%0d beats)",
             test_name, model.beats_accepted, scoreboard.groups_sent[0],
             scoreboard.beats_checked[0], scoreboard.groups_sent[1], scoreboard.beats_checked[1]);
    $display("%s: latency %0d cycles (seen %0d..%0d, %0d groups checked), drops %0d..%0d / %0d..%0d",
             test_name, scoreboard.latency_ref, scoreboard.latency_seen_min,
             scoreboard.latency_seen_max, scoreboard.latency_checked, scoreboard.drops_low[0],
             scoreboard.drops_high[0], scoreboard.drops_low[1], scoreboard.drops_high[1]);
    if (model.width_faults != 0)
      $error("model: %0d values past the unit widths, first: %s", model.width_faults,
             model.width_fault_text);
  endfunction

endclass

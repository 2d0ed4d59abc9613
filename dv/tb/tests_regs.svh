// Register, alarm and register-bridge reset tests

typedef struct {
  realtime   time_stamp;
  bit [31:0] status;
  bit        alarm_irq;
} elb_sys_sample_t;

class elb_regs_test;

  elb_env                 env;
  elb_tb_cfg              cfg;
  elb_apb_agent           apb;
  elb_reg_model           model;
  elb_conv_model          conv;

  // System outputs of the last few hundred sys_clk edges
  elb_sys_sample_t        samples        [$];

  // alarm_irq may rise only while this is set
  bit                     irq_allowed;
  int unsigned            irq_violations;
  int unsigned            irq_grace;

  // STATUS fields the model knows at the moment
  bit              [31:0] status_known;

  // A system register completes without wait states, except just after a system reset
  bit                     check_no_wait;

  // Longest converter-side access seen, in wait states
  int unsigned            conv_wait_max;

  // Last rising edge of each clock, to keep reset pin changes off the edges
  realtime                last_sys_edge;
  realtime                last_adc_edge;

  // Monitor alarms: the edge of each bit's last clear, and the first edge from which an event
  // must reach ALARM (the status copy after a reset absorbs earlier ones)
  longint unsigned        monitor_clear_edge[MON_EVENTS];
  longint unsigned        monitor_must_from;

  // Edge at which the status copy was frozen by a converter reset
  longint unsigned        held_edge;
  bit                     held_by_conv_reset;

  function new(elb_env env);
    this.env = env;
    cfg = env.cfg;
    apb = env.apb;
    model = env.reg_model;
    conv = env.conv;
    env.frame_model.set_variant(cfg.is_gos());
    irq_allowed = 1'b1;
    irq_violations = 0;
    irq_grace = 0;
    status_known = '1;
    check_no_wait = 1'b1;
    conv_wait_max = 0;
    foreach (monitor_clear_edge[k]) monitor_clear_edge[k] = 0;
    monitor_must_from = 0;
    held_edge = 0;
    held_by_conv_reset = 1'b0;
  endfunction

  function void fail(string msg);
    env.fail($sformatf("%s: %s", cfg.test_name, msg));
  endfunction

  // Sampler of status and alarm_irq
  task start_sampler();
    fork
      forever begin
        @(posedge env.sys_vif.clk);
        last_sys_edge = $realtime;
      end
      forever begin
        @(posedge env.adc_vif.clk);
        last_adc_edge = $realtime;
      end
      forever begin
        elb_sys_sample_t sample;
        @(env.sys_vif.mon_cb);
        sample.time_stamp = $realtime;
        sample.status = env.sys_vif.mon_cb.status;
        sample.alarm_irq = env.sys_vif.mon_cb.alarm_irq === 1'b1;
        // Flops started from a random state clear on the first edge under reset
        // alarm_irq is registered, so a monitor alarm it may show holds for a few edges after
        // a mask write that hides it
        if (monitor_irq_may(edge_now())) irq_grace = 4;
        else if (irq_grace != 0) irq_grace--;
        if (env.sys_vif.mon_cb.alarm_irq === 1'b1 && !irq_allowed && samples.size() > 2 &&
            irq_grace == 0) begin
          irq_violations++;
          if (irq_violations <= 5)
            fail($sformatf("alarm_irq high where no alarm may be raised, at %0t", $realtime));
        end
        samples.push_back(sample);
        if (samples.size() > 256) void'(samples.pop_front());
      end
    join_none
  endtask

  // Monitor alarms and status fields. The monitor raises its own alarms on the register
  // tests' traffic (a ramp has stuck low bits in every sub-converter), so ALARM bits 4 to 8,
  // the monitor fields of STATUS and CONV_STATUS and the monitor registers are checked against
  // the monitor model over the edges an access may have seen, with the status copy's slack.
  localparam longint unsigned MAILBOX_EDGES = 64;

  function longint unsigned edge_now();
    return conv.edge_time.size() == 0 ? 0 : conv.edge_time.size() - 1;
  endfunction

  function bit monitor_alarm_must(int unsigned kind, longint unsigned first);
    longint unsigned low;
    low = monitor_clear_edge[kind] > monitor_must_from ? monitor_clear_edge[kind] : monitor_must_from;
    if (first <= low + MAILBOX_EDGES) return 1'b0;
    return env.mon_model.events_between(kind, low + 1, first - MAILBOX_EDGES) != 0;
  endfunction

  function bit monitor_alarm_may(int unsigned kind, longint unsigned last);
    longint unsigned low;
    low = monitor_clear_edge[kind] > MAILBOX_EDGES ? monitor_clear_edge[kind] - MAILBOX_EDGES : 0;
    return env.mon_model.events_between(kind, low, last + 1) != 0;
  endfunction

  function bit monitor_irq_may(longint unsigned last);
    bit [31:0] mask;
    mask = model.get("ALARM_MASK");
    for (int unsigned kind = 0; kind < MON_EVENTS; kind++)
      if (mask[ALARM_DEAD+kind] && monitor_alarm_may(kind, last)) return 1'b1;
    return 1'b0;
  endfunction

  function bit monitor_irq_must(longint unsigned first);
    bit [31:0] mask;
    mask = model.get("ALARM_MASK");
    for (int unsigned kind = 0; kind < MON_EVENTS; kind++)
      if (mask[ALARM_DEAD+kind] && monitor_alarm_must(kind, first)) return 1'b1;
    return 1'b0;
  endfunction

  // Every monitor alarm bit counts as cleared at this edge
  function void clear_monitor_alarms(bit [31:0] cleared);
    for (int unsigned kind = 0; kind < MON_EVENTS; kind++)
      if (cleared[ALARM_DEAD+kind]) monitor_clear_edge[kind] = edge_now();
  endfunction

  // Gate, conditions, any stuck bit, any missing code after an edge
  function bit [5:0] monitor_fields(longint unsigned edge_number);
    elb_mon_cycle_t cycle;
    cycle = env.mon_model.cycle_after(edge_number);
    return {|env.mon_model.missing_after(edge_number), |env.mon_model.stuck_after(edge_number),
            cycle.conditions, cycle.gate};
  endfunction

  // Monitor fields of STATUS or CONV_STATUS as carried by the status copy
  function void check_copied_fields(string what, bit [5:0] seen, longint unsigned first,
                                    longint unsigned last);
    longint unsigned low;
    longint unsigned high;
    bit found;
    if (model.copy_held && !held_by_conv_reset && seen == 6'd0) return;
    if (model.copy_held && held_by_conv_reset) begin
      low  = held_edge;
      high = held_edge + 4;
    end else begin
      low  = first;
      high = last;
    end
    low   = low > MAILBOX_EDGES ? low - MAILBOX_EDGES : 0;
    found = 1'b0;
    for (longint unsigned e = low; e <= high && !found; e++) if (monitor_fields(e) == seen) found = 1'b1;
    if (!found)
      fail($sformatf("%s: monitor fields %b (missing, stuck, fs/4, over-range rate, dead, gate), model %b",
                     what, seen, monitor_fields(high)));
  endfunction

  // Monitor part of a read, edges first..last being those the access may have sampled
  function void check_monitor_read(string name, string what, bit [31:0] rdata,
                                   longint unsigned first, longint unsigned last);
    bit [31:0] expected;
    bit found;
    int unsigned leaky_low;
    int unsigned leaky_high;
    bit [SUBADCS-1:0][SAMPLE_W-1:0] stuck;
    case (name)
      "ALARM": begin
        for (int unsigned kind = 0; kind < MON_EVENTS; kind++) begin
          if (monitor_alarm_must(kind, first) && !rdata[ALARM_DEAD+kind])
            fail($sformatf("%s: monitor alarm bit %0d clear after a model event", what,
                           ALARM_DEAD + kind));
          if (rdata[ALARM_DEAD+kind] && !monitor_alarm_may(kind, last))
            fail($sformatf("%s: monitor alarm bit %0d set with no model event", what,
                           ALARM_DEAD + kind));
        end
      end
      "STATUS":
      check_copied_fields(what, {rdata[STATUS_MISSING], rdata[STATUS_STUCK],
                                 rdata[STATUS_FS4:STATUS_DEAD], rdata[STATUS_GATE]}, first, last);
      "CONV_STATUS": check_copied_fields(what, rdata[14:9], first, last);
      "LOOP_SUMMARY": begin
        found = 1'b0;
        for (longint unsigned e = first; e <= last; e++)
          if (rdata[3] == env.mon_model.gate_after(e)) found = 1'b1;
        if (!found) fail($sformatf("%s: gate %0b, model %0b", what, rdata[3],
                                   env.mon_model.gate_after(last)));
      end
      "MON_STATUS": begin
        found = 1'b0;
        for (longint unsigned e = first; e <= last; e++) begin
          expected = env.mon_model.mon_status_after(e);
          if (rdata[15:0] == expected[15:0]) found = 1'b1;
        end
        // The leaky counter may trail its beat by a few edges
        leaky_low  = 32'hFFFF_FFFF;
        leaky_high = 0;
        for (longint unsigned e = (first > 4 ? first - 4 : 0); e <= last; e++) begin
          expected = env.mon_model.mon_status_after(e);
          if (expected[31:16] < leaky_low) leaky_low = expected[31:16];
          if (expected[31:16] > leaky_high) leaky_high = expected[31:16];
        end
        if (!found || rdata[31:16] < leaky_low || rdata[31:16] > leaky_high)
          fail($sformatf("%s: 0x%08h, model 0x%08h (leaky %0d to %0d)", what, rdata,
                         env.mon_model.mon_status_after(last), leaky_low, leaky_high));
      end
      "MON_STUCK01", "MON_STUCK23": begin
        found = 1'b0;
        for (longint unsigned e = first; e <= last; e++) begin
          stuck = env.mon_model.stuck_after(e);
          expected = (name == "MON_STUCK01") ? {4'd0, stuck[1], 4'd0, stuck[0]} :
              {4'd0, stuck[3], 4'd0, stuck[2]};
          if (rdata == expected) found = 1'b1;
        end
        if (!found) fail($sformatf("%s: 0x%08h, model 0x%08h", what, rdata, expected));
      end
      "MON_MISSING": begin
        found = 1'b0;
        for (longint unsigned e = first; e <= last; e++)
          if (rdata == 32'(env.mon_model.missing_after(e))) found = 1'b1;
        if (!found) fail($sformatf("%s: 0x%08h, model 0x%08h", what, rdata,
                                   32'(env.mon_model.missing_after(last))));
      end
      default: ;
    endcase
  endfunction

  // A system reset clears every alarm; the status copy starts again once the domains link
  function void note_sys_reset();
    model.reset_sys();
    held_by_conv_reset = 1'b0;
    clear_monitor_alarms(32'h0000_01F0);
  endfunction

  function bit sample_at(realtime t, output elb_sys_sample_t sample);
    for (int i = samples.size() - 1; i >= 0; i--) begin
      if (samples[i].time_stamp == t) begin
        sample = samples[i];
        return 1'b1;
      end
    end
    sample = '{default: 0};
    return 1'b0;
  endfunction

  // A reset pin that changes on a clock edge races the flops it resets, so every change is
  // moved at least 200 ps away from the rising edges of both clocks.
  task clear_of_edges();
    realtime since;
    bit near;
    for (int i = 0; i < 40; i++) begin
      near  = 1'b0;
      since = $realtime - last_sys_edge;
      if (since < 200ps || since > 10.2ns) near = 1'b1;
      since = $realtime - last_adc_edge;
      if (since < 200ps || since > 12.3ns) near = 1'b1;
      if (!near) return;
      #300ps;
    end
  endtask

  task pin_delay(int unsigned low_ps, int unsigned high_ps);
    #($urandom_range(low_ps, high_ps) * 1ps);
    clear_of_edges();
  endtask

  task sys_cycles(int unsigned cycles);
    repeat (cycles) @(posedge env.sys_vif.clk);
  endtask

  task adc_cycles(int unsigned cycles);
    repeat (cycles) @(posedge env.adc_vif.clk);
  endtask

  static function bit [2:0] random_prot();
    return 3'($urandom);
  endfunction

  // Address with random byte offset, which the decoder ignores
  static function bit [APB_ADDR_W-1:0] alias_of(bit [APB_ADDR_W-1:0] addr);
    return {addr[APB_ADDR_W-1:2], 2'($urandom)};
  endfunction

  // Checks common to every finished access
  function void check_access(elb_apb_access_t item, string what);
    elb_reg_info_t info;
    if (item.aborted) fail($sformatf("%s: access aborted", what));
    if (item.timed_out) fail($sformatf("%s: access timed out", what));
    if (model.lookup(item.addr, info)) begin
      if (!info.conv_side && check_no_wait && item.wait_states != 0)
        fail($sformatf("%s: system register took %0d wait states", what, item.wait_states));
      if (info.conv_side && item.wait_states > conv_wait_max) conv_wait_max = item.wait_states;
    end
  endfunction

  // Read against the model
  task read_check(bit [APB_ADDR_W-1:0] addr, string what = "");
    elb_apb_access_t item;
    elb_reg_info_t info;
    elb_sys_sample_t sample;
    bit [31:0] expected;
    bit expected_error;
    bit mapped;
    bit [31:0] monitor;
    longint unsigned first_edge;
    longint unsigned last_edge;

    mapped = model.lookup(addr, info);
    if (what == "") what = mapped ? info.name : $sformatf("unmapped 0x%03h", addr);
    expected_error = model.read_error(addr);
    expected = model.read_value(addr);
    item = '{default: 0};
    item.write = 1'b0;
    item.addr = addr;
    item.prot = random_prot();
    apb.access(item);
    check_access(item, $sformatf("read %s", what));
    if (item.slverr != expected_error) begin
      fail($sformatf(
           "read %s at 0x%03h: pslverr %0b, expected %0b", what, addr, item.slverr, expected_error
           ));
      return;
    end
    if (item.slverr) return;

    first_edge = conv.first_edge_after(item.start_time);
    if (first_edge > 0) first_edge--;
    last_edge = conv.last_edge_before(item.ready_time);
    if (last_edge < first_edge) last_edge = first_edge;
    monitor = mapped ? model.monitor_bits(info.name) : 32'h0;
    if (monitor != 0) check_monitor_read(info.name, $sformatf("read %s", what), item.rdata,
                                         first_edge, last_edge);
    if (mapped && info.name == "STATUS") begin
      sys_cycles(1);
      if (!sample_at(item.ready_time, sample)) fail("STATUS: no port sample at the read edge");
      else if (item.rdata != sample.status)
        fail($sformatf(
             "STATUS read 0x%08h, status port 0x%08h at the same edge", item.rdata, sample.status));
      if ((item.rdata & status_known & ~monitor) != (expected & status_known & ~monitor))
        fail($sformatf(
             "STATUS read 0x%08h, expected 0x%08h under mask 0x%08h",
             item.rdata,
             expected,
             status_known & ~monitor
             ));
    end else if ((item.rdata & ~monitor) != (expected & ~monitor)) begin
      fail($sformatf("read %s at 0x%03h: 0x%08h, expected 0x%08h", what, addr, item.rdata, expected
           ));
    end
  endtask

  // Write against the model; the model follows only when the write is expected to land
  task write_check(bit [APB_ADDR_W-1:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF,
                   string what = "");
    elb_apb_access_t item;
    elb_reg_info_t info;
    bit expected_error;
    bit [31:0] merged;
    bit mapped;

    mapped = model.lookup(addr, info);
    if (what == "") what = mapped ? info.name : $sformatf("unmapped 0x%03h", addr);
    expected_error = model.write_error(addr, data, strb);
    merged = model.merge(model.read_value(addr), data, strb);
    item = '{default: 0};
    item.write = 1'b1;
    item.addr = addr;
    item.wdata = data;
    item.strb = strb;
    item.prot = random_prot();
    apb.access(item);
    if ($test$plusargs("REGS_TRACE"))
      $display("%0t write %s 0x%03h data 0x%08h strobes %04b: pslverr %0b (model %0b), from %0t",
               $realtime, what, addr, data, strb, item.slverr, expected_error, item.start_time);
    check_access(item, $sformatf("write %s", what));
    if (item.slverr != expected_error) begin
      fail($sformatf(
           "write %s at 0x%03h data 0x%08h strobes %04b: pslverr %0b, expected %0b",
           what,
           addr,
           data,
           strb,
           item.slverr,
           expected_error
           ));
    end
    if (!expected_error && !item.slverr) begin
      model.apply_write(addr, data, strb);
      notify_models(addr, merged, strb, item);
      if (mapped && info.name == "ALARM") clear_monitor_alarms(data & model.strobe_mask(strb));
    end
  endtask

  // Coefficient and framing words that landed are handed to the stream models
  function void notify_models(bit [APB_ADDR_W-1:0] addr, bit [31:0] merged, bit [3:0] strb,
                              elb_apb_access_t item);
    int unsigned word;
    if (strb == 4'h0) return;
    if (addr >= REG_CONV_BASE && addr < REG_SNAP_GAIN0) begin
      word = (int'(addr) - int'(REG_CONV_BASE)) >> 2;
      env.sb.expect_coef_write(word, merged, item.start_time, item.ready_time);
    end else if (addr[APB_ADDR_W-1:2] == REG_FRAME_CFG[APB_ADDR_W-1:2]) begin
      env.frame_model.cfg_write(merged & 32'hFFFF_003F, conv.first_edge_after(item.start_time),
                                conv.last_edge_before(item.ready_time));
    end
  endfunction

  // Plain accesses without model, for set-up and polling
  task read_raw(bit [APB_ADDR_W-1:0] addr, output bit [31:0] data, output bit slverr);
    apb.read(addr, data, slverr);
    if (apb.last().aborted || apb.last().timed_out)
      fail($sformatf("read 0x%03h did not finish", addr));
  endtask

  // Interrupt against the model; a monitor alarm that may or may not have arrived leaves
  // either value allowed
  task check_irq(string what);
    bit must;
    bit may;
    bit seen;
    sys_cycles(4);
    must = model.expected_irq() || monitor_irq_must(edge_now());
    may  = must || monitor_irq_may(edge_now());
    if (samples.size() == 0) begin
      fail($sformatf("%s: no alarm_irq sample", what));
    end else begin
      seen = samples[samples.size()-1].alarm_irq;
      if (seen != must && seen != may)
        fail($sformatf("%s: alarm_irq %0b, expected %0b", what, seen, must));
    end
  endtask

  task check_all(string what = "");
    foreach (model.regs[i]) read_check(alias_of(model.regs[i].addr), {what, model.regs[i].name});
    check_irq({what, "irq"});
  endtask

  // Waits for STATUS to show the converter side linked, within a bound
  task wait_conv_ready(string what);
    bit [31:0] data;
    bit slverr;
    int unsigned tries;
    tries = 0;
    do begin
      read_raw(REG_STATUS, data, slverr);
      tries++;
      if (tries > 200) break;
      if (!data[STATUS_CONV_READY]) sys_cycles(4);
    end while (!data[STATUS_CONV_READY] || slverr);
    if (tries > 200) fail($sformatf("%s: converter side never reported ready", what));
    model.conv_linked();
    held_by_conv_reset = 1'b0;
    // Events before the first status copy after a reset may be absorbed by it
    monitor_must_from = edge_now();
    // Let the status copy settle
    sys_cycles(40);
  endtask

  // A random access for the first cycle after a reset
  function elb_apb_access_t first_access(bit converter_side);
    elb_apb_access_t item;
    bit [APB_ADDR_W-1:0] k;
    item = '{default: 0};
    item.prot = random_prot();
    k = APB_ADDR_W'(4 * $urandom_range(0, 3));
    if (converter_side) begin
      case ($urandom_range(0, 2))
        0: item.addr = REG_GAIN0 + k;
        1: begin
          item.write = 1'b1;
          item.addr  = REG_GAIN0 + k;
          item.wdata = $urandom_range(GAIN_MIN, GAIN_MAX);
        end
        default: begin
          item.write = 1'b1;
          item.addr  = REG_OFFSET0 + k;
          item.wdata = 32'($urandom_range(0, 2 * OFFSET_MAX) - OFFSET_MAX);
        end
      endcase
    end else begin
      case ($urandom_range(0, 2))
        0: item.addr = REG_ID;
        1: item.addr = REG_ALARM_MASK;
        default: begin
          item.write = 1'b1;
          item.addr  = REG_ALARM_MASK;
          item.wdata = 32'($urandom_range(0, 15));
        end
      endcase
    end
    item.strb = item.write ? 4'hF : 4'h0;
    item.addr = alias_of(item.addr);
    return item;
  endfunction

  // Releases a reset so that the setup phase of the access is sampled on the first sys_clk
  // edge after the release. The agent drives the setup phase 1 ns after the edge we wait
  // for here. With pulse_ps set, a converter reset pulse of that width is placed in the
  // same cycle instead of ending one that is already asserted.
  task release_with_access(bit converter, inout elb_apb_access_t item,
                           input int unsigned pulse_ps = 0);
    realtime release_time;
    release_time = 0;
    fork
      apb.access(item);
      begin
        // The agent's own clocking event, so that both wake on the same edge
        @(env.apb_vif.cb);
        #($urandom_range(1500, 3000) * 1ps);
        if (pulse_ps != 0) begin
          clear_of_edges();
          assert_adc_reset();
          #(pulse_ps * 1ps);
        end else begin
          #($urandom_range(0, 4000) * 1ps);
        end
        clear_of_edges();
        release_time = $realtime;
        if (converter) env.set_adc_reset(1'b0);
        else env.set_sys_reset(1'b0);
      end
    join
    if (item.start_time <= release_time || item.start_time - release_time > 10.5ns)
      fail($sformatf(
           "setup phase sampled at %0t, not on the first edge after the release at %0t",
           item.start_time,
           release_time
           ));
  endtask

  // Outcome of an access in the first cycle after a reset. System registers behave normally,
  // wait states allowed. After a converter reset, a converter-side access has started before
  // the converter reset ended (its third adc_clk edge after the pin rises), so it must fail.
  // After a system reset it may go either way.
  function void check_first_access(elb_apb_access_t item, bit after_converter_reset, string what);
    elb_reg_info_t info;
    bit [31:0] merged;
    bit ready_before;
    bit expected_error;
    void'(model.lookup(item.addr, info));
    what = $sformatf("%s %s right after %s reset", item.write ? "write" : "read", info.name,
                     after_converter_reset ? "converter" : "system");
    if (item.aborted || item.timed_out) begin
      fail($sformatf("%s: did not finish", what));
      return;
    end
    $display("%0t %s: %s, pslverr %0b after %0d wait states", $realtime, cfg.test_name, what,
             item.slverr, item.wait_states);
    merged = model.merge(model.read_value(item.addr), item.wdata, item.strb);
    if (!info.conv_side) begin
      if (item.write) begin
        expected_error = model.write_error(item.addr, item.wdata, item.strb);
        if (item.slverr != expected_error)
          fail($sformatf("%s: pslverr %0b, expected %0b", what, item.slverr, expected_error));
        if (!item.slverr) model.apply_write(item.addr, item.wdata, item.strb);
      end else begin
        expected_error = model.read_error(item.addr);
        if (item.slverr != expected_error)
          fail($sformatf("%s: pslverr %0b, expected %0b", what, item.slverr, expected_error));
        else if (!item.slverr && item.rdata != model.read_value(item.addr))
          fail($sformatf(
               "%s: 0x%08h, expected 0x%08h", what, item.rdata, model.read_value(item.addr)));
      end
      return;
    end
    if (item.slverr) return;
    if (after_converter_reset)
      fail($sformatf("%s: access started inside the converter reset returned OKAY", what));
    ready_before = model.conv_ready;
    model.conv_ready = 1'b1;
    expected_error = model.write_error(item.addr, item.wdata, item.strb);
    model.conv_ready = ready_before;
    if (item.write) begin
      if (expected_error) begin
        fail($sformatf("%s: write that must fail returned OKAY", what));
      end else begin
        model.apply_write(item.addr, item.wdata, item.strb);
        notify_models(item.addr, merged, item.strb, item);
      end
    end else if (item.rdata != model.read_value(item.addr)) begin
      fail($sformatf(
           "%s: 0x%08h, expected 0x%08h or pslverr",
           what,
           item.rdata,
           model.read_value(item.addr)
           ));
    end
  endfunction

  // Converter reset: registers and coefficients back to reset values from the next beat
  task assert_adc_reset();
    env.set_adc_reset(1'b1);
    if (!model.copy_held) begin
      held_edge = edge_now();
      held_by_conv_reset = 1'b1;
    end
    model.reset_conv();
    model.conv_ready = 1'b0;
    env.ref_model.add_switch(conv.first_edge_after($realtime), elb_ref_model::identity(),
                             "converter reset");
  endtask

  function void phase(string what);
    $display("%0t %s: %s", $realtime, cfg.test_name, what);
  endfunction

  // Brings both domains up with a ramp, so every block on the stream can be told apart
  task bring_up();
    elb_apb_access_t item;
    conv.source = SRC_RAMP;
    conv.ramp_step = 2 * $urandom_range(1, 200) + 1;
    conv.sync_enable = 1'b0;
    irq_allowed = 1'b0;
    start_sampler();
    // Power-up with an access on the first edge after the system reset ends
    env.set_adc_reset(1'b1);
    env.set_sys_reset(1'b1);
    adc_cycles(8);
    pin_delay(1, 12000);
    env.set_adc_reset(1'b0);
    pin_delay(1, 12000);
    note_sys_reset();
    model.conv_ready = 1'b0;
    item = first_access($urandom_range(0, 1));
    release_with_access(1'b0, item);
    check_first_access(item, 1'b0, "power-up");
    adc_cycles(16);
    wait_conv_ready("power-up");
  endtask

  // Legal, edge and illegal values for a register
  function bit [31:0] pick_value(elb_reg_info_t info);
    int unsigned choice;
    int low;
    int high;
    choice = $urandom_range(0, 9);
    case (info.check)
      CHECK_GAIN: begin
        low  = int'(GAIN_MIN);
        high = int'(GAIN_MAX);
      end
      CHECK_OFFSET: begin
        low  = OFFSET_MIN;
        high = OFFSET_MAX;
      end
      CHECK_SKEW: begin
        low  = SKEW_MIN;
        high = SKEW_MAX;
      end
      CHECK_FRAME_CFG: begin
        if (choice < 6)
          return {16'($urandom_range(1, 65535)), 10'($urandom), 6'($urandom_range(1, 32))};
        if (choice < 8)
          return {16'($urandom_range(0, 3)), 10'($urandom), 6'($urandom_range(0, 63))};
        return $urandom;
      end
      CHECK_NONE: return $urandom;
      default: begin
        if (choice < 6) return legal_config(info.check);
        if (choice < 9) return config_edge(info.check);
        return $urandom;
      end
    endcase
    case (choice)
      0: return 32'(low);
      1: return 32'(high);
      2: return 32'(low - 1);
      3: return 32'(high + 1);
      4: return $urandom;
      default: return 32'($urandom_range(0, high - low) + low);
    endcase
  endfunction

  // Random legal value of a configuration word, with noise in the ignored bits
  function bit [31:0] legal_config(elb_reg_check_e check);
    elb_reg_field_t fields[$];
    bit [31:0] value;
    longint unsigned field;
    longint unsigned mask;
    model.fields_of(check, fields);
    value = $urandom;
    // ALPHA_CFG checks a term's shift only while the term is in use
    if (check == CHECK_ALPHA_CFG) begin
      for (int t = 0; t < 3; t++)
        if (value[8*t+7]) value[8*t+:4] = 4'($urandom_range(12, 1));
      return value;
    end
    foreach (fields[f]) begin
      mask  = (longint'(1) << fields[f].width) - 1;
      field = longint'($urandom_range(int'(fields[f].high - fields[f].low))) + fields[f].low;
      value = value & ~32'(mask << fields[f].lsb) | 32'(field << fields[f].lsb);
    end
    // Balance bound within the drop bound
    if (check == CHECK_LOCK_CFG && value[15:8] > value[23:16])
      value = {value[31:24], value[15:8], value[23:16], value[7:0]};
    return value;
  endfunction

  // A legal value with one field moved to or just past an end of its range
  function bit [31:0] config_edge(elb_reg_check_e check);
    elb_reg_field_t fields[$];
    bit [31:0] value;
    elb_reg_field_t field;
    longint unsigned choice;
    value = legal_config(check);
    if (check == CHECK_ALPHA_CFG) begin
      int t;
      int unsigned shifts[4] = '{0, 1, 12, 13};
      t = $urandom_range(2);
      value[8*t+7] = 1'b1;
      value[8*t+:4] = 4'(shifts[$urandom_range(3)]);
      return value;
    end
    model.fields_of(check, fields);
    field = fields[$urandom_range(fields.size() - 1)];
    case ($urandom_range(3))
      0: choice = field.low;
      1: choice = field.high;
      2: choice = field.low - 1;
      default: choice = field.high + 1;
    endcase
    choice &= (longint'(1) << field.width) - 1;
    value = value & ~32'(((longint'(1) << field.width) - 1) << field.lsb) | 32'(choice << field.lsb);
    return value;
  endfunction

  // A random write that leaves the coefficients where they are: a loop may be enabled only
  // while it is held, so nothing steps under the register tests
  function void pick_write(elb_reg_info_t info, output bit [31:0] data, output bit [3:0] strb);
    bit [31:0] merged;
    data = pick_value(info);
    strb = pick_strobes();
    if (info.name != "LOOP_CTRL") return;
    merged = model.merge(model.read_value(info.addr), data, strb);
    if ((merged[2:0] & ~merged[10:8]) != 0) begin
      strb = 4'hF;
      data[10:8] = data[10:8] | data[2:0];
    end
  endfunction

  static function bit [3:0] pick_strobes();
    int unsigned choice;
    choice = $urandom_range(0, 9);
    if (choice < 5) return 4'hF;
    if (choice == 5) return 4'h0;
    return 4'($urandom);
  endfunction

  // Tests

  // Every register's reset value, read through aliased byte offsets
  task test_reset_values();
    bring_up();
    check_all("reset ");
    if (model.get("ALARM") != 0) fail("ALARM set after power-up");
  endtask

  // Every word address: unmapped ones and read-only ones refuse writes and change nothing
  task test_map_scan();
    elb_reg_info_t info;
    bit [APB_ADDR_W-1:0] addr;
    bring_up();
    for (int unsigned word = 0; word < (1 << (APB_ADDR_W - 2)); word++) begin
      addr = alias_of(APB_ADDR_W'(word << 2));
      read_check(addr);
      if (!model.lookup(addr, info)) begin
        write_check(addr, $urandom, 4'($urandom_range(1, 15)));
        write_check(addr, $urandom, 4'h0);
      end else if (info.access == REG_RO) begin
        write_check(addr, $urandom, 4'($urandom_range(1, 15)));
        write_check(addr, 32'hFFFF_FFFF, 4'hF);
        write_check(addr, $urandom, 4'h0);
      end
    end
    check_all("after scan ");
  endtask

  // Random legal and illegal writes with random strobes, every read checked
  task test_rw_random();
    elb_reg_info_t info;
    int unsigned   count;
    bit [31:0]     data;
    bit [3:0]      strb;
    bring_up();
    count = 600;
    for (int unsigned n = 0; n < count; n++) begin
      info = model.regs[$urandom_range(0, model.regs.size()-1)];
      // Over-range capture and alarms are left to the alarm test
      if (info.name == "ALARM" || info.name == "OVR_CAPTURE") continue;
      if ($urandom_range(0, 2) == 0) begin
        read_check(alias_of(info.addr));
      end else begin
        pick_write(info, data, strb);
        write_check(alias_of(info.addr), data, strb);
        if (info.name == "ALARM_MASK") check_irq("mask write");
        read_check(alias_of(info.addr));
      end
    end
    check_all("after random ");
  endtask

  // Clamp edges of every coefficient and snapshot, FRAME_CFG limits, strobe merges
  task test_clamps();
    int lengths[7] = '{0, 1, 2, 31, 32, 33, 63};
    int blocks[4] = '{0, 1, 2, 65535};
    int edges[$];
    bit [31:0] value;
    bring_up();
    foreach (model.regs[i]) begin
      elb_reg_info_t info;
      int low;
      int high;
      info = model.regs[i];
      case (info.check)
        CHECK_GAIN: begin
          low  = int'(GAIN_MIN);
          high = int'(GAIN_MAX);
        end
        CHECK_OFFSET: begin
          low  = OFFSET_MIN;
          high = OFFSET_MAX;
        end
        CHECK_SKEW: begin
          low  = SKEW_MIN;
          high = SKEW_MAX;
        end
        default: continue;
      endcase
      edges = '{
          low,
          high,
          low - 1,
          high + 1,
          low + 1,
          high - 1,
          0,
          -1,
          32'h7FFF_FFFF,
          32'h8000_0000,
          32'(GAIN_ONE),
          32'h0100_0000 + low
      };
      foreach (edges[e]) begin
        write_check(info.addr, 32'(edges[e]));
        read_check(info.addr);
      end
      // Byte lanes: the merged word is checked, not the bytes written
      write_check(info.addr, 32'(high));
      for (int b = 0; b < 4; b++) begin
        write_check(info.addr, 32'hFFFF_FFFF, 4'(1 << b));
        read_check(info.addr);
        write_check(info.addr, 32'h0000_0000, 4'(1 << b));
        read_check(info.addr);
        write_check(info.addr, 32'h8080_8080, 4'(1 << b));
        read_check(info.addr);
      end
      write_check(info.addr, 32'(low), 4'b0011);
      read_check(info.addr);
      write_check(info.addr, 32'(low), 4'b1100);
      read_check(info.addr);
      write_check(info.addr, 32'(high), 4'b0111);
      read_check(info.addr);
      // Zero strobes complete and change nothing
      write_check(info.addr, $urandom, 4'h0);
      read_check(info.addr);
    end

    // Snapshots outside the clamp: pslverr, and neither the snapshot nor its coefficient moves
    phase("snapshot clamps");
    foreach (model.regs[i]) begin
      elb_reg_info_t info;
      bit [APB_ADDR_W-1:0] coefficient;
      int low;
      int high;
      bit [31:0] bad[$];
      info = model.regs[i];
      if (info.addr < REG_SNAP_GAIN0 || info.addr >= REG_FRAME_CFG) continue;
      coefficient = info.addr - (REG_SNAP_GAIN0 - REG_GAIN0);
      case (info.check)
        CHECK_GAIN: begin
          low  = int'(GAIN_MIN);
          high = int'(GAIN_MAX);
        end
        CHECK_OFFSET: begin
          low  = OFFSET_MIN;
          high = OFFSET_MAX;
        end
        default: begin
          low  = SKEW_MIN;
          high = SKEW_MAX;
        end
      endcase
      write_check(coefficient, 32'($urandom_range(0, high - low) + low));
      write_check(info.addr, 32'($urandom_range(0, high - low) + low));
      bad = '{
          32'(low - 1),
          32'(high + 1),
          32'h7FFF_FFFF,
          32'h8000_0000,
          32'(high + 1 + $urandom_range(0, 1000)),
          32'(low - 1 - $urandom_range(0, 1000))
      };
      foreach (bad[b]) begin
        if (!model.write_error(info.addr, bad[b], 4'hF))
          fail($sformatf("%s: test value 0x%08h is inside the clamp", info.name, bad[b]));
        write_check(info.addr, bad[b], 4'hF, {info.name, " out of clamp"});
        read_check(info.addr);
        read_check(coefficient);
      end
      // A partial write whose merged word leaves the clamp
      write_check(info.addr, 32'h4000_0000, 4'b1000, {info.name, " merged out of clamp"});
      read_check(info.addr);
      read_check(coefficient);
    end

    // Configuration words: each field at and past both ends of its range, noise in the
    // ignored bits, and byte writes whose merged word leaves a range
    phase("configuration word limits");
    foreach (model.regs[i]) begin
      elb_reg_info_t info;
      elb_reg_field_t fields[$];
      bit [31:0] base;
      longint unsigned candidates[$];
      longint unsigned field_mask;
      info = model.regs[i];
      if (info.check == CHECK_NONE || info.check == CHECK_FRAME_CFG || info.check == CHECK_GAIN ||
          info.check == CHECK_OFFSET || info.check == CHECK_SKEW)
        continue;
      model.fields_of(info.check, fields);
      // Each alpha term in use with its shift at and past both ends, and each one not in use
      // with the shifts that would be refused in use
      if (info.check == CHECK_ALPHA_CFG) begin
        for (int t = 0; t < 3; t++) begin
          candidates = '{0, 1, 2, 11, 12, 13, 15};
          for (int on = 0; on < 2; on++) begin
            foreach (candidates[c]) begin
              base = legal_config(info.check);
              base[8*t+7] = 1'(on);
              base[8*t+:4] = 4'(candidates[c]);
              write_check(info.addr, base, 4'hF, $sformatf("%s term %0d on %0d shift %0d", info.name,
                                                           t, on, candidates[c]));
              read_check(info.addr);
            end
          end
        end
      end
      foreach (fields[f]) begin
        field_mask = (longint'(1) << fields[f].width) - 1;
        candidates = '{fields[f].low, fields[f].high, fields[f].low + 1, fields[f].high - 1};
        if (fields[f].low > 0) candidates.push_back(fields[f].low - 1);
        if (fields[f].high < field_mask) candidates.push_back(fields[f].high + 1);
        if (fields[f].high < field_mask) candidates.push_back(field_mask);
        candidates.push_back(0);
        foreach (candidates[c]) begin
          base = legal_config(info.check);
          base = base & ~32'(field_mask << fields[f].lsb) |
              32'((candidates[c] & field_mask) << fields[f].lsb);
          write_check(info.addr, base, 4'hF, $sformatf("%s field %0d = %0d", info.name,
                                                       fields[f].lsb, candidates[c]));
          read_check(info.addr);
        end
      end
      for (int b = 0; b < 4; b++) begin
        write_check(info.addr, 32'hFFFF_FFFF, 4'(1 << b));
        read_check(info.addr);
        write_check(info.addr, 32'h0000_0000, 4'(1 << b));
        read_check(info.addr);
      end
      write_check(info.addr, $urandom, 4'h0);
      read_check(info.addr);
      write_check(info.addr, info.reset_value | ~info.write_mask);
      read_check(info.addr);
    end
    // Balance bound against drop bound
    write_check(REG_LOCK_CFG, 32'h1008_0820, 4'hF, "LOCK_CFG B = drop bound");
    write_check(REG_LOCK_CFG, 32'h1007_0820, 4'hF, "LOCK_CFG B > drop bound");
    write_check(REG_LOCK_CFG, 32'h1000_0020, 4'hF, "LOCK_CFG B = 0, drop bound 0");
    write_check(REG_LOCK_CFG, 32'h00FF_0000, 4'b0010, "LOCK_CFG B raised past the drop bound");
    read_check(REG_LOCK_CFG);
    write_check(REG_LOCK_CFG, 32'h1018_0420);
    // Loop control: enables and holds only, with a held loop so nothing steps
    write_check(REG_LOOP_CTRL, 32'hFFFF_FFFF);
    read_check(REG_LOOP_CTRL);
    for (int c = 0; c < (cfg.is_gos() ? 12 : 8); c++) read_check(REG_LOOP_STATE0 + 12'(4 * c));
    write_check(REG_LOOP_CTRL, 32'h0000_F8F8);
    read_check(REG_LOOP_CTRL);
    write_check(REG_LOOP_CTRL, 32'h0000_0000);
    read_check(REG_LOOP_CTRL);
    // The acquisition exponent shows in every coefficient's loop state
    write_check(REG_LOOP_ACQ, 32'h0014_100D);
    for (int c = 0; c < (cfg.is_gos() ? 12 : 8); c++) read_check(REG_LOOP_STATE0 + 12'(4 * c));
    write_check(REG_LOOP_ACQ, 32'h000D_0C0C);

    // FRAME_CFG length and block count limits
    foreach (lengths[l]) begin
      foreach (blocks[m]) begin
        value = {16'(blocks[m]), 10'($urandom), 6'(lengths[l])};
        write_check(REG_FRAME_CFG, value);
        read_check(REG_FRAME_CFG);
      end
    end
    write_check(REG_FRAME_CFG, 32'h0001_0010);
    write_check(REG_FRAME_CFG, 32'h0000_0000, 4'b1100);
    write_check(REG_FRAME_CFG, 32'h0000_0000, 4'b0001);
    write_check(REG_FRAME_CFG, 32'h0000_FF21, 4'b0001);
    write_check(REG_FRAME_CFG, 32'h0000_FFFF, 4'b0010);
    write_check(REG_FRAME_CFG, 32'h0000_0000, 4'h0);
    read_check(REG_FRAME_CFG);

    // ALARM_MASK upper bits read zero
    write_check(REG_ALARM_MASK, 32'hFFFF_F800);
    check_irq("mask upper bits");
    read_check(REG_ALARM_MASK);
    write_check(REG_ALARM_MASK, 32'hFFFF_FFFF, 4'b0001);
    read_check(REG_ALARM_MASK);
    check_all("after clamps ");
  endtask

  // Over-range capture, alarm bits, mask, irq and write-one-to-clear
  function void over_range_on(longint unsigned beat, bit [LANES-1:0] lanes);
    conv.force_over_range[beat] = lanes;
  endfunction

  static function bit [SUBADCS-1:0] subs_of(bit [LANES-1:0] lanes);
    bit [SUBADCS-1:0] subs;
    subs = '0;
    for (int i = 0; i < LANES; i++) if (lanes[i]) subs[i%SUBADCS] = 1'b1;
    return subs;
  endfunction

  // Beat far enough ahead to be programmed
  function longint unsigned future_beat(int unsigned ahead = 4);
    return conv.next_beat() + longint'(ahead);
  endfunction

  task clear_alarms();
    write_check(REG_ALARM, 32'hF);
    write_check(REG_OVR_CAPTURE, 32'hF);
  endtask

  // Settle time for converter events to reach the system side
  task settle();
    sys_cycles(80);
  endtask

  task test_alarms();
    longint unsigned beat;
    bit [LANES-1:0] lanes;
    bit [31:0] data;
    bit slverr;
    bring_up();
    irq_allowed = 1'b1;

    // One over-range sample on each sub-converter in turn
    for (int k = 0; k < SUBADCS; k++) begin
      lanes = LANES'(1) << (4 * $urandom_range(0, 3) + k);
      beat  = future_beat();
      over_range_on(beat, lanes);
      adc_cycles(8);
      settle();
      model.capture_over_range(subs_of(lanes));
      read_check(REG_ALARM);
      read_check(REG_OVR_CAPTURE);
      read_check(REG_CONV_STATUS);
      read_check(REG_STATUS);
      check_irq("over-range alarm");
    end

    // Mask and irq
    write_check(REG_ALARM_MASK, 32'h7);
    check_irq("alarm masked");
    write_check(REG_ALARM_MASK, 32'h8);
    check_irq("alarm unmasked");
    // Clearing other bits leaves the alarm
    write_check(REG_ALARM, 32'h7);
    read_check(REG_ALARM);
    check_irq("other bits cleared");
    write_check(REG_ALARM, 32'hFFFF_FFF7);
    write_check(REG_ALARM, 32'h8, 4'b0010);
    read_check(REG_ALARM);
    write_check(REG_ALARM, 32'h8, 4'b0001);
    read_check(REG_ALARM);
    check_irq("alarm cleared");
    write_check(REG_OVR_CAPTURE, 32'h5);
    read_check(REG_OVR_CAPTURE);
    write_check(REG_OVR_CAPTURE, 32'hA, 4'b0010);
    read_check(REG_OVR_CAPTURE);
    write_check(REG_OVR_CAPTURE, 32'hA);
    sys_cycles(40);
    read_check(REG_OVR_CAPTURE);
    read_check(REG_CONV_STATUS);
    read_check(REG_STATUS);
    write_check(REG_ALARM_MASK, 32'hF);

    // Two to four events in adjacent or near beats between two status copies
    for (int spacing = 1; spacing <= 6; spacing++) begin
      for (int events = 2; events <= 4; events++) begin
        beat = future_beat();
        for (int e = 0; e < events; e++) over_range_on(beat + e * spacing, 16'h0001);
        adc_cycles(4 + events * spacing);
        settle();
        model.capture_over_range(4'b0001);
        read_check(REG_ALARM, $sformatf("ALARM after %0d events %0d apart", events, spacing));
        check_irq("adjacent events");
        clear_alarms();
        settle();
        read_check(REG_ALARM, "ALARM cleared");
      end
    end

    // A clear that meets a new event leaves the bit set
    beat = future_beat();
    for (longint unsigned b = 0; b < 800; b++) conv.force_over_range[beat+b] = 16'h0010;
    adc_cycles(10);
    for (int n = 0; n < 8; n++) begin
      apb.write(REG_ALARM, 32'h8, slverr);
      sys_cycles($urandom_range(40, 60));
      read_raw(REG_ALARM, data, slverr);
      if (!data[ALARM_OVER_RANGE])
        fail("over-range alarm stayed clear while over-range beats kept arriving");
    end
    while (conv.next_beat() < beat + 800) adc_cycles(10);
    settle();
    model.capture_over_range(subs_of(16'h0010));
    read_check(REG_ALARM);
    clear_alarms();
    settle();
    read_check(REG_ALARM, "ALARM after the burst");
    read_check(REG_STATUS);

    frame_alarms();
  endtask

  // A write-one-to-clear of ALARM and a new alarm of the same bit on one edge leave the bit set.
  // One over-range beat sets the over-range alarm on one sys_clk edge, and with only that bit
  // unmasked alarm_irq shows it two edges later, so every trial knows its set edge. The clear is
  // aimed at the set edges seen in calibration, and each outcome is checked against the edge it
  // met: a clear on or before the set edge leaves the bit set, a later one clears it.
  task test_alarm_clear_race();
    realtime edge_times[$];
    bit irq_high[$];
    int latencies[$];
    realtime adc_period;
    realtime sys_period;
    realtime beat_time;
    realtime target_time;
    longint unsigned beat;
    int first;
    int set_index;
    int clear_index;
    int unsigned same_edge;
    int unsigned clear_first;
    int unsigned set_first;
    bit [31:0] data;
    bit slverr;
    bit sampling;
    string latency_text;
    elb_apb_access_t item;

    bring_up();
    irq_allowed = 1'b1;
    latency_text = "";
    adc_period = 12.5ns;
    sys_period = 10.417ns;
    sampling = 1'b1;
    fork
      while (sampling) begin
        @(env.sys_vif.mon_cb);
        edge_times.push_back($realtime);
        irq_high.push_back(env.sys_vif.mon_cb.alarm_irq === 1'b1);
      end
    join_none
    apb.write(REG_ALARM_MASK, 32'h1 << ALARM_OVER_RANGE, slverr);
    apb.write(REG_ALARM, TB_ALARM_BITS, slverr);
    sys_cycles(40);

    same_edge = 0;
    clear_first = 0;
    set_first = 0;
    for (int trial = 0; trial < 90; trial++) begin
      apb.write(REG_ALARM, 32'h1 << ALARM_OVER_RANGE, slverr);
      sys_cycles(20);
      if (irq_high[$]) fail($sformatf("trial %0d: alarm_irq high after the over-range bit was cleared", trial));
      first = edge_times.size();
      beat = future_beat(6);
      over_range_on(beat, LANES'(1) << $urandom_range(LANES - 1));
      beat_time = conv.edge_time[$] + real'(beat - (conv.edge_time.size() - 1)) * adc_period;

      // Calibration: the set edge after the beat, with no clear
      clear_index = -1;
      if (trial >= 12) begin
        target_time = beat_time + real'(latencies[$urandom_range(latencies.size() - 1)] +
                                        $urandom_range(2) - 1) * sys_period;
        do @(posedge env.sys_vif.clk); while ($realtime + 3 * sys_period < target_time - sys_period / 2);
        #1;
        apb.write(REG_ALARM, 32'h1 << ALARM_OVER_RANGE, slverr);
        item = apb.last();
        for (int i = edge_times.size() - 1; i >= first; i--) begin
          if (edge_times[i] > item.ready_time - 1ns && edge_times[i] < item.ready_time + 1ns) begin
            clear_index = i;
            break;
          end
        end
        if (clear_index < 0) begin
          fail($sformatf("trial %0d: the clear's edge was not sampled", trial));
          continue;
        end
      end
      sys_cycles(60);
      read_raw(REG_ALARM, data, slverr);

      set_index = -1;
      for (int i = first; i < irq_high.size(); i++) begin
        if (irq_high[i]) begin
          set_index = i - 2;
          break;
        end
      end
      if (set_index < 0) begin
        fail($sformatf("trial %0d: an over-range beat raised no over-range alarm", trial));
        continue;
      end
      if (trial < 12) begin
        latencies.push_back(int'((edge_times[set_index] - beat_time) / sys_period));
        if (!data[ALARM_OVER_RANGE]) fail($sformatf("trial %0d: ALARM 0x%08h with no clear", trial, data));
        continue;
      end
      if (set_index == clear_index) same_edge++;
      else if (set_index > clear_index) clear_first++;
      else set_first++;
      if (data[ALARM_OVER_RANGE] != (set_index >= clear_index))
        fail($sformatf("trial %0d: alarm set on sys_clk edge %0d and cleared on edge %0d: ALARM 0x%08h",
                       trial, set_index, clear_index, data));
    end
    sampling = 1'b0;
    foreach (latencies[i]) latency_text = {latency_text, $sformatf(" %0d", latencies[i])};
    $display("%s: set edges%s sys cycles after the beat; clears on the set edge %0d, before it %0d, after it %0d",
             cfg.test_name, latency_text, same_edge, clear_first, set_first);
    if (same_edge == 0) fail("no clear met the set edge; stimulus error");
    if (clear_first == 0 || set_first == 0) fail("the clears did not fall on both sides of the set edge; stimulus error");
    env.drain();
  endtask

  // alarm_irq follows ALARM and ALARM_MASK one edge late: a write that ends on sys_clk edge e
  // shows on alarm_irq from edge e + 1. And a read of STATUS returns the status port as it
  // stands in the access's last cycle.
  task test_irq_timing();
    realtime edge_times[$];
    bit irq_high[$];
    bit [31:0] status_seen[$];
    bit sampling;
    bit slverr;
    bit [31:0] data;
    int e;
    longint unsigned beat;
    elb_apb_access_t item;

    bring_up();
    irq_allowed = 1'b1;
    sampling = 1'b1;
    fork
      while (sampling) begin
        @(env.sys_vif.mon_cb);
        edge_times.push_back($realtime);
        irq_high.push_back(env.sys_vif.mon_cb.alarm_irq === 1'b1);
        status_seen.push_back(env.sys_vif.mon_cb.status);
      end
    join_none
    apb.write(REG_ALARM_MASK, 32'h0, slverr);
    apb.write(REG_ALARM, TB_ALARM_BITS, slverr);

    for (int trial = 0; trial < 6; trial++) begin
      // An over-range alarm under a mask that hides it
      beat = future_beat(4);
      over_range_on(beat, 16'h0001 << $urandom_range(15));
      adc_cycles(40);
      read_raw(REG_ALARM, data, slverr);
      if (!data[ALARM_OVER_RANGE]) fail($sformatf("trial %0d: ALARM 0x%08h after an over-range beat", trial, data));
      sys_cycles($urandom_range(1, 5));
      if (irq_high[$]) fail($sformatf("trial %0d: alarm_irq high with every alarm masked", trial));

      // Unmask, mask again, unmask, and clear: each change on the edge after the write's end
      for (int step = 0; step < 4; step++) begin
        case (step)
          0, 2: apb.write(REG_ALARM_MASK, 32'h1 << ALARM_OVER_RANGE, slverr);
          1: apb.write(REG_ALARM_MASK, 32'h0, slverr);
          default: apb.write(REG_ALARM, 32'h1 << ALARM_OVER_RANGE, slverr);
        endcase
        item = apb.last();
        sys_cycles(4);
        e = -1;
        for (int i = edge_times.size() - 1; i >= 0; i--)
          if (edge_times[i] > item.ready_time - 1ns && edge_times[i] < item.ready_time + 1ns) begin
            e = i;
            break;
          end
        if (e < 0) begin
          fail($sformatf("trial %0d: the write's last edge was not sampled", trial));
          continue;
        end
        // Sample i holds the value that edge i - 1 left
        if (irq_high[e+1] != (step == 1 || step == 3) || irq_high[e+2] != (step == 0 || step == 2))
          fail($sformatf("trial %0d, %s ending on sys_clk edge %0d: alarm_irq %0b after it and %0b one edge later",
                         trial, step == 3 ? "ALARM clear" : "ALARM_MASK write", e, irq_high[e+1],
                         irq_high[e+2]));
        sys_cycles($urandom_range(1, 6));
      end
      apb.write(REG_ALARM_MASK, 32'h0, slverr);
      apb.write(REG_ALARM, TB_ALARM_BITS, slverr);
    end

    // STATUS reads against the port
    for (int trial = 0; trial < 60; trial++) begin
      if (trial % 10 == 0) over_range_on(future_beat(4), 16'h0001 << $urandom_range(15));
      sys_cycles($urandom_range(1, 9));
      read_raw(REG_STATUS, data, slverr);
      item = apb.last();
      e = -1;
      for (int i = edge_times.size() - 1; i >= 0; i--)
        if (edge_times[i] > item.ready_time - 1ns && edge_times[i] < item.ready_time + 1ns) begin
          e = i;
          break;
        end
      if (e < 0) fail("a STATUS read's last edge was not sampled");
      else if (data != status_seen[e])
        fail($sformatf("STATUS reads 0x%08h, the status port held 0x%08h in that cycle", data,
                       status_seen[e]));
    end
    sampling = 1'b0;
    env.drain();
  endtask

  // Lock on a short frame, then a moved and a missing pulse, each beside an over-range beat
  task frame_alarms();
    longint unsigned first;
    longint unsigned beat;
    bit [31:0] data;
    bit slverr;
    longint unsigned stall_start;
    longint unsigned frames;
    longint unsigned period;
    period = 8;
    // L = 4, M = 2
    write_check(REG_FRAME_CFG, 32'h0002_0004);
    first = future_beat(8);
    conv.set_sync_train(first, period);
    while (conv.next_beat() < first + 6 * period) adc_cycles(8);
    settle();
    status_known = ~(32'h0000_0FFF);
    model.set_frame(2'd2, 4, 4, 2);
    read_check(REG_FRAME_STATUS);
    read_check(REG_CONV_STATUS);
    read_check(REG_STATUS);
    for (int n = 0; n < 20; n++) read_check(REG_STATUS, "STATUS under traffic");
    read_check(REG_ALARM, "ALARM after lock");

    // Moved pulse three beats early and an over-range beat right after it
    beat = first + period * (((conv.next_beat() + 3 * period) - first) / period);
    conv.sync_extra[beat-3] = 1'b1;
    over_range_on(beat - 2, 16'h0100);
    adc_cycles(int'(beat + 8 - conv.next_beat()));
    settle();
    model.raise_alarm(ALARM_FRAME);
    model.capture_over_range(4'b0001);
    read_check(REG_ALARM, "ALARM after moved pulse and over-range");
    check_irq("frame and over-range");

    // Relock, then a missing pulse with over-range on the same beat
    while (conv.next_beat() < beat + 8 * period) adc_cycles(8);
    settle();
    clear_alarms();
    settle();
    read_check(REG_ALARM, "ALARM before missing pulse");
    beat = first + period * (((conv.next_beat() + 3 * period) - first) / period);
    conv.sync_suppress[beat] = 1'b1;
    over_range_on(beat, 16'h0004);
    adc_cycles(int'(beat + 4 - conv.next_beat()));
    settle();
    model.raise_alarm(ALARM_FRAME);
    model.capture_over_range(4'b0100);
    read_check(REG_ALARM, "ALARM after missing pulse and over-range");
    check_irq("missing pulse");

    // Stalled stream: every frame start is refused, and a moved pulse right after one
    phase("overflow beside a frame alarm");
    while (conv.next_beat() < beat + 8 * period) adc_cycles(8);
    env.sb.drops_forbidden = 1'b0;
    env.axis.ready_mode = READY_NEVER;
    stall_start = conv.next_beat();
    adc_cycles(600);
    settle();
    model.raise_alarm(ALARM_OVERFLOW);
    status_known = ~(32'h0000_0A7F);
    read_check(REG_ALARM, "ALARM with the stream stalled");
    read_check(REG_STATUS, "STATUS with the stream stalled");
    read_raw(REG_DROP_COUNT, data, slverr);
    frames = (conv.next_beat() - stall_start) / period + 1;
    if (slverr || data == 0 || longint'(data) > frames)
      fail($sformatf("DROP_COUNT %0d with the stream stalled for %0d frames", data, frames));
    clear_alarms();
    beat = first + period * (((conv.next_beat() + 3 * period) - first) / period);
    conv.sync_extra[beat+1] = 1'b1;
    adc_cycles(int'(beat + 4 - conv.next_beat()));
    settle();
    model.raise_alarm(ALARM_OVERFLOW);
    model.raise_alarm(ALARM_FRAME);
    read_check(REG_ALARM, "ALARM after a refused block and a moved pulse");
    read_check(REG_STATUS, "STATUS after a refused block and a moved pulse");
    check_irq("overflow and frame");
    env.axis.ready_mode = READY_ALWAYS;

    conv.sync_enable = 1'b0;
    adc_cycles(4 * period);
    settle();
    env.drain();
  endtask

  // Converter reset: accesses during it, at its end, and a reset that meets an access
  task test_adc_reset();
    bit [31:0] data;
    bit slverr;
    bring_up();
    irq_allowed = 1'b1;

    // Non-reset values and a raised, cleared alarm so the event toggles are not at rest
    write_check(REG_GAIN0 + 4, 32'd1000000);
    write_check(REG_OFFSET0 + 8, 32'hFFFF_F000);
    write_check(REG_SNAP_GAIN0 + 12, 32'd1100000);
    write_check(REG_FRAME_CFG, 32'h0003_0008);
    over_range_on(future_beat(), 16'h0002);
    adc_cycles(8);
    settle();
    model.capture_over_range(4'b0010);
    read_check(REG_ALARM);
    write_check(REG_ALARM, 32'hF);
    read_check(REG_ALARM);
    irq_allowed = 1'b0;

    for (int round = 0; round < 4; round++) begin
      elb_apb_access_t item;
      int unsigned hold;
      bit [LANES-1:0] lanes;

      // An over-range capture for the status copy to hold through the reset
      irq_allowed = 1'b1;
      lanes = LANES'(1) << $urandom_range(0, LANES - 1);
      over_range_on(future_beat(), lanes);
      adc_cycles(8);
      settle();
      model.capture_over_range(subs_of(lanes));
      read_check(REG_STATUS, "STATUS before converter reset");
      write_check(REG_ALARM, 32'hF);
      check_irq("alarm cleared before converter reset");
      irq_allowed = 1'b0;

      hold = (round == 0) ? 0 : $urandom_range(1, 40);
      item = first_access($urandom_range(0, 3) != 0);
      if (hold == 0) begin
        // Pulse shorter than one converter cycle, in the cycle before the access
        release_with_access(1'b1, item, $urandom_range(500, 5000));
        check_first_access(item, 1'b1, "");
      end else begin
        // Assert at a random point and check both sides during the reset
        pin_delay(1, 12000);
        assert_adc_reset();
        sys_cycles(8);
        // Over-range and lock fields keep the last copy from before the reset
        read_check(REG_STATUS, "STATUS in converter reset");
        read_check(REG_CONV_STATUS, "CONV_STATUS in converter reset");
        read_check(REG_GAIN0 + 4, "GAIN1 in converter reset");
        write_check(REG_GAIN0 + 4, 32'd1048000, 4'hF, "GAIN1 in converter reset");
        write_check(REG_FRAME_CFG, 32'h0001_0001, 4'hF, "FRAME_CFG in converter reset");
        read_check(REG_DROP_COUNT, "DROP_COUNT in converter reset");
        write_check(REG_OVR_CAPTURE, 32'hF, 4'hF, "OVR_CAPTURE in converter reset");
        read_check(REG_ID);
        write_check(REG_ALARM_MASK, 32'h3);
        read_check(REG_ALARM_MASK);
        write_check(REG_ALARM_MASK, 32'hF);
        read_check(REG_STATUS, "STATUS in converter reset");
        read_check(REG_CONV_STATUS, "CONV_STATUS in converter reset");
        sys_cycles(hold);
        // First system cycle after the reset ends
        release_with_access(1'b1, item);
        check_first_access(item, 1'b1, "");
      end
      wait_conv_ready("converter reset");
      check_all($sformatf("after converter reset %0d ", round));
      write_check(REG_GAIN0 + 4, 32'd1000000);
      write_check(REG_OFFSET0 + 8, 32'hFFFF_F000);
    end

    // A reset that starts during a converter-side access fails that access
    phase("converter reset during accesses");
    reset_during_access();
    phase("converter reset while locked");
    reset_while_locked(1'b1);
    read_check(REG_ALARM, "ALARM after converter resets");
  endtask

  // Either reset while the aligner is locked and blocks stream: no alarm may follow
  task reset_while_locked(bit converter);
    elb_apb_access_t item;
    bit [31:0] known_before;
    longint unsigned first;
    realtime reset_time;
    bit [31:0] data;
    bit slverr;
    int unsigned tries;
    int unsigned hold;
    for (int k = 0; k < SUBADCS; k++) write_check(REG_OFFSET0 + 12'(4 * k), 32'd0);
    write_check(REG_FRAME_CFG, 32'h0004_0004);
    first = future_beat(8);
    conv.set_sync_train(first, 16);
    tries = 0;
    do begin
      adc_cycles(16);
      read_raw(REG_FRAME_STATUS, data, slverr);
      tries++;
    end while ((slverr || data[1:0] != 2'd2) && tries < 50);
    if (tries >= 50) fail("aligner never locked on a regular pulse train");
    model.set_frame(2'd2, 4, 4, 4);
    adc_cycles(100);
    clear_alarms();
    settle();
    model.set("ALARM", 32'h0);
    model.set("OVR_CAPTURE", 32'h0);
    irq_allowed = 1'b0;

    pin_delay(1, 12000);
    reset_time = $realtime;
    if (converter) begin
      hold = $urandom_range(1, 20);
      // No pulse while the converter side comes back
      for (longint unsigned b = conv.next_beat() + 1; b < conv.next_beat() + hold + 45; b++)
      conv.sync_suppress[b] = 1'b1;
      assert_adc_reset();
      // The status copy keeps the lock bit; level and stream fields are not modelled here
      sys_cycles(8);
      known_before = status_known;
      status_known = ~(32'h0000_087F);
      read_check(REG_STATUS, "STATUS in converter reset while locked");
      read_check(REG_CONV_STATUS, "CONV_STATUS in converter reset while locked");
      status_known = known_before;
      adc_cycles(hold);
      item = first_access($urandom_range(0, 1));
      release_with_access(1'b1, item);
      check_first_access(item, 1'b1, "");
      $display("%s: converter reset while locked from beat %0d to beat %0d", cfg.test_name,
               conv.first_edge_after(reset_time), conv.next_beat());
    end else begin
      env.set_sys_reset(1'b1);
      note_sys_reset();
      model.conv_ready = 1'b0;
      sys_cycles($urandom_range(1, 20));
      item = first_access($urandom_range(0, 1));
      release_with_access(1'b0, item);
      check_first_access(item, 1'b0, "");
    end
    wait_conv_ready(converter ? "converter reset while locked" : "system reset while locked");
    tries = 0;
    do begin
      adc_cycles(16);
      read_raw(REG_FRAME_STATUS, data, slverr);
      tries++;
    end while ((slverr || data[1:0] != 2'd2) && tries < 50);
    if (tries >= 50) fail("aligner never locked again after the reset");
    adc_cycles(40);
    read_check(REG_ALARM,
               converter ? "ALARM after converter reset while locked" :
                                      "ALARM after system reset while locked");
    // Stopping the train while locked raises the frame alarm
    irq_allowed = 1'b1;
    conv.sync_enable = 1'b0;
    adc_cycles(60);
    settle();
    model.raise_alarm(ALARM_FRAME);
    read_check(REG_ALARM, "ALARM after the pulse train stopped");
    check_irq("frame alarm after a reset");
    env.drain();
  endtask

  // A converter reset swept across a converter-side access. The access must fail when the
  // reset came before its access phase began. After that the converter side may already have
  // answered, so either result is allowed, and a write that landed is undone by the reset.
  task reset_during_access();
    elb_apb_access_t item;
    elb_apb_access_t first;
    elb_reg_info_t info;
    realtime reset_time;
    int unsigned lead;
    int unsigned delay;
    int unsigned span;
    int unsigned refused;
    int unsigned completed;
    bit [APB_ADDR_W-1:0] addr;
    bit [31:0] old_value;

    lead = 2;
    span = lead + conv_wait_max + 5;
    refused = 0;
    completed = 0;
    for (int trial = 0; trial < 2 * span; trial++) begin
      delay = trial % span;
      addr = (trial % 2 == 0) ? REG_OFFSET0 : REG_GAIN0 + 12;
      void'(model.lookup(addr, info));
      old_value = (addr == REG_OFFSET0) ? 32'hFFFF_FED4 : 32'd1000000;
      write_check(addr, old_value);
      item = '{default: 0};
      item.write = (trial / span) == 0 ? (trial % 3) != 2 : (trial % 3) == 2;
      item.addr = addr;
      item.wdata = (addr == REG_OFFSET0) ? 32'd12345 : 32'd1090000;
      item.strb = item.write ? 4'hF : 4'h0;
      reset_time = 0;
      // The stream is idle here, so a write that landed for a few beats goes unseen
      fork
        begin
          sys_cycles(lead);
          apb.access(item);
        end
        begin
          sys_cycles(delay);
          pin_delay(1, 10000);
          reset_time = $realtime;
          assert_adc_reset();
        end
      join
      if (item.aborted || item.timed_out) fail("access during converter reset did not finish");
      if (item.slverr) refused++;
      else completed++;
      if (reset_time < item.start_time && !item.slverr)
        fail($sformatf(
             "%s 0x%03h: converter reset %0t before the access phase began, no pslverr",
             item.write ? "write" : "read",
             addr,
             item.start_time - reset_time
             ));
      if (reset_time > item.ready_time && item.slverr)
        fail($sformatf(
             "%s 0x%03h: pslverr although the converter reset came %0t after PREADY",
             item.write ? "write" : "read",
             addr,
             reset_time - item.ready_time
             ));
      if (!item.write && !item.slverr && item.rdata != old_value &&
          (reset_time < item.ready_time ? item.rdata != info.reset_value : 1'b1))
        fail($sformatf(
             "read 0x%03h with a converter reset %0t after the access phase began: 0x%08h",
             addr,
             reset_time - item.start_time,
             item.rdata
             ));
      sys_cycles($urandom_range(2, 10));
      first = first_access($urandom_range(0, 3) != 0);
      release_with_access(1'b1, first);
      check_first_access(first, 1'b1, "");
      wait_conv_ready("reset during access");
      // Every converter register is back at its reset value
      foreach (model.regs[i]) begin
        if (model.regs[i].conv_side) read_check(alias_of(model.regs[i].addr));
      end
    end
    $display("%s: converter reset across an access, %0d refused, %0d completed", cfg.test_name,
             refused, completed);
  endtask

  // System reset: nothing completes during it, first access after it, stale acknowledges
  task test_sys_reset();
    elb_apb_access_t item;
    bit [31:0] data;
    bit slverr;
    bring_up();
    irq_allowed = 1'b1;

    // Converter words to keep, and an alarm left set so the toggles are not at rest
    write_check(REG_GAIN0 + 4, 32'd1000001);
    write_check(REG_GAIN0 + 8, 32'd1000002);
    write_check(REG_GAIN0 + 12, 32'd1000003);
    write_check(REG_OFFSET0 + 4, 32'd4660);
    write_check(REG_ALARM_MASK, 32'h9);
    over_range_on(future_beat(), 16'h0008);
    adc_cycles(8);
    settle();
    model.capture_over_range(4'b1000);
    read_check(REG_ALARM);
    check_irq("before system reset");

    for (int round = 0; round < 4; round++) begin
      phase($sformatf("system reset round %0d", round));
      // Assert, try accesses that must not complete, release at a random phase
      pin_delay(1, 10000);
      env.set_sys_reset(1'b1);
      note_sys_reset();
      // alarm_irq clears with the reset; the edge that meets the reset still samples it high
      sys_cycles(1);
      irq_allowed = 1'b0;
      model.conv_ready = 1'b0;
      if (round > 0) begin
        sys_cycles(2);
        item = '{default: 0};
        item.addr = (round % 2) ? REG_ID : REG_GAIN0 + 4;
        apb.access(item, 12, 1'b1);
        if (!item.timed_out) fail("an APB transfer completed during system reset");
        item = '{default: 0};
        item.write = 1'b1;
        item.addr = REG_ALARM_MASK;
        item.wdata = 32'h1;
        item.strb = 4'hF;
        apb.access(item, 6, 1'b1);
        if (!item.timed_out) fail("an APB write completed during system reset");
      end
      sys_cycles($urandom_range(0, 6));

      // Setup phase on the first edge after release
      item = '{default: 0};
      case (round % 4)
        0: item.addr = REG_ID;
        1: item.addr = REG_ALARM_MASK;
        2: item.addr = REG_GAIN0 + 4;
        default: begin
          item.write = 1'b1;
          item.addr  = REG_GAIN0 + 8;
          item.wdata = 32'd1000022;
          item.strb  = 4'hF;
        end
      endcase
      release_with_access(1'b0, item);
      check_first_access(item, 1'b0, "");
      wait_conv_ready("system reset");
      check_all($sformatf("after system reset %0d ", round));
    end

    phase("short system resets after a read");
    stale_acknowledge();
    phase("system reset while locked");
    reset_while_locked(1'b0);
    phase("system reset during a write");
    write_during_reset();
    read_check(REG_ALARM, "ALARM after system resets");
  endtask

  // Short system reset right after an acknowledged converter-side read
  task stale_acknowledge();
    elb_apb_access_t item;
    int unsigned gap;
    int unsigned width_ps;
    for (int trial = 0; trial < 24; trial++) begin
      bit [APB_ADDR_W-1:0] first_addr;
      bit [APB_ADDR_W-1:0] next_addr;
      first_addr = REG_GAIN0 + 4 * (trial % 4);
      next_addr  = REG_GAIN0 + 4 * ((trial + 1 + trial / 4) % 4);
      if (next_addr == first_addr) next_addr = REG_OFFSET0 + 4;
      gap = trial % 3;
      width_ps = (trial % 4 == 0) ? $urandom_range(300, 9000) : $urandom_range(1, 4) * 10417;
      read_check(first_addr, "read before the pulse");
      sys_cycles(gap);
      pin_delay(1, 9000);
      env.set_sys_reset(1'b1);
      irq_allowed = 1'b0;
      note_sys_reset();
      model.conv_ready = 1'b0;
      item = '{default: 0};
      item.addr = next_addr;
      if (trial % 2 == 1) begin
        item.write = 1'b1;
        item.wdata = 32'd1000100 + trial;
        item.strb  = 4'hF;
      end
      if (trial % 4 == 0) begin
        // Pulse shorter than one cycle, the access follows at once
        #(width_ps * 1ps);
        clear_of_edges();
        env.set_sys_reset(1'b0);
        apb.access(item);
      end else begin
        // Pulse of whole cycles, the access on the first edge after it
        #(width_ps * 1ps - 10ns);
        release_with_access(1'b0, item);
      end
      check_first_access(item, 1'b0, "");
      wait_conv_ready("short system reset");
      read_check(next_addr, "word after the short system reset");
      read_check(first_addr, "first word after the short system reset");
      read_check(REG_ALARM, "ALARM after a short system reset");
    end
  endtask

  // Short system reset during a converter-side write: old or new value, never a mix
  task write_during_reset();
    elb_apb_access_t item;
    bit [31:0] old_value;
    bit [31:0] new_value;
    bit [31:0] data;
    bit [APB_ADDR_W-1:0] addr;
    bit slverr;
    int unsigned delay;
    for (int trial = 0; trial < 32; trial++) begin
      if (trial % 2 == 0) begin
        addr = REG_OFFSET0 + 4 * ((trial / 2) % 4);
        old_value = (trial % 4 == 0) ? 32'h0000_1234 : 32'hFFFF_A9CB;
        new_value = (trial % 4 == 0) ? 32'hFFFF_A9CB : 32'h0000_1234;
      end else begin
        addr = REG_SNAP_GAIN0 + 4 * ((trial / 2) % 4);
        old_value = (trial % 4 == 1) ? 32'h000F_2A3B : 32'h0010_C5D4;
        new_value = (trial % 4 == 1) ? 32'h0010_C5D4 : 32'h000F_2A3B;
      end
      write_check(addr, old_value);
      delay = trial % (conv_wait_max + 2);
      item = '{default: 0};
      item.write = 1'b1;
      item.addr = addr;
      item.wdata = new_value;
      item.strb = 4'hF;
      fork
        apb.access(item);
        begin
          sys_cycles(delay);
          pin_delay(1, 10000);
          env.set_sys_reset(1'b1);
          irq_allowed = 1'b0;
          pin_delay(300, 20000);
          env.set_sys_reset(1'b0);
        end
      join
      note_sys_reset();
      model.conv_ready = 1'b0;
      wait_conv_ready("system reset during a write");
      read_raw(addr, data, slverr);
      if (slverr) fail($sformatf("read of 0x%03h after the write failed", addr));
      else if (data != old_value && data != new_value)
        fail($sformatf(
             "0x%03h is 0x%08h after a system reset during its write (old 0x%08h, new 0x%08h)",
             addr,
             data,
             old_value,
             new_value
             ));
      else if (!item.aborted && !item.slverr && data != new_value)
        fail($sformatf("0x%03h: write reported OKAY but reads 0x%08h", addr, data));
      model.set(name_of(addr), data);
    end
  endtask

  function string name_of(bit [APB_ADDR_W-1:0] addr);
    elb_reg_info_t info;
    void'(model.lookup(addr, info));
    return info.name;
  endfunction

  // Legal value other than the reset value for a coefficient or snapshot
  function bit [31:0] legal_value(elb_reg_info_t info);
    bit [31:0] value;
    do begin
      case (info.check)
        CHECK_GAIN: value = $urandom_range(GAIN_MIN, GAIN_MAX);
        CHECK_OFFSET: value = 32'($urandom_range(0, 2 * OFFSET_MAX) - OFFSET_MAX);
        CHECK_SKEW: value = 32'($urandom_range(0, 2 * SKEW_MAX) - SKEW_MAX);
        default: value = legal_config(info.check);
      endcase
    end while ((value & info.write_mask) == info.reset_value);
    return value;
  endfunction

  task raise_over_range(bit [LANES-1:0] lanes);
    over_range_on(future_beat(), lanes);
    adc_cycles(8);
    settle();
    model.capture_over_range(subs_of(lanes));
  endtask

  task wait_locked(string what);
    bit [31:0] data;
    bit slverr;
    int unsigned tries;
    tries = 0;
    do begin
      adc_cycles(16);
      read_raw(REG_FRAME_STATUS, data, slverr);
      tries++;
    end while ((slverr || data[1:0] != 2'd2) && tries < 60);
    if (tries >= 60) fail($sformatf("%s: aligner never locked", what));
  endtask

  // Zero strobes change and restart nothing; write-one-to-clear takes only strobed bytes
  task test_strobes();
    elb_reg_info_t info;
    bit [APB_ADDR_W-1:0] addr;
    bit [31:0] data;
    bit slverr;
    longint unsigned first;
    longint unsigned offset;
    int unsigned lag;
    bring_up();
    irq_allowed = 1'b1;

    // Non-reset values in every writable register and every capture bit set
    foreach (model.regs[i]) begin
      info = model.regs[i];
      if (info.access == REG_RW && info.check != CHECK_NONE && info.check != CHECK_FRAME_CFG)
        write_check(info.addr, legal_value(info));
    end
    write_check(REG_FRAME_CFG, 32'h0002_0008);
    write_check(REG_ALARM_MASK, 32'h5);
    raise_over_range(16'hFFFF);
    read_check(REG_OVR_CAPTURE);
    check_irq("all captures set");

    // Every word with zero strobes: read-only and unmapped refuse, the rest keep their value
    phase("zero strobes on every word");
    for (int unsigned word = 0; word < (1 << (APB_ADDR_W - 2)); word++) begin
      addr = alias_of(APB_ADDR_W'(word << 2));
      write_check(addr, $urandom, 4'h0);
      if (model.lookup(addr, info) && info.access != REG_RO) write_check(addr, 32'hFFFF_FFFF, 4'h0);
    end
    check_all("after zero strobes ");

    // Write-one-to-clear with random data and strobes
    phase("write-one-to-clear with strobes");
    for (int n = 0; n < 40; n++) begin
      if (model.get("OVR_CAPTURE") == 0 || model.get("ALARM") == 0)
        raise_over_range(LANES'($urandom));
      addr = ($urandom_range(0, 1) == 0) ? REG_ALARM : REG_OVR_CAPTURE;
      write_check(alias_of(addr), $urandom, 4'($urandom));
      read_check(REG_ALARM);
      read_check(REG_OVR_CAPTURE);
      check_irq("write-one-to-clear");
    end
    sys_cycles(40);
    read_check(REG_CONV_STATUS);
    read_check(REG_STATUS);
    clear_alarms();
    settle();

    // Locked on L = 32, M = 1, then zero-strobe writes that would change the stream
    phase("zero strobes while locked");
    write_check(REG_FRAME_CFG, 32'h0001_0020);
    first = future_beat(8);
    conv.set_sync_train(first, 32);
    wait_locked("first lock");
    status_known = ~(32'h0000_0FFF);
    write_check(REG_FRAME_CFG, 32'h0002_0010, 4'h0);
    write_check(REG_FRAME_CFG, 32'h0001_0020, 4'h0);
    write_check(REG_GAIN0 + 4, 32'd1050000, 4'h0);
    write_check(REG_OFFSET0 + 8, 32'h0000_0777, 4'h0);
    for (int n = 0; n < 12; n++) begin
      adc_cycles(16);
      read_raw(REG_FRAME_STATUS, data, slverr);
      if (slverr || data[1:0] != 2'd2)
        fail($sformatf("FRAME_STATUS 0x%08h after a zero-strobe FRAME_CFG write", data));
    end

    // Control: the same value with full strobes restarts alignment at the next block boundary.
    // The write starts so that its landing beats sit well inside one block.
    lag = env.frame_model.lag;
    do begin
      adc_cycles(1);
      offset = (conv.next_beat() - longint'(lag) - first) % 32;
    end while (offset != 6);
    write_check(REG_FRAME_CFG, 32'h0001_0020);
    adc_cycles(48);
    read_raw(REG_FRAME_STATUS, data, slverr);
    if (slverr || data[1:0] == 2'd2)
      fail($sformatf("FRAME_STATUS 0x%08h one block after a full FRAME_CFG write", data));
    wait_locked("relock after the FRAME_CFG write");

    // Losing the train while locked raises the frame alarm
    conv.sync_enable = 1'b0;
    adc_cycles(80);
    settle();
    model.raise_alarm(ALARM_FRAME);
    read_check(REG_ALARM, "ALARM after the pulse train stopped");
    check_irq("frame alarm");
    env.drain();
  endtask

  // APB coefficient writes during traffic; the scoreboard places each switch beat
  task test_coef_switch();
    int unsigned writes;
    bit [APB_ADDR_W-1:0] addr;
    elb_reg_info_t info;
    bit [31:0] value;
    int unsigned words;
    bring_up();
    irq_allowed  = 1'b1;
    status_known = ~(32'h0000_0FFF);
    conv.randomize_mismatch(0.02, 20.0, 0.005, 0.0);
    conv.set_multitone(5, -6.0);
    write_check(REG_FRAME_CFG, 32'h0004_0008);
    conv.set_sync_train(future_beat(8), 32);
    adc_cycles(6 * 32 + 40);
    words  = cfg.is_gos() ? 12 : 8;
    writes = 40;
    for (int n = 0; n < writes; n++) begin
      addr = REG_GAIN0 + APB_ADDR_W'(4 * $urandom_range(0, words - 1));
      void'(model.lookup(addr, info));
      case (info.check)
        CHECK_GAIN: value = $urandom_range(GAIN_MIN, GAIN_MAX);
        CHECK_OFFSET: value = 32'($urandom_range(0, 2 * OFFSET_MAX) - OFFSET_MAX);
        default: value = 32'($urandom_range(0, 2 * SKEW_MAX) - SKEW_MAX);
      endcase
      write_check(addr, value, (n % 5 == 4) ? 4'b0001 : 4'hF);
      adc_cycles($urandom_range(0, 30));
    end
    conv.sync_enable = 1'b0;
    adc_cycles(200);
    env.drain();
  endtask

endclass

task automatic regs_run_test(string name, elb_env env, output bit known);
  elb_regs_test test;
  known = 1'b1;
  test  = new(env);
  case (name)
    "regs_reset_values": test.test_reset_values();
    "regs_map_scan": test.test_map_scan();
    "regs_rw_random": test.test_rw_random();
    "regs_clamps": test.test_clamps();
    "regs_strobes": test.test_strobes();
    "regs_alarms": test.test_alarms();
    "regs_alarm_clear_race": test.test_alarm_clear_race();
    "regs_irq_timing": test.test_irq_timing();
    "regs_adc_reset": test.test_adc_reset();
    "regs_sys_reset": test.test_sys_reset();
    "regs_coef_switch": test.test_coef_switch();
    default: known = 1'b0;
  endcase
  if (known) begin
    int unsigned stream_failures;
    stream_failures = env.check_stream();
    if (stream_failures != 0) env.fail($sformatf("%s: %0d stream failures", name, stream_failures));
    $display("%s: longest converter-side access %0d wait states, %0d accesses", name,
             test.conv_wait_max, env.apb.history.size());
  end
endtask

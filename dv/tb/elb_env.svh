// Testbench environment: models, agents and the checks that run beside every test

typedef struct {
  longint unsigned edge_number;
  tb_out_beat_t    data;
} tb_ram_write_t;

class elb_env;

  elb_tb_cfg cfg;

  virtual elb_adc_if adc_vif;
  virtual elb_sys_if sys_vif;
  virtual elb_apb_if apb_vif;
  virtual elb_axis_if axis_vif;
  virtual elb_probe_if probe_vif;

  elb_conv_model conv;
  elb_ref_model ref_model;
  elb_frame_model frame_model;
  elb_axis_monitor axis;
  elb_scoreboard sb;
  elb_apb_agent apb;
  elb_reg_model reg_model;
  elb_mon_model mon_model;
  elb_lms_model lms_model;

  // RAM writes seen at the FIFO write port, when recording is on
  bit record_ram_writes;
  tb_ram_write_t ram_writes[$];

  int unsigned errors;

  local bit adc_reset_seen;
  local realtime last_adc_edge;
  local realtime last_sys_edge;
  local bit started;

  function new(elb_tb_cfg cfg, virtual elb_adc_if adc_vif, virtual elb_sys_if sys_vif,
               virtual elb_apb_if apb_vif, virtual elb_axis_if axis_vif,
               virtual elb_probe_if probe_vif);
    this.cfg = cfg;
    this.adc_vif = adc_vif;
    this.sys_vif = sys_vif;
    this.apb_vif = apb_vif;
    this.axis_vif = axis_vif;
    this.probe_vif = probe_vif;
    conv = new(cfg, adc_vif);
    ref_model = new(cfg, conv);
    frame_model = new();
    frame_model.set_variant(cfg.is_gos());
    axis = new(cfg, axis_vif);
    sb = new(cfg, conv, ref_model, frame_model);
    axis.sb = sb;
    apb = new(apb_vif);
    reg_model = new(cfg.is_gos());
    mon_model = new(cfg, adc_vif, probe_vif);
    lms_model = new(cfg, conv, ref_model, mon_model, adc_vif, probe_vif);
    record_ram_writes = 1'b0;
    errors = 0;
    adc_reset_seen = 1'b0;
    last_adc_edge = 0.0;
    last_sys_edge = 0.0;
    started = 1'b0;
  endfunction

  function void fail(string msg);
    errors++;
    $error("%s", msg);
  endfunction

  // Idle inputs at time zero; the resets are asserted 1 ps later so that they have a falling
  // edge even where a random initial value already put them low
  function void init();
    adc_vif.rst_n = 1'b1;
    sys_vif.rst_n = 1'b1;
    adc_vif.sample = '0;
    adc_vif.over_range = '0;
    adc_vif.frame_sync = 1'b0;
    axis_vif.tready = 1'b0;
    apb.init();
  endfunction

  task start();
    if (started) return;
    started = 1'b1;
    #1ps;
    adc_vif.rst_n = 1'b0;
    sys_vif.rst_n = 1'b0;
    conv.run();
    axis.run();
    apb.start();
    mon_model.run();
    lms_model.run();
    fork
      feed_frame_model();
      watch_adc_reset();
      collect_ram_writes();
      forever begin
        @(posedge adc_vif.clk);
        last_adc_edge = $realtime;
      end
      forever begin
        @(posedge sys_vif.clk);
        last_sys_edge = $realtime;
      end
    join_none
  endtask

  // Every converter beat goes to the framing model in order; a reset pulse between
  // two edges still marks the next beat as in reset
  local task feed_frame_model();
    bit in_reset;
    forever begin
      @(adc_vif.mon_cb);
      in_reset = adc_vif.mon_cb.rst_n !== 1'b1 || adc_reset_seen;
      adc_reset_seen = 1'b0;
      frame_model.beat(adc_vif.mon_cb.edge_count, adc_vif.mon_cb.frame_sync === 1'b1, in_reset);
    end
  endtask

  local task watch_adc_reset();
    forever begin
      @(negedge adc_vif.rst_n);
      adc_reset_seen = 1'b1;
    end
  endtask

  local task collect_ram_writes();
    tb_ram_write_t item;
    forever begin
      @(probe_vif.mon_cb);
      // Writes are only counted out of reset: from a random start the write enable can read
      // high on the first edge, before the reset has reached every copy
      if (record_ram_writes && adc_vif.rst_n === 1'b1 && probe_vif.mon_cb.ram_wr_en === 1'b1) begin
        item.edge_number = probe_vif.mon_cb.edge_count;
        item.data = probe_vif.mon_cb.ram_wr_data;
        ram_writes.push_back(item);
      end
    end
  endtask

  // Reset pins, driven at once
  task set_adc_reset(bit asserted);
    adc_vif.rst_n = !asserted;
  endtask

  task set_sys_reset(bit asserted);
    sys_vif.rst_n = !asserted;
  endtask

  task wait_adc(int unsigned cycles);
    repeat (cycles) @(posedge adc_vif.clk);
  endtask

  task wait_sys(int unsigned cycles);
    repeat (cycles) @(posedge sys_vif.clk);
  endtask

  // Until the current time is at least 200 ps away from a rising edge of either clock
  task clear_of_edges();
    realtime adc_phase;
    realtime sys_phase;
    forever begin
      adc_phase = $realtime - last_adc_edge;
      sys_phase = $realtime - last_sys_edge;
      if (adc_phase > 0.2ns && adc_phase < 12.3ns && sys_phase > 0.2ns && sys_phase < 10.2ns) break;
      #(0.25ns);
    end
  endtask

  // Both resets for a few cycles, released apart from each other and clear of the edges
  task power_up();
    set_adc_reset(1'b1);
    set_sys_reset(1'b1);
    wait_adc(8);
    #($urandom_range(12000) * 1ps);
    clear_of_edges();
    set_adc_reset(1'b0);
    #($urandom_range(12000) * 1ps);
    clear_of_edges();
    set_sys_reset(1'b0);
    wait_adc(16);
  endtask

  // Until the stream has been idle for the given number of system cycles
  task drain(int unsigned idle_cycles = 200, int unsigned max_cycles = 200000);
    int unsigned idle;
    int unsigned total;
    idle  = 0;
    total = 0;
    while (idle < idle_cycles && total < max_cycles) begin
      @(posedge sys_vif.clk);
      total++;
      if (axis_vif.tvalid === 1'b1) idle = 0;
      else idle++;
    end
    if (idle < idle_cycles) fail("env: stream never went idle");
  endtask

  // One register write; a coefficient word that was accepted goes to the datapath model. With
  // the loop model active, the model takes every write from the store probe instead.
  task write_reg(bit [APB_ADDR_W-1:0] addr, bit [31:0] data, output bit slverr);
    elb_apb_access_t item;
    int unsigned word;
    apb.write(addr, data, slverr);
    item = apb.last();
    if (lms_model.active) return;
    if (!slverr && !item.aborted && addr >= REG_CONV_BASE && addr < REG_SNAP_GAIN0) begin
      word = (addr - REG_CONV_BASE) >> 2;
      sb.expect_coef_write(word, data, item.start_time, item.ready_time);
    end
  endtask

  task read_reg(bit [APB_ADDR_W-1:0] addr, output bit [31:0] data, output bit slverr);
    apb.read(addr, data, slverr);
  endtask

  // Stream and model checks at the end of a test; returns the number of failures
  function int unsigned check_stream();
    int unsigned failures;
    failures = sb.finish(conv.beats_driven());
    $display("scoreboard: %s", sb.summary());
    if (lms_model.active) $display("loop model: %s", lms_model.summary());
    return failures;
  endfunction

  function int unsigned failures();
    return errors + sb.errors + axis.protocol_errors + apb.protocol_errors + lms_model.errors
        + mon_model.errors;
  endfunction

endclass

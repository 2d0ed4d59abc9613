// Top-level tests of the scrubber

// Every granted store write at the probe, and the value each word holds by them. A scrub
// rewrite must carry exactly that value, or it would restore a stale one.
typedef struct {
  longint unsigned edge_number;
  int unsigned     index;
  bit [31:0]       data;
  int unsigned     source;
} scrub_write_t;

class scrub_watch;
  elb_env env;
  bit [31:0] reset_value[STORE_WORDS];
  bit [31:0] shadow[STORE_WORDS];
  scrub_write_t writes[$];
  int unsigned by_source[STORE_REQUESTERS];
  int unsigned stale;
  local bit reset_pending;

  function new(elb_env env);
    elb_reg_info_t info;
    this.env = env;
    foreach (reset_value[i]) begin
      reset_value[i] = '0;
      if (env.reg_model.lookup(APB_ADDR_W'(REG_CONV_BASE + 4 * i), info))
        reset_value[i] = info.reset_value;
    end
    shadow = reset_value;
    foreach (by_source[s]) by_source[s] = 0;
    stale = 0;
    reset_pending = 1'b0;
  endfunction

  task run();
    fork
      forever begin
        @(negedge env.adc_vif.rst_n);
        reset_pending = 1'b1;
      end
      forever begin
        @(env.probe_vif.mon_cb);
        if (env.adc_vif.rst_n !== 1'b1 || reset_pending) begin
          shadow = reset_value;
          reset_pending = 1'b0;
        end else if (env.probe_vif.mon_cb.store_write_valid === 1'b1) begin
          observe(env.probe_vif.mon_cb.edge_count, env.probe_vif.mon_cb.store_write_index,
                  env.probe_vif.mon_cb.store_write_data, env.probe_vif.mon_cb.store_write_source);
        end
      end
    join_none
  endtask

  local function void observe(longint unsigned edge_number, int unsigned index, bit [31:0] data,
                              int unsigned source);
    if (index >= STORE_WORDS) begin
      env.fail($sformatf("scrub: store write of word %0d on edge %0d", index, edge_number));
      return;
    end
    if (source == REQ_SCRUB && data != shadow[index]) begin
      stale++;
      env.fail($sformatf("scrub: scrub rewrite of word %0d <= 0x%08h on edge %0d, the word holds 0x%08h",
                         index, data, edge_number, shadow[index]));
    end
    if ($test$plusargs("SCRUB_TRACE"))
      $display("scrub: edge %0d: source %0d writes word %0d <= 0x%08h", edge_number, source, index, data);
    shadow[index] = data;
    by_source[source]++;
    writes.push_back(scrub_write_t'{edge_number, index, data, source});
  endfunction

  // Writes of one word from one source on edges first..last
  function int unsigned count(int unsigned index, int unsigned source, longint unsigned first,
                              longint unsigned last);
    int unsigned found;
    found = 0;
    foreach (writes[i])
      if (writes[i].index == index && writes[i].source == source &&
          writes[i].edge_number >= first && writes[i].edge_number <= last)
        found++;
    return found;
  endfunction

  // Writes of any word from one source on edges first..last
  function int unsigned count_source(int unsigned source, longint unsigned first,
                                     longint unsigned last);
    int unsigned found;
    found = 0;
    foreach (writes[i])
      if (writes[i].source == source && writes[i].edge_number >= first &&
          writes[i].edge_number <= last)
        found++;
    return found;
  endfunction

  function longint first_edge(int unsigned index, int unsigned source, longint unsigned from);
    foreach (writes[i])
      if (writes[i].index == index && writes[i].source == source && writes[i].edge_number >= from)
        return longint'(writes[i].edge_number);
    return -1;
  endfunction
endclass

// Test state shared by the scrub tests
class scrub_test;
  elb_env env;
  scrub_watch watch;
  int site_of[int unsigned];
  int unsigned word_list[$];
  int unsigned worst_cycles;
  int unsigned upsets_timed;
  bit [15:0] corrections_seen;
  bit [15:0] recoveries_seen;

  function new(elb_env env);
    this.env = env;
    watch = new(env);
    worst_cycles = 0;
    upsets_timed = 0;
  endfunction

  function void fail(string msg);
    env.fail($sformatf("scrub: %s", msg));
  endfunction

  function longint unsigned edge_now();
    return env.conv.edge_time.size() == 0 ? 0 : env.conv.edge_time.size() - 1;
  endfunction

  // Store word index from a tap path ending in gen_word[i].u_word.u_upset_word_tap
  static function int word_of_path(string path);
    int value;
    for (int i = 0; i + 9 <= path.len(); i++) begin
      if (path.substr(i, i + 8) == "gen_word[") begin
        value = 0;
        for (int j = i + 9; j < path.len() && path[j] != "]"; j++) value = value * 10 + (path[j] - "0");
        return value;
      end
    end
    return -1;
  endfunction

  // Loop model in charge of the coefficient timeline, multitone at full rate, locked stream
  task setup(bit with_lock = 1'b1);
    int sites[$];
    string none[$];
    int word;
    lms_tb_setup(env, 7, with_lock);
    watch.run();
    upset_find(UPSET_WORD, none, sites);
    foreach (sites[i]) begin
      word = word_of_path(upset_paths[sites[i]]);
      if (word < 0 || word >= STORE_WORDS) fail($sformatf("no word index in %s", upset_paths[sites[i]]));
      else begin
        site_of[word] = sites[i];
        word_list.push_back(word);
      end
    end
    $display("scrub: %0d store words with upset taps", word_list.size());
    if (word_list.size() == 0) fail("no store word tap found; the taps are not bound");
    for (int unsigned i = 0; i < STORE_WORDS; i++) begin
      // GO has no skew words
      if (!site_of.exists(i) && (env.cfg.is_gos() || (i < WORD_SKEW || i >= WORD_SNAP_GAIN) &&
                                 (i < WORD_SNAP_SKEW || i >= WORD_FRAME_CFG)))
        fail($sformatf("store word %0d has no tap", i));
    end
    foreach (word_list[i]) begin
      if (word_list[i] >= WORD_FRAME_CFG &&
          $countones(stored_form(word_list[i], 32'hFFFF_FFFF)) != upset_widths[site_of[word_list[i]]])
        fail($sformatf("store word %0d holds %0d bits, its register shows %0d", word_list[i],
                       upset_widths[site_of[word_list[i]]],
                       $countones(stored_form(word_list[i], 32'hFFFF_FFFF))));
    end
    read_counts(corrections_seen, recoveries_seen);
  endtask

  function bit [31:0] stored_mask(int unsigned word);
    int unsigned width;
    width = upset_widths[site_of[word]];
    return width >= 32 ? 32'hFFFF_FFFF : (32'd1 << width) - 32'd1;
  endfunction

  // A word's copies hold the bits a read can show packed from bit 0 up, so a configuration
  // word's fields sit side by side there
  function bit [31:0] stored_form(int unsigned word, bit [31:0] value);
    elb_reg_info_t info;
    bit [31:0] mask;
    bit [31:0] packed_value;
    int unsigned position;
    void'(env.reg_model.lookup(APB_ADDR_W'(REG_CONV_BASE + 4 * word), info));
    mask = (info.write_mask == 32'hFFFF_FFFF && word < WORD_FRAME_CFG) ? stored_mask(word) :
        info.write_mask;
    packed_value = '0;
    position = 0;
    for (int b = 0; b < 32; b++) begin
      if (mask[b]) begin
        packed_value[position] = value[b];
        position++;
      end
    end
    return packed_value;
  endfunction

  function bit copies_agree(int unsigned word);
    int site;
    site = site_of[word];
    return upset_word_copy_a[site] == upset_word_copy_b[site] &&
        upset_word_copy_b[site] == upset_word_copy_c[site];
  endfunction

  function bit [31:0] copy_value(int unsigned word);
    return upset_word_copy_a[site_of[word]];
  endfunction

  // Edges until the word's copies agree again, or limit + 1 when they never do
  task automatic wait_agree(int unsigned word, int unsigned limit, output int unsigned cycles);
    cycles = 0;
    while (cycles <= limit) begin
      @(posedge env.adc_vif.clk);
      #1;
      cycles++;
      if (copies_agree(word)) return;
    end
  endtask

  // One single-bit upset of a random copy; checks the repair and the scrub time
  task automatic single_upset(int unsigned word, string what);
    bit [31:0] value_before;
    bit [31:0] flip;
    int unsigned copy;
    int unsigned cycles;
    if (!copies_agree(word)) fail($sformatf("%s: word %0d copies disagree before the upset", what, word));
    value_before = copy_value(word);
    copy = $urandom_range(2);
    flip = 32'd1 << $urandom_range(upset_widths[site_of[word]] - 1);
    word_upset(site_of[word], copy == 0 ? flip : 0, copy == 1 ? flip : 0, copy == 2 ? flip : 0);
    wait_agree(word, 300, cycles);
    upsets_timed++;
    if (cycles > worst_cycles) worst_cycles = cycles;
    if (cycles > 256)
      fail($sformatf("%s: word %0d copy %0d bit %0d: copies disagree for more than 256 cycles", what,
                     word, copy, $clog2(flip)));
    else if (copy_value(word) != value_before)
      fail($sformatf("%s: word %0d holds 0x%08h after the scrub, 0x%08h before the upset", what,
                     word, copy_value(word), value_before));
  endtask

  task automatic read_counts(output bit [15:0] corrections, output bit [15:0] recoveries);
    bit [31:0] value;
    lms_tb_read(env, REG_SCRUB_COUNT, value);
    corrections = value[15:0];
    recoveries = value[31:16];
  endtask

  // Counts since the last call against the expected increments
  task automatic check_counts(int unsigned corrections, int unsigned recoveries, string what);
    bit [15:0] now_corrections;
    bit [15:0] now_recoveries;
    env.wait_adc(8);
    read_counts(now_corrections, now_recoveries);
    if (now_corrections - corrections_seen != 16'(corrections) ||
        now_recoveries - recoveries_seen != 16'(recoveries))
      fail($sformatf("%s: SCRUB_COUNT rose by %0d corrections and %0d recoveries, expected %0d and %0d",
                     what, now_corrections - corrections_seen, now_recoveries - recoveries_seen,
                     corrections, recoveries));
    corrections_seen = now_corrections;
    recoveries_seen = now_recoveries;
  endtask

  // The TMR alarm after the status copy has had time to arrive
  task automatic check_tmr_alarm(bit expected, string what);
    bit [31:0] alarm;
    env.wait_adc(HEALTH_MAILBOX_EDGES);
    lms_tb_read(env, REG_ALARM, alarm);
    if (alarm[ALARM_TMR] !== expected)
      fail($sformatf("%s: ALARM 0x%08h, TMR bit expected %0b", what, alarm, expected));
  endtask

  task automatic clear_tmr_alarm();
    bit slverr;
    env.apb.write(REG_ALARM, 32'd1 << ALARM_TMR, slverr);
    if (slverr) fail("ALARM clear refused");
  endtask

  function void report_worst(string what);
    $display("scrub: %s: worst scrub time %0d cycles over %0d upsets (target 256)", what,
             worst_cycles, upsets_timed);
  endfunction

  // Every store word once or more, random copy and bit, with the stream running
  task automatic run_single();
    int unsigned words[$];
    int unsigned done;
    int unsigned scrubs_before;
    setup();
    lms_tb_write(env, REG_GAIN0 + 4, 32'd1030000);
    lms_tb_write(env, REG_OFFSET0 + 8, 32'hFFFF_E800);
    lms_tb_write(env, REG_SNAP_GAIN0, 32'd1000000);
    lms_tb_write(env, REG_RUNAWAY_CFG, 32'd17);
    env.wait_adc(64);
    scrubs_before = watch.by_source[REQ_SCRUB];
    done = 0;
    for (int pass = 0; pass < 3; pass++) begin
      words = word_list;
      words.shuffle();
      foreach (words[i]) begin
        single_upset(words[i], "single upset");
        done++;
        env.wait_adc($urandom_range(20));
      end
    end
    check_counts(done, 0, "single upsets");
    if (watch.by_source[REQ_SCRUB] - scrubs_before != done)
      fail($sformatf("%0d scrub rewrites at the probe for %0d upsets",
                     watch.by_source[REQ_SCRUB] - scrubs_before, done));
    if (watch.by_source[REQ_RECOVERY] != 0) fail("a recovery followed single upsets");
    check_tmr_alarm(1'b0, "single upsets");
    report_worst("single upsets");
    lms_tb_check_registers(env, "after the single upsets");
    stream_tb_finish(env);
  endtask

  // Upsets in two copies, so that no two copies are equal; the word is restored as specified
  task automatic three_way(int unsigned word, bit [31:0] expected, string what);
    int unsigned width;
    int unsigned first_bit;
    int unsigned second_bit;
    int unsigned cycles;
    longint unsigned upset_edge;
    bit [31:0] value;
    width = upset_widths[site_of[word]];
    first_bit = $urandom_range(width - 1);
    do second_bit = $urandom_range(width - 1); while (second_bit == first_bit);
    clear_tmr_alarm();
    check_tmr_alarm(1'b0, {what, ", before"});
    upset_edge = edge_now();
    word_upset(site_of[word], 32'd1 << first_bit, 32'd1 << second_bit, 32'd0);
    wait_agree(word, 300, cycles);
    $display("scrub: %s: word %0d bits %0d and %0d, copies agree after %0d cycles", what, word,
             first_bit, second_bit, cycles);
    upsets_timed++;
    if (cycles > worst_cycles) worst_cycles = cycles;
    if (cycles > 256) fail($sformatf("%s: copies disagree for more than 256 cycles", what));
    if (copy_value(word) != stored_form(word, expected))
      fail($sformatf("%s: word %0d holds 0x%08h after the recovery, expected 0x%08h", what, word,
                     copy_value(word), stored_form(word, expected)));
    if (watch.count(word, REQ_RECOVERY, upset_edge, edge_now()) != 1)
      fail($sformatf("%s: %0d recovery writes of word %0d at the probe", what,
                     watch.count(word, REQ_RECOVERY, upset_edge, edge_now()), word));
    if (watch.count(word, REQ_SCRUB, upset_edge, edge_now()) != 0)
      fail($sformatf("%s: a scrub rewrite of word %0d in a three-way disagreement", what, word));
    lms_tb_read(env, APB_ADDR_W'(REG_CONV_BASE + 4 * word), value);
    if (value != expected) fail($sformatf("%s: register reads 0x%08h, expected 0x%08h", what, value, expected));
    check_counts(0, 1, what);
    check_tmr_alarm(1'b1, what);
    clear_tmr_alarm();
    check_tmr_alarm(1'b0, {what, ", cleared"});
  endtask

  task automatic run_three_way();
    bit [31:0] value;
    setup();
    // Coefficient from its snapshot
    lms_tb_write(env, REG_GAIN0 + 4, 32'd1020000);
    lms_tb_write(env, REG_SNAP_GAIN0 + 4, 32'd1071234);
    three_way(WORD_GAIN + 1, 32'd1071234, "gain 1 from its snapshot");
    lms_tb_write(env, REG_OFFSET0 + 12, 32'd20000);
    lms_tb_write(env, REG_SNAP_OFFSET0 + 12, 32'hFFFF_C000);
    three_way(WORD_OFFSET + 3, 32'hFFFF_C000, "offset 3 from its snapshot");

    // Snapshots corrupted in the store beyond the clamp: the restored coefficient is limited
    lms_tb_write(env, REG_GAIN0 + 12, 32'd1000000);
    word_force_all(site_of[WORD_SNAP_GAIN+3], stored_mask(WORD_SNAP_GAIN + 3));
    three_way(WORD_GAIN + 3, 32'd1111490, "gain 3 from a snapshot above the clamp");
    lms_tb_write(env, REG_GAIN0 + 8, 32'd1080000);
    word_force_all(site_of[WORD_SNAP_GAIN+2], 32'd1);
    three_way(WORD_GAIN + 2, 32'd985662, "gain 2 from a snapshot below the clamp");
    lms_tb_write(env, REG_OFFSET0 + 8, 32'd1000);
    // The stored offset field's most negative value, -65536
    word_force_all(site_of[WORD_SNAP_OFFSET+2], 32'd1 << (upset_widths[site_of[WORD_SNAP_OFFSET+2]] - 1));
    three_way(WORD_OFFSET + 2, 32'hFFFF_8000, "offset 2 from a snapshot below the clamp");
    if (env.cfg.is_gos()) begin
      lms_tb_write(env, REG_SKEW0 + 4, 32'hFFFF_F000);
      word_force_all(site_of[WORD_SNAP_SKEW+1], 32'h0000_7FFF);
      three_way(WORD_SKEW + 1, 32'd20971, "skew 1 from a snapshot above the clamp");
    end

    // The corrupted snapshots read as stored, then are written back in range for the loop model
    lms_tb_read(env, REG_SNAP_OFFSET0 + 8, value);
    if (value != 32'hFFFF_0000) fail($sformatf("SNAP_OFFSET2 reads 0x%08h as forced, expected 0xFFFF0000", value));
    lms_tb_write(env, REG_SNAP_GAIN0 + 8, 32'd1048576);
    lms_tb_write(env, REG_SNAP_GAIN0 + 12, 32'd1048576);
    lms_tb_write(env, REG_SNAP_OFFSET0 + 8, 32'd0);
    if (env.cfg.is_gos()) lms_tb_write(env, REG_SNAP_SKEW0 + 4, 32'd0);

    // Snapshot and configuration words to their reset values
    lms_tb_write(env, REG_SNAP_OFFSET0 + 4, 32'd12345);
    three_way(WORD_SNAP_OFFSET + 1, 32'd0, "snapshot of offset 1");
    lms_tb_write(env, REG_SNAP_GAIN0, 32'd1003000);
    three_way(WORD_SNAP_GAIN, 32'd1048576, "snapshot of gain 0");
    lms_tb_write(env, REG_RUNAWAY_CFG, 32'd40);
    three_way(WORD_RUNAWAY_CFG, 32'd8, "RUNAWAY_CFG");
    lms_tb_write(env, REG_LOOP_ACQ, 32'h000E_0F10);
    three_way(WORD_LOOP_ACQ, 32'h000D_0C0C, "LOOP_ACQ");
    report_worst("three-way");
    lms_tb_check_registers(env, "after the recoveries");
    stream_tb_finish(env);
  endtask

  // Three-way recovery of every configuration word that the other tests leave out, each from a
  // legal value other than its reset value back to the reset value
  task automatic run_three_way_config();
    int unsigned words[$];
    bit [31:0] values[$];
    bit [31:0] resets[$];
    elb_reg_info_t info;
    setup();
    words = '{WORD_LOOP_CTRL, WORD_LOOP_TRACK, WORD_LOCK_CFG, WORD_MON_CFG, WORD_MON_LEVEL,
              WORD_MON_OVR, WORD_DWELL_CFG, WORD_CHANGE_CFG, WORD_CENTRE_CFG, TB_WORD_ALPHA_CFG};
    values = '{lms_tb_ctrl(3'b000, lms_tb_all_types(env)), 32'h000F_0D0C, 32'h2000_0820,
               32'h0004_0905, 32'h0070_0012, 32'h8000_0004, 32'h1008_0402, 32'h0010_0100,
               32'h0100_0100, 32'h00C4_8281};
    foreach (words[i]) begin
      void'(env.reg_model.lookup(APB_ADDR_W'(REG_CONV_BASE + 4 * words[i]), info));
      lms_tb_write(env, APB_ADDR_W'(REG_CONV_BASE + 4 * words[i]), values[i]);
      three_way(words[i], info.reset_value, info.name);
    end
    report_worst("three-way configuration");
    lms_tb_check_registers(env, "after the recoveries");
    stream_tb_finish(env);
  endtask

  // SCRUB_COUNT read while scrub rewrites keep landing. A read returns the count at one edge of
  // its access, and the count rises on the edge a rewrite lands, which the store probe shows, so
  // every read must lie between the counts at the first and the last edge of its access. The
  // upsets all hit copy c, so no word ever has three different copies.
  task automatic run_count_reads();
    int unsigned words[$];
    int unsigned word;
    bit [31:0] value;
    bit [15:0] base_corrections;
    bit [15:0] base_recoveries;
    longint unsigned base_edge;
    longint unsigned start_edge;
    longint unsigned end_edge;
    int unsigned low;
    int unsigned high;
    int unsigned in_between;
    int unsigned scrubs_before;
    elb_apb_access_t item;
    setup();
    quiet_words(words);
    scrubs_before = watch.by_source[REQ_SCRUB];
    env.wait_adc(300);
    lms_tb_read(env, REG_SCRUB_COUNT, value);
    base_corrections = value[15:0];
    base_recoveries = value[31:16];
    base_edge = edge_now();
    in_between = 0;
    for (int trial = 0; trial < 150; trial++) begin
      word = words[$urandom_range(words.size() - 1)];
      word_upset(site_of[word], 32'd0, 32'd0,
                 32'd1 << $urandom_range(upset_widths[site_of[word]] - 1));
      env.wait_adc($urandom_range(0, 40));
      lms_tb_read(env, REG_SCRUB_COUNT, value);
      item = env.apb.last();
      start_edge = env.conv.first_edge_after(item.start_time);
      end_edge = env.conv.last_edge_before(item.ready_time);
      low = base_corrections + watch.count_source(REQ_SCRUB, base_edge + 1, start_edge - 1);
      high = base_corrections + watch.count_source(REQ_SCRUB, base_edge + 1, end_edge);
      if (value[15:0] < low || value[15:0] > high)
        fail($sformatf("trial %0d: SCRUB_COUNT corrections read %0d, the count stood at %0d..%0d during the access",
                       trial, value[15:0], low, high));
      if (low != high) in_between++;
      if (value[31:16] != base_recoveries)
        fail($sformatf("trial %0d: SCRUB_COUNT recoveries read %0d, %0d before", trial, value[31:16],
                       base_recoveries));
    end
    $display("scrub: 150 reads of SCRUB_COUNT, %0d with a rewrite landing during the access", in_between);
    if (in_between == 0) fail("no read met a rewrite; stimulus error");
    env.wait_adc(300);
    check_counts(watch.by_source[REQ_SCRUB] - scrubs_before, 0, "count reads");
    lms_tb_check_registers(env, "after the count reads");
    stream_tb_finish(env);
  endtask

  // Counter clears by write, each field on its own bit and byte strobe
  task automatic count_write(bit [31:0] data, bit [3:0] strb, int unsigned corrections,
                             int unsigned recoveries, string what);
    elb_apb_access_t item;
    bit [31:0] value;
    item = '{default: 0};
    item.write = 1'b1;
    item.addr = REG_SCRUB_COUNT;
    item.wdata = data;
    item.strb = strb;
    env.apb.access(item);
    if (item.slverr || item.timed_out) fail($sformatf("%s: SCRUB_COUNT write failed", what));
    lms_tb_read(env, REG_SCRUB_COUNT, value);
    if (value != {16'(recoveries), 16'(corrections)})
      fail($sformatf("%s: SCRUB_COUNT 0x%08h, expected 0x%08h", what, value,
                     {16'(recoveries), 16'(corrections)}));
  endtask

  task automatic run_count_clear();
    bit [31:0] value;
    setup();
    lms_tb_read(env, REG_SCRUB_COUNT, value);
    if (value != 0) fail($sformatf("SCRUB_COUNT 0x%08h after reset", value));
    for (int n = 0; n < 3; n++) single_upset(word_list[$urandom_range(word_list.size() - 1)], "count");
    check_counts(3, 0, "three single upsets");
    lms_tb_write(env, REG_RUNAWAY_CFG, 32'd40);
    three_way(WORD_RUNAWAY_CFG, 32'd8, "RUNAWAY_CFG");
    env.wait_adc(8);
    count_write(32'hFFFE_FFFE, 4'hF, 3, 1, "other bits");
    count_write(32'h0001_0001, 4'h0, 3, 1, "no strobes");
    count_write(32'h0001_0001, 4'b1010, 3, 1, "bits without their strobes");
    count_write(32'h0001_0000, 4'b0100, 3, 0, "recoveries cleared");
    single_upset(word_list[$urandom_range(word_list.size() - 1)], "count");
    env.wait_adc(8);
    count_write(32'h0000_0001, 4'b0001, 0, 0, "corrections cleared");
    corrections_seen = 0;
    recoveries_seen = 0;
    single_upset(word_list[$urandom_range(word_list.size() - 1)], "count");
    check_counts(1, 0, "one single upset");
    lms_tb_write(env, REG_RUNAWAY_CFG, 32'd41);
    three_way(WORD_RUNAWAY_CFG, 32'd8, "RUNAWAY_CFG again");
    env.wait_adc(8);
    count_write(32'hFFFF_FFFF, 4'hF, 0, 0, "both cleared");
    stream_tb_finish(env);
  endtask

  // Snapshot of every word's copies
  function void copies_now(ref bit [95:0] copies[int unsigned]);
    foreach (word_list[i]) begin
      int site;
      site = site_of[word_list[i]];
      copies[word_list[i]] = {upset_word_copy_c[site], upset_word_copy_b[site], upset_word_copy_a[site]};
    end
  endfunction

  // Upsets in the scrubber's own registers: no store word changes, nothing is counted, and a
  // word upset beside them is still scrubbed in time
  task automatic run_own_state();
    int sites[$];
    string words[$];
    bit [95:0] copies_before[int unsigned];
    bit [95:0] copies_after[int unsigned];
    int unsigned applied;
    int unsigned word_upsets;
    int unsigned done;
    int unsigned writes_before;
    setup();
    words.push_back("u_scrubber");
    upset_find(UPSET_TMR, words, sites);
    $display("scrub: %0d protected registers below u_scrubber", sites.size());
    if (sites.size() == 0) fail("no protected register below u_scrubber");
    word_upsets = 0;
    done = 0;
    for (int pass = 0; pass < 4; pass++) begin
      sites.shuffle();
      foreach (sites[i]) begin
        if (done % 2 == 0) begin
          // Scrubber upset alone: nothing in the store may move
          copies_now(copies_before);
          writes_before = watch.writes.size();
          applied = upset_done;
          upset_inject(sites[i], $urandom_range(2), $urandom);
          if (upset_done == applied) fail($sformatf("upset of %s not applied", upset_paths[sites[i]]));
          env.wait_adc(40);
          copies_now(copies_after);
          foreach (copies_before[w])
            if (copies_after[w] != copies_before[w])
              fail($sformatf("upset of %s copy %0d bit %0d changed store word %0d", upset_paths[sites[i]],
                             upset_copy, upset_bit, w));
          if (watch.writes.size() != writes_before)
            fail($sformatf("upset of %s copy %0d bit %0d: %0d store writes followed",
                           upset_paths[sites[i]], upset_copy, upset_bit,
                           watch.writes.size() - writes_before));
        end else begin
          // A word upset pending while the scrubber takes one
          int unsigned word;
          bit [31:0] flip;
          bit [31:0] value;
          int unsigned cycles;
          word = word_list[$urandom_range(word_list.size() - 1)];
          value = copy_value(word);
          flip = 32'd1 << $urandom_range(upset_widths[site_of[word]] - 1);
          word_upset(site_of[word], flip, 32'd0, 32'd0);
          env.wait_adc($urandom_range(3));
          upset_inject(sites[i], $urandom_range(2), $urandom);
          wait_agree(word, 300, cycles);
          cycles += 1;
          upsets_timed++;
          word_upsets++;
          if (cycles > worst_cycles) worst_cycles = cycles;
          if (cycles > 256 || copy_value(word) != value)
            fail($sformatf("word %0d upset beside %s: %0d cycles, value 0x%08h, expected 0x%08h", word,
                           upset_paths[sites[i]], cycles, copy_value(word), value));
        end
        done++;
      end
    end
    check_counts(word_upsets, 0, "scrubber upsets");
    check_tmr_alarm(1'b0, "scrubber upsets");
    report_worst("scrubber upsets");
    stream_tb_finish(env);
  endtask

  // A random legal value of a writable word, other than the one it holds
  function bit [31:0] new_value(int unsigned word);
    bit [31:0] value;
    elb_regs_test regs;
    elb_reg_info_t info;
    regs = new(env);
    void'(env.reg_model.lookup(APB_ADDR_W'(REG_CONV_BASE + 4 * word), info));
    do value = regs.legal_value(info); while (stored_form(word, value) == copy_value(word));
    return value;
  endfunction

  // Words whose writes change nothing but themselves while the loops are off
  function void quiet_words(ref int unsigned words[$]);
    words.delete();
    foreach (word_list[i])
      if (word_list[i] < WORD_FRAME_CFG || word_list[i] == WORD_LOOP_ACQ ||
          word_list[i] == WORD_LOOP_TRACK || word_list[i] == WORD_RUNAWAY_CFG)
        words.push_back(word_list[i]);
  endfunction

  // An upset and an APB write of the same word, the write timed across the scrubber's visit
  task automatic run_collide_apb();
    int unsigned words[$];
    int unsigned word;
    bit [31:0] value;
    bit [31:0] flip;
    longint unsigned upset_edge;
    longint write_edge;
    longint scrub_edge;
    int unsigned scrub_first;
    int unsigned write_first;
    int unsigned close_calls;
    int unsigned cycles;
    int unsigned scrubs_before;
    bit [31:0] read_back;
    elb_reg_info_t info;
    setup();
    quiet_words(words);
    scrub_first = 0;
    write_first = 0;
    close_calls = 0;
    scrubs_before = watch.by_source[REQ_SCRUB];
    for (int trial = 0; trial < 80; trial++) begin
      word = words[$urandom_range(words.size() - 1)];
      value = new_value(word);
      flip = 32'd1 << $urandom_range(upset_widths[site_of[word]] - 1);
      upset_edge = edge_now();
      fork
        word_upset(site_of[word], 32'd0, flip, 32'd0);
        begin
          env.wait_adc($urandom_range(34));
          lms_tb_write(env, APB_ADDR_W'(REG_CONV_BASE + 4 * word), value);
        end
      join
      wait_agree(word, 300, cycles);
      env.wait_adc(40);
      if (!copies_agree(word) || copy_value(word) != stored_form(word, value))
        fail($sformatf("trial %0d: word %0d holds 0x%08h after an APB write of 0x%08h", trial, word,
                       copy_value(word), value));
      void'(env.reg_model.lookup(APB_ADDR_W'(REG_CONV_BASE + 4 * word), info));
      lms_tb_read(env, APB_ADDR_W'(REG_CONV_BASE + 4 * word), read_back);
      if (read_back != (value & info.write_mask))
        fail($sformatf("trial %0d: word %0d reads 0x%08h after a write of 0x%08h", trial, word,
                       read_back, value));
      write_edge = watch.first_edge(word, REQ_BRIDGE, upset_edge);
      scrub_edge = watch.first_edge(word, REQ_SCRUB, upset_edge);
      if (scrub_edge >= 0 && (write_edge < 0 || scrub_edge < write_edge)) scrub_first++;
      else write_first++;
      if (scrub_edge >= 0 && write_edge >= 0 && scrub_edge - write_edge <= 2 &&
          write_edge - scrub_edge <= 2)
        close_calls++;
    end
    $display("scrub: APB collisions: scrub rewrite first %0d, APB write first %0d, within two edges %0d",
             scrub_first, write_first, close_calls);
    if (scrub_first == 0 || write_first == 0) fail("the trials never put both writers first");
    check_counts(watch.by_source[REQ_SCRUB] - scrubs_before, 0, "APB collisions");
    if (watch.stale != 0) fail($sformatf("%0d stale scrub rewrites", watch.stale));
    lms_tb_check_registers(env, "after the APB collisions");
    stream_tb_finish(env);
  endtask

  // Upsets of offset words just before the estimator steps them
  task automatic run_collide_lms();
    int unsigned word;
    int unsigned coef;
    int unsigned cycles;
    longint unsigned close;
    longint unsigned upset_edge;
    int unsigned step_first;
    int unsigned scrub_first;
    int unsigned trials;
    int unsigned scrubs_before;
    bit [31:0] flip;
    env.conv.randomize_mismatch(0.02, 30.0, 0.006, 0.5);
    setup();
    lms_tb_write(env, REG_LOOP_CTRL, lms_tb_ctrl(lms_tb_all_types(env)));
    lms_tb_wait_windows(env, LOOP_OFFSET, 1);
    step_first = 0;
    scrub_first = 0;
    trials = 0;
    scrubs_before = watch.by_source[REQ_SCRUB];
    for (int window = 0; window < 16; window++) begin
      close = 0;
      for (int unsigned waited = 0; waited < 2000 && close == 0; waited++) begin
        close = env.lms_model.close_estimate(LOOP_OFFSET);
        if (close != 0 && close < edge_now() + 20) close = 0;
        if (close == 0) env.wait_adc(1);
      end
      if (close == 0) begin
        fail("no window close to aim at");
        break;
      end
      coef = $urandom_range(SUBADCS - 1);
      word = WORD_OFFSET + coef;
      // The offset slots land on the edges after the close, one per coefficient
      while (edge_now() + 2 < close + coef - $urandom_range(4)) env.wait_adc(1);
      upset_edge = edge_now();
      flip = 32'd1 << $urandom_range(upset_widths[site_of[word]] - 1);
      word_upset(site_of[word], 32'd0, 32'd0, flip);
      if ($test$plusargs("SCRUB_TRACE"))
        $display("scrub: edge %0d: word %0d copy c flipped, close expected on edge %0d", upset_edge,
                 word, close);
      wait_agree(word, 300, cycles);
      trials++;
      if (cycles > 256) fail($sformatf("word %0d: copies disagree for more than 256 cycles", word));
      if (watch.count(word, REQ_LMS, upset_edge, edge_now()) != 0 &&
          watch.count(word, REQ_SCRUB, upset_edge, edge_now()) == 0)
        step_first++;
      else scrub_first++;
      env.wait_adc(100);
    end
    $display("scrub: estimator collisions: %0d trials, step repaired the word %0d, scrub rewrite %0d",
             trials, step_first, scrub_first);
    if (step_first == 0) fail("no estimator step landed on an upset word");
    check_counts(watch.by_source[REQ_SCRUB] - scrubs_before, 0, "estimator collisions");
    lms_tb_write(env, REG_LOOP_CTRL, 32'd0);
    lms_tb_check_registers(env, "after the estimator collisions");
    lms_tb_finish(env);
  endtask

  // Upsets in one copy, then in another copy of the same word a few cycles later, so that the
  // scrubber sees either a two-to-one word it is about to rewrite or a three-way disagreement
  task automatic run_collide_recovery();
    int unsigned word;
    int unsigned cycles;
    int unsigned width;
    int unsigned first_bit;
    int unsigned second_bit;
    int unsigned recoveries;
    int unsigned rewrites;
    longint unsigned upset_edge;
    bit [31:0] value_before;
    bit [31:0] recovered;
    int unsigned scrubs_before;
    int unsigned recoveries_before;
    setup();
    scrubs_before = watch.by_source[REQ_SCRUB];
    recoveries_before = watch.by_source[REQ_RECOVERY];
    recoveries = 0;
    rewrites = 0;
    for (int trial = 0; trial < 60; trial++) begin
      word = (trial % 2 == 0) ? WORD_RUNAWAY_CFG : WORD_SNAP_OFFSET + $urandom_range(SUBADCS - 1);
      if (word == WORD_RUNAWAY_CFG) lms_tb_write(env, REG_RUNAWAY_CFG, 32'($urandom_range(9, 255)));
      else lms_tb_write(env, APB_ADDR_W'(REG_CONV_BASE + 4 * word), 32'($urandom_range(1, 30000)));
      env.wait_adc($urandom_range(40));
      value_before = copy_value(word);
      recovered = stored_form(word, watch.reset_value[word]);
      width = upset_widths[site_of[word]];
      first_bit = $urandom_range(width - 1);
      do second_bit = $urandom_range(width - 1); while (second_bit == first_bit);
      upset_edge = edge_now();
      word_upset(site_of[word], 32'd1 << first_bit, 32'd0, 32'd0);
      env.wait_adc($urandom_range(3));
      word_upset(site_of[word], 32'd0, 32'd1 << second_bit, 32'd0);
      wait_agree(word, 300, cycles);
      env.wait_adc(40);
      if (watch.count(word, REQ_RECOVERY, upset_edge, edge_now()) != 0) begin
        recoveries++;
        if (copy_value(word) != recovered)
          fail($sformatf("trial %0d: word %0d holds 0x%08h after a recovery, reset value 0x%08h",
                         trial, word, copy_value(word), recovered));
      end else begin
        rewrites++;
        if (copy_value(word) != value_before)
          fail($sformatf("trial %0d: word %0d holds 0x%08h after two rewrites, 0x%08h before", trial,
                         word, copy_value(word), value_before));
      end
      if (!copies_agree(word)) fail($sformatf("trial %0d: word %0d copies disagree", trial, word));
      if (word == WORD_RUNAWAY_CFG || (trial % 8) == 1) begin
        clear_tmr_alarm();
        env.wait_adc(HEALTH_MAILBOX_EDGES);
      end
    end
    $display("scrub: recovery collisions: %0d recoveries, %0d words repaired by rewrites", recoveries,
             rewrites);
    if (recoveries == 0 || rewrites == 0) fail("the trials never gave both outcomes");
    check_counts(watch.by_source[REQ_SCRUB] - scrubs_before,
                 watch.by_source[REQ_RECOVERY] - recoveries_before, "recovery collisions");
    if (watch.stale != 0) fail($sformatf("%0d stale scrub rewrites", watch.stale));
    stream_tb_finish(env);
  endtask

  // Edge of the scrubber's next write slot for a word at or after an edge. The scrubber writes
  // word w on the edges congruent to w plus a phase modulo the pass, which one rewrite shows.
  function longint unsigned visit_edge(int unsigned word, longint unsigned after,
                                       longint unsigned phase_edge, int unsigned phase_word);
    longint unsigned offset;
    offset = (after + STORE_WORDS * 64 - phase_edge + phase_word - word) % STORE_WORDS;
    return offset == 0 ? after : after + STORE_WORDS - offset;
  endfunction

  // A three-way disagreement and a bridge write of the same word, the write aimed around the
  // recovery's edge X. A write that lands by the read edge X - 1 repairs the word, so there is no
  // recovery. A write aimed at X loses the port, waits one edge and lands after the recovery, and
  // a later one lands after it too. The word ends with the written value every time.
  task automatic run_recovery_meets_apb();
    int unsigned all_words[$];
    int unsigned words[$];
    int unsigned word;
    int unsigned phase_word;
    longint unsigned phase_edge;
    longint unsigned upset_edge;
    longint unsigned recovery_edge;
    longint unsigned target;
    longint unsigned call_edge;
    longint bridge_edge;
    longint recovered;
    int delay;
    int aim;
    int unsigned width;
    int unsigned first_bit;
    int unsigned second_bit;
    int unsigned cycles;
    int unsigned waited;
    int unsigned repaired;
    int unsigned later;
    int unsigned scrubs_before;
    int unsigned recoveries_before;
    bit [31:0] value;
    bit [31:0] read_back;
    elb_reg_info_t info;

    setup();
    // The recovery of LOOP_TRACK has a test of its own, scrub_three_way_config
    quiet_words(all_words);
    foreach (all_words[i]) if (all_words[i] != WORD_LOOP_TRACK) words.push_back(all_words[i]);
    scrubs_before = watch.by_source[REQ_SCRUB];
    recoveries_before = watch.by_source[REQ_RECOVERY];

    // Phase of the pass from one rewrite
    phase_word = words[$urandom_range(words.size() - 1)];
    upset_edge = edge_now();
    single_upset(phase_word, "phase");
    if (watch.first_edge(phase_word, REQ_SCRUB, upset_edge) < 0) begin
      fail("no scrub rewrite to take the phase from");
      return;
    end
    phase_edge = longint'(watch.first_edge(phase_word, REQ_SCRUB, upset_edge));

    delay = 4;
    waited = 0;
    repaired = 0;
    later = 0;
    for (int trial = 0; trial < 60; trial++) begin
      word = words[$urandom_range(words.size() - 1)];
      value = new_value(word);
      recovery_edge = visit_edge(word, edge_now() + longint'(delay) + 12, phase_edge, phase_word);
      // The upset must come after the read of the pass before
      while (edge_now() + STORE_WORDS < recovery_edge + 2) env.wait_adc(1);
      width = upset_widths[site_of[word]];
      first_bit = $urandom_range(width - 1);
      do second_bit = $urandom_range(width - 1); while (second_bit == first_bit);
      upset_edge = edge_now();
      word_upset(site_of[word], 32'd1 << first_bit, 32'd1 << second_bit, 32'd0);

      // Aim the write at X - 2 .. X + 1, at X more often
      aim = (trial % 2 == 0) ? 0 : int'($urandom_range(3)) - 2;
      target = longint'(recovery_edge) + longint'(aim);
      while (env.conv.next_beat() + longint'(delay) < target) begin
        @(posedge env.adc_vif.clk);
        #1;
      end
      #($urandom_range(10000) * 1ps);
      call_edge = env.conv.next_beat();
      lms_tb_write(env, APB_ADDR_W'(REG_CONV_BASE + 4 * word), value);
      bridge_edge = watch.first_edge(word, REQ_BRIDGE, upset_edge);
      if (bridge_edge < 0) begin
        fail($sformatf("trial %0d: the write of word %0d never reached the store probe", trial, word));
        continue;
      end
      wait_agree(word, 300, cycles);
      env.wait_adc(40);
      recovered = watch.first_edge(word, REQ_RECOVERY, upset_edge);

      if (longint'(bridge_edge) <= longint'(recovery_edge) - 1) begin
        repaired++;
        if (recovered >= 0)
          fail($sformatf("trial %0d: word %0d written on edge %0d, by the read edge of its recovery slot %0d, and still recovered on edge %0d",
                         trial, word, bridge_edge, recovery_edge, recovered));
      end else begin
        if (recovered != longint'(recovery_edge))
          fail($sformatf("trial %0d: word %0d in three-way disagreement, recovery expected on edge %0d, seen on %0d, bridge write on %0d",
                         trial, word, recovery_edge, recovered, bridge_edge));
        else if (longint'(bridge_edge) == longint'(recovery_edge) + 1 && aim <= 0) waited++;
        else later++;
      end
      if (!copies_agree(word) || copy_value(word) != stored_form(word, value))
        fail($sformatf("trial %0d: word %0d holds 0x%08h after a write of 0x%08h", trial, word,
                       copy_value(word), value));
      void'(env.reg_model.lookup(APB_ADDR_W'(REG_CONV_BASE + 4 * word), info));
      lms_tb_read(env, APB_ADDR_W'(REG_CONV_BASE + 4 * word), read_back);
      if (read_back != (value & info.write_mask))
        fail($sformatf("trial %0d: word %0d reads 0x%08h after a write of 0x%08h", trial, word,
                       read_back, value));
      if (env.cfg.verbose)
        $display("scrub: trial %0d: word %0d recovery slot %0d, aimed %0d, bridge write %0d, recovery %0d",
                 trial, word, recovery_edge, target, bridge_edge, recovered);
      delay = int'(bridge_edge - longint'(call_edge));
      if (bridge_edge == longint'(recovery_edge) + 1 && aim == 0) delay--;
      if (trial % 8 == 7) begin
        clear_tmr_alarm();
        env.wait_adc(HEALTH_MAILBOX_EDGES);
      end
    end
    $display("scrub: recovery against bridge writes: repaired by the write %0d, write waited for the recovery %0d, write after the recovery %0d",
             repaired, waited, later);
    if (waited == 0 || repaired == 0) fail("the writes never met the recovery edge and the edges before it; stimulus error");
    check_counts(watch.by_source[REQ_SCRUB] - scrubs_before,
                 watch.by_source[REQ_RECOVERY] - recoveries_before, "recovery against bridge writes");
    if (watch.stale != 0) fail($sformatf("%0d stale scrub rewrites", watch.stale));
    lms_tb_check_registers(env, "after the recoveries");
    stream_tb_finish(env);
  endtask

  // A three-way disagreement in o_0 recovered on the edge of o_0's decision slot: the recovery
  // wins the port, the step is dropped and o_0's loop state stays as it was. A recovery of
  // another word on that edge makes the slot wait one edge and step then. The close is moved onto
  // the scrubber's slot by over-range beats, which the loops skip, with MON_OVR set so that they
  // never raise the gate.
  task automatic run_recovery_meets_step();
    int unsigned phase_word;
    int unsigned word;
    int unsigned kind;
    int unsigned shift;
    int unsigned hits[2];
    int unsigned drops_before;
    int unsigned first_bit;
    int unsigned second_bit;
    int unsigned width;
    longint unsigned phase_edge;
    longint unsigned upset_edge;
    longint unsigned close;
    longint unsigned recovery_edge;
    longint unsigned beat;
    longint unsigned limit;
    longint recovered;
    bit [31:0] state_before;
    bit [31:0] gear_before;
    bit [31:0] state_value;
    bit [31:0] gear_value;

    lms_tb_small_mismatch(env);
    setup();
    lms_tb_write(env, APB_ADDR_W'(REG_CONV_BASE + 4 * TB_WORD_MON_OVR), 32'h0064_00FF);
    lms_tb_short_ladder(env, 2, 2);
    lms_tb_write(env, REG_LOOP_CTRL, lms_tb_ctrl(3'b001));

    phase_word = WORD_RUNAWAY_CFG;
    upset_edge = edge_now();
    single_upset(phase_word, "phase");
    if (watch.first_edge(phase_word, REQ_SCRUB, upset_edge) < 0) begin
      fail("no scrub rewrite to take the phase from");
      return;
    end
    phase_edge = longint'(watch.first_edge(phase_word, REQ_SCRUB, upset_edge));

    hits[0] = 0;
    hits[1] = 0;
    limit = env.conv.next_beat() + 300 * VOTE_WINDOW;
    while ((hits[0] < 2 || hits[1] < 1) && env.conv.next_beat() < limit) begin
      kind = hits[0] < 2 ? 0 : 1;
      word = kind == 0 ? WORD_OFFSET : WORD_SNAP_GAIN + $urandom_range(1, SUBADCS - 1);
      lms_tb_wait_gear(env, COEF_OFFSET0, 0, 100 * VOTE_WINDOW, "o_0 locked");

      // Early in a window, far from any sequence
      do begin
        @(posedge env.adc_vif.clk);
        #1;
        close = env.lms_model.close_estimate(LOOP_OFFSET);
      end while ((close == 0 || close < env.lms_model.last_edge + 160) &&
                 env.conv.next_beat() < limit);

      // Over-range beats, three apart, move the close onto the word's recovery slot
      recovery_edge = visit_edge(word, close + 2, phase_edge, phase_word);
      shift = int'(recovery_edge - (close + 2));
      beat = env.conv.next_beat() + 8;
      for (int i = 0; i < int'(shift); i++) env.conv.force_over_range[beat+3*i] = 16'h0002;
      close += shift;

      // Two copies upset after the scrubber's read of the pass before
      while (edge_now() + 34 < recovery_edge) env.wait_adc(1);
      state_before = env.lms_model.loop_state_word(COEF_OFFSET0);
      gear_before = env.lms_model.loop_gear_word(COEF_OFFSET0);
      drops_before = env.lms_model.drops_same;
      width = upset_widths[site_of[word]];
      first_bit = $urandom_range(width - 1);
      do second_bit = $urandom_range(width - 1); while (second_bit == first_bit);
      upset_edge = edge_now();
      word_upset(site_of[word], 32'd1 << first_bit, 32'd1 << second_bit, 32'd0);
      while (edge_now() < recovery_edge + 12) env.wait_adc(1);

      recovered = watch.first_edge(word, REQ_RECOVERY, upset_edge);
      if (recovered != longint'(recovery_edge))
        fail($sformatf("word %0d: recovery expected on edge %0d, seen on %0d", word, recovery_edge,
                       recovered));
      if (env.lms_model.seq_close != close) begin
        $display("scrub: the offset window closed on edge %0d, not on %0d; try again",
                 env.lms_model.seq_close, close);
        continue;
      end
      if (env.lms_model.decision_direction(COEF_OFFSET0) == 0) begin
        $display("scrub: o_0 had a zero window sum, so no step to meet; try again");
        continue;
      end
      if (kind == 0) begin
        if (watch.count(WORD_OFFSET, REQ_LMS, close + 1, edge_now()) != 0)
          fail($sformatf("o_0 stepped after a recovery took its slot on edge %0d", recovery_edge));
        if (env.lms_model.drops_same == drops_before)
          fail("the loop model saw no step dropped; stimulus error");
        lms_tb_read_loop(env, COEF_OFFSET0, state_value, gear_value, "after the recovery on the slot");
        if (state_value != state_before || gear_value != gear_before)
          fail($sformatf("o_0 state changed by a step that lost its slot to a recovery: LOOP_STATE 0x%08h to 0x%08h, LOOP_GEAR 0x%08h to 0x%08h",
                         state_before, state_value, gear_before, gear_value));
      end else begin
        if (watch.count(WORD_OFFSET, REQ_LMS, recovery_edge + 1, recovery_edge + 1) != 1)
          fail($sformatf("o_0 did not step on edge %0d, after a recovery of word %0d took its slot",
                         recovery_edge + 1, word));
      end
      $display("scrub: recovery of word %0d on the slot edge %0d of o_0, after %0d over-range beats",
               word, recovery_edge, shift);
      hits[kind]++;
      clear_tmr_alarm();
    end
    if (hits[0] < 2 || hits[1] < 1)
      fail($sformatf("recoveries met o_0's slot %0d times on its own word and %0d on another; stimulus error",
                     hits[0], hits[1]));
    lms_tb_check_registers(env, "after the recoveries");
    lms_tb_finish(env);
  endtask

  // Converter reset while an upset waits for the scrubber, then an access in the first
  // system cycle after it
  task automatic run_adc_reset();
    int unsigned word;
    bit [31:0] flip;
    bit [31:0] value;
    bit [31:0] status;
    bit slverr;
    int unsigned tries;
    setup();
    env.sb.drops_forbidden = 1'b0;
    for (int round = 0; round < 3; round++) begin
      lms_tb_write(env, REG_GAIN0 + 4, 32'd1010000);
      lms_tb_write(env, REG_SNAP_OFFSET0, 32'd777);
      env.conv.sync_enable = 1'b0;
      env.wait_adc(100);
      word = word_list[$urandom_range(word_list.size() - 1)];
      flip = 32'd1 << $urandom_range(upset_widths[site_of[word]] - 1);
      word_upset(site_of[word], flip, 32'd0, 32'd0);
      env.wait_adc($urandom_range(30));
      #($urandom_range(6000) * 1ps);
      env.clear_of_edges();
      env.set_adc_reset(1'b1);
      if (round == 0) #(12.5ns);
      else env.wait_adc(2 + $urandom_range(40));
      env.clear_of_edges();
      env.set_adc_reset(1'b0);

      // First system cycle after the release: PSLVERR, or the right value
      @(posedge env.sys_vif.clk);
      env.read_reg(REG_SCRUB_COUNT, value, slverr);
      $display("scrub: round %0d: word %0d upset, SCRUB_COUNT read in the first cycle after the reset: %s",
               round, word, slverr ? "pslverr" : "okay");
      if (!slverr && value != 0) fail($sformatf("SCRUB_COUNT 0x%08h right after a converter reset", value));

      tries = 0;
      do begin
        env.wait_sys(8);
        status = env.sys_vif.status;
        tries++;
      end while (status[STATUS_CONV_READY] !== 1'b1 && tries < 200);
      if (tries >= 200) fail("the converter side never linked after the reset");
      env.wait_adc(40);

      // Every word back at its reset value in all three copies, nothing counted
      foreach (word_list[i]) begin
        if (!copies_agree(word_list[i]) ||
            copy_value(word_list[i]) != stored_form(word_list[i], watch.reset_value[word_list[i]]))
          fail($sformatf("round %0d: word %0d copies 0x%08h 0x%08h 0x%08h after the reset, reset value 0x%08h",
                         round, word_list[i], upset_word_copy_a[site_of[word_list[i]]],
                         upset_word_copy_b[site_of[word_list[i]]], upset_word_copy_c[site_of[word_list[i]]],
                         watch.reset_value[word_list[i]]));
      end
      lms_tb_read(env, REG_SCRUB_COUNT, value);
      if (value != 0) fail($sformatf("SCRUB_COUNT 0x%08h after a converter reset", value));
      corrections_seen = 0;
      recoveries_seen = 0;

      // The scrubber runs again
      single_upset(word_list[$urandom_range(word_list.size() - 1)], "after the reset");
      check_counts(1, 0, "after the reset");
      void'(stream_tb_start_train(env, 16));
      stream_tb_wait_lock(env, 400);
      env.wait_adc(200);
    end
    report_worst("converter resets");
    stream_tb_finish(env, 1'b0);
  endtask
  // A converter-register write lands on one edge K in [start, end] of its access, and K cannot be
  // seen for a register outside the store. So each run aims the event at one offset from the
  // access start and checks the outcome against every K the window allows.
  task automatic clear_access(bit [APB_ADDR_W-1:0] addr, bit [31:0] data, bit [3:0] strb,
                              output longint unsigned start_edge, output longint unsigned end_edge,
                              output longint unsigned call_edge);
    elb_apb_access_t item;
    item = '{default: 0};
    item.write = 1'b1;
    item.addr = addr;
    item.wdata = data;
    item.strb = strb;
    call_edge = env.conv.next_beat();
    env.apb.access(item);
    if (item.slverr || item.timed_out) fail($sformatf("write of 0x%03h failed", addr));
    start_edge = env.conv.first_edge_after(item.start_time);
    end_edge = env.conv.last_edge_before(item.ready_time);
  endtask

  // A correction counted on edge X and a clear of CORRECTIONS landing on edge K. The count before
  // the clear is at least one, so a count that survived a clear would read above one. Outcome 0
  // when X <= K (the count on K is lost), 1 when X > K. K is not visible, so every run is checked
  // against each K its access allows, and each pass sweeps X over the whole access so that one run
  // of the pass meets K.
  task automatic run_count_clear_race();
    int unsigned words[$];
    int unsigned word;
    int unsigned filler;
    int unsigned phase_word;
    longint unsigned phase_edge;
    longint unsigned visit;
    longint unsigned upset_edge;
    longint unsigned start_edge;
    longint unsigned end_edge;
    longint unsigned call_edge;
    longint counted;
    int lead;
    int span;
    int offset;
    int unsigned runs;
    int unsigned overlapped;
    int unsigned lost;
    int unsigned kept;
    int unsigned proven;
    int unsigned cycles;

    setup();
    quiet_words(words);
    phase_word = words[$urandom_range(words.size() - 1)];
    upset_edge = edge_now();
    single_upset(phase_word, "phase");
    if (watch.first_edge(phase_word, REQ_SCRUB, upset_edge) < 0) begin
      fail("no scrub rewrite to take the phase from");
      return;
    end
    phase_edge = longint'(watch.first_edge(phase_word, REQ_SCRUB, upset_edge));

    // Lead from the call to the access start, and the window length
    clear_access(REG_SCRUB_COUNT, 32'h0001_0001, 4'b0101, start_edge, end_edge, call_edge);
    lead = int'(start_edge - call_edge);
    span = int'(end_edge - start_edge);
    $display("scrub: clear access starts %0d edges after the call and spans %0d edges", lead, span);

    runs = 0;
    overlapped = 0;
    lost = 0;
    kept = 0;
    proven = 0;
    for (int pass = 0; pass < 3; pass++) begin
      for (offset = -3; offset <= span + 4; offset++) begin
        word = words[$urandom_range(words.size() - 1)];
        do filler = words[$urandom_range(words.size() - 1)]; while (filler == word);

        // One correction ahead of the race so that the field is not zero
        single_upset(filler, "filler");
        env.wait_adc(4);
        read_counts(corrections_seen, recoveries_seen);
        if (corrections_seen == 0 || recoveries_seen != 0)
          fail($sformatf("offset %0d: SCRUB_COUNT reads %0d corrections and %0d recoveries before the clear",
                         offset, corrections_seen, recoveries_seen));

        // The word's next visit far enough ahead for the upset and the call
        visit = visit_edge(word, edge_now() + longint'(lead) + 8, phase_edge, phase_word);
        while (edge_now() + STORE_WORDS < visit + 2) env.wait_adc(1);
        upset_edge = edge_now();
        word_upset(site_of[word], 32'd0, 32'd0, 32'd1 << $urandom_range(upset_widths[site_of[word]] - 1));
        while (env.conv.next_beat() + longint'(lead) + longint'(offset) < visit) begin
          @(posedge env.adc_vif.clk);
          #1;
        end
        #($urandom_range(10000) * 1ps);
        clear_access(REG_SCRUB_COUNT, 32'h0000_0001, 4'b0001, start_edge, end_edge, call_edge);
        wait_agree(word, 300, cycles);
        env.wait_adc(4);
        counted = watch.first_edge(word, REQ_SCRUB, upset_edge);
        read_counts(corrections_seen, recoveries_seen);
        runs++;
        if (counted < 0) begin
          fail($sformatf("offset %0d: no scrub rewrite of word %0d", offset, word));
          continue;
        end
        if (recoveries_seen != 0)
          fail($sformatf("offset %0d: RECOVERIES %0d after a clear of CORRECTIONS only", offset,
                         recoveries_seen));
        if (corrections_seen > 1)
          fail($sformatf("offset %0d: CORRECTIONS %0d after the clear, a count survived it", offset,
                         corrections_seen));
        else if (counted <= longint'(start_edge) && corrections_seen != 0)
          fail($sformatf("offset %0d: count on edge %0d, clear lands in %0d..%0d, CORRECTIONS %0d, expected 0",
                         offset, counted, start_edge, end_edge, corrections_seen));
        else if (counted > longint'(end_edge) && corrections_seen != 1)
          fail($sformatf("offset %0d: count on edge %0d, clear lands in %0d..%0d, CORRECTIONS %0d, expected 1",
                         offset, counted, start_edge, end_edge, corrections_seen));
        if (counted >= longint'(start_edge) && counted <= longint'(end_edge)) begin
          overlapped++;
          if (corrections_seen == 0) lost++;
          else kept++;
          // K <= end and K >= X leave only K = X
          if (corrections_seen == 0 && counted == longint'(end_edge)) proven++;
        end
        if (env.cfg.verbose)
          $display("scrub: offset %0d: count on edge %0d, clear access %0d..%0d, CORRECTIONS %0d",
                   offset, counted, start_edge, end_edge, corrections_seen);
      end
    end
    $display("scrub: %0d clears, %0d with the count inside the access: count lost %0d, kept %0d, same edge proven %0d",
             runs, overlapped, lost, kept, proven);
    if (lost == 0 || kept == 0)
      fail("the counts never met both sides of the clear's landing edge; stimulus error");
    if (watch.stale != 0) fail($sformatf("%0d stale scrub rewrites", watch.stale));
    stream_tb_finish(env);
  endtask

  // A new over-range of sub-converter k sampled on edge s and a clear of OVR_CAPTURE bit k landing
  // on edge K. The capture edge is s or later, so an s after the access must leave the bit set.
  // Inside the access either outcome is allowed, and within one pass the bit must follow s: once
  // kept at one offset it is kept at every later one.
  task automatic run_ovr_clear_race();
    longint unsigned start_edge;
    longint unsigned end_edge;
    longint unsigned call_edge;
    longint unsigned sample_edge;
    longint unsigned preset_edge;
    int lead;
    int span;
    int first_kept[2];
    int unsigned sub;
    int unsigned inside_kept;
    int unsigned inside_cleared;
    bit [31:0] value;

    setup();
    lead = 0;
    span = 0;
    inside_kept = 0;
    inside_cleared = 0;
    for (int pass = 0; pass < 2; pass++) begin
      sub = $urandom_range(SUBADCS - 1);
      first_kept[pass] = -100;
      for (int offset = -4; offset <= 24; offset++) begin
        // The bit set well ahead of the race
        preset_edge = env.conv.next_beat() + 4;
        env.conv.force_over_range[preset_edge] = LANES'(1) << (sub + SUBADCS * $urandom_range(3));
        env.wait_adc(24);
        lms_tb_read(env, REG_OVR_CAPTURE, value);
        if (value != (32'd1 << sub))
          fail($sformatf("pass %0d offset %0d: OVR_CAPTURE 0x%08h before the clear, expected 0x%08h",
                         pass, offset, value, 32'd1 << sub));

        // The new over-range placed from the call edge, then the clear
        call_edge = env.conv.next_beat() + 8;
        sample_edge = call_edge + longint'(lead) + longint'(offset);
        env.conv.force_over_range[sample_edge] = LANES'(1) << (sub + SUBADCS * $urandom_range(3));
        while (env.conv.next_beat() < call_edge) begin
          @(posedge env.adc_vif.clk);
          #1;
        end
        #($urandom_range(10000) * 1ps);
        clear_access(REG_OVR_CAPTURE, 32'd1 << sub, 4'b0001, start_edge, end_edge, call_edge);
        if (pass == 0 && offset == -4) begin
          lead = int'(start_edge - call_edge);
          span = int'(end_edge - start_edge);
          $display("scrub: clear access starts %0d edges after the call and spans %0d edges", lead,
                   span);
        end
        env.wait_adc(24);
        lms_tb_read(env, REG_OVR_CAPTURE, value);
        if (env.cfg.verbose)
          $display("scrub: pass %0d offset %0d: over-range on edge %0d, clear access %0d..%0d, OVR_CAPTURE 0x%08h",
                   pass, offset, sample_edge, start_edge, end_edge, value);

        if ((value & ~(32'd1 << sub)) != 0)
          fail($sformatf("pass %0d offset %0d: OVR_CAPTURE 0x%08h, only bit %0d can be set", pass,
                         offset, value, sub));
        if (sample_edge > end_edge && !value[sub])
          fail($sformatf("pass %0d offset %0d: over-range sampled on edge %0d after the access %0d..%0d, OVR_CAPTURE bit %0d clear",
                         pass, offset, sample_edge, start_edge, end_edge, sub));
        if (value[sub] && first_kept[pass] == -100) first_kept[pass] = offset;
        else if (!value[sub] && first_kept[pass] != -100)
          fail($sformatf("pass %0d offset %0d: OVR_CAPTURE bit %0d cleared, though it was kept at offset %0d",
                         pass, offset, sub, first_kept[pass]));
        if (sample_edge >= start_edge && sample_edge <= end_edge) begin
          if (value[sub]) inside_kept++;
          else inside_cleared++;
        end

        // Clean bits for the next preset
        env.conv.force_over_range.delete();
        clear_access(REG_OVR_CAPTURE, 32'hF, 4'b0001, start_edge, end_edge, call_edge);
        env.wait_adc(8);
      end
      if (first_kept[pass] == -100) fail($sformatf("pass %0d: OVR_CAPTURE bit never survived the clear", pass));
    end
    $display("scrub: over-range sampled inside the clear access: bit kept %0d, cleared %0d; first kept at offsets %0d and %0d",
             inside_kept, inside_cleared, first_kept[0], first_kept[1]);
    if (first_kept[0] == -4 || first_kept[1] == -4)
      fail("the bit was kept at the earliest offset; the sweep does not reach before the landing edge");
    stream_tb_finish(env);
  endtask
endclass

task automatic scrub_run_test(string name, elb_env env, output bit known);
  scrub_test test;
  known = 1'b1;
  test  = new(env);
  case (name)
    "scrub_single": test.run_single();
    "scrub_three_way": test.run_three_way();
    "scrub_count_clear": test.run_count_clear();
    "scrub_own_state": test.run_own_state();
    "scrub_collide_apb": test.run_collide_apb();
    "scrub_collide_lms": test.run_collide_lms();
    "scrub_collide_recovery": test.run_collide_recovery();
    "scrub_adc_reset": test.run_adc_reset();
    "scrub_recovery_apb": test.run_recovery_meets_apb();
    "scrub_three_way_config": test.run_three_way_config();
    "scrub_recovery_step": test.run_recovery_meets_step();
    "scrub_count_reads": test.run_count_reads();
    "scrub_count_clear_race": test.run_count_clear_race();
    "ovr_capture_clear_race": test.run_ovr_clear_race();
    default: known = 1'b0;
  endcase
endtask

// Upset injection: one flop of one copy of protected state, forced for one cycle
//
// This file is read twice. Inside elb_tb_pkg it gives the site registry and the tests.
// At file scope, with ELB_UPSET_TAPS defined, it gives tap modules bound into every
// elb_tmr_reg, every store word (elb_tmr_word), every synchronizer and every reset
// synchronizer. Each tap registers its own path, so a test picks its targets by path
// without a table of instance names.

`ifdef ELB_UPSET_TAPS

module elb_upset_tmr_tap #(
    parameter int unsigned WIDTH = 1
) (
    input logic clk
);
  import elb_tb_pkg::*;

  int id;
  logic [WIDTH-1:0] flipped;

  initial id = upset_register($sformatf("%m"), WIDTH, UPSET_TMR);

  // Force just after one edge and release half a cycle later: the copy keeps the flipped
  // value until the next edge, which sees it once and reloads the copy from the vote
  always begin
    @(upset_go);
    if (upset_target == id) begin
      @(posedge clk);
      #1;
      case (upset_copy)
        0: begin
          flipped = u_copy_a.value_q ^ (WIDTH'(1) << upset_bit);
          force u_copy_a.value_q = flipped;
        end
        1: begin
          flipped = u_copy_b.value_q ^ (WIDTH'(1) << upset_bit);
          force u_copy_b.value_q = flipped;
        end
        default: begin
          flipped = u_copy_c.value_q ^ (WIDTH'(1) << upset_bit);
          force u_copy_c.value_q = flipped;
        end
      endcase
      @(negedge clk);
      case (upset_copy)
        0: release u_copy_a.value_q;
        1: release u_copy_b.value_q;
        default: release u_copy_c.value_q;
      endcase
      upset_done++;
    end
  end
endmodule

// Store word upset: each copy's value_q is forced to its value XOR a mask, or to a given
// value, for one clock. A store word holds its copies, so the flip stays until a write or
// the scrubber repairs it. The copies are published for the scrub checks.
module elb_upset_word_tap #(
    parameter int unsigned WIDTH = 1
) (
    input logic clk
);
  import elb_tb_pkg::*;

  int id;
  bit ready;
  logic [WIDTH-1:0] next_a;
  logic [WIDTH-1:0] next_b;
  logic [WIDTH-1:0] next_c;

  initial begin
    id = upset_register($sformatf("%m"), WIDTH, UPSET_WORD);
    ready = 1'b1;
  end

  always @(u_copy_a.value_q, u_copy_b.value_q, u_copy_c.value_q, ready) begin
    if (ready) begin
      upset_word_copy_a[id] = 32'(u_copy_a.value_q);
      upset_word_copy_b[id] = 32'(u_copy_b.value_q);
      upset_word_copy_c[id] = 32'(u_copy_c.value_q);
    end
  end

  always begin
    @(upset_go);
    if (upset_target == id) begin
      @(posedge clk);
      #1;
      next_a = word_upset_force[0] ? WIDTH'(word_upset_value[0]) :
          u_copy_a.value_q ^ WIDTH'(word_upset_xor[0]);
      next_b = word_upset_force[1] ? WIDTH'(word_upset_value[1]) :
          u_copy_b.value_q ^ WIDTH'(word_upset_xor[1]);
      next_c = word_upset_force[2] ? WIDTH'(word_upset_value[2]) :
          u_copy_c.value_q ^ WIDTH'(word_upset_xor[2]);
      force u_copy_a.value_q = next_a;
      force u_copy_b.value_q = next_b;
      force u_copy_c.value_q = next_c;
      @(negedge clk);
      release u_copy_a.value_q;
      release u_copy_b.value_q;
      release u_copy_c.value_q;
      upset_done++;
    end
  end
endmodule

module elb_upset_reset_tap (
    input logic clk
);
  import elb_tb_pkg::*;

  int id;

  initial id = upset_register($sformatf("%m"), 1, UPSET_RESET_SYNC);

  // One synchronizer copy drops its reset output until the next edge
  always begin
    @(upset_go);
    if (upset_target == id) begin
      @(posedge clk);
      #1;
      case (upset_copy)
        0: force gen_copy[0].u_sync.sync_q = 1'b0;
        1: force gen_copy[1].u_sync.sync_q = 1'b0;
        default: force gen_copy[2].u_sync.sync_q = 1'b0;
      endcase
      @(negedge clk);
      case (upset_copy)
        0: release gen_copy[0].u_sync.sync_q;
        1: release gen_copy[1].u_sync.sync_q;
        default: release gen_copy[2].u_sync.sync_q;
      endcase
      upset_done++;
    end
  end
endmodule

// Crossing synchronizer upset: one bit of meta_q (copy 0) or sync_q (copy 1) inverted for
// one cycle. The bit's value before the flip is left in upset_old_bit, and a flop that
// did not hold the flipped value counts in upset_missed.
module elb_upset_sync_tap #(
    parameter int unsigned WIDTH = 1
) (
    input logic clk
);
  import elb_tb_pkg::*;

  int id;
  logic [WIDTH-1:0] flipped;

  initial id = upset_register($sformatf("%m"), WIDTH, UPSET_SYNC);

  always begin
    @(upset_go);
    if (upset_target == id) begin
      @(posedge clk);
      #1;
      if (upset_copy == 0) begin
        upset_old_bit = elb_sync.meta_q[upset_bit];
        flipped = elb_sync.meta_q ^ (WIDTH'(1) << upset_bit);
        force elb_sync.meta_q = flipped;
      end else begin
        upset_old_bit = elb_sync.sync_q[upset_bit];
        flipped = elb_sync.sync_q ^ (WIDTH'(1) << upset_bit);
        force elb_sync.sync_q = flipped;
      end
      @(negedge clk);
      if ((upset_copy == 0 ? elb_sync.meta_q : elb_sync.sync_q) !== flipped) upset_missed++;
      if (upset_copy == 0) release elb_sync.meta_q;
      else release elb_sync.sync_q;
      upset_done++;
    end
  end
endmodule

// Converter clock stop for the underflow test: the clock is forced low just after a
// falling edge, so no edge is shortened, and runs on from the generator when released
module stream_tb_adc_clock_tap;
  import elb_tb_pkg::*;

  always begin
    @(stream_tb_clock_change);
    if (stream_tb_clock_stop) begin
      @(negedge tb_elb_tiadc.adc_clk);
      #1;
      force tb_elb_tiadc.adc_clk = 1'b0;
    end else begin
      release tb_elb_tiadc.adc_clk;
    end
    stream_tb_clock_changes++;
  end
endmodule

bind elb_tmr_reg elb_upset_tmr_tap #(.WIDTH(WIDTH)) u_upset_tap (.clk(clk));
bind elb_tmr_word elb_upset_word_tap #(.WIDTH(WIDTH)) u_upset_word_tap (.clk(clk));
bind elb_reset_sync elb_upset_reset_tap u_upset_tap (.clk(clk));
bind elb_sync elb_upset_sync_tap #(.WIDTH(WIDTH)) u_upset_sync_tap (.clk(clk));
bind tb_elb_tiadc stream_tb_adc_clock_tap u_stream_tb_adc_clock_tap ();

`else

typedef enum int {
  UPSET_TMR,
  UPSET_RESET_SYNC,
  UPSET_SYNC,
  UPSET_WORD
} upset_kind_e;

// Site registry, filled by the taps at time zero
string upset_paths[$];
int unsigned upset_widths[$];
upset_kind_e upset_kinds[$];

// One request at a time
int upset_target = -1;
int unsigned upset_copy;
int unsigned upset_bit;
int unsigned upset_done;
logic upset_old_bit;
int unsigned upset_missed;
event upset_go;

// Store words: per-copy flip masks or forced values of the next request, and every word's
// copies as they stand, by site
bit [31:0] word_upset_xor[3];
bit word_upset_force[3];
bit [31:0] word_upset_value[3];
bit [31:0] upset_word_copy_a[int];
bit [31:0] upset_word_copy_b[int];
bit [31:0] upset_word_copy_c[int];

function automatic int upset_register(string path, int unsigned width, upset_kind_e kind);
  upset_paths.push_back(path);
  upset_widths.push_back(width);
  upset_kinds.push_back(kind);
  return upset_paths.size() - 1;
endfunction

// Forces one bit of one copy of a site for one cycle of its clock and waits for it
task automatic upset_inject(int site, int unsigned copy, int unsigned bit_index);
  int unsigned count_before;
  count_before = upset_done;
  upset_target = site;
  upset_copy = copy;
  upset_bit = bit_index % upset_widths[site];
  ->upset_go;
  // Both clocks run well under 100 ns a cycle
  for (int unsigned wait_steps = 0; wait_steps < 100 && upset_done == count_before; wait_steps++)
    #5ns;
  upset_target = -1;
endtask

// One request to a store word tap: each copy flipped by its mask (all-zero leaves it)
task automatic word_upset(int site, bit [31:0] xor_a, bit [31:0] xor_b, bit [31:0] xor_c);
  int unsigned count_before;
  word_upset_xor = '{xor_a, xor_b, xor_c};
  word_upset_force = '{1'b0, 1'b0, 1'b0};
  count_before = upset_done;
  upset_target = site;
  ->upset_go;
  for (int unsigned wait_steps = 0; wait_steps < 100 && upset_done == count_before; wait_steps++)
    #5ns;
  upset_target = -1;
endtask

// All three copies of a store word set to one value, so the scrubber sees no disagreement
task automatic word_force_all(int site, bit [31:0] value);
  int unsigned count_before;
  word_upset_xor = '{32'd0, 32'd0, 32'd0};
  word_upset_force = '{1'b1, 1'b1, 1'b1};
  word_upset_value = '{value, value, value};
  count_before = upset_done;
  upset_target = site;
  ->upset_go;
  for (int unsigned wait_steps = 0; wait_steps < 100 && upset_done == count_before; wait_steps++)
    #5ns;
  upset_target = -1;
  word_upset_force = '{1'b0, 1'b0, 1'b0};
endtask

function automatic bit stream_tb_contains(string text, string word);
  if (word.len() == 0) return 1'b1;
  for (int i = 0; i + word.len() <= text.len(); i++)
  if (text.substr(i, i + word.len() - 1) == word) return 1'b1;
  return 1'b0;
endfunction

// Sites whose path contains every given word, in path order
function automatic void upset_find(upset_kind_e kind, string words[$], ref int sites[$]);
  bit ok;
  sites.delete();
  foreach (upset_paths[i]) begin
    if (upset_kinds[i] != kind) continue;
    ok = 1'b1;
    foreach (words[w]) if (!stream_tb_contains(upset_paths[i], words[w])) ok = 1'b0;
    if (ok) sites.push_back(i);
  end
endfunction

// Site of store word i, or -1 where the variant has no such word
function automatic int upset_store_site(int unsigned word);
  int sites[$];
  string words[$];
  words = '{"u_store.", $sformatf("gen_word[%0d].", word)};
  upset_find(UPSET_WORD, words, sites);
  return sites.size() == 1 ? sites[0] : -1;
endfunction

function automatic int unsigned upset_site_width(int site);
  return upset_widths[site];
endfunction

// The three copies of a store word's site are equal
function automatic bit upset_word_agrees(int site);
  return upset_word_copy_a[site] == upset_word_copy_b[site] &&
      upset_word_copy_b[site] == upset_word_copy_c[site];
endfunction

// Bitwise vote of a store word's three copies as they stand
function automatic bit [31:0] upset_word_vote(int site);
  bit [31:0] a;
  bit [31:0] b;
  bit [31:0] c;
  if (site < 0 || !upset_word_copy_a.exists(site)) return '0;
  a = upset_word_copy_a[site];
  b = upset_word_copy_b[site];
  c = upset_word_copy_c[site];
  return (a & b) | (a & c) | (b & c);
endfunction


// Converter and system registers that an upset must not change
task automatic upset_snapshot(elb_env env, ref bit [31:0] values[$]);
  bit [31:0] value;
  bit [APB_ADDR_W-1:0] addr;
  values.delete();
  for (int unsigned k = 0; k < 4; k++) begin
    stream_tb_read(env, REG_GAIN0 + APB_ADDR_W'(4 * k), value);
    values.push_back(value);
    stream_tb_read(env, REG_OFFSET0 + APB_ADDR_W'(4 * k), value);
    values.push_back(value);
  end
  stream_tb_read(env, REG_FRAME_CFG, value);
  values.push_back(value);
  stream_tb_read(env, REG_DROP_COUNT, value);
  values.push_back(value);
  stream_tb_read(env, REG_ALARM, value);
  values.push_back(value);
  stream_tb_read(env, REG_ALARM_MASK, value);
  values.push_back(value);
endtask

// Every registered site once, one random copy and bit each, spaced so each upset is
// repaired before the next, with the stream at full rate so any lost block shows
task automatic upset_sweep(elb_env env, upset_kind_e kind, string words[$], int unsigned limit);
  int sites[$];
  bit [31:0] values_before[$];
  bit [31:0] values_after[$];
  int unsigned done;
  int unsigned applied;

  stream_tb_setup(env, 8, 3);
  env.sb.drops_forbidden = 1'b1;
  stream_tb_ready(env, 100);
  void'(stream_tb_start_train(env, 24));
  stream_tb_wait_lock(env, 300);
  env.wait_adc(200);
  upset_snapshot(env, values_before);

  upset_find(kind, words, sites);
  // Every copy of each reset synchronizer, one at a time
  if (kind == UPSET_RESET_SYNC) begin
    int base[$];
    base = sites;
    sites.delete();
    foreach (base[i]) repeat (3) sites.push_back(base[i]);
  end
  $display("stream: %0d upset sites registered, %0d selected", upset_paths.size(), sites.size());
  if ($test$plusargs("UPSET_LIST"))
    foreach (sites[i])
      $display("stream: site %s width %0d", upset_paths[sites[i]], upset_widths[sites[i]]);
  if (sites.size() == 0) env.fail("stream: no upset site matches; the taps are not bound");
  if (kind != UPSET_RESET_SYNC) sites.shuffle();
  done = 0;
  foreach (sites[i]) begin
    if (done >= limit) break;
    applied = upset_done;
    upset_inject(sites[i], (kind == UPSET_RESET_SYNC) ? done % 3 : $urandom_range(2), $urandom);
    if (upset_done == applied)
      env.fail($sformatf("stream: upset of %s not applied", upset_paths[sites[i]]));
    if (kind == UPSET_RESET_SYNC)
      $display("stream: upset %0d: %s copy %0d", done, upset_paths[sites[i]], upset_copy);
    env.wait_adc((kind == UPSET_RESET_SYNC) ? 200 : 3 + $urandom_range(5));
    done++;
  end
  $display("stream: %0d upsets injected", done);

  env.wait_adc(200);
  upset_snapshot(env, values_after);
  foreach (values_before[i]) begin
    if (values_after[i] !== values_before[i])
      env.fail($sformatf(
               "stream: register %0d read 0x%08h before the upsets, 0x%08h after",
               i,
               values_before[i],
               values_after[i]
               ));
  end
  stream_tb_finish(env);
  if (env.frame_model.frame_alarms != 1 || env.frame_model.lock_beats.size() != 1)
    env.fail("stream: the framing model saw lock changes; stimulus error");
endtask

typedef class elb_regs_test;

// Register traffic through the bridge and mailbox while the synchronizers take upsets:
// random reads and writes of the converter-side registers, each checked against the model
task automatic upset_register_traffic(elb_regs_test regs, ref bit running,
                                      output int unsigned accesses);
  elb_reg_info_t targets[$];
  elb_reg_info_t info;
  bit [31:0] data;
  bit [3:0] strb;
  accesses = 0;
  foreach (regs.model.regs[i]) begin
    info = regs.model.regs[i];
    if (info.conv_side && !info.volatile_value) targets.push_back(info);
  end
  while (running) begin
    info = targets[$urandom_range(targets.size() - 1)];
    // FRAME_CFG is only read, so the framing stays put
    if (info.name == "FRAME_CFG" || $urandom_range(2) == 0) begin
      regs.read_check(regs.alias_of(info.addr));
    end else begin
      regs.pick_write(info, data, strb);
      regs.write_check(regs.alias_of(info.addr), data, strb);
      regs.read_check(regs.alias_of(info.addr));
      accesses++;
    end
    accesses++;
    regs.sys_cycles($urandom_range(6));
  end
endtask

// Every elb_sync instance takes many single-bit upsets in meta_q or sync_q, spread over a
// run at full input rate with random backpressure and register traffic
task automatic upset_sync_copies(elb_env env);
  elb_regs_test regs;
  int sites[$];
  int plan[$];
  int unsigned hits[int];
  int unsigned per_site;
  int unsigned pointer_sites;
  int unsigned pointer_rises;
  int unsigned pointer_falls;
  int unsigned applied;
  int unsigned accesses;
  int unsigned len;
  int unsigned blocks;
  bit running;
  bit [31:0] value;
  int setting;
  string none[$];

  per_site = 24;
  if ($value$plusargs("UPSET_PER_SITE=%d", setting)) per_site = setting;
  len = $urandom_range(BLOCK_LEN_MAX, 4);
  blocks = $urandom_range(4, 1);
  $display("upset: L %0d, M %0d, %0d upsets per synchronizer", len, blocks, per_site);

  // Full rate, and the reader keeps ahead of the writer on average, so nothing may drop
  stream_tb_setup(env, len, blocks);
  env.sb.drops_forbidden = 1'b1;
  stream_tb_ready(env, $urandom_range(96, 90));
  regs = new(env);
  regs.start_sampler();
  regs.model.conv_linked();
  regs.model.apply_write(REG_FRAME_CFG, elb_frame_model::cfg_pack(len, blocks), 4'hF);
  void'(stream_tb_start_train(env, len * blocks));
  stream_tb_wait_lock(env, 8 * len * blocks + 64);
  env.wait_adc(200);
  stream_tb_check_alarms(env, 1'b0, 1'b0, "before the upsets");
  regs.irq_allowed = 1'b0;

  upset_find(UPSET_SYNC, none, sites);
  $display("upset: %0d upset sites registered, %0d synchronizers", upset_paths.size(),
           sites.size());
  if (sites.size() == 0) env.fail("upset: no elb_sync instance found; the taps are not bound");
  pointer_sites = 0;
  foreach (sites[i]) begin
    hits[sites[i]] = 0;
    if (upset_widths[sites[i]] == FIFO_PTR_W) pointer_sites++;
    if ($test$plusargs("UPSET_LIST"))
      $display("upset: site %s width %0d", upset_paths[sites[i]], upset_widths[sites[i]]);
    repeat (per_site) plan.push_back(sites[i]);
  end
  if (sites.size() != 0 && pointer_sites == 0)
    env.fail("upset: no synchronizer of pointer width found");
  plan.shuffle();

  // Upsets and register traffic side by side. Each upset has left every flop before the
  // next one starts, so two copies of one signal are never wrong together.
  pointer_rises = 0;
  pointer_falls = 0;
  upset_missed = 0;
  running = 1'b1;
  fork
    begin
      foreach (plan[i]) begin
        applied = upset_done;
        upset_inject(plan[i], $urandom_range(1), $urandom);
        if (upset_done == applied) begin
          env.fail($sformatf("upset: upset of %s not applied", upset_paths[plan[i]]));
        end else begin
          hits[plan[i]]++;
          if (upset_widths[plan[i]] == FIFO_PTR_W) begin
            if (upset_old_bit === 1'b0) pointer_rises++;
            else if (upset_old_bit === 1'b1) pointer_falls++;
          end
        end
        env.wait_adc(4 + $urandom_range(6));
      end
      running = 1'b0;
    end
    upset_register_traffic(regs, running, accesses);
  join
  $display("upset: %0d upsets, on the pointers %0d from 0 to 1 and %0d from 1 to 0, %0d register accesses",
           plan.size(), pointer_rises, pointer_falls, accesses);

  foreach (sites[i]) begin
    if (hits[sites[i]] == 0)
      env.fail($sformatf("upset: no upset landed in %s", upset_paths[sites[i]]));
  end
  if (pointer_sites != 0 && (pointer_rises == 0 || pointer_falls == 0))
    env.fail("upset: the pointer synchronizers did not see both flip directions");
  if (upset_missed != 0) env.fail($sformatf("upset: %0d forced flops did not hold the flip", upset_missed));
  if (accesses == 0) env.fail("upset: no register access during the upsets");

  // Registers and alarms after the upsets, then the stream against the model
  env.wait_adc(200);
  foreach (regs.model.regs[i]) begin
    if (regs.model.regs[i].conv_side && !regs.model.regs[i].volatile_value)
      regs.read_check(regs.model.regs[i].addr, {"after the upsets ", regs.model.regs[i].name});
  end
  stream_tb_read(env, REG_ALARM_MASK, value);
  if (value !== regs.model.get("ALARM_MASK"))
    env.fail($sformatf("upset: ALARM_MASK 0x%08h after the upsets", value));
  stream_tb_check_alarms(env, 1'b0, 1'b0, "after the upsets");
  regs.check_irq("after the upsets ");
  regs.irq_allowed = 1'b1;
  stream_tb_finish(env);
  if (env.frame_model.frame_alarms != 1 || env.frame_model.lock_beats.size() != 1)
    env.fail("upset: the framing model saw lock changes; stimulus error");
  if (env.frame_model.accepted_blocks < 20)
    env.fail($sformatf("upset: only %0d blocks on the stream", env.frame_model.accepted_blocks));
endtask

// Single upsets in one copy of the loop words (DWELL_CFG, CHANGE_CFG, CENTRE_CFG) and of every
// estimator register, while the loops climb their gears: no step and no output sample changes.
// A store word keeps its flipped copy until the scrubber repairs it, so those upsets are spaced
// by more than one scrub pass.
task automatic upset_loop_words(elb_env env);
  int sites[$];
  int word_sites[$];
  string words[$];
  int unsigned applied;
  int unsigned done;
  int unsigned copy;
  bit [31:0] flip;

  env.conv.randomize_mismatch(0.01, 16.0, 0.004, 0.5);
  lms_tb_setup(env);
  lms_tb_short_ladder(env, 2, 4, 64, 40);
  lms_tb_write(env, REG_LOOP_CTRL, lms_tb_ctrl(lms_tb_all_types(env)));
  lms_tb_wait_windows(env, LOOP_OFFSET, 12, 40 * VOTE_WINDOW);

  foreach (upset_paths[i]) begin
    if (upset_kinds[i] != UPSET_WORD) continue;
    if (stream_tb_contains(upset_paths[i], $sformatf("gen_word[%0d]", TB_WORD_DWELL_CFG)) ||
        stream_tb_contains(upset_paths[i], $sformatf("gen_word[%0d]", TB_WORD_CHANGE_CFG)) ||
        stream_tb_contains(upset_paths[i], $sformatf("gen_word[%0d]", TB_WORD_CENTRE_CFG)))
      word_sites.push_back(i);
  end
  $display("upset: %0d loop word sites", word_sites.size());
  if (word_sites.size() != 3) env.fail($sformatf("upset: %0d of the 3 loop words found in the store",
                                                 word_sites.size()));
  done = 0;
  for (int unsigned pass = 0; pass < 4; pass++) begin
    foreach (word_sites[i]) begin
      copy = $urandom_range(2);
      flip = 32'h1 << ($urandom % upset_widths[word_sites[i]]);
      applied = upset_done;
      word_upset(word_sites[i], copy == 0 ? flip : 32'h0, copy == 1 ? flip : 32'h0,
                 copy == 2 ? flip : 32'h0);
      if (upset_done == applied)
        env.fail($sformatf("upset: upset of %s not applied", upset_paths[word_sites[i]]));
      done++;
      env.wait_adc(300 + $urandom_range(200));
    end
  end

  words.push_back("u_lms");
  upset_find(UPSET_TMR, words, sites);
  $display("upset: %0d estimator registers", sites.size());
  if (sites.size() == 0) env.fail("upset: no protected register below u_lms");
  for (int unsigned pass = 0; pass < 2; pass++) begin
    sites.shuffle();
    foreach (sites[i]) begin
      applied = upset_done;
      upset_inject(sites[i], $urandom_range(2), $urandom);
      if (upset_done == applied)
        env.fail($sformatf("upset: upset of %s not applied", upset_paths[sites[i]]));
      done++;
      env.wait_adc(3 + $urandom_range(12));
    end
  end
  $display("upset: %0d upsets over %0d offset windows, %0d gear changes", done,
           env.lms_model.windows[LOOP_OFFSET], env.lms_model.gear_events.size());
  lms_tb_wait_windows(env, LOOP_OFFSET, 2);
  lms_tb_check_registers(env, "after the upsets");
  lms_tb_finish(env);
endtask

// Single upsets in one copy of each protected register of the third estimator design and of the
// break mark: the ALPHA_CFG word (with the alpha term in use), every estimator register (s_0's
// loop state among them, in GOS) and every register of the FIFO sides, where the break flag and
// the tags sit, the latter while a stall refuses blocks. No step, no output sample and no break
// mark changes.
task automatic upset_skew_words(elb_env env);
  int sites[$];
  int word_sites[$];
  string words[$];
  int unsigned applied;
  int unsigned done;
  int unsigned copy;
  bit [31:0] flip;
  bit running;

  env.conv.randomize_mismatch(0.01, 16.0, 0.004, 0.5);
  lms_tb_setup(env);
  env.sb.drops_forbidden = 1'b0;
  lms_tb_short_ladder(env, 2, 4, 64, 40);
  // alpha = 2^-1 + 2^-2 - 2^-4
  lms_tb_write(env, TB_REG_ALPHA_CFG, 32'h00C4_8281);
  lms_tb_write(env, REG_LOOP_CTRL, lms_tb_ctrl(lms_tb_all_types(env)));
  lms_tb_wait_windows(env, LOOP_OFFSET, 8, 40 * VOTE_WINDOW);

  foreach (upset_paths[i])
    if (upset_kinds[i] == UPSET_WORD &&
        stream_tb_contains(upset_paths[i], $sformatf("gen_word[%0d]", TB_WORD_ALPHA_CFG)))
      word_sites.push_back(i);
  if (word_sites.size() != 1)
    env.fail($sformatf("upset: %0d ALPHA_CFG words found in the store", word_sites.size()));
  done = 0;
  foreach (word_sites[i]) begin
    for (int unsigned round = 0; round < 6; round++) begin
      copy = $urandom_range(2);
      flip = 32'h1 << ($urandom % upset_widths[word_sites[i]]);
      applied = upset_done;
      word_upset(word_sites[i], copy == 0 ? flip : 32'h0, copy == 1 ? flip : 32'h0,
                 copy == 2 ? flip : 32'h0);
      if (upset_done == applied)
        env.fail($sformatf("upset: upset of %s not applied", upset_paths[word_sites[i]]));
      done++;
      env.wait_adc(300 + $urandom_range(200));
    end
  end

  words.push_back("u_lms");
  upset_find(UPSET_TMR, words, sites);
  $display("upset: %0d estimator registers", sites.size());
  if (sites.size() == 0) env.fail("upset: no protected register below u_lms");
  for (int unsigned pass = 0; pass < 2; pass++) begin
    sites.shuffle();
    foreach (sites[i]) begin
      applied = upset_done;
      upset_inject(sites[i], $urandom_range(2), $urandom);
      if (upset_done == applied)
        env.fail($sformatf("upset: upset of %s not applied", upset_paths[sites[i]]));
      done++;
      env.wait_adc(3 + $urandom_range(12));
    end
  end

  // The FIFO sides while tready stalls and blocks are refused, so the break flag is set
  words.delete();
  words.push_back("fifo");
  upset_find(UPSET_TMR, words, sites);
  $display("upset: %0d FIFO registers", sites.size());
  if (sites.size() == 0) env.fail("upset: no protected register of the FIFO sides");
  running = 1'b1;
  fork
    while (running) begin
      stream_tb_ready(env, 0);
      env.wait_sys(1200 + $urandom_range(600));
      stream_tb_ready(env, 100);
      env.wait_sys(1500 + $urandom_range(600));
    end
  join_none
  for (int unsigned pass = 0; pass < 3; pass++) begin
    sites.shuffle();
    foreach (sites[i]) begin
      applied = upset_done;
      upset_inject(sites[i], $urandom_range(2), $urandom);
      if (upset_done == applied)
        env.fail($sformatf("upset: upset of %s not applied", upset_paths[sites[i]]));
      done++;
      env.wait_adc(5 + $urandom_range(20));
    end
  end
  running = 1'b0;
  env.wait_sys(2200);
  stream_tb_ready(env, 100);
  $display("upset: %0d upsets over %0d offset windows, %0d skew windows, %0d frames refused, %0d break marks",
           done, env.lms_model.windows[LOOP_OFFSET], env.lms_model.windows[LOOP_SKEW],
           env.frame_model.skipped_frames, env.sb.marks_expected);
  if (env.frame_model.skipped_frames == 0) env.fail("upset: the stalls refused no block; stimulus error");
  lms_tb_wait_windows(env, LOOP_OFFSET, 2);
  lms_tb_check_registers(env, "after the upsets");
  lms_tb_finish(env);
endtask

task automatic upset_run_test(string name, elb_env env, output bit known);
  string none[$];
  known = 1'b1;
  none.delete();
  case (name)
    "upset_tmr_all": upset_sweep(env, UPSET_TMR, none, 100000);
    "upset_reset_sync": upset_sweep(env, UPSET_RESET_SYNC, none, 100000);
    "upset_sync_copies": upset_sync_copies(env);
    "upset_loop_words": upset_loop_words(env);
    "upset_skew_words": upset_skew_words(env);
    default: known = 1'b0;
  endcase
endtask

`endif

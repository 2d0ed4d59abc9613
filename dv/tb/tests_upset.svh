// Upset injection: one flop of one copy of protected state, forced for one cycle
//
// This file is read twice. Inside elb_tb_pkg it gives the site registry and the tests.
// At file scope, with ELB_UPSET_TAPS defined, it gives tap modules bound into every
// elb_tmr_reg and every reset synchronizer. Each tap registers its own path, so a
// test picks its targets by path without a table of instance names.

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

// Converter clock stop for the underflow test: the clock is forced low just after a
// falling edge, so no edge is shortened, and runs on from the generator when released
module strv_adc_clock_tap;
  import elb_tb_pkg::*;

  always begin
    @(strv_clock_change);
    if (strv_clock_stop) begin
      @(negedge tb_elb_tiadc.adc_clk);
      #1;
      force tb_elb_tiadc.adc_clk = 1'b0;
    end else begin
      release tb_elb_tiadc.adc_clk;
    end
    strv_clock_changes++;
  end
endmodule

bind elb_tmr_reg elb_upset_tmr_tap #(.WIDTH(WIDTH)) u_upset_tap (.clk(clk));
bind elb_reset_sync elb_upset_reset_tap u_upset_tap (.clk(clk));
bind tb_elb_tiadc strv_adc_clock_tap u_strv_adc_clock_tap ();

`else

typedef enum int {
  UPSET_TMR,
  UPSET_RESET_SYNC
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
event upset_go;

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

function automatic bit strv_contains(string text, string word);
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
    foreach (words[w]) if (!strv_contains(upset_paths[i], words[w])) ok = 1'b0;
    if (ok) sites.push_back(i);
  end
endfunction


// Converter and system registers that an upset must not change
task automatic upset_snapshot(elb_env env, ref bit [31:0] values[$]);
  bit [31:0] value;
  bit [APB_ADDR_W-1:0] addr;
  values.delete();
  for (int unsigned k = 0; k < 4; k++) begin
    strv_read(env, REG_GAIN0 + APB_ADDR_W'(4 * k), value);
    values.push_back(value);
    strv_read(env, REG_OFFSET0 + APB_ADDR_W'(4 * k), value);
    values.push_back(value);
  end
  strv_read(env, REG_FRAME_CFG, value);
  values.push_back(value);
  strv_read(env, REG_DROP_COUNT, value);
  values.push_back(value);
  strv_read(env, REG_ALARM, value);
  values.push_back(value);
  strv_read(env, REG_ALARM_MASK, value);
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

  strv_setup(env, 8, 3);
  env.sb.drops_forbidden = 1'b1;
  strv_ready(env, 100);
  void'(strv_start_train(env, 24));
  strv_wait_lock(env, 300);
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
  $display("strv: %0d upset sites registered, %0d selected", upset_paths.size(), sites.size());
  if ($test$plusargs("UPSET_LIST"))
    foreach (sites[i])
      $display("strv: site %s width %0d", upset_paths[sites[i]], upset_widths[sites[i]]);
  if (sites.size() == 0) env.fail("strv: no upset site matches; the taps are not bound");
  if (kind != UPSET_RESET_SYNC) sites.shuffle();
  done = 0;
  foreach (sites[i]) begin
    if (done >= limit) break;
    applied = upset_done;
    upset_inject(sites[i], (kind == UPSET_RESET_SYNC) ? done % 3 : $urandom_range(2), $urandom);
    if (upset_done == applied)
      env.fail($sformatf("strv: upset of %s not applied", upset_paths[sites[i]]));
    if (kind == UPSET_RESET_SYNC)
      $display("strv: upset %0d: %s copy %0d", done, upset_paths[sites[i]], upset_copy);
    env.wait_adc((kind == UPSET_RESET_SYNC) ? 200 : 3 + $urandom_range(5));
    done++;
  end
  $display("strv: %0d upsets injected", done);

  env.wait_adc(200);
  upset_snapshot(env, values_after);
  foreach (values_before[i]) begin
    if (values_after[i] !== values_before[i])
      env.fail($sformatf(
               "strv: register %0d read 0x%08h before the upsets, 0x%08h after",
               i,
               values_before[i],
               values_after[i]
               ));
  end
  strv_finish(env);
  if (env.frame_model.frame_alarms != 1 || env.frame_model.lock_beats.size() != 1)
    env.fail("strv: the framing model saw lock changes; stimulus error");
endtask

task automatic upset_run_test(string name, elb_env env, output bit known);
  string none[$];
  known = 1'b1;
  none.delete();
  case (name)
    "upset_tmr_all": upset_sweep(env, UPSET_TMR, none, 100000);
    "upset_reset_sync": upset_sweep(env, UPSET_RESET_SYNC, none, 100000);
    default: known = 1'b0;
  endcase
endtask

`endif

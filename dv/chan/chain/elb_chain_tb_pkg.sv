// Chained bench classes: the link monitor, the end-to-end checks and the tests

`timescale 1ns / 1ps

// The link from Elbeuf-TIADC's stream output to the channelizer's input, driven by the two
// designs only
interface elb_chain_link_if (
    input logic clk
);
  logic                               tvalid;
  logic                               tready;
  logic [   elb_chan_pkg::BEAT_W-1:0] tdata;
  logic [elb_chan_pkg::IN_USER_W-1:0] tuser;
  logic                               tlast;

  clocking mon_cb @(posedge clk);
    default input #1step;
    input tvalid, tready, tdata, tuser, tlast;
  endclocking
endinterface

package elb_chain_tb_pkg;
  import elb_tb_pkg::*;
  import elb_chan_tb_pkg::*;

  typedef struct {
    bit [elb_chan_pkg::BEAT_W-1:0]    data;
    bit [elb_chan_pkg::IN_USER_W-1:0] user;
    bit                               last;
    longint unsigned                  cycle;
  } chain_link_beat_t;

  // Every beat that the channelizer takes from Elbeuf-TIADC, in order. Each one also goes to the
  // channelizer's reference model, in the cycle of the channelizer environment's own count.
  class elb_chain_link;

    virtual elb_chain_link_if vif;
    elb_chan_env chan;

    chain_link_beat_t beats[$];
    int unsigned index_of_cycle[longint unsigned];
    int unsigned marks[$];
    int unsigned block_starts;
    int unsigned protocol_errors;

    local bit started;

    function new(virtual elb_chain_link_if vif, elb_chan_env chan);
      this.vif = vif;
      this.chan = chan;
      block_starts = 0;
      protocol_errors = 0;
      started = 1'b0;
    endfunction

    task run();
      if (started) return;
      started = 1'b1;
      fork
        collect();
      join_none
    endtask

    local task collect();
      chain_link_beat_t beat;
      forever begin
        @(vif.mon_cb);
        if (vif.mon_cb.tvalid !== 1'b1 || vif.mon_cb.tready !== 1'b1) continue;
        beat.data = vif.mon_cb.tdata;
        beat.user = vif.mon_cb.tuser;
        beat.last = vif.mon_cb.tlast;
        // The channelizer environment counts this edge in its own monitor loop, which has run
        // by 1 ns after the edge, so the model takes the beat in the cycle the design took it
        #1;
        beat.cycle = chan.cycle;
        take(beat);
      end
    endtask

    local function void take(chain_link_beat_t beat);
      if (beat.user[elb_chan_pkg::USER_BREAK] && !beat.user[elb_chan_pkg::USER_START]) begin
        protocol_errors++;
        $error("chain: link beat %0d has the break mark without tuser[0]", beats.size());
      end
      if (beat.user[elb_chan_pkg::USER_START]) block_starts++;
      if (beat.user[elb_chan_pkg::USER_BREAK]) marks.push_back(beats.size());
      index_of_cycle[beat.cycle] = beats.size();
      beats.push_back(beat);
      chan.model.accept_beat(beat.cycle, beat.data, beat.user, beat.last);
      chan.last_input_cycle = beat.cycle;
    endfunction

  endclass

  // End-to-end checks across the link
  class elb_chain_check;

    // Beats of history before a group's first beat
    localparam int unsigned HISTORY_BACK =
        elb_chan_pkg::HISTORY_BEATS - elb_chan_pkg::BEATS_PER_FRAME;

    int unsigned errors;
    int unsigned max_reports;

    // Converter beat of every link beat, -1 where Elbeuf-TIADC's scoreboard placed none
    longint conv_of[$];

    // Results
    int unsigned groups_sent;
    int unsigned groups_per_segment[$];
    int first_group_offset[$];
    longint conv_gap[$];

    function new();
      errors = 0;
      max_reports = 20;
      groups_sent = 0;
    endfunction

    function void fail(string text);
      errors++;
      if (errors <= max_reports) $error("chain: %s", text);
      else if (errors == max_reports + 1) $display("chain: further errors not shown");
    endfunction

    // Elbeuf-TIADC's scoreboard has tied every stream block to the converter beat of its first
    // beat. Its blocks, laid end to end, are the beats the link carried.
    function void map_link(elb_env tiadc, elb_chain_link link);
      int unsigned index;
      conv_of.delete();
      index = 0;
      foreach (tiadc.axis.blocks[b]) begin
        elb_axis_block block = tiadc.axis.blocks[b];
        foreach (block.data[j]) begin
          if (index >= link.beats.size()) begin
            fail($sformatf(
                 "Elbeuf-TIADC's monitor holds more beats than the link carried (%0d)",
                 link.beats.size()
                 ));
            return;
          end
          if (block.data[j] != link.beats[index].data)
            fail($sformatf("link beat %0d differs from beat %0d of stream block %0d", index, j, b));
          conv_of.push_back(block.matched ? longint'(block.frame_block.first_beat) + j : -1);
          index++;
        end
      end
      if (tiadc.axis.open_block != null) fail("a stream block was still open after the drain");
      if (index != link.beats.size())
        fail($sformatf(
             "the link carried %0d beats and Elbeuf-TIADC's monitor closed blocks of %0d",
             link.beats.size(),
             index
             ));
    endfunction

    // Every mark opens a segment of the link. A mark must stand on a gap in the converter beats,
    // except for the first, which has nothing before it.
    function void check_marks(elb_env tiadc, elb_chan_env chan, elb_chain_link link,
                              int unsigned expected_marks);
      conv_gap.delete();
      if (link.marks.size() != expected_marks)
        fail(
            $sformatf(
            "%0d break marks on the link, the stimulus gives %0d", link.marks.size(), expected_marks
            ));
      if (link.marks.size() != tiadc.sb.marks_expected)
        fail($sformatf(
             "%0d break marks on the link, Elbeuf-TIADC's scoreboard expected %0d",
             link.marks.size(),
             tiadc.sb.marks_expected
             ));
      if (link.marks.size() == 0 || link.marks[0] != 0)
        fail("the first beat on the link does not carry the break mark");
      foreach (link.marks[m]) begin
        int unsigned k = link.marks[m];
        if (k == 0) continue;
        if (conv_of[k] < 0 || conv_of[k-1] < 0) begin
          fail($sformatf("mark at link beat %0d: converter beats unknown", k));
          conv_gap.push_back(-1);
        end else begin
          conv_gap.push_back(conv_of[k] - conv_of[k-1] - 1);
          if (conv_of[k] <= conv_of[k-1] + 1)
            fail($sformatf(
                 "mark at link beat %0d: converter beat %0d follows %0d with no gap",
                 k,
                 conv_of[k],
                 conv_of[k-1]
                 ));
        end
      end
      if (chan.model.count_events(elb_chan_ref_model::EVENT_BREAK, 0) != link.marks.size())
        fail($sformatf(
             "the channelizer model counted %0d breaks for %0d marks",
             chan.model.count_events(
                 elb_chan_ref_model::EVENT_BREAK, 0
             ),
             link.marks.size()
             ));
    endfunction

    local function int unsigned segment_of(elb_chain_link link, int unsigned k);
      int unsigned segment;
      segment = 0;
      foreach (link.marks[m]) if (link.marks[m] <= k) segment = m;
      return segment;
    endfunction

    // A group sent on a port was formed from 16 link beats and the 14 before its first, which
    // must be 30 consecutive converter beats. With every channel enabled and the ports always
    // ready, a group goes out on both ports or on neither, and the first one after a mark starts
    // one group (16 beats) after the mark.
    function void check_groups(elb_chan_env chan, elb_chain_link link, int unsigned min_groups);
      int unsigned segments;
      groups_sent = 0;
      segments = link.marks.size();
      groups_per_segment.delete();
      first_group_offset.delete();
      for (int unsigned s = 0; s < segments; s++) begin
        groups_per_segment.push_back(0);
        first_group_offset.push_back(-1);
      end

      foreach (chan.model.groups[g]) begin
        elb_chan_group group = chan.model.groups[g];
        bit sent[elb_chan_pkg::PORTS];
        int unsigned k0;
        int unsigned segment;
        longint base;
        for (int n = 0; n < elb_chan_pkg::PORTS; n++)
        sent[n] = chan.scoreboard.fate[n].exists(group.id) &&
            chan.scoreboard.fate[n][group.id] == elb_chan_scoreboard::FATE_SENT;
        if (sent[0] != sent[1])
          fail($sformatf(
               "group %0d (epoch %0d) sent on port %0d only",
               group.number,
               group.epoch,
               sent[0] ? 0 : 1
               ));
        if (!sent[0] && !sent[1]) continue;
        groups_sent++;

        if (!link.index_of_cycle.exists(group.first_cycle)) begin
          fail($sformatf("group %0d: no link beat in cycle %0d", group.number, group.first_cycle));
          continue;
        end
        k0 = link.index_of_cycle[group.first_cycle];
        if (k0 < HISTORY_BACK || k0 + elb_chan_pkg::BEATS_PER_GROUP > conv_of.size()) begin
          fail($sformatf(
               "group %0d at link beat %0d reaches outside the %0d link beats",
               group.number,
               k0,
               conv_of.size()
               ));
          continue;
        end
        base = conv_of[k0-HISTORY_BACK];
        for (int unsigned i = 0; i < HISTORY_BACK + elb_chan_pkg::BEATS_PER_GROUP; i++) begin
          longint seen = conv_of[k0-HISTORY_BACK+i];
          if (base < 0 || seen != base + i) begin
            fail($sformatf(
                 "group %0d at link beat %0d: link beat %0d is converter beat %0d, expected %0d, so the group splices two runs",
                 group.number,
                 k0,
                 k0 - HISTORY_BACK + i,
                 seen,
                 base + i
                 ));
            break;
          end
        end

        segment = segment_of(link, k0);
        if (segment < groups_per_segment.size()) begin
          groups_per_segment[segment]++;
          if (first_group_offset[segment] < 0)
            first_group_offset[segment] = int'(k0) - int'(link.marks[segment]);
        end
      end

      foreach (groups_per_segment[s]) begin
        if (groups_per_segment[s] < min_groups)
          fail($sformatf(
               "%0d groups sent after mark %0d, at least %0d expected",
               groups_per_segment[s],
               s,
               min_groups
               ));
        if (first_group_offset[s] != elb_chan_pkg::BEATS_PER_GROUP)
          fail($sformatf(
               "first group after mark %0d starts %0d link beats after it, expected %0d",
               s,
               first_group_offset[s],
               elb_chan_pkg::BEATS_PER_GROUP
               ));
      end
    endfunction

    // Counters and alarm of the channelizer against the link itself
    task check_registers(elb_chan_env chan, elb_chain_link link);
      bit [31:0] value;
      chan.read(elb_chan_pkg::REG_BREAKS, value);
      if (value != link.marks.size())
        fail($sformatf("BREAKS reads %0d, the link carried %0d marks", value, link.marks.size()));
      chan.read(elb_chan_pkg::REG_ALIGN_ERRORS, value);
      if (value != 0) fail($sformatf("ALIGN_ERRORS reads %0d", value));
      chan.read(elb_chan_pkg::REG_ALARM, value);
      if (value[elb_chan_pkg::ALARM_ALIGN]) fail($sformatf("ALARM.ALIGN set (ALARM 0x%0h)", value));
    endtask

    function string summary(elb_chain_link link);
      string text;
      text = $sformatf("%0d link beats in %0d blocks, marks at link beats", link.beats.size(),
                       link.block_starts);
      foreach (link.marks[m]) text = {text, $sformatf(" %0d", link.marks[m])};
      text = {text, "; converter gaps at the marks"};
      foreach (conv_gap[m]) text = {text, $sformatf(" %0d", conv_gap[m])};
      text = {text, $sformatf("; %0d groups sent, per segment", groups_sent)};
      foreach (groups_per_segment[s]) text = {text, $sformatf(" %0d", groups_per_segment[s])};
      return text;
    endfunction

  endclass

  // Next pulse of the regular train at least `ahead` beats from now
  function automatic longint unsigned chain_next_pulse(elb_env tiadc, longint unsigned ahead);
    longint unsigned from;
    longint unsigned first;
    longint unsigned period;
    from   = tiadc.conv.next_beat() + ahead;
    first  = tiadc.conv.sync_first;
    period = tiadc.conv.sync_period;
    if (from <= first) return first;
    return first + ((from - first + period - 1) / period) * period;
  endfunction

  // Until port 0 has sent the given number of further groups
  task automatic chain_run_groups(elb_env tiadc, elb_chan_env chan, elb_chain_check check,
                                  int unsigned groups, string when);
    int unsigned baseline;
    longint unsigned limit;
    baseline = chan.scoreboard.groups_sent[0];
    limit = tiadc.conv.next_beat() + longint'(groups + 4) * elb_chan_pkg::BEATS_PER_GROUP + 200;
    while (chan.scoreboard.groups_sent[0] < baseline + groups && tiadc.conv.next_beat() < limit)
      tiadc.wait_adc(8);
    if (chan.scoreboard.groups_sent[0] < baseline + groups)
      check.fail(
          $sformatf(
          "%s: %0d of %0d groups sent", when, chan.scoreboard.groups_sent[0] - baseline, groups));
  endtask

  // One frame pulse taken away or moved earlier, so lock is lost at that beat; then relock
  task automatic chain_pulse_fault(elb_env tiadc, elb_chan_env chan, elb_chain_check check,
                                   bit moved, longint unsigned period);
    longint unsigned pulse;
    int unsigned shift;
    int unsigned losses;
    losses = tiadc.frame_model.s.losses;
    pulse  = chain_next_pulse(tiadc, 8 + period);
    if (moved) begin
      shift = $urandom_range(int'(period) - 1, 1);
      tiadc.conv.sync_extra[pulse-shift] = 1'b1;
      $display("chain: pulse of beat %0d moved to beat %0d", pulse, pulse - shift);
    end else begin
      $display("chain: pulse of beat %0d missing", pulse);
    end
    tiadc.conv.sync_suppress[pulse] = 1'b1;
    stream_tb_wait_beat(tiadc, pulse + 2);
    if (tiadc.frame_model.s.losses != losses + 1)
      check.fail($sformatf(
                 "stimulus: the framing model lost lock %0d times at the %s pulse",
                 tiadc.frame_model.s.losses - losses,
                 moved ? "moved" : "missing"
                 ));
    stream_tb_wait_lock(tiadc, 8 * period + 64);
    chain_run_groups(tiadc, chan, check, 6,
                     moved ? "after the moved pulse" : "after the missing pulse");
  endtask

  // Random framing, fixed random coefficients, a multitone or band noise; lock, a missing pulse,
  // relock, a moved pulse, relock, and the end-to-end checks
  task automatic chain_sync_loss(elb_env tiadc, elb_chan_env chan, elb_chain_link link,
                                 elb_chain_check check);
    int unsigned len;
    int unsigned blocks;
    longint unsigned period;
    bit noise;

    len = $urandom_range(elb_pkg::BLOCK_LEN_MAX, 2);
    blocks = $urandom_range(3, 1);
    period = longint'(len) * blocks;
    noise = $urandom_range(1);
    tiadc.conv.randomize_mismatch();
    if (noise) tiadc.conv.set_band_noise();
    else tiadc.conv.set_multitone($urandom_range(12, 3));
    $display("chain: L %0d, M %0d, %s", len, blocks, noise ? "band noise" : "multitone");

    // Both blocks out of reset, then the framing, held coefficients and the block length
    tiadc.frame_model.set_variant(tiadc.cfg.is_gos());
    fork
      tiadc.power_up();
      chan.reset(8);
    join
    chan.wait_ready_after_reset();
    tiadc.cfg.block_len = len;
    tiadc.cfg.blocks_per_frame = blocks;
    if (elb_frame_model::cfg_pack(len, blocks) != elb_pkg::FRAME_CFG_RESET)
      stream_tb_write_frame_cfg_retry(tiadc, len, blocks);
    stream_tb_random_coefs(tiadc);
    chan.write(elb_chan_pkg::REG_BLOCK_LEN, len);
    chan.read_check(elb_chan_pkg::REG_BLOCK_LEN, len, "BLOCK_LEN");

    void'(stream_tb_start_train(tiadc, period));
    stream_tb_wait_lock(tiadc, 8 * period + 64);
    chain_run_groups(tiadc, chan, check, 6, "after lock");

    chain_pulse_fault(tiadc, chan, check, 1'b0, period);
    chain_pulse_fault(tiadc, chan, check, 1'b1, period);

    // Pulses stop, both sides drain, and each block is checked against its own model
    stream_tb_finish(tiadc);
    chan.finish();

    check.map_link(tiadc, link);
    check.check_marks(tiadc, chan, link, 3);
    check.check_groups(chan, link, 4);
    check.check_registers(chan, link);
    $display("chain: %s", check.summary(link));
  endtask

  // Identity coefficients, which a converter reset restores, and frames of 64 beats, which leave
  // room for a reset and the FRAME_CFG write between two pulses. Lock, a converter reset, relock,
  // then a system reset of Elbeuf-TIADC alone, once short and once long by seed.
  task automatic chain_resets(elb_env tiadc, elb_chan_env chan, elb_chain_link link,
                              elb_chain_check check);
    localparam int unsigned LEN = 16;
    localparam int unsigned BLOCKS = 4;
    longint unsigned period;
    bit noise;
    bit long_pulse;

    period = longint'(LEN) * BLOCKS;
    noise = $urandom_range(1);
    long_pulse = $urandom_range(1);
    tiadc.conv.randomize_mismatch();
    if (noise) tiadc.conv.set_band_noise();
    else tiadc.conv.set_multitone($urandom_range(12, 3));
    $display("chain: L %0d, M %0d, %s, %s resets", LEN, BLOCKS, noise ? "band noise" : "multitone",
             long_pulse ? "long" : "short");

    tiadc.frame_model.set_variant(tiadc.cfg.is_gos());
    tiadc.sb.drops_forbidden = 1'b0;
    fork
      tiadc.power_up();
      chan.reset(8);
    join
    chan.wait_ready_after_reset();
    tiadc.cfg.block_len = LEN;
    tiadc.cfg.blocks_per_frame = BLOCKS;
    stream_tb_write_frame_cfg_retry(tiadc, LEN, BLOCKS);
    chan.write(elb_chan_pkg::REG_BLOCK_LEN, LEN);
    chan.read_check(elb_chan_pkg::REG_BLOCK_LEN, LEN, "BLOCK_LEN");

    void'(stream_tb_start_train(tiadc, period));
    stream_tb_wait_lock(tiadc, 8 * period + 64);
    chain_run_groups(tiadc, chan, check, 6, "after lock");

    // Converter reset away from a pulse, then FRAME_CFG again and relock
    stream_tb_wait_pulse_free(tiadc, 0, 20);
    #($urandom_range(6000) * 1ps);
    $display("chain: converter reset at beat %0d", tiadc.conv.next_beat());
    tiadc.set_adc_reset(1'b1);
    if (long_pulse) begin
      tiadc.wait_adc(200);
      #($urandom_range(12000) * 1ps);
    end else begin
      #(12.5ns);
    end
    tiadc.set_adc_reset(1'b0);
    tiadc.wait_sys(50);
    stream_tb_wait_pulse_free(tiadc, 40, 20);
    stream_tb_write_frame_cfg_retry(tiadc, LEN, BLOCKS);
    stream_tb_wait_lock(tiadc, 8 * period + 64);
    chain_run_groups(tiadc, chan, check, 6, "after the converter reset");

    // System reset of Elbeuf-TIADC alone, which keeps lock
    #($urandom_range(10000) * 1ps);
    $display("chain: system reset at beat %0d", tiadc.conv.next_beat());
    tiadc.set_sys_reset(1'b1);
    if (long_pulse) tiadc.wait_sys(200);
    else #(10.417ns);
    @(posedge tiadc.sys_vif.clk);
    #1;
    tiadc.set_sys_reset(1'b0);
    chain_run_groups(tiadc, chan, check, 6, "after the system reset");

    stream_tb_finish(tiadc, 1'b0);
    chan.finish();

    check.map_link(tiadc, link);
    check.check_marks(tiadc, chan, link, 3);
    check.check_groups(chan, link, 4);
    check.check_registers(chan, link);
    $display("chain: %s", check.summary(link));
  endtask

  task automatic chain_run_test(string name, elb_env tiadc, elb_chan_env chan, elb_chain_link link,
                                elb_chain_check check, output bit known);
    known = 1'b1;
    case (name)
      "chain_sync_loss": chain_sync_loss(tiadc, chan, link, check);
      "chain_resets": chain_resets(tiadc, chan, link, check);
      default: known = 1'b0;
    endcase
  endtask

endpackage

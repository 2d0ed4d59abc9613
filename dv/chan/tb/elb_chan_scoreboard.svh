// Scoreboard of both output ports against the reference model: every beat in order, whole
// groups, drops only where no slot could be free, and the fixed latency

// Expected beats of a group under one configuration candidate
class elb_chan_expect;
  elb_chan_config setting;
  elb_chan_beat_t beats[$];
  bit alive;
endclass

class elb_chan_scoreboard;

  typedef enum int {
    FATE_OPEN,
    FATE_SENT,
    FATE_DROPPED,
    FATE_MAYBE_DROPPED,
    FATE_DISCARDED,
    FATE_NOT_ADMITTED
  } fate_e;

  elb_chan_ref_model model;

  // Per port state
  int unsigned     next_index[PORTS];
  elb_chan_group   active[PORTS];
  elb_chan_expect  active_expect[PORTS][$];
  int unsigned     beat_count[PORTS];
  bit              valid_pending[PORTS];
  longint unsigned valid_cycle[PORTS];
  longint unsigned last_ready_low[PORTS];
  longint unsigned previous_done[PORTS];
  fate_e           fate[PORTS][int unsigned];
  longint unsigned done_cycle[PORTS][int unsigned];

  // Results
  int unsigned     errors;
  int unsigned     max_errors_shown;
  longint unsigned beats_checked[PORTS];
  int unsigned     groups_sent[PORTS];
  int unsigned     drops_low[PORTS];
  int unsigned     drops_high[PORTS];
  longint unsigned drop_cycles[PORTS][$];
  bit              drop_certain[PORTS][$];
  int unsigned     latency_checked;
  int              latency_seen_min;
  int              latency_seen_max;
  // Expected latency, the design's constant
  int              latency_ref;

  // Datapath upsets: tdata may differ in groups whose input overlaps an upset. A history bit is
  // read by the frames of the next 14 beats, so it reaches groups that start after it.
  longint unsigned upset_cycles[$];
  longint unsigned upset_history_cycles[$];
  int unsigned     upset_mismatches;
  int unsigned     upset_samples;

  function new(elb_chan_ref_model model);
    this.model = model;
    errors = 0;
    max_errors_shown = 20;
    latency_ref = LATENCY_CYCLES;
    latency_checked = 0;
    latency_seen_min = 1 << 30;
    latency_seen_max = -1;
    upset_mismatches = 0;
    upset_samples = 0;
    flush(0);
  endfunction

  function void error(string text);
    errors++;
    if (errors <= max_errors_shown) $error("scoreboard: %s", text);
    else if (errors == max_errors_shown + 1) $display("scoreboard: further errors not shown");
  endfunction

  // Reset: the model starts over and the outputs in flight are gone
  function void flush(longint unsigned cycle);
    for (int n = 0; n < PORTS; n++) begin
      next_index[n] = 0;
      active[n] = null;
      active_expect[n].delete();
      beat_count[n] = 0;
      valid_pending[n] = 1'b0;
      last_ready_low[n] = cycle;
      previous_done[n] = cycle;
      fate[n].delete();
      done_cycle[n].delete();
      drops_low[n] = 0;
      drops_high[n] = 0;
      drop_cycles[n].delete();
      drop_certain[n].delete();
    end
  endfunction

  function bit port_mask_set(elb_chan_config setting, int unsigned port);
    return setting.mask[PORT_CHANNELS*port+:PORT_CHANNELS] != '0;
  endfunction

  // Slots held at cycle when: definitely (count_low) and possibly (count_high), by the groups
  // first_later the given index
  function void held(int unsigned port, int unsigned first_later, longint unsigned when,
                     output int unsigned count_low, output int unsigned count_high);
    count_low  = 0;
    count_high = 0;
    for (int i = 0; i < first_later; i++) begin
      elb_chan_group group = model.groups[i];
      if (!fate[port].exists(group.id)) continue;
      case (fate[port][group.id])
        // A slot whose last beat is taken in cycle u is free from u + 1
        FATE_SENT, FATE_OPEN: begin
          if (!done_cycle[port].exists(group.id) || done_cycle[port][group.id] >= when) begin
            count_low++;
            count_high++;
          end
        end
        // A discarded slot is free once the first frame after the new anchor has reached the
        // corner turn
        FATE_DISCARDED, FATE_MAYBE_DROPPED: begin
          bit surely = fate[port][group.id] == FATE_DISCARDED;
          if (!group.discard_known || group.discard_cycle + model.admit_lo >= when) begin
            if (surely) count_low++;
            count_high++;
          end else if (group.discard_cycle + model.admit_hi >= when) begin
            count_high++;
          end
        end
        default: ;
      endcase
    end
  endfunction

  function void drop_bounds(int unsigned port, int unsigned index, output bit must_drop,
                            output bit may_drop);
    elb_chan_group group = model.groups[index];
    int unsigned low;
    int unsigned high;
    held(port, index, group.admit_cycle + model.admit_hi, low, high);
    must_drop = low >= SLOTS;
    held(port, index, group.admit_cycle + model.admit_lo, low, high);
    may_drop = high >= SLOTS;
  endfunction

  // Expected beats of a group on a port for each open candidate
  function void expectations(elb_chan_group group, int unsigned port, ref elb_chan_expect list[$]);
    elb_chan_config configs[$];
    list.delete();
    model.candidates(group, configs);
    foreach (configs[i]) begin
      elb_chan_expect item = new();
      item.setting = configs[i];
      item.alive = 1'b1;
      model.group_beats(group, configs[i], port, item.beats);
      list.push_back(item);
    end
  endfunction

  function bit can_send(elb_chan_group group) ;
    return group.number >= 1;
  endfunction

  // Gives the fate of groups that are passed over without beats, up to the group that the next
  // beat must belong to. With final set, every remaining group must be one that may be missing.
  function void pass_over(int unsigned port, longint unsigned cycle, bit final_pass);
    while (next_index[port] < model.groups.size()) begin
      elb_chan_group group = model.groups[next_index[port]];
      elb_chan_expect list[$];
      bit must_drop;
      bit may_drop;
      bit any_mask;
      bit all_mask;

      if (!can_send(group)) begin
        fate[port][group.id] = FATE_NOT_ADMITTED;
        next_index[port]++;
        continue;
      end
      if (!group.complete && !group.abandoned) return;

      expectations(group, port, list);
      any_mask = 1'b0;
      all_mask = 1'b1;
      foreach (list[i]) begin
        any_mask |= port_mask_set(list[i].setting, port);
        all_mask &= port_mask_set(list[i].setting, port);
      end
      if (!any_mask) begin
        fate[port][group.id] = FATE_NOT_ADMITTED;
        next_index[port]++;
        continue;
      end

      drop_bounds(port, next_index[port], must_drop, may_drop);
      if (group.abandoned) begin
        // Admitted and discarded, or dropped at admission: never sent either way
        if (must_drop && all_mask) begin
          fate[port][group.id] = FATE_DROPPED;
          count_drop(port, group, 1'b1);
        end else if (may_drop || !all_mask) begin
          fate[port][group.id] = FATE_MAYBE_DROPPED;
          count_drop(port, group, 1'b0);
        end else begin
          fate[port][group.id] = FATE_DISCARDED;
        end
        next_index[port]++;
        continue;
      end

      // A complete group: the next beat decides, unless this is the final pass
      if (!final_pass) return;
      if (must_drop && all_mask) begin
        fate[port][group.id] = FATE_DROPPED;
        count_drop(port, group, 1'b1);
      end else if (may_drop || !all_mask) begin
        fate[port][group.id] = FATE_MAYBE_DROPPED;
        count_drop(port, group, 1'b0);
      end else begin
        error($sformatf("port %0d: group %0d (epoch %0d, input beat 15 at cycle %0d) was never sent",
                        port, group.number, group.epoch, group.last_cycle));
        fate[port][group.id] = FATE_DROPPED;
      end
      next_index[port]++;
    end
  endfunction

  function void count_drop(int unsigned port, elb_chan_group group, bit certain);
    if (certain) drops_low[port]++;
    drops_high[port]++;
    drop_cycles[port].push_back(group.admit_cycle);
    drop_certain[port].push_back(certain);
  endfunction

  // Drops of groups formed after the given cycle: certain ones and all
  function void drops_after(int unsigned port, longint unsigned after, output int unsigned low,
                            output int unsigned high);
    low  = 0;
    high = 0;
    foreach (drop_cycles[port][i]) begin
      if (drop_cycles[port][i] <= after) continue;
      high++;
      if (drop_certain[port][i]) low++;
    end
  endfunction

  function bit beat_matches(elb_chan_beat_t seen, elb_chan_beat_t expected, bit data_only_free);
    if (seen.dest != expected.dest || seen.user != expected.user || seen.last != expected.last)
      return 1'b0;
    return data_only_free || seen.data == expected.data;
  endfunction

  // A datapath or RAM upset can only reach groups whose input had begun before it
  function bit upset_near(elb_chan_group group, longint unsigned cycle);
    foreach (upset_cycles[i])
    if (upset_cycles[i] + 2 >= group.first_cycle && upset_cycles[i] <= cycle) return 1'b1;
    foreach (upset_history_cycles[i])
    if (upset_history_cycles[i] + 48 >= group.first_cycle && upset_history_cycles[i] <= cycle)
      return 1'b1;
    return 1'b0;
  endfunction

  function string beat_text(elb_chan_beat_t beat);
    return $sformatf("dest %0d user %0d last %0d data %064h", beat.dest, beat.user, beat.last,
                     beat.data);
  endfunction

  function void observe_ready(int unsigned port, longint unsigned cycle, bit ready);
    if (!ready) last_ready_low[port] = cycle;
  endfunction

  function void observe_valid(int unsigned port, longint unsigned cycle);
    if (active[port] == null && !valid_pending[port]) begin
      valid_pending[port] = 1'b1;
      valid_cycle[port] = cycle;
    end
  endfunction

  // One beat taken on a port
  function void observe_beat(int unsigned port, longint unsigned cycle, elb_chan_beat_t seen);
    int unsigned alive;
    bit tolerated;

    beats_checked[port]++;
    if (active[port] == null) begin
      if (!seen.user) begin
        error($sformatf("port %0d cycle %0d: beat without tuser outside a group: %s", port, cycle,
                        beat_text(seen)));
        return;
      end
      start_group(port, cycle, seen);
      if (active[port] == null) return;
    end

    // Compare with every open candidate
    alive = 0;
    tolerated = 0;
    foreach (active_expect[port][i]) begin
      elb_chan_expect item = active_expect[port][i];
      if (!item.alive) continue;
      if (beat_count[port] >= item.beats.size() ||
          !beat_matches(seen, item.beats[beat_count[port]], 1'b0)) begin
        if (beat_count[port] < item.beats.size() &&
            beat_matches(seen, item.beats[beat_count[port]], 1'b1) && upset_near(active[port], cycle))
          tolerated = 1'b1;
        else item.alive = 1'b0;
      end
      if (item.alive) alive++;
    end
    if (alive == 0) begin
      elb_chan_expect first = active_expect[port][0];
      string expected_text = beat_count[port] < first.beats.size() ?
          beat_text(first.beats[beat_count[port]]) : "no more beats";
      error($sformatf(
            "port %0d cycle %0d: group %0d (epoch %0d) beat %0d differs\n  expected %s\n  seen     %s",
            port, cycle, active[port].number, active[port].epoch, beat_count[port], expected_text,
            beat_text(seen)));
      // Keep to the first candidate so that one fault gives one report
      foreach (active_expect[port][i]) active_expect[port][i].alive = (i == 0);
    end
    if (tolerated) begin
      elb_chan_beat_t expected_beat = active_expect[port][0].beats[beat_count[port]];
      upset_mismatches++;
      for (int j = 0; j < SAMPLES_PER_BEAT; j++)
        if (seen.data[32*j+:32] != expected_beat.data[32*j+:32]) upset_samples++;
    end
    beat_count[port]++;

    if (seen.last) finish_group(port, cycle);
  endfunction

  function void start_group(int unsigned port, longint unsigned cycle, elb_chan_beat_t seen);
    if (model.trace) $display("scoreboard: cycle %0d port %0d group start, dest %0d", cycle, port, seen.dest);
    pass_over(port, cycle, 1'b0);
    forever begin
      elb_chan_group group;
      elb_chan_expect list[$];
      bit must_drop;
      bit may_drop;
      bit match;
      bit all_mask;

      if (next_index[port] >= model.groups.size()) begin
        error($sformatf("port %0d cycle %0d: group start with no group due: %s", port, cycle,
                        beat_text(seen)));
        return;
      end
      group = model.groups[next_index[port]];
      if (!group.complete) begin
        error($sformatf("port %0d cycle %0d: group start first_later group %0d is complete: %s", port,
                        cycle, group.number, beat_text(seen)));
        return;
      end
      expectations(group, port, list);
      match = 1'b0;
      all_mask = 1'b1;
      foreach (list[i]) begin
        all_mask &= port_mask_set(list[i].setting, port);
        if (list[i].beats.size() > 0 && beat_matches(seen, list[i].beats[0], 1'b0)) match = 1'b1;
        else if (list[i].beats.size() > 0 && beat_matches(seen, list[i].beats[0], 1'b1) &&
                 upset_near(group, cycle)) match = 1'b1;
        else list[i].alive = 1'b0;
      end
      drop_bounds(port, next_index[port], must_drop, may_drop);

      // A group that no slot could take is passed over even if its data looks alike; one that
      // the rules leave open goes by the data
      if ((must_drop && all_mask) || (!match && (may_drop || !all_mask))) begin
        // Passed over: dropped at admission, or masked off under another candidate
        fate[port][group.id] = FATE_MAYBE_DROPPED;
        if (must_drop && all_mask) begin
          fate[port][group.id] = FATE_DROPPED;
          count_drop(port, group, 1'b1);
        end else count_drop(port, group, 1'b0);
        next_index[port]++;
        pass_over(port, cycle, 1'b0);
        continue;
      end

      if (!match) foreach (list[i]) list[i].alive = 1'b1;
      active[port] = group;
      active_expect[port] = list;
      beat_count[port] = 0;
      fate[port][group.id] = FATE_OPEN;
      check_latency(port, group);
      return;
    end
  endfunction

  function void check_latency(int unsigned port, elb_chan_group group);
    int latency;
    bit idle;
    if (!valid_pending[port]) return;
    valid_pending[port] = 1'b0;
    latency = int'(valid_cycle[port] - group.last_cycle);
    if (latency < latency_seen_min) latency_seen_min = latency;
    if (latency > latency_seen_max) latency_seen_max = latency;
    idle = last_ready_low[port] < group.last_cycle &&
        previous_done[port] < group.last_cycle + longint'(latency_ref);
    if (latency < latency_ref) begin
      error($sformatf("port %0d: group %0d first valid %0d cycles after its last input beat, under the latency %0d",
                      port, group.number, latency, latency_ref));
    end else if (idle) begin
      latency_checked++;
      if (latency != latency_ref)
        error($sformatf("port %0d: group %0d latency %0d cycles, expected %0d", port, group.number,
                        latency, latency_ref));
    end
    if (latency_ref > int'(LATENCY_LIMIT))
      error($sformatf("latency %0d over the limit of %0d cycles", latency_ref, LATENCY_LIMIT));
  endfunction

  function void finish_group(int unsigned port, longint unsigned cycle);
    elb_chan_group group = active[port];
    int unsigned expected_beats = 0;
    bit ended = 1'b0;
    foreach (active_expect[port][i]) begin
      if (!active_expect[port][i].alive) continue;
      if (active_expect[port][i].beats.size() == beat_count[port]) ended = 1'b1;
      expected_beats = active_expect[port][i].beats.size();
    end
    if (!ended)
      error($sformatf("port %0d cycle %0d: group %0d ended after %0d beats, expected %0d", port, cycle,
                      group.number, beat_count[port], expected_beats));
    // The configuration seen fixes the candidate for both ports
    foreach (active_expect[port][i])
    if (active_expect[port][i].alive) begin
      group.chosen = active_expect[port][i].setting;
      break;
    end
    fate[port][group.id] = FATE_SENT;
    done_cycle[port][group.id] = cycle;
    previous_done[port] = cycle;
    groups_sent[port]++;
    active[port] = null;
    active_expect[port].delete();
    next_index[port]++;
  endfunction

  // Slots that stay in use once a port has drained: the group being written, and a group
  // discarded by a new anchor whose first frame has not reached the corner turn yet
  function int unsigned slots_held(int unsigned port);
    int unsigned count = 0;
    foreach (model.groups[i]) begin
      elb_chan_group group = model.groups[i];
      elb_chan_config list[$];
      bit masked = 1'b0;
      if (!can_send(group)) continue;
      model.candidates(group, list);
      foreach (list[k]) masked |= port_mask_set(list[k], port);
      if (!masked) continue;
      if (!group.complete && !group.abandoned) count++;
      else if (group.abandoned && !group.discard_known && fate[port].exists(group.id) &&
               fate[port][group.id] == FATE_DISCARDED)
        count++;
    end
    return count;
  endfunction

  // After the input has stopped and the outputs have drained
  function void final_check(longint unsigned cycle);
    for (int n = 0; n < PORTS; n++) begin
      if (active[n] != null)
        error($sformatf("port %0d: group %0d still open at the end after %0d beats", n,
                        active[n].number, beat_count[n]));
      pass_over(n, cycle, 1'b1);
    end
  endfunction

endclass

// AXI4-Stream collector, protocol checks and tready driver

typedef class elb_scoreboard;

class elb_axis_block;
  tb_out_beat_t     data            [$];
  bit               has_tuser;
  bit               has_break;
  bit               has_tlast;
  bit               cut_by_reset;
  realtime          start_time;
  realtime          end_time;

  // Filled by the scoreboard
  bit               matched;
  elb_frame_block_t frame_block;
  int unsigned      resets_at_start;
endclass

typedef enum int {
  READY_ALWAYS,
  READY_RANDOM,
  READY_BURSTS,
  READY_NEVER
} elb_ready_mode_e;

class elb_axis_monitor;

  virtual elb_axis_if vif;
  elb_tb_cfg cfg;
  elb_scoreboard sb;

  // tready pattern
  elb_ready_mode_e ready_mode;
  int unsigned ready_percent;
  int unsigned burst_on_max;
  int unsigned burst_off_max;

  // Collected blocks, oldest first; the open block is not in the queue
  elb_axis_block blocks[$];
  elb_axis_block open_block;

  // Counters
  longint unsigned beats_seen;
  longint unsigned blocks_closed;
  int unsigned protocol_errors;
  int unsigned orphan_beats;
  int unsigned break_beats;

  local bit started;

  function new(elb_tb_cfg cfg, virtual elb_axis_if vif);
    this.cfg = cfg;
    this.vif = vif;
    ready_mode = READY_ALWAYS;
    ready_percent = 100;
    burst_on_max = 40;
    burst_off_max = 40;
    beats_seen = 0;
    blocks_closed = 0;
    protocol_errors = 0;
    orphan_beats = 0;
    break_beats = 0;
    started = 1'b0;
    open_block = null;
    sb = null;
  endfunction

  task run();
    if (started) return;
    started = 1'b1;
    fork
      collect();
      drive_ready();
      watch_reset();
    join_none
  endtask

  local function void close_block(bit by_reset);
    if (open_block == null) return;
    open_block.cut_by_reset = by_reset;
    blocks.push_back(open_block);
    blocks_closed++;
    if (sb != null) sb.block_closed(open_block);
    open_block = null;
  endfunction

  // Blocks whose end has been seen
  function int unsigned closed_count();
    return blocks.size();
  endfunction

  local task collect();
    bit held;
    tb_out_beat_t held_data;
    bit [TB_TUSER_W-1:0] held_user;
    bit held_last;
    held = 1'b0;
    forever begin
      @(vif.mon_cb);
      if (vif.mon_cb.rst_n !== 1'b1) begin
        held = 1'b0;
        continue;
      end

      if ($isunknown(vif.mon_cb.tvalid)) begin
        protocol_errors++;
        $error("elb_axis_monitor: tvalid unknown out of reset");
        continue;
      end

      // Stall rules
      if (held) begin
        if (vif.mon_cb.tvalid !== 1'b1) begin
          protocol_errors++;
          $error("elb_axis_monitor: tvalid dropped before tready");
        end else if (vif.mon_cb.tdata !== held_data || vif.mon_cb.tuser !== held_user ||
                     vif.mon_cb.tlast !== held_last) begin
          protocol_errors++;
          $error("elb_axis_monitor: payload changed while stalled");
        end
      end
      held = vif.mon_cb.tvalid === 1'b1 && vif.mon_cb.tready !== 1'b1;
      held_data = vif.mon_cb.tdata;
      held_user = vif.mon_cb.tuser;
      held_last = vif.mon_cb.tlast;

      if (vif.mon_cb.tvalid === 1'b1 && vif.mon_cb.tready === 1'b1) begin
        if ($isunknown({vif.mon_cb.tdata, vif.mon_cb.tuser, vif.mon_cb.tlast})) begin
          protocol_errors++;
          $error("elb_axis_monitor: unknown payload on a transfer");
        end
        beats_seen++;
        // The break mark only ever rides on a block's first beat
        if (vif.mon_cb.tuser[TB_TUSER_BREAK] === 1'b1) begin
          break_beats++;
          if (vif.mon_cb.tuser[TB_TUSER_START] !== 1'b1) begin
            protocol_errors++;
            $error("elb_axis_monitor: tuser[%0d] without tuser[%0d]", TB_TUSER_BREAK,
                   TB_TUSER_START);
          end
        end
        if (vif.mon_cb.tuser[TB_TUSER_START] === 1'b1) begin
          close_block(1'b0);
          open_block = new();
          open_block.has_tuser = 1'b1;
          open_block.has_break = vif.mon_cb.tuser[TB_TUSER_BREAK] === 1'b1;
          open_block.start_time = $realtime;
        end else if (open_block == null) begin
          orphan_beats++;
          open_block = new();
          open_block.has_tuser = 1'b0;
          open_block.has_break = 1'b0;
          open_block.start_time = $realtime;
        end
        open_block.data.push_back(vif.mon_cb.tdata);
        open_block.end_time = $realtime;
        if (open_block.data.size() == 1 && open_block.has_tuser && sb != null)
          sb.block_started(open_block);
        if (vif.mon_cb.tlast === 1'b1) begin
          open_block.has_tlast = 1'b1;
          close_block(1'b0);
        end
      end
    end
  endtask

  // A system reset of any length ends the open block
  local task watch_reset();
    bit was_out;
    was_out = 1'b0;
    forever begin
      @(vif.rst_n);
      if (vif.rst_n === 1'b1) begin
        was_out = 1'b1;
      end else if (was_out) begin
        was_out = 1'b0;
        close_block(1'b1);
        if (sb != null) sb.stream_reset();
      end
    end
  endtask

  // tready changes 1 ns after a rising edge, never on it, so the design and the monitor
  // see the same value at every edge
  local task drive_ready();
    int unsigned run_length;
    vif.tready = 1'b0;
    forever begin
      case (ready_mode)
        READY_ALWAYS: begin
          @(posedge vif.clk);
          #1 vif.tready = 1'b1;
        end
        READY_NEVER: begin
          @(posedge vif.clk);
          #1 vif.tready = 1'b0;
        end
        READY_RANDOM: begin
          @(posedge vif.clk);
          #1 vif.tready = ($urandom_range(99) < ready_percent);
        end
        READY_BURSTS: begin
          run_length = $urandom_range(burst_on_max, 1);
          repeat (run_length) begin
            @(posedge vif.clk);
            #1 vif.tready = 1'b1;
          end
          run_length = $urandom_range(burst_off_max, 1);
          repeat (run_length) begin
            @(posedge vif.clk);
            #1 vif.tready = 1'b0;
          end
        end
        default: @(posedge vif.clk);
      endcase
    end
  endtask

endclass

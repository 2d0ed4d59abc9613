// One port of the channelizer's corner turn and output buffer, with free sets from the post stage
// and a free tready
//
// The sets may carry any tags, frames and masks, but come in pairs as the post stage sends them:
// set 1 of a frame in the cycle after its set 0, and never alone. The proof checks the slot states (legal, one slot
// written and one read at a time, ring order), the buffer's room, the AXI4-Stream rules, the
// channel sequence of every group against its latched mask, and one sample picked by the solver
// (a frame and a channel, fixed for the run) from its write to its place in the beat. Without
// CHECK_DATA the data path drops out and the control alone is proved, which reaches much further.
module elb_chan_corner_fv
  import elb_chan_pkg::*;
#(
    parameter bit CHECK_DATA = 1'b1
) (
    input logic                       clk,
    input logic                       post_valid,
    input logic                       post_set,
    input logic [        FRAME_W-1:0] post_frame,
    input logic                       post_history_ok,
    input logic [  PORT_CHANNELS-1:0] post_mask,
    input logic [   SET_CHANNELS-1:0] post_bits,
    input logic                       tready,
    input logic [        FRAME_W-1:0] tracked_frame,
    input logic [LOCAL_CHANNEL_W-1:0] tracked_channel
);

  logic                                        started_q = 1'b0;
  logic         [                 2:0]         rst_n;
  set_tag_t                                    post_tag;
  out_sample_t  [    SET_CHANNELS-1:0]         post_data;
  corner_beat_t                                beat_r1;
  out_sample_t  [SAMPLES_PER_BEAT-1:0]         data_r1;
  logic                                        ready;
  logic                                        release_valid;
  logic         [    SLOT_INDEX_W-1:0]         release_slot;
  logic                                        drop;
  logic         [    SLOT_COUNT_W-1:0]         slots;
  logic                                        corner_disagree;
  logic                                        out_disagree;
  logic                                        tvalid;
  logic         [          BEAT_W-1:0]         tdata;
  logic         [          DEST_W-1:0]         tdest;
  logic                                        tuser;
  logic                                        tlast;

  always_ff @(posedge clk) started_q <= 1'b1;
  assign rst_n = {3{started_q}};

  // Sets, one data bit per sample
  assign post_tag = '{
          set: post_set,
          frame: post_frame,
          history_ok: post_history_ok,
          mask: post_mask
      };

  for (genvar sample = 0; sample < SET_CHANNELS; sample++) begin : gen_sample
    assign post_data[sample] = '{q: '0, i: OUT_W'(post_bits[sample])};
  end

  // Design under proof
  elb_chan_corner u_corner (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .post_corner_valid      (post_valid),
      .post_corner_tag        (post_tag),
      .post_corner_data       (post_data),
      .out_corner_ready       (ready),
      .out_corner_release     (release_valid),
      .out_corner_release_slot(release_slot),
      .corner_out_beat_r1     (beat_r1),
      .corner_out_data_r1     (data_r1),
      .corner_regs_drop       (drop),
      .corner_regs_slots      (slots),
      .disagree               (corner_disagree)
  );

  elb_chan_out #(
      .PORT(0)
  ) u_out (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .corner_out_beat_r1     (beat_r1),
      .corner_out_data_r1     (data_r1),
      .out_corner_ready       (ready),
      .out_corner_release     (release_valid),
      .out_corner_release_slot(release_slot),
      .m_axis_tvalid          (tvalid),
      .m_axis_tready          (tready),
      .m_axis_tdata           (tdata),
      .m_axis_tdest           (tdest),
      .m_axis_tuser           (tuser),
      .m_axis_tlast           (tlast),
      .disagree               (out_disagree)
  );

  // Sets in pairs
  logic                   pair_open_q = 1'b0;
  logic [    FRAME_W-1:0] pair_frame_q;
  logic                   pair_history_ok_q;

  always_ff @(posedge clk) begin
    pair_open_q       <= started_q && post_valid && !post_set;
    pair_frame_q      <= post_frame;
    pair_history_ok_q <= post_history_ok;
  end

  always_comb begin
    if (pair_open_q) begin
      assume (post_valid && post_set);
      assume (post_frame == pair_frame_q && post_history_ok == pair_history_ok_q);
    end else begin
      assume (!(post_valid && post_set));
    end
  end

  // The tracked frame and channel stay fixed
  logic [        FRAME_W-1:0] tracked_frame_q;
  logic [LOCAL_CHANNEL_W-1:0] tracked_channel_q;

  always_ff @(posedge clk) begin
    tracked_frame_q   <= tracked_frame;
    tracked_channel_q <= tracked_channel;
  end

  always_comb begin
    if (started_q) begin
      assume (tracked_frame == tracked_frame_q);
      assume (tracked_channel == tracked_channel_q);
    end
  end

  // Slot states
  logic [SLOTS-1:0][2:0] state;
  int unsigned           writing;
  int unsigned           reading;
  logic                  legal;
  logic                  ring_ordered;

  assign state = u_corner.slot_q;

  always_comb begin
    writing = 0;
    reading = 0;
    legal   = 1'b1;
    for (int slot = 0; slot < SLOTS; slot++) begin
      writing += int'(state[slot] == SLOT_WRITING);
      reading += int'(state[slot] == SLOT_READING);
      legal &= state[slot] <= SLOT_DRAINING;
    end
  end

  // From the oldest slot in use the states run DRAINING, READING, FULL, WRITING, FREE
  always_comb begin
    int unsigned oldest;
    int unsigned rank;
    int unsigned previous;
    bit          searching;
    oldest       = int'(u_corner.read_q.slot);
    searching    = 1'b1;
    ring_ordered = 1'b1;
    for (int step = 1; step <= SLOTS; step++) begin
      int unsigned slot;
      slot = (int'(u_corner.read_q.slot) + SLOTS - step) % SLOTS;
      if (searching && state[slot] == SLOT_DRAINING) oldest = slot;
      else searching = 1'b0;
    end
    previous = 0;
    for (int step = 0; step < SLOTS; step++) begin
      int unsigned slot;
      slot = (oldest + step) % SLOTS;
      case (state[slot])
        SLOT_DRAINING: rank = 0;
        SLOT_READING:  rank = 1;
        SLOT_FULL:     rank = 2;
        SLOT_WRITING:  rank = 3;
        default:       rank = 4;
      endcase
      if (rank < previous) ring_ordered = 1'b0;
      previous = rank;
    end
  end

  // The tracked sample: written with its slot, then found in the beat of its channel
  logic [SLOTS-1:0] tracked_bit_q;
  logic             tracked_write;
  logic             tracked_value;

  assign tracked_write = u_corner.write_enable && post_frame == tracked_frame
                      && post_set == tracked_channel[LOCAL_CHANNEL_W-1];
  assign tracked_value = post_bits[tracked_channel[LOCAL_CHANNEL_W-2:0]];

  always_ff @(posedge clk) begin
    if (tracked_write) tracked_bit_q[u_corner.write_q.slot] <= tracked_value;
  end

  // Channel sequence of a group against the mask of its slot
  logic [PORT_CHANNELS-1:0] beat_mask;
  logic [PORT_CHANNELS-1:0] below;
  logic [PORT_CHANNELS-1:0] between;
  logic [PORT_CHANNELS-1:0] above;
  logic [ LOCAL_CHANNEL_W-1:0] channel;
  logic [ LOCAL_CHANNEL_W-1:0] last_channel_q;
  logic                     in_group_q = 1'b0;

  assign channel   = tdest[LOCAL_CHANNEL_W-1:0];
  assign beat_mask = u_corner.mask_q[u_out.entry_q[0].slot];

  always_comb begin
    for (int unsigned bit_index = 0; bit_index < PORT_CHANNELS; bit_index++) begin
      below[bit_index]   = bit_index < channel;
      between[bit_index] = bit_index > last_channel_q && bit_index < channel;
      above[bit_index]   = bit_index > channel;
    end
  end

  always_ff @(posedge clk) begin
    if (!started_q) begin
      in_group_q <= 1'b0;
    end else if (tvalid && tready) begin
      in_group_q     <= !tlast;
      last_channel_q <= channel;
    end
  end

  // Handshake history
  logic              held_q = 1'b0;
  logic [DEST_W-1:0] tdest_q;
  logic              tuser_q;
  logic              tlast_q;
  logic [BEAT_W-1:0] tdata_q;

  always_ff @(posedge clk) begin
    held_q  <= started_q && tvalid && !tready;
    tdest_q <= tdest;
    tuser_q <= tuser;
    tlast_q <= tlast;
    tdata_q <= tdata;
  end

  always_ff @(posedge clk) begin
    if (started_q) begin
      // Slots
      assert (legal);
      assert (writing <= 1);
      assert (reading <= 1);
      assert (ring_ordered);
      assert (writing == 0 || state[u_corner.write_q.slot] == SLOT_WRITING);
      assert (!u_corner.issue || state[u_corner.read_q.slot] inside {SLOT_FULL, SLOT_READING});
      assert (!(state[u_corner.read_q.slot] inside {SLOT_FULL, SLOT_READING})
              || u_corner.mask_q[u_corner.read_q.slot] != '0);
      assert (!release_valid || state[release_slot] == SLOT_DRAINING);
      assert (!drop || state[u_corner.write_q.slot] != SLOT_FREE);

      // Output buffer
      assert (!u_out.entry_q[1].valid || u_out.entry_q[0].valid);
      assert (!beat_r1.valid || !u_out.entry_q[1].valid || (tvalid && tready));
      assert (!tvalid || state[u_out.entry_q[0].slot] inside {SLOT_READING, SLOT_DRAINING});

      // AXI4-Stream
      if (held_q) begin
        assert (tvalid);
        assert (tdest == tdest_q && tuser == tuser_q && tlast == tlast_q);
        if (CHECK_DATA) assert (tdata == tdata_q);
      end

      // Groups: first beat at the lowest enabled channel, then each next enabled channel, and
      // the last beat at the highest
      if (tvalid) begin
        assert (beat_mask[channel]);
        assert (tuser == !in_group_q);
        assert (!tuser || (beat_mask & below) == '0);
        assert (tuser || (channel > last_channel_q && (beat_mask & between) == '0));
        assert (tlast == ((beat_mask & above) == '0));
        assert (tdest[DEST_W-1:LOCAL_CHANNEL_W] == '0);
      end

      // The tracked sample sits at its frame's place in its channel's beat
      if (CHECK_DATA && tvalid && channel == tracked_channel) begin
        assert (tdata[OUT_SAMPLE_W*tracked_frame] == tracked_bit_q[u_out.entry_q[0].slot]);
      end
    end
  end

  // Reachability. A drop needs four whole groups first, 66 steps, which is beyond the cover depth,
  // so the drop itself is left to the tests with held-off ports.
  always_ff @(posedge clk) begin
    if (started_q) begin
      cover (slots == SLOT_COUNT_W'(SLOTS) && tvalid && tlast && tready);
      cover (tvalid && tready && tuser && tlast);
      cover (u_out.entry_q[1].valid);
    end
  end

endmodule

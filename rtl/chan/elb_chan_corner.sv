// Corner turn of one output port, from sets of eight channels of a frame to beats of eight
// frames of one channel
//
// Eight banks of 64 x 32 RAM hold four group slots. Channel l of frame f of slot s sits in bank
// (l + f) mod 8 at address 16 s + l, so a set writes eight banks in one cycle and one channel's
// eight frames are read from all banks in one cycle. Slots are taken and read in ring order:
// the write side admits a group at its frame 0 into the slot at its pointer or drops it whole,
// and the read side reads the enabled channels of the oldest full slot, one beat per cycle that
// the output buffer allows. A slot is free again once its last beat has left the port.
module elb_chan_corner
  import elb_chan_pkg::*;
(
    input  logic                                clk,
    input  logic         [                 2:0] rst_n,
    input  logic                                post_corner_valid,
    input  set_tag_t                            post_corner_tag,
    input  out_sample_t  [    SET_CHANNELS-1:0] post_corner_data,
    input  logic                                out_corner_ready,
    input  logic                                out_corner_release,
    input  logic         [    SLOT_INDEX_W-1:0] out_corner_release_slot,
    output corner_beat_t                        corner_out_beat_r1,
    output out_sample_t  [SAMPLES_PER_BEAT-1:0] corner_out_data_r1,
    output logic                                corner_regs_drop,
    output logic         [    SLOT_COUNT_W-1:0] corner_regs_slots,
    output logic                                disagree
);

  localparam int unsigned BANK_INDEX_W = $clog2(BANKS);

  typedef struct packed {
    logic [SLOT_INDEX_W-1:0] slot;
    logic [FRAME_W-1:0]      frame;
  } write_state_t;

  typedef logic [PORT_CHANNELS-1:0] port_mask_t;

  // The read side keeps the channels of its slot still to be read, so that the choice of the
  // next channel starts from flops and not from the slot's mask behind a multiplexer
  typedef struct packed {
    logic [SLOT_INDEX_W-1:0] slot;
    port_mask_t              pending;
    logic                    first;
  } read_state_t;

  typedef logic [$bits(slot_state_e)-1:0] slot_bits_t;

  // Lowest enabled channel of a mask that is not empty
  function automatic logic [LOCAL_CHANNEL_W-1:0] lowest(input port_mask_t mask);
    logic [LOCAL_CHANNEL_W-1:0] found;
    found = '0;
    for (int channel = PORT_CHANNELS - 1; channel >= 0; channel--) begin
      if (mask[channel]) begin
        found = LOCAL_CHANNEL_W'(channel);
      end
    end
    return found;
  endfunction

  slot_state_e  [          SLOTS-1:0]                  slot_d;
  slot_bits_t   [          SLOTS-1:0]                  slot_q;
  logic         [          SLOTS-1:0]                  slot_disagree;
  logic         [          SLOTS-1:0]                  mask_load;
  port_mask_t   [          SLOTS-1:0]                  mask_q;
  logic         [          SLOTS-1:0]                  mask_disagree;
  write_state_t                                        write_d;
  write_state_t                                        write_q;
  logic                                                write_disagree;
  read_state_t                                         read_d;
  read_state_t                                         read_q;
  logic                                                read_disagree;
  corner_beat_t                                        beat_d;
  logic                                                beat_disagree;
  slot_state_e                                         write_slot_state;
  logic                                                set_start;
  logic                                                set_end;
  logic                                                writing;
  logic                                                frame_next;
  logic                                                discard;
  logic                                                group_start;
  logic                                                admit;
  logic                                                drop;
  logic                                                write_enable;
  logic                                                complete;
  slot_state_e                                         read_slot_state;
  logic                                                readable;
  logic                                                issue;
  logic         [LOCAL_CHANNEL_W-1:0]                  read_channel;
  port_mask_t                                          read_remaining;
  logic         [   SLOT_INDEX_W-1:0]                  read_slot_next;
  logic                                                read_reload;
  logic                                                read_last;
  logic         [          BANKS-1:0][BANK_ADDR_W-1:0] bank_write_addr;
  out_sample_t  [          BANKS-1:0]                  bank_write_data;
  logic         [    BANK_ADDR_W-1:0]                  bank_read_addr;
  out_sample_t  [          BANKS-1:0]                  bank_read_data_r1;
  logic         [   SLOT_COUNT_W-1:0]                  slots_used;

  // Write side
  assign write_slot_state = slot_state_e'(slot_q[write_q.slot]);
  assign set_start = post_corner_valid && !post_corner_tag.set;
  assign set_end = post_corner_valid && post_corner_tag.set;
  assign writing = write_slot_state == SLOT_WRITING;

  // A frame out of sequence or without a whole history discards the group being written, and is
  // then taken like any other frame
  assign frame_next  = post_corner_tag.history_ok
                    && {1'b0, post_corner_tag.frame} == {1'b0, write_q.frame} + 1'b1;
  assign discard = set_start && writing && !frame_next;
  assign group_start = set_start && post_corner_tag.frame == '0 && post_corner_tag.history_ok
                    && post_corner_tag.mask != '0;
  assign admit = group_start && (write_slot_state == SLOT_FREE || discard);
  assign drop = group_start && !admit;
  assign complete    = set_end && writing && post_corner_tag.frame == write_q.frame
                    && post_corner_tag.frame == FRAME_W'(FRAMES_PER_GROUP - 1);

  assign write_enable = admit || (set_start && writing && frame_next)
                     || (set_end && writing && post_corner_tag.frame == write_q.frame);

  always_comb begin
    write_d = write_q;
    if (set_start && write_enable) begin
      write_d.frame = post_corner_tag.frame;
    end
    if (complete) begin
      write_d.slot = write_q.slot + 1'b1;
    end
  end

  // Sample j of a set goes to bank (j + frame) mod 8
  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_write_lane
    logic [BANK_INDEX_W-1:0] sample;

    assign sample = BANK_INDEX_W'(bank) - post_corner_tag.frame;
    assign bank_write_addr[bank] = {write_q.slot, post_corner_tag.set, sample};
    assign bank_write_data[bank] = post_corner_data[sample];
  end

  // Read side
  assign read_slot_state = slot_state_e'(slot_q[read_q.slot]);
  assign readable        = read_slot_state == SLOT_FULL || read_slot_state == SLOT_READING;
  assign issue           = readable && out_corner_ready;

  assign read_channel    = lowest(read_q.pending);
  assign read_remaining  = read_q.pending & ~(port_mask_t'(1) << read_channel);
  assign read_last       = read_remaining == '0;
  assign read_slot_next  = read_q.slot + 1'b1;

  // The pending channels are loaded when the read side moves on to a slot, from the mask it
  // latched at admission, and again when the slot the read side waits on is admitted
  always_comb begin
    read_d = read_q;
    if (issue) begin
      read_d.pending = read_remaining;
      read_d.first   = 1'b0;
      if (read_last) begin
        read_d.slot    = read_slot_next;
        read_d.pending = mask_q[read_slot_next];
        read_d.first   = 1'b1;
      end
    end
    read_reload = admit && write_q.slot == read_d.slot;
    if (read_reload) begin
      read_d.pending = post_corner_tag.mask;
      read_d.first   = 1'b1;
    end
  end

  assign bank_read_addr = {read_q.slot, read_channel};

  assign beat_d = '{
          valid: issue,
          slot: read_q.slot,
          first: read_q.first,
          last: read_last,
          channel: read_channel
      };

  // Slot states
  // The three sides act on slots in different states, so at most one of them changes a slot.
  always_comb begin
    slot_d    = slot_q;
    mask_load = '0;
    if (discard) begin
      slot_d[write_q.slot] = SLOT_FREE;
    end
    if (admit) begin
      slot_d[write_q.slot]    = SLOT_WRITING;
      mask_load[write_q.slot] = 1'b1;
    end
    if (complete) begin
      slot_d[write_q.slot] = SLOT_FULL;
    end
    if (issue) begin
      slot_d[read_q.slot] = read_last ? SLOT_DRAINING : SLOT_READING;
    end
    if (out_corner_release && slot_state_e'(slot_q[out_corner_release_slot]) == SLOT_DRAINING) begin
      slot_d[out_corner_release_slot] = SLOT_FREE;
    end
  end

  for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_slot
    elb_tmr_reg_mon #(
        .WIDTH      ($bits(slot_state_e)),
        .RESET_VALUE(SLOT_FREE)
    ) u_state (
        .clk     (clk),
        .rst_n   (rst_n),
        .enable  (1'b1),
        .d       (slot_d[slot]),
        .q       (slot_q[slot]),
        .disagree(slot_disagree[slot])
    );

    elb_tmr_reg_mon #(
        .WIDTH      (PORT_CHANNELS),
        .RESET_VALUE('0)
    ) u_mask (
        .clk     (clk),
        .rst_n   (rst_n),
        .enable  (mask_load[slot]),
        .d       (post_corner_tag.mask),
        .q       (mask_q[slot]),
        .disagree(mask_disagree[slot])
    );
  end

  elb_tmr_reg_mon #(
      .WIDTH      ($bits(write_state_t)),
      .RESET_VALUE('0)
  ) u_write (
      .clk     (clk),
      .rst_n   (rst_n),
      .enable  (1'b1),
      .d       (write_d),
      .q       (write_q),
      .disagree(write_disagree)
  );

  elb_tmr_reg_mon #(
      .WIDTH      ($bits(read_state_t)),
      .RESET_VALUE('0)
  ) u_read (
      .clk     (clk),
      .rst_n   (rst_n),
      .enable  (1'b1),
      .d       (read_d),
      .q       (read_q),
      .disagree(read_disagree)
  );

  elb_tmr_reg_mon #(
      .WIDTH      ($bits(corner_beat_t)),
      .RESET_VALUE('0)
  ) u_beat_r1 (
      .clk     (clk),
      .rst_n   (rst_n),
      .enable  (1'b1),
      .d       (beat_d),
      .q       (corner_out_beat_r1),
      .disagree(beat_disagree)
  );

  // Banks
  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_bank
    elb_ram_2p #(
        .WIDTH(OUT_SAMPLE_W)
    ) u_ram (
        .wr_clk (clk),
        .wr_en  (write_enable),
        .wr_addr(bank_write_addr[bank]),
        .wr_data(bank_write_data[bank]),
        .rd_clk (clk),
        .rd_en  (issue),
        .rd_addr(bank_read_addr),
        .rd_data(bank_read_data_r1[bank])
    );
  end

  // Frame j of the channel read is in bank (channel + j) mod 8
  for (genvar sample = 0; sample < SAMPLES_PER_BEAT; sample ++) begin : gen_read_lane
    logic [BANK_INDEX_W-1:0] bank;

    assign bank = BANK_INDEX_W'(corner_out_beat_r1.channel) + BANK_INDEX_W'(sample);
    assign corner_out_data_r1[sample] = bank_read_data_r1[bank];
  end

  // Drops and slots in use
  always_comb begin
    slots_used = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      slots_used += SLOT_COUNT_W'(slot_state_e'(slot_q[slot]) != SLOT_FREE);
    end
  end

  assign corner_regs_drop = drop;
  assign corner_regs_slots = slots_used;

  assign disagree = (slot_disagree != '0) || (mask_disagree != '0) || write_disagree
                 || read_disagree || beat_disagree;

endmodule

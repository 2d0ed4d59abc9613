// Slot states of one port's corner turn
module elb_chan_corner_chk
  import elb_chan_pkg::*;
(
    input logic                                       clk,
    input logic                                       rst_n,
    input logic [       SLOTS-1:0][              2:0] slot_q,
    input logic [       SLOTS-1:0][PORT_CHANNELS-1:0] mask_q,
    input logic [SLOT_INDEX_W-1:0]                    write_slot,
    input logic [SLOT_INDEX_W-1:0]                    read_slot,
    input logic                                       write_enable,
    input logic                                       issue,
    input logic                                       drop,
    input logic                                       release_valid,
    input logic [SLOT_INDEX_W-1:0]                    release_slot
);

  int unsigned writing;
  int unsigned reading;
  logic        legal;
  logic        ring_ordered;

  always_comb begin
    writing = 0;
    reading = 0;
    legal   = 1'b1;
    for (int slot = 0; slot < SLOTS; slot++) begin
      writing += int'(slot_q[slot] == SLOT_WRITING);
      reading += int'(slot_q[slot] == SLOT_READING);
      legal &= slot_q[slot] inside {SLOT_FREE, SLOT_WRITING, SLOT_FULL, SLOT_READING, SLOT_DRAINING};
    end
  end

  // From the oldest slot in use the states run DRAINING, READING, FULL, WRITING, FREE in ring
  // order, each any number of times (READING and WRITING at most once)
  always_comb begin
    logic [2:0] rank;
    logic [2:0] previous;
    int unsigned oldest;
    ring_ordered = 1'b1;
    oldest = int'(read_slot);
    for (int step = 1; step <= SLOTS; step++) begin
      int unsigned slot;
      slot = (int'(read_slot) + SLOTS - step) % SLOTS;
      if (slot_q[slot] == SLOT_DRAINING) oldest = slot;
      else break;
    end
    previous = 3'd0;
    for (int step = 0; step < SLOTS; step++) begin
      int unsigned slot;
      slot = (oldest + step) % SLOTS;
      case (slot_q[slot])
        SLOT_DRAINING: rank = 3'd0;
        SLOT_READING:  rank = 3'd1;
        SLOT_FULL:     rank = 3'd2;
        SLOT_WRITING:  rank = 3'd3;
        default:       rank = 3'd4;
      endcase
      if (rank < previous) ring_ordered = 1'b0;
      previous = rank;
    end
  end

  a_states_legal :
  assert property (@(posedge clk) disable iff (!rst_n) legal);

  a_one_writing :
  assert property (@(posedge clk) disable iff (!rst_n) writing <= 1);

  a_one_reading :
  assert property (@(posedge clk) disable iff (!rst_n) reading <= 1);

  a_ring_order :
  assert property (@(posedge clk) disable iff (!rst_n) ring_ordered);

  a_writing_at_write_pointer :
  assert property (@(posedge clk) disable iff (!rst_n)
      writing != 0 |-> slot_q[write_slot] == SLOT_WRITING);

  a_write_into_writing :
  assert property (@(posedge clk) disable iff (!rst_n) write_enable |=> slot_q[$past(
      write_slot
  )] inside {SLOT_WRITING, SLOT_FULL});

  a_read_from_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue |-> slot_q[read_slot] inside {SLOT_FULL, SLOT_READING});

  a_mask_in_use :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_q[read_slot] inside {SLOT_FULL, SLOT_READING} |-> mask_q[read_slot] != '0);

  a_drop_only_when_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      drop |-> slot_q[write_slot] inside {SLOT_FULL, SLOT_READING, SLOT_DRAINING});

  a_release_draining :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_valid |-> slot_q[release_slot] == SLOT_DRAINING);

  // Coverage
  c_all_slots_taken :
  cover property (@(posedge clk) disable iff (!rst_n) writing == 0 && reading == 1
      && slot_q[write_slot] != SLOT_FREE);

  c_drop :
  cover property (@(posedge clk) disable iff (!rst_n) drop);

endmodule

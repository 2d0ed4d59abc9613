// AXI4-Stream master of one output port with a two-entry buffer behind the corner turn's RAM
//
// The head entry drives the port, so tdata and the tags stay put while tvalid waits. Because a
// beat arrives one cycle after its RAM read, we let the corner turn issue a read only while the
// head, the second entry and the read in flight leave room after this cycle's transfer, which
// keeps one beat per cycle under any tready pattern. A group's slot is released when its last
// beat is transferred.
module elb_chan_out
  import elb_chan_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    input  logic                                clk,
    input  logic         [                 2:0] rst_n,
    input  corner_beat_t                        corner_out_beat_r1,
    input  out_sample_t  [SAMPLES_PER_BEAT-1:0] corner_out_data_r1,
    output logic                                out_corner_ready,
    output logic                                out_corner_release,
    output logic         [    SLOT_INDEX_W-1:0] out_corner_release_slot,
    output logic                                m_axis_tvalid,
    input  logic                                m_axis_tready,
    output logic         [          BEAT_W-1:0] m_axis_tdata,
    output logic         [          DEST_W-1:0] m_axis_tdest,
    output logic                                m_axis_tuser,
    output logic                                m_axis_tlast,
    output logic                                disagree
);

  localparam int unsigned ENTRIES = 2;
  localparam logic [DEST_W-LOCAL_CHANNEL_W-1:0] DEST_PORT = (DEST_W - LOCAL_CHANNEL_W)'(PORT);

  typedef logic [SAMPLES_PER_BEAT*OUT_SAMPLE_W-1:0] beat_data_t;

  corner_beat_t [ENTRIES-1:0] entry_d;
  corner_beat_t [ENTRIES-1:0] entry_q;
  logic         [ENTRIES-1:0] entry_disagree;
  logic         [ENTRIES-1:0] data_load;
  beat_data_t   [ENTRIES-1:0] data_d;
  beat_data_t   [ENTRIES-1:0] data_q;
  beat_data_t                 push_data;
  logic                       push;
  logic                       pop;
  logic         [        1:0] held;
  logic                       run;

  assign push             = corner_out_beat_r1.valid;
  assign push_data        = corner_out_data_r1;
  assign pop              = m_axis_tvalid && m_axis_tready;

  // Room for the next read, counting the beat in flight
  assign held             = 2'(entry_q[0].valid) + 2'(entry_q[1].valid) + 2'(push) - 2'(pop);
  assign out_corner_ready = held <= 2'd1;

  // Entries move towards the head
  always_comb begin
    entry_d   = entry_q;
    data_d    = data_q;
    data_load = '0;
    if (pop) begin
      entry_d[0]   = entry_q[1];
      data_d[0]    = data_q[1];
      data_load[0] = entry_q[1].valid;
      entry_d[1]   = '0;
    end
    if (push) begin
      if (!entry_d[0].valid) begin
        entry_d[0]   = corner_out_beat_r1;
        data_d[0]    = push_data;
        data_load[0] = 1'b1;
      end else begin
        entry_d[1]   = corner_out_beat_r1;
        data_d[1]    = push_data;
        data_load[1] = 1'b1;
      end
    end
  end

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : gen_entry
    elb_tmr_reg_mon #(
        .WIDTH      ($bits(corner_beat_t)),
        .RESET_VALUE('0)
    ) u_tag (
        .clk     (clk),
        .rst_n   (rst_n),
        .enable  (1'b1),
        .d       (entry_d[entry]),
        .q       (entry_q[entry]),
        .disagree(entry_disagree[entry])
    );

    // Data is one copy and needs no reset, since the tags qualify it
    always_ff @(posedge clk) begin
      if (data_load[entry]) begin
        data_q[entry] <= data_d[entry];
      end
    end
  end

  assign out_corner_release = pop && entry_q[0].last;
  assign out_corner_release_slot = entry_q[0].slot;

  // The reset vote also closes the port, so tvalid is low in reset even before the first clock
  // edge has reset the entries
  assign run = (rst_n[0] && rst_n[1]) || (rst_n[0] && rst_n[2]) || (rst_n[1] && rst_n[2]);
  assign m_axis_tvalid = entry_q[0].valid && run;
  assign m_axis_tdata = data_q[0];
  assign m_axis_tdest = {DEST_PORT, entry_q[0].channel};
  assign m_axis_tuser = entry_q[0].first;
  assign m_axis_tlast = entry_q[0].last;

  assign disagree = entry_disagree != '0;

endmodule

// Store write port and arbiter
//
// All four writers are free. The estimator is also modelled as a writer that reads the voted
// value of an offset word and asks to write it moved by one step in the same cycle, which is
// how the step engine uses the port.
module elb_store_fv
  import elb_pkg::*;
(
    input logic                                                  clk,
    input logic [STORE_REQUESTERS-1:0]                           valid,
    input logic [STORE_REQUESTERS-1:0][STORE_ADDR_W-1:0]         index,
    input logic [STORE_REQUESTERS-1:0][STORE_DATA_W-1:0]         data,
    input logic                                                  step_model,
    input logic                                                  step_up
);

  logic                                                   started_q = 1'b0;
  logic [                2:0]                             rst_n;
  logic [STORE_REQUESTERS-1:0]                            request_valid;
  logic [STORE_REQUESTERS-1:0][STORE_DATA_W-1:0]          request_data;
  logic [STORE_REQUESTERS-1:0]                            grant;
  logic                                                   write_valid;
  logic [    STORE_ADDR_W-1:0]                            write_index;
  logic [    STORE_DATA_W-1:0]                            write_data;
  logic [                 1:0]                            write_source;
  logic [     STORE_WORDS-1:0][STORE_DATA_W-1:0]          store_word;
  logic [     STORE_WORDS-1:0][2:0][STORE_DATA_W-1:0]     store_copies;
  gain_t   [SUBADCS-1:0]                                  store_gain;
  offset_t [SUBADCS-1:0]                                  store_offset;
  skew_t   [SUBADCS-1:0]                                  store_skew;
  logic [     BLOCK_LEN_W-1:0]                            store_block_len;
  logic [        BLOCKS_W-1:0]                            store_blocks;
  logic                                                   store_frame_cfg_written;

  logic [    STORE_DATA_W-1:0]                            step_read;
  logic [    STORE_DATA_W-1:0]                            step_value;

  always_ff @(posedge clk) started_q <= 1'b1;
  assign rst_n = {3{started_q}};

  // Estimator model: a step of one LSB on an offset word, away from the ends of its range
  assign step_read  = store_word[index[REQ_LMS]];
  assign step_value = step_up ? step_read + STORE_DATA_W'(1) : step_read - STORE_DATA_W'(1);

  always_comb begin
    if (step_model) begin
      assume (index[REQ_LMS] >= STORE_ADDR_W'(WORD_OFFSET));
      assume (index[REQ_LMS] < STORE_ADDR_W'(WORD_SKEW));
      assume ($signed(step_read) > OFFSET_MIN && $signed(step_read) < OFFSET_MAX);
    end
  end

  always_comb begin
    request_valid = valid;
    request_data  = data;
    if (step_model) request_data[REQ_LMS] = step_value;
  end

  elb_tmr_store #(
      .VARIANT(VARIANT_GOS)
  ) u_store (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .requester_store_valid  (request_valid),
      .requester_store_index  (index),
      .requester_store_data   (request_data),
      .store_requester_grant  (grant),
      .write_valid            (write_valid),
      .write_index            (write_index),
      .write_data             (write_data),
      .write_source           (write_source),
      .store_word             (store_word),
      .store_copies           (store_copies),
      .store_gain             (store_gain),
      .store_offset           (store_offset),
      .store_skew             (store_skew),
      .store_block_len        (store_block_len),
      .store_blocks           (store_blocks),
      .store_frame_cfg_written(store_frame_cfg_written)
  );

  // Previous cycle
  logic                                        past_write_q = 1'b0;
  logic                                        past_step_q = 1'b0;
  logic [    STORE_ADDR_W-1:0]                 past_index_q;
  logic [    STORE_DATA_W-1:0]                 past_data_q;
  logic [    STORE_DATA_W-1:0]                 past_step_value_q;
  logic [     STORE_WORDS-1:0][STORE_DATA_W-1:0] past_word_q;

  always_ff @(posedge clk) begin
    past_write_q <= started_q && write_valid;
    past_step_q <= started_q && step_model && grant[REQ_LMS];
    past_index_q <= write_index;
    past_data_q <= write_data;
    past_step_value_q <= step_value;
    past_word_q <= store_word;
  end

  // One grant, to the first valid requester in priority order
  always_comb begin
    if (started_q) begin
      assert ((grant & (grant - 1'b1)) == '0);
      assert ((grant & ~valid) == '0);
      assert (write_valid == (valid != '0));
      for (int unsigned requester = 0; requester < STORE_REQUESTERS; requester++) begin
        if (valid[requester] && (valid & ((STORE_REQUESTERS'(1) << requester) - 1'b1)) == '0) begin
          assert (grant[requester]);
          assert (write_index == index[requester]);
        end
      end
    end
  end

  // A write lands in its word alone, and nothing else lands on that edge. A step lands as the
  // value read in its own cycle, moved by one step.
  always_comb begin
    if (started_q) begin
      for (int unsigned word = 0; word < STORE_WORDS; word++) begin
        if (past_write_q && past_index_q == STORE_ADDR_W'(word)) begin
          assert (store_word[word] == past_data_q);
        end else begin
          assert (store_word[word] == past_word_q[word]);
        end
      end
      if (past_step_q) begin
        assert (store_word[past_index_q] == past_step_value_q);
      end
    end
  end

endmodule

// Scrubber with the store
//
// The store keeps no reset here, so its copies start in any state, which stands for any
// pattern of upsets before the start. The scrubber leaves reset on the first edge. The bridge
// and the estimator are free writers.
module elb_scrub_fv
  import elb_pkg::*;
(
    input logic                    clk,
    input logic                    bridge_valid,
    input logic [STORE_ADDR_W-1:0] bridge_index,
    input logic [STORE_DATA_W-1:0] bridge_data,
    input logic                    lms_valid,
    input logic [STORE_ADDR_W-1:0] lms_index,
    input logic [STORE_DATA_W-1:0] lms_data,
    input logic                    clear_corrections,
    input logic                    clear_recoveries
);

  localparam logic [2:0] STORE_RUN = 3'b111;
  localparam int unsigned COUNT_W = $clog2(STORE_WORDS);

  logic                                                started_q = 1'b0;
  logic [             2:0]                             rst_n;
  logic [STORE_REQUESTERS-1:0]                         request_valid;
  logic [STORE_REQUESTERS-1:0][STORE_ADDR_W-1:0]       request_index;
  logic [STORE_REQUESTERS-1:0][STORE_DATA_W-1:0]       request_data;
  logic [STORE_REQUESTERS-1:0]                         grant;
  logic                                                write_valid;
  logic [    STORE_ADDR_W-1:0]                         write_index;
  logic [    STORE_DATA_W-1:0]                         write_data;
  logic [                 1:0]                         write_source;
  logic [     STORE_WORDS-1:0][STORE_DATA_W-1:0]       store_word;
  logic [     STORE_WORDS-1:0][2:0][STORE_DATA_W-1:0]  store_copies;
  gain_t   [SUBADCS-1:0]                               store_gain;
  offset_t [SUBADCS-1:0]                               store_offset;
  skew_t   [SUBADCS-1:0]                               store_skew;
  logic [     BLOCK_LEN_W-1:0]                         store_block_len;
  logic [        BLOCKS_W-1:0]                         store_blocks;
  logic                                                store_frame_cfg_written;
  logic                                                recovery_valid;
  logic [    STORE_ADDR_W-1:0]                         recovery_index;
  logic [    STORE_DATA_W-1:0]                         recovery_data;
  logic                                                scrub_valid;
  logic [    STORE_ADDR_W-1:0]                         scrub_index;
  logic [    STORE_DATA_W-1:0]                         scrub_data;
  logic [                15:0]                         corrections;
  logic [                15:0]                         recoveries;
  logic                                                tmr_event;

  always_ff @(posedge clk) started_q <= 1'b1;
  assign rst_n = {3{started_q}};

  always_comb begin
    request_valid = '0;
    request_index = '0;
    request_data = '0;
    request_valid[REQ_RECOVERY] = recovery_valid;
    request_index[REQ_RECOVERY] = recovery_index;
    request_data[REQ_RECOVERY] = recovery_data;
    request_valid[REQ_BRIDGE] = bridge_valid;
    request_index[REQ_BRIDGE] = bridge_index;
    request_data[REQ_BRIDGE] = bridge_data;
    request_valid[REQ_LMS] = lms_valid;
    request_index[REQ_LMS] = lms_index;
    request_data[REQ_LMS] = lms_data;
    request_valid[REQ_SCRUB] = scrub_valid;
    request_index[REQ_SCRUB] = scrub_index;
    request_data[REQ_SCRUB] = scrub_data;
  end

  elb_tmr_store #(
      .VARIANT(VARIANT_GOS)
  ) u_store (
      .clk                    (clk),
      .rst_n                  (STORE_RUN),
      .requester_store_valid  (request_valid),
      .requester_store_index  (request_index),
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

  elb_scrubber #(
      .VARIANT(VARIANT_GOS)
  ) u_scrubber (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .store_copies                  (store_copies),
      .store_word                    (store_word),
      .store_write_valid             (write_valid),
      .store_write_index             (write_index),
      .recovery_store_valid          (recovery_valid),
      .recovery_store_index          (recovery_index),
      .recovery_store_data           (recovery_data),
      .store_recovery_grant          (grant[REQ_RECOVERY]),
      .scrub_store_valid             (scrub_valid),
      .scrub_store_index             (scrub_index),
      .scrub_store_data              (scrub_data),
      .store_scrub_grant             (grant[REQ_SCRUB]),
      .bridge_scrub_clear_corrections(clear_corrections),
      .bridge_scrub_clear_recoveries (clear_recoveries),
      .scrub_corrections             (corrections),
      .scrub_recoveries              (recoveries),
      .scrub_tmr_event               (tmr_event)
  );

  // Recovery value from the specification: a coefficient takes its snapshot limited to the
  // coefficient's range, every other word its reset value
  function automatic logic [STORE_DATA_W-1:0] expected_recovery(
      input logic [STORE_ADDR_W-1:0] index, input logic [STORE_DATA_W-1:0] snapshot);
    logic signed [STORE_DATA_W-1:0] value;
    value = snapshot;
    if (index < STORE_ADDR_W'(WORD_OFFSET)) begin
      if (snapshot > STORE_DATA_W'(GAIN_MAX)) return STORE_DATA_W'(GAIN_MAX);
      if (snapshot < STORE_DATA_W'(GAIN_MIN)) return STORE_DATA_W'(GAIN_MIN);
      return snapshot;
    end else if (index < STORE_ADDR_W'(WORD_SKEW)) begin
      if (value > OFFSET_MAX) return STORE_DATA_W'(OFFSET_MAX);
      if (value < OFFSET_MIN) return STORE_DATA_W'(OFFSET_MIN);
      return snapshot;
    end else if (index < STORE_ADDR_W'(WORD_SNAP_GAIN)) begin
      if (value > SKEW_MAX) return STORE_DATA_W'(SKEW_MAX);
      if (value < SKEW_MIN) return STORE_DATA_W'(SKEW_MIN);
      return snapshot;
    end
    return word_reset(index);
  endfunction

  function automatic logic all_differ(input logic [2:0][STORE_DATA_W-1:0] copies);
    return copies[0] != copies[1] && copies[0] != copies[2] && copies[1] != copies[2];
  endfunction

  function automatic logic two_to_one(input logic [2:0][STORE_DATA_W-1:0] copies);
    return !all_differ(copies) && !(copies[0] == copies[1] && copies[1] == copies[2]);
  endfunction

  // Visit count of our own, one word per cycle in index order
  logic [STORE_ADDR_W-1:0] visit_q = '0;
  logic [STORE_ADDR_W-1:0] recovery_word;

  always_ff @(posedge clk) begin
    if (started_q) begin
      visit_q <= (visit_q == STORE_ADDR_W'(STORE_WORDS - 1)) ? '0 : visit_q + STORE_ADDR_W'(1);
    end
  end

  assign recovery_word = recovery_index + STORE_ADDR_W'(WORD_SNAP_GAIN);

  // Write on the edge before
  logic                    past_write_q = 1'b0;
  logic [STORE_ADDR_W-1:0] past_index_q;

  always_ff @(posedge clk) begin
    past_write_q <= write_valid;
    past_index_q <= write_index;
  end

  always_comb begin
    if (started_q) begin
      // Every word is read once in every STORE_WORDS cycles
      assert (u_scrubber.address_q == visit_q);

      // A rewrite carries the vote of the word as it is in the cycle it lands, so no newer
      // write can be undone by it, and the word really had one copy out
      if (scrub_valid) begin
        assert (scrub_data == store_word[scrub_index]);
        assert (!(past_write_q && past_index_q == scrub_index));
        assert (two_to_one(store_copies[scrub_index]));
        assert (!recovery_valid);
      end

      // A recovery is asked for a word whose three copies all differ, and writes the limited
      // snapshot or the reset value
      if (recovery_valid) begin
        assert (all_differ(store_copies[recovery_index]));
        assert (!(past_write_q && past_index_q == recovery_index));
        assert (recovery_index < STORE_ADDR_W'(STORE_WORDS));
        if (recovery_index < STORE_ADDR_W'(WORD_SNAP_GAIN)) begin
          assert (recovery_data == expected_recovery(recovery_index, store_word[recovery_word]));
        end else begin
          assert (recovery_data == expected_recovery(recovery_index, '0));
        end
        assert (grant[REQ_RECOVERY]);
      end
    end
  end

endmodule

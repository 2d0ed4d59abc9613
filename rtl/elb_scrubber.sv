// Store scrubber
//
// We visit one store word per cycle in index order. The visited word's three copies are muxed
// and registered in the read stage, and in the next cycle the act stage compares them: a
// two-to-one disagreement asks for a scrub rewrite of the vote, and a three-way disagreement
// asks for a recovery from the snapshot or the reset value. Either is cancelled when the word
// was written on the read edge, and a rewrite also when it loses the write port.
module elb_scrubber
  import elb_pkg::*;
#(
    parameter variant_e VARIANT = VARIANT_GOS
) (
    input logic clk,
    input logic [2:0] rst_n,
    input logic [STORE_WORDS-1:0][2:0][STORE_DATA_W-1:0] store_copies,
    input logic [STORE_WORDS-1:0][STORE_DATA_W-1:0] store_word,
    input logic store_write_valid,
    input logic [STORE_ADDR_W-1:0] store_write_index,
    output logic recovery_store_valid,
    output logic [STORE_ADDR_W-1:0] recovery_store_index,
    output logic [STORE_DATA_W-1:0] recovery_store_data,
    input logic store_recovery_grant,
    output logic scrub_store_valid,
    output logic [STORE_ADDR_W-1:0] scrub_store_index,
    output logic [STORE_DATA_W-1:0] scrub_store_data,
    input logic store_scrub_grant,
    input logic bridge_scrub_clear_corrections,
    input logic bridge_scrub_clear_recoveries,
    output logic [15:0] scrub_corrections,
    output logic [15:0] scrub_recoveries,
    output logic scrub_tmr_event
);

  localparam int unsigned COUNT_W = 16;
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;
  localparam logic [STORE_ADDR_W-1:0] ADDRESS_LAST = STORE_ADDR_W'(STORE_WORDS - 1);
  localparam logic [STORE_DATA_W-1:0] OFFSET_HIGH = OFFSET_MAX;
  localparam logic [STORE_DATA_W-1:0] OFFSET_LOW = OFFSET_MIN;
  localparam logic [STORE_DATA_W-1:0] SKEW_HIGH = SKEW_MAX;
  localparam logic [STORE_DATA_W-1:0] SKEW_LOW = SKEW_MIN;
  localparam int unsigned COPIES = 3;
  localparam int unsigned COPY_A = 0;
  localparam int unsigned COPY_B = 1;
  localparam int unsigned COPY_C = 2;

  // Visit in the act stage
  typedef struct packed {
    logic                    written;
    logic [STORE_ADDR_W-1:0] index;
  } visit_t;

  logic       [STORE_ADDR_W-1:0]                   address_q;
  logic       [STORE_ADDR_W-1:0]                   address_d;
  visit_t                                          visit_d;
  visit_t                                          visit_s1;
  logic       [      COPIES-1:0][STORE_DATA_W-1:0] copies_s0;
  logic       [      COPIES-1:0][STORE_DATA_W-1:0] copies_s1;

  // Act stage
  logic                                            agree_ab;
  logic                                            agree_ac;
  logic                                            agree_bc;
  logic                                            all_agree;
  logic                                            three_way;
  logic                                            word_present;
  word_kind_e                                      visit_kind;
  logic       [STORE_DATA_W-1:0]                   voted;
  logic       [STORE_DATA_W-1:0]                   snapshot;
  logic       [STORE_DATA_W-1:0]                   snapshot_limited;
  logic       [STORE_DATA_W-1:0]                   recovery_value;

  // Counters
  logic                                            correction_landed;
  logic                                            recovery_landed;
  logic       [     COUNT_W-1:0]                   corrections_q;
  logic       [     COUNT_W-1:0]                   corrections_d;
  logic                                            corrections_en;
  logic       [     COUNT_W-1:0]                   recoveries_q;
  logic       [     COUNT_W-1:0]                   recoveries_d;
  logic                                            recoveries_en;

  // Address
  assign address_d = (address_q == ADDRESS_LAST) ? '0 : address_q + STORE_ADDR_W'(1);

  elb_tmr_reg #(
      .WIDTH      (STORE_ADDR_W),
      .RESET_VALUE('0)
  ) u_address (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(1'b1),
      .d     (address_d),
      .q     (address_q)
  );

  // Read stage: the copies of the word at address_q, as they are before this edge's write. A
  // write granted in this cycle lands on the same edge, so the visit is marked written.
  always_comb begin
    copies_s0 = '0;
    for (int unsigned word = 0; word < STORE_WORDS; word++) begin
      if (address_q == STORE_ADDR_W'(word)) begin
        copies_s0 = store_copies[word];
      end
    end
  end

  assign visit_d.written = store_write_valid && (store_write_index == address_q);
  assign visit_d.index   = address_q;

  elb_tmr_reg #(
      .WIDTH      ($bits(visit_t)),
      .RESET_VALUE('0)
  ) u_visit (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(1'b1),
      .d     (visit_d),
      .q     (visit_s1)
  );

  // The copies are data and kept in one copy, on the reset of copy 0. An upset here shows at
  // most one false disagreement, whose rewrite writes back the unchanged vote.
  always_ff @(posedge clk or negedge rst_n[0]) begin
    if (!rst_n[0]) begin
      copies_s1 <= '0;
    end else begin
      copies_s1 <= copies_s0;
    end
  end

  // Act stage: classify
  assign agree_ab = copies_s1[COPY_A] == copies_s1[COPY_B];
  assign agree_ac = copies_s1[COPY_A] == copies_s1[COPY_C];
  assign agree_bc = copies_s1[COPY_B] == copies_s1[COPY_C];
  assign all_agree = agree_ab && agree_bc;
  assign three_way = !agree_ab && !agree_ac && !agree_bc;
  assign word_present = word_mask(visit_s1.index, VARIANT) != '0;
  assign visit_kind = word_kind(visit_s1.index);

  assign voted = (copies_s1[COPY_A] & copies_s1[COPY_B])
               | (copies_s1[COPY_A] & copies_s1[COPY_C])
               | (copies_s1[COPY_B] & copies_s1[COPY_C]);

  // Snapshot of a coefficient word, read in the cycle of the recovery
  always_comb begin
    snapshot = '0;
    for (int unsigned word = 0; word < WORD_SNAP_GAIN; word++) begin
      if (visit_s1.index == STORE_ADDR_W'(word)) begin
        snapshot = store_word[WORD_SNAP_GAIN+word];
      end
    end
  end

  always_comb begin
    snapshot_limited = snapshot;
    case (visit_kind)
      KIND_GAIN: begin
        if (snapshot > STORE_DATA_W'(GAIN_MAX)) begin
          snapshot_limited = STORE_DATA_W'(GAIN_MAX);
        end else if (snapshot < STORE_DATA_W'(GAIN_MIN)) begin
          snapshot_limited = STORE_DATA_W'(GAIN_MIN);
        end
      end
      KIND_OFFSET: begin
        if ($signed(snapshot) > OFFSET_MAX) begin
          snapshot_limited = OFFSET_HIGH;
        end else if ($signed(snapshot) < OFFSET_MIN) begin
          snapshot_limited = OFFSET_LOW;
        end
      end
      default: begin
        if ($signed(snapshot) > SKEW_MAX) begin
          snapshot_limited = SKEW_HIGH;
        end else if ($signed(snapshot) < SKEW_MIN) begin
          snapshot_limited = SKEW_LOW;
        end
      end
    endcase
  end

  assign recovery_value = coef_word(visit_s1.index) ? snapshot_limited : word_reset(visit_s1.index);

  // Requests
  assign recovery_store_valid = word_present && three_way && !visit_s1.written;
  assign recovery_store_index = visit_s1.index;
  assign recovery_store_data = recovery_value;

  assign scrub_store_valid = word_present && !all_agree && !three_way && !visit_s1.written;
  assign scrub_store_index = visit_s1.index;
  assign scrub_store_data = voted;

  // Counters, a clear wins over a count in the same cycle
  assign correction_landed = scrub_store_valid && store_scrub_grant;
  assign recovery_landed = recovery_store_valid && store_recovery_grant;

  assign corrections_en = bridge_scrub_clear_corrections || correction_landed;
  assign corrections_d = bridge_scrub_clear_corrections ? '0
                       : corrections_q + COUNT_W'(corrections_q != COUNT_MAX);

  assign recoveries_en = bridge_scrub_clear_recoveries || recovery_landed;
  assign recoveries_d = bridge_scrub_clear_recoveries ? '0
                      : recoveries_q + COUNT_W'(recoveries_q != COUNT_MAX);

  elb_tmr_reg #(
      .WIDTH      (COUNT_W),
      .RESET_VALUE('0)
  ) u_corrections (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(corrections_en),
      .d     (corrections_d),
      .q     (corrections_q)
  );

  elb_tmr_reg #(
      .WIDTH      (COUNT_W),
      .RESET_VALUE('0)
  ) u_recoveries (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(recoveries_en),
      .d     (recoveries_d),
      .q     (recoveries_q)
  );

  assign scrub_corrections = corrections_q;
  assign scrub_recoveries  = recoveries_q;
  assign scrub_tmr_event   = recovery_landed;

endmodule

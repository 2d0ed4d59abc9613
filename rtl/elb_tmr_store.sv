// Triplicated store of the coefficients, their snapshots and the configuration words
//
// Every word is an elb_tmr_word holding only the bits a read can show, and its copies keep
// their own value between writes so that the scrubber can find and repair an upset. The four
// writers share one write port behind a fixed-priority arbiter in which the lowest requester
// wins, and a granted write lands in all three copies on the same edge. The GO variant has no
// skew words at all: their indices read 0 and ignore writes.
module elb_tmr_store
  import elb_pkg::*;
#(
    parameter variant_e VARIANT = VARIANT_GOS
) (
    input logic clk,
    input logic [2:0] rst_n,
    input logic [STORE_REQUESTERS-1:0] requester_store_valid,
    input logic [STORE_REQUESTERS-1:0][STORE_ADDR_W-1:0] requester_store_index,
    input logic [STORE_REQUESTERS-1:0][STORE_DATA_W-1:0] requester_store_data,
    output logic [STORE_REQUESTERS-1:0] store_requester_grant,
    output logic write_valid,
    output logic [STORE_ADDR_W-1:0] write_index,
    output logic [STORE_DATA_W-1:0] write_data,
    output logic [1:0] write_source,
    output logic [STORE_WORDS-1:0][STORE_DATA_W-1:0] store_word,
    output logic [STORE_WORDS-1:0][2:0][STORE_DATA_W-1:0] store_copies,
    output gain_t [SUBADCS-1:0] store_gain,
    output offset_t [SUBADCS-1:0] store_offset,
    output skew_t [SUBADCS-1:0] store_skew,
    output logic [BLOCK_LEN_W-1:0] store_block_len,
    output logic [BLOCKS_W-1:0] store_blocks,
    output logic store_frame_cfg_written
);

  // Writers whose FRAME_CFG write restarts alignment
  localparam logic [STORE_REQUESTERS-1:0] FRAME_CFG_NOTIFY =
      (STORE_REQUESTERS'(1) << REQ_RECOVERY) | (STORE_REQUESTERS'(1) << REQ_BRIDGE);

  // Stored bits of a word
  function automatic int unsigned mask_width(input logic [STORE_DATA_W-1:0] mask);
    int unsigned width;
    width = 0;
    for (int unsigned bit_index = 0; bit_index < STORE_DATA_W; bit_index++) begin
      width += int'(mask[bit_index]);
    end
    return width;
  endfunction

  function automatic logic signed_word(input logic [STORE_ADDR_W-1:0] index);
    word_kind_e kind;
    kind = word_kind(index);
    return kind == KIND_OFFSET || kind == KIND_SKEW;
  endfunction

  // Bit of the read form that holds stored bit position
  function automatic int unsigned source_bit(input logic [STORE_DATA_W-1:0] mask,
                                             input int unsigned position);
    int unsigned found;
    int unsigned source;
    found  = 0;
    source = 0;
    for (int unsigned bit_index = 0; bit_index < STORE_DATA_W; bit_index++) begin
      if (mask[bit_index]) begin
        if (found == position) begin
          source = bit_index;
        end
        found++;
      end
    end
    return source;
  endfunction

  // Masked bits packed from bit 0 up
  function automatic logic [STORE_DATA_W-1:0] pack_bits(input logic [STORE_DATA_W-1:0] value,
                                                        input logic [STORE_DATA_W-1:0] mask);
    logic        [STORE_DATA_W-1:0] packed_value;
    int unsigned                    position;
    packed_value = '0;
    position     = 0;
    for (int unsigned bit_index = 0; bit_index < STORE_DATA_W; bit_index++) begin
      if (mask[bit_index]) begin
        packed_value[position] = value[bit_index];
        position++;
      end
    end
    return packed_value;
  endfunction

  // Read form of a packed value, sign-extended for a signed word
  function automatic logic [STORE_DATA_W-1:0] unpack_bits(
      input logic [STORE_DATA_W-1:0] packed_value, input logic [STORE_DATA_W-1:0] mask,
      input logic is_signed);
    logic        [STORE_DATA_W-1:0] value;
    int unsigned                    position;
    value    = '0;
    position = 0;
    for (int unsigned bit_index = 0; bit_index < STORE_DATA_W; bit_index++) begin
      if (mask[bit_index]) begin
        value[bit_index] = packed_value[position];
        position++;
      end else if (is_signed && position > 0) begin
        value[bit_index] = packed_value[position-1];
      end
    end
    return value;
  endfunction

  // Read form of a written value, ignored bits dropped
  function automatic logic [STORE_DATA_W-1:0] read_form(input logic [STORE_ADDR_W-1:0] index,
                                                        input logic [STORE_DATA_W-1:0] value);
    logic [STORE_DATA_W-1:0] mask;
    mask = word_mask(index, VARIANT);
    case (word_kind(
        index
    ))
      KIND_OFFSET: return STORE_DATA_W'(signed'(value[OFFSET_W-1:0]));
      KIND_SKEW: return (mask == '0) ? '0 : STORE_DATA_W'(signed'(value[SKEW_W-1:0]));
      default: return value & mask;
    endcase
  endfunction

  // Words with flops, and the GO variant's absent words. The generate loops step over the
  // indices of the other kind, so every present word sits at gen_word[i].u_word.
  function automatic int unsigned next_present(input int unsigned index);
    int unsigned next;
    next = index + 1;
    while (next < STORE_WORDS && word_mask(
        STORE_ADDR_W'(next), VARIANT
    ) == '0) begin
      next++;
    end
    return next;
  endfunction

  function automatic int unsigned next_absent(input int unsigned index);
    int unsigned next;
    next = index + 1;
    while (next < STORE_WORDS && word_mask(
        STORE_ADDR_W'(next), VARIANT
    ) != '0) begin
      next++;
    end
    return next;
  endfunction

  logic [STORE_DATA_W-1:0] winner_data;
  logic [ STORE_WORDS-1:0] word_write;

  // Fixed-priority arbiter
  always_comb begin
    store_requester_grant = '0;
    write_valid           = 1'b0;
    write_index           = '0;
    write_source          = '0;
    winner_data           = '0;
    for (int unsigned requester = 0; requester < STORE_REQUESTERS; requester++) begin
      if (requester_store_valid[requester] && !write_valid) begin
        store_requester_grant[requester] = 1'b1;
        write_valid                      = 1'b1;
        write_index                      = requester_store_index[requester];
        write_source                     = 2'(requester);
        winner_data                      = requester_store_data[requester];
      end
    end
  end

  assign write_data = read_form(write_index, winner_data);

  for (genvar word = 0; word < STORE_WORDS; word++) begin : gen_write
    assign word_write[word] = write_valid && (write_index == STORE_ADDR_W'(word));
  end

  // Words
  for (genvar word = 0; word < STORE_WORDS; word = next_present(word)) begin : gen_word
    localparam logic [STORE_DATA_W-1:0] MASK = word_mask(STORE_ADDR_W'(word), VARIANT);
    localparam int unsigned WIDTH = mask_width(MASK);
    localparam logic IS_SIGNED = signed_word(STORE_ADDR_W'(word));
    localparam logic [STORE_DATA_W-1:0] RESET_PACKED = pack_bits(
        word_reset(STORE_ADDR_W'(word)), MASK
    );

    logic [       WIDTH-1:0]                   write_packed;
    logic [       WIDTH-1:0]                   voted;
    logic [             2:0][       WIDTH-1:0] copies;
    logic [STORE_DATA_W-1:0]                   voted_wide;
    logic [             2:0][STORE_DATA_W-1:0] copies_wide;

    // Stored bits, packed from bit 0 up
    for (genvar position = 0; position < WIDTH; position++) begin : gen_bit
      assign write_packed[position] = write_data[source_bit(MASK, position)];
    end

    elb_tmr_word #(
        .WIDTH      (WIDTH),
        .RESET_VALUE(RESET_PACKED[WIDTH-1:0])
    ) u_word (
        .clk   (clk),
        .rst_n (rst_n),
        .enable(word_write[word]),
        .d     (write_packed[WIDTH-1:0]),
        .q     (voted),
        .copies(copies)
    );

    // Read forms
    always_comb begin
      voted_wide = '0;
      voted_wide[WIDTH-1:0] = voted;
      for (int unsigned copy = 0; copy < 3; copy++) begin
        copies_wide[copy] = '0;
        copies_wide[copy][WIDTH-1:0] = copies[copy];
      end
    end

    assign store_word[word] = unpack_bits(voted_wide, MASK, IS_SIGNED);

    for (genvar copy = 0; copy < 3; copy++) begin : gen_copy
      assign store_copies[word][copy] = unpack_bits(copies_wide[copy], MASK, IS_SIGNED);
    end
  end

  // Word 0 is a gain word, present in both variants
  for (
      genvar word = next_absent(0); word < STORE_WORDS; word = next_absent(word)
  ) begin : gen_absent
    assign store_word[word]   = '0;
    assign store_copies[word] = '0;
  end

  // Typed views
  for (genvar k = 0; k < SUBADCS; k++) begin : gen_typed
    assign store_gain[k]   = store_word[WORD_GAIN+k][GAIN_W-1:0];
    assign store_offset[k] = store_word[WORD_OFFSET+k][OFFSET_W-1:0];
    assign store_skew[k]   = store_word[WORD_SKEW+k][SKEW_W-1:0];
  end

  assign store_block_len = store_word[WORD_FRAME_CFG][FRAME_CFG_LEN_LSB+:BLOCK_LEN_W];
  assign store_blocks    = store_word[WORD_FRAME_CFG][FRAME_CFG_BLOCKS_LSB+:BLOCKS_W];

  // Every bridge write or recovery of FRAME_CFG restarts alignment, even with the same value
  assign store_frame_cfg_written = word_write[WORD_FRAME_CFG] && FRAME_CFG_NOTIFY[write_source];

endmodule

// Triplicated store of the coefficients, their snapshots and the frame configuration
//
// Every word is one elb_tmr_reg at its natural width, and consumers only ever see the
// voted value. All writers share one write port behind a fixed-priority arbiter in which
// requester 0 wins, and a granted write lands in all three copies on the same edge. The
// GO variant has no skew words at all: their indices read 0 and ignore writes.
module elb_tmr_store
  import elb_pkg::*;
#(
    parameter variant_e                     VARIANT       = VARIANT_GOS,
    parameter int unsigned                  REQUESTERS    = 1,
    parameter logic        [REQUESTERS-1:0] CONFIG_NOTIFY = '1
) (
    input  logic                                        clk,
    input  logic    [            2:0]                   rst_n,
    input  logic    [ REQUESTERS-1:0]                   requester_store_valid,
    input  logic    [ REQUESTERS-1:0][STORE_ADDR_W-1:0] requester_store_index,
    input  logic    [ REQUESTERS-1:0][STORE_DATA_W-1:0] requester_store_data,
    output logic    [ REQUESTERS-1:0]                   store_requester_grant,
    output logic    [STORE_WORDS-1:0][STORE_DATA_W-1:0] store_word,
    output gain_t   [    SUBADCS-1:0]                   store_gain,
    output offset_t [    SUBADCS-1:0]                   store_offset,
    output skew_t   [    SUBADCS-1:0]                   store_skew,
    output logic    [BLOCK_LEN_W-1:0]                   store_block_len,
    output logic    [   BLOCKS_W-1:0]                   store_blocks,
    output logic                                        store_frame_cfg_written
);

  localparam int unsigned CONFIG_W = BLOCKS_W + BLOCK_LEN_W;
  localparam logic [CONFIG_W-1:0] CONFIG_RESET = {
    FRAME_CFG_RESET[FRAME_CFG_BLOCKS_LSB+:BLOCKS_W], FRAME_CFG_RESET[FRAME_CFG_LEN_LSB+:BLOCK_LEN_W]
  };

  function automatic word_kind_e kind_of(input int unsigned index);
    if (index < WORD_OFFSET) return KIND_GAIN;
    else if (index < WORD_SKEW) return KIND_OFFSET;
    else if (index < WORD_SNAP_GAIN) return KIND_SKEW;
    else if (index < WORD_SNAP_OFFSET) return KIND_GAIN;
    else if (index < WORD_SNAP_SKEW) return KIND_OFFSET;
    else if (index < WORD_FRAME_CFG) return KIND_SKEW;
    else return KIND_CONFIG;
  endfunction

  logic                    write_valid;
  logic                    write_notify;
  logic [STORE_ADDR_W-1:0] write_index;
  logic [STORE_DATA_W-1:0] write_data;
  // Writer of the granted write, for the testbench probe; the bridge is the only writer here
  /* verilator lint_off UNUSEDSIGNAL */
  logic [             1:0] write_source;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ STORE_WORDS-1:0] word_write;
  logic [    CONFIG_W-1:0] config_q;

  assign write_source = 2'd1;

  // Fixed-priority arbiter
  always_comb begin
    store_requester_grant = '0;
    write_valid           = 1'b0;
    write_notify          = 1'b0;
    write_index           = '0;
    write_data            = '0;
    for (int unsigned requester = 0; requester < REQUESTERS; requester++) begin
      if (requester_store_valid[requester] && !write_valid) begin
        store_requester_grant[requester] = 1'b1;
        write_valid                      = 1'b1;
        write_notify                     = CONFIG_NOTIFY[requester];
        write_index                      = requester_store_index[requester];
        write_data                       = requester_store_data[requester];
      end
    end
  end

  // Words
  for (genvar word = 0; word < STORE_WORDS; word++) begin : gen_word
    localparam word_kind_e KIND = kind_of(word);

    assign word_write[word] = write_valid && (write_index == STORE_ADDR_W'(word));

    if (KIND == KIND_SKEW && VARIANT != VARIANT_GOS) begin : gen_absent
      assign store_word[word] = '0;
    end else if (KIND == KIND_GAIN) begin : gen_gain
      gain_t value;

      elb_tmr_reg #(
          .WIDTH      (GAIN_W),
          .RESET_VALUE(GAIN_ONE)
      ) u_word (
          .clk   (clk),
          .rst_n (rst_n),
          .enable(word_write[word]),
          .d     (write_data[GAIN_W-1:0]),
          .q     (value)
      );

      assign store_word[word] = STORE_DATA_W'(value);
    end else if (KIND == KIND_OFFSET) begin : gen_offset
      offset_t value;

      elb_tmr_reg #(
          .WIDTH      (OFFSET_W),
          .RESET_VALUE('0)
      ) u_word (
          .clk   (clk),
          .rst_n (rst_n),
          .enable(word_write[word]),
          .d     (write_data[OFFSET_W-1:0]),
          .q     (value)
      );

      assign store_word[word] = STORE_DATA_W'(signed'(value));
    end else if (KIND == KIND_SKEW) begin : gen_skew
      skew_t value;

      elb_tmr_reg #(
          .WIDTH      (SKEW_W),
          .RESET_VALUE('0)
      ) u_word (
          .clk   (clk),
          .rst_n (rst_n),
          .enable(word_write[word]),
          .d     (write_data[SKEW_W-1:0]),
          .q     (value)
      );

      assign store_word[word] = STORE_DATA_W'(signed'(value));
    end else if (word != WORD_FRAME_CFG) begin : gen_other
      localparam logic [STORE_DATA_W-1:0] MASK = word_mask(word, VARIANT);
      logic [STORE_DATA_W-1:0] value;

      elb_tmr_reg #(
          .WIDTH      (STORE_DATA_W),
          .RESET_VALUE(word_reset(word))
      ) u_word (
          .clk   (clk),
          .rst_n (rst_n),
          .enable(word_write[word]),
          .d     (write_data & MASK),
          .q     (value)
      );

      assign store_word[word] = value;
    end else begin : gen_config
      // Bits 15:6 of FRAME_CFG are not stored
      elb_tmr_reg #(
          .WIDTH      (CONFIG_W),
          .RESET_VALUE(CONFIG_RESET)
      ) u_word (
          .clk(clk),
          .rst_n(rst_n),
          .enable(word_write[word]),
          .d({
            write_data[FRAME_CFG_BLOCKS_LSB+:BLOCKS_W], write_data[FRAME_CFG_LEN_LSB+:BLOCK_LEN_W]
          }),
          .q(config_q)
      );

      always_comb begin
        store_word[word]                                 = '0;
        store_word[word][FRAME_CFG_LEN_LSB+:BLOCK_LEN_W] = config_q[BLOCK_LEN_W-1:0];
        store_word[word][FRAME_CFG_BLOCKS_LSB+:BLOCKS_W] = config_q[CONFIG_W-1-:BLOCKS_W];
      end
    end
  end

  // Typed views
  for (genvar k = 0; k < SUBADCS; k++) begin : gen_typed
    assign store_gain[k]   = store_word[WORD_GAIN+k][GAIN_W-1:0];
    assign store_offset[k] = store_word[WORD_OFFSET+k][OFFSET_W-1:0];
    assign store_skew[k]   = store_word[WORD_SKEW+k][SKEW_W-1:0];
  end

  assign store_block_len = config_q[BLOCK_LEN_W-1:0];
  assign store_blocks    = config_q[CONFIG_W-1-:BLOCKS_W];

  // Any notifying write restarts alignment, even with the same value
  assign store_frame_cfg_written = word_write[WORD_FRAME_CFG] && write_notify;

endmodule

// Shared widths, formats, register map and types of the calibration engine
package elb_pkg;

  // Majority of the three reset copies of a domain
  function automatic logic reset_vote(input logic [2:0] rst_n);
    return (rst_n[0] && rst_n[1]) || (rst_n[0] && rst_n[2]) || (rst_n[1] && rst_n[2]);
  endfunction

  // Variants
  typedef enum logic {
    VARIANT_GO  = 1'b0,
    VARIANT_GOS = 1'b1
  } variant_e;

  // Beat geometry
  localparam int unsigned LANES = 16;
  localparam int unsigned SUBADCS = 4;
  localparam int unsigned GROUPS = LANES / SUBADCS;
  localparam int unsigned SAMPLE_W = 12;
  localparam int unsigned OUT_W = 16;
  localparam int unsigned OUT_FRAC = 4;
  localparam int unsigned BEAT_W = LANES * OUT_W;

  typedef logic signed [SAMPLE_W-1:0] sample_t;
  typedef logic signed [OUT_W-1:0] out_sample_t;
  typedef sample_t [LANES-1:0] raw_beat_t;
  typedef out_sample_t [LANES-1:0] out_beat_t;

  // Gain: unsigned Q1.20, datapath copy rounded to Q1.15
  localparam int unsigned GAIN_W = 21;
  localparam int unsigned GAIN_FRAC = 20;
  localparam int unsigned GAIN_DP_W = 16;
  localparam int unsigned GAIN_DP_FRAC = 15;
  localparam logic [GAIN_W-1:0] GAIN_ONE = 21'd1048576;
  localparam logic [GAIN_W-1:0] GAIN_MIN = 21'd985662;
  localparam logic [GAIN_W-1:0] GAIN_MAX = 21'd1111490;

  // Offset: signed, output LSB with 9 fraction bits
  localparam int unsigned OFFSET_W = 17;
  localparam int unsigned OFFSET_FRAC = 9;
  localparam int signed OFFSET_MIN = -32768;
  localparam int signed OFFSET_MAX = 32768;

  // Skew: signed, aggregate sample period with 20 fraction bits, datapath copy with 16
  localparam int unsigned SKEW_W = 16;
  localparam int unsigned SKEW_FRAC = 20;
  localparam int unsigned SKEW_DP_W = 12;
  localparam int unsigned SKEW_DP_FRAC = 16;
  localparam int signed SKEW_MIN = -20971;
  localparam int signed SKEW_MAX = 20971;

  typedef logic [GAIN_W-1:0] gain_t;
  typedef logic signed [OFFSET_W-1:0] offset_t;
  typedef logic signed [SKEW_W-1:0] skew_t;
  typedef logic [GAIN_DP_W-1:0] gain_dp_t;
  typedef logic signed [SKEW_DP_W-1:0] skew_dp_t;

  // Corrected sample before the skew stage: signed, 4 fraction bits, unsaturated
  localparam int unsigned V_W = 17;
  localparam int unsigned V_FRAC = 4;
  typedef logic signed [V_W-1:0] v_sample_t;

  // Coefficient set that travels with a beat
  typedef struct packed {
    gain_dp_t [SUBADCS-1:0] gain;
    offset_t [SUBADCS-1:0]  offset;
    skew_dp_t [SUBADCS-1:0] skew;
  } coef_set_t;

  // Per-beat sideband carried down the pipeline
  typedef struct packed {
    logic [LANES-1:0] over_range;
    logic frame_sync;
  } beat_flags_t;

  // Input-to-FIFO latency in converter cycles
  localparam int unsigned LATENCY_GOS = 12;
  localparam int unsigned LATENCY_GO = 7;

  // Registers from the sample port to the corrected output beat, counting the ingress register
  localparam int unsigned DP_STAGES_GOS = 10;
  localparam int unsigned DP_STAGES_GO = 5;

  // Framing
  localparam int unsigned BLOCK_LEN_W = 6;
  localparam int unsigned BLOCK_LEN_MAX = 32;
  localparam int unsigned BLOCKS_W = 16;
  localparam int unsigned FRAME_POS_W = BLOCK_LEN_W + BLOCKS_W;
  localparam int unsigned LOCK_AGREEMENTS = 4;

  typedef enum logic [1:0] {
    FRAME_SEARCH  = 2'd0,
    FRAME_CONFIRM = 2'd1,
    FRAME_LOCKED  = 2'd2
  } frame_state_e;

  // Output FIFO
  localparam int unsigned FIFO_DEPTH = 64;
  localparam int unsigned FIFO_ADDR_W = 6;
  localparam int unsigned FIFO_PTR_W = FIFO_ADDR_W + 1;
  localparam int unsigned FIFO_FILL_LEVEL = 16;

  typedef struct packed {
    logic block_start;
    logic block_end;
  } fifo_tag_t;

  function automatic logic [FIFO_PTR_W-1:0] gray_to_bin(input logic [FIFO_PTR_W-1:0] gray);
    logic [FIFO_PTR_W-1:0] bin;
    bin[FIFO_PTR_W-1] = gray[FIFO_PTR_W-1];
    for (int bit_index = FIFO_PTR_W - 2; bit_index >= 0; bit_index--) begin
      bin[bit_index] = bin[bit_index+1] ^ gray[bit_index];
    end
    return bin;
  endfunction

  function automatic logic [FIFO_PTR_W-1:0] bin_to_gray(input logic [FIFO_PTR_W-1:0] bin);
    return bin ^ (bin >> 1);
  endfunction

  localparam int unsigned DROP_COUNT_W = 16;

  // TMR store words
  localparam int unsigned STORE_ADDR_W = 6;
  localparam int unsigned STORE_DATA_W = 32;
  localparam int unsigned WORD_GAIN = 0;
  localparam int unsigned WORD_OFFSET = 4;
  localparam int unsigned WORD_SKEW = 8;
  localparam int unsigned WORD_SNAP_GAIN = 12;
  localparam int unsigned WORD_SNAP_OFFSET = 16;
  localparam int unsigned WORD_SNAP_SKEW = 20;
  localparam int unsigned WORD_FRAME_CFG = 24;
  localparam int unsigned STORE_WORDS = 25;

  typedef enum logic [1:0] {
    KIND_GAIN   = 2'd0,
    KIND_OFFSET = 2'd1,
    KIND_SKEW   = 2'd2,
    KIND_CONFIG = 2'd3
  } word_kind_e;

  // APB register map, byte addresses
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_VERSION = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_ALARM = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_ALARM_MASK = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_CONV_STATUS = 12'h01C;

  // Converter-side window: 0x100 + 4 x store word, then converter status
  localparam logic [APB_ADDR_W-1:0] REG_CONV_BASE = 12'h100;
  localparam logic [APB_ADDR_W-1:0] REG_GAIN0 = 12'h100;
  localparam logic [APB_ADDR_W-1:0] REG_OFFSET0 = 12'h110;
  localparam logic [APB_ADDR_W-1:0] REG_SKEW0 = 12'h120;
  localparam logic [APB_ADDR_W-1:0] REG_SNAP_GAIN0 = 12'h130;
  localparam logic [APB_ADDR_W-1:0] REG_SNAP_OFFSET0 = 12'h140;
  localparam logic [APB_ADDR_W-1:0] REG_SNAP_SKEW0 = 12'h150;
  localparam logic [APB_ADDR_W-1:0] REG_FRAME_CFG = 12'h160;
  localparam logic [APB_ADDR_W-1:0] REG_OVR_CAPTURE = 12'h200;
  localparam logic [APB_ADDR_W-1:0] REG_FRAME_STATUS = 12'h204;
  localparam logic [APB_ADDR_W-1:0] REG_DROP_COUNT = 12'h208;

  localparam logic [31:0] ID_VALUE_GO = 32'h454C_4200;
  localparam logic [31:0] ID_VALUE_GOS = 32'h454C_4201;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;

  // FRAME_CFG fields
  localparam int unsigned FRAME_CFG_LEN_LSB = 0;
  localparam int unsigned FRAME_CFG_BLOCKS_LSB = 16;
  localparam logic [31:0] FRAME_CFG_RESET = 32'h0001_0010;

  // Alarm bits, sticky in the system domain
  localparam int unsigned ALARM_OVERFLOW = 0;
  localparam int unsigned ALARM_UNDERFLOW = 1;
  localparam int unsigned ALARM_FRAME = 2;
  localparam int unsigned ALARM_OVER_RANGE = 3;
  localparam int unsigned ALARMS = 4;
  localparam logic [31:0] ALARM_MASK_RESET = 32'h0000_000F;

  // Converter-side events sent to the system side as toggles
  localparam int unsigned EVENT_OVERFLOW = 0;
  localparam int unsigned EVENT_FRAME = 1;
  localparam int unsigned EVENT_OVER_RANGE = 2;
  localparam int unsigned EVENTS = 3;

  // Converter-side status carried by the mailbox
  typedef struct packed {
    logic [SUBADCS-1:0] over_range;
    frame_state_e frame_state;
  } conv_status_t;

  localparam int unsigned CONV_STATUS_W = $bits(conv_status_t);

  // Status word fields
  localparam int unsigned STATUS_LEVEL_LSB = 0;
  localparam int unsigned STATUS_LEVEL_W = 7;
  localparam int unsigned STATUS_OVERFLOW = 7;
  localparam int unsigned STATUS_UNDERFLOW = 8;
  localparam int unsigned STATUS_FRAME_LOCK = 9;
  localparam int unsigned STATUS_CONV_READY = 10;
  localparam int unsigned STATUS_STREAM_ACTIVE = 11;
  localparam int unsigned STATUS_OVER_RANGE_LSB = 16;

endpackage

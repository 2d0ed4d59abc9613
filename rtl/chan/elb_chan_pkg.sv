// Shared widths, formats, tags and register map of the channelizer
package elb_chan_pkg;

  // Input stream, Elbeuf-TIADC's output format
  localparam int unsigned LANES = 16;
  localparam int unsigned SAMPLE_W = 16;
  localparam int unsigned SAMPLE_FRAC = 4;
  localparam int unsigned BEAT_W = LANES * SAMPLE_W;
  localparam int unsigned IN_USER_W = 2;
  localparam int unsigned USER_START = 0;
  localparam int unsigned USER_BREAK = 1;

  // Filter bank
  localparam int unsigned BRANCHES = 64;
  localparam int unsigned DECIMATION = 32;
  localparam int unsigned TAPS_PER_BRANCH = 4;
  localparam int unsigned CHANNELS = 32;
  localparam int unsigned HISTORY_BEATS = 16;
  localparam int unsigned BEATS_PER_FRAME = DECIMATION / LANES;
  localparam int unsigned FRAMES_PER_GROUP = 8;
  localparam int unsigned BEATS_PER_GROUP = BEATS_PER_FRAME * FRAMES_PER_GROUP;
  localparam int unsigned FRAME_W = $clog2(FRAMES_PER_GROUP);

  // Internal data: 7 fraction bits below the 12.4 code, so the product of a code and a
  // coefficient (21 fraction bits) drops 14 bits with rounding
  localparam int unsigned DATA_W = 24;
  localparam int unsigned DATA_FRAC = 7;
  localparam int unsigned BRANCH_SHIFT = 14;
  localparam int unsigned FFT_POINTS = 32;
  localparam int unsigned POINTS_PER_CYCLE = 16;

  // Split output 2 X[c], one bit wider than the FFT data
  localparam int unsigned SPLIT_W = DATA_W + 1;

  // Channel gain 4.12 and the output rounding of 2 X[c] * gain to the 12.4 code
  localparam int unsigned GAIN_W = 16;
  localparam int unsigned GAIN_FRAC = 12;
  localparam logic [GAIN_W-1:0] GAIN_ONE = 16'h1000;
  localparam int unsigned OUT_SHIFT = DATA_FRAC + GAIN_FRAC + 1;
  localparam int unsigned OUT_W = 16;

  // Output ports and corner turn
  localparam int unsigned PORTS = 2;
  localparam int unsigned PORT_CHANNELS = CHANNELS / PORTS;
  localparam int unsigned SET_CHANNELS = 8;
  localparam int unsigned SAMPLES_PER_BEAT = FRAMES_PER_GROUP;
  localparam int unsigned OUT_SAMPLE_W = 2 * OUT_W;
  localparam int unsigned BANKS = 8;
  localparam int unsigned SLOTS = 4;
  localparam int unsigned BANK_DEPTH = SLOTS * PORT_CHANNELS;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int unsigned DEST_W = 5;
  localparam int unsigned SLOT_COUNT_W = $clog2(SLOTS + 1);

  // Latency from the acceptance of a group's last input beat to its first output beat
  localparam int unsigned LATENCY_LIMIT = 48;

  // Fixed cycle counts from the acceptance of a beat: to the first valid output beat of the group
  // that the beat completes (beat 15), and from a group's second beat to the cycle whose gains
  // and mask the group latches and to its admission on each port. They add up the units'
  // latencies: ingress and filter 4 cycles to the FFT, FFT 14 to the post stage, post stage 12
  // to set 0 and 13 to set 1 (gains latched 5 cycles after part 0 arrives), corner turn and
  // output buffer 3 from set 1 to tvalid.
  localparam int unsigned LATENCY_CYCLES = 34;
  localparam int unsigned CONFIG_CYCLES = 23;
  localparam int unsigned ADMIT_CYCLES = 30;

  // Corner-turn slots and the tag of a beat read from them
  localparam int unsigned LOCAL_CHANNEL_W = $clog2(PORT_CHANNELS);
  localparam int unsigned SLOT_INDEX_W = $clog2(SLOTS);

  typedef enum logic [2:0] {
    SLOT_FREE     = 3'd0,
    SLOT_WRITING  = 3'd1,
    SLOT_FULL     = 3'd2,
    SLOT_READING  = 3'd3,
    SLOT_DRAINING = 3'd4
  } slot_state_e;

  typedef struct packed {
    logic                       valid;
    logic [SLOT_INDEX_W-1:0]    slot;
    logic                       first;
    logic                       last;
    logic [LOCAL_CHANNEL_W-1:0] channel;
  } corner_beat_t;

  typedef logic signed [SAMPLE_W-1:0] sample_t;
  typedef logic signed [DATA_W-1:0] data_t;
  typedef logic signed [SPLIT_W-1:0] split_t;

  typedef struct packed {
    data_t im;
    data_t re;
  } cdata_t;

  typedef struct packed {
    split_t im;
    split_t re;
  } csplit_t;

  // Output sample as sent, {Q, I}
  typedef struct packed {
    logic signed [OUT_W-1:0] q;
    logic signed [OUT_W-1:0] i;
  } out_sample_t;

  // Tag of a frame half between ingress, filter, FFT and post stage. half: 0 for the part
  // formed after the frame's first beat, 1 after its second. history_ok: all 16 beats of the
  // frame's history came after the current anchor.
  typedef struct packed {
    logic               half;
    logic [FRAME_W-1:0] frame;
    logic               history_ok;
  } frame_tag_t;

  // Tag of one set of eight channels from the post stage to a port's corner turn. mask is the
  // port's enabled mask latched for the group, valid with frame 0.
  typedef struct packed {
    logic                     set;
    logic [FRAME_W-1:0]       frame;
    logic                     history_ok;
    logic [PORT_CHANNELS-1:0] mask;
  } set_tag_t;

  // Configuration as voted in the register block
  localparam int unsigned BLOCK_LEN_W = 10;
  localparam logic [BLOCK_LEN_W-1:0] BLOCK_LEN_RESET = 10'd16;

  typedef struct packed {
    logic                                enable;
    logic [BLOCK_LEN_W-1:0]              block_len;
    logic [CHANNELS-1:0]                 mask;
    logic [CHANNELS-1:0][GAIN_W-1:0]     gain;
  } config_t;

  // APB4
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned COUNT_W = 32;

  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_VERSION = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_CONTROL = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_BLOCK_LEN = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_CHAN_MASK = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_ALARM = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_ALARM_MASK = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] REG_ALIGN_ERRORS = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_BREAKS = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_DROPS0 = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_DROPS1 = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] REG_SATURATIONS = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_UPSETS = 12'h034;
  localparam logic [APB_ADDR_W-1:0] REG_GAIN_BASE = 12'h100;

  localparam logic [31:0] ID_VALUE = 32'h454C_4243;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;

  // CONTROL
  localparam int unsigned CONTROL_ENABLE = 0;
  localparam int unsigned CONTROL_REALIGN = 1;

  // ALARM and ALARM_MASK
  localparam int unsigned ALARM_W = 4;
  localparam int unsigned ALARM_ALIGN = 0;
  localparam int unsigned ALARM_OVERFLOW0 = 1;
  localparam int unsigned ALARM_OVERFLOW1 = 2;
  localparam int unsigned ALARM_SATURATION = 3;

  // STATUS and the status port
  localparam int unsigned STATUS_ENABLED = 0;
  localparam int unsigned STATUS_ALIGNED = 1;
  localparam int unsigned STATUS_HISTORY_FULL = 2;
  localparam int unsigned STATUS_SLOTS0_LSB = 4;
  localparam int unsigned STATUS_SLOTS1_LSB = 8;
  localparam int unsigned STATUS_ALARM_LSB = 12;

endpackage

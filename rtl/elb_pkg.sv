// Shared widths, formats, register map and types of the calibration engine
package elb_pkg;

  // a >= b for signed words, as a log-depth tree. Synthesis builds a plain compare as a ripple
  // chain, which is too slow in front of the estimator's clamp and centring registers.
  localparam int unsigned TREE_COMPARE_W = 32;
  localparam int unsigned TREE_COMPARE_LEVELS = $clog2(TREE_COMPARE_W);

  function automatic logic at_least(input logic signed [TREE_COMPARE_W-1:0] a,
                                    input logic signed [TREE_COMPARE_W-1:0] b);
    logic [TREE_COMPARE_W-1:0] greater;
    logic [TREE_COMPARE_W-1:0] equal;
    logic [TREE_COMPARE_W-1:0] a_offset;
    logic [TREE_COMPARE_W-1:0] b_offset;
    a_offset = {~a[TREE_COMPARE_W-1], a[TREE_COMPARE_W-2:0]};
    b_offset = {~b[TREE_COMPARE_W-1], b[TREE_COMPARE_W-2:0]};
    greater  = a_offset & ~b_offset;
    equal    = ~(a_offset ^ b_offset);
    for (int unsigned level = 0; level < TREE_COMPARE_LEVELS; level++) begin
      for (int unsigned pair = 0; pair < (TREE_COMPARE_W >> (level + 1)); pair++) begin
        greater[pair] = greater[2*pair+1] || (equal[2*pair+1] && greater[2*pair]);
        equal[pair]   = equal[2*pair+1] && equal[2*pair];
      end
    end
    return greater[0] || equal[0];
  endfunction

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

  // A block that does not follow the last written beat carries after_break on its first entry
  typedef struct packed {
    logic after_break;
    logic block_start;
    logic block_end;
  } fifo_tag_t;

  // AXI4-Stream tuser: block start in bit 0, break mark in bit 1
  localparam int unsigned AXIS_USER_W = 2;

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
  localparam int unsigned WORD_LOOP_CTRL = 25;
  localparam int unsigned WORD_LOOP_ACQ = 26;
  localparam int unsigned WORD_LOOP_TRACK = 27;
  localparam int unsigned WORD_LOCK_CFG = 28;
  localparam int unsigned WORD_RUNAWAY_CFG = 29;
  localparam int unsigned WORD_MON_CFG = 30;
  localparam int unsigned WORD_MON_LEVEL = 31;
  localparam int unsigned WORD_MON_OVR = 32;
  localparam int unsigned WORD_DWELL_CFG = 33;
  localparam int unsigned WORD_CHANGE_CFG = 34;
  localparam int unsigned WORD_CENTRE_CFG = 35;
  localparam int unsigned WORD_ALPHA_CFG = 36;
  localparam int unsigned STORE_WORDS = 37;

  typedef enum logic [1:0] {
    KIND_GAIN   = 2'd0,
    KIND_OFFSET = 2'd1,
    KIND_SKEW   = 2'd2,
    KIND_CONFIG = 2'd3
  } word_kind_e;

  function automatic word_kind_e word_kind(input logic [STORE_ADDR_W-1:0] index);
    if (index < STORE_ADDR_W'(WORD_OFFSET)) return KIND_GAIN;
    else if (index < STORE_ADDR_W'(WORD_SKEW)) return KIND_OFFSET;
    else if (index < STORE_ADDR_W'(WORD_SNAP_GAIN)) return KIND_SKEW;
    else if (index < STORE_ADDR_W'(WORD_SNAP_OFFSET)) return KIND_GAIN;
    else if (index < STORE_ADDR_W'(WORD_SNAP_SKEW)) return KIND_OFFSET;
    else if (index < STORE_ADDR_W'(WORD_FRAME_CFG)) return KIND_SKEW;
    else return KIND_CONFIG;
  endfunction

  // Skew words and their snapshots, absent in GO
  function automatic logic skew_word(input logic [STORE_ADDR_W-1:0] index);
    return word_kind(index) == KIND_SKEW;
  endfunction

  // Coefficient words (not snapshots, not configuration)
  function automatic logic coef_word(input logic [STORE_ADDR_W-1:0] index);
    return index < STORE_ADDR_W'(WORD_SNAP_GAIN);
  endfunction

  // Store writers in priority order, lowest index wins
  localparam int unsigned STORE_REQUESTERS = 4;
  localparam int unsigned REQ_RECOVERY = 0;
  localparam int unsigned REQ_BRIDGE = 1;
  localparam int unsigned REQ_LMS = 2;
  localparam int unsigned REQ_SCRUB = 3;

  // Loops: three types, four coefficients each, in step order
  localparam int unsigned LOOP_TYPES = 3;
  localparam int unsigned LOOP_OFFSET = 0;
  localparam int unsigned LOOP_GAIN = 1;
  localparam int unsigned LOOP_SKEW = 2;
  localparam int unsigned COEFS = LOOP_TYPES * SUBADCS;
  localparam int unsigned COEF_OFFSET0 = 0;
  localparam int unsigned COEF_GAIN0 = 4;
  localparam int unsigned COEF_SKEW0 = 8;

  // Store word of coefficient slot c (offsets, gains, skews) and of its snapshot
  function automatic logic [STORE_ADDR_W-1:0] coef_index(input int unsigned coef);
    int unsigned loop_type;
    loop_type = coef / SUBADCS;
    case (loop_type)
      LOOP_OFFSET: return STORE_ADDR_W'(WORD_OFFSET + coef % SUBADCS);
      LOOP_GAIN: return STORE_ADDR_W'(WORD_GAIN + coef % SUBADCS);
      default: return STORE_ADDR_W'(WORD_SKEW + coef % SUBADCS);
    endcase
  endfunction

  function automatic logic [STORE_ADDR_W-1:0] snap_index(input int unsigned coef);
    return coef_index(coef) + STORE_ADDR_W'(WORD_SNAP_GAIN);
  endfunction

  // Vote window, window sums and per-beat decisions
  localparam int unsigned VOTE_WINDOW = 256;
  localparam int unsigned WINDOW_COUNT_W = 9;
  localparam int unsigned DECISION_W = 4;
  localparam int unsigned VOTE_SUM_W = 12;
  localparam int unsigned DECISIONS = 11;
  localparam int unsigned DECISION_OFFSET0 = 0;
  localparam int unsigned DECISION_GAIN1 = 4;
  localparam int unsigned DECISION_SKEW0 = 7;

  typedef logic signed [DECISION_W-1:0] decision_t;
  typedef logic signed [VOTE_SUM_W-1:0] vote_sum_t;

  // Sign of a closed window's sum
  typedef enum logic [1:0] {
    SUM_ZERO     = 2'd0,
    SUM_POSITIVE = 2'd1,
    SUM_NEGATIVE = 2'd3
  } sum_sign_e;

  // Entries skipped after the last write of a step sequence. GOS skips one more, because the
  // differentiator of a beat reaches back into the beat before it.
  localparam int unsigned VOTE_SETTLE_GOS = DP_STAGES_GOS + 3;
  localparam int unsigned VOTE_SETTLE_GO = DP_STAGES_GO + 2;

  // Step exponents and lock parameters
  localparam int unsigned EXPONENT_W = 5;
  localparam int unsigned EXPONENT_MIN = 12;
  localparam int unsigned EXPONENT_MAX = 20;
  localparam int unsigned STEP_UNIT_SHIFT = 20;
  localparam int unsigned LOCK_COUNT_W = 8;
  localparam int unsigned NET_W = LOCK_COUNT_W + 1;

  // Gears, dwell and change detection. The gear rises only while a + gear < t, so it never
  // passes EXPONENT_MAX - EXPONENT_MIN, and the dwell stays below D * 2^(t - a - 1).
  localparam int unsigned GEAR_W = 4;
  localparam int unsigned GEAR_MAX = EXPONENT_MAX - EXPONENT_MIN;
  localparam int unsigned DWELL_CFG_W = 10;
  localparam int unsigned DWELL_W = DWELL_CFG_W + GEAR_MAX - 1;
  localparam int unsigned CHANGE_COUNT_W = 12;
  localparam int unsigned CHANGE_NET_W = CHANGE_COUNT_W + 1;
  localparam int unsigned CHANGE_BLOCK_MIN = 16;
  localparam int unsigned DROP_COUNT_FIELD_W = 4;
  localparam int unsigned CENTRE_BAND_W = 16;

  typedef enum logic {
    COEF_ACQUIRE = 1'b0,
    COEF_LOCKED  = 1'b1
  } coef_state_e;

  // Loop state of one decision-driven coefficient
  typedef struct packed {
    coef_state_e                    state;
    logic [GEAR_W-1:0]              gear;
    logic                           last_up;
    logic [LOCK_COUNT_W-1:0]        alt_run;
    logic [LOCK_COUNT_W-1:0]        clamp_run;
    logic [LOCK_COUNT_W-1:0]        lock_steps;
    logic signed [NET_W-1:0]        lock_net;
    logic [DWELL_W-1:0]             dwell;
    logic [CHANGE_COUNT_W-1:0]      change_steps;
    logic signed [CHANGE_NET_W-1:0] change_net;
    logic [DROP_COUNT_FIELD_W-1:0]  drops;
  } coef_fsm_t;

  localparam coef_fsm_t COEF_FSM_RESET = '{
      state: COEF_ACQUIRE,
      gear: '0,
      last_up: 1'b0,
      alt_run: '0,
      clamp_run: '0,
      lock_steps: '0,
      lock_net: '0,
      dwell: '0,
      change_steps: '0,
      change_net: '0,
      drops: '0
  };

  // Readable loop state of one coefficient (LOOP_STATE register)
  typedef struct packed {
    logic [LOCK_COUNT_W-1:0] clamp_run;
    logic [LOCK_COUNT_W-1:0] alt_run;
    logic [2:0]              reserved_high;
    logic [EXPONENT_W-1:0]   exponent;
    logic [6:0]              reserved_low;
    logic                    locked;
  } coef_status_t;

  // Readable gear of one coefficient (LOOP_GEAR register)
  localparam int unsigned GEAR_DWELL_FIELD_W = 18;

  typedef struct packed {
    logic [1:0]                    reserved_high;
    logic [GEAR_DWELL_FIELD_W-1:0] dwell;
    logic [3:0]                    reserved_low;
    logic [DROP_COUNT_FIELD_W-1:0] drops;
    logic [GEAR_W-1:0]             gear;
  } coef_gear_t;

  // FRAME_CFG fields
  localparam int unsigned FRAME_CFG_LEN_LSB = 0;
  localparam int unsigned FRAME_CFG_BLOCKS_LSB = 16;
  localparam logic [31:0] FRAME_CFG_RESET = 32'h0001_0010;

  // LOOP_CTRL fields
  localparam int unsigned LOOP_CTRL_ENABLE_LSB = 0;
  localparam int unsigned LOOP_CTRL_HOLD_LSB = 8;
  localparam logic [31:0] LOOP_CTRL_RESET = 32'h0000_0000;

  // LOOP_ACQ and LOOP_TRACK: one exponent per loop type, at bits 8t+4:8t
  localparam int unsigned LOOP_EXP_FIELD_W = 8;

  // LOCK_CFG fields
  localparam int unsigned LOCK_CFG_STEPS_LSB = 0;
  localparam int unsigned LOCK_CFG_BALANCE_LSB = 8;
  localparam int unsigned LOCK_CFG_ALT_LSB = 24;

  // DWELL_CFG: one dwell per loop type, at bits 10t+9:10t
  localparam int unsigned DWELL_CFG_MIN = 1;

  // CHANGE_CFG fields
  localparam int unsigned CHANGE_CFG_LENGTH_LSB = 0;
  localparam int unsigned CHANGE_CFG_BOUND_LSB = 16;

  // CENTRE_CFG: dead band of the gain set, then of the skew set
  localparam int unsigned CENTRE_CFG_GAIN_LSB = 0;
  localparam int unsigned CENTRE_CFG_SKEW_LSB = 16;

  // Estimator configuration at reset, chosen with the loop model
  localparam logic [31:0] LOOP_ACQ_RESET = 32'h000D_0C0C;
  localparam logic [31:0] LOOP_TRACK_RESET = 32'h0014_1414;
  localparam logic [31:0] LOCK_CFG_RESET = 32'h1000_0410;
  localparam logic [31:0] DWELL_CFG_RESET = 32'h2004_0010;
  localparam logic [31:0] CHANGE_CFG_RESET = 32'h00B0_0400;
  localparam logic [31:0] CENTRE_CFG_RESET = 32'h0800_0800;

  // ALPHA_CFG: three signed powers of two, term t in byte t
  localparam int unsigned ALPHA_TERMS = 3;
  localparam int unsigned ALPHA_FIELD_W = 8;
  localparam int unsigned ALPHA_SHIFT_W = 4;
  localparam int unsigned ALPHA_NEG_BIT = 6;
  localparam int unsigned ALPHA_ON_BIT = 7;
  localparam int unsigned ALPHA_SHIFT_MIN = 1;
  localparam int unsigned ALPHA_SHIFT_MAX = 12;
  localparam logic [31:0] ALPHA_CFG_RESET = 32'h0000_0000;

  typedef struct packed {
    logic                     on;
    logic                     negative;
    logic [ALPHA_SHIFT_W-1:0] shift;
  } alpha_term_t;

  typedef alpha_term_t [ALPHA_TERMS-1:0] alpha_cfg_t;

  function automatic alpha_cfg_t alpha_terms(input logic [31:0] word);
    alpha_cfg_t terms;
    for (int unsigned term = 0; term < ALPHA_TERMS; term++) begin
      terms[term].on = word[term*ALPHA_FIELD_W+ALPHA_ON_BIT];
      terms[term].negative = word[term*ALPHA_FIELD_W+ALPHA_NEG_BIT];
      terms[term].shift = word[term*ALPHA_FIELD_W+:ALPHA_SHIFT_W];
    end
    return terms;
  endfunction

  // RUNAWAY_CFG: consecutive clamped steps that make a runaway
  localparam logic [31:0] RUNAWAY_CFG_RESET = 32'h0000_0008;

  // Health monitor configuration
  localparam int unsigned MON_CFG_SHORT_LSB = 0;
  localparam int unsigned MON_CFG_LONG_LSB = 8;
  localparam int unsigned MON_CFG_HOLDOFF_LSB = 16;
  localparam int unsigned MON_SHORT_LOG_MIN = 4;
  localparam int unsigned MON_SHORT_LOG_MAX = 8;
  localparam int unsigned MON_LONG_LOG_MIN = 8;
  localparam int unsigned MON_LONG_LOG_MAX = 15;
  localparam logic [31:0] MON_CFG_RESET = 32'h0008_0C06;
  localparam int unsigned MON_LEVEL_DEAD_LSB = 0;
  localparam int unsigned MON_LEVEL_DEAD_W = 11;
  localparam int unsigned MON_LEVEL_FS4_LSB = 16;
  localparam logic [31:0] MON_LEVEL_RESET = 32'h0080_0010;
  localparam int unsigned MON_OVR_COUNT_LSB = 0;
  localparam int unsigned MON_OVR_LIMIT_LSB = 16;
  localparam int unsigned LEAKY_W = 16;
  localparam int unsigned LEAKY_GAIN = 15;
  localparam int unsigned LEAKY_TRIP = 240;
  localparam logic [31:0] MON_OVR_RESET = 32'hFFFF_0003;

  // Monitor events, one-cycle pulses
  localparam int unsigned MON_EVENTS = 5;
  localparam int unsigned MON_EVENT_DEAD = 0;
  localparam int unsigned MON_EVENT_OVR_RATE = 1;
  localparam int unsigned MON_EVENT_FS4 = 2;
  localparam int unsigned MON_EVENT_STUCK = 3;
  localparam int unsigned MON_EVENT_MISSING = 4;

  // Monitor flags carried to the estimator, the registers and the status word
  typedef struct packed {
    logic [SUBADCS-1:0] missing;
    logic [SUBADCS-1:0] stuck;
    logic               fs4;
    logic               over_range;
    logic               dead;
    logic               gate;
  } mon_flags_t;

  // Reset value of every store word in its 32-bit register form
  function automatic logic [STORE_DATA_W-1:0] word_reset(input logic [STORE_ADDR_W-1:0] index);
    case (index)
      STORE_ADDR_W'(WORD_FRAME_CFG): return FRAME_CFG_RESET;
      STORE_ADDR_W'(WORD_LOOP_CTRL): return LOOP_CTRL_RESET;
      STORE_ADDR_W'(WORD_LOOP_ACQ): return LOOP_ACQ_RESET;
      STORE_ADDR_W'(WORD_LOOP_TRACK): return LOOP_TRACK_RESET;
      STORE_ADDR_W'(WORD_LOCK_CFG): return LOCK_CFG_RESET;
      STORE_ADDR_W'(WORD_RUNAWAY_CFG): return RUNAWAY_CFG_RESET;
      STORE_ADDR_W'(WORD_MON_CFG): return MON_CFG_RESET;
      STORE_ADDR_W'(WORD_MON_LEVEL): return MON_LEVEL_RESET;
      STORE_ADDR_W'(WORD_MON_OVR): return MON_OVR_RESET;
      STORE_ADDR_W'(WORD_DWELL_CFG): return DWELL_CFG_RESET;
      STORE_ADDR_W'(WORD_CHANGE_CFG): return CHANGE_CFG_RESET;
      STORE_ADDR_W'(WORD_CENTRE_CFG): return CENTRE_CFG_RESET;
      STORE_ADDR_W'(WORD_ALPHA_CFG): return ALPHA_CFG_RESET;
      default: return (word_kind(index) == KIND_GAIN) ? 32'(GAIN_ONE) : '0;
    endcase
  endfunction

  // Bits of a store word that are stored, in the 32-bit form a read returns. A signed word
  // stores its sign bit at the top of its field and reads it sign-extended.
  function automatic logic [STORE_DATA_W-1:0] word_mask(input logic [STORE_ADDR_W-1:0] index,
                                                        input variant_e variant);
    case (index)
      STORE_ADDR_W'(WORD_FRAME_CFG): return 32'hFFFF_003F;
      STORE_ADDR_W'(WORD_LOOP_CTRL):
      return (variant == VARIANT_GOS) ? 32'h0000_0707 : 32'h0000_0303;
      STORE_ADDR_W'(WORD_LOOP_ACQ), STORE_ADDR_W'(WORD_LOOP_TRACK): return 32'h001F_1F1F;
      STORE_ADDR_W'(WORD_LOCK_CFG): return 32'hFF00_FFFF;
      STORE_ADDR_W'(WORD_RUNAWAY_CFG): return 32'h0000_00FF;
      STORE_ADDR_W'(WORD_MON_CFG): return 32'h00FF_0F0F;
      STORE_ADDR_W'(WORD_MON_LEVEL): return 32'h00FF_07FF;
      STORE_ADDR_W'(WORD_MON_OVR): return 32'hFFFF_00FF;
      STORE_ADDR_W'(WORD_DWELL_CFG): return 32'h3FFF_FFFF;
      STORE_ADDR_W'(WORD_CHANGE_CFG): return 32'h0FFF_0FFF;
      STORE_ADDR_W'(WORD_CENTRE_CFG): return 32'hFFFF_FFFF;
      STORE_ADDR_W'(WORD_ALPHA_CFG): return 32'h00CF_CFCF;
      default: begin
        case (word_kind(
            index
        ))
          KIND_GAIN: return (32'd1 << GAIN_W) - 32'd1;
          KIND_OFFSET: return (32'd1 << OFFSET_W) - 32'd1;
          default: return (variant == VARIANT_GOS) ? (32'd1 << SKEW_W) - 32'd1 : '0;
        endcase
      end
    endcase
  endfunction

  function automatic logic exponent_legal(input logic [7:0] field);
    return field >= 8'(EXPONENT_MIN) && field <= 8'(EXPONENT_MAX);
  endfunction

  // A term in use needs a shift of 1 to 12, and a term not in use takes anything
  function automatic logic alpha_legal(input logic [STORE_DATA_W-1:0] value);
    alpha_cfg_t terms;
    terms = alpha_terms(value);
    for (int unsigned term = 0; term < ALPHA_TERMS; term++) begin
      if (terms[term].on && (terms[term].shift < ALPHA_SHIFT_W'(ALPHA_SHIFT_MIN)
                             || terms[term].shift > ALPHA_SHIFT_W'(ALPHA_SHIFT_MAX))) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Legal value of a merged write, before the ignored bits are dropped
  function automatic logic word_legal(input logic [STORE_ADDR_W-1:0] index,
                                      input logic [STORE_DATA_W-1:0] value);
    logic [7:0] byte0;
    logic [7:0] byte1;
    logic [7:0] byte2;
    logic [7:0] byte3;
    byte0 = value[7:0];
    byte1 = value[15:8];
    byte2 = value[23:16];
    byte3 = value[31:24];
    case (index)
      STORE_ADDR_W'(WORD_FRAME_CFG):
      return value[5:0] >= 6'd1 && value[5:0] <= 6'(BLOCK_LEN_MAX) && value[31:16] != '0;
      STORE_ADDR_W'(WORD_LOOP_CTRL): return 1'b1;
      STORE_ADDR_W'(WORD_LOOP_ACQ), STORE_ADDR_W'(WORD_LOOP_TRACK):
      return exponent_legal(
          {3'd0, byte0[4:0]}
      ) && exponent_legal(
          {3'd0, byte1[4:0]}
      ) && exponent_legal(
          {3'd0, byte2[4:0]}
      );
      STORE_ADDR_W'(WORD_LOCK_CFG): return byte0 >= 8'd2 && byte1 <= byte0 && byte3 >= 8'd2;
      STORE_ADDR_W'(WORD_RUNAWAY_CFG): return byte0 >= 8'd1;
      STORE_ADDR_W'(WORD_MON_CFG):
      return value[3:0] >= 4'(MON_SHORT_LOG_MIN) && value[3:0] <= 4'(MON_SHORT_LOG_MAX)
          && value[11:8] >= 4'(MON_LONG_LOG_MIN)
          && byte2 >= 8'd1;
      STORE_ADDR_W'(WORD_MON_LEVEL): return byte2 >= 8'd1;
      STORE_ADDR_W'(WORD_MON_OVR): return byte0 >= 8'd1 && value[31:16] != '0;
      STORE_ADDR_W'(WORD_DWELL_CFG):
      return value[9:0] != '0 && value[19:10] != '0 && value[29:20] != '0;
      STORE_ADDR_W'(WORD_CHANGE_CFG):
      return value[11:0] >= 12'(CHANGE_BLOCK_MIN) && value[27:16] != '0
          && value[27:16] < value[11:0];
      STORE_ADDR_W'(WORD_CENTRE_CFG): return 1'b1;
      STORE_ADDR_W'(WORD_ALPHA_CFG): return alpha_legal(value);
      default: begin
        case (word_kind(
            index
        ))
          KIND_GAIN: return value >= 32'(GAIN_MIN) && value <= 32'(GAIN_MAX);
          KIND_OFFSET: return $signed(value) >= OFFSET_MIN && $signed(value) <= OFFSET_MAX;
          default: return $signed(value) >= SKEW_MIN && $signed(value) <= SKEW_MAX;
        endcase
      end
    endcase
  endfunction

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
  localparam logic [APB_ADDR_W-1:0] REG_LOOP_CTRL = 12'h164;
  localparam logic [APB_ADDR_W-1:0] REG_LOOP_ACQ = 12'h168;
  localparam logic [APB_ADDR_W-1:0] REG_LOOP_TRACK = 12'h16C;
  localparam logic [APB_ADDR_W-1:0] REG_LOCK_CFG = 12'h170;
  localparam logic [APB_ADDR_W-1:0] REG_RUNAWAY_CFG = 12'h174;
  localparam logic [APB_ADDR_W-1:0] REG_MON_CFG = 12'h178;
  localparam logic [APB_ADDR_W-1:0] REG_MON_LEVEL = 12'h17C;
  localparam logic [APB_ADDR_W-1:0] REG_MON_OVR = 12'h180;
  localparam logic [APB_ADDR_W-1:0] REG_DWELL_CFG = 12'h184;
  localparam logic [APB_ADDR_W-1:0] REG_CHANGE_CFG = 12'h188;
  localparam logic [APB_ADDR_W-1:0] REG_CENTRE_CFG = 12'h18C;
  localparam logic [APB_ADDR_W-1:0] REG_ALPHA_CFG = 12'h190;
  localparam logic [APB_ADDR_W-1:0] REG_OVR_CAPTURE = 12'h200;
  localparam logic [APB_ADDR_W-1:0] REG_FRAME_STATUS = 12'h204;
  localparam logic [APB_ADDR_W-1:0] REG_DROP_COUNT = 12'h208;
  localparam logic [APB_ADDR_W-1:0] REG_SCRUB_COUNT = 12'h20C;
  localparam logic [APB_ADDR_W-1:0] REG_LOOP_SUMMARY = 12'h210;
  localparam logic [APB_ADDR_W-1:0] REG_MON_STATUS = 12'h214;
  localparam logic [APB_ADDR_W-1:0] REG_MON_STUCK01 = 12'h218;
  localparam logic [APB_ADDR_W-1:0] REG_MON_STUCK23 = 12'h21C;
  localparam logic [APB_ADDR_W-1:0] REG_MON_MISSING = 12'h220;
  localparam logic [APB_ADDR_W-1:0] REG_LOOP_STATE0 = 12'h240;
  localparam logic [APB_ADDR_W-1:0] REG_LOOP_GEAR0 = 12'h280;

  localparam logic [31:0] ID_VALUE_GO = 32'h454C_4200;
  localparam logic [31:0] ID_VALUE_GOS = 32'h454C_4201;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;

  // Alarm bits, sticky in the system domain
  localparam int unsigned ALARM_OVERFLOW = 0;
  localparam int unsigned ALARM_UNDERFLOW = 1;
  localparam int unsigned ALARM_FRAME = 2;
  localparam int unsigned ALARM_OVER_RANGE = 3;
  localparam int unsigned ALARM_DEAD = 4;
  localparam int unsigned ALARM_OVR_RATE = 5;
  localparam int unsigned ALARM_FS4 = 6;
  localparam int unsigned ALARM_STUCK = 7;
  localparam int unsigned ALARM_MISSING = 8;
  localparam int unsigned ALARM_RUNAWAY = 9;
  localparam int unsigned ALARM_TMR = 10;
  localparam int unsigned ALARM_DROP = 11;
  localparam int unsigned ALARMS = 12;
  localparam logic [31:0] ALARM_MASK_RESET = 32'h0000_0FFF;

  // Converter-side events sent to the system side as toggles
  localparam int unsigned EVENT_OVERFLOW = 0;
  localparam int unsigned EVENT_FRAME = 1;
  localparam int unsigned EVENT_OVER_RANGE = 2;
  localparam int unsigned EVENT_DEAD = 3;
  localparam int unsigned EVENT_OVR_RATE = 4;
  localparam int unsigned EVENT_FS4 = 5;
  localparam int unsigned EVENT_STUCK = 6;
  localparam int unsigned EVENT_MISSING = 7;
  localparam int unsigned EVENT_RUNAWAY = 8;
  localparam int unsigned EVENT_TMR = 9;
  localparam int unsigned EVENT_DROP = 10;
  localparam int unsigned EVENTS = 11;

  // Converter-side status carried by the mailbox (CONV_STATUS layout, bit 0 last)
  typedef struct packed {
    logic                  missing;
    logic                  stuck;
    logic                  fs4;
    logic                  over_range_rate;
    logic                  dead;
    logic                  gate;
    logic [LOOP_TYPES-1:0] loop_lock;
    logic [SUBADCS-1:0]    over_range;
    frame_state_e          frame_state;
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
  localparam int unsigned STATUS_LOOP_LOCK_LSB = 12;
  localparam int unsigned STATUS_GATE = 15;
  localparam int unsigned STATUS_OVER_RANGE_LSB = 16;
  localparam int unsigned STATUS_DEAD = 20;
  localparam int unsigned STATUS_OVR_RATE = 21;
  localparam int unsigned STATUS_FS4 = 22;
  localparam int unsigned STATUS_STUCK = 23;
  localparam int unsigned STATUS_MISSING = 24;

endpackage

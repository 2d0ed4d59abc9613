// Register map, reset values, access rules and alarm state of the APB slave

// Reset values of the store's configuration words and of the alarm mask, as the register
// table gives them. Every model and test takes them from here.
localparam bit [31:0] TB_RESET_GAIN = 32'd1048576;
localparam bit [31:0] TB_RESET_FRAME_CFG = 32'h0001_0010;
localparam bit [31:0] TB_RESET_LOOP_CTRL = 32'h0000_0000;
localparam bit [31:0] TB_RESET_LOOP_ACQ = 32'h000D_0C0C;
localparam bit [31:0] TB_RESET_LOOP_TRACK = 32'h0014_1414;
localparam bit [31:0] TB_RESET_LOCK_CFG = 32'h1000_0410;
localparam bit [31:0] TB_RESET_RUNAWAY_CFG = 32'h0000_0008;
localparam bit [31:0] TB_RESET_MON_CFG = 32'h0008_0C06;
localparam bit [31:0] TB_RESET_MON_LEVEL = 32'h0080_0010;
localparam bit [31:0] TB_RESET_MON_OVR = 32'hFFFF_0003;
localparam bit [31:0] TB_RESET_DWELL_CFG = 32'h2004_0010;
localparam bit [31:0] TB_RESET_CHANGE_CFG = 32'h00B0_0400;
localparam bit [31:0] TB_RESET_CENTRE_CFG = 32'h0800_0800;
localparam bit [31:0] TB_RESET_ALPHA_CFG = 32'h00C4_8281;
localparam bit [31:0] TB_RESET_ALARM_MASK = 32'h0000_0FFF;
localparam bit [31:0] TB_ALARM_BITS = 32'h0000_0FFF;
localparam int unsigned TB_ALARM_DROP = 11;

// Store words by index, the register offset from 0x100 divided by 4
localparam int unsigned TB_WORD_GAIN0 = 0;
localparam int unsigned TB_WORD_OFFSET0 = 4;
localparam int unsigned TB_WORD_SKEW0 = 8;
localparam int unsigned TB_WORD_SNAP0 = 12;
localparam int unsigned TB_WORD_FRAME_CFG = 24;
localparam int unsigned TB_WORD_LOOP_CTRL = 25;
localparam int unsigned TB_WORD_LOOP_ACQ = 26;
localparam int unsigned TB_WORD_LOOP_TRACK = 27;
localparam int unsigned TB_WORD_LOCK_CFG = 28;
localparam int unsigned TB_WORD_RUNAWAY_CFG = 29;
localparam int unsigned TB_WORD_MON_CFG = 30;
localparam int unsigned TB_WORD_MON_LEVEL = 31;
localparam int unsigned TB_WORD_MON_OVR = 32;
localparam int unsigned TB_WORD_DWELL_CFG = 33;
localparam int unsigned TB_WORD_CHANGE_CFG = 34;
localparam int unsigned TB_WORD_CENTRE_CFG = 35;
localparam int unsigned TB_WORD_ALPHA_CFG = 36;
localparam int unsigned TB_STORE_WORDS = 37;

// Register addresses of the new loop words
localparam bit [11:0] TB_REG_DWELL_CFG = 12'h184;
localparam bit [11:0] TB_REG_CHANGE_CFG = 12'h188;
localparam bit [11:0] TB_REG_CENTRE_CFG = 12'h18C;
localparam bit [11:0] TB_REG_ALPHA_CFG = 12'h190;
localparam bit [11:0] TB_REG_LOOP_STATE0 = 12'h240;
localparam bit [11:0] TB_REG_LOOP_GEAR0 = 12'h280;

// Coefficient c counts offsets 0..3, gains 4..7 and skews 8..11, like LOOP_STATE; the store
// keeps gains first
function automatic int unsigned tb_coef_word(int c);
  case (c / 4)
    0: return TB_WORD_OFFSET0 + c % 4;
    1: return TB_WORD_GAIN0 + c % 4;
    default: return TB_WORD_SKEW0 + c % 4;
  endcase
endfunction

function automatic int unsigned tb_snap_word(int c);
  return TB_WORD_SNAP0 + tb_coef_word(c);
endfunction

// Gain and gain snapshot words are unsigned
function automatic bit tb_word_is_gain(int unsigned index);
  return index < TB_WORD_OFFSET0 || (index >= TB_WORD_SNAP0 && index < TB_WORD_SNAP0 + 4);
endfunction

// Reset value of a store word in the form a read returns
function automatic bit [31:0] tb_word_reset(int unsigned index, bit gos);
  if (index < TB_WORD_FRAME_CFG) return tb_word_is_gain(index) ? TB_RESET_GAIN : 32'd0;
  case (index)
    TB_WORD_FRAME_CFG: return TB_RESET_FRAME_CFG;
    TB_WORD_LOOP_CTRL: return TB_RESET_LOOP_CTRL;
    TB_WORD_LOOP_ACQ: return TB_RESET_LOOP_ACQ;
    TB_WORD_LOOP_TRACK: return TB_RESET_LOOP_TRACK;
    TB_WORD_LOCK_CFG: return TB_RESET_LOCK_CFG;
    TB_WORD_RUNAWAY_CFG: return TB_RESET_RUNAWAY_CFG;
    TB_WORD_MON_CFG: return TB_RESET_MON_CFG;
    TB_WORD_MON_LEVEL: return TB_RESET_MON_LEVEL;
    TB_WORD_MON_OVR: return TB_RESET_MON_OVR;
    TB_WORD_DWELL_CFG: return TB_RESET_DWELL_CFG;
    TB_WORD_CHANGE_CFG: return TB_RESET_CHANGE_CFG;
    TB_WORD_CENTRE_CFG: return TB_RESET_CENTRE_CFG;
    TB_WORD_ALPHA_CFG: return TB_RESET_ALPHA_CFG;
    default: return 32'd0;
  endcase
endfunction

typedef enum int {
  REG_RO,
  REG_RW,
  REG_W1C,
  REG_CLEAR
} elb_reg_access_e;

typedef enum int {
  CHECK_NONE,
  CHECK_GAIN,
  CHECK_OFFSET,
  CHECK_SKEW,
  CHECK_FRAME_CFG,
  CHECK_EXPONENTS,
  CHECK_LOCK_CFG,
  CHECK_RUNAWAY,
  CHECK_MON_CFG,
  CHECK_MON_LEVEL,
  CHECK_MON_OVR,
  CHECK_DWELL_CFG,
  CHECK_CHANGE_CFG,
  CHECK_ALPHA_CFG
} elb_reg_check_e;

typedef struct {
  string                        name;
  bit [elb_pkg::APB_ADDR_W-1:0] addr;
  elb_reg_access_e access;
  bit                           conv_side;
  bit [31:0]                    reset_value;
  bit [31:0]                    write_mask;
  elb_reg_check_e               check;
  bit                           volatile_value;
} elb_reg_info_t;

// One field of a configuration word and its legal range
typedef struct {
  int unsigned     lsb;
  int unsigned     width;
  longint unsigned low;
  longint unsigned high;
} elb_reg_field_t;

class elb_reg_model;

  bit                   gos;
  elb_reg_info_t        regs                [$];

  // Register state, read form, by word address
  bit            [31:0] value[int unsigned];

  // Converter side as the system side sees it
  bit                   conv_ready;
  bit                   frame_locked;
  int unsigned          fifo_level;
  bit                   stream_active;

  // Status copy the system side holds while the converter side cannot send one
  bit                   copy_held;
  bit            [1:0]  held_frame_state;
  bit                   held_locked;
  bit            [3:0]  held_capture;

  function new(bit gos);
    this.gos = gos;
    build_map();
    reset_sys();
    reset_conv();
    conv_ready = 1'b0;
  endfunction

  // Map
  local function void add(string name, bit [elb_pkg::APB_ADDR_W-1:0] addr, elb_reg_access_e access,
                          bit conv_side, bit [31:0] reset_value, bit [31:0] write_mask,
                          elb_reg_check_e check, bit volatile_value);
    elb_reg_info_t info;
    info.name = name;
    info.addr = addr;
    info.access = access;
    info.conv_side = conv_side;
    info.reset_value = reset_value;
    info.write_mask = write_mask;
    info.check = check;
    info.volatile_value = volatile_value;
    regs.push_back(info);
  endfunction

  local function void build_map();
    add("ID", 12'h000, REG_RO, 1'b0, gos ? elb_pkg::ID_VALUE_GOS : elb_pkg::ID_VALUE_GO, '0,
        CHECK_NONE, 1'b0);
    add("VERSION", 12'h004, REG_RO, 1'b0, 32'h0001_0000, '0, CHECK_NONE, 1'b0);
    add("ALARM", 12'h010, REG_W1C, 1'b0, 32'h0, TB_ALARM_BITS, CHECK_NONE, 1'b1);
    add("ALARM_MASK", 12'h014, REG_RW, 1'b0, TB_RESET_ALARM_MASK, TB_ALARM_BITS, CHECK_NONE, 1'b0);
    add("STATUS", 12'h018, REG_RO, 1'b0, 32'h0, '0, CHECK_NONE, 1'b1);
    add("CONV_STATUS", 12'h01C, REG_RO, 1'b0, 32'h0, '0, CHECK_NONE, 1'b1);
    for (int k = 0; k < 4; k++) begin
      add($sformatf("GAIN%0d", k), 12'h100 + 12'(4 * k), REG_RW, 1'b1, TB_RESET_GAIN, '1,
          CHECK_GAIN, 1'b0);
    end
    for (int k = 0; k < 4; k++) begin
      add($sformatf("OFFSET%0d", k), 12'h110 + 12'(4 * k), REG_RW, 1'b1, 32'd0, '1, CHECK_OFFSET,
          1'b0);
    end
    if (gos) begin
      for (int k = 0; k < 4; k++) begin
        add($sformatf("SKEW%0d", k), 12'h120 + 12'(4 * k), REG_RW, 1'b1, 32'd0, '1, CHECK_SKEW,
            1'b0);
      end
    end
    for (int k = 0; k < 4; k++) begin
      add($sformatf("SNAP_GAIN%0d", k), 12'h130 + 12'(4 * k), REG_RW, 1'b1, TB_RESET_GAIN, '1,
          CHECK_GAIN, 1'b0);
    end
    for (int k = 0; k < 4; k++) begin
      add($sformatf("SNAP_OFFSET%0d", k), 12'h140 + 12'(4 * k), REG_RW, 1'b1, 32'd0, '1,
          CHECK_OFFSET, 1'b0);
    end
    if (gos) begin
      for (int k = 0; k < 4; k++) begin
        add($sformatf("SNAP_SKEW%0d", k), 12'h150 + 12'(4 * k), REG_RW, 1'b1, 32'd0, '1, CHECK_SKEW,
            1'b0);
      end
    end
    add("FRAME_CFG", 12'h160, REG_RW, 1'b1, TB_RESET_FRAME_CFG, 32'hFFFF_003F, CHECK_FRAME_CFG,
        1'b0);
    add("LOOP_CTRL", 12'h164, REG_RW, 1'b1, TB_RESET_LOOP_CTRL,
        gos ? 32'h0000_0707 : 32'h0000_0303, CHECK_NONE, 1'b0);
    add("LOOP_ACQ", 12'h168, REG_RW, 1'b1, TB_RESET_LOOP_ACQ, 32'h001F_1F1F, CHECK_EXPONENTS, 1'b0);
    add("LOOP_TRACK", 12'h16C, REG_RW, 1'b1, TB_RESET_LOOP_TRACK, 32'h001F_1F1F, CHECK_EXPONENTS,
        1'b0);
    add("LOCK_CFG", 12'h170, REG_RW, 1'b1, TB_RESET_LOCK_CFG, 32'hFF00_FFFF, CHECK_LOCK_CFG, 1'b0);
    add("RUNAWAY_CFG", 12'h174, REG_RW, 1'b1, TB_RESET_RUNAWAY_CFG, 32'h0000_00FF, CHECK_RUNAWAY,
        1'b0);
    add("MON_CFG", 12'h178, REG_RW, 1'b1, TB_RESET_MON_CFG, 32'h00FF_0F0F, CHECK_MON_CFG, 1'b0);
    add("MON_LEVEL", 12'h17C, REG_RW, 1'b1, TB_RESET_MON_LEVEL, 32'h00FF_07FF, CHECK_MON_LEVEL,
        1'b0);
    add("MON_OVR", 12'h180, REG_RW, 1'b1, TB_RESET_MON_OVR, 32'hFFFF_00FF, CHECK_MON_OVR, 1'b0);
    add("DWELL_CFG", TB_REG_DWELL_CFG, REG_RW, 1'b1, TB_RESET_DWELL_CFG, 32'h3FFF_FFFF,
        CHECK_DWELL_CFG, 1'b0);
    add("CHANGE_CFG", TB_REG_CHANGE_CFG, REG_RW, 1'b1, TB_RESET_CHANGE_CFG, 32'h0FFF_0FFF,
        CHECK_CHANGE_CFG, 1'b0);
    add("CENTRE_CFG", TB_REG_CENTRE_CFG, REG_RW, 1'b1,
        TB_RESET_CENTRE_CFG, 32'hFFFF_FFFF, CHECK_NONE, 1'b0);
    add("ALPHA_CFG", TB_REG_ALPHA_CFG, REG_RW, 1'b1, TB_RESET_ALPHA_CFG, 32'h00CF_CFCF,
        CHECK_ALPHA_CFG, 1'b0);
    add("OVR_CAPTURE", 12'h200, REG_W1C, 1'b1, 32'h0, 32'h0000_000F, CHECK_NONE, 1'b1);
    add("FRAME_STATUS", 12'h204, REG_RO, 1'b1, 32'h0001_1000, '0, CHECK_NONE, 1'b1);
    add("DROP_COUNT", 12'h208, REG_RO, 1'b1, 32'h0, '0, CHECK_NONE, 1'b1);
    add("SCRUB_COUNT", 12'h20C, REG_CLEAR, 1'b1, 32'h0, 32'h0001_0001, CHECK_NONE, 1'b0);
    // The monitor registers follow the traffic; their values come from the monitor model
    add("LOOP_SUMMARY", 12'h210, REG_RO, 1'b1, 32'h0000_0008, '0, CHECK_NONE, 1'b1);
    add("MON_STATUS", 12'h214, REG_RO, 1'b1, 32'h0000_0008, '0, CHECK_NONE, 1'b1);
    add("MON_STUCK01", 12'h218, REG_RO, 1'b1, 32'h0, '0, CHECK_NONE, 1'b1);
    add("MON_STUCK23", 12'h21C, REG_RO, 1'b1, 32'h0, '0, CHECK_NONE, 1'b1);
    add("MON_MISSING", 12'h220, REG_RO, 1'b1, 32'h0, '0, CHECK_NONE, 1'b1);
    // g_0 has no loop state, and the skews read the skew loop's acquisition exponent
    for (int c = 0; c < (gos ? 12 : 8); c++) begin
      add($sformatf("LOOP_STATE%0d", c), TB_REG_LOOP_STATE0 + 12'(4 * c), REG_RO, 1'b1,
          c == 4 ? 32'h0 : (c < 8 ? 32'h0000_0C00 : 32'h0000_0D00), '0, CHECK_NONE,
          1'b0);
    end
    for (int c = 0; c < (gos ? 12 : 8); c++) begin
      add($sformatf("LOOP_GEAR%0d", c), TB_REG_LOOP_GEAR0 + 12'(4 * c), REG_RO, 1'b1, 32'h0, '0,
          CHECK_NONE, 1'b0);
    end
  endfunction

  static function int unsigned word_of(bit [elb_pkg::APB_ADDR_W-1:0] addr);
    return int'(addr[elb_pkg::APB_ADDR_W-1:2]);
  endfunction

  // Decoding ignores paddr[1:0]
  function bit lookup(bit [elb_pkg::APB_ADDR_W-1:0] addr, output elb_reg_info_t info);
    elb_reg_info_t none;
    foreach (regs[i]) begin
      if (word_of(regs[i].addr) == word_of(addr)) begin
        info = regs[i];
        return 1'b1;
      end
    end
    info = none;
    return 1'b0;
  endfunction

  function bit is_mapped(bit [elb_pkg::APB_ADDR_W-1:0] addr);
    elb_reg_info_t info;
    return lookup(addr, info);
  endfunction

  function bit [elb_pkg::APB_ADDR_W-1:0] addr_of(string name);
    foreach (regs[i]) if (regs[i].name == name) return regs[i].addr;
    $fatal(1, "elb_reg_model: no register %s", name);
    return '0;
  endfunction

  // Bits of a register that follow the health monitor rather than the register model
  function bit [31:0] monitor_bits(string name);
    case (name)
      "ALARM": return 32'h0000_01F0;
      "STATUS": return 32'h01F0_8000;
      "CONV_STATUS": return 32'h0000_7E00;
      "LOOP_SUMMARY": return 32'h0000_0008;
      "MON_STATUS": return 32'hFFFF_0FFF;
      "MON_STUCK01", "MON_STUCK23": return 32'h0FFF_0FFF;
      "MON_MISSING": return 32'hFFFF_FFFF;
      default: return 32'h0;
    endcase
  endfunction

  // Resets
  function void reset_sys();
    foreach (regs[i]) begin
      if (!regs[i].conv_side) value[word_of(regs[i].addr)] = regs[i].reset_value;
    end
    fifo_level = 0;
    stream_active = 1'b0;
    copy_held = 1'b1;
    held_frame_state = '0;
    held_locked = 1'b0;
    held_capture = '0;
  endfunction

  function void reset_conv();
    bit [31:0] frame_status;
    bit [31:0] capture;
    if (!copy_held) begin
      frame_status = value[word_of(12'h204)];
      capture = value[word_of(12'h200)];
      held_frame_state = frame_status[1:0];
      held_locked = frame_locked;
      held_capture = capture[3:0];
      copy_held = 1'b1;
    end
    foreach (regs[i]) begin
      if (regs[i].conv_side) value[word_of(regs[i].addr)] = regs[i].reset_value;
    end
    frame_locked = 1'b0;
  endfunction

  // Converter side back and linked: the status copy follows it again
  function void conv_linked();
    conv_ready = 1'b1;
    copy_held = 1'b0;
  endfunction

  // Byte-strobe merge
  static function bit [31:0] strobe_mask(bit [3:0] strb);
    bit [31:0] mask;
    for (int b = 0; b < 4; b++) mask[8*b+:8] = {8{strb[b]}};
    return mask;
  endfunction

  static function bit [31:0] merge(bit [31:0] current, bit [31:0] wdata, bit [3:0] strb);
    bit [31:0] mask;
    mask = strobe_mask(strb);
    return (current & ~mask) | (wdata & mask);
  endfunction

  static function void add_field(ref elb_reg_field_t fields[$], input int unsigned lsb,
                                 int unsigned width, longint unsigned low, longint unsigned high);
    elb_reg_field_t field;
    field.lsb = lsb;
    field.width = width;
    field.low = low;
    field.high = high;
    fields.push_back(field);
  endfunction

  // Fields of a configuration word with a legal range
  static function void fields_of(elb_reg_check_e check, ref elb_reg_field_t fields[$]);
    fields.delete();
    case (check)
      CHECK_FRAME_CFG: begin
        add_field(fields, 0, 6, 1, 32);
        add_field(fields, 16, 16, 1, 65535);
      end
      CHECK_EXPONENTS: begin
        for (int t = 0; t < 3; t++) add_field(fields, 8 * t, 5, 12, 20);
      end
      CHECK_LOCK_CFG: begin
        add_field(fields, 0, 8, 2, 255);
        add_field(fields, 8, 8, 0, 255);
        add_field(fields, 24, 8, 2, 255);
      end
      CHECK_DWELL_CFG: begin
        for (int t = 0; t < 3; t++) add_field(fields, 10 * t, 10, 1, 1023);
      end
      CHECK_CHANGE_CFG: begin
        add_field(fields, 0, 12, 16, 4095);
        add_field(fields, 16, 12, 1, 4095);
      end
      CHECK_RUNAWAY: add_field(fields, 0, 8, 1, 255);
      CHECK_MON_CFG: begin
        add_field(fields, 0, 4, 4, 8);
        add_field(fields, 8, 4, 8, 15);
        add_field(fields, 16, 8, 1, 255);
      end
      CHECK_MON_LEVEL: begin
        add_field(fields, 0, 11, 0, 2047);
        add_field(fields, 16, 8, 1, 255);
      end
      CHECK_MON_OVR: begin
        add_field(fields, 0, 8, 1, 255);
        add_field(fields, 16, 16, 1, 65535);
      end
      default: ;
    endcase
  endfunction

  static function longint unsigned field_value(bit [31:0] word, elb_reg_field_t field);
    return longint'((word >> field.lsb) & ((32'd1 << field.width) - 32'd1));
  endfunction

  // Clamps and legal ranges on the merged 32-bit value
  static function bit value_legal(elb_reg_check_e check, bit [31:0] merged);
    elb_reg_field_t fields[$];
    longint unsigned field;
    case (check)
      CHECK_GAIN: begin
        return merged >= 32'(elb_pkg::GAIN_MIN) && merged <= 32'(elb_pkg::GAIN_MAX);
      end
      CHECK_OFFSET: begin
        return $signed(merged) >= elb_pkg::OFFSET_MIN && $signed(merged) <= elb_pkg::OFFSET_MAX;
      end
      CHECK_SKEW: begin
        return $signed(merged) >= elb_pkg::SKEW_MIN && $signed(merged) <= elb_pkg::SKEW_MAX;
      end
      CHECK_NONE: return 1'b1;
      default: begin
        fields_of(check, fields);
        foreach (fields[f]) begin
          field = field_value(merged, fields[f]);
          if (field < fields[f].low || field > fields[f].high) return 1'b0;
        end
        // B may not exceed N_lock, and the change bound stays under the change block
        if (check == CHECK_LOCK_CFG && merged[15:8] > merged[7:0]) return 1'b0;
        if (check == CHECK_CHANGE_CFG && merged[27:16] >= merged[11:0]) return 1'b0;
        // A term in use needs a shift of 1 to 12; one not in use takes any shift and sign
        if (check == CHECK_ALPHA_CFG)
          for (int t = 0; t < 3; t++)
            if (merged[8*t+7] && (merged[8*t+:4] < 1 || merged[8*t+:4] > 12)) return 1'b0;
        return 1'b1;
      end
    endcase
  endfunction

  // Outcome of a write without changing state: 1 = PSLVERR
  function bit write_error(bit [elb_pkg::APB_ADDR_W-1:0] addr, bit [31:0] wdata, bit [3:0] strb);
    elb_reg_info_t info;
    if (!lookup(addr, info)) return 1'b1;
    if (info.access == REG_RO) return 1'b1;
    if (info.conv_side && !conv_ready) return 1'b1;
    if (info.access == REG_RW && strb != 4'h0) begin
      return !value_legal(info.check, merge(value[word_of(addr)], wdata, strb));
    end
    return 1'b0;
  endfunction

  // Applies a write that completed without PSLVERR
  function void apply_write(bit [elb_pkg::APB_ADDR_W-1:0] addr, bit [31:0] wdata, bit [3:0] strb);
    elb_reg_info_t info;
    int unsigned   word;
    bit [31:0]     strobed;
    if (!lookup(addr, info)) return;
    word = word_of(addr);
    strobed = wdata & strobe_mask(strb);
    case (info.access)
      REG_RW:  value[word] = merge(value[word], wdata, strb) & info.write_mask;
      REG_W1C: value[word] = value[word] & ~(strobed & info.write_mask);
      REG_CLEAR: begin
        if (strobed[0]) value[word][15:0] = '0;
        if (strobed[16]) value[word][31:16] = '0;
      end
      default: ;
    endcase
  endfunction

  // Expected read: 1 = PSLVERR
  function bit read_error(bit [elb_pkg::APB_ADDR_W-1:0] addr);
    elb_reg_info_t info;
    if (!lookup(addr, info)) return 1'b1;
    if (info.conv_side && !conv_ready) return 1'b1;
    return 1'b0;
  endfunction

  // Loop state of a coefficient whose loop has not stepped: the acquisition exponent of its
  // type, and 0 for g_0
  function bit [31:0] loop_state(int unsigned coef);
    bit [31:0] state;
    bit [31:0] acquisition;
    acquisition = value[word_of(12'h168)];
    state = '0;
    if (coef != 4) state[12:8] = acquisition[8*(coef/elb_pkg::SUBADCS)+:5];
    return state;
  endfunction

  // Expected read value; bits in monitor_bits() are left to the monitor model
  function bit [31:0] read_value(bit [elb_pkg::APB_ADDR_W-1:0] addr);
    elb_reg_info_t info;
    if (!lookup(addr, info)) return '0;
    if (info.name == "STATUS") return expected_status();
    if (info.name == "CONV_STATUS") return expected_conv_status();
    if (info.addr >= TB_REG_LOOP_GEAR0) return 32'h0;
    if (info.addr >= TB_REG_LOOP_STATE0) return loop_state((info.addr - TB_REG_LOOP_STATE0) >> 2);
    return value[word_of(addr)];
  endfunction

  function bit [31:0] get(string name);
    return read_value(addr_of(name));
  endfunction

  function void set(string name, bit [31:0] new_value);
    value[word_of(addr_of(name))] = new_value;
  endfunction

  // Alarms and over-range capture
  function void raise_alarm(int unsigned bit_index);
    bit [31:0] alarm;
    alarm = get("ALARM");
    alarm[bit_index] = 1'b1;
    set("ALARM", alarm);
  endfunction

  function void capture_over_range(bit [elb_pkg::SUBADCS-1:0] sub_converters);
    bit [31:0] capture;
    capture = get("OVR_CAPTURE");
    capture[elb_pkg::SUBADCS-1:0] = capture[elb_pkg::SUBADCS-1:0] | sub_converters;
    set("OVR_CAPTURE", capture);
    if (sub_converters != 0) raise_alarm(elb_pkg::ALARM_OVER_RANGE);
  endfunction

  // Interrupt from the alarms the model knows, without the monitor bits
  function bit expected_irq();
    return |(get("ALARM") & get("ALARM_MASK"));
  endfunction

  // Frame aligner as the registers show it
  function void set_frame(bit [1:0] state, int unsigned agreements, int unsigned length,
                          int unsigned blocks);
    bit [31:0] frame_status;
    frame_status = '0;
    frame_status[1:0] = state;
    frame_status[4:2] = agreements[2:0];
    frame_status[13:8] = length[5:0];
    frame_status[31:16] = blocks[15:0];
    set("FRAME_STATUS", frame_status);
    frame_locked = (state == 2'd2);
  endfunction

  // The loops never lock in the register tests, so the lock fields read 0
  function bit [31:0] expected_conv_status();
    bit [31:0] conv_status;
    bit [31:0] frame_status;
    bit [31:0] capture;
    frame_status = get("FRAME_STATUS");
    capture = get("OVR_CAPTURE");
    conv_status = '0;
    conv_status[1:0] = copy_held ? held_frame_state : frame_status[1:0];
    conv_status[5:2] = copy_held ? held_capture : capture[3:0];
    return conv_status;
  endfunction

  function bit [31:0] expected_status();
    bit [31:0] status;
    bit [31:0] alarm;
    bit [31:0] capture;
    alarm = value[word_of(12'h010)];
    capture = value[word_of(12'h200)];
    status = '0;
    status[6:0] = fifo_level[6:0];
    status[7] = alarm[elb_pkg::ALARM_OVERFLOW];
    status[8] = alarm[elb_pkg::ALARM_UNDERFLOW];
    status[9] = copy_held ? held_locked : frame_locked;
    status[10] = conv_ready;
    status[11] = stream_active;
    status[19:16] = copy_held ? held_capture : capture[3:0];
    return status;
  endfunction

endclass

// Register map, reset values, access rules and alarm state of the APB slave

typedef enum int {
  REG_RO,
  REG_RW,
  REG_W1C
} elb_reg_access_e;

typedef enum int {
  CHECK_NONE,
  CHECK_GAIN,
  CHECK_OFFSET,
  CHECK_SKEW,
  CHECK_FRAME_CFG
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
    add("VERSION", 12'h004, REG_RO, 1'b0, elb_pkg::VERSION_VALUE, '0, CHECK_NONE, 1'b0);
    add("ALARM", 12'h010, REG_W1C, 1'b0, 32'h0, 32'h0000_000F, CHECK_NONE, 1'b1);
    add("ALARM_MASK", 12'h014, REG_RW, 1'b0, 32'h0000_000F, 32'h0000_000F, CHECK_NONE, 1'b0);
    add("STATUS", 12'h018, REG_RO, 1'b0, 32'h0, '0, CHECK_NONE, 1'b1);
    add("CONV_STATUS", 12'h01C, REG_RO, 1'b0, 32'h0, '0, CHECK_NONE, 1'b1);
    for (int k = 0; k < 4; k++) begin
      add($sformatf("GAIN%0d", k), 12'h100 + 12'(4 * k), REG_RW, 1'b1, 32'd1048576, '1, CHECK_GAIN,
          1'b0);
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
      add($sformatf("SNAP_GAIN%0d", k), 12'h130 + 12'(4 * k), REG_RW, 1'b1, 32'd1048576, '1,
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
    add("FRAME_CFG", 12'h160, REG_RW, 1'b1, elb_pkg::FRAME_CFG_RESET, 32'hFFFF_003F,
        CHECK_FRAME_CFG, 1'b0);
    add("OVR_CAPTURE", 12'h200, REG_W1C, 1'b1, 32'h0, 32'h0000_000F, CHECK_NONE, 1'b1);
    add("FRAME_STATUS", 12'h204, REG_RO, 1'b1, 32'h0001_1000, '0, CHECK_NONE, 1'b1);
    add("DROP_COUNT", 12'h208, REG_RO, 1'b1, 32'h0, '0, CHECK_NONE, 1'b1);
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

  // Clamps and legal ranges on the merged 32-bit value
  static function bit value_legal(elb_reg_check_e check, bit [31:0] merged);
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
      CHECK_FRAME_CFG: begin
        return merged[5:0] >= 1 && merged[5:0] <= 32 && merged[31:16] >= 1;
      end
      default: return 1'b1;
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
    if (!lookup(addr, info)) return;
    word = word_of(addr);
    case (info.access)
      REG_RW:  value[word] = merge(value[word], wdata, strb) & info.write_mask;
      REG_W1C: value[word] = value[word] & ~(wdata & strobe_mask(strb) & info.write_mask);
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

  function bit [31:0] read_value(bit [elb_pkg::APB_ADDR_W-1:0] addr);
    elb_reg_info_t info;
    if (!lookup(addr, info)) return '0;
    if (info.name == "STATUS") return expected_status();
    if (info.name == "CONV_STATUS") return expected_conv_status();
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

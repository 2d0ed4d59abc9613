// APB4 slave with the channelizer's configuration, sticky alarms, counters and status word
//
// Every access completes in its first access cycle. We decode the word address, merge the
// written bytes with the value a read would return and check the merged value against the
// register's fields, so an error leaves every register as it was. The configuration, alarms,
// mask and counters are triplicated, and the cycles in which any triplicated register of the
// block has a disagreeing copy are counted one cycle later in UPSETS. Events from the units are
// registered once before they set alarms and count.
module elb_chan_regs
  import elb_chan_pkg::*;
#(
    parameter int unsigned SATURATION_COUNT_W = $clog2(PORTS * SET_CHANNELS + 1)
) (
    input  logic                                               clk,
    input  logic    [                   2:0]                   rst_n,
    input  logic                                               apb_psel,
    input  logic                                               apb_penable,
    input  logic                                               apb_pwrite,
    input  logic    [        APB_ADDR_W-1:0]                   apb_paddr,
    input  logic    [        APB_DATA_W-1:0]                   apb_pwdata,
    input  logic    [      APB_DATA_W/8-1:0]                   apb_pstrb,
    // Protection attributes are accepted and ignored
    input  logic    [                   2:0]                   apb_pprot,
    output logic    [        APB_DATA_W-1:0]                   apb_prdata,
    output logic                                               apb_pready,
    output logic                                               apb_pslverr,
    input  logic                                               ingress_regs_aligned,
    input  logic                                               ingress_regs_history_full,
    input  logic                                               ingress_regs_align_error,
    input  logic                                               ingress_regs_break,
    input  logic    [SATURATION_COUNT_W-1:0]                   post_regs_saturations,
    input  logic    [             PORTS-1:0]                   corner_regs_drop,
    input  logic    [             PORTS-1:0][SLOT_COUNT_W-1:0] corner_regs_slots,
    input  logic                                               units_regs_disagree,
    output config_t                                            regs_config,
    output logic                                               regs_ingress_realign,
    output logic                                               alarm_irq,
    output logic    [                  31:0]                   status
);

  localparam int unsigned WORD_ADDR_W = APB_ADDR_W - 2;
  localparam int unsigned GAIN_INDEX_W = $clog2(CHANNELS);
  localparam int unsigned STATUS_W = 32;
  localparam int unsigned COUNTERS = 6;

  typedef logic [WORD_ADDR_W-1:0] word_addr_t;
  typedef logic [APB_DATA_W-1:0] word_t;
  typedef logic [COUNT_W-1:0] count_t;

  typedef struct packed {
    logic                          align_error;
    logic                          break_seen;
    logic [PORTS-1:0]              drop;
    logic [SATURATION_COUNT_W-1:0] saturations;
  } event_t;

  typedef enum logic [2:0] {
    COUNT_ALIGN_ERRORS = 3'd0,
    COUNT_BREAKS       = 3'd1,
    COUNT_DROPS0       = 3'd2,
    COUNT_DROPS1       = 3'd3,
    COUNT_SATURATIONS  = 3'd4,
    COUNT_UPSETS       = 3'd5
  } counter_e;

  function automatic word_addr_t word_of(input logic [APB_ADDR_W-1:0] byte_addr);
    return word_addr_t'(byte_addr >> 2);
  endfunction


  // Field masks of the writable registers
  localparam word_t CONTROL_FIELDS = word_t'((1 << CONTROL_ENABLE) | (1 << CONTROL_REALIGN));
  localparam word_t BLOCK_LEN_FIELDS = word_t'((1 << BLOCK_LEN_W) - 1);
  localparam word_t ALARM_FIELDS = word_t'((1 << ALARM_W) - 1);
  localparam word_t GAIN_FIELDS = word_t'((1 << GAIN_W) - 1);

  localparam word_addr_t WORD_ID = word_of(REG_ID);
  localparam word_addr_t WORD_VERSION = word_of(REG_VERSION);
  localparam word_addr_t WORD_CONTROL = word_of(REG_CONTROL);
  localparam word_addr_t WORD_BLOCK_LEN = word_of(REG_BLOCK_LEN);
  localparam word_addr_t WORD_CHAN_MASK = word_of(REG_CHAN_MASK);
  localparam word_addr_t WORD_STATUS = word_of(REG_STATUS);
  localparam word_addr_t WORD_ALARM = word_of(REG_ALARM);
  localparam word_addr_t WORD_ALARM_MASK = word_of(REG_ALARM_MASK);
  localparam word_addr_t WORD_ALIGN_ERRORS = word_of(REG_ALIGN_ERRORS);
  localparam word_addr_t WORD_BREAKS = word_of(REG_BREAKS);
  localparam word_addr_t WORD_DROPS0 = word_of(REG_DROPS0);
  localparam word_addr_t WORD_DROPS1 = word_of(REG_DROPS1);
  localparam word_addr_t WORD_SATURATIONS = word_of(REG_SATURATIONS);
  localparam word_addr_t WORD_UPSETS = word_of(REG_UPSETS);
  localparam word_addr_t WORD_GAIN_BASE = word_of(REG_GAIN_BASE);

  logic                                                  run;
  logic                                                  access;
  word_addr_t                                            word_addr;
  logic                                                  gain_hit;
  logic       [GAIN_INDEX_W-1:0]                         gain_index;
  logic                                                  mapped;
  logic                                                  read_only;
  word_t                                                 field_mask;
  word_t                                                 read_value;
  word_t                                                 byte_mask;
  word_t                                                 merged;
  logic                                                  write_error;
  logic                                                  access_error;
  logic                                                  write_ok;
  logic                                                  control_write;
  logic                                                  block_len_write;
  logic                                                  mask_write;
  logic                                                  alarm_write;
  logic                                                  alarm_mask_write;
  logic       [    CHANNELS-1:0]                         gain_write;
  logic       [    COUNTERS-1:0]                         counter_clear;
  logic                                                  enable_q;
  logic       [ BLOCK_LEN_W-1:0]                         block_len_q;
  logic       [    CHANNELS-1:0]                         mask_q;
  logic       [    CHANNELS-1:0][            GAIN_W-1:0] gain_q;
  logic       [     ALARM_W-1:0]                         alarm_set;
  logic       [     ALARM_W-1:0]                         alarm_clear;
  logic       [     ALARM_W-1:0]                         alarm_q;
  logic       [     ALARM_W-1:0]                         alarm_mask_q;
  event_t                                                event_d;
  event_t                                                event_q;
  logic                                                  event_disagree;
  logic       [    COUNTERS-1:0][SATURATION_COUNT_W-1:0] counter_increment;
  count_t     [    COUNTERS-1:0]                         counter_q;
  logic                                                  upset_seen_q;
  logic       [    STATUS_W-1:0]                         status_d;
  logic       [    STATUS_W-1:0]                         status_q;
  logic                                                  enable_disagree;
  logic                                                  realign_disagree;
  logic                                                  block_len_disagree;
  logic                                                  mask_disagree;
  logic       [    CHANNELS-1:0]                         gain_disagree;
  logic                                                  alarm_disagree;
  logic                                                  alarm_mask_disagree;
  logic                                                  alarm_irq_disagree;
  logic       [    COUNTERS-1:0]                         counter_disagree;
  logic                                                  upset_seen_disagree;
  logic                                                  regs_disagree;

  // No transfer completes while the reset vote holds
  assign run = (rst_n[0] && rst_n[1]) || (rst_n[0] && rst_n[2]) || (rst_n[1] && rst_n[2]);
  assign access = apb_psel && apb_penable && run;
  assign apb_pready = run;

  // Address decode
  assign word_addr = word_of(apb_paddr);
  assign gain_hit   = word_addr[WORD_ADDR_W-1:GAIN_INDEX_W] == WORD_GAIN_BASE[WORD_ADDR_W-1:GAIN_INDEX_W];
  assign gain_index = word_addr[GAIN_INDEX_W-1:0];

  always_comb begin
    mapped     = 1'b1;
    read_only  = 1'b0;
    field_mask = '1;
    read_value = '0;
    case (word_addr)
      WORD_ID: begin
        read_only  = 1'b1;
        read_value = ID_VALUE;
      end
      WORD_VERSION: begin
        read_only  = 1'b1;
        read_value = VERSION_VALUE;
      end
      WORD_CONTROL: begin
        field_mask                 = CONTROL_FIELDS;
        read_value[CONTROL_ENABLE] = enable_q;
      end
      WORD_BLOCK_LEN: begin
        field_mask = BLOCK_LEN_FIELDS;
        read_value = word_t'(block_len_q);
      end
      WORD_CHAN_MASK: begin
        read_value = word_t'(mask_q);
      end
      WORD_STATUS: begin
        read_only  = 1'b1;
        read_value = status_d;
      end
      WORD_ALARM: begin
        field_mask = ALARM_FIELDS;
        read_value = word_t'(alarm_q);
      end
      WORD_ALARM_MASK: begin
        field_mask = ALARM_FIELDS;
        read_value = word_t'(alarm_mask_q);
      end
      WORD_ALIGN_ERRORS: begin
        read_value = counter_q[COUNT_ALIGN_ERRORS];
      end
      WORD_BREAKS: begin
        read_value = counter_q[COUNT_BREAKS];
      end
      WORD_DROPS0: begin
        read_value = counter_q[COUNT_DROPS0];
      end
      WORD_DROPS1: begin
        read_value = counter_q[COUNT_DROPS1];
      end
      WORD_SATURATIONS: begin
        read_value = counter_q[COUNT_SATURATIONS];
      end
      WORD_UPSETS: begin
        read_value = counter_q[COUNT_UPSETS];
      end
      default: begin
        if (gain_hit) begin
          field_mask = GAIN_FIELDS;
          read_value = word_t'(gain_q[gain_index]);
        end else begin
          mapped = 1'b0;
        end
      end
    endcase
  end

  // Byte merge and field check
  for (genvar byte_index = 0; byte_index < APB_DATA_W / 8; byte_index++) begin : gen_byte_mask
    assign byte_mask[8*byte_index+:8] = {8{apb_pstrb[byte_index]}};
  end

  assign merged           = (read_value & ~byte_mask) | (apb_pwdata & byte_mask);
  assign write_error      = read_only || (merged & ~field_mask) != '0;
  assign access_error     = !mapped || (apb_pwrite && write_error);
  assign write_ok         = access && apb_pwrite && !access_error;

  assign apb_pslverr      = access && access_error;
  assign apb_prdata       = read_value;

  // Write strobes
  assign control_write    = write_ok && word_addr == WORD_CONTROL;
  assign block_len_write  = write_ok && word_addr == WORD_BLOCK_LEN;
  assign mask_write       = write_ok && word_addr == WORD_CHAN_MASK;
  assign alarm_write      = write_ok && word_addr == WORD_ALARM;
  assign alarm_mask_write = write_ok && word_addr == WORD_ALARM_MASK;

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : gen_gain_write
    assign gain_write[channel] = write_ok && gain_hit && gain_index == GAIN_INDEX_W'(channel);
  end

  // A counter write never fails its field check, so the clear takes the plain decode and keeps
  // the merge and field check of the write data off the counters' path
  always_comb begin
    counter_clear                     = '0;
    counter_clear[COUNT_ALIGN_ERRORS] = word_addr == WORD_ALIGN_ERRORS;
    counter_clear[COUNT_BREAKS]       = word_addr == WORD_BREAKS;
    counter_clear[COUNT_DROPS0]       = word_addr == WORD_DROPS0;
    counter_clear[COUNT_DROPS1]       = word_addr == WORD_DROPS1;
    counter_clear[COUNT_SATURATIONS]  = word_addr == WORD_SATURATIONS;
    counter_clear[COUNT_UPSETS]       = word_addr == WORD_UPSETS;
    if (!(access && apb_pwrite)) begin
      counter_clear = '0;
    end
  end

  // Configuration
  elb_tmr_reg_mon #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_enable (
      .clk     (clk),
      .rst_n   (rst_n),
      .enable  (control_write),
      .d       (merged[CONTROL_ENABLE]),
      .q       (enable_q),
      .disagree(enable_disagree)
  );

  // A realign request is a one-cycle pulse after the write
  elb_tmr_reg_mon #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_realign (
      .clk     (clk),
      .rst_n   (rst_n),
      .enable  (1'b1),
      .d       (control_write && merged[CONTROL_REALIGN]),
      .q       (regs_ingress_realign),
      .disagree(realign_disagree)
  );

  elb_tmr_reg_mon #(
      .WIDTH      (BLOCK_LEN_W),
      .RESET_VALUE(BLOCK_LEN_RESET)
  ) u_block_len (
      .clk     (clk),
      .rst_n   (rst_n),
      .enable  (block_len_write),
      .d       (merged[BLOCK_LEN_W-1:0]),
      .q       (block_len_q),
      .disagree(block_len_disagree)
  );

  elb_tmr_reg_mon #(
      .WIDTH      (CHANNELS),
      .RESET_VALUE('1)
  ) u_mask (
      .clk     (clk),
      .rst_n   (rst_n),
      .enable  (mask_write),
      .d       (merged[CHANNELS-1:0]),
      .q       (mask_q),
      .disagree(mask_disagree)
  );

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : gen_gain
    elb_tmr_reg_mon #(
        .WIDTH      (GAIN_W),
        .RESET_VALUE(GAIN_ONE)
    ) u_gain (
        .clk     (clk),
        .rst_n   (rst_n),
        .enable  (gain_write[channel]),
        .d       (merged[GAIN_W-1:0]),
        .q       (gain_q[channel]),
        .disagree(gain_disagree[channel])
    );
  end

  assign regs_config.enable = enable_q;
  assign regs_config.block_len = block_len_q;
  assign regs_config.mask = mask_q;
  assign regs_config.gain = gain_q;

  // Events
  // The units' events are registered before they set alarms and count, so that their decisions
  // and the counters' adders sit in different cycles.
  assign event_d = '{
          align_error: ingress_regs_align_error,
          break_seen: ingress_regs_break,
          drop: corner_regs_drop,
          saturations: post_regs_saturations
      };

  elb_tmr_reg_mon #(
      .WIDTH      ($bits(event_t)),
      .RESET_VALUE('0)
  ) u_event (
      .clk     (clk),
      .rst_n   (rst_n),
      .enable  (1'b1),
      .d       (event_d),
      .q       (event_q),
      .disagree(event_disagree)
  );

  // Sticky alarms
  always_comb begin
    alarm_set                   = '0;
    alarm_set[ALARM_ALIGN]      = event_q.align_error;
    alarm_set[ALARM_OVERFLOW0]  = event_q.drop[0];
    alarm_set[ALARM_OVERFLOW1]  = event_q.drop[1];
    alarm_set[ALARM_SATURATION] = event_q.saturations != '0;
  end

  assign alarm_clear = alarm_write ? merged[ALARM_W-1:0] & byte_mask[ALARM_W-1:0] : '0;

  // A set wins over a clear in the same cycle
  elb_tmr_reg_mon #(
      .WIDTH      (ALARM_W),
      .RESET_VALUE('0)
  ) u_alarm (
      .clk     (clk),
      .rst_n   (rst_n),
      .enable  (1'b1),
      .d       ((alarm_q & ~alarm_clear) | alarm_set),
      .q       (alarm_q),
      .disagree(alarm_disagree)
  );

  elb_tmr_reg_mon #(
      .WIDTH      (ALARM_W),
      .RESET_VALUE('1)
  ) u_alarm_mask (
      .clk     (clk),
      .rst_n   (rst_n),
      .enable  (alarm_mask_write),
      .d       (merged[ALARM_W-1:0]),
      .q       (alarm_mask_q),
      .disagree(alarm_mask_disagree)
  );

  elb_tmr_reg_mon #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_alarm_irq (
      .clk     (clk),
      .rst_n   (rst_n),
      .enable  (1'b1),
      .d       ((alarm_q & alarm_mask_q) != '0),
      .q       (alarm_irq),
      .disagree(alarm_irq_disagree)
  );

  // Counters
  // The OR of every disagreement is registered before UPSETS counts it, because it gathers the
  // monitors of the whole block.
  assign regs_disagree = enable_disagree || realign_disagree || block_len_disagree
                      || mask_disagree || (gain_disagree != '0) || alarm_disagree
                      || alarm_mask_disagree || alarm_irq_disagree || (counter_disagree != '0)
                      || upset_seen_disagree || event_disagree;

  elb_tmr_reg_mon #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_upset_seen (
      .clk     (clk),
      .rst_n   (rst_n),
      .enable  (1'b1),
      .d       (units_regs_disagree || regs_disagree),
      .q       (upset_seen_q),
      .disagree(upset_seen_disagree)
  );

  always_comb begin
    counter_increment                     = '0;
    counter_increment[COUNT_ALIGN_ERRORS] = SATURATION_COUNT_W'(event_q.align_error);
    counter_increment[COUNT_BREAKS]       = SATURATION_COUNT_W'(event_q.break_seen);
    counter_increment[COUNT_DROPS0]       = SATURATION_COUNT_W'(event_q.drop[0]);
    counter_increment[COUNT_DROPS1]       = SATURATION_COUNT_W'(event_q.drop[1]);
    counter_increment[COUNT_SATURATIONS]  = event_q.saturations;
    counter_increment[COUNT_UPSETS]       = SATURATION_COUNT_W'(upset_seen_q);
  end

  // A clear wins over a count in the same cycle
  for (genvar counter = 0; counter < COUNTERS; counter++) begin : gen_counter
    elb_chan_count #(
        .INCREMENT_W(SATURATION_COUNT_W)
    ) u_count (
        .clk      (clk),
        .rst_n    (rst_n),
        .clear    (counter_clear[counter]),
        .increment(counter_increment[counter]),
        .count    (counter_q[counter]),
        .disagree (counter_disagree[counter])
    );
  end

  // Status word, and the status port one edge later
  always_comb begin
    status_d                                  = '0;
    status_d[STATUS_ENABLED]                  = enable_q;
    status_d[STATUS_ALIGNED]                  = ingress_regs_aligned;
    status_d[STATUS_HISTORY_FULL]             = ingress_regs_history_full;
    status_d[STATUS_SLOTS0_LSB+:SLOT_COUNT_W] = corner_regs_slots[0];
    status_d[STATUS_SLOTS1_LSB+:SLOT_COUNT_W] = corner_regs_slots[1];
    status_d[STATUS_ALARM_LSB+:ALARM_W]       = alarm_q;
  end

  always_ff @(posedge clk or negedge rst_n[0]) begin
    if (!rst_n[0]) begin
      status_q <= '0;
    end else begin
      status_q <= status_d;
    end
  end

  assign status = status_q;

endmodule

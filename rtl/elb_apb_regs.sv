// APB4 slave with the system registers, the sticky alarms, the status word and the system
// end of the register bridge and of the status mailbox
//
// System registers answer in the first cycle of the access phase. A converter register is
// captured into payload flops and sent across as one request with a one-bit tag, and the
// transfer completes only on an acknowledge that carries the same tag. After a reset of
// either side a link handshake confirms that the converter end has finished any old access
// before a new one starts, and a transfer held through our reset that the converter end had
// already performed is answered from that performance instead of being sent again. Mailbox
// copies set the sticky alarms for every event toggle that differs from the previous copy,
// and a copy that can only serve as the baseline is answered on a flag of its own, so that
// the converter end sends its events again.
module elb_apb_regs
  import elb_pkg::*;
#(
    parameter variant_e VARIANT = VARIANT_GOS
) (
    input  logic                              clk,
    input  logic         [               2:0] rst_n,
    input  logic                              apb_psel,
    input  logic                              apb_penable,
    input  logic                              apb_pwrite,
    input  logic         [    APB_ADDR_W-1:0] apb_paddr,
    input  logic         [    APB_DATA_W-1:0] apb_pwdata,
    input  logic         [  APB_DATA_W/8-1:0] apb_pstrb,
    // Protection attributes are accepted and ignored
    input  logic         [               2:0] apb_pprot,
    output logic         [    APB_DATA_W-1:0] apb_prdata,
    output logic                              apb_pready,
    output logic                              apb_pslverr,
    output logic                              sys_conv_request,
    output logic                              sys_conv_tag,
    output logic                              sys_conv_write,
    output logic         [    APB_ADDR_W-1:2] sys_conv_addr,
    output logic         [    APB_DATA_W-1:0] sys_conv_wdata,
    output logic         [  APB_DATA_W/8-1:0] sys_conv_strobe,
    output logic                              sys_conv_link_request,
    input  logic                              conv_sys_ack,
    input  logic                              conv_sys_ack_tag,
    input  logic         [    APB_DATA_W-1:0] conv_sys_rdata,
    input  logic                              conv_sys_error,
    input  logic                              conv_sys_link_ack,
    input  logic                              conv_sys_down,
    input  logic                              conv_sys_mailbox_request,
    input  conv_status_t                      conv_sys_mailbox_status,
    input  logic         [        EVENTS-1:0] conv_sys_mailbox_toggle,
    input  logic                              conv_sys_mailbox_fresh,
    output logic                              sys_conv_mailbox_ack,
    output logic                              sys_conv_mailbox_baseline,
    input  logic         [STATUS_LEVEL_W-1:0] fifo_regs_level,
    input  logic                              fifo_regs_stream_active,
    input  logic                              fifo_regs_underflow,
    output logic                              alarm_irq,
    output logic         [              31:0] status
);

  localparam int unsigned WORD_ADDR_W = APB_ADDR_W - 2;
  localparam int unsigned STATUS_W = 32;

  typedef logic [WORD_ADDR_W-1:0] word_addr_t;

  typedef enum logic [1:0] {
    LINK_REQUEST = 2'd0,
    LINK_RELEASE = 2'd1,
    LINK_UP      = 2'd2
  } link_state_e;

  typedef enum logic [1:0] {
    ACCESS_IDLE    = 2'd0,
    ACCESS_BUSY    = 2'd1,
    ACCESS_RESPOND = 2'd2,
    ACCESS_DRAIN   = 2'd3
  } access_state_e;

  // Crossing flags are fields of their own, so they leave a flop and not a decoder
  typedef struct packed {
    link_state_e           link;
    logic                  link_request;
    logic                  conv_lost;
    access_state_e access;
    logic                  request;
    logic                  error;
  } bridge_control_t;

  // Transfer sent across, kept through our reset like the APB transfer it belongs to
  typedef struct packed {
    logic held;
    logic tag;
  } transfer_t;

  // The two answers of a copy are one-hot, so the converter end never sees one turn into the
  // other through its synchronizers
  typedef struct packed {
    logic              ack;
    logic              baseline;
    logic              primed;
    logic [EVENTS-1:0] toggle;
    conv_status_t      status;
  } mailbox_control_t;

  typedef struct packed {
    logic ack;
    logic link_ack;
    logic down;
    logic mailbox_request;
  } conv_flags_t;

  localparam bridge_control_t BRIDGE_RESET = '{
      link: LINK_REQUEST,
      link_request: 1'b1,
      conv_lost: 1'b0,
      access : ACCESS_IDLE,
      request: 1'b0,
      error: 1'b0
  };

  // The sent transfer keeps no reset. It clears on any edge outside an access phase, so it
  // takes no initial value on trust, and the converter end reads its tag in the link
  // handshake after a converter reset.
  localparam logic [2:0] TRANSFER_RST_N = 3'b111;

  localparam mailbox_control_t MAILBOX_RESET = '{
      ack: 1'b0,
      baseline: 1'b0,
      primed: 1'b0,
      toggle: '0,
      status: conv_status_t'('0)
  };

  function automatic word_addr_t word_of(input logic [APB_ADDR_W-1:0] byte_addr);
    return word_addr_t'(byte_addr >> 2);
  endfunction

  // Word addresses of the decoded registers
  localparam word_addr_t WORD_ID = word_of(REG_ID);
  localparam word_addr_t WORD_VERSION = word_of(REG_VERSION);
  localparam word_addr_t WORD_ALARM = word_of(REG_ALARM);
  localparam word_addr_t WORD_ALARM_MASK = word_of(REG_ALARM_MASK);
  localparam word_addr_t WORD_STATUS = word_of(REG_STATUS);
  localparam word_addr_t WORD_CONV_STATUS = word_of(REG_CONV_STATUS);
  localparam word_addr_t WORD_CONV_BASE = word_of(REG_CONV_BASE);
  localparam word_addr_t WORD_OVR_CAPTURE = word_of(REG_OVR_CAPTURE);
  localparam word_addr_t WORD_FRAME_STATUS = word_of(REG_FRAME_STATUS);
  localparam word_addr_t WORD_DROP_COUNT = word_of(REG_DROP_COUNT);
  localparam word_addr_t WORD_SCRUB_COUNT = word_of(REG_SCRUB_COUNT);
  localparam word_addr_t WORD_LOOP_SUMMARY = word_of(REG_LOOP_SUMMARY);
  localparam word_addr_t WORD_MON_STATUS = word_of(REG_MON_STATUS);
  localparam word_addr_t WORD_MON_STUCK01 = word_of(REG_MON_STUCK01);
  localparam word_addr_t WORD_MON_STUCK23 = word_of(REG_MON_STUCK23);
  localparam word_addr_t WORD_MON_MISSING = word_of(REG_MON_MISSING);
  localparam word_addr_t WORD_LOOP_STATE0 = word_of(REG_LOOP_STATE0);
  localparam word_addr_t WORD_LOOP_GEAR0 = word_of(REG_LOOP_GEAR0);
  localparam int unsigned LOOP_STATES = (VARIANT == VARIANT_GOS) ? COEFS : COEFS - SUBADCS;

  logic                                run;
  logic                                access;
  word_addr_t                          word_addr;
  logic                                sys_hit;
  logic                                store_word_hit;
  logic                                skew_hit;
  logic                                store_hit;
  logic                                conv_reg_hit;
  logic                                read_only;
  logic                                bad_access;
  logic                                local_access;
  logic                                bridge_start;
  logic             [  APB_DATA_W-1:0] local_rdata;
  conv_flags_t                         conv_seen;
  bridge_control_t                     bridge_d;
  bridge_control_t                     bridge_q;
  logic                                link_ok;
  logic                                ack_match;
  logic                                performed;
  transfer_t                           transfer_d;
  transfer_t                           transfer_q;
  logic                                payload_load;
  logic                                response_load;
  logic                                bridge_ready;
  logic                                bridge_error;
  logic             [  APB_DATA_W-1:0] response_data_q;
  logic                                payload_write_q;
  logic             [  APB_ADDR_W-1:2] payload_addr_q;
  logic             [  APB_DATA_W-1:0] payload_wdata_q;
  logic             [APB_DATA_W/8-1:0] payload_strobe_q;
  mailbox_control_t                    mailbox_d;
  mailbox_control_t                    mailbox_q;
  logic                                mailbox_answered;
  logic                                mailbox_capture;
  logic                                mailbox_compare;
  logic             [      EVENTS-1:0] mailbox_event;
  logic             [      ALARMS-1:0] alarm_set;
  logic             [      ALARMS-1:0] alarm_clear;
  logic             [      ALARMS-1:0] alarm_strobe;
  logic                                alarm_enable;
  logic             [      ALARMS-1:0] alarm_q;
  logic                                mask_write;
  logic             [      ALARMS-1:0] mask_q;
  logic             [    STATUS_W-1:0] status_d;
  logic             [    STATUS_W-1:0] status_q;


  // No transfer completes while any reset copy holds
  assign run    = reset_vote(rst_n);
  assign access = apb_psel && apb_penable && run;

  // Address decode
  assign word_addr    = word_of(apb_paddr);

  always_comb begin
    sys_hit      = 1'b0;
    conv_reg_hit = 1'b0;
    read_only    = 1'b0;
    case (word_addr)
      WORD_ID, WORD_VERSION, WORD_STATUS, WORD_CONV_STATUS: begin
        sys_hit   = 1'b1;
        read_only = 1'b1;
      end
      WORD_ALARM, WORD_ALARM_MASK: begin
        sys_hit = 1'b1;
      end
      WORD_OVR_CAPTURE, WORD_SCRUB_COUNT: begin
        conv_reg_hit = 1'b1;
      end
      WORD_FRAME_STATUS, WORD_DROP_COUNT, WORD_LOOP_SUMMARY, WORD_MON_STATUS, WORD_MON_STUCK01,
          WORD_MON_STUCK23, WORD_MON_MISSING: begin
        conv_reg_hit = 1'b1;
        read_only    = 1'b1;
      end
      default: begin
        if ((word_addr >= WORD_LOOP_STATE0
             && word_addr < WORD_LOOP_STATE0 + word_addr_t'(LOOP_STATES))
            || (word_addr >= WORD_LOOP_GEAR0
             && word_addr < WORD_LOOP_GEAR0 + word_addr_t'(LOOP_STATES))) begin
          conv_reg_hit = 1'b1;
          read_only    = 1'b1;
        end
      end
    endcase
  end

  // Store words by constant address ranges, so that no subtraction sits in front of pready
  assign store_word_hit = word_addr >= WORD_CONV_BASE
                       && word_addr < WORD_CONV_BASE + word_addr_t'(STORE_WORDS);
  assign skew_hit = (word_addr >= WORD_CONV_BASE + word_addr_t'(WORD_SKEW)
                  && word_addr < WORD_CONV_BASE + word_addr_t'(WORD_SNAP_GAIN))
                 || (word_addr >= WORD_CONV_BASE + word_addr_t'(WORD_SNAP_SKEW)
                  && word_addr < WORD_CONV_BASE + word_addr_t'(WORD_FRAME_CFG));
  assign store_hit = store_word_hit && (VARIANT == VARIANT_GOS || !skew_hit);

  assign bad_access = !(sys_hit || store_hit || conv_reg_hit) || (apb_pwrite && read_only);
  assign bridge_start = access && (store_hit || conv_reg_hit) && !bad_access;
  assign local_access = access && (sys_hit || bad_access);

  // Converter-domain flags
  elb_ptr_sync #(
      .WIDTH($bits(conv_flags_t))
  ) u_conv_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in({conv_sys_ack, conv_sys_link_ack, conv_sys_down, conv_sys_mailbox_request}),
      .sync_out(conv_seen)
  );

  // Bridge control
  // The tag, read data and error of the acknowledge keep no reset on the converter side and
  // stay still while any stage of our synchronizer holds the acknowledge, so they are read
  // directly and qualified by the synchronized acknowledge.
  assign link_ok   = bridge_q.link == LINK_UP && !conv_seen.down;
  assign ack_match = conv_seen.ack && conv_sys_ack_tag == transfer_q.tag;

  // The converter end's answer holds the tag of the last access it performed, and a new
  // access always takes the other tag. A transfer still held after our reset whose tag the
  // answer carries was therefore performed before the reset, or answered with an error in
  // the link handshake after a converter reset. The answer holds still from the link
  // handshake on, so it is read directly.
  assign performed = transfer_q.held && conv_sys_ack_tag == transfer_q.tag;

  always_comb begin
    bridge_d      = bridge_q;
    payload_load  = 1'b0;
    response_load = 1'b0;
    bridge_ready  = 1'b0;
    bridge_error  = 1'b0;

    // Link
    case (bridge_q.link)
      LINK_REQUEST: begin
        // The mailbox request is seen low first, since after our reset it may be one that the
        // converter end has already dropped, and it must not load a new copy under it
        if (conv_seen.link_ack && !conv_seen.down && !conv_seen.mailbox_request) begin
          bridge_d.link = LINK_RELEASE;
        end
      end
      LINK_RELEASE: begin
        if (!conv_seen.link_ack && !conv_seen.ack) begin
          bridge_d.link      = LINK_UP;
          bridge_d.conv_lost = 1'b0;
        end
      end
      default: ;
    endcase

    if (conv_seen.down) begin
      bridge_d.link      = LINK_REQUEST;
      bridge_d.conv_lost = 1'b1;
    end

    bridge_d.link_request = bridge_d.link == LINK_REQUEST;

    // Access
    case (bridge_q.access)
      ACCESS_IDLE: begin
        if (bridge_start && link_ok && performed) begin
          response_load   = 1'b1;
          bridge_d.error  = conv_sys_error;
          bridge_d.access = ACCESS_RESPOND;
        end else if (bridge_start && link_ok) begin
          payload_load     = 1'b1;
          bridge_d.request = 1'b1;
          bridge_d.access  = ACCESS_BUSY;
        end else if (bridge_start && (bridge_q.conv_lost || conv_seen.down)) begin
          bridge_ready = 1'b1;
          bridge_error = 1'b1;
        end
      end
      ACCESS_BUSY: begin
        if (conv_seen.down) begin
          bridge_d.request = 1'b0;
          bridge_d.error   = 1'b1;
          bridge_d.access  = ACCESS_RESPOND;
        end else if (ack_match) begin
          response_load    = 1'b1;
          bridge_d.request = 1'b0;
          bridge_d.error   = conv_sys_error;
          bridge_d.access  = ACCESS_RESPOND;
        end
      end
      ACCESS_RESPOND: begin
        bridge_ready    = 1'b1;
        bridge_error    = bridge_q.error;
        bridge_d.access = ACCESS_DRAIN;
      end
      default: begin
        if (!conv_seen.ack) bridge_d.access = ACCESS_IDLE;
      end
    endcase
  end

  elb_tmr_reg #(
      .WIDTH      ($bits(bridge_control_t)),
      .RESET_VALUE(BRIDGE_RESET)
  ) u_bridge_control (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(1'b1),
      .d     (bridge_d),
      .q     (bridge_q)
  );

  // Sent transfer
  always_comb begin
    transfer_d = transfer_q;
    if (payload_load) begin
      transfer_d.held = 1'b1;
      transfer_d.tag  = !conv_sys_ack_tag;
    end
    if (!(apb_psel && apb_penable) || apb_pready) transfer_d = '0;
  end

  elb_tmr_reg #(
      .WIDTH($bits(transfer_t))
  ) u_transfer (
      .clk   (clk),
      .rst_n (TRANSFER_RST_N),
      .enable(1'b1),
      .d     (transfer_d),
      .q     (transfer_q)
  );

  // Bridge payload
  // These flops hold data, not control, and the system reset does not clear them: a request
  // that the converter end saw before the reset must still find its payload intact.
  always_ff @(posedge clk) begin
    if (payload_load) begin
      payload_write_q  <= apb_pwrite;
      payload_addr_q   <= apb_paddr[APB_ADDR_W-1:2];
      payload_wdata_q  <= apb_pwdata;
      payload_strobe_q <= apb_pstrb;
    end
  end

  always_ff @(posedge clk or negedge rst_n[0]) begin
    if (!rst_n[0]) begin
      response_data_q <= '0;
    end else if (response_load) begin
      response_data_q <= conv_sys_rdata;
    end
  end

  assign sys_conv_request = bridge_q.request;
  assign sys_conv_tag = transfer_q.tag;
  assign sys_conv_write = payload_write_q;
  assign sys_conv_addr = payload_addr_q;
  assign sys_conv_wdata = payload_wdata_q;
  assign sys_conv_strobe = payload_strobe_q;
  assign sys_conv_link_request = bridge_q.link_request;

  // Mailbox
  // The first copy after a reset of either side only loads the toggles, and it is answered
  // as the baseline. The converter end marks its first copy after its own reset as fresh.
  assign mailbox_answered = mailbox_q.ack || mailbox_q.baseline;
  assign mailbox_capture = conv_seen.mailbox_request && !mailbox_answered;
  assign mailbox_compare = mailbox_q.primed && !conv_sys_mailbox_fresh;
  assign mailbox_event    = (mailbox_capture && mailbox_compare)
                          ? (mailbox_q.toggle ^ conv_sys_mailbox_toggle) : '0;

  always_comb begin
    mailbox_d = mailbox_q;
    if (mailbox_capture) begin
      mailbox_d.ack      = mailbox_compare;
      mailbox_d.baseline = !mailbox_compare;
      mailbox_d.primed   = 1'b1;
      mailbox_d.toggle   = conv_sys_mailbox_toggle;
      mailbox_d.status   = conv_sys_mailbox_status;
    end else if (mailbox_answered && !conv_seen.mailbox_request) begin
      mailbox_d.ack      = 1'b0;
      mailbox_d.baseline = 1'b0;
    end
  end

  elb_tmr_reg #(
      .WIDTH      ($bits(mailbox_control_t)),
      .RESET_VALUE(MAILBOX_RESET)
  ) u_mailbox_control (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(1'b1),
      .d     (mailbox_d),
      .q     (mailbox_q)
  );

  assign sys_conv_mailbox_ack = mailbox_q.ack;
  assign sys_conv_mailbox_baseline = mailbox_q.baseline;

  // Sticky alarms
  always_comb begin
    alarm_set                   = '0;
    alarm_set[ALARM_OVERFLOW]   = mailbox_event[EVENT_OVERFLOW];
    alarm_set[ALARM_UNDERFLOW]  = fifo_regs_underflow;
    alarm_set[ALARM_FRAME]      = mailbox_event[EVENT_FRAME];
    alarm_set[ALARM_OVER_RANGE] = mailbox_event[EVENT_OVER_RANGE];
    alarm_set[ALARM_DEAD]       = mailbox_event[EVENT_DEAD];
    alarm_set[ALARM_OVR_RATE]   = mailbox_event[EVENT_OVR_RATE];
    alarm_set[ALARM_FS4]        = mailbox_event[EVENT_FS4];
    alarm_set[ALARM_STUCK]      = mailbox_event[EVENT_STUCK];
    alarm_set[ALARM_MISSING]    = mailbox_event[EVENT_MISSING];
    alarm_set[ALARM_RUNAWAY]    = mailbox_event[EVENT_RUNAWAY];
    alarm_set[ALARM_TMR]        = mailbox_event[EVENT_TMR];
    alarm_set[ALARM_DROP]       = mailbox_event[EVENT_DROP];
  end

  // Alarm and mask bits under their byte strobes
  for (genvar alarm = 0; alarm < ALARMS; alarm++) begin : gen_alarm_strobe
    assign alarm_strobe[alarm] = apb_pstrb[alarm/8];
  end

  assign alarm_clear = (local_access && apb_pwrite && word_addr == WORD_ALARM)
                     ? apb_pwdata[ALARMS-1:0] & alarm_strobe : '0;
  assign alarm_enable = (alarm_set != '0) || (alarm_clear != '0);

  // A set wins over a clear in the same cycle
  elb_tmr_reg #(
      .WIDTH      (ALARMS),
      .RESET_VALUE('0)
  ) u_alarm (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(alarm_enable),
      .d     ((alarm_q & ~alarm_clear) | alarm_set),
      .q     (alarm_q)
  );

  assign mask_write = local_access && apb_pwrite && word_addr == WORD_ALARM_MASK
                    && (alarm_strobe != '0);

  elb_tmr_reg #(
      .WIDTH      (ALARMS),
      .RESET_VALUE(ALARM_MASK_RESET[ALARMS-1:0])
  ) u_alarm_mask (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(mask_write),
      .d     ((mask_q & ~alarm_strobe) | (apb_pwdata[ALARMS-1:0] & alarm_strobe)),
      .q     (mask_q)
  );

  elb_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_alarm_irq (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(1'b1),
      .d     ((alarm_q & mask_q) != '0),
      .q     (alarm_irq)
  );

  // Status word
  always_comb begin
    status_d                                   = '0;
    status_d[STATUS_LEVEL_LSB+:STATUS_LEVEL_W] = fifo_regs_level;
    status_d[STATUS_OVERFLOW]                  = alarm_q[ALARM_OVERFLOW];
    status_d[STATUS_UNDERFLOW]                 = alarm_q[ALARM_UNDERFLOW];
    status_d[STATUS_FRAME_LOCK]                = mailbox_q.status.frame_state == FRAME_LOCKED;
    status_d[STATUS_CONV_READY]                = bridge_q.link == LINK_UP;
    status_d[STATUS_STREAM_ACTIVE]             = fifo_regs_stream_active;
    status_d[STATUS_OVER_RANGE_LSB+:SUBADCS]   = mailbox_q.status.over_range;
    status_d[STATUS_LOOP_LOCK_LSB+:LOOP_TYPES] = mailbox_q.status.loop_lock;
    status_d[STATUS_GATE]                      = mailbox_q.status.gate;
    status_d[STATUS_DEAD]                      = mailbox_q.status.dead;
    status_d[STATUS_OVR_RATE]                  = mailbox_q.status.over_range_rate;
    status_d[STATUS_FS4]                       = mailbox_q.status.fs4;
    status_d[STATUS_STUCK]                     = mailbox_q.status.stuck;
    status_d[STATUS_MISSING]                   = mailbox_q.status.missing;
  end

  always_ff @(posedge clk or negedge rst_n[0]) begin
    if (!rst_n[0]) begin
      status_q <= '0;
    end else begin
      status_q <= status_d;
    end
  end

  assign status = status_q;

  // Read data and response
  always_comb begin
    case (word_addr)
      word_of(REG_ID): local_rdata = (VARIANT == VARIANT_GOS) ? ID_VALUE_GOS : ID_VALUE_GO;
      word_of(REG_VERSION): local_rdata = VERSION_VALUE;
      word_of(REG_ALARM): local_rdata = APB_DATA_W'(alarm_q);
      word_of(REG_ALARM_MASK): local_rdata = APB_DATA_W'(mask_q);
      word_of(REG_STATUS): local_rdata = status_q;
      word_of(REG_CONV_STATUS): local_rdata = APB_DATA_W'(mailbox_q.status);
      default: local_rdata = '0;
    endcase
  end

  assign apb_pready  = local_access || (bridge_ready && run);
  assign apb_pslverr = local_access ? bad_access : bridge_error;
  // Read data only counts with an OKAY response, so it follows the system register decode alone
  assign apb_prdata  = sys_hit ? local_rdata : response_data_q;

endmodule

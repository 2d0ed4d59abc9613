// Converter end of the register bridge and of the status mailbox
//
// The system end holds one APB access in payload flops and raises a request. We see the
// request through the synchronizers, perform the access in a single cycle against the voted
// store (merge the strobes, check the merged value, write or read), and answer with an
// acknowledge that echoes the request tag. A link handshake with the system end restarts
// the bridge after a reset of either side, and the answer keeps the tag of the last access
// performed, which tells the system end after its own reset whether to send a held access.
// The mailbox repeatedly copies the converter status and one toggle per event to the system
// side with its own request and acknowledge, and sends the events of a copy again when the
// system end took that copy as its baseline.
module elb_reg_bridge
  import elb_pkg::*;
(
    input  logic                                              clk,
    input  logic         [             2:0]                   rst_n,
    input  logic                                              sys_conv_request,
    input  logic                                              sys_conv_tag,
    input  logic                                              sys_conv_write,
    input  logic         [  APB_ADDR_W-1:2]                   sys_conv_addr,
    input  logic         [  APB_DATA_W-1:0]                   sys_conv_wdata,
    input  logic         [APB_DATA_W/8-1:0]                   sys_conv_strobe,
    input  logic                                              sys_conv_link_request,
    output logic                                              conv_sys_ack,
    output logic                                              conv_sys_ack_tag,
    output logic         [  APB_DATA_W-1:0]                   conv_sys_rdata,
    output logic                                              conv_sys_error,
    output logic                                              conv_sys_link_ack,
    output logic                                              conv_sys_down,
    output logic                                              conv_sys_mailbox_request,
    output conv_status_t                                      conv_sys_mailbox_status,
    output logic         [      EVENTS-1:0]                   conv_sys_mailbox_toggle,
    output logic                                              conv_sys_mailbox_fresh,
    input  logic                                              sys_conv_mailbox_ack,
    input  logic                                              sys_conv_mailbox_baseline,
    input  logic         [ STORE_WORDS-1:0][STORE_DATA_W-1:0] store_bridge_word,
    output logic                                              bridge_store_valid,
    output logic         [STORE_ADDR_W-1:0]                   bridge_store_index,
    output logic         [STORE_DATA_W-1:0]                   bridge_store_data,
    input  logic                                              store_bridge_grant,
    input  logic         [     SUBADCS-1:0]                   ingress_bridge_over_range,
    output logic                                              bridge_ingress_clear_valid,
    output logic         [     SUBADCS-1:0]                   bridge_ingress_clear_mask,
    input  frame_state_e                                      align_bridge_frame_state,
    input  logic         [  APB_DATA_W-1:0]                   align_bridge_frame_status,
    input  logic         [  APB_DATA_W-1:0]                   fifo_bridge_drop_count,
    input  logic         [            15:0]                   scrub_bridge_corrections,
    input  logic         [            15:0]                   scrub_bridge_recoveries,
    output logic                                              bridge_scrub_clear_corrections,
    output logic                                              bridge_scrub_clear_recoveries,
    input  coef_status_t [       COEFS-1:0]                   lms_bridge_coef_status,
    input  coef_gear_t   [       COEFS-1:0]                   lms_bridge_coef_gear,
    input  logic         [  LOOP_TYPES-1:0]                   lms_bridge_loop_lock,
    input  mon_flags_t                                        mon_bridge_flags,
    input  logic         [     SUBADCS-1:0][    SAMPLE_W-1:0] mon_bridge_stuck_bits,
    input  logic         [     SUBADCS-1:0][             7:0] mon_bridge_missing_codes,
    input  logic         [     LEAKY_W-1:0]                   mon_bridge_leaky,
    input  logic         [      EVENTS-1:0]                   conv_bridge_event
);

  localparam int unsigned STROBES = APB_DATA_W / 8;
  localparam int unsigned LOOP_STATE_INDEX_W = $clog2(COEFS);
  localparam int unsigned WORD_ADDR_W = APB_ADDR_W - 2;

  typedef logic [WORD_ADDR_W-1:0] word_addr_t;

  typedef enum logic [1:0] {
    LINK_RESET = 2'd0,
    LINK_DRAIN = 2'd1,
    LINK_ACK   = 2'd2,
    LINK_UP    = 2'd3
  } link_state_e;

  typedef enum logic [1:0] {
    MAILBOX_IDLE    = 2'd0,
    MAILBOX_REQUEST = 2'd1,
    MAILBOX_RELEASE = 2'd2
  } mailbox_state_e;

  // Crossing flags are fields of their own, so they leave a flop and not a decoder
  typedef struct packed {
    link_state_e link;
    logic        down;
    logic        link_ack;
    logic        ack;
  } bridge_control_t;

  // Answer read by the system end under the acknowledge
  typedef struct packed {
    logic tag;
    logic error;
  } answer_t;

  typedef struct packed {
    mailbox_state_e    state;
    logic              request;
    logic              fresh;
    logic [EVENTS-1:0] pending;
    logic [EVENTS-1:0] sent;
    logic [EVENTS-1:0] toggle;
  } mailbox_control_t;

  typedef struct packed {
    logic request;
    logic link_request;
    logic mailbox_ack;
    logic mailbox_baseline;
  } sys_flags_t;

  // Access held by the system end
  typedef struct packed {
    logic                  write;
    word_addr_t            addr;
    logic [APB_DATA_W-1:0] wdata;
    logic [STROBES-1:0]    strobe;
  } payload_t;

  localparam bridge_control_t BRIDGE_RESET = '{
      link: LINK_RESET,
      down: 1'b1,
      link_ack: 1'b0,
      ack: 1'b0
  };

  // The answer keeps no reset, like the read data. The system end reads it under its
  // synchronized acknowledge, which stays high for up to two of its edges after a converter
  // reset, and a tag or error cleared there would change its bridge state between its edges.
  localparam logic [2:0] ANSWER_RST_N = 3'b111;

  localparam mailbox_control_t MAILBOX_RESET = '{
      state: MAILBOX_IDLE,
      request: 1'b0,
      fresh: 1'b1,
      pending: '0,
      sent: '0,
      toggle: '0
  };

  bridge_control_t                           bridge_d;
  bridge_control_t                           bridge_q;
  answer_t                                   answer_d;
  answer_t                                   answer_q;
  mailbox_control_t                          mailbox_d;
  mailbox_control_t                          mailbox_q;
  sys_flags_t                                sys_seen;
  logic                                      start;
  logic                                      respond;
  logic                                      respond_error;
  logic                                      link_load;
  logic                                      answer_load;
  logic             [        APB_DATA_W-1:0] read_data;
  logic             [        APB_DATA_W-1:0] response_data_q;
  logic             [      STORE_ADDR_W-1:0] store_index;
  logic                                      store_target;
  logic             [      STORE_DATA_W-1:0] store_current;
  logic             [      STORE_DATA_W-1:0] strobe_mask;
  logic             [      STORE_DATA_W-1:0] merged;
  logic                                      merged_legal;
  word_addr_t                                word_addr;
  payload_t                                  payload_q;
  logic                                      mailbox_acked;
  logic                                      mailbox_load;
  logic             [            EVENTS-1:0] mailbox_flip;
  conv_status_t                              status_now;
  conv_status_t                              mailbox_status_q;
  logic             [            EVENTS-1:0] mailbox_toggle_q;
  logic                                      mailbox_fresh_q;
  logic             [        APB_DATA_W-1:0] loop_summary;
  logic             [        APB_DATA_W-1:0] mon_status;
  logic             [        APB_DATA_W-1:0] stuck_low;
  logic             [        APB_DATA_W-1:0] stuck_high;
  logic             [LOOP_STATE_INDEX_W-1:0] loop_state_index;
  logic             [LOOP_STATE_INDEX_W-1:0] loop_gear_index;
  logic                                      scrub_write;

  // System flags
  elb_ptr_sync #(
      .WIDTH($bits(sys_flags_t))
  ) u_sys_sync (
      .clk(clk),
      .rst_n(rst_n),
      .async_in({
        sys_conv_request, sys_conv_link_request, sys_conv_mailbox_ack, sys_conv_mailbox_baseline
      }),
      .sync_out(sys_seen)
  );

  // Access payload
  // The address, data and strobes are stable from before the request rises until it has
  // dropped again. We take them into a register on every edge, qualified only later by the
  // synchronized request, so the access decode gets a whole cycle instead of the crossing's
  // bound. The crossing settles within one system clock period, shorter than ours, so the
  // register holds the stable payload by the edge on which the synchronized request rises.
  // The tag is read directly into the answer. The system end keeps it through its own reset
  // for as long as the transfer is held, so it holds still with the payload.
  always_ff @(posedge clk) begin
    payload_q <= '{
        write: sys_conv_write,
        addr: sys_conv_addr,
        wdata: sys_conv_wdata,
        strobe: sys_conv_strobe
    };
  end

  // Access decode
  assign word_addr    = payload_q.addr;
  assign store_index  = STORE_ADDR_W'(word_addr - REG_CONV_BASE[APB_ADDR_W-1:2]);
  assign store_target = word_addr < REG_OVR_CAPTURE[APB_ADDR_W-1:2];

  always_comb begin
    store_current = '0;
    for (int unsigned word = 0; word < STORE_WORDS; word++) begin
      if (store_index == STORE_ADDR_W'(word)) store_current = store_bridge_word[word];
    end
  end

  for (genvar lane = 0; lane < STROBES; lane++) begin : gen_strobe
    assign strobe_mask[8*lane+:8] = {8{payload_q.strobe[lane]}};
  end

  assign merged       = (store_current & ~strobe_mask) | (payload_q.wdata & strobe_mask);
  assign merged_legal = word_legal(store_index, merged);

  // Converter status registers
  always_comb begin
    loop_summary                 = '0;
    loop_summary[LOOP_TYPES-1:0] = lms_bridge_loop_lock;
    loop_summary[LOOP_TYPES]     = mon_bridge_flags.gate;

    mon_status                   = '0;
    mon_status[0]                = mon_bridge_flags.dead;
    mon_status[1]                = mon_bridge_flags.over_range;
    mon_status[2]                = mon_bridge_flags.fs4;
    mon_status[3]                = mon_bridge_flags.gate;
    mon_status[4+:SUBADCS]       = mon_bridge_flags.stuck;
    mon_status[8+:SUBADCS]       = mon_bridge_flags.missing;
    mon_status[16+:LEAKY_W]      = mon_bridge_leaky;

    stuck_low                    = '0;
    stuck_low[0+:SAMPLE_W]       = mon_bridge_stuck_bits[0];
    stuck_low[16+:SAMPLE_W]      = mon_bridge_stuck_bits[1];
    stuck_high                   = '0;
    stuck_high[0+:SAMPLE_W]      = mon_bridge_stuck_bits[2];
    stuck_high[16+:SAMPLE_W]     = mon_bridge_stuck_bits[3];
  end

  assign loop_state_index = LOOP_STATE_INDEX_W'(word_addr - REG_LOOP_STATE0[APB_ADDR_W-1:2]);
  assign loop_gear_index  = LOOP_STATE_INDEX_W'(word_addr - REG_LOOP_GEAR0[APB_ADDR_W-1:2]);

  always_comb begin
    case (word_addr)
      REG_FRAME_STATUS[APB_ADDR_W-1:2]: read_data = align_bridge_frame_status;
      REG_DROP_COUNT[APB_ADDR_W-1:2]: read_data = fifo_bridge_drop_count;
      REG_SCRUB_COUNT[APB_ADDR_W-1:2]:
      read_data = {scrub_bridge_recoveries, scrub_bridge_corrections};
      REG_LOOP_SUMMARY[APB_ADDR_W-1:2]: read_data = loop_summary;
      REG_MON_STATUS[APB_ADDR_W-1:2]: read_data = mon_status;
      REG_MON_STUCK01[APB_ADDR_W-1:2]: read_data = stuck_low;
      REG_MON_STUCK23[APB_ADDR_W-1:2]: read_data = stuck_high;
      REG_MON_MISSING[APB_ADDR_W-1:2]: read_data = mon_bridge_missing_codes;
      default: read_data = APB_DATA_W'(ingress_bridge_over_range);
    endcase
    for (int unsigned coef = 0; coef < COEFS; coef++) begin
      if (word_addr >= REG_LOOP_STATE0[APB_ADDR_W-1:2] && word_addr < REG_LOOP_GEAR0[APB_ADDR_W-1:2]
          && loop_state_index == LOOP_STATE_INDEX_W'(coef)) begin
        read_data = lms_bridge_coef_status[coef];
      end
      if (word_addr >= REG_LOOP_GEAR0[APB_ADDR_W-1:2] && loop_gear_index == LOOP_STATE_INDEX_W'(coef))
      begin
        read_data = lms_bridge_coef_gear[coef];
      end
    end
    if (store_target) read_data = store_current;
  end

  // Single-cycle access
  assign start = bridge_q.link == LINK_UP && sys_seen.request && !bridge_q.ack;

  always_comb begin
    bridge_store_valid         = 1'b0;
    bridge_ingress_clear_valid = 1'b0;
    scrub_write                = 1'b0;
    respond                    = 1'b0;
    respond_error              = 1'b0;
    if (start) begin
      if (!payload_q.write) begin
        respond = 1'b1;
      end else if (!store_target) begin
        bridge_ingress_clear_valid = word_addr == REG_OVR_CAPTURE[APB_ADDR_W-1:2];
        scrub_write                = word_addr == REG_SCRUB_COUNT[APB_ADDR_W-1:2];
        respond                    = 1'b1;
      end else if (payload_q.strobe == '0) begin
        respond = 1'b1;
      end else if (!merged_legal) begin
        respond       = 1'b1;
        respond_error = 1'b1;
      end else begin
        // A write that loses arbitration is offered again on the next cycle
        bridge_store_valid = 1'b1;
        respond            = store_bridge_grant;
      end
    end
  end

  assign bridge_store_index = store_index;
  assign bridge_store_data = merged;
  assign bridge_ingress_clear_mask = payload_q.wdata[SUBADCS-1:0] & {SUBADCS{payload_q.strobe[0]}};
  assign bridge_scrub_clear_corrections = scrub_write && payload_q.wdata[0] && payload_q.strobe[0];
  assign bridge_scrub_clear_recoveries = scrub_write && payload_q.wdata[16] && payload_q.strobe[2];

  // Bridge control
  always_comb begin
    bridge_d = bridge_q;

    if (respond) begin
      bridge_d.ack = 1'b1;
    end else if (bridge_q.ack && !sys_seen.request) begin
      bridge_d.ack = 1'b0;
    end

    case (bridge_q.link)
      LINK_RESET, LINK_DRAIN: begin
        if (sys_seen.link_request && !sys_seen.request && !bridge_q.ack) bridge_d.link = LINK_ACK;
      end
      LINK_ACK: begin
        if (!sys_seen.link_request) bridge_d.link = LINK_UP;
      end
      default: begin
        if (sys_seen.link_request) bridge_d.link = LINK_DRAIN;
      end
    endcase

    bridge_d.down     = bridge_d.link == LINK_RESET;
    bridge_d.link_ack = bridge_d.link == LINK_ACK;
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

  // Once after our own reset, in the link handshake when the system end reads no answer, we
  // answer the system end's last transfer with an error and no data. A transfer that it held
  // through resets of both ends then completes with pslverr instead of being sent again, and
  // the answer is known from power-up on.
  assign link_load   = bridge_q.link == LINK_RESET && bridge_d.link == LINK_ACK;
  assign answer_load = respond || link_load;
  assign answer_d    = '{tag: sys_conv_tag, error: link_load || respond_error};

  elb_tmr_reg #(
      .WIDTH($bits(answer_t))
  ) u_answer (
      .clk   (clk),
      .rst_n (ANSWER_RST_N),
      .enable(answer_load),
      .d     (answer_d),
      .q     (answer_q)
  );

  // Read data is only looked at with the answer. It keeps no reset, so an acknowledge that
  // the system side sees after a converter reset still carries the value that was read, not
  // a cleared one.
  always_ff @(posedge clk) begin
    if (answer_load) begin
      response_data_q <= respond ? read_data : '0;
    end
  end

  assign conv_sys_ack = bridge_q.ack;
  assign conv_sys_ack_tag = answer_q.tag;
  assign conv_sys_error = answer_q.error;
  assign conv_sys_rdata = response_data_q;
  assign conv_sys_link_ack = bridge_q.link_ack;
  assign conv_sys_down = bridge_q.down;

  // Mailbox control
  // A new copy waits for the link to be up with no link request. A reset of the system end
  // drops its acknowledge while it may still see our last request, and it leaves its link
  // request only once it has seen that request low, so the copy never changes under it.
  always_comb begin
    status_now                 = '0;
    status_now.missing         = mon_bridge_flags.missing != '0;
    status_now.stuck           = mon_bridge_flags.stuck != '0;
    status_now.fs4             = mon_bridge_flags.fs4;
    status_now.over_range_rate = mon_bridge_flags.over_range;
    status_now.dead            = mon_bridge_flags.dead;
    status_now.gate            = mon_bridge_flags.gate;
    status_now.loop_lock       = lms_bridge_loop_lock;
    status_now.over_range      = ingress_bridge_over_range;
    status_now.frame_state     = align_bridge_frame_state;
  end
  assign mailbox_acked = sys_seen.mailbox_ack || sys_seen.mailbox_baseline;
  assign mailbox_load = mailbox_q.state == MAILBOX_IDLE && bridge_q.link == LINK_UP
                     && !sys_seen.link_request && !mailbox_acked;
  assign mailbox_flip = mailbox_q.pending | conv_bridge_event;

  always_comb begin
    mailbox_d         = mailbox_q;
    mailbox_d.pending = mailbox_flip;

    case (mailbox_q.state)
      MAILBOX_IDLE: begin
        if (mailbox_load) begin
          mailbox_d.toggle  = mailbox_q.toggle ^ mailbox_flip;
          mailbox_d.sent    = mailbox_flip;
          mailbox_d.pending = '0;
          mailbox_d.request = 1'b1;
          mailbox_d.state   = MAILBOX_REQUEST;
        end
      end
      MAILBOX_REQUEST: begin
        if (mailbox_acked) begin
          // A copy taken as the baseline raised no alarm, so its events go again with the next copy
          if (sys_seen.mailbox_baseline) mailbox_d.pending = mailbox_flip | mailbox_q.sent;
          mailbox_d.request = 1'b0;
          mailbox_d.fresh   = 1'b0;
          mailbox_d.state   = MAILBOX_RELEASE;
        end
      end
      default: begin
        if (!mailbox_acked) mailbox_d.state = MAILBOX_IDLE;
      end
    endcase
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

  // Mailbox copy
  // These flops hold data and have no reset on purpose: a converter reset must not change a
  // copy that the system side may be sampling. A copy is always loaded before it is sent.
  always_ff @(posedge clk) begin
    if (mailbox_load) begin
      mailbox_status_q <= status_now;
      mailbox_toggle_q <= mailbox_d.toggle;
      mailbox_fresh_q  <= mailbox_q.fresh;
    end
  end

  assign conv_sys_mailbox_request = mailbox_q.request;
  assign conv_sys_mailbox_status  = mailbox_status_q;
  assign conv_sys_mailbox_toggle  = mailbox_toggle_q;
  assign conv_sys_mailbox_fresh   = mailbox_fresh_q;

endmodule

// Calibration engine top level
//
// The converter domain carries one beat per cycle from the sample port through gain and
// offset correction, skew correction in GOS, and the FIFO write side. The system domain
// reads the FIFO onto AXI4-Stream and serves APB. The FIFO pointers, the register bridge
// and the status mailbox are the only things that cross between the two domains.
module elb_tiadc
  import elb_pkg::*;
#(
    parameter variant_e VARIANT = VARIANT_GOS
) (
    input  logic                      adc_clk,
    input  logic                      adc_rst_n,
    input  logic [LANES*SAMPLE_W-1:0] adc_sample,
    input  logic [         LANES-1:0] adc_over_range,
    input  logic                      adc_frame_sync,
    input  logic                      sys_clk,
    input  logic                      sys_rst_n,
    input  logic                      apb_psel,
    input  logic                      apb_penable,
    input  logic                      apb_pwrite,
    input  logic [    APB_ADDR_W-1:0] apb_paddr,
    input  logic [    APB_DATA_W-1:0] apb_pwdata,
    input  logic [               3:0] apb_pstrb,
    input  logic [               2:0] apb_pprot,
    output logic [    APB_DATA_W-1:0] apb_prdata,
    output logic                      apb_pready,
    output logic                      apb_pslverr,
    output logic                      axis_tvalid,
    input  logic                      axis_tready,
    output logic [        BEAT_W-1:0] axis_tdata,
    output logic [   AXIS_USER_W-1:0] axis_tuser,
    output logic                      axis_tlast,
    output logic                      alarm_irq,
    output logic [              31:0] status
);

  // Resets, one synchronizer per TMR copy
  logic [2:0] adc_rst_n_sync;
  logic [2:0] sys_rst_n_sync;

  elb_reset_sync u_adc_reset_sync (
      .clk        (adc_clk),
      .rst_n_async(adc_rst_n),
      .rst_n_sync (adc_rst_n_sync)
  );

  elb_reset_sync u_sys_reset_sync (
      .clk        (sys_clk),
      .rst_n_async(sys_rst_n),
      .rst_n_sync (sys_rst_n_sync)
  );

  // Ingress
  raw_beat_t                 ingress_og_beat_s1;
  beat_flags_t               ingress_og_flags_s1;
  logic        [SUBADCS-1:0] ingress_bridge_over_range;
  logic                      ingress_bridge_over_range_event;
  logic                      bridge_ingress_clear_valid;
  logic        [SUBADCS-1:0] bridge_ingress_clear_mask;

  elb_ingress u_ingress (
      .clk                       (adc_clk),
      .rst_n                     (adc_rst_n_sync),
      .adc_sample                (adc_sample),
      .adc_over_range            (adc_over_range),
      .adc_frame_sync            (adc_frame_sync),
      .bridge_ingress_clear_valid(bridge_ingress_clear_valid),
      .bridge_ingress_clear_mask (bridge_ingress_clear_mask),
      .ingress_og_beat_s1        (ingress_og_beat_s1),
      .ingress_og_flags_s1       (ingress_og_flags_s1),
      .ingress_status_over_range (ingress_bridge_over_range),
      .ingress_alarm_over_range  (ingress_bridge_over_range_event)
  );

  // Protected store
  gain_t   [         SUBADCS-1:0]                                     store_og_gain;
  offset_t [         SUBADCS-1:0]                                     store_og_offset;
  skew_t   [         SUBADCS-1:0]                                     store_og_skew;
  logic    [     STORE_WORDS-1:0][STORE_DATA_W-1:0]                   store_word;
  logic    [     STORE_WORDS-1:0][             2:0][STORE_DATA_W-1:0] store_scrub_copies;
  logic    [     BLOCK_LEN_W-1:0]                                     store_align_block_len;
  logic    [        BLOCKS_W-1:0]                                     store_align_blocks;
  logic                                                               store_align_cfg_written;
  logic    [STORE_REQUESTERS-1:0]                                     requester_store_valid;
  logic    [STORE_REQUESTERS-1:0][STORE_ADDR_W-1:0]                   requester_store_index;
  logic    [STORE_REQUESTERS-1:0][STORE_DATA_W-1:0]                   requester_store_data;
  logic    [STORE_REQUESTERS-1:0]                                     store_requester_grant;
  logic                                                               store_write_valid;
  logic    [    STORE_ADDR_W-1:0]                                     store_write_index;
  // Read only by the testbench probe and the bound checkers
  logic    [    STORE_DATA_W-1:0]                                     store_write_data;
  logic    [                 1:0]                                     store_write_source;
  logic                                                               bridge_store_valid;
  logic    [    STORE_ADDR_W-1:0]                                     bridge_store_index;
  logic    [    STORE_DATA_W-1:0]                                     bridge_store_data;
  logic                                                               lms_store_valid;
  logic    [    STORE_ADDR_W-1:0]                                     lms_store_index;
  logic    [    STORE_DATA_W-1:0]                                     lms_store_data;
  logic                                                               recovery_store_valid;
  logic    [    STORE_ADDR_W-1:0]                                     recovery_store_index;
  logic    [    STORE_DATA_W-1:0]                                     recovery_store_data;
  logic                                                               scrub_store_valid;
  logic    [    STORE_ADDR_W-1:0]                                     scrub_store_index;
  logic    [    STORE_DATA_W-1:0]                                     scrub_store_data;

  // Write port requesters in priority order
  always_comb begin
    requester_store_valid[REQ_RECOVERY] = recovery_store_valid;
    requester_store_index[REQ_RECOVERY] = recovery_store_index;
    requester_store_data[REQ_RECOVERY]  = recovery_store_data;
    requester_store_valid[REQ_BRIDGE]   = bridge_store_valid;
    requester_store_index[REQ_BRIDGE]   = bridge_store_index;
    requester_store_data[REQ_BRIDGE]    = bridge_store_data;
    requester_store_valid[REQ_LMS]      = lms_store_valid;
    requester_store_index[REQ_LMS]      = lms_store_index;
    requester_store_data[REQ_LMS]       = lms_store_data;
    requester_store_valid[REQ_SCRUB]    = scrub_store_valid;
    requester_store_index[REQ_SCRUB]    = scrub_store_index;
    requester_store_data[REQ_SCRUB]     = scrub_store_data;
  end

  elb_tmr_store #(
      .VARIANT(VARIANT)
  ) u_store (
      .clk                    (adc_clk),
      .rst_n                  (adc_rst_n_sync),
      .requester_store_valid  (requester_store_valid),
      .requester_store_index  (requester_store_index),
      .requester_store_data   (requester_store_data),
      .store_requester_grant  (store_requester_grant),
      .write_valid            (store_write_valid),
      .write_index            (store_write_index),
      .write_data             (store_write_data),
      .write_source           (store_write_source),
      .store_word             (store_word),
      .store_copies           (store_scrub_copies),
      .store_gain             (store_og_gain),
      .store_offset           (store_og_offset),
      .store_skew             (store_og_skew),
      .store_block_len        (store_align_block_len),
      .store_blocks           (store_align_blocks),
      .store_frame_cfg_written(store_align_cfg_written)
  );

  // Scrubber
  logic        bridge_scrub_clear_corrections;
  logic        bridge_scrub_clear_recoveries;
  logic [15:0] scrub_bridge_corrections;
  logic [15:0] scrub_bridge_recoveries;
  logic        scrub_bridge_tmr_event;

  elb_scrubber #(
      .VARIANT(VARIANT)
  ) u_scrubber (
      .clk                           (adc_clk),
      .rst_n                         (adc_rst_n_sync),
      .store_copies                  (store_scrub_copies),
      .store_word                    (store_word),
      .store_write_valid             (store_write_valid),
      .store_write_index             (store_write_index),
      .recovery_store_valid          (recovery_store_valid),
      .recovery_store_index          (recovery_store_index),
      .recovery_store_data           (recovery_store_data),
      .store_recovery_grant          (store_requester_grant[REQ_RECOVERY]),
      .scrub_store_valid             (scrub_store_valid),
      .scrub_store_index             (scrub_store_index),
      .scrub_store_data              (scrub_store_data),
      .store_scrub_grant             (store_requester_grant[REQ_SCRUB]),
      .bridge_scrub_clear_corrections(bridge_scrub_clear_corrections),
      .bridge_scrub_clear_recoveries (bridge_scrub_clear_recoveries),
      .scrub_corrections             (scrub_bridge_corrections),
      .scrub_recoveries              (scrub_bridge_recoveries),
      .scrub_tmr_event               (scrub_bridge_tmr_event)
  );

  // Health monitor
  logic                                      mon_lms_gate;
  mon_flags_t                                mon_bridge_flags;
  logic       [   SUBADCS-1:0][SAMPLE_W-1:0] mon_bridge_stuck_bits;
  logic       [   SUBADCS-1:0][         7:0] mon_bridge_missing_codes;
  logic       [   LEAKY_W-1:0]               mon_bridge_leaky;
  logic       [MON_EVENTS-1:0]               mon_bridge_events;

  elb_health_mon u_health_mon (
      .clk                 (adc_clk),
      .rst_n               (adc_rst_n_sync),
      .ingress_mon_beat_s1 (ingress_og_beat_s1),
      .ingress_mon_flags_s1(ingress_og_flags_s1),
      .store_mon_word      (store_word),
      .mon_lms_gate        (mon_lms_gate),
      .mon_flags           (mon_bridge_flags),
      .mon_stuck_bits      (mon_bridge_stuck_bits),
      .mon_missing_codes   (mon_bridge_missing_codes),
      .mon_leaky           (mon_bridge_leaky),
      .mon_events          (mon_bridge_events)
  );

  // Gain and offset
  v_sample_t   [LANES-1:0] og_skew_beat_s4;
  beat_flags_t             og_skew_flags_s4;
  coef_set_t               og_skew_coef_s4;
  out_beat_t               corr_fifo_beat;
  beat_flags_t             corr_align_flags;
  // Read only by the bound datapath checker
  coef_set_t               corr_fifo_coef;

  elb_og_corr u_og_corr (
      .clk                (adc_clk),
      .ingress_og_beat_s1 (ingress_og_beat_s1),
      .ingress_og_flags_s1(ingress_og_flags_s1),
      .store_og_gain      (store_og_gain),
      .store_og_offset    (store_og_offset),
      .store_og_skew      (store_og_skew),
      .og_skew_beat_s4    (og_skew_beat_s4),
      .og_skew_flags_s4   (og_skew_flags_s4),
      .og_skew_coef_s4    (og_skew_coef_s4)
  );

  // Skew, GOS only
  if (VARIANT == VARIANT_GOS) begin : gen_skew
    out_beat_t   skew_fifo_beat_s10;
    beat_flags_t skew_fifo_flags_s10;
    coef_set_t   skew_fifo_coef_s10;

    elb_skew_corr u_skew_corr (
        .clk                (adc_clk),
        .og_skew_beat_s4    (og_skew_beat_s4),
        .og_skew_flags_s4   (og_skew_flags_s4),
        .og_skew_coef_s4    (og_skew_coef_s4),
        .skew_fifo_beat_s10 (skew_fifo_beat_s10),
        .skew_fifo_flags_s10(skew_fifo_flags_s10),
        .skew_fifo_coef_s10 (skew_fifo_coef_s10)
    );

    assign corr_fifo_beat   = skew_fifo_beat_s10;
    assign corr_align_flags = skew_fifo_flags_s10;
    assign corr_fifo_coef   = skew_fifo_coef_s10;
  end else begin : gen_no_skew
    out_beat_t   sat_fifo_beat_s5;
    beat_flags_t sat_fifo_flags_s5;
    coef_set_t   sat_fifo_coef_s5;

    elb_out_sat u_out_sat (
        .clk              (adc_clk),
        .og_sat_beat_s4   (og_skew_beat_s4),
        .og_sat_flags_s4  (og_skew_flags_s4),
        .og_sat_coef_s4   (og_skew_coef_s4),
        .sat_fifo_beat_s5 (sat_fifo_beat_s5),
        .sat_fifo_flags_s5(sat_fifo_flags_s5),
        .sat_fifo_coef_s5 (sat_fifo_coef_s5)
    );

    assign corr_fifo_beat   = sat_fifo_beat_s5;
    assign corr_align_flags = sat_fifo_flags_s5;
    assign corr_fifo_coef   = sat_fifo_coef_s5;
  end

  // Frame alignment
  logic                           align_fifo_locked;
  logic                           align_fifo_frame_start;
  logic                           align_fifo_block_start;
  logic         [BLOCK_LEN_W-1:0] align_fifo_block_len;
  frame_state_e                   align_bridge_frame_state;
  logic                           align_bridge_frame_event;
  logic         [ APB_DATA_W-1:0] align_bridge_frame_status;

  elb_frame_align #(
      .SETTLE_BEATS((VARIANT == VARIANT_GOS) ? DP_STAGES_GOS : DP_STAGES_GO)
  ) u_frame_align (
      .clk                   (adc_clk),
      .rst_n                 (adc_rst_n_sync),
      .beat_frame_sync       (corr_align_flags.frame_sync),
      .cfg_block_len         (store_align_block_len),
      .cfg_blocks            (store_align_blocks),
      .cfg_written           (store_align_cfg_written),
      .align_beat_locked     (align_fifo_locked),
      .align_beat_frame_start(align_fifo_frame_start),
      .align_beat_block_start(align_fifo_block_start),
      .align_block_len       (align_fifo_block_len),
      .frame_state           (align_bridge_frame_state),
      .frame_alarm_event     (align_bridge_frame_event),
      .frame_status          (align_bridge_frame_status)
  );

  // Estimator
  coef_status_t [     COEFS-1:0] lms_bridge_coef_status;
  coef_gear_t   [     COEFS-1:0] lms_bridge_coef_gear;
  logic         [LOOP_TYPES-1:0] lms_bridge_loop_lock;
  logic                          lms_bridge_runaway_event;
  logic                          lms_bridge_drop_event;

  elb_lms #(
      .VARIANT(VARIANT)
  ) u_lms (
      .clk               (adc_clk),
      .rst_n             (adc_rst_n_sync),
      .corr_lms_beat     (corr_fifo_beat),
      .corr_lms_flags    (corr_align_flags),
      .mon_lms_gate      (mon_lms_gate),
      .store_lms_word    (store_word),
      .lms_store_valid   (lms_store_valid),
      .lms_store_index   (lms_store_index),
      .lms_store_data    (lms_store_data),
      .store_lms_grant   (store_requester_grant[REQ_LMS]),
      .store_write_valid (store_write_valid),
      .store_write_index (store_write_index),
      .store_write_source(store_write_source),
      .lms_coef_status   (lms_bridge_coef_status),
      .lms_coef_gear     (lms_bridge_coef_gear),
      .lms_loop_lock     (lms_bridge_loop_lock),
      .lms_runaway_event (lms_bridge_runaway_event),
      .lms_drop_event    (lms_bridge_drop_event)
  );

  // FIFO write side
  logic                        wr_ram_en;
  logic      [FIFO_ADDR_W-1:0] wr_ram_addr;
  logic      [     BEAT_W-1:0] wr_ram_data;
  fifo_tag_t [ FIFO_DEPTH-1:0] wr_rd_tags;
  logic      [ FIFO_PTR_W-1:0] wr_rd_ptr_gray;
  logic      [ FIFO_PTR_W-1:0] wr_rd_end_count_gray;
  logic                        wr_rd_reset_req;
  logic                        wr_rd_reset_ack;
  logic      [ FIFO_PTR_W-1:0] rd_wr_ptr_gray;
  logic                        rd_wr_reset_req;
  logic                        rd_wr_reset_ack;
  logic                        fifo_bridge_overflow_event;
  logic      [           15:0] fifo_bridge_drop_count;

  elb_fifo_wr u_fifo_wr (
      .clk                   (adc_clk),
      .rst_n                 (adc_rst_n_sync),
      .corr_fifo_beat        (corr_fifo_beat),
      .align_beat_locked     (align_fifo_locked),
      .align_beat_frame_start(align_fifo_frame_start),
      .align_beat_block_start(align_fifo_block_start),
      .align_block_len       (align_fifo_block_len),
      .wr_ram_en             (wr_ram_en),
      .wr_ram_addr           (wr_ram_addr),
      .wr_ram_data           (wr_ram_data),
      .wr_rd_tags            (wr_rd_tags),
      .wr_rd_ptr_gray        (wr_rd_ptr_gray),
      .wr_rd_end_count_gray  (wr_rd_end_count_gray),
      .wr_rd_reset_req       (wr_rd_reset_req),
      .wr_rd_reset_ack       (wr_rd_reset_ack),
      .rd_wr_ptr_gray        (rd_wr_ptr_gray),
      .rd_wr_reset_req       (rd_wr_reset_req),
      .rd_wr_reset_ack       (rd_wr_reset_ack),
      .wr_overflow_pulse     (fifo_bridge_overflow_event),
      .wr_drop_count         (fifo_bridge_drop_count)
  );

  // FIFO array
  logic                   rd_ram_en;
  logic [FIFO_ADDR_W-1:0] rd_ram_addr;
  logic [     BEAT_W-1:0] ram_rd_data;

  elb_ram_2p u_ram (
      .wr_clk (adc_clk),
      .wr_en  (wr_ram_en),
      .wr_addr(wr_ram_addr),
      .wr_data(wr_ram_data),
      .rd_clk (sys_clk),
      .rd_en  (rd_ram_en),
      .rd_addr(rd_ram_addr),
      .rd_data(ram_rd_data)
  );

  // FIFO read side and stream
  logic [FIFO_PTR_W-1:0] fifo_regs_level;
  logic                  fifo_regs_stream_active;
  logic                  fifo_regs_underflow;

  elb_fifo_rd u_fifo_rd (
      .clk                 (sys_clk),
      .rst_n               (sys_rst_n_sync),
      .rd_ram_en           (rd_ram_en),
      .rd_ram_addr         (rd_ram_addr),
      .ram_rd_data         (ram_rd_data),
      .wr_rd_tags          (wr_rd_tags),
      .wr_rd_ptr_gray      (wr_rd_ptr_gray),
      .wr_rd_end_count_gray(wr_rd_end_count_gray),
      .wr_rd_reset_req     (wr_rd_reset_req),
      .wr_rd_reset_ack     (wr_rd_reset_ack),
      .rd_wr_ptr_gray      (rd_wr_ptr_gray),
      .rd_wr_reset_req     (rd_wr_reset_req),
      .rd_wr_reset_ack     (rd_wr_reset_ack),
      .axis_tvalid         (axis_tvalid),
      .axis_tready         (axis_tready),
      .axis_tdata          (axis_tdata),
      .axis_tuser          (axis_tuser),
      .axis_tlast          (axis_tlast),
      .rd_level            (fifo_regs_level),
      .rd_stream_active    (fifo_regs_stream_active),
      .rd_underflow_pulse  (fifo_regs_underflow)
  );

  // Register bridge, converter end, and status mailbox
  logic                          sys_conv_request;
  logic                          sys_conv_tag;
  logic                          sys_conv_write;
  logic         [APB_ADDR_W-1:2] sys_conv_addr;
  logic         [APB_DATA_W-1:0] sys_conv_wdata;
  logic         [           3:0] sys_conv_strobe;
  logic                          sys_conv_link_request;
  logic                          conv_sys_ack;
  logic                          conv_sys_ack_tag;
  logic         [APB_DATA_W-1:0] conv_sys_rdata;
  logic                          conv_sys_error;
  logic                          conv_sys_link_ack;
  logic                          conv_sys_down;
  logic                          conv_sys_mailbox_request;
  conv_status_t                  conv_sys_mailbox_status;
  logic         [    EVENTS-1:0] conv_sys_mailbox_toggle;
  logic                          conv_sys_mailbox_fresh;
  logic                          sys_conv_mailbox_ack;
  logic                          sys_conv_mailbox_baseline;
  logic         [    EVENTS-1:0] conv_bridge_event;

  always_comb begin
    conv_bridge_event                   = '0;
    conv_bridge_event[EVENT_OVERFLOW]   = fifo_bridge_overflow_event;
    conv_bridge_event[EVENT_FRAME]      = align_bridge_frame_event;
    conv_bridge_event[EVENT_OVER_RANGE] = ingress_bridge_over_range_event;
    conv_bridge_event[EVENT_DEAD]       = mon_bridge_events[MON_EVENT_DEAD];
    conv_bridge_event[EVENT_OVR_RATE]   = mon_bridge_events[MON_EVENT_OVR_RATE];
    conv_bridge_event[EVENT_FS4]        = mon_bridge_events[MON_EVENT_FS4];
    conv_bridge_event[EVENT_STUCK]      = mon_bridge_events[MON_EVENT_STUCK];
    conv_bridge_event[EVENT_MISSING]    = mon_bridge_events[MON_EVENT_MISSING];
    conv_bridge_event[EVENT_RUNAWAY]    = lms_bridge_runaway_event;
    conv_bridge_event[EVENT_TMR]        = scrub_bridge_tmr_event;
    conv_bridge_event[EVENT_DROP]       = lms_bridge_drop_event;
  end

  elb_reg_bridge u_reg_bridge (
      .clk                           (adc_clk),
      .rst_n                         (adc_rst_n_sync),
      .sys_conv_request              (sys_conv_request),
      .sys_conv_tag                  (sys_conv_tag),
      .sys_conv_write                (sys_conv_write),
      .sys_conv_addr                 (sys_conv_addr),
      .sys_conv_wdata                (sys_conv_wdata),
      .sys_conv_strobe               (sys_conv_strobe),
      .sys_conv_link_request         (sys_conv_link_request),
      .conv_sys_ack                  (conv_sys_ack),
      .conv_sys_ack_tag              (conv_sys_ack_tag),
      .conv_sys_rdata                (conv_sys_rdata),
      .conv_sys_error                (conv_sys_error),
      .conv_sys_link_ack             (conv_sys_link_ack),
      .conv_sys_down                 (conv_sys_down),
      .conv_sys_mailbox_request      (conv_sys_mailbox_request),
      .conv_sys_mailbox_status       (conv_sys_mailbox_status),
      .conv_sys_mailbox_toggle       (conv_sys_mailbox_toggle),
      .conv_sys_mailbox_fresh        (conv_sys_mailbox_fresh),
      .sys_conv_mailbox_ack          (sys_conv_mailbox_ack),
      .sys_conv_mailbox_baseline     (sys_conv_mailbox_baseline),
      .store_bridge_word             (store_word),
      .bridge_store_valid            (bridge_store_valid),
      .bridge_store_index            (bridge_store_index),
      .bridge_store_data             (bridge_store_data),
      .store_bridge_grant            (store_requester_grant[REQ_BRIDGE]),
      .ingress_bridge_over_range     (ingress_bridge_over_range),
      .bridge_ingress_clear_valid    (bridge_ingress_clear_valid),
      .bridge_ingress_clear_mask     (bridge_ingress_clear_mask),
      .align_bridge_frame_state      (align_bridge_frame_state),
      .align_bridge_frame_status     (align_bridge_frame_status),
      .fifo_bridge_drop_count        ({16'd0, fifo_bridge_drop_count}),
      .scrub_bridge_corrections      (scrub_bridge_corrections),
      .scrub_bridge_recoveries       (scrub_bridge_recoveries),
      .bridge_scrub_clear_corrections(bridge_scrub_clear_corrections),
      .bridge_scrub_clear_recoveries (bridge_scrub_clear_recoveries),
      .lms_bridge_coef_status        (lms_bridge_coef_status),
      .lms_bridge_coef_gear          (lms_bridge_coef_gear),
      .lms_bridge_loop_lock          (lms_bridge_loop_lock),
      .mon_bridge_flags              (mon_bridge_flags),
      .mon_bridge_stuck_bits         (mon_bridge_stuck_bits),
      .mon_bridge_missing_codes      (mon_bridge_missing_codes),
      .mon_bridge_leaky              (mon_bridge_leaky),
      .conv_bridge_event             (conv_bridge_event)
  );

  // APB slave, alarms and status
  elb_apb_regs #(
      .VARIANT(VARIANT)
  ) u_apb_regs (
      .clk                      (sys_clk),
      .rst_n                    (sys_rst_n_sync),
      .apb_psel                 (apb_psel),
      .apb_penable              (apb_penable),
      .apb_pwrite               (apb_pwrite),
      .apb_paddr                (apb_paddr),
      .apb_pwdata               (apb_pwdata),
      .apb_pstrb                (apb_pstrb),
      .apb_pprot                (apb_pprot),
      .apb_prdata               (apb_prdata),
      .apb_pready               (apb_pready),
      .apb_pslverr              (apb_pslverr),
      .sys_conv_request         (sys_conv_request),
      .sys_conv_tag             (sys_conv_tag),
      .sys_conv_write           (sys_conv_write),
      .sys_conv_addr            (sys_conv_addr),
      .sys_conv_wdata           (sys_conv_wdata),
      .sys_conv_strobe          (sys_conv_strobe),
      .sys_conv_link_request    (sys_conv_link_request),
      .conv_sys_ack             (conv_sys_ack),
      .conv_sys_ack_tag         (conv_sys_ack_tag),
      .conv_sys_rdata           (conv_sys_rdata),
      .conv_sys_error           (conv_sys_error),
      .conv_sys_link_ack        (conv_sys_link_ack),
      .conv_sys_down            (conv_sys_down),
      .conv_sys_mailbox_request (conv_sys_mailbox_request),
      .conv_sys_mailbox_status  (conv_sys_mailbox_status),
      .conv_sys_mailbox_toggle  (conv_sys_mailbox_toggle),
      .conv_sys_mailbox_fresh   (conv_sys_mailbox_fresh),
      .sys_conv_mailbox_ack     (sys_conv_mailbox_ack),
      .sys_conv_mailbox_baseline(sys_conv_mailbox_baseline),
      .fifo_regs_level          (fifo_regs_level),
      .fifo_regs_stream_active  (fifo_regs_stream_active),
      .fifo_regs_underflow      (fifo_regs_underflow),
      .alarm_irq                (alarm_irq),
      .status                   (status)
  );

endmodule

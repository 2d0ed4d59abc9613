// Polyphase channelizer top level: 32 channels of 20 MHz from Elbeuf-TIADC's stream, on two
// AXI4-Stream ports
//
// The ingress aligns the input to its block marks, the filter bank and the FFT turn each frame
// of 32 samples into 32 channel samples, and the post stage splits, orients and scales them and
// hands each port its 16 channels in two sets. Each port's corner turn gathers eight frames per
// group and sends one beat per enabled channel. Control is triplicated throughout, and every
// unit reports a disagreeing copy for the UPSETS counter.
module elb_chan
  import elb_chan_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    s_axis_tvalid,
    output logic                    s_axis_tready,
    input  logic [      BEAT_W-1:0] s_axis_tdata,
    input  logic [   IN_USER_W-1:0] s_axis_tuser,
    input  logic                    s_axis_tlast,
    output logic                    m0_axis_tvalid,
    input  logic                    m0_axis_tready,
    output logic [      BEAT_W-1:0] m0_axis_tdata,
    output logic [      DEST_W-1:0] m0_axis_tdest,
    output logic                    m0_axis_tuser,
    output logic                    m0_axis_tlast,
    output logic                    m1_axis_tvalid,
    input  logic                    m1_axis_tready,
    output logic [      BEAT_W-1:0] m1_axis_tdata,
    output logic [      DEST_W-1:0] m1_axis_tdest,
    output logic                    m1_axis_tuser,
    output logic                    m1_axis_tlast,
    input  logic                    apb_psel,
    input  logic                    apb_penable,
    input  logic                    apb_pwrite,
    input  logic [  APB_ADDR_W-1:0] apb_paddr,
    input  logic [  APB_DATA_W-1:0] apb_pwdata,
    input  logic [APB_DATA_W/8-1:0] apb_pstrb,
    input  logic [             2:0] apb_pprot,
    output logic [  APB_DATA_W-1:0] apb_prdata,
    output logic                    apb_pready,
    output logic                    apb_pslverr,
    output logic                    alarm_irq,
    output logic [            31:0] status
);

  localparam int unsigned SATURATION_COUNT_W = $clog2(PORTS * SET_CHANNELS + 1);

  logic         [                   2:0]                       rst_n_sync;
  config_t                                                     regs_config;
  logic                                                        regs_ingress_realign;
  logic                                                        ingress_pfb_beat_valid;
  logic                                                        ingress_pfb_beat_half;
  logic         [            BEAT_W-1:0]                       ingress_pfb_beat_data;
  logic                                                        ingress_pfb_compute_valid;
  frame_tag_t                                                  ingress_pfb_compute_tag;
  logic                                                        ingress_regs_align_error;
  logic                                                        ingress_regs_break;
  logic                                                        ingress_regs_aligned;
  logic                                                        ingress_regs_history_full;
  logic                                                        ingress_disagree;
  logic                                                        pfb_fft_valid;
  cdata_t       [  POINTS_PER_CYCLE-1:0]                       pfb_fft_points;
  frame_tag_t                                                  pfb_fft_tag;
  logic                                                        pfb_disagree;
  logic                                                        fft_post_valid;
  cdata_t       [  POINTS_PER_CYCLE-1:0]                       fft_post_bins;
  frame_tag_t                                                  fft_post_tag;
  logic                                                        fft_disagree;
  logic                                                        post_corner_valid;
  set_tag_t     [             PORTS-1:0]                       post_corner_tag;
  out_sample_t  [             PORTS-1:0][    SET_CHANNELS-1:0] post_corner_data;
  logic         [SATURATION_COUNT_W-1:0]                       post_regs_saturations;
  logic                                                        post_disagree;
  corner_beat_t [             PORTS-1:0]                       corner_out_beat_r1;
  out_sample_t  [             PORTS-1:0][SAMPLES_PER_BEAT-1:0] corner_out_data_r1;
  logic         [             PORTS-1:0]                       corner_regs_drop;
  logic         [             PORTS-1:0][    SLOT_COUNT_W-1:0] corner_regs_slots;
  logic         [             PORTS-1:0]                       corner_disagree;
  logic         [             PORTS-1:0]                       out_corner_ready;
  logic         [             PORTS-1:0]                       out_corner_release;
  logic         [             PORTS-1:0][    SLOT_INDEX_W-1:0] out_corner_release_slot;
  logic         [             PORTS-1:0]                       out_disagree;
  logic         [             PORTS-1:0]                       port_tvalid;
  logic         [             PORTS-1:0]                       port_tready;
  logic         [             PORTS-1:0][          BEAT_W-1:0] port_tdata;
  logic         [             PORTS-1:0][          DEST_W-1:0] port_tdest;
  logic         [             PORTS-1:0]                       port_tuser;
  logic         [             PORTS-1:0]                       port_tlast;
  logic                                                        units_regs_disagree;

  // Reset, one synchronizer per TMR copy
  elb_reset_sync u_reset_sync (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst_n_sync (rst_n_sync)
  );

  // Input alignment and filter bank
  elb_chan_ingress u_ingress (
      .clk                      (clk),
      .rst_n                    (rst_n_sync),
      .s_axis_tvalid            (s_axis_tvalid),
      .s_axis_tready            (s_axis_tready),
      .s_axis_tdata             (s_axis_tdata),
      .s_axis_tuser             (s_axis_tuser),
      .s_axis_tlast             (s_axis_tlast),
      .regs_ingress_enable      (regs_config.enable),
      .regs_ingress_block_len   (regs_config.block_len),
      .regs_ingress_realign     (regs_ingress_realign),
      .ingress_pfb_beat_valid   (ingress_pfb_beat_valid),
      .ingress_pfb_beat_data    (ingress_pfb_beat_data),
      .ingress_pfb_beat_half    (ingress_pfb_beat_half),
      .ingress_pfb_compute_valid(ingress_pfb_compute_valid),
      .ingress_pfb_compute_tag  (ingress_pfb_compute_tag),
      .ingress_regs_align_error (ingress_regs_align_error),
      .ingress_regs_break       (ingress_regs_break),
      .ingress_regs_aligned     (ingress_regs_aligned),
      .ingress_regs_history_full(ingress_regs_history_full),
      .ingress_disagree         (ingress_disagree)
  );

  elb_chan_pfb u_pfb (
      .clk                      (clk),
      .rst_n                    (rst_n_sync),
      .ingress_pfb_beat_valid   (ingress_pfb_beat_valid),
      .ingress_pfb_beat_data    (ingress_pfb_beat_data),
      .ingress_pfb_beat_half    (ingress_pfb_beat_half),
      .ingress_pfb_compute_valid(ingress_pfb_compute_valid),
      .ingress_pfb_compute_tag  (ingress_pfb_compute_tag),
      .pfb_fft_valid            (pfb_fft_valid),
      .pfb_fft_points           (pfb_fft_points),
      .pfb_fft_tag              (pfb_fft_tag),
      .pfb_disagree             (pfb_disagree)
  );

  // Transform and post stage
  elb_chan_fft u_fft (
      .clk           (clk),
      .rst_n         (rst_n_sync),
      .pfb_fft_valid (pfb_fft_valid),
      .pfb_fft_points(pfb_fft_points),
      .pfb_fft_tag   (pfb_fft_tag),
      .fft_post_valid(fft_post_valid),
      .fft_post_bins (fft_post_bins),
      .fft_post_tag  (fft_post_tag),
      .fft_disagree  (fft_disagree)
  );

  elb_chan_post u_post (
      .clk                  (clk),
      .rst_n                (rst_n_sync),
      .fft_post_valid       (fft_post_valid),
      .fft_post_bins        (fft_post_bins),
      .fft_post_tag         (fft_post_tag),
      .regs_post_mask       (regs_config.mask),
      .regs_post_gain       (regs_config.gain),
      .post_corner_valid    (post_corner_valid),
      .post_corner_samples  (post_corner_data),
      .post_corner_tag      (post_corner_tag),
      .post_regs_saturations(post_regs_saturations),
      .post_disagree        (post_disagree)
  );

  // Output ports
  for (genvar port = 0; port < PORTS; port++) begin : gen_port
    elb_chan_corner u_corner (
        .clk                    (clk),
        .rst_n                  (rst_n_sync),
        .post_corner_valid      (post_corner_valid),
        .post_corner_tag        (post_corner_tag[port]),
        .post_corner_data       (post_corner_data[port]),
        .out_corner_ready       (out_corner_ready[port]),
        .out_corner_release     (out_corner_release[port]),
        .out_corner_release_slot(out_corner_release_slot[port]),
        .corner_out_beat_r1     (corner_out_beat_r1[port]),
        .corner_out_data_r1     (corner_out_data_r1[port]),
        .corner_regs_drop       (corner_regs_drop[port]),
        .corner_regs_slots      (corner_regs_slots[port]),
        .disagree               (corner_disagree[port])
    );

    elb_chan_out #(
        .PORT(port)
    ) u_out (
        .clk                    (clk),
        .rst_n                  (rst_n_sync),
        .corner_out_beat_r1     (corner_out_beat_r1[port]),
        .corner_out_data_r1     (corner_out_data_r1[port]),
        .out_corner_ready       (out_corner_ready[port]),
        .out_corner_release     (out_corner_release[port]),
        .out_corner_release_slot(out_corner_release_slot[port]),
        .m_axis_tvalid          (port_tvalid[port]),
        .m_axis_tready          (port_tready[port]),
        .m_axis_tdata           (port_tdata[port]),
        .m_axis_tdest           (port_tdest[port]),
        .m_axis_tuser           (port_tuser[port]),
        .m_axis_tlast           (port_tlast[port]),
        .disagree               (out_disagree[port])
    );
  end

  assign port_tready = {m1_axis_tready, m0_axis_tready};

  assign m0_axis_tvalid = port_tvalid[0];
  assign m0_axis_tdata = port_tdata[0];
  assign m0_axis_tdest = port_tdest[0];
  assign m0_axis_tuser = port_tuser[0];
  assign m0_axis_tlast = port_tlast[0];

  assign m1_axis_tvalid = port_tvalid[1];
  assign m1_axis_tdata = port_tdata[1];
  assign m1_axis_tdest = port_tdest[1];
  assign m1_axis_tuser = port_tuser[1];
  assign m1_axis_tlast = port_tlast[1];

  // Registers
  assign units_regs_disagree = ingress_disagree || pfb_disagree || fft_disagree || post_disagree
                            || (corner_disagree != '0) || (out_disagree != '0);

  elb_chan_regs #(
      .SATURATION_COUNT_W(SATURATION_COUNT_W)
  ) u_regs (
      .clk                      (clk),
      .rst_n                    (rst_n_sync),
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
      .ingress_regs_aligned     (ingress_regs_aligned),
      .ingress_regs_history_full(ingress_regs_history_full),
      .ingress_regs_align_error (ingress_regs_align_error),
      .ingress_regs_break       (ingress_regs_break),
      .post_regs_saturations    (post_regs_saturations),
      .corner_regs_drop         (corner_regs_drop),
      .corner_regs_slots        (corner_regs_slots),
      .units_regs_disagree      (units_regs_disagree),
      .regs_config              (regs_config),
      .regs_ingress_realign     (regs_ingress_realign),
      .alarm_irq                (alarm_irq),
      .status                   (status)
  );

endmodule

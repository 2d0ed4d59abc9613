// Register bridge and status mailbox across their two clocks
//
// The APB side and the converter side inputs are free, and each side leaves reset on its own
// first clock edge. Either side can be reset again at any step after that. With TWO_CLOCKS
// set, each clock toggles on the steps on which its tick is set, and without it both sides
// run on one clock. We count the accesses and mailbox copies on each side and compare the
// counts where the two ends hand over, until the first reset in mid-traffic. In the one-clock
// run every APB transfer is also followed through resets of either side.
module elb_bridge_fv
  import elb_pkg::*;
#(
    parameter bit TWO_CLOCKS = 1'b1
) (
    input logic                                      clk,
    input logic                                      sys_tick,
    input logic                                      conv_tick,
    input logic                                      sys_reset,
    input logic                                      conv_reset,
    input logic                                      apb_psel,
    input logic                                      apb_penable,
    input logic                                      apb_pwrite,
    input logic [APB_ADDR_W-1:0]                     apb_paddr,
    input logic [APB_DATA_W-1:0]                     apb_pwdata,
    input logic [APB_DATA_W/8-1:0]                   apb_pstrb,
    input logic [STORE_WORDS-1:0][STORE_DATA_W-1:0]  store_word,
    input logic                                      store_grant,
    input logic [EVENTS-1:0]                         conv_event,
    input logic [LOOP_TYPES-1:0]                     loop_lock,
    input frame_state_e                              frame_state
);

  logic                     sys_clk;
  logic                     conv_clk;
  logic                     sys_started_q = 1'b0;
  logic                     conv_started_q = 1'b0;
  logic [2:0]               sys_rst_n;
  logic [2:0]               conv_rst_n;

  logic [APB_DATA_W-1:0]    apb_prdata;
  logic                     apb_pready;
  logic                     apb_pslverr;
  logic                     sys_conv_request;
  logic                     sys_conv_tag;
  logic                     sys_conv_write;
  logic [APB_ADDR_W-1:2]    sys_conv_addr;
  logic [APB_DATA_W-1:0]    sys_conv_wdata;
  logic [APB_DATA_W/8-1:0]  sys_conv_strobe;
  logic                     sys_conv_link_request;
  logic                     conv_sys_ack;
  logic                     conv_sys_ack_tag;
  logic [APB_DATA_W-1:0]    conv_sys_rdata;
  logic                     conv_sys_error;
  logic                     conv_sys_link_ack;
  logic                     conv_sys_down;
  logic                     conv_sys_mailbox_request;
  conv_status_t             conv_sys_mailbox_status;
  logic [EVENTS-1:0]        conv_sys_mailbox_toggle;
  logic                     conv_sys_mailbox_fresh;
  logic                     sys_conv_mailbox_ack;
  logic                     sys_conv_mailbox_baseline;
  logic                     alarm_irq;
  logic [31:0]              status;
  logic                     bridge_store_valid;
  logic [STORE_ADDR_W-1:0]  bridge_store_index;
  logic [STORE_DATA_W-1:0]  bridge_store_data;
  logic                     bridge_ingress_clear_valid;
  logic [SUBADCS-1:0]       bridge_ingress_clear_mask;
  logic                     bridge_scrub_clear_corrections;
  logic                     bridge_scrub_clear_recoveries;

  // Clocks and resets
  if (TWO_CLOCKS) begin : gen_two_clocks
    elb_fv_clock u_sys_clock (
        .tick(sys_tick),
        .clk (sys_clk)
    );

    elb_fv_clock u_conv_clock (
        .tick(conv_tick),
        .clk (conv_clk)
    );

    always_comb assume (sys_tick || conv_tick);

    // Resets in mid-traffic are left to the one-clock run
    always_comb assume (!sys_reset && !conv_reset);
  end else begin : gen_one_clock
    assign sys_clk  = clk;
    assign conv_clk = clk;
  end

  always_ff @(posedge sys_clk) sys_started_q <= 1'b1;
  always_ff @(posedge conv_clk) conv_started_q <= 1'b1;

  // A reset in mid-traffic asserts at once and ends on an edge of its own clock
  assign sys_rst_n  = {3{sys_started_q && !sys_reset}};
  assign conv_rst_n = {3{conv_started_q && !conv_reset}};

  // Counts and tags are compared only until the first reset in mid-traffic
  logic quiet_q = 1'b1;
  logic quiet;

  assign quiet = quiet_q && !sys_reset && !conv_reset;

  always_ff @(posedge clk) begin
    if (sys_reset || conv_reset) quiet_q <= 1'b0;
  end

  // APB4 requester rules: the setup phase comes first, and the transfer holds until ready
  logic apb_held_q = 1'b0;
  logic apb_setup_q = 1'b0;
  logic [APB_ADDR_W+APB_DATA_W+APB_DATA_W/8:0] apb_payload_q;

  always_ff @(posedge sys_clk) begin
    apb_setup_q   <= apb_psel && !apb_penable;
    apb_held_q    <= apb_psel && apb_penable && !apb_pready;
    apb_payload_q <= {apb_pwrite, apb_paddr, apb_pwdata, apb_pstrb};
  end

  always_comb begin
    if (apb_psel && apb_penable) begin
      assume (apb_setup_q || apb_held_q);
      assume ({apb_pwrite, apb_paddr, apb_pwdata, apb_pstrb} == apb_payload_q);
    end
    if (apb_held_q) assume (apb_psel && apb_penable);
  end

  elb_apb_regs #(
      .VARIANT(VARIANT_GOS)
  ) u_sys (
      .clk                     (sys_clk),
      .rst_n                   (sys_rst_n),
      .apb_psel                (apb_psel),
      .apb_penable             (apb_penable),
      .apb_pwrite              (apb_pwrite),
      .apb_paddr               (apb_paddr),
      .apb_pwdata              (apb_pwdata),
      .apb_pstrb               (apb_pstrb),
      .apb_pprot               (3'b000),
      .apb_prdata              (apb_prdata),
      .apb_pready              (apb_pready),
      .apb_pslverr             (apb_pslverr),
      .sys_conv_request        (sys_conv_request),
      .sys_conv_tag            (sys_conv_tag),
      .sys_conv_write          (sys_conv_write),
      .sys_conv_addr           (sys_conv_addr),
      .sys_conv_wdata          (sys_conv_wdata),
      .sys_conv_strobe         (sys_conv_strobe),
      .sys_conv_link_request   (sys_conv_link_request),
      .conv_sys_ack            (conv_sys_ack),
      .conv_sys_ack_tag        (conv_sys_ack_tag),
      .conv_sys_rdata          (conv_sys_rdata),
      .conv_sys_error          (conv_sys_error),
      .conv_sys_link_ack       (conv_sys_link_ack),
      .conv_sys_down           (conv_sys_down),
      .conv_sys_mailbox_request(conv_sys_mailbox_request),
      .conv_sys_mailbox_status (conv_sys_mailbox_status),
      .conv_sys_mailbox_toggle (conv_sys_mailbox_toggle),
      .conv_sys_mailbox_fresh  (conv_sys_mailbox_fresh),
      .sys_conv_mailbox_ack    (sys_conv_mailbox_ack),
      .sys_conv_mailbox_baseline(sys_conv_mailbox_baseline),
      .fifo_regs_level         ('0),
      .fifo_regs_stream_active (1'b0),
      .fifo_regs_underflow     (1'b0),
      .alarm_irq               (alarm_irq),
      .status                  (status)
  );

  elb_reg_bridge u_conv (
      .clk                           (conv_clk),
      .rst_n                         (conv_rst_n),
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
      .store_bridge_grant            (store_grant),
      .ingress_bridge_over_range     ('0),
      .bridge_ingress_clear_valid    (bridge_ingress_clear_valid),
      .bridge_ingress_clear_mask     (bridge_ingress_clear_mask),
      .align_bridge_frame_state      (frame_state),
      .align_bridge_frame_status     ('0),
      .fifo_bridge_drop_count        ('0),
      .scrub_bridge_corrections      ('0),
      .scrub_bridge_recoveries       ('0),
      .bridge_scrub_clear_corrections(bridge_scrub_clear_corrections),
      .bridge_scrub_clear_recoveries (bridge_scrub_clear_recoveries),
      .lms_bridge_coef_status        ('0),
      .lms_bridge_coef_gear          ('0),
      .lms_bridge_loop_lock          (loop_lock),
      .mon_bridge_flags              ('0),
      .mon_bridge_stuck_bits         ('0),
      .mon_bridge_missing_codes      ('0),
      .mon_bridge_leaky              ('0),
      .conv_bridge_event             (conv_event)
  );

  // Converter side: accesses performed, and mailbox copies loaded with the events they carry
  localparam int unsigned COUNT_W = 4;

  logic [COUNT_W-1:0]    performed_q = '0;
  logic                  performed_tag_q;
  logic [APB_DATA_W-1:0] performed_rdata_q;
  logic                  performed_error_q;
  logic [COUNT_W-1:0]    loaded_q = '0;
  logic [EVENTS-1:0]     loaded_toggle_q = '0;
  logic                  conv_respond;
  logic                  conv_load;

  assign conv_respond = u_conv.respond;
  assign conv_load = u_conv.mailbox_load;

  always_ff @(posedge conv_clk) begin
    if (conv_started_q) begin
      if (conv_respond) begin
        performed_q <= performed_q + COUNT_W'(1);
        performed_tag_q <= sys_conv_tag;
        performed_rdata_q <= u_conv.read_data;
        performed_error_q <= u_conv.respond_error;
      end
      if (conv_load) begin
        loaded_q <= loaded_q + COUNT_W'(1);
        loaded_toggle_q <= u_conv.mailbox_d.toggle;
      end
    end
  end

  // System side: accesses issued and completed, mailbox copies taken
  logic [COUNT_W-1:0] issued_q = '0;
  logic [COUNT_W-1:0] answered_q = '0;
  logic [COUNT_W-1:0] taken_q = '0;
  logic               sys_issue;
  logic               sys_answer;
  logic               sys_take;

  assign sys_issue  = u_sys.payload_load;
  assign sys_answer = u_sys.response_load;
  assign sys_take   = u_sys.mailbox_capture;

  always_ff @(posedge sys_clk) begin
    if (sys_started_q) begin
      if (sys_issue) issued_q <= issued_q + COUNT_W'(1);
      if (sys_answer) answered_q <= answered_q + COUNT_W'(1);
      if (sys_take) taken_q <= taken_q + COUNT_W'(1);
    end
  end

  // One access at a time, each performed once, and every answer is the one to the access
  // that waits for it
  always_ff @(posedge sys_clk) begin
    if (sys_started_q && quiet) begin
      if (sys_issue) assert (answered_q == issued_q && performed_q == issued_q);
      if (sys_answer) begin
        assert (performed_q == issued_q);
        assert (answered_q + COUNT_W'(1) == issued_q);
        assert (performed_tag_q == sys_conv_tag);
        assert (conv_sys_rdata == performed_rdata_q);
        assert (conv_sys_error == performed_error_q);
      end
    end
  end

  always_ff @(posedge conv_clk) begin
    if (conv_started_q && quiet && conv_respond) begin
      assert (performed_q + COUNT_W'(1) == issued_q);
      assert (sys_conv_tag == u_sys.transfer_q.tag);
    end
  end

  // Every mailbox copy is taken exactly once and whole
  always_ff @(posedge conv_clk) begin
    if (conv_started_q && quiet && conv_load) begin
      assert (loaded_q == taken_q);
    end
  end

  always_ff @(posedge sys_clk) begin
    if (sys_started_q && quiet && sys_take) begin
      assert (taken_q + COUNT_W'(1) == loaded_q);
      assert (conv_sys_mailbox_toggle == loaded_toggle_q);
    end
  end

  // The first copy after reset loads the toggles, and every later one raises the alarm of each
  // event it toggles
  logic               primed_q = 1'b0;
  logic [EVENTS-1:0]  taken_toggle_q;

  always_ff @(posedge sys_clk) begin
    if (sys_started_q && quiet && sys_take) begin
      primed_q <= 1'b1;
      taken_toggle_q <= conv_sys_mailbox_toggle;
      if (primed_q) begin
        assert (u_sys.mailbox_event == (conv_sys_mailbox_toggle ^ taken_toggle_q));
      end
    end
  end

  // Every event reaches a copy that raises its alarm. The events owed go into the next copy
  // loaded, and they are owed again when that copy is taken as the baseline. A reset of the
  // converter side drops what it owes, and a copy loaded before that reset may still be taken
  // and then raises its own events. After a reset of the system side a copy may raise an
  // event a second time, so from then on we only check that none is missing.
  if (!TWO_CLOCKS) begin : gen_ledger
    logic [EVENTS-1:0] owed_q = '0;
    logic [EVENTS-1:0] carried_q = '0;
    logic              carried_dropped_q = 1'b0;
    logic              sys_reset_seen_q = 1'b0;
    logic              sys_primed_q = 1'b0;
    logic              sys_running;
    logic              conv_running;
    logic              compared;

    assign sys_running  = sys_started_q && !sys_reset;
    assign conv_running = conv_started_q && !conv_reset;
    assign compared     = sys_take && sys_primed_q && !conv_sys_mailbox_fresh;

    always_ff @(posedge clk) begin
      if (!sys_running) begin
        sys_primed_q <= 1'b0;
      end else if (sys_take) begin
        sys_primed_q <= 1'b1;
      end
      if (sys_reset) sys_reset_seen_q <= 1'b1;
    end

    always_ff @(posedge clk) begin
      if (!conv_running) begin
        owed_q            <= '0;
        carried_dropped_q <= 1'b1;
      end else if (conv_load) begin
        owed_q            <= '0;
        carried_q         <= owed_q | conv_event;
        carried_dropped_q <= 1'b0;
      end else if (sys_running && sys_take) begin
        owed_q    <= owed_q | conv_event | (compared || carried_dropped_q ? '0 : carried_q);
        carried_q <= '0;
      end else begin
        owed_q <= owed_q | conv_event;
      end
    end

    always_ff @(posedge clk) begin
      if (sys_running && compared) begin
        assert ((carried_q & ~u_sys.mailbox_event) == '0);
        if (!sys_reset_seen_q) assert (u_sys.mailbox_event == carried_q);
      end
    end
  end

  // Every transfer is performed at most once, resets of either side included, and answered
  // from its own performance. A transfer runs from the first cycle of its access phase to
  // pready, and our requester holds it through resets of either side. A converter reset undoes
  // a write that landed, and the transfer is then answered with pslverr.
  if (!TWO_CLOCKS) begin : gen_transfer
    typedef struct packed {
      logic                  performed_any;
      logic                  performed_live;
      logic                  effect;
      logic                  last_error;
      logic [APB_DATA_W-1:0] last_rdata;
      logic                  sent;
      logic                  sent_live;
      logic                  resent;
      logic                  early;
      logic                  sys_reset_seen;
      logic                  conv_reset_seen;
    } window_t;

    window_t window_q = '0;
    window_t window;
    window_t window_d;
    logic    transfer_start;
    logic    transfer_done;
    logic    transfer_bridged;
    logic    early_answer;
    logic    conv_effect;
    logic    answer_reloaded_q = 1'b1;

    assign transfer_start   = apb_psel && apb_penable && !apb_held_q;
    assign transfer_done    = apb_psel && apb_penable && apb_pready;
    assign transfer_bridged = u_sys.bridge_start;

    // A new transfer starts with an empty window
    assign window = transfer_start ? '0 : window_q;

    // A write that changes converter state
    assign conv_effect = conv_respond
        && (bridge_store_valid
            || (bridge_ingress_clear_valid && bridge_ingress_clear_mask != '0)
            || bridge_scrub_clear_corrections
            || bridge_scrub_clear_recoveries);

    // An answer taken with no send since our last reset
    assign early_answer = sys_answer && !window.sent_live;

    // Transfer ledger
    always_comb begin
      window_d = window;

      if (conv_respond) begin
        window_d.performed_any  = 1'b1;
        window_d.performed_live = 1'b1;
        window_d.last_error     = u_conv.respond_error;
        window_d.last_rdata     = u_conv.read_data;
      end
      if (conv_effect) window_d.effect = 1'b1;
      if (conv_reset) begin
        window_d.performed_live  = 1'b0;
        window_d.conv_reset_seen = 1'b1;
      end

      if (sys_issue) begin
        window_d.sent      = 1'b1;
        window_d.sent_live = 1'b1;
        if (window.sent && window.sys_reset_seen) window_d.resent = 1'b1;
      end
      if (sys_reset) begin
        window_d.sent_live      = 1'b0;
        window_d.sys_reset_seen = 1'b1;
      end
      if (early_answer) window_d.early = 1'b1;
    end

    always_ff @(posedge clk) window_q <= window_d;

    // The converter end reloads its answer in the link handshake after every reset of its own,
    // the first one included
    always_ff @(posedge clk) begin
      if (conv_reset) begin
        answer_reloaded_q <= 1'b1;
      end else if (conv_respond) begin
        answer_reloaded_q <= 1'b0;
      end
    end

    // Performed only inside a transfer, on its own payload, and at most once, converter resets
    // included: a transfer held through one is answered with the error of the link handshake
    always_ff @(posedge clk) begin
      if (conv_respond) begin
        assert (apb_held_q);
        assert (u_conv.payload_q == {apb_pwrite, apb_paddr[APB_ADDR_W-1:2], apb_pwdata, apb_pstrb});
        assert (!window.performed_any);
      end
      if (sys_issue) assert (!window.performed_any);
    end

    // A transfer answered without pslverr was performed, and its answer is that of its last
    // performance. One answered with pslverr left no change since the last converter reset.
    always_ff @(posedge clk) begin
      if (transfer_done && transfer_bridged) begin
        if (!apb_pslverr) begin
          assert (window.performed_any);
          assert (!window.last_error);
          if (!apb_pwrite) assert (apb_prdata == window.last_rdata);
        end else begin
          assert (!window.performed_live || window.last_error);
        end
      end
    end

    // An answer taken without sending the transfer again is that of its last performance, or
    // after a converter reset the error loaded in the link handshake. That reset may have come
    // before the transfer started, since the system end sees it only through its synchronizer.
    // For the same reason the answer of a performance that the reset has just undone may still
    // be taken, as when the acknowledge is seen before the reset.
    always_ff @(posedge clk) begin
      if (early_answer) begin
        assert (window.sys_reset_seen);
        assert ((window.performed_any
                 && conv_sys_error == window.last_error
                 && conv_sys_rdata == window.last_rdata)
                || (answer_reloaded_q && conv_sys_error));
      end
    end

    // Transfers held through a system reset: a write and a read answered from their earlier
    // performance, a write sent again because it was not performed, and one answered with the
    // error of the link handshake
    always_ff @(posedge clk) begin
      cover (transfer_done && !apb_pslverr && window.early && window.effect
             && !window.conv_reset_seen);
      cover (transfer_done && !apb_pslverr && !apb_pwrite && window.early
             && !window.conv_reset_seen);
      cover (transfer_done && !apb_pslverr && window.resent && window.effect
             && !window.conv_reset_seen);
      cover (early_answer && !window.performed_any);
    end
  end

  // The answer of the acknowledge and the mailbox copy are read directly, and hold still from
  // the edge before our synchronizer first holds their flag until the edge after it last does
  logic                  ack_visible;
  logic                  copy_visible;
  logic                  ack_visible_q = 1'b0;
  logic                  copy_visible_q = 1'b0;
  logic [APB_DATA_W+1:0] answer;
  logic [APB_DATA_W+1:0] answer_q;
  logic [$bits(conv_status_t)+EVENTS:0] copy;
  logic [$bits(conv_status_t)+EVENTS:0] copy_q;

  assign ack_visible = reset_vote({
    u_sys.u_conv_sync.gen_copy[2].u_sync.meta_q[3] || u_sys.u_conv_sync.gen_copy[2].u_sync.sync_q[3],
    u_sys.u_conv_sync.gen_copy[1].u_sync.meta_q[3] || u_sys.u_conv_sync.gen_copy[1].u_sync.sync_q[3],
    u_sys.u_conv_sync.gen_copy[0].u_sync.meta_q[3] || u_sys.u_conv_sync.gen_copy[0].u_sync.sync_q[3]
  });
  assign copy_visible = reset_vote({
    u_sys.u_conv_sync.gen_copy[2].u_sync.meta_q[0] || u_sys.u_conv_sync.gen_copy[2].u_sync.sync_q[0],
    u_sys.u_conv_sync.gen_copy[1].u_sync.meta_q[0] || u_sys.u_conv_sync.gen_copy[1].u_sync.sync_q[0],
    u_sys.u_conv_sync.gen_copy[0].u_sync.meta_q[0] || u_sys.u_conv_sync.gen_copy[0].u_sync.sync_q[0]
  });
  assign answer = {conv_sys_ack_tag, conv_sys_error, conv_sys_rdata};
  assign copy = {conv_sys_mailbox_status, conv_sys_mailbox_toggle, conv_sys_mailbox_fresh};

  always_ff @(posedge sys_clk) begin
    ack_visible_q  <= sys_started_q && !sys_reset && ack_visible;
    copy_visible_q <= sys_started_q && !sys_reset && copy_visible;
    answer_q       <= answer;
    copy_q         <= copy;
    if (sys_started_q && !sys_reset) begin
      if (ack_visible || ack_visible_q) assert (answer == answer_q);
      if (copy_visible || copy_visible_q) assert (copy == copy_q);
    end
  end

  // Reachability
  always_ff @(posedge sys_clk) begin
    cover (sys_answer);
    cover (sys_take && primed_q && conv_sys_mailbox_toggle != taken_toggle_q);
    cover (sys_take && primed_q && conv_sys_mailbox_fresh);
    cover (ack_visible && conv_reset);
  end

endmodule

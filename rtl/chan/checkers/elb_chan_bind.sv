// Checker bindings of the channelizer's back end and top level
// The checkers of the units leave reset on the majority of the three reset copies, like the
// logic they watch, and the port checkers on the reset port itself.
bind elb_tmr_reg_mon elb_tmr_chk #(
    .WIDTH      (WIDTH),
    .RESET_VALUE(RESET_VALUE)
) u_tmr_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .enable(enable),
    .d     (d),
    .q     (q),
    .copies({copy_c, copy_b, copy_a})
);

bind elb_chan_corner elb_chan_corner_chk u_corner_chk (
    .clk          (clk),
    .rst_n        (elb_pkg::reset_vote(rst_n)),
    .slot_q       (slot_q),
    .mask_q       (mask_q),
    .write_slot   (write_q.slot),
    .read_slot    (read_q.slot),
    .write_enable (write_enable),
    .issue        (issue),
    .drop         (drop),
    .release_valid(out_corner_release),
    .release_slot (out_corner_release_slot)
);

bind elb_chan_out elb_chan_out_chk u_out_chk (
    .clk       (clk),
    .rst_n     (elb_pkg::reset_vote(rst_n)),
    .head_valid(entry_q[0].valid),
    .skid_valid(entry_q[1].valid),
    .push      (push),
    .pop       (pop),
    .ready     (out_corner_ready)
);

bind elb_chan elb_chan_axis_chk #(
    .PORT(0)
) u_axis0_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .tvalid(m0_axis_tvalid),
    .tready(m0_axis_tready),
    .tdata (m0_axis_tdata),
    .tdest (m0_axis_tdest),
    .tuser (m0_axis_tuser),
    .tlast (m0_axis_tlast)
);

bind elb_chan elb_chan_axis_chk #(
    .PORT(1)
) u_axis1_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .tvalid(m1_axis_tvalid),
    .tready(m1_axis_tready),
    .tdata (m1_axis_tdata),
    .tdest (m1_axis_tdest),
    .tuser (m1_axis_tuser),
    .tlast (m1_axis_tlast)
);

bind elb_chan elb_chan_top_chk u_top_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .run          (elb_pkg::reset_vote(rst_n_sync)),
    .s_axis_tready(s_axis_tready),
    .apb_psel     (apb_psel),
    .apb_penable  (apb_penable),
    .apb_pwrite   (apb_pwrite),
    .apb_paddr    (apb_paddr),
    .apb_pready   (apb_pready),
    .apb_pslverr  (apb_pslverr),
    .compute_valid(ingress_pfb_compute_valid),
    .compute_tag  (ingress_pfb_compute_tag),
    .post_valid   (post_corner_valid),
    .post_tag     (post_corner_tag[0])
);

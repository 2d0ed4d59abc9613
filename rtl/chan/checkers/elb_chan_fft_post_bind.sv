// Checker bindings of the FFT and the post stage
bind elb_chan_fft elb_chan_fft_chk u_fft_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .pfb_fft_valid (pfb_fft_valid),
    .pfb_fft_tag   (pfb_fft_tag),
    .pending_valid (pending_q.valid),
    .pending_tag   (pending_q.tag),
    .pair          (pair),
    .formed_valid  (formed_s1.valid),
    .low           (low_s1),
    .high          (high_s1),
    .fft_post_valid(fft_post_valid),
    .fft_post_tag  (fft_post_tag)
);

bind elb_chan_fft_butterfly elb_chan_fft_range_chk #(
    .SPAN(SPAN)
) u_range_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_points(in_points)
);

bind elb_chan_fft_last elb_chan_fft_range_chk #(
    .SPAN(0)
) u_range_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_points(in_points)
);

bind elb_chan_fft_rotate elb_chan_fft_rotate_chk #(
    .SPAN(SPAN)
) u_rotate_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_points(in_points)
);

bind elb_chan_post elb_chan_post_chk #(
    .PAIRS(PAIRS)
) u_post_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .fft_post_valid       (fft_post_valid),
    .fft_post_tag         (fft_post_tag),
    .post_corner_valid    (post_corner_valid),
    .post_corner_tag      (post_corner_tag),
    .post_regs_saturations(post_regs_saturations),
    .split_valid          (flow[STAGE_TWIDDLE].valid),
    .split_flip           (flow[STAGE_TWIDDLE].tag.half && flow[STAGE_TWIDDLE].tag.frame[0]),
    .sum                  (sum_s5),
    .turned_re            (turned_re_s5),
    .turned_im            (turned_im_s5),
    .turned_im_mirror     (turned_im_mirror_s5),
    .shadow_load          (shadow_load),
    .shadow               (shadow_q)
);

// Frame status checker binding
bind elb_frame_align elb_frame_status_chk u_frame_status_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .frame_status(frame_status)
);

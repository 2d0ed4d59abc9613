// Frame aligner checker binding
bind elb_frame_align elb_frame_align_chk u_frame_align_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .beat_frame_sync       (beat_frame_sync),
    .cfg_block_len         (cfg_block_len),
    .cfg_blocks            (cfg_blocks),
    .cfg_written           (cfg_written),
    .align_beat_locked     (align_beat_locked),
    .align_beat_frame_start(align_beat_frame_start),
    .align_beat_block_start(align_beat_block_start),
    .align_block_len       (align_block_len),
    .frame_state           (frame_state),
    .frame_alarm_event     (frame_alarm_event),
    .frame_status          (frame_status)
);

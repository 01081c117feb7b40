bind ysr_dma_filtered ysr_dma_filtered_check #(
    .Contexts(Contexts)
) u_check (
    .clk           (clk),
    .rst_n         (rst_n),
    .filt_ctx      (filt_beat.ctx),
    .start_valid   (start_valid),
    .start_ctx     (start_ctx),
    .start_frames  (start_frames),
    .abort_valid   (abort_valid),
    .abort_ctx     (abort_ctx),
    .kill          (kill),
    .run_set       (run_set),
    .head_valid    (head_valid),
    .head          (head),
    .head_pop      (head_pop),
    .wr_valid      (wr_valid),
    .wr_ready      (wr_ready),
    .wr_ctx        (wr_req.ctx),
    .wr_addr       (wr_req.addr),
    .wr_discard    (wr_req.discard),
    .blocks_dropped(blocks_dropped),
    .block_open    (decide_write),
    .open_page     (burst_page)
);

bind ysr_dma_filtered ysr_dma_hold_check #(
    .Contexts (Contexts),
    .HoldSlack(5)
) u_hold_check (
    .clk         (clk),
    .rst_n       (rst_n),
    .stream_valid(filt_valid),
    .stream_ready(filt_ready),
    .stream_ctx  (filt_beat.ctx),
    .head_pop    (head_pop),
    .write_full  (write_full),
    .wr_valid    (wr_valid),
    .wr_ctx      (wr_req.ctx),
    .wr_discard  (wr_req.discard),
    .data_valid  (data_valid),
    .intake_idle (intake == IntakeIdle)
);

bind ysr_dma_frame ysr_dma_hold_check #(
    .Contexts (Contexts),
    .HoldSlack(4)
) u_hold_check (
    .clk         (clk),
    .rst_n       (rst_n),
    .stream_valid(frame_valid),
    .stream_ready(frame_ready),
    .stream_ctx  (frame_beat.ctx),
    .head_pop    (head_pop),
    .write_full  (write_full),
    .wr_valid    (wr_valid),
    .wr_ctx      (wr_req.ctx),
    .wr_discard  (wr_req.discard),
    .data_valid  (data_valid),
    .intake_idle (intake == IntakeIdle)
);

bind ysr_dma_image ysr_dma_hold_check #(
    .Contexts (Contexts),
    .HoldSlack(6)
) u_hold_check (
    .clk         (clk),
    .rst_n       (rst_n),
    .stream_valid(image_valid),
    .stream_ready(image_ready),
    .stream_ctx  (image_beat.ctx),
    .head_pop    (head_pop),
    .write_full  (write_full),
    .wr_valid    (wr_valid),
    .wr_ctx      (wr_req.ctx),
    .wr_discard  (wr_req.discard),
    .data_valid  (data_valid),
    .intake_idle (intake == IntakeIdle)
);

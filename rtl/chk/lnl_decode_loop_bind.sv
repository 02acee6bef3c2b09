// Pointer loop edge checker of the tester build, bound into the core
bind lnl_core lnl_decode_loop_chk u_decode_loop_chk (
    .clk               (clk),
    .rst               (rst),
    .loop_cmd_count    (loop_cmd_count),
    .loop_rec_count    (loop_rec_count),
    .loop_expect_count (loop_expect_count),
    .queue_cmd_count   (queue_cmd_count),
    .queue_rec_count   (queue_rec_count),
    .queue_expect_count(queue_expect_count),
    .swap_req          (prof.swap_req),
    .activated         (prof.activated),
    .active            (prof.active),
    .table_active      (prof.table_active),
    .loop_copy         (g_loop_tester.u_decode_loop.u_decode_loop.active),
    .error_valid       (decode_error),
    .word_room         (words.room),
    .consume           (g_loop_tester.u_decode_loop.u_decode_loop.window.consume),
    .starved           (g_loop_tester.u_decode_loop.u_decode_loop.window.starved),
    .stage_push        (stage.push),
    .rec_push          (rec_push),
    .expect_push       (expect_push),
    .header_accept     (header_accept)
);

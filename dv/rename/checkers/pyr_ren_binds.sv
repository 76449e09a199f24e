// Rename engine checker binds

`define PYR_REN_CHECK_PARAMS \
    .THREADS(THREADS), \
    .AREGS(AREGS), \
    .PREGS(PREGS), \
    .WIDTH(WIDTH), \
    .ROB_BITS(ROB_BITS), \
    .CKPTS(CKPTS), \
    .WR_LANES(WR_LANES), \
    .OP_BITS(OP_BITS)

// Environment rules at the ports
bind pyr_rename pyr_ren_protocol_chk #(`PYR_REN_CHECK_PARAMS) u_protocol_chk (.*);

// Tag conservation over the free list, committed map, log and commit stage
bind pyr_rename pyr_ren_tag_chk #(`PYR_REN_CHECK_PARAMS) u_tag_chk (
    .clk(clk),
    .rst(rst),
    .free_slot_tag_reg(u_free.slot_tag_reg),
    .free_head_reg(u_free.head_reg),
    .free_count_reg(u_free.count_reg),
    .ren_keep(u_log.ren_keep),
    .dest_use(u_dep.dest_use),
    .new_tag(u_free.new_tag),
    .cmap_reg(u_map.cmap_reg),
    .entry_release_reg(u_log.entry_release_reg),
    .entry_tag_reg(u_log.entry_tag_reg),
    .cmt_write_valid(u_log.cmt_write_valid),
    .cmt_write_tag(u_log.cmt_write_tag),
    .cmt_free_tag(u_log.cmt_free_tag),
    .rec_push_valid(u_log.rec_push_valid),
    .rec_push_tag(u_log.rec_push_tag)
);

// Recovery bound and log writes over unreleased entries
bind pyr_rename pyr_ren_recover_chk #(`PYR_REN_CHECK_PARAMS) u_recover_chk (
    .clk(clk),
    .rst(rst),
    .s_ren_valid(s_ren_valid),
    .s_ren_ready(s_ren_ready),
    .s_ren_thread(s_ren_thread),
    .s_ren_ckpt(s_ren_ckpt),
    .s_cmt_valid(s_cmt_valid),
    .s_cmt_thread(s_cmt_thread),
    .s_flush_thread(s_flush_thread),
    .s_flush_rob(s_flush_rob),
    .perf_ckpt_miss(perf_ckpt_miss),
    .slot_valid(u_dep.slot_valid),
    .ren_keep(u_log.ren_keep),
    .ren_rob(u_log.ren_rob),
    .entry_release_reg(u_log.entry_release_reg),
    .flush_take(u_log.flush_take),
    .head(u_log.head),
    .restore_valid(u_ckpt.restore_valid),
    .restore_thread(u_ckpt.restore_thread),
    .restore_ckpt(u_ckpt.restore_ckpt),
    .restore_first(u_ckpt.restore_first),
    .free_room_next(u_free.free_room_next),
    .out_room_next(u_out.out_room_next),
    .log_head_reg(u_log.head_reg),
    .log_tail_reg(u_log.tail_reg)
);

`undef PYR_REN_CHECK_PARAMS

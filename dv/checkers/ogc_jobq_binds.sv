// Binds for the job queue and register checkers

bind ogc_jobq ogc_jobq_chk #(
    .ADDR_WIDTH(ADDR_WIDTH)
) u_jobq_chk (
    .abort_busy     (u_abort.abort_busy_reg),
    .record_id      (u_cpl.stage_id_reg),
    .bits_ready     (u_abort.u_abort_bits.ready),
    .bits_set_en    (u_abort.u_abort_bits.set_en),
    .bits_set_addr  ({u_abort.u_abort_bits.set_ring, u_abort.u_abort_bits.set_index}),
    .bits_clear_en  (u_abort.u_abort_bits.clear_en),
    .bits_clear_addr({u_abort.u_abort_bits.clear_ring, u_abort.u_abort_bits.clear_index}),
    .bits_read_valid(u_abort.u_abort_bits.read_valid),
    .bits_read_bit  (u_abort.u_abort_bits.read_bit),
    .*
);

bind ogc_regs ogc_regs_chk #(
    .HELD_EVENTS(HELD_EVENTS)
) u_regs_chk (.*);

bind ogc_jobq ogc_jobq_retry_chk u_jobq_retry_chk (.*);

bind ogc_jobq ogc_jobq_search_chk #(
    .ENABLE_ENC(ENABLE_ENC)
) u_jobq_search_chk (.*);

// Binds for the code-construction and encoder checkers

bind ogc_froz ogc_froz_chk #(
    .ENABLE_ENC(ENABLE_ENC)
) u_froz_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .cc_req_valid   (cc_req_valid),
    .cc_req_ready   (cc_req_ready),
    .cc_req_target  (cc_req_target),
    .cc_req_dec     (cc_req_dec),
    .cc_req_k       (cc_req_k),
    .cc_req_e       (cc_req_e),
    .cc_req_npc     (cc_req_npc),
    .cc_done_valid  (cc_done_valid),
    .cc_done_log2n  (cc_done_log2n),
    .cc_done_rm_mode(cc_done_rm_mode),
    .mask_wr_en     (mask_wr_en),
    .mask_wr_target (mask_wr_target),
    .mask_wr_addr   (mask_wr_addr),
    .mask_wr_data   (mask_wr_data),
    .mask_wr_flags  (mask_wr_flags)
);

bind ogc_enc ogc_enc_chk #(
    .ADDR_WIDTH(ADDR_WIDTH)
) u_enc_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .enc_job_valid   (enc_job_valid),
    .enc_job_ready   (enc_job_ready),
    .enc_job_id      (enc_job_id),
    .enc_job_bch     (enc_job_bch),
    .enc_job_a       (enc_job_a),
    .enc_job_e       (enc_job_e),
    .enc_job_out_addr(enc_job_out_addr),
    .enc_abort_valid (enc_abort_valid),
    .enc_abort_id    (enc_abort_id),
    .enc_done_valid  (enc_done_valid),
    .enc_done_ready  (enc_done_ready),
    .enc_done_id     (enc_done_id),
    .enc_done_status (enc_done_status),
    .rd_cmd_valid    (rd_cmd_valid),
    .rd_cmd_ready    (rd_cmd_ready),
    .rd_cmd_addr     (rd_cmd_addr),
    .rd_cmd_len      (rd_cmd_len),
    .rd_data_valid   (rd_data_valid),
    .rd_data_ready   (rd_data_ready),
    .rd_data         (rd_data),
    .rd_data_err     (rd_data_err),
    .rd_data_last    (rd_data_last),
    .wr_cmd_valid    (wr_cmd_valid),
    .wr_cmd_ready    (wr_cmd_ready),
    .wr_cmd_addr     (wr_cmd_addr),
    .wr_cmd_len      (wr_cmd_len),
    .wr_data_valid   (wr_data_valid),
    .wr_data_ready   (wr_data_ready),
    .wr_data         (wr_data),
    .wr_data_last    (wr_data_last),
    .wr_done_valid   (wr_done_valid),
    .cc_req_valid    (cc_req_valid),
    .cc_req_ready    (cc_req_ready),
    .cc_req_k        (cc_req_k),
    .cc_req_e        (cc_req_e),
    .cc_done_valid   (cc_done_valid)
);

bind ogc_enc_pack ogc_enc_pack_chk u_pack_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .beat_push    (beat_push),
    .out_free     (out_free),
    .in_valid     (in_valid),
    .in_count     (in_count),
    .half_fill_reg(half_fill_reg),
    .out_valid    (out_valid),
    .out_ready    (out_ready),
    .out_last     (out_last)
);

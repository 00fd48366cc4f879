// Binds for the rate-recovery checkers

bind ogc_rrec ogc_rrec_chk #(.ADDR_WIDTH(ADDR_WIDTH)) u_rrec_chk (.*);

bind ogc_rrec_stage ogc_rrec_stage_chk #(.BANK_AW(BANK_AW)) u_stage_chk (.*);

bind ogc_rrec_gather ogc_rrec_gather_chk u_gather_chk (.*);

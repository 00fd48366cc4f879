// Binds for the job queue and register checkers

bind ogc_jobq ogc_jobq_chk #(.ADDR_WIDTH(ADDR_WIDTH)) u_jobq_chk (.*);

bind ogc_regs ogc_regs_chk u_regs_chk (.*);

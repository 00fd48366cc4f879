rtl/jobq/ogc_uci_code.v
rtl/jobq/ogc_jobq_check.v
rtl/jobq/ogc_jobq_abort_bits.v
rtl/jobq/ogc_jobq_abort.v
rtl/jobq/ogc_jobq_fetch.v
rtl/jobq/ogc_jobq_cpl.v
rtl/jobq/ogc_jobq_search.v
rtl/jobq/ogc_jobq_dispatch.v
rtl/jobq/ogc_jobq.v

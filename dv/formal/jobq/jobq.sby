[tasks]
bmc
small
found
deep
cover

[options]
bmc: mode bmc
small: mode bmc
found: mode bmc
deep: mode bmc
cover: mode cover
bmc: depth 20
small: depth 20
found: depth 20
deep: depth 40
cover: depth 40
cover: skip 39
bmc: aigsmt none
small: aigsmt none
found: aigsmt none
deep: aigsmt none

[engines]
bmc: abc bmc3
small: abc bmc3
found: abc bmc3
deep: abc bmc3
cover: btor btormc

[script]
bmc: read_slang -I . -D OGC_FORMAL_WIDE --top ogc_jobq_formal ogc_fifo.v ogc_arb_fixed.v ogc_arb_rr.v ogc_ram_sp.v ogc_ram_1r1w.v ogc_uci_code.v ogc_jobq_check.v ogc_jobq_abort_bits.v ogc_jobq_abort.v ogc_jobq_fetch.v ogc_jobq_cpl.v ogc_jobq_search.v ogc_jobq_dispatch.v ogc_jobq.v ogc_macro_models.v ogc_jobq_formal.sv
small: read_slang -I . -D OGC_FORMAL_WIDE -G ENABLE_ENC=0 --top ogc_jobq_formal ogc_fifo.v ogc_arb_fixed.v ogc_arb_rr.v ogc_ram_sp.v ogc_ram_1r1w.v ogc_uci_code.v ogc_jobq_check.v ogc_jobq_abort_bits.v ogc_jobq_abort.v ogc_jobq_fetch.v ogc_jobq_cpl.v ogc_jobq_search.v ogc_jobq_dispatch.v ogc_jobq.v ogc_macro_models.v ogc_jobq_formal.sv
found: read_slang -I . -D OGC_FORMAL_FOUND_ABORTED --top ogc_jobq_formal ogc_fifo.v ogc_arb_fixed.v ogc_arb_rr.v ogc_ram_sp.v ogc_ram_1r1w.v ogc_uci_code.v ogc_jobq_check.v ogc_jobq_abort_bits.v ogc_jobq_abort.v ogc_jobq_fetch.v ogc_jobq_cpl.v ogc_jobq_search.v ogc_jobq_dispatch.v ogc_jobq.v ogc_macro_models.v ogc_jobq_formal.sv
deep: read_slang -I . -D OGC_FORMAL_BOUNDED_ENV -D OGC_FORMAL_WIDE -D OGC_FORMAL_FOUND_ABORTED --top ogc_jobq_formal ogc_fifo.v ogc_arb_fixed.v ogc_arb_rr.v ogc_ram_sp.v ogc_ram_1r1w.v ogc_uci_code.v ogc_jobq_check.v ogc_jobq_abort_bits.v ogc_jobq_abort.v ogc_jobq_fetch.v ogc_jobq_cpl.v ogc_jobq_search.v ogc_jobq_dispatch.v ogc_jobq.v ogc_macro_models.v ogc_jobq_formal.sv
cover: read_slang -I . -D OGC_FORMAL_BOUNDED_ENV -D OGC_FORMAL_COVER --top ogc_jobq_formal ogc_fifo.v ogc_arb_fixed.v ogc_arb_rr.v ogc_ram_sp.v ogc_ram_1r1w.v ogc_uci_code.v ogc_jobq_check.v ogc_jobq_abort_bits.v ogc_jobq_abort.v ogc_jobq_fetch.v ogc_jobq_cpl.v ogc_jobq_search.v ogc_jobq_dispatch.v ogc_jobq.v ogc_macro_models.v ogc_jobq_formal.sv
prep -top ogc_jobq_formal
flatten
techmap
opt -fast
setundef -undriven -anyseq
setundef -anyseq

[files]
rtl/ogc_defines.vh
common/ogc_ram_tiling.vh rtl/common/ogc_ram_tiling.vh
rtl/common/ogc_fifo.v
rtl/common/ogc_arb_fixed.v
rtl/common/ogc_arb_rr.v
rtl/common/ogc_ram_sp.v
rtl/common/ogc_ram_1r1w.v
rtl/jobq/ogc_uci_code.v
rtl/jobq/ogc_jobq_check.v
rtl/jobq/ogc_jobq_abort_bits.v
rtl/jobq/ogc_jobq_abort.v
rtl/jobq/ogc_jobq_fetch.v
rtl/jobq/ogc_jobq_cpl.v
rtl/jobq/ogc_jobq_search.v
rtl/jobq/ogc_jobq_dispatch.v
rtl/jobq/ogc_jobq.v
dv/models/ogc_macro_models.v
dv/formal/jobq/ogc_jobq_formal.sv

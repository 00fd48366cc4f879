dv/models/ogc_macro_models.v
dv/bfm/ogc_axi_mem.sv
dv/checkers/ogc_fifo_chk.sv
dv/checkers/ogc_common_binds.sv
dv/checkers/ogc_axi_chk.sv
dv/checkers/ogc_dma_chk.sv
dv/checkers/ogc_dma_binds.sv
dv/unit/dma/tb_dma_client.sv
dv/unit/dma/tb_dma.sv

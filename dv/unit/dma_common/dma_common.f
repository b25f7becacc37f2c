+incdir+dv/unit/dma_common
dv/unit/dma_common/jice_tb_dma_cfg_pkg.sv
dv/unit/dma_common/jice_tb_dma_spec_check.sv
dv/unit/dma_common/jice_tb_rst_if.sv
dv/unit/dma_common/jice_tb_axi_rd_if.sv
dv/unit/dma_common/jice_tb_axi_wr_if.sv
dv/unit/dma_common/jice_tb_axi_rd_checker.sv
dv/unit/dma_common/jice_tb_axi_wr_checker.sv
dv/unit/dma_common/jice_tb_dma_pkg.sv

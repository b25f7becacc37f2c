-f dv/unit/dma_common/dma_common.f
+incdir+dv/unit/wdma
dv/unit/wdma/jice_tb_wdma_port_if.sv
dv/unit/wdma/jice_tb_wdma_pkg.sv
dv/unit/wdma/tb_jice_wdma.sv

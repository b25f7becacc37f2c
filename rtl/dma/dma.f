// Both DMA engines for the top-level lists (the shared package once)
+incdir+rtl/dma
rtl/dma/jice_dma_pkg.sv
rtl/dma/jice_rdma_pkg.sv
rtl/dma/jice_rdma_split.sv
rtl/dma/jice_rdma_rob.sv
rtl/dma/jice_rdma_pack.sv
rtl/dma/jice_rdma.sv
rtl/dma/jice_wdma_pkg.sv
rtl/dma/jice_wdma_agen.sv
rtl/dma/jice_wdma_wdata.sv
rtl/dma/jice_wdma_wbuf.sv
rtl/dma/jice_wdma_short_wr.sv
rtl/dma/jice_wdma_axi.sv
rtl/dma/jice_wdma_job.sv
rtl/dma/jice_wdma.sv

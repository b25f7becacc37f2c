+incdir+rtl/dma
rtl/dma/jice_dma_pkg.sv
rtl/dma/jice_rdma_pkg.sv
rtl/dma/jice_rdma_split.sv
rtl/dma/jice_rdma_rob.sv
rtl/dma/jice_rdma_pack.sv
rtl/dma/jice_rdma.sv

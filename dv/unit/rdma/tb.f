-f dv/unit/dma_common/dma_common.f
+incdir+dv/unit/rdma
dv/unit/rdma/jice_tb_rdma_port_if.sv
dv/unit/rdma/jice_tb_rdma_pkg.sv
dv/unit/rdma/tb_jice_rdma.sv

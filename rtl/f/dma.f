../wdw_dma_fifo.sv
../wdw_dma_rbuf.sv
../wdw_dma_restore.sv
../wdw_dma_burst.sv
../wdw_dma_rd.sv
../wdw_dma_wr.sv
../wdw_dma.sv

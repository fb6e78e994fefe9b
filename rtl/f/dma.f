../wdw_dma.sv

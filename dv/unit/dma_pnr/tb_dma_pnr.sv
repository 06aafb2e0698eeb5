// DMA unit test at the pnr size
module tb_dma_pnr;
  tb_dma u_tb ();
endmodule

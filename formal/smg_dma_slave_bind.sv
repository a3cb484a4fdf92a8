bind smg_dma_slave smg_dma_slave_props #(
    .DMEM_ADDR(DMEM_ADDR),
    .PTCM_ADDR(PTCM_ADDR)
) u_props (.*);

bind smg_imem smg_imem_props #(.TCM_BASE(PTCM_BASE)) u_props (.*);

bind smg_axi_master smg_axi_master_props u_props (.*);

bind smg_intc smg_intc_props u_props (.*);

bind smg_bank_arb smg_bank_arb_props u_props (.*);

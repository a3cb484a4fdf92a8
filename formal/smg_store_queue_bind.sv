bind smg_store_queue smg_store_queue_props u_props (.*);

bind smg_dcache smg_dcache_props #(
    .SETS(SETS)
) u_props (
    .*,
    .tag_mem(u_tag.mem_q)
);

bind mgz_pool mgz_pool_order_chk #(
    .STREAMS(STREAMS),
    .SLOTS  (SLOTS)
) u_pool_order_chk (.*);

tb_pkg.sv
tb_axil_master.sv
tb_axi_mem.sv
tb_sat_source.sv
tb_irq_watch.sv
tb_port_monitor.sv
tb_scoreboard.sv
tb_perf_monitor.sv
tb_cover.sv
../formal/pool/mgz_pool_order_pkg.sv
../formal/pool/mgz_pool_order_chk.sv
../formal/pool/mgz_pool_order_bind.sv
tb.sv

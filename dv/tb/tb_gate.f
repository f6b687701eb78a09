tb_pkg.sv
tb_axil_master.sv
tb_axi_mem.sv
tb_sat_source.sv
tb_irq_watch.sv
tb_port_monitor.sv
tb_scoreboard.sv
tb_cover.sv
tb.sv

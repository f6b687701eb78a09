mgz_tdi_order_chk.sv
mgz_tdi_chk.sv

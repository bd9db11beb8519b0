rtl/qz_fe_fifo.sv
dv/unit/fe_fifo/tb_qz_fe_fifo.sv

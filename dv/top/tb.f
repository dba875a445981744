+incdir+.
tg_tb_axi_mem.sv
tg_tb_axil_host.sv
tg_tb_axi_chk.sv
tb.sv

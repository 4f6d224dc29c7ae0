--timescale 1ns/1ps
+incdir+rtl/fbs/include
rtl/mpc_ram_1p.v
rtl/fbs/mpc_fbs_fetch.v
dv/fbs/sva/mpc_fbs_fetch_sva.sv
dv/fbs/unit/fetch/tb_fetch.sv

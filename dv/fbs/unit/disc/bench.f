--timescale 1ns/1ps
+incdir+rtl/fbs/include
rtl/fbs/mpc_fbs_disc.v
dv/fbs/sva/mpc_fbs_disc_sva.sv
dv/fbs/unit/disc/tb_disc.sv

--timescale 1ns/1ps
+incdir+rtl/fbs/include
rtl/fbs/mpc_fbs_regs.v
dv/fbs/sva/mpc_fbs_regs_sva.sv
dv/fbs/unit/regs/tb_regs.sv

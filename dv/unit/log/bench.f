+incdir+rtl/include
+define+MPC_SVA_LOG_OVERRUN
rtl/mpc_ram_1r1w.v
rtl/mpc_log.v
dv/sva/mpc_log_sva.sv
dv/unit/log/tb_log.sv

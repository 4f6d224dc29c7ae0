+incdir+rtl/fbs/include
+incdir+dv/fbs/unit/exec
rtl/fbs/mpc_fbs_exec.v
dv/fbs/sva/mpc_fbs_exec_sva.sv
dv/fbs/unit/exec/tb_exec.sv

+incdir+rtl/fbs/include
rtl/mpc_ram_1r1w.v
rtl/fbs/mpc_fbs_result.v
dv/fbs/sva/mpc_fbs_result_sva.sv
dv/fbs/unit/result/tb_result.sv

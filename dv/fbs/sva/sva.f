dv/fbs/sva/mpc_fbs_regs_sva.sv
dv/fbs/sva/mpc_fbs_fetch_sva.sv
dv/fbs/sva/mpc_fbs_exec_sva.sv
dv/fbs/sva/mpc_fbs_disc_sva.sv
dv/fbs/sva/mpc_fbs_track_sva.sv
dv/fbs/sva/mpc_fbs_result_sva.sv
dv/fbs/sva/mpc_fbs_top_sva.sv

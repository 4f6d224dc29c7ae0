--timescale 1ns/1ps
+incdir+rtl/include
+incdir+rtl/fbs/include
+incdir+dv/tb
+incdir+dv/system
+incdir+dv/fbs/ref
+define+MPC_SVA_TRIM_ZERO=(mpc_top.thm_trim==0)
+define+MPC_SVA_EST_CHANGE=(mpc_top.int_commit_go&&(mpc_top.reg_bias!=mpc_top.u_regs.reg_bias_shadow||mpc_top.reg_lead!=mpc_top.u_regs.reg_lead_shadow))
-f rtl/mpc.f
-f rtl/fbs/mpc_fbs.f
-f dv/sva/sva.f
-f dv/fbs/sva/sva.f
dv/ref/mpc_ref_pkg.sv
dv/fbs/ref/mpc_fbs_ref_pkg.sv
dv/tb/apb_master.sv
dv/tb/gen_bank.sv
dv/tb/thermal_plant.sv
dv/tb/supply_monitor.sv
dv/system/system_pkg.sv
dv/system/qubit_model.sv
dv/system/readout_chain.sv
dv/system/result_sink.sv
dv/system/schedule_monitor.sv
dv/system/sequence_checker.sv
dv/system/tb_system.sv

--timescale 1ns/1ps
+incdir+rtl/include
+incdir+dv/tb
+define+MPC_SVA_TRIM_ZERO=(mpc_top.thm_trim==0)
+define+MPC_SVA_EST_CHANGE=(mpc_top.int_commit_go&&(mpc_top.reg_bias!=mpc_top.u_regs.reg_bias_shadow||mpc_top.reg_lead!=mpc_top.u_regs.reg_lead_shadow))
-y rtl
+libext+.v
rtl/mpc_sync2.v
rtl/mpc_reset_sync.v
rtl/mpc_ram_1r1w.v
rtl/mpc_sat_add.v
rtl/mpc_shadow.v
rtl/mpc_regs.v
rtl/mpc_log.v
rtl/mpc_intake.v
rtl/mpc_layer_queue.v
rtl/mpc_playback.v
rtl/mpc_estimator_stage.v
rtl/mpc_estimator_bias.v
rtl/mpc_estimator.v
rtl/mpc_thermal_stage.v
rtl/mpc_thermal.v
rtl/mpc_owed.v
rtl/mpc_admission.v
rtl/mpc_wake.v
rtl/mpc_trip.v
rtl/mpc_top.v
dv/sva/mpc_intake_sva.sv
dv/sva/mpc_layer_queue_sva.sv
dv/sva/mpc_playback_sva.sv
dv/sva/mpc_estimator_sva.sv
dv/sva/mpc_thermal_sva.sv
dv/sva/mpc_admission_sva.sv
dv/sva/mpc_owed_sva.sv
dv/sva/mpc_wake_sva.sv
dv/sva/mpc_trip_sva.sv
dv/sva/mpc_regs_sva.sv
dv/sva/mpc_shadow_sva.sv
dv/sva/mpc_log_sva.sv
dv/sva/mpc_top_sva.sv
dv/ref/mpc_ref_pkg.sv
dv/tb/apb_master.sv
dv/tb/axis_source.sv
dv/tb/gen_bank.sv
dv/tb/thermal_plant.sv
dv/tb/supply_monitor.sv
dv/tb/charge_monitor.sv
dv/tb/tb_top.sv

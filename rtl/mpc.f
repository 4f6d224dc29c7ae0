+incdir+rtl/include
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

dv/sva/mpc_intake_sva.sv
dv/sva/mpc_layer_queue_sva.sv
dv/sva/mpc_playback_sva.sv
dv/sva/mpc_estimator_sva.sv
dv/sva/mpc_thermal_sva.sv
dv/sva/mpc_owed_sva.sv
dv/sva/mpc_admission_sva.sv
dv/sva/mpc_wake_sva.sv
dv/sva/mpc_trip_sva.sv
dv/sva/mpc_regs_sva.sv
dv/sva/mpc_shadow_sva.sv
dv/sva/mpc_log_sva.sv
dv/sva/mpc_top_sva.sv

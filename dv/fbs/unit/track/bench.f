+incdir+rtl/fbs/include
rtl/fbs/mpc_fbs_track.v
dv/fbs/sva/mpc_fbs_track_sva.sv
dv/fbs/unit/track/tb_track.sv

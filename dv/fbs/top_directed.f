--timescale 1ns/1ps
-f rtl/fbs/mpc_fbs.f
-f dv/fbs/sva/sva.f
dv/tb/apb_master.sv
dv/fbs/tb/dir_evt_sink.sv
dv/fbs/tb/dir_res_sink.sv
dv/fbs/tb/dir_readout.sv
dv/fbs/tb/tb_fbs_directed.sv

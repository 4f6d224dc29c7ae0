--timescale 1ns/1ps
+incdir+rtl/fbs/include
+incdir+dv/fbs/ref
-f rtl/fbs/mpc_fbs.f
-f dv/fbs/sva/sva.f
dv/fbs/ref/mpc_fbs_ref_pkg.sv
dv/tb/apb_master.sv
dv/fbs/tb/fbs_evt_sink.sv
dv/fbs/tb/fbs_res_sink.sv
dv/fbs/tb/fbs_readout.sv
dv/fbs/tb/tb_fbs.sv

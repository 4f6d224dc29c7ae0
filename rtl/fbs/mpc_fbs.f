+incdir+rtl/fbs/include
rtl/mpc_reset_sync.v
rtl/mpc_ram_1p.v
rtl/mpc_ram_1r1w.v
rtl/fbs/mpc_fbs_regs.v
rtl/fbs/mpc_fbs_fetch.v
rtl/fbs/mpc_fbs_exec.v
rtl/fbs/mpc_fbs_disc.v
rtl/fbs/mpc_fbs_track.v
rtl/fbs/mpc_fbs_result.v
rtl/fbs/mpc_fbs_top.v

+define+MPC_GATE_LEVEL
dv/gls/fakeregfile_128x64.v
dv/gls/mpc_gate_top.sv

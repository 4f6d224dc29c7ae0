# full proof, k-induction at depth 1
[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang --top owed_formal -I rtl/include rtl/mpc_owed.v formal/owed_formal.sv
prep -top owed_formal

[files]
rtl/mpc_owed.v rtl/mpc_owed.v
rtl/include/mpc_params.vh rtl/include/mpc_params.vh
formal/owed_formal.sv formal/owed_formal.sv

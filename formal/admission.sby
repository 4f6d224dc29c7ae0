# full proof, k-induction at depth 2
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang --top admission_formal -I rtl/include rtl/mpc_owed.v rtl/mpc_admission.v formal/admission_formal.sv
prep -top admission_formal

[files]
rtl/mpc_owed.v rtl/mpc_owed.v
rtl/mpc_admission.v rtl/mpc_admission.v
rtl/include/mpc_params.vh rtl/include/mpc_params.vh
formal/admission_formal.sv formal/admission_formal.sv

+incdir+rtl/include
+define+MPC_SVA_TRIM_ZERO=tb_admission.model_bounded
+define+MPC_SVA_BIAS_KEPT=tb_admission.model_bounded
rtl/mpc_owed.v
rtl/mpc_admission.v
dv/sva/mpc_owed_sva.sv
dv/sva/mpc_admission_sva.sv
dv/unit/admission/tb_admission.sv

# Tool bindings. Everything that names the simulator, synthesis, router or
# equivalence checker lives here; the Makefile uses only these variables.

SIM ?= poppy
SYNTH_TOOL ?= gatesyn
PNR_TOOL ?= laypnr
EQUIV_TOOL ?= eqcheck

# $(call sim_run,FILELISTS,TOP,SEED,EXTRA): compile and run one test, exit 1 on $error
sim_run = $(SIM) sim $(foreach f,$(1),-f $(f)) --top $(2) --seed $(3) $(4)

# random initial state of every register in the design under test
sim_random_init = --two-state=random:$(1) --two-state-module mpc_top

# $(call elab_check,FILELIST,TOP): refuse latches, loops, undriven and multiply driven nets
elab_check = $(SYNTH_TOOL) lint --top $(2) --rules chip --no-latches -f $(1)

# $(call synth_run,OUTDIR,FILELIST[,TOP,SDC]): synthesis at the slow corner, reports in OUTDIR
synth_run = TMPDIR=/tmp $(SYNTH_TOOL) tools/synth.tcl $(1) $(2) $(3) $(4) > $(1)/synth.log 2>&1

# $(call pnr_run,CONFIG,OUTDIR): the OpenROAD flow to the final netlist and GDS, log in OUTDIR
pnr_run = cd $(2) && $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath $(1)) WORK_HOME=$(abspath $(2)) \
  OPENROAD_EXE=$$(command -v $(PNR_TOOL)) finish > flow.log 2>&1

# $(call eq_ref,FILELIST,OUTFILE): the RTL as the reference of an equivalence check, macros as boxes
eq_ref = $(SYNTH_TOOL) ref --top mpc_top --lib $(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeregfile_128x64.lib \
  --blackbox fakeregfile_128x64 -D MPC_RAM_MACRO=1 -f $(1) -o $(2) --findings $(2).findings > $(2).log 2>&1

# $(call eq_run,DIR): prove DIR/in/net.v against DIR/in/ref.v; only exit 0 passes
comma := ,
eq_libs = $(addprefix $(FLOW_HOME)/platforms/asap7/lib/NLDM/, \
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz fakeregfile_128x64.lib)
eq_run = sed "s|@LIBERTY@|$(subst ' ','$(comma) ',$(patsubst %,'%',$(eq_libs)))|" tools/eqcheck_job.yaml \
  > $(1)/job.yaml && cd $(1) && $(EQUIV_TOOL) --config job.yaml > run.log 2>&1

# $(call gls_list,NETLIST): the file list of a gate-level run, kit cell models without timing
gls_cells = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
gls_list = printf '%s\n' '-f dv/top.f' '-f dv/gls/gls.f' -nospecify $(gls_cells) $(1)

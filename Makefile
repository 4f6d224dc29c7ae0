include tools/tools.mk

BUILDS := rtl/mpc.f rtl/mpc_no_section2.f rtl/mpc_no_trim.f rtl/mpc_no_log.f
FBS_BUILD := rtl/fbs/mpc_fbs.f
TEST_LISTS ?= $(filter-out dv/tests_long.list,$(wildcard dv/*.list)) $(wildcard dv/unit/*/tests.list) \
  $(wildcard dv/fbs/*.list) $(wildcard dv/fbs/unit/*/tests.list) $(wildcard dv/system/*.list)
ROUTED_NETLIST := build/pnr/results/asap7/mpc_top/base/6_final.v
GLS_TESTS ?= smoke back_to_back trip_droop reset_traffic random_mixed_701 collide_trip_wake ready_kept \
  underrun_flush_discard

.PHONY: all ci lint elab test test-long coverage formal synth synth-fbs pnr eqcheck gls mutants clean

all: ci

# what CI runs on every landing
ci: lint elab test coverage formal mutants

# verilator -Wall and slang on every shipped build
lint:
	@set -e; for f in $(BUILDS); do \
	  echo "lint $$f"; \
	  verilator --lint-only -Wall lint/verilator.vlt -f $$f --top-module mpc_top; \
	  slang -q -f $$f --top mpc_top; \
	done
	@echo "lint $(FBS_BUILD)"
	@verilator --lint-only -Wall lint/verilator.vlt -f $(FBS_BUILD) --top-module mpc_fbs_top
	@slang -q -f $(FBS_BUILD) --top mpc_fbs_top

# synthesis elaboration: no latch, loop, undriven or multiply driven net
elab:
	@set -e; mkdir -p build/elab; for f in $(BUILDS); do \
	  echo "elab $$f"; \
	  $(call elab_check,$$f,mpc_top) > build/elab/$$(basename $$f .f).log 2>&1 || \
	    { cat build/elab/$$(basename $$f .f).log; exit 1; }; \
	  if grep -E "^(Warning|Error)" build/elab/$$(basename $$f .f).log; then exit 1; fi; \
	done
	@echo "elab $(FBS_BUILD)"
	@$(call elab_check,$(FBS_BUILD),mpc_fbs_top) > build/elab/mpc_fbs.log 2>&1 || \
	  { cat build/elab/mpc_fbs.log; exit 1; }
	@if grep -E "^(Warning|Error)" build/elab/mpc_fbs.log; then exit 1; fi

test:
	@python3 dv/check_regs_header.py
	@python3 dv/model/test_models.py
	@FILTER="$(FILTER)" bash tools/run_tests.sh $(TEST_LISTS)

# the random tests with every disturbance at more seeds and longer schedules
test-long:
	@FILTER="$(FILTER)" TEST_OUT=build/test-long bash tools/run_tests.sh dv/tests_long.list

# whole design at the slow corner, worst paths in build/synth/paths.rpt
synth:
	@mkdir -p build/synth
	@$(call synth_run,build/synth,rtl/mpc.f) || { tail -20 build/synth/synth.log; exit 1; }
	@cat build/synth/wns.rpt build/synth/area.rpt

# Monywa-FBS at the slow corner, worst paths in build/fbs/synth/paths.rpt
synth-fbs:
	@mkdir -p build/fbs/synth
	@$(call synth_run,build/fbs/synth,$(FBS_BUILD),mpc_fbs_top,syn/mpc_fbs_top.sdc) || \
	  { tail -20 build/fbs/synth/synth.log; exit 1; }
	@cat build/fbs/synth/wns.rpt build/fbs/synth/area.rpt build/fbs/synth/units.rpt

# place and route of the synthesis netlist at both corners, figures from syn/pnr_report.py
pnr: synth
	@rm -rf build/pnr
	@mkdir -p build/pnr
	@($(call pnr_run,syn/config.mk,build/pnr)) || { tail -20 build/pnr/flow.log; exit 1; }
	@python3 syn/pnr_report.py build/pnr

# synthesis and routed netlists against the RTL, macros compared at their pins
eqcheck:
	@set -e; for pair in synth:build/synth/mpc_top.v route:$(ROUTED_NETLIST); do \
	  name=$${pair%%:*}; netlist=$${pair#*:}; dir=build/eqcheck/$$name; \
	  test -f $$netlist -a -d build/synth/stages || { echo "eqcheck: no $$netlist, run make pnr"; exit 1; }; \
	  rm -rf $$dir; mkdir -p $$dir/in; \
	  cp $$netlist $$dir/in/net.v; cp -al build/synth/stages $$dir/in/st; \
	  $(call eq_ref,rtl/mpc.f,$$dir/in/ref.v) || { tail -5 $$dir/in/ref.v.log; exit 1; }; \
	  echo "eqcheck $$name"; \
	  ($(call eq_run,$$dir)) || { tail -5 $$dir/run.log; exit 1; }; \
	  tail -n 1 $$dir/run.log; \
	done

# routed netlist from an unknown state, without timing, with the RTL beside it (dv/gls)
gls:
	@test -f $(ROUTED_NETLIST) || { echo "gls: no routed netlist, run make pnr"; exit 1; }
	@rm -rf build/gls
	@mkdir -p build/gls
	@sed 's/^module mpc_top\b/module mpc_top_routed/' $(ROUTED_NETLIST) > build/gls/mpc_top_routed.v
	@grep -q '^module mpc_top_routed\b' build/gls/mpc_top_routed.v
	@$(call gls_list,build/gls/mpc_top_routed.v) > build/gls/gls.f
	@for name in $(GLS_TESTS); do \
	  grep "^$$name " dv/tests.list || { echo "gls: no test $$name"; exit 1; }; \
	done | sed 's| dv/top.f | build/gls/gls.f |' > build/gls/tests.list
	@test $$(wc -l < build/gls/tests.list) -eq $(words $(GLS_TESTS))
	@TEST_OUT=build/gls bash tools/run_tests.sh build/gls/tests.list

# line and branch coverage of the RTL over every top-level test, at least 90%
coverage:
	@bash dv/coverage/run.sh

# SymbiYosys proofs of ownership, ordering and bounds
formal:
	@bash formal/run.sh

# one-line faults of the mutant table, each against its own test
mutants:
	@bash dv/mutants/run.sh

clean:
	rm -rf build obj_dir

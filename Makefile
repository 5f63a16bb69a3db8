BUILD ?= build
JOBS ?= $(shell nproc)

TOP := clm_pmc
RTL_F := rtl/clm_pmc.f
BUILDS := large small
PARAMS_large :=
PARAMS_small := -GNUM_HOSTS=4 -GNUM_PORTS=2 -GDEV_AW=38 -GFMAP_ENTRIES=512 -GOWN_ENTRIES=2048
export PARAMS_large PARAMS_small

LINT_BUILDS := $(BUILDS:%=lint-%)
ELAB_BUILDS := $(BUILDS:%=elab-%)
SYNTH_BUILDS := synth-small synth-large

.PHONY: all lint test coverage elab model formal formal-deep eqy mutants mutants-draw format-check synth synth-unit pnr clean
.PHONY: $(LINT_BUILDS) $(ELAB_BUILDS) $(SYNTH_BUILDS)

all: lint test elab

lint: $(LINT_BUILDS)

# a width cast needed in one build can match the width in the other, so useless-cast is off
SLANG_FLAGS := -q -Wextra -Werror -Wno-useless-cast

$(LINT_BUILDS): lint-%:
	verilator --lint-only -Wall rtl/clm_lint.vlt --top-module $(TOP) -f $(RTL_F) $(PARAMS_$*)
	slang $(SLANG_FLAGS) --top $(TOP) -f $(RTL_F) $(PARAMS_$*)

# test builds with coverage, so make coverage reads the runs of make test
test:
	bash scripts/run_tests.sh -o $(BUILD)/test -j $(JOBS) -c

coverage: test
	@rm -rf $(BUILD)/coverage
	@mkdir -p $(BUILD)/coverage
	verilator_coverage --write $(BUILD)/coverage/merged.dat $(BUILD)/test/coverage/*.dat
	verilator_coverage --annotate $(BUILD)/coverage/annotated --annotate-min 1 $(BUILD)/coverage/merged.dat
	python3 scripts/coverage.py $(BUILD)/test $(BUILD)/coverage/merged.dat $(BUILD)/coverage/report.txt

elab: $(ELAB_BUILDS)
	@TMPDIR=/tmp yosys -q -l $(BUILD)/elab/ready_paths.log -c scripts/unit_paths.tcl -- ready && echo "elab: no path from an AR, AW or W payload input to ARREADY or AWREADY"
	@TMPDIR=/tmp yosys -q -l $(BUILD)/elab/unit_paths.log -c scripts/unit_paths.tcl -- units && echo "elab: no path from a unit input to the pull, lookup, operation, done and return grant outputs"

$(ELAB_BUILDS): elab-%:
	@mkdir -p $(BUILD)/elab
	@start=$$(date +%s); \
	TMPDIR=/tmp yosys -q -l $(BUILD)/elab/$*.log \
	  -p 'read_slang --no-proc -f $(RTL_F) --top $(TOP) $(PARAMS_$*); script scripts/elab.ys' && \
	echo "elab $*: no latch, loop, undriven or multiply driven net ($$(( $$(date +%s) - start )) s)"

model:
	@command -v rumur > /dev/null || { echo "model: rumur not found (Debian package rumur)" >&2; exit 1; }
	@test -f model/run.sh || { echo "model: model/run.sh is missing" >&2; exit 1; }
	bash model/run.sh $(BUILD)/model

formal:
	bash formal/run.sh $(BUILD)/formal

# the longer proofs of formal/deep/, outside CI, two tasks at a time with an hour's time-out each
formal-deep:
	FORMAL_JOBS=2 FORMAL_TIMEOUT=3600 bash formal/run.sh $(BUILD)/formal-deep \
	  $(patsubst formal/%,%,$(wildcard formal/deep/*.sby))

# equivalence proofs behind the waivers of deliberate test bugs, outside CI
# EQY_JOBS sets the jobs (two by default), for example make eqy BUILD=... EQY_JOBS=4
eqy:
	bash formal/eqy/run.sh $(BUILD)/eqy

mutants:
	python3 scripts/mutants.py run --out $(BUILD)/mutants -j $(JOBS)

# a table that holds rows takes only added rows, for example make mutants-draw ADD=2
mutants-draw:
	python3 scripts/mutants.py draw --out $(BUILD)/mutants $(if $(ADD),--add $(ADD))

format-check:
	@status=0; \
	for f in $$(find rtl dv -name '*.sv' -o -name '*.svh' | sort); do \
	  msg=$$(verible-verilog-format --verify $$f 2>&1 > /dev/null) && [ -z "$$msg" ] || \
	    { echo "$${msg:-$$f: verible failed}"; status=1; }; \
	done; \
	exit $$status

# yosys abc can hang under a long TMPDIR, and the flow runs its two yosys outputs twice under -j
ORFS = TMPDIR=/tmp $(MAKE) -j1 --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk
# timing runs in OpenSTA on the yosys netlists, in the flow's environment
ORFS_STA = $(ORFS) OPENROAD_CMD='sta -exit' RUN_SCRIPT=$(CURDIR)/syn/sta.tcl RUN_LOG_NAME_STEM=sta run
NETLIST = results/asap7/$(1)/base/1_2_yosys.v
SYNTH_HOME = $(abspath $(BUILD))/syn
SYNTH_UNITS := clm_host_port clm_mem_port clm_mgmt clm_qos clm_extent_map clm_maint clm_pull_net clm_ret_xbar
# the top level times the host port through a timing model of its netlist, so that sixteen
# copies of it are not linked flat
SYNTH_MODELS := clm_host_port
LARGE_UNITS := $(SYNTH_UNITS:%=synth-large-%)
LARGE_NETLISTS = $(SYNTH_HOME)/large/$(call NETLIST,clm_pmc) $(foreach unit, \
  $(filter-out $(SYNTH_MODELS),$(SYNTH_UNITS)),$(SYNTH_HOME)/large/units/$(unit)/$(call NETLIST,$(unit)))
.PHONY: $(LARGE_UNITS)

# a build whose timing fails stops make, so make -k synth runs the other build too
synth: $(SYNTH_BUILDS)

synth-small:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set" >&2; exit 1; }
	$(ORFS) WORK_HOME=$(SYNTH_HOME)/small SYNTH_PARAMS='$(subst =, ,$(PARAMS_small:-G%=%))' \
	  $(SYNTH_HOME)/small/$(call NETLIST,clm_pmc)
	$(ORFS_STA) WORK_HOME=$(SYNTH_HOME)/small SYNTH_NETLISTS=$(SYNTH_HOME)/small/$(call NETLIST,clm_pmc)

# yosys maps every instance on its own, so the large build would take hours in one run. Every
# unit is synthesized alone at full size and the top level links its netlist into every instance.
synth-large: $(LARGE_UNITS)
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set" >&2; exit 1; }
	$(ORFS) WORK_HOME=$(SYNTH_HOME)/large SYNTH_BLACKBOXES='$(SYNTH_UNITS)' \
	  $(SYNTH_HOME)/large/$(call NETLIST,clm_pmc)
	$(ORFS_STA) WORK_HOME=$(SYNTH_HOME)/large SYNTH_MODELS='$(SYNTH_MODELS)' \
	  SYNTH_NETLISTS='$(LARGE_NETLISTS)'

# a model unit's own timing is judged with the top level, so its failure does not stop make here
$(LARGE_UNITS): synth-large-%:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set" >&2; exit 1; }
	$(ORFS) WORK_HOME=$(SYNTH_HOME)/large/units/$* SYNTH_TOP=$* $(SYNTH_HOME)/large/units/$*/$(call NETLIST,$*)
	$(if $(filter $*,$(SYNTH_MODELS)),-$(ORFS_STA) WORK_HOME=$(SYNTH_HOME)/large/units/$* SYNTH_TOP=$* \
	  SYNTH_MODEL=1 SYNTH_NETLISTS=$(SYNTH_HOME)/large/units/$*/$(call NETLIST,$*))

# one unit at its default parameters or at SYNTH_PARAMS, for example make synth-unit UNIT=clm_tracker
synth-unit:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set" >&2; exit 1; }
	@test -n "$(UNIT)" || { echo "synth-unit: name the module with UNIT=" >&2; exit 1; }
	$(ORFS) WORK_HOME=$(SYNTH_HOME)/$(UNIT) SYNTH_TOP=$(UNIT) SYNTH_PARAMS='$(SYNTH_PARAMS)' $(SYNTH_HOME)/$(UNIT)/$(call NETLIST,$(UNIT))
	$(ORFS_STA) WORK_HOME=$(SYNTH_HOME)/$(UNIT) SYNTH_TOP=$(UNIT) \
	  SYNTH_NETLISTS=$(SYNTH_HOME)/$(UNIT)/$(call NETLIST,$(UNIT))

# layout runs outside CI, one flow per unit, for example make -j2 pnr BUILD=...
# The memory port and the host port are past what one flow run holds, so their own blocks are
# laid out instead.
PNR_HOME = $(abspath $(BUILD))/pnr
PNR_MEM_UNITS := clm_tracker clm_mem_port_wr clm_mem_port_ret
PNR_HOST_UNITS := clm_host_rd clm_host_wr clm_host_order clm_host_req clm_host_decode clm_host_lists
PNR_UNITS := clm_maint clm_qos clm_mgmt clm_ret_xbar clm_pull_net clm_extent_map $(PNR_MEM_UNITS) \
  $(PNR_HOST_UNITS)
.PHONY: pnr $(PNR_UNITS:%=pnr-%)

# a unit that misses is judged by pnr_report.py, so the other units still run
pnr: $(PNR_UNITS:%=pnr-%)
	python3 scripts/pnr_report.py $(PNR_HOME) $(PNR_UNITS)

# units past what one flow run can hold on this machine are laid out smaller, qos with two of its
# port arbiters (each at full size) and the others at the small build
PNR_SMALL_PARAMS := $(subst =, ,$(PARAMS_small:-G%=%))
PNR_PARAMS_clm_qos := NUM_PORTS 2
PNR_PARAMS_clm_mgmt := $(PNR_SMALL_PARAMS)
PNR_PARAMS_clm_ret_xbar := $(PNR_SMALL_PARAMS)
PNR_PARAMS_clm_pull_net := $(PNR_SMALL_PARAMS)

# the blocks at the parameters a large-build memory port or host port gives them
PNR_PARAMS_clm_tracker := NUM_HOSTS 16
PNR_PARAMS_clm_mem_port_wr := DEV_AW 42
PNR_PARAMS_clm_mem_port_ret := NUM_HOSTS 16
PNR_PARAMS_clm_host_wr := NUM_PORTS 8
PNR_PARAMS_clm_host_decode := FMAP_ENTRIES 2048
# the request lists synthesize to 79,765 cells with eight memory ports, past one flow run, so they
# are laid out with two, each port's lists at full size
PNR_PARAMS_clm_host_lists := NUM_PORTS 2 DEV_AW 42

# PNR_STEP=synth stops a unit after synthesis, and a later run goes on from there
PNR_STEP ?= finish
$(PNR_UNITS:%=pnr-%): pnr-%:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set" >&2; exit 1; }
	-$(ORFS) WORK_HOME=$(PNR_HOME)/$* SYNTH_TOP=$* SYNTH_PARAMS='$(PNR_PARAMS_$*)' $(PNR_STEP)

# a routed unit timed again after a change of the constraints alone, for example
# make pnr-retime-clm_host_order
.PHONY: $(PNR_UNITS:%=pnr-retime-%)
$(PNR_UNITS:%=pnr-retime-%): pnr-retime-%:
	@test -n "$(FLOW_HOME)" || { echo "pnr-retime: FLOW_HOME is not set" >&2; exit 1; }
	$(ORFS) WORK_HOME=$(PNR_HOME)/$* SYNTH_TOP=$* SYNTH_PARAMS='$(PNR_PARAMS_$*)' \
	  RUN_SCRIPT=$(CURDIR)/syn/pnr_retime.tcl RUN_LOG_NAME_STEM=6_retime run
	python3 scripts/pnr_report.py $(PNR_HOME) $*

# the small build's netlist resets to known control outputs and passes the smoke test
.PHONY: gates
gates:
	@test -n "$(FLOW_HOME)" || { echo "gates: FLOW_HOME is not set" >&2; exit 1; }
	bash syn/gates.sh $(SYNTH_HOME)/small/$(call NETLIST,clm_pmc) $(abspath $(BUILD))/gates

# churn on seeds 1 to REGRESS_SEEDS in both builds, outside make test; a failing seed fails the target
REGRESS_SEEDS ?= 20
.PHONY: regress
regress:
	-bash scripts/run_tests.sh -o $(BUILD)/regress -j $(JOBS) $(BUILDS:%=top:churn:%:1)
	@for build in $(BUILDS); do for seed in $$(seq 1 $(REGRESS_SEEDS)); do echo $$build $$seed; done; done | \
	xargs -P $(JOBS) -L 1 sh -c 'log=$(BUILD)/regress/logs/churn-$$0-$$1.log; \
	  timeout 900 $(BUILD)/regress/top/$$0/sim +test=churn +seed=$$1 +verilator+rand+reset+2 \
	    +verilator+seed+$$1 > $$log 2>&1 && [ $$(grep -cx "PASS churn" $$log) -eq 1 ] && \
	    ! grep -q "%Error" $$log && echo "churn $$0 seed $$1 PASS" || \
	    { echo "churn $$0 seed $$1 FAIL, log $$log"; exit 1; }'

clean:
	rm -rf $(BUILD)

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

.PHONY: all lint test elab model formal mutants mutants-draw format-check clean
.PHONY: $(LINT_BUILDS) $(ELAB_BUILDS)

all: lint test elab

lint: $(LINT_BUILDS)

# a width cast needed in one build can match the width in the other, so useless-cast is off
SLANG_FLAGS := -q -Wextra -Werror -Wno-useless-cast

$(LINT_BUILDS): lint-%:
	verilator --lint-only -Wall rtl/clm_lint.vlt --top-module $(TOP) -f $(RTL_F) $(PARAMS_$*)
	slang $(SLANG_FLAGS) --top $(TOP) -f $(RTL_F) $(PARAMS_$*)

test:
	bash scripts/run_tests.sh -o $(BUILD)/test -j $(JOBS)

elab: $(ELAB_BUILDS)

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

mutants:
	python3 scripts/mutants.py run --out $(BUILD)/mutants -j $(JOBS)

mutants-draw:
	python3 scripts/mutants.py draw --out $(BUILD)/mutants

format-check:
	@status=0; \
	for f in $$(find rtl dv -name '*.sv' -o -name '*.svh' | sort); do \
	  msg=$$(verible-verilog-format --verify $$f 2>&1 > /dev/null) && [ -z "$$msg" ] || \
	    { echo "$${msg:-$$f: verible failed}"; status=1; }; \
	done; \
	exit $$status

clean:
	rm -rf $(BUILD)

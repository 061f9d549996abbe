# Rockledge-SCD build, lint and test targets

SHELL := /bin/bash
BUILD ?= build
VERILATOR ?= verilator
RTL_F := rtl/rk_scd.f
MACROS := dv/macros/fakeregfile_128x64.sv dv/macros/fakeram7_256x32.sv
SEED ?= 1
CORES := $(shell nproc)
JOBS ?= 2
# The top testbench is most of the C++ of make test, so its build gets every core. Every test then
# runs on one core, and the unit builds on two.
TOP_JOBS ?= $(CORES)
TEST_JOBS ?= $(CORES)

VFLAGS := --binary --timing --assert -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style \
          -Wno-MULTIDRIVEN --x-assign unique --x-initial unique
# Verilator joins the C++ files of a build into JOBS groups unless told otherwise. The mutant builds
# take OUTPUT_GROUPS=0, one object per file, so that the compiler cache serves every file that the
# mutant left unchanged.
OUTPUT_GROUPS ?=
VFLAGS += $(if $(OUTPUT_GROUPS),--output-groups $(OUTPUT_GROUPS))
RUNFLAGS := +verilator+rand+reset+2 +verilator+seed+$(SEED)
TEST_TIMEOUT := 3000

# Every test build carries line, branch and user coverage, and every run writes its own data file
# to $(BUILD)/coverage. COVERAGE=0 only serves to time the plain build.
COVERAGE ?= 1
COVERAGE_DIR := $(BUILD)/coverage
ifeq ($(COVERAGE),1)
VFLAGS += --coverage-line --coverage-user
COVER_BIND := dv/cover/rk_cover_pkg.sv dv/cover/rk_cover_bind.sv
endif

# A unit test is dv/unit/<area>/tb_<name>.sv with top module tb_<name>, plus the files listed in
# tb_<name>.f. The top-level testbench dv/top/tb_top.sv is built once and run once per line of
# dv/top/tests.list ("<name> <plusargs>"); lines starting with # are not run.
UNIT_TESTS := $(basename $(notdir $(wildcard dv/unit/*/tb_*.sv)))
TOP_TESTS := $(shell sed -n 's/^\([a-z0-9_]\+\).*/\1/p' dv/top/tests.list 2>/dev/null)
LONG_TESTS := $(shell sed -n 's/^# \([a-z0-9_]\+\) +TEST.*/\1/p' dv/top/tests.list 2>/dev/null)

.PHONY: all lint test elab unit top long threshold residual coverage mutants predecoder-compare build-compare-model first-window-search build-first-window-search clean help build-tb_top $(UNIT_TESTS:%=build-%) $(UNIT_TESTS:%=run-%) $(TOP_TESTS:%=top-%)

all: lint elab test

help:
	@echo "targets: lint elab test coverage unit top long threshold residual mutants predecoder-compare first-window-search formal synth pnr pnr-sta build-<unit test> run-<unit test> top-<top test> clean"

# LINT
lint:
	@./syn/lint.sh $(BUILD)/lint

# ELAB
elab:
	@./syn/elab.sh $(BUILD)/elab

# TESTS
# The top testbench is built first with a job server of its own, because inside the test run's job
# server its C++ would get one or two of the slots. The top tests then take that build. The unit
# tests start first, so that the longest of them do not finish alone after the top tests.
test:
	@rm -rf $(BUILD)/results $(COVERAGE_DIR)
	@$(MAKE) --no-print-directory -j $(TOP_JOBS) build-tb_top || true
	@$(MAKE) --no-print-directory -k -j $(TEST_JOBS) TOP_BUILT=1 unit top || true
	@./dv/summarize.sh $(BUILD)/results dv/known_issues.txt $(UNIT_TESTS) $(TOP_TESTS)

unit: $(UNIT_TESTS:%=run-%)

top: $(TOP_TESTS:%=top-%)

# Residual syndrome and logical parity from the dump that four_patch_d15 writes, checked with NumPy
# The dump of the last make test is taken when that run passed after the last build of the top
# testbench. Otherwise the test runs again, and a testbench is built only when there is none.
RESIDUAL_DUMP := $(BUILD)/tb_top/four_patch_d15.dump

residual:
	@[ "$$(cat $(BUILD)/results/four_patch_d15 2> /dev/null)" = PASS ] \
	  && [ $(RESIDUAL_DUMP) -nt $(BUILD)/tb_top/sim ] \
	  || $(MAKE) --no-print-directory $(if $(wildcard $(BUILD)/tb_top/sim),TOP_BUILT=1) top-four_patch_d15 \
	  || { echo "residual: the dump run failed"; exit 1; }
	@python3 dv/scripts/residual_check.py $(RESIDUAL_DUMP)

# COVERAGE
# Merges the data files of the last make test. Fails on a missing file, a figure under 90% or a
# cover point that was never hit.
coverage:
	@./dv/scripts/coverage.py --data $(COVERAGE_DIR) --exclusions dv/coverage_exclusions.txt \
	  --rtl $(RTL_F) --threshold 90 --known dv/known_issues.txt --results $(BUILD)/results \
	  $(UNIT_TESTS) $(TOP_TESTS)

# Runs kept out of CI for their length
long: $(LONG_TESTS:%=top-%)

# Stratified logical failure rate of use case 3, also kept out of CI. An entry is
# d:first k:last k:experiments[:seed], and every stratum k runs as its own simulation, longest first.
# Half of the experiments are Z-basis and half X-basis memory experiments with a prepared start. The
# strata up to (d - 1)/2 faults count as never failing on the decoder's guarantee and run only to
# back it. The rest go where the weight is, at and just above (d + 1)/2 faults. The strata were
# planned for the measured start, the seed 2 entries after the seed 1 runs. A stratum that runs
# again must take another seed, or it repeats the same experiments. TOP_BUILT=1 takes the testbench
# already built, and the figures come from a build with COVERAGE=0.
THRESHOLD_STRATA ?= 7:4:4:50000 7:5:5:40000 5:3:3:40000 7:4:4:50000:2 7:6:6:27000 5:4:4:25000 \
                    7:7:7:18000 7:8:8:11000 5:5:5:10000 9:5:9:8000:2 7:9:9:5000 5:6:6:5000 \
                    9:4:4:5000:2 7:3:3:5000:2 5:2:2:5000:2 7:10:10:3000 5:7:7:3000 \
                    7:11:16:2000 5:8:8:2000 9:5:12:1000 5:9:10:1000 9:13:22:500 \
                    5:1:2:500 7:1:3:500 9:1:4:500
THRESHOLD_P ?= 0.001

threshold: $(if $(TOP_BUILT),,build-tb_top)
	@rm -f $(BUILD)/tb_top/threshold_d*_k*.log
	@for entry in $(THRESHOLD_STRATA); do \
	  IFS=: read d first last runs seed <<< "$$entry"; \
	  for k in $$(seq $$first $$last); do echo "$$d $$k $$runs $${seed:-1}"; done; \
	done | xargs -P $(JOBS) -L 1 sh -c 'cd $(BUILD)/tb_top && log=threshold_d$$0_k$$1_s$$3.log && \
	  ./sim $(RUNFLAGS) +TEST=threshold +SEED=$$3 +D=$$0 +K=$$1 +EXPERIMENTS=$$2 +SHOW_FAILURES \
	  > $$log 2>&1; grep -q "^TEST PASSED" $$log && r=passed || r=FAILED; \
	  echo "threshold d $$0 k $$1 seed $$3 $$r"'
	@python3 dv/scripts/threshold.py --guarantee --p $(THRESHOLD_P) $(BUILD)/tb_top/threshold_d*_k*.log

# Predecoder on and off over the same streams, kept out of CI. An entry is distance:noise. The top
# testbench runs each seed twice on one patch, with the predecoder and without, and the stream ends
# of the two runs are paired. COMPARE_MODEL=1 runs the reference model alone, which decodes both
# settings in one run and also counts the windows that decode differently with the predecoder.
COMPARE_CONFIGS ?= 7:0.005 7:0.001 9:0.005 9:0.001
COMPARE_SEEDS ?= $(shell seq 1 40)
COMPARE_STREAMS ?= 6
COMPARE_MODEL ?= 0
COMPARE_DIR := $(BUILD)/predecoder_compare
ifeq ($(COMPARE_MODEL),1)
COMPARE_SIM := $(CURDIR)/$(COMPARE_DIR)/sim
COMPARE_RUNS := model
COMPARE_NOTE := reference model alone, the RTL is not simulated
else
COMPARE_SIM := $(CURDIR)/$(BUILD)/tb_top/sim $(RUNFLAGS) +TEST=predecoder_d7
COMPARE_RUNS := on off
COMPARE_NOTE := top testbench, one patch, every window checked against the model
endif

build-compare-model:
	@mkdir -p $(COMPARE_DIR)
	@$(VERILATOR) --binary -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style --top-module predecoder_compare \
	  -Mdir $(COMPARE_DIR) -o sim -f dv/common/common.f dv/unit/predecoder/predecoder_compare.sv \
	  > $(COMPARE_DIR)/build.log 2>&1 || { echo "predecoder-compare: BUILD FAILED"; exit 1; }

# A stream end is compared when both settings ended it without a residual syndrome, a failed window
# or a discard. Every failed window has been checked against the specification's bound in its run,
# and every discard against the failures before it. A discard loses rounds, so its stream end is left
# out and named.
predecoder-compare: $(if $(filter 1,$(COMPARE_MODEL)),build-compare-model,$(if $(TOP_BUILT),,build-tb_top))
	@mkdir -p $(COMPARE_DIR) && rm -f $(COMPARE_DIR)/*.log
	@echo "predecoder-compare: $(COMPARE_NOTE)"
	@for entry in $(COMPARE_CONFIGS); do \
	  IFS=: read d p <<< "$$entry"; \
	  for s in $(COMPARE_SEEDS); do for m in $(COMPARE_RUNS); do echo "$$d $$p $$s $$m"; done; done; \
	done | xargs -P $(JOBS) -L 1 sh -c 'cd $(COMPARE_DIR) && timeout 3000 $(COMPARE_SIM) +DISTANCE=$$0 \
	  +NOISE=$$1 +SEED=$$2 +COMPARE=$$3 +STREAMS=$(COMPARE_STREAMS) > d$$0_p$$1_s$$2_$$3.log 2>&1; true'
	@awk 'FNR == 1 { logs++ } \
	  /^TEST PASSED/ { passed++ } \
	  /ERROR|%Error/ { bad++; print FILENAME ": " $$0 } \
	  /^FIGURE patch .* failed at count/ { print FILENAME ": " $$0 } \
	  /^FIGURE compare d / { key = $$4 " " $$6 " " $$8 " " $$10 " " $$12; config[key] = "d " $$4 " p " $$6; \
	    seen[key, $$14]++; clean[key, $$14] = $$16; flip[key, $$14] = $$18; failed[key, $$14] = $$20; \
	    discarded[key, $$14] = $$22 + 0 } \
	  /^FIGURE .* windows decode differently/ { x += $$2 } \
	  END { for (key in config) { k = config[key]; ends[k]++; \
	      if (seen[key, 1] != 1 || seen[key, 0] != 1) { unpaired++; continue } \
	      if (discarded[key, 1] || discarded[key, 0]) { rd[k]++; \
	        split(key, f, " "); print "left out after a discard: " k " seed " f[3] " stream " f[4] " type " f[5]; continue } \
	      if (failed[key, 1] || failed[key, 0]) { fw[k]++; windows[k] += failed[key, 1] + failed[key, 0]; continue } \
	      if (!clean[key, 1] || !clean[key, 0]) { rs[k]++; continue } \
	      w[k] += flip[key, 1]; o[k] += flip[key, 0]; \
	      a[k] += flip[key, 1] && !flip[key, 0]; r[k] += !flip[key, 1] && flip[key, 0] } \
	    for (k in ends) { printf "%s: %d stream ends, failures %d with and %d without, added %d, removed %d, left out %d with a residual syndrome, %d with a failed window (%d windows) and %d with a discard\n", \
	      k, ends[k], w[k], o[k], a[k], r[k], rs[k], fw[k], windows[k], rd[k]; ta += a[k]; tr += r[k]; tn += ends[k] } \
	    printf "total: %d stream ends, added %d, removed %d, windows decoded differently %d\n", tn, ta, tr, x; \
	    if (passed != logs || bad || unpaired) { print "predecoder-compare: FAILED, " logs - passed " of " logs " runs did not pass, " bad " errors, " unpaired " stream ends without a pair"; exit 1 } \
	    if (ta) { print "predecoder-compare: FAILED, the predecoder adds failures"; exit 1 } }' \
	  $(COMPARE_DIR)/d*.log

# Every fault set of one size in the first rounds of a stream, decoded by the reference model alone
# and closed as a threshold experiment. Kept out of CI. An entry is d:faults:last round, and each
# runs once per type.
SEARCH_SETS ?= 5:1:2 5:2:2 7:2:2 9:2:1 7:3:0
SEARCH_DIR := $(BUILD)/first_window_search

build-first-window-search:
	@mkdir -p $(SEARCH_DIR)
	@$(VERILATOR) --binary -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style --top-module first_window_search \
	  -Mdir $(SEARCH_DIR) -o sim -f dv/common/common.f dv/unit/lane/first_window_search.sv \
	  > $(SEARCH_DIR)/build.log 2>&1 || { echo "first-window-search: BUILD FAILED"; exit 1; }

first-window-search: build-first-window-search
	@rm -f $(SEARCH_DIR)/d*.log
	@for entry in $(SEARCH_SETS); do \
	  IFS=: read d k r <<< "$$entry"; for s in 0 1; do echo "$$d $$k $$r $$s"; done; \
	done | xargs -P $(JOBS) -L 1 sh -c 'cd $(SEARCH_DIR) && ./sim +D=$$0 +K=$$1 +ROUNDS=$$2 +TYPE=$$3 \
	  > d$$0_k$$1_r$$2_t$$3.log 2>&1'
	@cat $(SEARCH_DIR)/d*.log | grep "^FIGURE"
	@! grep -l "ERROR\|%Error" $(SEARCH_DIR)/d*.log || { echo "first-window-search: FAILED"; exit 1; }

define build_cmd
	@mkdir -p $(BUILD)/$(1) $(BUILD)/results $(COVERAGE_DIR)
	@$(VERILATOR) $(VFLAGS) $(if $(filter tb_top,$(1)),-j $(TOP_JOBS) --output-groups $(TOP_JOBS)) --top-module $(1) \
	  -Mdir $(BUILD)/$(1) -o sim -Idv/common -f $(RTL_F) $(MACROS) $$(shell cat $(2)/$(1).f 2>/dev/null) $(COVER_BIND) $(2)/$(1).sv \
	  > $(BUILD)/$(1)/build.log 2>&1 \
	  || { echo "$(1): BUILD FAILED (see $(BUILD)/$(1)/build.log)"; echo FAIL > $(BUILD)/results/$(3); exit 1; }
endef

define run_cmd
	@mkdir -p $(COVERAGE_DIR) && rm -f $(COVERAGE_DIR)/$(3).dat
	@cd $(BUILD)/$(1) && timeout $(TEST_TIMEOUT) ./sim $(RUNFLAGS) $(if $(filter 1,$(COVERAGE)),+verilator+coverage+file+$(abspath $(COVERAGE_DIR))/$(3).dat) $(4) > $(3).log 2>&1; rc=$$$$?; \
	  if [ $$$$rc -eq 0 ] && grep -q "^TEST PASSED" $(3).log && ! grep -q "%Error\|Assertion failed" $(3).log; \
	  then echo PASS > ../results/$(3); echo "$(3): PASS"; \
	  elif [ $$$$rc -eq 124 ]; then echo FAIL > ../results/$(3); echo "$(3): TIME-OUT after $(TEST_TIMEOUT) s (see $(BUILD)/$(1)/$(3).log)"; exit 1; \
	  else echo FAIL > ../results/$(3); echo "$(3): FAIL (see $(BUILD)/$(1)/$(3).log)"; tail -5 $(3).log; exit 1; fi
endef

define unit_rule
build-$(1):
$(call build_cmd,$(1),$(2),$(1))

run-$(1): build-$(1)
$(call run_cmd,$(1),$(2),$(1),)
endef

$(foreach t,$(UNIT_TESTS),$(eval $(call unit_rule,$(t),$(patsubst %/,%,$(dir $(wildcard dv/unit/*/$(t).sv))))))

define top_build_rule
build-tb_top:
$(call build_cmd,tb_top,dv/top,tb_top)
endef

$(eval $(call top_build_rule))

define top_rule
top-$(1): $(if $(TOP_BUILT),,build-tb_top)
$(call run_cmd,tb_top,dv/top,$(1),$(shell sed -n 's/^\(# \)\?$(1) \(.*\)/\2/p' dv/top/tests.list))
endef

$(foreach t,$(TOP_TESTS) $(LONG_TESTS),$(eval $(call top_rule,$(t))))

# MUTANTS
mutants:
	@./dv/mutants/run.sh $(CURDIR)/$(BUILD)/mutants

# FORMAL, SYNTHESIS AND LAYOUT (outside CI)
FORMAL_BUILD := $(BUILD)/formal
include formal/formal.mk
include syn/flow.mk

clean:
	rm -rf $(BUILD)

# Rockledge-SCD build, lint and test targets

SHELL := /bin/bash
BUILD ?= build
VERILATOR ?= verilator
RTL_F := rtl/rk_scd.f
MACROS := dv/macros/fakeregfile_128x64.sv dv/macros/fakeram7_256x32.sv
SEED ?= 1
CORES := $(shell nproc)
JOBS ?= 2
TEST_JOBS ?= $(shell echo $$(( $(CORES) > 3 ? $(CORES) / 2 : 1 )))

VFLAGS := --binary --timing --assert -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style \
          -Wno-MULTIDRIVEN --x-assign unique --x-initial unique
RUNFLAGS := +verilator+rand+reset+2 +verilator+seed+$(SEED)

# A unit test is dv/unit/<area>/tb_<name>.sv with top module tb_<name>, plus the files listed in
# tb_<name>.f. The top-level testbench dv/top/tb_top.sv is built once and run once per line of
# dv/top/tests.list ("<name> <plusargs>"); lines starting with # are not run.
UNIT_TESTS := $(basename $(notdir $(wildcard dv/unit/*/tb_*.sv)))
TOP_TESTS := $(shell sed -n 's/^\([a-z0-9_]\+\).*/\1/p' dv/top/tests.list 2>/dev/null)
LONG_TESTS := $(shell sed -n 's/^# \([a-z0-9_]\+\) +TEST.*/\1/p' dv/top/tests.list 2>/dev/null)

.PHONY: all lint test elab unit top long threshold residual mutants clean help build-tb_top $(UNIT_TESTS:%=run-%) $(TOP_TESTS:%=top-%)

all: lint elab test

help:
	@echo "targets: lint elab test unit top long threshold residual mutants formal synth pnr run-<unit test> top-<top test> clean"

# LINT
lint:
	@./syn/lint.sh $(BUILD)/lint

# ELAB
elab:
	@./syn/elab.sh $(BUILD)/elab

# TESTS
test:
	@rm -rf $(BUILD)/results
	@$(MAKE) --no-print-directory -k -j $(TEST_JOBS) unit top || true
	@./dv/summarize.sh $(BUILD)/results dv/known_issues.txt $(UNIT_TESTS) $(TOP_TESTS)

unit: $(UNIT_TESTS:%=run-%)

top: $(TOP_TESTS:%=top-%)

# Residual syndrome and logical parity from a dump of the four-patch run, checked with NumPy
residual: top-four_patch_d15
	@cd $(BUILD)/tb_top && ./sim $(RUNFLAGS) +TEST=four_patch_d15 +SEED=5 +DUMP=four_patch_d15.dump > residual_run.log 2>&1
	@python3 dv/scripts/residual_check.py $(BUILD)/tb_top/four_patch_d15.dump

# Runs kept out of CI for their length
long: $(LONG_TESTS:%=top-%)

# Stratified logical failure rate of use case 3, also kept out of CI. An entry is
# d:first k:last k:experiments, and every stratum k runs as its own simulation. The d = 7 strata
# below 11 faults have seen no failure, so they set the upper bound and get experiments in
# proportion to the square root of their weight. At d = 5 the failures come from 3 to 5 faults.
THRESHOLD_STRATA ?= 7:1:1:3660 7:2:2:4496 7:3:3:4512 7:4:4:3920 7:5:5:3044 7:6:6:2160 \
                    7:7:7:1416 7:8:8:868 7:9:9:504 7:10:16:280 \
                    5:1:1:400 5:2:2:800 5:3:5:3000 5:6:6:1000 5:7:7:600 5:8:10:400 \
                    9:1:12:200 9:13:22:100
THRESHOLD_P ?= 0.001

threshold: build-tb_top
	@rm -f $(BUILD)/tb_top/threshold_d*_k*.log
	@for entry in $(THRESHOLD_STRATA); do \
	  IFS=: read d first last runs <<< "$$entry"; \
	  for k in $$(seq $$first $$last); do echo "$$d $$k $$runs"; done; \
	done | xargs -P $(JOBS) -L 1 sh -c 'cd $(BUILD)/tb_top && \
	  ./sim $(RUNFLAGS) +TEST=threshold +SEED=1 +D=$$0 +K=$$1 +EXPERIMENTS=$$2 \
	  > threshold_d$$0_k$$1.log 2>&1; grep -q "^TEST PASSED" threshold_d$$0_k$$1.log && r=passed || r=FAILED; \
	  echo "threshold d $$0 k $$1 $$r"'
	@python3 dv/scripts/threshold.py --p $(THRESHOLD_P) $(BUILD)/tb_top/threshold_d*_k*.log

define build_cmd
	@mkdir -p $(BUILD)/$(1) $(BUILD)/results
	@$(VERILATOR) $(VFLAGS) --top-module $(1) -Mdir $(BUILD)/$(1) -o sim -Idv/common \
	  -f $(RTL_F) $(MACROS) $$(shell cat $(2)/$(1).f 2>/dev/null) $(2)/$(1).sv \
	  > $(BUILD)/$(1)/build.log 2>&1 \
	  || { echo "$(1): BUILD FAILED (see $(BUILD)/$(1)/build.log)"; echo FAIL > $(BUILD)/results/$(3); exit 1; }
endef

define run_cmd
	@cd $(BUILD)/$(1) && timeout 3000 ./sim $(RUNFLAGS) $(4) > $(3).log 2>&1; rc=$$$$?; \
	  if [ $$$$rc -eq 0 ] && grep -q "^TEST PASSED" $(3).log && ! grep -q "%Error\|Assertion failed" $(3).log; \
	  then echo PASS > ../results/$(3); echo "$(3): PASS"; \
	  else echo FAIL > ../results/$(3); echo "$(3): FAIL (see $(BUILD)/$(1)/$(3).log)"; tail -5 $(3).log; exit 1; fi
endef

define unit_rule
run-$(1):
$(call build_cmd,$(1),$(2),$(1))
$(call run_cmd,$(1),$(2),$(1),)
endef

$(foreach t,$(UNIT_TESTS),$(eval $(call unit_rule,$(t),$(patsubst %/,%,$(dir $(wildcard dv/unit/*/$(t).sv))))))

define top_build_rule
build-tb_top:
$(call build_cmd,tb_top,dv/top,tb_top)
endef

$(eval $(call top_build_rule))

define top_rule
top-$(1): build-tb_top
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

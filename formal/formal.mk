# FORMAL
# A proof passes only when sby returns 0, so a failed, undecided, timed-out or broken proof fails
# the target. The same properties also run as concurrent assertions in a Verilator simulation of
# each harness. Tasks run FORMAL_JOBS at a time, one per core unless given, longest first.
FORMAL_BUILD ?= build_formal
FORMAL_JOBS ?= $(shell nproc)
VERILATOR ?= verilator

# TASKS PER PROOF
FORMAL_TASKS_window_order := one_patch two_patches cover
FORMAL_TASKS_uf_merge := three_rounds one_round cover
FORMAL_TASKS_ingress := prove cover
FORMAL_TASKS_predecoder := four_slots full_array cover
FORMAL_PROOFS := window_order uf_merge ingress predecoder
FORMAL_SIMS := window_order uf_merge ingress predecoder

FORMAL_TASKS := $(foreach proof,$(FORMAL_PROOFS),$(FORMAL_TASKS_$(proof):%=$(proof).%))
FORMAL_RESULTS := $(FORMAL_TASKS) $(FORMAL_SIMS:%=%.sim)

# The longest tasks start first, so that the last free slot does not wait on one of them
FORMAL_LONG := window_order.one_patch uf_merge.one_round window_order.two_patches window_order.cover \
               ingress.cover uf_merge.three_rounds ingress.prove predecoder.full_array predecoder.four_slots
FORMAL_ORDER := $(addprefix formal-,$(FORMAL_LONG) $(filter-out $(FORMAL_LONG),$(FORMAL_RESULTS)))

.PHONY: formal formal-sim $(FORMAL_TASKS:%=formal-%) $(FORMAL_SIMS:%=formal-%.sim) \
        $(FORMAL_SIMS:%=formal-sim-%)

formal:
	@rm -rf $(FORMAL_BUILD)/results
	@start=$$(date +%s); \
	  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -k -j$(FORMAL_JOBS) \
	    $(FORMAL_ORDER) || true; \
	  echo "formal: $(FORMAL_JOBS) jobs, $$(( $$(date +%s) - start )) s in all"
	@status=0; for name in $(FORMAL_RESULTS); do \
	  result=$$(cat $(FORMAL_BUILD)/results/$$name 2>/dev/null || echo MISSING); \
	  seconds=$$(cat $(FORMAL_BUILD)/results/$$name.time 2>/dev/null || echo -); \
	  printf '%-28s %-8s %6s s\n' "$$name" "$$result" "$$seconds"; \
	  [ "$$result" = PASS ] || status=1; \
	done; exit $$status

formal-sim: $(FORMAL_SIMS:%=formal-%.sim)

# PROOFS
define formal_rule
formal-$(1).$(2):
	@mkdir -p $(FORMAL_BUILD)/results
	@echo ERROR > $(FORMAL_BUILD)/results/$(1).$(2)
	@start=$$$$(date +%s); \
	  if sby -f formal/$(1)/$(1).sby -d $(FORMAL_BUILD)/$(1)_$(2) $(2) \
	    > $(FORMAL_BUILD)/$(1)_$(2).log 2>&1; then result=PASS; \
	  else result=$$$$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' $(FORMAL_BUILD)/$(1)_$(2).log); fi; \
	  result=$$$${result:-ERROR}; \
	  echo "$$$$result" > $(FORMAL_BUILD)/results/$(1).$(2); \
	  echo "$$$$(( $$$$(date +%s) - start ))" > $(FORMAL_BUILD)/results/$(1).$(2).time; \
	  echo "formal $(1) $(2): $$$$result in $$$$(cat $(FORMAL_BUILD)/results/$(1).$(2).time) s"; \
	  [ "$$$$result" = PASS ]
endef

$(foreach task,$(FORMAL_TASKS),$(eval $(call formal_rule,$(word 1,$(subst ., ,$(task))),$(word 2,$(subst ., ,$(task))))))

# SIMULATION OF THE SAME PROPERTIES
FORMAL_SIM_FLAGS := --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
                    -Wno-MULTIDRIVEN --x-assign unique --x-initial unique
FORMAL_SIM_FILES_window_order := rtl/pkg/rk_pkg.sv rtl/common/rk_fifo.sv rtl/lib/rk_sram_1r1w.sv \
    dv/macros/fakeregfile_128x64.sv rtl/window/rk_window_pkg.sv rtl/window/rk_window_jobs.sv \
    rtl/window/rk_window_loader.sv rtl/window/rk_window_commit.sv rtl/window/rk_window_intake.sv \
    rtl/window/rk_window_manager.sv
FORMAL_SIM_FILES_uf_merge := rtl/pkg/rk_pkg.sv rtl/pkg/rk_lattice_pkg.sv rtl/lane/rk_uf_tracker.sv
FORMAL_SIM_FILES_predecoder := rtl/pkg/rk_pkg.sv rtl/pkg/rk_lattice_pkg.sv \
    rtl/predecoder/rk_predecoder_array.sv
FORMAL_SIM_FILES_ingress := rtl/pkg/rk_pkg.sv rtl/pkg/rk_lattice_pkg.sv rtl/common/rk_fifo.sv \
    rtl/lib/rk_sram_1r1w.sv dv/macros/fakeregfile_128x64.sv rtl/ingress/rk_ingress.sv

define formal_sim_rule
formal-sim-$(1): formal-$(1).sim

formal-$(1).sim:
	@mkdir -p $(FORMAL_BUILD)/sim_$(1) $(FORMAL_BUILD)/results
	@echo FAIL > $(FORMAL_BUILD)/results/$(1).sim
	@echo $$$$(date +%s) > $(FORMAL_BUILD)/sim_$(1)/start
	@$(VERILATOR) $(FORMAL_SIM_FLAGS) --top-module $(1)_sim -Mdir $(FORMAL_BUILD)/sim_$(1) -o sim \
	  $(FORMAL_SIM_FILES_$(1)) formal/$(1)/$(1)_harness.sv formal/$(1)/$(1)_sim.sv \
	  > $(FORMAL_BUILD)/sim_$(1)/build.log 2>&1 \
	  || { echo "formal-sim $(1): BUILD FAILED (see $(FORMAL_BUILD)/sim_$(1)/build.log)"; exit 1; }
	@cd $(FORMAL_BUILD)/sim_$(1) && ./sim +verilator+rand+reset+2 +verilator+seed+1 > run.log 2>&1; \
	  rc=$$$$?; \
	  echo "$$$$(( $$$$(date +%s) - $$$$(cat start) ))" > ../results/$(1).sim.time; \
	  if [ $$$$rc -eq 0 ] && grep -q "^TEST PASSED" run.log && ! grep -q "%Error\|Assertion failed" run.log; \
	  then echo PASS > ../results/$(1).sim; echo "formal-sim $(1): PASS"; \
	  else echo "formal-sim $(1): FAIL (see $(FORMAL_BUILD)/sim_$(1)/run.log)"; tail -5 run.log; exit 1; fi
endef

$(foreach sim,$(FORMAL_SIMS),$(eval $(call formal_sim_rule,$(sim))))

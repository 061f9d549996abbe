# SYNTHESIS AND LAYOUT
FLOW_HOME ?= /opt/orfs/flow
FLOW_CONFIG := $(CURDIR)/syn/flow/config.mk
ORFS := $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(FLOW_CONFIG)
SYNTH_HOME := $(abspath $(BUILD))/synth
PNR_HOME := $(abspath $(BUILD))/pnr
SYNTH_VARS := $(SYNTH_HOME)/objects/asap7/rk_scd_top/base/vars.tcl
SYNTH_UNITS := $(SYNTH_HOME)/reports/asap7/rk_scd_top/base/synth_units.txt
PNR_UNITS ?= rk_ingress rk_defect_compressor rk_window_manager rk_predecoder rk_lane_backend \
             rk_pauli_frame rk_weight_config rk_host_regs rk_power_ctrl
RK_POWER_VCD ?=
RK_POWER_SCOPE ?= tb_top/dut
STA := FLOW_HOME=$(FLOW_HOME) sta -no_splash -exit syn/flow/sta.tcl

# Gate-level runs take the netlist of the last make synth.
GLS_HOME := $(abspath $(BUILD))/gls
GLS_NETLIST := $(SYNTH_HOME)/results/asap7/rk_scd_top/base/1_2_yosys.v
CELL_VERILOG := $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v))
RTL_PKGS := $(filter rtl/pkg/%,$(shell cat $(RTL_F)))
GLS_TEST ?= gap_late_short
GLS_QUIET_TEST ?= four_patch_d15
GLS_TIMEOUT ?= 7200

# The netlist build carries no coverage, whatever COVERAGE says. It takes our own models of the flop
# and the clock gate, because the installed UDP flops cost Verilator several triggers per flop. The
# C++ of the model is compiled file by file at -O0, because -Os on a few concatenated files was far
# too slow for a netlist of this size, and the build must fit beside other work on a shared machine.
# Verilator skips the build when its sources and options are unchanged (--skip-identical), so the
# power targets reuse the netlist build of gls-top. The job count is fixed and low, so that a later
# target with another JOBS finds the build up to date and the build keeps to its share of memory.
# The cell and macro models are left out of the trace (dv/gls/gls_trace.vlt), so the VCD of the
# netlist carries its nets only, which is all the power step needs. Yosys names most nets with a leading underscore, which
# Verilator leaves out of the VCD unless told.
GLS_JOBS ?= 2
GLS_VFLAGS := $(filter-out --coverage-line --coverage-user -j $(JOBS),$(VFLAGS)) -j $(GLS_JOBS) \
              -Wno-SPECIFYIGN --trace-underscore --output-groups 0 --skip-identical \
              -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O1"
GLS_CELLS := $(filter-out %_SEQ_RVT_TT_220101.v,$(CELL_VERILOG)) dv/gls/asap7_seq_cells.sv

# The testbench clock period is 10 ns and the VCD ticks are 10 ps. The ticks are rewritten as 2.604 ps
# so that one testbench cycle lasts the SDC period of 2,604 ps, because report_power takes toggle
# rates per second of simulated time. sta.tcl fails the run if the two periods differ by over 0.1%.
GLS_VCD_TICK := 10ps
GLS_VCD_SCALED_TICK := 2.604ps

.PHONY: synth synth-units pnr pnr-sta gls gls-reset gls-build gls-top power power-quiet

synth:
	@mkdir -p $(SYNTH_HOME)
	@start=$$(date +%s); \
	  $(ORFS) RK_ROOT=$(CURDIR) WORK_HOME=$(SYNTH_HOME) DESIGN_NAME=rk_scd_top synth vars \
	    > $(SYNTH_HOME)/orfs.log 2>&1 \
	    || { echo "synth: FAILED (see $(SYNTH_HOME)/orfs.log)"; \
	         tail -20 $(SYNTH_HOME)/orfs.log; exit 1; }; \
	  echo "synth: yosys finished in $$(( $$(date +%s) - start )) s"
	@RK_STAGE=synth RK_VARS=$(SYNTH_VARS) RK_POWER_VCD=$(RK_POWER_VCD) \
	  RK_POWER_SCOPE=$(RK_POWER_SCOPE) $(STA) > $(SYNTH_HOME)/sta.log 2>&1 \
	  || { echo "synth: STA FAILED (see $(SYNTH_HOME)/sta.log)"; exit 1; }
	@sed -n '/^design /,/^Startpoint/p' $(SYNTH_HOME)/sta.log | sed '$$d'
	@$(MAKE) --no-print-directory synth-units

# Cells and area per unit, from a second mapping of the last make synth with hierarchy kept
synth-units:
	@FLOW_HOME=$(FLOW_HOME) RK_VARS=$(SYNTH_VARS) yosys -c syn/flow/unit_stat.tcl > $(SYNTH_HOME)/units.log 2>&1 \
	  || { echo "synth: unit table FAILED (see $(SYNTH_HOME)/units.log)"; exit 1; }
	@cat $(SYNTH_UNITS)

# Signoff STA of one routed unit in the loops below, $(1) log and $(2) extra settings
sta_routed = RK_STAGE=route $(2) RK_VARS=$(PNR_HOME)/objects/asap7/$$unit/base/vars.tcl $(STA) > $(1) 2>&1 || status=1; \
  sed -n '/^design /,/^Startpoint/p' $(1) | sed '$$d'; \
  grep -q "^timing: MET" $(1) || status=1

# Layout runs for hours and works on its own copy of the sources. The copy keeps their times, so
# that a second call with unchanged sources takes the flow up from its last finished step.
pnr:
	@rm -rf $(PNR_HOME)/src
	@mkdir -p $(PNR_HOME)/src/syn
	@cp -rp rtl $(PNR_HOME)/src/
	@cp -p syn/constraints.sdc $(PNR_HOME)/src/syn/
	@status=0; \
	for unit in $(PNR_UNITS); do \
	  start=$$(date +%s); \
	  log=$(PNR_HOME)/$$unit.log; \
	  if ! $(ORFS) RK_ROOT=$(PNR_HOME)/src WORK_HOME=$(PNR_HOME) DESIGN_NAME=$$unit \
	      finish vars > $$log 2>&1; then \
	    echo "pnr: $$unit FAILED in the flow (see $$log)"; status=1; continue; \
	  fi; \
	  echo "pnr: $$unit routed in $$(( $$(date +%s) - start )) s"; \
	  metrics=$(PNR_HOME)/logs/asap7/$$unit/base; \
	  drc_count=$$(sed -n 's/.*"detailedroute__route__drc_errors": \([0-9]*\).*/\1/p' $$metrics/5_2_route.json); \
	  util=$$(sed -n 's/.*"finish__design__instance__utilization": \([0-9.]*\).*/\1/p' $$metrics/6_report.json); \
	  if [ -z "$$drc_count" ] || [ -z "$$util" ]; then \
	    echo "pnr: $$unit has no router DRC count or utilization in $$metrics"; status=1; \
	  else echo "router DRC $$drc_count, utilization $$util"; fi; \
	  if [ "$$drc_count" != 0 ]; then \
	    echo "pnr: $$unit has router DRC violations (see $(PNR_HOME)/reports/asap7/$$unit/base/5_route_drc.rpt)"; \
	    status=1; \
	  fi; \
	  $(call sta_routed,$(PNR_HOME)/$$unit.sta.log); \
	done; \
	$(MAKE) --no-print-directory gls power power-quiet || status=1; \
	exit $$status

# The signoff STA of routed units again, against the SDC of the working tree. A port budget that
# moves between two units changes the constraints of a unit that is already routed.
pnr-sta:
	@status=0; \
	for unit in $(PNR_UNITS); do \
	  $(call sta_routed,$(PNR_HOME)/$$unit.sta_current.log,RK_SDC=$(CURDIR)/syn/constraints.sdc); \
	done; \
	exit $$status

# GATE-LEVEL SIMULATION
gls: gls-reset gls-top

define gls_inputs
@test -f $(GLS_NETLIST) || { echo "$(1): FAILED, no netlist, run make synth first"; exit 1; }
@test -n "$(CELL_VERILOG)" || { echo "$(1): FAILED, no ASAP7 cell Verilog under $(FLOW_HOME)"; exit 1; }
endef

# Reset from X in Icarus. Flops and macro words start at X.
gls-reset:
	$(call gls_inputs,gls-reset)
	@mkdir -p $(GLS_HOME)/reset
	@iverilog -g2012 -DRK_GATE_LEVEL -s tb_gls_reset -o $(GLS_HOME)/reset/sim $(RTL_PKGS) \
	  $(CELL_VERILOG) $(MACROS) $(GLS_NETLIST) dv/gls/tb_gls_reset.sv > $(GLS_HOME)/reset/build.log 2>&1 \
	  || { echo "gls-reset: BUILD FAILED (see $(GLS_HOME)/reset/build.log)"; exit 1; }
	@start=$$(date +%s); \
	  cd $(GLS_HOME)/reset && timeout $(GLS_TIMEOUT) /usr/bin/time -f "memory %M kB" vvp -n sim > run.log 2>&1; \
	  rc=$$?; grep "^FIGURE\|^STATUS\|^memory" run.log; \
	  if [ $$rc -eq 0 ] && grep -q "^TEST PASSED" run.log; then \
	    echo "gls-reset: PASS in $$(( $$(date +%s) - start )) s"; \
	  else echo "gls-reset: FAIL (see $(GLS_HOME)/reset/run.log)"; grep ERROR run.log | head -20; exit 1; fi

# The top-level testbench on the netlist, in Verilator, with the activity dumped from the start of
# the test. Under RK_GATE_LEVEL a check that reads inside the design fails its test instead of
# being compiled, so the netlist build drops no check silently.
gls-build:
	$(call gls_inputs,gls-build)
	@mkdir -p $(GLS_HOME)/tb_top
	@start=$$(date +%s); \
	  /usr/bin/time -f "gls-build: memory %M kB" $(VERILATOR) $(GLS_VFLAGS) --trace -DRK_GATE_LEVEL \
	  --top-module tb_top -Mdir $(GLS_HOME)/tb_top -o sim -Idv/common dv/gls/gls_trace.vlt $(RTL_PKGS) $(GLS_CELLS) \
	  $(MACROS) $(GLS_NETLIST) $$(cat dv/top/tb_top.f) dv/top/tb_top.sv dv/gls/tb_gls_dump.sv \
	  > $(GLS_HOME)/tb_top/build.log 2>&1 \
	  || { echo "gls-build: BUILD FAILED (see $(GLS_HOME)/tb_top/build.log)"; exit 1; }; \
	  tail -1 $(GLS_HOME)/tb_top/build.log; \
	  echo "gls-build: built in $$(( $$(date +%s) - start )) s"

# $(1) test, $(2) VCD. The simulator writes the VCD into a pipe that rescales and compresses it.
define gls_run
@cd $(GLS_HOME)/tb_top && start=$$(date +%s); \
  set -o pipefail; \
  timeout $(GLS_TIMEOUT) /usr/bin/time -f "memory %M kB" ./sim $(RUNFLAGS) \
    $(shell sed -n 's/^$(1) \(.*\)/\1/p' dv/top/tests.list) +VCD=/dev/fd/3 3>&1 > $(1).log 2>&1 \
    | sed '1,/^\$$enddefinitions/s/^\$$timescale $(GLS_VCD_TICK) \$$end$$/$$timescale $(GLS_VCD_SCALED_TICK) $$end/' \
    | gzip -1 > $(2); rc=$$?; \
  grep "^FIGURE\|^VCD\|^memory" $(1).log; \
  if [ $$rc -eq 0 ] && grep -q "^TEST PASSED" $(1).log && ! grep -q "%Error\|Assertion failed" $(1).log; \
  then echo "gls-top: $(1) PASS on the netlist in $$(( $$(date +%s) - start )) s"; \
  else echo "gls-top: $(1) FAIL on the netlist (see $(GLS_HOME)/tb_top/$(1).log)"; tail -5 $(1).log; exit 1; fi
endef

gls-top: gls-build
	$(call gls_run,$(GLS_TEST),$(GLS_TEST).vcd.gz)

# POWER
# $(1) test, $(2) log
define power_run
@test -s $(GLS_HOME)/tb_top/$(1).vcd.gz || { echo "power: FAILED, no VCD of $(1)"; exit 1; }
@RK_STAGE=synth RK_VARS=$(SYNTH_VARS) RK_POWER_VCD=$(GLS_HOME)/tb_top/$(1).vcd.gz \
  RK_POWER_SCOPE=$(RK_POWER_SCOPE) RK_POWER_ONLY=1 $(STA) > $(2) 2>&1 \
  || { echo "power: FAILED (see $(2))"; grep "^power" $(2); exit 1; }
@sed -n '/^Group/,/^Total/p' $(2); grep "^power" $(2)
endef

power: gls-top
	$(call power_run,$(GLS_TEST),$(GLS_HOME)/power.log)

# Quiet chip, four d = 15 patches at p = 0.1%
power-quiet: gls-build
	$(call gls_run,$(GLS_QUIET_TEST),$(GLS_QUIET_TEST).vcd.gz)
	$(call power_run,$(GLS_QUIET_TEST),$(GLS_HOME)/power_quiet.log)

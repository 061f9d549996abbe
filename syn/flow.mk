# SYNTHESIS AND LAYOUT
FLOW_HOME ?= /opt/orfs/flow
FLOW_CONFIG := $(CURDIR)/syn/flow/config.mk
ORFS := $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(FLOW_CONFIG)
SYNTH_HOME := $(abspath $(BUILD))/synth
PNR_HOME := $(abspath $(BUILD))/pnr
SYNTH_VARS := $(SYNTH_HOME)/objects/asap7/rk_scd_top/base/vars.tcl
SYNTH_UNITS := $(SYNTH_HOME)/reports/asap7/rk_scd_top/base/synth_units.txt
PNR_UNITS ?= rk_ingress rk_defect_compressor rk_window_manager rk_decode_lane rk_pauli_frame \
             rk_weight_config rk_host_regs rk_power_ctrl
RK_POWER_VCD ?=
RK_POWER_SCOPE ?= tb_top/dut
STA := FLOW_HOME=$(FLOW_HOME) sta -no_splash -exit syn/flow/sta.tcl

.PHONY: synth synth-units pnr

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

# Layout runs for hours and works on its own copy of the sources.
pnr:
	@rm -rf $(PNR_HOME)/src
	@mkdir -p $(PNR_HOME)/src/syn
	@cp -r rtl $(PNR_HOME)/src/
	@cp syn/constraints.sdc $(PNR_HOME)/src/syn/
	@status=0; \
	for unit in $(PNR_UNITS); do \
	  start=$$(date +%s); \
	  log=$(PNR_HOME)/$$unit.log; \
	  if ! $(ORFS) RK_ROOT=$(PNR_HOME)/src WORK_HOME=$(PNR_HOME) DESIGN_NAME=$$unit \
	      finish vars > $$log 2>&1; then \
	    echo "pnr: $$unit FAILED in the flow (see $$log)"; status=1; continue; \
	  fi; \
	  echo "pnr: $$unit routed in $$(( $$(date +%s) - start )) s"; \
	  drc=$(PNR_HOME)/reports/asap7/$$unit/base/5_route_drc.rpt; \
	  if [ -s $$drc ]; then echo "pnr: $$unit has router DRC violations (see $$drc)"; status=1; fi; \
	  RK_STAGE=route RK_VARS=$(PNR_HOME)/objects/asap7/$$unit/base/vars.tcl \
	    $(STA) > $(PNR_HOME)/$$unit.sta.log 2>&1 || status=1; \
	  sed -n '/^design /,/^Startpoint/p' $(PNR_HOME)/$$unit.sta.log | sed '$$d'; \
	  grep -q "^timing: MET" $(PNR_HOME)/$$unit.sta.log || status=1; \
	done; \
	if [ -z "$(RK_POWER_VCD)" ]; then \
	  echo "pnr: power FAILED, RK_POWER_VCD names no VCD"; status=1; \
	elif [ ! -f $(SYNTH_VARS) ]; then \
	  echo "pnr: power FAILED, run make synth first"; status=1; \
	else \
	  RK_STAGE=synth RK_VARS=$(SYNTH_VARS) RK_POWER_VCD=$(RK_POWER_VCD) \
	    RK_POWER_SCOPE=$(RK_POWER_SCOPE) $(STA) > $(PNR_HOME)/power.log 2>&1 || status=1; \
	  sed -n '/^Group/,/^Total/p' $(PNR_HOME)/power.log; \
	fi; \
	exit $$status

# Synthesis and static timing of the full design

SYN_TOP       ?= olt_top
SYN_FILELIST  ?= rtl/olt.f
SYN_OUT       ?= $(BUILD)/syn
SYN_PERIOD_PS ?= 2083
SYN_PARAMS    ?=
SYN_DEFINES   ?=
SYN_KEEP      ?= olt_regs olt_time olt_dfe olt_codemem olt_ctx olt_lane olt_ctx_shared olt_loop \
                 olt_loop_engine olt_loop_disc olt_lock_cn0 olt_loop_filter olt_cordic olt_dma olt_acq \
                 olt_acqbuf olt_peak olt_acq_cells olt_acq_feed olt_acq_chain olt_acq_control
SYN_FLOP_ARRAYS ?= ^olt_(bank_ram|acq_chain)[$$]|[.]u_lane[.]
SYN_MEMORY_MAX_BITS ?= 4096
SYN_MAX_FANOUT ?= 16
SYN_MAX_TRANSITION_PS ?= 320
SYN_DONT_USE  ?= *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
FLOW_HOME     ?= /opt/orfs/flow
ASAP7_LIB     ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_LEF     ?= $(FLOW_HOME)/platforms/asap7/lef
OPENROAD      ?= openroad
TIME          ?= /usr/bin/time

SYN_ENV = SYN_TOP=$(SYN_TOP) SYN_FILELIST=$(SYN_FILELIST) SYN_OUT=$(SYN_OUT) SYN_LIBDIR=$(SYN_OUT)/lib \
  SYN_PARAMS="$(SYN_PARAMS)" SYN_DEFINES="$(SYN_DEFINES)" \
  SYN_LEFDIR=$(ASAP7_LEF) SYN_PERIOD_PS=$(SYN_PERIOD_PS) SYN_KEEP="$(SYN_KEEP)" \
  SYN_FLOP_ARRAYS="$(SYN_FLOP_ARRAYS)" SYN_MEMORY_MAX_BITS=$(SYN_MEMORY_MAX_BITS) \
  SYN_MAX_FANOUT=$(SYN_MAX_FANOUT) SYN_MAX_TRANSITION_PS=$(SYN_MAX_TRANSITION_PS) \
  SYN_DONT_USE="$(SYN_DONT_USE)" TMPDIR=/tmp

.PHONY: synth

$(SYN_OUT)/lib/.done:
	@mkdir -p $(SYN_OUT)/lib
	@echo "synth: preparing ASAP7 slow-corner libraries"
	@test -d $(ASAP7_LIB) || { echo "synth: ASAP7 libraries not found in $(ASAP7_LIB)" >&2; exit 1; }
	@for f in $(ASAP7_LIB)/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE,SEQ}_RVT_SS_nldm_2*.lib*; do \
	  b=$$(basename $$f .gz); \
	  case $$f in *.gz) gunzip -c $$f > $(SYN_OUT)/lib/$$b ;; *) cp $$f $(SYN_OUT)/lib/$$b ;; esac; \
	done
	@cp $(ASAP7_LIB)/fakeram7_*.lib $(ASAP7_LIB)/fakeregfile_*.lib $(SYN_OUT)/lib/
	@touch $(SYN_OUT)/lib/.done

synth: $(SYN_OUT)/lib/.done
	@echo "synth: yosys on $(SYN_TOP)"
	@$(SYN_ENV) $(TIME) -f "%e %M" -o $(SYN_OUT)/yosys.time \
	  $(YOSYS) -q -l $(SYN_OUT)/yosys.log -c syn/synth.ys.tcl
	@echo "synth: openroad buffering and static timing at the slow corner"
	@$(SYN_ENV) $(TIME) -f "%e %M" -o $(SYN_OUT)/sta.time \
	  $(OPENROAD) -no_init -no_splash -exit syn/sta.tcl > $(SYN_OUT)/sta.log 2>&1 \
	  || { tail -20 $(SYN_OUT)/sta.log; exit 1; }
	@grep "^sta:" $(SYN_OUT)/sta.log
	@python3 syn/report.py $(SYN_OUT) $(SYN_TOP)

# Port delays of one partition from syn/pnr/constraint.sdc, timed on the netlist that make synth
# left for the same SYN_TOP and SYN_OUT
.PHONY: ports

ports: $(SYN_OUT)/lib/.done
	@test -f $(SYN_OUT)/$(SYN_TOP).v || { echo "ports: no netlist $(SYN_OUT)/$(SYN_TOP).v, run make synth" >&2; exit 1; }
	@echo "ports: $(SYN_TOP) against its port delays"
	@$(SYN_ENV) $(OPENROAD) -no_init -no_splash -exit syn/ports.tcl > $(SYN_OUT)/ports.log 2>&1; \
	  status=$$?; grep "^ports:" $(SYN_OUT)/ports.log; \
	  test $$status -eq 0 || { tail -5 $(SYN_OUT)/ports.log; echo "ports: $(SYN_TOP) fails" >&2; exit 1; }

# Layout of each unit with the stock OpenROAD flow, outside CI
# Every layout of the block: whole units, then the partitions of olt_ctx, olt_loop and olt_acq
PNR_UNITS ?= olt_regs olt_time olt_dfe olt_codemem olt_dma \
             olt_lane_ctx_dyn olt_lane_ctx_acc olt_lane_core olt_ctx_shared \
             olt_loop_engine olt_cordic olt_loop_disc olt_lock_cn0 olt_loop_filter \
             olt_acq_control olt_acqbuf olt_acq_feed olt_acq_chain olt_peak
PNR_OUT   ?= $(BUILD)/pnr
PNR_CORES ?= 2
PNR_FLOW   = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk WORK_HOME=$(abspath $(PNR_OUT)) NUM_CORES=$(PNR_CORES)

.PHONY: pnr

pnr:
	@mkdir -p $(PNR_OUT)
	@set -e; for unit in $(PNR_UNITS); do \
	  echo "pnr: stock flow on $$unit, log in $(PNR_OUT)/$$unit.log"; \
	  $(PNR_FLOW) OLT_UNIT=$$unit finish > $(PNR_OUT)/$$unit.log 2>&1 || \
	    { tail -n 30 $(PNR_OUT)/$$unit.log; echo "pnr: flow failed on $$unit" >&2; exit 1; }; \
	  echo "pnr: sign-off checks of $$unit"; \
	  summary=$(PNR_OUT)/reports/asap7/$$unit/base/signoff.txt; rm -f $$summary; \
	  $(PNR_FLOW) OLT_UNIT=$$unit RUN_SCRIPT=$(CURDIR)/syn/pnr/signoff.tcl \
	    RUN_LOG_NAME_STEM=signoff run > $(PNR_OUT)/$$unit.signoff.log 2>&1 || true; \
	  test -f $$summary || { tail -n 30 $(PNR_OUT)/$$unit.signoff.log; \
	    echo "pnr: no sign-off summary for $$unit" >&2; exit 1; }; \
	  sed "s/^/pnr: $$unit /" $$summary; \
	  grep -qx "result pass" $$summary || { echo "pnr: $$unit failed sign-off" >&2; exit 1; }; \
	done

# Sign-off checks of units already routed in PNR_OUT, timed against the present
# syn/pnr/constraint.sdc in place of the constraints written with each layout, into retime.txt
.PHONY: pnr_retime

pnr_retime:
	@set -e; for unit in $(PNR_UNITS); do \
	  echo "pnr_retime: $$unit against syn/pnr/constraint.sdc, log in $(PNR_OUT)/$$unit.retime.log"; \
	  summary=$(PNR_OUT)/reports/asap7/$$unit/base/retime.txt; rm -f $$summary; \
	  $(PNR_FLOW) OLT_UNIT=$$unit OLT_RETIME=1 RUN_SCRIPT=$(CURDIR)/syn/pnr/signoff.tcl \
	    RUN_LOG_NAME_STEM=retime run > $(PNR_OUT)/$$unit.retime.log 2>&1 || true; \
	  test -f $$summary || { tail -n 30 $(PNR_OUT)/$$unit.retime.log; \
	    echo "pnr_retime: no summary for $$unit" >&2; exit 1; }; \
	  sed "s/^/pnr_retime: $$unit /" $$summary; \
	  grep -qx "result pass" $$summary || { echo "pnr_retime: $$unit failed" >&2; exit 1; }; \
	done

# Clock tree spread by kind of sink, with hold at the macros, after clock tree synthesis
# (pnr_tree), and pin density per die edge after placement (pnr_pins), of units whose flow has
# reached that step in PNR_OUT
.PHONY: pnr_tree pnr_pins

pnr_tree pnr_pins:
	@set -e; for unit in $(PNR_UNITS); do \
	  echo "$@: $$unit, log in $(PNR_OUT)/$$unit.$@.log"; \
	  $(PNR_FLOW) OLT_UNIT=$$unit RUN_SCRIPT=$(CURDIR)/syn/pnr/$(if $(filter pnr_tree,$@),tree_report,pins).tcl \
	    RUN_LOG_NAME_STEM=$@ run > $(PNR_OUT)/$$unit.$@.log 2>&1 || true; \
	  grep -h "^tree: \|^pins: " $(PNR_OUT)/$$unit.$@.log | sed "s/^[a-z]*: /$@: $$unit /"; \
	  grep -qx "[a-z]*: result measured" $(PNR_OUT)/$$unit.$@.log || \
	    { tail -n 20 $(PNR_OUT)/$$unit.$@.log; echo "$@: $$unit not measured" >&2; exit 1; }; \
	done

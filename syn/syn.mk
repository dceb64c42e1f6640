# Synthesis and static timing of the full design

SYN_TOP      ?= olt_top
SYN_FILELIST ?= rtl/olt.f
SYN_OUT      ?= $(BUILD)/syn
SYN_PERIOD_PS ?= 2083
SYN_KEEP     ?= olt_regs olt_time olt_codemem olt_dfe olt_ctx olt_loop olt_dma olt_acq
ASAP7_LIB    ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
FLOW_HOME    ?= /opt/orfs/flow

.PHONY: synth

$(SYN_OUT)/lib/.done:
	@mkdir -p $(SYN_OUT)/lib
	@echo "synth: preparing ASAP7 slow-corner libraries"
	@test -d $(ASAP7_LIB) || { echo "synth: ASAP7 libraries not found in $(ASAP7_LIB)" >&2; exit 1; }
	@for f in $(ASAP7_LIB)/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE,SEQ}_RVT_SS_*.lib*; do \
	  b=$$(basename $$f .gz); \
	  case $$f in *.gz) gunzip -c $$f > $(SYN_OUT)/lib/$$b ;; *) cp $$f $(SYN_OUT)/lib/$$b ;; esac; \
	done
	@cp $(ASAP7_LIB)/fakeram7_*.lib $(SYN_OUT)/lib/
	@touch $(SYN_OUT)/lib/.done

synth: $(SYN_OUT)/lib/.done
	@echo "synth: yosys on $(SYN_TOP)"
	@SYN_TOP=$(SYN_TOP) SYN_FILELIST=$(SYN_FILELIST) SYN_OUT=$(SYN_OUT) SYN_LIBDIR=$(SYN_OUT)/lib \
	  SYN_PERIOD_PS=$(SYN_PERIOD_PS) SYN_KEEP="$(SYN_KEEP)" $(YOSYS) -q -l $(SYN_OUT)/yosys.log -c syn/synth.ys.tcl
	@echo "synth: static timing at the slow corner"
	@SYN_TOP=$(SYN_TOP) SYN_OUT=$(SYN_OUT) SYN_LIBDIR=$(SYN_OUT)/lib SYN_PERIOD_PS=$(SYN_PERIOD_PS) \
	  sta -no_init -no_splash -exit syn/sta.tcl > $(SYN_OUT)/sta.log 2>&1; grep "^sta:" $(SYN_OUT)/sta.log
	@python3 syn/report.py $(SYN_OUT)

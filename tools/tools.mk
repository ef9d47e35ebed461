RUN_TEST := tools/run_test.sh

# $(call syn_lint,TOP,PARAMS,MACRO_MODELS,FILELIST)
syn_lint = gatesyn lint --rules chip --no-latches --top $(1) $(2) \
  $(foreach model,$(3),--ours $(model) --empty-blackboxes) -f $(4)

# $(call synth,NAME,TOP,PARAMS,OUT_DIR[,KEEP]) with PARAMS as NAME=VALUE words and KEEP the
# modules that stay as modules of the netlist
synth = mkdir -p $(4) && \
  if gatesyn tools/synth.tcl top=$(2) out=$(4) list=$(RTL_LIST) sdc=$(SYNTH_SDC) \
    $(addprefix lib=,$(SYNTH_LIBS)) $(addprefix param=,$(3)) $(addprefix keep=,$(5)) \
    $(foreach pattern,$(SYNTH_DONT_USE),'dont_use=$(pattern)') \
    tie_high=$(SYNTH_TIE_HIGH) tie_low=$(SYNTH_TIE_LOW) threads=$(SYNTH_THREADS) \
    $(if $(SYNTH_MEMORY_MAX_BITS),memory_max_bits=$(SYNTH_MEMORY_MAX_BITS)) \
    >$(4)/synth.log 2>&1; then \
    tools/synth_verdict.sh $(1) $(4); \
  else echo "FAIL synth_$(1) (synthesis stopped, see $(4)/synth.log)"; false; fi

# GATE-LEVEL SIMULATION
# RVT cell models of the kit, and empty modules for the physical cells of a routed netlist
GLS_CELL_DIR    = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELL_MODELS = $(sort $(wildcard $(GLS_CELL_DIR)/*RVT*.v)) $(GLS_CELL_DIR)/empty.v

# $(call gls_list,FILE,NETLIST,BENCH_LIST) writes the file list of a netlist run. Specify blocks
# are left out, because no delays are annotated and the kit's paths and checks hold only zeros.
# Every flop and macro output starts unknown, and every cell switches in zero time.
gls_list = mkdir -p $(dir $(1)) && \
  { echo -nospecify; $(foreach model,$(GLS_CELL_MODELS),echo '-v $(model)';) \
    echo '$(2)'; echo '-f $(3)'; } >$(1)

# $(call pnr,NAME,TOP,WORK_DIR) lays out build/synth/NAME under OpenROAD-flow-scripts with laypnr
# in place of openroad, then prints the verdicts of syn/pnr_report.py. The flow starts again from
# the netlist whenever the netlist or a layout input changes, and otherwise goes on from the last
# stage it finished. The -o options stop the flow's own synthesis steps from running again.
PNR_INPUTS = syn/cfec.sdc syn/config.mk syn/reset_timing.tcl syn/corner_report.tcl syn/macro_snap.tcl \
  tools/final_report.tcl
pnr = nick=$$(basename $(1)); work=$(CURDIR)/$(3); \
  results=$$work/results/asap7/$$nick/base; \
  inputs=$$(cat $(SYNTH_DIR)/$(1)/netlist.v $(PNR_INPUTS) | md5sum | cut -d' ' -f1); \
  if [ "$$(cat $$work/inputs.md5 2>/dev/null)" != "$$inputs" ]; then \
    rm -rf $$work && mkdir -p $$results && \
    cp $(SYNTH_DIR)/$(1)/netlist.v $$results/1_2_yosys.v && cp syn/cfec.sdc $$results/1_2_yosys.sdc && \
    echo $$inputs > $$work/inputs.md5; fi; \
  echo "layout of $(1) in $$work, see flow.log"; \
  (cd $$work && env time -f 'flow wall %e s, peak %M KB' $(MAKE) --no-print-directory \
    -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$$work \
    OPENROAD_EXE=$$(command -v laypnr) CFEC_BUILD=$(1) DESIGN_NAME=$(2) \
    -o $$results/1_2_yosys.v -o $$results/1_2_yosys.sdc finish) >>$$work/flow.log 2>&1; \
  $(PYTHON) syn/pnr_report.py $$work $$nick

# $(call equiv,NAME,TOP,PARAMS,NETLIST,STAGES,OUT_DIR[,BOXES[,ARGS]]) proves NETLIST against the RTL.
# With BOXES the module TOP is taken out of a hierarchical NETLIST and proved with the modules BOXES
# as black boxes on both sides (- for none). ARGS are key=value words of eqcheck.sh for this proof
# alone, such as a larger budget, and win over EQCHECK_ARGS.
equiv = tools/eqcheck.sh name=$(1) top=$(2) netlist=$(4) stages=$(5) out=$(6) root=build list=$(RTL_LIST) \
  $(addprefix param=,$(3)) $(if $(7),part=yes $(addprefix box=,$(filter-out -,$(7)))) $(EQCHECK_ARGS) $(8)

# $(call equiv_netlists,NAME,TOP,GOLDEN,NETLIST,OUT_DIR) proves NETLIST against the netlist GOLDEN
equiv_netlists = tools/eqcheck.sh name=$(1) top=$(2) golden=$(3) netlist=$(4) out=$(5) root=build $(EQCHECK_ARGS)

EQCHECK_ARGS = $(addprefix lib=,$(SYNTH_LIBS)) wall=$(EQCHECK_WALL_S) threads=$(EQCHECK_THREADS) \
  $(if $(EQCHECK_RSS_GB),rss=$(EQCHECK_RSS_GB))

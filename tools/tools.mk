RUN_TEST := tools/run_test.sh

# $(call syn_lint,TOP,PARAMS,MACRO_MODELS,FILELIST)
syn_lint = gatesyn lint --rules chip --no-latches --top $(1) $(2) \
  $(foreach model,$(3),--ours $(model) --empty-blackboxes) -f $(4)

# $(call synth,NAME,TOP,PARAMS,OUT_DIR) with PARAMS as NAME=VALUE words
synth = mkdir -p $(4) && \
  if gatesyn tools/synth.tcl top=$(2) out=$(4) list=$(RTL_LIST) sdc=$(SYNTH_SDC) \
    $(addprefix lib=,$(SYNTH_LIBS)) $(addprefix param=,$(3)) \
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

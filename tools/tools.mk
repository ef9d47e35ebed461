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

# $(call equiv,NAME,TOP,PARAMS,NETLIST,STAGES,OUT_DIR) proves NETLIST against the RTL
equiv = tools/eqcheck.sh name=$(1) top=$(2) netlist=$(4) stages=$(5) out=$(6) root=build list=$(RTL_LIST) \
  $(addprefix param=,$(3)) $(EQCHECK_ARGS)

# $(call equiv_netlists,NAME,TOP,GOLDEN,NETLIST,OUT_DIR) proves NETLIST against the netlist GOLDEN
equiv_netlists = tools/eqcheck.sh name=$(1) top=$(2) golden=$(3) netlist=$(4) out=$(5) root=build $(EQCHECK_ARGS)

EQCHECK_ARGS = $(addprefix lib=,$(SYNTH_LIBS)) wall=$(EQCHECK_WALL_S) threads=$(EQCHECK_THREADS) \
  $(if $(EQCHECK_RSS_GB),rss=$(EQCHECK_RSS_GB))

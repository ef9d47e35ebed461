include tools/tools.mk

RTL_LIST    := rtl/cfec.f
MACRO_LIST  := dv/macros/macros.f
MACRO_MODELS := dv/macros/fakeram7_64x256.sv dv/macros/fakeregfile_128x64.sv
TOP         := cfec_top
BUILDS      := default decoder_only no_tail
PARAMS_default      := -GENCODER=1
PARAMS_decoder_only := -GENCODER=0
PARAMS_no_tail      := -GTAIL=0
CASE_DIR    := build/cases
CASE_L      := 8
PYTHON      ?= python3

.PHONY: all lint test elab model cases mutants coverage formal budget fer fer-pbch fer-rtl tailsearch tailcap etsearch crosscheck synth synth-units synth-hierarchical gls pnr eqcheck eqcheck-units eqcheck-top eqcheck-top-routed clean

all: lint test elab

# LINT
lint:
	@status=0; for build in $(BUILDS); do \
	  case $$build in default) params="$(PARAMS_default)";; decoder_only) params="$(PARAMS_decoder_only)";; \
	    no_tail) params="$(PARAMS_no_tail)";; esac; \
	  if verilator --lint-only -Wall rtl/cfec.vlt -f $(RTL_LIST) -f $(MACRO_LIST) --top-module $(TOP) $$params >build/lint_verilator_$$build.log 2>&1; \
	  then echo "PASS lint_verilator_$$build"; else echo "FAIL lint_verilator_$$build (see build/lint_verilator_$$build.log)"; status=1; fi; \
	  if slang -f $(RTL_LIST) -f $(MACRO_LIST) --top $(TOP) $$(echo $$params | sed 's/-G/-G /') >build/lint_slang_$$build.log 2>&1; \
	  then echo "PASS lint_slang_$$build"; else echo "FAIL lint_slang_$$build (see build/lint_slang_$$build.log)"; status=1; fi; \
	done; exit $$status

# MODEL
model:
	@if $(PYTHON) -m pytest -q dv/model/tests >build/model_pytest.log 2>&1; \
	then echo "PASS model_pytest"; else echo "FAIL model_pytest (see build/model_pytest.log)"; tail -5 build/model_pytest.log; exit 1; fi

# MODEL FIGURES, outside CI
CAP         ?= 0
TAIL_TIMING ?= rtl

budget:
	$(PYTHON) dv/model/budget.py --L 8 --cap $(CAP) --tail-timing $(TAIL_TIMING)

# entries of make tailsearch, with those that failed the seed 1 check stepped back
TAIL_CHECK := \
  --tail whole:dl:40:108:32: --tail whole:dl:40:216:28:232,240 --tail whole:dl:40:432:24:496 \
  --tail whole:dl:60:864:16: --tail whole:ul:16:216:8: --tail whole:ul:64:256:16: \
  --tail whole:ul:100:576:0: --tail whole:ul:200:1024:48: \
  --tail split-s:dl:40:108:32: --tail split-s:dl:40:216:28:232,240 --tail split-s:dl:40:432:24:496 \
  --tail split-s:dl:60:864:24:488 --tail split-s:ul:16:216:8: --tail split-s:ul:64:256:24:232 \
  --tail split-s:ul:100:576:0: --tail split-s:ul:200:1024:48:

# The crossing check reads the trail of the seed-7 search, which make tailcap writes
TAIL_TRAIL := build/tailcap/search_seed7.json
TAIL_SEARCH = $(PYTHON) dv/model/tailsearch.py --rules whole --caps 1 2 --tail-timing d-lite --frames 30000 \
  --seed 7 --workers 4 --out build/tailcap

$(TAIL_TRAIL):
	$(TAIL_SEARCH)

fer: $(TAIL_TRAIL)
	$(PYTHON) dv/model/fer.py --float --frames 4000 --seed 1
	$(PYTHON) dv/model/fer.py --retries 0 1 2 4 8 --frames 10000 --seed 1 --noise-frames dci:100000 uci:30000 --workers 3
	$(PYTHON) dv/model/tailsearch.py --check --built --frames 60000 --seed 3 --workers 4 $(TAIL_CHECK)
	$(PYTHON) dv/model/tailsearch.py --crossing --trail $(TAIL_TRAIL) --tail-timing d-lite \
	  --frames 20000 --seeds 1 2 --workers 4 --out build/tailcap/crossing
	$(FER_PBCH)

# PBCH combining against floating-point combining, and noise-only false alarms
FER_PBCH = $(PYTHON) dv/model/fer_pbch.py --frames 4000 --seed 1 --noise-frames 5000 --workers 3

fer-pbch:
	$(FER_PBCH)

tailsearch:
	$(PYTHON) dv/model/tailsearch.py --frames 30000 --seed 7 --workers 4

tailcap:
	$(TAIL_SEARCH)
	$(PYTHON) dv/model/tailsearch.py --confirm 7 --rules whole --tail-timing d-lite --frames 60000 \
	  --seed 3 --workers 4 --out build/tailcap
	$(PYTHON) dv/model/tailsearch.py --check --built --tail-timing d-lite --frames 60000 --seed 11 \
	  --workers 4 --out build/tailcap/fresh

etsearch:
	$(PYTHON) dv/model/etsearch.py --frames 30000 --noise-frames 10000 --confirm-frames 60000 --seed 7 \
	  --confirm-seed 3 --workers 4 --out build/etsearch

# CROSS-CHECK WITH SIONNA, outside CI
CROSSCHECK_VENV := build/crosscheck-venv
CROSSCHECK_PY   := $(CROSSCHECK_VENV)/bin/python

$(CROSSCHECK_VENV)/installed: dv/crosscheck/requirements.txt
	@mkdir -p build
	test -x $(CROSSCHECK_PY) || $(PYTHON) -m venv $(CROSSCHECK_VENV)
	$(CROSSCHECK_PY) -m pip install --quiet --disable-pip-version-check -r dv/crosscheck/requirements.txt
	touch $@

crosscheck: $(CROSSCHECK_VENV)/installed
	OMP_NUM_THREADS=1 $(CROSSCHECK_PY) dv/crosscheck/compare_encoder.py --codes 3000 --payloads 4 --seed 1
	OMP_NUM_THREADS=1 $(CROSSCHECK_PY) dv/crosscheck/compare_fer.py --frames 20000 --seed 1 --workers 4

# RTL FRAME-ERROR RATE, outside CI
FER_DIR     := build/fer
FER_HARNESS := $(FER_DIR)/obj/harness
FER_TAIL_TABLE ?= code_set.TAIL_TABLE

$(FER_HARNESS): $(shell cat $(RTL_LIST)) $(MACRO_MODELS) dv/fer/harness.cpp
	verilator --cc --exe --build -j 3 --assert -GL=8 --top-module $(TOP) --Mdir $(FER_DIR)/obj -o harness \
	  rtl/cfec.vlt -f $(RTL_LIST) -f $(MACRO_LIST) dv/fer/harness.cpp \
	  -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O2"

fer-rtl: $(FER_HARNESS)
	$(PYTHON) dv/fer/fer_rtl.py --harness $(FER_HARNESS) --work $(FER_DIR)/work --frames 4000 --seed 1 \
	  --first dci:-7.75 --first uci:-6.5 --table '$(FER_TAIL_TABLE)' --progress $(FER_DIR)/progress.txt
	$(PYTHON) dv/fer/fer_rtl.py --harness $(FER_HARNESS) --work $(FER_DIR)/work --frames 4000 --seed 1 --retries 8 \
	  --first dci:-8.0 --first uci:-6.75 --table '$(FER_TAIL_TABLE)' --progress $(FER_DIR)/progress_retries.txt

# The cases are made once and kept until a generator changes
CASE_STAMP   := $(CASE_DIR)/made
CASE_SOURCES := Makefile dv/model/make_cases.sh dv/model/gen_cases.py $(wildcard dv/model/cfec_model/*.py dv/units/*/*.py)

cases: $(CASE_STAMP)

$(CASE_STAMP): $(CASE_SOURCES)
	+@PYTHON=$(PYTHON) dv/model/make_cases.sh $(CASE_DIR) $(CASE_L)
	@touch $@

# SIMULATION TESTS
test: $(CASE_STAMP)
	+@dv/tests/run_list.sh dv/tests/tests.txt

# SYNTHESIS LINT
elab:
	@status=0; for build in $(BUILDS); do \
	  case $$build in default) params="$(PARAMS_default)";; decoder_only) params="$(PARAMS_decoder_only)";; \
	    no_tail) params="$(PARAMS_no_tail)";; esac; \
	  if $(call syn_lint,$(TOP),$$params,$(MACRO_MODELS),$(RTL_LIST)) >build/elab_$$build.log 2>&1; \
	  then echo "PASS elab_$$build"; else echo "FAIL elab_$$build (see build/elab_$$build.log)"; status=1; fi; \
	done; exit $$status

# COVERAGE
coverage: $(CASE_STAMP)
	+@PYTHON=$(PYTHON) dv/coverage/run.sh

# MUTANTS
mutants: $(CASE_STAMP)
	+@dv/mutants/run_mutants.sh dv/mutants/mutants.tsv

# FORMAL
# Every task of a proof file runs as its own job on one core. Every .sby file sets a time-out, and a
# proof that reaches it fails.
formal:
	+@formal/run.sh

# SYNTHESIS
SYNTH_DIR      := build/synth
SYNTH_SIZES    ?= 8
SYNTH_THREADS  ?= $(shell nproc)
SYNTH_SDC      := syn/cfec.sdc
SYNTH_LIB_DIR   = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_LIBS      = $(addprefix $(SYNTH_LIB_DIR)/, \
                    asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                    asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                    asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                    asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                    asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
                    fakeram7_64x256.lib \
                    fakeregfile_128x64.lib)
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYNTH_TIE_HIGH := TIEHIx1_ASAP7_75t_R:H
SYNTH_TIE_LOW  := TIELOx1_ASAP7_75t_R:L
SYNTH_ENCODER_default      := 1
SYNTH_ENCODER_decoder_only := 0

# Shell words that set encoder and tail from $$build
build_params = case $$build in default) encoder=$(SYNTH_ENCODER_default) tail=1;; \
  decoder_only) encoder=$(SYNTH_ENCODER_decoder_only) tail=1;; no_tail) encoder=1 tail=0;; esac

synth:
	@status=0; for build in $(BUILDS); do for size in $(SYNTH_SIZES); do \
	  $(build_params); \
	  name=$${build}_L$$size; \
	  $(call synth,$$name,$(TOP),L=$$size ENCODER=$$encoder TAIL=$$tail,$(SYNTH_DIR)/$$name) || status=1; \
	done; done; exit $$status

# Units alone, each with the port delays of the top-level constraints
SYNTH_UNITS := cfec_dec_core:L=8 cfec_seq cfec_llr_mem:L=8 cfec_array:L=8 cfec_psum:L=8 cfec_metric:L=8 \
  cfec_tail:L=8 cfec_sorter:L=8 cfec_decmem:L=8 cfec_decision:L=8 cfec_ingress cfec_codecon cfec_dma \
  cfec_jobq cfec_regs cfec_encoder cfec_irq cfec_dec_ctl

synth-units:
	@status=0; for unit in $(SYNTH_UNITS); do \
	  top=$${unit%%:*}; params=$$(echo $$unit | sed -n 's/^[^:]*://p'); \
	  $(call synth,$$top,$$top,$$params,$(SYNTH_DIR)/units/$$top) || status=1; \
	done; exit $$status

# Whole top of the default build with every unit of SYNTH_UNITS kept as a module of its own, for
# the equivalence proof in pieces (outside CI)
SYNTH_HIERARCHICAL  := default_L8_hierarchical
SYNTH_KEPT_UNITS    := $(foreach unit,$(SYNTH_UNITS),$(firstword $(subst :, ,$(unit))))

synth-hierarchical:
	@$(call synth,$(SYNTH_HIERARCHICAL),$(TOP),L=8 ENCODER=1 TAIL=1,$(SYNTH_DIR)/$(SYNTH_HIERARCHICAL),$(SYNTH_KEPT_UNITS))

# GATE-LEVEL SIMULATION, outside CI
# The netlist of make synth by default, or a routed one given on the command line
GLS_NETLIST ?= $(SYNTH_DIR)/default_L8/netlist.v
GLS_FILES   := build/gls/netlist.f
GLS_JOBS    ?= 3
GLS_TIMEOUT ?= 3600

gls: $(CASE_STAMP)
	@test -f $(GLS_NETLIST) || { echo "FAIL gls (no netlist at $(GLS_NETLIST))"; exit 1; }
	@$(call gls_list,$(GLS_FILES),$(GLS_NETLIST),dv/tests/gls/gls.f)
	@status=0; \
	TEST_JOBS=$(GLS_JOBS) TEST_TIMEOUT=$(GLS_TIMEOUT) dv/tests/run_list.sh dv/tests/gls.txt || status=1; \
	TEST_JOBS=$(GLS_JOBS) dv/tests/gls/compare_rtl.sh dv/tests/gls.txt dv/tests/tests.txt || status=1; \
	exit $$status

# LAYOUT
# Each run lays out one synthesis run of build/synth, the whole top by default. A unit run
# (units/NAME) takes the unit as its top.
PNR_DIR    := build/pnr
PNR_BUILDS ?= default_L8 decoder_only_L8 no_tail_L8

# Shell words that set top from $$layout
layout_top = case $$layout in units/*) top=$${layout\#units/};; *) top=$(TOP);; esac

pnr:
	@status=0; for layout in $(PNR_BUILDS); do \
	  $(layout_top); \
	  $(call pnr,$$layout,$$top,$(PNR_DIR)/$$(basename $$layout)) || status=1; \
	done; exit $$status

# EQUIVALENCE, outside CI
# The synthesized netlist is proved against the RTL, and the routed netlist against the netlist the
# layout started from, register by register
EQCHECK_DIR     := build/eqcheck
EQCHECK_WALL_S  ?= 3600
EQCHECK_THREADS ?= 4
EQCHECK_RSS_GB  ?= 6

# Under the default 6 GB budget the checker runs short of memory while it reads the stages of the
# whole top and of these units, and without them it finds no relation between the registers, so they
# get larger budgets.
EQCHECK_LARGE_UNITS := cfec_dec_core cfec_encoder
EQCHECK_LARGE_ARGS  ?= threads=6 rss=16
EQCHECK_TOP_ARGS    ?= threads=6 rss=20

# Every build's netlist is proved against the RTL, and the routed netlist of each layout of
# PNR_BUILDS against the netlist it started from. The chain holds only if that is the netlist of
# make synth.
eqcheck:
	@status=0; for build in $(BUILDS); do \
	  $(build_params); \
	  name=$${build}_L8; \
	  $(call equiv,$${name}_synth,$(TOP),L=8 ENCODER=$$encoder TAIL=$$tail,$(SYNTH_DIR)/$$name/netlist.v,$(SYNTH_DIR)/$$name/stages,$(EQCHECK_DIR)/$${name}_synth,,$(EQCHECK_TOP_ARGS)) || status=1; \
	done; \
	for layout in $(PNR_BUILDS); do \
	  $(layout_top); \
	  nick=$$(basename $$layout); results=$(PNR_DIR)/$$nick/results/asap7/$$nick/base; \
	  if cmp -s $$results/1_2_yosys.v $(SYNTH_DIR)/$$layout/netlist.v; then echo "PASS eqcheck_$${nick}_layout_input"; \
	  else echo "FAIL eqcheck_$${nick}_layout_input ($$results/1_2_yosys.v is not $(SYNTH_DIR)/$$layout/netlist.v)"; status=1; fi; \
	  $(call equiv_netlists,$${nick}_routed,$$top,$$results/1_2_yosys.v,$$results/6_final.v,$(EQCHECK_DIR)/$${nick}_routed) || status=1; \
	done; exit $$status

# The planted fault turns one AND gate of a copy of the cfec_regs netlist into an OR gate, and
# both kinds of check must find it
PLANT_DIR := $(EQCHECK_DIR)/planted_fault

eqcheck-units:
	@status=0; mkdir -p $(PLANT_DIR)/in; \
	awk '/ AND2x2_ASAP7_75t_R / && ++count == 20 { sub("AND2x2_", "OR2x2_") } { print }' \
	  $(SYNTH_DIR)/units/cfec_regs/netlist.v >$(PLANT_DIR)/in/netlist.v; \
	$(call equiv,planted_fault_rtl,cfec_regs,,$(PLANT_DIR)/in/netlist.v,$(SYNTH_DIR)/units/cfec_regs/stages,$(PLANT_DIR)/rtl) \
	  >$(PLANT_DIR)/verdicts.txt; \
	$(call equiv_netlists,planted_fault_netlist,cfec_regs,$(SYNTH_DIR)/units/cfec_regs/netlist.v,$(PLANT_DIR)/in/netlist.v,$(PLANT_DIR)/netlist) \
	  >>$(PLANT_DIR)/verdicts.txt; \
	if [ $$(grep -c '(not equivalent' $(PLANT_DIR)/verdicts.txt) -eq 2 ]; then echo "PASS eqcheck_planted_fault (found by both)"; \
	else echo "FAIL eqcheck_planted_fault (not found: $$(grep -v '(not equivalent' $(PLANT_DIR)/verdicts.txt))"; status=1; fi; \
	for unit in $(SYNTH_UNITS); do \
	  top=$${unit%%:*}; params=$$(echo $$unit | sed -n 's/^[^:]*://p'); \
	  extra=; case " $(EQCHECK_LARGE_UNITS) " in *" $$top "*) extra='$(EQCHECK_LARGE_ARGS)';; esac; \
	  $(call equiv,$$top,$$top,$$params,$(SYNTH_DIR)/units/$$top/netlist.v,$(SYNTH_DIR)/units/$$top/stages,$(EQCHECK_DIR)/units/$$top,,$$extra) || status=1; \
	done; exit $$status

# The netlist of make synth-hierarchical is proved in pieces. Each kept unit is proved against its
# RTL, and the logic of cfec_top and of cfec_dec_core between their units is proved with those
# units as black boxes on both sides.
EQCHECK_TOP_DIR     := $(EQCHECK_DIR)/$(SYNTH_HIERARCHICAL)
EQCHECK_TOP_NETLIST := $(SYNTH_DIR)/$(SYNTH_HIERARCHICAL)/netlist.v
EQCHECK_TOP_STAGES  := $(SYNTH_DIR)/$(SYNTH_HIERARCHICAL)/stages
TOP_UNITS  := cfec_regs cfec_irq cfec_dma cfec_jobq cfec_encoder cfec_dec_ctl cfec_ingress cfec_codecon \
  cfec_dec_core cfec_decision
CORE_UNITS := cfec_seq cfec_llr_mem cfec_array cfec_psum cfec_metric cfec_tail cfec_sorter cfec_decmem

# The planted faults of a copy swap two bits of a unit input in cfec_top and turn one AND gate of
# cfec_dec_core into an OR gate, and both glue proofs must find them
TOP_PLANT_DIR := $(EQCHECK_TOP_DIR)/planted_faults

eqcheck-top:
	@test -f $(EQCHECK_TOP_NETLIST) || { echo "FAIL eqcheck_top (no netlist at $(EQCHECK_TOP_NETLIST))"; exit 1; }
	@status=0; mkdir -p $(TOP_PLANT_DIR)/in; \
	sed -E '/^module cfec_top\(/,/^endmodule/ s/(\.i_irq_clear\(\{ )([^,]+), ([^,]+),/\1\3, \2,/' $(EQCHECK_TOP_NETLIST) | \
	  awk '/^module cfec_dec_core\(/ { core = 1 } /^endmodule/ { core = 0 } \
	    core && / AND2x2_ASAP7_75t_R / && ++count == 20 { sub("AND2x2_", "OR2x2_") } { print }' >$(TOP_PLANT_DIR)/in/netlist.v; \
	$(call equiv,planted_top_glue,$(TOP),L=8 ENCODER=1 TAIL=1,$(TOP_PLANT_DIR)/in/netlist.v,$(EQCHECK_TOP_STAGES),$(TOP_PLANT_DIR)/cfec_top,$(TOP_UNITS)) \
	  >$(TOP_PLANT_DIR)/verdicts.txt; \
	$(call equiv,planted_dec_core_glue,cfec_dec_core,L=8 TAIL=1,$(TOP_PLANT_DIR)/in/netlist.v,$(EQCHECK_TOP_STAGES),$(TOP_PLANT_DIR)/cfec_dec_core,$(CORE_UNITS)) \
	  >>$(TOP_PLANT_DIR)/verdicts.txt; \
	if [ $$(grep -c '(not equivalent' $(TOP_PLANT_DIR)/verdicts.txt) -eq 2 ]; then echo "PASS eqcheck_top_planted_faults (found by both)"; \
	else echo "FAIL eqcheck_top_planted_faults (not found: $$(grep -v '(not equivalent' $(TOP_PLANT_DIR)/verdicts.txt))"; status=1; fi; \
	$(call equiv,top_glue,$(TOP),L=8 ENCODER=1 TAIL=1,$(EQCHECK_TOP_NETLIST),$(EQCHECK_TOP_STAGES),$(EQCHECK_TOP_DIR)/cfec_top,$(TOP_UNITS)) || status=1; \
	$(call equiv,dec_core_glue,cfec_dec_core,L=8 TAIL=1,$(EQCHECK_TOP_NETLIST),$(EQCHECK_TOP_STAGES),$(EQCHECK_TOP_DIR)/cfec_dec_core,$(CORE_UNITS)) || status=1; \
	for unit in $(SYNTH_UNITS); do \
	  top=$${unit%%:*}; params=$$(echo $$unit | sed -n 's/^[^:]*://p'); \
	  [ $$top = cfec_dec_core ] && continue; \
	  $(call equiv,top_$$top,$$top,$$params,$(EQCHECK_TOP_NETLIST),$(EQCHECK_TOP_STAGES),$(EQCHECK_TOP_DIR)/$$top,-) || status=1; \
	done; exit $$status

# The routed netlist of a layout of make synth-hierarchical (make pnr PNR_BUILDS=default_L8_hierarchical)
# against the netlist that layout started from, flip-flop by flip-flop. The chain to the RTL holds
# only if the layout started from the netlist that make eqcheck-top proved.
ROUTED_HIERARCHICAL ?= $(PNR_DIR)/$(SYNTH_HIERARCHICAL)/results/asap7/$(SYNTH_HIERARCHICAL)/base/6_final.v

eqcheck-top-routed:
	@status=0; from=$(dir $(ROUTED_HIERARCHICAL))1_2_yosys.v; \
	if cmp -s $$from $(EQCHECK_TOP_NETLIST); then echo "PASS eqcheck_top_layout_input"; \
	else echo "FAIL eqcheck_top_layout_input ($$from is not $(EQCHECK_TOP_NETLIST))"; status=1; fi; \
	$(call equiv_netlists,top_routed,$(TOP),$(EQCHECK_TOP_NETLIST),$(ROUTED_HIERARCHICAL),$(EQCHECK_TOP_DIR)/routed) || status=1; \
	exit $$status

clean:
	rm -rf build

$(shell mkdir -p build)

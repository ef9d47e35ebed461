# Colonsay-FEC build and verification targets

include tools/tools.mk

RTL_LIST    := rtl/cfec.f
MACRO_LIST  := dv/macros/macros.f
MACRO_MODELS := dv/macros/fakeram7_64x256.sv dv/macros/fakeregfile_128x64.sv
TOP         := cfec_top
BUILDS      := default decoder_only
PARAMS_default      := -GENCODER=1
PARAMS_decoder_only := -GENCODER=0
CASE_DIR    := build/cases
CASE_L      := 2
PYTHON      ?= python3

.PHONY: all lint test elab model cases mutants formal synth pnr clean

all: lint test elab

# LINT
lint:
	@status=0; for build in $(BUILDS); do \
	  case $$build in default) params="$(PARAMS_default)";; *) params="$(PARAMS_decoder_only)";; esac; \
	  if verilator --lint-only -Wall rtl/cfec.vlt -f $(RTL_LIST) -f $(MACRO_LIST) --top-module $(TOP) $$params >build/lint_verilator_$$build.log 2>&1; \
	  then echo "PASS lint_verilator_$$build"; else echo "FAIL lint_verilator_$$build (see build/lint_verilator_$$build.log)"; status=1; fi; \
	  if slang -f $(RTL_LIST) -f $(MACRO_LIST) --top $(TOP) $$(echo $$params | sed 's/-G/-G /') >build/lint_slang_$$build.log 2>&1; \
	  then echo "PASS lint_slang_$$build"; else echo "FAIL lint_slang_$$build (see build/lint_slang_$$build.log)"; status=1; fi; \
	done; exit $$status

# MODEL
model:
	@if $(PYTHON) -m pytest -q dv/model/tests >build/model_pytest.log 2>&1; \
	then echo "PASS model_pytest"; else echo "FAIL model_pytest (see build/model_pytest.log)"; tail -5 build/model_pytest.log; exit 1; fi

cases:
	@mkdir -p $(CASE_DIR)
	$(PYTHON) dv/model/gen_cases.py --L $(CASE_L) --out $(CASE_DIR)
	$(PYTHON) dv/units/core/gen_core_cases.py --out $(CASE_DIR)/core_cases.txt --count 20 --seed 7
	$(PYTHON) dv/units/codecon/expected.py --seed 1 --out $(CASE_DIR)/codecon

# SIMULATION TESTS
test: cases
	@dv/tests/run_list.sh dv/tests/tests.txt

# SYNTHESIS LINT
elab:
	@status=0; for build in $(BUILDS); do \
	  case $$build in default) params="$(PARAMS_default)";; *) params="$(PARAMS_decoder_only)";; esac; \
	  if $(call syn_lint,$(TOP),$$params,$(MACRO_MODELS),$(RTL_LIST)) >build/elab_$$build.log 2>&1; \
	  then echo "PASS elab_$$build"; else echo "FAIL elab_$$build (see build/elab_$$build.log)"; status=1; fi; \
	done; exit $$status

# MUTANTS
mutants: cases
	@dv/mutants/run_mutants.sh dv/mutants/mutants.tsv

# FORMAL
formal:
	@status=0; for job in formal/*/*.sby; do \
	  dir=build/formal/$$(basename $$(dirname $$job)); mkdir -p $$dir; \
	  if sby -f -d $$dir/run $$job >$$dir.log 2>&1; then echo "PASS formal_$$(basename $$job .sby)"; \
	  else echo "FAIL formal_$$(basename $$job .sby) (see $$dir.log)"; status=1; fi; \
	done; exit $$status

clean:
	rm -rf build

$(shell mkdir -p build)

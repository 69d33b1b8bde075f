BZF_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
export BZF_ROOT

PYTHON      ?= python3
SEED        ?= 1
SIM_TIMEOUT ?= 900
BUILDS      := large small
SIM_MODELS  := -f $(BZF_ROOT)/rtl/common/sim/bzf_sim_models.f
OUT         := $(BZF_ROOT)/build
FLOW_HOME   ?= /opt/orfs/flow

include $(BZF_ROOT)/tools/tools.mk

# TEST LIST
UNITS       := $(notdir $(patsubst %/,%,$(dir $(wildcard $(BZF_ROOT)/dv/unit/*/test_*.py))))
TOP_MODULES := $(basename $(notdir $(wildcard $(BZF_ROOT)/dv/tests/test_*.py)))
UNIT_RUNS   := $(foreach u,$(UNITS),$(foreach b,$(BUILDS),unit-$(u)-$(b)))
TOP_RUNS    := $(foreach t,$(TOP_MODULES),$(foreach b,$(BUILDS),top-$(t)-$(b)))

.PHONY: all lint test elab coverage formal mutants synth pnr clean help run-synth run-unit run-top \
        $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS)) $(UNIT_RUNS) $(TOP_RUNS)

all: lint test elab

help:
	@echo "make lint | test | elab | coverage | formal | mutants | synth | pnr"
	@echo "make unit-<unit>-<build> | top-<test module>-<build>"

# LINT
lint: $(addprefix lint-,$(BUILDS))

$(addprefix lint-,$(BUILDS)): lint-%:
	@mkdir -p $(OUT)/lint
	verilator --lint-only -Wall --top-module bzf_top $(BZF_ROOT)/rtl/lint/bzf.vlt \
	  -f $(BZF_ROOT)/rtl/bzf_$*.f $(SIM_MODELS) > $(OUT)/lint/verilator_$*.log 2>&1 || \
	  { cat $(OUT)/lint/verilator_$*.log; exit 1; }
	slang --top bzf_top -f $(BZF_ROOT)/rtl/bzf_$*.f $(SIM_MODELS) > $(OUT)/lint/slang_$*.log 2>&1 || \
	  { cat $(OUT)/lint/slang_$*.log; exit 1; }
	@grep -q "0 errors, 0 warnings" $(OUT)/lint/slang_$*.log || \
	  { cat $(OUT)/lint/slang_$*.log; exit 1; }
	@echo "lint $*: clean"

# ELABORATION CHECKS
elab: $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%:
	@mkdir -p $(OUT)/elab
	cd $(OUT)/elab && $(call synth_elab,$*) > $(OUT)/elab/elab_$*.log 2>&1 || \
	  { cat $(OUT)/elab/elab_$*.log; exit 1; }
	@echo "elab $*: clean"

# SIMULATION
# Unit tests read dv/unit/<unit>/sources.f and the harness tb_<unit>.
$(UNIT_RUNS): unit-%:
	@u=$$(echo $* | sed 's/-[a-z]*$$//'); b=$$(echo $* | sed 's/.*-//'); \
	$(MAKE) --no-print-directory run-unit UNIT=$$u BUILD=$$b

run-unit:
	$(call sim_cocotb,$(OUT)/test/unit-$(UNIT)-$(BUILD),test_$(UNIT),tb_$(UNIT),\
	  $(BZF_ROOT)/rtl/pkg/bzf_cfg_$(BUILD)_pkg.sv $(BZF_ROOT)/rtl/pkg/bzf_pkg.sv \
	  -f $(BZF_ROOT)/dv/unit/$(UNIT)/sources.f $(BZF_ROOT)/dv/unit/$(UNIT)/tb_$(UNIT).sv,\
	  $(BZF_ROOT)/dv/unit/$(UNIT):$(BZF_ROOT)/dv,)

$(TOP_RUNS): top-%:
	@t=$$(echo $* | sed 's/-[a-z]*$$//'); b=$$(echo $* | sed 's/.*-//'); \
	$(MAKE) --no-print-directory run-top MODULE=$$t BUILD=$$b

run-top:
	$(call sim_cocotb,$(OUT)/test/top-$(MODULE)-$(BUILD),$(MODULE),bzf_tb,\
	  -f $(BZF_ROOT)/rtl/bzf_$(BUILD).f $(SIM_MODELS) $(BZF_ROOT)/dv/tb/bzf_tb.sv,\
	  $(BZF_ROOT)/dv/tests:$(BZF_ROOT)/dv,$(if $(filter %random_init,$(MODULE)),$(SIM_RANDOM_INIT)))

test:
	@rm -rf $(OUT)/test
	-@$(MAKE) --no-print-directory -k -j$$(nproc) $(UNIT_RUNS) $(TOP_RUNS)
	@$(PYTHON) $(BZF_ROOT)/scripts/collect_results.py $(OUT)/test \
	  --expect $(UNIT_RUNS) $(TOP_RUNS) --known $(BZF_ROOT)/dv/known_failures.txt

# FORMAL PROOFS at small sizes
FORMAL_JOBS := $(basename $(notdir $(wildcard $(BZF_ROOT)/formal/*.sby)))

formal:
	@mkdir -p $(OUT)/formal
	@status=0; for job in $(FORMAL_JOBS); do \
	  rm -rf $(OUT)/formal/$$job; \
	  (cd $(BZF_ROOT)/formal && timeout 1200 sby -f -d $(OUT)/formal/$$job $$job.sby) > $(OUT)/formal/$$job.log 2>&1; \
	  if grep -q "DONE (PASS" $(OUT)/formal/$$job.log; then echo "PASS  formal $$job"; \
	  else echo "FAIL  formal $$job"; tail -5 $(OUT)/formal/$$job.log; status=1; fi; \
	done; exit $$status

# SYNTHESIS at the slow corner, unit by unit and whole
SYNTH_UNITS := bzf_regs bzf_sched bzf_fetch bzf_scratch bzf_array bzf_recip bzf_gram bzf_dom \
               bzf_neu bzf_chol bzf_prod bzf_wr
SYNTH_RUNS  := $(foreach u,$(SYNTH_UNITS),synth-$(u)-large) synth-bzf_top-large synth-bzf_top-small

synth:
	-@$(MAKE) --no-print-directory -k -j2 $(SYNTH_RUNS)
	@$(call synth_summary,$(OUT)/synth)

$(SYNTH_RUNS): synth-%:
	@top=$$(echo $* | sed 's/-[a-z]*$$//'); b=$$(echo $* | sed 's/.*-//'); \
	$(MAKE) --no-print-directory run-synth TOP=$$top BUILD=$$b

run-synth:
	$(call synth_run,$(BUILD),$(TOP),$(OUT)/synth/$(TOP)-$(BUILD))

clean:
	rm -rf $(OUT)

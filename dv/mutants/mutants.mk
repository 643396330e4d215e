# ============================================================================
# mutants.mk
# Mutation runs of the joined units
# ============================================================================

MUTANT_DIR     := $(BUILD)/mutants
MUTANT_TABLE   := dv/mutants/mutants.tsv
MUTANT_JOINED  := dv/mutants/joined.txt
MUTANT_JOBS    ?= 2
MUTANT_TIMEOUT ?= 300

# Every mutant runs a unit testbench or a top-level scenario on a copy of the
# tracked files, so the result depends on the sources of all of them.
MUTANT_INPUTS   = $(MUTANT_TABLE) $(MUTANT_JOINED) $(wildcard dv/mutants/*.py) \
                  $(foreach unit,$(UNIT_NAMES),$(call list_sources,dv/unit/$(unit)/files.f)) \
                  $(TB_SOURCES) dv/tb/files.f dv/channel/zf_channel.py $(TOP_TESTS)

# Filled in per row by the runner
MUTANT_UNIT_COMMAND := $(call sim_run,{files},{top},1,)
MUTANT_LINT_COMMAND := $(VERILATOR) --lint-only -Wno-fatal --top-module {unit} -f $(RTL_LIST)

.PHONY: mutants
mutants: check-tools
	$(call need_file,$(MUTANT_TABLE))
	$(call need_file,$(MUTANT_JOINED))
	$(PYTHON) dv/mutants/run_mutants.py --table $(MUTANT_TABLE) --joined $(MUTANT_JOINED) \
	  --out $(MUTANT_DIR) --jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT) --make '$(MAKE) PYTHON=$(PYTHON)' \
	  --unit-command '$(MUTANT_UNIT_COMMAND)' --lint-command '$(MUTANT_LINT_COMMAND)'

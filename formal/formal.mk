# ============================================================================
# formal.mk
# Proofs of zf_sched, zf_xupd and zf_bufctl
# ============================================================================

# Each proof is an sby file and one of its tasks. A proof passes only when
# sby ends with PASS within FORMAL_TIMEOUT seconds, or its own
# FORMAL_TIMEOUT_NAME. A failure, an undecided
# result, an error or a time-out counts as failed. make formal runs every
# proof in turn, and make ci runs each as a test of its own (formal.NAME).

FORMAL_DIR     := build/formal
FORMAL_TIMEOUT ?= 600
SBY            ?= sby

# Limits of at least twice the wall time of each proof, measured with three
# proofs at once on a shared 8-core machine at a load average of 8 to 25
# (formal proofs page, section 5). The scheduler window proofs keep 1,800 s,
# since with every core busy an earlier version took 942 s and the outer
# contract 847 s. The others take at most half the default limit.
FORMAL_TIMEOUT_sched_window          ?= 1800
FORMAL_TIMEOUT_sched_window_full     ?= 1800
FORMAL_TIMEOUT_sched_outer_contract  ?= 1800
FORMAL_TIMEOUT_xupd_drain            ?= 900
FORMAL_TIMEOUT_xupd_drain_reach      ?= 1500
FORMAL_TIMEOUT_xupd_updates          ?= 900
FORMAL_TIMEOUT_xupd_updates_short    ?= 1200
FORMAL_TIMEOUT_xupd_store_inner_fill ?= 1200
FORMAL_TIMEOUT_xupd_store_outer_step ?= 4500

# $(call formal_record_limit,PROOF): the limit of a proof's result in make ci,
# a minute over the proof's own, so that the proof's limit decides and a
# record never cuts a proof that is still within it.
formal_record_limit = $(shell echo $$(( $(or $(FORMAL_TIMEOUT_$(1)),$(FORMAL_TIMEOUT)) + 60 )))

FORMAL_SCHED_RTL := rtl/zf_pkg.sv rtl/zf_sched_lane.sv rtl/zf_sched_ctrl.sv rtl/zf_sched.sv
FORMAL_BUFCTL_RTL := rtl/zf_pkg.sv rtl/zf_flip_engine.sv rtl/zf_flip_pending.sv rtl/zf_flip_ports.sv \
                     rtl/zf_bufctl.sv
FORMAL_XUPD_RTL  := rtl/zf_pkg.sv rtl/zf_xupd_pkg.sv rtl/zf_gf_pow_pkg.sv rtl/zf_xupd_map.sv \
                    rtl/zf_xupd_alpha.sv rtl/zf_xupd_rules.sv rtl/zf_xupd_store.sv \
                    rtl/zf_xupd_front.sv rtl/zf_xupd_group.sv \
                    rtl/zf_xupd_power12.sv rtl/zf_xupd_power10.sv rtl/zf_xupd.sv

# Small update unit for the drain and group proofs: flip stores of 4 and 2
# rows, enough for the results of the first two cycles, group budgets of 4
# and 3, the second a ring that is not a power of two, and 4 macro classes,
# which keeps the class rooms of the count rules small.
FORMAL_XUPD_SMALL_SET := --set IN_QUEUE_ROWS=4 --set OUT_QUEUE_ROWS=2 --set GROUP_BUDGET_IN=4 \
                         --set GROUP_BUDGET_OUT=3 --set RX_MACROS=4

# Flip stores with two banks, so that a bank sees what a bank of the full
# store sees: the inner one at a quarter of the time scale (inner cap of 10,
# so 10 rows, and two decodes a result), the outer one at the full time
# scale. The outer banks hold 16 rows, not the 34 of a full bank, because
# the slot step with 34 rows was not decided. A bank's owed count does not
# depend on its rows while it stays within them, so a bank of the copy that
# never owes more than 16 shows the same of a full bank. One macro class and
# one update group keep the rooms of the count rules small.
FORMAL_STORE_INNER_SET := --set FLIP_PORTS=2 --set INNER_CAP=10 --set INNER_ENGINES=2 \
                          --set RX_MACROS=1 --set UPD_GROUPS=1
FORMAL_STORE_OUTER_SET := --set FLIP_PORTS=2 --set RX_MACROS=1 --set UPD_GROUPS=1 \
                          --set OUT_QUEUE_ROWS=16
FORMAL_STORE_RTL       := rtl/zf_pkg.sv rtl/zf_xupd_pkg.sv rtl/zf_gf_pow_pkg.sv rtl/zf_xupd_map.sv \
                          rtl/zf_xupd_alpha.sv rtl/zf_xupd_rules.sv rtl/zf_xupd_store.sv \
                          rtl/zf_xupd_front.sv

# Reduced scheduler sizes: 4 inner and 4 outer codewords in one update group,
# one read of each, an inner latency of 1 and a 10-word slot, which leaves the
# same kind of slack as the full slot budget. Both half bounds are the slot
# length, and the commit gap is one cycle, since the full gap of 16 exceeds
# the slot.
FORMAL_SMALL_SET := --set IN_CW=4 --set OUT_CW=4 --set INNER_LATENCY=1 --set SLOT_WORDS=10 \
                    --set UPD_GROUPS=1 --set GROUP_RATE=2 --set SCHED_INNER_BOUND=10 \
                    --set SCHED_OUTER_BOUND=10 --set OUTER_COMMIT_GAP=1

# Lane bound: the full slot, latencies, rates and bounds with 4 inner and 4
# outer codewords. The inner latency of 90 is zf_inner's 12 and the 63 inner
# and 15 solver reads that the small banks leave out, so every half keeps the
# cycle count of the full unit, and the half bounds derive as at full size.
FORMAL_CONTRACT_SET := --set IN_CW=4 --set OUT_CW=4 --set UPD_GROUPS=1 --set GROUP_RATE=2 \
                       --set INNER_LATENCY=90

# Full size at two writes a group port cycle
FORMAL_FULL_SET := --set GROUP_RATE=2

# proof name, sby file, task
FORMAL_PROOFS := \
  xupd_group_outer:formal/zf_xupd_group.sby:outer \
  xupd_group_inner:formal/zf_xupd_group.sby:inner \
  xupd_drain:formal/zf_xupd_updates.sby:drain \
  xupd_drain_reach:formal/zf_xupd_updates.sby:drain_reach \
  xupd_updates:formal/zf_xupd_updates.sby:full \
  xupd_updates_short:formal/zf_xupd_updates.sby:full_short \
  xupd_store_inner:formal/zf_xupd_store.sby:inner \
  xupd_store_inner_fill:formal/zf_xupd_store.sby:inner_fill \
  xupd_store_outer:formal/zf_xupd_store.sby:outer \
  xupd_store_outer_step:formal/zf_xupd_store.sby:outer_step \
  xupd_flip_take:formal/zf_xupd_flip.sby:take \
  bufctl_queue:formal/zf_bufctl_flip.sby:queue \
  bufctl_port_wait:formal/zf_bufctl_flip.sby:port_wait \
  sched_window:formal/zf_sched_window.sby:window \
  sched_window_full:formal/zf_sched_window.sby:full \
  sched_outer_contract:formal/zf_sched_window.sby:late \
  sched_lane_bound:formal/zf_sched_window.sby:bound

# $(call formal_run,PROOF): runs one proof and prints PASS or FAIL with its time
define formal_run
  entry=$(filter $(1):%,$(FORMAL_PROOFS)); \
  rest=$${entry#*:}; file=$${rest%%:*}; task=$${rest#*:}; \
  log=$(FORMAL_DIR)/$(1).log; start=$$(date +%s); \
  if [ -z "$$entry" ]; then echo "error: no proof named $(1)" >&2; exit 1; fi; \
  command -v $(SBY) > /dev/null || { echo "error: $(SBY) not found on PATH" >&2; exit 1; }; \
  timeout $(or $(FORMAL_TIMEOUT_$(1)),$(FORMAL_TIMEOUT)) $(SBY) -f $$file -d $(FORMAL_DIR)/$(1) $$task > $$log 2>&1; \
  status=$$?; seconds=$$(( $$(date +%s) - start )); \
  if [ $$status -eq 0 ] && grep -q 'DONE (PASS' $$log; then \
    echo "PASS $(1) ($$seconds s)"; \
  else \
    if [ $$status -eq 124 ]; then outcome="time-out"; \
    else outcome=$$(grep -o 'DONE ([A-Z]*' $$log | tail -n 1 | sed 's/DONE (//'); fi; \
    failed=$$(sed -n 's/.*summary: *failed assertion [^ ]*\.\([a-z_]*\) at .*/\1/p' $$log | sort -u | tr '\n' ' '); \
    echo "FAIL $(1) ($$seconds s, $${outcome:-no result}$${failed:+, failed $$failed}see $$log)"; exit 1; \
  fi
endef

FORMAL_NAMES := $(foreach proof,$(FORMAL_PROOFS),$(firstword $(subst :, ,$(proof))))
FORMAL_STAMP := $(FORMAL_DIR)/sources.stamp

# File lists of the copies, as list name, copy folder and RTL variable. An
# sby file reads a list as NAME.f beside the copy folder it names, so that
# a file added to the RTL variable reaches every proof that reads the list.
FORMAL_LISTS := xupd:strip:FORMAL_XUPD_RTL \
                xupd_small:strip_xupd_small:FORMAL_XUPD_RTL \
                store_inner:strip_xupd_store_inner:FORMAL_STORE_RTL \
                store_outer:strip_xupd_store_outer:FORMAL_STORE_RTL

formal_list_rtl = $($(word 3,$(subst :, ,$(filter $(1):%,$(FORMAL_LISTS)))))

# $(call formal_inputs,PROOF): the files that one proof reads, which are its
# sby file, the harness files that the file names and the RTL behind the
# stripped copies and lists it names. The copies are all written at once,
# so a proof depends on the RTL behind its own copies, not on the stamp.
formal_sby    = $(word 2,$(subst :, ,$(filter $(1):%,$(FORMAL_PROOFS))))
formal_files  = $(if $(1),$(shell sed -n '/^\[files\]/,/^\[/p' $(1)))
formal_copies = $(filter $(FORMAL_DIR)/%,$(call formal_files,$(call formal_sby,$(1))))
formal_inputs = $(call formal_sby,$(1)) formal/formal.mk formal/strip_sva.py \
                $(filter formal/%,$(call formal_files,$(call formal_sby,$(1)))) \
                $(addprefix rtl/,$(notdir $(filter %.sv,$(call formal_copies,$(1))))) \
                $(foreach list,$(basename $(notdir $(filter %.f,$(call formal_copies,$(1))))), \
                  $(call formal_list_rtl,$(list)))

.PHONY: formal formal-sources $(addprefix formal-,$(FORMAL_NAMES))
formal: $(FORMAL_STAMP)
	@passed=0; failed=0; \
	for name in $(FORMAL_NAMES); do \
	  if $(MAKE) --no-print-directory formal-$$name; then passed=$$((passed + 1)); \
	  else failed=$$((failed + 1)); fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0

# One proof alone, for example make formal-sched_window
$(addprefix formal-,$(FORMAL_NAMES)): formal-%: $(FORMAL_STAMP)
	@$(call formal_run,$*)

# The copies are written once, before any proof reads them, so proofs that
# run in parallel never see a file being written.
$(FORMAL_STAMP): $(sort $(FORMAL_SCHED_RTL) $(FORMAL_XUPD_RTL) $(FORMAL_BUFCTL_RTL)) formal/strip_sva.py \
                 formal/formal.mk
	@$(MAKE) --no-print-directory formal-sources
	@touch $@

formal-sources:
	@python3 formal/strip_sva.py --out $(FORMAL_DIR)/strip \
	  $(sort $(FORMAL_SCHED_RTL) $(FORMAL_XUPD_RTL) $(FORMAL_BUFCTL_RTL)) > /dev/null
	@python3 formal/strip_sva.py --out $(FORMAL_DIR)/strip_contract $(FORMAL_CONTRACT_SET) $(FORMAL_SCHED_RTL) > /dev/null
	@python3 formal/strip_sva.py --out $(FORMAL_DIR)/strip_full $(FORMAL_FULL_SET) $(FORMAL_SCHED_RTL) > /dev/null
	@python3 formal/strip_sva.py --out $(FORMAL_DIR)/strip_small $(FORMAL_SMALL_SET) $(FORMAL_SCHED_RTL) > /dev/null
	@python3 formal/strip_sva.py --out $(FORMAL_DIR)/strip_xupd_small $(FORMAL_XUPD_SMALL_SET) $(FORMAL_XUPD_RTL) > /dev/null
	@python3 formal/strip_sva.py --out $(FORMAL_DIR)/strip_xupd_store_inner $(FORMAL_STORE_INNER_SET) \
	  $(FORMAL_STORE_RTL) > /dev/null
	@python3 formal/strip_sva.py --out $(FORMAL_DIR)/strip_xupd_store_outer $(FORMAL_STORE_OUTER_SET) \
	  $(FORMAL_STORE_RTL) > /dev/null
	@mkdir -p $(FORMAL_DIR)/lists
	@$(foreach list,$(FORMAL_LISTS),printf '%s\n' $(addprefix $(word 2,$(subst :, ,$(list)))/,\
	  $(notdir $($(word 3,$(subst :, ,$(list)))))) > $(FORMAL_DIR)/lists/$(firstword $(subst :, ,$(list))).f;)

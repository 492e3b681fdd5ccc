# Hydroid last-level cache checks and builds

BUILD ?= array
SEED ?=
OUT ?= build
JOBS ?= $(shell nproc)
TEST_TIMEOUT ?= 900
UNIT_TIMEOUT ?= 1500

include tools/tools.mk

SHELL := /bin/bash
MAKEFLAGS += --no-print-directory --output-sync=target
ifeq ($(filter -j%,$(MAKEFLAGS)),)
MAKEFLAGS += -j$(JOBS)
endif

BUILDS := array edge
TOP_array := hyd_llc_array
TOP_edge := hyd_llc_edge
SIM_DEFINES_array :=
SIM_DEFINES_edge := $(SIM_DEFINE)HYD_BUILD_EDGE
ifeq ($(filter $(BUILD),$(BUILDS)),)
$(error BUILD must be one of $(BUILDS), not '$(BUILD)')
endif

TB_F := dv/tb/tb.f
TB_TOP := hyd_tb
TESTLIST := dv/tests/testlist.txt
UNITS := $(sort $(patsubst dv/unit/%/,%,$(dir $(wildcard dv/unit/*/*_tb.f))))
ABS_OUT := $(abspath $(OUT))

.PHONY: all lint test test-units test-top elab formal model synth coverage cq-hit-rate mutants tool-versions clean
.PHONY: lint-start test-start elab-start formal-start coverage-start coverage-report coverage-exclusions

all: lint test elab

# File lists
# A list is flattened into one source per line, with options kept. A missing list
# or source stops the check that reads it.
FLATTEN = flatten() { \
  [ -f "$$1" ] || { echo "missing file list $$1" >&2; return 1; }; \
  local word rest; \
  while read -r word rest || [ -n "$$word" ]; do \
    case "$$word" in \
      ''|//*|[\#]*) ;; \
      -f|-F) flatten "$$rest" || return 1 ;; \
      -*|+*) echo "$$word $$rest" ;; \
      *) [ -f "$$word" ] || { echo "missing source $$word, named in $$1" >&2; return 1; }; \
         echo "$$word" ;; \
    esac; \
  done < "$$1"; \
}

# $(call flist,BUILD): writes $(OUT)/flist/BUILD.f, failing on a missing file. The
# list is written aside and moved in place, because checks that run at the same
# time read it.
flist = $(FLATTEN); mkdir -p $(OUT)/flist && flatten rtl/hyd_$(1).f > $(OUT)/flist/$(1).f.$$$$ && \
  mv $(OUT)/flist/$(1).f.$$$$ $(OUT)/flist/$(1).f

# $(call check,GROUP,NAME,COMMAND): runs one check, with its log under
# $(OUT)/log/GROUP and its result under $(OUT)/results/GROUP
define check
	@mkdir -p $(OUT)/log/$(1) $(OUT)/results/$(1)
	@if ( $(3) ) > $(OUT)/log/$(1)/$(2).log 2>&1; then \
	  echo "PASS 1 0" > $(OUT)/results/$(1)/$(2); \
	  echo "  pass  $(1) $(2)"; \
	else \
	  echo "FAIL 0 1" > $(OUT)/results/$(1)/$(2); \
	  echo "  FAIL  $(1) $(2) ($(OUT)/log/$(1)/$(2).log)"; \
	  tail -n 15 $(OUT)/log/$(1)/$(2).log | sed 's/^/        /'; \
	fi
endef

# $(call summary,GROUP): prints "GROUP: N passed, N failed" and fails if any check
# failed. A result is one line "STATUS PASSED FAILED [NOTE]", and a KNOWN result
# (a listed known failure) counts in neither. A pass noted "known" is a listed run
# that passed, and the summary names it.
define summary
	@[ -d $(OUT)/results/$(1) ] && [ -n "$$(ls -A $(OUT)/results/$(1))" ] || \
	  { echo "$(1): no check ran"; echo "$(1): 0 passed, 1 failed"; exit 1; }
	@cd $(OUT)/results/$(1) && awk ' \
	  $$1 == "KNOWN" { known = known "\n  known  " FILENAME " " substr($$0, index($$0, $$4)); next } \
	  $$1 == "PASS" && $$4 == "known" { ready = ready "\n  pass   " FILENAME } \
	  { passed += $$2; failed += $$3; if ($$1 != "PASS") bad = bad " " FILENAME } \
	  END { \
	    if (known != "") print "Known failures, reported and not counted:" known; \
	    if (ready != "") print "Listed as known and passed, so the test-list line can gate:" ready; \
	    if (bad != "") print "Failed:" bad; \
	    printf "$(1): %d passed, %d failed\n", passed, failed; \
	    exit (failed > 0 || bad != "") }' *
endef

# Lint
# Verilator and slang read each build top with its whole file list.
lint-start:
	@rm -rf $(OUT)/results/lint

lint-verilator-%: lint-start
	$(call check,lint,verilator-$*,$(call flist,$*) && \
	  verilator --lint-only -Wall --top-module $(TOP_$*) lint/verilator.vlt -f $(OUT)/flist/$*.f)

lint-slang-%: lint-start
	$(call check,lint,slang-$*,$(call flist,$*) && \
	  slang -q -f lint/slang.f --top $(TOP_$*) -f $(OUT)/flist/$*.f)

lint: $(foreach b,$(BUILDS),lint-verilator-$(b) lint-slang-$(b))
	$(call summary,lint)

# Tests
# dv/unit/run.sh runs the benches of one unit as dv/unit/runs.txt lists them. A
# top-level test passes when the simulator exits 0 and the log holds "PASS <test>"
# and no FAIL line.
TEST_GROUP := test-$(BUILD)
TEST_OUT := $(OUT)/log/$(TEST_GROUP)
test_runs = $(if $(wildcard $(TESTLIST)),$(shell awk -v build=$(1) -v seed='$(SEED)' \
  '$$1 !~ /^\#/ && NF >= 4 && $$2 == build { print $$1 "." (seed == "" ? $$3 : seed) "." $$4 }' \
  $(TESTLIST) | sort -u))
TEST_RUNS := $(call test_runs,$(BUILD))

VERILATOR_JOBS ?= $(JOBS)
VERILATOR_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j $(VERILATOR_JOBS) \
  -CFLAGS -O1 -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O1 -MAKEFLAGS OPT_GLOBAL=-O1
UNIT_ENV = SIM='$(SIM)' SIM_TOP='$(SIM_TOP)' SIM_SEED='$(SIM_SEED)' SIM_DEFINE='$(SIM_DEFINE)' \
  VERILATOR_FLAGS='$(VERILATOR_FLAGS)'

# $(call unit_result,GROUP,UNIT,LOG,STATUS): the result of a unit runner from its
# summary line. No summary line, or an exit status the summary does not explain,
# adds a failure.
define unit_result
line=$$(grep -E '^$(2): [0-9]+ passed, [0-9]+ failed' $(3) | tail -n 1); \
read -r _ passed _ failed _ <<< "$${line//,/}"; passed=$${passed:-0}; failed=$${failed:-0}; note=""; \
if [ -z "$$line" ]; then note="no summary line"; failed=$$((failed + 1)); \
elif [ $(4) -ne 0 ] && [ $$failed -eq 0 ]; then note="exit $(4)"; failed=1; fi; \
[ $(4) -eq 124 ] && note="time-out after $(UNIT_TIMEOUT) s"; \
if [ $(4) -eq 0 ] && [ $$failed -eq 0 ]; then status=PASS; else status=FAIL; fi; \
echo "$$status $$passed $$failed $$note" > $(OUT)/results/$(1)/unit-$(2); \
printf '  %-5s unit %s: %d passed, %d failed %s(%d s)\n' $$status $(2) $$passed $$failed \
  "$${note:+$$note }" $$((SECONDS - start))
endef

# $(call top_result,GROUP,BUILD,NAME,SEED,STATUS,LOG,EXIT): the result of a
# top-level run. A run listed as known is waived only when target misses are all it
# failed on, that is one FAIL line with no error and at least one miss, no other
# failed assertion and no time-out. It is then reported with its reason and counted
# in neither total. Any other failure of a known run counts, and so does its pass.
# The $fatal that ends a failed test is the testbench's own, not another failure.
define top_result
other=$$(grep -E 'Assertion failed|%Error|%Fatal|^(ERROR|FATAL): ' $(6) | \
  grep -v -E 'hyd_env\.svh:[0-9]+: (.*: )?test [^ ]+ failed$$|hyd_env\.svh:[0-9]+: Verilog \$$stop' | \
  head -n 1 | cut -c 1-120); \
misses_only=no; \
if [ $(7) -eq 0 ] && grep -q "^PASS $(3)\b" $(6) && ! grep -q '^FAIL' $(6); then result=pass; \
elif [ $(7) -eq 124 ]; then result="time-out after $(TEST_TIMEOUT) s"; \
else result="$$( { grep -m 1 '^FAIL' $(6) || grep -m 1 -E 'ERROR|Error' $(6); } | cut -c 1-160)"; \
  result="$${result:-exit $(7)}"; \
  if [ -n "$$other" ]; then case "$$result" in "$$other"*) ;; *) result="$$result; also $$other" ;; esac; \
  elif [ $$(grep -c '^FAIL' $(6)) -eq 1 ] && \
    grep -q -E "^FAIL $(3) 0 errors, [1-9][0-9]* target misses, first: " $(6); then misses_only=yes; fi; \
fi; \
file=$(OUT)/results/$(1)/$(if $(filter $(TEST_GROUP),$(1)),,$(2).)$(3).$(4); \
if [ "$$result" = pass ] && [ "$(5)" = known ]; then \
  echo "PASS 1 0 known" > $$file; \
  printf '  pass  %s seed %s (%d s), listed as known and can now gate\n' $(3) $(4) $$((SECONDS - start)); \
elif [ "$$result" = pass ]; then \
  echo "PASS 1 0" > $$file; \
  printf '  pass  %s seed %s (%d s)\n' $(3) $(4) $$((SECONDS - start)); \
elif [ "$(5)" = known ] && [ $$misses_only = yes ]; then \
  listed=$$(awk -v test=$(3) -v build=$(2) '$$1 == test && $$2 == build && $$4 == "known" \
    { $$1 = $$2 = $$3 = $$4 = ""; sub(/^ +/, ""); print; exit }' $(TESTLIST)); \
  echo "KNOWN 0 0 seed $(4): $$result ($$listed)" > $$file; \
  printf '  known %s seed %s: %s (%s)\n' $(3) $(4) "$$result" "$$listed"; \
else \
  [ "$(5)" != known ] || result="$$result (listed as known, which waives target misses alone)"; \
  echo "FAIL 0 1 $$result" > $$file; \
  printf '  FAIL  %s seed %s: %s (%s)\n' $(3) $(4) "$$result" $(6); \
fi
endef

test-start:
	@rm -rf $(OUT)/results/$(TEST_GROUP) $(TEST_OUT)
	@mkdir -p $(OUT)/results/$(TEST_GROUP) $(TEST_OUT)
	@[ -f $(TESTLIST) ] || { echo "FAIL 0 1 $(TESTLIST) is missing" > $(OUT)/results/$(TEST_GROUP)/testlist; \
	  echo "  FAIL  $(TESTLIST) is missing"; }
	@[ -f $(TESTLIST) ] && [ -z "$(TEST_RUNS)" ] && { echo "FAIL 0 1 no $(BUILD) line in $(TESTLIST)" > \
	  $(OUT)/results/$(TEST_GROUP)/testlist; echo "  FAIL  no $(BUILD) line in $(TESTLIST)"; } || true
	@if ( $(call flist,$(BUILD)) ) > $(TEST_OUT)/flist.log 2>&1; then :; else \
	  echo "FAIL 0 1 file list" > $(OUT)/results/$(TEST_GROUP)/flist; \
	  echo "  FAIL  file list of $(BUILD): $$(cat $(TEST_OUT)/flist.log)"; fi

test-unit-%: test-start
	@log=$(TEST_OUT)/unit-$*.log; start=$$SECONDS; \
	$(UNIT_ENV) timeout $(UNIT_TIMEOUT) bash dv/unit/run.sh $* $(OUT)/unit > $$log 2>&1; rc=$$?; \
	$(call unit_result,$(TEST_GROUP),$*,$$log,$$rc)

test-run-%: test-start
	@set -- $(subst ., ,$*); name=$$1; seed=$$2; status=$$3; \
	log=$(TEST_OUT)/$$name.$$seed.log; start=$$SECONDS; \
	if [ -f $(OUT)/results/$(TEST_GROUP)/flist ]; then echo "file list missing" > $$log; rc=1; else \
	timeout $(TEST_TIMEOUT) $(SIM) -f $(OUT)/flist/$(BUILD).f -f $(TB_F) $(SIM_TOP) $(TB_TOP) \
	  $(SIM_SEED) $$seed $(call SIM_RANDOM_START,$$seed,$(TOP_$(BUILD))) $(SIM_DEFINES_$(BUILD)) \
	  +TEST=$$name +SEED=$$seed > $$log 2>&1; rc=$$?; fi; \
	$(call top_result,$(TEST_GROUP),$(BUILD),$$name,$$seed,$$status,$$log,$$rc)

test-units: test-start $(addprefix test-unit-,$(UNITS))
	$(call summary,$(TEST_GROUP))

test-top: test-start $(addprefix test-run-,$(TEST_RUNS))
	$(call summary,$(TEST_GROUP))

test: test-start $(addprefix test-unit-,$(UNITS)) $(addprefix test-run-,$(TEST_RUNS))
	$(call summary,$(TEST_GROUP))

# The completion-queue hit-rate target in full (50,000 completions, about 45 minutes),
# outside CI; the test list runs its 5,000-completion form
cq-hit-rate: test-start
	@$(MAKE) test-run-cq_hit_rate.1.gate TEST_TIMEOUT=5400
	$(call summary,$(TEST_GROUP))

# Design rules
# Synthesis reads each build top and refuses latches, combinational loops,
# undriven or multiply driven nets and reads past the end of an array. The
# reduced top is read too, because its smaller MSHR file and arrays are the
# ones that are laid out and proved.
ELAB_BUILDS := $(BUILDS) reduced
TOP_reduced := hyd_llc_reduced

elab-start:
	@rm -rf $(OUT)/results/elab

elab-%: elab-start
	$(call check,elab,$*,$(call flist,$*) && $(ELAB_CHECK) $(TOP_$*) $(OUT)/flist/$*.f $(OUT)/elab/$*)

elab: $(foreach b,$(ELAB_BUILDS),elab-$(b))
	$(call summary,elab)

# Formal
# Each proof runs in SymbiYosys and its properties run again as concurrent
# assertions in the simulator, on random stimulus. formal/README.rst lists them
# with their depths: the reorder buffer and MSHR proofs are bounded, the others
# are unbounded.
FORMAL_OUT := $(ABS_OUT)/formal
FORMAL_PROOFS := hash xbar rsp-return fifo mem-hold
FORMAL_BENCHES := xbar rsp-return fifo mem-hold

FORMAL_SRC_xbar := rtl/common/hyd_pkg.sv rtl/xbar/hyd_xbar.sv
FORMAL_SRC_rsp-return := rtl/common/hyd_pkg.sv rtl/common/hyd_rr_arb.sv rtl/xbar/hyd_rsp_return.sv
FORMAL_SRC_fifo := rtl/common/hyd_fifo.sv
FORMAL_SRC_mem-hold := rtl/common/hyd_pkg.sv rtl/common/hyd_fifo.sv rtl/common/hyd_rr_arb.sv \
  rtl/mem/hyd_mem_err_queue.sv rtl/mem/hyd_mem_fill_issue.sv rtl/mem/hyd_mem_port.sv

# Tasks of a proof with more than one configuration
FORMAL_TASKS_fifo := depth2 depth3

# Proofs kept beside their sources
-include formal/formal.mk

formal-start:
	@rm -rf $(OUT)/results/formal

# A proof passes only if every task ends in PASS; a timeout or an undecided
# induction fails it. File names spell the proof's name with underscores.
formal_file = $(subst -,_,$(1))

formal-%-proof: formal-start
	$(call check,formal,$*-proof,mkdir -p $(FORMAL_OUT) && cd formal && \
	  if [ -n "$(FORMAL_TASKS_$*)" ]; then \
	    for task in $(FORMAL_TASKS_$*); do \
	      sby -f -d $(FORMAL_OUT)/$*-$$task $(call formal_file,$*).sby $$task && \
	      grep -q "^PASS" $(FORMAL_OUT)/$*-$$task/status || exit 1; \
	    done; \
	  else \
	    sby -f -d $(FORMAL_OUT)/$* $(call formal_file,$*).sby && grep -q "^PASS" $(FORMAL_OUT)/$*/status; \
	  fi)

formal-hash-sim: formal-start
	$(call check,formal,hash-sim,$(SIM) rtl/common/hyd_pkg.sv formal/hyd_hash_prop.sv formal/hyd_hash_tb.sv \
	  $(SIM_TOP) hyd_hash_tb $(SIM_SEED) 1 && grep -q '^PASS hash_properties' $(OUT)/log/formal/hash-sim.log)

formal-%-sim: formal-start
	$(call check,formal,$*-sim,$(SIM) $(FORMAL_SRC_$*) formal/hyd_$(call formal_file,$*)_prop.sv \
	  formal/hyd_$(call formal_file,$*)_tb.sv $(SIM_TOP) hyd_$(call formal_file,$*)_tb $(SIM_SEED) 1 && \
	  grep -q '^PASS $(call formal_file,$*)_properties' $(OUT)/log/formal/$*-sim.log)

formal: $(foreach p,$(FORMAL_PROOFS),formal-$(p)-proof) formal-hash-sim \
  $(foreach b,$(FORMAL_BENCHES),formal-$(b)-sim)
	$(call summary,formal)

# Protocol models, outside CI
model:
	@if [ -f model/Makefile ]; then $(MAKE) -C model; \
	elif [ -f model/run.sh ]; then bash model/run.sh; \
	else echo "model: neither model/Makefile nor model/run.sh exists"; exit 1; fi

# Full-size synthesis of both builds at the slow corner, macros as black boxes.
# Worst paths, cell counts, the netlist and the table of cells, flops and slack
# per unit (units.txt) go to $(OUT)/synth/BUILD.
synth-%:
	@( $(call flist,$*) )
	$(SYNTH) $(TOP_$*) $(OUT)/flist/$*.f syn/hyd.sdc $(OUT)/synth/$*

synth: $(foreach b,$(BUILDS),synth-$(b))

# Coverage
# Verilator builds the top-level testbench of both builds and the unit testbenches
# with line, branch and user coverage, and runs every test of the test list and
# every Verilator run of dv/unit/runs.txt. The RAMs are plain arrays here, which
# keeps the builds short, and SYNTHESIS is defined so that assertion code does not
# count as RTL. HYD_HAND_DRAW draws random bursts step by step under the same rules
# as the constraints, because Verilator sends every randomize() call to a solver.
# The figures are Verilator's own line and branch summaries over the rtl/ points
# of the top-level runs of both builds. The test plan's cover points
# are cover properties and coverpoints of the same name, and one is met when every
# bin of it was hit in some run.
COV_OUT := $(OUT)/coverage
COV_GROUP := coverage
COV_GOAL := 90
COV_PLAN := doc/testplan.rst
# Cover points that no test reaches yet, one a line with its reason; a listed
# point that is missed is reported and not counted, like a known test
COV_KNOWN := dv/tests/cover_known.txt
COV_CONFIG := lint/coverage.vlt
COV_FLAGS := $(COV_CONFIG) --coverage-line --coverage-user +define+SYNTHESIS +define+HYD_BEHAVIORAL_RAM \
  +define+HYD_HAND_DRAW
COV_RUNS := $(foreach b,$(BUILDS),$(addprefix $(b).,$(call test_runs,$(b))))

# Every line range of the exclusions must hold what its marker names, because an
# edit above a range moves the source under it. This is checked before any build.
COV_RANGE_CHECK := python3 lint/check_coverage_ranges.py $(COV_CONFIG)

coverage-start:
	@rm -rf $(OUT)/results/$(COV_GROUP) $(COV_OUT)
	@mkdir -p $(OUT)/results/$(COV_GROUP) $(COV_OUT)/data $(COV_OUT)/log
	$(call check,$(COV_GROUP),exclusions,$(COV_RANGE_CHECK))

coverage-exclusions:
	@$(COV_RANGE_CHECK)

coverage-build-%: coverage-start
	@start=$$SECONDS; ( $(call flist,$*) ) && \
	verilator $(VERILATOR_FLAGS) $(COV_FLAGS) $(patsubst $(SIM_DEFINE)%,+define+%,$(SIM_DEFINES_$*)) \
	  --top-module $(TB_TOP) -Mdir $(COV_OUT)/$* -f $(OUT)/flist/$*.f -f $(TB_F) > $(COV_OUT)/log/build-$*.log 2>&1 && \
	  echo "  built the $* testbench ($$((SECONDS - start)) s)" || \
	  { echo "FAIL 0 1 build" > $(OUT)/results/$(COV_GROUP)/build-$*; \
	    echo "  FAIL  $* testbench build ($(COV_OUT)/log/build-$*.log)"; tail -n 15 $(COV_OUT)/log/build-$*.log; }

coverage-run-%: $(foreach b,$(BUILDS),coverage-build-$(b))
	@set -- $(subst ., ,$*); build=$$1; name=$$2; seed=$$3; status=$$4; \
	log=$(COV_OUT)/log/$$build.$$name.$$seed.log; start=$$SECONDS; \
	timeout $(TEST_TIMEOUT) $(COV_OUT)/$$build/V$(TB_TOP) +TEST=$$name +SEED=$$seed +verilator+seed+$$seed \
	  +verilator+coverage+file+$(COV_OUT)/data/$$build.$$name.$$seed.dat > $$log 2>&1; rc=$$?; \
	$(call top_result,$(COV_GROUP),$$build,$$name,$$seed,$$status,$$log,$$rc)

coverage-unit-%: coverage-start
	@log=$(COV_OUT)/log/unit-$*.log; start=$$SECONDS; \
	$(UNIT_ENV) VERILATOR_FLAGS='$(VERILATOR_FLAGS) $(COV_FLAGS)' TOOLS=verilator \
	  COVERAGE_DIR=$(abspath $(COV_OUT))/data timeout $(UNIT_TIMEOUT) bash dv/unit/run.sh $* $(COV_OUT)/unit \
	  > $$log 2>&1; rc=$$?; \
	$(call unit_result,$(COV_GROUP),$*,$$log,$$rc)

# Report
# summary.txt holds the figures, annotated/ the RTL with uncovered points marked
# %00, and covers.txt each cover point of the plan with its bins and bins hit.
# verilator_coverage reads the sources, so it runs from the repository root.
define COV_POINTS
FNR == NR { plan[$$1] = 1; order[++size] = $$1; next }
/^C '/ {
  count = $$NF + 0; text = $$0; type = ""; name = ""; hier = ""
  sub(/^C '/, "", text); sub(/' [0-9]+$$/, "", text)
  fields = split(text, pairs, "\001")
  for (i = 1; i <= fields; i++) {
    split(pairs[i], pair, "\002")
    if (pair[1] == "t") type = pair[2]; else if (pair[1] == "o") name = pair[2]; else if (pair[1] == "h") hier = pair[2]
  }
  if (type == "user") bin = name
  else if (type == "covergroup") { split(hier, part, "."); name = part[2]; bin = part[3] }
  else next
  if (!(name in plan)) next
  if (!((name, bin) in seen)) { seen[name, bin] = 0; bins[name]++ }
  if (count > 0 && !seen[name, bin]) { seen[name, bin] = 1; hit[name]++ }
}
END { for (i = 1; i <= size; i++) print order[i], bins[order[i]] + 0, hit[order[i]] + 0 }
endef
export COV_POINTS

COV_RESULT = $(OUT)/results/$(COV_GROUP)
cov_rtl = { head -n 1 $(1); grep -P "^C '\x01f\x02rtl/" $(1); } > $(2)
cov_percent = awk -v name=$(2) '$$1 == name && $$2 == ":" { sub(/%/, "", $$3); print $$3 }' $(1)

coverage-report: $(addprefix coverage-run-,$(COV_RUNS)) $(addprefix coverage-unit-,$(UNITS))
	@cd $(COV_OUT) && if ls data/array.*.dat data/edge.*.dat > /dev/null 2>&1 && \
	  verilator_coverage --write top.dat data/array.*.dat data/edge.*.dat && \
	  verilator_coverage --write all.dat data/*.dat && \
	  $(call cov_rtl,top.dat,top-rtl.dat) && $(call cov_rtl,all.dat,all-rtl.dat); then :; \
	else echo "  FAIL  no coverage data of both builds"; touch top.dat; fi
	@verilator_coverage --annotate $(COV_OUT)/annotated $(COV_OUT)/top-rtl.dat > $(COV_OUT)/top.txt 2>&1; \
	verilator_coverage --annotate $(COV_OUT)/annotated-all $(COV_OUT)/all-rtl.dat > $(COV_OUT)/all.txt 2>&1; \
	for figure in line branch; do \
	  value=$$($(call cov_percent,$(COV_OUT)/top.txt,$$figure)); \
	  if [ -n "$$value" ] && awk -v value=$$value 'BEGIN { exit !(value >= $(COV_GOAL)) }'; then \
	    echo "PASS 1 0 $$value%" > $(COV_RESULT)/$$figure; \
	  else echo "FAIL 0 1 $${value:-no} % of $$figure points hit, below $(COV_GOAL)%" > $(COV_RESULT)/$$figure; fi; \
	done
	@awk '/^---+$$/ { on = (prev == "Cover points") } { prev = $$0 } on && /^   \* - ``/' $(COV_PLAN) | grep -o '``[A-Za-z0-9_]*``' | \
	  tr -d '`' > $(COV_OUT)/plan.txt; \
	[ -s $(COV_OUT)/plan.txt ] || echo "FAIL 0 1 no cover points in $(COV_PLAN)" > $(COV_RESULT)/cover-plan; \
	awk "$$COV_POINTS" $(COV_OUT)/plan.txt $(COV_OUT)/top.dat > $(COV_OUT)/covers.txt; \
	while read -r name bins hit; do \
	  reason=$$(awk -v name=$$name '$$1 == name { $$1 = ""; sub(/^ +/, ""); print; exit }' $(COV_KNOWN)); \
	  if [ $$bins -gt 0 ] && [ $$hit -eq $$bins ]; then echo "PASS 1 0" > $(COV_RESULT)/cover-$$name; \
	  elif [ -n "$$reason" ]; then echo "KNOWN 0 0 missed, $$hit of $$bins bins hit ($$reason)" > $(COV_RESULT)/cover-$$name; \
	  else echo "FAIL 0 1 $$hit of $$bins bins hit" > $(COV_RESULT)/cover-$$name; fi; \
	done < $(COV_OUT)/covers.txt
	@{ echo "Top-level tests of both builds"; grep -E '^ +(line|branch) ' $(COV_OUT)/top.txt; \
	  echo "Top-level tests and unit testbenches"; grep -E '^ +(line|branch) ' $(COV_OUT)/all.txt; \
	  echo "Files with the most uncovered points (in $(COV_OUT)/annotated)"; \
	  grep -c '%00' $(COV_OUT)/annotated/* 2> /dev/null | awk -F: '$$2 > 0 { print "  " $$2, $$1 }' | \
	    sort -nr | head -n 8; \
	  awk '$$2 > 0 && $$2 == $$3 { met++ } END { printf "Cover points: %d of %d met\n", met, NR }' \
	    $(COV_OUT)/covers.txt; \
	  awk '!($$2 > 0 && $$2 == $$3) { print "  missed " $$1 ", " $$3 " of " $$2 " bins" }' $(COV_OUT)/covers.txt; \
	} | tee $(COV_OUT)/summary.txt

coverage: coverage-report
	$(call summary,$(COV_GROUP))

# Mutants
# Rows of the units named in dv/mutants/enabled.txt, each on its own copy of the tree.
# unit-build-UNIT compiles the unit's sources alone (the top with the whole array
# list), which tells a mutant that does not build from one that a test kills.
mutants:
	@bash dv/mutants/run.sh --enabled --jobs $(JOBS) --out $(OUT)/mutants

unit-build-%:
	@mkdir -p $(OUT)/flist
	@( $(FLATTEN); if [ $* = top ]; then flatten rtl/hyd_array.f; else \
	  flatten rtl/common/common.f && { [ $* = common ] || flatten rtl/$*/$*.f; }; fi ) > $(OUT)/flist/unit-$*.f
	@$(SIM) $(SIM_LINT) -f $(OUT)/flist/unit-$*.f

tool-versions:
	@$(TOOL_VERSIONS)

clean:
	rm -rf $(OUT)

# Gate level
# The reduced build top is synthesized with the stages that guide the equivalence
# proof. Its netlist, with the PDK's cell models and the macros' own models, runs
# one top-level test and the X-start reset check, and is proved equal to the RTL.
# GATE_NETLIST may name another synthesized netlist of the same top, which is then
# proved without stages unless GATE_STAGES names them.
# GATE_ROUTED names a routed netlist for a second proof, GATE_ROUTED_TOP its top
# (the reduced top, or one of its units at the reduced configuration) and
# GATE_ROUTED_STAGES the stages of the synthesis it came from. Outside CI.
GATE_BUILD := reduced
GATE_TOP := hyd_llc_reduced
GATE_TEST ?= idle_hit_latency
GATE_SEED ?= 1
GATE_ROUTED ?=
GATE_ROUTED_TOP ?= $(GATE_TOP)
GATE_ROUTED_STAGES ?= $(GATE_OUT)/synth/stages
GATE_ROUTED_PARAMETERS := $(if $(filter-out $(GATE_TOP),$(GATE_ROUTED_TOP)),Cfg=hyd_pkg::HydReducedCfg)
GATE_OUT := $(OUT)/gate
GATE_SYNTH_NETLIST := $(GATE_OUT)/synth/$(GATE_TOP).v
GATE_NETLIST ?= $(GATE_SYNTH_NETLIST)
GATE_STAGES ?= $(if $(filter $(GATE_SYNTH_NETLIST),$(GATE_NETLIST)),$(GATE_OUT)/synth/stages,-)
GATE_CELLS := $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v)) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATE_SOURCES := rtl/common/hyd_pkg.sv rtl/common/hyd_secded_pkg.sv rtl/common/hyd_macro_pkg.sv \
  $(sort $(wildcard rtl/common/macros/*.sv)) $(GATE_CELLS) $(GATE_NETLIST) dv/gate/hyd_gate_top.sv
GATE_DEFINES := $(SIM_DEFINE)HYD_BUILD_REDUCED $(SIM_DEFINE)HYD_DUT=hyd_gate_top \
  $(SIM_DEFINE)HYD_GATE_NETLIST=$(GATE_TOP)

.PHONY: gate gate-start gate-synth gate-test gate-xreset gate-equiv gate-equiv-routed gate-units
.PHONY: gate-check-test gate-check-xreset gate-check-equiv gate-check-equiv-routed

gate-start:
	@rm -rf $(OUT)/results/gate

$(GATE_SYNTH_NETLIST): $(wildcard rtl/*.f rtl/*/*.f rtl/*/*.sv) syn/hyd.sdc tools/gate_synth.sh tools/synth.tcl
	@( $(call flist,$(GATE_BUILD)) )
	$(GATE_SYNTH) $(GATE_TOP) $(OUT)/flist/$(GATE_BUILD).f syn/hyd.sdc $(GATE_OUT)/synth

gate-synth: $(GATE_SYNTH_NETLIST)

# The test passes on the same log lines as in RTL simulation. It runs in four states
# from X, not from the random start of the RTL runs, because the simulator runs a
# netlist under random start far slower and in three times the memory.
GATE_TEST_LOG := $(OUT)/log/gate/test-$(GATE_TEST).log

gate-check-test: gate-start $(GATE_NETLIST)
	$(call check,gate,test-$(GATE_TEST),$(SIM) $(SIM_GATE) $(GATE_SOURCES) -f $(TB_F) $(GATE_DEFINES) \
	  $(SIM_TOP) $(TB_TOP) $(SIM_SEED) $(GATE_SEED) +TEST=$(GATE_TEST) +SEED=$(GATE_SEED) && \
	  grep -q '^PASS $(GATE_TEST)\b' $(GATE_TEST_LOG) && ! grep -q '^FAIL' $(GATE_TEST_LOG))

# Four states from X, with no random start
gate-check-xreset: gate-start $(GATE_NETLIST)
	$(call check,gate,xreset,$(SIM) $(SIM_GATE) $(GATE_SOURCES) dv/gate/hyd_gate_xreset_tb.sv \
	  $(SIM_DEFINE)HYD_GATE_NETLIST=$(GATE_TOP) $(SIM_TOP) hyd_gate_xreset_tb $(SIM_SEED) 1 && \
	  grep -q '^PASS gate_xreset' $(OUT)/log/gate/xreset.log)

gate-check-equiv: gate-start $(GATE_NETLIST)
	$(call check,gate,equiv,$(call flist,$(GATE_BUILD)) && $(GATE_EQUIV) $(GATE_TOP) \
	  $(OUT)/flist/$(GATE_BUILD).f $(GATE_NETLIST) $(GATE_STAGES) $(GATE_OUT)/equiv)

# A missing routed netlist fails the check
gate-check-equiv-routed: gate-start
	$(call check,gate,equiv-routed,[ -n "$(GATE_ROUTED)" ] && [ -f "$(GATE_ROUTED)" ] || \
	  { echo "no routed netlist: set GATE_ROUTED"; exit 1; }; $(call flist,$(GATE_BUILD)) && \
	  $(GATE_EQUIV) $(GATE_ROUTED_TOP) $(OUT)/flist/$(GATE_BUILD).f $(GATE_ROUTED) $(GATE_ROUTED_STAGES) \
	  $(GATE_OUT)/equiv-routed $(GATE_ROUTED_PARAMETERS))

# Unit layouts
# GATE_LAYOUT names the layout flow's results folder, with a folder for each unit.
# Every unit there with a routed netlist is proved against its RTL module at the
# reduced configuration, guided by the stages of its own synthesis. The top is
# read from the netlist's first module line. The synchronizers keep their default
# parameters, as in the top. GATE_UNIT_NETLIST=1_2_yosys.v proves the units'
# synthesized netlists instead.
GATE_LAYOUT ?=
GATE_UNIT_NETLIST ?= 6_final.v
GATE_SYNCHRONIZERS := reset_sync power_fail_sync
GATE_LAYOUT_UNITS = $(notdir $(patsubst %/,%,$(dir $(wildcard $(GATE_LAYOUT)/*/$(GATE_UNIT_NETLIST)))))

gate-check-unit-%: gate-start
	$(call check,gate,unit-$*,netlist=$(GATE_LAYOUT)/$*/$(GATE_UNIT_NETLIST); \
	  top=$$(sed -n 's/^module \([A-Za-z0-9_]*\).*/\1/p' $$netlist | head -n 1) && [ -n "$$top" ] && \
	  $(call flist,$(GATE_BUILD)) && $(GATE_EQUIV) $$top $(OUT)/flist/$(GATE_BUILD).f $$netlist \
	  $(GATE_LAYOUT)/$*/$(GATE_LAYOUT_STAGES) $(GATE_OUT)/unit/$* \
	  $(if $(filter $(GATE_SYNCHRONIZERS),$*),,Cfg=hyd_pkg::HydReducedCfg))

# Each target ends in the group's summary, which fails if a check failed
gate-test gate-xreset gate-equiv gate-equiv-routed: gate-%: gate-check-%
	$(call summary,gate)

gate-units: $(addprefix gate-check-unit-,$(GATE_LAYOUT_UNITS))
	$(call summary,gate)

gate: gate-check-test gate-check-xreset gate-check-equiv $(if $(GATE_ROUTED),gate-check-equiv-routed)
	$(call summary,gate)

# Place and route, outside CI
# Each unit of the reduced configuration is synthesized and laid out on its own
# from syn/config.mk and syn/hyd.sdc, one unit after another. The layout check then
# reads the flow's logs and reports of every unit, and fails on any that is missing.
PNR_UNITS ?= port xbar rsp slice mem regs reset_sync power_fail_sync
PNR_WORK := $(ABS_OUT)/layout

.PHONY: pnr
pnr:
	@mkdir -p $(PNR_WORK)
	@for unit in $(PNR_UNITS); do \
	  start=$$SECONDS; \
	  $(PNR) $$unit $(PNR_WORK) > $(PNR_WORK)/$$unit.log 2>&1 && result=done || result=FAIL; \
	  printf '  %-5s layout of %s (%d s, %s)\n' $$result $$unit $$((SECONDS - start)) $(PNR_WORK)/$$unit.log; \
	done
	python3 syn/check_layout.py $(PNR_WORK) $(PNR_UNITS)

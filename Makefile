# Hydroid last-level cache checks and builds

BUILD ?= array
SEED ?=
OUT ?= build
JOBS ?= $(shell nproc)
TEST_TIMEOUT ?= 900
UNIT_TIMEOUT ?= 900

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
UNITS := $(sort $(patsubst dv/unit/%/run.sh,%,$(wildcard dv/unit/*/run.sh)))
ABS_OUT := $(abspath $(OUT))

.PHONY: all lint test test-units test-top elab formal model synth coverage mutants tool-versions clean
.PHONY: lint-start test-start elab-start formal-start coverage-start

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

# $(call flist,BUILD): writes $(OUT)/flist/BUILD.f, failing on a missing file
flist = $(FLATTEN); mkdir -p $(OUT)/flist && flatten rtl/hyd_$(1).f > $(OUT)/flist/$(1).f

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
# (a listed known failure) counts in neither.
define summary
	@[ -d $(OUT)/results/$(1) ] && [ -n "$$(ls -A $(OUT)/results/$(1))" ] || \
	  { echo "$(1): no check ran"; echo "$(1): 0 passed, 1 failed"; exit 1; }
	@cd $(OUT)/results/$(1) && awk ' \
	  $$1 == "KNOWN" { known = known "\n  known  " FILENAME " " substr($$0, index($$0, $$4)); next } \
	  { passed += $$2; failed += $$3; if ($$1 != "PASS") bad = bad " " FILENAME } \
	  END { \
	    if (known != "") print "Known failures, reported and not counted:" known; \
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
# Each unit testbench run.sh prints its own "N passed, N failed". A top-level test
# passes when the simulator exits 0 and the log holds "PASS <test>" and no FAIL line.
TEST_GROUP := test-$(BUILD)
TEST_OUT := $(OUT)/log/$(TEST_GROUP)
TEST_RUNS := $(if $(wildcard $(TESTLIST)),$(shell awk -v build=$(BUILD) -v seed='$(SEED)' \
  '$$1 !~ /^\#/ && NF >= 4 && $$2 == build { print $$1 "." (seed == "" ? $$3 : seed) "." $$4 }' \
  $(TESTLIST) | sort -u))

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
	HYD_BUILD_DIR=$(ABS_OUT)/unit/$* timeout $(UNIT_TIMEOUT) bash dv/unit/$*/run.sh > $$log 2>&1; rc=$$?; \
	line=$$(grep -E '^([A-Za-z_-]+: )?[0-9]+ passed, [0-9]+ failed' $$log | tail -n 1 | sed 's/^[A-Za-z_-]*: //'); \
	passed=$$(echo "$$line" | awk '{ print $$1 + 0 }'); failed=$$(echo "$$line" | awk '{ print $$3 + 0 }'); \
	if [ -z "$$line" ]; then note="no summary line"; failed=$$((failed + 1)); \
	elif [ $$rc -ne 0 ] && [ $$failed -eq 0 ]; then note="exit $$rc"; failed=1; \
	else note=""; fi; \
	[ $$rc -eq 124 ] && note="time-out after $(UNIT_TIMEOUT) s"; \
	if [ $$rc -eq 0 ] && [ $$failed -eq 0 ]; then status=PASS; else status=FAIL; fi; \
	echo "$$status $$passed $$failed $$note" > $(OUT)/results/$(TEST_GROUP)/unit-$*; \
	printf '  %-5s unit %s: %d passed, %d failed %s(%d s)\n' $$status $* $$passed $$failed \
	  "$${note:+$$note }" $$((SECONDS - start))

test-run-%: test-start
	@set -- $(subst ., ,$*); name=$$1; seed=$$2; status=$$3; \
	log=$(TEST_OUT)/$$name.$$seed.log; start=$$SECONDS; \
	if [ -f $(OUT)/results/$(TEST_GROUP)/flist ]; then echo "file list missing" > $$log; rc=1; else \
	timeout $(TEST_TIMEOUT) $(SIM) -f $(OUT)/flist/$(BUILD).f -f $(TB_F) $(SIM_TOP) $(TB_TOP) \
	  $(SIM_SEED) $$seed $(SIM_DEFINES_$(BUILD)) +TEST=$$name +SEED=$$seed > $$log 2>&1; rc=$$?; fi; \
	if [ $$rc -eq 0 ] && grep -q "^PASS $$name\b" $$log && ! grep -q '^FAIL' $$log; then result=pass; \
	elif [ $$rc -eq 124 ]; then result="time-out after $(TEST_TIMEOUT) s"; \
	else result="$$(grep -m 1 -E '^FAIL|ERROR|Error' $$log | cut -c 1-120)"; result="$${result:-exit $$rc}"; fi; \
	if [ "$$status" = known ]; then \
	  listed=$$(awk -v test=$$name -v build=$(BUILD) '$$1 == test && $$2 == build && $$4 == "known" \
	    { $$1 = $$2 = $$3 = $$4 = ""; sub(/^ +/, ""); print; exit }' $(TESTLIST)); \
	  echo "KNOWN 0 0 seed $$seed: $$result ($$listed)" > $(OUT)/results/$(TEST_GROUP)/$$name.$$seed; \
	  printf '  known %s seed %s: %s (%s)\n' $$name $$seed "$$result" "$$listed"; \
	elif [ "$$result" = pass ]; then \
	  echo "PASS 1 0" > $(OUT)/results/$(TEST_GROUP)/$$name.$$seed; \
	  printf '  pass  %s seed %s (%d s)\n' $$name $$seed $$((SECONDS - start)); \
	else \
	  echo "FAIL 0 1 $$result" > $(OUT)/results/$(TEST_GROUP)/$$name.$$seed; \
	  printf '  FAIL  %s seed %s: %s (%s)\n' $$name $$seed "$$result" $$log; \
	fi

test-units: test-start $(addprefix test-unit-,$(UNITS))
	$(call summary,$(TEST_GROUP))

test-top: test-start $(addprefix test-run-,$(TEST_RUNS))
	$(call summary,$(TEST_GROUP))

test: test-start $(addprefix test-unit-,$(UNITS)) $(addprefix test-run-,$(TEST_RUNS))
	$(call summary,$(TEST_GROUP))

# Design rules
# Synthesis reads each build top and refuses latches, combinational loops and
# undriven or multiply driven nets.
elab-start:
	@rm -rf $(OUT)/results/elab

elab-%: elab-start
	$(call check,elab,$*,$(call flist,$*) && $(ELAB_CHECK) $(TOP_$*) $(OUT)/flist/$*.f $(OUT)/elab/$*)

elab: $(foreach b,$(BUILDS),elab-$(b))
	$(call summary,elab)

# Formal
# The hash proof runs in SymbiYosys, and its concurrent form in the simulator.
FORMAL_OUT := $(ABS_OUT)/formal

formal-start:
	@rm -rf $(OUT)/results/formal

formal-hash-proof: formal-start
	$(call check,formal,hash-proof,mkdir -p $(FORMAL_OUT) && cd formal && \
	  sby -f -d $(FORMAL_OUT)/hash hash.sby && grep -q "^PASS " $(FORMAL_OUT)/hash/status)

formal-hash-sim: formal-start
	$(call check,formal,hash-sim,$(SIM) rtl/common/hyd_pkg.sv formal/hyd_hash_prop.sv formal/hyd_hash_tb.sv \
	  $(SIM_TOP) hyd_hash_tb $(SIM_SEED) 1 && grep -q '^PASS hash_properties' $(OUT)/log/formal/hash-sim.log)

formal: formal-hash-proof formal-hash-sim
	$(call summary,formal)

# Protocol models, outside CI
model:
	@if [ -f model/Makefile ]; then $(MAKE) -C model; \
	elif [ -f model/run.sh ]; then bash model/run.sh; \
	else echo "model: neither model/Makefile nor model/run.sh exists"; exit 1; fi

# Full-size synthesis of both builds at the slow corner, macros as black boxes.
# Worst paths, cell counts and the netlist go to $(OUT)/synth/BUILD.
synth-%:
	@( $(call flist,$*) )
	$(SYNTH) $(TOP_$*) $(OUT)/flist/$*.f syn/hyd.sdc $(OUT)/synth/$*

synth: $(foreach b,$(BUILDS),synth-$(b))

# Coverage
# Verilator builds the testbench with line and branch coverage and runs every test
# line of the build. The report is written to $(OUT)/coverage/$(BUILD).
COV_OUT := $(OUT)/coverage/$(BUILD)
COV_GROUP := coverage-$(BUILD)
VERILATOR_TB_FLAGS := --binary --timing --assert -Wno-fatal --x-initial unique --x-assign unique

coverage-start:
	@rm -rf $(OUT)/results/$(COV_GROUP) $(COV_OUT)
	@mkdir -p $(OUT)/results/$(COV_GROUP) $(COV_OUT)/data

coverage-build: coverage-start
	@echo "  building the $(BUILD) testbench with coverage"
	@( $(call flist,$(BUILD)) ) && \
	verilator $(VERILATOR_TB_FLAGS) --coverage-line --coverage-user -j $(JOBS) \
	  $(patsubst $(SIM_DEFINE)%,+define+%,$(SIM_DEFINES_$(BUILD))) --top-module $(TB_TOP) \
	  -Mdir $(COV_OUT)/obj -f $(OUT)/flist/$(BUILD).f -f $(TB_F) > $(COV_OUT)/build.log 2>&1 || \
	  { echo "FAIL 0 1 build" > $(OUT)/results/$(COV_GROUP)/build; \
	    echo "  FAIL  coverage build ($(COV_OUT)/build.log)"; tail -n 15 $(COV_OUT)/build.log; }

coverage-run-%: coverage-build
	@set -- $(subst ., ,$*); name=$$1; seed=$$2; status=$$3; log=$(COV_OUT)/$$name.$$seed.log; \
	if [ -x $(COV_OUT)/obj/V$(TB_TOP) ]; then \
	  timeout $(TEST_TIMEOUT) $(COV_OUT)/obj/V$(TB_TOP) +TEST=$$name +SEED=$$seed +verilator+seed+$$seed \
	    +verilator+rand+reset+2 +verilator+coverage+file+$(COV_OUT)/data/$$name.$$seed.dat > $$log 2>&1; rc=$$?; \
	else rc=1; fi; \
	if [ $$rc -eq 0 ] && grep -q "^PASS $$name\b" $$log && ! grep -q '^FAIL' $$log; then r="PASS 1 0"; \
	elif [ "$$status" = known ]; then r="KNOWN 0 0 seed $$seed"; else r="FAIL 0 1"; fi; \
	echo "$$r" > $(OUT)/results/$(COV_GROUP)/$$name.$$seed; echo "  $${r%% *} $$name seed $$seed"

coverage: coverage-build $(addprefix coverage-run-,$(TEST_RUNS))
	@if ls $(COV_OUT)/data/*.dat > /dev/null 2>&1; then \
	  verilator_coverage --write-info $(COV_OUT)/coverage.info $(COV_OUT)/data/*.dat && \
	  verilator_coverage --annotate $(COV_OUT)/annotated $(COV_OUT)/data/*.dat > $(COV_OUT)/annotate.log && \
	  awk -F'[:,]' '/^SF:/ { rtl = ($$2 ~ /(^|\/)rtl\//) } \
	    rtl && /^DA:/ { lines++; if ($$3 > 0) hit++ } \
	    rtl && /^BRDA:/ && $$4 != "block" { branches++; if ($$5 != "-" && $$5 > 0) taken++ } \
	    END { printf "RTL lines %d of %d (%.1f%%), branches %d of %d (%.1f%%)\n", \
	      hit, lines, lines ? 100 * hit / lines : 0, taken, branches, branches ? 100 * taken / branches : 0 }' \
	    $(COV_OUT)/coverage.info | tee $(COV_OUT)/summary.txt; \
	else echo "coverage: no test produced coverage data"; fi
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

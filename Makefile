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

.PHONY: all lint test test-units test-top elab formal model synth coverage cq-hit-rate mutants tool-versions clean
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
	  $(SIM_SEED) $$seed $(call SIM_RANDOM_START,$$seed,$(TOP_$(BUILD))) $(SIM_DEFINES_$(BUILD)) \
	  +TEST=$$name +SEED=$$seed > $$log 2>&1; rc=$$?; fi; \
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

# The completion-queue hit-rate target in full (50,000 completions, about 45 minutes),
# outside CI; the test list runs its 5,000-completion form
cq-hit-rate: test-start
	@$(MAKE) test-run-cq_hit_rate.1.gate TEST_TIMEOUT=5400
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
# Each proof runs in SymbiYosys and its properties run again as concurrent
# assertions in the simulator, on random stimulus. Every proof is unbounded
# (mode prove), so none states a depth. formal/README.rst lists them.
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
# Worst paths, cell counts and the netlist go to $(OUT)/synth/BUILD.
synth-%:
	@( $(call flist,$*) )
	$(SYNTH) $(TOP_$*) $(OUT)/flist/$*.f syn/hyd.sdc $(OUT)/synth/$*

synth: $(foreach b,$(BUILDS),synth-$(b))

# Coverage
# Verilator builds the top-level testbench and the unit testbenches with line and
# branch coverage, runs every test line of the build and the units' own runs, and
# merges them. Only the RTL files of the build's list are counted, and
# lint/coverage.vlt holds the exclusions, each with its reason. The RAM wrappers are
# plain arrays here (same function as the macro tiles), which keeps the build short.
# The report is written to $(OUT)/coverage/$(BUILD). The check fails below
# COV_GOAL percent of lines or of branches, and when a cover point of the test plan
# is not met. A plan entry is matched by a cover property or a coverpoint of the
# same name, and is met when every bin of it was hit.
COV_OUT := $(OUT)/coverage/$(BUILD)
COV_GROUP := coverage-$(BUILD)
COV_GOAL := 90
COV_PLAN := doc/testplan.rst
# The array build has a memory port per slice, so no two slices contend for one
COV_PLAN_SKIP_array := edge_arbitration
COV_UNIT_JOBS ?= 2
VERILATOR_COV_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-initial unique --x-assign unique --coverage-line --coverage-user +define+HYD_BEHAVIORAL_RAM \
  -CFLAGS -O1 -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O1 OPT_GLOBAL=-O1" lint/coverage.vlt

# Top-level runs start with every flop at zero. From a random state the tag array
# assertions fire at the first clock edge, before reset reaches the stage flops.
COV_INIT ?= 0

# Unit testbenches, as their run.sh builds and runs them under Verilator. A run is
# its plusargs joined by @.
COV_UNITS := mem-one mem-two port-array port-edge regs-array regs-edge slice throttle xbar-array xbar-edge
cov_unit = $(firstword $(subst -, ,$(1)))
COV_TOP_mem := mem_tb
COV_TOP_port := port_tb
COV_TOP_regs := regs_tb
COV_TOP_slice := hyd_slice_tb
COV_TOP_throttle := throttle_tb
COV_TOP_xbar := xbar_tb
COV_DEFINES_mem-one := MEM_TB_CLIENTS=1 MEM_TB_FIRST_SLICE=2
COV_DEFINES_mem-two := MEM_TB_CLIENTS=2 MEM_TB_FIRST_SLICE=0
COV_DEFINES_port-edge := PORT_TB_EDGE
COV_DEFINES_regs-edge := HYD_BUILD_EDGE
COV_DEFINES_xbar-edge := XBAR_TB_EDGE
COV_RUNS_mem := $(foreach s,1 2 3,+seed=$(s)@+verilator+seed+$(s))
COV_RUNS_port := +verilator+seed+1
COV_RUNS_regs := +verilator+seed+1
COV_RUNS_slice := $(foreach t,hit_latency dr1 dr2 dr3 sr3 errors noway youngest caps flush_pending \
  flush_writes clean_inv clean_scope power_fail events stash watermark youngest_cap flush_hold \
  walk_rate cap_keep count_lag,+TEST=$(t)@+REQUESTS=0@+verilator+seed+1) \
  +TEST=random@+REQUESTS=1000@+verilator+seed+1
COV_RUNS_throttle := $(foreach s,1 2 3,+verilator+seed+$(s)@+verilator+rand+reset+2)
COV_RUNS_xbar := $(foreach s,1 2 3,+seed=$(s)@+verilator+seed+$(s))

# Report: lines and branches per unit over the counted files, and the uncovered
# runs of lines. A line counts when a coverage point spans it, and a branch is an
# arm of an if, else if, case or ?: operator. Points are merged over
# instances and parameter sets. Points between `ifndef SYNTHESIS and its `else or
# `endif are assertion code and not counted.
define COV_REPORT
function mark_assertions(file, source, text, number, depth, skip) {
  source = root "/" file; number = 0; depth = 0; skip = 0
  while ((getline text < source) > 0) {
    number++
    if (text ~ /^[ \t]*`if(n?def)[ \t]/) {
      depth++
      if (!skip && text ~ /^[ \t]*`ifndef[ \t]+SYNTHESIS/) skip = depth
    } else if (text ~ /^[ \t]*`(else|elsif)/ && skip == depth) {
      skip = 0
    } else if (text ~ /^[ \t]*`endif/) {
      if (skip == depth) skip = 0
      depth--
    }
    if (skip) assertion[file, number] = 1
  }
  close(source)
}
FILENAME == ARGV[1] { counted[$$1] = 1; mark_assertions($$1); next }
FILENAME == ARGV[2] { plan[$$1] = 0; plan_order[++plan_size] = $$1; next }
/^C '/ {
  count = $$NF + 0; text = $$0
  sub(/^C '/, "", text); sub(/' [0-9]+$$/, "", text)
  fields = split(text, pairs, "\001")
  for (key in point) delete point[key]
  for (i = 1; i <= fields; i++) { split(pairs[i], pair, "\002"); point[pair[1]] = pair[2] }
  if (point["t"] == "user" || point["t"] == "covergroup") {
    names = (point["t"] == "user") ? point["o"] : point["h"]
    parts = split(names, name, ".")
    if (point["t"] == "covergroup") parts--
    for (i = 1; i <= parts; i++) if (name[i] in plan) {
      plan[name[i]]++; plan_hit[name[i]] += (count > 0)
    }
    next
  }
  file = point["f"]
  if (!(file in counted) || ((file, point["l"]) in assertion)) next
  span = ("S" in point) ? point["S"] : point["l"]
  ranges = split(span, range, ",")
  for (r = 1; r <= ranges; r++) {
    if (split(range[r], ends, "-") == 1) ends[2] = ends[1]
    for (line = ends[1] + 0; line <= ends[2] + 0; line++) {
      key = file SUBSEP line
      if (!(key in lines)) { lines[key] = 0; files[file] = 1 }
      if (count > 0) lines[key] = 1
    }
  }
  if (point["o"] != "block") {
    key = file SUBSEP point["l"] SUBSEP point["n"] SUBSEP point["o"]
    if (!(key in branches)) branches[key] = 0
    if (count > 0) branches[key] = 1
  }
}
function unit_of(file, parts) { split(file, parts, "/"); return parts[2] }
function percent(hit, total) { return total ? 100 * hit / total : 100 }
END {
  for (key in lines) {
    split(key, part, SUBSEP); unit = unit_of(part[1]); units[unit] = 1
    line_total[unit]++; line_hit[unit] += lines[key]
    if (part[2] + 0 > last[part[1]]) last[part[1]] = part[2] + 0
  }
  for (key in branches) {
    split(key, part, SUBSEP); unit = unit_of(part[1]); units[unit] = 1
    branch_total[unit]++; branch_hit[unit] += branches[key]
    if (!branches[key]) printf "%s:%d %s\n", part[1], part[2], part[4] > missed
  }
  for (unit in units) {
    printf "%-8s %5d of %5d  %5.1f%%   %5d of %5d  %5.1f%%\n", unit, line_hit[unit], line_total[unit], \
      percent(line_hit[unit], line_total[unit]), branch_hit[unit], branch_total[unit], \
      percent(branch_hit[unit], branch_total[unit]) > table
    all_lines += line_total[unit]; all_line_hit += line_hit[unit]
    all_branches += branch_total[unit]; all_branch_hit += branch_hit[unit]
  }
  printf "%.1f %.1f %d %d %d %d\n", percent(all_line_hit, all_lines), percent(all_branch_hit, all_branches), \
    all_line_hit, all_lines, all_branch_hit, all_branches > total
  for (i = 1; i <= plan_size; i++) {
    entry = plan_order[i]
    if (!plan[entry]) status = "absent"
    else if (plan_hit[entry] < plan[entry]) status = "missed " plan_hit[entry] " of " plan[entry]
    else status = "met"
    printf "%s %s\n", entry, status > covers
  }
  for (file in files) {
    start = 0; size = 0
    for (line = 1; line <= last[file] + 1; line++) {
      key = file SUBSEP line
      if ((key in lines) && lines[key] == 0) {
        if (!start) start = line
        stop = line; size++
      } else if ((key in lines) || line > last[file]) {
        if (start) printf "%5d  %s:%d-%d\n", size, file, start, stop > uncovered
        start = 0; size = 0
      }
    }
  }
}
endef
export COV_REPORT

coverage-start:
	@rm -rf $(OUT)/results/$(COV_GROUP) $(COV_OUT)
	@mkdir -p $(OUT)/results/$(COV_GROUP) $(COV_OUT)/data $(COV_OUT)/unit

coverage-build: coverage-start
	@echo "  building the $(BUILD) testbench with coverage"
	@start=$$SECONDS; ( $(call flist,$(BUILD)) ) && \
	verilator $(VERILATOR_COV_FLAGS) -j $(JOBS) \
	  $(patsubst $(SIM_DEFINE)%,+define+%,$(SIM_DEFINES_$(BUILD))) --top-module $(TB_TOP) \
	  -Mdir $(COV_OUT)/obj -f $(OUT)/flist/$(BUILD).f -f $(TB_F) > $(COV_OUT)/build.log 2>&1 && \
	  echo "  built the $(BUILD) testbench ($$((SECONDS - start)) s)" || \
	  { echo "FAIL 0 1 build" > $(OUT)/results/$(COV_GROUP)/build; \
	    echo "  FAIL  coverage build ($(COV_OUT)/build.log)"; tail -n 15 $(COV_OUT)/build.log; }

coverage-run-%: coverage-build
	@set -- $(subst ., ,$*); name=$$1; seed=$$2; status=$$3; log=$(COV_OUT)/$$name.$$seed.log; \
	if [ -x $(COV_OUT)/obj/V$(TB_TOP) ]; then \
	  timeout $(TEST_TIMEOUT) $(COV_OUT)/obj/V$(TB_TOP) +TEST=$$name +SEED=$$seed +verilator+seed+$$seed \
	    +verilator+rand+reset+$(COV_INIT) +verilator+coverage+file+$(COV_OUT)/data/top-$$name.$$seed.dat \
	    > $$log 2>&1; rc=$$?; \
	else rc=1; fi; \
	if [ $$rc -eq 0 ] && grep -q "^PASS $$name\b" $$log && ! grep -q '^FAIL' $$log; then r="PASS 1 0"; \
	elif [ "$$status" = known ]; then r="KNOWN 0 0 seed $$seed"; else r="FAIL 0 1"; fi; \
	echo "$$r" > $(OUT)/results/$(COV_GROUP)/$$name.$$seed; echo "  $${r%% *} $$name seed $$seed"

coverage-unit-%: coverage-start
	@unit=$(call cov_unit,$*); obj=$(COV_OUT)/unit/$*; start=$$SECONDS; \
	if verilator $(VERILATOR_COV_FLAGS) -j $(COV_UNIT_JOBS) $(addprefix +define+,$(COV_DEFINES_$*)) \
	    -f dv/unit/$$unit/$${unit}_tb.f --top-module $(COV_TOP_$(call cov_unit,$*)) -Mdir $$obj \
	    > $$obj.build.log 2>&1; then \
	  run=0; for args in $(COV_RUNS_$(call cov_unit,$*)); do \
	    run=$$((run + 1)); log=$$obj.$$run.log; \
	    timeout $(UNIT_TIMEOUT) $$obj/V$(COV_TOP_$(call cov_unit,$*)) $${args//@/ } \
	      +verilator+coverage+file+$(COV_OUT)/data/unit-$*.$$run.dat > $$log 2>&1; rc=$$?; \
	    if [ $$rc -eq 0 ] && ! grep -qE '^FAIL|^ERROR|%Error' $$log; then r="PASS 1 0"; else r="FAIL 0 1 $$log"; fi; \
	    echo "$$r" > $(OUT)/results/$(COV_GROUP)/unit-$*.$$run; echo "  $${r%% *} unit $* $${args//@/ }"; \
	  done; echo "  ran unit $* ($$((SECONDS - start)) s)"; \
	else \
	  echo "FAIL 0 1 build" > $(OUT)/results/$(COV_GROUP)/unit-$*; \
	  echo "  FAIL  unit $* coverage build ($$obj.build.log)"; tail -n 15 $$obj.build.log; \
	fi

coverage: coverage-build $(addprefix coverage-run-,$(TEST_RUNS)) $(addprefix coverage-unit-,$(COV_UNITS))
	@printf '%s\n' "$$COV_REPORT" > $(COV_OUT)/report.awk
	@if ls $(COV_OUT)/data/*.dat > /dev/null 2>&1; then \
	  cd $(COV_OUT) && grep '^rtl/' $(ABS_OUT)/flist/$(BUILD).f > counted.txt && \
	  awk '$$0 == "Cover points" { on = 1 } on && /^   \* - ``/' $(CURDIR)/$(COV_PLAN) | \
	    grep -o '``[A-Za-z0-9_]*``' | tr -d '`' | grep -vxF -f <(printf '%s\n' $(COV_PLAN_SKIP_$(BUILD))) \
	    > plan.txt && \
	  verilator_coverage --write all.dat data/*.dat && \
	  verilator_coverage --write-info coverage.info all.dat && \
	  awk -v root=$(CURDIR) -v table=units.txt -v total=total.txt -v uncovered=gaps.txt -v missed=missed.txt \
	    -v covers=covers.txt -f report.awk counted.txt plan.txt all.dat && \
	  sort -k 1,1nr -k 2 gaps.txt > uncovered.txt && sort -t : -k 1,1 -k 2n missed.txt > branches.txt && \
	  { printf 'RTL coverage of the %s build, top-level tests and unit testbenches\n\n' $(BUILD); \
	    printf '%-8s %-23s  %s\n' unit lines branches; sort units.txt; \
	    awk '{ printf "%-8s %5d of %5d  %5.1f%%   %5d of %5d  %5.1f%%\n", "total", $$3, $$4, $$1, $$5, $$6, $$2 }' total.txt; \
	    if ls data/top-*.dat > /dev/null 2>&1; then \
	      verilator_coverage --write top.dat data/top-*.dat && \
	      awk -v root=$(CURDIR) -v table=top-units.txt -v total=top-total.txt -v uncovered=/dev/null -v missed=/dev/null \
	        -v covers=/dev/null -f report.awk counted.txt plan.txt top.dat && \
	      awk '{ printf "\nTop-level tests alone: lines %.1f%%, branches %.1f%%\n", $$1, $$2 }' top-total.txt; fi; \
	    printf '\nLargest uncovered runs of lines (all in uncovered.txt, sources in annotated/):\n'; \
	    head -n 20 uncovered.txt; printf '\nUncovered branches (all in branches.txt):\n'; \
	    head -n 20 branches.txt; \
	    printf '\nCover points of the test plan: %d of %d met, %d absent from the testbench (covers.txt)\n' \
	      $$(grep -c ' met$$' covers.txt) $$(wc -l < plan.txt) $$(grep -c ' absent$$' covers.txt); \
	    grep -v ' met$$' covers.txt | head -n 20; } | tee summary.txt && cd $(CURDIR) && \
	  verilator_coverage --annotate $(COV_OUT)/annotated $(COV_OUT)/all.dat > $(COV_OUT)/annotate.log && \
	  if awk -v goal=$(COV_GOAL) '{ exit !($$1 >= goal && $$2 >= goal) }' $(COV_OUT)/total.txt; then \
	    echo "PASS 1 0" > $(OUT)/results/$(COV_GROUP)/goal; \
	  else \
	    echo "FAIL 0 1 below $(COV_GOAL)% ($$(awk '{ print "lines " $$1 "%, branches " $$2 "%" }' \
	      $(COV_OUT)/total.txt))" > $(OUT)/results/$(COV_GROUP)/goal; \
	    echo "  FAIL  coverage below $(COV_GOAL)% of lines or branches"; \
	  fi && \
	  if [ -s $(COV_OUT)/plan.txt ] && ! grep -qv ' met$$' $(COV_OUT)/covers.txt; then \
	    echo "PASS 1 0" > $(OUT)/results/$(COV_GROUP)/cover-points; \
	  else \
	    echo "FAIL 0 1 $$(grep -cv ' met$$' $(COV_OUT)/covers.txt) cover points not met" \
	      > $(OUT)/results/$(COV_GROUP)/cover-points; \
	    echo "  FAIL  cover points of the test plan not met ($(COV_OUT)/covers.txt)"; \
	  fi || { echo "FAIL 0 1 report" > $(ABS_OUT)/results/$(COV_GROUP)/goal; echo "  FAIL  coverage report"; }; \
	else echo "FAIL 0 1 no coverage data" > $(OUT)/results/$(COV_GROUP)/goal; \
	  echo "  FAIL  no test produced coverage data"; fi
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

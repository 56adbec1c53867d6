SHELL := /bin/bash
HASH := \#

include tools/tools.mk

BUILD := build
INCDIRS := rtl/include rtl/common
# The PDK macros behind the RAM wrappers are read from their simulation models.
MACRO_LIST := dv/macros/macros.f
MACRO_MODELS := $(shell cat $(MACRO_LIST))
TOP := lk_lsu
TOP_FILES := rtl/lk_lsu.f
UNIT_LIST := rtl/units.list
LINT_WAIVERS := rtl/lint_waivers.vlt
TEST_LIST := dv/unit/tests.list
KNOWN_ISSUES := doc/known_issues.rst
MUTANT_TABLE := dv/mutants/mutants.tsv
MUTANT_UNITS := dv/mutants/units.list
MUTANT_WAIVERS := dv/mutants/waivers.tsv
TEST_TIMEOUT := 600
MODEL_TIMEOUT := 300

.PHONY: ci lint elab test model mutants test-ids check-tools check-units check-tests clean FORCE

ci: lint test elab mutants formal coverage

check-tools:
	@for tool in $(firstword $(SIM)) $(firstword $(ELAB_LINT)) verilator slang eqy; do \
	  command -v $$tool > /dev/null || { echo "$$tool is not on PATH"; exit 1; }; \
	done

# SIZE VARIANTS
VARIANTS := default lq32 lq96 sq24 sq64 flt256 flt2048
params.default :=
params.lq32 := LQ_ENTRIES=32
params.lq96 := LQ_ENTRIES=96
params.sq24 := SQ_ENTRIES=24
params.sq64 := SQ_ENTRIES=64
params.flt256 := FLT_COUNTERS=256
params.flt2048 := FLT_COUNTERS=2048
# Layout only: the LQ's entry array is past the layout's cell limit even at 32 entries.
params.lq8 := LQ_ENTRIES=8

# BUILDS UNDER CHECK
# A build is named MODULE.VARIANT, and unit tops take the variant "unit".
UNIT_PAIRS := $(shell sed -e 's/$(HASH).*//' $(UNIT_LIST) 2>/dev/null | awk 'NF == 2 {print $$1 ":" $$2}')
UNITS := $(foreach pair,$(UNIT_PAIRS),$(firstword $(subst :, ,$(pair))))
LINT_BUILDS := $(VARIANTS:%=$(TOP).%) $(UNITS:%=%.unit)
ELAB_BUILDS := $(LINT_BUILDS)

module_of = $(firstword $(subst ., ,$1))
variant_of = $(word 2,$(subst ., ,$1))
params_of = $(params.$(call variant_of,$1))
files_of = $(if $(filter unit,$(call variant_of,$1)),$(patsubst $(call module_of,$1):%,%,$(filter $(call module_of,$1):%,$(UNIT_PAIRS))),$(TOP_FILES))

# $(call logged,BUILD,COMMAND,LOG,LABEL) keeps a passing tool quiet and prints the log of a failing one.
logged = mkdir -p $(dir $3); if [ ! -f "$(call files_of,$1)" ]; then echo "FAILED      $4 ($(or $(call files_of,$1),the file list) is missing)"; exit 1; fi; if $2 > $3 2>&1; then echo "ok          $4"; else cat $3; echo "FAILED      $4 (log $3)"; exit 1; fi

check-units: $(UNIT_LIST)
	@awk '{sub(/$(HASH).*/, "")} NF != 0 && NF != 2 {print FILENAME ":" FNR ": expected <module> <file-list>"; bad = 1} END {exit bad}' $<

# LINT
lint: $(LINT_BUILDS:%=$(BUILD)/lint/%.verilator) $(LINT_BUILDS:%=$(BUILD)/lint/%.slang)
	@echo "lint: $(words $(LINT_BUILDS)) builds clean under Verilator and slang"

$(BUILD)/lint/%.verilator: $(LINT_WAIVERS) FORCE | check-units
	@$(call logged,$*,verilator --lint-only -Wall $(LINT_WAIVERS) $(INCDIRS:%=+incdir+%) -f $(MACRO_LIST) -f $(call files_of,$*) --top-module $(call module_of,$*) $(addprefix -G,$(call params_of,$*)),$@.log,lint $* verilator)

$(BUILD)/lint/%.slang: FORCE | check-units
	@$(call logged,$*,slang -q -Werror $(INCDIRS:%=-I %) -f $(MACRO_LIST) -f $(call files_of,$*) --top $(call module_of,$*) $(addprefix -G ,$(call params_of,$*)),$@.log,lint $* slang)

# ELABORATION CHECK
elab: $(ELAB_BUILDS:%=$(BUILD)/elab/%.log)
	@echo "elab: $(words $(ELAB_BUILDS)) builds free of latches, loops, undriven and multiply driven nets"

$(BUILD)/elab/%.log: FORCE | check-units
	@$(call logged,$*,$(call elab_lint,$(call files_of,$*),$(call module_of,$*),$(call params_of,$*),$(INCDIRS),$(MACRO_MODELS)),$@,elab $*)

# UNIT TESTS
# A run is named TEST.SEED[.NAME-VALUE ...] after its line in the test list.
ALL_TEST_IDS := $(shell sed -e 's/$(HASH).*//' $(TEST_LIST) 2>/dev/null | awk 'NF {id = $$1 "." $$2; for (i = 3; i <= NF; i++) {p = $$i; sub(/^-G/, "", p); sub(/=/, "-", p); id = id "." p} print id}')
TEST_IDS := $(ALL_TEST_IDS)
KNOWN_TESTS := $(shell sed -n 's/^ *\* - `*\([A-Za-z0-9_]*\)`*.*/\1/p' $(KNOWN_ISSUES) 2>/dev/null)

test_name = $(word 1,$(subst ., ,$1))
test_seed = $(word 2,$(subst ., ,$1))
# A line's -G words are parameters and its + words plusargs. +TEST=NAME picks a
# top-level test and +CASE=FILE its case file, which the known-issues list names
# top_NAME or top_NAME_FILE. A known-issues row may also name a single seed of a
# test, as KEY_sSEED.
test_words = $(subst -,=,$(wordlist 3,$(words $(subst ., ,$1)),$(subst ., ,$1)))
test_params = $(filter-out +%,$(call test_words,$1))
test_plusargs = $(filter +%,$(call test_words,$1))
test_key = $(call test_name,$1)$(patsubst +TEST=%,_%,$(filter +TEST=%,$(call test_plusargs,$1)))$(patsubst +CASE=%,_%,$(filter +CASE=%,$(call test_plusargs,$1)))
test_files = $(firstword $(wildcard dv/unit/$(call test_name,$1)/files.f dv/$(call test_name,$1)/files.f) dv/unit/$(call test_name,$1)/files.f)
test_label = $(strip $(call test_key,$1) seed $(call test_seed,$1) $(call test_params,$1) $(filter-out +TEST=% +CASE=%,$(call test_plusargs,$1)))
test_known = $(filter $(call test_key,$1) $(call test_key,$1)_s$(call test_seed,$1),$(KNOWN_TESTS))
known_note = $(if $(call test_known,$1), (known issue))

# $(call pick_run,NAME,IDS) is the first run of IDS with that id, test or key.
pick_run = $(or $(firstword $(filter $1 $1.%,$2)),$(firstword $(foreach id,$2,$(if $(filter $1,$(call test_key,$(id))),$(id)))))

ifdef ONLY
TEST_IDS := $(call pick_run,$(ONLY),$(TEST_IDS))
endif
TEST_STATUS := $(TEST_IDS:%=$(BUILD)/test/%/status)

check-tests: $(TEST_LIST) $(KNOWN_ISSUES)
	@sed -e 's/$(HASH).*//' $< | awk 'NF {ok = $$1 ~ /^[A-Za-z0-9_]+$$/ && $$2 ~ /^[0-9]+$$/; for (i = 3; i <= NF; i++) ok = ok && $$i ~ /^(-G|\+)[A-Za-z_][A-Za-z0-9_]*=[A-Za-z0-9_]+$$/; if (!ok) {print "$<: bad line: " $$0; bad = 1} $$1 = $$1; if (seen[$$0]++) {print "$<: listed twice: " $$0; bad = 1}} END {exit bad}'

test: $(TEST_STATUS) | check-tests
	@passed=0; failed=0; unexpected=0; \
	for pair in $(foreach id,$(TEST_IDS),$(id):$(call test_key,$(id)):$(if $(call test_known,$(id)),yes,no)); do \
	  id=$${pair%%:*}; known=$${pair##*:}; name=$${pair#*:}; name=$${name%:*}; \
	  if [ "$$(cat $(BUILD)/test/$$id/status)" = PASS ]; then \
	    passed=$$((passed + 1)); \
	    if [ $$known = yes ]; then echo "$$name passes and can leave $(KNOWN_ISSUES)"; fi; \
	  else \
	    failed=$$((failed + 1)); \
	    if [ $$known = no ]; then unexpected=$$((unexpected + 1)); fi; \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	if [ $(words $(TEST_IDS)) = 0 ]; then echo "no test runs are listed in $(TEST_LIST)"; exit 1; fi; \
	[ $$unexpected = 0 ]

# The status file holds PASS, FAIL, BUILD-ERROR or TIMEOUT. The recipe itself never
# fails, so that every run finishes and the summary above decides.
$(BUILD)/test/%/status: FORCE
	@dir=$(@D); rm -rf $$dir; mkdir -p $$dir; \
	files=$(call test_files,$*); log=$$dir/sim.log; note=; \
	if [ ! -f $$files ]; then \
	  result=FAIL; note="$$files is missing"; \
	elif ! timeout -k 10 $(TEST_TIMEOUT) $(call sim_build,$$files,tb,$(call test_params,$*)) > $$dir/build.log 2>&1; then \
	  result=BUILD-ERROR; note="log $$dir/build.log"; \
	else \
	  timeout -k 10 $(TEST_TIMEOUT) $(call sim_run,$$files,tb,$(call test_params,$*),$(call test_seed,$*),$(call test_plusargs,$*)) > $$log 2>&1; code=$$?; \
	  note="log $$log"; \
	  if [ $$code = 124 ] || [ $$code = 137 ]; then result=TIMEOUT; \
	  elif [ $$code != 0 ]; then result=FAIL; \
	  elif ! grep -qx 'TEST PASSED' $$log; then result=FAIL; note="no TEST PASSED, $$note"; \
	  elif grep -qE '$(SIM_ERROR_RE)' $$log; then result=FAIL; note="error line, $$note"; \
	  else result=PASS; note=; fi; \
	fi; \
	echo $$result > $@; \
	echo "$$(printf '%-11s' $$result) $(call test_label,$*)$${note:+ ($$note)}$(call known_note,$*)"

test-ids:
	@echo $(TEST_IDS)

# MUTANTS
# Rows of the mutant table run once their unit is listed. Each needs the clean run of
# its catching test, which is the line that ONLY= picks for that test.
MUTANT_IDS := $(shell awk -F'\t' 'FILENAME == ARGV[1] {sub(/$(HASH).*/, ""); if (NF) unit[$$1] = 1; next} /^$(HASH)/ || $$1 == "id" {next} $$2 in unit {print $$1}' $(MUTANT_UNITS) $(MUTANT_TABLE) 2>/dev/null)
MUTANT_TESTS := $(shell awk -F'\t' '/^$(HASH)/ || $$1 == "id" {next} $$8 != "" && $$8 != "-" {print $$1 ":" $$8}' $(MUTANT_TABLE) 2>/dev/null)
WAIVED_MUTANTS := $(shell sed -e 's/$(HASH).*//' $(MUTANT_WAIVERS) 2>/dev/null | awk -F'\t' 'NF {print $$1}')

mutants: $(MUTANT_IDS:%=$(BUILD)/mutants/%/status) | $(MUTANT_TABLE) $(MUTANT_UNITS) $(MUTANT_WAIVERS)
	@sed -e 's/$(HASH).*//' $(MUTANT_WAIVERS) | awk -F'\t' 'NF && NF != 2 {print "$(MUTANT_WAIVERS): a waiver is <id> <tab> <reason>: " $$0; bad = 1} NF {n++} END {if (n > 2) {print "$(MUTANT_WAIVERS): at most two waivers"; bad = 1} exit bad}'
	@killed=0; proved=0; survived=0; waived=0; other=0; \
	for id in $(MUTANT_IDS); do \
	  case "$$(cat $(BUILD)/mutants/$$id/status)" in \
	    KILLED) killed=$$((killed + 1));; \
	    EQUIVALENT) proved=$$((proved + 1));; \
	    SURVIVED) case " $(WAIVED_MUTANTS) " in *" $$id "*) waived=$$((waived + 1));; *) survived=$$((survived + 1));; esac;; \
	    *) other=$$((other + 1));; \
	  esac; \
	done; \
	echo "$$killed killed, $$proved proved equivalent, $$survived survived, $$waived waived, $$other not judged"; \
	if [ $(words $(MUTANT_IDS)) = 0 ]; then echo "no mutant row belongs to a unit listed in $(MUTANT_UNITS)"; fi; \
	[ $$survived = 0 ] && [ $$other = 0 ]

mutant_baseline = $(addprefix $(BUILD)/test/,$(addsuffix /status,$(call pick_run,$1,$(ALL_TEST_IDS))))
$(foreach pair,$(MUTANT_TESTS),$(eval $(BUILD)/mutants/$(firstword $(subst :, ,$(pair)))/status: $(call mutant_baseline,$(lastword $(subst :, ,$(pair))))))

$(BUILD)/mutants/%/status: FORCE
	@BUILD=$(BUILD) dv/mutants/run.sh $*

# FORMAL
# Each folder of dv/formal holds one proof, dv/formal/NAME/NAME.sby, run from the repository
# root into $(BUILD)/formal/NAME. Only a PASS counts. An undecided proof, an error or a
# time-out fails the target.
FORMAL_PROOFS := $(sort $(basename $(notdir $(wildcard dv/formal/*/*.sby))))
FORMAL_TIMEOUT := 600

.PHONY: formal

formal: $(FORMAL_PROOFS:%=$(BUILD)/formal/%.result)
	@test -n "$(FORMAL_PROOFS)" || { echo "no dv/formal/*/*.sby found"; exit 1; }; \
	passed=0; failed=0; \
	for proof in $(FORMAL_PROOFS); do \
	  if [ "$$(cat $(BUILD)/formal/$$proof.result 2>/dev/null)" = PASS ]; then passed=$$((passed + 1)); else failed=$$((failed + 1)); fi; \
	done; \
	echo "formal: $$passed passed, $$failed failed"; \
	[ $$failed = 0 ]

# The recipe never fails, so that every proof runs and the summary above decides.
$(BUILD)/formal/%.result: FORCE
	@BUILD=$(BUILD) FORMAL_TIMEOUT=$(FORMAL_TIMEOUT) dv/formal/run.sh $* || true

# PROTOCOL MODELS
MODELS := $(wildcard model/*.m)

model: $(MODELS:model/%.m=$(BUILD)/model/%.log)
	@test -n "$(MODELS)" || { echo "no model/*.m found"; exit 1; }

$(BUILD)/model/%.log: model/%.m FORCE
	@mkdir -p $(@D)
	rumur $< -o $(BUILD)/model/$*.c
	cc -O2 -mcx16 $(BUILD)/model/$*.c -o $(BUILD)/model/$* -lpthread
	@if timeout $(MODEL_TIMEOUT) $(BUILD)/model/$* > $@ 2>&1; then tail -n 4 $@; else cat $@; echo "FAILED      model $*"; exit 1; fi

# COVERAGE
# Line, branch and cover-point coverage in Verilator, over the runs of the coverage list.
# A coverage run is built from the same file list as its test, once per bench and
# parameter set, with the testbench and the existing checkers left uninstrumented.
COVERAGE_MIN := 90
COVERAGE_LIST := dv/coverage/tests.list
COVERAGE_EXCLUSIONS := dv/coverage/exclusions
COVERAGE_CONFIG := dv/coverage/verilator.vlt
COVERAGE_REPORT := dv/coverage/report.py
COVERAGE_COVERS := dv/sva/lk_cov.sv
COVERAGE_TIMEOUT := 900
COVERAGE_BUILD_TIMEOUT := 3600
# The top-level bench's C++ is large. At -O1 its build took 13 CPU minutes against 8 at
# -O0, which saves more than the runs of the coverage list lose by running slower.
COVERAGE_OPT := -O0
# A bind port that names no signal of its target makes an undriven net, which once
# left the split-load covers disabled for good. Such a net fails the build.
COVERAGE_WARN := -Wwarn-IMPLICIT -Werror-IMPLICIT
COVERAGE_ERROR_RE := ^%(Error|Fatal)|^(ERROR|FATAL)\b
COV_DIR := $(BUILD)/coverage
COVERAGE_IDS := $(shell sed -e 's/$(HASH).*//' $(COVERAGE_LIST) 2>/dev/null | awk 'NF {id = $$1 "." $$2; for (i = 3; i <= NF; i++) {p = $$i; sub(/^-G/, "", p); sub(/=/, "-", p); id = id "." p} print id}')
COVERAGE_DATA = $(COVERAGE_IDS:%=$(COV_DIR)/run/%/coverage.dat)

# A build is named after the test and its -G words, so runs that differ only in seed
# and plusargs share it.
cov_space := $(subst ,, )
cov_build = $(call test_name,$1)$(subst $(cov_space),,$(patsubst %,.%,$(subst =,-,$(call test_params,$1))))
cov_build_name = $(word 1,$(subst ., ,$1))
cov_build_params = $(subst -,=,$(wordlist 2,$(words $(subst ., ,$1)),$(subst ., ,$1)))

.PHONY: coverage check-coverage-list

check-coverage-list: $(COVERAGE_LIST) $(TEST_LIST)
	@sed -e 's/$(HASH).*//' $(COVERAGE_LIST) | awk 'NF {$$1 = $$1; print}' | while read -r line; do \
	  sed -e 's/$(HASH).*//' $(TEST_LIST) | awk 'NF {$$1 = $$1; print}' | grep -qxF -- "$$line" \
	    || { echo "$(COVERAGE_LIST): not a line of $(TEST_LIST): $$line"; exit 1; }; \
	done
	@[ -n "$(COVERAGE_IDS)" ] || { echo "$(COVERAGE_LIST) lists no runs"; exit 1; }

coverage: $(COVERAGE_IDS:%=$(COV_DIR)/run/%/status) | check-coverage-list
	@failed=0; for id in $(COVERAGE_IDS); do \
	  [ "$$(cat $(COV_DIR)/run/$$id/status)" = PASS ] || failed=1; \
	done; \
	[ $$failed = 0 ] || { echo "FAILED      coverage (a run did not pass, see above)"; exit 1; }
	@rm -f $(COV_DIR)/merged.dat
	@verilator_coverage --write $(COV_DIR)/merged.dat $(COVERAGE_DATA) > $(COV_DIR)/merge.log 2>&1 \
	  || { cat $(COV_DIR)/merge.log; echo "FAILED      coverage (merge, log $(COV_DIR)/merge.log)"; exit 1; }
	@verilator_coverage --write-info $(COV_DIR)/merged.info $(COV_DIR)/merged.dat >> $(COV_DIR)/merge.log 2>&1 \
	  || { cat $(COV_DIR)/merge.log; echo "FAILED      coverage (info, log $(COV_DIR)/merge.log)"; exit 1; }
	@python3 $(COVERAGE_REPORT) --data $(COV_DIR)/merged.dat --info $(COV_DIR)/merged.info \
	  --exclusions $(COVERAGE_EXCLUSIONS) --sources $(TOP_FILES) --covers $(COVERAGE_COVERS) --known $(KNOWN_ISSUES) \
	  --min $(COVERAGE_MIN) --out $(COV_DIR)/report.txt

# A build is redone when any source changes. Its C++ make takes its compiler jobs from
# the make -j slots through the named-pipe jobserver of GNU make 4.4. It is called as
# COVERAGE_CXX_MAKE, not $(MAKE), so that a dry run prints it rather than running it.
COVERAGE_CXX_MAKE = $(MAKE)
COVERAGE_SOURCES := $(wildcard rtl/*.v rtl/*.f rtl/*/*.v rtl/*/*.vh rtl/*/*.f dv/macros/* dv/sva/*.sv dv/top/* dv/unit/*/*)

$(COV_DIR)/build/%/stamp: $(COVERAGE_CONFIG) $(COVERAGE_SOURCES)
	@dir=$(@D); files=$(call test_files,$(call cov_build_name,$*)); \
	rm -f $@; mkdir -p $$dir; \
	if [ ! -f $$files ]; then echo "FAILED      coverage build $* ($$files is missing)"; exit 1; fi; \
	if timeout -k 10 $(COVERAGE_BUILD_TIMEOUT) verilator --cc --exe --main --timing --assert --coverage-line --coverage-user \
	     -Wno-fatal -Wno-lint -Wno-style $(COVERAGE_WARN) --top-module tb $(COVERAGE_CONFIG) -f $$files \
	     $(addprefix -G,$(call cov_build_params,$*)) -Mdir $$dir > $$dir/build.log 2>&1 \
	   && timeout -k 10 $(COVERAGE_BUILD_TIMEOUT) $(COVERAGE_CXX_MAKE) --no-print-directory -C $$dir -f Vtb.mk \
	     OPT_FAST=$(COVERAGE_OPT) OPT_GLOBAL=$(COVERAGE_OPT) >> $$dir/build.log 2>&1; then \
	  touch $@; echo "built       coverage $*"; \
	else \
	  echo "FAILED      coverage build $* (log $$dir/build.log)"; exit 1; \
	fi

$(foreach id,$(COVERAGE_IDS),$(eval $(COV_DIR)/run/$(id)/status: $(COV_DIR)/build/$(call cov_build,$(id))/stamp))
$(foreach id,$(filter %.+TEST-trace %.+TEST-trace.%,$(COVERAGE_IDS)),$(eval $(COV_DIR)/run/$(id)/status: $(TRACE_STREAMS)))

# A run passes as a test does: exit 0, TEST PASSED and no error line. Its data is kept
# only then, so that the merge fails on a missing file.
$(COV_DIR)/run/%/status: FORCE
	@dir=$(@D); rm -rf $$dir; mkdir -p $$dir; log=$$dir/sim.log; \
	bin=$(COV_DIR)/build/$(call cov_build,$*)/Vtb; \
	timeout -k 10 $(COVERAGE_TIMEOUT) $$bin +verilator+seed+$(call test_seed,$*) \
	  +verilator+coverage+file+$$dir/run.dat $(call test_plusargs,$*) \
	  $(if $(filter +TEST=trace,$(call test_plusargs,$*)),+TRACE_DIR=$(BUILD)/traces) > $$log 2>&1; code=$$?; \
	if [ $$code = 124 ] || [ $$code = 137 ]; then result=TIMEOUT; \
	elif [ $$code != 0 ]; then result=FAIL; \
	elif ! grep -qx 'TEST PASSED' $$log; then result=FAIL; \
	elif grep -qE '$(COVERAGE_ERROR_RE)' $$log; then result=FAIL; \
	elif [ ! -s $$dir/run.dat ]; then result=FAIL; \
	else result=PASS; mv $$dir/run.dat $$dir/coverage.dat; fi; \
	echo $$result > $@; \
	echo "$$(printf '%-11s' $$result) coverage $(call test_label,$*)$$([ $$result = PASS ] || echo " (log $$log)")"

clean:
	rm -rf $(BUILD)

# SYNTHESIS
# The whole block at its default size, or one unit top of the unit list (SYNTH_TOP=lk_dc), at the
# slow corner of the PDK with RVT cells. The RAM macros are read last, as the first library sets
# the time unit.
PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
SYNTH_TOP := $(TOP)
SYNTH_FILES = $(if $(filter $(TOP),$(SYNTH_TOP)),$(TOP_FILES),$(call files_of,$(SYNTH_TOP).unit))
SYNTH_SDC := syn/lk_lsu.sdc
SYNTH_CELL_LIBS := AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz SIMPLE_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib
SYNTH_MACROS := fakeram_256x64 fakeregfile_128x64 fakeregfile_64x64
SYNTH_LIBS := $(SYNTH_CELL_LIBS:%=$(PLATFORM_DIR)/lib/NLDM/asap7sc7p5t_%) $(SYNTH_MACROS:%=$(PLATFORM_DIR)/lib/NLDM/%.lib)
SYNTH_LEFS := $(PLATFORM_DIR)/lef/asap7_tech_1x_201209.lef $(PLATFORM_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef $(SYNTH_MACROS:%=$(PLATFORM_DIR)/lef/%.lef)
# The platform's own list of cells kept out of synthesis.
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYNTH_DIR = $(BUILD)/synth/$(SYNTH_TOP)

.PHONY: synth

synth_recipe = for file in $(SYNTH_LIBS) $(SYNTH_LEFS) $(SYNTH_SDC) $(or $(SYNTH_FILES),"the file list of $(SYNTH_TOP)"); do \
	  [ -f "$$file" ] || { echo "FAILED      synth $(SYNTH_TOP) ($$file is missing)"; exit 1; }; \
	done; \
	dir=$(SYNTH_DIR); rm -rf $$dir; mkdir -p $$dir; \
	if ! $(call synth_run,$(SYNTH_TOP),$(SYNTH_FILES),$(SYNTH_SDC),$$dir,$(SYNTH_LIBS),$(SYNTH_LEFS),$(INCDIRS),$(SYNTH_DONT_USE)) > $$dir/synth.log 2>&1; then \
	  tail -n 20 $$dir/synth.log; echo "FAILED      synth $(SYNTH_TOP) (log $$dir/synth.log)"; exit 1; \
	fi; \
	awk '$$1 ~ /^(worst_slack_ps|total_negative_ps|cells|area_um2)$$/ && $$2 ~ /^-?[0-9.]+$$/ {n++} $$1 == "path" {p++} END {exit !(n == 4 && p >= 10)}' $$dir/summary.txt 2>/dev/null \
	  || { echo "FAILED      synth $(SYNTH_TOP) (no figures in $$dir/summary.txt)"; exit 1; }; \
	grep -E '$(SYNTH_NOTE_RE)' $$dir/synth.log | sed -e 's/^[A-Za-z]*: //' > $$dir/estimate_notes.txt; \
	cat $$dir/summary.txt $$dir/estimate_notes.txt

synth: | check-units
	@$(synth_recipe)

# LAYOUT
# The whole block is far past the size that one layout may take, so each unit top is synthesized,
# placed and routed on its own, from the one flow config and the SDC of synthesis, and its routed
# netlist is proved equal to its RTL. A name MODULE.VARIANT lays the unit out at the sizes of a
# size variant. PNR_JOBS layouts run side by side, each on PNR_CORES cores.
PNR_DC_PARTS := lk_dc_banks lk_dc_tags lk_dc_state lk_dc_svc lk_dc_mshr lk_dc_lookup lk_dc_arb lk_dc_fill lk_dc_wb \
  lk_dc_snoop lk_dc_drain lk_dc_l2
PNR_TLB_PARTS := lk_tlb_entry lk_tlb_port lk_tlb_walk lk_tlb_repl
PNR_DIS_PARTS := lk_dis_filter.flt256 lk_dis_rm_count lk_dis_queue lk_dis_store lk_dis_viol
PNR_SB_PARTS := lk_sb_hold lk_sb_order lk_sb_release lk_sb_entry lk_sb_drain lk_sb_atomic
PNR_LQ_PARTS := lk_lq_age lk_lq_ring lk_lq_reissue.lq32 lk_lq_retire.lq32 lk_lq_scam.lq32 lk_lq_lcam.lq32 \
  lk_lq_entries.lq8
PNR_UNITS := lk_alloc lk_regs lk_agu lk_rpl lk_mdp lk_fwd.sq24 lk_sq.sq24 \
  $(PNR_TLB_PARTS) $(PNR_DIS_PARTS) $(PNR_SB_PARTS) $(PNR_LQ_PARTS) $(PNR_DC_PARTS)
PNR_UNIT := $(firstword $(PNR_UNITS))
PNR_CELL_LIMIT := 40000
PNR_CONFIG := syn/layout.mk
PNR_CHECK := syn/layout_check.py
PNR_CORES := 4
PNR_JOBS := 2
# Units past the limit with no smaller size variant are laid out by their parts, which have no
# parameters. A part is read from the file list of its unit.
PNR_PARTS := $(PNR_TLB_PARTS:%=%:lk_tlb) $(foreach part,$(PNR_DIS_PARTS),$(call module_of,$(part)):lk_dis) \
  $(PNR_SB_PARTS:%=%:lk_sb) $(foreach part,$(PNR_LQ_PARTS),$(call module_of,$(part)):lk_lq) $(PNR_DC_PARTS:%=%:lk_dc)
PNR_MODULE = $(call module_of,$(PNR_UNIT))
PNR_PARAMS = $(if $(call variant_of,$(PNR_UNIT)),$(params.$(call variant_of,$(PNR_UNIT))))
PNR_PARENT = $(or $(patsubst $(PNR_MODULE):%,%,$(filter $(PNR_MODULE):%,$(PNR_PARTS))),$(PNR_MODULE))
PNR_FILES = $(call files_of,$(PNR_PARENT).unit)
PNR_DIR = $(BUILD)/pnr/$(PNR_UNIT)
PNR_NETLIST = $(PNR_DIR)/flow/results/asap7/$(PNR_MODULE)/base/6_final.v

.PHONY: pnr pnr-unit pnr-check equiv equiv-unit

pnr: | check-units
	@printf '%s\n' $(PNR_UNITS) | xargs -P $(PNR_JOBS) -I {} $(MAKE) --no-print-directory pnr-unit PNR_UNIT={} || true
	@python3 $(PNR_CHECK) $(BUILD)/pnr $(PNR_UNITS)

pnr-check:
	@python3 $(PNR_CHECK) $(BUILD)/pnr $(PNR_UNITS)

# Only the checker's exit 0 passes, and its code is kept for the layout check.
equiv_recipe = dir=$(PNR_DIR); rm -rf $$dir/equiv; start=$$(date +%s); \
	if [ ! -f $(PNR_NETLIST) ]; then echo "FAILED      equiv $(PNR_UNIT) ($(PNR_NETLIST) is missing)"; exit 1; fi; \
	if $(call equiv_run,$(PNR_MODULE),$(PNR_FILES),$(PNR_NETLIST),$$dir/synth/stages,$$dir/equiv,$(SYNTH_LIBS),$(INCDIRS)) > $$dir/equiv.log 2>&1; then \
	  echo "ok          equiv $(PNR_UNIT) ($$(( $$(date +%s) - start )) s)"; \
	else \
	  tail -n 5 $$dir/equiv.log; \
	  echo "FAILED      equiv $(PNR_UNIT) (exit $$(cat $$dir/equiv/exit_code 2> /dev/null || echo none), log $$dir/equiv.log)"; exit 1; \
	fi

# The flow is a make of its own, so this make's flags and variables are kept from it.
pnr-unit: SYNTH_PARAMS = $(PNR_PARAMS)
pnr-unit: | check-units
	@[ -f "$(PNR_FILES)" ] || { echo "FAILED      pnr $(PNR_UNIT) (no file list in $(UNIT_LIST))"; exit 1; }; \
	dir=$(PNR_DIR); rm -rf $$dir; mkdir -p $$dir; start=$$(date +%s); \
	if ! $(call synth_run,$(PNR_MODULE),$(PNR_FILES),$(SYNTH_SDC),$$dir/synth,$(SYNTH_LIBS),$(SYNTH_LEFS),$(INCDIRS),$(SYNTH_DONT_USE),$$dir/synth/stages) > $$dir/synth.log 2>&1; then \
	  tail -n 20 $$dir/synth.log; echo "FAILED      pnr $(PNR_UNIT) synthesis (log $$dir/synth.log)"; exit 1; \
	fi; \
	cells=$$(awk '$$1 == "cells" {print $$2}' $$dir/synth/summary.txt); \
	echo "synthesized $(PNR_UNIT): $$cells cells in $$(( $$(date +%s) - start )) s"; \
	if [ "$$cells" -gt $(PNR_CELL_LIMIT) ]; then \
	  echo "FAILED      pnr $(PNR_UNIT) ($$cells cells, past the limit of $(PNR_CELL_LIMIT) for one layout)"; exit 1; \
	fi; \
	start=$$(date +%s); \
	if ! env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make -f $(FLOW_HOME)/Makefile \
	    DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) DESIGN_NAME=$(PNR_MODULE) WORK_HOME=$(abspath $(PNR_DIR))/flow \
	    SYNTH_NETLIST_FILES=$(abspath $(PNR_DIR))/synth/netlist.v OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES) \
	    > $$dir/flow.log 2>&1; then \
	  tail -n 20 $$dir/flow.log; echo "FAILED      pnr $(PNR_UNIT) layout (log $$dir/flow.log)"; \
	fi; \
	echo $$(( $$(date +%s) - start )) > $$dir/layout_seconds; \
	echo "laid out $(PNR_UNIT) in $$(cat $$dir/layout_seconds) s"
	@$(equiv_recipe)

equiv:
	@failed=0; \
	for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory equiv-unit PNR_UNIT=$$unit || failed=1; \
	done; \
	[ $$failed = 0 ]

equiv-unit: SYNTH_PARAMS = $(PNR_PARAMS)
equiv-unit: | check-units
	@$(equiv_recipe)

# GATE-LEVEL SIMULATION
# The netlist of the whole block runs one top-level test in four states, every flop starting at
# X, with the macro models and the PDK's cell models. Its hot lines and repeated addresses make
# loads read stored data back from the L1. The reset run adds resets in mid-run and passes only
# where the test passes and the bound checker saw every control output known in the cycles after
# each release. The netlist is synthesized as by `make synth`, but keeps the store buffer and the
# L1 as modules of their own, so that the L1 write monitor binds to their ports as it does in
# RTL. That changes the timing, so `make synth` keeps its own flat netlist.
GLS_DIR = $(BUILD)/gls
GLS_SYNTH_DIR = $(GLS_DIR)/synth
GLS_NETLIST = $(GLS_SYNTH_DIR)/netlist.v
GLS_KEEP := lk_sb lk_dc
GLS_FILES := dv/gls/files.f
GLS_CELL_MODELS = $(sort $(wildcard $(PLATFORM_DIR)/verilog/stdcell/*_RVT_*.v)) $(PLATFORM_DIR)/verilog/stdcell/empty.v
GLS_SEED := 1
GLS_TEST := +TEST=smoke +HOT=50 +REPEAT=50 +OPS=40
GLS_RESET_TEST := $(GLS_TEST) +RESETS=2

.PHONY: gls gls-reset gls-top

# The netlist is made again whenever a source of the block, the SDC or the synthesis script changes.
# The overrides keep a SYNTH_TOP, SYNTH_KEEP or SYNTH_DIR of the command line away from this netlist.
$(GLS_NETLIST): override SYNTH_TOP = $(TOP)
$(GLS_NETLIST): override SYNTH_KEEP = $(GLS_KEEP)
$(GLS_NETLIST): override SYNTH_DIR = $(GLS_SYNTH_DIR)
$(GLS_NETLIST): $(shell find rtl -name '*.v' -o -name '*.vh' -o -name '*.f') $(SYNTH_SDC) $(SYNTH_SCRIPT) | check-units
	@$(synth_recipe)

gls-top: $(GLS_NETLIST)
	@mkdir -p $(GLS_DIR); \
	python3 dv/gls/gate_top.py rtl/$(TOP).v $(GLS_NETLIST) $(GLS_DIR)/$(TOP)_gates.v $(GLS_DIR)/$(TOP).v

# $(call gls_test,NAME,PLUSARGS) runs the testbench on the netlist and leaves its log in
# $(GLS_DIR)/NAME.
gls_test = dir=$(GLS_DIR)/$1; rm -rf $$dir; mkdir -p $$dir; start=$$(date +%s); \
	files="$(GLS_DIR)/$(TOP)_gates.v $(GLS_DIR)/$(TOP).v $(GLS_CELL_MODELS)"; \
	for file in $$files; do [ -f $$file ] || { echo "FAILED      $1 ($$file is missing)"; exit 1; }; done; \
	if ! $(call gls_build,$(GLS_FILES),tb,$$files) > $$dir/build.log 2>&1; then \
	  tail -n 20 $$dir/build.log; echo "FAILED      $1 (log $$dir/build.log)"; exit 1; \
	fi; \
	$(call gls_run,$(GLS_FILES),tb,$(GLS_SEED),$$files $2) > $$dir/sim.log 2>&1; code=$$?; \
	echo "$1 ran $$(( $$(date +%s) - start )) s, exit $$code"; grep -E '^core: [0-9]+ cycles|^rvwmo: [0-9]+ (loads|L1)|^RESET-X' $$dir/sim.log; \
	passed=no; if [ $$code = 0 ] && grep -qx 'TEST PASSED' $$dir/sim.log && ! grep -qE '$(SIM_ERROR_RE)' $$dir/sim.log; then passed=yes; fi

gls: gls-top
	@$(call gls_test,gls,$(GLS_TEST)); \
	if [ $$passed = yes ]; then \
	  echo "ok          gls $(GLS_TEST)"; \
	else \
	  grep -m 10 -E '$(SIM_ERROR_RE)' $$dir/sim.log; echo "FAILED      gls $(GLS_TEST) (log $$dir/sim.log)"; exit 1; \
	fi

gls-reset: gls-top
	@$(call gls_test,gls-reset,$(GLS_RESET_TEST)); \
	if [ $$passed = yes ] && grep -qE '^RESET-X [1-9][0-9]* cycles checked after reset, 0 with' $$dir/sim.log && ! grep -qE 'RESET-X (cycle|no cycle)' $$dir/sim.log; then \
	  echo "ok          gls-reset (every control output known after each release)"; \
	else \
	  grep -m 10 -E 'RESET-X|$(SIM_ERROR_RE)' $$dir/sim.log; echo "FAILED      gls-reset (log $$dir/sim.log)"; exit 1; \
	fi

# PERFORMANCE
# The top-level perf, isolation and filter runs go through the test flow like every other
# line, and their measured figures are printed after it.
PERF_IDS := $(foreach id,$(ALL_TEST_IDS),$(if $(filter +TEST-perf +TEST-isolation +TEST-filter,$(subst ., ,$(id))),$(id)))

.PHONY: perf

perf: $(PERF_IDS:%=$(BUILD)/test/%/status) | check-tests
	@if [ -z "$(PERF_IDS)" ]; then echo "no +TEST=perf line in $(TEST_LIST)"; exit 1; fi; \
	failed=0; \
	for id in $(PERF_IDS); do \
	  grep -h '^PERF ' $(BUILD)/test/$$id/sim.log 2>/dev/null || echo "no PERF line from $$id"; \
	  [ "$$(cat $(BUILD)/test/$$id/status)" = PASS ] || failed=1; \
	done; \
	[ $$failed = 0 ]

# TRACES
# Each trace program is compiled, run in user-mode emulation, and turned into its
# memory stream under $(BUILD)/traces/, which the top-level trace runs read. A
# program that fails leaves no stream, so its runs fail on the missing file while
# the other runs go on.
TRACE_DIR := dv/tests/cases
TRACE_STEMS := $(patsubst $(TRACE_DIR)/%.c,%,$(wildcard $(TRACE_DIR)/trace_*.c))
TRACE_STREAMS := $(TRACE_STEMS:%=$(BUILD)/traces/%.stream)
TRACE_CC := riscv64-unknown-elf-gcc
TRACE_CFLAGS := -O1 -march=rv64gc -mabi=lp64d --specs=picolibc.specs -nostartfiles -Wall -Werror
TRACE_START := $(TRACE_DIR)/trace_start.S
TRACE_LINK := $(TRACE_DIR)/trace.ld
TRACE_RUNS := $(foreach id,$(TEST_IDS),$(if $(findstring .+TEST-trace,$(id)),$(id)))

.PHONY: traces

traces: $(TRACE_STREAMS)
	@for stream in $^; do [ -f $$stream ] || { echo "FAILED      traces ($$stream was not written)"; exit 1; }; done
	@echo "traces: $(words $^) streams in $(BUILD)/traces"

$(BUILD)/traces/%.stream: $(TRACE_DIR)/%.c $(TRACE_START) $(TRACE_LINK) scripts/qemu_stream.py
	@mkdir -p $(@D); rm -f $@; \
	if ! $(TRACE_CC) $(TRACE_CFLAGS) -T $(TRACE_LINK) $(TRACE_START) $< -o $(@:.stream=.elf) > $(@:.stream=.build.log) 2>&1; then \
	  cat $(@:.stream=.build.log); echo "FAILED      trace $* (log $(@:.stream=.build.log))"; \
	elif ! python3 scripts/qemu_stream.py $(@:.stream=.elf) $@; then \
	  echo "FAILED      trace $*"; \
	fi

# The streams are made before any trace run, which is told where to find them.
$(TRACE_RUNS:%=$(BUILD)/test/%/status): $(TRACE_STREAMS)
$(TRACE_RUNS:%=$(BUILD)/test/%/status): SIM_FLAGS += +TRACE_DIR=$(BUILD)/traces

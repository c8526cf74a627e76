BUILD ?= build
SEED ?= 1
JOBS ?= $(shell echo $$(( ($$(nproc) + 1) / 2 )))

TEST_DIRS := $(sort $(patsubst %/test.f,%,$(wildcard dv/unit/*/test.f dv/top/*/test.f)))
TEST_NAMES := $(notdir $(TEST_DIRS))
KNOWN_FAILING := $(shell grep -v '^\#' dv/known_failing.txt 2>/dev/null | awk '{print $$1}')

.PHONY: all lint elab test test-results formal model mutants synth clean

all: lint elab test

lint:
	scripts/lint.sh

elab:
	scripts/elab.sh

test:
	@$(MAKE) --no-print-directory -j$(JOBS) test-results
	@scripts/test_summary.sh $(BUILD)/test "$(TEST_NAMES)" "$(KNOWN_FAILING)"

test-results: $(addprefix $(BUILD)/test/,$(addsuffix .result,$(TEST_NAMES)))

$(BUILD)/test/%.result: FORCE
	@mkdir -p $(BUILD)/test
	@d=$$(ls -d dv/unit/$* dv/top/$* 2>/dev/null | head -1); \
	  SEED=$(SEED) dv/run_test.sh $$d $(BUILD)/test/$* > $@.log 2>&1; \
	  echo $$? > $@; tail -1 $@.log

test-%: FORCE
	@d=$$(ls -d dv/unit/$* dv/top/$* 2>/dev/null | head -1); \
	  SEED=$(SEED) dv/run_test.sh $$d $(BUILD)/test/$*

formal:
	scripts/formal.sh

model:
	scripts/model.sh

mutants:
	python3 scripts/mutants.py run

synth:
	scripts/synth.sh

clean:
	rm -rf $(BUILD)

FORCE:

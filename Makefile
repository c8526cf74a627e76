BUILD ?= build
SEED ?= 1
JOBS ?= $(shell nproc)

TEST_DIRS := $(sort $(patsubst %/test.f,%,$(wildcard dv/unit/*/test.f dv/top/*/test.f)))
TEST_NAMES := $(notdir $(TEST_DIRS))
KNOWN_FAILING := $(shell grep -v '^\#' dv/known_failing.txt 2>/dev/null | awk '{print $$1}')

.PHONY: all lint elab test formal model mutants synth clean

all: lint elab test

lint:
	scripts/lint.sh

elab:
	scripts/elab.sh

test: $(addprefix $(BUILD)/test/,$(addsuffix .result,$(TEST_NAMES)))
	@scripts/test_summary.sh $(BUILD)/test "$(TEST_NAMES)" "$(KNOWN_FAILING)"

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

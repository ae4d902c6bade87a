OMR_ROOT := $(CURDIR)
export OMR_ROOT

.PHONY: all lint test elab mutants clean

all: lint elab test

lint:
	scripts/lint.sh

elab:
	scripts/elab.sh

test:
	scripts/run_tests.sh

mutants:
	scripts/mutants_run.sh

clean:
	rm -rf build

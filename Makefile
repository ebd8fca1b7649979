# Baffin-PSW build targets

SHELL := /bin/bash
BUILD ?= build
export TMPDIR ?= /tmp
# One object cache for every simulation build, the mutant copies' included
export BPSW_CCACHE_DIR ?= $(abspath $(BUILD))/ccache

.PHONY: all lint elab test coverage mutants model formal synth pnr netlist clean

all: lint test elab

lint:
	scripts/lint.sh $(BUILD)/lint

elab:
	scripts/elab.sh $(BUILD)/elab

# Build the full-size top level without coverage to shorten the longest build.
# Coverage is taken from the unit benches and the small top level.
test:
	python3 scripts/run_tests.py --coverage --plain-build top_full --out $(BUILD)/sim

# Reads the coverage data that make test leaves
coverage:
	python3 scripts/coverage.py --data $(BUILD)/sim/coverage

# Runs every row of the table, also those noted equivalent or waived
mutants:
	python3 scripts/mutants.py check
	python3 scripts/mutants.py run --out $(BUILD)/mutants $(if $(MUTANT_JOBS),--jobs $(MUTANT_JOBS))

model:
	model/run.sh $(BUILD)/model

formal:
	scripts/formal.sh $(BUILD)/formal

synth:
	syn/run.sh synth $(BUILD)/syn

pnr:
	syn/run.sh pnr $(BUILD)/pnr

netlist:
	syn/netlist.sh $(BUILD)/netlist

clean:
	rm -rf $(BUILD)

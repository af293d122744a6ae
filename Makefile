VENV   := .venv
PY     := $(VENV)/bin/python
JOBS   ?= $(shell nproc)
BUILDS := large small

.PHONY: all venv lint elab formal coverage test test-long mutants mutants-prove synth synth-small synth-units pnr \
  netlist-check clean

all: lint elab test

venv: $(VENV)/.done

$(VENV)/.done: dv/requirements.txt
	python3 -m venv $(VENV)
	$(VENV)/bin/pip install --quiet --upgrade pip
	$(VENV)/bin/pip install --quiet -r dv/requirements.txt
	touch $@

lint:
	bash scripts/lint.sh $(BUILDS)

elab:
	bash scripts/elab.sh $(BUILDS)

formal:
	bash scripts/formal.sh

# the CI tests run on coverage-instrumented models, so make coverage needs no
# second pass; COVERAGE=0 builds plain models
COVERAGE ?= 1

test: venv
	$(PY) dv/run_tests.py --jobs $(JOBS) $(if $(filter 1,$(COVERAGE)),--coverage)

test-long: venv
	$(PY) dv/run_tests.py --jobs $(JOBS) --long

# figures of the coverage files that make test left in build/test
coverage: venv
	$(PY) scripts/coverage.py

clean:
	rm -rf build

# units whose own tests pass run their share of the fault table in CI
MUTANT_UNITS ?= regs chase adc_cap ffe mlsd demap cwlock top cdr tc adapt seq mon
# each bench is built once for all its rows, one build at a time, and then one row runs per core
MUTANT_ROWS  ?= $(JOBS)

mutants: venv mutants-prove
	$(PY) scripts/mutants.py run --jobs $(MUTANT_ROWS) --build-jobs 1 --timeout 1200 \
	  --build-timeout 3600 --units $(MUTANT_UNITS)

# eqy proofs of the rows whose waiver names one, and the limit on waived rows
mutants-prove: venv
	$(PY) scripts/mutants.py prove --jobs $(JOBS)

synth:
	$(MAKE) -f syn/Makefile synth

synth-small:
	$(MAKE) -f syn/Makefile synth-small

synth-units:
	$(MAKE) -f syn/Makefile synth-units

pnr:
	$(MAKE) -f syn/Makefile pnr

# a synthesized netlist of the small build from X in Icarus, and one top-level
# test on it in Verilator; not part of CI
NETLIST ?=
NETLIST_STEPS ?= cells icarus verilator

netlist-check: venv
	@test -n "$(NETLIST)" || { echo "NETLIST must name a netlist of the small build"; exit 1; }
	bash scripts/netlist_check.sh $(NETLIST) $(NETLIST_STEPS)

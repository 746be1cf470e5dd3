# Downdraft-BRN hub: lint, elab, test, model, synth, pnr

SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)

# shipped builds and the defines that select them
BUILDS := default nofp32 nobackup minimal pnr
DEFS_default :=
DEFS_nofp32 := DDB_NO_FP32
DEFS_nobackup := DDB_NO_BACKUP
DEFS_minimal := DDB_NO_FP32 DDB_NO_BACKUP
DEFS_pnr := DDB_SIZE_PNR

VERILATOR_LINT := verilator --lint-only -Wall +incdir+rtl rtl/lint.vlt
SLANG := slang --quiet -Irtl

.PHONY: all lint elab test test-full unit coverage coverage-report throughput latency corruption mutants formal model synth pnr gatesim clean

all: lint elab test

lint:
	@set -e; for build in $(BUILDS); do \
	  defs=""; case $$build in \
	    nofp32) defs="$(DEFS_nofp32)";; nobackup) defs="$(DEFS_nobackup)";; \
	    minimal) defs="$(DEFS_minimal)";; pnr) defs="$(DEFS_pnr)";; esac; \
	  vdefs=$$(for d in $$defs; do printf -- '-D%s ' $$d; done); \
	  echo "lint $$build"; \
	  $(VERILATOR_LINT) $$vdefs -f rtl/ddb_hub.f --top-module ddb_hub; \
	  $(SLANG) $$vdefs -f rtl/ddb_hub.f --top ddb_hub; \
	done

elab:
	@mkdir -p $(BUILD)/elab
	@set -e; for build in $(BUILDS); do \
	  defs=""; case $$build in \
	    nofp32) defs="$(DEFS_nofp32)";; nobackup) defs="$(DEFS_nobackup)";; \
	    minimal) defs="$(DEFS_minimal)";; pnr) defs="$(DEFS_pnr)";; esac; \
	  ydefs=$$(for d in $$defs; do printf -- '-D %s ' $$d; done); \
	  echo "elab $$build"; \
	  yosys -q -l $(BUILD)/elab/$$build.log -p "read_slang $$ydefs -I rtl -f rtl/ddb_hub.f --top ddb_hub; script syn/elab.ys" \
	    || { echo "elab $$build failed, see $(BUILD)/elab/$$build.log"; exit 1; }; \
	done

# unit testbenches and the top-level tests marked ci in dv/tests.txt
test:
	@bash dv/scripts/run_tests.sh ci

test-full:
	@bash dv/scripts/run_tests.sh full

unit:
	@bash dv/scripts/run_tests.sh unit

# the ci runs built with line and user coverage, merged and reported for rtl/
coverage:
	@BUILD=$(BUILD) COVERAGE=1 bash dv/scripts/run_tests.sh ci
	@python3 dv/coverage/report.py $(BUILD)/coverage

# the report alone, on the data of an earlier make test COVERAGE=1
coverage-report:
	@python3 dv/coverage/report.py $(BUILD)/coverage

# the measured targets, each a test of dv/tests.txt that prints its figure and fails on a miss
throughput:
	@bash dv/scripts/run_tests.sh throughput

# the random and every-leaf runs over NONE, ADD and the three sums and the worst-case runs of each sum and ADD, then one
# summary of the worst figure of each case over every run and seed
LATENCY_TESTS := latency latency_burst_lockstep latency_leaves_lockstep latency_burst_null latency_leaves_null \
  latency_burst_last latency_half latency_burst_lockstep_half latency_leaves_lockstep_half latency_burst_null_half \
  latency_leaves_null_half latency_burst_last_half

latency:
	@status=0; bash dv/scripts/run_tests.sh $(LATENCY_TESTS) || status=1; \
	  awk '/^worst latency/ { shown = 1; if (title == "") title = $$0; next } \
	    shown && /^  / { line = $$0; sub(/ +MISS *$$/, "", line); sub(/ +$$/, "", line); \
	      value = line; sub(/.* /, "", value); name = line; sub(/ +[0-9]+$$/, "", name); sub(/^ +/, "", name); \
	      if (!(name in worst)) { order[++count] = name; worst[name] = value + 0 } \
	      else if (value + 0 > worst[name]) worst[name] = value + 0; next } \
	    { shown = 0 } \
	    END { print title; bound = title; gsub(/[^0-9]/, "", bound); \
	      for (i = 1; i <= count; i++) \
	        printf "  %-50s %4d %s\n", order[i], worst[order[i]], (worst[order[i]] > bound + 0) ? "MISS" : "" }' \
	    $$(for test in $(LATENCY_TESTS); do ls $(BUILD)/sim/hub21_default.$$test.*.log 2>/dev/null; done); \
	  exit $$status

corruption:
	@bash dv/scripts/run_tests.sh latency_corrupt

mutants:
	@bash dv/scripts/run_mutants.sh

# proofs of doc/formal.rst, longest first so that the parallel runs end together
# link_order_any alone takes about as long as the rest together, so more than three jobs gain nothing
FORMAL_JOBS ?= $(shell cores=$$(nproc); echo $$((cores < 3 ? cores : 3)))
FORMAL_RUNS ?= link_order_any engine_release engine_once link_crc link_cover link_order \
  engine_stale engine_kill engine_cover

formal:
	@mkdir -p $(BUILD)/formal
	@for tool in sby yosys yosys-smtbmc yosys-abc yices-smt2 bitwuzla; do \
	  command -v $$tool >/dev/null || { echo "formal: missing tool $$tool"; exit 1; }; \
	done
	@printf '%s\n' $(FORMAL_RUNS) | \
	  xargs -P $(FORMAL_JOBS) -I '{}' bash dv/formal/run_proof.sh $(BUILD)/formal '{}' || \
	  { echo "proofs failed"; exit 1; }

model:
	@mkdir -p $(BUILD)/model
	@failed=""; for model in tree link engine pair; do \
	  echo "model $$model"; \
	  rumur --output $(BUILD)/model/$$model.c model/$$model.m && \
	  cc -O2 -mcx16 -o $(BUILD)/model/$$model $(BUILD)/model/$$model.c -lpthread && \
	  $(BUILD)/model/$$model || failed="$$failed $$model"; \
	done; \
	if [ -n "$$failed" ]; then echo "models failed:$$failed"; exit 1; fi

# flat synthesis checked against the cell and path targets, then a hierarchical one for cells per unit
synth:
	@bash syn/run_synth.sh

# every unit of the hub alone at the pnr size through the OpenROAD flow, DDB_TOP="<units>" lays out
# only those and DDB_TOP=ddb_hub the whole hub
pnr:
	@bash syn/run_pnr.sh

# the flat netlist of the pnr build in Icarus with the cell and macro models, not run in CI
gatesim:
	@bash dv/gate/run_gatesim.sh

clean:
	rm -rf $(BUILD)

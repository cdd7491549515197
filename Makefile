# odeon-trig and its companion blocks: lint, tests, elaboration, sign-off.
SHELL := /bin/bash
RTL_F    := rtl/uart/odeon_trig.f
TOP      := odeon_trig
SPI_F    := rtl/spi/odeon_spi.f
SPI_TOP  := odeon_spi
I2C_F    := rtl/i2c/odeon_i2c.f
I2C_TOP  := odeon_i2c
DHT_F    := rtl/dht/odeon_dht.f
DHT_TOP  := odeon_dht
A429_F   := rtl/a429/odeon_a429.f
A429_TOP := odeon_a429
# A file list's paths are relative to its own folder.
list_src  = $(abspath $(addprefix $(dir $(1)),$(shell sed -e 's://.*::' -e '/^+/d' $(1))))
SV_FILES := $(wildcard rtl/*/*.sv rtl/*/*.svh tests/*/*.sv formal/*.sv)
# Units linted on their own as well as inside their block's top.
LINT_TOPS := $(filter-out ot_pkg ot_uart_pkg,$(basename $(notdir $(call list_src,$(RTL_F)))))
SPI_LINT_TOPS := $(filter-out ot_pkg os_pkg ot_%,$(basename $(notdir $(call list_src,$(SPI_F)))))
I2C_LINT_TOPS := $(filter-out ot_pkg oi_pkg ot_%,$(basename $(notdir $(call list_src,$(I2C_F)))))
DHT_LINT_TOPS := $(filter-out ot_pkg oh_pkg ot_%,$(basename $(notdir $(call list_src,$(DHT_F)))))
A429_LINT_TOPS := $(filter-out ot_pkg oa_pkg ot_%,$(basename $(notdir $(call list_src,$(A429_F)))))
JOBS     ?= $(shell nproc)
export TMPDIR ?= /tmp

.PHONY: all lint lint-verilator lint-slang lint-format test elab formal coverage mutants mutants-draw synth pnr clean

all: lint test elab

lint: lint-verilator lint-slang lint-format

lint-verilator:
	@set -e; for top in $(LINT_TOPS); do \
	  echo "verilator -Wall: $$top"; \
	  verilator --lint-only -Wall rtl/lint.vlt -F $(RTL_F) --top-module $$top; \
	done; \
	for top in $(SPI_LINT_TOPS); do \
	  echo "verilator -Wall: $$top"; \
	  verilator --lint-only -Wall rtl/lint.vlt -F $(SPI_F) --top-module $$top; \
	done; \
	for top in $(I2C_LINT_TOPS); do \
	  echo "verilator -Wall: $$top"; \
	  verilator --lint-only -Wall rtl/lint.vlt -F $(I2C_F) --top-module $$top; \
	done; \
	for top in $(DHT_LINT_TOPS); do \
	  echo "verilator -Wall: $$top"; \
	  verilator --lint-only -Wall rtl/lint.vlt -F $(DHT_F) --top-module $$top; \
	done; \
	for top in $(A429_LINT_TOPS); do \
	  echo "verilator -Wall: $$top"; \
	  verilator --lint-only -Wall rtl/lint.vlt -F $(A429_F) --top-module $$top; \
	done

lint-slang:
	slang --error-limit=20 -Wextra -Werror -F $(RTL_F)
	slang --error-limit=20 -Wextra -Werror -F $(SPI_F)
	slang --error-limit=20 -Wextra -Werror -F $(I2C_F)
	slang --error-limit=20 -Wextra -Werror -F $(DHT_F)
	slang --error-limit=20 -Wextra -Werror -F $(A429_F)

lint-format:
	verible-verilog-format --inplace --verify $(SV_FILES)

# The tests run with coverage on, so that make coverage can merge their data.
test:
	python3 tests/run.py --coverage -j $(JOBS)

# Coverage: the data of make test if it is this tree's and complete, else
# the test suite again with coverage; merged and checked (tests/cover).
coverage:
	python3 tests/cover/coverage.py -j $(JOBS)

# Mutation testing on copies of the repository (tests/mutants): every
# block's table. The draw rewrites the table of the block BLOCK names (uart
# or spi) from its seed on the RTL as it stands.
mutants:
	python3 tests/mutants/mutants.py run -j $(JOBS)

mutants-draw:
	python3 tests/mutants/mutants.py draw $(BLOCK)

# Formal proofs: every task of every formal/*.sby (SymbiYosys), one line per
# property; fails on a failed, undecided, timed-out or errored task.
FORMAL_DIR ?= build/formal
FORMAL_SBY := $(notdir $(wildcard formal/*.sby))

formal:
	@test -n "$(FORMAL_SBY)" || { echo "formal: no formal/*.sby"; exit 1; }
	@command -v sby >/dev/null || { echo "formal: sby not found"; exit 1; }
	@mkdir -p $(FORMAL_DIR); out=$(abspath $(FORMAL_DIR)); fail=0; \
	for sby in $(FORMAL_SBY); do \
	  unit=$${sby%.sby}; start=$$(date +%s); \
	  (cd formal && sby -f -j $(JOBS) --prefix $$out/$$unit $$sby) >$$out/$$unit.log 2>&1 \
	    || { echo "formal: $$unit: sby failed, see $$out/$$unit.log"; fail=1; }; \
	  (cd formal && sby --prefix $$out/$$unit $$sby --statusfmt csv) >$$out/$$unit.csv 2>&1 || fail=1; \
	  awk -F, -v unit=$$unit 'NR > 1 { sub(/^[^.]*\./, "", $$5); \
	      printf "formal: %-16s %-15s %-26s %-6s %6.1f s\n", unit, $$2, $$5, $$8, $$1; \
	      if ($$8 != "PASS") bad = 1 } END { if (NR < 2 || bad) exit 1 }' $$out/$$unit.csv \
	    || { echo "formal: $$unit: a property is not proved or not reported"; fail=1; }; \
	  echo "formal: $$unit: $$(( $$(date +%s) - start )) s"; \
	done; exit $$fail

elab:
	mkdir -p build
	yosys -q -l build/elab.log -p 'read_slang -DSYNTHESIS -F $(RTL_F) --top $(TOP); tcl flow/elab.tcl'
	yosys -q -l build/elab_spi.log -p 'read_slang -DSYNTHESIS -F $(SPI_F) --top $(SPI_TOP); tcl flow/elab.tcl'
	yosys -q -l build/elab_i2c.log -p 'read_slang -DSYNTHESIS -F $(I2C_F) --top $(I2C_TOP); tcl flow/elab.tcl'
	yosys -q -l build/elab_dht.log -p 'read_slang -DSYNTHESIS -F $(DHT_F) --top $(DHT_TOP); tcl flow/elab.tcl'
	yosys -q -l build/elab_a429.log -p 'read_slang -DSYNTHESIS -F $(A429_F) --top $(A429_TOP); tcl flow/elab.tcl'

# Synthesis and layout with the stock OpenROAD flow (outside the per-landing
# CI), of the block BLOCK names: uart (odeon_trig), spi (odeon_spi), i2c (odeon_i2c), dht (odeon_dht) or a429 (odeon_a429).
BLOCK ?= uart
ORFS_MAKE = $(MAKE) -C build/pnr -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/flow/$(BLOCK)/config.mk NUM_CORES=$(JOBS) WORK_HOME=$(CURDIR)/build/pnr

synth:
	mkdir -p build/pnr
	$(ORFS_MAKE) synth

# make pnr passes only if the stock metadata check (util/checkMetadata.py)
# finds every limit of flow/$(BLOCK)/rules-base.json met in the final
# results; a missing metric or rules file fails it too. Three sub-makes, not
# the stock metadata target, so that under make -j the check never reads the
# metadata before it is written. For odeon_spi it then reports the four line
# paths at both corners (flow/spi/line_paths.tcl, its report line_paths.rpt in
# build/pnr/reports/sky130hd/odeon_spi/base).
pnr:
	mkdir -p build/pnr
	$(ORFS_MAKE)
	$(ORFS_MAKE) metadata-generate
	$(ORFS_MAKE) metadata-check
ifeq ($(BLOCK),spi)
	$(ORFS_MAKE) run RUN_SCRIPT=$(CURDIR)/flow/spi/line_paths.tcl RUN_LOG_NAME_STEM=line_paths
endif

# Gate-level checks of the synthesized netlist of the block BLOCK names (uart
# or spi) in Icarus (outside CI): X from reset, smoke test.
NETLIST_TOP = $(NETLIST_TOP_$(BLOCK))
NETLIST_TOP_uart := $(TOP)
NETLIST_TOP_spi := $(SPI_TOP)
NETLIST_TOP_i2c := $(I2C_TOP)
NETLIST_TOP_dht := $(DHT_TOP)
NETLIST_TOP_a429 := $(A429_TOP)
NETLIST ?= $(firstword $(wildcard $(addprefix build/pnr/results/sky130hd/$(NETLIST_TOP)/base/,1_synth.v 1_2_yosys.v)))
.PHONY: netlist
netlist:
	@test -f "$(NETLIST)" || { echo "netlist: $(if $(NETLIST),$(NETLIST) not found,no 1_synth.v or 1_2_yosys.v in build/pnr/results/sky130hd/$(NETLIST_TOP)/base: run make synth BLOCK=$(BLOCK) or make pnr BLOCK=$(BLOCK) first)"; exit 1; }
	python3 tests/netlist/run_netlist.py --block $(BLOCK) $(NETLIST)

clean:
	rm -rf build

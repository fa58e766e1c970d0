SHELL := /bin/bash
JOBS ?= $(shell nproc)
BUILD := build
export TMPDIR := /tmp

VERILATOR := verilator
FLOW_HOME ?= /opt/orfs/flow
UNIT_TESTS := stride stream spatial corr issue
MODEL_SOURCES := $(wildcard dv/model/apf_model*.c)

.PHONY: ci lint elab test top-tests unit model-test mutants traces clean formal

ci: lint elab formal test mutants coverage

# LINT AND ELABORATION
# Both the full and the reduced build are checked.
lint:
	$(VERILATOR) --lint-only -Wall rtl/lint.vlt -f rtl/apf.f --top-module apf_top
	$(VERILATOR) --lint-only -Wall rtl/lint.vlt -f rtl/apf.f --top-module apf_top -DAPF_SMALL
	slang -q -Werror -f rtl/apf.f --top apf_top
	slang -q -Werror -f rtl/apf.f --top apf_top -DAPF_SMALL

MACRO_LIBS := $(addprefix $(FLOW_HOME)/platforms/asap7/lib/NLDM/,fakeram7_2048x39.lib fakeram_256x128.lib)

ELAB = yosys -q -l $(BUILD)/elab_$(1).log -p "read_liberty -lib $(MACRO_LIBS); \
  script syn/elab.ys $(1); script syn/elab.ys checks; script syn/elab.ys $(1)_macros"

elab:
	@mkdir -p $(BUILD)
	$(call ELAB,full)
	$(call ELAB,small)

# TESTS
# The top-level tests run last so that the summary line of run_tests.py ends the output. The
# performance runs, the longest, start first, because one of them sets the length of the stage.
test: model-test unit smoke-small top-tests

top-tests: sim-build
	awk '{ sub(/#.*/, "") } !NF { next } $$1 ~ /^perf_/ { long = long $$0 "\n"; next } \
	  { short = short $$0 "\n" } END { printf "%s%s", long, short }' dv/tests/list.txt > $(SIM_DIR)/list.txt
	python3 dv/tb/run_tests.py --sim $(SIM_BIN) --list $(SIM_DIR)/list.txt \
	  --known dv/tests/known_failing.txt --logs $(SIM_DIR)/logs --jobs $(SIM_JOBS)

# The model is checked at the full sizes and at the reduced sizes of APF_SMALL
model-test:
	@mkdir -p $(BUILD)/model
	gcc -std=c11 -O2 -Wall -Wextra -Werror -Isw -Idv/model $(MODEL_SOURCES) dv/model/test_model.c \
	  -o $(BUILD)/model/test_model
	$(BUILD)/model/test_model
	gcc -std=c11 -O2 -Wall -Wextra -Werror -DAPF_SMALL -Isw -Idv/model $(MODEL_SOURCES) dv/model/test_model.c \
	  -o $(BUILD)/model/test_model_small
	$(BUILD)/model/test_model_small

unit: $(UNIT_TESTS:%=unit-%)

.PRECIOUS: $(BUILD)/unit/%/sim
unit-%: $(BUILD)/unit/%/sim
	$< +verilator+rand+reset+2 +verilator+seed+1

$(BUILD)/unit/%/sim: dv/unit/apf_%_tb.sv $(wildcard rtl/apf.f rtl/*.sv) Makefile
	@mkdir -p $(BUILD)/unit
	rm -rf $(BUILD)/unit/$*
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j $(JOBS) \
	  -f rtl/apf.f $< --top-module apf_$*_tb \
	  -Mdir $(BUILD)/unit/$* -o sim > $(BUILD)/unit/$*.build.log

include dv/sim.mk

# FORMAL
FORMAL_PROOFS := issue feedback train burst

formal:
	bash dv/formal/run.sh $(BUILD)/formal $(FORMAL_PROOFS)

# MUTANTS
# The rows' tests must pass on the unchanged design, on the testbenches that `make test` builds
mutants: sim-build $(UNIT_TESTS:%=$(BUILD)/unit/%/sim)
	bash dv/mutants/run.sh

# TRACES (outside CI: needs the RISC-V toolchain, unicorn and pyelftools)
traces:
	$(MAKE) -C dv/kernels

clean:
	rm -rf $(BUILD)

# SYNTHESIS
SYNTH_FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  WORK_HOME=$(CURDIR)/$(BUILD)/synth NUM_CORES=4

.PHONY: synth
synth:
	$(SYNTH_FLOW) synth
	$(SYNTH_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/report_timing.tcl RUN_LOG_NAME_STEM=1_3_timing_wc

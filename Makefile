SHELL := /bin/bash
JOBS ?= $(shell nproc)
BUILD := build
export TMPDIR := /tmp

VERILATOR := verilator
FLOW_HOME ?= /opt/orfs/flow
UNIT_TESTS := stride stream spatial corr issue
RAM_UNIT_TESTS := ram_1p ram_1p-asap7
L2_UNIT_TESTS := ram ram-asap7 ram-small-asap7 queues mem_arbiter regs mshr mshr-small retry \
  retry-small pfq pfq-small
MODEL_SOURCES := $(wildcard dv/model/apf_model*.c)
L2_MODEL_SOURCES := $(wildcard dv/l2/model/apf_l2_model*.c)

.PHONY: ci lint elab test top-tests unit model-test l2-model-test mutants traces clean formal model

ci: lint elab formal test mutants coverage

# LINT AND ELABORATION
# Both the full and the reduced build are checked.
lint:
	$(VERILATOR) --lint-only -Wall rtl/lint.vlt -f rtl/apf.f --top-module apf_top
	$(VERILATOR) --lint-only -Wall rtl/lint.vlt -f rtl/apf.f --top-module apf_top -DAPF_SMALL
	slang -q -Werror -f rtl/apf.f --top apf_top
	slang -q -Werror -f rtl/apf.f --top apf_top -DAPF_SMALL
	$(foreach unit,$(L2_UNITS),$(call L2_LINT,apf_l2_$(unit)))
	$(VERILATOR) --lint-only -Wall -Wno-MULTITOP rtl/lint.vlt -f rtl/apf.f $(L2_ONLY_SOURCES)
	$(VERILATOR) --lint-only -Wall -Wno-MULTITOP rtl/lint.vlt -f rtl/apf.f $(L2_ONLY_SOURCES) \
	  -DAPF_SMALL
	slang -q -Werror -f rtl/apf.f $(L2_ONLY_SOURCES) --top apf_top --top apf_l2_top
	slang -q -Werror -f rtl/apf.f $(L2_ONLY_SOURCES) --top apf_top --top apf_l2_top -DAPF_SMALL

MACRO_LIBS := $(addprefix $(FLOW_HOME)/platforms/asap7/lib/NLDM/,fakeram7_2048x39.lib fakeram_256x128.lib)

define newline


endef

# L2 UNITS
# Each unit is checked as its own top, and the whole L2 with apf_l2_top as top. A unit alone
# uses few of the shared packages' parameters, so UNUSEDPARAM is off in the units' lint. The top
# is linted with the waivers of rtl/lint.vlt only, and again beside apf_top, which takes the
# files that both lists share once. The side-by-side run has two tops, so MULTITOP is off.
L2_UNITS := tag_ram state_rf data_ram obs_queue event_merge mem_arbiter regs bank mshr wb retry \
  pfq top
L2_ONLY_SOURCES := $(filter-out $(shell cat rtl/apf.f),$(shell cat rtl/apf_l2.f))
L2_UNUSED = $(if $(filter apf_l2_top,$(1)),,-Wno-UNUSEDPARAM)
L2_ARRAYS := tag_ram state_rf data_ram bank top
L2_MACRO_LIBS := $(addprefix $(FLOW_HOME)/platforms/asap7/lib/NLDM/,fakeram7_256x256.lib \
  fakeram_256x64.lib fakeram7_256x32.lib fakeram7_64x256.lib fakeregfile_128x64.lib)

define L2_LINT
	$(VERILATOR) --lint-only -Wall $(L2_UNUSED) rtl/lint.vlt -f rtl/apf_l2.f --top-module $(1)
	$(VERILATOR) --lint-only -Wall $(L2_UNUSED) rtl/lint.vlt -f rtl/apf_l2.f --top-module $(1) -DAPF_SMALL
	slang -q -Werror -f rtl/apf_l2.f --top $(1)
	slang -q -Werror -f rtl/apf_l2.f --top $(1) -DAPF_SMALL

endef

# $(1) is the unit and $(2) the build. Only the arrays and the units that hold them have macros.
L2_ELAB = yosys -q -l $(BUILD)/elab_l2_$(1)_$(2).log -p "read_liberty -lib $(L2_MACRO_LIBS); \
  read_slang -D APF_ASAP7 $(if $(filter small,$(2)),-D APF_SMALL) -f rtl/apf_l2.f --top apf_l2_$(1); \
  script syn/elab.ys l2_checks; \
  script syn/elab.ys l2_$(if $(filter $(1),$(L2_ARRAYS)),$(1)_$(2),logic)_macros"

ELAB = yosys -q -l $(BUILD)/elab_$(1).log -p "read_liberty -lib $(MACRO_LIBS); \
  script syn/elab.ys $(1); script syn/elab.ys checks; script syn/elab.ys $(1)_macros"

elab:
	@mkdir -p $(BUILD)
	$(call ELAB,full)
	$(call ELAB,small)
	$(foreach unit,$(L2_UNITS),$(call L2_ELAB,$(unit),full)$(newline)$(call L2_ELAB,$(unit),small)$(newline))

# TESTS
# The top-level tests run last so that the summary line of run_tests.py ends the output.
test: model-test l2-model-test unit smoke-small smoke-small-asap7 l2-tests sys-tests top-tests

top-tests: sim-run

# The model is checked at the full sizes and at the reduced sizes of APF_SMALL
model-test:
	@mkdir -p $(BUILD)/model
	gcc -std=c11 -O2 -Wall -Wextra -Werror -Isw -Idv/model $(MODEL_SOURCES) dv/model/test_model.c \
	  -o $(BUILD)/model/test_model
	$(BUILD)/model/test_model
	gcc -std=c11 -O2 -Wall -Wextra -Werror -DAPF_SMALL -Isw -Idv/model $(MODEL_SOURCES) dv/model/test_model.c \
	  -o $(BUILD)/model/test_model_small
	$(BUILD)/model/test_model_small

# The L2 model likewise, at both sizes
l2-model-test:
	@mkdir -p $(BUILD)/l2/model
	gcc -std=c11 -O2 -Wall -Wextra -Werror -Idv/l2/model $(L2_MODEL_SOURCES) dv/l2/model/test_l2_model.c \
	  -o $(BUILD)/l2/model/test_l2_model
	$(BUILD)/l2/model/test_l2_model
	gcc -std=c11 -O2 -Wall -Wextra -Werror -DAPF_SMALL -Idv/l2/model $(L2_MODEL_SOURCES) \
	  dv/l2/model/test_l2_model.c -o $(BUILD)/l2/model/test_l2_model_small
	$(BUILD)/l2/model/test_l2_model_small

unit: $(UNIT_TESTS:%=unit-%) $(RAM_UNIT_TESTS:%=unit-%) $(L2_UNIT_TESTS:%=l2-unit-%)

.PRECIOUS: $(BUILD)/unit/%/sim
unit-%: $(BUILD)/unit/%/sim
	$< +verilator+rand+reset+2 +verilator+seed+1

$(BUILD)/unit/%/sim: dv/unit/apf_%_tb.sv $(wildcard rtl/apf.f rtl/*.sv) Makefile
	@mkdir -p $(BUILD)/unit
	rm -rf $(BUILD)/unit/$*
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j $(JOBS) \
	  -f rtl/apf.f $< --top-module apf_$*_tb \
	  -Mdir $(BUILD)/unit/$* -o sim > $(BUILD)/unit/$*.build.log

# The RAM wrapper testbench runs again on the ASAP7 mapping, with the models of the engine's two
# macros, which the reduced top-level build of dv/sim.mk takes as well
ENGINE_MACRO_MODELS := rtl/asap7/fakeram7_2048x39.sv rtl/asap7/fakeram_256x128.sv

$(BUILD)/unit/ram_1p-asap7/sim: dv/unit/apf_ram_1p_tb.sv $(wildcard rtl/apf.f rtl/*.sv) \
  $(ENGINE_MACRO_MODELS) Makefile
	@mkdir -p $(BUILD)/unit
	rm -rf $(BUILD)/unit/ram_1p-asap7
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j $(JOBS) -DAPF_ASAP7 \
	  -f rtl/apf.f $(ENGINE_MACRO_MODELS) $< --top-module apf_ram_1p_tb \
	  -Mdir $(BUILD)/unit/ram_1p-asap7 -o sim > $(BUILD)/unit/ram_1p-asap7.build.log

# The array testbench runs on the behavioral arrays and again on the ASAP7 macro models of both
# builds. A testbench's C files (dv/l2/unit/apf_l2_<name>_*.c) are built with it.
L2_RTL := $(wildcard rtl/apf.f rtl/apf_l2.f rtl/*.sv rtl/asap7/*.sv)

.PRECIOUS: $(BUILD)/l2_unit/%/sim
l2-unit-%: $(BUILD)/l2_unit/%/sim
	$< +verilator+rand+reset+2 +verilator+seed+1

$(BUILD)/l2_unit/%/sim: dv/l2/unit/apf_l2_%_tb.sv $(L2_RTL) $(wildcard dv/l2/unit/*.c sw/*.h) Makefile
	@mkdir -p $(BUILD)/l2_unit
	rm -rf $(BUILD)/l2_unit/$*
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j $(JOBS) \
	  -CFLAGS -I$(CURDIR)/sw -f rtl/apf_l2.f $< $(wildcard dv/l2/unit/apf_l2_$*_*.c) \
	  --top-module apf_l2_$*_tb -Mdir $(BUILD)/l2_unit/$* -o sim > $(BUILD)/l2_unit/$*.build.log

$(BUILD)/l2_unit/ram-asap7/sim $(BUILD)/l2_unit/ram-small-asap7/sim: $(BUILD)/l2_unit/%/sim: \
  dv/l2/unit/apf_l2_ram_tb.sv $(L2_RTL) Makefile
	@mkdir -p $(BUILD)/l2_unit
	rm -rf $(BUILD)/l2_unit/$*
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j $(JOBS) -DAPF_ASAP7 \
	  $(if $(findstring small,$*),-DAPF_SMALL) -f rtl/apf_l2.f $(wildcard rtl/asap7/*.sv) $< \
	  --top-module apf_l2_ram_tb -Mdir $(BUILD)/l2_unit/$* -o sim > $(BUILD)/l2_unit/$*.build.log

# The MSHR testbench runs again on the reduced build, whose two targets and one data slot fill
# up sooner.
$(BUILD)/l2_unit/mshr-small/sim: dv/l2/unit/apf_l2_mshr_tb.sv $(L2_RTL) Makefile
	@mkdir -p $(BUILD)/l2_unit
	rm -rf $(BUILD)/l2_unit/mshr-small
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j $(JOBS) -DAPF_SMALL \
	  -f rtl/apf_l2.f $< --top-module apf_l2_mshr_tb -Mdir $(BUILD)/l2_unit/mshr-small -o sim \
	  > $(BUILD)/l2_unit/mshr-small.build.log

# The bank's queue testbenches run again on the reduced build
L2_SMALL_UNITS := retry-small pfq-small

$(L2_SMALL_UNITS:%=$(BUILD)/l2_unit/%/sim): $(BUILD)/l2_unit/%-small/sim: dv/l2/unit/apf_l2_%_tb.sv \
  $(L2_RTL) Makefile
	@mkdir -p $(BUILD)/l2_unit
	rm -rf $(BUILD)/l2_unit/$*-small
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j $(JOBS) -DAPF_SMALL \
	  -f rtl/apf_l2.f $< --top-module apf_l2_$*_tb -Mdir $(BUILD)/l2_unit/$*-small -o sim \
	  > $(BUILD)/l2_unit/$*-small.build.log

include dv/sim.mk
include dv/l2/tb/l2_sim.mk
include dv/sys/sys.mk

# FORMAL
FORMAL_PROOFS := issue feedback train burst

formal:
	bash dv/formal/run.sh $(BUILD)/formal $(FORMAL_PROOFS)

# MUTANTS
# The rows' tests must pass on the unchanged design, on the testbenches that `make test` builds.
# The drawn table and the table of reported faults both run, even if the first has a failure.
mutants: sim-build sim-small-asap7-build $(UNIT_TESTS:%=$(BUILD)/unit/%/sim)
	bash dv/mutants/run.sh; drawn=$$?; \
	  MUTANT_TABLE=dv/mutants/reported.tsv bash dv/mutants/run.sh && exit $$drawn

# MURPHI MODELS (outside CI)
# Every model in dv/murphi runs with its own limit of five minutes, and only rumur's
# no-error verdict passes. The progress lines stay in the log.
MURPHI_MODELS := $(basename $(notdir $(wildcard dv/murphi/*.m)))
MURPHI_LIMIT := 300
MURPHI_PROGRESS := states explored in\|liveness constraints proved in\|constraints remaining

.PHONY: rumur-install $(MURPHI_MODELS:%=murphi-%)
model: $(MURPHI_MODELS:%=murphi-%)
	@test -n "$(MURPHI_MODELS)" || { echo "model: no Murphi model in dv/murphi"; exit 1; }

rumur-install:
	@command -v rumur > /dev/null || { apt-get update && apt-get install -y rumur; }

$(MURPHI_MODELS:%=murphi-%): murphi-%: rumur-install
	@mkdir -p $(BUILD)/murphi
	rumur --threads 2 --colour off --output $(BUILD)/murphi/$*.c dv/murphi/$*.m
	gcc -O2 -mcx16 -pthread -o $(BUILD)/murphi/$* $(BUILD)/murphi/$*.c
	@status=0; timeout $(MURPHI_LIMIT) $(BUILD)/murphi/$* > $(BUILD)/murphi/$*.log 2>&1 || status=$$?; \
	  grep -v '$(MURPHI_PROGRESS)' $(BUILD)/murphi/$*.log; \
	  if [ $$status -eq 124 ]; then echo "$*: time limit of $(MURPHI_LIMIT) s reached"; exit 1; fi; \
	  if [ $$status -ne 0 ]; then echo "$*: verifier exited with status $$status"; exit 1; fi
	@grep -q '^[[:space:]]*No error found\.$$' $(BUILD)/murphi/$*.log || \
	  { echo "$*: no error-free verdict from rumur"; exit 1; }

# TRACES (outside CI: needs the RISC-V toolchain, unicorn and pyelftools)
traces:
	$(MAKE) -C dv/kernels

clean:
	rm -rf $(BUILD)

# SYNTHESIS
SYNTH_FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  WORK_HOME=$(CURDIR)/$(BUILD)/synth NUM_CORES=4

# The run fails when the worst setup slack into any unit (its flops and macros) or at
# the block outputs is under 15% of the clock period at the slow corner.
.PHONY: synth
synth:
	$(SYNTH_FLOW) synth
	$(SYNTH_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/report_timing.tcl RUN_LOG_NAME_STEM=1_3_timing_wc
	python3 syn/synth_summary.py --reports $(BUILD)/synth/reports/asap7/apf/base

# PLACE AND ROUTE (reduced build)
# The whole reduced build is past the cell count that one layout run can take here, so
# each unit is placed and routed on its own from syn/pnr.mk and syn/pnr.sdc. UNIT picks
# one (make pnr UNIT=stride), and without it every unit runs in turn.
PNR_UNITS := train stride stream spatial corr issue feedback regs
UNIT ?=
NUM_CORES ?= 4
PNR_FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/pnr.mk UNIT=$(1) \
  WORK_HOME=$(CURDIR)/$(BUILD)/pnr/$(1) NUM_CORES=$(NUM_CORES)
PNR_RUN = asap7/apf_$(1)/base

.PHONY: pnr gate gate-rtl $(PNR_UNITS:%=pnr-%)
pnr: $(if $(strip $(UNIT)),pnr-$(UNIT),$(PNR_UNITS:%=pnr-%))

# Unit runs go one after another, because each one takes most of the memory.
.NOTPARALLEL: pnr
$(PNR_UNITS:%=pnr-%): pnr-%:
	$(call PNR_FLOW,$*) finish
	$(call PNR_FLOW,$*) run RUN_SCRIPT=$(CURDIR)/syn/pnr_report.tcl RUN_LOG_NAME_STEM=6_pnr_summary
	python3 syn/pnr_summary.py --reports $(BUILD)/pnr/$*/reports/$(call PNR_RUN,$*) \
	  --logs $(BUILD)/pnr/$*/logs/$(call PNR_RUN,$*)

# GATE-LEVEL CHECK
# The testbench drives the top level, so it runs on the synthesized netlist of the whole
# reduced build. Only units are routed, which leaves no routed netlist for it.
GATE_STAGE ?= synth
GATE_NETLIST = $(BUILD)/pnr/top/results/$(call PNR_RUN,top)/1_2_yosys.v
ASAP7_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*.v)

gate:
	@test "$(GATE_STAGE)" = synth || { echo "gate: no routed top-level netlist for GATE_STAGE=$(GATE_STAGE)"; exit 1; }
	$(call PNR_FLOW,top) synth
	@test -f $(GATE_NETLIST) || { echo "gate: no netlist $(GATE_NETLIST)"; exit 1; }
	@test -n "$(ASAP7_MODELS)" || { echo "gate: no ASAP7 cell models"; exit 1; }
	@mkdir -p $(BUILD)/gate
	iverilog -g2012 -o $(BUILD)/gate/$(GATE_STAGE).vvp -s apf_gate_tb dv/gate/apf_gate_tb.sv \
	  $(GATE_NETLIST) $(ASAP7_MODELS)
	vvp -n $(BUILD)/gate/$(GATE_STAGE).vvp | tee $(BUILD)/gate/$(GATE_STAGE).log
	@grep -qx PASS $(BUILD)/gate/$(GATE_STAGE).log

# Icarus does not parse the RTL, so the same testbench runs on it under Verilator.
gate-rtl:
	@mkdir -p $(BUILD)/gate
	rm -rf $(BUILD)/gate/rtl
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -DAPF_SMALL -j $(JOBS) \
	  -f rtl/apf.f dv/gate/apf_gate_tb.sv --top-module apf_gate_tb \
	  -Mdir $(BUILD)/gate/rtl -o sim > $(BUILD)/gate/rtl.build.log
	$(BUILD)/gate/rtl/sim +verilator+rand+reset+2 +verilator+seed+1 | tee $(BUILD)/gate/rtl.log
	@grep -qx PASS $(BUILD)/gate/rtl.log

# TESTBENCH
SIM_DIR := $(BUILD)/sim
SIM_BIN := $(SIM_DIR)/obj/Vapf_tb_top
SIM_JOBS ?= $(JOBS)
SIM_OPT ?= -O2
SIM_TB_OPT ?= -O0
SIM_TB_SIZE := 4000000
SIM_RTL := $(if $(wildcard rtl/apf.f),-f rtl/apf.f,rtl/apf_pkg.sv \
  $(filter-out rtl/apf_pkg.sv rtl/apf_top.sv,$(wildcard rtl/apf_*.sv)) rtl/apf_top.sv)
SIM_TB := dv/tb/apf_tb_pkg.sv dv/tb/apf_l2_model.sv dv/tb/apf_core_model.sv dv/tb/apf_tb_top.sv \
  $(shell cat dv/formal/props.f)
SIM_C := $(wildcard dv/model/apf_model*.c) dv/tb/trace_reader.c dv/tb/apf_regs_check.c
SIM_DEPS := $(wildcard rtl/apf.f rtl/*.sv dv/tb/*.sv dv/tb/*.svh dv/tests/*.svh dv/model/*.[ch] \
  dv/model/*.svh sw/*.h dv/formal/*.sv dv/formal/props.f) $(SIM_C) Makefile dv/sim.mk

.PHONY: sim-build sim-run

sim-build: $(SIM_BIN)

# The reference model is C11, so it is built by gcc into a library instead of by Verilator's C++ rules.
# Verilator cannot split the initial process that holds every test, and gcc spends minutes on that
# one file above -O0. A fast class larger than SIM_TB_SIZE is such a process, so it is compiled at
# SIM_TB_OPT with the run-once construction code, and the design at SIM_OPT.
$(SIM_BIN): $(SIM_DEPS)
	@mkdir -p $(SIM_DIR)/c
	rm -rf $(SIM_DIR)/c/*.o $(SIM_DIR)/libapf_dpi.a $(SIM_DIR)/obj
	for source in $(SIM_C); do \
	  gcc -std=c11 -O2 -Wall -Isw -Idv/model -c $$source \
	    -o $(SIM_DIR)/c/$$(basename $$source .c).o || exit 1; \
	done
	ar rcs $(SIM_DIR)/libapf_dpi.a $(SIM_DIR)/c/*.o
	$(VERILATOR) --cc --exe --main --timing --assert --x-initial unique --x-assign unique \
	  -Wno-fatal -Wno-lint -Wno-style -Idv/tb -Idv/tests -Idv/model \
	  -LDFLAGS "$(abspath $(SIM_DIR)/libapf_dpi.a) -lz" $(SIM_RTL) $(SIM_TB) \
	  --top-module apf_tb_top -Mdir $(SIM_DIR)/obj -o Vapf_tb_top \
	  > $(SIM_DIR)/build.log 2>&1 || { tail -n 40 $(SIM_DIR)/build.log; exit 1; }
	{ echo 'OPT_FAST = $(SIM_OPT)'; echo 'OPT_SLOW = $(SIM_TB_OPT)'; echo 'OPT_GLOBAL = $(SIM_OPT)'; \
	  for class in $$(sed -n '/^VM_CLASSES_FAST/,/^$$/s/^ *\(Vapf_tb_top[A-Za-z0-9_]*\).*/\1/p' \
	      $(SIM_DIR)/obj/Vapf_tb_top_classes.mk); do \
	    if [ "$$(wc -c < $(SIM_DIR)/obj/$$class.cpp)" -gt $(SIM_TB_SIZE) ]; then \
	      echo "$$class.o: private OPT_FAST = $(SIM_TB_OPT)"; \
	      echo "$$class.o: private VK_PCH_I_FAST ="; \
	    fi; \
	  done; } > $(SIM_DIR)/obj/opt.mk
	$(MAKE) -C $(SIM_DIR)/obj -f Vapf_tb_top.mk -f opt.mk -j $(SIM_JOBS) \
	  >> $(SIM_DIR)/build.log 2>&1 || { tail -n 40 $(SIM_DIR)/build.log; exit 1; }

RUN_TESTS = python3 dv/tb/run_tests.py --sim $(SIM_BIN) --list dv/tests/list.txt \
  --known dv/tests/known_failing.txt --logs $(SIM_DIR)/logs --jobs $(SIM_JOBS)

sim-run: $(SIM_BIN)
	$(RUN_TESTS)

# TESTBENCH
SIM_DIR := $(BUILD)/sim
SIM_BIN := $(SIM_DIR)/obj/Vapf_tb_top
SIM_JOBS ?= $(JOBS)
SIM_OPT ?= -O2
SIM_RTL := $(if $(wildcard rtl/apf.f),-f rtl/apf.f,rtl/apf_pkg.sv \
  $(filter-out rtl/apf_pkg.sv rtl/apf_top.sv,$(wildcard rtl/apf_*.sv)) rtl/apf_top.sv)
SIM_TB := dv/tb/apf_tb_pkg.sv dv/tb/apf_l2_model.sv dv/tb/apf_core_model.sv dv/tb/apf_tb_top.sv
SIM_C := $(wildcard dv/model/apf_model*.c) dv/tb/trace_reader.c dv/tb/apf_regs_check.c

.PHONY: sim-build sim-run

# The reference model is C11, so it is built by gcc into a library instead of by Verilator's C++ rules.
sim-build:
	@mkdir -p $(SIM_DIR)/c
	rm -f $(SIM_DIR)/c/*.o $(SIM_DIR)/libapf_dpi.a
	for source in $(SIM_C); do \
	  gcc -std=c11 -O2 -Wall -Isw -Idv/model -c $$source \
	    -o $(SIM_DIR)/c/$$(basename $$source .c).o || exit 1; \
	done
	ar rcs $(SIM_DIR)/libapf_dpi.a $(SIM_DIR)/c/*.o
	$(VERILATOR) --binary --timing --assert --x-initial unique --x-assign unique \
	  -Wno-fatal -Wno-lint -Wno-style -j $(SIM_JOBS) -Idv/tb -Idv/tests -Idv/model \
	  -CFLAGS $(SIM_OPT) -LDFLAGS "$(abspath $(SIM_DIR)/libapf_dpi.a) -lz" $(SIM_RTL) $(SIM_TB) \
	  --top-module apf_tb_top -Mdir $(SIM_DIR)/obj -o Vapf_tb_top \
	  > $(SIM_DIR)/build.log 2>&1 || { tail -n 40 $(SIM_DIR)/build.log; exit 1; }

sim-run: sim-build
	python3 dv/tb/run_tests.py --sim $(SIM_BIN) --list dv/tests/list.txt \
	  --known dv/tests/known_failing.txt --logs $(SIM_DIR)/logs --jobs $(SIM_JOBS)

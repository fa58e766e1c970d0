# L2 TESTBENCH
# apf_l2_tb_top around apf_l2_top, checked at every handshake by the L2 reference model.
# L2_SIM_EXTRA adds sources to the build, and L2_SIM_DEFINES takes +define+APF_SMALL with
# L2_SIM_CFLAGS=-DAPF_SMALL for the reduced build.
L2_SIM_DIR ?= $(BUILD)/l2_sim
L2_SIM_BIN := $(L2_SIM_DIR)/obj/Vapf_l2_tb_top
L2_SIM_EXTRA ?=
L2_SIM_DEFINES ?=
L2_SIM_CFLAGS ?=
L2_SIM_TB := dv/l2/tb/apf_l2_tb_pkg.sv dv/l2/tb/apf_l2_tb_top.sv
L2_SIM_DEPS := $(wildcard rtl/apf.f rtl/apf_l2.f rtl/*.sv dv/l2/tb/*.sv dv/l2/tests/*.svh \
  dv/l2/model/*.[ch] dv/l2/model/*.svh) $(L2_SIM_EXTRA) Makefile dv/l2/tb/l2_sim.mk
L2_LIST := dv/l2/tests/list.txt
L2_KNOWN := dv/l2/tests/known_failing.txt

.PHONY: l2-sim-build l2-tests l2-test

l2-sim-build: $(L2_SIM_BIN)

# The reference model is C11 and built by gcc into a library, as for the engine's testbench.
$(L2_SIM_BIN): $(L2_SIM_DEPS)
	@mkdir -p $(L2_SIM_DIR)/c
	rm -rf $(L2_SIM_DIR)/c/*.o $(L2_SIM_DIR)/libapf_l2_dpi.a $(L2_SIM_DIR)/obj
	for source in $(L2_MODEL_SOURCES); do \
	  gcc -std=c11 -O2 -Wall -Idv/l2/model $(L2_SIM_CFLAGS) -c $$source \
	    -o $(L2_SIM_DIR)/c/$$(basename $$source .c).o || exit 1; \
	done
	ar rcs $(L2_SIM_DIR)/libapf_l2_dpi.a $(L2_SIM_DIR)/c/*.o
	$(VERILATOR) --cc --exe --main --timing --assert --x-initial unique --x-assign unique \
	  -Wno-fatal -Wno-lint -Wno-style -Idv/l2/tb -Idv/l2/tests -Idv/l2/model $(L2_SIM_DEFINES) \
	  -LDFLAGS "$(abspath $(L2_SIM_DIR)/libapf_l2_dpi.a)" -f rtl/apf_l2.f $(L2_SIM_EXTRA) \
	  $(L2_SIM_TB) --top-module apf_l2_tb_top -Mdir $(L2_SIM_DIR)/obj -o Vapf_l2_tb_top \
	  > $(L2_SIM_DIR)/build.log 2>&1 || { tail -n 40 $(L2_SIM_DIR)/build.log; exit 1; }
	$(MAKE) -C $(L2_SIM_DIR)/obj -f Vapf_l2_tb_top.mk -j $(JOBS) OPT_FAST=-O2 OPT_SLOW=-O0 \
	  >> $(L2_SIM_DIR)/build.log 2>&1 || { tail -n 40 $(L2_SIM_DIR)/build.log; exit 1; }

# Every run of the list, with the summary line last
l2-tests: $(L2_SIM_BIN)
	test -f $(L2_LIST) && test -f $(L2_KNOWN)
	python3 dv/tb/run_tests.py --sim $(L2_SIM_BIN) --list $(L2_LIST) --known $(L2_KNOWN) \
	  --logs $(L2_SIM_DIR)/logs --jobs $(JOBS)

# The runs of the named tests as the list gives them, for example make l2-test TESTS=l2_smoke
l2-test: $(L2_SIM_BIN)
	test -n "$(TESTS)"
	awk -v names="$(TESTS)" 'BEGIN { count = split(names, list); for (i = 1; i <= count; i++) want[list[i]] = 1 } \
	  { sub(/\#.*/, "") } NF && ($$1 in want) { print; seen[$$1] = 1 } \
	  END { for (name in want) if (!(name in seen)) { print "no run of " name " in the list" > "/dev/stderr"; \
	  failed = 1 } exit failed }' $(L2_LIST) > $(L2_SIM_DIR)/list_selected.txt
	python3 dv/tb/run_tests.py --sim $(L2_SIM_BIN) --list $(L2_SIM_DIR)/list_selected.txt \
	  --known $(L2_KNOWN) --logs $(L2_SIM_DIR)/logs --jobs $(JOBS)

# REDUCED BUILD
# The same testbench with APF_SMALL for the design, the testbench and the model, on its own list
L2_SMALL_DIR := $(BUILD)/l2_sim_small
L2_SMALL_LIST := dv/l2/tests/list_small.txt
L2_SMALL_KNOWN := dv/l2/tests/known_failing_small.txt

.PHONY: l2-sim-small-build l2-tests-small

l2-sim-small-build:
	$(MAKE) --no-print-directory l2-sim-build L2_SIM_DIR=$(L2_SMALL_DIR) \
	  L2_SIM_DEFINES=+define+APF_SMALL L2_SIM_CFLAGS=-DAPF_SMALL

l2-tests-small: l2-sim-small-build
	test -f $(L2_SMALL_LIST) && test -f $(L2_SMALL_KNOWN)
	python3 dv/tb/run_tests.py --sim $(L2_SMALL_DIR)/obj/Vapf_l2_tb_top --list $(L2_SMALL_LIST) \
	  --known $(L2_SMALL_KNOWN) --logs $(L2_SMALL_DIR)/logs --jobs $(JOBS)

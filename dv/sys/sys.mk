# SYSTEM TEST
# apf_top attached to apf_l2_top, with the kernel traces replayed through an L1 into the L2's
# request ports and the L2 testbench's memory model behind it
SYS_DIR := $(BUILD)/sys
SYS_BIN := $(SYS_DIR)/obj/Vapf_sys_tb_top
SYS_LIST := dv/sys/list.txt
SYS_KNOWN := dv/sys/known_failing.txt
SYS_TB := dv/l2/tb/apf_l2_tb_pkg.sv dv/sys/apf_sys_pkg.sv dv/sys/apf_sys_tb_top.sv
SYS_C := $(L2_MODEL_SOURCES) dv/tb/trace_reader.c
SYS_DEPS := $(wildcard rtl/apf.f rtl/apf_l2.f rtl/*.sv dv/sys/*.sv dv/sys/*.svh dv/l2/tb/*.sv \
  dv/l2/model/*.[ch] dv/l2/model/*.svh) $(SYS_C) Makefile dv/sys/sys.mk

.PHONY: sys-build sys-tests sys-test

sys-build: $(SYS_BIN)

# The memory model takes its initial line values from the L2 reference model, so the model is
# linked in, although nothing is checked against it here.
$(SYS_BIN): $(SYS_DEPS)
	@mkdir -p $(SYS_DIR)/c
	rm -rf $(SYS_DIR)/c/*.o $(SYS_DIR)/libapf_sys_dpi.a $(SYS_DIR)/obj
	for source in $(SYS_C); do \
	  gcc -std=c11 -O2 -Wall -Idv/l2/model -c $$source \
	    -o $(SYS_DIR)/c/$$(basename $$source .c).o || exit 1; \
	done
	ar rcs $(SYS_DIR)/libapf_sys_dpi.a $(SYS_DIR)/c/*.o
	$(VERILATOR) --cc --exe --main --timing --assert --x-initial unique --x-assign unique \
	  -Wno-fatal -Wno-lint -Wno-style -Idv/sys -Idv/l2/tb -Idv/l2/model \
	  -LDFLAGS "$(abspath $(SYS_DIR)/libapf_sys_dpi.a) -lz" -f rtl/apf.f $(L2_ONLY_SOURCES) \
	  $(SYS_TB) --top-module apf_sys_tb_top -Mdir $(SYS_DIR)/obj -o Vapf_sys_tb_top \
	  > $(SYS_DIR)/build.log 2>&1 || { tail -n 40 $(SYS_DIR)/build.log; exit 1; }
	$(MAKE) -C $(SYS_DIR)/obj -f Vapf_sys_tb_top.mk -j $(JOBS) OPT_FAST=-O2 OPT_SLOW=-O0 \
	  >> $(SYS_DIR)/build.log 2>&1 || { tail -n 40 $(SYS_DIR)/build.log; exit 1; }

# Every run of the list, with the summary line last
sys-tests: $(SYS_BIN)
	test -f $(SYS_LIST) && test -f $(SYS_KNOWN)
	python3 dv/tb/run_tests.py --sim $(SYS_BIN) --list $(SYS_LIST) --known $(SYS_KNOWN) \
	  --logs $(SYS_DIR)/logs --jobs $(JOBS)

# The runs of the named tests, for example make sys-test TESTS=sys_list_walk
sys-test: $(SYS_BIN)
	test -n "$(TESTS)"
	awk -v names="$(TESTS)" 'BEGIN { count = split(names, list); for (i = 1; i <= count; i++) want[list[i]] = 1 } \
	  { sub(/\#.*/, "") } NF && ($$1 in want) { print; seen[$$1] = 1 } \
	  END { for (name in want) if (!(name in seen)) { print "no run of " name " in the list" > "/dev/stderr"; \
	  failed = 1 } exit failed }' $(SYS_LIST) > $(SYS_DIR)/list_selected.txt
	python3 dv/tb/run_tests.py --sim $(SYS_BIN) --list $(SYS_DIR)/list_selected.txt \
	  --known $(SYS_KNOWN) --logs $(SYS_DIR)/logs --jobs $(JOBS)

# Aylmer-PF

Aylmer-PF is an L2 data prefetch engine for a server-class RISC-V core. It sits
beside the L2 tag pipeline on the L2 clock, takes two demand observations a
cycle, trains four engines on them and sends at most one prefetch a cycle into
the L2's prefetch queue. It keeps up to 48 prefetches in flight and throttles
each engine in a closed loop on accuracy, lateness, pollution and mesh load.
The registers sit behind an APB4 slave. Every engine is enabled at reset.
This is version 1.0 of the engine with the stride engine's empty-burst fix
and its registered burst-drop count. Its L2 companion, described below, is in
development.

```
 training x2 ──► apf_train ──┬──────────────► apf_stride ──► burst FIFO ──┐
  (always ready)  filter,    │ covered mark ◄──────┘                      │
                  epoch,     ├─► intake FIFO ─► apf_stream ───────────────┤
                  stamp      ├─► intake FIFO ─► apf_spatial ─ pattern RAM ┤
                      │      └─► intake FIFO ─► apf_corr ─── successor RAM┤
                      │                                                   ▼
                      ▼                                      apf_issue ──► issue port
 feedback ───────► apf_feedback ── levels ──► engines        pick, check,  (valid/ready)
 mesh load ──────►  epoch counts, pollution filter           queue, tokens
                                                               ▲
 APB4 ───────────► apf_regs ── settings ──► every unit         │ fill done
```

## Features

- Two training lanes every cycle, never stalled, with a 32-entry recent-line
  filter and lane-to-lane compare.
- Stride engine: 256 entries (8 ways x 32 sets, tree pseudo-LRU), byte-precise
  strides with a sub-line rule, 2-bit confidence, run-ahead to the programmed
  distance and degree, both lanes applied in order every cycle. An access it
  covers trains neither the stream nor the correlation engine and only sets a
  footprint bit in the spatial engine.
- Stream engine: 32 trackers matched on a window around the last demand and
  the head, both directions, programmable confirmations, run-ahead to 64 lines
  inside the tracker's own page or region.
- Spatial engine: 64 active generations of 2 KiB regions with true LRU, a
  2,048 x 39 pattern history table in one SRAM macro with a searched 4-entry
  write buffer, and replay only of patterns that two generations confirmed.
- Correlation engine: 4,096 successor entries (two successors each) in SRAM,
  as a skewed table of two ways of 2,048, way 0 indexed by a fold of the low
  line bits and way 1 by a multiplicative hash, with the way trained longer ago
  replaced, so a list keeps its entries wherever its nodes lie and whatever
  its node size, and a 64-entry history for training at distance 1 to 64.
- Both SRAM tables are cleared by a hardware sweep after reset and after flush.
- Issue queue: confidence pick, page or region clip, 64-entry recent-issue
  filter, 16-entry pending queue with merge, replacement and age limit, 48
  in-flight entries with tokens taken at the output register and returned
  exactly once, timeouts that keep their token, LLC-only sampling counted per
  engine, flush.
- Feedback controller: per-engine issued, useful, late and useless counts per
  epoch from port events, a 4,096-bit pollution filter, fixed-point level rules
  without a divider, mesh ceilings, level-0 sampling. An engine that issues
  fewer than the minimum samples carries its counts into the next epoch and
  falls back to level 1 until it can be judged. An engine is held after a fall
  until its next judgement, and a climb from level 0 that fails doubles the
  wait before the next one. No level proposes more candidates than the level
  above it. The last judgement's counts are readable beside the levels they
  produced.
- Every mode at run time: engine enables, static or adaptive level, distance 1
  to 64, degree 1 to 8, 4 KiB or 2 MiB regions, cap 1 to 48, epoch 1,024 to
  65,536, every threshold. 32-bit saturating counters and a C register header
  (`sw/apf_regs.h`) cover the whole map.
- One configuration struct (`cfg_t` in `rtl/apf_pkg.sv`) sizes every table.
  Defining `APF_SMALL` builds the whole block with the reduced sizes of
  `SmallCfg` (8-entry filter, 4 x 2 stride table, 4 trackers, 8 in flight,
  64-entry spatial and correlation tables in flops), which the layout and a
  smoke run use.

The interface, the L2's contract and the register map are in
`doc/interface.rst`. The design review is in `doc/design_review.rst` and the
testbench in `doc/testbench.rst`.

## Build and test

```
make ci
```

runs `make lint` (Verilator `-Wall` and slang on the full and the reduced
build), `make elab` (Yosys reads both builds, the full one with the ASAP7 RAM
macros as black boxes, and fails on a latch, a loop, an undriven or multiply
driven net or an inferred memory), `make formal` (SymbiYosys proofs at small
sizes), `make test` (reference-model self-test at both sizes, unit
testbenches, among them the RAM wrapper's on the behavioral arrays and on the
ASAP7 macro models, the top-level tests, a 19-test smoke run of the reduced
build against the model built for the same sizes, once on the behavioral
arrays and once on the ASAP7 mapping that is laid out, and the L2 companion's
tests described below), `make mutants` (the drawn rows of
`dv/mutants/mutants.tsv` and the faults found outside the draw, in
`dv/mutants/reported.tsv`) and `make coverage` (line and branch
coverage of the engine RTL over the regression, with the test plan's cover
points bound in). `.ci/run` installs what is missing, runs
the same stages side by side, each into its own log, and ends with the time
of each. The tools are Verilator 5.052, slang, Yosys 0.69, SymbiYosys with
yices and bitwuzla, eqy, gcc with zlib and Python 3. `make synth` (about 30
minutes), `make pnr`, `make gate` and `make model` run outside CI.

The kernel traces in `dv/tests/cases/traces/` are generated by `make traces`
(outside CI) from the C kernels in `dv/kernels/`. They are built with
gcc-riscv64-unknown-elf and run on Unicorn's RISC-V 64 emulator through
`dv/scripts/gen_trace.py`. Unicorn replaces Spike, which is not served by the
package registries here, and its per-instruction hook gives the committed
loads that `spike --log-commits` would.

## Measured results

Every figure below comes from `make test` (the top-level test named in the
last column prints it on a line starting with `figure:`), with the 60-cycle
memory model, a cap of 48 and the reset configuration, which has every engine
enabled. Coverage is (prefetch hits + late merges) over the baseline misses of
the same trace with the block disabled, accuracy is useful over issued, and
timeliness is prefetch hits over (prefetch hits + late merges), all counted by
the testbench's L2 model. The kernels' data is mapped in 2 MiB pages. The 4 KiB
columns map it in 4 KiB pages on scattered frames and are reported only.

| Trace | Target | 2 MiB pages: coverage, accuracy, timely | 4 KiB pages | Test |
|---|---|---|---|---|
| array_sweep (unit stride, 28 cycles per new line) | 90%, 80%, 80% | 100.0%, 99.8%, 100.0% | 95.3%, 100.0%, 96.7% | perf_unit_stride |
| struct_stride_96 (4.5 cycles per new line) | 90%, 80%, 80% | 100.0%, 99.9%, 99.8% | 90.6%, 96.2%, 55.0% | perf_const_stride |
| struct_stride_160 (4.5 cycles per new line) | 90%, 80%, 80% | 99.9%, 99.8%, 99.6% | 84.4%, 90.6%, 16.7% | perf_const_stride |

| Measure | Target | Measured | Test |
|---|---|---|---|
| Accuracy at struct strides of 24, 48, 80, 96 and 160 bytes | 80% | 99.8%, 99.9%, 99.9%, 99.9%, 99.8% | dr7_struct |
| Issued per demand access, uniform random lines | below 10% by the third epoch | 0.0% in every epoch; no engine proposes a candidate on this trace, so it does not demonstrate the target | perf_random_lines |
| Issued per demand access, random short stride runs | below 10% by the third epoch | 181%, 103%, 8.4% in epochs 1 to 3 (seed 2: 6.3%). Later epochs run at 3% to 8%, except single epochs (5 and 10 of 12) after a climb from level 0, at about 100%, whose waits grow by the backoff | perf_random_runs |
| Issued per demand access, uniform random lines that recur in 32 L2 sets | below 10% by the third epoch from the first request | 8.3%, 2.4%, 3.1% in epochs 2 to 4 (the correlation engine issues from epoch 2), 4.1% or less in every later epoch (seed 2 alike) | perf_random_reuse |
| First stride prefetch after the confirming access | 6 cycles | 6 cycles on lane 0, on lane 1, and on lane 1 behind lane 0 | latency6 |
| First stride prefetch on lane 1 when lane 0 triggers in the same cycle with no candidate in its page | 6 cycles | 6 cycles in 6 of 6 repetitions, no burst drop | latency6_empty_burst |
| Unit-stride prefetches beside six page-pitch column walks whose triggers have no candidate | 99% | 97 of 97 at 0.67, 1 and 2 column accesses a cycle, no burst drop | stride_empty_bursts |
| List walk, second pass, 2,048 nodes in conflicting L2 sets | 50% | 99.2% (2,031 prefetch hits over 2,048 baseline misses, none late) | perf_list_walk |
| List walk, second pass, 40,000 nodes (bound 4,096 / nodes = 10.2%) | none | 0.0% | perf_list_large |
| List walk, second pass, 2,048 nodes in pools that straddle 8 MiB | 50% | 99.1% (the same list one pool lower: 99.1%) | rev_corr_straddle |
| List walk, second pass, 2,048 nodes at random lines in 64 MiB | 50% | 91.1% | perf_list_random |
| List walk, second pass, 2,048 packed nodes of 272, 1,088, 2,016, 4,032 and 4,048 bytes | 50% | 91.7%, 76.0%, 68.9%, 76.2%, 63.1% | perf_list_packed |
| Successor table alone, packed lists of 2,048 nodes of 16 to 4,096 bytes in steps of 8 | 50% | every size, worst 62.5% (4,048 bytes) | make model-test |
| Column walk at a 64 KiB pitch, 2,048 rows, later passes | none | 99.7%, every row proposed in every later pass | corr_column_walk |
| Column walk at a 4 KiB pitch, 1,024 rows, later passes | 50% | 99.5% | rev_page_stride |
| hash_probe kernel | none | 2.9% coverage, 64.8% accuracy, 92.5% timely | perf_kernels |
| gather kernel | none | 12.7% coverage, 98.5% accuracy, 100.0% timely | perf_kernels |
| Requests of each level row on the same triggers, LEVEL0 to LEVEL4 | none above the next row | stride 94, 133, 205, 285, 381; stream 66, 86, 111, 158, 234; spatial 16, 32, 64, 96, 124; correlation 128, 128, 256, 256, 256 | level_rows_monotone |

`make coverage` gave 100% of the engine RTL's lines (547 of 547) and 99.7%
of its branches (634 of 636) after 14 exclusions, each with its reason in
`dv/coverage/exclusions.txt`, and hit every one of its 28 cover points. The
two branches not taken are the saturation of the level-0 count and of the
backoff in `apf_feedback` (64 epoch ends at level 0, five failed climbs),
which no test reaches. `make mutants` killed 28 of the 30 drawn rows with
their named tests, eqy proved one equivalent, and one is waived. It also
killed the one reported fault (R01, the write of the wrapper's flops removed)
with `corr_degree` on the reduced ASAP7 build. `.ci/run` on a
clean clone of this version (before this paragraph's figures were written)
with an empty HOME, on this machine's eight cores with no other build
running, took 1,975 s (lint 103 s, elab 89 s, formal 57 s, test 1,246 s,
mutants 1,477 s, coverage 1,975 s, side by side).

`make synth` synthesizes the full-size design on ASAP7 (one fakeram7_2048x39
and sixteen fakeram_256x128 macros) and times it at the slow corner at 575 MHz
before placement. A unit's endpoints are its flops' data pins and its macros'
input pins other than the clock. The release asks for 261 ps (15% of the
period) of worst slack in every unit and at the block outputs, and
`make synth` fails when one keeps less. The last run, on the RTL of this
version, gave 526,111 cells and 94,505 um2, no failing endpoint, and these
worst slacks.

| Unit | Worst slack |
|---|---|
| apf_train | +599.3 ps |
| apf_stride | +350.7 ps |
| apf_stream | +360.7 ps |
| apf_spatial | +439.5 ps |
| apf_corr | +502.0 ps |
| apf_issue | +551.8 ps |
| apf_feedback | +551.3 ps |
| apf_regs | +569.1 ps |
| block outputs | +452.1 ps |

### Layout

`make pnr` places and routes the reduced build (`APF_SMALL`) on ASAP7 at
575 MHz. The whole reduced build synthesizes to 160,886 cells, past the
40,000 above which the requirements let the layout run at reduced sizes or
unit by unit, so we run it unit by unit at the reduced sizes. Each unit is
the top of its own run (`make pnr UNIT=stride` builds `apf_stride` in
`build/pnr/stride`), and every run takes the one configuration
(`syn/pnr.mk`) and the one SDC (`syn/pnr.sdc`), whose clock and separate
minimum and maximum input and output delays apply to the ports of whichever
unit is the top. `make pnr` without `UNIT` runs the eight units in turn,
which takes several hours and is left out of CI.

Each run ends with a summary that fails on an unrouted net, a router DRC
violation, a negative setup or hold slack at the slow (WC) or fast (BC)
corner, or a missing report. Every unit has been laid out and passes:

| Unit | Cells after synthesis | Routed nets | Router DRC | Setup WC | Hold WC | Setup BC | Hold BC | Run time |
|---|---|---|---|---|---|---|---|---|
| apf_train | 16,520 | 19,148 of 19,148 | 0 | +269.0 ps | +32.5 ps | +762.0 ps | +33.2 ps | 89 min |
| apf_stride | 23,362 | 23,956 of 23,956 | 0 | +79.3 ps | +36.6 ps | +758.7 ps | +31.0 ps | 46 min |
| apf_stream | 8,164 | 8,134 of 8,134 | 0 | +362.1 ps | +20.1 ps | +843.6 ps | +39.4 ps | 24 min |
| apf_spatial | 23,797 | 23,304 of 23,304 | 0 | +266.8 ps | +55.7 ps | +728.6 ps | +37.9 ps | 43 min |
| apf_corr | 54,446 | 52,705 of 52,705 | 0 | +48.7 ps | +89.1 ps | +570.0 ps | +39.0 ps | 59 min |
| apf_issue | 8,710 | 9,612 of 9,612 | 0 | +217.1 ps | +23.2 ps | +706.0 ps | +37.2 ps | 71 min |
| apf_feedback | 24,883 | 26,811 of 26,811 | 0 | +213.0 ps | +39.4 ps | +954.9 ps | +31.0 ps | 30 min |
| apf_regs | 13,424 | 16,686 of 16,686 | 0 | +186.4 ps | +32.8 ps | +606.5 ps | +38.9 ps | 54 min |

Every run used 40% core utilization and a placement density of 0.55, beside
other builds, on the RTL of this version. The `apf_corr` run had six cores.
The `apf_stride` run's worst path at WC runs from the stage-1 access register
into the table entry update, and the `apf_corr` run's from the flush input
through the prediction's tag compare to the burst drop output, with 350 ps of
hold buffers on the input. At
54,446 cells the reduced correlation engine is the largest unit, because its
64-entry table and history are flops, and its detailed routing peaks at
about 17 GB.

`make gate` runs the gate-level testbench under Icarus on the synthesized
netlist of the whole reduced build. Started from X, the netlist must leave
reset with every control output known, and a unit-stride sequence must give
the prefetches that the stride rules give at the reset settings. It passed on
this version (160,886 cells, 53 of 53 prefetches). The same test runs on the RTL under
Verilator (`make gate-rtl`), because Icarus does not read the package, and
passed too.

## L2 companion (apf_l2)

`apf_l2` is the private L2 that the engine feeds, in the same repository and
usable alone (`apf_l2_top`, file list `rtl/apf_l2.f`, package `apf_l2_pkg`,
register header `sw/apf_l2_regs.h`). It is a 2 MiB, 16-way, write-back and
write-allocate cache in four banks, non-blocking, with MSHRs that merge reads
of one line, and it takes the engine's issue port into a prefetch queue and
sends the engine its training lanes and feedback events. Its specification is
`doc/l2_interface.rst`. Every unit is in RTL at its final top level, and the
block is in development: the test failures below are open.

```
 request 0 ─► input queue ─┐                 ┌─► bank 0 ─┐
 request 1 ─► input queue ─┼─► bank of line ─┼─► bank 1 ─┼─► return ─► response 0, 1
 prefetch ──► prefetch queue of the bank ────┼─► bank 2 ─┤
                                             └─► bank 3 ─┘
 each bank: six-stage pipeline (A R C D E F), tag RAM, state regfile,
            data RAM, MSHRs, write-back entries, retry queue, fill buffer
 banks ─► memory arbiter ─► read request, write request ─► memory
 memory ─► read data (to the bank of its ID), write ack ─► banks
 banks ─► observation queue ─► training lanes 0, 1 ─► apf_top
 banks ─► event merge ─► feedback (one event a cycle) ─► apf_top
 APB4 ─► apf_l2_regs (enable, MSHR limit, age limit, flush, status, counters)
```

- Four banks selected by an XOR fold of line bits 9:0, 512 sets of 16 ways
  each, tree pseudo-LRU, one op a bank a cycle.
- 16 MSHRs a bank with 4 read targets, forwarding of allocations still in the
  pipe, late merge, a programmable prefetch MSHR limit, and exactly one fill
  done for every prefetch taken.
- A retry queue that records what stopped each op and issues the oldest
  eligible entry while its blocker is gone, 16 write-back entries and 4 data
  slots a bank, a two-slot install, and a flush that writes back every dirty
  line.
- Prefetch queue with L2 fills and LLC-only hints, an age limit, event-space
  backpressure and the engine-reset drain, behind a port whose event budget
  charges every prefetch taken for the events it can cause, so that L2-fill
  prefetches are taken at most one every two cycles after a run of 15.
- Reads never wait for event space. A read takes an event entry only while
  more than two are open, and one without an entry defers its first use to
  the line, or its late merge to the MSHR, in a deferred bit a way of the
  state row. A later read hit holding an entry, or the line's eviction,
  sends the deferred use, and a counter counts the deferrals.
- Eight read-data landing slots in the memory arbiter, shared by the banks,
  so the read-data channel is ready while a slot is free and one bank's full
  fill buffer does not stop another bank's read data until its own read data
  takes every slot.
- A reduced build under `APF_SMALL` (2 banks of 16 sets of 4 ways).

`make lint` and `make elab` check the L2 at both builds, and `make test` runs
its reference-model self-test (`l2-model-test`), its unit testbenches, its
top-level tests against the C reference model (`l2-tests`) and the system test
of `apf_top` attached to `apf_l2_top` (`sys-tests`). `make model` runs the two
Murphi models of its ordering rules with rumur, outside CI. Each model has a
limit of five minutes, and one that runs past it fails. On this machine the
message model explored 505,723 states in 102 s and the pipeline model
2,879,353 states in 137 s, each with no error, while other builds ran
(one-minute load average 4.0 to 5.0 and 7.5 to 9.3 on 8 CPUs).

| Measure | Target | Measured | Test |
|---|---|---|---|
| Read-hit latency, request transfer to response | at most 8 cycles | 8 cycles | l2_hit_latency |
| Read hits a cycle, two ports to two banks | 2 | 2.00, also with 4 retries waiting in each bank | l2_two_hits, l2_retry_throughput |
| Misses in flight | 64 | 64 | l2_misses_in_flight |
| Misses in flight, dirty sweep of 40,960 lines | 64 | 64 at most, 62.2 on average | l2_dirty_sweep |
| L2-fill prefetches filled a cycle, no demand traffic, one offered every 2 cycles and every cycle | 0.5 | 0.500 and 0.501, none dropped | l2_prefetch_fill_rate |
| L2-fill prefetches offered 0.3 to 1.0 a cycle, each line read 300 cycles after it was taken | up to 0.5 filled, no demand op waiting for event space | 0.300, 0.400, 0.500, 0.501 and 0.501 filled, none dropped, every read a hit, none waiting | l2_prefetch_overload |
| L2-fill prefetches taken from a full event budget, offered every cycle | none | 15 in a row, then one every 2.00 cycles, and LLC-only prefetches every cycle, as specified | l2_event_budget |
| Reads of 64 marked lines a bank, one a port a cycle into two banks, three rounds | 2 read hits a cycle, no read waiting for event space | 2.00 a cycle, no port waiting, hits in 8 cycles, 85 first uses sent at once and 43 deferred a round, every deferred one sent by the final flush | l2_marked_read_rate |
| Two unit-stride read-miss streams, one a port | 64 misses in flight | 0.835 lines a cycle, 64 misses in flight at most | l2_stream_misses |
| Prefetch memory reads a cycle, prefetch port always valid | none | 0.501, read hits beside them at most 13 cycles | l2_event_rate |
| System, unit stride (array_sweep) | 90%, 80%, 80% | 100.0%, 99.8%, 100.0% | sys_unit_stride |
| System, struct strides of 24, 48, 80, 96 and 160 bytes: timeliness | 80% | 99.9%, 99.9%, 79.0%, 74.8%, 57.9% (coverage and accuracy 99.5% or more) | sys_struct_strides, sys_const_stride |
| System, list walk, second pass | 50% | 99.2% | sys_list_walk |
| System, strides of 4, 8 and 16 lines | none | 99.6% coverage each, prefetches taken by bank 259, 259, 259, 260 | sys_strides_banks |
| System, covered lines at one read every 3 cycles | none | 0.330 a cycle, 0.662 events a cycle, no read waiting | sys_event_rate |
| System, covered lines at one read every 2 cycles | none | 0.491 a cycle, 0.986 events a cycle, no read waiting (32 read-cycles without the engine) | sys_event_limit |
| System, eight unit-stride streams read two a cycle, engine at its peak issue rate | none | 0.452 prefetches taken a cycle, at most 15 in a row, 6,333 fill dones for 6,333 prefetches, no engine timeout | sys_issue_peak |

Known issues of the L2:

- With the engine attached, struct strides of 80, 96 and 160 bytes miss the
  80% timeliness target (`sys_struct_strides`, `sys_const_stride`, listed as
  failing). About 4,130 reads of each trace late-merge, about one epoch of
  accesses. On the RTL before the landing slots, a prefetch in the first
  epoch reached the L2 a median 59 cycles before its demand and took 77
  cycles to fill.
- Reads of two ports taken in one cycle are observed bank 0 first, so the
  engine can see a pair reversed, and timeliness on such a stride stream
  falls to 19% to 29% (`sys_strides_banks`, no target).
- One bank's read data can take every landing slot while that bank's fill
  buffer is full, and read data for the other banks then waits in the memory
  (stated in the specification).
- A deferred use is sent only by a later read hit of its line that holds
  an event entry, by the line's eviction or by a flush. A prefetched line
  that is read once, while its bank's event FIFO is short, and then stays in
  the L2 keeps its use unsent, so the engine counts it late or, until a
  flush, not at all. No run of `sys-tests` defers a use (the deferred uses
  counter reads 0 in each), and their figures are the same as before the
  deferral.
- The landing slots, the prefetch port's event budget and the deferred uses
  (a 79-bit state row, two regfile columns) have not been through
  synthesis, so their timing at 575 MHz and their area are not measured.
- The reference model can match an observation to the wrong read when
  one port reads the same byte address with the same PC in consecutive
  cycles, and then fails a correct run (`l2_event_short` varies the byte
  offset to avoid it). It accepts a deferred use at any time up to the
  line's eviction, and bounds the deferred uses counter rather than
  matching it exactly.
- The reference model does not check the age-limit timing, the event
  backpressure rate or the retries counter (the testbench checks the event
  budget at the prefetch port on its own), bounds the read hit, miss, merge
  and write-back miss counters only while traffic runs, and does not model the
  pipeline's timing.
- The L2 has no mutant rows and no formal proofs yet, its coverage is not
  measured, and it has not been synthesized or laid out.
- In a synthesis of the bank arbiter alone (ASAP7 slow corner, ideal clock,
  no wires, outside `make synth`), the yield of a slot to the request ports
  puts the event and response counts on the path to the tag and state
  addresses, which then arrive at 679 ps instead of 539 ps of the 1,739 ps
  period. This is the longest path into the arrays found so far.
- Several assertions of the deferral recompute the line they guard rather than
  check an invariant, and no L2 file has a cover statement. No test reaches a
  fill that learns of a deferred late merge only by forwarding from a read
  still in the pipeline, or an engine reset while an MSHR holds a deferred late
  merge, and only `l2_event_short` makes an op yield its slot to a request.
- `apf_l2_bank.sv` has about 930 lines of logic, above the house limit of
  about 600, and is not split further.

## Known issues of the engine

Each line is a known gap of this version and its reason.

- Uniform random lines over 4 MiB provoke no candidate from any engine, so
  `perf_random_lines` passes without demonstrating the throttle. The random
  runs and recurring random lines (`perf_random_runs`, `perf_random_reuse`)
  are the traces that do.
- On random short stride runs the stride engine is accurate at level 0 and
  climbs, and its first epoch at level 1 then issues about one request per
  demand access before it falls back. The backoff doubles the wait before the
  next climb (epochs 5 and 10 of `perf_random_runs`, then 8 epochs and more),
  but such an epoch recurs, at most once every 64 epoch ends at level 0.
- The skewed successor table still handles some address sets poorly, as the
  model self-test measures and the specification lists: grids with heads or
  lines 2^21 to 2^27 lines apart (104 of 952 keep under 50%, the worst
  19.9%), packed lists of 4,096 nodes (29 of 511 node sizes under 50%, the
  worst 37.6%), runs of consecutive lines that straddle 2^15 to 2^20 lines
  (80.5% at worst), and lines 256 GiB apart, which share an entry.
- A list larger than the L2 gets no coverage on its second pass (40,000
  nodes, 0.0% against a bound of 10.2%), because the successor table holds
  4,096 of its 40,000 successors and the walk overwrites them before they are
  used again.
- The spatial pattern table keeps every generation only while allocations
  come at most one every two cycles, because writes drain only in cycles
  without a read. A burst of one allocation a cycle drops all but the last
  four writes (counted in pattern write drops).
- One PC touching two new lines every cycle cannot have every line
  prefetched, because the block issues one prefetch a cycle. The densest sweep
  that `dr2_two_lanes` covers without a burst drop is a pair of lines every 6
  cycles.
- With 4 KiB pages on scattered frames the stride engine restarts its
  run-ahead in every page, so struct strides of 96 and 160 bytes are mostly
  late (timeliness 55% and 17%). No target applies to these runs.
- An engine whose every candidate fills the LLC only, with LLC sampling off,
  issues no L2 fill, is never sampled, falls to level 1 and is otherwise moved
  only by the mesh ceiling.
- The reduced build keeps the full-size tags in its pattern and successor
  tables, so lines that differ only in the dropped index bits share an entry,
  its successor sets come from low product bits that mix poorly, and its
  256-bit pollution filter is nearly full at the reset clear interval. All
  are stated in the specification. The smoke run covers 19 tests; the others
  assume full-size tables. Run on the reduced build outside every list,
  `corr_predict_train`, `corr_static_adaptive`, `evicted_entry` and
  `level_rows_monotone` ran for 27 to 50 minutes without output, an end or
  a stop by the testbench's cycle watchdog, until the wall clock ended them.
  The cause was not traced.
- The full-size ASAP7 mapping that `make synth` takes (the 2048 x 39 macro
  and the tiles of 256 x 128) is simulated in CI only by the RAM wrapper's
  testbench. No top-level CI run builds it; `make sim-run` with
  `SIM_EXTRA="+define+APF_ASAP7"` and the two macro models, run outside CI,
  passed 125 of 125.
- Mutant lines are drawn from, and coverage is measured on, the full
  behavioral build, so the ASAP7 arms of `apf_ram_1p` are not in the coverage
  figures, and a row drawn into them would run on a build without them.
  `make elab` reads the ASAP7 builds for structure only, and a flop row that
  is never written is dropped there without an error.
- A flop-built table read without a request (the wrapper's read enable
  reduced to `!we_i`) passes every run at the reduced size, because both users
  take the read data only in the cycle after a read. No output shows it; an
  eqy check of `apf_spatial` against it did not finish.
- The macro models in `rtl/asap7` are the only reference for the macros'
  behavior in simulation. Synthesis reads their Liberty files as black boxes,
  so a model that differs from its macro would pass every run.
- apf_stream and apf_spatial have about 630 lines of logic each, a little
  above the house limit of about 600, and are not split.
- No test reaches the saturation of the level-0 count (64 epoch ends) or of
  the backoff (five failed climbs), so those two branches of apf_feedback are
  uncovered. The model self-test checks both rules.
- Deliberate test bugs in the correlation engine's training write (planted
  on copies, with its write assertions removed) are caught by `unit-corr`,
  but three pass every correlation test of the top-level list that was run
  on them (`corr_train_ways`, `corr_train_timing`, `corr_predict_train`,
  `corr_distance`, `corr_degree`, `adaptive_two`): a written entry's age
  taken as zero in the held entries, a far write that finds P only in
  way 0, and the equal-age rule inverted. At the ports each needs both ways
  of P valid with a chosen age or way, which the top-level tests do not
  arrange on these paths.
- Mutant M33 is waived (equivalent by reading, a reset value of a read
  strobe whose data register is always loaded again before use).
- The formal proofs run at sizes of 2 (filter, pending queue, in-flight
  table, recent-issue filter, burst FIFO). The engines' own region
  arithmetic is left to simulation. The feedback proof covers level range
  and single steps. The hold, the backoff range and the decay floor of the
  level rules are concurrent assertions in apf_feedback that run in
  simulation, not proofs.

Aylmer-PF top-level testbench
=============================

The testbench puts ``apf_top`` between a bus-functional L2 and a core model
and checks every cycle of its ports against the C reference model. It is
plain SystemVerilog (classes and one module), built with Verilator, and each
simulation runs one test chosen with ``+TEST=name``.

Structure
---------

The top module ``apf_tb_top`` holds the clock, the reset, the DUT, the APB
driver, the scoreboard and the test bodies. The L2 and the core are classes
(``apf_l2_model`` and ``apf_core_model``), and the top steps both of them at
every rising edge after the scoreboard has seen the cycle. Their outputs
(training lanes, feedback event, ``issue_ready_i``) are driven with
nonblocking assignments, so the DUT and the models see the same cycle.

The test process drives APB and ``rst_ni`` at the falling edge. The
scoreboard reports every completed APB transfer back to the driver, so a test
reads exactly what the scoreboard compared.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``dv/tb/apf_tb_top.sv``
     - Top module, scoreboard, APB driver, test API, main sequence
   * - ``dv/tb/apf_l2_model.sv``
     - L2 model
   * - ``dv/tb/apf_core_model.sv``
     - Core model and direct mode
   * - ``dv/tb/apf_tb_pkg.sv``
     - Register map mirror and the random generator
   * - ``dv/tb/trace_reader.c``
     - DPI-C reader of the gzip traces
   * - ``dv/tb/apf_regs_check.c``
     - Values of the C register header, for the mirror check
   * - ``dv/tb/run_tests.py``
     - Regression runner
   * - ``dv/tests/*.svh``
     - Test bodies, dispatched from ``tests.svh``
   * - ``dv/tests/list.txt``
     - Regression list
   * - ``dv/tests/known_failing.txt``
     - Tests that fail for a known reason

The register offsets and reset values come from a small mirror in
``apf_tb_pkg``. At time zero every simulation compares the mirror with the C
register header over DPI and fails on the first difference.

L2 model
--------

The L2 is behavioural. It answers each demand access of the core in the cycle
it is presented and reports it on the training port in the next cycle, with
the kind that the interface specification asks for (prefetch hit for a demand
that merges into a prefetch's MSHR or hits a line still marked as prefetched).

.. list-table::
   :header-rows: 1

   * - Parameter
     - Value
     - Knob
   * - Capacity
     - 2 MiB, 16 ways, 2,048 sets, 64-byte lines, LRU
     -
   * - Hit latency
     - 4 cycles
     - ``hit_latency``
   * - Memory latency
     - 60 cycles
     - ``memory_latency``, ``+l2_latency=``
   * - Slow lines
     - a line range with its own latency
     - ``slow_first``, ``slow_last``, ``slow_latency``
   * - MSHRs
     - 32 demand, 32 prefetch
     - ``demand_mshrs``, ``prefetch_mshrs``
   * - Prefetch queue
     - 8 requests behind the issue port
     - ``queue_depth``
   * - Ready
     - always, random low cycles, or long stretches low
     - ``ready_mode`` 0, 1, 2 and the stretch limits, ``force_ready_low``
   * - Stale fill dones
     - sent after a block reset, or discarded
     - ``discard_stale``
   * - Fault injection
     - spurious and duplicate fill dones
     - ``spurious_per_mille``, ``duplicate_per_mille``

A request taken at the issue port waits in the prefetch queue. The queue head
is served once a cycle. An LLC-only request reports its fill done after the
memory latency and does not touch the L2. An L2 request whose line is present
or already has an MSHR is dropped with a fill done at once. Any other request
takes a prefetch MSHR, and its fill installs the line with the prefetch mark
and the source, unless a demand merged into it first. When the prefetch MSHRs
are all busy the queue stalls, and ``issue_ready_i`` falls when the queue is
full. A late merge clears the mark, so a filled prefetch produces at most one
of late merge, first use and evicted unused. Events are queued and sent one a
cycle.

After a reset of the block every prefetch that the L2 still holds is stale,
and ``issue_ready_i`` stays low until the last stale fill done has been sent or
discarded.

The model checks its own side of the contract (one fill done per taken
request, at most one usage event per prefetch, ready low while stale
prefetches remain) and fails the test when the block has more
prefetches outstanding than its in-flight table holds (48, or 8 in a reduced
build). Injected fill dones are never sent for a line the L2
holds at that cycle, so they cannot free an entry of a request still in the
L2.

The L2 keeps the statistics that the performance figures are taken from:
demand accesses, hits, misses (of which secondary, a demand that joins a
demand MSHR), first uses, late merges, prefetches taken, filled and dropped,
and evicted unused. Coverage is (first uses + late merges)
over the primary misses (misses less secondary ones) of a run with the block
disabled, accuracy is
(first uses + late merges) over prefetches taken, and timeliness is first uses
over (first uses + late merges). None of them is read from the block's
counters.

Core model
----------

In trace mode the core replays a kernel trace at up to two instructions a
cycle in program order, with a window of 128 instructions and at most 16 loads
waiting for memory. A load whose record names a producer (``dep`` = k) waits
until the data of the k-th previous load has returned. Loads dispatched in one
cycle go out on lanes 0 and 1 in program order. Retirement is in order, two a
cycle.

Virtual addresses are translated once per load. With ``large_page`` set the
mapping is the identity on 2 MiB pages. Otherwise 4 KiB pages are placed on
frames given by a fixed permutation of the low 28 page-number bits, so
neighbouring pages land far apart.

In direct mode a test queues accesses (PC, physical address, ``large_page``)
that go out in order, two a cycle, without waiting for data. A gap ends the
cycle and leaves a number of empty cycles, and a lane-1 marker leaves lane 0
empty so that the next access goes out alone on lane 1.

Checks
------

At every rising edge the scoreboard hands the cycle to the model in the order
of the model's API: the completing APB access phase, the valid training lanes,
the issue handshake, the feedback event, the mesh load and the end of the
cycle. A test fails at the first of:

* a non-zero return of ``apf_model_issue`` (the model's message is printed);
* an APB read whose data or ``PSLVERR`` differs from the model, or a write
  whose ``PSLVERR`` differs (the model answers 2 when a counter or ``LEVELS``
  is not predictable in that cycle, and then only ``PSLVERR`` is compared);
* ``issue_valid_o`` or ``PREADY`` high during reset, ``PREADY`` low outside
  reset, or an APB wait state;
* an issue request that changes or drops while ready is low;
* a line taken at the issue port while the L2 still holds a prefetch of it;
* an X on ``issue_valid_o``, ``PREADY``, ``PSLVERR`` or a valid request (note
  that Verilator is two-state, so this check rarely fires);
* a violation found by the L2 model, an assertion in the design, or the cycle
  watchdog (3,000,000 cycles, ``+watchdog=``).

``PREADY`` in the first cycle after a reset is recorded by the scoreboard and
checked by ``reset_mid_traffic`` only.

At the end of every test the environment waits until the core, the L2 and the
issue port have been quiet for 64 cycles, then checks that ``STATUS`` shows no
in-flight entry, reads every counter (each read is compared with the model)
and runs the L2 model's final contract check. A test that set exact mode also
checks that the burst drop, burst age-out, queue-full drop, queue replacement
and queue age-out counters are zero and that the model holds no outstanding
candidate. The model does not predict these counters or the timeout counter,
so tests that depend on them check them against the L2 model's own numbers.

First tests
-----------

.. list-table::
   :header-rows: 1

   * - Test
     - What it drives and checks
   * - ``smoke``
     - ID and HWCFG, a unit-stride sweep on one PC in exact mode, issued
       counter against the port
   * - ``apb_errors``
     - Reset value of every register, every ``PSLVERR`` rule, range ends,
       reserved bits, ``PPROT`` and read ``PSTRB`` ignored
   * - ``reset_mid_traffic``
     - Reset between edges with prefetches in flight, a training access and an
       APB setup in the first cycle after reset, stale fill dones sent or
       discarded by seed
   * - ``stall_long``
     - Four sweeps against an issue port held low for 200 to 900 cycles at a
       time, then deep bursts against a queue age limit of one tick (burst
       age-outs must occur)
   * - ``fill_done_spurious``
     - Injected spurious and duplicate fill dones, spurious counter against
       the L2 model's count, ``STATUS`` polled throughout
   * - ``alt_sign``
     - Strides that alternate sign never issue
   * - ``latency6``
     - Cycles from the confirming access to issue valid on lane 0, on lane 1
       alone and on lane 1 behind lane 0 (printed, limit 6)
   * - ``latency6_empty_burst``
     - Six pairs of walks that confirm in one cycle, lane 0 at a 4 KiB pitch
       with every candidate in the next page and lane 1 at 128 bytes. Lane
       1's first candidate must be valid within 6 cycles of the confirming
       cycle (printed), only lane 1's candidates may issue, and no burst drop
       may be counted
   * - ``stride_empty_bursts``
     - Six column walks at a 4 KiB pitch (region mode 4 KiB, static distance
       4 and degree 1), whose every trigger has its one candidate in the next
       page, at 0.67, 1 and 2 accesses a cycle for 4,000 cycles beside a
       unit-stride walk of one access every 40 cycles on lane 1. At least 99%
       of the unit-stride candidates that the stride rules give must be
       issued, with no burst drop (printed for each rate)
   * - ``dr1_timeout``
     - Slow prefetches time out, the same lines predicted again are not
       issued, token count against the L2, sticky status and its clear,
       timeout counter against the L2 model
   * - ``desc_page_cross``
     - Descending sweeps across 4 KiB page starts and a 2 MiB region start
   * - ``dist_deg_write``
     - Static and level rows rewritten during sweeps
   * - ``region_switch``
     - Region mode switched twice each way during large-page sweeps
   * - ``epoch_wrap``
     - Epochs of 1,024 ended on lane 0 with lane 1 valid, and epochs of 65,536
   * - ``ranges``
     - Distance 1 and 64, degree 1 and 8, cap 1, 2 and 48, with the lead of
       each prefetch and the held count checked
   * - ``stride_off``
     - Engine and global enable cleared and set, table contents kept
   * - ``static_adaptive``
     - Static and adaptive rows in turn, checked through the lead
   * - ``levels_0_4``
     - Levels driven down to 0 by useless prefetches, up to 4 by late ones,
       and down to the mesh ceiling of load 3
   * - ``cap_48_to_1``
     - Cap lowered from 48 to 1 with 40 or more in flight
   * - ``trace_smoke``
     - Two kernel traces through the core model, on 4 KiB and on 2 MiB pages
   * - ``llc_sampling``
     - Fill level of every LLC-only load against the sampling rule
   * - ``flush_clear``
     - Flush with nothing held by the L2 and counter clears during traffic,
       in-flight count after each flush

Stream engine tests
-------------------

The stream tests switch the stride engine off, so that every request comes from the stream
engine, and most run in exact mode. Where a test needs many requests in flight it shortens the
memory latency to 30 cycles, because exact mode holds only while the L2's prefetch MSHRs never
stall the port. ``stream_common.svh`` holds their monitor (first issue and first demand of every
line) and helpers.

.. list-table::
   :header-rows: 1

   * - Test
     - What it drives and checks
   * - ``stream_basic``
     - Ascending and descending streams with L2 hits inside the window, every line after the
       confirmation issued and none beyond the distance
   * - ``stream_intake_drop``
     - Bursts of misses on both lanes and on lane 1 alone, intake drops against the model
   * - ``stream_desc_region``
     - Descending streams across a 4 KiB and a 2 MiB region start, nothing below the start
       before a new tracker confirms
   * - ``stream_window``
     - Steps of the window and one line more, for windows of 8, 1, 64 and 63
   * - ``stream_trackers``
     - 32 live trackers, replacement of the least recently used one
   * - ``stream_ranges``
     - Lead with distance 64 and degree 8 and with distance 1 and degree 1, confirmations 1
       and 3
   * - ``stream_dist_deg_write``
     - Static and level rows rewritten while three streams run
   * - ``stream_region_switch``
     - Region mode switched from 4 KiB to 2 MiB with live trackers
   * - ``stream_off``
     - Engine disabled with four bursts waiting, nothing counted, discarded lines never
       proposed again
   * - ``stream_static_adaptive``
     - Static and adaptive epochs, both fields of ``LEVELS`` against the model after every
       epoch, then a sweep at level 0 with at most one request in 16 triggers
   * - ``dr4_two_streams``
     - A copy loop with two streams in one 2 MiB region, coverage of each
   * - ``dr4_scattered_hits``
     - A stream over runs of L2 hits, coverage of the lines after each run
   * - ``rev3_region_size``
     - Small-page accesses next to a live 2 MiB tracker stay within their page

Spatial and correlation engine tests
------------------------------------

These tests switch every other engine off and run in exact mode with a 30-cycle memory, so
each request comes from the engine under test and the model checks it. They wait for the table
sweep after reset before the first access. On top of the model's checks, each test compares the
lines it sees with a reference of its own. ``engines_common.svh`` holds the monitor, the
helpers and that reference. For the spatial engine it is the replay order of a pattern (nearest
offset first, the higher one on equal distance, within the distance and at most four times the
degree). For the correlation engine it is the skewed successor table (both index functions,
the training stamps and the replacement rule) and the history of the specification, fed with
the recorded port accesses through a model of the recent-line filter, with the recent-issue
filter applied to its candidates. Its index and tag helpers carry the reference model's names
(``corr_index0``, ``corr_index1``, ``corr_row_of``, ``corr_tag_of``, ``corr_find`` and
``corr_victim``), but the testbench computes them itself. The correlation tests keep their
accesses 25 cycles apart, so every candidate of an access is out before the next one.

A spatial pattern is stored only when its generation is replaced, and it is replayed only once
a second generation of the same trigger has shared a line with it besides the trigger. The
spatial tests therefore learn each footprint twice, and allocate 63 or more fresh regions after
each generation, before they replay it. The correlation tests walk chains of lines 128 KiB
apart, which share one L2 set and therefore miss on every pass. A line conflicts with another
only when both of its entries are taken, so the tests choose their lines by both index
functions:

* Lines that must keep their entries are drawn at random in one L2 set until no two of them
  share an entry of either way (``corr_spread_lines``). Each then takes way 0.
* Lines that share both entries of a line are the way-1 partners (the product with some tag
  bits flipped, times the inverse of the multiplier) whose way-0 index is also the line's
  (``corr_alias``). Two such lines in one L2 set are found as a repeat among random lines of
  the set.
* A line 2^32 lines on has the same indices and tags in both ways.

.. list-table::
   :header-rows: 1

   * - Test
     - What it drives and checks
   * - ``spatial_footprint``
     - Two random footprints of one PC at offsets 5 and 20, nothing proposed while they are
       learned, replayed on six regions in order, and an offset that was never learned
   * - ``spatial_write_read``
     - The read of a pattern in the cycle after its write: by the replacing access itself, on
       lane 1 of the same port cycle, and one, two and five port cycles later
   * - ``spatial_buffer_full``
     - Six allocations in consecutive cycles, two pattern write drops, a trigger that reads a
       dropped write (and finds the unconfirmed first generation) and one that reads a
       buffered write, then the other four generations
   * - ``spatial_limits``
     - A full pattern replayed with distance 1, 2, 16, 20 and 64 and degree 1, 2 and 8, at
       offsets 0, 10 and 31
   * - ``spatial_off``
     - Engine and global enable cleared (nothing allocated or issued, table kept), and a
       31-line burst cut by a disable, with no burst drop counted
   * - ``spatial_static_adaptive``
     - Epochs of 1,024 accesses: useless replays take the level from 2 to 1, a static epoch
       uses the static row and keeps it, level 0 passes one trigger in eight, and used lines
       bring the engine back to 1 at the second epoch end at level 0
   * - ``corr_predict_train``
     - Two lines that share both entries with different tags, so one takes way 0 and the
       other way 1, and a third with the first one's entries and tags, walked in a chain
       three times at distance 1 and degree 2
   * - ``corr_distance``
     - Chains of 72 lines at distance 1 and then 64, the history carried across the change
   * - ``corr_degree``
     - Two orders of one chain, walked with degrees 2, 2, 1, 8 and 2
   * - ``corr_off``
     - A pass with the engine disabled and half a pass with the global enable cleared, with
       the history kept across both
   * - ``corr_static_adaptive``
     - Static and adaptive epochs of 1,024 accesses, levels 2, 1, 1, 0, 0 and 1 through probes
       whose successors are never used and a walk whose successors are
   * - ``corr_column_walk``
     - 2,048 rows 64 KiB apart walked four times at a static distance of 16. Way 0 gives
       every row an entry of its own, and every row must be proposed once in each later
       pass. The later-pass coverage is printed without a target

Correlation training tests
--------------------------

``corr_train_ways`` and ``corr_train_timing`` drive every case of the correlation engine's
training write and of the entries it holds from the access ahead, and wherever the recent-line
filter allows they send each engine access so that it leaves the intake FIFO right after the
access ahead. They switch every other engine off, run in exact mode, and keep the engine static
at distance 1 and degree 2, with every level row at distance 2 and an epoch of 65,536 accesses so
that no epoch ends. ``corr_train_common.svh`` holds their stimulus, reference and checks.

The stimulus is built as follows:

* A line that the engine must see again lies in a slow range of the L2 model (40,000 cycles), so
  its first demand miss stays open and every later access is shown as a miss. The test raises
  the L2 model's demand MSHRs so that the core never waits for one.
* Between two accesses of one line, hits on lines the L2 holds move the line out of the
  recent-line filter without reaching the engine. The pool holds twice the filter's lines and
  is touched once while the engine is disabled, and each run has as many hits as the filter
  needs.
* An access sent two cycles after the one ahead at distance 1, and three at a larger distance,
  leaves right after it. Across a run of hits, a backlog of lines seen once, sent two a cycle
  ahead of the line, keeps the intake FIFO busy, and its length comes from the exit rule for
  the lane in which it starts.
* Key lines are built by their rows: a way-0 index by undoing the fold, and a way-1 row by
  search, also on one row or both rows of another line. Lines seen once avoid the key lines'
  rows.
* A replacement is followed by a probe of the line that a wrong choice would have replaced,
  and before the probes that must show both successors a flood (a chain one longer than the
  recent-issue filter, walked twice) pushes the earlier requests out of that filter.

Each phase checks every port access against the plan (cycle, lane, hit or miss) and the
correlation requests, in order, against a reference that replays the port through the
recent-line filter, the intake FIFO with its exit rule, the register writes in force at each
exit and at each due cycle, the flushes with their sweeps, and the skewed table of
``engines_common.svh``. Once the port is quiet the model must hold no candidate that was not
issued, also before each flush, which forgets them. The reference also checks that the stimulus
reached each case it was built for: the access left right after the one ahead, the way it wrote,
whether it allocated, the ages it compared and its outcome.

.. list-table::
   :header-rows: 1

   * - Test
     - Phase
   * - ``corr_train_ways``
     - A line followed by itself at distance 1, on a held entry and on a new one, with the
       first repeat right after the line. Four lines 2^32 lines apart, each right after the
       one ahead. A walk at distance 40 (8 in a reduced build) whose lines repeat at the
       distance
   * -
     - Lines A and B at distance 1 on rows of their own, on one way-0 row and on one way-1
       row. B is placed right after its training write of A lands on the row B has read, and
       A is probed. Then A and B in turn with a third successor once, and pairs of lines on one
       row walked at distance 20 (8), so that the line D places back alternates
   * -
     - After a flush, the first access finds an empty history. Way 0 first, way 1 beside a
       valid way 0, way 0 beside a valid way 1, the older way in each way, equal ages 256
       writes apart, ages 262 and 240 read as 6 and 240, and a renewal and an allocation by
       the access right ahead
   * - ``corr_train_timing``
     - Five passes over 72 lines (12) at distances 1, 2 and 7 in turn, each access right after
       the one ahead. A change to or from 2 is a ``CTRL`` write of the mode, which switches
       to the level rows, and one between 1 and 7 a write of the static row. The write is in
       the exit cycle of the access ahead in odd passes and in the cycle before the next exit
       in even ones
   * -
     - The engine disabled after a pass and enabled again, then disabled in the exit cycle of
       an access at distance 1 and 2 (it still trains and enters the history) and in the
       cycle before (it is discarded)
   * -
     - A flush one or two cycles after M leaves, or in its exit cycle, with P's entries on row
       0 or 1 of both ways, at distance 1 and 2. After the sweep P must predict nothing and
       its access must find an empty history

Three cases stay out of reach at the ports. ``T`` is set to 0 by a flush, but every stamp that
survives is written after it and only age differences are compared, so no request depends on
it. A line followed by itself at distance 1 needs the filter's 32 hits between its two accesses
(16 cycles), and the intake FIFO's backlog covers one such run, so only one of two repeats
leaves right after the access ahead. The lines 2^32 lines apart cover the chain of repeats
without gaps. In a reduced build the walk at distance 8 repeats every 8 lines, which the
filter of 8 lines holds, so its repeats are separated by hits.

With ``make sim-test TESTS="corr_train_ways corr_train_timing"`` at ``JOBS=2`` the runs took
4.5 s and 5.5 s and compared 385 and 336 correlation requests. In ``make smoke-small`` they
took 0.7 s each and compared 169 and 74.

Table sweep tests
-----------------

Both tests train the spatial and correlation tables, show that each proposes lines, and then
use every line of the replayed spatial region, so the pattern is still stored confirmed when
the sweep starts. They then send misses to random lines, one every fourth cycle, while the sweep runs. These misses never
repeat and never share a region, so after the sweep no spatial or correlation request may
appear. ``STATUS`` is polled until bit 8 clears, which must happen within one cycle of the end
of the longer sweep. Because the intake FIFOs hold no backlog at this rate, an access
presented at edge ``E`` leaves at ``E + 4``. Each intake drop counter must grow by exactly the
number of accesses that leave inside the sweep (2,048 cycles for each engine, one pattern
entry or one row of each successor way a cycle, and misses only for the correlation engine). The growth is taken from a read before the
traffic, because the training before it can fill the correlation engine's intake FIFO.

.. list-table::
   :header-rows: 1

   * - Test
     - What it drives and checks
   * - ``sweep_reset``
     - Reset between edges in mid-traffic, drops of both engines after it, nothing proposed
       from the swept tables
   * - ``sweep_flush``
     - A flush in mid-traffic and a second flush 600 to 1,400 cycles later, which restarts
       the sweep, with the L2 holding no prefetch at either

List walk and kernel runs
-------------------------

These runs use the block's reset configuration (every engine enabled, cap 48) and a 60-cycle
memory, with a fresh L2 for each run and the trace started once the sweep has ended. They are
measured against a run of the same trace with the block disabled.

``perf_list_walk`` walks a 2,048-node linked list twice. Its figures are taken from the
training port during the second pass: prefetch hits (first uses and late merges, told apart by
whether the line is still in a prefetch MSHR) over the primary misses of the disabled run. The
list places its nodes 128 KiB apart on 2 MiB pages, so 32 nodes share each of 64 L2 sets and
the second pass misses without prefetching. Its second-pass coverage must be at least 0.50, and
the figure gives the number of entries of each successor way that its nodes can take. Every
list test also fails when a disabled second pass misses on fewer than nine nodes in ten,
because the list would then not measure the prefetcher.

``perf_list_large`` walks the 40,000-node list, which is larger than the L2 (32,768 lines), in
the same way. Its second-pass coverage is reported with the bound 4,096 / nodes that the
successor table sets, without a target. It is the longest run of the list, so it has a test
of its own and runs beside the others. Its disabled run takes a 4-cycle memory, because
without prefetches each load of the walk waits for the one before it, and the L2 then sees the
same accesses in the same order at any latency. This gives the same figures as a 60-cycle
disabled run in a tenth of the cycles.

``perf_list_packed`` walks lists of 2,048 equal nodes packed one after another from one base
(a node of ``s`` bytes puts the next node ``s / 64`` lines on), in a shuffled order, at node
sizes of 272, 1,088, 2,016, 4,032 and 4,048 bytes. A successor table indexed by the
multiplicative hash alone served the first two sizes poorly and the next two worst of all, and
4,048 bytes is the worst size of the skewed table in the specification. Each list fits in the
L2, so the testbench's L2 drops every line it holds between the passes (``l2.evict_all()``,
which reports unused prefetched lines as evicted unused), as the traffic of other cores would.
Every size must keep a second-pass coverage of at least 0.50, and each prints its own figure.

``perf_list_random`` walks a 2,048-node list twice in the same way, with its nodes at random
lines of a 64 MiB pool. The nodes lie on 64 random L2 sets, so the disabled second pass
misses, and their line bits 19:11 are random, so they fill the successor entries as random keys
do. Its second-pass coverage must be at least 0.50.

``perf_kernels`` runs ``hash_probe`` and ``gather`` and reports coverage, accuracy and
timeliness without a target.

Register, range and all-engine tests
------------------------------------

These tests drive the block through APB and the ports only, and the model is the reference for
every request and every register read. They share a port monitor and helpers in
``regs_common.svh`` (requests and feedback events by source, tokens still waiting for a fill
done, the lines presented in each cycle, the mixed load for all four engines) and the engine
phases in ``range_common.svh``. Tests that need the spatial or correlation engine wait until
``STATUS`` shows the table sweep finished, because the sweep drops their accesses.

.. list-table::
   :header-rows: 1

   * - Test
     - What it drives and checks
   * - ``regs_reset``
     - Every register, counter and epoch register at its reset value after power-up and after
       a reset in the middle of traffic with every register changed, ``STATUS`` with the sweep
       bit alone
   * - ``regs_fields``
     - Every field at both ends of its range and one past each end (``PSLVERR``, register
       unchanged), accuracy low above accuracy high, reserved bits, every word of the 4 KiB map
       (unmapped words fail both ways and read zero, read-only words refuse writes, every
       mapped word fails at ``PADDR[1:0]`` of 1 to 3), every ``PSTRB`` other than ``4'b1111`` on
       every writable register, every ``PPROT`` value
   * - ``regs_latency``
     - A stride row rewritten from distance 8 to 1 during a sweep of one access a cycle. The
       access of the write cycle must use the new row and the access of the cycle before the
       old one, checked from the issued lines and their cycles
   * - ``regs_counter_clear``
     - Counter clears during the mixed load, then in a quiet block: every counter reads zero,
       the epoch registers and ``LEVELS`` keep their values, and counting restarts
   * - ``regs_counter_saturation``
     - The demand access counter preloaded to ``0xFFFFFFF0`` by a hierarchical ``force`` and
       ``release`` on its state, and the model's counter by ``apf_model_counter_preload``, then
       held at ``0xFFFFFFFF`` and cleared. The build must name the state with
       ``+define+APF_TB_DEMAND_COUNTER=<path>`` and the model must define
       ``APF_MODEL_COUNTER_PRELOAD``, otherwise the test fails
   * - ``counter_reach_burst_drop``
     - One engine at a time, static with distance 64 and degree 8, its burst FIFO filled behind
       an issue port held low, then one more trigger whose burst is dropped. The stride engine
       takes four triggers in two cycles (two in a reduced build) and the dropped one 4 cycles
       after the first, on lane 0 in two trials and on lane 1 in one. The stream and spatial
       engines take one trigger a cycle, each leaving an empty intake FIFO 4 cycles after its
       port cycle. The correlation engine, at distance 1 and degree 1, takes one every second
       cycle behind a spatial trigger whose 31 candidates of confidence 2 keep the correlation
       bursts in their FIFO. The burst-drop counter is read with its access phase at every
       other offset from 2 cycles before to 13 cycles after the event cycle of the dropped
       burst, which is the port cycle of its trigger for the stride engine and the cycle in
       which the trigger leaves its intake FIFO for the others. Two trials of each engine take
       the even and the odd offsets. A read at or before the event cycle must not count the
       drop, every read 8 or more cycles after it must, exactly one drop is counted and no line
       of the dropped burst is issued. The last check is weak, because the pending queue is
       full before the dropped burst would be presented, so its lines could not issue even if
       it had been kept. The single drop and the FIFO depth are what identify the dropped
       burst. The first offset that counts each engine's drop is printed
   * - ``regs_status_sweep``
     - ``STATUS`` bit 8 read across the sweep after reset, after a flush and after a flush
       inside that sweep (cycles 0 to 2,047 of each), with reads packed around each end.
       Accesses during the sweep after reset are all counted as intake drops of the spatial and
       correlation engines and issue nothing
   * - ``range_stride``, ``range_stream``, ``range_spatial``, ``range_corr``
     - One engine alone in exact mode with distance 1 and 64, degree 1 and 8, 4 KiB pages,
       2 MiB regions and region mode 4 KiB, static and adaptive, then the engine off with the
       other three on (it must issue nothing)
   * - ``range_epoch``
     - Epochs of 1,024 and 65,536 accesses, the epochs counter against the demand accesses,
       ``LEVELS`` and the epoch registers after every boundary
   * - ``range_levels``
     - Every engine adaptive with distinct level rows, driven to level 0 by thresholds of 255
       and one sample, to level 4 by thresholds of 0 against a slow memory, and back to 0 by
       mesh ceilings of 0, with ``LEVELS`` and the epoch registers after every epoch
   * - ``range_thresholds``
     - The L2-fill threshold, LLC sampling, cap, age limit, timeout, minimum samples, level-0
       shift, pollution clear interval, mesh ceilings, confidence threshold, stream window and
       confirmations at their ends, two epochs of the mixed load each. Threshold 3 without LLC
       sampling must send every request below confidence 3 to the LLC, threshold 0 with L2
       rows none, and a timeout of one tick must set the status bit
   * - ``adaptive_two``
     - Stride and spatial engines adaptive, stream and correlation static, over ten epochs
       alternately used and useless. ``LEVELS`` is compared with the model after every epoch,
       static engines must keep level 2 and both adaptive engines must move
   * - ``level_rows_monotone``
     - Each engine alone and static, on a fresh block and L2 for each of its reset level rows
       in turn (the correlation engine's training arranged for the row's distance). The
       requests of one trigger phase, checked in exact mode, must not decrease from
       ``LEVEL0`` to ``LEVEL4``, and the counts are printed
   * - ``evicted_entry``
     - Feedback for a line whose table entry was evicted. For each engine alone: slow last
       requests, then a replaced stride entry, reused stream trackers, ended spatial
       generations or successor entries replaced by two lines that share both entries of
       each, then a late merge, a first use and an evicted unused line. ``STATUS`` must count
       every request still waiting for its fill done, the usage counters must match the port
       by source, and exact mode checks the later candidates
   * - ``perf_all_engines``
     - The coverage, accuracy and timeliness targets in the reset configuration (every engine
       enabled) on unit stride and on struct strides of 24, 48, 80, 96 and 160 bytes, 2 MiB
       pages, with the requests taken from each engine
   * - ``perf_random_lines``
     - Uniform random lines with every engine enabled. Requests must be below 10% of demand
       accesses from the third epoch, and the requests of each engine in the first epoch are
       printed
   * - ``perf_random_runs``
     - Random short runs with every engine enabled, over twelve epochs. Requests must be below
       10% of demand accesses in the third epoch, and the requests, accuracy and levels of
       every epoch are printed, which shows the backoff of the climbs from level 0
   * - ``perf_random_reuse``
     - Uniform random accesses to 2,048 lines in 32 L2 sets, so lines recur and still miss and
       the correlation engine predicts from stale successors. Requests must be below 10% of
       demand accesses from the third epoch counted from the first epoch with a request, and
       the epoch in which each engine first issues is printed

Review tests
------------

Each finding of the review of the spatial and correlation engines (N-1 to
N-7 in the design review) has a top-level test in exact mode with every
engine enabled, and so does the straddling list of the later review (N-8).

.. list-table::
   :header-rows: 1

   * - Test
     - Case
   * - ``rev_record_copy``
     - 256-byte records copied in 8-byte steps. Covered accesses feed the
       spatial footprints, and coverage with every engine is printed beside
       the same run with the stride engine off and must not be lower.
   * - ``rev_page_stride``
     - Region mode 4 KiB and a column walk at a 4 KiB pitch. The accesses
       stay uncovered and the correlation engine learns them.
   * - ``rev_spatial_pairs``
     - Pairs at the spatial intake (one region, two regions, a covered first
       access to an absent region), each with a degree write or a flush in
       the following cycles.
   * - ``rev_sweep_flood``
     - Two misses a cycle from the first cycle after reset. Intake drops are
       read 5 cycles after the last access and again once the FIFOs are
       empty.
   * - ``rev_epoch_read``
     - ``LEVELS`` and the epoch registers read back to back across epoch
       ends.
   * - ``rev_disable_midop``
     - A disable right after a spatial allocation and a correlation
       prediction, then the same region and line again.
   * - ``rev_buffer_rate``
     - One allocation a cycle for 100 cycles. Pattern write drops and the
       later replays follow the model.
   * - ``rev_corr_straddle``
     - A 2,048-node list whose pools straddle 8 MiB (N-8), walked twice
       against the list-walk target, with the same list one pool lower
       printed beside it. The upper nodes of each pool sit where a linear
       12-bit index aliases the lower ones.

Writing a test
--------------

A test is a task ``test_<name>`` in its own file under ``dv/tests/``, included
and dispatched in ``tests.svh`` and listed in ``list.txt``. The main sequence
resets the block, runs the task and then the end checks, so a test only sets
up, drives and checks what is particular to it. Randomness comes from
``rng`` (seeded by ``+seed``), never from ``$random`` or ``randomize()``.

.. list-table::
   :header-rows: 1

   * - Call
     - Use
   * - ``reg_write(addr, data)``, ``reg_read(addr, data)``
     - Register access that must not get ``PSLVERR``
   * - ``apb_write(addr, data, err, strb, prot)``, ``apb_read(...)``
     - Raw APB transfer
   * - ``direct_access(pc, addr, large_page)``
     - Queue one access
   * - ``direct_sweep(pc, base, stride, count, large_page, gap)``
     - Queue a strided run, one access every ``gap`` cycles
   * - ``direct_gap(n)``, ``direct_lane1()``
     - Cycle control in direct mode
   * - ``run_trace(name, large_page)``
     - Start a trace from ``dv/tests/cases/traces``
   * - ``wait_cycles(n)``, ``wait_traffic_done()``, ``wait_idle()``
     - Waiting
   * - ``set_exact(on)``
     - Exact mode of the model, only without stalls, drops and a full cap
   * - ``reset_dut(cycles)``
     - Reset the block (the L2 keeps its state)
   * - ``read_status(value)``
     - Read ``STATUS`` and check the in-flight count
   * - ``test_fail(reason)``
     - Fail at once
   * - ``l2.*``, ``core.*``
     - Model knobs and statistics

Monitors ``issued_count``, ``issue_rise_cycle``, ``train_cycle[lane]`` and
``train_addr[lane]`` give the timing of port events in rising-edge counts.

Running
-------

``make sim-build`` builds ``build/sim/obj/Vapf_tb_top``. The reference model
and the DPI-C files are compiled by gcc as C11 into a library and linked with
zlib. ``make sim-run`` runs every line of ``dv/tests/list.txt`` (name, seed,
plusargs) in parallel, at most one job per processor, with
``+verilator+rand+reset+2`` and the line's seed, and writes one log per line
to ``build/sim/logs/``. A run passes when the simulation prints ``TEST PASSED
<name>`` and exits with status zero. The runner prints the failing runs, a
line saying whether every failure is listed in ``known_failing.txt``, and the
closing line ``N passed, M failed``. It exits non-zero for any failure
not listed there, and it reports a listed test that passed.

``make sim-test TESTS="corr_degree evicted_entry"`` runs only the lines of the named tests
in the same way, and fails on a name that has no line in the list.

To debug one run, call the binary with the plusargs from the first line of its
log and add ``+port_log``, which prints every training access, issue request,
feedback event, APB transfer, mesh load change and reset with its cycle.

Reduced build
-------------

``make smoke-small`` builds the testbench with ``+define+APF_SMALL`` into
``build/sim_small``, so the block and the sizes that the testbench takes from
``DefaultCfg`` follow ``SmallCfg``. The reference model is compiled with
``-DAPF_SMALL`` and takes the reduced sizes from its own header. Before the
first cycle every run compares the model's table sizes with ``DefaultCfg`` and
fails on the first difference, in both builds. The target then runs
``dv/tests/list_small.txt`` against ``dv/tests/known_failing_small.txt``, and
``make test`` depends on it. The list covers the registers (``apb_errors``,
``regs_counter_clear``), reset (``reset_mid_traffic``, ``reset_feedback``),
flush, stalls, tokens and timeouts (``flush_clear``, ``stall_long``,
``fill_done_spurious``, ``dr1_timeout``), the cap and the level rows
(``ranges``), feedback (``adaptive_two``), the stride burst FIFO
(``latency6_empty_burst``, ``stride_empty_bursts``), the burst FIFO of every engine at its
reduced depth of 2 (``counter_reach_burst_drop``) and every engine (``latency6``, and
``rev_record_copy`` for stride, stream and spatial, ``corr_off``, ``corr_degree``,
``corr_train_ways`` and ``corr_train_timing`` for correlation at distances of 8 or less). We leave out the
tests that fill a full-size table, and the exact-mode tests whose requests
would reach 8 in flight, because exact mode at the reduced size holds only
below that count.

``make smoke-small-asap7`` runs the same list against the same known-failing
list on the reduced build with the ASAP7 mapping, which is the build that is
laid out and simulated at gate level. ``make sim-small-asap7-build`` adds
``+define+APF_ASAP7`` and the models of the engine's two macros
(``rtl/asap7/fakeram7_2048x39.sv``, ``rtl/asap7/fakeram_256x128.sv``) and builds
into ``build/sim_small_asap7``, and ``make test`` depends on it too. At the
reduced sizes no engine table is mapped to a macro. The spatial table (64 words
of 39 bits) and each correlation way (32 words of 123 bits) are flops written
as registers, which the behavioral build never elaborates. Of the list,
``adaptive_two``, ``rev_record_copy`` and ``counter_reach_burst_drop`` depend
on the spatial table holding what was written, and ``corr_off``,
``corr_degree``, ``corr_train_ways``, ``corr_train_timing`` and
``counter_reach_burst_drop`` on the correlation table.

At ``JOBS=2`` the builds took 92 s (``make sim-small-build``) and 83 s
(``make sim-small-asap7-build``). With the correlation training tests in it, the runner
that ``make smoke-small`` and ``make smoke-small-asap7`` call took 3 s on each build's list.

RAM wrapper unit testbench
--------------------------

``make unit-ram_1p`` runs ``dv/unit/apf_ram_1p_tb.sv`` on the behavioral
arrays, and ``make unit-ram_1p-asap7`` runs it again with ``APF_ASAP7`` and the
two macro models. The testbench places ``apf_ram_1p`` at eight shapes, so that
the ASAP7 build reaches every mapping of the wrapper.

.. list-table::
   :header-rows: 1

   * - Shape (words x bits)
     - Used by
     - ASAP7 mapping
   * - 64 x 39
     - spatial table, reduced build
     - flops (4,096 bits or less)
   * - 32 x 123
     - correlation way, reduced build
     - flops
   * - 128 x 100
     - none
     - flops (fewer than 256 words)
   * - 2048 x 39
     - spatial table, full build
     - one ``fakeram7_2048x39``
   * - 2048 x 30
     - none
     - one ``fakeram7_2048x39``, narrower word
   * - 2048 x 123
     - correlation way, full build
     - eight banks of one ``fakeram_256x128``
   * - 512 x 200
     - none
     - two banks of two ``fakeram_256x128``
   * - 256 x 128
     - none
     - one ``fakeram_256x128``

Every row is written first, so no read depends on initial values. Then 30,000
random cycles from a fixed seed (``+seed`` changes it) make one cycle in six
idle, with random write, address and data that the wrapper must ignore, and a
request a write one time in three. Rows are drawn from the first and last rows
of the array and of its banks, the row of the last request, or anywhere. Each
shape has its own reference array, and the read data is compared with it in
the cycle after every read, the only cycle the wrapper promises it. At the end
the testbench checks that every bank and both end rows were read. A cycle
watchdog stops the run.

Reference model self-test
-------------------------

``make model-test`` builds ``dv/model/test_model.c`` with the model at the full
sizes and again with ``-DAPF_SMALL``, and runs both. Each run prints the number
of checks passed and failed and exits non-zero on any failure. Both runs and
their builds take about 7 seconds. Checks that need a full-size table are left
out of the reduced run, each with its reason beside the call.

For the correlation engine the self-test checks the two index functions on
worked examples, that index and tag give back line bits 31:0 in both ways,
that the fold takes every way-0 index once for the 2,048 lines of one tag, and
that the sum of the multiplier's eight signed digits gives the product. The
model exports its table lookups (``corr_index0``, ``corr_index1``,
``corr_tag0``, ``corr_tag1``, ``corr_row0``, ``corr_row1``, ``corr_find`` and
``corr_entry``) and ``corr_apply``, which applies one access to the table
alone. ``corr_index``, ``corr_set`` and ``corr_tag`` are kept as the way-1
names. With ``corr_apply`` the self-test steps through the stamp rule: way 0
first, then the invalid way 1, the way trained longer ago replaced, no stamp
or count moved by a prediction, a stamp renewed by a training hit, way 1
replaced on equal ages 256 writes apart, and an entry 512 writes old that
reads as new. Through the whole engine it checks the ways, the training write
at distance 1 onto the row that the previous line has just written, lines
2^32 lines apart, and that a flush sets ``T`` to 0 and empties the history.

At the full size the self-test also measures the list properties that the
interface specification lists for the successor table, with the table alone
at distance 1 and degree 2. A line counts as kept when its access in the
second of two walks proposes the next line of the list. The run prints the
worst case of each property and every packed node size under 50%.

.. list-table::
   :header-rows: 1

   * - Property
     - Checked
     - Measured
   * - Packed nodes of 16 to 4,096 bytes in steps of 8, from byte 0x8000000
     - every size keeps 50%
     - no size under 50%, worst 4,048 bytes (62.5%)
   * - Runs of 2,048 lines at pitches 2^0 to 2^19, aligned start
     - every line
     - every line
   * - The same from 15 random starts each
     - 75%
     - worst 85.0% (pitch 1)
   * - 2,048 consecutive lines across 2^11 to 2^14 and 2^21 to 2^31
     - every line
     - every line
   * - The same across 2^15 to 2^20
     - 75%
     - worst 80.5% (2^19)
   * - 2,048 random lines in 64 MiB, 32 lists
     - mean of 90%
     - mean 91.9%, worst 90.8%
   * - Two-level grids of 2,048 distinct lines (1,028 grids), random order
     - mean of 90%, each 40%
     - mean 93.4%, worst 42.5%

Correlation unit testbench
--------------------------

``make unit-corr`` runs ``dv/unit/apf_corr_tb.sv`` on ``apf_corr`` alone. The
testbench holds its own reference of the successor table, written from the
specification (two ways with their own index and tag, stamps and the training
count ``T``), of the history, the exit spacing and the sweep. It compares every
burst push of the engine with the reference, the exit of every access in every
cycle and the sweep window. Directed tests compare the candidates at the port
with lines written out in the test.

Lines for the directed tests are built per way. A line with a given way-0
index and tag is found by undoing the fold, and one with a given way-1 index
and tag from the inverse of the multiplier. A partner of a line shares both of
its rows, only its way-0 row or only its way-1 row, with other tags. To read
entries without training them the tests probe at distance 64, which never
trains in the reduced build and in the full one trains only a filler 64 places
back. The tests of the table are these:

.. list-table::
   :header-rows: 1

   * - Test
     - What it drives and checks
   * - free entry beside A
     - A partner on both rows, on the way-0 row or on the way-1 row takes the
       entry left invalid, and both lines keep their successors
   * - the older way is replaced
     - At distance 1 and 2, a third line on both rows replaces the way trained
       longer ago
   * - a training hit renews the stamp
     - A training write that finds its successor already recorded still
       renews the stamp, also at distance 2
   * - equal ages replace way 1
     - 254 fillers put the way-0 and way-1 stamps 256 writes apart, and way 1
       is replaced on the tie
   * - an age of 256 writes reads 0
     - The older entry reads as new 256 writes later and is kept
   * - stamps after a flush
     - The tie repeated after a flush taken at a count of 3
   * - distance 1 back to back
     - The training write of P onto the row that the access before P has just
       written, for a line on one and on both rows, and a hit that must write
       one way only
   * - last row and row 0, 8 MiB straddle
     - Rows at both ends of each way, lines 2^32 apart, and a run across 8 MiB
       (and at a 4 KiB pitch in the full build) that skips a line whose rows
       are both taken and then predicts every successor
   * - random traffic
     - 30,000 accesses over 48 lines (random lines, partners, aliases and
       lines on the end rows) with random settings, stalls, levels, enables
       and flushes, so ``T`` wraps many times

The back-to-back tests run after the random traffic. They drive the training
write and the entries held for it with every access leaving the intake at the
minimum spacing, and a check in each test confirms that spacing from the exit
cycles. The distance and the enable are changed in the cycle after an access
leaves, so consecutive accesses can differ. Each test compares the candidates
at the port with lines written out in the test, probes the entries at distance
64 and checks that every burst push, exit and sweep cycle of the test agreed
with the reference. The reference count is kept per test, so a failure is
reported by the test that caused it and not by the checks over all tests.

The lines of these tests are partners of A chosen so that every pair of lines
shares a row only where the plan says so, also in the reduced build. The
expected lines follow from the specification's rules apart from the reference,
which checks the same accesses push by push.

.. list-table::
   :header-rows: 1

   * - Test
     - What it drives and checks
   * - M equals P
     - A A B A at distance 1 and A A C A B at distance 2, where a line trains
       itself and the next access shifts that entry, and A A B C A, which
       writes one entry in two consecutive far accesses
   * - A B A B
     - At distances 1, 2 and 3
   * - successors kept and shifted
     - Degree 2, with new successors and repeated ones, including a repeat
       that must keep the second successor, at distances 1 and 2
   * - allocation
     - The invalid way, the older way and the older way after a renewed
       stamp, each allocation reading rows written by the access before it,
       at distances 1 and 2
   * - older way across the wrap
     - 254 or 255 fillers put the stamps of the two ways on both sides of the
       wrap of ``T``
   * - tie and wrapped age
     - 253, 254 and 255 fillers between the two writes give an age of 256
       that reads 0, a tie (way 1 replaced) and an older way 0, with the
       second write in the access right before the allocation
   * - write on the row read
     - A training write into the way-0 or the way-1 entry that the same
       access reads for its own line, followed by an allocation that must
       see it, at distances 1 and 2
   * - distances in turn
     - Distances 1, 2, 1, 2 and 3, 1, 3, 1 over lines on the rows of A, so
       distance-1 writes start from entries held by far accesses and the
       reverse
   * - disabled access, flush between accesses
     - One access discarded while the write of the access before it is due,
       and a flush between two exits, after which training starts as from
       reset
   * - flush in each stage
     - A training access on row 0 or on the last row of both ways, at
       distance 1 (flush in stages 0 to 3) and 2 (stages 0 to 4), counted
       from its exit, and once without a flush. The flushed access gives no
       candidate and leaves no entry after the sweep

A flush after the push cycle is not tested. The burst FIFO is emptied by the
flush, and whether the candidate of that push has left by then is not fixed at
the unit's ports. The order in which the sweep clears the rows is not given in
the specification, so the tests of the flush use both end rows.

The value of ``T`` cannot be seen at the ports. A flush clears every entry, and
only differences of stamps written since then decide, so the flush test shows
only that the rule works from the flush as it does from reset. The unit target
builds the full size only. The testbench also builds with ``APF_SMALL``
defined, where the test at the 4 KiB pitch is left out, but no target runs
it.

Formal proofs
-------------

We prove the properties that simulation misses most easily on the units
themselves, at small sizes, with SymbiYosys. ``make formal`` runs every proof
and fails on any proof that fails, stays undecided or runs past 180 seconds.
It prints one line per proof with the engine, the induction depth or PDR and
the time. The proofs are unbounded: k-induction with smtbmc, or PDR with abc.
A cover run beside each proof shows that its harness reaches the events the
properties talk about (a line issued again after its fill, a full in-flight
table, a level move, both lanes reaching the stride engine, a candidate from
each burst FIFO), so no proof passes on an empty set of traces.

Each harness in ``dv/formal`` instantiates one unit with a small ``cfg_t``
(two recent-line filter entries, two pending entries, two in-flight entries,
two recent-issue entries, burst FIFOs of two), holds the reset in the first
cycle and leaves every other input free. The assumptions are the port rules
of the interface specification, the register ranges and the few bounds given
below.

.. list-table::
   :header-rows: 1

   * - Proof
     - Unit
     - Properties
     - Engine
     - Time
   * - ``issue.duplicate``
     - ``apf_issue``
     - A new request never carries a line that the L2 holds, that is in the
       output register or that is among the last two lines loaded since the
       last flush. A candidate line that is only ever proposed outside its
       trigger's page or region is never issued.
     - smtbmc bitwuzla, k = 6
     - 22 s
   * - ``issue.tokens``
     - ``apf_issue``
     - A request is loaded only while the in-flight count is below the cap
       and the table size. The count never exceeds the table size and equals
       the lines the L2 holds plus the output register, plus one for a fill
       done of the previous cycle. A stalled request stays stable and is taken
       within 4 cycles when ready is never low for more than 3 cycles in a row.
     - smtbmc bitwuzla, k = 6
     - 39 s
   * - ``issue.progress``
     - ``apf_issue``
     - A pending entry leaves the queue within 16 times the largest age limit
       in force since its write (32 cycles with the limit held at 1 or 2 ticks).
     - smtbmc bitwuzla, k = 6
     - 7 s
   * - ``feedback``
     - ``apf_feedback``
     - Every level (``LEVELS`` and both generations) stays within 0 to 4,
       moves one step at most, and moves again only after another epoch end.
     - smtbmc yices, k = 12
     - 3 s
   * - ``train``
     - ``apf_train``
     - Both lanes are registered in every cycle, the demand and filtered
       counts match the port, and every lane that survives a model of the
       recent-line filter reaches the stride engine two cycles later with its
       PC and address.
     - smtbmc yices, k = 6
     - 13 s
   * - ``burst``
     - ``apf_burst``, ``apf_spatial_burst``
     - Every stride or stream candidate lies in its trigger's page or region.
       Every spatial candidate lies in the trigger's 2 KiB region and is not
       the trigger line.
     - abc pdr
     - 14 s

The environment follows the L2's contract: a fill done names a line that the
L2 holds, and a flush comes only while the L2 holds none. The progress and
output proofs add a bound on ready (never low for more than 3 cycles in a
row) and on the age limit (1 or 2 ticks). Together they bound the life of a
queued candidate: it is issued or dropped within 16 times the age limit plus
4 cycles after it enters the pending queue, 36 cycles at these settings. The feedback harness lets epoch
ends come 8 cycles apart, far closer than the 512 cycles that the minimum
epoch length allows, and keeps the mesh ceilings and the accuracy thresholds
in range. The burst harness pushes bursts of 1 to 8 candidates and footprints
with at least one bit set.

The duplicate and region proofs watch one arbitrary fixed line, which stands
for every line. The induction needs helper assertions that tie the watched
line to the queue state (a line the L2 holds is in flight, a recent line is in
the recent-issue filter, a pending line is in neither). Further helpers keep
the spare slots in their place: the pending queue holds at most two valid
entries in its three slots, and the recent-issue slot under the pointer is
never valid. They read internal signals and are proven with the properties. The token proof takes as given
that no two in-flight entries hold one line, which the duplicate proof shows
for every line.

Every property is also written as a concurrent assertion for simulation. The
modules and their ``bind`` statements are listed in ``dv/formal/props.f``,
which the top-level testbench build includes. In simulation the duplicate
check uses a full shadow of the lines the L2 holds, and the region check
watches the first candidate after reset when it lies outside its region.

The proofs do not cover the engines themselves. The burst proof takes the
trigger line of each burst as given, so a wrong trigger line from an engine
is left to the simulation against the reference model, and so is the rule
that correlation candidates carry no region limit.

Coverage
--------

``make coverage`` measures the design with Verilator's line coverage, which
counts every block and both arms of every ``if``, ``case`` and conditional
operator, so the line figures below are blocks and the branch figures are
arms. Only ``rtl/`` is measured (``dv/coverage/apf_cov.vlt`` turns coverage off
for the testbench). The target builds its own top-level testbench and unit
testbenches under ``build/cov/``, runs every line of ``list.txt`` and the five
unit testbenches with a data file each, merges them with
``verilator_coverage`` and prints, for each file under ``rtl/``, the hit and
total counts of lines and branches. A point counts as hit when any instance of
its module hit it in any run. The merged data, the lcov file and the annotated
sources are left in ``build/cov/``.

The target fails when any figure, per file or in total, is under 90%, when a
cover point was never hit or is missing from the data, or when an exclusion
no longer matches its source line. A failing test does not stop it. Its data file is written when it stops
(``$fatal`` would otherwise skip the write), so it counts up to its failure,
and the report lists every failing run. The runs named in
``dv/coverage/skip.txt`` are left out, each with its reason, and the report
lists them too. ``COV_JOBS`` (4) sets the parallel runs, and ``COV_LIST``
(``dv/tests/list.txt``) the list.

Exclusions are listed in ``dv/coverage/exclusions.txt`` as file, source text,
points and reason. They fall into three groups:

* the arm of an ``if`` whose arm is a ``return`` inside a function, which
  Verilator 5.052 never counts;
* saturation of the per-epoch counts, which an epoch of at most 65,536
  accesses cannot reach;
* checks under ``SYNTHESIS`` guards that only feed an assertion.

The cover points are SystemVerilog ``cover property`` statements in monitors
that ``dv/coverage/apf_cov_bind.sv`` binds into the design, so they are hit in
the unit testbenches as well. The report adds each point over its instances.

.. list-table::
   :header-rows: 1

   * - Point
     - Hit when
   * - ``u_cov_burst.c_desc_stride_4k``, ``_2m``
     - The rest of a descending stride burst lies below the start of its 4 KiB
       page or 2 MiB region
   * - ``u_cov_stride.c_lanes_one_set``
     - Both lanes are taken by the stride table on one set in a cycle
   * - ``u_cov_stride.c_lanes_one_entry``, ``c_lanes_one_set_two_entries``
     - The same on one entry, and on two entries of one set
   * - ``u_cov_stride.c_entry_replaced``, ``u_cov_table.c_entry_replaced``
     - A live stride entry, stream tracker, spatial generation or correlation
       entry is replaced
   * - ``u_cov_top.c_row_write_stride_in_flight``, ``_stream_``
     - A distance or degree of the engine changes with prefetches in flight
   * - ``u_cov_top.c_region_to_2m``, ``c_region_to_4k``
     - The region mode changes
   * - ``u_cov_top.c_stale_<engine>``, ``c_stale_<kind>``
     - A feedback event names a line issued by the engine before one of its
       table entries was replaced (by engine and by event kind)
   * - ``u_cov_top.c_epoch_end_lane0_pair``, ``c_epoch_end_lane1``
     - An epoch ends on lane 0 with lane 1 valid, or on lane 1
   * - ``u_cov_top.c_epoch_end_longest``
     - An epoch of 65,536 accesses ends
   * - ``u_cov_top.c_queue_full``, ``c_pending_replace``
     - A queue-full drop, a pending-queue replacement
   * - ``u_cov_top.c_burst_age_out``
     - A burst age-out in any engine
   * - ``u_cov_top.c_spatial_sweep_traffic``, ``c_corr_sweep_traffic``
     - A training access while the spatial or correlation sweep runs
   * - ``u_cov_top.c_pattern_buffer_full``
     - A spatial pattern write is dropped at a full buffer

Two tests of the list exist for coverage.

.. list-table::
   :header-rows: 1

   * - Test
     - What it drives and checks
   * - ``cov_stride_threshold``
     - ``STRIDE`` thresholds 1, 2 and 3 written and read back, each step
       delaying the first prefetch of a new stride by one access
   * - ``cov_stale_feedback``
     - Late prefetches of one stride while a new PC in the same stride set
       replaces an entry every eight cycles, at least one late merge for
       every second line

On a loaded machine with four runs in parallel, the runs take about 12
minutes and the five unit and one top-level builds about 15 minutes at
``JOBS=2``.

Note that the stale-feedback points do not track which entry produced a line.
They show that feedback arrives after the engine's table has moved on, which
is the case the design must not depend on.

L2 testbench
------------

The L2 companion has its own testbench, ``apf_l2_tb_top`` in ``dv/l2/tb``. It
puts ``apf_l2_top`` of the full build, with every type parameter at its
default, between two upstream drivers, a memory model, a prefetch driver and
an APB driver, and hands every handshake to the L2 reference model
(``dv/l2/model``) over DPI-C. The model decides whether data, ordering,
events, observations, counters and ``STATUS`` are allowed, so a test body
only drives traffic and adds the checks that are particular to its case. Each
simulation runs one test chosen with ``+TEST=name``, like the engine's.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``dv/l2/tb/apf_l2_tb_top.sv``
     - Top module, monitors and scoreboard, contract assertions, APB driver,
       resets, test API, main sequence
   * - ``dv/l2/tb/apf_l2_tb_pkg.sv``
     - Register map mirror, address helpers, random generator, upstream
       driver, memory model and prefetch driver classes
   * - ``dv/l2/tb/l2_sim.mk``
     - Build and run targets, included by the ``Makefile``
   * - ``dv/l2/tests/*.svh``
     - Test bodies, dispatched from ``tests.svh``
   * - ``dv/l2/tests/list.txt``, ``known_failing.txt``
     - Regression list and the tests that fail for a known reason

Stimulus
~~~~~~~~

Every driver is a class that the top steps at each rising edge, after the
scoreboard has seen the cycle. Its outputs for the next cycle are driven with
nonblocking assignments, and the payload of an idle channel is random, so
that the L2 cannot depend on it.

The upstream driver of each port sends the reads and write-backs that a test
queues, in order, or random ones over a pool of lines. It picks a free ID and
holds the head back while it would break the upstream contract (a request of a
line with the port's own write-back of it outstanding, or a write-back of a
line with the port's own read of it outstanding). Response backpressure comes
from a throttle that drops ``rsp_ready_i`` for single cycles or for
stretches, and a test can hold it low.

The memory model keeps an image of every line written and takes the initial
value of the others from the reference model, so both agree. It applies a
write when it takes it. Each read comes back after a random latency, in any
order among the reads that are due, with an error at a set rate or for a line
that the test names, and its data is the image at the time it is sent. Write
acks come back after their own latency, one a cycle. The read request, write
request and read data channels each have a throttle, and a test can hold the
read data or the write ack of a line until it releases it. A hint gets no read
data.

The prefetch driver is the engine's issue port. It holds valid and the request
until the transfer, drops valid while ``pf_rst_ni`` is low and forgets its
prefetches then, and never has two prefetches of one line waiting for a fill
done, as the engine's in-flight table ensures. A cap limits the prefetches
waiting for their fill done.

.. list-table::
   :header-rows: 1

   * - Knob
     - Default
   * - ``upstream[p].request_per_mille``, ``writeback_per_mille``,
       ``fresh_per_mille``, ``pool``, ``random_on``
     - 500, 200, 100, empty, off
   * - ``upstream[p].rsp_throttle``
     - always ready
   * - ``memory.read_latency_min``, ``read_latency_max``
     - 20, 80 cycles
   * - ``memory.ack_latency_min``, ``ack_latency_max``
     - 10, 60 cycles
   * - ``memory.error_per_mille``, ``error_line``
     - 0, none
   * - ``memory.read_req_throttle``, ``write_req_throttle``,
       ``data_throttle``, ``ack_throttle``
     - never low
   * - ``memory.hold_read``, ``hold_ack``
     - none
   * - ``prefetcher.prefetch_per_mille``, ``llc_per_mille``, ``pool``,
       ``cap``
     - 300, 100, empty, none

Checks
~~~~~~

At every rising edge outside reset the scoreboard calls the model for the
handshakes of the cycle that ends, in the order of the model's header: the
engine reset, the APB access phase, the responses, the write ack, the read
data, the memory requests, the feedback event, the training lanes and the
requests, then the prefetch, the level of ``prefetch_ready_o`` and the end of
the cycle. A test fails at the first of:

* a non-zero return of any model call, with the model's message;
* a valid or ready output, ``PREADY``, a training lane or the feedback event
  high at a rising edge during reset;
* an X on a valid or ready output, or on the payload of a valid output;
* a request, prefetch or read data of the stimulus, or a response, memory
  read request or memory write request of the L2, that drops or changes before
  its transfer (the kind of a waiting memory read may change from prefetch to
  demand, see below);
* training lane 1 valid without lane 0;
* ``prefetch_ready_o`` high in a cycle in which the event budget holds fewer
  than two credits;
* an upstream request with an ID still outstanding on its port or a line that
  breaks the write-back rule (the driver's own assertions);
* the cycle watchdog (2,000,000 cycles, ``+watchdog=``), or no transfer on any
  port for 20,000 cycles while requests, memory transfers or prefetches are
  outstanding (``+stall=``);
* a check of the test body.

The top keeps its own copy of the prefetch port's event budget, worked out
from the prefetch transfers alone as the specification states it. It is full
after every reset of the L2, gains a credit every cycle, loses two for an
L2-fill prefetch taken and one for an LLC-only prefetch, and is then limited
to ``EventCredits``. Engine resets, flushes and prefetch enable leave it.

The feedback port may send a first use or late merge at the F of its read or
later, when the read found no event entry (L2 interface specification,
Events). The model accepts either and checks that every prefetch filled
without an error gets exactly one use event of the kind of its use, never
before a read of its line, that a line's eviction sends its deferred use in
place of evicted unused, and that no deferred use is left after a flush.

At the end of every test the environment stops the random traffic, releases
every hold, waits until every port has been quiet for 64 cycles, checks that
``STATUS`` reads zero, reads every counter (each read is checked by the model)
and runs the model's final check.

The specification asks both that a sender holds its payload until the transfer
and that a memory read carries the kind its MSHR has when the request is taken.
A late merge into a prefetch MSHR whose read waits at the channel meets both
only when the kind is allowed to change, so the stability assertion of the
read request channel accepts a change from prefetch to demand and nothing else.

Resets
~~~~~~

``reset_l2(cycles)`` asserts ``rst_ni`` and ``pf_rst_ni`` together between
two edges and releases them at a falling edge, so that at least one rising edge
sees them low. The upstream drivers, the memory model and the prefetch driver
are reset with the L2 at every such edge, and the memory keeps its image.
``reset_engine(cycles)`` does the same with ``pf_rst_ni`` alone. Whatever a
test queues while a reset is asserted is presented in the first cycle after
it, which is how the first-cycle tests reach that cycle. The model is reset in
every cycle in which ``rst_ni`` is low.

Tests
~~~~~

.. list-table::
   :header-rows: 1

   * - Test
     - What it drives and checks
   * - ``l2_smoke``
     - ``ID``, ``HWCFG``, a miss, a hit on the other port, a write-back hit
       and a read of the new data
   * - ``l2_registers``
     - Every register during and after the sweep, unaligned and unmapped
       addresses, read-only writes, strobes, range ends, reserved bits,
       prefetch enable clear
   * - ``l2_first_cycle``
     - Requests and a prefetch presented in sweep cycle 0 are taken in cycle
       ``SetsPerBank``, an APB read in cycle 0 completes without a wait
       state, and after an engine reset with nothing in flight a prefetch and
       both ports are taken in its first cycle
   * - ``l2_same_line_reads`` (L2-1)
     - Reads of one line from both ports 0 to 6 cycles apart and up to
       ``2 x Targets + 2`` reads from one or both ports, in every bank, with
       one memory read each
   * - ``l2_wb_hit_then_fill`` (L2-2)
     - A write-back hit on the set's victim with a fill or an install of the
       set released from 3 cycles before to 8 after it, then every written
       line read back and flushed to memory intact
   * - ``l2_read_meets_fill`` (L2-3)
     - A read of a line whose fill is released from 6 cycles after to 10
       cycles before the read, for a prefetch and a demand MSHR, with one
       memory read and, for the prefetch, one late merge or first use
   * - ``l2_flush_waiting_wb`` (L2-4)
     - A dirty line in a write-back entry with its ack held, a port's
       write-back of it waiting, and queued prefetches when the flush starts.
       Memory holds the port's data, and every line is read from memory again
   * - ``l2_late_merge_cap1`` (L2-5)
     - 24 prefetches, one in flight at a time, each late-merged by a read,
       each with one fill done, and a later hit without first use
   * - ``l2_demand_fill_error`` (L2-5)
     - Error fills of a demand MSHR with every target, of a prefetch, and of
       a late-merged prefetch: error responses, fill dones only where owed,
       nothing installed
   * - ``l2_reset_mid_traffic`` (L2-6)
     - Random traffic with prefetches in flight, two L2 resets with the
       neighbors, and every port taking transfers again after the sweep
   * - ``l2_engine_reset_drain`` (L2-6)
     - A prefetch that misses, an engine reset and its fill: no fill done,
       one discard counted, the line marked. Then three engine resets in
       random traffic, the first longer than a memory read with responses
       during it, each with ``STATUS`` read after it and a prefetch presented
       in the first cycle after it
   * - ``l2_retry_throughput`` (L2-7)
     - Two read hits a cycle to different banks with ``RetryWaiting`` reads
       waiting in every bank's retry queue on a full MSHR
   * - ``l2_fill_targets_stalled`` (L2-7)
     - A fill with every target while both response ports are held and 32 hits
       of its bank queue behind it, then with one port held and one throttled
   * - ``l2_event_rate`` (L2-8)
     - 4,000 prefetches at the port's full rate over every bank with reads
       that use them and hits beside them. No event is lost, and the rates
       are printed
   * - ``l2_event_budget``
     - L2-fill prefetches of absent lines offered every cycle from a full
       budget, then LLC-only ones, then L2-fill ones, against a one-cycle
       memory. ``EventCredits - 1`` are taken in a row and then one every two
       cycles, every LLC-only one is taken at two credits, and in every cycle
       ready stays the same with valid low or high and either kind offered.
       After a one-cycle engine reset at one credit, ready follows the
       credits that the budget kept.
   * - ``l2_dirty_sweep`` (L2-9)
     - A read and write-back of 1.25 times the capacity against a 200-cycle
       memory, misses in flight sampled while dirty victims are written
   * - ``l2_install_slot`` (L2-10)
     - Installs back to back into one set and neighbouring sets between read
       hits, more than a set holds, every installed line read back
   * - ``l2_strides_banks`` (L2-11)
     - Reads and spaced prefetches at strides of 4, 8, 16, 512 and 1,024
       lines, with the banks that each stride reaches
   * - ``l2_wb_miss_evicts_prefetch`` (L2-12)
     - An install over an unused prefetched victim reports evicted unused,
       and the new line hits unmarked
   * - ``l2_wb_hit_prefetched`` (L2-13)
     - A write-back hit on a prefetched line reports nothing, and its
       eviction reports evicted unused and writes the data back
   * - ``l2_flush_mid_traffic``
     - Two flushes in random traffic, each at least a whole walk long
   * - ``l2_flush_cases``
     - A flush command during the sweep waits for it, a second command
       during a flush starts no second flush, an engine reset during a flush
       in random traffic, and a counter clear in mid-traffic
   * - ``l2_flush_waiting_install``, ``l2_flush_waits_for_acks``,
       ``l2_walk_one_data_slot``, ``l2_writeback_meets_mshr``,
       ``l2_read_meets_wb_entry``, ``l2_retry_wakes_on_fill``,
       ``l2_prefetch_error_fill``
     - The sequences of the specification's message model, with the
       outcomes listed there
   * - ``l2_wb_meets_fill``
     - A write-back of a line taken 0 to 10 cycles after the read data of its
       prefetch MSHR, then a read of the written value
   * - ``l2_install_spacing``
     - Write-back misses of two lines of an empty set from both ports and the
       fill of a prefetch of a third, released from 2 cycles before to 8
       after them, then all three read back (with two ways, in the reduced
       list, one install evicts the other's dirty line)
   * - ``l2_hit_latency``, ``l2_two_hits``, ``l2_misses_in_flight``,
       ``l2_prefetch_fill_rate``, ``l2_stream_misses``
     - The figures below
   * - ``l2_prefetch_age``
     - Prefetches behind a bank that both ports keep busy reach an age limit
       of one tick and are dropped with fill dones
   * - ``l2_pfage_raise``
     - ``PFAGE`` raised from 1 to 2, 2,000, 4,001 or a value from the seed
       while three prefetches wait aged in bank 0, 17 to 36 cycles after
       they were taken, behind fills that hold the slot because both ports
       hold their responses. Every prefetch gets one fill done, and a head
       below the new limit waits until the last read of its bank is taken
   * - ``l2_prefetch_overload``
     - L2-fill prefetches of absent lines offered at 0.3, 0.4, 0.5, 0.6 and
       1.0 a cycle for 6,000 cycles each against a 60-cycle memory, and a
       read of each line on port (line mod 2) 300 cycles after its prefetch
       was taken. No prefetch is dropped, each gets one fill done, every read
       hits without waiting for event space, and at 1.0 offered at least
       0.48 prefetches fill a cycle
   * - ``l2_marked_read_rate``
     - Three rounds of 64 L2-fill prefetches into each of banks 0 and 1 (40
       reduced), one of each bank every 12 cycles (40 reduced), then every
       line read once, port 0 to bank 0 and port 1 to bank 1, each port
       presenting its next read in the cycle after its last was taken. Every
       read hits as a prefetch hit, each port is taken in every cycle it
       presents a read, every hit answers within 8 cycles, first uses sent
       during the burst plus the rise of deferred uses equal the reads, and a
       final flush sends every use still deferred, so that each line reports
       exactly one first use
   * - ``l2_deferred_use_sent``
     - The same rounds, a second burst over half the lines, and single read
       hits of deferred lines with the L2 idle. Each single hit sends its
       line's first use with the line's source, is observed as a hit and
       leaves the deferred uses counter as it was
   * - ``l2_deferred_late``
     - Reads of marked lines in two banks while four prefetch MSHRs a bank
       are held, then reads that merge into them. Late merges without an
       event entry are deferred, a fill without an error installs the line
       with the deferred late merge and a later hit sends it as a late merge,
       a fill with an error sends it right after its fill done and installs
       nothing, and both counters agree with the events
   * - ``l2_deferred_evict``
     - The same stream, then lines with a deferred first use or late merge
       as the victim of a fill and of a write-back install (the use is sent
       in place of evicted unused, after the fill done that names the
       victim), write-back hits that keep the use, and a walk that sends what
       is left, each use exactly once
   * - ``l2_event_short``
     - Reads of marked lines on both ports keep two banks' event FIFOs short
       while a demand fill, a write-back install over a marked line and two
       prefetches aged at ``PFAGE`` 3 arrive in chosen orders, over 8
       rounds. From the responses and events the test places every op of the
       bank in its slot and replays the open event entries of each cycle. A
       request must take the slot of an op that lacks only event entries, no
       slot may go idle while a request waits, each waiting op must issue and
       finish, and re-reads without an entry of lines with a deferred use
       must send and count nothing. The test fails if it does not reach each
       of the fill, the install and the drop lacking entries
   * - ``l2_random_uses``
     - Random L2-fill and LLC-only prefetches, write-backs, set conflicts,
       memory latency of 10 to 150 cycles with backpressure and 5% errors,
       two engine resets and a flush, with bursts of reads of marked lines
       and of held prefetch MSHRs, and a stretch of reads of marked lines in
       two banks at 1.98 a cycle or more. The test keeps its own account:
       exactly one use event for every prefetch filled without an error, in
       order after its use, paired with a prefetch-hit observation, and late
       merge events equal to the late merges counter
   * - ``l2_random``, ``l2_random_conflict``, ``l2_random_errors``,
       ``l2_random_stall``
     - Random traffic on every port for 15,000 to 20,000 cycles, over all
       sets, over two sets a bank, with memory errors, and with long stalls
       on every channel that has backpressure (``+cycles=`` changes the
       length)

The system cases of L2-8 and L2-11 need ``apf_top`` attached, which this
testbench does not do, so ``l2_event_rate`` and ``l2_strides_banks`` check
the L2's side of them only. ``l2_walk_one_data_slot`` asks for the reduced
build, and on the full build it uses ``WbDataSlots + 1`` dirty lines of one
set, while the reduced list runs it as specified.

``l2_prefetch_overload`` holds each read to the 8-cycle hit latency of the
L2 interface specification (Latency and throughput), counted from the first
cycle in which the read is offered, and adds only the delays that the
arbitration of the bank and the ports allows (Bank pipeline, Requests and
responses):

* two cycles for every fill of the read's bank whose read data was taken from
  4 cycles before the read was offered to 8 cycles after its transfer,
  because the fill buffer goes ahead of the request ports and an install
  leaves the third slot after its own empty;
* one cycle when the other port's request for the same bank was taken in the
  same cycle, for the round robin between the ports;
* one cycle for every older read whose response took the read's response
  port while the read waited;
* the wait behind the previous read of its own input queue, up to what that
  read was allowed.

A read whose wait at its request port and latency together exceed this counts
as waiting for event space.

``make l2-tests-small`` builds the same testbench with ``APF_SMALL`` for the
design, the testbench and the model into ``build/l2_sim_small`` and runs
``dv/l2/tests/list_small.txt`` against ``known_failing_small.txt``. The list
leaves out the figure tests, whose targets are those of the full build, and
``l2_event_rate`` and ``l2_dirty_sweep``. ``l2_event_budget`` runs in both
lists, with 16 and 8 credits. The reduced list leaves out
``l2_prefetch_overload`` and runs no scaled version of it. The reduced
build's six prefetch MSHRs fill less than 0.1 prefetches a cycle against a
60-cycle memory, so every rate of the test would drop prefetches at the
prefetch MSHR limit as specified, and a rate below 0.1 a cycle reaches neither
the event budget nor the event margin. The reduced list runs outside ``make
test``.

Figures
~~~~~~~

Each figure test prints a line starting with ``figure:`` and fails when the
specification's target is missed. The measured column comes from ``make
l2-tests`` at full size.

.. list-table::
   :header-rows: 1

   * - Measure
     - Target
     - Measured
     - Test
   * - Read hit latency, request transfer to valid response, hits that meet
       no other op
     - at most 8 cycles
     - 8 cycles for every hit
     - ``l2_hit_latency``
   * - Read hits taken a cycle, port 0 to one bank and port 1 to another
     - 2
     - 2.00
     - ``l2_two_hits``
   * - The same with four retry entries waiting in each bank
     - 2
     - 2.00
     - ``l2_retry_throughput``
   * - Memory reads outstanding at once
     - 64
     - 64
     - ``l2_misses_in_flight``
   * - Misses in flight during a dirty sweep, from memory read request to
       response
     - 64
     - 64 at most, 62.2 on average (memory reads outstanding 63 at most,
       59.7 on average)
     - ``l2_dirty_sweep``
   * - Prefetch memory reads a cycle with the prefetch port always valid, and
       read hit latency beside them
     - none
     - 0.501 a cycle with 0.501 events a cycle, hits up to 13 cycles
     - ``l2_event_rate``
   * - L2-fill prefetches of absent lines filled a cycle, no demand traffic,
       60-cycle memory, one offered every 2 cycles and every cycle
     - 0.5 at both rates, none dropped at one every 2 cycles
     - 0.500 and 0.501, none dropped at either rate. Read data is never
       held back.
     - ``l2_prefetch_fill_rate``
   * - L2-fill prefetches offered 0.3, 0.4, 0.5, 0.6 and 1.0 a cycle, each
       line read 300 cycles after it was taken, 60-cycle memory
     - up to 0.5 filled, none dropped, no read waiting for event space
     - 0.300, 0.400, 0.500, 0.501 and 0.501 filled, none dropped, every
       read a hit, none waiting
     - ``l2_prefetch_overload``
   * - Reads of 64 marked lines a bank, port 0 to bank 0 and port 1 to bank
       1, each port presenting a read in every cycle, three rounds
     - 2 reads a cycle, hits within 8 cycles, no read waiting
     - 2.00 a cycle, no cycle of waiting, 8 cycles at most, 85 first uses
       sent at once and 43 deferred in each round
     - ``l2_marked_read_rate``
   * - Two unit-stride read-miss streams, one a port, 60-cycle memory
     - 64 misses in flight
     - 0.835 lines a cycle, 58.3 misses in flight on average and 64 at most,
       read data never held back
     - ``l2_stream_misses``

The hit latency meets its target with no cycle to spare, one cycle more than
the seven that the specification's pipeline description gives.

Every row comes from ``make l2-tests`` on this version of the RTL. We take
the specification's "up to one filled L2 prefetch every two cycles" as at
least 0.48 filled prefetches a cycle at one offered every cycle, and at one
every 2 cycles every prefetch must fill, less two at each edge of the
5,000-cycle window. A fill is
counted when the prefetch's line is read from memory with the prefetch kind.
The reduced list leaves the test out, because its six prefetch MSHRs cannot
fill more than 0.1 a cycle against a 60-cycle memory. The streams test checks
only that 64 misses are in flight at once, because the specification states
no rate for them.

Running
~~~~~~~

``make l2-sim-build`` builds ``build/l2_sim/obj/Vapf_l2_tb_top`` from
``rtl/apf_l2.f`` with ``--x-initial unique``, and the reference model is
compiled by gcc as C11 into a library, as for the engine. ``L2_SIM_EXTRA``
adds sources to the build. ``make l2-tests`` runs every line of
``dv/l2/tests/list.txt`` through ``dv/tb/run_tests.py`` with
``+verilator+rand+reset+2`` and the line's seed, ends with the line ``N
passed, M failed``, and fails on a failure that ``known_failing.txt`` does not
list. ``make test`` depends on it. ``make l2-test TESTS="l2_smoke l2_random"``
runs the named tests only, and ``+port_log`` prints every transfer, event,
observation and APB access with its cycle.

System test
-----------

The system test attaches ``apf_top`` to ``apf_l2_top``. The L2's training
lanes drive the engine's training port, the engine's issue port drives the
L2's prefetch port and the L2's feedback drives the engine's feedback port.
The engine's reset is the L2's ``pf_rst_ni``, and the mesh load is 0. Behind
the L2 sits the L2 testbench's memory model with a fixed read latency of 60
cycles, returning the oldest due read first. Both blocks keep their reset
configuration (every engine enabled, cap 48) unless a test says otherwise.
Every run starts from a reset of the whole system, so the L2 is empty and the
engine untrained, and it waits for both table sweeps before the first read.

The upstream side replays a kernel trace as the L1's miss stream. The core
follows the rules of the core model above (two instructions a cycle, a window
of 128, loads waiting on their producer) on 2 MiB pages. Each load looks up a
32 KiB, 8-way LRU L1. A miss sends one read with the load's PC and byte
address, a load of a line already missing waits for that read, and at most 16
lines miss at once. Reads leave in program order, each to the first request
port with nothing waiting, so that one port's backpressure cannot let the
other run ahead. The synthetic streams use the same path with one PC and a
fixed spacing.

The figures are counted from what the L2 reports. Its counters are read over
APB once the system has been idle for 64 cycles, and first uses are counted
from the feedback events. Coverage is (first uses + late merges) over the read
misses of the same stimulus with the engine's global enable cleared, accuracy
is (first uses + late merges) over prefetches taken, and timeliness is first
uses over (first uses + late merges). At the end of every run the test checks
that the L2 took exactly the prefetches the engine issued, that every one got
its fill done, that the late merge events match the L2's counter, that the L2
holds nothing and the engine shows nothing in flight, and that the engine saw
no spurious fill done. Assertions check the issue handshake, the training
lanes and the response handshakes.

.. list-table::
   :header-rows: 1

   * - Test
     - What it drives and checks
   * - ``sys_unit_stride``
     - ``array_sweep`` against the targets (coverage 90%, accuracy 80%,
       timeliness 80%)
   * - ``sys_const_stride``
     - ``struct_stride_96`` and ``struct_stride_160`` against the same
       targets
   * - ``sys_struct_strides``
     - ``struct_stride_24``, ``struct_stride_48`` and ``struct_stride_80``
       against the same targets
   * - ``sys_list_walk``
     - ``list_walk_2048`` with the core held between the passes until the
       system is idle, second-pass coverage against 50%, and a baseline
       second pass that misses on at least 90% of the nodes
   * - ``sys_strides_banks``
     - 1,024 reads at strides of 4, 8 and 16 lines, one every 8 cycles, with
       the prefetches each bank took (every bank at least half its share)
       and the coverage, accuracy and timeliness targets. The same streams
       with two reads in one cycle every 16 cycles are reported without a
       target.
   * - ``sys_event_rate``
     - 8,192 lines at unit stride, one read every 3 and every 4 cycles, with
       the stride engine static at distance 64 and degree 8 so that it can
       lead the stream. A flush at the end must report the use or eviction
       of every filled prefetch, and no read may wait at a port longer in all
       than without the engine.
   * - ``sys_event_limit``
     - The same at one read every 2 cycles, the specification's limit of one
       filled prefetch every two cycles
   * - ``sys_issue_peak``
     - Eight unit-stride streams of 1,024 lines, each with its own PC and
       2 MiB region, interleaved and read two a cycle, with the stride
       engine static at distance 64 and degree 8. The event budget is
       replayed from the prefetch port, and no prefetch may be taken while
       it holds fewer than two credits. Every prefetch taken must get
       exactly one fill done of its line, and the engine must count no
       in-flight timeout. Port waits and read-hit latency are reported
       without a target.

The ports do not show why a read waits, so a wait beyond the run without the
engine is charged to the engine's traffic, event space included. The latency
of reads of prefetched lines is printed as well, but it is not checked,
because conflicts with fills and retries in the bank also delay it.

``sys_issue_peak`` keeps the engine offering a prefetch in most cycles, so
the budget of the L2's prefetch port binds. Its checks rest on these parts
of the L2 interface specification:

* The budget check follows "Event budget" under "Prefetch queue". The
  testbench starts the budget full at each reset of the L2, adds one credit
  a cycle, takes two for an L2-fill prefetch taken and one for an LLC-only
  one, and limits it to ``EventCredits``. A prefetch taken in a cycle that
  begins with fewer than two credits fails the test. From a full budget
  this allows at most ``EventCredits - 1`` prefetches in a row.
* The fill-done check follows "The engine" under "Contracts", where the L2
  reports exactly one fill done for every prefetch it takes. It is matched
  by line, because the engine never has two prefetches of one line in
  flight.
* The timeout check follows the age limit under "Prefetch queue". A taken
  prefetch leaves its queue within ``PFAGE`` (16 ticks at reset), and its
  fill done follows a memory latency later, far inside the engine's
  in-flight timeout of 256 ticks. The budget lets the port take a prefetch
  at least every two cycles once the queues and the event FIFOs have room.

No demand check is made. The specification's 8 cycles hold for "a read hit
that meets no other op", and "no demand op waiting for event space" cannot be
told at the ports from a wait behind a fill or a free MSHR. The test
therefore prints the reads' port waits against the run without the engine,
and the hits within 8 cycles, for comparison between versions. A hit is a
read first observed as a hit or one whose line reported a first use.

Two reads taken in one cycle reach the engine in bank order, because the
observation queue takes the banks' observations bank 0 first. A stride pair
can therefore arrive reversed, and the stride engine then loses confidence.
This is why ``sys_strides_banks`` spaces its reads and reports the paired
streams apart.

The figures of the last run, all from ``make sys-tests``:

.. list-table::
   :header-rows: 1

   * - Stimulus
     - Target
     - Measured
     - Test
   * - ``array_sweep``
     - 90%, 80%, 80%
     - coverage 100.0%, accuracy 99.8%, timeliness 100.0%
     - ``sys_unit_stride``
   * - ``struct_stride_96``
     - 90%, 80%, 80%
     - 99.9%, 99.8%, 74.8% (missed)
     - ``sys_const_stride``
   * - ``struct_stride_160``
     - 90%, 80%, 80%
     - 99.8%, 99.6%, 57.9% (missed)
     - ``sys_const_stride``
   * - ``struct_stride_24``, ``_48``, ``_80``
     - 90%, 80%, 80%
     - 100.0%, 99.8%, 99.9%; 100.0%, 99.9%, 99.9%; 99.9%, 99.8%, 79.0%
       (timeliness of ``_80`` missed)
     - ``sys_struct_strides``
   * - ``list_walk_2048``, second pass
     - 50%
     - 99.2% (2,031 prefetch hits over 2,048 baseline misses, none late)
     - ``sys_list_walk``
   * - Strides of 4, 8 and 16 lines
     - 90%, 80%, 80%
     - 99.6%, 98.4%, 98.8% at each stride, prefetches taken by bank 259,
       259, 259, 260. Paired reads: timeliness 19.4%, 21.7%, 28.9% (no
       target)
     - ``sys_strides_banks``
   * - Unit stride, one read every 3 and 4 cycles
     - no wait beyond the run without the engine
     - 0.330 and 0.248 covered lines a cycle, 0.662 and 0.498 events a
       cycle, no read waiting at a port, no event lost, prefetch hits
       answered in 8.0 cycles on average (worst 16 and 15), prefetch port
       not ready in 67 and 54 cycles
     - ``sys_event_rate``
   * - Unit stride, one read every 2 cycles
     - no wait beyond the run without the engine
     - 0.491 covered lines a cycle, 0.986 events a cycle, no read waiting
       at a port (32 read-cycles without the engine), no event lost,
       prefetch port not ready in 8,197 cycles
     - ``sys_event_limit``
   * - Eight interleaved unit-stride streams, two reads a cycle
     - no prefetch taken below two credits (at most 15 in a row), one fill
       done each, no in-flight timeout
     - 15 taken in a row and none below two credits, one fill done each,
       no timeout. Prefetch offered in 13,803 of 14,010 cycles, port not
       ready in 7,470, 0.452 taken a cycle. Coverage 55.8%, accuracy
       64.7%, timeliness 99.8%. Reads waiting 12,259 read-cycles (12,868
       without the engine), 222 of 4,090 hits within 8 cycles, worst 64
       (no target).
     - ``sys_issue_peak``

On the constant strides the misses are in timeliness alone. About 4,140
reads of each of ``struct_stride_80``, ``_96`` and ``_160`` late-merge, about
one epoch of accesses. On ``struct_stride_96`` in the first epoch a
prefetch is taken at the L2's port a median 59 cycles before the demand read
of its line, and a prefetch takes 77 cycles from that port to its fill done
(60 of them in memory). Once the level rises at the end of the first epoch the
lead is 131 cycles and almost no read is late. The engine testbench's L2 model
sees the same trace without the L2's pipeline and observation delay, which we
take to be why the engine alone meets the target. At one read every 2 cycles the
engine leads the stream, 17 of its 8,212 prefetches are dropped, and the
budget holds the prefetch port in half the cycles without a read waiting.

In ``sys_issue_peak`` the budget holds the port in 7,470 of the 13,803
cycles in which the engine offers a prefetch. The streams read two lines a
cycle against one filled prefetch every two cycles, so about half the reads
still miss. The failing tests are listed in ``dv/sys/known_failing.txt``.

``make sys-build`` builds ``build/sys/obj/Vapf_sys_tb_top`` from
``rtl/apf.f`` and the L2's own files, linked with the trace reader and the L2
reference model, whose initial line values the memory model uses. ``make
sys-tests`` runs every line of ``dv/sys/list.txt`` through
``dv/tb/run_tests.py``, ends with the line ``N passed, M failed`` and fails on
a failure that ``dv/sys/known_failing.txt`` does not list. ``make test``
depends on it. ``make sys-test TESTS=sys_list_walk`` runs the named tests
only, and ``+port_log`` prints every transfer between the blocks with its
cycle. The whole list takes about two minutes with two jobs.

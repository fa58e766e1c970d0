Design review
=============

The architecture was reviewed before any RTL was written, by reviewers who had
only the requirements and the plan. They worked concrete cases through it and
reported the faults they could show. A second reading of the plan against the
requirements added four more cases (R-1 to R-4). Every fix below is part of the
design and of doc/interface.rst. The last column names the test or run that
covers the case. Tests are top-level tests of ``make test`` unless they are
named ``unit-*``, which are the unit testbenches run by the same target.

Findings
--------

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 30 18

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - With a 256-cycle in-flight timeout and 600-cycle fills under mesh
       load, a timed-out line frees its token, leaves the recent-issue
       filter, is predicted again and issues a second time while the L2
       still holds the first. The first fill done then frees the second
       entry.
     - high
     - A timeout only counts and sets a sticky status bit. The entry keeps
       its token until its own fill done. Flush frees entries and is allowed
       only while the L2 holds no prefetch.
     - ``dr1_timeout``, ``unit-issue``
   * - DR-2
     - One load PC with a 128-byte stride at two new lines a cycle. A stride
       intake of one access a cycle drops every lane-1 access, so the engine
       learns a stride of 256 bytes. A confirming access on lane 1 behind
       another stride access also misses the 6-cycle budget.
     - high
     - The stride engine trains both lanes every cycle and applies two
       accesses to one entry in order within the cycle.
     - ``dr2_two_lanes``, ``latency6`` (lanes 0 and 1), ``unit-stride``
   * - DR-3
     - A late prefetch is counted useful at the late merge and again at the
       next hit on the still-marked line, so accuracy can pass 100% and
       lateness never passes 50%.
     - medium
     - The L2 contract makes a late merge the line's first use, which clears
       the prefetch mark.
     - L2 model assertion in every test, ``dr3_all_late``
   * - DR-4
     - Two streams in one 2 MiB region (``b[i] = a[i]``) share a tracker
       matched by region, so the second never gets one. A stream with
       scattered L2 hits leaves the demand past the head.
     - medium
     - Trackers match on a window around the last demand and the head. A
       demand past the head moves the head.
     - ``dr4_two_streams``, ``dr4_scattered_hits``, ``stream_window``
   * - DR-5
     - A low-confidence burst starved by a long high-confidence sweep issues
       stale lines afterwards. The cap is written from 48 to 1 with 30
       outstanding and the output register loaded, and the handshake takes
       token 31.
     - medium
     - Burst heads age out at the queue age limit. The token is taken when
       the output register is loaded, so no token is taken at or above the
       cap.
     - ``dr5_cap_drop``, ``cap_48_to_1``, ``stall_long``, ``unit-issue``
   * - DR-6
     - Two engines propose one line and the merge winner depends on backlog,
       so per-engine counts, and the levels, differ from a transaction-level
       model. Queue-full drops move no counter.
     - high
     - The feedback controller counts only port events. Queue-full drops and
       replacements are counted per engine. The testbench accepts any
       proposing engine as the source.
     - ``dr6_adaptive`` (levels compared with the model every epoch),
       ``adaptive_two`` (two or more engines adaptive, ``LEVELS`` and the
       epoch registers checked exactly every epoch), ``smoke`` and
       ``stream_static_adaptive``
   * - DR-7
     - A 96-byte struct stride touches lines 0, 1, 3, 4, 6. Line deltas
       alternate and never confirm.
     - high
     - The stride is kept in bytes with the offset bits of the last address.
       A stride of one line or less confirms on the adjacent line.
     - ``dr7_struct`` (24, 48, 80, 96 and 160 bytes), ``unit-stride``
   * - DR-8
     - The second pass of a list walk misses only if the list is larger than
       the L2, and 4,096 successor entries then cover at most 12.5%.
     - high
     - The target is measured on a list of at most 2,048 nodes laid out to
       conflict in the L2 model's sets.
     - ``perf_list_walk`` (2,048 nodes placed 128 KiB apart, and 40,000
       nodes reported against the 4,096 / nodes bound)
   * - DR-9
     - Replaying loads alone at two a cycle needs about 150 prefetches in
       flight and 150 lines of distance, against 48 and 64.
     - high
     - The core model replays committed-instruction traces at up to two
       instructions a cycle. Each kernel's trace states its instructions per
       new line.
     - ``perf_unit_stride``, ``perf_const_stride`` print cycles per new line
       and the distance used
   * - DR-10
     - Cycle 2 (PC hash, set read, eight tag compares, forwarding) and cycle
       5 (pick, 129 compares, decision) of the latency table need about 2 ns.
     - high
     - The PC hash and set read moved to cycle 1, the first target needs no
       multiply, the pick is registered in cycle 4.
     - ``latency6``, ``make synth`` (every unit meets 575 MHz with at least
       355 ps of slack before placement)
   * - DR-11
     - A unit-stride sweep with a full L2 sets a victim bit on every fill,
       and a 65,536-access epoch makes 86% of misses test positive.
     - medium
     - The pollution filter is also cleared after every programmed number of
       victim inserts (1,024 at reset). The reset pollution threshold (64/256)
       sits above the aliasing that a filter cleared at that interval still
       shows (about 11% of misses).
     - ``dr11_pollution``
   * - DR-12
     - The stride table (about 14 kbit) written as an unreset array is
       inferred as a memory, which the flow refuses over 4,096 bits.
     - low
     - Flop tables are written as registers.
     - ``make elab`` fails on any inferred memory, and ``make synth`` found
       none at full size
   * - R-1
     - Mesh load takes the stride engine to level 0. The mesh then goes idle
       and a loop touches a new line every 100 cycles. Its prefetches are
       accurate and never late, so "up if accurate and late" holds it at
       level 0, near 12% coverage.
     - high
     - At level 0 an accurate engine climbs one level below the ceiling
       whether or not it is late.
     - ``rev1_level0_climb``
   * - R-2
     - An engine whose level fills the LLC only issues prefetches that can
       never be reported useful, so it is judged inaccurate and driven to
       level 0.
     - medium
     - Only L2 fills count as issued for accuracy and minimum samples. One
       LLC-only request in 2^n is sent as an L2 fill so such a level still
       gets samples.
     - ``rev2_llc_samples``
   * - R-3
     - A 2 MiB stream tracker is matched by an access through a 4 KiB mapping
       and prefetches past that access's page, which the issue queue's
       region rule forbids.
     - medium
     - An access matches a tracker only when their region sizes are equal.
     - ``rev3_region_size``, ``stream_region_switch``
   * - R-4
     - After a reset of this block alone the L2 still holds 48 prefetches.
       Lines issue again while in flight, up to 96 are outstanding, and old
       fill dones return new tokens.
     - high
     - The L2 keeps issue ready low after the block's reset until every
       earlier prefetch has finished.
     - ``rev4_reset_hold``, ``reset_mid_traffic``

Review of the spatial and correlation engines
---------------------------------------------

Adding the spatial and correlation engines changed the architecture in four
places: accesses that the stride engine already prefetches stay away from the
other engines (the covered rule), the spatial and correlation tables sit in
one-port SRAM with a sweep after reset and flush, every engine is enabled at
reset, and the last epoch's counts are readable. The changed specification got
the same review, by a reviewer who had only the requirements and the plan.
Every fix is in doc/interface.rst.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 30 18

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - N-1
     - 256-byte records at random addresses, each copied in 8-byte steps.
       The stride engine confirms on the third line of a record, so a rule
       that keeps covered accesses from every other engine leaves the spatial
       engine a footprint of two lines, and coverage falls when the stride
       engine is switched on.
     - medium
     - Covered accesses reach the spatial engine as footprint updates. They
       set a bit in a generation that holds their region and never
       allocate, end a generation or trigger.
     - ``rev_record_copy``, ``unit-spatial``
   * - N-2
     - Region mode 4 KiB and a column walk at a 4 KiB pitch. The stride
       engine confirms a stride of 4,096, every access is covered, every
       candidate leaves the page and is dropped, and the correlation engine
       never sees the accesses it could cover.
     - medium
     - An access is covered only while the magnitude of the stride is less
       than its region size.
     - ``rev_page_stride``, ``unit-stride``
   * - N-3
     - The spatial exit rule could be read two ways for a pair whose first
       access sets a bit and whose second allocates, which moves the
       pattern read by a cycle and changes which write a full buffer drops.
     - medium
     - One rule with its exit cycle. The second access leaves with the first
       only in the same region (or while the engine is disabled or swept),
       so the pop does not wait for the table compare, and an access is
       applied two cycles after it leaves.
     - ``rev_spatial_pairs``, ``unit-spatial``
   * - N-4
     - Sweep drops and pattern write drops happen when an access leaves its
       FIFO, up to 16 cycles after its port cycle, so the counter rule
       (every event at least 5 cycles old is counted) fails.
     - low
     - The counter rule takes the FIFO exit cycle as the event cycle of
       those two drops.
     - ``rev_sweep_flood``
   * - N-5
     - No update cycle is given for ``LEVELS`` and the epoch registers, so a
       read just after an epoch end has no expected value, and software can
       mix two epochs.
     - low
     - A read within 8 cycles after the boundary may return either value.
       Software brackets its reads with two reads of the epochs counter.
     - ``rev_epoch_read``
   * - N-6
     - A disable one cycle after a spatial allocation or a correlation
       prediction leaves open whether the burst issues, and whether the
       tables, the write buffer and the history survive.
     - low
     - Tables, the draining write buffer and the history are kept.
       Candidates of an access that left its FIFO within 8 cycles before the
       disable may be issued or lost.
     - ``rev_disable_midop``
   * - N-7
     - Every allocation needs a read and a write on the one SRAM port, and
       writes drain only in cycles without a read, so a phase of new regions
       at one allocation a cycle drops most generation writes.
     - low
     - Stated as a limit of the engine (lossless up to one allocation every
       two cycles on average). No change.
     - ``rev_buffer_rate``, ``spatial_buffer_full``

Review of the sample window, the correlation hash and the reduced build
-----------------------------------------------------------------------

Three later changes got the same review: an engine that issues fewer than the
minimum samples in an epoch carries its counts into the next one, the
correlation index became the line's remainder modulo a primitive polynomial of
degree 12, and the block gained a reduced-size build for layout and a smoke
run. The reviewer had the requirements and the changed specification only.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 30 18

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - N-8
     - A 2,048-node list in a 128 KiB pool that straddles 8 MiB. The index is
       linear, so the carry into the bits above the pool makes the two halves
       differ by a fixed value, the nodes pair up on 1,024 entries, and the
       second pass is covered about 1%.
     - medium
     - Stated as a limit with the boundaries where it happens, and the claim
       that power-of-two layouts always spread was corrected. Every linear
       12-bit index has such boundaries. A skewed two-way table would remove
       them and is not built.
     - ``rev_corr_straddle`` (fails, listed)
   * - N-9
     - Reduced build at reset settings. The 256-bit pollution filter is
       nearly full at the reset clear interval, so aliasing alone makes an
       epoch polluting and an engine at 60% accuracy falls a level, where the
       full build keeps it.
     - medium
     - Stated as a limit of the reduced build. Throttle tests on it program a
       clear interval of 64 or less.
     - Reduced configuration text
   * - N-10
     - Reduced build. The pattern history and successor tables drop index
       bits that their tags do not hold, so 64 lines one per 4 KiB page share
       one successor entry and hit on one another's tag.
     - low
     - Stated as a limit of the reduced build. A false hit gives a wrong
       candidate only.
     - Reduced configuration text
   * - N-11
     - An engine carrying I = 31 is disabled while its 31 requests are used,
       and is enabled again many epochs later. Ten useless requests make I =
       41 and U = 31, and the engine is judged accurate on old events.
     - low
     - The counts restart when a CTRL write turns an engine on or changes its
       mode, before the events of the write's cycle. That U counts events
       when they arrive, so U can exceed I, is stated.
     - ``feedback`` proof, model self-test
   * - N-12
     - Two engines at LLC-only levels with equal confidence alternate under
       round robin. The shared LLC-sampling counter is even on every load of
       the first, so the second never gets an L2-fill sample and is never
       judged.
     - low
     - Every engine has its own LLC-sampling counter.
     - ``unit-issue``, model self-test, ``llc_sampling``
   * - N-13
     - An engine whose every candidate fills the LLC only, with LLC sampling
       off, issues no L2 fill and is never sampled, so only the mesh ceiling
       moves it.
     - low
     - Stated as a limit.
     - None (a programming choice)

Review of the throttle law and the two-way successor table
----------------------------------------------------------

Two further changes got the same review, from the requirements and the changed
specification only. The level rules gained a decay to level 1 for an engine
without samples, a hold after a fall and a backoff on climbs from level 0, with
a level-0 shift of 4 and a one-successor level 1 for the correlation engine at
reset. The successor table became 2,048 sets of two ways, first indexed by the
line modulo 2047. The first draft of both had the faults N-14 to N-21, and the
specification was changed for each. The list-walk test then showed that the
modulo-2047 index folds power-of-two grids (N-22), so the index became a
multiplicative hash, which got its own review (N-23 to N-29). N-16 to N-18
applied to the modulo-2047 index only. The multiplicative index still lost
packed lists at some node sizes (N-23), so the table became skewed, and the
skewed table got the same review (N-30 to N-36).

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 30 18

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - N-14
     - Distance 1 and three accesses A, B, C whose lines A and B share a set
       with different tags. B trains A into way 0. C trains B from the set as
       B's prediction read it, before B's write, so the write drops A.
     - medium
     - The distance-1 write starts from the set with every write since the
       prediction's read applied, P's own training write among them, so it
       equals the set's current content.
     - ``unit-corr``, model self-test
   * - N-15
     - 2,048 list nodes at random lines. The ways of a set are replaced in
       training order, so every node of a set that three or more nodes share
       misses on every pass, about 26% of the nodes, not the 10% that find
       their set full on insertion.
     - medium
     - Stated. Such a list gets about 74% of its second pass covered, above
       the 50% target.
     - ``perf_list_random``
   * - N-16
     - The index was given as ``L mod 2047`` and as the end-around-carry sum
       of 11-bit chunks, which differ for every non-zero multiple of 2047
       (the sum gives 2047).
     - low
     - A sum of 2047 is taken as 0, set 2047 is never used, and 4,094 of the
       4,096 entries hold lines.
     - ``unit-corr``, model self-test
   * - N-17
     - A pitch of 2,047 lines puts every line in one set, which the list of
       pitches that share sets left out.
     - low
     - Stated.
     - Specification text
   * - N-18
     - Reduced build. The example of lines that share a successor set was
       wrong (lines 32 apart need not share one across the 2047 wrap).
     - low
     - Reworded in terms of full indices that differ by a multiple of 32.
     - Specification text
   * - N-19
     - An engine falls to level 0, issues 12, 12 and 12 L2 fills in the next
       three epochs and carries its counts, whose first uses of the requests
       issued before the fall make the third judgement accurate. A hold of
       one epoch end lets it climb on exactly those uses.
     - medium
     - The hold lasts until the first sampled judgement after the fall, and
       that judgement cannot climb.
     - Model self-test, ``corr_static_adaptive``, ``perf_random_runs``
   * - N-20
     - The correlation engine is driven to level 0 by an inaccurate phase, and
       a list is then walked twice within one epoch. It never gets a sample,
       so it stays at level 0 and covers at most 1 node in 16.
     - medium
     - An engine at level 0 that has issued nothing since its counts last
       restarted rises to level 1 once it has waited, and the rise counts as
       a climb for the backoff.
     - Model self-test, ``rev1_level0_climb``
   * - N-21
     - The backoff was decided at the next epoch end after a climb from level
       0, so a climb whose first epoch had too few samples reset it, and a
       mesh spike that pulled the engine back by the ceiling doubled it.
     - low
     - The backoff changes at the first sampled judgement after the climb,
       and grows only when that judgement is inaccurate or polluting.
     - Model self-test
   * - N-22
     - The list of ``perf_list_walk`` puts node k at line 2,048 (k mod 32) +
       k / 32. Because 2,048 is 1 modulo 2047, its 2,048 nodes fall on 95
       sets, and the second pass covers 5%. A pool straddling 8 MiB copied
       2^18 lines apart lands on 312 sets (2%).
     - high
     - The index is the top 11 bits of the low 32 line bits times the odd
       constant 0x3BFBA091, and the tag is the low 21 bits of the product.
     - ``perf_list_walk``, ``rev_corr_straddle``, ``unit-corr``
   * - N-23
     - Lists of packed 272-byte nodes (a 256-byte payload and a 16-byte
       header) are 17 lines apart at four offsets, and that pitch puts up to
       six lines in a set. The second pass covers 41%. Of the node sizes from
       16 to 4,096 bytes in steps of 8, 69 of 511 fall below 50%.
     - medium
     - The table is skewed (N-30): way 0 takes a fold of the low line bits,
       way 1 the multiplicative hash. Every node size from 16 to 4,096 bytes
       now keeps 50% or more, the worst 62.5% (4,048 bytes).
     - Model self-test, ``perf_list_packed``
   * - N-24
     - 2,048 consecutive lines use 1,430 sets, 618 of them twice, so further
       lines meet full sets sooner than random lines. Two pools of 1,024
       consecutive nodes on two random 2 MiB pages fall below 50% in 22% of
       placements.
     - medium
     - Way 0 gives consecutive lines an entry each within an aligned block of
       2,048 lines. Runs that straddle 2^15 to 2^20 still share way-0 rows
       and keep 80.5% at worst, stated.
     - Model self-test
   * - N-25
     - The run property was sampled at 30 starts, and its reason was not
       given. The sets of a run are one pattern for every start, because
       ``y(L + d) = y(L) + d x 0x3BFBA091``, so it holds for every start up
       to a pitch of 2^15 lines and fails from 2^16 to 2^19.
     - low
     - Stated for every start, with the losses from 2^16 to 2^19.
     - Specification text
   * - N-26
     - The grid figures counted grids whose lines coincide. Over grids of
       2,048 distinct lines the median is 97% and the tenth percentile 77%.
     - low
     - Restated over distinct grids.
     - Specification text
   * - N-27
     - Reduced build. The set bits ``y[25:21]`` are low product bits, and 16
       consecutive lines use about 3 of the 32 sets.
     - low
     - Stated as a limit of the reduced build, which only runs the smoke
       list.
     - Reduced configuration text
   * - N-28
     - Two lines 256 GiB apart share one entry. At levels 0 and 1, walked
       alternately, they replace each other's ``succ0`` and lose every
       prediction.
     - low
     - Stated.
     - Specification text
   * - N-29
     - The text did not give the multiplier's digits or that each term is
       taken modulo 2^32, which a reference model of the shifted sum needs.
     - low
     - The digits and the truncation are stated.
     - ``unit-corr`` (hash against a plain multiply)
   * - N-30
     - Lists of 2,048 packed 272-byte nodes keep 41% of their second pass under
       the multiplicative index, and 69 of the 511 node sizes from 16 to 4,096
       bytes fall below 50%.
     - medium
     - Skewed table, each way a bank of its own read at its own index in one
       slot, replacement of the way trained longer ago by an 8-bit stamp.
     - Model self-test, ``perf_list_packed``, ``unit-corr``
   * - N-31
     - An access B leaves its FIFO while the engine is enabled, and a
       ``CTRL`` write disables the engine in the same cycle. Whether B's
       training write, its step of ``T`` and its history push still happen
       was open, and the front end's "stops its training at once" read as no.
     - medium
     - An access that left while enabled completes all three. Only later
       accesses are discarded. A row of "Where requests meet" says so.
     - Specification text, model
   * - N-32
     - 128 consecutive lines at each of 16 heads 2^26 lines apart crowd onto
       256 way-0 rows and 774 way-1 rows and keep 23.8%. Grids with heads or
       lines 2^21 to 2^27 lines apart were not in the stated figures.
     - medium
     - Stated as a limit with its figures (104 of 952 such grids under 50%,
       worst 19.9%). A bit-reversed fold was worse.
     - Model self-test
   * - N-33
     - The list figures hold for lists of 2,048 lines. Packed lists of 4,096
       nodes fall below 50% at 29 of 511 node sizes.
     - low
     - Stated as a limit.
     - Model self-test
   * - N-34
     - The pitch and grid figures came from sampled starts and orders whose
       seed, base and count were not given.
     - low
     - The base and the fixed seed are stated, and a run from other starts
       is said to keep less.
     - Specification text
   * - N-35
     - The distance-1 rule applied P's own training write only when P's
       entry was the entry of the line before P. After a flush, with
       ``index0(A) = index0(B)``, B's write of A lands in B's way-0 row,
       which C's training of B must then see as valid.
     - low
     - P's own training write is applied whenever it wrote ``e0`` or ``e1``.
     - Specification text. No test builds this case on purpose
   * - N-36
     - Reduced build: 16 consecutive lines that cross a block of 32 lines use
       8 way-0 rows, not 16.
     - low
     - Restated.
     - Reduced configuration text

Review of the L2 companion
--------------------------

The plan of the L2 companion got the same review before its specification and
RTL were written. The reviewers had the requirements, the plan and the
engine's L2 contract only, and each hunted one kind of fault: ordinary
operation, limits and errors and mode changes, and the budgets. Every fix is
in the Aylmer-PF L2 interface specification, restated there for the six-stage
bank pipeline. The Murphi models ``apf_l2_msg`` and ``apf_l2_pipe`` run under
``make model``, outside CI. Rows L2-M1 to L2-M7 are cases that the models
found, under earlier rules of the specification or in copies of a model with
one rule removed, and the decisions taken for them. The L2 testbench does not
exist yet, so every test named below is planned and none has run.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 30 18

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L2-1
     - Reads of line X from port 0 and port 1 reach one bank in consecutive
       cycles. MSHRs are written at F, so the second read's compare finds no
       MSHR, both allocate, and the two fills put X in two ways.
     - high
     - MSHR, write-back entry and retry entry changes of the older ops in
       D, E and F are forwarded to the line compare, so the second read
       merges.
     - ``apf_l2_pipe`` (a line in at most one way or entry),
       ``l2_same_line_reads`` (planned: same-line reads on both ports in one
       cycle and in consecutive slots, one memory read, both answered)
   * - L2-2
     - A write-back hit on V sets dirty at the edge at which a fill of V's
       set reads the state regfile. The fill's compare no longer sees the
       write-back in the pipeline, takes V's way as a clean victim and loses
       V's data.
     - high
     - Forwarding covers the five older slots whose state writes the row
       read misses, the write at the edge of the read included, and takes
       the newest row in place of the one read.
     - ``apf_l2_pipe`` (no dirty data lost), ``l2_wb_hit_then_fill``
       (planned: write-back hit, then a fill to the same set one to five
       slots later)
   * - L2-3
     - A read meets a prefetch MSHR whose fill has issued and retries. The
       fill frees the MSHR before the read is written into the retry queue.
       The wake-up has passed, nothing else is busy, and the read is never
       answered.
     - high
     - A retry entry records its blocker and is eligible in every cycle in
       which the blocker is gone, a level and not an event.
     - ``apf_l2_pipe`` (deadlock), ``l2_read_meets_fill`` (planned: a read
       of a line whose fill issues in each cycle around the read's compare,
       with the bank otherwise idle)
   * - L2-4
     - Dirty X sits in a write-back entry, a port's write-back of X waits on
       it in the retry queue, and a flush walks the sets, finds no X and
       waits for acks. The write-back then installs X dirty after the walk.
       A queued prefetch can also fill behind the walk.
     - high
     - The flush drops queued prefetches with their fill dones, waits for
       the input queues, pipelines, retry queues, fill buffers and MSHRs to
       empty before it walks, and keeps the ports stopped until busy clears.
     - ``apf_l2_msg`` (flush), ``l2_flush_waiting_wb`` (planned: no valid
       or dirty line after busy clears, memory image exact)
   * - L2-5
     - A read late-merges into a prefetch MSHR, which becomes a demand MSHR,
       so its fill sends no fill done and the engine loses a token. A demand
       fill with a memory error sends a fill done that the engine never
       asked for.
     - high
     - Every MSHR that a prefetch allocated owes exactly one fill done,
       kept through a late merge. A fill, with or without an error, sends it
       exactly when owed.
     - ``apf_l2_msg`` (one fill done per prefetch taken), the testbench's
       fill-done assertion, ``l2_late_merge_cap1``,
       ``l2_prefetch_error_fill`` and ``l2_demand_fill_error`` (planned)
   * - L2-6
     - The L2 is reset alone with 48 prefetches out. Their fill dones never
       come and the engine stays at its cap.
     - medium
     - The L1 side, the memory side and the engine must be in reset
       whenever the L2 is. An engine reset alone is handled at the prefetch
       port by the drain.
     - ``l2_reset_mid_traffic`` (L2 and engine reset together, then
       prefetches flow again) and ``l2_engine_reset_drain`` (planned)
   * - L2-7
     - Every op reserves retry, event and response space at A and holds it
       to its outcome. A retry queue of four entries lets four ops into a
       six-cycle window, fewer with an entry waiting, and a response queue
       under four entries can never issue a four-target fill.
     - medium
     - Each reserved queue is its waiting capacity plus the six-stage
       window: retry 4 + 6, events 4 + 12, responses 4 + 6.
     - ``l2_retry_throughput`` (planned: two read hits a cycle to different
       banks with four retries waiting), ``l2_fill_targets_stalled``
       (planned: a four-target fill with the response ports held)
   * - L2-8
     - With the engine attached every filled prefetch costs two events and
       the port carries one a cycle. A covered stream near the memory bound
       makes 1.7 events a cycle, the event FIFOs fill and the reservations
       stall demand hits.
     - medium
     - The prefetch queue and the prefetch port wait while an event FIFO
       has fewer than the margin free. Filled prefetches are limited to
       about one every two cycles, as stated.
     - ``l2_sys_event_rate`` (planned, with ``apf_top``: no demand stall
       for event space, no event dropped, the rate measured)
   * - L2-9
     - Write-back entries that keep their data until the ack (63 cycles)
       allow 0.25 dirty evictions a cycle over the L2 against 0.94 fills a
       cycle, so a dirty sweep keeps about 17 misses in flight instead of
       64.
     - medium
     - 16 line-only entries a bank held until the ack and 4 data slots a
       bank freed when the memory takes the write.
     - ``l2_dirty_sweep`` (planned: read-modify-write sweep over more than
       2 MiB with every victim dirty, misses in flight measured)
   * - L2-10
     - The install's second slot had to write the tag RAM one edge after
       the first slot's read, before the victim was chosen and registered,
       which needs SRAM output to SRAM input in one cycle.
     - medium
     - The install writes in slot ``t + 3``, the first whose tag RAM edge
       follows the victim registered at the end of C, with the registered
       row merged, and the arbiter leaves that slot empty.
     - ``apf_l2_pipe`` (final slot rule), ``l2_install_slot`` (planned),
       ``make synth`` at full size (planned, no L2 RTL yet)
   * - L2-11
     - Bank = line[1:0] sends every stride that is a multiple of four lines
       to one bank, whose 12 prefetch MSHRs admit about 35% of the
       prefetches a 256-byte struct stride needs.
     - medium
     - The bank is the XOR fold of line bits 9:0 in pairs. Set and tag are
       unchanged, so the mapping stays one to one.
     - ``l2_sys_strides`` (planned, with ``apf_top`` at strides of 4, 8 and
       16 lines: prefetches in every bank, coverage target met)
   * - L2-12
     - A write-back miss installs over a prefetched, unused line and
       reports nothing, and the mark can survive on the new line.
     - medium
     - An install reports evicted unused for a marked victim and installs
       the new line unmarked.
     - ``l2_wb_miss_evicts_prefetch`` (planned)
   * - L2-13
     - A write-back hit on a prefetched line reports first use, although
       the core already held the line and the prefetch was of no use.
     - low
     - A write-back hit leaves the mark and the source and reports nothing.
     - ``l2_wb_hit_prefetched`` (planned: the later eviction reports
       evicted unused)
   * - L2-M1
     - A prefetch of X holds an MSHR and its fill issues in slot ``t``. A
       write-back of X issues in ``t + 2``. With the MSHR free forwarded like
       every other change, the write-back hit in C, wrote its data at
       ``t + 5`` and was acked, and the fill's data write at ``t + 6``
       overwrote it.
     - high
     - A free of an MSHR, a write-back entry, a data slot or a retry entry
       is seen from the cycle after it and is never forwarded. The
       write-back retries on the filling MSHR and hits after the fill's F.
     - ``apf_l2_pipe`` (no dirty data lost, and its copy with frees
       forwarded fails), ``l2_wb_meets_fill`` (planned)
   * - L2-M2
     - Write-back misses of X0 and X2 wait as installs in an empty set and a
       prefetch of X1 fills. X0 installs in slot ``t`` and X1 in ``t + 1``,
       and X2 in ``t + 2`` takes X0's way as its dirty victim and reads it at
       ``t + 5``, one edge before X0's data is written. The write-back entry
       takes stale data.
     - high
     - An install is not eligible while an install of its set is in R or C,
       so two installs of one set issue at least four slots apart.
     - ``apf_l2_pipe`` (no dirty data lost, and its copy in which fills are
       not held behind an install of the set fails),
       ``l2_install_spacing`` (planned)
   * - L2-M3
     - Write-backs of X from both ports miss and wait as installs. The two
       issue in consecutive slots, each finds the other's in-pipeline mark
       in C and retries on it, and each then waits for the other's retry
       entry for ever.
     - high
     - The spacing of installs of one set puts the older install's C before
       the younger one issues. The older one installs, and the younger one
       retries on it and then hits.
     - ``apf_l2_pipe`` (no deadlock, and its copy in which installs of one
       set are not held apart fails), ``l2_wb_installs_one_line``
       (planned: write-back misses of X from both ports in one cycle, both
       acked, X ends with one of the two values)
   * - L2-M4
     - An install of X from retry entry ``r`` issues in slot ``t``, and a
       read of X issues in ``t + 1`` and retries on it. The install frees
       ``r`` at the end of ``t + 5`` and the read is written at the end of
       ``t + 6`` into ``r``. Under the rule that the read waits while ``r``
       holds X, it waits on itself for ever.
     - high
     - An install blocker that names the waiting entry itself is gone. The
       pipeline model names the install by its request instead, which wakes
       the read no later.
     - ``apf_l2_pipe`` (no deadlock, with the blocker named by request),
       ``l2_read_meets_install`` (planned: a read of X in each slot from
       ``t + 1`` to ``t + 5`` after a write-back install of X, with one
       free retry entry)
   * - L2-M5
     - A flush starts while a write-back of X waits as an install, or while
       the ack of the walk's write of X is held, or with two dirty lines of
       one set and one data slot. Without the matching rule the install runs
       after the walk and leaves X valid, busy clears before memory holds the
       new X, or the second walk step takes a data slot that is not free.
     - high
     - The flush waits for the retry queues before it walks and for every
       ack before busy clears, and a walk step issues only while a
       write-back entry and a data slot are free.
     - ``apf_l2_msg`` (its copy without each rule fails),
       ``l2_flush_waiting_install``, ``l2_flush_waits_for_acks`` and
       ``l2_walk_one_data_slot`` (planned)
   * - L2-M6
     - A write-back of X meets X's MSHR before the read data arrives, or a
       read of X meets the write of dirty X in a write-back entry before its
       ack. Without the retry, X is put in a way while its MSHR is
       outstanding, or a read of X is sent while its write is outstanding.
     - high
     - A read or write-back of a line in an MSHR or a write-back entry
       retries with that blocker and is eligible again once the MSHR or the
       entry frees.
     - ``apf_l2_msg`` (its copy without each rule fails),
       ``l2_writeback_meets_mshr``, ``l2_read_meets_wb_entry`` and
       ``l2_retry_wakes_on_fill`` (planned)
   * - L2-M7
     - Every way of a set is dirty and every data slot holds a write that the
       memory does not take, then a read miss or a write-back miss in the
       set. The dirty victim finds no write-back entry or data slot, and an
       op that went on would lose it or take a slot that is not free.
     - high
     - A fill waits in the fill buffer and an install goes back to the retry
       queue, both eligible once an entry and a slot are free. The memory
       takes writes without waiting for read data to be taken.
     - ``apf_l2_msg`` (its copy without each rule fails),
       ``l2_fill_waits_for_wb_entry`` and ``l2_install_waits_for_wb_entry``
       (planned)

Faults found in the RTL
-----------------------

Tests written from the specifications found N-37, L2-14, L2-15, L2-27 and
L2-28 in the RTL, N-37 after the engine's release. Each fix has a test that failed
before it and passes after it. The layout of the stride unit found N-38 in
the fix of N-37, and the test of N-38's fix found N-39 in the specification.
``make synth`` found N-40 in the correlation engine. The fix of L2-14 adds landing slots to the L2's
memory arbiter, which changed the architecture, so it got the same review
from the requirements and the changed specification (L2-16 to L2-19). Those
four were faults of the specification's text and are fixed there.

The event budget that the specification then gave the prefetch port was
reviewed against the whole L2 specification and the engine's side of the
prefetch port before its RTL was written (L2-20 to L2-26). We went through the
events of a prefetch in every outcome: a hit, a miss, a merge, a drop at the
prefetch MSHR limit, an age-out, a flush drop, a hint, an engine reset, a fill
with an error, an eviction by a fill, an install or a walk step, a write-back
over a marked line and a late merge. An L2-fill prefetch causes at most two
events in each, and an LLC-only prefetch at most one, as the budget charges.
We found no way for the budget to starve or deadlock the port or the engine.
It gains a credit in every cycle, so it holds the port low for one cycle at a
time, and the engine's in-flight timeout only counts and never frees an entry.
The sizes fit as well. A burst of ``EventCredits - 1`` L2-fill prefetches (15
at full size, 7 reduced) promises 30 or 14 events ahead of the port's rate,
against 64 or 28 event FIFO entries, and its fill dones come no faster on
average than the read data channel's one line a cycle. The fixes of L2-20 to
L2-26 are changes of the specification's text, and all are made.

We then read the budget's RTL in the L2 top level against the specification
and these fixes, and found no disagreement. The budget register is
full after a reset of the L2, is limited after the spend, and gains its credit
through engine resets, drains and flushes, as L2-20 states. Elaboration
stops below two credits, as L2-24 asks, and assertions check the limit,
that a spend never exceeds the budget and that ready needs two credits, from
which the update rule gives the bound of L2-23. Ready uses only the registered
budget, so it still depends on neither valid nor the payload. The L2
testbench keeps its own copy of the budget from the port's transfers and
fails any test in which ready is high with fewer than two credits.

The fix of L2-28 defers a first use or late merge that finds no event entry.
Its rule was reviewed against the whole L2 specification and the engine's
contract while its RTL was written, by working ops of one line and set
through the pipeline window, full FIFOs, flushes, resets, fills with an
error, write-backs and the counters. No case lost a use or sent one twice,
and the review found the faults L2-29 to L2-37 in the rule's text, each fixed
in the specification. Both Murphi models were extended to the deferred uses,
and copies with the deferral broken at an eviction, an error fill, a fill or
the forwarding of the state row or the MSHR fail. Extending the pipeline
model also showed that it had written an installed line dirty when the
victim was dirty, so its clean-line check never ran on such lines. That is
fixed in the model.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 30 18

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - N-37
     - Two PCs trigger in one cycle, lane 0 on a 4 KiB pitch whose every
       candidate lies in the next page and lane 1 on a 128-byte stride.
       Lane 0's burst holds no candidate but takes a burst-FIFO slot and a
       cycle at the head, so lane 1's first prefetch is valid 7 cycles after
       the confirming access. Six column walks at a page pitch fill the FIFO
       with such bursts at one access a cycle, and a unit-stride PC beside
       them loses 98% of its prefetches to burst drops.
     - high
     - A trigger whose first candidate lies outside its region makes no
       burst. The stride engine decides this from the offset beside the
       first-target add, and the burst FIFO asserts that every push lies in
       its region.
     - ``latency6_empty_burst``, ``stride_empty_bursts``, ``make formal``
       (the offset test against the full add)
   * - N-38
     - The fix of N-37 put the region test of a burst's first candidate in
       front of the burst FIFO's accept and drop logic, and the drop count
       left ``apf_stride`` as an output. The unit layout then missed setup at
       the slow corner by 5.9 ps on that output, which carries the output
       delay and the clock tree's insertion delay.
     - high
     - The drop count leaves the stride unit through a register, so its
       counter moves one cycle later.
     - ``make pnr UNIT=stride``
   * - N-39
     - The Counters section gave every event the port cycle that carries it
       as its event cycle, but no port carries a burst drop. Read as the
       trigger's port cycle, the 4-cycle reach held for the stride engine
       only before N-38's fix, and never for an access that waits in an
       intake FIFO or for the spatial and correlation engines, whose bursts
       reach the FIFO 6 and 3 to 4 cycles after the access leaves it.
     - medium
     - A burst drop's event cycle is its trigger access's, the port cycle
       for the stride engine and the leave cycle of the intake FIFO for the
       others, and its reach is 7 cycles.
     - ``counter_reach_burst_drop``
   * - N-40
     - ``make synth`` at full size gave the correlation engine +77.8 ps of
       worst slack, under the 261 ps margin. The far write compared P's
       registered entries with its keys in the write slot, and that way
       select drove the table's write data and every bit of the held entries
       in the same cycle, through one gate with 18 loads before placement.
       The distance-1 write chose its way from tag and age compares of the
       held entries in its own slot.
     - medium
     - The far write's tag, age and successor compares and its way register
       with P's read data. The held entries register with their tag compare
       against their own line's keys and their age compare against the next
       slot's count, so both writes select their way from registers.
     - ``make synth`` (fails under the margin), the unit testbench and the
       correlation tests
   * - L2-14
     - L2-fill prefetches of consecutive absent lines offered one a cycle
       with a 60-cycle memory fill 0.42 a cycle, and 58% of those taken are
       dropped at the prefetch MSHR limit. Read data was taken only while
       every bank's fill buffer had a free entry, and an entry is held at
       least six cycles, so a short run of read data for one bank held the
       channel for all four. Two unit-stride read-miss streams moved 0.39
       lines a cycle.
     - high
     - Eight landing slots in the memory arbiter, shared by the banks. Ready
       is high while a slot is free, each bank takes its oldest landed read
       data while its fill buffer has room, and read data for a bank with
       room and nothing landed goes straight in.
     - ``l2_prefetch_fill_rate``, ``l2_stream_misses``, ``sys_event_limit``,
       ``l2-unit-mem_arbiter``
   * - L2-15
     - ``PFAGE`` is 1 and three prefetches of bank 0 wait behind fills. A
       write raises ``PFAGE`` above the head's age, the head is no longer
       aged, and the prefetch queue's assertion that an aged head stays aged
       fires, because it excluded only a limit that changed into its first
       cycle.
     - low
     - The assertion also accepts a limit that rose. The queue was right
       and is unchanged.
     - ``l2_pfage_raise``, ``l2-unit-pfq``
   * - L2-16
     - Twelve read data for one bank and one set, one a cycle, from empty
       fill buffers. The specification said such a run leaves at most 8
       landed, but the fills' same-set spacing leaves 8 landed one cycle
       early, and the twelfth waits.
     - medium
     - The run leaves at least 8, exactly 8 only when every fill issues at
       once in different sets, and longer runs take every slot.
     - Specification text
   * - L2-17
     - Bank 0's read data takes every slot while its fill buffer is full, and
       read data for an idle bank 1 then waits three cycles in the memory,
       or as long as bank 0's fills wait for write-back entries. The
       specification said a full bank holds back no other bank's read data.
     - medium
     - Stated: a bank holds back the others once its own read data takes
       every slot, because ready cannot depend on the ID.
     - Specification text, ``l2-unit-mem_arbiter`` (a stopped bank fills the
       slots and stops the channel)
   * - L2-18
     - The meeting cases had no rows for the slots (every slot taken, a drain
       and a new read data of one bank in one cycle, resets with data
       landed, landed data with an error).
     - low
     - Rows added.
     - Specification text
   * - L2-19
     - The latency section said that no target had been measured, although
       the top-level tests measure them.
     - low
     - It names the testbench document's figures.
     - Specification text
   * - L2-20
     - The budget text said that an engine reset, a flush and the prefetch
       enable leave the budget as it is, which reads as a budget that stops
       gaining credits. Frozen at one credit, it keeps the port low in the
       first cycle after an engine reset whose drain has ended, against
       Resets, and after a flush, against the flush's last step.
     - medium
     - the budget gains its credit in every cycle, also during an
       engine reset, a drain, a flush and while prefetch enable is clear, and
       none of these refills or empties it. It then holds two credits in the
       first cycle after any other condition has held the port low.
     - None yet (stimulus: L2-fill prefetches of present lines every cycle
       until the port is not ready, then the engine held in reset for 10
       cycles and a prefetch offered in the first cycle after it)
   * - L2-21
     - The text said that the budget keeps the events of the prefetches
       taken within the feedback port's rate before they happen. It spaces
       the prefetches and not their events. First uses come when demand
       reads hit marked lines, so read hits of marked lines in two banks,
       one on each port every cycle, make two events a cycle. Once the two
       banks' event FIFOs are full the reads wait for event space and about
       one a cycle is taken, short of the targets of two read hits a cycle
       and of no demand op waiting for event space. At the limit of one
       filled prefetch every two cycles the budget refills exactly at the
       port's rate, so any backlog drains only once fewer prefetches come.
     - medium
     - the specification says that the budget bounds the events
       on average, and states the marked-hit case as a limit beside the
       targets, which stay as the requirements give them. A feedback port of
       two events a cycle, or a first use that is not reported while the
       event FIFO is full, would remove the limit and needs a change of the
       engine's contract.
     - None yet (stimulus: 400 L2-fill prefetches in each of banks 0 and 1,
       filled, then reads of them on port 0 to bank 0 and port 1 to bank 1
       in every cycle)
   * - L2-22
     - The count of a prefetch's events named its fill done and "later" one
       of first use, late merge or "eviction unused". A late merge comes
       before the fill done, the event is called evicted unused, and the
       text did not say that a drop, a fill with an error or an engine
       reset causes fewer events than the budget charges.
     - low
     - the order and the name corrected, and the overcharge
       stated, since the budget charges by the ``fill`` field alone.
     - Specification text
   * - L2-23
     - The bound "never promise the feedback port more than one event a
       cycle beyond the budget's ``EventCredits``" cannot be checked as
       written, and the burst of ``EventCredits - 1`` L2-fill prefetches
       holds only while nothing else holds the port low.
     - low
     - in any ``n`` consecutive cycles the port takes prefetches
       that cause at most ``n + EventCredits - 1`` events, and the budget
       never falls below one credit. The burst is stated for a port that
       nothing else holds low.
     - Specification text, and assertions in the RTL
   * - L2-24
     - ``EventCredits`` below two leaves the port never ready. Only the
       package's comment gave the range, and the configuration table gave
       none.
     - low
     - the configuration table gives 2 or more, and the RTL
       checks it at elaboration.
     - Specification text
   * - L2-25
     - The budget left sentences that were untrue or said twice. The
       overview said that
       the L2 takes one prefetch a cycle. The event FIFO's sizing said the
       margin alone leaves demand ops their space. The ready conditions
       ended one bullet early. The limit of one filled prefetch every two
       cycles was given both as a consequence of the budget and as a target,
       and the testbench document still reads it as "about one every two
       cycles".
     - low
     - up to one prefetch a cycle, the margin together with the
       budget, the list's punctuation, and the limit given once, as the
       target, with the budget paragraph pointing to it. The testbench
       document needs the same change of wording.
     - Specification text
   * - L2-26
     - The meeting cases had no rows for the budget, and neither model's
       list of what it leaves out named the budget.
     - low
     - rows for a burst from a full budget, a budget below two
       credits, an engine reset, a drain or a flush with the budget low, and
       read hits of marked lines on both ports. Both models list the budget,
       and the message model the event margin too, as left out.
     - Specification text
   * - L2-27
     - L2-fill prefetches of consecutive absent lines offered one a cycle
       with a 60-cycle memory, each line read 300 cycles after its prefetch
       was taken, are taken 0.535 a cycle, fill 0.374 a cycle, and 968 of
       3,213 are dropped at the prefetch MSHR limit, whose reads then miss.
       Demand reads wait for event space. The event margin tested only the
       event space of the moment, and a miss reports its fill done a memory
       latency later.
     - high
     - The prefetch port keeps an event budget that gains one credit a
       cycle, the feedback port's rate, and charges each prefetch taken the
       events it can cause.
     - ``l2_prefetch_overload``, ``l2_event_budget``, ``sys_issue_peak``
   * - L2-28
     - 64 marked lines of bank 0 read on port 0 and 64 of bank 1 on port 1,
       each port presenting a read in every cycle, a 60-cycle memory. Every
       read reserves an event entry and each hit of a marked line writes a
       first use, so both event FIFOs fill within about 16 cycles, and the
       reads then wait for space that the feedback port frees one entry a
       cycle for both banks. 128 reads take 101 cycles (1.27 a cycle, 1.40
       in the reduced build) and hits take up to 10 cycles.
     - high
     - A read takes an event entry only while more than two are open, and
       one without an entry defers its first use to the line or its late
       merge to the MSHR. A later read hit holding an entry, or the line's
       eviction, sends it, and the deferred uses counter counts deferrals.
     - ``l2_marked_read_rate``, ``l2_deferred_use_sent``,
       ``l2_deferred_late``, ``l2_deferred_evict``, ``l2_random_uses``,
       ``make model``
   * - L2-29
     - During L2-28's burst a demand fill, needing two event entries, comes
       first at A while every freed entry goes to the next read. Nothing
       issues in its bank for 3 to 4 cycles, so the port's reads wait for
       event space behind it. An install or an aged drop does the same.
     - high
     - Reads leave two entries, the most another op needs, and an op that
       lacks only event entries gives its slot to the request ports' op.
     - ``l2_event_short``
   * - L2-30
     - A read without an entry merges into a prefetch MSHR in the cycle its
       fill issues. At the fill's C the read is in E, and the MSHR fields
       that the visibility table forwarded did not include the deferred late
       merge, so the fill installs the line without it and the use is lost.
     - high
     - The deferred late merge is an MSHR field and is forwarded with the
       kind.
     - Pipeline model (copy without the forwarding fails)
   * - L2-31
     - The event budget text said a prefetch whose fill has an error causes
       only its fill done, but a deferred late merge then follows it.
     - low
     - The text names the late merge. The charge of two still covers it.
     - Specification text
   * - L2-32
     - A sentence on retry entries, placed after the new reservation rule,
       read as if only ops from the ports reserved event entries.
     - low
     - The rule moved after it, and the sentence names the retry entry.
     - Specification text
   * - L2-33
     - A way with a deferred late merge has its prefetched bit set, so
       "marked" read as that bit made a hit send a first use and the
       deferred late merge for one prefetch.
     - medium
     - Only the use state (1, 0) is marked, wherever the specification says
       marked.
     - Specification text, ``a_first_use_marked``
   * - L2-34
     - The two events of one op, the walk, Observations and Resets named
       only evicted unused, first use or marked lines.
     - low
     - Each names the deferred use.
     - Specification text
   * - L2-35
     - The message model's invariant and both models' lists of what they
       leave out did not mention the deferral.
     - low
     - Both models hold the deferred uses, and their sections say so.
     - ``make model``
   * - L2-36
     - The late merges counter counted merges at the read's F, so with a
       deferred late merge still held by a line it differed from the late
       merge events at rest, which the system test compares.
     - medium
     - The counter counts late merge events when the bank writes them, at
       once or deferred.
     - ``l2_deferred_late``, ``l2_deferred_evict``, ``l2_random_uses``
   * - L2-37
     - The engine's contract asked for a first use when the demand hits. A
       deferred use can come much later, in a later epoch.
     - low
     - The contract allows a late report, exactly once, and the feedback
       controller counts it in the epoch of its arrival.
     - Specification text

Aylmer-PF L2 interface specification
====================================

``apf_l2_top`` is the private L2 of one core and the L2 that the Aylmer-PF
engine (``apf_top``) was built to sit beside. It is a 2 MiB, 16-way,
write-back and write-allocate cache in four banks. It is non-blocking, with 16
MSHRs a bank that merge up to four reads each, and it takes one prefetch a
cycle from the engine into a prefetch queue. It sends the engine the
observations and events of the engine's L2 contract. Two request ports and
two response ports face the core's L1, four channels face the memory, and the
registers sit behind an APB4 slave. The L2 also works alone, with the prefetch
port idle and the training and feedback outputs left open.

The block runs in one clock domain (``clk_i``, the L2 clock, 575 MHz on ASAP7)
with one active-low asynchronous reset (``rst_ni``) whose release is
synchronous to ``clk_i``. Addresses are 52-bit physical byte addresses with
64-byte lines, and lines are 46-bit line addresses (address bits 51:6). Every
data path carries a whole line in one beat.

::

   request 0 ─► input queue ─┐                 ┌─► bank 0 ─┐
   request 1 ─► input queue ─┼─► bank of line ─┼─► bank 1 ─┼─► response queues ─► response 0, 1
   prefetch ─► prefetch queue of each bank ────┼─► bank 2 ─┤
                                               └─► bank 3 ─┘
   each bank: tag RAM, state regfile, data RAM, six-stage pipeline, MSHRs,
              write-back entries and data slots, retry queue, fill buffer,
              prefetch queue, event FIFO, response queue

   banks ─► memory arbiter ─► read request, write request ─► memory
   memory ─► read data (to the bank of its ID), write ack ─► banks
   banks ─► observation queue ─► training lanes 0, 1 ─► apf_top
   banks ─► event FIFOs ─► feedback (one event a cycle) ─► apf_top
   APB4 ─► apf_l2_regs (control, flush, status, counters)

Each bank runs one op a cycle through a six-stage pipeline. An op is a demand
read or a write-back from a request port, a prefetch, a fill from memory, or
one of the bank's own ops (an install, a dropped prefetch, a flush walk step).
An op that finds its line busy, or finds no free MSHR, goes into the bank's
retry queue and issues again once what stopped it is gone.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - Clock
   * - ``rst_ni``
     - in
     - 1
     - Asynchronous reset, active low, released synchronously
   * - ``pf_rst_ni``
     - in
     - 1
     - Low while the engine is in reset (same clock)
   * - ``req_valid_i``, ``req_ready_o``
     - in, out
     - 2 x 1
     - Request handshake of ports 0 and 1
   * - ``req_i``
     - in
     - 2 x ``ReqT``
     - Request of ports 0 and 1
   * - ``rsp_valid_o``, ``rsp_ready_i``
     - out, in
     - 2 x 1
     - Response handshake of ports 0 and 1
   * - ``rsp_o``
     - out
     - 2 x ``RspT``
     - Response of ports 0 and 1
   * - ``prefetch_valid_i``, ``prefetch_ready_o``
     - in, out
     - 1, 1
     - Prefetch handshake (the engine's issue port)
   * - ``prefetch_i``
     - in
     - ``PrefetchT``
     - Prefetch request
   * - ``train_o``
     - out
     - 2 x ``TrainT``
     - Training lanes 0 and 1, no handshake
   * - ``feedback_o``
     - out
     - ``FeedbackT``
     - One event a cycle, no handshake
   * - ``mem_read_req_valid_o``, ``mem_read_req_ready_i``
     - out, in
     - 1, 1
     - Memory read request handshake
   * - ``mem_read_req_o``
     - out
     - ``MemReadReqT``
     - Memory read request or LLC prefetch hint
   * - ``mem_write_req_valid_o``, ``mem_write_req_ready_i``
     - out, in
     - 1, 1
     - Memory write request handshake
   * - ``mem_write_req_o``
     - out
     - ``MemWriteReqT``
     - Memory write request
   * - ``mem_read_data_valid_i``, ``mem_read_data_ready_o``
     - in, out
     - 1, 1
     - Memory read data handshake
   * - ``mem_read_data_i``
     - in
     - ``MemReadDataT``
     - Memory read data
   * - ``mem_write_ack_valid_i``
     - in
     - 1
     - Memory write ack, always accepted
   * - ``mem_write_ack_i``
     - in
     - ``MemWriteAckT``
     - Memory write ack
   * - ``psel_i`` ... ``pslverr_o``
     - APB4
     - 12-bit address, 32-bit data
     - Register slave

A transfer happens at a rising edge where valid and ready are both high. A
sender holds valid and its payload stable until the transfer. The L2's ready
signals do not depend on valid or on the payload.

Type parameters
~~~~~~~~~~~~~~~

The structs are type parameters of ``apf_l2_top``, and so is the
configuration (``Cfg``, of type ``l2_cfg_t``). The defaults come from
``apf_l2_pkg``, which takes ``train_lane_t``, ``issue_req_t`` and
``feedback_t`` from ``apf_pkg``. A replacement type must have the same
fields.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
   * - ``ReqT``
     - ``l2_req_t``
   * - ``RspT``
     - ``l2_rsp_t``
   * - ``PrefetchT``
     - ``issue_req_t`` (line, fill, source, conf, as in the engine's
       specification)
   * - ``TrainT``
     - ``train_lane_t``
   * - ``FeedbackT``
     - ``feedback_t``
   * - ``MemReadReqT``
     - ``mem_read_req_t``
   * - ``MemWriteReqT``
     - ``mem_write_req_t``
   * - ``MemReadDataT``
     - ``mem_read_data_t``
   * - ``MemWriteAckT``
     - ``mem_write_ack_t``

Inside the L2 an observation (``l2_obs_t``) is a ``train_lane_t`` and an
event (``l2_event_t``) is a ``feedback_t``.

Request (``l2_req_t``)

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``op``
     - 1
     - 0 read, 1 write-back
   * - ``addr``
     - 52
     - Byte address. A read carries the address of the load that missed in
       the L1, which the training lanes pass on.
   * - ``id``
     - 8
     - Request ID
   * - ``pc``
     - 64
     - PC of the load (read only)
   * - ``large_page``
     - 1
     - The access was translated through a 2 MiB or larger page (read only)
   * - ``data``
     - 512
     - The whole line (write-back only)

Response (``l2_rsp_t``)

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``op``
     - 1
     - 0 read data, 1 write ack
   * - ``id``
     - 8
     - ID of the request
   * - ``data``
     - 512
     - The line (read data without error only, otherwise not specified)
   * - ``error``
     - 1
     - The memory returned the line with an error (read data only)

Memory read request (``mem_read_req_t``)

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``line``
     - 46
     - Line to read
   * - ``id``
     - 6
     - Bank and MSHR (see below). Zero for a hint.
   * - ``kind``
     - 2
     - 0 demand, 1 prefetch, 2 LLC prefetch hint. 3 is not sent.

Memory write request (``mem_write_req_t``)

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``line``
     - 46
     - Line to write
   * - ``id``
     - 6
     - Bank and write-back entry
   * - ``data``
     - 512
     - The whole line

Memory read data (``mem_read_data_t``) carries ``id`` (6), ``data`` (512)
and ``error`` (1). Memory write ack (``mem_write_ack_t``) carries ``id``
(6).

A memory ID is ``bank x 2^E + entry``, where ``E`` is the bit count of the
larger of the MSHR and write-back entry counts of a bank (4 at full size, 2
in the reduced build) and ``entry`` is the MSHR of a read or the write-back
entry of a write.

Configuration
-------------

One struct (``l2_cfg_t`` in ``rtl/apf_l2_pkg.sv``) sizes the whole L2.
``L2FullCfg`` is the full size. A build that defines ``APF_SMALL`` takes
``L2SmallCfg`` in every unit, the same define that reduces the engine.

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
     - Full
     - Reduced
   * - ``Banks``
     - Banks, a power of two
     - 4
     - 2
   * - ``SetsPerBank``
     - Sets of a bank
     - 512
     - 16
   * - ``Ways``
     - Ways of a set
     - 16
     - 4
   * - ``Mshrs``
     - MSHRs a bank
     - 16
     - 4
   * - ``Targets``
     - Read targets of an MSHR
     - 4
     - 2
   * - ``PrefetchLimitReset``
     - Reset value of the prefetch MSHR limit
     - 12
     - 3
   * - ``WbEntries``
     - Write-back entries a bank
     - 16
     - 2
   * - ``WbDataSlots``
     - Write-back data slots a bank
     - 4
     - 1
   * - ``RetryWaiting``
     - Retry entries beyond the reservation window
     - 4
     - 1
   * - ``FillEntries``
     - Fill buffer entries a bank
     - 2
     - 1
   * - ``PrefetchEntries``
     - Prefetch queue entries a bank
     - 4
     - 2
   * - ``RequestEntries``
     - Input queue entries of a request port
     - 2
     - 2
   * - ``EventEntries``
     - Event FIFO entries a bank
     - 16
     - 14
   * - ``EventMargin``
     - Free event entries a prefetch needs
     - 6
     - 4
   * - ``ObsEntries``
     - Observation queue entries
     - 8
     - 4

Two sizes follow from the pipeline (see Reservations): a bank's retry queue
has ``RetryWaiting + 6`` entries (10 and 7) and its response queue
``Targets + 6`` (10 and 8). The full size holds 4 x 512 x 16 = 32,768 lines
of 64 bytes, which is 2 MiB.

Arrays of a bank:

.. list-table::
   :header-rows: 1

   * - Array
     - Full size
     - Storage
     - Use
   * - Tag
     - 512 rows of 16 x (35-bit tag, 2-bit source)
     - One-port SRAM, whole rows
     - Read by every op, written by an install
   * - State
     - 512 rows of 16 valid, 16 dirty, 16 prefetched and 15 replacement
       bits (63 bits)
     - 1R1W regfile with write mask (``fakeregfile_128x64``)
     - Read by every op, written at the end of F
   * - Data
     - 8,192 rows of 512 bits, row = set x Ways + way
     - One-port SRAM
     - Read by a hit, a victim or a walk step, written by a write-back hit
       and an install
   * - MSHRs, write-back entries, retry queue, fill buffer, queues
     - Small
     - Flops
     - Compared by line where the text says so

The reduced build keeps its tag and state arrays in flops, and its data RAM
(64 rows of 512 bits a bank) in two ``fakeram7_64x256`` macros, because the
data RAM alone would be 32,768 flops. Its sizes are meant to let one bank be
laid out below 40,000 cells and to keep formal runs small. No synthesis of
the bank has been run yet, so that aim is unchecked.

Address mapping
---------------

Line ``L`` goes to a bank, a set of that bank and a tag. With ``b`` bank
bits and ``s`` set bits (2 and 9 at full size, 1 and 4 reduced)::

    bank = XOR of the b-bit fields of L[9:0]      # full size: L[1:0] ^ L[3:2] ^ L[5:4] ^ L[7:6] ^ L[9:8]
    set  = L[b+s-1:b]                             # full size: L[10:2]
    tag  = L[45:b+s]                              # full size: L[45:11], 35 bits

The reduced build's bank is the parity of ``L[9:0]``, its set ``L[4:1]`` and
its tag ``L[45:5]`` (41 bits). The set and tag give back every bit of ``L``
but the low ``b``, and those follow from the bank, so the mapping is one to
one and the victim's line is rebuilt from its tag, set and bank. Strides of a
power of two lines up to 256 spread over every bank (a stride of 4, 8 or 16
lines puts one line in four in each bank), and so does a run of consecutive
lines. Strides of 512 lines and more keep one bank.

Contracts
---------

Upstream (the L1)
~~~~~~~~~~~~~~~~~

The L1 must follow these rules, and the testbench checks them.

* IDs are unique among a port's outstanding requests. A request is
  outstanding from its transfer until its response has been transferred.
* The L1 takes responses without waiting for any of its requests to be
  taken.
* A write-back carries a whole dirty line.
* A port never sends a request for a line while its own write-back of that
  line is outstanding, and never sends a write-back of a line while it has a
  read of that line outstanding.
* Reads of one line from both ports, or several from one port, may be
  outstanding together.

The L2 answers every request exactly once, on the port that took it, in any
order. A read returns a whole line that is the value of the line after some
order of the write-backs, never a mix of two. A read sees every write-back
whose write ack was transferred before the read was taken. Between the two
ports the order of a read and a write-back of one line that overlap is free,
so the read returns the line from before or from after that write-back. A
write ack is sent when the line's data is in the L2.

Memory
~~~~~~

The memory returns one read data for each read request and one write ack for
each write request, in any order. It must take write requests and return
write acks without waiting for read data to be taken, because the L2 can hold
read data back until a write-back entry frees. A read that is sent after the
ack of a write of its line must return that write's data. An LLC prefetch
hint gets no read data.

The L2 never has a read and a write of one line outstanding together, nor two
writes of one line, so the memory needs no ordering of its own between lines
or within one. A write is outstanding until its ack and a read until its read
data. Hints are not ordered against writes.

The engine
~~~~~~~~~~

The L2 meets every rule of the section "The L2's contract" of the Aylmer-PF
interface specification:

* It takes a prefetch when ``prefetch_valid_i`` and ``prefetch_ready_o`` are
  high at a rising edge, and reports exactly one fill done for every
  prefetch it takes. A prefetch that is dropped, or finds its line present,
  gets a fill done without victim. A fill that evicts a valid line reports
  that line as the victim.
* It reports late merge when a demand read merges into an MSHR that a
  prefetch allocated, first use when a demand read first hits a line still
  marked as prefetched, and evicted unused when a line still marked as
  prefetched leaves the L2. A late merge clears the mark that the fill would
  set, so a filled prefetch yields at most one of the three. Each carries the
  source recorded with the prefetch.
* It shows a demand read that merges into a prefetch's MSHR, or hits a line
  still marked as prefetched, as a prefetch hit on the training lanes.
* It sends at most one event a cycle and never drops one.
* After an engine reset it holds ``prefetch_ready_o`` low until every
  prefetch taken before the reset has finished and its fill done has been
  discarded (see Resets).

The engine's flush command needs no action from the L2.

Bank pipeline
-------------

Every bank runs one op a cycle through six stages. An op that issues in cycle
``t`` is in stage A in cycle ``t``, R in ``t + 1``, C in ``t + 2``, D in
``t + 3``, E in ``t + 4`` and F in ``t + 5``, and we call cycle ``t`` its
slot.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - A, arbitrate
     - Pick the op of the slot and make its reservations. Present the tag
       RAM and state regfile addresses at the edge that ends A.
   * - R, read
     - Tag row (tag and source of every way) and state row (valid, dirty,
       prefetched, replacement) come out of the arrays.
   * - C, compare
     - Apply forwarding to both rows, compare tags, compare the line with
       the MSHRs, the write-back entries and the retry queue (with
       forwarding), and choose a victim.
   * - D, decide
     - Decide the outcome. Present a data RAM read or write at the edge that
       ends D.
   * - E, data
     - Data RAM output.
   * - F, finish
     - Write the state row at the edge that ends F. Write the response,
       events and observation. Update the MSHRs, write-back entries, retry
       queue and fill buffer at the same edge.

Two updates are made earlier than F. A fill marks its MSHR as filling at the
edge that ends its A, and a retry-queue entry that issues is marked as in
the pipeline at the edge that ends its A (see Visibility).

Arbitration
~~~~~~~~~~~

In each cycle the arbiter of a bank considers these sources in order and
issues the op of the first one that has an op ready:

#. Nothing, when the slot is an install's empty slot (see Slots), and in every
   cycle of the post-reset sweep.
#. The fill buffer: its oldest eligible entry.
#. The retry queue: its oldest eligible entry (see Retry queue).
#. The prefetch queue, when its head has reached the age limit, or at any age
   during a flush: the head as a drop op.
#. The heads of the two request ports' input queues, when they hold a request
   for this bank, round robin between the ports.
#. The prefetch queue: its head as a prefetch op, while the bank's event
   FIFO has at least ``EventMargin`` entries that are neither full nor
   reserved and no flush is in progress.
#. The flush walk, during that phase of a flush, when nothing else runs.

The chosen op issues only when every reservation it needs can be made (see
Reservations). Otherwise nothing issues in that slot, and no source lower in
the list may take the slot. This keeps a fill that needs four response
entries from being passed for ever by reads that need one.

Slots
~~~~~

A read, a write-back, a prefetch, a fill with an error, a drop and a walk
step each take one slot. A write-back hit writes its data at the edge that
ends its D and sets the line dirty at the edge that ends its F.

An install is a fill without an error, or a write-back miss issued again from
the retry queue. It takes two slots. Its own slot ``t`` reads the set's tag
and state rows, chooses the victim in C and registers it at the edge that
ends C (``t + 2``), and reads a dirty victim's data at the edge that ends D
(``t + 3``). The second slot is slot ``t + 3``, which the arbiter leaves
empty: it is the first slot whose tag RAM edge (``t + 3``) comes after the
registered victim choice. At that edge the install writes the tag row, which
is its registered row with the new line's tag and source merged into the
victim way, because the tag macros have no write mask. At the data RAM edge
of the empty slot (``t + 6``) it writes the line's data. Its state row is
written at the end of its own F (``t + 5``) like every other op's.

The arbiter leaves slot ``t + 3`` empty for every install that issued in slot
``t``, also for one that turns out to wait or to hit. Each slot therefore
uses the tag RAM once, at the edge that ends its A, and the data RAM once, at
the edge that ends its D, and no two ops meet on a port. At most three
installs issue in any six consecutive slots.

Visibility
~~~~~~~~~~

Every op sees the effect of every older op of its bank on its set and its
line, as if the older op had finished, with one exception: a free of an MSHR,
a write-back entry, a data slot or a retry entry is seen only from the cycle
after the edge that makes it, and is never forwarded. An op that meets the
line of a fill or an install in the pipeline therefore finds the filling
MSHR or the install's retry entry and retries, and it issues again only after
the install's data is in the data RAM.

The forwarding that gives this rule, for an op in slot ``t``:

.. list-table::
   :header-rows: 1

   * - What
     - Written at
     - The op's own read misses the writes of
     - Forwarded in C from
   * - State row
     - End of F
     - Slots ``t - 5`` to ``t - 1``. A write at the edge of the read (slot
       ``t - 5``) is missed too.
     - The ops in D, E and F, and the two ops that left F in the two cycles
       before
   * - Tag row
     - End of the empty slot's A (``t' + 3`` for an install in slot ``t'``)
     - Installs in slots ``t - 2`` and ``t - 1``
     - The install in D or E, with its registered row
   * - MSHRs, write-back entries, data slots, retry entries (allocation,
       target merge, kind, fill-done debt, blocker)
     - End of F
     - Slots ``t - 3`` to ``t - 1``
     - The ops in D, E and F
   * - Filling mark of an MSHR, in-pipeline mark of a retry entry
     - End of A
     - None
     - Not needed

Forwarding takes, for the op's set, the newest row written by a forwarded
older op in place of the row read, so the result does not depend on what the
regfile returns for a read and a write of one row at the same edge. The
decision of the op in D reaches the Compare of the next op in the same
cycle, and the decision of D counts the MSHRs, write-back entries and data
slots that the ops in E and F take.

An op whose Compare comes after the edge that set a filling mark or an
in-pipeline mark sees it, also when it is older than the op that set it. Such
an op retries where it could have merged, which costs it a slot and changes
nothing else.

A data RAM read always comes after every data write of an older op to the
same row. A write-back hit writes at its own D edge, which is earlier than the
D edge of every younger op. An install writes at ``t + 6``, and every op to
its line that issues before ``t + 4`` meets the filling MSHR or the install's
retry entry, which the install frees at the edge that ends its F
(``t + 5``).

Reservations
~~~~~~~~~~~~

An op reserves at A every queue entry that it may fill, and holds the
reservation until the entry is written or released at the end of its F. The
window of a reservation is the six stages A to F, so a queue that must take
one op a cycle with ``n`` entries waiting has ``n`` entries plus what six ops
can reserve.

.. list-table::
   :header-rows: 1

   * - Op
     - Retry entry
     - Response entries
     - Event entries
   * - Read from a port
     - 1
     - 1
     - 1 (first use or late merge)
   * - Write-back from a port
     - 1
     - 1
     - 0
   * - Read issued again from the retry queue
     - its own
     - 1
     - 1
   * - Write-back or install issued again from the retry queue
     - its own
     - 1
     - 1 (evicted unused)
   * - Prefetch
     - 0
     - 0
     - 1 (fill done)
   * - Fill
     - 0
     - ``Targets``
     - 2 (fill done, evicted unused)
   * - Fill with an error
     - 0
     - ``Targets``
     - 1
   * - Drop
     - 0
     - 0
     - 1
   * - Walk step
     - 0
     - 0
     - 1, and one write-back entry with a data slot

An entry that issues again from the retry queue keeps its entry while it is
in the pipeline, so only ops from the request ports reserve one. The sizes
follow:

* Retry queue: ``RetryWaiting + 6`` entries (10 at full size). With 4
  entries waiting, six new requests can be in the window, so a bank still
  takes one op a cycle.
* Event FIFO: 16 entries, 12 for six ops of two events and 4 more. A
  prefetch needs ``EventMargin`` (6) entries free and unreserved, which
  leaves demand ops their space while prefetch events back up.
* Response queue: ``Targets + 6`` entries (10), so a fill with four targets
  can issue while five ops ahead of it hold one entry each.

Observations need no reservation, because a full observation queue drops
them.

Outcomes
--------

The op's outcome is decided at D from the rows and compares of C. The rows
of each op below are checked in order, and the first that applies decides.

Read of line ``X``:

.. list-table::
   :header-rows: 1

   * - Finds
     - Does
     - Observed as
   * - A write-back entry of ``X``
     - Retry, blocker the write-back entry
     - Miss
   * - A write-back install of ``X`` in the pipeline
     - Retry, blocker the install's retry entry
     - Miss
   * - An MSHR of ``X`` that is filling or holds ``Targets`` targets
     - Retry, blocker the MSHR
     - Prefetch hit if the MSHR is a prefetch MSHR, else miss
   * - An MSHR of ``X`` with a free target
     - Merge as a target. A prefetch MSHR reports late merge, becomes a
       demand MSHR and keeps its fill-done debt.
     - Prefetch hit if the MSHR was a prefetch MSHR, else miss
   * - A hit
     - Respond with the line, touch the way. A line marked as prefetched
       reports first use and loses the mark.
     - Prefetch hit if marked, else hit
   * - A miss and a free MSHR
     - Allocate a demand MSHR with the read as its first target, send a
       demand memory read
     - Miss
   * - A miss and no free MSHR
     - Retry, blocker no free MSHR
     - Miss

A read is observed once, at the F of its first lookup. A read that issues
again from the retry queue is not observed again, but its events are reported
as above.

Write-back of line ``X`` from a port, or issued again after a retry:

.. list-table::
   :header-rows: 1

   * - Finds
     - Does
   * - A write-back entry of ``X``
     - Retry, blocker the write-back entry
   * - A write-back install of ``X`` in the pipeline
     - Retry, blocker the install's retry entry
   * - An MSHR of ``X``
     - Retry, blocker the MSHR, until the fill has installed ``X``
   * - A hit
     - Write the data, set dirty, touch the way, send the write ack. The
       prefetch mark and source stay and no event is reported, because a
       write-back is not a demand use.
   * - A miss
     - Retry as an install, with no blocker

Install (a write-back miss issued again from the retry queue) of ``X``:

.. list-table::
   :header-rows: 1

   * - Finds
     - Does
   * - A write-back entry, another install in the pipeline, or an MSHR of
       ``X``
     - Retry with that blocker, as for a write-back
   * - A hit
     - As a write-back hit. The empty slot goes unused.
   * - A miss, the victim valid and dirty, and no free write-back entry or
       no free data slot
     - Retry, blocker no free write-back entry
   * - A miss
     - Evict the victim (below). Write tag, data and state: valid, dirty, not
       marked, way touched. Send the write ack.

Prefetch of line ``X`` with ``fill`` = 0 (L2):

.. list-table::
   :header-rows: 1

   * - Finds
     - Does
   * - A hit, an MSHR of ``X``, a write-back entry of ``X``, a retry-queue
       entry of ``X`` (waiting or in the pipeline), prefetch MSHRs at the
       prefetch MSHR limit, or no free MSHR
     - Drop, fill done without victim
   * - A miss
     - Allocate a prefetch MSHR that owes a fill done with the prefetch's
       source, send a prefetch memory read

Prefetch of line ``X`` with ``fill`` = 1 (LLC only):

.. list-table::
   :header-rows: 1

   * - Finds
     - Does
   * - A hit, an MSHR of ``X`` or a write-back entry of ``X``
     - Drop, fill done without victim
   * - A miss
     - Put a hint in the bank's hint register for the read request channel,
       or drop it when the register is full. Fill done without victim in
       both cases.

Fill of MSHR ``m`` (read data for line ``X``):

.. list-table::
   :header-rows: 1

   * - Read data
     - Does
   * - With error
     - Install nothing. Every read target gets a response with ``error``
       set. Fill done without victim if ``m`` owes one. Free ``m``.
   * - Without error, the victim valid and dirty, and no free write-back
       entry or no free data slot
     - Wait in the fill buffer, eligible again once a write-back entry and a
       data slot are free. ``m`` stays filling.
   * - Without error
     - Evict the victim (below). Write tag, source, data and state: valid,
       clean, marked when ``m`` is a prefetch MSHR, way touched. Answer every
       read target with the line. Fill done with the evicted line as victim
       (without victim when the way was invalid) if ``m`` owes one. Free
       ``m``.

Drop (a prefetch aged out, or queued when a flush starts): fill done without
victim. The drop does no lookup.

Walk step of one way (flush): if the way is valid, evict it (below), and
clear its valid, dirty and prefetched bits.

Evicting a victim: a dirty victim takes a write-back entry and a data slot,
its data is read at D and the bank sends a memory write of it. A victim
marked as prefetched reports evicted unused with its recorded source. The
victim of an install is the lowest invalid way of the set, and when every way
is valid, the way that the replacement bits give.

Replacement is a tree pseudo-LRU of ``Ways - 1`` bits per set, ``b[1..15]``
at full size in heap order (node ``n`` has children ``2n`` and ``2n + 1``).
The victim is found from ``n = 1`` by taking ``n = 2n + b[n]`` until ``n``
reaches a leaf, which is way ``n - Ways``. Touching way ``w`` walks from leaf
``w + Ways`` to the root and at each parent ``p = n / 2`` sets ``b[p]`` to 1
when ``n`` is the left child and to 0 when it is the right. A read hit, a
write-back hit and an install touch their way. A merge and a dropped
prefetch touch nothing.

The events of one op are written in this order: fill done, then evicted
unused.

Retry queue
-----------

Each bank has a retry queue of ``RetryWaiting + 6`` entries. An op that
retries is written into it at the edge that ends its F, with its whole
request (a write-back keeps its data) and its blocker:

.. list-table::
   :header-rows: 1

   * - Blocker
     - Recorded when
     - The entry is eligible while
   * - MSHR ``m``
     - The line's MSHR is filling or full of targets, or a write-back
       meets it
     - ``m`` is not valid or holds another line
   * - Write-back entry ``w``
     - The line is in a write-back entry
     - ``w`` is not valid or holds another line
   * - Install ``r``
     - The line's write-back install is in the pipeline
     - Retry entry ``r`` is not valid or holds another line
   * - No free MSHR
     - A read miss finds every MSHR taken
     - Some MSHR of the bank is free
   * - No free write-back entry
     - An install's dirty victim finds no write-back entry or data slot
     - A write-back entry and a data slot are free
   * - None
     - A write-back missed and waits to issue as an install
     - Always

Eligibility is a level, tested in every cycle, and never an event. An entry
whose blocker went away before the entry was written is eligible in the
first cycle after it is written, so a wake-up that comes while the op is
still in the pipeline is not lost. An entry is not eligible while it is in the
pipeline.

The arbiter issues the oldest eligible entry, ahead of every new request and
prefetch and behind the fill buffer. An entry keeps its age and its place
when it issues again, and at the end of that op's F it is either freed or
written with the new blocker. Entries of a bank that become eligible
together issue oldest first, and those that meet their blocker again go back
to waiting.

Every blocker goes away without a new request: an MSHR frees when its read
data arrives, a write-back entry when its write ack arrives, and an install
when it finishes. The memory returns both without waiting for the L2, and the
L1 takes responses without waiting, so no set of waiting entries can block
each other for ever.

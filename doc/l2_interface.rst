Aylmer-PF L2 interface specification
====================================

``apf_l2_top`` is the private L2 of one core and the L2 that the Aylmer-PF
engine (``apf_top``) was built to sit beside. It is a 2 MiB, 16-way,
write-back and write-allocate cache in four banks. It is non-blocking, with 16
MSHRs a bank that merge up to four reads each, and it takes up to one
prefetch a cycle from the engine into a prefetch queue. It sends the engine
the observations and events of the engine's L2 contract. Two request ports
and two response ports face the core's L1, four channels face the memory, and
the registers sit behind an APB4 slave. The L2 also works alone, with the prefetch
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
   memory ─► read data (landing slots, then the bank of its ID), write ack ─► banks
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
     - Low while the engine is in reset, asserted and released at rising
       edges of ``clk_i``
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
``L2SmallCfg`` in every unit, the same define that reduces the engine, and
``L2DefaultCfg`` is the one that the build selects.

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
   * - ``LandingEntries``
     - Read data landing slots of the memory arbiter, shared by the banks
     - 8
     - 2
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
   * - ``EventCredits``
     - Event budget of the prefetch port, in events, 2 or more
     - 16
     - 8
   * - ``ObsEntries``
     - Observation queue entries
     - 8
     - 4

Two sizes follow from the pipeline (see Reservations). A bank's retry queue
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
     - 512 rows of 16 valid, 16 dirty, 16 prefetched, 15 replacement and
       16 deferred bits (79 bits)
     - 1R1W regfile with write mask (two columns of
       ``fakeregfile_128x64``)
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

    bank = XOR of the b-bit fields of L[9:0]
    set  = L[b+s-1:b]
    tag  = L[45:b+s]

    # full size
    bank = L[1:0] ^ L[3:2] ^ L[5:4] ^ L[7:6] ^ L[9:8]
    set  = L[10:2]
    tag  = L[45:11]                               # 35 bits

The reduced build's bank is the parity of ``L[9:0]``, its set ``L[4:1]`` and
its tag ``L[45:5]`` (41 bits). The set and tag give back every bit of ``L``
but the low ``b``, and those follow from the bank, so the mapping is one to
one and the victim's line is rebuilt from its tag, set and bank. Strides of a
power of two lines up to 256 spread over every bank (a stride of 4, 8 or 16
lines puts one line in four in each bank), and so does a run of consecutive
lines. A stride of 512 lines uses two banks at full size, and a stride of a
multiple of 1,024 lines keeps one bank.

Requests and responses
----------------------

Each request port has an input queue of ``RequestEntries`` (2) requests.
``req_ready_o`` is high while its queue has a free entry, outside reset, the
post-reset sweep and a flush. The head of the queue goes to the arbiter of
its line's bank, and the requests behind it wait, also when they are for
another bank. A request taken in cycle ``h`` can issue in cycle ``h + 1``.

Each bank has a response queue of ``Targets + 6`` entries, written at the end
of F. Each response port sends one response a cycle, taken round robin from
the banks whose oldest response is for that port. The responses of one bank
leave in the order written, and the order between banks is free. A fill
writes the responses of all its targets at once, and they leave one a cycle.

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
read data back until a write-back entry frees. The memory applies a write
when it takes the write request, and the ack only reports it, so a write taken
before a reset of the L2 is applied although its ack is lost. A read that is
sent after the ack of a write of its line must return that write's data. An
LLC prefetch hint gets no read data.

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
  source recorded with the prefetch. A first use or late merge whose read
  finds no event space is deferred and sent later, never dropped (see
  Events).
* It shows a demand read that merges into a prefetch's MSHR, or hits a line
  still marked as prefetched, as a prefetch hit on the training lanes. A read
  that meets a prefetch's MSHR and retries because the fill has issued or the
  targets are taken is shown as a prefetch hit too (see Observations).
* It sends at most one event a cycle and never drops one.
* After an engine reset it holds ``prefetch_ready_o`` low until every
  prefetch taken before the reset has finished and its fill done has been
  discarded (see Resets).
* It issues no flush command to the engine, because it has no port for one.
  Software writes the engine's flush only while the L2 holds none of the
  engine's prefetches. ``STATUS`` bit 3 shows whether it holds one, so
  software clears prefetch enable, waits for the bit to clear, flushes the
  engine and sets prefetch enable again.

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
       prefetched, replacement, deferred) come out of the arrays.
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

The fill buffer and the retry queue pass over an install of a set whose
install is in R or C (see Slots).

The chosen op issues only when every reservation it needs can be made (see
Reservations). Otherwise nothing issues in that slot, and no source lower in
the list may take the slot. This keeps a fill that needs four response
entries from being passed for ever by reads that need one. The one exception
is an op that lacks only event entries. The request ports' op may then take
the slot in its place, because it takes no event entry while two or fewer are
open, so the op that waits still gets its entries as the feedback port frees
them, and no request waits for event space.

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
empty, because it is the first slot whose tag RAM edge (``t + 3``) comes
after the registered victim choice. At that edge the install writes the tag
row, which is its registered row with the new line's tag and source merged
into the victim way, because the tag macros have no write mask. At the data
RAM edge of the empty slot (``t + 6``) it writes the line's data. Its state
row is written at the end of its own F (``t + 5``) like every other op's.

The arbiter leaves slot ``t + 3`` empty for every install that issued in slot
``t``, also for one that turns out to wait or to hit. Each slot therefore
uses the tag RAM once, at the edge that ends its A, and the data RAM once, at
the edge that ends its D, and no two ops meet on a port. At most three
installs issue in any six consecutive slots.

An install is not eligible in a cycle in which an install of the same set is
in R or C, so two installs of one set issue at least four slots apart. A
later install can then read its victim's data only after every earlier
install of the set has written its own, also when the replacement bits point
back at a way that was just installed, which happens with two ways. The
spacing also keeps two write-back installs of one line from both ports from
finding each other's in-pipeline mark and waiting for each other for ever,
because the older one's Compare then comes before the younger one issues. A
fill with an error is not an install and is not held back.

Visibility
~~~~~~~~~~

Every op sees the effect of every older op of its bank on its set and its
line, as if the older op had finished. The one exception is a free of an
MSHR, a write-back entry, a data slot or a retry entry, which is seen only
from the cycle after the edge that makes it and is never forwarded. An op
that meets the line of a fill or an install in the pipeline therefore finds
the filling MSHR or the install's retry entry and retries, and it issues
again only after the install's data is in the data RAM.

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
       target merge, kind, deferred late merge, fill-done debt, blocker)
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
(``t + 5``). The next install of the set issues at ``t + 4`` or later, so its
victim read at ``t + 7`` or later comes after that write.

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
     - 1 when more than two are open, else 0 (first use or late merge)
   * - Write-back from a port
     - 1
     - 1
     - 0
   * - Read issued again from the retry queue
     - its own
     - 1
     - 1 when more than two are open, else 0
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
     - 2 (fill done, deferred late merge)
   * - Drop
     - 0
     - 0
     - 1
   * - Walk step
     - 0
     - 0
     - 1

An entry that issues again from the retry queue keeps its retry entry while
it is in the pipeline, so only ops from the request ports reserve one.

A read never waits for event space. It reserves an event entry at its A only
when its bank has more than two entries open (neither full nor reserved), and
otherwise issues without one and defers its first use or late merge (see
Events). The two entries that reads leave are the most that any other op
needs, so reads never keep a fill, an install or a drop from its entries.

The sizes follow:

* Retry queue: ``RetryWaiting + 6`` entries (10 at full size). With 4
  entries waiting, six new requests can be in the window, so a bank still
  takes one op a cycle.
* Event FIFO: 16 entries, 12 for six ops of two events and 4 more. A
  prefetch needs ``EventMargin`` (6) entries free and unreserved. With the
  event budget of the prefetch port, this leaves demand ops their space while
  prefetch events back up (see Prefetch queue).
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
       demand MSHR and keeps its fill-done debt. A read that holds no event
       entry defers the late merge to the MSHR.
     - Prefetch hit if the MSHR was a prefetch MSHR, else miss
   * - A hit
     - Respond with the line, touch the way. A line marked as prefetched
       reports first use and loses the mark, and a read that holds no event
       entry defers the first use to the line instead. A read that holds an
       event entry and hits a line with a deferred use sends that use, and
       the line keeps none.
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
     - Evict the victim (below). Write the tag, the data and the state
       (valid, dirty, not marked, no deferred use, way touched). Send the
       write ack. No memory read is sent.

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
       set. Fill done without victim if ``m`` owes one, then the late merge
       if ``m`` holds a deferred one. Free ``m``. A prefetch whose fill has
       an error reports no first use or evicted unused later.
   * - Without error, the victim valid and dirty, and no free write-back
       entry or no free data slot
     - Wait in the fill buffer, eligible again once a write-back entry and a
       data slot are free. ``m`` stays filling. The fill chooses its victim
       again when it issues again.
   * - Without error
     - Evict the victim (below). Write the tag, the source, the data and
       the state (valid, clean, marked when ``m`` is a prefetch MSHR, with a
       deferred late merge when ``m`` holds one, way touched). Answer every read target with the line. Fill done with the
       evicted line as victim (without victim when the way was invalid) if
       ``m`` owes one. Free ``m``.

A drop (a prefetch aged out, or queued when a flush starts) does no lookup
and sends a fill done without victim.

A walk step of one way (flush) evicts the way when it is valid, as below, and
clears its valid, dirty, prefetched and deferred bits. A walk step whose way is valid
and dirty and that finds no free write-back entry or no free data slot at D
changes nothing, and the walk goes back to that step. The steps behind it
that are already in the pipeline finish as they decide and run again when the
walk reaches them, and a way that one of them evicted is then invalid.

A dirty victim takes a write-back entry and a data slot, its data is read at
D, and the bank sends a memory write of it. A victim marked as prefetched
reports evicted unused with its recorded source, and a victim with a deferred
use sends that use instead. The victim of an install is
the lowest invalid way of the set, and when every way is valid, the way that
the replacement bits give.

Replacement is a tree pseudo-LRU of ``Ways - 1`` bits per set, ``b[1..15]``
at full size in heap order (node ``n`` has children ``2n`` and ``2n + 1``).
The victim is found from ``n = 1`` by taking ``n = 2n + b[n]`` until ``n``
reaches a leaf, which is way ``n - Ways``. Touching way ``w`` walks from leaf
``w + Ways`` to the root and at each parent ``p = n / 2`` sets ``b[p]`` to 1
when ``n`` is the left child and to 0 when it is the right. A read hit, a
write-back hit and an install touch their way. A merge and a dropped
prefetch touch nothing.

When one op reports two events, the fill done is written first, then the
victim's event or the deferred late merge.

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
     - Retry entry ``r`` is not valid, holds another line or is the entry
       itself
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

An install frees its retry entry at the edge that ends its F, and an op that
retried on it can be written into that same entry. For example, an install of
``X`` from entry ``r`` issues in slot ``t``, and a read of ``X`` issues in
``t + 1`` and retries on it. The install frees ``r`` at the end of ``t + 5``,
and the read is written at the end of ``t + 6``, possibly into ``r``. An
install blocker that names the waiting entry itself is therefore gone, and the
read issues again and hits.

The arbiter issues the oldest eligible entry, ahead of every new request and
prefetch and behind the fill buffer. The one exception is a slot whose chosen
op lacks only event entries, which the request ports' op takes also when a
retry entry is eligible (see Arbitration). An entry keeps its age and its place
when it issues again, and at the end of that op's F it is either freed or
written with the new blocker. Entries of a bank that become eligible
together issue oldest first, and those that meet their blocker again go back
to waiting.

Every blocker goes away without a new request. An MSHR frees when its fill
finishes, which needs its read data and at most a write-back entry. A
write-back entry frees when its write ack arrives. An install blocker goes
away when the install finishes and frees its entry. An install that goes back
to waiting keeps its entry and its line, so the ops that retried on it stay
blocked until it issues again and finishes, and its own blocker goes away as
described here. The memory returns read data and acks without waiting for the
L2, and the L1 takes responses without waiting, so waiting entries cannot
block each other for ever.

MSHRs
-----

Each bank has ``Mshrs`` MSHRs. An MSHR holds a line, a kind (demand or
prefetch), up to ``Targets`` read targets (port and ID), a filling mark, a
fill-done debt with the prefetch's source and a deferred late merge. A read miss allocates a demand
MSHR with the read as its first target. An L2 prefetch miss allocates a
prefetch MSHR with no target. Later reads of the line merge as targets until
the MSHR holds ``Targets`` of them or its fill issues.

The first demand read that merges into a prefetch MSHR reports late merge
with the MSHR's source, and the MSHR becomes a demand MSHR. Its fill then
installs the line without the prefetch mark, because the late merge was the
line's first use. Later merges report nothing. A read that holds no event
entry defers the late merge to the MSHR instead, and the fill installs the
line with it (see Events).

Prefetch MSHR limit. An L2 prefetch allocates an MSHR only while the bank's
prefetch MSHRs, counted with the allocations and late merges of older ops in
the pipeline, number fewer than the limit (register ``PFLIMIT``, 12 at
reset). A late merge takes its MSHR out of the count. Lowering the limit below
the count revokes nothing.

Fill-done debt. Every MSHR that a prefetch allocated owes exactly one fill
done, with the prefetch's source, from its allocation until its fill writes
the fill done into the event FIFO. A late merge changes the MSHR's kind, never
its debt. A demand MSHR owes none, so a demand fill, with or without an error,
sends no fill done. After an engine reset the debt is discarded instead of
sent (see Resets).

Which free MSHR, write-back entry or data slot an op takes is free. Each MSHR
sends one memory read with its ID and a kind (0 demand, 1 prefetch). The kind
is the one the MSHR has in the first cycle in which its request is presented.
The channel holds its payload stable while valid, so a late merge while the
request waits for the channel does not change the kind sent. The order of the
reads of different MSHRs and banks is free.

The MSHR is marked filling when its fill issues, and from then on a read or
write-back of the line retries. It is freed at the edge that ends the fill's
F, and the freed MSHR is seen from the next cycle.

Write-back entries
------------------

Each bank has ``WbEntries`` write-back entries and ``WbDataSlots`` data
slots. A dirty victim of an install, a fill or a walk step takes an entry and
a data slot at the edge that ends its F, and the slot takes the data that D
read. The entry sends one memory write (line, ID, data). Its data slot is
freed when the memory takes the write, and the entry keeps only the line
until the write ack arrives. Every op compares its line with the entries, so
no read or second write of the line reaches the memory before the ack.

Keeping the line without its data lets 16 writes a bank wait for slow acks
while four data slots turn over at the rate of the write channel. The order of
the writes of different entries and banks is free, one a cycle over the L2.

A dirty victim that finds no free entry or no free data slot, counting the
entries and slots that the ops in E and F take, makes its op wait. A fill
stays in the fill buffer and an install goes back to the retry queue, and both
become eligible when an entry and a slot are free.

Memory channels
---------------

``mem_read_req_o`` carries the MSHRs' reads and the hints. The bank's hint
register holds one LLC hint until the channel takes it. ``mem_write_req_o``
carries the write-back entries' writes.

``mem_read_data_ready_o`` is high while one of the ``LandingEntries`` landing
slots of the memory arbiter is free, outside reset and the post-reset sweep.
It does not depend on the ID. A bank whose fill buffer is full holds back
read data for the other banks only once its own read data takes every slot,
and the channel then waits for that bank's fill buffer.

Read data goes only to the bank named by its ID. A bank takes at most one
read data a cycle into its fill buffer (``FillEntries`` a bank), in a cycle in
which the buffer has a free entry, and it takes its oldest landed read data
first. Read data whose bank has a free entry and none of its own landed goes
straight into the fill buffer in the cycle of its transfer, so its fill waits
only for the transfer. Other read data is written into a free slot and waits there for a
free entry of its bank. An L2 reset empties the slots. An engine reset leaves
them, and their fills go on as usual.

The slots take runs of read data for one bank. A fill buffer entry is held
from its read data to the end of its fill's F, at least six cycles, so a bank
takes at most two read data in seven cycles. From an empty fill buffer and
empty slots, a run of 12 read data for one bank, one a cycle, leaves at least
8 in the slots. It leaves exactly 8, and the channel stays ready through the
run, only when every fill issues in the cycle after its read data and the
lines lie in different sets. A longer run, lines of one set or a fill that
waits for a write-back entry take every slot, and the channel then waits.

Read data waits in the fill buffer for its fill to issue. An entry is eligible
while it is not in the pipeline and does not wait for a write-back entry and
a data slot that are not free. A fill leaves the buffer at the end of its F.
A fill that waits keeps its place, and another entry of the buffer may go
ahead of it.

Write acks are always taken. An ack frees the write-back entry named by its
ID at the edge that ends the cycle of the ack, and the line compare sees the
entry gone from the next cycle.

Read data whose ID names no MSHR that waits for data, and an ack whose ID
names no entry that waits for an ack, break the memory contract. The
testbench flags them, and the L2's behavior after one is not specified.

Prefetch queue
--------------

``prefetch_ready_o`` is high when all of these hold:

* ``rst_ni`` and ``pf_rst_ni`` are high, the post-reset sweep has ended and
  no drain after an engine reset is in progress;
* prefetch enable (``CTRL`` bit 0) is set and no flush is in progress;
* the prefetch queue of every bank has a free entry;
* the event FIFO of every bank has at least ``EventMargin`` entries that are
  neither full nor reserved;
* the event budget holds at least two credits.

A prefetch that is taken goes into the queue of its line's bank
(``PrefetchEntries`` a bank, first in first out). The head issues as a
prefetch op at the lowest priority of the arbiter, while the bank's event
FIFO has ``EventMargin`` entries free and unreserved. An L2 prefetch that
misses becomes a prefetch MSHR and a memory read of kind 1. An LLC-only
prefetch that misses becomes a hint, a memory read request of kind 2 that
fills the LLC and gets no read data. Every prefetch ends with its fill done,
at its F when it is dropped or becomes a hint, and at its fill otherwise.

Age limit. Ages are counted in ticks of 16 cycles from a free-running
counter, as in the engine. A prefetch written into the queue between two
ticks reaches age ``N`` at the ``N``-th tick after its write. A head whose
age has reached the limit (register ``PFAGE``, 16 ticks at reset) issues as
a drop op ahead of the request ports, so a limit of ``N`` acts after between
``16(N - 1) + 1`` and ``16N`` cycles in the queue, plus the wait for a slot.
A drop ends with a fill done without victim. After an engine reset every
queue is emptied and the port waits for the drain (see Resets).

Event budget. The feedback port carries one event a cycle. An L2-fill
prefetch causes at most two events, its fill done and one of late merge,
first use or evicted unused. A late merge that is sent at once comes before
the fill done, and a deferred one, a first use or an evicted unused can come
long after it. An LLC-only prefetch
causes one event, its fill done. A prefetch that is dropped causes only its
fill done, one whose fill has an error its fill done and at most a late
merge, and one removed at an engine reset may
cause none, but the budget charges every prefetch by its ``fill`` field
alone.

The port keeps a budget of at most ``EventCredits`` credits, full after a
reset of the L2. In every cycle the budget gains one credit, loses two when
an L2-fill prefetch is taken and one when an LLC-only prefetch is taken, and
is then limited to ``EventCredits``. The port is ready only in a cycle that
begins with two credits or more, so ready does not depend on the prefetch
offered and the budget never falls below one. In any ``n`` consecutive cycles the
port therefore takes prefetches that cause at most ``n + EventCredits - 1``
events.

The budget gains its credit in every cycle, also during an engine reset, a
drain, a flush and while prefetch enable is clear, and none of these refills
or empties it. Prefetches taken before an engine reset still report their
first use or eviction, so a refill there would let the port promise those
events twice. A cycle in which the port is not ready takes nothing, so the
budget holds two credits or more in the first cycle after any other
condition of ready has held the port low.

Event backpressure. The margin makes the prefetch queue, and then the prefetch
port, wait while the event FIFOs back up, and the budget keeps the events of
the prefetches taken within the feedback port's rate on average. A prefetch
that misses writes its fill done a memory latency after it was taken, so the
margin of the moment alone would let the port take more prefetches than their
fills can report, and the fills would then take the event space of demand
ops. From a full budget, and while nothing else holds the port low, L2-fill
prefetches offered every cycle are taken ``EventCredits - 1`` cycles in a row
and then one every two cycles. This sets the limit on filled prefetches given
in Latency and throughput, 32 bytes a cycle or 18.4 GB/s at 575 MHz, which is
above a core's share of memory bandwidth.

The budget spaces the prefetches taken and not their events. The fill done of
a miss comes when the memory returns the line, and a first use when a demand
read hits the line, so the events of a stretch of cycles can outnumber its
cycles. At the limit the budget gains credits exactly as fast as the port
sends events, so a backlog left by such a stretch drains only once fewer
prefetches are taken. Two read hits of marked lines a cycle make two first
uses a cycle. The reads do not wait for them: a read that finds no event
entry open defers its first use to the line (see Events).

Events
------

Each bank has an event FIFO of ``EventEntries`` entries. An op writes its
events into the space it reserved at the edge that ends its F. The feedback
port sends one event a cycle, from the bank FIFOs that hold one, round robin
among the banks, and ``feedback_o.valid`` is low in a cycle without one. No
event is dropped. The events of one bank leave in the order written, and the
order between banks is free.

Deferred uses. The feedback port carries one event a cycle, and reads of
marked lines can make two first uses a cycle, or more late merges than the
FIFOs hold. A read therefore reserves an event entry at its A only when its
bank's FIFO has more than two that are neither full nor reserved, and
otherwise issues without one (see Reservations). A read without an entry that would report a first use or a late
merge defers it, and the read itself goes on as its outcome says:

* A first use is deferred to the line. The line loses its prefetch mark and
  keeps a deferred first use.
* A late merge is deferred to the MSHR, which becomes a demand MSHR as usual
  and holds the deferred late merge. Its fill installs the line with it, and a
  fill with an error sends it after the fill done.

The state row keeps, for each way, one of four use states in its prefetched
and deferred bits: none (0, 0), marked as prefetched (1, 0), deferred first
use (0, 1) and deferred late merge (1, 1). Only a way in the second state is
marked, wherever this specification speaks of a marked line. A line's
deferred use is sent, with
the line and the source recorded in its tag row and with its own kind, by the
first later read hit of the line that holds an event entry, or when the line
leaves the L2 as the victim of a fill or an install or in a walk step, in the
place of the evicted unused of a marked victim. A read that sends a deferred
use is observed as a hit. A write-back hit leaves the deferred use, as it
leaves a mark. Each deferral is counted once, at the F of its read, in the
deferred uses counter.

A deferred use can come long after its read, and a deferred late merge after
its prefetch's fill done. A flush sends every deferred use, because its walk
evicts every line. An engine reset leaves deferred uses and they are sent as
usual. A reset of the L2 loses them, as it loses the marks.

.. list-table::
   :header-rows: 1

   * - Event
     - ``line``
     - ``source``
     - ``victim_valid``, ``victim_line``
   * - Fill done
     - Line of the prefetch
     - Source of the prefetch
     - Set with the evicted line when a fill of the prefetch's MSHR evicted
       a valid line, else clear
   * - Late merge
     - Line of the MSHR, or of the line with the deferred use
     - Source of the MSHR, or recorded in the tag row
     - Clear
   * - First use
     - Line of the hit, or of the line with the deferred use
     - Source recorded in the tag row
     - Clear
   * - Evicted unused
     - Line of the victim
     - Source recorded in the tag row
     - Clear

Observations
------------

The first lookup of every read writes one observation at the edge that ends
its F: ``valid``, ``pc``, ``addr`` (the request's byte address), ``kind`` (0
hit, 1 miss, 2 prefetch hit, as the outcome tables give) and ``large_page``.
Write-backs, prefetches and reads issued again from the retry queue are not
observed.

A read that retries on a prefetch MSHR that is filling or full is observed as
a prefetch hit. It found the prefetch's MSHR and missed merging only because
the fill had issued or the targets were taken, so we count it with the
merges. The observation stands when the fill then has an error or the line is
evicted before the read issues again. The later lookup of the read is not
observed and reports only the events of its own outcome as the Outcomes
section gives them, for example first use when it hits the marked line and
nothing when it misses.

The observation queue holds ``ObsEntries`` observations. Each cycle it takes
the observations of all banks, bank 0 first, and one that finds it full is
dropped and counted. It sends up to two a cycle on ``train_o``, oldest on lane
0, and lane 1 is valid only when lane 0 is. An observation written at the end
of cycle ``c`` can be on a lane in cycle ``c + 1``. The lanes carry no
handshake, and the L2 sends them whether or not the engine is in reset.

Flush
-----

Writing 1 to ``CMD`` bit 0 starts a flush in the cycle after the write. A
flush writes back every dirty line, invalidates every line and leaves the L2
empty, in this order:

#. ``STATUS`` bit 0 (flush busy) is set. The request ports and the prefetch
   port stop taking transfers. Requests already in the input queues are
   still processed.
#. Every queued prefetch issues as a drop op and ends with its fill done.
#. The flush waits until the post-reset sweep has ended and the input queues,
   the prefetch queues, the pipelines, the retry queues, the fill buffers and
   every MSHR are empty.
#. Each bank walks its sets in order, and in each set its ways in order, one
   walk step a slot. A step evicts a valid way, writing back a dirty line,
   reporting evicted unused for a marked one and sending the deferred use of
   one that holds it, and invalidates it. A step
   issues only while a write-back entry and a data slot are free, and it
   reserves neither. A step that finds none left at D, counting those that
   the ops in E and F take, sends the walk back to itself (see Outcomes).
#. The flush waits until every write-back entry has its write ack.
#. Busy clears, and the ports take transfers again from the next cycle.

Read data and write acks are taken throughout, and responses, events and
observations go on leaving. A flush command while a flush is in progress is
ignored. A full walk takes ``SetsPerBank x Ways`` slots a bank (8,192), more
when the write channel or the event port cannot keep up with the dirty and
marked lines and those with a deferred use.

Post-reset sweep
----------------

The tag and data RAMs are not reset, and the state regfile rows are cleared
by a sweep. In cycles 0 to ``SetsPerBank - 1`` after reset, where cycle 0 is
the first cycle whose closing rising edge sees ``rst_ni`` high, every bank
writes state row ``s`` to zero in cycle ``s`` (every way invalid, clean and
unmarked with no deferred use, replacement bits zero). While the sweep runs no op issues, the
request ports, the prefetch port and the read data channel are not ready, and
``STATUS`` bit 1 is set. They are ready from cycle ``SetsPerBank`` (512, and
16 in the reduced build), and a request presented in that cycle is taken. The
APB slave serves transfers from cycle 0.

Resets
------

Reset of the L2. While ``rst_ni`` is low no port takes a transfer. Every ready
output and every valid output is low, ``PREADY`` is low, and the training
lanes and ``feedback_o`` carry no valid entry. Every control state, queue,
MSHR, write-back entry, retry entry, fill buffer entry, register and counter
returns to its reset value. The arrays are not reset and are qualified by the
sweep.

A reset of the L2 loses every transfer in flight, so the L1's request and
response logic, the memory side and the engine must be in reset in every
cycle in which ``rst_ni`` is low (the integrator combines the resets).
Otherwise the engine would wait for fill dones that never come and the
memory would return data for IDs that no longer exist. The L1 side and the
memory side are never reset alone. Read data or a write ack for a transfer
taken before the L2's reset breaks the memory contract.

Reset of the engine alone. Such a reset is asserted and released at rising
edges of ``clk_i`` and spans at least one of them, and ``pf_rst_ni`` carries
it. An engine reset that asserts between edges or while the clock is stopped
is allowed only together with a reset of the L2. ``pf_rst_ni`` low with
``rst_ni`` high means that the engine is in reset and forgets its prefetches.
Then:

* ``prefetch_ready_o`` is low while ``pf_rst_ni`` is low.
* Every prefetch in a prefetch queue is removed without a fill done. It is
  counted as a dropped prefetch and not as a discarded fill done, because it
  never made one.
* A prefetch or drop op that is in the pipeline in a cycle in which
  ``pf_rst_ni`` is low, at or before its D, is dropped at D. It is counted as
  a dropped prefetch, and its fill done as discarded. An op decided at D
  before the reset finishes as decided, so it allocates its MSHR or sends its
  hint, and its fill done or its MSHR's debt is discarded.
* Every fill done owed by an MSHR or waiting in an event FIFO is discarded
  instead of sent, and counted. No fill done is sent in a cycle in which
  ``pf_rst_ni`` is low, the first one included, and one that would have been
  sent in such a cycle is discarded.
* The drain lasts from the first cycle of the engine's reset until the first
  cycle in which ``pf_rst_ni`` is high, no MSHR owes a discarded fill done and
  no prefetch taken before the reset is in the pipeline. ``STATUS`` bit 2 is
  set during the drain, and ``prefetch_ready_o`` stays low.
* MSHRs of those prefetches fill as usual, and their lines are installed
  marked, or with a deferred late merge, so their later use or eviction is
  reported as usual.

The prefetch port is held through the drain because the engine's contract asks
for it and because the bank relies on it. The message model shows that the
count of fill dones comes out right without the hold, but with it no prefetch
taken after the reset meets one taken before it in a bank, so the bank can
discard by the engine reset and the drain alone, without telling the two
apart in its pipeline, its MSHRs and its event FIFOs.

Reads, write-backs, fills, observations and the other events go on during an
engine reset. A prefetch presented in the first cycle after the engine's
reset ends is taken when the drain has already ended. ``rst_ni`` low
overrides ``pf_rst_ni``.

Registers
---------

The register slave is APB4 with zero wait states and a 4 KiB map of 32-bit
registers, like the engine's. ``PREADY`` is high in every cycle outside reset
and low during reset. A transfer gets ``PSLVERR`` and changes nothing when:

* the address is unmapped, including an address with ``PADDR[1:0]`` not zero
  (read data is zero);
* it writes a read-only register;
* it writes with ``PSTRB`` other than ``4'b1111``;
* it writes a value with any field outside its range (the whole register is
  left unchanged).

``PSTRB`` is ignored on reads and ``PPROT`` is ignored. Reserved bits read as
zero and are ignored on writes. A write whose access phase is in cycle ``t``
updates the register at the edge that ends cycle ``t``, and the L2 uses the
new value from cycle ``t + 1``.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields (bits, reset, range)
   * - 0x000
     - ``ID``
     - RO
     - 31:0 ``0x41504C01``
   * - 0x004
     - ``HWCFG``
     - RO
     - 3:0 banks; 7:4 set bits of a bank; 15:8 ways; 23:16 MSHRs a bank;
       27:24 targets. ``0x04101094`` at full size, ``0x02040442`` reduced.
   * - 0x008
     - ``CTRL``
     - RW
     - 0 prefetch enable (1)
   * - 0x00C
     - ``PFLIMIT``
     - RW
     - 4:0 prefetch MSHR limit (12, 1 to 16; 3, 1 to 4 reduced)
   * - 0x010
     - ``PFAGE``
     - RW
     - 11:0 prefetch queue age limit in ticks of 16 cycles (16, 1 to 4095)
   * - 0x014
     - ``CMD``
     - WO, reads 0
     - 0 flush; 1 clear counters. Each bit acts once, in the cycle after
       the write, when written as 1.
   * - 0x018
     - ``STATUS``
     - RO
     - 0 flush busy; 1 sweep busy; 2 prefetch drain after an engine reset;
       3 prefetch held, set while a prefetch taken at the port has not had
       its fill done sent or discarded

Clearing prefetch enable only lowers ``prefetch_ready_o``. Prefetches already
queued issue as usual.

A ``STATUS`` read returns the state of the cycle of its access phase. Bit 0 is
set from the cycle after the access phase of the flush command, the flush's
first cycle, so every later read sees it until the flush ends. Bit 3 takes a
fill done as sent from the cycle in which it is valid on ``feedback_o``, so
the bit is already clear in the cycle in which the last held prefetch's fill
done is on the port.

Counters
~~~~~~~~

All counters are 32 bits, read-only, saturate at 2^32 - 1 and are cleared by
reset and by the clear-counters command. A counter is exact once the L2 has
been idle (no transfer on any port and nothing in flight) for 16 cycles. A read
during traffic returns a value between the count of 16 cycles before its
access phase and the count at it, and an event within 16 cycles of a clear may
or may not be counted.

.. list-table::
   :header-rows: 1

   * - Offset
     - Counter
     - Counts
   * - 0x100
     - reads
     - Read requests taken at either port
   * - 0x104
     - read hits
     - Reads whose first lookup hit, marked or not
   * - 0x108
     - read misses
     - Reads whose first lookup allocated an MSHR
   * - 0x10C
     - merges
     - Lookups of reads that merged into an MSHR, first or later
   * - 0x110
     - late merges
     - Late merge events, when the bank writes them, at once or deferred
   * - 0x114
     - write-backs
     - Write-back requests taken at either port
   * - 0x118
     - write-back misses
     - Write-backs whose lookup missed and that became an install, once each
   * - 0x11C
     - retries
     - Ops written into the retry queue, each time one is written
   * - 0x120
     - prefetches taken
     - Prefetches taken at the prefetch port
   * - 0x124
     - prefetches dropped
     - Prefetches that ended without a memory read or a hint (at the lookup,
       at the age limit, by a flush, at a full hint register, or removed from
       a queue or dropped in the pipeline at an engine reset)
   * - 0x128
     - prefetch fills
     - Fills without error of MSHRs that a prefetch allocated
   * - 0x12C
     - LLC hints
     - Hints taken by the read request channel
   * - 0x130
     - dirty evictions
     - Memory write requests taken
   * - 0x134
     - memory errors
     - Read data transfers with ``error`` set
   * - 0x138
     - observation drops
     - Observations dropped at a full observation queue
   * - 0x13C
     - prefetch age-outs
     - Prefetches dropped at the age limit
   * - 0x140
     - discarded fill dones
     - Fill dones discarded at an engine reset (see Resets)
   * - 0x144
     - deferred uses
     - First uses and late merges deferred for want of an event entry, each
       once, at the F of its read (see Events)

Latency and throughput
----------------------

These are the L2's targets. The top-level tests that measure them are listed
in the testbench document.

* A read hit that meets no other op is valid on its response port at most 8
  cycles after its request transfer. The pipeline gives 7 (A in the cycle
  after the transfer, F five cycles later, the response in the next cycle).
* Every bank issues one op a cycle. Two read hits a cycle are sustained when
  the two ports' lines fall in different banks, also with four retry entries
  waiting in each bank.
* 64 misses in flight (16 a bank) hide the memory latency. A miss costs its
  bank one slot and its fill two. Its read data waits in a landing slot only
  while its bank's fill buffer is full or older read data of the bank is
  landed, and in the memory while every slot is taken.
* With ``apf_top`` attached, a 60-cycle memory and the engine's kernels, the
  engine's coverage, accuracy and timeliness targets hold as they do against
  the engine testbench's L2 model.
* Up to one filled L2 prefetch every two cycles over the whole L2, with no
  demand op waiting for event space.
* 575 MHz at the slow corner in ``make synth`` at full size, and the reduced
  build through ``make pnr`` with one bank below 40,000 cells.

Where requests meet
-------------------

Ops meet only inside one bank, because a line belongs to one bank. The
outcome tables and the visibility rule decide every case. This table gives
the cases that a test or a model must cover, with what the ports show.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Requests of both ports for one bank in one cycle
     - Round robin between the ports. The other request waits in its input
       queue.
   * - A fill, an eligible retry entry, an aged prefetch, a new request and
       a queued prefetch in one bank in one cycle
     - They issue in that order, one a slot
   * - An op that cannot make its reservations
     - Nothing issues in that slot, and no lower source takes it
   * - Reads of one line from both ports, or from one port, in consecutive
       slots or in one cycle
     - The first hits or allocates an MSHR, and the next merges into it.
       One memory read, every read answered.
   * - A read whose Compare comes in or before the cycle in which its line's
       fill issues, with a free target
     - The read merges and the fill answers it
   * - A read whose Compare comes after its line's fill issued, up to the
       end of the fill's F
     - The read retries and hits when it issues again. No memory read.
   * - A read that meets an MSHR with ``Targets`` targets
     - The read retries until the fill has finished, then hits
   * - A read that retries on a filling or full prefetch MSHR, then the fill
       has an error or the line is evicted before the read issues again
     - The read stays observed as a prefetch hit. Its later lookup misses
       as usual, and it reports no first use.
   * - A read and a write-back of one line from the two ports
     - Order is free: the read returns the whole line from before or from
       after the write-back
   * - Write-backs of one line from both ports
     - Order is free: the line ends with one of the two values, and every
       read returns one whole value
   * - A write-back hit and a fill or install in the same set one to five
       slots later
     - The fill sees the line dirty. A dirty victim is written back, and no
       dirty data is lost.
   * - A write-back and an MSHR of its line
     - The write-back retries until the fill has installed the line, then
       hits
   * - A read or write-back and a write-back entry of its line
     - It retries until the write ack has freed the entry, and a read then
       gets the written data from memory
   * - A write-back miss and a read of the line from the other port
     - Order is free. A read ahead of the install misses, reads memory and
       returns the old line, and the install waits for its fill. A read
       that meets the install in the pipeline retries and returns the new
       line.
   * - A read that retries on an install and is written into the install's
       own retry entry
     - The blocker names the waiting entry itself and counts as gone. The
       read issues again and hits.
   * - A read that retries on an install, and the install goes back to
       waiting
     - The read stays blocked while the waiting install holds its entry and
       issues again once the install has finished
   * - Two installs of one set
     - At least four slots apart. The second sees the first's way as valid
       and, with more than two ways, takes another victim.
   * - An install and the slot three after it
     - The slot is empty. At most three installs issue in six slots.
   * - A prefetch and a demand read of one line
     - Prefetch first: the read late-merges (late merge, prefetch hit) or
       hits the marked line (first use, prefetch hit). Read first: the
       prefetch is dropped with a fill done without victim.
   * - Two prefetches of one line
     - The second is dropped with a fill done
   * - A prefetch and a retry entry of its line
     - The prefetch is dropped with a fill done
   * - A prefetch and a full prefetch MSHR count
     - The prefetch is dropped with a fill done. A late merge of an older op
       in the pipeline counts as done.
   * - An LLC-only prefetch and a present line, an MSHR or a write-back
       entry of it, or a full hint register
     - The prefetch is dropped with a fill done
   * - A fill with an error and merged reads
     - Every target gets an error response, nothing is installed, and a
       fill done without victim is sent only when the MSHR owes one
   * - A late merge and the fill of its MSHR
     - The fill sends the fill done (the MSHR still owes it) and installs
       the line unmarked
   * - A late merge while its MSHR's memory read waits for the channel
     - The read goes out with kind 1 (prefetch), as first presented
   * - A dirty victim and no free write-back entry or data slot
     - A fill waits in the fill buffer, and an install goes back to the
       retry queue, until an entry and a slot are free
   * - Read data of any bank while every landing slot is taken
     - It is not taken and waits in the memory
   * - Landed read data of a bank and new read data of the same bank in
       one cycle, with a free fill buffer entry
     - The landed read data goes into the fill buffer, and the new read
       data lands
   * - New read data that goes straight into one bank's fill buffer while
       another bank takes landed read data
     - Both go in, each into its own bank
   * - Landed read data at an L2 reset, and at an engine reset
     - An L2 reset empties the slots. An engine reset keeps them, and
       their fills go on.
   * - Landed read data with an error
     - It is counted in memory errors at its transfer, and its fill
       answers as a fill with an error
   * - A blocker that goes away before its retry entry is written
     - The entry is eligible in the first cycle after it is written
   * - Several retry entries eligible in one cycle
     - The oldest issues first
   * - Events of several banks in one cycle
     - One leaves a cycle, round robin among the banks. None is dropped.
   * - Two events of one op
     - Fill done first, then the victim's evicted unused or deferred use, or
       the deferred late merge of a fill with an error
   * - Observations of several banks in one cycle
     - Bank 0 first. Those that find the queue full are dropped and counted.
   * - Event space below the margin in a bank
     - The bank's prefetches wait and the prefetch port is not ready.
       Demand ops go on.
   * - L2-fill prefetches offered every cycle from a full event budget,
       with nothing else holding the port
     - ``EventCredits - 1`` are taken in a row, then one every two cycles.
       LLC-only prefetches offered every cycle are taken every cycle.
   * - An event budget below two credits
     - The prefetch port is not ready, whatever prefetch is offered. The
       budget holds two credits again in the next cycle.
   * - An engine reset, a drain or a flush with the event budget low
     - The budget gains a credit a cycle throughout, and a prefetch
       presented in the first cycle after the port's other conditions hold
       again is taken
   * - Read hits of marked lines in two banks, one on each port in every
       cycle
     - Two hits a cycle. A read whose bank has more than two event entries
       open at its A sends its first use, and each other read defers its
       first use to its line and counts it in deferred uses. No read waits
       for event space.
   * - A fill, an install or a drop that lacks event entries, and a request
       at a port of its bank
     - The request issues in its slot and takes no event entry. The op that
       waits issues once two entries (one for an install or a drop) are
       open.
   * - A read hit, holding an event entry, of a line with a deferred use
     - The read sends the deferred use with its kind and is observed as a
       hit. The line has no deferred use left.
   * - A read hit, holding no event entry, of a line with a deferred use
     - The use stays deferred. Nothing is sent or counted.
   * - A late merge without an event entry, then the fill of its MSHR
     - The fill sends the fill done and installs the line unmarked with the
       deferred late merge, which a later read hit holding an entry or the
       line's eviction sends
   * - A deferred late merge and a fill with an error
     - The fill sends the fill done, then the late merge. Nothing is
       installed.
   * - A victim or a walk step of a line with a deferred use
     - The deferred use is sent in place of an evicted unused
   * - A prefetch at the age limit
     - It issues as a drop op ahead of new requests and gets a fill done
   * - A flush command and traffic
     - Requests already taken complete, queued prefetches get fill dones,
       and new transfers wait until busy clears
   * - A flush with a write-back waiting on an unacked entry
     - The write-back installs before the walk, the walk writes it back,
       and no line is valid or dirty after busy clears
   * - A walk step of a dirty way that finds no free write-back entry or
       data slot at D
     - The step changes nothing and the walk goes back to it. Later steps
       run again and find the ways they evicted invalid.
   * - A flush command while a flush is in progress
     - Ignored
   * - A flush command during the post-reset sweep
     - The flush waits for the sweep
   * - An engine reset and prefetches in flight
     - Their fill dones are discarded, their fills install as usual, and the
       prefetch port stays not ready until the drain ends
   * - An engine reset and a prefetch op in the pipeline
     - Reset at or before its D: dropped at D, counted as dropped and as a
       discarded fill done. Decided before the reset: it allocates or sends
       its hint as decided, and its fill done is discarded.
   * - An engine reset and a fill done about to leave on ``feedback_o``
     - No fill done is sent while ``pf_rst_ni`` is low, from its first
       cycle. The fill done is discarded and counted.
   * - An engine reset and queued prefetches
     - Removed without a fill done, counted as dropped and not as discarded
       fill dones
   * - An engine reset and a flush
     - Both go on. Fill dones of prefetches taken before the engine reset
       are discarded.
   * - A register write and its use in one cycle
     - The old value is used
   * - A counter clear and an event within 16 cycles
     - Order is free: the event may or may not be counted
   * - A read and a write of one line at the memory
     - Never outstanding together

Model-checked rules
-------------------

Message model
~~~~~~~~~~~~~

The message model (``dv/murphi/apf_l2_msg.m``, run by ``make model``) checks
the rules of this specification between the agents of one bank. The L1 sends
reads and write-backs on two ports under the upstream contract, the engine
sends L2 and LLC-only prefetches and may be reset alone, and the memory serves
the read request, write request, read data and write ack channels in any order
and may return read data with an error. The model has no event FIFO, so
whether a read holds an event entry is chosen freely, and a first use or late
merge is either sent at once or deferred. The bank has its MSHRs with read
targets, kind, deferred late merge and fill-done debt, ways with their use
state (none, marked, deferred first use or deferred late merge), write-back
entries whose data slot frees when the memory takes the write, the fill
buffer, the retry queue with recorded blockers and oldest-first issue, the
hint register, the prefetch queue with its age limit and drops, and the flush
in its six steps. Each op is one atomic step that follows the outcome tables.

The model starts in one of two setups. With the engine attached, the L1 and
the engine use three lines, and the L1 keeps at most two requests
outstanding. With the prefetch port idle, the L1 keeps up to three requests
outstanding on four lines. It needs four because a dirty victim finds every
write-back entry or data slot taken only when a line is in each way, one in
an entry and one more is filled or installed.

Data is kept per line as the latest value or an older one, and every
write-back carries a value new to its line, which is enough to show a lost or
stale write. Every read carries the set of values it may return: the line's
value when it issued and each value that a write-back made current while the
read was outstanding. A write-back's value becomes current when its hit or
install writes it into the line.

A message that its receiver does not expect stops the model with an error:
read data or a write ack for an ID that waits for none, a response for an ID
with nothing outstanding or of the wrong kind, a read response outside its
allowed values, a fill done for a line with no prefetch taken, a second use
event (late merge, first use or evicted unused) for one prefetch, a late merge
or first use for a prefetch that no read has used yet, a use event of another
kind than the use that was made, two memory reads or writes with one ID, and a
memory read of a line while a write of it is outstanding. The invariants are:

* Every line is in at most one way, MSHR or write-back entry.
* The latest value of every line is in its way, its write-back entry, the
  write that the memory holds or the memory, and a clean line equals memory.
* Every outstanding request is held exactly once, by an MSHR target or a retry
  entry, and every target is a read of its MSHR's line.
* Every prefetch taken is owed exactly once, by the prefetch queue or an MSHR,
  and a discarded debt is owed to nobody.
* Data slots and prefetch MSHRs stay within their counts.
* A line's prefetch mark or deferred use, or its MSHR's mark or deferred late
  merge, is live exactly while the use of its prefetch is unreported, and a
  deferred use has the kind of the use that was made.
* No MSHR holds a mark and a deferred late merge together.
* No memory read and write of one line are outstanding together.

A flush must end with no valid line, the memory holding every line's latest
value and no use unreported. For deadlock, a liveness property requires that
from every reachable state a state with nothing outstanding can be reached (no
request, prefetch, MSHR, write-back entry, retry entry, hint or flush). A
deferred use does not count as outstanding, because only a hit or the line's
eviction sends it.

Cover statements require the run to reach each of these: a deferred first use
sent by a later hit and by an eviction, a deferred late merge sent by a later
hit and by an eviction, and a deferred late merge sent after a fill with an
error. Rumur reports a cover that is never reached as an error, so the run
fails when a change makes one of them unreachable.

.. list-table::
   :header-rows: 1

   * - Size
     - Model
     - Reduced build
   * - Ports, IDs a port
     - 2, 2, at most 3 requests outstanding together without the engine and
       2 with it
     - 2, 256
   * - Requests taken while a use is deferred
     - Up to 1 outstanding while a line holds it, and the 2 of the engine
       setup while an MSHR holds it
     - Not limited by it
   * - Deferred uses
     - On one line at a time
     - On every line
   * - Lines
     - 3 with the engine, 4 without, all in one set of one bank
     - All
   * - Ways
     - 2
     - 4
   * - MSHRs, targets, prefetch MSHR limit
     - 2, 2, 1
     - 4, 2, 3
   * - Write-back entries, data slots
     - 2, 1
     - 2, 1
   * - Fill buffer, retry queue, prefetch queue entries
     - 1, 2, 1
     - 1, 7, 2
   * - Engine prefetches in flight
     - 2, never two of one line, or no engine
     - Up to the engine's cap

The model leaves out:

* The pipeline, meaning slots, the install's empty slot, forwarding, the
  filling and in-pipeline marks inside the window, and the reservations of
  retry and response entries. The pipeline model checks these.
* The event FIFO and its reservations. In both models a read holds an event
  entry or none by free choice.
* The input queues. A read issues when it is taken, which narrows its allowed
  values and makes the check stricter.
* More than one bank, the address mapping, the replacement order (an invalid
  way is taken first and otherwise any way may be the victim) and the timing
  of the age limit (a queued prefetch may age out at any time).
* The contents of events (source, victim) and their order (the fill done ahead
  of the victim's event or a deferred late merge), observations, counters
  (deferred uses among them), registers, the post-reset sweep and the reset of
  the L2.
* The event FIFO, the event margin and the event budget of the prefetch port.
  A read is tried without an event entry only where its line is marked or
  holds a deferred use or its MSHR is a prefetch MSHR, because elsewhere the
  choice changes nothing.
* Deferred uses on two lines at once, and more requests while a use is
  deferred than the size table gives. These bounds keep the run within its
  time limit. Without them the run explored about 2.5 million states and did
  not finish within five minutes.
* A third request outstanding while the engine is attached. In that setup no
  request meets an MSHR whose two targets are taken, and the retry queue
  is full only while no MSHR holds a target. The setup without the engine
  reaches both, but with no prefetch, mark or deferred use. The bound keeps
  the run within its time limit with a margin. With three requests in both
  setups, ``make model`` explored 1,267,798 states in 258 s at a one-minute
  load average of 1.9 to 4.0 on this machine's 8 CPUs.
* A read issued again from the retry queue that meets a mark or a deferred
  use. With the engine attached no fill waits for a write-back entry, a line
  that a waiting read needs cannot be prefetched, and no read waits on a full
  MSHR, because that takes a third request. Such a read is given the choice
  of an event entry, but the run never reaches one that makes or sends a use.
* The order of the retry queue and the fill buffer as a property. No check
  depends on it, and a copy of the model that issues the newest eligible entry
  first also passes.

.. list-table::
   :header-rows: 1

   * - Run
     - States
     - Rules fired
     - Time
   * - ``make model`` (``apf_l2_msg``, rumur 2025.02.02, 2 threads, both setups)
     - 505,723
     - 2,965,529
     - 102 s

The time was taken while other builds ran on the machine, a synthesis among
them, at a one-minute load average of 4.0 to 5.0 on its 8 CPUs. About half of
it is the final liveness proof, which runs on one thread.

The model found no counterexample to the rules of this specification. Copies
of it with one rule removed fail on the sequences below, so each one is a
directed test of the L2 testbench.

.. list-table::
   :header-rows: 1

   * - Test
     - Sequence
     - Expected
   * - ``l2_flush_waiting_install``
     - A write-back of ``X`` misses and waits as an install, then a flush
       starts.
     - The install ends before the walk, the walk writes ``X`` back, and
       after busy clears no line is valid and memory holds the new ``X``.
   * - ``l2_flush_waits_for_acks``
     - A write-back installs ``X`` dirty, then a flush walks it out and its
       write ack is held back.
     - Busy stays set until the ack, and memory then holds the new ``X``.
   * - ``l2_walk_one_data_slot``
     - Two dirty lines in one set of the reduced build (one data slot), then
       a flush, with the write request channel held.
     - The second walk step waits until the memory takes the first write.
   * - ``l2_writeback_meets_mshr``
     - Port 1 reads ``X`` and misses, port 0 writes back ``X`` before the
       read data arrives.
     - The write-back retries until the fill installs ``X`` and then hits.
       The read returns the old line, and ``X`` is in one way.
   * - ``l2_read_meets_wb_entry``
     - Write-backs of more lines than the set has ways, so that dirty ``X``
       is evicted, then a read of ``X`` with the write ack held.
     - No memory read of ``X`` before the ack, and the read returns the
       written line.
   * - ``l2_fill_waits_for_wb_entry``
     - Dirty lines in every way of a set and every data slot held by a write
       that the memory does not take, then a read miss in the set.
     - The fill waits in the fill buffer and a second read of the line
       retries on its MSHR. Once the memory takes the write, the fill
       installs and answers the first read, and the second read hits.
   * - ``l2_install_waits_for_wb_entry``
     - As above, then a write-back miss of one more line.
     - The install goes back to the retry queue and finishes once the memory
       takes the write.
   * - ``l2_retry_wakes_on_fill``
     - Port 1 reads ``X`` and misses, port 0 writes back ``X`` and retries on
       the MSHR, and the read data arrives.
     - The write-back issues again after the fill and hits.
   * - ``l2_prefetch_error_fill``
     - An L2 prefetch of ``X`` misses and the read data has ``error`` set.
     - One fill done without victim and nothing installed.
   * - ``l2_late_merge_cap1``
     - An L2 prefetch of ``X`` misses, a read of ``X`` merges, then the fill.
     - Late merge, one fill done at the fill, ``X`` installed unmarked, and a
       later read hit reports no first use.
   * - ``l2_engine_reset_drain``
     - An L2 prefetch of ``X`` misses, the engine is reset, then the fill.
     - ``X`` is installed marked, its fill done is discarded and counted, and
       nothing reaches the engine.

Copies with a rule of the deferred uses broken fail as well. When an eviction
drops a deferred use, the invariant on the use fails after a prefetch miss of
``X``, a read of ``X`` without an event entry that merges, the fill and a
flush whose walk evicts ``X``, and without that invariant the flush check fails. A fill with
an error that drops its deferred late merge, a fill that installs the line
without it, and a deferred late merge sent as a first use fail too.

Where the specification left a choice, the model takes these:

* The engine never has two prefetches of one line in flight, as its
  in-flight table ensures, and a fill done is matched to its prefetch by line.
* An engine reset lasts one step, so the drain is only the wait for the MSHRs
  that owe a discarded fill done. At this level the count of fill dones comes
  out right without holding the prefetch port during the drain, and the
  specification keeps the hold for the reasons given in Resets.
* A memory read carries the kind its MSHR has at allocation, which is when
  the model presents it.

Pipeline model
~~~~~~~~~~~~~~

``apf_l2_pipe`` is one bank at the six stages above, and each of its rules is
one clock cycle. In each cycle the op in C forms its rows and compares with
the forwarding of the visibility table and takes its outcome, the op in D
reads or writes the data RAM, the op in F writes the state row and the tables,
the arbiter fills the slot, and the environment does one thing. The tag RAM
and the state regfile are read at the edge that ends A and return the row from
before a write at that edge, so any gap in the forwarding shows. The model
holds the three arrays, the MSHRs with their targets, kind, filling mark,
fill-done debt and deferred late merge, the write-back entry, the retry queue
with blockers, in-pipeline marks and reservations, the fill buffer, the
prefetch queue and the input queue of each port. It follows the outcome
tables, the install's empty slot and the spacing of installs.

The state row holds the use state of each way in its prefetched and deferred
bits (none, marked, deferred first use or deferred late merge). It is written
at the end of F and forwarded to C like the rest of the row. An op that writes
the row writes the use state of both ways as it saw them, with its own change,
so an op that missed an older deferral in its forwarding would clear it. A
deferred late merge is written into its MSHR at the end of F and forwarded to
a younger fill's C like the MSHR's kind. A fill of a prefetch MSHR installs
its line marked, and a fill of an MSHR that holds a deferred late merge
installs the line with it. Read hits, late merges, installs and fills with an
error change the use state and send use events as the outcome tables give. A
read whose outcome takes or sends a use may hold an event entry or none, and
the model tries both.

In each cycle the environment does nothing or one of these: a read or a
write-back on either port within the upstream contract, a prefetch of a line
that has none outstanding, read data for an MSHR (with or without an error),
or the write ack of the write-back entry. The memory takes reads and writes
at once.

While a prefetch owes its use, the environment takes no prefetch of another
line and keeps at most two requests and prefetches outstanding. The limits
keep the run within five minutes, which it exceeded with the first limit
alone.

.. list-table::
   :header-rows: 1

   * - Item
     - Size in the model
   * - Sets, ways, lines, data values
     - 1, 2, 3, 2
   * - MSHRs, targets each
     - 2, 2
   * - Write-back entries
     - 1, with its data slot
   * - Retry queue
     - 1 waiting + 6
   * - Fill buffer, prefetch queue, input queue of a port
     - 1 each
   * - Prefetch MSHR limit
     - 1
   * - Outstanding requests and prefetches
     - One request a port, at most three together, of which at most one
       prefetch when there are three. At most two while a prefetch owes its
       use.
   * - Prefetches that owe a use
     - No prefetch of another line is taken while one is owed
   * - Event entry of a read
     - Held or not, both tried, where the read takes or sends a use

The model checks the following:

* Every read returns a value that the upstream contract allows. Each
  write-back carries the value that differs from the line's newest, so a lost
  or reordered write shows with two values.
* No dirty data is lost. With the pipeline and the retry queue empty, every
  line outside an MSHR has its newest value in its way, and in memory as well
  when it is clean or not cached.
* Every line is in at most one way, MSHR or write-back entry, with every
  decided op taken as finished.
* Every request gets exactly one response, on its own port and ID. Every
  prefetch taken gets exactly one fill done, and no other op sends one.
* No prefetch reports two use events, and none reports a use of the wrong
  kind. A ghost for each line holds the use that its prefetch owes. It is set
  to unused when the prefetch allocates its MSHR, to first use or late merge
  at the F of the read that takes the use, and cleared by the use event or by
  a fill with an error. A late merge, first use or evicted unused for a line
  that owes no use, or that owes another one, fails.
* No use is lost. With the pipeline empty, the use that each line owes is
  held by its way (marked, deferred first use or deferred late merge) or by
  its MSHR (prefetch kind or deferred late merge), and nothing holds a use
  that is not owed. A use that a younger op overwrites in the forwarding
  window therefore shows.
* No deadlock. A bank that can neither issue an op nor take read data or a
  write ack has answered every request and sent every fill done.
* The tag RAM is never read and written at one edge, the memory never has a
  read and a write of one line outstanding, no MSHR or write-back entry is
  taken twice, and the retry queue never overflows.

The environment's free timing reaches the review cases L2-1, L2-2 (a
write-back hit and a fill of its set one to five slots apart), L2-3 (read
data in every cycle around the read's compare) and L2-10. Cover properties
make the run fail unless it reaches a read that merges into an MSHR that only
forwarding shows, a late merge, reads that retry on a filling MSHR, on a
write-back install in the pipeline, on a write-back entry and for want of an
MSHR, a write-back that retries on a filling MSHR, a write-back install, an
install whose dirty victim only forwarding shows dirty, a prefetch dropped at
the MSHR limit, a fill with an error and targets, a retry entry written after
its MSHR blocker went away, and an install's tag write in its empty slot.

For deferred uses the covers require a read that defers a first use, a read
that defers a late merge, a read hit of a marked line that only forwarding
shows, a read with an event entry that sends a deferred use that only
forwarding shows, a read without one that keeps such a use, a read that sees
the deferred use of the read in the slot before, a write-back hit that keeps
a use that only forwarding shows, a fill that installs a deferred late merge
that only forwarding shows, a fill with an error that sends a deferred late
merge, an install that evicts a line with a deferred use, and installs whose
row write keeps a deferred use written one, two, three, four and five slots
before.

With two ways, an install in the window of a read never evicts the read's
line, because the read's touch points the replacement bits at the other way.
The hazard in that window is the install's row write, which must keep the
read's deferred use in the way that the install does not take. A write-back
hit ahead of a read changes no use. A read that sees a use only through such a
hit needs three ops of one line in flight, which the limits of the
environment rule out, so that order is not reached.

To show that the checks catch the review cases, we planted each fault, and
some others, in a copy of the model, and every copy fails:

.. list-table::
   :header-rows: 1

   * - Fault planted in the copy
     - Check that fails
   * - MSHR, write-back entry and retry entry changes of older ops not
       forwarded (L2-1)
     - No MSHR taken twice
   * - The dirty bit of the state write at the edge of the read not
       forwarded (L2-2)
     - No dirty data lost
   * - The two state writes that left F not forwarded (L2-2)
     - A line in at most one way or entry
   * - A retry entry woken by the MSHR free, an event, instead of a level
       (L2-3)
     - No deadlock
   * - No empty slot after an install (L2-10)
     - Tag RAM read and written at one edge
   * - Frees forwarded like every other change
     - No dirty data lost
   * - Installs of one set not held four slots apart
     - No deadlock
   * - Fills not held four slots behind an install of the set
     - No dirty data lost
   * - Write-back installs in the pipeline not compared
     - No dirty data lost
   * - The deferred bits of the state row not forwarded, so that C takes
       them from the row read
     - No use lost
   * - A deferred late merge not forwarded to a younger fill's C
     - No use lost

The copy without the forwarded deferred bits fails on a prefetch of ``X``, a
read of ``X`` that late-merges without an event entry, and a write-back miss
of another line. The fill installs ``X`` with the deferred late merge in slot
``t``, and the write-back issues again as an install in ``t + 4`` and takes
the other way. Its row write, formed from the row read and the fill's
forwarded row without the deferred bit, turns the deferred late merge of
``X`` into a mark. The copy without the forwarded deferred late merge fails on a prefetch of ``X``
and a read of ``X`` that late-merges without an event entry, with the fill
issuing two slots after the read. The fill installs ``X`` with no use, and the
late merge is lost.

.. list-table::
   :header-rows: 1

   * - Run
     - States
     - Rules fired
     - Time
   * - ``make model`` (``apf_l2_pipe``)
     - 2,879,353
     - 6,942,879
     - 137 s to check with two threads, at a one-minute load average of
       7.5 to 9.3 on 8 CPUs

What the model leaves out:

* The response queue and the event FIFO. Responses, fill dones and use
  events are checked at F, and a read that takes or sends a use may find an
  event entry open or not at any time. The order of the two events of one op,
  the source of a prefetch (the model knows a prefetch by its line),
  observations and the counters, deferred uses among them, are not modelled.
  With three requests and prefetches at most, the response queue could not
  fill at this size.
* Uses of prefetches of two lines open together, other than from a second
  prefetch taken before the first allocated its MSHR, and new requests or
  prefetches beyond two outstanding while a use is open (see the limits of
  the environment above).
* The valid, dirty and replacement bits are forwarded and written as the
  fields an op changes, and only the use state as the whole row. With correct
  forwarding both give the same rows.
* LLC-only prefetches and the hint register, aged drops, the flush and its
  walk, the post-reset sweep, resets, registers, the event margin of the
  prefetch queue and the event budget of the prefetch port.
* Backpressure of the memory channels, and write-back entries apart from
  data slots.
* A full target list, which needs three reads of one line and so two IDs on
  a port. No free MSHR is reached only with one prefetch MSHR and two reads.
* A dirty victim that finds the write-back entry taken. With two ways this
  needs four lines (the entry's, the victim's, the other way's and the new
  one), so a fill never waits in the fill buffer and an install never retries
  for a write-back entry.
* An op takes its outcome at C, with the older op in D already decided. The
  free MSHRs and write-back entries it counts are those of C, so a free at the
  edge between C and D is seen one cycle late, which can only add a retry.
* The ports take the older request first instead of round robin. The
  environment picks the port of each request freely, so the order in which
  the two ports' requests issue stays free.
* An install is held while any install is in R or C, not only one of its own
  set. The model has one set, so the two rules agree at its size.
* Every write-back issued again from the retry queue is an install, also one
  that retried on an MSHR, a write-back entry or another install, which the
  specification issues again as a write-back. Such an install meets the same
  blockers, acts as a write-back hit when it hits and leaves its empty slot
  unused, so the model only adds empty slots and spacing.
* Livelock. The deadlock check finds a bank that can no longer move. A copy
  of the model with the liveness property that every state can reach an empty
  bank passes as well, but it takes about two and a half times as long as the
  model, which is past the five-minute limit, so the run leaves it out.

We made these decisions where the specification is silent or leaves a
choice:

* An op takes the lowest free MSHR.
* A read's event entry is drawn in the cycle of its C, and only when its
  outcome takes or sends a use. Nothing reads it earlier, so the runs are
  those of a choice made at A.
* The install blocker names the install by its request (port and ID)
  instead of by its retry entry, and is gone once no entry holds that
  request for the line. An entry then never waits on itself, and the blocker
  goes away no later than under the rule of the Retry queue section.
* A response counts as transferred at the end of F, for the rule that a read
  sees every write-back whose ack came before it was taken.

The model found two cases under earlier rules, which forwarded every change
and let installs issue in any slot. The rules above (a free is never
forwarded, installs of one set four slots apart) close both, so the
specification needs no change for them. The testbench must turn each into a
directed test:

.. list-table::
   :header-rows: 1

   * - Test
     - Case, slot by slot
     - Expected
   * - ``l2_wb_meets_fill``
     - A prefetch of X holds an MSHR, and its read data comes back. The fill
       issues in slot ``t``, and a write-back of X is taken in ``t + 1`` and
       issues in ``t + 2``. With the MSHR free forwarded, the write-back hit
       in C (``t + 4``), wrote its data at ``t + 5`` and was acked, and the
       install's data write at ``t + 6`` overwrote it.
     - The write-back retries on the filling MSHR and hits after the fill's
       F. A later read returns the written value.
   * - ``l2_install_spacing``
     - The set is empty. Write-back misses of X0 (port 0) and X2 (port 1)
       wait as installs, and the read data of a prefetch of X1 arrives.
       Without the spacing, X0 installs into way 0 in slot ``t``, X1 into way
       1 in ``t + 1``, and X2 in ``t + 2`` takes way 0 as its dirty victim
       and reads it at ``t + 5``, one edge before X0's data lands at
       ``t + 6``. The write-back entry takes stale data.
     - The installs issue at least four slots apart, and the memory write of
       X0 carries X0's value.

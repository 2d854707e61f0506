Gakyid-TM design notes
======================

These notes describe how the units of Gakyid-TM meet the port behaviour given in the Gakyid-TM
interface specification. They are meant for you when you change a unit. Every unit runs on
``clk_i``, uses the shared types of ``gk_pkg`` and keeps its RAMs behind ``gk_ram_1rw`` and
``gk_ram_1r1w``, which read in one cycle, are not reset, and return X for a read and a write of
one address in one cycle of the 1R1W model. Cycle numbers follow the interface specification, in
which cycle 0 ends with the first rising edge of ``clk_i`` at which ``rst_ni`` is high.

::

    s_axis -> gk_ingress -> row writes -----------------> packet buffer --> gk_egress -> m_axis
                |  ^                                      (even write,        ^   |  credits
                v  |                                       odd read)          |   v releases
             gk_admit <------------- occupancy releases <------------------------+
                |                                                             |
             gk_bufmgr (free list, cell links)                                |
                                                                              |
    descriptor -> gk_reorder <- gk_rtimer                                     |
                     | release queue, in order                                |
                     v                                                        |
                  gk_qmgr <-- dequeue requests -- gk_sched <-- gk_shaper      |
                  (flow lists, active lists)      (class pick, slice tree) ---+ decisions
    APB4 -> gk_csr (shadow set, commit, counters, interrupts) -> all units

Slots and unit latencies
------------------------

gk_bufmgr drives ``wr_slot_o``, which is 1 in cycle 0 and then alternates. Buffer row writes and
link writes from gk_ingress use write slots. Row reads and egress link reads use read slots. A
link read returns its data in the next cycle and a row read in the second cycle after the read
(``BUF_READ_LATENCY`` in ``gk_pkg``). gk_qmgr has its own alternation, with enqueues accepted in
even cycles and dequeue requests in odd cycles.

The port latencies of the interface specification are sums of these unit latencies, and the
units are connected without registers in gk_tm.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Step
     - Latency
   * - Decision beat to admission request (gk_ingress)
     - 6 cycles, 7 for a one-beat packet
   * - Admission request to response (gk_admit, ADM_RSP_LAT)
     - 3 cycles
   * - ``tlast`` to descriptor, packet info and LENGTH release (gk_ingress)
     - 26 cycles, and at least 19 cycles after the decision slot
   * - Descriptor to DUPLICATE or LATE release and drop event (gk_reorder, DROP_LAT)
     - 80 cycles
   * - Descriptor to ``enq_valid_o`` with an empty release queue
     - 10 or 11 cycles
   * - Enqueue to note, dequeue request to response (gk_qmgr)
     - 3 cycles each
   * - Decision made to ``dec_valid_o`` (gk_sched)
     - 2 cycles
   * - Decision transfer to first ``m_axis`` beat (gk_egress, empty FIFOs)
     - 6 or 7 cycles
   * - Last ``m_axis`` beat to release and transmit event (gk_egress)
     - 1 cycle
   * - Last ``m_axis`` beat of a cell to its cell report (gk_egress)
     - 1 cycle
   * - Release presented to the cycle in which a request sees it (gk_admit)
     - 1 cycle

Almost-full contracts
~~~~~~~~~~~~~~~~~~~~~

gk_ingress stops ``s_axis`` one cycle after any almost-full input is high, and the packets
already accepted still produce their outcomes. The units that drive those inputs keep room for
them.

.. list-table::
   :header-rows: 1
   :widths: 22 26 22 30

   * - Signal
     - Level
     - Room kept
     - Ingress needs
   * - ``desc_afull_o`` (gk_reorder)
     - 10 of 24 input entries, or splice FIFO room short
     - 14 descriptors
     - 14 (``tlast`` beats in the 27 cycles up to the rise)
   * - ``rel_afull_o`` (gk_admit)
     - 6 of 32 release entries
     - 24 releases from all sources
     - 14, the rest covers egress and reorder releases
   * - ``drop_afull_o`` (gk_csr)
     - 24 of 64 event entries
     - 39 events from both sources
     - 16, the rest covers reorder drops

gk_egress and gk_reorder never see these signals. Their releases and drop events are bounded by
the packets that gk_ingress let in.

Ingress
-------

gk_ingress takes one beat per cycle and at most one packet start every second cycle. It stages
the first two beats for the parser (``gk_ingress_parse``), which evaluates drop rules 1 to 5 at the
decision beat. Each decided packet then enters an in-order admission queue that issues one entry
every second cycle. A packet with a request waits for ``adm_req_ready_i``, and a packet already
dropped by the parser takes its slot in the queue without a request, so drop events keep packet
order. The answer comes back three cycles after issue. The queue and the wait for the answer are
in ``gk_ingress_adm``. The answer also carries the reordering settings that admission read with
the request, and they are kept by packet until the descriptor is sent.

Beats are staged in a 16-row buffer (two 512-bit RAMs of 16 entries) until their packet is
decided, and the stream stops at 8 rows in use. Rows of admitted packets are written to the packet buffer in write slots
(``gk_ingress_write``). Cells come from a cache of 16 free cells popped ahead of need, and the
stream stops while fewer than four cached cells are spare. Up to 32 packets are tracked between
their first beat and their outcome, and the stream stops at 28. The admission queue has 4
entries. A splice queue of 16 chains and a drop queue of 8 events hold outputs that wait for their
consumer, and the stream stops at two waiting chains or four waiting events. The drop queue,
which takes two events in one cycle, is in ``gk_ingress_drop``.

The outcome of a packet (its descriptor, or the release of a packet that failed after admission)
waits in a queue in packet order and leaves when two timers have run out. One counts 24 cycles
from the stage that sees ``tlast``. The other is a 13-stage delay line behind the admission
answer, so the outcome leaves no earlier than 19 cycles after the decision slot. The second timer
binds only after a late slot, and it keeps the outcome time independent of the rows waiting in
the staging buffer. The assertion ``FinishLate_A`` checks that every staged row of the packet is
written by the time both timers have run out.

Admission (gk_admit)
--------------------

Slice occupancy lives in flops (``gk_admit_occ``) and takes a charge and up to three releases in
one cycle. Releases are registered first, so they count from the next cycle on, which gives the
rule that a request sees releases presented in cycle q − 1 or earlier. The running sum
U = Σ max(occ, R) is updated one cycle after each occupancy change. In the cycle of the change,
the change of max(occ, R) of every changed slice is selected from the signs of occ − R before and
after, and registered, so the update adds at most four registered terms and no slice multiplexer
sits in front of that adder. After a commit, U is recomputed from scratch by
a radix-4 adder tree of three levels over 64 leaves, which is what pauses admission for four
cycles (COMMIT_PAUSE). An assertion compares the running sums with a full recount outside the
pause.

The first stage of a request also reads REORDER_EN and HELD_CAP of the slice and TIMEOUT_TICKS,
and returns them with the answer (``gk_ro_cfg_t``). Admission is the one place where every
arrival-side setting is sampled, so one commit switches admission and reordering at the same
packet, however long the descriptor later waits at the reorder input.

Flow occupancy and cap share one 28-bit word per flow in a 1R1W RAM (``gk_admit_flow``). Every
operation, whether admission, release or cap command, takes one issue slot of a read-modify-write
pipeline, read at issue and written from the last stage. The word read from the RAM misses the
writes still in flight, so the pipeline merges them. The write of the issue cycle replaces the
word, the two operations ahead add their change, and an admission just ahead, which is not yet
decided, is added one stage later.

Releases wait in a 32-entry FIFO (``gk_admit_relq``) and are issued in any cycle without a
request or cap command. Because a release can wait there, the admission check adds every pending
release of its flow by a lookup over the FIFO. The decision therefore does not depend on how long
a release waited, which keeps the response independent of backlog.

Buffer manager (gk_bufmgr)
--------------------------

The packet buffer is one 1RW RAM of NUM_CELLS × 2 rows of 1,024 bits, with the row address
{cell, row bit}. Writes use even cycles and reads odd cycles, so each direction moves 512 bits per
cycle. A read returns its row two cycles later from a register behind the tile rows, because the
select of 1,024-bit rows from all tile rows does not fit in the cycle of the macro read (see RAM
macros).

The buffer is tiled from fakeram7_2048x39, the deepest one-port macro, in 27 columns. That gives
one tile row at the small build, four at the mid build and eight at the default build, so each
bit of the write data reaches one macro pin per tile row. The tiling has about 2% more macro area
than the 256 × 256 tiling it replaced, which took eight tile rows at the small build.

Every macro input is driven from a flip-flop of the wrapper that is clocked on the falling edge
of ``clk_i`` (see Hold at the macros). The row ports of gk_bufmgr (``buf_wr_*``, ``buf_rd_*``)
are therefore sampled at the falling edge in the middle of the slot, and a neighbour must drive
them from the rising edge that starts it. The macros still take the operation at the rising edge
that ends the slot, so the slots and the read latency are the same as with rising-edge inputs.
The enables of the macros are not reset, and gk_bufmgr holds the request low while ``rst_ni`` is
low, which clears them at the first falling edge of a reset.

The link RAM (1R1W, NUM_CELLS × 13 bits at the default build) holds the next cell of every cell.
The free list is a linked list through it, with a head, a tail and a count. A 4-entry prefetch
FIFO in front of the list serves allocation and is refilled at one cell per cycle. Taking a cell
from a list of more than one cell reads its link, so the refill shares the read port with egress
link reads in read slots.

Link writes from gk_ingress and the tail links written by splices share the write port through an
8-entry queue (``gk_bufmgr_linkq``). A pop whose link is still in the queue, or written in the
same cycle, takes the queued value by forwarding. Without this, a pop right after a splice onto a
one-cell list would read a stale link and hand out a live cell twice. A splice is only granted
while the queue has room for two entries, so a link write from gk_ingress in the same cycle always
fits. The three splice ports are served round robin.

Outside synthesis the unit tracks every cell it hands out and asserts that free cells plus cells
handed out equal NUM_CELLS, that no cell is handed out twice and that every spliced chain is made
of handed-out cells.

Reorder engine (gk_reorder, gk_rtimer)
--------------------------------------

Context rows
~~~~~~~~~~~~

Each context has one 1,446-bit row in a 1R1W RAM of NUM_CONTEXTS rows. It holds the synced flag,
E, the held, released and forward maps of 64 bits each, the head cell and cell count of each of
the 64 slots, the hold slice, and the timer state (armed, on the wheel, deadline, and the
TIMEOUT_TICKS of the packet that armed it). Keeping every
held handle in the row lets a classification release up to 64 packets without touching any other
RAM, so classification never waits.

Pipeline
~~~~~~~~

Descriptors wait in a 24-entry input FIFO. One operation is issued every second cycle, an arrival
or a timer event, with arrivals first. A timer event is issued when the input FIFO is empty or
after three arrivals in a row (GUARD), so timeouts cannot starve. The engine reads no register.
REORDER_EN, HELD_CAP and TIMEOUT_TICKS come in the descriptor, as admission read them, and a timer
event uses the timeout kept in the row.

The row is read in the issue cycle and written three cycles later. Two operations issued two
cycles apart would otherwise read the same old row, so the row of the operation issued two cycles
earlier is forwarded in place of the RAM data. The row is read again in the scan cycle, which has
no issue, because the macros do not hold their output. The RAM output or the forwarded row then
still holds it in the decision cycle, and the decision stage reads it from there rather than from
a copy in flip-flops. That second read is skipped when the row is forwarded, so it never meets the
write of that row.

Because the row loops through the scan and decision stages in two cycles, the decision stage
works out every advance that E can take while it picks the action: the end of the held run after
E, the end of the run after the packet, the end of the first held run for a timeout, the number
after a jumping packet and the held run at a jump target. For each it forms the passed slots, the
next E and the span, so the action only selects among them (``gk_reorder_decide``). An advance
below 64 passes one cyclic range of slots that starts at slot E. The range is formed from two
thermometer masks, the slots below E and the slots below E plus the advance, so the maps are
updated in slot order with no per-slot compare and no rotate. A larger advance passes every slot,
and only the released map needs its low range again, to drop numbers that E has left a window
behind.

The per-slice held-cell counter is written in the cycle after the decision stage. The cells that
a classification releases are added there by a tree of adders over the released map. A hold can
take the slot of a packet that it releases, at a jump, so the cell count of the packet's slot is
kept from before the write and used for that slot. The next operation would read the counter in
the cycle of that write, so its held count plus its own cells is formed in its scan stage instead,
with the pending update forwarded when both operations name the same slice. The cap check
therefore sees exactly the count that the counter holds after the previous classification
(assertion ``held_need_forwarded``), and a serial sum is kept as a simulation check of the tree
(``released_sum_matches``).

DUPLICATE and LATE packets are delayed to exactly 80 cycles after their descriptor arrived, so
their admission release has a fixed time whatever the input backlog. The latest classification of
such a packet is 78 cycles after arrival, which is asserted (``drop_in_time``). Their chains
enter a 64-entry splice FIFO, and their drop events a 64-entry drop FIFO ahead of the fixed
delay. ``desc_afull_o`` also rises when the splice FIFO could not take a chain for every
descriptor in flight.

Release queue
~~~~~~~~~~~~~

Each classification that frees packets writes one job carrying copies of the handles, so a later
write to the row cannot change it. A job passes three register stages (ordering from E, counting
the gaps, compaction), and is then rotated to the write pointer and written in one cycle
(``gk_reorder_relq``). Both rotations are shifters of six levels. The gaps below every entry are counted by the same kind of prefix
network over the empty slots, with its first three levels in the ordering stage. The queue holds one
handle per cell of the build, so it cannot overflow and jobs never wait. The output gives one
handle per ``enq_ready_i`` handshake, in job order.

The handles are stored in 16 banks of NUM_CELLS / 64 rows, each row holding four consecutive
handles (52 bits at the default build), so handle n sits in bank (n / 4) mod 16 at row n / 64.
The banks are ``gk_ram_1r1w`` instances of one array of NUM_CELLS handles, which at every build is
above the flip-flop limit at every shipped build, so each bank is one fakeregfile macro (128 × 64 at the default build,
64 × 64 at the mid build and 32 × 46 at the small build). A job of up to 64 handles completes at
most 16 rows, one in each bank. Because the macros have no write mask, the row at the write
pointer is never written while it is partly filled. Its handles are kept in a tail copy of one
row in flip-flops, merged into the row when a later job fills it, and read from there while the
row is unfilled. The read of the next handle is issued one cycle before it enters the two-entry
output buffer, and the macro's read delay (218 ps at the slow corner) falls in that cycle. A read
and a write of one bank row in one cycle cannot happen, because the queue never holds more than
NUM_CELLS handles (assertion ``relq_read_meets_write``).

Hole timer
~~~~~~~~~~

gk_rtimer counts ticks of 256 × TICK_FACTOR cycles in a 7-bit tick number, and keeps a wheel of
64 buckets, each a linked list of contexts through a NUM_CONTEXTS-entry link RAM. Its first
256-cycle period starts in the cycle before ``run_i`` first rises. gk_tm drives ``run_i`` from
the ``open_o`` output of gk_ingress, a flip-flop that rises with ``s_axis_tready_o``, so the
first period starts in the cycle before ``s_axis_tready_o`` first rises, as the interface
specification gives (Reordering, Timing), and tick edges can be placed from the port. The mark
leaves gk_ingress from a flip-flop because the ready decision behind it takes most of the cycle.
At the small and mid builds the first period starts four cycles after INIT_DONE, because the
ingress waits for room in the admission and descriptor queues. The reorder unit bench runs the
wheel that serves gk_reorder from the unit's ``init_done_o``, and beside it a second gk_rtimer
that takes contexts only from the bench, with TICK_FACTOR 1 and a run mark four cycles later, as
the stream opens after INIT_DONE in gk_tm. Each wheel gets its mark one cycle late, as in gk_tm,
so its periods start with the mark. In every cycle the bench compares ``now_tick_o`` of the first
wheel with a model of the Hole timeout rules, through the TICK_FACTOR changes of its cases, and
that of the second wheel with t0 + 256 × k from the Timing table. The case "first tick periods
from the run start" fails on any mismatch and checks that ticks 1 to 3 of the second wheel start
exactly 256, 512 and 768 cycles after its run mark rose. The second wheel leaves the timing of every other
case unchanged, so the sweep of the case "64 ahead at the timeout" still meets its context's
timeout. A context is on the wheel at most once. Arming sets the deadline tick + TIMEOUT_TICKS + 1
and appends the context to bucket deadline mod 64 if it is not on the wheel.

At every tick edge the list in the new tick's bucket, with a context inserted into that bucket in
the same cycle, leaves the wheel for a queue of due lists. Each queue entry keeps the head and tail
of its list, so an insert into that bucket index after the edge starts a new list, due 64 ticks
later, and no context joins a list that is queued ahead of later ones (assertion
``rtimer_edge_taken``). The first cycle of a tick is the exception. gk_reorder reads the tick one
cycle before its insert lands, so an insert into the running tick's bucket in that cycle was armed
in the tick before and is due now. Assertions in gk_reorder (``timer_insert_deadline`` and
``timer_insert_next_cycle``) check that latency and that every deadline lies 1 to 64 ticks after
the tick it was read from. It is appended to the list queued at the edge
(``rtimer_append_last``), or queued alone if the bucket was empty. Such an insert comes from an
arming or a re-arm after a timeout with TIMEOUT_TICKS 0, or from a timer event that puts a context
back for the next tick, decided in the last cycle of a tick. Any later insert into the running
tick's bucket is for 64 ticks ahead and stays on the wheel. The unit case "arming for 64 ticks
ahead across a tick edge" arms with TIMEOUT_TICKS 63 close to tick edges and checks each timeout.

The oldest queued list becomes the due list once that list is empty, by copying its head and tail
registers, and a late insert into it in the same cycle goes along. A join never writes the link
RAM, so back-to-back timer events and inserts cannot hold it back. The link RAM sees at most one
read (the next due context) and one write (an insert) per cycle, and a join costs no issue slot, so
timer events still follow each other every second cycle across list ends. Due contexts are issued
as timer events in list order. A queued list waits only for the entries ahead of it, at most
NUM_CONTEXTS − 1 events of at most 8 cycles each, which is NUM_CONTEXTS / 32 ticks of 256 cycles.
The queue is therefore NUM_CONTEXTS / 32 + 2 entries deep, rounded up to a power of two and at most
64. That gives 4 entries at the small build, 16 at the mid build and 64 at the default build.
``rtimer_queue_overflow`` checks that the queue never overflows, and ``rtimer_join_missed`` that
no tick comes round to a list that is still queued, whose deadlines would then read as 64 ticks
ahead. Cancellation is lazy. A timer event finds a context that is no longer armed and takes it off
the wheel, or finds a later deadline and puts it back in that bucket. The link RAM is always
written before it is read, so it needs no sweep, and ``rtimer_link_collide`` checks that a read and
a write never meet on one address.

A timer event is issued at most 8 + 8n cycles after the first cycle of its tick, where n counts
the entries ahead of it that were not issued by then. A list queued at the tick edge joins in
that first cycle if the due list is empty, its head is valid in the next cycle, an issue slot
comes within two cycles of the join, and the guard lets at most three arrivals go first. Each
entry ahead adds at most 8 cycles in the same way. TIMEOUT_SKIP follows the issue by 3 cycles,
which gives the bound in the interface specification (Reordering, Timing). The reorder unit
bench reaches that bound exactly while its input FIFO stays busy (case "timer events between
arrivals"). The case "insert into a queued bucket ahead of a waiting one" checks it while the
timeouts in the tick of a waiting context arm their contexts again for 63 ticks ahead, which is
the index of a list still queued ahead of it. The contexts of the small build drain before that
tick, so the case "insert into a queued bucket on the open wheel" places the same pattern on the
bench's second wheel, with its timer events held back by the bench.

Model checking and proof
~~~~~~~~~~~~~~~~~~~~~~~~

Two Murphi models are run by ``make model`` with rumur, outside CI. Both use two contexts and
3-bit sequence numbers with a 2-slot window, because the 4-slot, 4-bit version ran past five
minutes.

.. list-table::
   :header-rows: 1
   :widths: 18 62 20

   * - Model
     - Scope
     - Result
   * - ``reorder_msg.m``
     - Arrivals with duplicates, late and unnumbered packets, jumps, held-cap advances, one
       enable toggle, timer events at any time, release jobs and enqueues, four packets. An
       unexpected message is an error.
     - 3,938,864 states, no error, 107 s
   * - ``reorder_pipe.m``
     - The pipeline cycle by cycle: issue every second cycle with arrivals first and the timer
       guard, row read at issue, forwarding from the operation one slot ahead, row and counter
       write three cycles after issue, compared with sequential classification. Four arrivals
       and two timer events.
     - 2,923,442 states, no error, 106 s

The models leave out handle and cell values, the release queue banks, the slice of each packet
and the exact tick arithmetic (a timer event may occur at any time). They check that slot E is
never held, that an unsynced context holds nothing, that a context holding packets is armed and on
the wheel, that held cells stay within the cap, that a watched number is released at most once
while it is behind E, that every packet is delivered or dropped, and that the pipeline matches
the sequential result without reading and writing one row in one cycle.

The models settled three points, each now a directed case in ``make unit-reorder``:

* Two releases can be exactly 2^15 apart when E jumps by nearly half the number space and a
  timeout then releases the held packet. Order is therefore checked against the progress of E,
  which moves by at most 2^15 per operation, not against the distance between released numbers.
* Without forwarding, a sync followed by a duplicate of it, or by a jump, on one context read the
  same old row.
* The held-cell counter must be updated before the next cap check, which fixed its write cycle.

``formal/reorder/reorder.sby`` proves at the small build, as a bounded check of depth 8, that slot E
is never held while synced, that an unsynced context holds nothing, that E moves by at most 2^15
per operation, that only held numbers are released, that every in-order release lies in the range
E passed, that the released numbers are exactly the held ones among the first ``released_span_o``
positions of the window, and that a watched number is released at most once while it is behind E.

The window is 64 at every shipped build. For proofs of the whole engine you can shrink it with
``+define+GK_WINDOW=<n>`` (a power of two of at least 4, below NUM_CELLS). A proof that does so
states the window it used.

Queue manager (gk_qmgr)
-----------------------

gk_qmgr keeps one packet list per flow and one active list of flows per slice and class. A packet
is named by its head cell. The flow table row (68 bits) holds the empty flag, head and tail packet,
head length, deficit and bound slice and class. The flow-next RAM links the flows of each active
list, the packet-info RAM (56 bits per cell) holds what gk_ingress wrote for each head cell, and
the packet-link RAM (27 bits per cell) holds the next packet of a flow and its length. The 512
active-list heads and tails are in flops.

Enqueues and dequeues share one read-modify-write pipeline in alternate slots, with lookup, row,
update and write stages. A dequeue looks up the head flow of the named list, reads the flow row
and its list successor, charges the head packet, reads the removed packet's info and link, and
updates the active list in one cycle. The rows of operations in flight are forwarded over the RAM
data, latest last, so any mix of operations on one flow or list behaves as if each finished
before the next. One case is split across two cycles to keep the timing. A dequeue in the update
stage has not read its next packet yet, so an enqueue behind it takes the empty flag, tail and
binding at once and the head, head length and deficit one cycle later.

The note of an enqueue reports the bound slice and class, so gk_sched counts each packet in the
list that will return it. The response of a dequeue carries the packet's own info, which egress,
admission and counters use.

Scheduler (gk_sched, gk_shaper)
-------------------------------

Class pickers and requests
~~~~~~~~~~~~~~~~~~~~~~~~~~

gk_sched keeps a packet count per slice and class from the enqueue notes, so a request never names
an empty class. Each slice has a class picker (``gk_sched_class``) and a head FIFO of 10 packets
(see Head FIFO storage). A slice may request while its FIFO count plus its requests in flight is below
the FIFO depth. Among those, the slices with the fewest packets held or in flight are served first,
round robin among equals, and a slice is never granted in two consecutive cycles (``gk_sched_req``).
The grant is found without a search: a slice is urgent when no requesting slice holds fewer packets
(one OR over the slices per fill level), and the first urgent slice above the last grant, or else
the first urgent slice, is taken by a prefix OR. Up to 16 requests are in flight, and the bound
slice and class of each response come from a 16-entry tag FIFO. The weight and committed costs of a
returned packet are multiplied in two stages on its way into the head FIFO, as two half products
(14 × 11 bits for the weight cost, 14 × 12 bits for the committed cost) and then their sum.
The class picker counts a pick one cycle after its grant, from registered slice and class, which
keeps the grant out of the class counters. That is safe because a slice is never granted in two
consecutive cycles.

The head FIFOs only fill while decisions are slower than requests. gk_qmgr serves one request
every two cycles, the same as the decision rate, so while the egress keeps up each FIFO holds
about one packet and the loop serves slices in the order their heads arrive. Weighted sharing is
exact once the egress limits the decision rate.

Head FIFO storage
~~~~~~~~~~~~~~~~~

The head FIFOs of all slices are one module (``gk_sched_head``). Each slice keeps its head and
the three entries after it in flops (``gk_sched_front``). Their lengths sit in four slots used
as a ring, and their costs are kept by place, under the set in force and under the set being
recomputed. Only what the leaves read in parallel, and what a slice that wins every decision
needs two cycles later, carries costs:

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - Place
     - Costs kept, each under both sets
     - Bits per slice
   * - Head
     - Weight and committed
     - 14 + 146
   * - Next
     - Weight and committed
     - 14 + 146
   * - Third
     - Weight and committed
     - 14 + 146
   * - Fourth
     - None
     - 14

Every descriptor is also written to a descriptor RAM, and every length to a length RAM, both
1R1W RAMs behind ``gk_ram_1r1w`` with one row per slice and FIFO slot (NUM_SLICES × 10 rows).
The RAMs hold no costs.

A push goes straight into the front when no entry of its slice waits in the RAM and the front
has a free slot. Otherwise it waits in the RAM and is refilled from there. A refill read reserves
the next front slot of its slice and is written into that slot when it lands, so a push that
arrives while a refill is in flight takes the slot behind it and the entries stay in order. A
slice needs a refill while its taken and reserved front slots are fewer than four and fewer than
its entries. One length is read per cycle. The slice that won the decision of the previous cycle
goes first, and the lowest slice number is taken otherwise. A refill passes through these stages:

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Cycle
     - Step
   * - r
     - The slice is picked and its length RAM row is read
   * - r + 1
     - The length is registered
   * - r + 2
     - The length is multiplied with the set in force and with the set being recomputed
   * - r + 3
     - The halves are added and the entry is written into the front, which shows it in r + 4

A slice that wins every decision pops in cycles t, t + 2 and t + 4. The read in t + 1 is shown in
t + 5, the first cycle of the decision that needs it as the next packet, so the decision rate
holds with no margin. Assertion ``front_keep_a`` checks that a slice with two or more entries
always has a next packet in its front.

The places are fixed: the head, the next and the third packet each have their own cost pair, and
a pop shifts every pair up by one place. A write names the FIFO slot of its packet, which does not
move, and is applied to the place that holds that slot before the pop of its cycle. The pop then
shifts the result, so a write for a slot that the same cycle pops leaves with it and a write for
the fourth slot reaches the third place exactly when the slice pops. The pop comes late from the
selection tree and only selects between two neighbouring places. No front forms both outcomes of a
pop. Each place takes, in this order:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Source
     - Written
   * - Refill landing
     - Both costs of the slot it lands in
   * - Push
     - Both costs of the slot behind the last entry
   * - Recompute walk
     - The second cost of a slot that still holds the length it read
   * - Raised costs
     - Both costs of the third place
   * - Switch
     - The second cost copied into the first, in every place

The walk delivers its costs by slot, and ``gk_sched_head`` turns them into places once, by the
read slot of the swept slice, before they reach the fronts. A push and a refill can land in the
same cycle in different slices, or in different slots of one slice, so both keep their own port.
Sharing one costing lane between them, with refills first, would delay some pushes by a cycle and
move decisions.

The packet that a pop moves up to the third place is costed again by one pipeline shared by all
slices, because only one slice pops per decision:

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Cycle
     - Step
   * - t
     - The slice pops. The next place takes the costs of the third.
   * - t + 1
     - The new third packet's length is multiplied for its weight and committed costs, with the
       set in force and the set being recomputed
   * - t + 2
     - The halves are added and written into the third place, which a pop in t + 2 moves up to the
       next

The third packet's costs are first read when it is the next, in t + 3 at the earliest. The third
place keeps its costs, because the leaf of a slice that wins in t reads the new next packet's
costs in t + 1, one cycle too early for the shared pipeline. Costing it there instead would need
four multipliers per slice.

A write that lands in the switch cycle stores its costs under the recomputed set in both fields,
as every other write does.

Each slice also keeps the descriptor of its head in a register, without its length, which is the
front's and is put back on the outputs. The register keeps the decided packet in the cycle after a
pop, which is where the output FIFO and the ahead count read it, and the length of that packet is
then read from the front slot it has just left. No arrival writes that slot in the pop cycle,
because it is taken until the pop. In the cycle after the pop the descriptor of the new head is
read from the descriptor RAM, and it is loaded one cycle later. A push into an empty FIFO loads the
register directly. The ``head`` output to the leaves therefore carries the new head's length at
once and the rest of its descriptor from the second cycle after the pop. The leaves read only the
length.

The register holds the packet's own slice, which goes with the decision to gk_egress. A packet
that joined a flow bound to another slice waits in the FIFO of the binding slice, so its own slice
can differ from the FIFO index. The FIFO index is used only for scheduling (tiers, buckets, class
caps and WF2Q+ state). gk_egress takes the slice of the decision for ``tuser``, the admission
release and the transmit counters, as the interface specification requires (Queues).

A read never meets a write on one row, because a push writes the slot behind the last entry of
its slice and every read is of a slot in front of it. The FIFO checks are:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Check
   * - ``head_overflow_a``, ``head_underflow_a``
     - No push into a full FIFO and no pop of an empty one
   * - ``front_overflow_a``, ``front_underflow_a``
     - The same for the four front slots of a slice
   * - ``land_taken_a``, ``push_on_land_a``
     - A refill never lands in a slot that holds an entry or that a push takes in the same cycle
   * - ``head_agree_a``, ``next_agree_a``, ``third_agree_a``
     - Both cost fields of the head, next and third places agree while no recompute is pending,
       for the next and third places outside the two cycles after a pop (simulation only)
   * - ``raise_after_pop_a``
     - Costs of packets that moved up arrive in the second cycle after the pop
   * - ``desc_read_back_a``, ``len_read_back_a``
     - Every RAM read returns what was pushed into that row (simulation only)
   * - ``desc_len_a``, ``desc_slice_a``
     - A whole copy of the head descriptor agrees with the front length and the stored slice from
       the second cycle after a pop (simulation only)
   * - ``popped_whole_a``
     - The decided packet equals the whole copy in the cycle after its pop (simulation only)
   * - ``desc_collide_a``, ``len_collide_a``
     - No read and write of one RAM row in the same cycle

Selection loop
~~~~~~~~~~~~~~

A decision takes two cycles, and the two cycles alternate between compare and update. Each leaf
(``gk_sched_leaf``) keeps S, F, D and its key, with the next values precomputed so that an update
is a select. The tree compares a 40-bit key, which is the 39-bit D + committed cost of the head
shifted up by one bit, or the 40-bit F, behind a tier bit that is 0 for committed. A 40-bit
modular compare of two such keys is the 39-bit compare of two committed keys or the 40-bit compare
of two F values, so one comparator serves both tiers.

1. In the first cycle each group of 8 slices finds its minimum key and its minimum (S, F) among
   the excess slices by all-pairs comparison (``gk_sched_argmin``).
2. In the second cycle the 8 group winners are compared all-pairs, the minimum-S fallback is
   selected when no excess slice is eligible, and the winner's leaf is updated.
3. V advances by the link cost of an excess decision in the first cycle of the decision after the
   next one, clamped to [min S, min S + C] and never below its old value. Every leaf raises S to
   the new V − C in the same cycle, and a leaf that took no part in the decision raises S to the
   new V (see V update).

A leaf decides its eligibility for the next decision in the second cycle of a decision, from V as
it is then. V of the two decisions before is still being formed, so eligibility in decision k
uses V after decision k − 3, and the minimum-S fallback keeps the loop busy when no slice is
eligible. A leaf retires S to V only while its slice is not pending and it has no head or its
head is loading. A pending slice, and so a slice that holds a head in the committed tier, keeps
its S apart from the raise.

A committed win adds the cost to D, or to now + LEAD when D leads by more, where LEAD is
9,216 × COMMIT_INV_RATE of the slice. ``gk_sched`` registers now + LEAD per slice in every cycle
from the inverse in force (9,216 is 2^13 + 2^10, so the product is two shifted copies), so the
leaf makes one compare in the first cycle and selects between two sums precomputed there. The
committed cost is 14 × 24 bits, split into two 14 × 12 products a register apart from their sum
like the weight cost, and kept to 37 bits because the registers refuse a COMMIT_INV_RATE above
2^23.

A decision is started only when the 2-entry output FIFO will have room for it and fewer than
``AHEAD_LIMIT_CELLS`` (32) cells are decided ahead of the link. ``ahead_q`` adds the cells of each
decision in the cycle after it and takes off the cells that the egress reports on
``sent_valid_i`` and ``sent_cells_i``. gk_egress reports one cell in the cycle after the last beat
of each 256-byte cell is accepted on ``m_axis``, so gk_tm ties ``sent_cells_i`` to one. The unit
testbench reports several cells at once where its link model sends them in one cycle. The start
condition reads ``ahead_d``, the count after this cycle's report, so a released cell lets the next
decision start one cycle earlier than ``ahead_q`` would. The limit and the lag it adds to WF2Q+
are derived in the interface specification (Decided work), and ``ahead_bound_a`` checks that the
count never passes 31 + 36 = 67 cells.

gk_sched flags a slice as pending (``pending_q``) while its class picker counts packets, a request
of it is in flight, its head FIFO holds an entry or a packet it won has not started on
``m_axis``. gk_egress pulses ``start_o`` in the cycle in which the first beat of a packet is first
valid on ``m_axis``. The winner of every decision enters a queue of slice numbers (``wait_q``) in
decision order, and because the egress sends decisions in that order, each start, registered as
``start_q``, pops the oldest entry and takes one from that slice's count of waiting packets
(``waiting_q``). ``pending_q`` is registered from the class, request, head and waiting counts.
The queue holds ``WAIT_DEPTH`` (33) entries. Every decided packet holds at least one cell of
``ahead_q`` until its first cell leaves, which is after its start. At most 31 decided packets
therefore wait in the first cycle of a decision, one more whose cells have left can wait for its
start to be taken, and the decision adds one.

Each leaf gives two flags beside ``live``. ``share_o`` is high while the slice is live, and also
while it is in the excess tier and either pending or holding S above V. ``gk_sched_link`` sums W_x
over it. The leaf registers S > V in every cycle (``above_q``), so that part of the flag is one
cycle late. Counting such a slice keeps V from running ahead of the fluid reference, which goes on
serving a slice whose last packet left ahead of its share until V reaches that packet's finish.
``absent_o`` is high while the slice is pending in the excess tier and has no head.

A pending leaf neither retires S to V nor takes the rejoin raise of the update. A pending leaf
without a head raises S to V less one maximum cost under its own INV_WEIGHT (``claim_cap``) when it
lies below that, because a rule 3 update can take V past it to the least S of the compared slices.
In the first cycle of a decision gk_sched registers the hold (``hold_pick_q``) when no leaf offers
a key, so no slice is committed or eligible, some leaf is absent, and ``ahead_d`` is at least the
hold threshold H of the interface specification (Selection), ``HOLD_CELLS``, one cell below the
limit (31). The second cycle then makes no decision, and the next decision slot starts as usual.
``decision_rate_a`` requires a decision in every slot that starts with room, a slice ready in a
tier and fewer than ``HOLD_CELLS`` cells decided (``deep_q``), so a hold never keeps decided work
below what a credit return needs, and ``hold_deep_a`` checks that a held slot had that many.
``wait_underflow_a`` and ``wait_overflow_a`` check the queue,
``waiting_underflow_a`` the counts, and ``waiting_pending_a`` that a slice with a waiting packet is
pending.

Assertions check that every S stays at or above V − C in every cycle, that every slice in the
excess set (``live``) has S at most V + 3C and F at most V + 4C in every cycle, that the F values
that rule 2 compares lie within [V − C, V + C], that D leads now by at most 2 × Cc and falls behind
it by at most 2^35, and that every COMMIT_INV_RATE in force is at most 2^23. The S, F and D checks
are also bound into the top-level bench from ``formal/sched/gk_vtime_props.sv`` by
``formal/gk_tm_bind.sv``.

V update
~~~~~~~~

V advances by the link cost min(length × 2^22 / W_x, weight cost), where W_x is the sum of the
effective weights E = 2^22 / INV_WEIGHT of the slices that rules 2 and 3 compare in the first cycle
c of the decision and of the slices in the excess tier without a head that competes, when they are
pending or their S was above V in cycle c − 1. ``gk_sched_link`` forms the link cost in four stages
from the ``share`` flags of the leaves in cycle c, and ``gk_sched`` carries min S beside it:

.. list-table::
   :header-rows: 1
   :widths: 10 50 40

   * - Cycle
     - ``gk_sched_link``
     - ``gk_sched``
   * - c
     - E of every sharing slice enters a carry-save tree of full adders (``gk_sched_csa``), which
       leaves W as two vectors (``sum_q``, ``carry_q``). ``alone_q`` notes a single sharing slice.
     - The group minima are registered.
   * - c + 1
     - The two vectors are added, and W is normalized to a mantissa u in [1, 2) with 18 fraction
       bits (``norm_mant_q``) and the position of its leading one (``norm_pos_q``). The winner's
       length and weight cost are registered.
     - The winner and min S (``made_min_s_q``) are registered.
   * - c + 2
     - The seed r of 1 / u is read from the top 8 fraction bits, and the error e = 1 − u r
       (``eps_q``) and length × r (``base_q``) are multiplied side by side.
     - min S is carried (``hold_min_s_q``).
   * - c + 3
     - The Newton step length × r × (1 + e) is shifted by the leading-one position into the
       quotient. A lone slice takes its weight cost instead (``lcost_q``).
     - min S − V, min S + C − V, min S − C and min S + C are registered from V after the
       decision before (``upd_*``).
   * - c + 4
     -
     - V and V − C (``vtime_q``, ``vlow_q``) take their new values, and the leaves raise S.

The update in c + 4 compares the link cost with min S − V and with min S + C − V, and selects
min S, V + link cost, min S + C or the old V. The quotient is never above the exact one, which
for a set of more than one slice is below the weight cost of every slice in it, because W_x then
exceeds the E of each. The weight cost therefore limits the link cost only for a lone slice, and
``alone_q`` selects it without a compare. Assertion ``quotient_below_weight_a`` checks the
quotient against the weight cost in every other excess decision.

The update cycle holds two raises. Every S below the new V − C takes V − C, and a slice that took no
part in the decision and is not pending takes the new V when its S is below it. A leaf notes in the
first cycle of every decision whether it has no head or a head still loading, and keeps the note for
two decisions (``apart_q``), so that the note of decision k is at hand in its update cycle. The
raises need the new V in the cycle that V is chosen, and a compare of S with the chosen value would
put two 40-bit compares in series. The cycle before therefore registers every value that the new V
can take, V, min S and min S + C, and every value that the new V − C can take, V − C, min S − C and
min S. The fourth value of each, V + link cost and V − C + link cost, is offered as V or V − C and
the link cost, and the leaf compares its S with it in one three-input subtract. The leaf compares
its S with all eight at once, and the V update picks the pair that applies, so that each raise is
one compare level and a select. A raised leaf clears its F-ready flag, reloads F in the next second
cycle and stays out of the excess set until then. A raised leaf that wins the decision in flight
keeps the raised S when its old F is lower. Its F is then formed in the second cycle from the S it
keeps and the weight cost of the next packet, beside the F precomputed from the S before the raise,
and the compare of old F and raised S selects between them. That compare reads only registers, so
the late win signal still drives only the last select, and a raised winner takes part in the next
decision like any other winner. At a switch the front shows the next packet's new costs in the
switch cycle too, for this F.

The reciprocal takes one seed from a constant table and one Newton step, written as
length × r × (1 + e) so that the Newton multiply and the length multiply share the third stage.
The table (``gk_sched_seed_pkg``) holds 1 / u at 2 / (u_low + u_high) for each of the 256
intervals of u, rounded to 14 bits, so that one Newton step leaves an error of at most 2^-17.98.
It is generated by ``rtl/sched/gk_sched_seed.py``, and ``make sched-seed``, which ``make lint``
runs, checks that the file is the generator's output.

The link cost must never exceed the exact quotient, and may fall below it by 2^-11 of it and one
unit. Every error of the datapath is therefore given a direction. Each E is formed with its
Newton error raised by a margin of 2^-15 (``WEIGHT_MARGIN``), so that E truncated to 16 fraction
bits is at or above 2^22 / INV_WEIGHT, and W is then at or above the exact sum. The link cost is
formed with its Newton error lowered by 2^-16 (``LINK_MARGIN``), which covers the truncated
mantissa of W, and the quotient is truncated. A bit-exact model of both datapaths against exact
fractions, which is not part of any make target, gave E at most 2^-14.85 above the exact value
over every INV_WEIGHT from 1,024 to 2^22 − 1 and never below it, and a link cost never above the
exact quotient and at most 2^-14.29 of it and one unit below, over 30,000 random sets of 2 to 64
slices. The unit bench compares every V step with the exact quotient.

Effective weights
~~~~~~~~~~~~~~~~~

``gk_sched_weight`` keeps E for every slice, 29 bits with 16 fraction bits (at most 4,096), for
the set in force (``force_q``) and for the set being recomputed (``pend_q``). It derives E with
the same seed table and Newton step, in three stages beside the recompute walk:

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Cycle
     - Step
   * - s + 1 + i
     - The walk reads INV_WEIGHT of slice i from the set being recomputed, and it is normalized
       to a mantissa and the position of its leading one
   * - s + 2 + i
     - The seed is read and its error multiplied
   * - s + 3 + i
     - The Newton step is shifted into E and written to ``pend_q``

The last E is written in the same cycle as the last cost rewrite, so ``force_q`` loads
``pend_q`` in ``soon`` with the other settings, and the W_x of every decision that starts after
the switch sums the new weights. A decision that started before the switch has its W_x in its
first stage already. While no recompute is pending, the unit walks the active set one slice per
cycle and writes ``force_q`` directly, which matters only after reset, because the active set
changes only at a commit. No decision starts before one whole walk of NUM_SLICES slices has been
written after reset (``weights_ready``), NUM_SLICES + 3 cycles. In gk_tm, init_done comes later
than that.

Committed bound
~~~~~~~~~~~~~~~

Use case 2 asks that a committed slice start at least R × 65,536 − 9,216 bytes in every window of
65,536 cycles. This section works out how far below R × 65,536 a slice can fall, term by term,
and from that the two conditions under which the interface specification gives the guarantee
(Committed guarantee). Every term depends on a rule or a limit that you may want to change, so
check this derivation again when you change the committed key, the D update, the decided-ahead
limit or the egress latency.

.. list-table::
   :header-rows: 1
   :widths: 15 55 30

   * - Symbol
     - Meaning
     - Default build
   * - c
     - Line rate
     - 31.25 bytes per cycle
   * - o
     - Preamble and gap of every packet on the wire
     - 20 bytes
   * - T
     - Window
     - 65,536 cycles
   * - M
     - Maximum packet
     - 9,216 bytes
   * - R_i
     - Committed rate of slice i, COMMIT_RATE / 2^15
     - bytes per cycle
   * - s_i, ℓ_i
     - Shortest and longest packet that slice i sends
     - bytes
   * - N
     - Limit on decided cells
     - 32 cells
   * - L
     - Decision to first beat on ``m_axis``
     - 34 cycles

The derivation assumes that the MAC returns credits at the line rate, so the link never waits for
credit while a decided packet waits, and that neither the peak bucket nor a class cap of slice i
holds it back. It
uses the committed rules of the interface specification: the key is D, and a win sets
D = min(max(D, now − LAG), now) + cost.

It also takes slice i to hold a head packet in the scheduler from the first release of a
backlogged period until its last packet is decided. The specification lets a period go on while
earlier packets of the slice still wait to start, so a packet released after the scheduler has
decided every earlier one but before the last of them starts continues the period. The slice was
then out of the tier for a few cycles, and a lagging D was set to now, so such a window can lose
up to R_i × J_i more. No test offers that pattern.

Entitled time and start lag
^^^^^^^^^^^^^^^^^^^^^^^^^^^

Take the packets of slice i in one backlogged period in the order they are sent, and let packet
n be decided in cycle d_n and start on ``m_axis`` in cycle s_n. Its virtual start e_n is D as the
win of packet n holds it, min(D, d_n), and τ_n is the first cycle in which the committed bucket,
with every earlier packet taken, is above zero. Packet n is entitled from ê_n = max(e_n, τ_n).
Two facts follow from the rules:

* No packet is decided before it is entitled, d_n ≥ ê_n. The tier needs tokens, and D is held at
  now before the cost is added.
* Entitled times are spaced by at most the committed cost,
  ê_(n+k) − ê_n ≤ (ℓ_n + … + ℓ_(n+k−1)) / R_i, apart from the refill step and the rounding below.
  D advances by exactly the cost at each win and is only ever lowered by the hold at now, and the
  bucket gains R_i in every cycle.

The start lag of packet n is s_n − ê_n. It is at least L, because d_n ≥ ê_n. Let J_i be the
largest amount by which the start lag of one packet of slice i can exceed that of another.

Window
^^^^^^

The fewest bytes fall in a window that opens one cycle after a first beat of the slice, say that
of packet m. A later packet n starts at most (ê_n − ê_m) + J_i after packet m, so every packet
with ê_n − ê_m ≤ T − J_i starts inside the window. Let q be the last such packet. Packet q + 1 is
entitled more than T − J_i after packet m, and at most (ℓ_m + … + ℓ_q) / R_i after it, so packets
m to q hold more than R_i × (T − J_i) bytes. Without packet m, which started before the window,
the window holds more than

   R_i × (T − J_i) − ℓ_m

bytes. The deficit against R_i × T is therefore at most ℓ_i + R_i × J_i, together with the
rounding term below. A window that opens with the backlogged period has no packet m. It loses
instead the time from the first release to the first start, about 16 + L cycles (the head is
fetched about 12 cycles after its release and competes from the decision after the next one), so
the first term is the larger of ℓ_i and 50 × R_i.

Terms of the start lag
^^^^^^^^^^^^^^^^^^^^^^

J_i is the longest start lag less L. It collects the terms below, with their values at the
default build.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Term
     - Bound
     - Value
   * - Packet in service
     - A packet decided before slice i was entitled, of any slice or tier, is on the link or
       first in the queue. No decision is preempted, so slice i waits for all of it,
       (M + o) / c.
     - 295.6 cycles
   * - Decided work
     - A new decision starts only while fewer than N cells are decided ahead of the link, so at
       most N − 1 other cells wait in front of the packet in service, each taking at most the
       276 bytes of link of a 256-byte packet, (N − 1) × (256 + o) / c. With the packet in service this is
       Q = (9,236 + (N − 1) × 276) / c.
     - 273.8 cycles, Q = 569.3 cycles (295.6 at N = 1)
   * - Lead over now (review case V2)
     - None. A win holds D at now, so a slice is never decided before its virtual start, and the
       start lag never falls below L. The earlier rule let D lead now by one maximum committed
       cost, so a slice could be decided M / R_i early and then wait its full lag. That alone
       cost up to M, the whole allowance.
     - 0
   * - Order among committed slices (review case V3)
     - Σ over every committed slice j, slice i included, of (ℓ_j + o) / c, derived below. With the
       earlier key D + cost of the head, a slice also waited for every key that fell before the
       end of its own packet, which added ℓ_i / R_i and so a second own packet to the deficit.
     - 49.2 cycles for each slice of 1,518-byte packets, 295.6 for each of 9,216-byte packets
   * - Tier sampling
     - The bucket is refilled every 8 cycles, a decision sees it as it was 3 cycles before its
       second cycle, and a slice whose tokens rise during a decision competes in the one after.
     - 16 cycles
   * - Rounding
     - Deadlines are spaced by COMMIT_INV_RATE, which is round(2^30 / COMMIT_RATE) and may be
       slow by half a unit per byte. Over a window that costs R_i × T × 0.5 / COMMIT_INV_RATE
       bytes, added to the deficit directly.
     - 977 bytes at the line rate, 149 at 12.2 bytes per cycle
   * - Other slices beyond their rate
     - Part of the order term. In any span of x cycles of keys, slice j is decided at most
       R_j × x bytes and one packet of its own. Its committed depth does not enter, because the
       key spaces its decisions by its rate and the bucket only decides whether it competes.
     - See the order term

J_i = Q + 16 + Σ_j (ℓ_j + o) / c over every committed slice j, and the deficit of slice i in a
window is at most

   max(ℓ_i, 50 × R_i) + R_i × J_i + R_i × T × 0.5 / COMMIT_INV_RATE_i.

The guarantee holds when this is at most M, which is condition 2 of the interface specification.

Order among committed slices
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Call a slice owed while it is in the committed tier and its D is at or behind now. While any
slice is owed, the smallest key is at or behind now, so every decision goes to an owed slice and
no excess packet is decided. The hold of D at now acts only on a win by a slice that is not owed,
so only while no slice is owed.

Take packet k of slice i, entitled in cycle ê with key e ≤ ê, and let t1 be the last cycle at or
before ê in which no slice was owed. Slice i is owed from ê until packet k is decided, so from t1
to that decision every decision goes to an owed slice with a key at or below e, and no D is held
at now. In cycle t1 every slice in the tier had D after now, and a slice that joins the tier
later has D at or after now, because a slice outside the tier takes D = now in every odd cycle
in which its D is at or behind now. Each slice j is therefore decided at most R_j × (e − t1) bytes with
keys from t1 to e, and one more packet, which for slice i is packet k itself. Each byte of slice j
takes at most (s_j + o) / s_j bytes of link, and what was decided before t1 takes at most Q. The
link starts packet k at most

   L + Q + (Σ_j R_j × (s_j + o) / s_j × (e − t1) + Σ_j (ℓ_j + o)) / c

after t1. Under condition 1 the rates use at most c, so packet k starts at most
L + Q + Σ_j (ℓ_j + o) / c after e, and so after ê, to which tier sampling adds its 16 cycles.
Without condition 1 the first sum outgrows the link and the lag has no bound. With it, the lag
that D carries is at most J_i, so the LAG hold never acts.

Where the conditions bind
^^^^^^^^^^^^^^^^^^^^^^^^^

Condition 2 is needed and not only sufficient. Take a single committed slice of 9,216-byte
packets at 14.07 bytes per cycle, which is owed 100.04 packets in a window and so must start 100
of them, beside a flood of excess packets. A committed packet that is entitled while a 78-byte
excess packet is on the link starts about 3 cycles later than one entitled at an idle link, and
one entitled just after a 9,216-byte excess packet was decided starts up to 296 cycles later,
even with one cell decided ahead. A window that opens after a packet of the first kind and closes
on packets of the second kind loses about 290 cycles of start lag, 4,100 bytes at the slice's
rate, while the window leaves room for only 0.04 packets, 369 bytes. The slice starts 99 packets
where 100 are needed, although it uses less than half of the link. No rule that keeps decisions
ahead of the link and does not preempt a packet avoids this, because the lag comes from the
length of packets decided before the slice was entitled.

``make unit-model`` runs this case by the rules of the model alone (``test_commit_outside``),
with 30 cells decided ahead. The slice starts 912,384 bytes in its least window against 912,752,
and 63 of 271 windows are short, with the link never idle.

The condition as the review of case Y4 proposed it (all rates times T plus, for each other
committed slice, the larger of its depth and M, within the window's packet-byte capacity) admits
that case, because there is no other committed slice. It also charges the depth, which the order
term above does not need. The interface specification therefore states conditions 1 and 2
instead. Review case Y4 itself fails condition 2 for both of its slices. Its slice of 1,518-byte
packets at 30.56 bytes per cycle can wait for a 9,216-byte packet of the other slice, about
9,000 bytes of start lag against 7,698 bytes of room, and its slice of 9,216-byte packets has no
room of its own.

The model test ``test_commit_bound`` (``make unit-model``) places committed slices at the edges
of both conditions for N = 30 and serves them by the rules of the model alone with 30 cells
decided ahead. They meet the figure at seeds 1 to 8, with least margins of 4,601 bytes for two
slices, 7,867 for eight, 7,268 for 64 and 5,475 beside the deep bucket. With one cell decided
ahead the link waits for every decision, which the derivation excludes, and the eight-slice
edge, where condition 1 binds, misses by 3,039 bytes, while the other three still meet the
figure. The model tests have not been run at the design's limit of 32 cells. At N = 32 the
two-slice edge and the edge beside the deep bucket move down to 11.079 and 7.798 bytes per cycle,
and the eight-slice and 64-slice edges stay where they are.

gk_sched still forms the committed key as D + committed cost of the head and holds D at
now + LEAD before a win adds the cost (Selection loop). Until it follows the rules above, the
design can miss the figure inside both conditions. The known issues list these runs.

Shaper
~~~~~~

gk_shaper keeps, per slice, a committed bucket, a peak bucket and the cap buckets of classes 0
and 1 (``gk_shaper_bucket``), as signed byte counts with 12 fraction bits in flops. Every bucket
is refilled by its rate every 8 cycles. A committed decision debits the committed and peak
buckets, and an excess decision the peak bucket. The debit reaches the buckets in the second
cycle after the decision, after the next decision has started. ``tier_o`` therefore carries a
level per bucket (whole bytes saturated at 16 bits, and a flag for a nonzero fraction), and each
leaf registers its tier flags in the second cycle of every decision. The winner compares its
levels with the length of the packet it has just won, and every other slice compares them with
zero, so the next decision sees the buckets exactly as they are after the debit.

The committed bucket has a depth floor of rate + 4 × 9,216 bytes (``COMMIT_FLOOR_PACKETS``),
the peak and cap buckets rate + 9,216 bytes. The interface specification derives the committed
floor from the 72-cell limit on decisions ahead of the link.

A bucket keeps its tokens, as 22 signed whole bits and 12 fraction bits, and the raise of its
depth in the cycle before (``raised_q``). The whole bits hold twice the largest depth, because a
cap bucket passes its depth when length fixes return the rest of the picks in flight after a
refill has filled it, by at most one packet for each of the 10 head packets of a slice. The clip
test (tokens + rate above the raised depth) is formed from the active settings in the refill
cycle. It is split into tokens + rate above the configured depth and tokens above the floor, so
that no path holds more than one three-input add and two selects. A clipped refill takes the depth
that ``raised_q`` selects and subtracts the debit from it, which needs one subtraction instead of
one per depth. The registered raise is the current one, because assertion ``refill_stable_a``
checks that the settings do not change in the cycle before a refill. A fill at reset and a bucket
held full by UNLIMITED use the raise of the current cycle.

The cap debits are formed once for all slices. A pick takes 9,216 bytes and its length fix gives
back 9,216 minus the length. Each tags one bucket, so a cap bucket only selects the pick, the
return, their sum or nothing.

A commit holds the refill for three cycles, as the interface specification states (section
Changes at a commit). The hold takes ``commit_i`` straight from the port through two gates to the
refill select of every bucket. A registered pulse would come a cycle too late for a refill due in
the commit cycle itself, which the specification moves to the third cycle after it, and gk_shaper
has no earlier sign of a commit.

The tiers do not follow the active set directly. ``tier_o`` masks the committed level with
COMMIT_RATE zero or not in force, and the peak bucket is held full by PEAK_RATE.UNLIMITED in
force, both taken from gk_sched through ``tier_cfg_i``, so the tier settings switch at the same
decision as the costs. The cap buckets take UNLIMITED from the active set, because they act when
packets are fetched.

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - gk_sched port
     - gk_shaper port
     - Meaning
   * - ``tier_i``
     - ``tier_o``
     - Per slice: committed level (zero when COMMIT_RATE is zero) and peak level
   * - ``cap_ok_i``
     - ``cap_ok_o``
     - Per slice and class 0 and 1: cap tokens above zero
   * - ``shp_deq_*``
     - ``deq_*``
     - One decision: slice, length, committed or excess
   * - ``shp_cap_take_*``
     - ``cap_take_*``
     - A class 0 or 1 pick, 9,216 bytes taken
   * - ``shp_cap_fix_*``
     - ``cap_fix_*``
     - A class 0 or 1 response, 9,216 minus the length given back
   * - ``shp_tier_cfg_o``
     - ``tier_cfg_i``
     - Per slice: COMMIT_RATE zero or not and PEAK_RATE.UNLIMITED in force (see Commit switch)

Commit switch
~~~~~~~~~~~~~

The costs of a fetched packet are kept by its front place, in two fields: the costs under the
set in force, which the leaves read, and the costs under the set being recomputed. A response is
multiplied with both sets on its way in (four half multiplies instead of two), so a packet
fetched during a recompute needs no rewrite. gk_sched keeps both sets of departure settings in
flops. The set being recomputed (``pend_inv_q``, ``pend_tier_q``) follows the active set until a
recompute starts and then holds. ``gk_sched_req`` reads the slice's entry of both sets and then
selects with ``pend_load``, which is formed from registers only. The set in force
(``force_inv_q``, ``force_tier_q``) follows the set being recomputed while no recompute is pending,
so it lags the active set by one more cycle. Both are reset to zero. In the first cycle after
reset the set in force takes the active set directly, because the set being recomputed is still
zero. gk_shaper takes the tier settings in force through ``tier_cfg_i``.

``commit_i`` is registered in ``gk_sched_sweep`` (``commit_q``) before it reaches any control
state, so no path runs from the port to the slices. The active set changes in the commit cycle
itself, which the registered pulse cannot see. That is why the set in force and the effective
weights follow the set being recomputed, which still holds the old set in that cycle, and never
the active set.

``gk_sched_sweep`` starts a recompute in the cycle after a commit pulse when none runs, and walks
the slices, the 4 front slots of one slice per cycle. Slice 0 is read in the start cycle itself,
so the walk covers the same cycles as it would for a recompute started by the pulse. It reads the
lengths, multiplies them in the same two half-multiply stages as a response (8 costs side by
side), and writes the second fields two cycles later. Entries behind the front need no walk. A
refill is multiplied with both sets on its way in from the RAM, exactly as a response is. A
commit that cuts a weight therefore reaches the entries waiting in the RAM at the same decision as
those in the front. Decisions go on during the walk, so a slot can be popped and refilled between
the read and the write. The write is therefore made only when the slot still holds a packet of the
length that was read, because a packet of the same length has the same costs. A walk by physical
slot sees every packet that stays in its front, because slots do not move when the head leaves.
A commit during a walk only sets ``again_q``, and the next walk starts in the cycle after the
switch with the newest set, so a commit never cancels or delays a switch.

The set is loaded for a recompute in the cycle of its commit, while no walk runs, or in the switch
cycle when commits came during the last walk. A commit pulse in the switch cycle itself is seen a
cycle late, so its set is loaded in the start cycle, and a response, refill or raise costed in the
switch cycle carries the older set. Every such packet is in its front slot by the time the walk
reads its slice, except in slice 0, which is read in the start cycle. The walk therefore reads the
lengths written in the same cycle (``write_*_i``) along with those held. Two commit pulses in
consecutive cycles, one of them in the switch cycle, would give the first recompute the set of the
second. The walk that the second starts then gives its own set at the next switch. This cannot
happen at the top level, because gk_csr takes the next commit two cycles after the last access at
the earliest.

Whether a slice's weight changes at the switch (``reweigh_q``) and one maximum cost under its new
weight (``hold_span_q``) depend on the settings alone. The walk forms both for the slice in its
multiply stage, with one compare and one product for all slices, and they are read in the switch
cycle only.

The walk also forms the scale of S − V for each slice (``scale_q``), so that no divide is needed
at the switch. The ratio new INV_WEIGHT / old INV_WEIGHT is taken as the new INV_WEIGHT times the
effective weight in force, which still holds the old set during the walk. One shared 22 × 29-bit
multiply is split into two half products in the multiply stage and summed a cycle later. In the
next cycle the sum is taken down by 2^-12 of itself and rounded down to an 8-bit mantissa in
[1, 2) and a 5-bit shift. The effective weight lies above its exact value by less than 2^-14, so
the trim keeps the scale at or below the exact ratio, and a scaled S can never pass the hold
bound V ± Cw. The scale of the last slice is written in the cycle after its sum, which is the
earliest ``soon``, one cycle before the earliest switch.

In the switch cycle each leaf scales its old S, and the F of a winner is scaled once per group.
The distance from V is sign-extended, shifted left by 5 and right by the stored shift,
multiplied by the mantissa (8 partial products) and added to V. Bits shifted out on the right lose
less than one mantissa, 256 units, of the result. A distance beyond one old maximum cost
(9,216 × old INV_WEIGHT) is set to V ± Cw instead, by compares that run beside the multiply. The
old INV_WEIGHT is kept for this in ``inv_old_q``, because the set in force already holds the new
one in the switch cycle.

The multiply takes only the low 32 bits of the shifted distance (``SCALED_W``). Where the product is
used, the distance lies within one old maximum cost, below 2^35.2, and the scale is at most the
ratio of the inverses with a mantissa of at least 128, so the shifted distance stays below 2^28.3
in magnitude and the product is the same as a 40-bit one. Assertions ``s_scale_agree_a`` and
``f_scale_agree_a`` compare both scales with the 40-bit form in simulation.

Only a slice that wins the switch decision in the excess tier takes its old F as S, and that slice
is the key winner or the fallback winner of its group, both registered in the first cycle. Each
group therefore scales the F of both of its winners (``gk_sched_scale``), with the scale, the new
span and the old span of each selected through the registered one-hot of the group minimum, and
gives its leaves the result of the tier that decides. A leaf forms every held value as V,
V + next cost or V + head cost, summed while the multiply runs, plus one offset (the product or
± Cw), so the path from the registers holds a subtract, a shift, the multiply, a select and one
add. The late win only selects among finished sums, as before.

The scale adds 13 flops per slice in ``gk_sched_sweep`` and 22 flops per leaf, and 138 flops of
walk pipeline, 2,378 flops at the default build. Each leaf adds one subtract, one shifter, one
32 × 8-bit multiply, the add of the old span, two three-input compares and five adds of a sum of
V and an offset, and each group adds two of the subtract, shifter, multiply and compares.

Measured decision rate in ``make unit-sched``, with responses after 6 or 8 cycles at every build:

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Traffic
     - Decisions per cycle
   * - One slice, one class, 78-byte packets
     - 0.500
   * - All slices backlogged
     - 0.500
   * - Slices entering and leaving at random, from 100 cycles after reset
     - 0.500

Egress (gk_egress)
------------------

Decisions enter an 8-entry descriptor FIFO. ``dec_ready_o`` is registered and high while at
least 4 entries are free after the current transfer. The read engine (``gk_egress_read``) reads
one row per read slot, starting with row 0 of the head cell, and reads the next-cell pointer with
row 0 of every cell except the last, two read slots ahead of its use. Rows are read ahead of the
credit check into a data FIFO of 128 beats (``gk_egress_data``, two banks of 64 × 512 bits)
whenever it has room for two more beats, and at most 64 packets can be between their first row
read and their first beat. The room is reserved when a row is read, and the row is written two
cycles later, when its data arrives, so rows in flight never overrun the FIFO. The packet info
waits in a 64-entry FIFO (``gk_egress_ram_fifo``) whose body is a 1R1W RAM behind a two-entry flop
head. A push goes straight to the head while the RAM holds nothing older and the head has room,
so an entry is visible in the cycle after its push. The head is refilled from the RAM at one entry
per cycle. A push that meets the last RAM read as it lands is placed in the head behind it, so the
head never runs empty while entries wait.

A packet with an odd beat count costs one read slot more than its beats, so 3-beat packets get
only 0.75 useful beats per cycle. After a long packet credits build up and are spent in a burst,
and the data FIFO covers such a burst for a MAC credit pool of up to 256 units.

A packet starts when the credit counter covers its beats and its first beat is in the data FIFO.
Each beat carries a flag, set as it is issued, that marks the last beat of a 256-byte cell (beat 4k
+ 3, or the packet's last beat). ``sent_cell_o`` is raised in the cycle after such a beat is
accepted on ``m_axis``, and the assertion ``CellsPerPacket`` checks that every packet reports
exactly ceil(length / 256) cells. ``start_o`` is high once per packet, in the first cycle in which
its first beat is valid on ``m_axis``, whether or not ``m_axis_tready_i`` is high, and ends the wait
of that packet in gk_sched. Its chain enters an 8-entry splice queue after its last beat, and a
packet starts only while the splice queue plus the started packets hold fewer than 8 chains, so a
slow free list pauses the egress between packets and never loses a chain.

Registers and counters (gk_csr)
-------------------------------

gk_csr decodes APB4 with the read data and the refusal state taken in the setup cycle. The shadow
set is copied to the active set at the end of a COMMIT access, and ``commit_o`` pulses in the
first cycle the new set is visible. Both sets are flops, because the units read every slice of
the active set in parallel and the commit copies all of it in one cycle. The two sets, the write
stage of the shadow slice registers and the commit state sit in gk_csr_config, and gk_csr keeps
the APB decode, the read multiplexer, the counters and the interrupts.

APB reads of the slice registers come from a RAM copy of the shadow set (``u_mirror``, one 25-bit
word per register with bits [23:0] and bit 31, which hold every field) instead of a multiplexer
over all slices. The copy is read in the setup cycle,
and a write is merged and range checked on its data in the access cycle, which keeps the read data
and the old value of the setup cycle. A word that has not been written since reset reads as its
reset value through a valid bit per register, so the RAM needs no sweep. The shadow flops take the
write one cycle after the access, which no commit can see, because the next access comes two
cycles later at the earliest. COMMIT_BUSY is held by gk_csr for two cycles (COMMIT_HOLD) and
then follows ``commit_busy_i`` of gk_admit.

Transmit bytes and packets of a slice share one 128-bit word of a 1R1W RAM and are updated by one
read-modify-write per event (``gk_csr_counter``), with forwarding between events to one slice in
consecutive cycles. A transmit counter read waits for a cycle without a transmit event. Drop
events enter a 64-entry FIFO (``gk_csr_drop_fifo``) that takes both sources in one cycle, and
drain one per cycle into the drop RAM of NUM_SLICES × 16 words of 64 bits. A drop counter read has
priority over the drain. The TUSER counter is the reason-6 word of slice 0, which is otherwise
unmapped.

``unit_init_done_i`` has one bit each for gk_bufmgr, gk_admit, gk_reorder and gk_qmgr, in that
order. ``init_done_o`` is registered and rises one cycle after all four bits and both counter
sweeps are done.

``make unit-csr`` also checks the register header ``include/gk_tm_regs.h`` against the register
tables of the specification. The bench reads every name that the header defines, takes its value
through a C++ lookup compiled with the header (``dv/unit/csr/gk_regs_header.cpp``) and compares it
with its own copy of the tables. A name that the tables do not give fails the bench, and so does a
register of the tables that the header lacks. When you add or remove a register, change the
header, the lookup and the bench together. The bench must run from the repository root, where
``make`` starts it, because it opens the header by its path from there.

RAMs at the default build
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 18 30 22

   * - RAM
     - Owner
     - Entries × bits
     - Type
   * - Packet buffer
     - gk_bufmgr
     - 16,384 × 1,024
     - 1RW, even and odd slots
   * - Cell links and free list
     - gk_bufmgr
     - 8,192 × 13
     - 1R1W
   * - Ingress staging rows
     - gk_ingress
     - 2 × 16 × 512
     - 1R1W
   * - Flow occupancy and cap
     - gk_admit
     - 16,384 × 28
     - 1R1W
   * - Context rows
     - gk_reorder
     - 1,024 × 1,446
     - 1R1W
   * - Release queue
     - gk_reorder
     - 16 banks of 128 × 52
     - 1R1W
   * - Timer links
     - gk_rtimer
     - 1,024 × 10
     - 1R1W
   * - Flow table
     - gk_qmgr
     - 16,384 × 68
     - 1R1W
   * - Flow next
     - gk_qmgr
     - 16,384 × 14
     - 1R1W
   * - Packet info
     - gk_qmgr
     - 8,192 × 56
     - 1R1W
   * - Packet links
     - gk_qmgr
     - 8,192 × 27
     - 1R1W
   * - Egress data FIFO
     - gk_egress
     - 2 × 64 × 512
     - 1R1W
   * - Transmit counters
     - gk_csr
     - 64 × 128
     - 1R1W
   * - Drop counters
     - gk_csr
     - 1,024 × 64
     - 1R1W
   * - Shadow slice register copy
     - gk_csr
     - 2,048 × 25
     - 1RW
   * - Egress packet info
     - gk_egress
     - 64 × 77
     - 1R1W

RAM macros
----------

``gk_ram_1rw`` and ``gk_ram_1r1w`` keep an array of 4,096 bits or fewer in flip-flops. A unit
that splits one array over several ``gk_ram_1r1w`` instances passes the size of the whole array
(``ARRAY_BITS``), so that the choice follows the array and not the instance. A larger
array is tiled in depth and width from the macros of the ASAP7 PDK: the one-port fakeram7 macros
(64 × 256, 256 × 256, 256 × 32 and 2,048 × 39) for ``gk_ram_1rw``, and the 1R1W fakeregfile macros
(32 × 46, 64 × 64 and 128 × 64) for ``gk_ram_1r1w``. ``gk_ram_pkg`` picks the shape whose tiling
has the least total macro area. The wrapper decodes the upper address bits to the enable of one
tile row and registers the row of each read, so that the read data of the tile row is selected in
the next cycle. The same tiling is simulated, with models of the macros in ``dv/macros``.

``gk_ram_1rw`` also has a two-cycle read (``READ_LATENCY`` = 2), which the packet buffer uses. There
the row is decoded before it is registered, into one select flop per tile row, and each tile row
gates its own read data into an OR of all tile rows. The result is registered again, so the
output is driven by a flop. At the small build the encoded select of the one-cycle form fanned
out to 1,024 mux bits in each of 8 tile rows, and the read data outputs of gk_bufmgr missed setup
after clock tree synthesis. The flip-flop form adds the same output register, so an array has the
same latency in either form.

Read data of a macro array is valid only in the cycle after the read, or only in the second cycle
after it with the two-cycle read. The models return unknown data after any cycle without a read,
and after a write on the one-port RAM, because the PDK's library promises no output hold. The
flip-flop form holds its data, but a user must not rely on that, since the same array can become a
macro at another build.

Writes are always whole rows. The fakeram macros have no write mask, and the mask of the
fakeregfile macros is tied high. Where a unit changes one field of a row, it reads the row, merges
the field and writes the whole row back (read-modify-write). The admission flow words, the context
rows, the flow table and the counters of gk_csr are updated this way.
``make unit-ram`` checks each tiling shape, partial last tiles in depth and width, the flip-flop
form, the two-cycle read in both forms, the deep tiling with falling-edge inputs and such a
read-modify-write against a plain array. In the falling-edge checks the testbench drives random
values on every input from just after each falling edge to the next rising edge, so any path from
a port to a macro that bypasses the falling-edge flip-flops corrupts the data.

A test can preset a row in either form with the wrapper's ``load`` function (for example
``u_ram.load(address, data)``), which reaches the flip-flops or the macro models. At the small
build the design contains 137 macros: 27 fakeram7_2048x39 in the packet buffer, one
fakeram7_256x32 for the shadow slice registers of gk_csr, 49 fakeregfile_128x64, 36
fakeregfile_64x64 and 24 fakeregfile_32x46.

Two parameters of ``gk_ram_1rw`` change a macro array. Both are off by default, and only the
packet buffer sets them. The shadow slice registers of gk_csr keep the least-area tiling and
rising-edge inputs.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Parameter
     - Effect on a macro array
   * - ``DEEP_TILES``
     - Picks the shape with the fewest tile rows, and the least area among those
       (``gk_ram_pkg::ram_pick_deep``)
   * - ``FALLING_EDGE_INPUTS``
     - Registers the tile row enables, write enable, address and write data on the falling edge
       of ``clk_i`` and drives the macros from these flip-flops only. Requires
       ``READ_LATENCY`` = 2. The enable flip-flops have no reset, so the user must hold
       ``req_i`` low during reset

With ``FALLING_EDGE_INPUTS`` the inputs must be valid at the falling edge, and a change after it
reaches the macros only in the next cycle. The two-cycle read select is then loaded from the
falling-edge flip-flops. A flip-flop array ignores both parameters, because it has no hold
problem at its inputs, so the proofs, which read every array as flip-flops, see the same cycle
behaviour.

Layout
------

Every unit is laid out at the small build from the same flow configuration
(``syn/config.mk``) and constraints (``syn/constraints.sdc``). The die is sized for 40%
utilization and global placement aims at a density of 0.55. The flow's macro placer places
the RAM macros with a halo of 2 µm, and the I/O pins are placed by the flow around the die
edge. gk_qmgr, whose area is mostly macros, is sized for 50%, and gk_qmgr and gk_bufmgr take a
vertical halo of 4 µm. With 2 µm the macro placer packed the register files of gk_qmgr into blocks
with no rows between them, and the clock buffers of the macros were placed far from their clock
pins, and the power grid of gk_bufmgr could not fill the narrow channels between its macros. The platform's list of barred cells is kept, so the fractional-size cells, among them
the hold buffers HB1xp67 to HB4xp67, are not used, and hold repair inserts BUFx2. The layouts of
gk_qmgr and gk_rtimer may use the hold buffers, because with 50 ps of hold uncertainty they need
more hold delay than the flow's repair limit allows in BUFx2 (see Gakyid-TM results, section
Layout).

``make pnr PNR_STEP=grt`` stops after global routing, and a later ``make pnr`` goes on from the
results on disk, so that detailed routing, which needs several GB, can wait for free memory.

Port constraints
~~~~~~~~~~~~~~~~

A unit port faces another unit at the top level, and the two are clocked by the same tree.
Port delays are therefore counted from ``core_clock`` at one of the unit's own flip-flops
(``set_input_delay -reference_pin``), the first clock pin of a ``DFF*`` cell in sorted name
order. Before the tree is built that arrival is the ideal edge, and afterwards it follows the
tree at each corner. Setup and hold both take 50 ps of clock uncertainty. After clock tree
synthesis each sink has its own propagated arrival, so the skew that the tree builds is counted,
but variation between two branches inside one die is not, and the WC and BC corners do not model
it. Branches that split at the root insert up to about 400 ps at BC (the macro clocks of
gk_qmgr), and 50 ps covers one such branch 6% fast against another 6% slow. The same 50 ps cover
the skew between a neighbouring unit's sinks and its own reference.

Every net between two units has an arrival budget, counted from the launching edge. The
receiving unit takes the arrival as its input delay, and the driving unit takes the rest of the
cycle less the setup uncertainty (2,450 ps) as its output delay. The part of a path in each unit
is then checked against its own share, and the two shares add up to the cycle. A unit that passes
a net from an input to an output without a flip-flop gets the difference of the two arrivals for
that logic. Each port takes the class of its net, listed by unit in ``syn/constraints.sdc``, and
a port that is not listed is registered.

.. list-table::
   :header-rows: 1
   :widths: 16 14 14 56

   * - Class
     - Input delay
     - Output delay
     - Nets
   * - early
     - 400 ps
     - 2,050 ps
     - ``wr_slot``, which gk_egress turns into packet buffer reads within half a cycle
   * - registered
     - 800 ps
     - 1,650 ps
     - every net not listed here, each from a flip-flop through at most a FIFO read multiplexer
   * - late
     - 1,100 ps
     - 1,350 ps
     - ``deq_rsp`` (23 levels after a RAM row register at the default build) and
       ``link_rd_cell`` (690 ps at the small build), ``link_rd_valid``, formed from ``wr_slot``,
       and ``adm_req_ready``, formed from ``commit``
   * - handshake
     - 1,500 ps
     - 950 ps
     - the three splice readies of gk_bufmgr, ``alloc_pop``, ``cap_req_ready``,
       ``commit_busy``, ``timer_due_pop``, ``tier`` and ``cap_ok``, each formed from a
       registered net of the receiving or another unit
   * - chained
     - 1,700 ps
     - 750 ps
     - ``credit_overflow``, formed from the credit inputs of the chip
   * - half
     - 850 ps
     - 350 ps from the falling edge
     - the packet buffer row inputs of gk_bufmgr (``buf_wr_valid``, ``buf_wr_row``,
       ``buf_wr_data``, ``buf_rd_valid`` and ``buf_rd_row``)
   * - chip
     - 750 ps
     - 750 ps
     - the ports of gk_tm (AXI-Stream, credit return, APB, ``irq_o``) and ``rst_ni``

The packet buffer row inputs of gk_bufmgr are captured on the falling edge, so their nets share
half a cycle less the uncertainty (1,200 ps). The sending unit's output delay counts from the
falling edge (``set_output_delay -clock_fall``), and gk_bufmgr sees the usual input delay from the
rising edge, which its falling-edge flip-flops capture 1,250 ps later. The chip ports keep 750 ps
for the logic outside gk_tm on each side.

The classes were chosen from the port paths of the small-build netlists (see Gakyid-TM results,
section Synthesis). Registered outputs took 100 to 600 ps there, and the deepest path from an
input to a flip-flop about 800 ps, so the registered class gives inputs the larger share. The
logic between an input and an output took at most 483 ps (a splice valid to a splice ready of
gk_bufmgr). If you add a port whose output follows an input of the unit without a
flip-flop, give its net a class later than that of the input, and give both ends of every net the
same class.

Minimum delays add up to the hold uncertainty in the same way. Every input is taken to change no
earlier than 50 ps after the edge, and every output must hold until 50 ps after the edge (a
minimum output delay of 0). Most inputs go straight to a flip-flop, while most outputs pass a
flip-flop and a port buffer first, so the outputs give their 50 ps at little cost.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Constraint
     - Value
     - Applies to
   * - Clock period
     - 2,500 ps
     - ``clk_i``
   * - Clock uncertainty, setup and hold
     - 50 ps
     - ``core_clock``
   * - Maximum input and output delay
     - by class, as above
     - every port except ``clk_i``
   * - Minimum input delay
     - 50 ps
     - every input except ``clk_i``
   * - Minimum output delay
     - 0 ps
     - every output
   * - Input drive
     - BUFx2_ASAP7_75t_R
     - every input except ``clk_i``
   * - Output load
     - 2 fF
     - every output

``rst_ni`` is timed like a data input, with recovery and removal checks, because it is
released synchronously to ``clk_i``.

Inputs that drive nothing get the same delays without the reference pin. They start no path,
and the timing step of ``make synth`` removes their delays to save run time, which crashes
OpenSTA when the removed delay has a reference pin.

An earlier set of constraints counted the port delays from a virtual clock with a fixed
source latency of 200 ps. The tree of gk_ingress inserts 227 to 304 ps at BC and 316 to 426 ps
at WC, so at WC every input path was charged up to 226 ps of skew that the top level does not
have. Hold repair after clock tree synthesis then stopped at the flow's limit of 8,224 buffers
with −50.2 ps left.

Hold at the macros
~~~~~~~~~~~~~~~~~~

The clock tree step puts the macro clock pins on a branch of their own, which is not balanced
exactly with the flip-flop branch. The macro libraries give a setup and hold time of 50 ps at
every corner. A flip-flop that drives a macro's write data without logic in between therefore
needs up to 90 ps of hold buffering at BC (gk_ingress, where the flip-flop was clocked at
254 ps and the macro at 304 ps). ``syn/config.mk`` keeps the platform's list of barred cells, so
hold repair inserts BUFx2 and not the PDK's hold buffers (HB1xp67 to HB4xp67), apart from the
layouts of gk_qmgr and gk_rtimer.

The packet buffer launches every macro input from a flip-flop on the falling edge. A rising-edge
flip-flop next to the macro is not enough, because a DFFHQNx1 drives a 5 fF macro pin in about
50 to 53 ps at BC, so a macro clock that arrives 4 ps after its flip-flop's clock needs a hold
buffer again (review case Y5). The packet buffer has about 1,400 macro input pins at the small
build, and the layout before this change could not place 471 of the 6,737 hold buffers that
clock tree synthesis inserted among its macros. From the falling edge a macro input
has about 1.2 ns of hold margin and 1.1 ns of setup margin, far more than the largest skew
between a macro and its flip-flops seen in these layouts (170 ps on gk_qmgr). Placing a delay at each flip-flop instead would have kept one buffer per
input flip-flop (1,037 at the small build), and the flow's hold repair decides where they go.

The cost is half a cycle from the row ports of gk_bufmgr to the falling-edge flip-flops, which
the half class of Port constraints splits between the sending unit and gk_bufmgr. At the small
build, ``make synth`` gives gk_bufmgr +242 ps on its worst row input, from ``buf_rd_row_i`` to a
launch register. At the sending end, gk_ingress gives +565 ps on ``buf_wr_data_o``, whose worst
path starts at the register that selects the half of the write row, and gk_egress gives +196.5 ps
on ``buf_rd_row_o``, through 18 levels from the read pointer of its descriptor FIFO.

The cell-link RAM of gk_bufmgr (8 fakeregfile_128x64 at the small build) sits behind
``gk_ram_1r1w``, whose inputs come from rising-edge logic, so its pins can still take hold
buffers.

Hold repair on gk_ingress inserted 7,992 buffers after the clock tree step and ended at
+20.0 ps. That is close to the flow's buffer limit, which the earlier run reached at 8,224
buffers. If you add flip-flops that feed the staging RAMs or the ports of gk_ingress without
logic in between, check the buffer count in the clock tree step's log.

Checks
~~~~~~

``make pnr UNIT=<unit>`` ends with ``syn/pnr_summary.py``, which fails when a report or figure
is missing, when a net is unrouted, when the router leaves a DRC violation, or when the worst
setup or hold slack at WC or BC is negative. It also prints the range of the clock tree's
insertion delay.

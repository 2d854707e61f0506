Gakyid-TM interface specification
=================================

Gakyid-TM is a traffic manager for one direction of a 100 Gb/s 5G user-plane path. It accepts
GTP-U packets from a classifier on a 512-bit AXI4-Stream port, checks them, admits or drops each
whole packet, and stores the admitted ones in a shared buffer of 256-byte cells. Where you ask for
it, the packets of a tunnel are put back into sequence order. The packets leave on a second
512-bit AXI4-Stream port in an order set by slice guarantees and weights, paced by credits that
the MAC returns. You configure the block and read its counters through an APB4 port.

Everything runs on one clock, ``clk_i``, at 400 MHz. Cycle 0 ends with the first rising edge of
``clk_i`` at which ``rst_ni`` is high, and cycle t ends with the edge t cycles later. Unless a
rule says otherwise, "a beat accepted in cycle t" means that valid and ready were both high at
the rising edge that ends cycle t.

Build parameters
----------------

The block is built at one of three sizes, selected with Verilog defines. The reorder window is
64 sequence numbers and the cell is 256 bytes in every build.

.. list-table::
   :header-rows: 1

   * - Define
     - Small
     - Mid
     - Default
   * - ``GK_NUM_SLICES`` (NUM_SLICES)
     - 8
     - 16
     - 64
   * - ``GK_NUM_FLOWS`` (NUM_FLOWS)
     - 1,024
     - 4,096
     - 16,384
   * - ``GK_NUM_CONTEXTS`` (NUM_CONTEXTS)
     - 64
     - 256
     - 1,024
   * - ``GK_NUM_CELLS`` (NUM_CELLS)
     - 1,024
     - 4,096
     - 8,192

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 24 8 8 60

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - Clock
   * - ``rst_ni``
     - in
     - 1
     - Reset, active low. Asserted asynchronously and deasserted synchronously to ``clk_i``
   * - ``s_axis_tdata_i``
     - in
     - 512
     - Ingress data, byte 0 of the packet in bits 7:0
   * - ``s_axis_tkeep_i``
     - in
     - 64
     - Ingress byte enables
   * - ``s_axis_tlast_i``
     - in
     - 1
     - Last beat of a packet
   * - ``s_axis_tuser_i``
     - in
     - 48
     - Classifier result, read on the first beat only
   * - ``s_axis_tvalid_i``
     - in
     - 1
     - Ingress beat valid
   * - ``s_axis_tready_o``
     - out
     - 1
     - Ingress beat ready
   * - ``m_axis_tdata_o``
     - out
     - 512
     - Egress data, byte 0 of the packet in bits 7:0
   * - ``m_axis_tkeep_o``
     - out
     - 64
     - Egress byte enables
   * - ``m_axis_tlast_o``
     - out
     - 1
     - Last beat of a packet
   * - ``m_axis_tuser_o``
     - out
     - 40
     - Packet fields on the first beat, zero on other beats
   * - ``m_axis_tvalid_o``
     - out
     - 1
     - Egress beat valid
   * - ``m_axis_tready_i``
     - in
     - 1
     - Egress beat ready
   * - ``credit_valid_i``
     - in
     - 1
     - Credit return from the MAC, one per cycle, no ready
   * - ``credit_units_i``
     - in
     - 8
     - Number of 64-byte units returned
   * - ``psel_i``
     - in
     - 1
     - APB select
   * - ``penable_i``
     - in
     - 1
     - APB enable
   * - ``pwrite_i``
     - in
     - 1
     - APB write
   * - ``paddr_i``
     - in
     - 16
     - APB byte address, bits 1:0 ignored
   * - ``pwdata_i``
     - in
     - 32
     - APB write data
   * - ``pstrb_i``
     - in
     - 4
     - APB write strobes
   * - ``pprot_i``
     - in
     - 3
     - APB protection, accepted and ignored
   * - ``prdata_o``
     - out
     - 32
     - APB read data
   * - ``pready_o``
     - out
     - 1
     - APB ready, low for wait states
   * - ``pslverr_o``
     - out
     - 1
     - APB error response
   * - ``irq_o``
     - out
     - 1
     - Level interrupt, registered

Ingress tuser
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Bits
     - Field
   * - 13:0
     - Flow queue index
   * - 19:14
     - Slice index
   * - 22:20
     - Class (0 to 7)
   * - 32:23
     - Reorder context index
   * - 33
     - Reorder enable
   * - 47:34
     - Packet length L in bytes, which must equal the number of bytes sent

Egress tuser
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Bits
     - Field
   * - 13:0
     - Flow queue index of the packet
   * - 19:14
     - Slice index of the packet
   * - 22:20
     - Class of the packet
   * - 36:23
     - Packet length in bytes
   * - 39:37
     - Zero

The flow, slice and class on egress are the values that the packet carried at ingress, even when
the packet was scheduled in another slice and class because of flow binding (see Queues).

Packet path
-----------

A packet that passes every check is written to the buffer, classified by the reorder engine,
appended to its flow queue and sent when the scheduler picks it and the MAC has credit. The
packet bytes leave unchanged. A packet is dropped at exactly one point and counted once, with one
of the reasons below. The code is the value of the reason in the drop counters and the
interrupt bit index.

.. list-table::
   :header-rows: 1
   :widths: 14 8 78

   * - Reason
     - Code
     - Cause
   * - ETH
     - 1
     - Ethertype after the optional VLAN tag is neither IPv4 nor IPv6
   * - IP
     - 2
     - IP header check failed
   * - UDP
     - 3
     - UDP destination port is not 2152
   * - GTP
     - 4
     - GTP-U header check failed
   * - LENGTH
     - 5
     - A length field, the byte count or ``tkeep`` is inconsistent
   * - TUSER
     - 6
     - Flow, slice or context index beyond the build
   * - FLOW_CAP
     - 7
     - The flow's cell cap would be exceeded
   * - BUFFER
     - 8
     - Neither the slice reservation nor the shared pool admits the packet
   * - DUPLICATE
     - 9
     - The sequence number is held, or was released within the last 64 numbers
   * - LATE
     - 10
     - The sequence number is behind the window and is not a duplicate

Reset and initialization
------------------------

Every register leaves reset in the same cycle. The credit port and the APB port accept transfers
from cycle 0, and nothing is accepted while ``rst_ni`` is low. Reset clears every queue, packet,
counter and credit. A packet cut by reset is lost without a drop event, and a packet in flight on
``m_axis`` is cut off without ``tlast``. The credit counter restarts at zero, so the MAC must
return its whole free space after every reset of the block.

RAM contents are not reset. After reset every unit with RAMs sweeps them, one entry per cycle.

.. list-table::
   :header-rows: 1

   * - Sweep
     - Length in cycles
   * - Free list of cells
     - NUM_CELLS
   * - Flow occupancy and caps (cap set to NUM_CELLS)
     - NUM_FLOWS
   * - Reorder context rows
     - NUM_CONTEXTS
   * - Flow table
     - NUM_FLOWS
   * - Transmit and drop counters
     - NUM_SLICES × 16

The longest sweep is NUM_FLOWS cycles in every build, and all sweeps start in cycle 0. STATUS.INIT_DONE
reads 1, and the INIT_DONE interrupt bit is set, from cycle NUM_FLOWS + 1. ``s_axis_tready_o``
is low until then. With an idle ``s_axis`` it first rises in cycle NUM_FLOWS + 2 in the default
build and in cycle NUM_FLOWS + 6 in the small and mid builds, where the free list ends its sweep
in the same cycle and the ingress must first fill its cache of free cells. No decision is made
before INIT_DONE.

Flop registers can be read and written during the sweep. A low-word counter read waits with
``pready_o`` low until INIT_DONE, and a cap command stays BUSY until the sweep of flow
occupancy and caps is done. CAP_BUSY is set only by a cap command, so it reads 0 during the
sweep until one is written. All token buckets are full from cycle 3.

Ingress
-------

Decision beat and parse
~~~~~~~~~~~~~~~~~~~~~~~

The decision beat of a packet is its second beat, or its only beat when ``tlast`` is set on the
first beat. Only the first two beats are parsed (at most 98 bytes of headers are needed). A byte
lane whose ``tkeep`` bit is low, and every lane of a second beat that does not exist, reads as
zero to the parser. The ``tuser`` of the first beat is used and ``tuser`` on later beats is
ignored.

L is the ``tuser`` length. L2 is 18 when bytes 12 and 13 hold 0x8100 and 14 otherwise. Offsets
count from the first byte of the frame.

.. list-table::
   :header-rows: 1
   :widths: 12 24 64

   * - Reason
     - Header or check
     - Condition that drops the packet
   * - TUSER
     - ``tuser`` fields
     - Flow ≥ NUM_FLOWS, slice ≥ NUM_SLICES, or reorder enable set and context ≥ NUM_CONTEXTS.
       When reorder enable is 0 the context field is not checked.
   * - LENGTH
     - ``tuser`` length
     - L < 50 or L > 9,216.
   * - ETH
     - Ethertype at L2 − 2
     - Neither 0x0800 nor 0x86DD.
   * - IP
     - IPv4 (ethertype 0x0800)
     - Version is not 4, IHL < 5, MF set, fragment offset not zero, or protocol not 17.
   * - IP
     - IPv6 (ethertype 0x86DD)
     - Version is not 6 or next header is not 17. Extension headers are therefore dropped.
   * - UDP
     - UDP header
     - Destination port is not 2152.
   * - GTP
     - GTPv1-U header
     - Version is not 1, PT is 0, or message type is not 255.
   * - LENGTH
     - Header extent
     - The last byte of the Ethernet, IP, UDP or GTP header lies beyond L. The IPv4 header is
       4 × IHL bytes (20 bytes when IHL < 5), IPv6 is 40 bytes, UDP is 8 bytes, and GTP is 8
       bytes, or 12 bytes when any of E, S or PN is set.
   * - LENGTH
     - Length fields
     - L differs from L_ip, unless L_ip < 60 and L is exactly 60 (Ethernet padding). L_ip is L2
       plus the IPv4 total length, or L2 + 40 plus the IPv6 payload length. The UDP length must
       equal the IPv4 total length minus 4 × IHL, or the IPv6 payload length. The GTP length
       must equal the UDP length minus 16.
   * - LENGTH
     - Beats up to the decision beat
     - ``tkeep`` not all ones on a beat without ``tlast``, ``tkeep`` on the ``tlast`` beat zero
       or not contiguous from bit 0, running byte count above L, or byte count at ``tlast``
       different from L.
   * - FLOW_CAP, BUFFER
     - Admission
     - The admission rule refuses the packet (see Admission).
   * - LENGTH
     - Beats after the decision beat
     - The beat rules above, checked on every later beat of an admitted packet.

The IPv4 header checksum and the UDP checksum are not checked. The packet's sequence number is
the 16-bit field at GTP offset 8, and the packet has one when the GTP S flag is set.

The first rule that holds gives the reason, in this order:

1. TUSER.
2. LENGTH for L out of range.
3. The header walk in the order Ethernet, IP, UDP, GTP. For each header, LENGTH if its extent
   passes L, otherwise its own field checks (ETH, IP, UDP or GTP).
4. LENGTH for the length fields.
5. LENGTH for the beat rules on the beats up to the decision beat.
6. FLOW_CAP or BUFFER from admission.
7. LENGTH for the beat rules on later beats.

A packet that passes rules 1 to 5 makes exactly one admission request. A packet refused by
admission is reported with the refusal reason only, even when its later beats are malformed.
The slice of a TUSER drop is not recorded, and other drops are counted against the packet's
slice.

A dropped packet is drained at full rate and is never written, except that an admitted packet
that fails rule 7 stops writing at the failing beat, so it never holds more than ceil(L / 256)
cells. Its cells and its admission charge are returned 26 cycles after its ``tlast`` beat.

Stream ready
~~~~~~~~~~~~

``s_axis_tready_o`` is a register. It is low in every cycle that follows a cycle in which one of
these holds:

* INIT_DONE is low.
* A one-beat packet was accepted, which keeps packet starts at least two cycles apart.
* The ingress staging buffer, its cache of free cells, or the tracking of packets in flight is
  near its limit.
* The reorder input, the admission release FIFO or the drop event FIFO is nearly full.
* Admission is paused after a commit.

The ingress never refuses a beat for any other reason. Note that the stream can stop in the
middle of a packet.

Admission
---------

Rule
~~~~

Admission decides for every packet, before its first write, whether the buffer takes it. N is
NUM_CELLS, n = ceil(L / 256) is the packet's cell count, f its flow and s its slice. occ_s is
the number of cells charged to slice s, R_s its reserved cells (RESERVED_CELLS) and
α_s = 2^k with k = ALPHA_SHIFT. U = Σ max(occ, R) over all slices and
free_shared = max(0, N − U). The packet is admitted when all three conditions hold:

1. Free cells: n ≤ N − Σ occ over all slices.
2. Flow cap: flow_occ_f + n ≤ cap_f.
3. Slice: either occ_s + n ≤ R_s, or both need ≤ free_shared and
   max(0, occ_s − R_s) + need ≤ α_s × free_shared, where need = occ_s + n − max(occ_s, R_s).

For k < 0, α_s × free_shared is free_shared shifted right by −k, rounded down. A dropped packet
gets FLOW_CAP when condition 2 fails, whatever the others give, and BUFFER when condition 2
holds and condition 1 or 3 fails. An admitted packet is charged n cells to occ_s and to
flow_occ_f, and the charge is returned once, by the first of these that applies:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Outcome of the admitted packet
     - Release presented to admission
   * - Sent on ``m_axis``
     - 1 cycle after its last ``m_axis`` beat is accepted
   * - LENGTH drop (rule 7)
     - 26 cycles after its ``tlast`` beat on ``s_axis``
   * - DUPLICATE or LATE drop
     - 106 cycles after its ``tlast`` beat on ``s_axis`` (the descriptor reaches the reorder
       engine 26 cycles after ``tlast`` and is released 80 cycles after that)

A commit that raises R_s while the shared pool is in use lets slice s use the raised reservation
only as other slices release cells, because condition 1 still applies.

Decision timing
~~~~~~~~~~~~~~~

Every packet that passes rules 1 to 5 is decided by one request. Let d be the cycle in which
its decision beat is accepted on ``s_axis``. The request is made in cycle q = d + 6, or
q = d + 7 for a one-beat packet, unless admission is paused (see Commit). A request in cycle q
sees the admission of every earlier packet and every release presented in cycle q − 1 or
earlier. A release presented in cycle q is not seen by that request and is seen by every later
one. Combining this with the release times gives the rule you need for the reference model.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Release source
     - Seen by the request in cycle q when
   * - Packet sent on ``m_axis``
     - its last ``m_axis`` beat was accepted in cycle q − 2 or earlier
   * - LENGTH drop after admission
     - its ``tlast`` beat was accepted on ``s_axis`` in cycle q − 27 or earlier
   * - DUPLICATE or LATE drop
     - its ``tlast`` beat was accepted on ``s_axis`` in cycle q − 107 or earlier

For example, take a packet whose second beat is accepted in cycle 2,000, so q = 2,006. It sees
the release of a packet whose last ``m_axis`` beat was accepted in cycle 2,004 but not one
accepted in cycle 2,005. It sees a LENGTH release of a packet whose ``tlast`` was in cycle
1,979, and a DUPLICATE release of a packet whose ``tlast`` was in cycle 1,899, but not those of
cycles 1,980 and 1,900. For a one-beat packet accepted in cycle 2,000 every bound is one cycle
later.

Drop events for rules 1 to 6 are sent 11 cycles after the decision beat (12 for a one-beat
packet). A LENGTH drop for rule 7 is sent 26 cycles after ``tlast``, and DUPLICATE and LATE
drops 106 cycles after ``tlast``. Only one ingress drop event is sent per cycle, so an ingress
drop event can be up to three cycles later than stated. These times matter only for the
counters and interrupts.

Caps and releases of one flow
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A request and a cap access never meet in one cycle. When both are due, the request goes first
and is decided with the old cap, and the cap access is made in the next cycle. A cap write
therefore applies to every request in cycle a + 2 or later, where a is the access cycle of the
CAP_CMD write, and never to a request in cycle a + 1 or earlier. Releases from the three
sources can arrive in one cycle, for one flow or one slice, and are all applied. Their order
does not matter.

Commit
~~~~~~

A commit (see Commit under Registers) written with access cycle a takes effect in cycle
c = a + 1. Admission is paused in cycles c to c + 3. A request accepted before cycle c is decided
with the old reserved counts and alpha shifts, and a request in cycle c + 4 or later with the
new ones. The request also fixes the reordering settings of the packet (see Settings carried by
a packet under Reordering), so one commit splits the packet stream at the same packet for
admission and reordering. ``s_axis_tready_o`` is low in cycles c + 1 to c + 4 because of the
pause. Releases are taken as usual during the pause.

Every packet that passes rules 1 to 5 makes its request in a decision slot, and so does a packet
dropped by rules 1 to 5, without a request. Slots are taken in packet order, and slot k is taken
in the first cycle t_k that is at or after its due cycle q_k (d + 6, or d + 7 for a one-beat
packet) and at or after t_(k-1) + 2, and that lies outside the pause when slot k holds a request.
The pause therefore holds a rule 1 to 5 drop only when a request is ahead of it. Without a
commit t_k = q_k. The drop event of a rule 1 to 6 drop is sent in cycle t_k + 5.

The descriptor of an admitted packet, and the release and drop event of a rule 7 failure, are
sent in cycle max(``tlast`` + 26, t_k + 19), where ``tlast`` is the cycle in which the packet's
last beat was accepted. A slot that is not late never delays them, because q_k is at most
``tlast`` + 7. A DUPLICATE or LATE release is presented 80 cycles after its descriptor is sent,
in cycle max(``tlast`` + 106, t_k + 99).

For example, a COMMIT write whose access cycle is 5,000 puts the new set in force from cycle
5,001 and pauses admission in cycles 5,001 to 5,004. A request due in cycle 5,002 is made in
cycle 5,005 and decided with the new set, and a request due in cycle 5,006 is made in cycle
5,007. If instead a one-beat packet is accepted in cycle 4,996, its request is due in cycle
5,003 and made in cycle 5,005. Its descriptor is sent in cycle 5,024 rather than 5,022, and a
DUPLICATE release of it is presented in cycle 5,104 and seen by requests from cycle 5,105 on.

Reordering
----------

A packet takes part in reordering when its ``tuser`` reorder enable bit is set. When the bit is
clear the context index is ignored and the packet passes through as it arrives. A packet with
the bit set uses the context named by its ``tuser``, and each context keeps the next expected
sequence number E, a map of the held numbers in the window [E, E + 63], a map of the numbers of
[E − 64, E − 1] that were released, and a forward map described below.

Classification
~~~~~~~~~~~~~~

With the ``tuser`` bit set, the context is flushed when the REORDER_EN that the packet carries
(see Settings carried by a packet) is 0 or the packet has no sequence number. A flush releases every held packet in sequence order, then the
packet itself, and leaves the context unsynced. The first packet on an unsynced context syncs
it: E is set to one past the packet's number and the packet is released. All 64 numbers
behind E are marked as released only for the packet's own number. The other 63 are placed in
the forward map.

On a synced context the offset d = (seq − E) mod 2^16 selects the action:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - d
     - Action
   * - 0
     - DUPLICATE if slot E is held. Otherwise the packet is released, then the held run after
       it, and E moves past the run.
   * - 1 to 63
     - DUPLICATE if its slot is held. Otherwise the packet is held, unless the held-cell cap
       refuses it.
   * - 64 to 32,767
     - E advances to seq − 63. Held packets below the new E are released in order and holes are
       skipped. The held run at the new E is released, and the packet is then handled as
       d = 0 or as a hold.
   * - 32,768 to 65,535
     - DUPLICATE if the number is in the released map. A number in the forward map is released
       at once and marked released (forward once). Anything else is LATE.

Every move of E, whether by an in-order packet, a jump, a held-cell advance or a timeout,
releases the held run that starts at the new E, so slot E is never held between operations. When
E passes a number while the context is synced, that number's forward bit is cleared. A number is
therefore forwarded at most once, and only when it lies behind the number that synced the
context. Sequence numbers wrap from 65,535 to 0 inside the window.

Releases leave in classification order. Within one classification the released packets leave
in sequence order, starting from the lowest.

Held-cell cap
~~~~~~~~~~~~~

The held cells of each slice are counted. A packet that would be held is refused when the held
cells of its slice plus its own cells exceed the HELD_CAP that the packet carries, or when its context already
holds packets of another slice. A refused packet advances its context to itself: everything held
below it is released in order, holes are skipped, the packet is released, and so is the held run
after it. The count used is the one before the classification, so cells released by a jump in
the same classification do not count in the packet's favour. The count falls when a
classification releases a held packet.

Note that a context holds packets of one slice at a time. A tunnel carries one PDU session of one
slice, so this only matters for a misconfigured classifier.

Enabling under traffic
~~~~~~~~~~~~~~~~~~~~~~

A packet that carries REORDER_EN 0 flushes its context and leaves it unsynced,
so E is never stale when reordering is enabled again. The first packet after the change syncs
the context. A packet that was overtaken across the change arrives behind E, is found in the
forward map and is released instead of being dropped as LATE. It leaves after the packet that
synced the context. The same rule covers the first packets of a new tunnel.

Settings carried by a packet
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

REORDER_EN and HELD_CAP of the packet's slice and TIMEOUT_TICKS are read at the packet's
admission request, together with RESERVED_CELLS and ALPHA_SHIFT, and travel with the packet to
the reorder engine. The classification of a packet uses the values it carries, whatever the
active set holds when the packet is classified. A commit that takes effect in cycle c therefore
applies to every packet whose admission request is made in cycle c + 4 or later, and to no packet
whose request was made before cycle c, even when that packet is classified after the commit.
Commits that follow each other while packets are still on their way behave the same way, because
each packet carries its own copy. For example, with a COMMIT access in cycle 5,000 that clears
REORDER_EN of slice 3, a packet of slice 3 whose request was made in cycle 4,998 is still
reordered, and the next packet of slice 3, requested in cycle 5,005 or later, flushes its context.

A packet that is not admitted never reaches the reorder engine, so its settings do not matter.

Hole timeout
~~~~~~~~~~~~

Ticks are 256 × TICK_FACTOR cycles long and follow each other without a gap. The tick counter
counts periods of 256 cycles from the cycle that the Timing table below gives for the first
period. A tick ends with the first period that brings its length to at
least TICK_FACTOR periods, compared with the TICK_FACTOR in force in the last cycle of that
period. A commit that changes TICK_FACTOR therefore applies to the tick in progress from the end
of the current period. For example, with TICK_FACTOR 4 and a tick that has lasted 2 periods, a
commit to 2 ends the tick with the current period, and a commit to 8 stretches it to 8 periods.

A context is armed when a classification leaves it holding packets and it was not armed, or moves
its E while it still holds packets. The context then takes the TIMEOUT_TICKS carried by the packet
of that classification and keeps it until a later classification arms it again. A timeout that
arms the context again uses the value the context keeps. With T the value the context keeps, a
timeout fires more than T ticks and at most T + 1 ticks after the classification that armed the
context, plus the time needed to issue the timer event. The arming classification follows the
issue of its descriptor, 1 to 70 cycles after the descriptor arrives. A timeout moves E to the
first held number, releases the held run from there and sets the TIMEOUT_SKIP interrupt bit. The
context is armed again if it still holds packets. When TIMEOUT_TICKS is lowered, a context that
was armed before can still fire as late as the old timeout.

Timer events come from a wheel. An armed context that has no wheel entry is placed on the wheel
for the tick in which its timeout is due. Cancellation is lazy. A context that empties, is
flushed or is armed again for a later tick keeps its entry until the entry's tick, and the entry
then takes a timer event of its own. That event removes the entry, and it fires the timeout if
the context is due or places the context again for its later tick. Timer events are issued in
the order of their ticks, and within one tick in the order in which the contexts were placed.
Each event waits for the wheel entries ahead of it and gives way to at most 3 descriptors in a
row. The Timing table below bounds the TIMEOUT_SKIP event of a timeout that fires, where n is
the number of wheel entries ahead of its event. These are the contexts placed on the wheel for
the same tick before it, or for an earlier tick, whose timer events had not been issued when its
tick started. They include contexts that have since emptied, been flushed or been armed again
for a later tick.

An arrival and a timer event for one context that meet are applied arrival first. If the arrival
moves E and the context still holds packets, the context is armed again and the timeout does not
fire in that pass. A packet exactly 64 ahead that meets its context's timeout gives the same
releases in either order, and only the number of TIMEOUT_SKIP events depends on it.

Timing
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Event
     - Cycle
   * - Descriptor of a good packet reaches the reorder engine
     - max(``tlast`` + 26, t_k + 19), where t_k is the cycle of its decision slot (see Commit
       under Admission), so ``tlast`` + 26 without a commit
   * - DUPLICATE or LATE drop and its release
     - 80 cycles after the descriptor, so ``tlast`` + 106 when the slot was on time
   * - Released packet offered to the flow queues, with an empty release queue
     - ``tlast`` + 36 or + 37
   * - First 256-cycle period of the hole timer starts
     - The cycle before ``s_axis_tready_o`` first goes high after reset (cycle t0)
   * - Tick k starts, with one TICK_FACTOR F in force since reset
     - t0 + 256 × F × k
   * - TIMEOUT_SKIP event of a timeout (see Interrupts), with n wheel entries ahead of its timer
       event
     - At most 11 + 8n cycles after the first cycle of the tick of its wheel entry

An in-order packet on a context with reordering on takes the same path as a packet with reordering
off and gains no latency over it. The latency is counted from the ``tlast`` beat on ``s_axis`` to
the first beat on ``m_axis``, and the limit of 4 cycles on the gain applies only to a packet that
nothing else delays. Such a packet is released by its own classification, no other packet is in the
block from its first beat on ``s_axis`` to its first beat on ``m_axis``, the credit counter covers
its beats when its ``tlast`` is accepted, and ``m_axis_tready_i`` is high in every cycle from its
``tlast`` to its first ``m_axis`` beat. Under ``m_axis`` backpressure the sink sets the latency, so
no figure applies there. The release queue holds one handle per cell of the build and never refuses
a release.

Queues
------

Every flow has one packet queue. A flow that is empty when a packet reaches it is bound to that
packet's slice and class, and later packets join the flow where it is bound, whatever their own
slice and class, until the flow empties. The scheduler serves a packet in the slice and class of
its flow binding. Accounting (admission release, transmit counters, held cells) always uses the
packet's own slice, and the egress ``tuser`` carries the packet's own fields.

Within one slice and class the flows are served by deficit round robin in surplus form, with
quantum FLOW_QUANTUM. A flow that becomes non-empty joins the tail of its list with its deficit
set to the quantum. The length of each packet served from the head flow is subtracted from
its deficit. A flow
that empties leaves the list and its deficit is cleared. A flow whose deficit reaches zero or
below gets the quantum added and moves to the tail, except that a flow alone in its list stays at
the head. Otherwise the flow stays at the head. Packets of one flow leave in the order they were
released by the reorder engine.

Scheduler
---------

The scheduler makes at most one decision every two cycles. Each decision first picks a slice and
then sends the head packet of that slice, which was fetched ahead of time by the class picker.
No decision starts while the decided work that has not yet left on ``m_axis`` holds 32 cells
or more (see Decided work). This keeps the link time queued ahead of a new decision short.

Formats
~~~~~~~

A weight cost is a 14-bit length in bytes times the 22-bit INV_WEIGHT, so it is below
C = 9,216 × 2^22. A committed cost is the length times COMMIT_INV_RATE, which is at most 2^23, so
it is at most Cc = 9,216 × 2^23, below 2^37.

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - Value
     - Format
     - Meaning
   * - INV_WEIGHT
     - 22-bit integer
     - round(2^22 / weight), or 2^22 − 1 for weight 1, so 1,024 for weight 4,095
   * - Effective weight E
     - Real
     - 2^22 / INV_WEIGHT, the weight by which the scheduler and the fluid reference share the
       excess
   * - COMMIT_INV_RATE
     - 24-bit integer
     - Cycles per byte at the committed rate in units of 2^-15 cycle, that is
       round(2^30 / COMMIT_RATE), from 1,049 to 2^23 for the rates that can be set
   * - Rates
     - Q12.12
     - Bytes per period of 8 cycles, so COMMIT_RATE counts 2^-15 bytes per cycle
   * - Depths
     - 20-bit integer
     - Bytes
   * - S, F, V
     - 40-bit modular
     - Virtual time, compared by the sign of the 40-bit difference
   * - D, now, committed key
     - 39-bit modular
     - Real time in units of 2^-15 cycle, compared by the sign of the 39-bit difference. now
       advances by 2^15 every cycle from 0 at reset

The weight cost of a packet is length × INV_WEIGHT and its committed cost
length × COMMIT_INV_RATE. The link cost, by which V advances, is given under Selection. A decision uses the set in force when it starts, for
head packets fetched before a commit as well (see Changes at a commit).

Rounding INV_WEIGHT to an integer moves the effective weight of a slice by at most
0.5 / INV_WEIGHT of its weight, which is below 0.049% at every weight from 1 to 4,095 (the
largest error is at weight 4,094). Slices share the excess by their effective weights, and every
check of the share uses them.
INV_WEIGHT can be set from 1,024 to 2^22 − 1, that is from weight 4,096 down to weight 1, and
other values are refused (see APB transfers).

A nonzero COMMIT_RATE can be set from 128 to 1,024,000, that is from 2^-8 bytes per cycle
(12.5 Mb/s at 400 MHz) to 31.25 bytes per cycle, the 100 Gb/s line rate. Other nonzero values are
refused (see APB transfers). At the lowest rate COMMIT_INV_RATE is 2^23 (256 cycles per byte),
and a maximum packet costs Cc, which is 2,359,296 cycles. At 100 Mb/s a 9,216-byte packet already
costs 294,912 cycles, about 2^33.2 units, so a 32-bit D would wrap within one packet.

Rounding COMMIT_INV_RATE to an integer moves the deadlines of a slice by at most
0.5 / COMMIT_INV_RATE of their spacing, which is COMMIT_RATE / 2^31 of the rate. The error is
largest at the highest rate and falls in proportion to the rate:

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Committed rate
     - COMMIT_INV_RATE
     - Largest rounding error
   * - 100 Gb/s (COMMIT_RATE 1,024,000)
     - 1,049
     - 0.048%
   * - 49.35 Gb/s (505,344)
     - 2,125
     - 0.024%
   * - 10 Gb/s (102,400)
     - 10,486
     - 0.0048%
   * - 12.5 Mb/s (128)
     - 8,388,608
     - 0.000006%

The widths of D, now and the key follow from the ranges derived under Ranges. Every D, and so
every key, lies within [now − LAG, now + Cc]. The spread Cc + LAG = 7.7 × 10^10 + 3.4 × 10^10
must stay below the 39-bit half range of 2^38 = 2.75 × 10^11, which it does with 1.6 × 10^11
units to spare.

Class picker
~~~~~~~~~~~~

Within a slice the picker chooses:

1. class 0 if it has packets and its class 0 cap bucket holds tokens, or CAP0_RATE.UNLIMITED is
   set,
2. otherwise class 1 under the same rule with the class 1 cap,
3. otherwise the class at the DRR pointer among classes 2 to 7, if it has packets and its deficit
   is above zero.

The DRR among classes 2 to 7 is in surplus form with quantum CLASS_QUANTUM of the class. When
the class at the pointer cannot be served, the pointer moves to the next class with packets in
round-robin order and that class is credited its quantum. A class left empty has its deficit
cleared. The real length is debited when the packet is fetched, and a deficit can be overdrawn by
picks in flight, with the debt carried into the next round. A class 0 or 1 pick takes 9,216
bytes from its cap at once and gives back 9,216 minus the real length when the packet is
fetched, so picks in flight never overrun a cap by more than one maximum packet.

Each slice holds up to 10 fetched head packets. A packet that arrives in a higher class waits
behind at most those packets.

Tiers
~~~~~

A slice with a fetched head packet is in the committed tier while its committed bucket and its
peak bucket both hold tokens (above zero) and neither COMMIT_RATE nor COMMIT_INV_RATE is zero. It
is in the excess set while its peak bucket holds tokens and its committed bucket does not, or
either of the two is zero. You must set COMMIT_INV_RATE to round(2^30 / COMMIT_RATE), because the
bucket refills at COMMIT_RATE while the deadlines are spaced by COMMIT_INV_RATE, and the
guarantee is given only for that pair.
Otherwise it is not served.

A slice without a head packet that competes is placed in a tier by its buckets under the same
rule. That tier is read only by W_x and by the hold (see Selection).

A decision sees every bucket with the debits of all earlier decisions taken. For a decision whose
second cycle is b, the bucket contents are those at the start of cycle b − 2, so they include
every refill made in cycle b − 3 or earlier, and the packet of the decision whose second cycle
was b − 2 is taken from them. Only the bucket that decision debited loses that packet (see
Shaper).

Selection
~~~~~~~~~

The winner of a decision is:

1. the committed slice with the smallest key D,
2. otherwise the excess slice with S ≤ V that has the smallest F,
3. otherwise the excess slice with the smallest S, ties broken by F.

Ties left after these rules go to the lower slice number. Eligibility (S ≤ V) uses V as it is in
the decision's first cycle, before an update made in that cycle. With decisions back to back that
is V after decision k − 3 for decision k, because V of the two decisions before is still being
computed when decision k starts. Rule 3 keeps the scheduler busy when that lag leaves no slice eligible.

A slice is pending while it holds a packet that the scheduler has been told of and that has not
started on ``m_axis`` (see Fluid reference for the cycle in which a packet starts). Such a packet
is counted in one of the slice's classes, is being fetched, waits in its head FIFO, or has been
decided and has not started. A pending slice can be without a head packet that competes, when its
released packets are all decided or its next head is still being fetched. The fluid reference
counts it as backlogged all that time, so W_x counts it and a decision can be held for it, as
given below. A slice becomes pending in the second cycle after the cycle in which the enqueue
note of a packet reaches the scheduler. It stops being pending in the third cycle after the
first beat of the last packet that kept it pending.

The key D is the deadline of the last packet that the slice sent on a committed decision, which
is the time at which its head packet starts when the slice is served at exactly its committed
rate. The cost of the head packet is not part of the key, so a slice of long packets is not
put behind a slice of short packets whose deadlines fall later.

On a committed win, S and V are unchanged and F is reloaded as S + weight cost of the new head. D
becomes the deadline of the packet served. Before the cost is added, D is held within
[now − LAG, now], where LAG = 2^35 units (2^20 cycles). now is sampled in the first cycle of the
decision, and the bounds are taken by the sign of the 39-bit difference::

   D = min(max(D, now − LAG), now) + committed cost of the packet served

D is not raised to now at a win, so a slice that has waited behind other committed slices keeps
its earlier deadlines and catches up. A slice that was served ahead of its deadlines while the
link had room is cut back to now at its next win, so it carries no lead into a later
competition (review case V2). In every odd cycle, whether or not a decision ends in it,
a slice that does not win takes D = now when it is outside the committed tier and its D is at or
behind now, and otherwise D = now − LAG when its D is behind now − LAG. An excess winner takes
D = now − LAG in that cycle when its D is behind now − LAG, and keeps D otherwise.

On an excess win, S becomes the old F and F becomes S + weight cost of the new head. V follows
the slices that share the excess. For a decision whose first cycle is c, W_x is the sum of the
effective weights E, under the set that the decision uses, of these slices:

* every slice that rules 2 and 3 compare in cycle c,
* every pending slice in the excess tier whose head packet does not compete in cycle c (it has no
  head, its head is still loading, or it was raised),
* every other slice in the excess tier whose head packet does not compete in cycle c and whose S
  was above V in cycle c − 1.

The last group is counted because the fluid reference goes on serving a slice whose last packet
went out ahead of its fluid share until V reaches the finish of that packet. V must therefore
advance as if that slice were still backlogged.

min S is the S of the slice found by rule 3 in cycle c. The winner of an excess decision is one
of the compared slices, so W_x is at least its own E. V is updated in cycle c + 4, which is the
first cycle of decision k + 2 when decisions are back to back, as follows::

   link cost = min(length × 2^22 / W_x, weight cost of the packet served)
   t = V + link cost
   V = min(max(t, min S), min S + C), and never below the old V

A slice alone in W_x therefore moves V by its own weight cost, less the rounding below. The
design forms length × 2^22 / W_x from the effective weights and a reciprocal of W_x,
and the value it uses is never above the exact quotient and may be below it by at most 2^-11 of the quotient and one unit. The quotient is at
least 1,024 units for a 64-byte packet, so that is within 0.15% at every weight and within 0.06%
for packets of 1,024 bytes or more. A link cost that is too small only delays V until min S
takes it up, while one that is too large would never be taken back. The W_x of a decision is never taken from another decision, because a sum that
lags a change of the set by one decision moves V by a whole C when a heavy slice joins a light
one, and V never comes back (review case S1).

In the cycle in which V is updated, every slice whose S is below the new V − C takes S = V − C,
whether or not it holds a head packet or is pending, and a slice that is not pending takes S = V
when its S is below the new V. These are the raises of the update. A decision whose first cycle is
the update cycle compares the S and F from before the raises. A raised slice reloads F = S + weight
cost of its head in the cycle after the update and does not count as in the excess set in that
cycle. If a raised slice wins that decision, it keeps the raised S when that is larger than the S
the win gives it (its old F on an excess decision). F then becomes the S it keeps plus the weight
cost of its new head, in the second cycle of the decision, as for every winner, so a raised winner
takes part in the next decision like any other slice.

A slice leaves the excess set when it has no head packet that competes or its tier changes.
While a slice is not pending, its S is set to V whenever V has reached it, so a slice joins at
S = max(S, V) in the cycle in which it becomes pending. A pending slice keeps its S apart from the
raise to V − C and the scale at a switch (see Changes at a commit). It keeps it also while it has
no head packet, while it holds a head packet outside the excess set (in the committed tier or
without peak tokens) and when a newly fetched head first appears, so a committed visit neither
earns nor loses excess share beyond C. A newly fetched head at an empty slice competes from the
decision after the next one.

A pending slice without a head packet keeps its S no further below V than one maximum cost under
its own weight. In the second cycle of every decision slot its S is set to V − 9,216 × INV_WEIGHT
when it lies below that. A rule 3 update takes V to the least S of the
slices compared, which can pass the S of a slice whose head is still on its way, and without
this bound the slice would keep the whole distance as a claim on the excess.

A decision is held when all of these are true in its first cycle:

* the count of decided cells, as the start condition of Decided work reads it, is at least
  H = 31 cells, one below the limit,
* no committed slice competes and no excess slice is eligible, so the winner would come from
  rule 3,
* some pending slice in the excess tier has no head packet.

A held decision has no winner, sends nothing and makes no win update of S, F or D. V is not updated
for it, and the next decision slot tries again. Without the hold, rule 3 would give the link to a
slice that leads V while a slice that the fluid reference counts as backlogged waits for its next
head. A hold ends when the count falls below H, when a head of the pending slice arrives or when
that slice stops being pending. Because H is the count that Decided work needs to carry the credit
returns it covers, a hold never keeps decided work below that count, and every decision slot
below H that has a slice ready in a tier makes a decision.

Committed slices that all hold tokens share the link by key. Because D is not cut back to now
while it lags, the deadlines of a slice are spaced by its own committed cost and follow the bytes
it has been given. A slice that bursts alone from a full bucket has D cut back to now at every
win, so a slice that arrives later with D = now is not put behind it (review case R2, measured
by ``make tb-uc2_guarantee``). The settings for which the committed guarantee is given are stated
under Committed guarantee.

Ranges
~~~~~~

These ranges keep every modular compare valid, and the design asserts them in every bench.

In every cycle every slice has S ≥ V − C, and every slice in the excess set has S ≤ V + 3C and F ≤ V
+ 4C. Outside the update of V no S falls below V − C, because a win moves it to the old F or keeps
it, a raised winner keeps the raised S, a pending slice keeps its S, a slice that is not pending is
set to V, and the switch leaves an S within Cw of V, which is within C of V. The raise in the
update cycle restores S ≥ V − C for every slice. For the upper bound, a rule 2 winner
had S at or below a V that is never newer than the present one and takes S = F ≤ V + C. A rule 3
winner takes at most min S + C, and the update of its decision brings V to at least min S. Between a
win and that update, the same slice can win the two decisions that start before it, so its S leads V
by at most 3C, and F adds one more cost. A slice that leaves the excess set and stays pending keeps
its S while V never falls, so it returns within the same bound. A pending slice without a head lies
at most one maximum cost under its own weight below V, which is within C of V.

An update moves V by at most max(C, min S − V) ≤ 3C. Eligibility compares S with a V that is at
most two updates old, so S − V lies within [−C, 9C] there. Rule 3 compares S values within
[V − C, V + 3C], and rule 2 compares F values of eligible slices within [V − C, V + C]. No compare
therefore spans more than 9C = 3.5 × 10^11, below the 40-bit half range of 2^39 = 5.5 × 10^11.

D only moves at a committed win, in the odd-cycle updates above, and at a switch, which keeps it.
A win leaves D at most now + one cost, so neither D nor the key, which is D, ever leads now by
more than Cc. D falls behind now only while the slice stays in the committed tier or wins excess
decisions, and never by more than LAG and two cycles. Keys therefore lie within
[now − LAG, now + Cc], a spread of 1.11 × 10^11 units, below the 39-bit half range of
2.75 × 10^11. Under the conditions of Committed guarantee a slice in the committed tier falls
behind by at most the start lag J given there (under 20,000 cycles with 64 slices), so the LAG
bound acts only after a long credit stall, a mismatched COMMIT_INV_RATE or rates beyond the
link.

Committed guarantee
~~~~~~~~~~~~~~~~~~~

A slice with committed rate R = COMMIT_RATE / 2^15 bytes per cycle starts at least
R × 65,536 − 9,216 bytes in every window of 65,536 cycles that lies inside one of its backlogged
periods (see Fluid reference for how the windows are placed and the cycle in which a packet
starts), provided that the committed settings meet both conditions below. The guarantee assumes
that the MAC returns credits at the line rate, so that the link never waits for credit while a
decided packet waits, that PEAK_RATE is unlimited or not below COMMIT_RATE, and that
COMMIT_INV_RATE is paired with COMMIT_RATE (see Tiers). The derivation is in the Gakyid-TM
design notes, section Committed bound.

The line rate is 31.25 bytes per cycle, and the MAC spends 20 bytes of preamble and gap on every
packet. For every committed slice j, s_j is the shortest and ℓ_j the longest packet that the slice
sends.

1. The committed rates fit the link in packet bytes, each at its own shortest packet::

      sum over committed j of R_j × (s_j + 20) / s_j  ≤  31.25

2. Every committed slice i with R_i × 65,536 above 9,216 has room for its own packet and for
   the largest start lag J_i of its packets::

      max(ℓ_i, 50 × R_i) + R_i × J_i + 32,768 × R_i / COMMIT_INV_RATE_i  ≤  9,216

      J_i = Q + 16 + sum over committed j of (ℓ_j + 20) / 31.25   (cycles)

      Q = (9,236 + (N − 1) × 276) / 31.25   (cycles)

   The sum runs over every committed slice, slice i included. N is the limit of 32 decided
   cells (see Decided work), so Q is 569.3 cycles. The term 50 × R_i covers the window that
   opens with the backlogged period, in which the first packet starts up to 50 cycles after its
   release. The last term is the rounding of COMMIT_INV_RATE, at most 977 bytes at the line
   rate.

A slice whose R_i × 65,536 is at most 9,216 bytes is owed nothing in a window and needs no room of
its own, but it counts in condition 1 and in the J_i of every other slice. The committed depth of
a slice enters neither condition, because the key spaces the decisions of a slice by its rate
whatever its tokens, and the bucket only decides whether the slice competes.

Condition 2 limits the rate of a slice that sends long packets. A slice that sends 9,216-byte
packets meets it only at rates up to 9,216 / 65,536 bytes per cycle (450 Mb/s), and a slice of
1,518-byte packets beside one other committed slice of 1,518-byte packets up to 11.079 bytes per
cycle (35.5 Gb/s). The settings below show where each condition binds. The rates of the first
and fourth rows lie just above the edge of condition 2, which for those slices is at 11.079 and
7.798 bytes per cycle.

.. list-table::
   :header-rows: 1
   :widths: 34 12 12 20 22

   * - Committed slices
     - Condition 1, left side
     - Condition 2, largest left side
     - Outcome
     - Test
   * - 2 at 11.363 bytes per cycle, 78 to 1,518 bytes
     - 28.553
     - 9,417
     - Outside condition 2 by 201 bytes
     - ``make tb-guarantee_edge_2``
   * - 8 at 3.831 bytes per cycle, 1,024 to 1,518 bytes
     - 31.250
     - 5,284
     - Inside, condition 1 binds
     - ``make tb-guarantee_edge_8``
   * - 64 at 0.479 bytes per cycle, 1,024 to 1,518 bytes
     - 31.249
     - 3,307
     - Inside, condition 1 binds
     - ``make tb-guarantee_edge_64``
   * - 2 at 7.939 bytes per cycle, 1,024 to 1,518 bytes, beside one at the lowest rate with a
       1,048,575-byte bucket and 9,216-byte packets
     - 16.193
     - 9,356
     - Outside condition 2 by 140 bytes
     - ``make tb-guarantee_edge_deep``
   * - 2 at 15.42 bytes per cycle, 1,518 to 9,216 bytes
     - 31.250
     - 27,597
     - Outside condition 2 by 18,381 bytes
     - ``make tb-guarantee_fit_2``
   * - 0.285 bytes per cycle of 9,216 bytes beside 30.56 of 1,518 bytes (review case Y4)
     - 31.246
     - 30,884
     - Outside condition 2 for both slices, by up to 21,668 bytes
     - ``make tb-guarantee_y4``

Shaper
~~~~~~

Each slice has a committed bucket, a peak bucket and a cap bucket for each of classes 0 and 1.
Every bucket is refilled by its rate, up to its depth, in every cycle that is a multiple of 8,
except after a commit (see Changes at a commit). A committed decision takes the packet length
from the committed and the peak bucket, and an excess decision from the peak bucket. The
UNLIMITED bit of PEAK_RATE, CAP0_RATE or CAP1_RATE holds that bucket full, for PEAK_RATE from the
switch to the set that holds it (see Changes at a commit). A change of depth does not refill a
bucket, and tokens above a lowered depth are clipped at the next refill.

A peak or cap depth below rate + 9,216 bytes is treated as that minimum. A committed depth below
rate + 36,864 bytes (four maximum packets) is treated as that minimum, so that a refill never clips
tokens that a backlogged committed slice is owed. The floor follows from the longest wait of a
slice that holds committed tokens. Decisions never stop for a commit, so the slice waits only on
the link time queued ahead of it. A decision starts only while fewer than 32 cells are decided
ahead of the link (see Decided work), and a decision adds at most 36 cells. When the slice enters
the committed tier, the cells queued ahead of it are those below the limit, the decision that
passed it and the decision already started when the slice's tokens rose above zero, at most 31 + 2
× 36 = 103 cells. That is 26,368 bytes, within four maximum packets, and also within three (27,648
bytes), so the floor of four keeps one maximum packet more than this wait needs. From then on the
slice wins every decision slot, or shares the slots by key with other committed slices. Because the
committed rates add up to no more than the link rate, its tokens grow by at most the link time
queued ahead of it, and they are never more than one maximum packet below zero.

Changes at a commit
~~~~~~~~~~~~~~~~~~~

The scheduler orders the slices by the departure settings: INV_WEIGHT, with the effective
weight E that W_x sums, COMMIT_INV_RATE, whether COMMIT_RATE or COMMIT_INV_RATE is zero, and PEAK_RATE.UNLIMITED. It keeps its own copy of
them, the set in force, which every decision uses. After a commit it recomputes the costs of
every fetched head packet with the committed set while decisions go on at the full rate with the
set in force. When the recompute ends, every slice switches to the committed set in one cycle,
the switch cycle w, between two decisions. Decisions never stop for a commit.

A decision starts in its first cycle, which is even, and ends in its second cycle, which is odd.
A recompute that starts in cycle s takes the active set of cycle s and ends with the switch to it
in cycle w, the first odd cycle at or after s + NUM_SLICES + 4. A COMMIT write with access cycle
a starts a recompute in cycle s = a + 1 when none is running, so that w is the first odd cycle at
or after a + NUM_SLICES + 5 (a + 69 in the default build, a + 13 in the small build). Every
decision that starts in cycle w − 1 or earlier uses the old set, and every decision that starts
in cycle w + 1 or later uses the new set for every packet it compares or serves, including the
packets fetched before the commit.

The switch changes the slice state as follows:

* The decision that ends in cycle w is completed with the old set. Its winner is charged the old
  costs of the packet served, so S, V and D move as the Selection rules give with those costs.
* A slice whose INV_WEIGHT in the new set differs from the one in force has S − V scaled by the
  ratio of the new to the old INV_WEIGHT, so that its lead or lag in bytes (its claim) is kept,
  and held within one maximum weight cost under the new INV_WEIGHT around V. In cycle w, after S
  has moved as the decision that ends in w gives it, such a slice takes::

     Cw = 9,216 × new INV_WEIGHT
     Cold = 9,216 × old INV_WEIGHT
     S = V + Cw                  when S − V > Cold
     S = V − Cw                  when S − V < −Cold
     S = V + q × (S − V)         otherwise

  V is V in cycle w, which is the V that eligibility reads for the decision that starts in cycle
  w + 1. The rule applies with or without a head packet and in every tier, and to the S that a
  winner of that decision takes from its old F. A slice set to V in cycle w stays at V. The
  scale q lies within [(1 − 2^-7)(1 − 2^-12), 1] of new INV_WEIGHT / old INV_WEIGHT, and the
  product q × (S − V) is rounded down by less than 256 units. A kept lead is therefore at most
  0.81% and 0.25 bytes smaller than the old one, a kept lag at most 0.81% smaller and 0.25 bytes
  larger, and S stays within Cw of V.
* Every slice, the winner included, takes F = S + weight cost of its head packet from the new
  costs, exactly as after a decision. A slice whose S was scaled by the rule above forms F from
  the scaled S in the same cycle w. D, and so the committed key, and V are not changed by the switch
  itself, and neither is the S of a slice whose INV_WEIGHT stays the same. The new
  COMMIT_INV_RATE applies to the committed cost that the next committed win adds to D.
* The W_x of the decision that starts in cycle w + 1 and of every later decision sums the new
  effective weights. V updates of decisions that started before the switch use the W_x of their
  own first cycle, under the old set.
* The tiers of the decision that starts in cycle w + 1 are taken from the buckets by the Tiers
  rule with the new COMMIT_RATE and COMMIT_INV_RATE (zero or not) and PEAK_RATE.UNLIMITED.

The decision that starts in cycle w + 1 compares the scaled S and the F formed from it, so a
slice whose S was scaled takes part in it like any other slice. S − V is measured in virtual
time, in which a byte of the slice costs INV_WEIGHT, so without the scale a change of weight
would multiply the claim in bytes by old / new INV_WEIGHT. For example, a slice of weight 1 that
has just won leads V by up to one of its packets. If its INV_WEIGHT changes to 1,024 (weight
4,095), the same distance is 4,096 of its new packets. With the scale it keeps a lead of one
packet. In the same way a slice that lags V at weight 4,095 keeps its catch-up when its weight
drops. The hold at Cw is reached only by a claim above one maximum packet, which the Ranges allow
for a slice that won decisions ahead of V.

A recompute runs from its start cycle s to its switch cycle w. A COMMIT write whose cycle a + 1
falls in that range neither cancels nor delays it. The running recompute ends with the switch to
its own set in cycle w, and a new recompute starts in the same cycle w with the active set of
cycle w, which is the newest committed set. Its switch is in cycle w + NUM_SLICES + 4.
Several commits during one recompute start one new recompute, so a set that is replaced before
its recompute starts is never used by a decision. The settings of a commit, or those of a later
commit, are therefore in force from a switch no later than cycle a + 2 × NUM_SLICES + 9.

COMMIT_DECISIONS shows the decision from which the set in force applies. Decision k is the
packet that starts k-th on ``m_axis`` after reset, counted from 0, because decisions are sent in
the order they are made. At the switch the register takes the number of decisions made since
reset up to and including the decision that ends in cycle w, modulo 2^32. That number is the
index of the first decision that uses the new set. The new value is read by every read whose
setup cycle is w + 1 or later, and an earlier read returns the value of the switch before. The
register is 0 after reset, because decision 0 is the first to use the reset set. Every recompute
ends in a switch, also when its commit changes no departure setting, and a switch with no
decision since the one before leaves the value as it was.

For example, in the default build a COMMIT write with access cycle 10,000 gives w = 10,069. If
1,500 decisions have been made by the end of cycle 10,069, a read of COMMIT_DECISIONS with
setup cycle 10,070 or later returns 1,500. Packets 0 to 1,499 on ``m_axis`` used the old set and
packet 1,500 is the first that used the new one. A second COMMIT write with access cycle 10,030
leaves that switch in place and starts a recompute in cycle 10,069, which switches to the set of
the second write in cycle 10,137. So does a second write with access cycle 10,068, whose cycle
a + 1 is the switch cycle itself.

The buckets follow the active set in real time and are not part of the switch. The first
refill in cycle a + 1 or later uses the new rates and depths, and a refill due in cycle a + 1,
a + 2 or a + 3 is made in cycle a + 4 instead. A commit or a switch neither refills nor clears a
bucket. Every decision debits the buckets by the Shaper rules, as a committed or an excess
decision under the set it used. PEAK_RATE.UNLIMITED holds the peak bucket full while the set in
force sets it. When the new set sets it, the bucket is full from cycle w + 1. When the new set
clears it, the bucket is full in cycle w and keeps every debit from cycle w on.
CAP0_RATE.UNLIMITED and CAP1_RATE.UNLIMITED hold their buckets full from cycle a + 1.

CLASS_QUANTUM is read when the DRR pointer moves to a class in cycle a + 1 or later, and
FLOW_QUANTUM at every queue operation in cycle a + 1 or later. Both act when packets are fetched,
which the ports do not show, and change only the order of classes and of flows inside one slice.

Fluid reference
~~~~~~~~~~~~~~~

The weighted share of excess is measured against a fluid GPS server as Parekh and Gallager
define it, normalized to the scheduler's own work. When a packet sent on an excess decision
starts on ``m_axis``, the fluid server does work equal to the packet's length in bytes, so the
reference needs no link rate and is not disturbed by credit stalls. The work is divided among
the slices backlogged in the reference in proportion to their effective weights,
2^22 / INV_WEIGHT (see Formats). A
slice whose backlog runs out takes only what it holds, and the rest of that work is divided
among the others in the same way. The weights of a commit apply in the reference from the same
decision as in the scheduler, decision COMMIT_DECISIONS read after the switch (see Changes at a
commit).

A packet's first beat is the cycle in which its first beat is first valid on ``m_axis``, whether
``m_axis_tready_i`` is high or low in that cycle. The packet starts in that cycle.

A packet arrives at the reference in a cycle that is placed from port events alone:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Packet
     - Arrival at the reference
   * - Released by its own classification
     - ``tlast`` + 26 + (t_k − q_k), where slot k is the packet's decision slot (see Commit
       under Admission), so ``tlast`` + 26 without a commit
   * - Held, released by the classification of another packet
     - The arrival of that packet
   * - Held, released by a hole timeout
     - The tick edge at which the timeout is due (see Hole timeout)

The design releases a packet later than that. Its classification follows the issue of its
descriptor, 1 to 70 cycles after the descriptor arrives, and a timer event is issued up to
8 + 8n cycles after the start of its tick (see Hole timeout). A slice can therefore join the reference up to about 70 cycles
before the scheduler can serve it, and gain there its share of the work done in those cycles,
about 2,200 bytes at the line rate. The bound below is not widened for this error, and the lag
derived under Decided work counts it.

A slice is backlogged in the reference while the bytes that arrived exceed its fluid service. A
slice that becomes backlogged joins with its fluid service as it was, so it gets no credit for
the time it was idle and shares only in work done after it joined. A first beat and an arrival
in the same cycle are applied first beat first.

The service of a slice is the length of each of its packets sent on an excess decision, counted
in full at the packet's first beat. At every such first beat, after the work is shared, each
slice that had a released packet waiting or starting in that cycle is compared, and its service
must lie within 2 × 9,216 = 18,432 bytes of its fluid service, in either direction.

The reference measures each slice as a whole. The order among the flows of one slice, and among
its classes 2 to 7, is free at the ports apart from the order of the packets within a flow and
the priority of classes 0 and 1 (see Class picker and Queues), because CLASS_QUANTUM and
FLOW_QUANTUM act when packets are fetched. A check at the ports therefore accepts any such order.

While any slice is shaped, the check is left out, because the tier of a decision and a slice
held back by its peak or cap bucket are not seen at the ports. A bench that sees the tier of
every decision takes a packet sent on a committed decision out of its slice's backlog at its
first beat, as neither service nor work. Time in the committed tier then takes no work in the
reference, so a slice neither earns nor loses excess share by holding committed credit.

The reference is restarted with every service equal to its fluid service at reset. The check is
left out, and the test prints the count of each kind, for these first beats:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Kind
     - Rule
   * - Shaped
     - Any slice has COMMIT_RATE other than zero, or PEAK_RATE, CAP0_RATE or CAP1_RATE without
       UNLIMITED. The reference pauses and restarts from the decision at which the commit that
       ends this takes effect.
   * - Open
     - The packet's outcome is left open by the reorder rules (sent or dropped), so it never
       arrived at the reference. Its bytes are neither service nor work.
   * - Reset
     - A reset restarts the reference before the first beat is applied. These are the last
       first beat before the reset and those still waiting for COMMIT_DECISIONS to name a switch.

The committed guarantee is measured over the first beats of a slice's packets. A window of
65,536 cycles is checked when it lies inside one backlogged period of the slice, which runs from
the release of a packet to a slice with nothing waiting until the first beat of the last packet
released before the slice runs empty. The slice must start at least R × 65,536 − 9,216 bytes in
the window, where R is COMMIT_RATE / 2^15 in bytes per cycle, or the same for PEAK_RATE when the
peak rate is limited and lower. A window that holds a commit changing R is not checked, and the
test prints how many there were. The guarantee is given for the settings stated under Committed
guarantee.

Decided work
~~~~~~~~~~~~

The scheduler counts decided work in cells. A decided packet adds ceil(length / 256) cells in the
cycle after its decision ends. Each cell leaves the count in the cycle after its last beat is
accepted on ``m_axis``, where the last beat of cell k of a packet is beat 4k + 3, or the packet's
last beat for its last cell. A decision starts only while the count in its first cycle, less the
cells that leave in that cycle, is below the limit of 32 cells. A decision adds at most 36
cells, so the count never exceeds 31 + 36 = 67 cells.

The limit is one cell above the smallest count that keeps every beat busy while credits allow,
for the credit returns given below and with one more cycle of buffer read latency than the design
has today.

.. list-table::
   :header-rows: 1
   :widths: 70 30

   * - Step
     - Cycles
   * - Last beat of a cell accepted on ``m_axis`` (cycle a) to the first cycle of a decision
       that the cell lets start
     - 1 or 2
   * - First cycle of the decision to its second cycle
     - 1
   * - Second cycle of the decision to the first beat of its packet on ``m_axis``, with the
       egress FIFOs empty and credit available
     - 9
   * - Loop latency L, from a cell's last beat to the first beat that replaces it
     - 11 or 12

The 9 cycles are one cycle to the decided packet, 2 cycles to ``dec_valid_o`` and 6 cycles in
gk_egress (Gakyid-TM design notes, section Slots and unit latencies). They are also the shortest
decision-to-first-beat time seen in ``make tb-uc1_78`` at the small build, for 352 packets, with a
probe bound in by hand that is not a make target. One more cycle of buffer read latency makes
L = 13.

A credit return lets the egress send one beat per cycle while the reads of the packets behind
supply less. A 3-beat packet takes two rows, so its reads supply 0.75 beats per cycle. Before the
return the egress waited for credit, so the count had reached the limit T and the data FIFO held
every decided packet, 3T beats when the packets have 3 beats and one cell each. During a burst of
B beats the FIFO loses 0.25 beats per cycle, and the first packet decided in the burst adds beats
only L cycles after the first cell leaves. The FIFO stays non-empty while::

   3T ≥ 0.25 × B + 0.75 × L, that is T ≥ (B + 3L) / 12

The largest return covered is one maximum packet of 144 units, as from a MAC that returns each
packet's units when the packet leaves the wire, with a pool of at least 144 units. While the burst
runs, the MAC keeps sending the 3-beat packets it holds and returns 3 units for every (length + 20)
/ 31.25 cycles of the wire at the line rate. For 150-byte packets that is 0.55 units per cycle, so
the burst lasts B = 144 / (1 − 0.55) = 321 beats. T ≥ (321 + 3 × 12) / 12 = 29.8 at L = 12 and T ≥
30.0 at L = 13, so at least 31 cells are needed. The limit of 32 cells gives 96 beats against the
90 needed at L = 13, which leaves 6 beats, or 8 more cycles of L, in hand. The data FIFO holds 128
beats and the packet info FIFO 64 packets, so both take the 32 cells of 3-beat packets.

The following returns are not covered, and can leave idle beats while credits allow:

* A returned maximum packet followed by 3-beat packets shorter than 141 bytes, because the MAC
  returns their units faster and the burst grows longer. At 129 bytes B = 388 and T ≥ 36, so the
  FIFO runs about 10 beats short.
* A MAC that holds back its returns and gives more than 144 units at once, for the same reason.
* One-beat packets (64 bytes or less), which the decision rate of one packet every two cycles
  limits to half a beat per cycle with any count.

The fluid reference counts the work of a packet at its first beat, and a packet arrives at the
reference before the scheduler can serve it (see Fluid reference). A joining slice therefore
earns fluid service from packets that were decided before it could compete. Let P be the last
packet decided before the joining slice competes. The lag of the joining slice
behind its fluid service is the sum of these terms:

.. list-table::
   :header-rows: 1
   :widths: 22 60 18

   * - Term
     - Bound
     - Bytes
   * - Decided lead
     - Every decision, P included, started while the count was below the limit, so the packets
       decided before P and not yet started hold at most 31 cells of 256 bytes
     - 7,936
   * - P
     - One maximum packet, decided before the joining slice competes and counted by the
       reference after it joined
     - 9,216
   * - WF2Q+
     - One maximum packet that a slice already present wins by rule 2 after the first win of the
       joining slice, whose S then leads V
     - 9,216
   * - Join error of the reference
     - The work that starts in the up to 70 cycles in which the slice is backlogged in the
       reference before the scheduler can serve it, at the line rate
     - 2,188
   * - Sum
     -
     - 28,556

The sum does not fit the bound of 18,432 bytes, and exceeds it by 10,124 bytes. The join error is
larger after a credit return, when ``m_axis`` sends a beat in every cycle (4,480 bytes in 70
cycles). A weight-4,095 slice that joins a weight-1 slice of 256 to 9,216-byte packets comes
close to the first three terms (review case AA6). Behind a slice of 9,216-byte packets alone no
packet decided before P can still wait, because each holds 36 cells, more than the limit
allows. P and the WF2Q+ term then come to 18,428 bytes of fluid share at weights 1 and 4,095,
before the join error. The same argument bounds a slice that leads its fluid service.

Egress
------

Decisions are sent in the order they are made. A packet of n beats (n = ceil(length / 64))
starts only when the credit counter holds at least n units and its first beat has been read
from the buffer. The whole count n is debited in the cycle the packet starts, so a started
packet never waits for credit. Once a packet has started, ``m_axis_tvalid_o`` falls inside it
only while its next beat has not yet been read.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Signal
     - Value
   * - ``tkeep``
     - All ones, except on the last beat, where the low length − 64 × (n − 1) bits are set
   * - ``tlast``
     - High on beat n − 1
   * - ``tuser``
     - On the first beat the packet's own flow, slice, class and length, zero on every other beat

Credits
~~~~~~~

The credit counter is 16 bits wide and counts 64-byte units. It is zero after reset and adds
``credit_units_i`` in every cycle in which ``credit_valid_i`` is high, from cycle 0. A return
in cycle t is visible to the credit check in cycle t + 1, so the first beat of a packet that
waited only for credit is valid on ``m_axis`` in cycle t + 3 at the earliest. A return and a
debit in the same cycle are both applied, and the counter saturates only when the result of both
is above 65,535. Such a return saturates the counter at 65,535, adds one to CREDIT_OVERFLOWS and
sets the CREDIT_OVERFLOW interrupt bit, with the return's cycle as the event cycle. Each
overflowing return counts once.

The MAC's credit pool must hold at least 144 units, because a 9,216-byte packet starts only when
the counter covers all of its beats. No beat is idle while credits allow for the returns that
Decided work (under Scheduler) covers, and that subsection lists the returns that can leave idle
beats.

When the last beat of a packet is accepted in cycle t, the packet's admission charge is
released in cycle t + 1 and its transmit counters are updated from cycle t + 1.

Registers
---------

Every register is 32 bits wide. Bits that a table does not list are ignored on write and read as
zero. The header ``include/gk_tm_regs.h`` gives every address below.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 9 18 8 14 51

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0000
     - ID
     - RO
     - 0x474B_544D
     - [31:0] block identifier ("GKTM")
   * - 0x0004
     - VERSION
     - RO
     - 0x0001_0000
     - [31:16] major, [15:0] minor
   * - 0x0008
     - BUILD0
     - RO
     - build
     - [15:0] NUM_SLICES, [31:16] NUM_FLOWS
   * - 0x000C
     - BUILD1
     - RO
     - build
     - [15:0] NUM_CONTEXTS, [31:16] NUM_CELLS
   * - 0x0010
     - STATUS
     - RO
     - 0
     - [0] INIT_DONE, [1] COMMIT_BUSY, [2] CAP_BUSY, [3] DROP_AFULL
   * - 0x0014
     - COMMIT
     - WO
     - 0
     - [0] write 1 to copy every shadow register to the active set. Reads return zero
   * - 0x0018
     - SCRATCH
     - RW
     - 0
     - [31:0] free for software
   * - 0x001C
     - COMMIT_DECISIONS
     - RO
     - 0
     - [31:0] index of the first decision that used the set in force (see Changes at a commit)
   * - 0x0020
     - INT_STATUS
     - RW1C
     - 0
     - See Interrupts
   * - 0x0024
     - INT_ENABLE
     - RW
     - 0
     - Same bit positions as INT_STATUS
   * - 0x0028
     - CREDIT_OVERFLOWS
     - RO
     - 0
     - [31:0] credit counter overflows, wraps at 2^32
   * - 0x002C
     - FREE_CELLS
     - RO
     - NUM_CELLS
     - [15:0] cells in the free list
   * - 0x0044
     - FLOW_QUANTUM
     - RW
     - 9,216
     - [15:0] flow DRR quantum in bytes
   * - 0x0048
     - TICK_FACTOR
     - RW
     - 4
     - [7:0] timer tick in units of 256 cycles
   * - 0x004C
     - TIMEOUT_TICKS
     - RW
     - 16
     - [5:0] hole timeout in ticks
   * - 0x0060
     - CAP_INDEX
     - RW
     - 0
     - [15:0] flow queue index
   * - 0x0064
     - CAP_VALUE
     - RW
     - 0
     - [15:0] cap in cells, holds the read data after a read command
   * - 0x0068
     - CAP_CMD
     - RW
     - 0
     - Write [1:0]: 1 reads the cap of CAP_INDEX, 2 writes CAP_VALUE to it, 0 does nothing.
       Read [0]: BUSY

Global addresses that the table does not list are unmapped. FREE_CELLS shows the free
list as it was in the setup cycle of the read. The ingress keeps a cache of 16 free cells that
are not counted, and fills it after the free-list sweep whether traffic has started or not. A
block that holds no packet therefore reads NUM_CELLS until the sweep ends, then one less in each
cycle while the cache fills, and NUM_CELLS − 16 from setup cycle NUM_CELLS + 17 on (cycle 1,041
in the small build).

Per-slice registers
~~~~~~~~~~~~~~~~~~~

Slice s has a block of 0x80 bytes at 0x1000 + s × 0x80, for s from 0 to NUM_SLICES − 1. Rates
are Q12.12 in bytes per period of 8 cycles and depths are in bytes.

.. list-table::
   :header-rows: 1
   :widths: 16 18 8 12 46

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - INV_WEIGHT
     - RW
     - 16,384
     - [21:0] virtual time per byte, round(2^22 / weight), from 1,024 to 2^22 − 1
   * - 0x04
     - COMMIT_INV_RATE
     - RW
     - 0
     - [23:0] committed cycles per byte in units of 2^-15 cycle, round(2^30 / COMMIT_RATE)
   * - 0x08
     - COMMIT_RATE
     - RW
     - 0
     - [23:0] committed rate in 2^-15 bytes per cycle, 0 disables the committed tier, nonzero
       values from 128 to 1,024,000
   * - 0x0C
     - COMMIT_DEPTH
     - RW
     - 0
     - [19:0] committed bucket depth
   * - 0x10
     - PEAK_RATE
     - RW
     - 0x8000_0000
     - [23:0] rate, [31] UNLIMITED
   * - 0x14
     - PEAK_DEPTH
     - RW
     - 0
     - [19:0] depth
   * - 0x18
     - CAP0_RATE
     - RW
     - 0x8000_0000
     - [23:0] class 0 cap rate, [31] UNLIMITED
   * - 0x1C
     - CAP0_DEPTH
     - RW
     - 0
     - [19:0] depth
   * - 0x20
     - CAP1_RATE
     - RW
     - 0x8000_0000
     - [23:0] class 1 cap rate, [31] UNLIMITED
   * - 0x24
     - CAP1_DEPTH
     - RW
     - 0
     - [19:0] depth
   * - 0x28
     - RESERVED_CELLS
     - RW
     - 0
     - [15:0] cells reserved for the slice
   * - 0x2C
     - ALPHA_SHIFT
     - RW
     - 0
     - [2:0] k in two's complement, α = 2^k
   * - 0x30
     - HELD_CAP
     - RW
     - NUM_CELLS
     - [15:0] cells the slice may hold for reordering
   * - 0x34
     - REORDER_EN
     - RW
     - 1
     - [0] reordering enabled for the slice
   * - 0x40 + 4 × (c − 2)
     - CLASS_QUANTUM
     - RW
     - 9,216
     - [15:0] DRR quantum of class c, for c from 2 to 7

Offsets 0x38, 0x3C and 0x58 to 0x7C are unmapped. The reset values let traffic pass: equal
weights, no committed rate, unlimited peak and class caps, no reservation, α = 1, quanta of 9,216
bytes, reordering enabled and a timeout of 16 ticks of 4 × 256 cycles.

Counters
~~~~~~~~

Every counter is 64 bits wide, read as a low and a high word, and wraps at 2^64. Counters are
read-only and are cleared only by the sweep after reset.

.. list-table::
   :header-rows: 1
   :widths: 34 22 44

   * - Address
     - Name
     - Counts
   * - 0x3000 + s × 0x10 (+0, +4)
     - TX_BYTES_LO, TX_BYTES_HI
     - Bytes sent by slice s (sum of packet lengths)
   * - 0x3000 + s × 0x10 + 8 (+0, +4)
     - TX_PKTS_LO, TX_PKTS_HI
     - Packets sent by slice s
   * - 0x3800 (+0, +4)
     - TUSER_DROPS_LO, TUSER_DROPS_HI
     - Packets dropped as TUSER, all slices
   * - 0x4000 + s × 0x80 + r × 8 (+0, +4)
     - DROP_LO, DROP_HI
     - Packets of slice s dropped with reason code r

A TUSER drop is counted only in TUSER_DROPS. The drop words for r = 0, 6 and 11 to 15 are unmapped.
Reading a low word returns the low 32 bits of the count at its slot (see below) and captures the
high 32 bits of that same count in one capture register, which resets to zero. A carry into the high
word after the slot is not seen by the high-word read that follows. Reading any high word returns
the capture register. To read a counter consistently, read its low word and then its high word with
no other counter read in between.

A low-word read takes a slot in the counter pipeline. A drop counter read takes the first cycle
of its access phase, and a transmit counter read takes the first cycle of its access phase in
which no transmit update arrives. The read returns the count of every event that entered the
counter pipeline before its slot. A transmit update for a packet whose last beat was accepted
in cycle t arrives in cycle t + 1 and is counted by a read whose slot is later than t + 1.

The drop events of both sources enter a 64-entry event FIFO, and an ingress event goes ahead of
a reorder event sent in the same cycle. The FIFO passes one event to the counters in every cycle
in which it holds one, except in the slot of a drop counter read. An event sent in cycle x leaves
the FIFO in cycle p = x + 1 + k + r, where k is the number of events ahead of it and r the number
of drop counter read slots from x + 1 to p, and it is counted by every read whose slot is later
than p. With an empty FIFO the event is counted from slot x + 2. A full FIFO holds 63 events
ahead, so every drop is counted by a read whose slot is 65 + r cycles or more after its event.
The FIFO holds an event sent in cycle x in cycles x + 1 to p. STATUS.DROP_AFULL is high in every
cycle in which it holds 24 or more events, and ``s_axis_tready_o`` is low in the cycle after each
such cycle (see Stream ready). Transmit updates never wait.

Interrupts
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 22 68

   * - Bit
     - Name
     - Set when
   * - 1 to 10
     - DROP_<reason>
     - A drop event with the reason code equal to the bit index is sent (bit 6 is TUSER)
   * - 11
     - TIMEOUT_SKIP
     - A hole timeout skips E forward
   * - 12
     - CREDIT_OVERFLOW
     - A credit return saturates the credit counter
   * - 13
     - INIT_DONE
     - INIT_DONE rises
   * - 14
     - COMMIT_DONE
     - A commit has been copied and the admission pause is over

A bit set by an event in cycle x reads 1 from cycle x + 1, and ``irq_o`` is high from cycle
x + 2 when the bit is enabled in INT_ENABLE. ``irq_o`` is high while any bit is set in both
INT_STATUS and INT_ENABLE, one cycle delayed. Writing 1 to a bit of INT_STATUS clears it. If an
event sets a bit in the same cycle in which it is cleared, the bit stays set.

APB transfers
~~~~~~~~~~~~~

Transfers are accepted from cycle 0. ``pstrb_i`` selects the bytes that a write changes, and a
write with ``pstrb_i`` all zero changes nothing. On reads ``pstrb_i`` is ignored.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Access
     - Wait states (cycles with ``pready_o`` low in the access phase)
   * - Flop register, read or write
     - 0
   * - Counter high word
     - 0
   * - Counter low word
     - 4 when its slot is free, more while INIT_DONE is low or its slot is taken
   * - Refused access (unmapped address, write to a read-only register or a counter word)
     - 0
   * - Access phase without a setup cycle (for example a setup cycle that fell inside reset)
     - 1

Read data, and the state that decides a refusal (CAP_BUSY, COMMIT_BUSY and the old value for the
merge), are taken in the setup cycle. A status bit that changes in the access cycle is seen by
the next read. A write takes effect at the end of its access cycle.

``pslverr_o`` is asserted with ``pready_o`` for these transfers, and a refused write changes
nothing:

* any access to an unmapped address, including a slice block or counter with s ≥ NUM_SLICES,
* a write to ID, VERSION, BUILD0, BUILD1, STATUS, COMMIT_DECISIONS, CREDIT_OVERFLOWS, FREE_CELLS
  or any counter
  word,
* a write whose resulting field value is out of range, as listed below.

The range check is made on the register value after the strobed bytes are merged with the old
value.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Register
     - Refused value
   * - INV_WEIGHT
     - Below 1,024 (a weight above 4,096)
   * - COMMIT_RATE
     - 1 to 127, below the lowest committed rate, and above 1,024,000, the line rate
   * - COMMIT_INV_RATE
     - Above 2^23 (8,388,608), the inverse of the lowest committed rate
   * - FLOW_QUANTUM, CLASS_QUANTUM
     - Below 9,216
   * - ALPHA_SHIFT
     - 3'b100 (k = −4)
   * - RESERVED_CELLS, HELD_CAP
     - Above NUM_CELLS
   * - TICK_FACTOR, TIMEOUT_TICKS
     - 0
   * - CAP_INDEX
     - NUM_FLOWS or above
   * - CAP_VALUE
     - Above NUM_CELLS
   * - CAP_INDEX, CAP_VALUE, CAP_CMD
     - Any write while CAP_BUSY is set
   * - CAP_CMD
     - Command 3
   * - COMMIT
     - 1 while COMMIT_BUSY is set

Commit
~~~~~~

The configuration registers are FLOW_QUANTUM, TICK_FACTOR, TIMEOUT_TICKS and the per-slice
registers. Writes to them change only the shadow set, and reads return the shadow set.
INT_STATUS, INT_ENABLE, SCRATCH, CAP_INDEX, CAP_VALUE and CAP_CMD have no shadow, and a write to
them takes effect at the end of its access cycle. A write of 1 to COMMIT with access cycle a
copies every shadow to the active set at the end of cycle a, so the new set is in force from
cycle c = a + 1. COMMIT_BUSY is high in cycles c to c + 3, so a read whose setup cycle falls in
that range returns it set. COMMIT_DONE is set at the end of cycle c + 4. A COMMIT write whose
setup cycle falls in c to c + 3 is refused, so the next commit can take effect in cycle c + 6 at
the earliest.

Each unit samples the active set once per packet, so a packet that a unit has started keeps the
settings it sampled, and a change takes effect at one packet boundary in that unit. The settings
of the arrival side are all sampled at the packet's admission request and carried with the
packet, so admission and reordering switch at the same packet.

.. list-table::
   :header-rows: 1
   :widths: 38 62

   * - Setting
     - Sampled for a packet
   * - RESERVED_CELLS, ALPHA_SHIFT, REORDER_EN, HELD_CAP, TIMEOUT_TICKS
     - At its admission request (see Commit under Admission)
   * - Flow caps (CAP_CMD write, not shadowed)
     - At its admission request, from the request in cycle a + 2 (see Caps and releases of one
       flow)
   * - FLOW_QUANTUM
     - At each queue operation
   * - INV_WEIGHT, COMMIT_INV_RATE, COMMIT_RATE zero or not, PEAK_RATE.UNLIMITED
       (see Tiers for a zero COMMIT_INV_RATE)
     - From decision COMMIT_DECISIONS, for fetched packets too (see Changes at a commit)
   * - Rates and depths, CAP0_RATE.UNLIMITED and CAP1_RATE.UNLIMITED
     - At every refill from cycle a + 1 (see Changes at a commit)
   * - CLASS_QUANTUM
     - When the DRR pointer moves to the class and credits it
   * - TICK_FACTOR
     - Not per packet, in the last cycle of every 256-cycle period (see Hole timeout)

Per-flow caps
~~~~~~~~~~~~~

To read a cap, write the flow to CAP_INDEX and 1 to CAP_CMD, poll CAP_CMD until BUSY is clear,
and read CAP_VALUE. To write one, write CAP_INDEX and CAP_VALUE and then 2 to CAP_CMD. With the
command written in access cycle a, the cap access is made in cycle x = a + 1, or x = a + 2 when
an admission request is made in a + 1. A transfer whose setup cycle lies from a + 1 to x + 2 sees
CAP_BUSY set (STATUS bit 2 and CAP_CMD bit 0). One whose setup cycle is x + 3 or later sees it
clear and, after a read command, reads the cap in CAP_VALUE. Without an admission request in
a + 1, a cap register write with setup cycle a + 3 is therefore refused and one with setup cycle
a + 4 is taken. Every cap is NUM_CELLS after reset. A cap lowered below a flow's occupancy
refuses the flow's packets until enough cells are released.

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests in one cycle or on one resource
     - Outcome
   * - Admission request and cap command for one flow
     - The request is decided with the old cap, and the cap command is made in the next cycle.
   * - Releases from egress, LENGTH and reordering for one flow or slice
     - All are applied, in any order.
   * - Admission request and a release presented in the same cycle
     - The release is not seen by that request.
   * - Admission request due in the commit pause
     - The request waits until the pause is over and uses the new set.
   * - Arrival and timer event on one context
     - Arrival first.
   * - Enqueue and dequeue on one flow or one list
     - Applied in the order accepted, each seeing the one before.
   * - Credit return and packet start
     - Both applied.
   * - Interrupt event and INT_STATUS clear of the same bit
     - The bit stays set.
   * - Drop events from ingress and reordering
     - Both are counted, in any order.
   * - Counter low-word read and drop events
     - The read takes its slot first and the events wait in the FIFO.
   * - Counter low-word read and transmit updates
     - The updates go first and the read waits for a cycle without one.
   * - COMMIT write while COMMIT_BUSY
     - Refused with ``pslverr_o``.
   * - COMMIT write while the scheduler recomputes costs for an earlier commit
     - The running recompute ends with its own switch, and a new one with the newest set starts
       in that switch cycle (see Changes at a commit).
   * - Cap register write while CAP_BUSY
     - Refused with ``pslverr_o``.

Design review
=============

The architecture was reviewed before any RTL was written by reviewers who had no part in it and
were given only the requirements and the plan. Each finding below came with a failing case that
was worked through the plan step by step. The plan was changed for every finding, and the last
column names the test, assertion or run that shows the fix. A second reading of the plan found
cases D1 to D6, which were settled in the same way.

Severity is Serious for a fault that loses, duplicates or misorders packets, breaks a guarantee
or hangs the block, and Minor otherwise.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - After a committed dequeue, S and F still described the packet just sent, so a slice that
       moved back to the excess set was charged for it again. Each hand-over gave another slice
       an extra packet, and with weights 1 and 4,095, S − V passed 2^31 after four hand-overs.
     - Serious
     - S is the finish of the last excess packet and moves only on excess dequeues. A committed
       dequeue reloads F = S + cost of the new head. A slice that becomes backlogged joins at
       S = max(S, V), and a slice that holds a head outside the excess set keeps its S, raised
       to V − C when it falls further behind.
     - ``make unit-sched`` (``tier_handover``); ``make tb-uc3_share`` hand-over phase
   * - R2
     - With D = max(D, now) + cost, a slice that burst alone led now by its whole bucket. A later
       slice then won every committed decision and the first was short of its committed bytes by
       about six maximum packets in a 65,536-cycle window.
     - Serious
     - D never leads now by more than one packet cost (see the committed-deadline rule in the
       interface specification). Since the committed tier was reworked for the link rate (V1
       below), D may lead by one maximum committed cost of its slice and one packet cost, and
       the case is reopened there.
     - ``make unit-sched`` (``committed_two_phase``); ``make tb-uc2_guarantee``
   * - R3
     - E = 100 missing, 101 and 102 held, 164 arrives. E moved to 101 with slot 101 still held, so
       a retransmitted 101 was released twice or the held 101 leaked its cells.
     - Serious
     - Every advance of E also releases the held run at the new E. A d = 0 packet whose slot is
       held is a DUPLICATE. An assertion checks that slot E is never held between operations.
     - ``make unit-reorder`` (jumps beyond the window, held-cap advance, model counterexamples);
       Murphi models (``make model``)
   * - R4
     - A frame with a tuser length of 200 bytes that ran to 9,216 bytes was written in full and
       took 35 cells of an idle slice's reservation before tlast.
     - Serious
     - The byte count is checked on every beat. Writing stops at the first beat past the tuser
       length and the rest is drained.
     - ``make unit-ingress``; ``make tb-overlong_reserve``
   * - R5
     - A context stayed synced with E = 1,000 while its slice's reordering was off for 40,000
       packets. Once re-enabled, every packet read as behind the window and was dropped as LATE.
     - Serious
     - A packet handled with reordering off, or without a sequence number, clears the context's
       synced flag after flushing its held packets.
     - ``make unit-reorder`` (flushes and enable changes); ``make tb-uc5_reconfig``
   * - R6
     - An internal reset synchronizer held the logic in reset for two cycles after rst_ni rose.
       Credits returned then were lost and egress hung, and the ports accepted transfers while
       the logic behind them was in reset.
     - Serious
     - No internal synchronizer. Every register leaves reset in the same cycle, and the credit
       and APB ports accept transfers from the first cycle with rst_ni high.
     - ``make unit-egress``, ``make unit-csr``; ``make tb-reset_first``,
       ``make tb-corner_reset_traffic``
   * - R7
     - Two arrivals on one context two cycles apart both read the old context row, and the second
       write erased the first hold.
     - Serious
     - Every stage of the context read-modify-write pipeline forwards its row to later operations
       on the same context.
     - ``make unit-reorder`` (back-to-back arrivals on one context); Murphi pipeline model
   * - R8
     - A two-cell admission and a one-cell release of one flow overlapped in the flow-occupancy
       RAM, and two back-to-back admissions of one flow both read zero, so the count wrapped and
       the flow was dropped as FLOW_CAP for good.
     - Serious
     - One read-modify-write pipeline with same-flow forwarding, and admission adds pending
       releases of its flow by lookup in the release FIFO.
     - ``make unit-admit`` (one flow at full rate with interleaved releases); underflow assertion
   * - R9
     - Held-cell counters could not be decremented, and a packet that joined a flow bound to
       another slice was released from the wrong slice at egress.
     - Serious
     - Packet info carries the packet's own slice and cell count, and accounting always uses it.
       Held-cell counts are kept in the context row (see D5).
     - ``make unit-qmgr`` (flow rebinding); ``make unit-reorder`` (held-cap advance)
   * - R10
     - A 1,500-byte packet then three 150-byte packets: each 3-beat packet needs two read slots,
       so the egress idled one beat per packet while credits allowed.
     - Serious
     - Rows are read ahead of the credit check into a 128-beat data FIFO.
     - ``make unit-egress`` (long then short, zero idle beats); ``make tb-long_short``
   * - R11
     - Transmit bytes, transmit packets and drops shared one counter RAM at one update per cycle,
       so counts were lost or the egress stalled on 78-byte traffic.
     - Serious
     - Transmit bytes and packets share one word per slice in their own RAM. Drops have their own
       RAM behind an event FIFO that lowers s_axis_tready when nearly full.
     - ``make unit-csr`` (drop flood with transmit events every other cycle)
   * - R12
     - With the free list holding only cell A, a splice wrote link[A] = B through the write queue
       and a pop of A in the next cycle read the old link, so a live cell was allocated twice.
     - Serious
     - A pop takes a pending or same-cycle link write to its address by forwarding.
     - ``make unit-bufmgr`` (splices and pops near empty); ``make formal``
   * - R13
     - Buckets refilled once per 256 cycles clipped a 2,000-byte depth, so a 40 Gb/s slice got
       26 Gb/s.
     - Serious
     - Every bucket is refilled every 8 cycles. A decision sees every earlier debit, decisions
       wait while 72 cells are decided ahead of the link, and a committed depth below
       rate + 4 × 9,216 bytes is treated as that minimum, which the interface specification
       derives from that limit.
     - ``make unit-sched`` (``commit_floor_1``); ``make tb-uc2_guarantee``
   * - R14
     - With a flow quantum of 1,500 bytes, a flow of 9,216-byte packets got six times the bytes
       of a 78-byte flow and its deficit fell without bound.
     - Serious
     - Flow and class quanta are at least 9,216 bytes. Smaller writes are refused with
       pslverr.
     - ``make unit-csr`` (refusal); ``make unit-qmgr`` (mixed sizes)
   * - R15
     - Raising a reservation while the shared pool was full pushed U past NUM_CELLS, and the
       slice was admitted for cells that did not exist.
     - Serious
     - Every admission also needs n ≤ NUM_CELLS − Σ occ.
     - ``make unit-admit`` (commit with a full shared pool); ``make tb-raise_reserve``
   * - R16
     - DUPLICATE and LATE drops released occupancy when a drain engine reached them, which
       depended on hidden backlog, so the model and the design disagreed near the threshold.
     - Serious
     - Classification is a fixed-latency read-modify-write, releases are queued as jobs with
       copies of their handles, and every release has a fixed time after tlast.
     - ``make tb-uc1_dup`` (in ``make tb-long``)
   * - m1
     - Several class 0 picks in flight each saw positive cap tokens and overdrew the cap.
     - Minor
     - A class 0 or 1 pick debits 9,216 bytes at once and is corrected when the length returns.
     - ``make unit-sched`` (capped class); ``make tb-class_priority`` (a class 0 and a class 1
       capped at 10 Gb/s and offered twice that)
   * - m2
     - The reorder input FIFO was checked only at tlast, so two descriptors in flight could find
       it full.
     - Minor
     - s_axis_tready falls early enough for every descriptor in flight.
     - ``make unit-ingress`` (transfers after each almost-full input)
   * - m3
     - The flow-occupancy budget counted duplicate and length drops separately.
     - Minor
     - Each packet drops at most once, so the peak is 1.5 operations per cycle.
     - Budget only, no test
   * - m4
     - "Within two maximum costs of V" allowed two finish times 4C apart, past 2^31.
     - Minor
     - S within [V − C, V + C] and F within [V − C, V + 2C], asserted.
     - Assertion in gk_sched; ``make unit-sched`` (weights 1 and 4,095)

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D1
     - Capping V at the served packet's finish moved V backwards. A weight-63 slice of 78-byte
       packets against 63 weight-1 slices of jumbo packets got about 5 kB where fluid GPS gives
       290 kB.
     - Serious
     - V is capped at min S + C instead and never decreases.
     - ``make unit-sched`` (``heavy_light_gps``); ``make tb-uc3_share`` (weight-63 phase)
   * - D2
     - The committed key left out the head packet's cost, so 63 low-rate slices with jumbo heads
       went ahead of a 50 Gb/s slice for 18,600 cycles.
     - Serious
     - The key is the head packet's own deadline (see the committed-deadline rule).
     - ``make unit-sched`` (``committed_two_phase``); ``make tb-uc2_guarantee``
   * - D3
     - One classification can release 64 handles, but a release queue that takes one handle per
       cycle could not absorb 128 such jobs arriving at line rate.
     - Serious
     - The release queue accepts a job of up to 64 handles in one cycle.
     - ``make unit-reorder`` (bursts of 64-handle releases)
   * - D4
     - A packet without reordering whose unused context field was zero flushed and unsynced
       context 0, which belonged to another tunnel.
     - Serious
     - With the tuser enable bit clear, the context field is ignored, including its range check.
     - ``make unit-ingress`` (precedence); ``make unit-reorder``
   * - D5
     - Held-cell counts fell only after the release queue drained, so the cap skipped a hole that
       was one position out of order and dropped the packet as LATE.
     - Serious
     - Each slot keeps its slice and cell count in the context row, and the counters fall at
       classification.
     - ``make unit-reorder`` (held-cap advance). Held cells are counted for one slice per
       context, and a packet of another slice advances the context
   * - D6
     - Enabling reordering under traffic started the window at the first packet seen, so a
       packet swapped across the change was dropped as LATE.
     - Serious
     - Numbers skipped when a context syncs are released once instead of dropped (the forward
       rule in the interface specification).
     - ``make unit-reorder`` (flushes and enable changes); ``make tb-uc5_reconfig``

Review of the settings boundaries and the scheduler changes
------------------------------------------------------------

The changes that carry the arrival-side settings with each packet, apply the departure-side
settings at a decision, make the tiers exact, limit the decided cells to 72, keep S through a
committed visit and define the fluid reference were reviewed from the requirements and this
specification alone, by a reviewer who had no part in them. The cases were worked by hand and
none was simulated. R17, R18 and R21 to R24 are fixed, and each open one is listed in README's
known issues.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R17
     - No decision starts for 10 × NUM_SLICES + 4 cycles after each commit, and a commit in that
       time starts the pause again. One committed slice of 64-byte packets at 23.5 bytes per
       cycle, with two commits 640 cycles apart that leave its rate alone, sees the link idle for
       about 1,096 cycles while credits allow and ends a 65,536-cycle window about 21,000 bytes
       short, against an allowance of 9,216.
     - Serious
     - Fixed. Decisions never stop for a commit. The new costs are computed into a second field
       of every head slot, one slice per cycle, while decisions use the set in force, and every
       slice switches to the new set in one cycle, at most NUM_SLICES + 6 cycles after the COMMIT
       access. A commit during a recompute starts one more in the switch cycle instead of
       restarting it (Changes at a commit in the interface specification).
     - ``make unit-sched`` (``switch_under_load``, ``switch_full_heads``,
       ``switch_close_commits``, ``switch_commit_rate``, ``switch_guarantee`` with commits 640
       cycles apart); assertion ``decision_rate_a``
   * - R18
     - The committed depth floor of rate + 4 × 9,216 bytes assumes that a slice waits only on
       the link time queued ahead of it. Commits that hold decisions let tokens grow past it, so
       tokens the slice is owed are clipped. The derivation also counts three maximum packets
       where up to 143 cells (3.97 packets) can be queued.
     - Minor
     - Fixed. With R17 fixed the slice waits only on the link time queued ahead of it. The
       derivation now counts up to 143 cells (36,608 bytes), which the floor of four maximum
       packets (36,864 bytes) covers, so the floor is unchanged.
     - ``make unit-sched`` (``commit_floor_1``, ``switch_commit_rate``); ``make tb-uc2_guarantee``
   * - R19
     - The bound on live S and F can be exceeded for a cycle or two between a V update and the
       raise of a slice held outside the excess set to V − C, because V can move by about C per
       decision when a weight-1 slice is alone.
     - Minor
     - Fixed. S is raised in the cycle of the V update, for every slice, to the new V − C, and a
       raised slice reloads F before it competes again (Selection and Ranges in the interface
       specification). S ≥ V − C then holds in every cycle.
     - ``make unit-sched`` (``peak_held_behind``, weight-4,095 slices held by their peak buckets
       against weight-1 slices); assertions ``s_floor_a``, ``s_range_a`` and ``f_range_a`` in
       ``gk_sched``, and ``gk_vtime_props`` bound into every top-level test
   * - R20
     - The interface specification starts the first hole-timer tick period in the cycle before
       ``s_axis_tready_o`` first rises, while the design notes start it with INIT_DONE, four cycles
       earlier at the small and mid builds.
     - Minor
     - Fixed. The specification's cycle is kept. gk_ingress raises ``open_o`` with
       ``s_axis_tready_o``, and gk_rtimer counts from the cycle before it at every build.
     - ``make unit-ingress`` (``open_o`` rises exactly with ``s_axis_tready_o``),
       ``make unit-reorder`` (case "first tick periods from the run start", in which tick k of
       gk_rtimer starts 256 × k cycles after the cycle before ``run_i`` first rises), and
       ``make tb-reorder_burst_release BUILD=small`` and ``BUILD=mid`` (a gap fill swept around a
       tick edge that the reference model places from the cycle before ``s_axis_tready_o`` first
       rises). The top-level test fails when gk_tm starts the wheel with INIT_DONE, four cycles
       early at the small build, but passes when the wheel starts one cycle late.
       ``make tb-tick_start`` closes that gap from the ports. It commits a shorter TICK_FACTOR in
       the last cycle of a timer period and in the cycle before, so that a period grid one cycle
       late or early moves a timeout by a whole period.
   * - R21
     - The fluid reference changes weights at the same decision as the scheduler, but no port
       shows which packet that decision sent, so up to 73 packets around a commit are ambiguous.
     - Minor
     - Fixed. COMMIT_DECISIONS (0x001C) holds the index of the first decision that used the set
       in force, where decision k is the packet that starts k-th on ``m_axis``.
     - ``make unit-sched`` (every switch case compares the register with the bench's count)
   * - R22
     - The arrival time of a packet in the fluid reference (``tlast`` + 26) ignores the wait of a
       descriptor in front of classification and the release of held packets, so a backlog can
       start up to about 70 cycles early in the reference.
     - Minor
     - Fixed. The arrival is placed from port events alone: ``tlast`` + 26 plus the wait of the
       packet's decision slot, the arrival of the packet whose classification releases a held
       one, or the tick edge of the timeout. The specification states the remaining error, a
       join up to about 70 cycles early (about 2,200 bytes of work at the line rate), and does
       not widen the bound for it (Fluid reference in the interface specification).
     - Scoreboard GPS check of every top-level test; ``make tb-uc3_share``
   * - R23
     - The fluid reference skips the use case 3 check while any slice has a committed rate or a
       limited peak or cap, while the paragraph before it describes a check under shaping with a
       looser error than the requirement's tolerance.
     - Minor
     - Fixed. The skip is kept. The check is left out while any slice is shaped, and the
       replay of the committed bucket is no longer described. A packet sent on a committed
       decision leaves the reference as neither service nor work only in a bench that sees
       the tier of each decision.
     - Scoreboard GPS check of every top-level test, which prints the count of first beats
       left out by each kind (shaped, open, reset)
   * - R24
     - CLASS_QUANTUM and FLOW_QUANTUM act when packets are fetched, which no port shows, so the
       order among the flows and classes 2 to 7 of one slice cannot be predicted.
     - Minor
     - Fixed. The Fluid reference states that this order is free at the ports apart from the
       order within a flow and the priority of classes 0 and 1. The reference measures each
       slice as a whole, and the scoreboard matches every packet against the head of its own
       flow only. The priority of classes 0 and 1 is not checked at the ports.
     - Scoreboard flow-order check of every top-level test

Review of the committed tier at the link rate
---------------------------------------------

The committed deadline was reworked so that the committed guarantee holds at the link's
packet-byte rate: COMMIT_INV_RATE carries 15 fraction bits, D is no longer cut back to now at a
win, and every slice is raised to V − C when V moves. The widths were derived again from the
lowest committed rate.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S3
     - With more fraction bits in the committed cost, a 100 Mb/s slice's 9,216-byte packet costs
       294,912 cycles, which in units of 2^-13 or 2^-15 cycle wraps a 32-bit key within one
       packet, and the lowest rate that could be set was not stated.
     - Serious
     - Fixed. The lowest committed rate is COMMIT_RATE = 128 (12.5 Mb/s) and the highest the line
       rate, and other nonzero values are refused. COMMIT_INV_RATE is at most 2^23, a committed
       cost below 2^37, and D, now and the key are 39 bits, so three maximum costs stay within
       the half range with 1.3 million cycles of lag to spare (Formats and Ranges in the
       interface specification).
     - ``make tb-reg_access`` (refused rates), ``make unit-sched`` (``commit_lowest_deep``);
       assertions ``d_lead_a``, ``d_lag_a`` and ``inv_range_a`` in ``gk_sched``. The widths
       hold there, but ``make tb-guarantee_fit_low`` (a slice at the lowest rate with a
       1,048,575-byte bucket beside two slices at the link's packet-byte rate) fails at seed 1:
       the slow slice sends 31 packets of 9,216 bytes, far above its rate, and the two others
       get 998,463 bytes in their least window against 1,001,340 (11 of 1,201 windows short).
       Open with V3

The revised rules were then reviewed from the requirements and the specification alone by a
reviewer who had no part in them. The cases were worked by hand and replayed in a small model of
the committed rules, and none was simulated on the design. V1 and V2 were worked against a lead
limit of 2^20 cycles, which was then replaced by one maximum committed cost of the slice, and
the top-level tests were run with the replacement.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - V1
     - A lead limit of 2^20 cycles brings back R2. A slice committed at 10 Gb/s that sends a
       200,000-byte bucket alone leads now by 64,000 cycles, and a slice that then arrives with
       a full bucket keeps its keys lower for its whole burst. The first slice starts 19 packets
       of 9,216 bytes in the following window against the 22 it is owed.
     - Serious
     - Open. The lead is now limited to one maximum committed cost of the slice, which bounds
       the wait to about one maximum packet of its own rate. The reviewer's rule (D = now at a
       committed win with no other slice in the committed tier) was not adopted, because it
       does not cover two slices that burst together and has no derivation for several slices.
     - ``make tb-uc2_guarantee`` (R2 phase)
   * - V2
     - A slice at 10 Gb/s sends one 9,216-byte packet alone and a slice of 1,500-byte packets at
       the rest of the packet-byte sum arrives one packet later. The first slice then starts 21
       packets in a window against 22, and a window is met only while its lead at the start is
       below 0.39 of its maximum committed cost. The earlier rule fails this case too.
     - Serious
     - Fixed in the rules. A committed win holds D at now before the cost is added, so a slice
       is never decided before its virtual start and carries no lead into a later competition.
       The lead term of the committed bound is zero (design notes, Committed bound). The case
       itself lies outside condition 2 of the committed guarantee, because a slice that sends
       9,216-byte packets has no room for any start lag (interface specification, Committed
       guarantee). gk_sched still holds D at now + LEAD.
     - ``make unit-model`` (``test_commit_bound``, the rules alone at the edge of both conditions
       at seeds 1 to 8); ``make tb-guarantee_edge_2``, ``tb-guarantee_edge_8``,
       ``tb-guarantee_edge_64`` and ``tb-guarantee_edge_deep``
   * - V3
     - At the packet-byte sum, two jumbo slices at 10 Gb/s whose keys come due together make a
       slice of 1,500-byte packets at 24.59 bytes per cycle wait 591 cycles, 14,532 bytes of its
       rate against the allowance of 9,216. The model of the rules misses by 1,736 bytes under
       every D rule tried, and passes with that slice's rate 1% lower.
     - Serious
     - Fixed in the rules and in the statement of the guarantee. The key is D, without the cost
       of the head, so a slice no longer waits for keys that fall before the end of its own
       packet. The wait behind the other committed slices is derived as the sum of their
       longest packets on the link, and condition 2 charges it to every committed slice together
       with the packet in service, the decided cells and the tier sampling. The case itself
       lies outside condition 2. The start lag J of its slice of 1,500-byte packets is 1,207
       cycles at 30 cells decided ahead, about 29,700 bytes at 24.59 bytes per cycle against
       7,716 bytes of room.
     - ``make unit-model`` (``test_commit_bound``); ``make unit-sched`` (``commit_fit_2`` at
       the edge of condition 2 on that bench's link); the ``guarantee_edge`` tests.
       ``commit_floor_8`` and ``commit_lowest_deep`` in ``make unit-sched`` and
       ``make tb-guarantee_fit_low`` lie outside condition 2 and stay listed
   * - V4
     - D had no lower limit in the committed tier. A deadline spacing rounded 0.1% fast, a long
       credit stall or a rate that the link cannot carry lets D fall behind now until the
       modular compare wraps, after which D reads as far ahead.
     - Serious
     - Fixed. D is held at or above now − LAG (2^20 cycles) in every odd cycle and at a committed
       win, and the key range is derived with LAG.
     - Assertion ``d_lag_a`` in ``gk_sched`` and ``d_behind_a`` in ``gk_vtime_props``
   * - V5
     - The text set D to now only in the second cycle of a decision, so after a long idle time a
       stale D could read as far ahead.
     - Serious
     - Fixed. The set to now is made in every odd cycle, whether or not a decision ends in it,
       which is what the design does.
     - Assertion ``d_lead_a``
   * - V6
     - With 13 fraction bits the rounding of COMMIT_INV_RATE reached 0.19% at the line rate, and
       rates above the line rate could be set.
     - Serious
     - Fixed. COMMIT_INV_RATE carries 15 fraction bits (round(2^30 / COMMIT_RATE), 24 bits), a
       COMMIT_RATE above 1,024,000 is refused, and the error is at most 0.048%, at the line
       rate.
     - ``make tb-reg_access``, ``make tb-guarantee_fit_2``
   * - V7
     - Raising S after the V update puts the V choice and a compare of 64 S values in series.
     - Minor
     - Each leaf compares its S with the four values that the new V − C can take, registered in
       the decision's second cycle, and the V update selects one (design notes, Selection loop).
       Not synthesized.
     - None
   * - V8
     - The ranges were stated for the second cycle only, while decisions compare in the first,
       where F values can be 4C apart.
     - Minor
     - Fixed. The first-cycle ranges are stated, and F is compared only among eligible slices,
       within 2C of each other, and between equal S.
     - Assertion ``f_eligible_a`` in ``gk_sched``
   * - V9
     - A nonzero COMMIT_RATE with COMMIT_INV_RATE left at 0 gives a cost of 0, so D never
       advances and the slice takes the link ahead of every other committed slice.
     - Minor
     - Fixed. A slice has no committed tier while either register is zero, and the pair is
       stated.
     - None yet
   * - V10
     - Several figures of the ranges were off.
     - Minor
     - Fixed with the new widths, and the lag bound is given as a formula with its value for 64
       slices.
     - Review only
   * - V11
     - The design notes and this record disagreed with the new text.
     - Minor
     - Fixed. The scheduler notes describe the raise and the new deadline rule, R19 is closed,
       S3 has a row and R2 points to V1.
     - Review only

Review of the scheduler revision
--------------------------------

The plan's scheduler revision moved V to the sum of the effective weights of the excess set,
widened the inverse weights and virtual times, and moved the head FIFOs to RAM. Its own review
cases S1 to S5 were settled as follows (S3 is above).

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - A weight-4,095 slice joins a lone weight-1 slice of 9,216-byte packets while a lagging
       reciprocal still holds the weight sum of the lone slice. Its win moves V by a whole C,
       V never comes back, and a second weight-4,095 slice that joins later lags its fluid share
       by 23,037 bytes after five packets.
     - Serious
     - Fixed. The V update of a decision uses the W_x latched in the decision's first cycle
       (Selection in the interface specification).
     - ``make unit-sched`` (``weight_join``, ``excess_set_churn``), ``make tb-weight_join``,
       which fails by W2
   * - S2
     - W_x summed the nominal weights while F used round(2^16 / w), 3.0% apart at weight 3,972.
       V drifted from every S, and a slice that emptied and rejoined lagged fluid service by
       19,734 bytes.
     - Serious
     - Fixed. INV_WEIGHT has 22 bits (within 0.049% of every weight from 1 to 4,095), W_x sums
       the effective weights 2^22 / INV_WEIGHT that F uses, and the fluid reference uses the
       same weights.
     - ``make unit-sched`` (``weight_rejoin``), ``make tb-weight_rejoin``
   * - S4
     - Second cost fields kept only in flip-flop slots leave the entries in RAM costed under the
       old weight, so a cut from weight 4,095 to 1 lands over seven packets.
     - Serious
     - Fixed. The head FIFO RAM holds descriptors and lengths only, and an entry read from it is
       costed under the set in force and, during a recompute, under the new set too.
     - ``make unit-sched`` (``weight_cut_ten_heads``, ``switch_full_heads``),
       ``make tb-uc5_reconfig``
   * - S5
     - The flip-flop budget of 60,000 did not hold the state the plan keeps.
     - Minor
     - Open. The target is about 85,000 flip-flops at the default build. The count is in
       README's known issues.
     - The flip-flop count in README's known issues

The revised Selection rules were then reviewed from the requirements and the specification alone
by a reviewer who had no part in them and read no RTL or testbench source. The cases were worked
by hand and replayed in the reviewer's own model of the excess tier as the text states it, with
the link, the 72-cell limit and the fluid reference. No case was simulated on the design during
the review.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - W1
     - A newly fetched head took S = V before the V updates of the decisions that did not count
       it in W_x. With a weight-1 slice of 64-byte packets alone, a weight-4,095 slice joining,
       then a second one, the second fell 142,893 to 405,581 bytes behind fluid GPS in the
       model, depending on the reading of the join timing.
     - Serious
     - Fixed. A slice that had no head packet, or whose head could not yet compete, in the first
       cycle of a decision is raised to V in that decision's update cycle. In the model the second
       slice then stays within 2,688 to 18,461 bytes. The reviewer's further proposal, to count
       raised winners in W_x, was not adopted.
     - ``make unit-sched`` (``weight_join``, ``enter_leave``), ``make unit-model`` (S1 served
       by the rules alone)
   * - W2
     - Packets decided before a joining slice can compete are shared with it by the fluid
       reference at their first beats. A weight-4,095 slice joining a lone weight-1 slice of
       9,216-byte packets fell 27,639 bytes behind in the model, and 6 of 12 random seeds went
       over the bound (worst 27,458 bytes).
     - Serious
     - Addressed, with no proved bound. A slice stays pending while a packet of it that the
       scheduler knows of has not started, and a pending slice counts in W_x and keeps its S
       instead of joining at V. A decision that only rule 3 could make is held while a pending
       slice of the excess tier has no head and at least 8 cells are decided. The limit of 32
       decided cells stays. Lower limits were tried before (one maximum packet counted to the
       first beat, 18 cells) and cost the committed guarantee, and a count in beats was tried
       with the new rules and made four guarantee_fit seeds fail that pass, so none is in the
       design. The lag sum of Decided work in the interface specification is above 18,432 bytes
     - ``make tb-weight_join``, ``make tb-gps_mix8``, ``make tb-gps_onoff8``,
       ``make tb-gps_switch4_half``, passing at seed 1 (see the README for the listed seeds)
   * - W3
     - The tolerance of the link cost was two-sided, and a cost rounded up is never taken back,
       so V drifted ahead of every backlogged S. A third weight-4,095 slice joining two others
       after 3,000,000 cycles fell 21,504 bytes behind.
     - Serious
     - Fixed. The link cost is never above the exact quotient with the exact effective weights.
     - ``make unit-sched`` (every V update checked against the one-sided bound)
   * - W4
     - A commit changes INV_WEIGHT and keeps S. A weight-1 slice raised to 4,095 just after a win
       stays one C ahead of V and gets nothing for about 75 MB of work, 4,649,479 bytes behind
       fluid after 300,000 cycles in the model.
     - Serious
     - Fixed. A slice whose INV_WEIGHT changes at a switch has its S held within one maximum
       cost under the new weight around V, S = min(max(S, V − Cw), V + Cw) with
       Cw = 9,216 × new INV_WEIGHT. The hold is made in the switch cycle, after the decision
       that ends there, and F is formed from the held S in the same cycle, so the slice takes
       part in the next decision. The hold needs no divide and stops no decision. The
       reviewer's other proposal, to scale S − V by the ratio of the inverse weights, was not
       adopted because it needs a divide at the switch.
     - ``make tb-weight_raise BUILD=small`` (passes at seeds 1 to 3. At seed 1 slice 0 starts 79
       packets after the raise, 728,064 bytes against 733,959 from fluid GPS, where it started
       15 with S kept), the assertion ``hold_range_a`` in ``gk_sched_leaf`` (every bench), and the
       ``make unit-sched`` cases that change INV_WEIGHT at a commit (``weight_raise_after_win``,
       ``switch_under_load``, ``switch_first_slice``, ``weight_cut_ten_heads``). At seed 1 a
       slice is held in each of them at each build, except ``weight_cut_ten_heads`` at the mid
       build and ``switch_first_slice`` at the default build. ``make tb-weight_raise`` fails at
       the default build, because slice 0 carries a lead of 26,380 bytes from an earlier join,
       which W2 and an untraced excess cause
   * - W5
     - W_x counts the scheduler's excess set, while the fluid reference shares the work among the
       slices backlogged in the fluid. V can gain on the fluid virtual time and keep the gain. In
       16-slice random traffic one slice led its fluid share by 20,992 bytes in the model.
     - Serious
     - Addressed, with no proved bound. W_x adds the effective weights of the pending slices of
       the excess tier and of the slices of that tier whose S is above V (one cycle late), which
       the fluid reference still counts as backlogged until V reaches the finish of their last
       packet. The specification has no derived bound for these rules
     - ``make tb-weight_random16 BUILD=mid``, ``make tb-weight_random16``,
       ``make tb-gps_light63_reserved``
   * - W6
     - The timing words were ambiguous when decisions are not back to back: the cycle of the V
       update, the V that eligibility reads, and which raise applies.
     - Minor
     - Fixed. The update is in cycle c + 4, eligibility reads V as it is in the decision's first
       cycle, and both raises are stated for the update cycle.
     - Review only
   * - W7
     - The specification cited review case S1, which had no row, and did not state the lag cost
       of eligibility on an older V.
     - Minor
     - Fixed. S1 to S5 have rows here. The model found at most 43 bytes of extra lag from the older
       V in four cases, and the specification does not widen the bound for it.
     - Review only
   * - W8
     - The rounding bound of INV_WEIGHT was given at weight 4,095, where it is 0.024%, and not at
       4,094, where it is 0.0488%. Against the configured weights the share error grows without
       bound.
     - Minor
     - Fixed. The bound is given for every weight, and the specification states that shares
       follow the effective weights.
     - Review only
   * - W9
     - A lone slice was said to move V by exactly its weight cost, which the rounding contradicts.
     - Minor
     - Fixed with W3.
     - Review only

Review of the scheduler size, decision lead and last layouts
------------------------------------------------------------

The plan's section on the scheduler size, the decision lead and the last layouts was read by one
reviewer who had no part in it, against the requirements and the plan.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - Y1
     - One shared costing lane that writes one place per cycle must also write the 64 × 3 pending
       costs of a commit. Under a 78-byte overload refills take every other cycle, so the switch
       comes about 390 cycles after COMMIT against the limit of 2 × 64 + 9 = 137, and about 774
       for two commits in a row.
     - Serious
     - Fixed. The recompute walk keeps its own read, multiply and write lanes and rewrites every
       front place of one slice per cycle, so the switch cycle is the one the interface
       specification gives. Refills and pushes never share a lane with it.
     - ``make tb-uc5_commit_spacing BUILD=default`` (78-byte overload, wait at most 137 cycles). ``make unit-sched`` at the small and mid builds switches in the
       same cycles as before the change.
   * - Y2
     - A cost write addressed by place lands one place off when the slice wins two decisions in a
       row. With slice 7 alone and a pop in cycle 101, a write to "place 2" at the end of cycle
       103 meets the pop of the decision that ends in 103, so the packet's cost lands one place
       late and the packet is served at a stale cost. Walk writes overtaken by a pop split a
       commit over two packets.
     - Serious
     - Fixed. Every cost write names the FIFO slot of its packet, which does not move, and is
       applied to the place that holds the slot before the pop of its cycle. The pop then shifts
       the result, so a write for a packet that leaves in that cycle leaves with it.
     - ``make unit-sched`` at the small and mid builds, whose decisions are the same as before
       the change (see Results). ``make unit-sched`` case ``single_slice_costs`` (one slice wins every
       decision with a new length every packet, across 96 commits) and ``make tb-cost_order``
   * - Y3
     - A limit set by the decision-to-first-beat latency alone removes the read-ahead that carries
       a credit lump. Reads supply 0.75 beats per cycle for 3-beat packets, so with 18 cells and a
       latency of 34 cycles the data FIFO runs dry after about 114 beats of the 144 units returned
       after a jumbo, about 10 idle beats per jumbo while credits allow.
     - Serious
     - Fixed. Decided work is counted cell by cell and limited to 32 cells, which covers a loop of
       13 cycles (one more cycle of buffer read latency than today) and a returned maximum packet
       while the MAC sends 150-byte packets at the line rate, a burst of 321 beats. The lag this
       adds to WF2Q+ is at most 7,936 bytes, 17,152 bytes in all. The interface specification
       (Decided work) gives the derivation and the returns that are not covered (3-beat packets
       below 141 bytes after a returned maximum packet, returns above 144 units, one-beat
       packets).
     - ``make tb-mac_jumbo_short`` (a jumbo then 150-byte packets with a MAC that returns each
       packet's units when it leaves the wire). ``make tb-long_short``,
       ``make tb-backpressure``, ``make tb-credit_single`` and ``make unit-egress`` (cell reports
       checked on every beat)
   * - Y4
     - At a committed rate sum equal to the link's packet-byte rate no rule that serves each slice
       at its rate meets every window. Slice A at 0.285 bytes per cycle with 9,216-byte packets
       has deadlines 32,336.5 cycles apart, so 567 window positions hold three of its packets,
       and slice B with the rest at 1,518 bytes gets 1,313 starts, 1,993,134 bytes against
       1,993,474.
     - Serious
     - The guarantee is given under conditions 1 and 2 of the committed guarantee (interface
       specification), derived in the design notes (Committed bound). Y4 lies outside condition 2
       for both slices, by 21,129 bytes at 30 cells decided ahead. The form the review proposed,
       all rates times 65,536 plus the larger of the depth and one maximum packet for each other
       committed slice within the window's packet-byte capacity, was not adopted. It admits a
       single committed slice of 9,216-byte packets beside a flood, which misses the figure, and
       it charges the committed depth, which the derivation does not need.
     - ``make tb-guarantee_y4`` (listed, outside the conditions); ``make unit-model``
       (``test_commit_outside``, Y4 and the single slice by the rules alone)
   * - Y5
     - Macro inputs driven from rising-edge flip-flops of the wrapper still leave almost no hold
       margin. A DFFHQNx1 drives a 5 fF macro pin in about 50 to 53 ps at BC against the
       macro's 50 ps hold, so any macro clock 4 ps later than its flip-flop's needs a hold
       buffer again, up to about 1,400 pins of the packet buffer at the small build.
     - Serious
     - Fixed. The packet buffer launches every macro input (tile row enables, write enable,
       address and write data) from flip-flops on the falling edge, which leaves about 1.2 ns
       of hold and 1.1 ns of setup (Hold at the macros in the design notes). It is tiled from
       fakeram7_2048x39, one tile row at the small build instead of eight.
     - ``make unit-ram`` (falling-edge checks with inputs scrambled after the falling edge),
       ``make synth UNIT=gk_bufmgr BUILD=small`` (+315.3 ps). ``make pnr UNIT=gk_bufmgr`` at
       the small build has not been run on this RTL

Review of the committed-tier rules
----------------------------------

The revised committed rules (key D, hold at now) and the derivation of the committed bound in the
design notes were read by one reviewer who had not read the RTL, against the requirements, the
plan and the specification. The reviewer worked the cases by hand and in small models of the
wire and of the MAC, which leave out tier sampling, read limits and the one-cycle credit delay.
The rows stay open until the derivation and the tests named in them are done. The RTL does not
yet follow the revised rules (see Known issues in the README).

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - Z1
     - One committed slice of 1,518-byte packets at COMMIT_RATE 384,908 (11.746 bytes per cycle)
       lies inside both conditions at 30 cells decided ahead. Against an excess flood that sends
       64-byte packets, then 256-byte packets in the 40 cycles before each entitlement and one
       9,216-byte packet just before it, through a MAC pool of 256 units, its start lag reaches
       691 cycles against the derived 627, and one window holds 760,518 bytes against 760,600.
       The derivation takes a first beat on m_axis as a start on the wire, but a first beat
       waits for credit that the wire returns at 42.5 to 84 bytes per unit.
     - Serious
     - Open. The start lag needs a MAC term (about P × 41.5 / 31.25 cycles for a pool of P units)
       and a stated largest pool, and the edges of the conditions must be recomputed with it.
     - None yet. The flood through the bench's MAC is to be added to the edge tests
   * - Z2
     - A commit keeps D. Slice A at COMMIT_RATE 128 wins a 9,216-byte packet, so D leads now by
       2,359,296 cycles. A commit raises A to 102,400 beside two deep-bucket slices at 344,064,
       all three inside the conditions. A is never owed in the windows that follow and starts
       0 bytes in two of them against 195,584.
     - Serious
     - Open. A slice whose COMMIT_INV_RATE changes is to take D = min(D, now) at the switch.
     - None yet. A unit-sched case and a top-level reconfiguration run with these settings
   * - Z3
     - The specification states three counts of decided work (72 cells in Scheduler and Shaper,
       30 in the conditions and the model, 32 in Decided work). At 32 cells guarantee_edge_2 and
       guarantee_edge_deep lie outside condition 2.
     - Serious
     - Open. The count and the latency are to be stated once, in Decided work, and the edge
       table, the model's setting and the Shaper's floor derived from them.
     - None yet
   * - Z4
     - A committed slice that sends only class 0 traffic under a 1 Gb/s class 0 cap starts about
       29,700 bytes per window against 195,584.
     - Minor
     - Open. The guarantee is to assume that the class caps do not hold the slice back.
     - None yet
   * - Z5
     - A slice that sends every packet on a flow bound to another slice gets that slice's share,
       about 33 bytes per window against 195,584 owed.
     - Minor
     - Open. The guarantee is to cover packets scheduled in their own slice, and the test is to
       count the windows it skips.
     - None yet
   * - Z6
     - A rate of 9,216 / 65,536 bytes per cycle is given as 45 Mb/s instead of 450 Mb/s.
     - Minor
     - Open
     - Review only
   * - Z7
     - The design notes call condition 2 necessary. A slice of 9,216-byte packets at
       COMMIT_RATE 104,140 lies outside it and still starts 202,752 bytes in every window against
       199,064.
     - Minor
     - Open. Condition 2 is sufficient. For one packet length the exact test is to be stated.
     - None yet
   * - Z8
     - The order step bounds the keys of the decisions after t1 by e, but when the bucket gates
       entitlement they run up to ê.
     - Minor
     - Open. The keys are bounded by ê, and the final lag bound is unchanged.
     - Review only
   * - Z9
     - Row V1 still describes the lead limit of one maximum committed cost, which the revised
       rules replace by the hold at now.
     - Minor
     - Open
     - Review only

Review of the hole timer queue, the outcome hold and the egress info FIFO
-------------------------------------------------------------------------

The queue of due buckets in gk_rtimer, the hold of the ingress outcome to
max(``tlast`` + 26, t_k + 19) and the push path of the egress info FIFO were reviewed against the
interface specification and the design notes, and the RTL of the three units was read to work
cases cycle by cycle. Two faults were found in the hole timer, and both were shown with a copy of
the reorder unit bench kept outside the tree. The case of a bucket queued for 64 ticks
(``rtimer_join_missed``) was not reached. In a tick-level model of the wheel, with 1,024 contexts,
timer events of 8 cycles and timeouts that re-arm, the longest wait in the queue was 26 ticks.

No fault was found in the outcome hold. The cases worked were commits every 5, 6 and 7 cycles
under one-beat packets at full rate, a packet of three or more beats behind a late slot, the
reorder input near full and a reset during the hold. A slot is late only behind a pause, and the
pause keeps ``s_axis_tready_o`` low for as long as it holds slots. In every case worked, at most
13 descriptors were still to come when ``desc_afull_o`` rose, against the 14 that gk_reorder
keeps room for. The latest slot found was 6 cycles late, behind two commits 5 cycles apart. A
longer packet is held only when its slot is later than its extra beats, and it then counts
among those 13 like a short one.

No fault was found in the egress info FIFO either. Every head count from 0 to 2 was worked with
and without a landing RAM read, a pop and a push, with the body empty and not empty, and with
the FIFO full. Because the count includes the head and the landing read, the RAM never holds
64 entries while it is read and written on one address.

The runs were ``make unit-reorder BUILD=small`` (20 passed), ``make unit-egress BUILD=small``
(9 passed), and the top-level tests ``commit_release``, ``timer_drain`` and ``tick_start`` at the
small build, which passed. The top-level tests ran on a bench built by hand with a passive monitor
on gk_rtimer. They were not run through ``make``.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - X1
     - An arming with TIMEOUT_TICKS 0 is decided in the last cycle of tick k − 1, and its insert
       reaches gk_rtimer one cycle later, in the first cycle of tick k. Its bucket is that of
       tick k, which was found empty at the tick edge and was not queued. The context waits
       until tick k + 64. There the 7-bit compare reads it as 64 ticks early, so it is put back
       and fires at tick k + 128. A timer event that finds a context re-armed for the next tick,
       and the re-arm after a timeout with TIMEOUT_TICKS 0, take the same path and were worked
       but not run. Inserts
       follow the two-cycle issue phase of gk_reorder. The unit bench starts the wheel together
       with that phase, so no insert lands in the first cycle of a tick. In gk_tm at the small
       build the wheel starts on the other phase. With the bench wheel started one cycle later,
       an arming with TIMEOUT_TICKS 0 swept across a tick edge fired 32,779 cycles after its
       send at two offsets, against 12 to 267 at the others. The phase at the default and mid
       builds was not measured.
     - Serious
     - Fixed. An insert in the first cycle of a tick into that tick's bucket is added to the list
       queued at the edge, or queued alone (see X2, whose fix replaced the first one, which queued
       the running tick's bucket again on any later insert).
     - ``make unit-reorder``, case "insert into the running tick's bucket after its edge", which
       inserts on the bench's second wheel in the first cycle of a tick and fails on the RTL
       before the first fix
   * - X2
     - The Timing table counts in n the contexts placed for C's tick before C, or for an
       earlier tick, that were still waiting when C's tick started. A context placed during
       that tick into a bucket that still waits in the queue ahead of C's is not counted, yet it
       is issued first. At the mid build, 150 contexts with two holes each are armed in one tick
       with TIMEOUT_TICKS 62. Context X is armed one tick later and C two ticks later. Late
       packets and new armings keep the input FIFO busy. When C's tick starts, 87 of the 150 timer events are
       still waiting, so n is 88 and the bound is 715 cycles. During C's tick every re-arm
       after a timeout and every new arming gets deadline tick + 63, which is X's bucket, still
       queued. The TIMEOUT_SKIP of C came 1,127 cycles after its tick started.
     - Minor
     - Fixed. A bucket leaves the wheel at its tick edge, and its queue entry keeps the head and
       tail of its list, so a later insert into that index starts a new list for 64 ticks ahead.
       Only an insert in the first cycle of a tick into that tick's bucket is due at once, and it
       is appended to the list queued at that edge or queued alone. This replaces the re-queue of
       the running tick's bucket from the X1 fix, and ``rtimer_edge_insert_old`` is gone, because
       an arming with TIMEOUT_TICKS 63 decided in the cycle before an edge legally inserts into
       that bucket in the edge cycle. On the RTL before the fix the unit case "arming for 64
       ticks ahead across a tick edge" stops on that assertion at the small build.
       ``rtimer_edge_taken``, ``rtimer_append_last`` and ``rtimer_queue_overflow`` check the new
       rules. The specification's bound and n are unchanged.
     - ``make unit-reorder``, case "insert into a queued bucket ahead of a waiting one", the
       reviewer's input at 150 contexts. It fails on the RTL before the fix at the mid build (795
       cycles, bound 715) and passes after it (707 cycles). The small build has too few contexts
       to reach the case, so the case "insert into a queued bucket on the open wheel" places the
       pattern on the bench's second wheel, and fails before the fix at the small build

Review of the hole timer's queue of due lists
---------------------------------------------

The fix of finding X2 in gk_rtimer was read against the interface specification (Hole timeout,
Timing) and the design notes, and the new wheel was worked cycle by cycle. A bucket leaves the
wheel at its tick edge, its queue entry keeps the head and tail of its list, and only an insert in
the first cycle of a tick into that tick's bucket is due at once. That rule relies on gk_reorder
reading the tick exactly one cycle before its insert lands. This holds in gk_reorder and in gk_tm,
where the two units are connected directly, and the assertions ``timer_insert_deadline`` and
``timer_insert_next_cycle`` in gk_reorder, added after this review, check it.

No fault was found in the fix. The cases worked were:

- an insert into the new tick's bucket in the edge cycle, with that bucket empty and holding
  contexts
- an insert into the running tick's bucket in the first cycle of the tick, appended to the list
  queued at the edge (also in the cycle in which that list joins as the due list), or queued
  alone when the bucket was empty at the edge
- an insert into the running tick's bucket later in the tick or in its edge cycle, which is for
  64 ticks ahead and stays on the wheel
- re-arms after a timeout and timer events that put a context back for the next tick, decided in
  the last cycle of a tick
- re-arms for 63 ticks ahead into the index of a list still queued ahead of a waiting context,
  which is the case of X2
- a tick cut to one period by a TICK_FACTOR commit
- a reset of the wheel while its due list drains
- the queue at its depth. The oldest list waits for at most NUM_CONTEXTS − 1 events of 8 cycles,
  so about 3, 9 and 33 lists can be queued at the small, mid and default builds, against 4, 16
  and 64 entries

Hole timeout has no rule for a context placed 64 ticks ahead, because such a context never takes
a timer event with the current tick.

``make unit-reorder`` passed at the small, mid and default builds on the fix (24 cases each), and
the case "insert into a queued bucket ahead of a waiting one" gave 707 cycles against 715 at the
mid and default builds. The other runs used a copy of the reorder unit bench kept outside the
tree, at the small and mid builds unless named:

- the X2 input with 150 contexts at the mid build, where C's TIMEOUT_SKIP came 963 cycles after
  its tick on the RTL before the fix and 707 after it, against 715
- a third wheel driven directly and checked against an order model. No context may come due
  before its deadline tick or out of tick and placement order, each must be due within 6 cycles
  once its tick has started, and none may be lost. The inputs were random inserts for 0 to 64
  ticks ahead, pops in 2 to 60 percent of the cycles, inserts bunched in the cycles around tick
  edges, TICK_FACTOR changed every few hundred cycles, and a reset in mid-drain. The cases with
  slow drains fail on the RTL before the fix, with contexts due 35 to 57 ticks early, which is X2
  seen at the wheel. All pass on the fix.
- 1,000 contexts due in one tick behind a busy input FIFO at the default build, with one more
  context due in each of the next 23 ticks. Every TIMEOUT_SKIP met 11 + 8n, and at most 23 lists
  were queued.

The unit bench and these runs pass again, at the same builds, on the tree that also registers the
stream open mark, where the wheel counts the cycle before its run mark as the first of its first
period.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - X3
     - On the RTL with the fix of X1, an insert into the running tick's bucket after its edge
       queued that bucket again. An arming with TIMEOUT_TICKS 63 has the deadline tick + 64,
       whose bucket is that of the running tick. Its timer event found the context not due and
       put it back into the same bucket, which queued it again, so the context came due once
       per timer event until the tick ended. At the small and mid builds, with TICK_FACTOR 1, one
       such arming gave 36 timer events in its arming tick. With TICK_FACTOR 16, 400 in-order descriptors beside one such
       context took 936 cycles instead of 781, with 78 timer events among them. The timeout
       itself fired on time, 16,357 cycles after the arming.
     - Minor
     - Fixed by the fix of X2. An insert into the running tick's bucket after the first cycle of
       the tick stays on the wheel for 64 ticks. The effect at the top level was not run.
     - ``make unit-reorder``, case "timer events of an arming for 64 ticks ahead". Three
       contexts are armed with TIMEOUT_TICKS 63 and TICK_FACTOR 1, at 20, 100 and 180 cycles into
       their ticks, and any timer event of theirs before the deadline tick fails the case. Built
       against the RTL before the fix, it gave 38, 25 and 12 timer events in the arming ticks at
       the small and mid builds. It passes at the small, mid and default builds

Review of the pending slices and the decided-beat count
-------------------------------------------------------

Two scheduler changes were reviewed against the requirements, the interface specification and
the design notes: pending slices in W_x, the join without a raise while a slice is pending and the
hold of rule 3 decisions (Selection), and decided work counted in beats with a limit of 96 beats
(Decided work). The reviewer had no part in either change and read no RTL body. The cases were
worked by hand and then replayed in the reviewer's own cycle model of the excess tier, kept
outside the tree. The model has the selection rules, the V update with its clamp and raises, the
decided-work count, a row read engine with the 128-beat data FIFO, a MAC that returns each
packet's units as the packet leaves a line-rate wire, and the fluid reference. It leaves out the
head FIFO depth, the request arbiter, tier sampling, commits and the committed tier, and takes a
newly noted packet to compete 12 cycles after its enqueue note, so its figures show the rules and
not the design. No make target was run for the review. The beat count was not taken, and decided
work stays counted in cells with the limit of 32 cells. The count in W_x of a slice whose S is
above V (Selection) was added after the review and is not covered by it.

No fault was found in the ranges with the slower V, a slice that empties and rejoins in the same
cycle, a credit stall while every packet of a slice is decided, the committed tier, commits,
reset in mid-traffic, a flow bound to another slice, the liveness of the hold, or the line-rate
condition of the beat count. The decision rate of the unit bench with the hold, the cycle in which
a newly noted packet first competes, and the three weighted-share inputs of the tests
``gps_onoff8``, ``gps_switch4_half`` and ``gps_light63_open`` were not checked.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - AA1
     - A pending slice misses the update raise also for a decision whose W_x did not count it. A
       weight-4,095 slice noted just after the first cycle of a decision of a lone weight-1 slice
       of 64-byte packets joins at S = V and keeps S one or two of that slice's costs below the
       updated V, a claim of 262,144 to 524,288 bytes. A second weight-4,095 slice that joins
       later falls about half of it behind, 266,376 bytes in the model against 6,830 on the
       earlier rules. This is case W1 again.
     - Serious
     - Open. The design keeps the rejoin raise for slices that are not pending only. The
       proposal raises to V at the update every slice that the W_x of the decision did not
       count, pending or not, which the leaves already note (``apart_q``).
     - None yet. A ``make unit-sched`` case with the first joiner noted one to three cycles after
       a decision's first cycle and a second joiner later
   * - AA2
     - The clamp of V to min S moves V by the whole cost of a lone rule 3 winner, although W_x
       counts a pending slice beside it. With the input of AA1 the count stays near 6 cells, so
       no hold applies, and the weight-1 slice wins five or six rule 3 decisions while the
       joiner keeps its S. The joiner is credited 1.3 to 1.6 MB for 320 to 384 bytes of fluid
       share, and the second joiner falls 659,490 bytes behind in the model with AA1 fixed.
     - Serious
     - Addressed. A pending slice without a head keeps its S no further below V than one
       maximum cost under its own weight, so a clamp leaves it at most that claim. The hold of rule 3
       decisions that came with this rule now acts only at 31 decided cells (AA4). The reviewer's proposal, to raise such a slice by the amount that the clamp
       lifts V above V + link cost, was not adopted. With it and AA1 fixed the model stays within
       4,553 bytes.
     - None yet. A ``make unit-sched`` case with a lone weight-1 slice of 64-byte packets on a
       link of one beat per cycle and two weight-4,095 joiners
   * - AA3
     - A slice stays pending while each of its packets waits behind decided work longer than the
       gap to its next note, although the reference serves each at the next first beat. A
       weight-4,095 slice that sends a 64-byte packet every 100 cycles beside a backlogged
       weight-4,095 slice of 1,518-byte packets builds a claim of about 3,000 bytes per 100
       cycles, and a later burst of it puts the backlogged slice 41,713 bytes behind in the
       model, against 5,377 on the earlier rules.
     - Serious
     - Partly addressed. The trickling slice has no head while its packets wait, so the bound of
       a pending slice without a head keeps its claim within one maximum cost under its own
       weight, 9,216 bytes of its own service, and the claim no longer grows with every packet.
       The count in W_x of a slice whose S is above V does not act here while the trickling
       slice lies below V. The proposal, to count a slice whose only packets are decided and not
       started as pending only while its S is above V, was not adopted. With AA1 to AA3 fixed
       the model gives 3,100 bytes.
     - None yet. A top-level test of this input at the default build and a ``make unit-sched``
       case of a slice that trickles and then bursts
   * - AA4
     - The hold keeps the decided work at H, below the count that carries a returned maximum
       packet. The traffic of ``tb-mac_jumbo_short`` with a second slice that sends a 150-byte
       packet every 150 cycles leaves that slice pending without a head through the credit stall,
       so every decision is held at H cells (16 in the input as reviewed, 8 in the design), and the data FIFO holds at most 48 beats at the return
       against the 90 needed. The model gives 318 idle beats while credits allow in 17,000 cycles,
       and 264 with H = 48 beats. A slice held by an empty class 0 cap is pending without a head
       for as long as the cap holds it.
     - Serious
     - Fixed. The hold acts only at 31 decided cells, one below the limit, which is the count
       that Decided work needs. ``decision_rate_a`` requires a decision in every slot below it. A
       design without the hold was also run and left ``tb-gps_switch4_half`` (43,894 bytes) and
       ``tb-weight_random16`` over the bound at seed 1 of the default build.
     - ``make tb-pending_share_idle`` and ``make tb-capped_pending_idle`` (both inputs, small
       and default builds), ``decision_rate_a`` in every bench
   * - AA5
     - The hold threshold is given in cells of the earlier count, and the rule does not say
       whether it reads the count before or after the beats that leave in the decision's first
       cycle.
     - Minor
     - Not applicable. The beat count was not taken. H is 31 cells of the count that the start
       condition reads (interface specification, Selection).
     - None needed
   * - AA6
     - The lag sum took P as the WF2Q+ term. A weight-1 slice with 95 beats of 256-byte packets
       waiting has just won P, a 9,216-byte packet, when a weight-4,095 slice joins. The joiner
       wins its first packet, its S then leads V by 379 units, and the weight-1 slice wins another
       9,216-byte packet by rule 2. The reference gives the joiner nearly all of that work, about
       24,506 bytes. Over 200 join cycles the model leaves 32 over the bound on the beat count
       (worst 25,721 bytes) and 37 and 38 on 32 cells. ``tb-weight_join`` sends only 9,216-byte
       packets, where the lag peaks at 18,428 bytes.
     - Serious
     - Open. Decided work in the interface specification counts P and the WF2Q+ term apart,
       28,556 bytes in all with the join error, which does not fit the bound. The proposal
       credits a joining slice with its fluid share of the work decided and not started, S = max(S, V − B × 2^22 / W_x) with B the bytes decided and
       not started, with the floor at V − 2C and compares spanning 10C. In the model this keeps
       4,000 join cycles within 18,427 bytes.
     - None yet. A ``tb-weight_join`` variant whose weight-1 slice mixes 256-byte and 9,216-byte
       packets, over many join cycles
   * - AA7
     - The join error is larger than the line rate gives. The reference counts each packet in
       full at its first beat, and ``m_axis`` sends a beat in every cycle after a credit return,
       so the 70 cycles of the window hold up to 4,480 bytes and a packet that starts inside
       them. With the enqueue note 83 cycles after the arrival, 49 to 70 of 200 join cycles are
       over the bound in the model, and 3 to 11 with the join of AA6.
     - Serious
     - Open. No scheduler rule can remove it, because the scheduler does not know the packet in
       the window. The proposal states the error as the work that starts in the window, and
       either places the reference arrival no earlier than the enqueue note can follow or reports
       the lag of reordering slices with that work taken out.
     - None yet. A top-level test in which a slice with reordering on joins during a credit return
   * - AA8
     - ``alone_q`` selects the weight cost when one live slice competes, so a lone competing slice
       beside pending slices still moves V by its whole weight cost on a rule 2 win, stays
       eligible, and takes the third 9,216-byte packet of the traced ``tb-weight_raise`` case.
     - Minor
     - Fixed. ``gk_sched_link`` sums W_x over the ``share`` flags, so ``alone_q`` is set only
       when W_x counts one slice, pending slices and slices whose S is above V included, and
       ``quotient_below_weight_a`` covers every excess decision that counts more than one.
     - ``quotient_below_weight_a`` in every bench
   * - AA9
     - The queue of winner slices that maps each start to its slice is not sized for the beat
       count. 96 one-beat packets fit under the limit, and ``dec_ready_o`` stops decisions only
       at about 70 to 74 packets.
     - Minor
     - Fixed on the cell count. Every decided packet holds at least one cell of the count until
       its first cell leaves, which is after its start. At most 31 decided packets therefore wait
       in the first cycle of a decision, one more whose cells have left can wait for its start to
       be taken, and the decision adds one, so the queue of 33 entries holds them.
     - ``wait_overflow_a`` in every bench
   * - AA10
     - The committed guarantee and the committed depth floor were derived from the count in
       cells. On the beat count Q falls from 569.3 to 550.9 cycles, and ``guarantee_edge_2`` and
       ``guarantee_edge_deep`` move from outside condition 2 to inside it, so a short window in
       them becomes a miss of the guarantee.
     - Minor
     - Not applicable, because the beat count was not taken. The committed guarantee, the depth
       floor and the edge tests stay on the cell count, with Q = 569.3 cycles and both edge tests
       outside condition 2 by 201 and 140 bytes.
     - ``make tb-guarantee_edge_2``, ``make tb-guarantee_edge_deep``

Review of the hold and scale mends
----------------------------------

Two mends of the scheduler were reviewed against the interface specification, the design notes
and the scheduler RTL. The first removes the hold of rule 3 decisions, after a first form that held
only at 31 decided cells. The design keeps that first form (AA4), so the removal was reviewed but
is not in the RTL. The second scales S − V by the ratio of the inverse weights at a switch.
Both were written on top of the hold at 31 cells, and each was read as a diff against it. The RTL
before the mends was read in full for gk_sched, gk_sched_leaf,
gk_sched_link, gk_sched_sweep, gk_sched_pkg and gk_egress_read, and in part for gk_sched_req,
gk_sched_class, gk_shaper_bucket and gk_egress. gk_sched_head, gk_sched_front, gk_sched_weight
and the splice path of gk_bufmgr were not read. The diffs of both mends were read in full. The
cases were worked by hand. AB1 was also run as a temporary case of the unit bench at the small
build, before the mends and with the scale, and that case was not kept. ``make unit-sched
BUILD=small`` passed with the scale alone and with both mends (33 passed, 0 failed, 0.500
decisions per cycle in the rate cases). No synthesis was run.

Apart from the hold, no rule of the RTL keeps the count of decided cells below 31 while credits
allow and a slice is ready, except the decision rate for packets of one beat, which Decided work
already lists. The checks were these:

- The output FIFO of two entries sustains one decision every two cycles whenever
  ``dec_ready_i`` is high in the cycle after an entry appears.
- The descriptor FIFO of gk_egress lowers ``dec_ready_o`` only while row reads are slower than
  decisions, that is for packets of more than two beats, and then the reads set the beat rate
  whatever the count. The data FIFO refuses a read only above 126 beats, which is 32 cells or
  more, and the packet info FIFO only at 64 packets, so during a credit stall the reads go on
  until the count reaches the limit.
- The reads of 3-beat packets supply 0.75 beats per cycle, more than the 0.55 units per cycle that
  a MAC returns at the line rate for 150-byte packets. They bind only in the burst after a
  return, which Decided work covers.
- The winner queue of 33 entries has no flow control, and AA9 shows that it cannot overflow.
- A raised slice competes with its S and F from before the raise in the decision that starts in
  its update cycle and is reloaded before the next one, so no decision slot is lost.
- The commit switch skips no decision slot. Its hold of S changes only eligibility, and rule 3
  covers a slot in which no slice is eligible.
- Shaper and cap buckets make a slice not ready, as they are meant to.
- The splice queue of gk_egress can pause ``m_axis`` while credits allow, but the count then
  rises. Its causes in gk_bufmgr were not examined.

With HOLD_CELLS at 31 the hold could act only at a count of exactly 31, because no decision starts
at 32 or more. Removing it leaves every case above as it is, and ``decision_rate_a`` after the removal
again requires a decision in every slot that starts with room and a ready slice. The claim of a
pending slice without a head then rests on ``claim_cap`` alone, as AA2 already found for its
input. AA4 is settled by either form, and the design keeps the hold at 31 cells.

With old inverse a and new inverse b, a distance Δ = S − V is a claim of Δ / a bytes of the
slice's own service, a lead when Δ is positive and a lag when it is negative. Kept unchanged, Δ
becomes a claim of Δ / b bytes, which is the old claim times a / b. Converted to Δ × b / a, the
claim stays Δ / a bytes, and the hold within Cw then limits it to 9,216 bytes in either
direction. Cw is at most 9,216 × (2^22 − 1), below C, so a held S lies within [V − C, V + C] and its
F within V + 2C, inside the Ranges of the interface specification. A pending slice without a head
has the same cap on its claim, 9,216 bytes of its own service, before and after the switch. Δ
reaches 4C for the winner of the decision that ends in w, and 4C × 2^22 needs 60 bits, so the
conversion must be confined to Δ within ±9,216 × a. In cycle w the leaf already reads the new
INV_WEIGHT, loaded into the set in force in cycle w − 1, while S is still in old units, so the
conversion must take precedence over ``claim_cap`` and the retire to V in that cycle.

The scale meets these points. A distance beyond 9,216 × old INV_WEIGHT takes V ± Cw by compares
that run beside the product, so a wrapped product is never selected. The scale is at most the
exact ratio and within (1 − 2^-7)(1 − 2^-12) of it, which changes a claim by at most 75 bytes, and
the scaled S and F override ``claim_cap`` and the other outcomes of cycle w. The winner of the
decision that ends in w is scaled from its old F, or from its S when it keeps a raised S or won a
committed decision. ``hold_range_a``, ``hold_side_a``, ``scale_set_a`` and ``scale_at_switch_a``
check the range, the side of V, the scale and its write before the switch, and the unit bench
checks every scaled S against its range. The flops come to 2,378 at the default build (13 per
slice for the scale, 22 per leaf for ``inv_old_q`` and 138 in the walk), as the design notes
give. In cycle w each leaf runs a subtract, a 5-level shifter, an 8-row multiply and an add in
series from its registers, twice, before the late win selects. That path was not synthesized,
and gk_sched has no default-build timing figure on the present RTL, so its slack at 400 MHz is
not known.

Neither mend changes a term of the lag sum under Decided work. The terms rest on the limit of 32
cells and on a rule 2 win, and the hold only withheld rule 3 decisions, so removing it leaves
every term as it is. The sum covers a join and has no term for a switch (AB3). P and the decided
lead count different packets. The join error counts work that starts before the joining slice
competes, and the decided lead and P count work that has not started when P is decided. The two
overlap only when P was decided before the slice joined the reference, while decisions wait at
the limit. The work of the join window is then part of the decided lead and P, so the sum
overstates the lag in that case and no packet is counted twice where decisions go on up to the
join. The bound of 18,432 bytes stays as it is.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - AB1
     - The V updates of the decisions that started in cycles w − 3 and w − 1 land in w + 1 and
       w + 3, after S was held or scaled around V of cycle w. They move V by link costs of the old
       set, while the reference shares that work by the old weights, so each update of dV changes
       the claim of a reweighed slice by dV × (1 / b − 1 / a) bytes. With a share E_old / W_x, a
       packet of L bytes in flight changes it by L × (E_new − E_old) / W_x bytes. Their min S is
       also taken from S before the switch. Before the mends, at the small build, slice 0 alone at weight 1
       sends 64-byte packets back to back and is committed to INV_WEIGHT 1,024. In cycle w its S
       equals V, and it wins the decision that ends in w, so S takes the old F, one old cost above
       V, and is held to V + Cw. The update of that decision in w + 3 then moves V by the old
       cost, 268,435,392 units, which leaves S 258,867,136 units below V, a claim of about
       253 kB at the new weight. Slice 1 of weight 4,095 with 64-byte packets joins 3,000 cycles
       later. Slice 0 wins 1,962 of the next 2,000 decisions and 11,976 of 20,000, and the fluid
       reference of the unit bench gives a worst distance of 126,464 bytes. With the scale the lead
       is scaled to 65,025 units, the same update leaves S 268,304,831 units below V, slice 0
       again wins 1,962 of 2,000, and the worst distance is 131,072 bytes. At the last commit of
       ``tb-gps_switch4`` (weight 4,095 to 836 beside 32, 18 and 2) two packets of 9,216 bytes in
       flight would leave slice 0 up to 14,485 bytes behind, which is the direction of its known
       failure. That failure was not traced.
     - Serious
     - Open. No V update of the old set may land after the switch. The simplest form makes no
       excess decision in the two slots that start in w − 3 and w − 1, with no winner and no pop,
       so that V in cycle w is final for the old set. Committed decisions can still be made there,
       because they do not move V. This costs at most two decision slots per switch and changes
       the rule that decisions never stop for a commit. Without that, every reweighed slice would
       add dV × (1 − b / a) to S and F at those two updates, which needs a product per leaf in
       the update cycle.
     - None yet. A ``make unit-sched`` case of the input above with the fluid check over the
       join, and the same with slice 0 beside a second light slice
   * - AB2
     - With the scale, the interface specification (Changes at a commit) said that the kept claim
       is never larger than the old one. ``scale_shift`` in gk_sched_pkg shifts the distance
       right arithmetically, which rounds a negative distance toward minus infinity, so a lag
       can grow. With INV_WEIGHT 1,024 changed to 2,048 the scale has mantissa 255 and shift 12,
       so a lag of 1 unit becomes (−32 >>> 12) × 255, a lag of 255 units, where the exact scale
       gives 2. The error stays below
       256 units, 0.25 bytes at INV_WEIGHT 1,024, and the unit bench already allows 256 units
       below its range. It is a wrong statement, not a share fault.
     - Minor
     - Fixed in the specification, which now states that a kept lag can be up to 0.25 bytes
       larger.
     - The range check of the unit bench, which allows the 256 units
   * - AB3
     - The lag sum under Decided work has no term for a switch, although the fluid reference is
       checked across weight commits and the README gives 18,432 bytes as the bound across
       them. AB1 shows that the term is not bounded on the present rules. With AB1 fixed, a
       switch still adds the scale error of up to 75 bytes for each reweighed slice and the part
       of any claim above one maximum packet that the hold cuts off.
     - Minor
     - Open. Once AB1 is fixed, a row for the switch should be added to the sum, or the switch
       error shown to fall inside an existing term. The bound is not eased.
     - None yet
   * - AB4
     - After the removal of the hold, the design notes (Selection loop) still described
       ``hold_pick_q``, ``HOLD_CELLS`` (8) and a ``decision_rate_a`` that allowed held slots, and
       the README's known issue on the scheduler revision still said that a rule 3 decision is
       held from 8 cells. gk_sched_leaf still formed ``absent_o``, which gk_sched left unconnected
       behind a lint waiver.
     - Minor
     - Not applicable. The removal was not taken. The design notes, the README and the leaf
       describe the hold at 31 cells that the RTL has.
     - None needed

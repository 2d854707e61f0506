Gakyid-TM results
=================

Gakyid-TM is checked against its reference model in the unit and top-level tests, synthesized and
laid out unit by unit with the OpenROAD flow on ASAP7, and checked further by proofs, coverage and
mutants. Each figure names the make target that measured it where there is one. All figures were
measured at the default build unless a build is named. Targets are those of the customer's
requirements, and where the requirements give none, the target is the rule of the Gakyid-TM
interface specification.

Top-level tests
---------------

.. list-table::
   :header-rows: 1
   :widths: 35 20 30 15

   * - Figure
     - Target
     - Measured
     - Make target
   * - Idle egress beats while credits allow, 78-byte packets at 120% of line rate, 100,000 packets
     - 0
     - 0
     - ``make tb-uc1_78``
   * - Cycles per dequeue while credits allow, same run
     - 2
     - 2.000
     - ``make tb-uc1_78``
   * - Drops matched to the model's admission decision, same run
     - all
     - all (9,133 buffer drops, 0 scoreboard errors)
     - ``make tb-uc1_78``
   * - Idle egress beats while credits allow, 78 to 1,518-byte packets at 120%, 100,000 packets
     - 0
     - 0
     - ``make tb-uc1_imix``
   * - Idle egress beats while credits allow, same with 60% sequenced packets, 3% duplicates and 2% late numbers
     - 0
     - 0
     - ``make tb-uc1_dup``
   * - Drops matched to the model's decision, same run
     - all
     - all (10,401 BUFFER, 1,297 DUPLICATE, 1,091 LATE, 0 scoreboard errors)
     - ``make tb-uc1_dup``
   * - Idle egress beats while credits allow, 1,500-byte then 150-byte packets
     - 0
     - 0
     - ``make tb-long_short``
   * - Scheduler decisions per cycle with one slice and one flow, with all slices, and with slices entering and leaving
     - 0.5
     - 0.500 at each build
     - ``make unit-sched``
   * - Decisions with a wrong F, committed key, S or D when one slice wins every decision slot with a new length on every packet, across 96 commits of new weights and committed inverse rates
     - 0
     - 0 at each build (1,483, 2,082 and 7,124 decisions across 96, 93 and 93 switches at the small, mid and default builds)
     - ``make unit-sched``
   * - Least bytes of a 40 Gb/s committed slice with a 2,000-byte depth in a 65,536-cycle window
     - 809,984
     - 811,510
     - ``make tb-uc2_guarantee``
   * - Least bytes of a 30 Gb/s committed slice in a 65,536-cycle window
     - 605,184
     - 651,472
     - ``make tb-uc2_guarantee``
   * - Idle slice's burst of 32 packets on its 64 reserved cells while others flood
     - 0 dropped
     - 0 dropped
     - ``make tb-uc2_guarantee``
   * - Least bytes of two 50 Gb/s committed slices at the smallest depth against a flood
     - 1,014,784
     - 1,008,730 (known issue)
     - ``make tb-guarantee_full_2``
   * - Least bytes of two 49.35 Gb/s committed slices (the line's packet-byte rate for 1,518-byte packets) at the smallest depth
     - 1,001,468
     - 1,005,070 at seed 1
     - ``make tb-guarantee_fit_2``
   * - Least bytes of eight 12.5 Gb/s committed slices at the smallest depth against a flood
     - 246,784
     - 243,847 (known issue)
     - ``make tb-guarantee_full_8``
   * - Least bytes of eight 12.34 Gb/s committed slices at the smallest depth
     - 243,456
     - 244,133 at seed 1
     - ``make tb-guarantee_fit_8``
   * - Worst lag from fluid GPS, weights 1 to 4,095
     - 18,432 bytes
     - 13,352 bytes, and 19,372 bytes at the small build (known issue)
     - ``make tb-uc3_share``
   * - Worst lag from fluid GPS, weight 63 with 78-byte packets against weight 1 with 9,216-byte packets
     - 18,432 bytes
     - 9,024 bytes, and 14,352 bytes at the small build
     - ``make tb-uc3_share``
   * - Worst excess lag from fluid GPS, a 10 Gb/s committed slice moving between tiers
     - 18,432 bytes
     - 7,619 bytes, and 18,032 bytes at the small build
     - ``make tb-uc3_share``
   * - First beats left out of the GPS check, by the kinds of the Fluid reference rules
     - each by a rule
     - Shaped 0, Open 0 (the hand-over phase is checked by its own replay)
     - ``make tb-uc3_share``
   * - Same, reconfiguration run
     - each by a rule
     - Shaped 9,046, Open 0
     - ``make tb-uc5_reconfig``
   * - Worst lag from fluid GPS after lowering the weight of the slice with the least finish time
     - 18,432 bytes
     - 5,632 bytes
     - ``make tb-corner_weight_drop``
   * - Worst lag from fluid GPS when a weight-4,095 slice joins a lone weight-1 slice of 9,216-byte packets, then a second one
     - 18,432 bytes
     - 12,654 bytes, and 15,141 bytes at the small build (at most 18,404 bytes over seeds 1 to 3 at both builds)
     - ``make tb-weight_join``
   * - Worst lag from fluid GPS, weights 4,000 and 3,972 with 1,518-byte packets, one slice emptying and rejoining 16 times
     - 18,432 bytes
     - 10,374 bytes at seed 1, 10,429 bytes at the small build
     - ``make tb-weight_rejoin``
   * - In-order latency gain of a reordering context over one with reordering off
     - 4 cycles
     - 0 cycles
     - ``make tb-uc4_reorder``
   * - Packets lost, duplicated or reordered within a flow over 17 commits under traffic
     - 0
     - 0
     - ``make tb-uc5_reconfig``
   * - Commits whose arrival-side settings switched at the packet the model names
     - all
     - 17 of 17, no witness contradicted
     - ``make tb-uc5_reconfig``
   * - Departure switches named by COMMIT_DECISIONS and inside the bounds that m_axis gives
     - all
     - 17 of 17, 0 errors
     - ``make tb-uc5_reconfig``
   * - Packets of a slice whose peak rate is cut behind a stalled link that exceed the new bucket after the named decision
     - 0
     - 0 (40 decided with the old set, 46 with the new)
     - ``make tb-uc5_reconfig``
   * - Least bytes of a 23.5 B/cycle committed slice in a 65,536-cycle window with commits every 640, 100 and 40 cycles
     - 1,530,880
     - 1,542,720, 1,539,584 and 1,539,776
     - ``make tb-uc5_commit_spacing``
   * - Idle egress beats while credits allow, same run
     - 0
     - 0
     - ``make tb-uc5_commit_spacing``
   * - Longest wait from a COMMIT access to the switch to its set, same run
     - 2 × NUM_SLICES + 9 = 137 cycles
     - 134 cycles
     - ``make tb-uc5_commit_spacing``
   * - Longest wait from a COMMIT access to the switch to its set under 78-byte overload on 63 slices, commits every 300 and every 40 cycles
     - 2 × NUM_SLICES + 9 = 137 cycles
     - 70 and 134 cycles, with 0 idle egress beats while credits allow
     - ``make tb-uc5_commit_spacing``
   * - Decisions that do not go to the smaller committed key, two committed slices of one flow each with a new length on every packet, across 10 commits of new committed rates
     - 0
     - 0 of 5,405, of which 2,614 would turn with either head costed as the packet behind it (0 of 5,349 at seed 2, 0 of 4,428 at the small build)
     - ``make tb-cost_order``
   * - Idle egress beats while credits allow, with a MAC that returns all of a packet's units when its last byte leaves the wire, 120 packets of 9,216 bytes each followed by 60 of 150 bytes
     - 0
     - 0 at the default and small builds (7,320 and 7,016 returns of whole packets)
     - ``make tb-mac_jumbo_short``
   * - Worst lag from fluid GPS across weight, rate and threshold commits
     - 18,432 bytes
     - 5,294 bytes
     - ``make tb-uc5_reconfig``
   * - Drop counter reads matching the drop event FIFO rule, and the decision slots behind commit pauses
     - all
     - 32 of 32, 30 of 30
     - ``make tb-drops``
   * - Wait of a drop event behind a full drop event FIFO, with counter reads beside it
     - 65 + r cycles at most, where r is the read slots in the wait
     - 64 cycles and 6 read slots, with 63 events ahead
     - ``make unit-csr``
   * - Admission decisions matching the model, alpha 1/8 to 8 on seven slices at once with a reservation and flow caps on a full buffer
     - all
     - all (7,197 BUFFER and 287 FLOW_CAP drops in 15,294 packets, 0 scoreboard errors)
     - ``make tb-admit_alpha``
   * - FREE_CELLS on a stalled full buffer
     - NUM_CELLS − 16 − cells held
     - exact in both rounds (346 with 7,830 cells held, 413 with 7,763)
     - ``make tb-admit_alpha``
   * - Most bytes started by a peak-limited slice in a 65,536-cycle window against a flood
     - depth, refills over the window and 2,000 cycles of lead, and two maximum packets
     - 49,579 of 69,863 at 2 Gb/s, 109,768 of 133,185 at 5 Gb/s, 155,933 of 223,957 at 5 Gb/s with a 100,000-byte depth
     - ``make tb-peak_bound``
   * - APB accesses checked by the register model for pslverr and read data, over holes across the map and strobe merges
     - 0 errors
     - 6,312 accesses, 0 errors
     - ``make tb-reg_access``
   * - Cycles from an overflowing credit return to irq_o, and to the INT_STATUS bit
     - 2 and 1
     - 2 and 1 (3 and 2 before the credit overflow fix in gk_egress)
     - ``make tb-irq_credit``
   * - STATUS.INIT_DONE and INT_STATUS bit 13 read with setup cycles NUM_FLOWS and NUM_FLOWS + 1, and the first cycle with s_axis_tready_o high, after four resets
     - 0, then 1, and cycle NUM_FLOWS + 2
     - 0, then 1, and cycle 16,386
     - ``make tb-init_status``
   * - Admission decisions matching the model when a cap write lowers a flow's cap below its occupancy in a stream of requests on the flow
     - all
     - all (9 flows, 13 or 14 of 40 packets admitted, 0 scoreboard errors)
     - ``make tb-cap_timing``
   * - Packets of lower classes sent ahead of a class 0 or class 1 packet of the same slice, queued behind the fetched heads of classes 2 to 7 on a stalled link
     - 10 at most
     - 10 at worst, for class 0 and for class 1 on both slices
     - ``make tb-class_priority``
   * - Bytes started by a class 0 (slice 3) and a class 1 (slice 4) capped at 10 Gb/s and offered 20 Gb/s, in 20,000 cycles
     - within the bucket and its refills plus one maximum packet at every first beat, and at least the refills less the fetched heads (46,275 to 80,982)
     - 72,000 and 72,000, 0 first beats over
     - ``make tb-class_priority``
   * - Cycles from the tick edge of the Hole timeout rule to the TIMEOUT_SKIP event, with a TICK_FACTOR commit in the last cycle of a timer period and in the cycle before
     - at most 11 with no wheel entry ahead
     - 4 and 4
     - ``make tb-tick_start``
   * - Held packets that start outside their timeout window when 320 contexts fall due in one tick and 6 more in each of the next three ticks
     - 0
     - 0 of 338, the last packet of each batch 673, 429, 185 and 45 cycles after its edge
     - ``make tb-timer_drain``
   * - Packets that leave with a slice other than their own, after joining a flow bound to another slice 0, 1 and 2 cycles behind its packet
     - 0, with TX_BYTES, TX_PKTS and the admission of a later burst counted on each packet's own slice
     - 0, TX_BYTES 600 and TX_PKTS 3 on both slices, 8 of 9 burst packets admitted on each
     - ``make tb-slice_join``
   * - Widest gap between packet starts after one return of 255 units to 64 one-beat packets held for credit
     - 2 cycles
     - 2 cycles, 64 of 64 packets out (56 of 56 on one flow)
     - ``make tb-egress_head``, ``make tb-egress_head_flow``
   * - Packet outcomes and drop counters that differ from the model with commits every 5 to 60 cycles under overload
     - 0
     - 0, across 1,645 commits and 42 requests that meet a release after a late decision slot
     - ``make tb-commit_release``
   * - Packet outcomes and DUPLICATE and LATE counters that differ from the model at the edges of the reorder window: the sequence wrap at each of 65 window places, arrivals 63, 64 and 65 ahead, jumps up to 32,767 ahead and 32,768 ahead, duplicates and late numbers at both ends, holes skipped by the hole timeout, and the held-cell cap reached at the window end
     - 0
     - 0 at the small build for seeds 1 to 3 and at the mid build for seed 1 (10,906 packets at mid seed 1, every one of them aimed at an outcome that the model confirms)
     - ``make tb-reorder_wrap_positions``, ``make tb-reorder_ahead_63_65``, ``make tb-reorder_dup_late_ends``, ``make tb-reorder_timeout_runs``, ``make tb-reorder_cap_edge``, each with ``BUILD=small`` and ``BUILD=mid``
   * - Worst lag from fluid GPS with a MAC that returns each packet's units as it leaves the wire
     - 18,432 bytes
     - 20,515 bytes (``tb-gps_mix8``, known issue), 19,766 bytes (``tb-gps_switch4``, known issue) and 18,285 bytes (``tb-gps_light63``), and at the small build 22,016 bytes (``tb-gps_mix8``, known issue) and 17,668 bytes (``tb-gps_switch4``)
     - ``make tb-gps_mix8``, ``make tb-gps_switch4``, ``make tb-gps_light63``

The top-level figures are at seed 1 and the default build unless a row names another seed or build.
They were measured in the following runs.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Rows
     - Run
   * - The scheduler tests ``tb-uc2_guarantee``, ``tb-guarantee_fit_2``, ``tb-guarantee_fit_8``,
       ``tb-guarantee_full_2``, ``tb-guarantee_full_8``, ``tb-uc5_reconfig`` and
       ``tb-uc5_commit_spacing``
     - The CI run of ``.ci/run`` on commit ffa0eaa, the revised Selection rules
   * - ``tb-uc3_share`` at the default build
     - ``make tb-uc3_share BUILD=default TB_JOBS=1 VJOBS=1`` at seed 1, on the RTL of commit
       e277b5d
   * - ``tb-uc3_share`` at the small build and ``tb-weight_join``
     - ``make tb-uc3_share BUILD=small`` at seed 1 and ``make tb-weight_join BUILD=<build>`` at
       seeds 1 to 3, on the RTL of commit c4879b5, which counts decided work cell by cell
   * - ``tb-corner_weight_drop``, ``tb-weight_rejoin``, ``tb-peak_bound`` and ``tb-reg_access``,
       and the seeds and builds other than seed 1 at the default build
     - ``make tb-<test>`` and ``TB_SEED`` on the same rules, before a raised winner was let take
       part in the next decision. The CI run shows that this change leaves every figure of the
       row above as it was.
   * - The two 100,000-packet runs of ``make tb-long`` (``tb-uc1_imix`` and ``tb-uc1_dup``), which
       are outside CI
     - The RTL of commit ffa0eaa
   * - The decision rate
     - The unit testbench at the small, mid and default builds, on the RTL of commit ffa0eaa
   * - ``tb-admit_alpha``, ``tb-irq_credit``, ``tb-init_status`` and ``tb-cap_timing``
     - ``make tb-<test>`` at seed 1, earlier than the runs above
   * - ``tb-class_priority`` and ``tb-tick_start``
     - Commit f3dfdaf at seeds 1 to 3, where both tests pass with the same figures at the small,
       mid and default builds
   * - ``tb-cost_order``, ``tb-mac_jumbo_short``, the 78-byte overload rows of
       ``tb-uc5_commit_spacing`` and the unit case single_slice_costs
     - ``make tb-<test> BUILD=<build>`` and ``make unit-sched BUILD=<build>`` at seed 1, on the RTL
       of commit 0c93a4e. The same run of ``tb-uc5_commit_spacing`` gave the figures of its other
       rows again.
   * - ``tb-timer_drain``, ``tb-slice_join``, ``tb-egress_head``, ``tb-egress_head_flow``,
       ``tb-commit_release`` and the three ``tb-gps`` tests, and the ``tb-guarantee_y4`` and
       ``tb-weight_random16`` figures of the known issues
     - ``make tb-test`` at seed 1 on the RTL of commit 31211ff
   * - Every other row
     - The CI run of commit c5e3a26

Only the runs on commits 0c93a4e, 31211ff and c4879b5 and the default-build run of
``tb-uc3_share`` were made on RTL with the hold of S at a weight switch (review finding W4), which
changes the decisions after a commit that changes a weight, as in ``tb-uc5_reconfig``. Every other
run in this table predates it.

The CI run of commit 09791b4, on the RTL with the hold, passed every top-level test in this table
that CI runs, apart from the listed known failures. Its figures were not compared with the table
row by row, and the tests outside CI were not repeated. ``make tb-timer_rearm BUILD=mid`` (review
finding X2, run at the mid build only) passed on commit c06bfa5, whose run log kept no figures. On
commit b1b03b1, with the fix of X2 and before the registered stream open mark, context C's timer
event came 664 cycles into its tick against the bound of 715 (n = 88), and on commit 6195193,
before the fix, 1,154 cycles.

The order check of ``tb-cost_order`` sees only the ports. Both slices stay in the committed tier,
because their committed rates add up to more than the link carries and their buckets stay full, so
each decision must go to the smaller key D + committed cost of the head. The keys are not seen, so
the test keeps the range of key differences that all decisions so far allow, and a decision that
leaves the range empty is counted. It therefore checks committed costs only. Weight costs are
checked decision by decision in the unit case single_slice_costs, and at the top level only through
the fluid GPS bound of the other tests. The committed guarantee is not checked in this test, because
the rates lie outside the condition under which the specification gives it.

In ``tb-tick_start`` a timer period grid one cycle late or early moves the timeout by 256 cycles,
and a copy of the test with its own grid moved by one cycle either way fails. In
``tb-class_priority`` the stalled link stops taking decisions at 19 to 25 packets of 50 to 57 cells,
below the limit of 72 cells. The lower bound of its cap check allows 2,000 cycles of lag, which is a
margin of the test and not a figure of the specification.

Decided-work limit
~~~~~~~~~~~~~~~~~~

The figures below were measured on the RTL that counts decided work cell by cell with a limit of
32 cells (see Decided work in the interface specification), at seed 1 unless a row names seeds.

.. list-table::
   :header-rows: 1
   :widths: 35 20 30 15

   * - Figure
     - Target
     - Measured
     - Make target
   * - Idle egress beats while credits allow, 78-byte packets at 120% of line rate, 100,000 packets
     - 0
     - 0 at the default and small builds
     - ``make tb-uc1_78``
   * - Cycles per dequeue while credits allow, same run
     - 2
     - 2.000 at the default and small builds
     - ``make tb-uc1_78``
   * - Idle egress beats while credits allow, 1,500-byte then 150-byte packets
     - 0
     - 0 at the default and small builds
     - ``make tb-long_short``
   * - Idle egress beats while credits allow, 100,000 packets of 78 to 1,518 bytes
     - 0
     - 0
     - ``make tb-uc1_imix``
   * - Idle egress beats while credits allow, 100,000 packets of 78 to 1,518 bytes with sequenced
       packets, duplicates and late numbers
     - 0
     - 0
     - ``make tb-uc1_dup``
   * - Worst lag from fluid GPS when a weight-4,095 slice joins a lone weight-1 slice of
       9,216-byte packets, first and second join
     - 18,432 bytes
     - 12,654 and 12,254, 12,786 and 12,399, 16,796 and 8,982 bytes at seeds 1, 2 and 3 (default
       build). 15,141 and 14,763, 18,404 and 18,036, 16,350 and 8,813 bytes at seeds 1, 2 and 3
       (small build)
     - ``make tb-weight_join``
   * - Worst lag from fluid GPS in the three phases of uc3_share at the small build
     - 18,432 bytes
     - 19,372 (known issue), 14,352 and 18,032 bytes
     - ``make tb-uc3_share BUILD=small``
   * - Cell reports of the egress, one per cell in the cycle after its last beat
     - every cell
     - every cell, 7 cases
     - ``make unit-egress``
   * - Scheduler decisions per cycle
     - 0.5
     - 0.500 at the small and mid builds
     - ``make unit-sched``

Every figure of this table was measured on the RTL of commit c4879b5, which introduced the count,
and has not been rerun on the present RTL. ``tb-backpressure`` and ``tb-credit_single`` pass at the
default build, but neither test counts idle beats, so they show no idle-beat figure. The default
build of ``make unit-sched`` was started on that RTL and did not finish before the runs had to stop,
so it has no figure here. ``make elab`` passed at the small and mid builds. At the default build
Yosys was stopped by the machine's out-of-memory killer at 3.3 GB while a layout held most of the
memory, so that build has no elaboration result. ``tb-uc3_share`` at the default build, which did
not finish on that RTL, passes on the RTL of commit e277b5d (see the table of runs above). The run
with a MAC that returns each packet's units when the packet leaves the wire (review case Y3) has not
been run on that RTL.

Synthesis
---------

``make synth`` synthesizes every unit on its own at the default build and times it at the WC
corner before placement, one unit after another, and ``make synth UNIT=<unit>`` runs one unit. Each
run is Yosys and OpenROAD on ASAP7 at 400 MHz (2,500 ps), timing data pins. RAM arrays over 4,096
bits are tiled from the PDK's macros by the RAM wrappers, as in the layout, so the macro timing is
part of every figure. Any memory that Yosys infers above 4,096 bits would be mocked as one row, and
the table gives the bits of such memories (none in these runs). Unit ports take the budgets of the
design notes (section Port constraints), in which the two parts of a path between units add up to
the cycle less the setup uncertainty, and the chip ports take 750 ps.

Before timing, every loaded input port except the clock gets one buffer (``buffer_ports -inputs``,
as in the layout's global placement). Nets over the library's capacitance or slew limits are then
buffered with ``repair_design -pre_placement``, because an address or data net of a tiled RAM
drives many macros and is far outside the library's range unbuffered. Neither step restructures the
logic. Both use the platform's list of barred cells, as the layout does. The timing step then
counts the nets still over a slew or capacitance limit, and the unit fails if there is one, because
slack computed outside the library's range is not a reliable figure. A unit also fails on negative
setup slack or when the flow stops. ``make synth-timing UNIT=<unit>`` repeats the timing step alone
on the last netlist.

gk_tm holds no logic beyond the unit instances and is not synthesized whole, because at the default
build it is far beyond what the flow finishes in this machine's memory. gk_qmgr, gk_reorder and
gk_ingress map with ABC's area script, because flat runs with the speed script spent 45 to 80
minutes in ABC, and gk_reorder and gk_sched keep their hierarchy, so that ABC maps one module at a
time and no logic is optimized across a module boundary. These are the unit defaults of
``syn/syn.mk``.

Every row below was run with ``SYN_CORES=2``, one or two runs at a time beside a layout. Run time is
the wall time of ``make synth`` and peak memory the largest resident set of one process, both from
``/usr/bin/time -v``. Every run buffered the input ports and passed the slew and capacitance check.
Cells include the RAM macros.

.. list-table::
   :header-rows: 1

   * - Unit
     - Commit
     - Cells
     - Flops
     - Buffers added (on ports)
     - Worst setup slack
     - Worst path
     - Register to register
     - Run time, peak memory
   * - gk_ingress
     - 24e50ec
     - 43,603
     - 8,559
     - 6,056 (673)
     - +314.3 ps (13 levels)
     - ``splice_wr_q`` to ``splice_valid_o``
     - +924.0 ps
     - 2.6 min, 0.53 GB
   * - gk_admit
     - 24e50ec
     - 68,871
     - 4,586
     - 13,386 (2,180)
     - +151.8 ps (4 levels)
     - ``commit_i`` to ``adm_req_ready_o``
     - +930.9 ps
     - 6.9 min, 0.77 GB
   * - gk_bufmgr
     - 24e50ec
     - 14,084
     - 2,711
     - 9,734 (1,194)
     - +69.8 ps (16 levels)
     - ``fifo_count_q`` to ``free_cells_o``
     - +885.8 ps
     - 2.6 min, 0.44 GB
   * - gk_reorder
     - db06f63
     - 162,455
     - 14,953
     - 25,648 (98)
     - +187.9 ps (16 levels)
     - ``splice_rd_q`` to ``splice_o``
     - +485.0 ps
     - 5.9 min, 1.20 GB
   * - gk_rtimer
     - 24e50ec
     - 16,983
     - 2,712
     - 2,098 (26)
     - +398.1 ps (10 levels)
     - ``now_tick_o`` register to ``now_tick_o``
     - +1,608.4 ps
     - 2.5 min, 0.41 GB
   * - gk_qmgr
     - 24e50ec
     - 121,858
     - 15,941
     - 27,658 (106)
     - +113.4 ps (25 levels)
     - A read row register of the packet information RAM to ``deq_rsp_o``
     - +1,068.6 ps
     - 11.6 min, 1.49 GB
   * - gk_sched
     - none
     - none
     - none
     - none
     - none
     - none
     - none
     - No figure (known issue)
   * - gk_shaper
     - none
     - none
     - none
     - none
     - none
     - none
     - none
     - Not run in this release (known issue)
   * - gk_egress
     - 24e50ec
     - 27,480
     - 4,207
     - 4,422 (1,116)
     - +188.3 ps (9 levels)
     - ``wr_slot_i`` to ``buf_rd_valid_o``
     - +1,519.5 ps
     - 1.6 min, 0.47 GB
   * - gk_csr
     - 24e50ec
     - 195,800
     - 48,219
     - 25,930 (155)
     - +368.7 ps (17 levels)
     - ``pstrb_i`` to ``pslverr_o``
     - +1,348.0 ps
     - 8.7 min, 1.70 GB

The shadow and the active configuration sets of gk_csr take most of its flip-flops, because the
one-cycle commit and the parallel reads of the units need both. gk_egress is mostly its 512-bit
data path. Most macros of gk_reorder hold the context rows.

gk_sched has no default-build figure on its present RTL. Its last netlist, on commit bd95803 before
the switch scale, was 1,688,758 cells with 92,982 flip-flops (``make synth UNIT=gk_sched
BUILD=default SYN_HIERARCHICAL=1``, 10 minutes of Yosys), and its timing step was stopped after 32
minutes at about 12.7 GB, before a report. The only timed netlist, gk_sched with gk_shaper on commit
6e88411, missed 400 MHz by 573.4 ps from ``commit_i``, which is now registered inside the unit. The
switch scale of F now sits in one unit per group of eight slices instead of in every leaf, which a
coarse Yosys count (run by hand, generic gates) puts at about 240,000 gates fewer at the default
build, with the flip-flops unchanged at about 96,700 bits against the plan's budget of 85,000. A
default-build run needs about 13 GB for its timing step, which this machine cannot give beside a
layout, and was not made in this release. gk_shaper was not synthesized at the default build either.
At the small build it is 47,802 cells with +455.6 ps (``make synth UNIT=gk_shaper BUILD=small
SYN_ABC_AREA=1``), and a coarse Yosys count puts it at about 185,000 generic gates at the default
build. The gk_reorder row was run with gk_reorder in the RTL of this tree, which no longer copies the
context row into its decision stage. The RTL of every other row is that of this tree.

Port budgets
~~~~~~~~~~~~

Every unit but gk_sched was synthesized again at the small build on commit 6761157, with the port
budgets and the 50 ps hold uncertainty of syn/constraints.sdc, one or two runs at a time with
``SYN_CORES=2``. The make target of each row is ``make synth UNIT=<unit> BUILD=small
SYN_ABC_AREA=1``, with ``SYN_HIERARCHICAL=1`` added for gk_reorder. Every run passed the slew and
capacitance check with no net over a limit and has no failing endpoint, so at the small build and
before placement every path between two of these units fits the cycle. The paths into and out of gk_sched are not covered,
because gk_sched was not run on these budgets. The gk_rtimer and gk_ingress rows were run again on
commit ef263b7, with the queue of due lists, the falling-edge row staging and the registered stream
open mark. gk_egress (its info FIFO) and gk_reorder (the hole timer inside it) have changed since
commit 6761157 and were not run again at the small build.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - Worst setup slack
     - Worst path
     - Logic levels
     - Register to register
   * - gk_admit
     - 17,074
     - 1,512
     - +154.0 ps
     - ``commit_i`` to ``adm_req_ready_o``
     - 4
     - +1,150.4 ps
   * - gk_bufmgr
     - 6,733
     - 2,374
     - +216.7 ps
     - ``eg_splice_valid_i`` to ``eg_splice_ready_o``
     - 16
     - +936.8 ps
   * - gk_qmgr
     - 13,694
     - 1,854
     - +355.3 ps
     - The ``enq_note_o`` register to ``enq_note_o``
     - 11
     - +1,489.5 ps
   * - gk_egress
     - 48,805
     - 8,054
     - +196.5 ps
     - The descriptor FIFO read pointer to ``buf_rd_row_o`` (half class)
     - 18
     - +1,629.6 ps
   * - gk_csr
     - 37,862
     - 8,358
     - +156.3 ps
     - ``credit_overflow_i`` to the overflow counter
     - 16
     - +1,548.4 ps
   * - gk_reorder with gk_rtimer
     - 147,867
     - 15,225
     - +214.3 ps
     - The splice FIFO read register to ``splice_o``
     - 15
     - +786.7 ps
   * - gk_rtimer (commit ef263b7)
     - 7,990
     - 1,323
     - +492.1 ps
     - The ``due_ctx_o`` register to ``due_ctx_o``
     - 7
     - +1,686.3 ps
   * - gk_ingress (commit ef263b7)
     - 38,911
     - 7,681
     - +302.0 ps
     - The ``splice_rd_q`` register to ``splice_o``
     - 13
     - +924.0 ps
   * - gk_shaper
     - 53,991
     - 1,128
     - +446.9 ps
     - ``tier_cfg_i`` to ``tier_o``
     - 9
     - +1,491.9 ps

The budget classes were chosen from the same netlists timed by hand with OpenROAD, port by port,
with the earlier 750 ps on every port (not a make target). Registered outputs took 100 to 600 ps
(586 ps from the splice FIFO of gk_reorder), the deepest path from an input to a flip-flop about 800 ps, and the deepest logic
between an input and an output 483 ps, from ``eg_splice_valid_i`` to ``eg_splice_ready_o`` of
gk_bufmgr. The outputs formed from inputs were found in the RTL with Yosys (``select`` of each
output's input cone up to the flip-flops, run by hand), and every such output has a later class
than its inputs. Both ends of every net between units in gk_tm take the same class, which was
checked against the instance connections of gk_tm by a script run by hand.

Scheduler head FIFO front
~~~~~~~~~~~~~~~~~~~~~~~~~

The costs of the head FIFO front sit in fixed places that shift on a pop (see the design notes,
section Head FIFO storage), and ``commit_i`` is registered in the recompute sweep. Yosys's coarse
count of gk_sched alone at the small build (``read_slang; proc; flatten; opt; memory -nomap;
wreduce; alumacc; stat -width``, run by hand) gives the wide multiplexers below.

.. list-table::
   :header-rows: 1

   * - RTL
     - 146-bit multiplexers
     - 73-bit multiplexers
     - Cells
     - Flip-flop bits
   * - Before (commit 0c93a4e)
     - 289
     - 1,024
     - 8,513
     - 13,080
   * - Fixed places (commit 3562c10)
     - 64
     - 144
     - 7,298
     - 13,163

Every front has one write port per place for each of refills, pushes, recompute writes and raised
costs, and the pop selects only between neighbouring places. The fronts still form a write into
each place from a push and from a refill apart, because both can land in one cycle. One lane shared
by both would delay a push by a cycle whenever a refill lands, which moves decisions. The flip-flops
are not fewer, because every place keeps its costs under both sets.

The decisions are unchanged. The unit testbench was built from the tree before the change and from
this one and run with ``+trace`` (``make unit-sched BUILD=<build>`` with ``RUN_FLAGS`` adding
``+trace``, seed 1). Every decision line, with its cycle, winning slice, tier and V, is the same in
both runs, and so is every other line of the log, known issues and case results included. The only
differences are in the S and F printed for leaves that have no head packet or whose F is not ready,
which show random initial values.

.. list-table::
   :header-rows: 1

   * - Build
     - Commit
     - Decisions compared
     - Cases
   * - small
     - 3562c10
     - 158,956
     - 29 passed, 0 failed, 2 known issues
   * - mid
     - 3562c10
     - 158,397
     - 30 passed, 0 failed, 1 known issue

The default build was not compared. Its bench takes about two hours a run on this machine at its
present load, and neither run had finished. Commit ba27a11, after these runs, changes only the
source of slice 0's inverse weight on the recompute walk, which differs from the held set only in
the start cycle of a recompute begun by a commit in a switch cycle. Its runs had not finished either.


Layout
------

``make pnr`` lays out every unit in turn at the small build (8 slices, 1,024 flows, 64 contexts,
1,024 cells) with the stock OpenROAD flow on ASAP7 at 400 MHz, from one configuration
(syn/config.mk) and one constraints file (syn/constraints.sdc), to a routed design timed at the
slow (WC) and fast (BC) corners. ``make pnr UNIT=<unit>`` lays out one unit. After each unit
``syn/pnr_summary.py`` prints cells, macros, area, routed and unrouted nets, router DRC violations,
the setup and hold slack at each corner and the insertion delay of the clock tree, and fails on a
missing report or figure. A unit passes when every net is routed, the router leaves no DRC
violation, and setup and hold slack are positive at WC and BC. Every unit runs to its end, and
``make pnr`` fails if any unit fails. RAM arrays over 4,096 bits are tiled from the PDK's fakeram
(one-port) and fakeregfile (1R1W) macros by gk_ram_1rw and gk_ram_1r1w, and smaller arrays stay as
flip-flops. Every bench simulates the same tiling with the models in dv/macros, and ``make
unit-ram`` checks each tiling against a plain array.

gk_tm at the small build synthesizes to about 525,000 cells (524,942 on commit 3960dfa), 13 times
the 40,000 cells past which the requirements allow a layout unit by unit, so it is laid out unit by
unit. About 60,000 cells take 18 GB to route, and the machine has 24 GB, so a unit far above that
size cannot be routed here. gk_reorder is laid out without gk_rtimer, which is its own unit, and
the nets between them take the handshake budget on ``timer_due_pop_o``.

Unit ports are timed from core_clock at one of the unit's own flip-flops (``-reference_pin`` in
syn/constraints.sdc), because at the top level the neighbouring unit is clocked through the same
tree, so the port launch follows the tree at each corner. Each port keeps separate minimum and
maximum delays, the maximum from the budget class of its net and the minimum 50 ps on inputs and 0
on outputs (see Gakyid-TM design notes, section Port constraints). Setup and hold both take 50 ps
of clock uncertainty, and the file sets no timing exception. Hold repair may use the PDK's hold
buffers HB1xp67 to HB4xp67 in every unit but gk_admit (``PNR_HOLD_BUFFER_UNITS`` in syn/syn.mk),
and aims 20 ps past zero. gk_bufmgr is floorplanned at 70% utilization, gk_qmgr at 50% and the
other units at 40%.

Each row of the table below names the commit whose sources the run took. The RTL of
gk_ingress, gk_rtimer and gk_egress has not changed since their runs, and that of gk_admit and
gk_qmgr only by the falling-edge data option of gk_ram_1r1w (``FALLING_EDGE_DATA``), which neither
sets, so none of them was run again. The gk_shaper row is from its present RTL, and the RTL of gk_csr has not changed since its run.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Macros
     - Area (µm²)
     - Routed nets
     - Unrouted nets
     - Router DRC violations
     - WC setup slack
     - WC hold slack
     - BC setup slack
     - BC hold slack
     - Result
     - Make target
   * - gk_admit
     - 21,283
     - 8 fakeregfile_128x64
     - 4,652 on an 11,281 die
     - 21,695
     - 0
     - 0
     - +41.4 ps
     - +35.8 ps
     - +176.6 ps
     - +12.5 ps
     - Passes. 2,218 hold buffers. Detailed routing took 35 minutes, peak 6.7 GB
     - ``make pnr UNIT=gk_admit`` on commit 6761157
   * - gk_qmgr
     - 21,113
     - 32 fakeregfile_128x64
     - 11,296 on a 22,073 die
     - 22,224
     - 0
     - 0
     - +111.1 ps
     - +95.0 ps
     - +592.5 ps
     - +12.0 ps
     - Passes. 2,326 hold buffers after clock tree synthesis, and the routed netlist names HB1xp67 to HB4xp67 2,248 times. Detailed routing took 36 minutes, peak 7.9 GB
     - ``make pnr UNIT=gk_qmgr`` on commit ea7c0e8, going on from the clock tree results of commit 0d3c65a
   * - gk_ingress
     - 48,044
     - 24 fakeregfile_32x46
     - 9,153 on a 20,462 die
     - 49,343
     - 0
     - 0
     - +156.2 ps
     - +78.2 ps
     - +487.2 ps
     - +10.9 ps
     - Passes. 7,731 hold buffers after clock tree synthesis and 39 after global routing. Detailed routing took 43 minutes, peak 15.5 GB
     - ``make pnr UNIT=gk_ingress SYN_CORES=4`` on commit 00c2c0c
   * - gk_rtimer
     - 10,080
     - none
     - 1,323 on a 3,015 die
     - 10,033
     - 0
     - 0
     - +357.2 ps
     - +62.3 ps
     - +597.3 ps
     - +15.8 ps
     - Passes. 1,316 hold buffers after clock tree synthesis and none after global routing. Detailed routing took 8 minutes, peak 4.2 GB
     - ``make pnr UNIT=gk_rtimer SYN_CORES=4`` on commit 49c32e4
   * - gk_egress
     - 59,237
     - 16 fakeregfile_64x64
     - 11,480 on a 25,628 die
     - 60,970
     - 0
     - 0
     - +35.5 ps
     - +83.2 ps
     - +310.2 ps
     - +11.2 ps
     - Passes. 9,930 hold buffers after clock tree synthesis and 34 after global routing, most at the register file inputs, which come from rising-edge flip-flops. Detailed routing took 84 minutes, peak 18.8 GB
     - ``make pnr UNIT=gk_egress SYN_CORES=4`` on commit b709fb6 with the hold buffers allowed
   * - gk_shaper
     - 49,983
     - none
     - 5,064 on a 12,556 die
     - 51,394
     - 0
     - 0
     - +183.4 ps
     - +94.5 ps
     - +462.8 ps
     - +15.4 ps
     - Passes. 310 hold buffers after clock tree synthesis and none after global routing. Detailed routing took 41 minutes, peak 13.3 GB
     - ``make pnr UNIT=gk_shaper SYN_CORES=4`` on commit 80f110b
   * - gk_bufmgr
     - none
     - 27 fakeram7_2048x39, 8 fakeregfile_128x64
     - none
     - none
     - none
     - none
     - none
     - none
     - none
     - none
     - Not finished (known issue). At 70% utilization global routing passed with +0.05 ps of setup slack at WC after 1,778 hold buffers, and detailed routing was stopped halfway through its second pass, with 1,291 violations left, after about two hours at 9.5 GB, because it could not end within this release
     - ``make pnr UNIT=gk_bufmgr SYN_CORES=2`` on commit 24e50ec with the 70% floorplan
   * - gk_csr
     - 55,889
     - 1 fakeram7_256x32, 1 fakeregfile_128x64
     - 7,889 on a 15,940 die
     - 55,707
     - 0
     - 0
     - +165.1 ps
     - +58.7 ps
     - +606.0 ps
     - −4.5 ps
     - Fails on hold at BC (known issue). 9,416 hold buffers after clock tree synthesis and 63 after global routing. Detailed routing took 67 minutes, peak 15.6 GB
     - ``make pnr UNIT=gk_csr SYN_CORES=4`` on commit b709fb6 with the hold buffers allowed
   * - gk_reorder
     - 100,321 after synthesis
     - none
     - none
     - none
     - none
     - none
     - none
     - none
     - none
     - none
     - Not laid out, because it is far above the size that routes here (known issue)
     - ``make pnr-synth UNIT=gk_reorder`` on commit 91e8378
   * - gk_sched
     - 345,785 after synthesis
     - none
     - none
     - none
     - none
     - none
     - none
     - none
     - none
     - none
     - Not laid out, because it is far above the size that routes here (known issue)
     - ``make pnr-synth UNIT=gk_sched`` on commit b709fb6

gk_csr misses hold at BC by 4.5 ps, from the count of the drop FIFO to the read enable of the drop counter's
register file (fakeregfile_128x64), whose clock arrives at 186 ps against 159 ps at the launching
flip-flop. Hold repair had left that pin 20 ps past zero after global routing. A second run that
aimed hold repair 40 ps past zero stopped in clock tree synthesis at the flow's buffer limit (9,637
hold buffers), because about 7,900 endpoints of gk_csr need hold repair, most of them copies from
the shadow to the active configuration registers with no logic between. Launching the counter
register file inputs, enables included, on the falling edge would remove the cause at those pins,
but at the default build the paths from ``psel_i`` to those launch registers then missed half a
cycle by 98.7 ps (``make synth UNIT=gk_csr BUILD=default``), so that change is not in this tree.

gk_bufmgr was floorplanned at 40%, 60% and 70% utilization on its present RTL. At 40% global routing
left −28.2 ps of setup on the reset recovery path to ``init_done_o``, whose clock tree spans the
489 µm die, and at 60% −3.3 ps on the falling-edge address of the packet buffer to its farthest
macro. At 70% global routing met timing, and its detailed routing did not finish within this
release.

gk_reorder and gk_sched are far above the about 60,000 cells that route here. gk_reorder no longer
copies the context row and its sums into the decision stage and forms its advance masks from
window ranges, which took it from 129,285 to 100,321 cells at the small build. Most of the rest are
its flip-flop FIFOs (input, drop and splice, about 5,600 bits) and the handle copies of the decision
stage and the release queue. gk_sched was 345,785 cells at the small build before its switch scale
of F moved from the 64 leaves to one shared unit per group, and has not been synthesized for the
layout since. Its leaves (about 13,000 generic gates each after that change, mostly 40-bit compares
and adds) and head FIFO fronts (505 flip-flops each) are the bulk, and the plan's budget of 60,000
cells needs a change of the rules or of the storage scheme.

Gate-level checks
-----------------

The gate-level checks (``make gate``) run on a synthesized gk_tm netlist, because no routed netlist
of gk_tm exists. Every check below was made on the netlist of commit 32b4048, and the present RTL
has no gate-level result. Its RAM wrappers now launch macro inputs from falling-edge flip-flops,
which synthesis maps to DFFLQx4, and dv/gate has no model of that cell, so the flat gates copy of a
present netlist cannot be built until one is added. ``make pnr-synth UNIT=gk_tm SYN_HIERARCHICAL=1``
on commit 32b4048 wrote a hierarchical netlist of 797,940 cells, among them 58,931 flip-flops and
159 macros, on 206,167 µm², in 255 modules, in 14 minutes of Yosys at a peak of 2.4 GiB. ABC maps
each module of it on its own, so no logic is optimized across module boundaries. A flat synthesis of
gk_tm was tried on an older commit, and the kernel killed ABC after 24 minutes at 12.3 GB, with
Yosys holding 3.0 GB beside it, when the shared machine ran out of memory. The hierarchical netlist
marks every module keep_hierarchy, which ``make gate-flat`` clears before it flattens.

Verilator does not build the netlist as the flow writes it. Its inlining of cell instances grows
much faster than the instance count. Converting the first 20,000 and the first 80,000 cells of the
gk_tm small netlist (no C++ compile) spent 3.5 s and 124 s in inlining, of 57 s and 215 s in all,
and a build of the whole netlist of 524,942 cells was stopped after 60 minutes in the front end.
``make gate-test`` therefore runs on a flat copy that Yosys writes (``make gate-flat``):

1. The timing blocks and UDP tables are stripped from the PDK's Verilog models of the logic
   cells. The gate primitives that give each cell its function are kept as they are.
2. Every logic cell instance is replaced by the gates of its model (``flatten``), and unused nets
   are removed (``opt_clean -purge``). This copy keeps the PDK flip-flops as instances and is
   written out for the Icarus reset check.
3. Every flip-flop instance is then replaced by its model in dv/gate, the models that the
   Verilator bench used before. The RAM macros stay instances and run on the models in
   dv/macros.

Each of the 255 modules is flattened in its own Yosys run, which took 5 minutes and at most
1.1 GiB per run on the netlist of commit 32b4048, where one run over the whole netlist needed more
than 15.4 GB. No logic is optimized or remapped. The logic-only copy contains 735,918 AND, 482,840
OR and 981,250 NOT gates beside the 58,931 PDK flip-flops and the 159 RAM macros. The gates copy
replaces the flip-flops by their models, which brings the NOT gates to 1,020,058 and adds 116,424
MUX gates, 2.41 million gates in all, about 1.32 million of them in gk_sched. A copy that kept the
flip-flops as instances was tried first, and Verilator had not left its front end after 13 minutes
(5.4 GB), so it was stopped. The C++ of the flat copy is compiled at -O0, because gcc at -O1 had not
finished either half of the model after 4 minutes.

In the gk_tm netlist of commit 181dfb5 every DFFASRHQNx1 instance has RESETN or SETN tied high
(SETN on 37,333 and RESETN on 322), so the flip-flop model's reset priority is never exercised
against the liberty cell, whose output is low when both are asserted. The ties were counted by a
script run by hand over the tie cells of each module, not by a make target, and the netlists of
commit 32b4048 were not counted.

The flattening is checked in three ways. ``make gate-cells`` proves each of the 169 stripped models
equal to the function of its cell in the PDK's liberty files (Yosys ``equiv_simple``). The
logic-only copy runs the Icarus reset check beside the original netlist. The ``regress`` test
compares the flat copy against the reference model. The whole flat copy has not been proved
equivalent to the original netlist as one design, because that needs both flattened in one Yosys
run, about twice the 7 GB that one flattening of the older netlist takes.

.. list-table::
   :header-rows: 1

   * - Check
     - Netlist
     - Result
     - Make target
   * - Liberty functions of the logic cell models
     - ASAP7 RVT TT models and liberty files of the flow
     - Passes, 169 of 169 models proved equal in about 2 s
     - ``make gate-cells``
   * - Reset from unknown state in Icarus, with 16 cycles in reset and then 2,000 cycles, and with tvalid, tready, pready, pslverr, irq and the egress credit counter checked every cycle
     - gk_tm small, logic-only flat copy of the hierarchical 1_2_yosys.v of ``make pnr-synth UNIT=gk_tm SYN_HIERARCHICAL=1`` on commit 32b4048
     - Passes, with every checked output and all 16 credit counter bits known from the last reset cycle on (0 errors), in 13 minutes including the 2-minute Icarus build, at most 7.6 GiB in the build
     - ``make gate-reset-flat GATE_NETLIST=<file>``
   * - Same, on the hierarchical netlist itself
     - Same netlist, not flattened
     - Passes with the same result (0 errors), in 13 minutes and at most 8.9 GiB in the Icarus build
     - ``make gate-reset GATE_NETLIST=<file>``
   * - The ``jumbo`` top-level test in Verilator, seed 1
     - Flat gates copy of the same netlist, every unit at gate level
     - Passes with 15 packets in, 12 out, 3 dropped as the model decided, 0 scoreboard errors, and the egress capture is byte for byte that of an RTL run of the same test and seed. The whole target took 19 minutes and at most 12.8 GiB (Verilator's conversion 785 s, the C++ compile 3 minutes on 2 jobs and the test 167 s for 44,401 cycles)
     - ``make gate-test GATE_TEST=jumbo GATE_NETLIST=<file>``
   * - The ``regress`` top-level test in Verilator, seed 1
     - Same binary as the row above
     - Passes with 2,175 packets in, 2,063 out, 112 dropped as the model decided, 0 scoreboard errors, and the egress capture is byte for byte that of an RTL run. The test took 676 s for 187,981 cycles. It was run by dv/scripts/run_tests.py on the binary of the row above, not by its own make target, which converts the netlist again
     - ``make gate-test GATE_NETLIST=<file>`` runs the same test after its own conversion

Formal
------

``make formal`` runs the proofs side by side. Each is described in Formal proofs
(formal/README.rst). Both invariant checkers are also bound into every top-level test as concurrent
assertions. The run times come from one ``make -j2 formal`` of 1,215 s at a load average of 12 to 23
on the shared machine, above the 15-minute aim for CI.

.. list-table::
   :header-rows: 1

   * - Property
     - Harness and sizes
     - Engine, mode and result
     - Run time
     - Make target
   * - Free, held and queued cells add up to NUM_CELLS
     - gk_bufmgr, gk_reorder and gk_qmgr at 8 cells, 4 flows, 2 contexts, a 4-number window
     - smtbmc bitwuzla, bmc of 23 steps, passes. Covers reach a full buffer (step 19), a sequence wrap (17) and a window advance (19)
     - 837 s
     - ``make formal``
   * - Each context releases every number at most once, in serial order
     - gk_reorder with its pipeline, forwarding and release queue at 2 contexts, 8 cells, a 4-number window
     - smtbmc bitwuzla, bmc of 18 steps, passes. Covers reach every cell inside the unit (12), a wrap (17) and a window advance (17)
     - 84 s
     - ``make formal``
   * - The release queue lets every job entry out once, in the order of the jobs
     - gk_reorder_relq with a reference queue at 8 cells, a 4-number window, its banks in two words of two handles and a tail copy
     - smtbmc bitwuzla, k-induction of depth 4, passes (unbounded). Covers reach a full queue (4), a read from the tail copy (6) and a job leaving a full queue (8)
     - 272 s
     - ``make formal``
   * - The decision stage writes each context's release jobs in serial order
     - gk_reorder with its input FIFO, pipeline and forwarding at 2 contexts, 8 cells, a 4-number window
     - smtbmc bitwuzla, k-induction of depth 2, undecided (no pass)
     - stopped after 50 min
     - ``make formal-long``
   * - Classification keeps slot E free and releases only held numbers
     - gk_reorder's scan and decision logic on one row, small build, 64-number window
     - smtbmc bitwuzla, bmc of 8 steps, passes
     - 1,084 s
     - ``make formal``
   * - Buffer manager forwarding, handshakes, cell count and single allocation
     - gk_bufmgr at 8 cells
     - abc pdr proves forwarding and handshakes (unbounded), abc bmc3 the cell count and allocation to 17 steps, passes
     - 178 s
     - ``make formal``

The Murphi models (``make model``) pass at 2 contexts, 3-bit sequence numbers and a 2-slot window.

Coverage
--------

``make coverage`` measures the RTL's lines and branches and the cover points of dv/cover over every
unit testbench and the top-level suite, all built at the small build (8 slices, 1,024 flows, 64
contexts, 1,024 cells), because the top-level bench at the default build did not finish compiling
with coverage in 25 minutes. The benches are built and run by one make, which starts the top-level
bench first because it is the longest build, and then the longest top-level tests. Called alone it
runs 4 jobs, and under ``.ci/run`` it shares the job slots of the CI's make. The data of a test that
fails its own checks is left out. Eleven top-level tests are not run at the small build, because
uc2_guarantee and the five guarantee_full and guarantee_fit tests write slices beyond the eighth,
uc4_reorder sends on contexts beyond the 64th, uc3_share fails its fluid GPS checks there (a listed
known issue), as does weight_raise, which CI runs at the default build only, weight_random16 needs
16 slices and gps_light63 needs 64. uc5_commit_spacing and uc5_reconfig run and are merged.
dv/coverage.mk gives the reason for each.

The rule fails when a unit is below 90% of lines or of branches, or when a cover point is never hit.
The cover points are every drop reason, the five corner cases of the requirements, each of the six
transitions between the committed, excess and blocked tiers, a sequence wrap, single-unit credit
returns, the queue manager's hazards, and four points of the scheduler's V update (a change of the
excess set between decisions, V taken up to min S, a link cost limited by the weight cost and an
update without a decision). Verilator's covergroups report no figure of their own, so the report
reads every bin from the coverage data file. The blocked tier is reached by the scheduler unit
testbench's peak_limited case, where three slices offer more than their peak rates, one without a
committed rate, one committed below its peak and one at it. Only the code between ```ifndef
SYNTHESIS`` and its ```else`` or ```endif`` is excluded (106 points in the CI run of commit 09791b4, all simulation checkers), and
dv/coverage/exclusions.txt lists no other exclusion.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
     - Make target
   * - Line coverage of the RTL over the unit testbenches and the top-level tests at the small build, CI run on commit 907d12a
     - 90% per unit
     - 99.1% overall (2,939 of 2,965), lowest unit gk_sched at 97.8%
     - ``make coverage``
   * - Branch coverage, same runs
     - 90% per unit
     - 99.2% overall (1,056 of 1,064), lowest units gk_sched and gk_reorder at 98.5%
     - ``make coverage``
   * - Cover points hit, same runs
     - all
     - 36 of 36
     - ``make coverage``

Mutants
-------

The mutant table (dv/mutants/mutants.tsv) holds 33 deliberate test bugs, of which 30 count.
``make mutants`` applies each row to a copy of the tree and runs the row's unit testbench at the
small build, alongside an unmutated run of every bench. The rows of a unit start once its unmutated
bench is built, and the benches with the most rows are built first. A row's line is found by its
text in the files of its unit, so a line that moved, also to another file, is followed. Where the
text occurs more than once, the occurrence is taken whose six lines above and below best match those
around the drawn line at the commit that added the row. Row 1's line was rewritten when the reorder
scan stopped reading its own output, and the row was moved to the rewritten line with the same
fault. A row leaves the table only when it does not build or its text is gone, and its waiver
leaves with it. The runner reports such a row as gone, never as killed.

The lines of rows 8, 9 and 25 in gk_ingress are gone, because the ingress no longer has the
stalled_q register and its finish_due assignment gained a term. ``python3 dv/mutants/draw.py --add``
drew rows 31 to 33 in their place, two in control logic and one in data logic, the same kinds as
the gone rows. They were committed before any run.

.. list-table::
   :header-rows: 1

   * - Row
     - File
     - Old text
     - New text
     - Test
   * - 31
     - rtl/reorder/gk_reorder.sv
     - ``issue_op.valid = 1'b1;`` (timer branch)
     - ``issue_op.valid = 1'b0;``
     - ``unit-reorder``
   * - 32
     - rtl/qmgr/gk_qmgr.sv
     - ``if (next_wr_en && (next_wr_addr == row_flow_q)) begin``
     - ``if (next_wr_en && (next_wr_addr != row_flow_q)) begin``
     - ``unit-qmgr``
   * - 33
     - rtl/ingress/gk_ingress_write.sv
     - ``link_wr_valid_o <= cache_take && (row_count_q != '0);``
     - ``link_wr_valid_o <= cache_take && (row_count_q == '0);``
     - ``unit-ingress``

At most two rows are waived (dv/mutants/waivers.tsv). A waiver that names an eqy proof holds only
while that proof, rerun by ``make mutants``, passes. Row 28 is the only waiver and names no proof,
so it rests on its written reason.

Every row was run on commit 5f15199 at the small build in two runs of the CI target, which together
cover all eight units. ``make mutants`` was not run as one command on that commit.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
     - Make target
   * - Mutants killed or waived, commit 5f15199
     - 30, at most 2 waived
     - 29 killed and 1 waived (row 28, by its written reason), rows 8, 9 and 25 gone
     - ``make mutants-ci MUTANT_CI_UNITS=ingress,reorder,egress,sched,qmgr MUTANT_PARALLEL=2``
       and ``make mutants-ci MUTANT_CI_UNITS=admit,csr,bufmgr MUTANT_PARALLEL=2``

CI run time
-----------

The whole runs of the CI checks below were timed on the shared 8-core machine, each beside one
synthesis, and the ``.ci/run`` runs were made on a clean clone.

.. list-table::
   :header-rows: 1
   :widths: 25 15 60

   * - Run
     - Time
     - Result
   * - ``make -j6 lint elab test formal mutants`` and then ``make coverage``, before the present
       schedule
     - 59.5 minutes, 210 CPU minutes
     - Coverage took 8.3 minutes after the rest had finished
   * - ``.ci/run`` with the present schedule on commit c87ffaa, with an empty HOME
     - 1,756 s (29.3 minutes, 151 CPU minutes)
     - Passed
   * - ``.ci/run`` on commit 8a6ec5e, with six more top-level tests at three builds
     - 1,902 s (31.7 minutes, 168 CPU minutes)
     - Passed with 53 top-level runs (50 passed and 3 listed known failures), 5 proofs, 28 mutants
       killed and 2 waived, and coverage at 99.8% of lines and 99.6% of branches with 32 of 32
       cover points
   * - ``.ci/run`` on commit 7d46d8a, with an empty HOME
     - 2,285 s (38.1 minutes, 201 CPU minutes)
     - Failed. Lint, elaboration, the 5 proofs, every unit testbench, the 54 top-level runs (50
       passed and 4 listed known failures) and coverage passed, but the mutant runner was killed
       by the kernel for want of memory at 13 GB, with 26 rows judged (24 killed, 2 waived) and
       the three sched rows running.
   * - ``.ci/run`` on commit ffa0eaa, with an empty HOME, after the mutant runner fix below
     - 2,582 s (43.0 minutes)
     - Passed with 62 top-level runs (58 passed and 4 listed known failures), 5 proofs, 28 mutants
       killed and 2 waived, and coverage at 99.1% of lines and 99.4% of branches with 36 of 36
       cover points
   * - ``.ci/run`` on commit 09791b4, with an empty HOME, beside two unit layouts and a gate-level
       reset check
     - 1,618 s (27.0 minutes, 107 CPU minutes)
     - Passed with 65 top-level runs (58 passed and 7 listed known failures), 5 proofs, every unit
       testbench with its listed cases, 28 mutants killed and 2 waived, and coverage at 99.1% of
       lines and 99.4% of branches with 36 of 36 cover points
   * - ``.ci/run`` on commit 9558df8, with an empty HOME, beside one unit layout
     - 1,502 s (25.0 minutes)
     - Passed with 92 top-level runs (82 passed and 10 listed known failures), 5 proofs, every unit
       testbench, 29 mutants killed, 1 waived and 3 rows gone, and coverage at 99.2% of lines and
       99.5% of branches with 36 of 36 cover points
   * - ``.ci/run`` on commit 907d12a, with an empty HOME, on an otherwise idle machine
     - 1,646 s (27.4 minutes, 136 CPU minutes)
     - Passed with 93 top-level runs (83 passed and 10 listed known failures), 5 proofs, every unit
       testbench, 29 mutants killed, 1 waived and 3 rows gone, and coverage at 99.1% of lines and
       99.2% of branches with 36 of 36 cover points

The mutant runner of the failed run held each bench's whole output in memory. It now streams each
run's output and keeps only the first 20,000 lines in the row's log, and the scheduler testbench
stops at 1,000 simulator errors. ``make mutants`` on that tree with both changes (the code of commit
9abdf31) then passed in 298 s with the C++ cache of the run, with 28 rows killed and 2 waived, and
the whole ``.ci/run`` passed later on commit ffa0eaa.

The checks of a CI run share the 8 cores in one make, so coverage runs beside the tests, proofs and
mutants instead of after them. Within each target the longest jobs start first. These are the
reorder classification proof, the top-level bench at the default build and the longest top-level
tests (uc5_commit_spacing, uc3_share, uc2_guarantee and backpressure first). The unit benches of
``make test`` build and run while the top-level benches compile. ``make coverage`` takes its job
slots from a parent make when there is one, and runs 4 jobs when you call it alone.

Verilator's C++ is compiled through ccache where it is installed (``OBJCACHE``, with the cache in
``build/ccache`` unless you set ``CCACHE_DIR``). ccache returns an object only for the same
preprocessed source, compiler and flags, so the copies that ``make mutants`` builds compile only the
C++ of the module that the row changes. ``make mutants`` queues a unit's rows once that unit's
unmutated bench is built, so that the rows find its objects. The tests, seeds, proof engines and
depths, mutant rows and coverage goals are unchanged by this schedule.

A CI run writes about 6 GB under build/ (coverage 2.2 GB, the small build 1.9 GB, the default
top-level bench 1.0 GB and the C++ cache 0.8 GB). ``.ci/run`` stops at the start when less than 10
GB are free. One earlier run stopped after 15 minutes, on a disk that had 4.4 GB free when it was
checked afterwards, when two C++ compiles of a coverage bench failed without a compiler message.

The build times below were measured on the shared 8-core machine while other builds, simulations and
two syntheses ran beside them (load average 13 to 41), so their ratios mean more than their totals.

.. list-table::
   :header-rows: 1
   :widths: 40 40 20

   * - Figure
     - Measured
     - Make target
   * - Unit bench build and run at the small build, one at a time
     - admit 106 s, bufmgr 119 s, csr 218 s, egress 87 s, ingress 172 s, model 119 s, qmgr 158 s,
       ram 189 s, reorder 82 s, sched 298 s, top 2,923 s (while the machine was short of memory)
     - ``make unit-<name> BUILD=small``
   * - Share of each unit build above spent compiling C++ (the rest is Verilator's conversion)
     - 93 to 99%, except top (19%, conversion slowed by the memory shortage)
     - ``make unit-<name> BUILD=small``
   * - admit bench of a mutant copy, built with an empty cache, then from the cache, then with
       row 2 applied
     - 192 s, 15 s (13 of 13 objects reused), 25 s (11 of 13 reused), and row 2 is still killed
     - the unit-admit build of ``make mutants``, run by hand on copies
   * - The three csr rows with their unmutated bench, 2 rows at a time, without and with ccache
       (empty cache at the start)
     - 326 and 164 CPU seconds (522 and 451 s wall), all 3 rows killed both times
     - ``MUTANT_IDS=7,16,23 make mutants``
   * - Whole mutant table with ccache, empty cache at the start, 4 rows at a time
     - 1,779 s wall and 2,062 CPU seconds, 350 of 500 compiles taken from the cache, 28 rows
       killed and 2 waived as before. No run of the whole table without ccache was made to
       compare.
     - ``make mutants``

In the run before the present schedule, the processes used 210 CPU minutes, and on 8 busy cores that
work needs at least 26 minutes, less the C++ compile that ccache now saves in ``make mutants``. Two
chains cannot be shortened without changing a check. One is the reorder classification proof, which
is one solver process (19 minutes in that run). The other is the top-level bench at the default
build followed by its longest test (uc5_commit_spacing, 289 s in that run). A run therefore takes at
least the longer of its CPU work divided by 8 and those chains. If ccache halves the CPU time of the
whole mutant table as it did for the csr rows, the work comes to about 180 CPU minutes, or about 23
minutes on 8 busy cores. This is an estimate and not a measurement.

Other solvers for the reorder classification proof were tried at its depth of 8 steps and stopped
once each fell behind the committed bitwuzla engine, whose log in the run before the present
schedule reached step 4 after 22 s and step 5 after 3 minutes. On this machine yices had not
finished step 3 after 10 minutes, boolector needed 9 minutes for it, abc bmc3 finished step 4 after
290 s and step 5 after 659 s, and bitwuzla without unrolling spent over 5 minutes on step 4. The
engine is therefore unchanged.

Known issues
------------

These stand open. Each failing top-level test stays in the suite and is listed in
``dv/tests/known_issues.txt`` with the figure checks that it misses. Those misses are reported but
do not fail ``make test``, and the header of that file gives the rule. The findings of the review of
the settings boundaries and the scheduler changes (R17 to R24), of the committed tier at the link
rate (S3 and V1 to V11), of the scheduler revision (S1 to S5 and W1 to W9), of the committed-tier
rules (Z1 to Z9) and of the hole timer (X1 to X3) are in the Design review. V1 to V3, S5, W2, W5 and
Z1 to Z9 stay open. X1, X2 and X3 are fixed, X3 by the same change as X2. The scheduler's S range
holds in every cycle (review case R19). Every S below V − C is raised in the cycle V moves, the S
and F range assertions are bound into every top-level bench, and the scheduler unit testbench's case
peak_held_behind passes with every assertion on.

Excess set and the fluid backlog
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The scheduler counts a slice as pending while a packet of it that it knows of has not started on
``m_axis``, W_x adds the pending slices and the slices whose S is above V, a decision that only rule
3 could make is held for a pending slice without a head only at 31 decided cells, and a weight
switch scales S − V of a reweighed slice by the ratio of the inverse weights (interface
specification, Selection and Changes at a commit). The table gives the worst lag from fluid GPS in
bytes, with the hold from 8 cells and no scale (commit 159e3d1) and on the present RTL, each run by
its make target through ``dv/scripts/run_tests.py``. A star marks a run over 18,432 bytes.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Test, build and seeds
     - Hold from 8 cells, no scale
     - Present rules
   * - ``gps_switch4``, small, seeds 1 to 6
     - 19,861*, 13,732, 13,216, 14,324, 14,334, 25,395*
     - 6,661, 7,873, 10,924, 6,270, 7,460, 8,868
   * - ``gps_switch4_half``, small, seeds 1 to 6
     - 11,203, 22,991*, 25,666*, 15,999, 14,882, 14,066
     - 8,986, 17,276, 9,209, 14,655, 9,132, 8,970
   * - ``gps_switch4`` and ``gps_switch4_half``, default, seed 1
     - 10,425 and 16,816
     - 8,665 and 12,318
   * - ``gps_switch_claim``, small and default, seeds 1 to 6
     - 22,229 to 41,842* (small), 26,087 to 41,040* (default), every seed over
     - 8,377 to 15,385 (small), 8,815 to 13,828 (default)
   * - ``gps_mix8``, small, seeds 1 to 6
     - 17,530, 17,355, 16,110, 14,684, 14,441, 15,370
     - 16,502 and 19,691* at seeds 1 and 2, seeds 3 and 4 pass, seeds 5 and 6 not run with the scale
   * - ``gps_onoff8``, small, seeds 1 to 6
     - 10,760 to 17,103
     - 16,902 at seed 1, 10,481 to 15,462 at seeds 2 to 6 (hold at 31 cells, run without the scale)
   * - ``weight_random16``, mid, seeds 1 to 6
     - 17,588, 19,743*, 22,172*, 17,728, 19,257*, 16,091
     - 15,708, 15,830, 22,958*, 17,161, 20,902*, 25,755*
   * - ``pending_share_idle``, small, seeds 1 to 4, idle beats while credits allow
     - 143, 143, 0, 0
     - 0, 0, 0, 0

The figures of the present rules at seeds other than 1 and 2 were run with the hold at 31 cells
and the scale before the last changes to the switch's F path and lint, which change no decision in
``make unit-sched``. ``capped_pending_idle`` gives 0 idle beats before and after: at the small
build slice A's jumbo packets are dropped at admission after the fill, so the large credit return
that shows the fault does not occur. A design without the hold was run as well. It gave
0 idle beats in the same tests but left ``gps_switch4_half`` at 43,894 bytes and
``weight_random16`` over the bound at seed 1 of the default build, so the hold stays at 31 cells.
A credit for decided work at a join (S = V − B × 2^22 / W_x, review case AA6) was built and run
without the scale. It lowered ``weight_raise`` and ``gps_switch4_half`` at most seeds but raised
``gps_switch4_half`` at default seed 3 from 13,796 to 37,925 bytes, so it is not in the design.

The rule replay of the reference model (``+AHEAD_RULES`` tokens X and Y) gives the same
judgement on the rules alone: the scale brings every switch run within 9.7 kB with the hold from 8
cells, and with the hold at 31 cells one run (``gps_switch4_half``, small, seed 1) reaches 56.8 kB
unless the V updates in flight at the switch are converted as well (token Y), which the design
does not do (review case AB1).

``tb-guarantee_full_2`` and ``tb-guarantee_full_8`` fail
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Two 50 Gb/s and eight 12.5 Gb/s committed slices at the smallest depth get at least 1,008,872 bytes
against 1,014,784 (254 of 1,256 windows short) and 244,198 against 246,784 (26 of 1,158) in a
65,536-cycle window (seed 1, commit 6195193). Their rates add up to 100 Gb/s of packet bytes, more
than the line carries once the 20 bytes of wire overhead per packet are counted (98.7 Gb/s of
1,518-byte packets), so the slices fill the link with no idle cycle and split it by deadline. The
committed rates must fit the link in packet bytes, which is condition 1 of the Gakyid-TM interface
specification, section Committed guarantee. The guarantee is given only under conditions 1 and 2,
so these two runs lie outside it and stay in the suite as listed failures. On commit 6195193
``tb-guarantee_fit_2`` passes at seeds 1 to 6 and fails at seeds 7 and 8 with one short window each
(least 1,000,929 bytes against 1,001,468), and ``tb-guarantee_fit_8`` passes at seeds 1 to 4 and 6
and fails at seeds 5, 7 and 8 with two, two and one short windows (least 242,998 against 243,456).
Both lie outside condition 2 and are listed at those seeds (see Committed guarantee at the link's
packet-byte rate).

Committed guarantee at the link's packet-byte rate
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The committed tier now carries 15 fraction bits in COMMIT_INV_RATE (at most 0.048% slow), 39-bit
deadlines, a lowest committed rate, and a deadline that is no longer cut back to now at a win but
may lead now by one maximum committed cost of the slice. The specification gives the guarantee only
under conditions 1 and 2 of its section Committed guarantee. Every top-level test in this section
uses rates at or near the link's packet-byte rate with packets of up to 9,216 bytes, so it lies
outside condition 2, and the figures below show how far the rules fall short there.

On the committed-tier revision merged with the register model (before the head FIFO change, which
``make unit-sched`` shows to change no decision), ``make tb-guarantee_fit_2`` passes at seeds 1 and
2 and fails at seeds 3 to 8 (least windows 999,204 to 1,000,708 bytes against 1,001,468), and ``make
tb-guarantee_fit_8`` passes at seeds 1, 4, 6 and 7 and fails at seeds 2, 3, 5 and 8 (241,954 to
243,397 against 243,456). Before the revision guarantee_fit_2 failed at seeds 2 to 7 and
guarantee_fit_8 at seed 2, so seed 8 of guarantee_fit_2 and seeds 3, 5 and 8 of guarantee_fit_8
passed then and fail now.

On the revised Selection rules (22-bit INV_WEIGHT, link cost over the effective weights of the
excess set) at the default build, ``make tb-guarantee_fit_2`` passes at seeds 1 and 4 and fails at
seeds 2, 3 and 5 to 8 (least windows 998,585 to 1,001,278 bytes), and ``make tb-guarantee_fit_8``
passes at seeds 1, 4, 6 and 7 and fails at seeds 2, 3, 5 and 8 with the same figures as before. The
model's rules alone meet the figure at every failing seed except seed 8 of guarantee_fit_8 (242,096
bytes), so most of this miss is the design's. With decisions held to 32 cells, on commit 6195193,
guarantee_fit_2 fails only at seeds 7 and 8 and guarantee_fit_8 only at seeds 5, 7 and 8 (see
``tb-guarantee_full_2`` and ``tb-guarantee_full_8`` fail).

The new ``make tb-guarantee_fit_low`` (two slices at the packet-byte rate beside a slice at the
lowest rate with a full 1,048,575-byte bucket) fails at seed 1 with 998,165 bytes against 1,001,340
in 7 of 1,204 windows (commit 6195193), and the unit cases commit_floor_8 and commit_lowest_deep
fell 703 and 1,331 bytes short at the small build (``make unit-sched BUILD=small``) before the
revised Selection rules and pass on them at the small and mid builds.

The unit case commit_fit_2 of ``make unit-sched`` commits two slices of 1,518-byte packets at the
largest rate that condition 2 allows, on a link that carries the line's packet bytes for 1,518-byte
packets (30.84 bytes per cycle), and counts the bytes that each committed slice starts in every
65,536-cycle window against 486,102 bytes. It passes at seed 1 and is no longer listed. The least
windows recorded in the bench with commit 83c5cf0 are 491,918 and 491,617 bytes at the small build
and 491,589 and 492,171 at the mid build (slices 0 and 1). The default build has not been run on
this case. The figures of the top-level runs in this section before the revised Selection rules
were measured before a raised winner was let take part in the next decision.

The model's rules alone fall short at seeds 3, 5, 6 and 7 of guarantee_fit_2 and on
guarantee_fit_low, so part of the miss follows from the rules. The key order is not preemptive, so a
slice can wait one packet of every other committed slice past its deadline (review case V3), and a
lead of one maximum cost is more than some mixes allow (V2). At seed 4 and 8 of guarantee_fit_2 and
at every failing seed of guarantee_fit_8 the rules alone meet the figure, so that part is the
design's and is not yet traced. This is the second attempt at this figure, and it stays listed with
these figures.

Timing not closed for every unit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth`` fails on this tree, because gk_sched and gk_shaper have no default-build figure. The
other eight units meet 400 MHz at the default build (see Synthesis). gk_sched was last synthesized
at the default build on commit bd95803 (1,688,758 cells, 92,982 flip-flops), and its timing step was
stopped at about 12.7 GB before a report. The only timed gk_sched netlist, with gk_shaper on commit
6e88411 and the earlier 750 ps port budgets, missed by 573.4 ps from ``commit_i``, which gk_sched now
registers. The plan's budget for both units together is 750,000 cells and 85,000 flip-flops, and
gk_sched alone is still far above it (about 96,700 flip-flop bits in a coarse Yosys count). gk_shaper
takes ``commit_i`` straight to the hold of its refill, because a refill due in the commit cycle
itself must already wait (see Gakyid-TM design notes), and it was not synthesized at the default
build in this release.

Layouts not finished for every unit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make pnr`` fails on this tree. gk_admit, gk_qmgr, gk_ingress, gk_rtimer, gk_egress and gk_shaper
pass on their present RTL. gk_csr routes with no violation but misses hold at BC by 4.5 ps, and
gk_bufmgr has no finished detailed routing (see Layout for both). gk_reorder, 100,321 cells at the
small build, and gk_sched, 345,785 cells before its last change, are far above the about 60,000
cells that route in this machine's memory and were not laid out. Each stays listed.

Flat gate-level copy not proved equivalent
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The synthesized hierarchical netlist of gk_tm on commit 32b4048 passes the ``jumbo`` and
``regress`` top-level tests in Verilator and the reset check from an unknown state in Icarus, on the
netlist itself and on its logic-only flat copy (see Gate-level checks). Verilator runs the flat gates
copy, which ``make gate-flat`` writes module by module, and that copy is not proved equivalent to
the netlist as one design. The checks run on a synthesized netlist, because the layout is made unit
by unit and no routed gk_tm netlist exists. The present RTL has no gate-level result, and its
falling-edge flip-flop DFFLQx4 has no model in dv/gate, so ``make gate-test`` needs that model
before it can run on a present netlist.

Open findings of the scheduler revision
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Two Serious findings of the review of the revised Selection rules, W2 and W5, are not fixed, and W4
is fixed (see the Design review). W2: the decisions run ahead of the link, now by at most 32 cells
counted cell by cell, and the fluid reference shares the work of those packets with a slice that
joins, so a heavy slice that joins behind maximum packets can fall behind fluid GPS by more than two
maximum packets. With 72 cells decided ahead this failed ``tb-weight_join`` and ``tb-uc3_share`` at
the small build. With the present 32 cells counted cell by cell, ``tb-weight_join`` passes at seeds
1 to 3 at the small and default builds, and only the first phase of ``tb-uc3_share`` at the small
build still misses (see ``tb-uc3_share`` fails at the small build). A limit of one maximum packet
counted until a packet's first beat was tried on the earlier V rule. It kept 0 idle beats in
``tb-uc1_78``, ``tb-long_short`` and ``tb-backpressure``, but ``tb-guarantee_fit_2`` and
``tb-guarantee_fit_8`` then failed at seed 1 (1,000,668 against 1,001,468 and 242,910 against
243,456) and ``tb-uc3_share`` fell 24,959 bytes behind where it had 20,021, so it is not in the
design.

Before the 32-cell count, the limit was swept in the reference model's rules alone, on the releases
of ``tb-weight_join``, ``tb-guarantee_fit_2`` and ``tb-guarantee_fit_8`` at the default build and of
``tb-uc3_share`` at the small build (plusarg ``+AHEAD_RULES`` of the model, run by hand, not a make
target). A packet was counted until its last beat, until its first beat, or cell by cell until each
cell's last beat. Counting to the first beat never brought ``weight_join`` under the bound, and
neither did counting cells at 36. A limit of 18 cells counted cell by cell met every bound at seeds
1 to 3 (``weight_join`` 18,427 bytes), but over seeds 1 to 8 it missed 8 of 40 checks, against 26 of
40 for the 72-cell rule then in the design. Lowering the whole-packet limit left the link idle for
up to 10,003 cycles. The 18-cell rule was built in the RTL on a side branch. It brought
``tb-weight_join`` under the bound at seeds 1 to 3 (12,654, 14,200 and 10,800 bytes), but
``tb-guarantee_fit_2`` then failed at seed 1 (999,929 against 1,001,468), where the rules alone meet
it, so a test that passed would fail, and that change was not taken. No rule met every bound at
every seed.

W4: a commit that raised a slice's weight kept its S, so a slice raised from weight 1 to 4,095 just
after a win waited about 75 MB of work in the reviewer's model. The switch now holds the S of a
slice whose weight changes within one maximum cost under the new weight around V (see Gakyid-TM
interface specification, section Changes at a commit), and the W4 row of the Design review names
the cases that cover the hold. ``make tb-weight_raise`` raises slice 0 from weight 1 to 4,095 beside
two backlogged weight-4,095 slices, with no slice 0 packet since its last win. On the RTL before the
hold slice 0 fell 138,240 bytes behind fluid GPS at the small build (seed 1, and 129,024 and 138,240
bytes at seeds 2 and 3) and 703,349 bytes at the default build (seed 1). The rules of the reference
model alone with the hold and 72 cells decided ahead stay within 19,556 and 21,968 bytes ahead at
those builds. That is still above the bound of 18,432 bytes, because slice 0 carries a lead from the
join of slices 1 and 2 (W2), so the test is listed as a known issue.

On the RTL with the hold (``make tb-weight_raise BUILD=small``) the test passes at seeds 1 to 3,
with slice 0 at most 15,111, 18,425 and 12,159 bytes ahead of fluid GPS and no check over the bound.
At seed 1 slice 0 starts 79 packets after the raise and gets 728,064 bytes against 733,959 from
fluid GPS. With decisions held to 32 cells, counted cell by cell, the small build fails at seeds 1
and 3 (22,969 and 21,374 bytes ahead, 326 and 21 checks over) and passes at seed 2 (18,427 bytes).
The small build is not part of the CI run of this test. At the default build
(``make tb-weight_raise``) it failed with the earlier limit of 72 cells, ahead of fluid rather than
behind. Slice 0 carries a lead of 26,380 bytes from the join of slices 1 and 2 before the switch (34
of 132 checks over), and the hold keeps it after the switch (26,377 bytes, 1,612 of 7,380 checks
over). Seeds 2 and 3 lead by 26,499 and 21,705 bytes. The rules of the reference model alone on the
same releases lead by 21,970, 22,014 and 16,963 bytes before the switch with 72 cells decided ahead
and by 6,772, 15,820 and 5,520 bytes with one cell. The design therefore leads by about 4,400 to
4,700 bytes more than the model alone with 72 cells at every seed, and at seed 3 the model alone
stays within the bound. The trace of the small build below shows where such an excess comes from.
With 32 cells the default build passes at seed 1 (17,165 bytes ahead before the switch and 17,162
after), and seeds 2 and 3 have not been run on that count, so it stays listed as a known issue.

W5: W_x counts the scheduler's excess set while the fluid reference counts the slices backlogged in
the fluid, and V can keep a gain over the fluid virtual time (20,992 bytes in a 16-slice random case
of the reviewer's model). ``make tb-weight_random16 BUILD=mid`` runs 16 slices of random weights
from 1 to 4,095 whose traffic starts and stops in random phases. It runs at the mid and default
builds only, because the small build has 8 slices. On the RTL before the hold it failed the bound of
18,432 bytes at seeds 1 to 6 at the mid build, and it is listed as a known issue. At seeds 4, 5 and 6
a slice led its fluid share by 26,686 bytes (slice 1, weight 136), 19,278 bytes (slice 14, weight 9)
and 27,097 bytes (slice 4, weight 55). The rules of the reference model alone lead by 26,037, 18,603
and 26,602 bytes with 72 cells decided ahead but stay within 15,505, 17,152 and 16,715 bytes with
one cell, so the lead is not yet separated from W2. At seeds 1, 2, 3 and 5 slices also fell 24,895
to 32,581 bytes behind, which the model alone reproduces with 72 cells decided ahead. At the default
build seed 1 fell 24,011 bytes behind (slice 13, 22 of 55,158 checks over) and led by at most 17,090
bytes (commit 6195193).

The weights of ``tb-weight_random16`` are committed once, before any traffic, so the hold never
acts in it. On the RTL with the hold every figure above was measured again and is unchanged, at
seeds 1 to 6 of the mid build and seed 1 of the default build.

The scheduler unit testbench models the cycle in which a newly fetched head first competes by the
reading that agrees with the design, which was chosen after the design's behaviour was seen, because
the specification words it by decisions, not cycles.

The inputs with a MAC that returns each packet's units as the packet leaves a line-rate wire
still leave the bound of 18,432 bytes. ``tb-gps_mix8`` runs eight slices of mixed weights, six of
them switching on and off, ``tb-gps_switch4`` four backlogged slices across six commits that raise
slice 0 from weight 1 to 4,095 and draw random weights, and ``tb-gps_light63`` a weight-63 slice
of 78-byte packets beside 63 weight-1 slices of 9,216-byte packets. The table gives the worst lag
from fluid GPS at seeds 1 to 4 (A ahead, B behind) on the design and on the two changes described
below, which are not in the design.

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - Test and build
     - Design
     - Rule 3 held
     - Rules 2 and 3 held
   * - ``gps_mix8``, default
     - 20,515 A (7,229 of 122,838 checks over), 18,369 A, 15,531 B, 20,335 A (569 over)
     - 15,450 B, 18,303 B, 18,808 A (17 over), 16,389 B
     - not run
   * - ``gps_mix8``, small
     - 22,016 A (821 over), 18,398 A, 16,677 A, 19,638 B (19 over)
     - 15,693 A, 16,381 A, 15,533 B, 20,984 A (2,745 over)
     - 16,400 A, 16,879 A, 15,533 B, 20,987 A (2,754 over)
   * - ``gps_switch4``, default
     - 19,766 B (69 of 10,281 over), 17,407 A, 10,454 B, 9,003 A
     - 19,579 B (62 over), 20,020 A (206 over), 10,596 B, 9,003 A
     - not run
   * - ``gps_switch4``, small
     - 17,668 A, 17,055 A, 14,121 B, 13,503 A
     - 17,308 A, 15,655 B, 14,121 B, 13,503 A
     - 12,512 A, 15,655 B, 13,537 B, 9,126 A
   * - ``gps_light63``, default
     - 18,285 A, 18,285 A, 18,296 A, 18,296 A
     - the same
     - not run

The lead of ``tb-weight_raise`` at the small build (22,969 bytes, seed 1, a run outside the CI
suite) was traced decision by decision. Slices 1 and 2 reach the fluid reference in cycle 25,941.
Slice 0 then starts three 9,216-byte packets (first beats in cycles 26,166, 26,767 and 27,381), and
the third brings its lead to 22,969 bytes. The first was decided in cycle 25,892, before the join,
which is the term of Decided work in the interface specification. The other two were decided in
cycles 26,356 and 26,958, while slices 1 and 2 had no head in the scheduler. Every packet they had
released was already decided and waiting behind 31 cells, and their next packets, released up to 22
cycles earlier, were still on their way to the class picker. The reference counts both slices as
backlogged until their decided packets start, so it gives slice 0 almost none of that work. Slice 0
won both by rule 2. It was still eligible, because V had already moved by the whole cost of its
packet of cycle 25,892, taken at the W_x of slice 0 alone.

Two changes were tried in the RTL, the unit testbench and the reference model, and neither is in
the design:

* Rule 3 held. While 8 cells or more are decided, a slot whose rule 3 winner won none of the last
  three decisions makes no decision. It brought ``tb-gps_mix8`` within the bound at seed 1 of both
  builds and ``tb-uc3_share`` at the small build at seed 1 (17,486 bytes ahead against 19,372
  behind), but ``tb-gps_mix8`` at seed 3 and ``tb-gps_switch4`` at seed 2 of the default build
  then failed where they pass, and ``tb-uc3_share`` at the small build fell 21,230 bytes behind at
  seed 3 against 19,245. ``tb-weight_raise`` at the small build was unchanged, because its two
  decisions above are rule 2 wins. ``make unit-sched BUILD=small`` (32 of 32 cases) and ``make
  unit-model`` passed. ``tb-uc1_78``, ``tb-long_short``, ``tb-weight_join``, ``tb-weight_rejoin``,
  ``tb-uc5_reconfig``, ``tb-cost_order``, ``tb-mac_jumbo_short`` and the four
  ``tb-guarantee_edge`` tests passed at seed 1 of the small build, and all but ``tb-long_short``
  at the default build, with ``tb-uc3_share``, ``tb-weight_raise``, ``tb-uc2_guarantee``,
  ``tb-guarantee_fit_2`` and ``tb-guarantee_fit_8``. The figures of ``tb-uc3_share``,
  ``tb-weight_raise`` and ``tb-weight_join`` at the default build did not change.
* Rules 2 and 3 held. In addition, a rule 2 decision makes none while no slice of the excess set
  won one of the last three decisions. Counting only the slices whose F was loaded,
  ``tb-weight_raise`` at the small build passed with 13,754 and 14,459 bytes ahead before and after
  the switch, and ``tb-uc3_share`` at the small build with 16,720, 14,274 and 15,690 bytes, but
  ``make unit-sched BUILD=small`` failed the decision rate of ``all_backlogged`` and
  ``enter_leave`` and found decisions stopped for the recompute in ``switch_under_load``. Counting
  every slice of the excess set (the column of the table), it still failed ``all_backlogged``
  (1,995 decisions in 4,000 cycles) and ``enter_leave`` (0.491 decisions per cycle), and with the
  last eight decisions ``enter_leave`` (0.495).

Scheduler unit cases at the default build
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

modular_wrap and commit_fit_2 are now ordinary cases of the scheduler unit testbench, which fail
the bench on a miss. Only commit_floor at NUM_SLICES slices and commit_lowest_deep still report a
miss as a known issue, and both passed at the small and mid builds when last run. In
modular_wrap a slice can win the decisions made before the first head of another slice competes,
which is review finding W2. With decisions held to 32 cells ahead of the link the case stays within
the bound at both builds, at 18,425 bytes against 18,432, as recorded in the bench. The case runs
its link at one 64-byte beat per cycle, the most that m_axis carries, because the fluid bound holds
only at a rate that the egress can reach. commit_fit_2 is described in Committed guarantee at the
link's packet-byte rate. Neither case has been run at the default build on the present lists,
because the unit bench did not finish there on the loaded machine. The decision rate is 0.500 in
every rate case at the three builds.

Scheduler flip-flops above the target
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

gk_sched with gk_shaper counts 100,605 flip-flops at the default build against a target of about
85,000 (Yosys ``proc; memory_map; stat -width`` on gk_sched_block, bits of every flip-flop cell
summed, RAM macro models left out, run by hand, not a make target).

The same count gave 108,508 before the head FIFOs moved to RAM, 92,141 after the cost fields were
cut, and 98,874 after the committed tier widened D and the key. The scheduler revision adds 1,731
more for 40-bit S, F and V, 22-bit inverse weights and the effective weights of the set in force and
of the recompute. The leaves, the class pickers and the costs of the first three front places hold
most of the rest. The count was made before the hold of S at a weight switch, which registers a hold
span per slice. This is past the second attempt at the target, and it stays listed.

On the RTL with the hold (commit 32b4048) the same count gives 102,976 flip-flops, and the
synthesized netlist above has 101,549 flip-flop cells.

Formal proofs are bounded
~~~~~~~~~~~~~~~~~~~~~~~~~

Cell conservation is proved to 23 steps and release order to 18, both with a 4-number window,
classification to 8 steps and the buffer manager's cell count to 17. Of release order, only the
release queue's part is proved for every depth (k-induction). The k-induction of the decision
stage's part found seven counterexamples to induction, each closed by an invariant, and then did not
return (undecided, ``make formal-long``).

No packet returns from gk_qmgr through the egress within 23 steps, so that part of the cell
invariant is checked only in simulation. ``make -j2 formal`` took 1,215 s at a load average of 12 to
23, above the 15-minute aim, of which the classification proof took 1,084 s.

Counter wraps reached from a preloaded count
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Drop counter high words and the CREDIT_OVERFLOWS wrap at 2^32 are reached only from a preloaded
count, because 2^32 overflowing credit returns take about 2.4 hours in the gk_csr unit testbench.
``make unit-csr`` loads CREDIT_OVERFLOWS with 2^32 − 6 and with 2^32 − 2, and checks every count,
the CREDIT_OVERFLOW bit and ``irq_o`` across the wrap at the three builds. The carry into a transmit
counter's high word and the capture of a non-zero high word are checked in ``make unit-csr`` at the
three builds, and CAP_BUSY at setups a + 1 to a + 5 in ``make tb-reg_access``.

Held-cell cap per context
~~~~~~~~~~~~~~~~~~~~~~~~~

A context counts held cells for one slice. A packet of another slice on a context that holds packets
advances the context and is released.

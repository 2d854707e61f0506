# Gakyid-TM

Gakyid-TM is a slice-aware traffic manager for one direction of a 100 Gb/s 5G user-plane path,
written in SystemVerilog for a single 400 MHz clock. It parses and buffers GTP-U packets from a
classifier, restores sequence order per tunnel where asked, admits packets by slice reservations
and dynamic thresholds, and sends them to the MAC in an order set by committed rates and WF2Q+
weights across 64 slices, at one scheduling decision every two cycles.

Features:

- 512-bit AXI4-Stream in and out, with the classifier's result in the first-beat `tuser` and
  egress paced by MAC credits in 64-byte units
- Parser for Ethernet with one optional VLAN tag, IPv4 or IPv6, UDP port 2152 and the GTPv1-U
  header, with drop reason codes for malformed packets
- Whole-packet admission by slice reservations, a dynamic shared threshold (alpha from 1/8 to 8)
  and per-flow cell caps, decided before the first write
- 2 MiB shared buffer of 8,192 cells of 256 bytes in one single-port RAM with alternating write
  and read slots
- 1,024 GTP-U reorder contexts with 64-number windows, duplicate and late drops, and a hole
  timer wheel
- 16,384 flow queues under 512 slice and class lists, strict priority with rate caps for classes
  0 and 1 and DRR for classes 2 to 7 and for the flows of a class
- WF2Q+ across 64 slices with weights 1 to 4,095, ahead of which committed rates are served
  earliest deadline first, with committed and peak token buckets per slice
- APB4 registers with a shadow set applied by one commit at a packet boundary, 64-bit counters
  per slice and drop reason, and a level interrupt
- Builds at three sizes (small, mid and default) from Verilog defines

```
 s_axis ─► gk_ingress ─► row writes ──────────────► packet buffer ──────► gk_egress ─► m_axis
             │  ▲  parse, tuser checks              (gk_bufmgr: 1RW,        ▲   │  ▲ credits
             ▼  │                                    even write, odd read)  │   │  │
          gk_admit ◄──────────── occupancy releases ◄───────────────────────┼───┘
             │
          gk_bufmgr (free list, cell links)                                 │
             │                                                              │
 descriptors ─► gk_reorder ◄─ gk_rtimer                                     │
                  │  release queue, in order                                │
                  ▼                                                         │
               gk_qmgr ◄── dequeue requests ── gk_sched ◄── gk_shaper       │
               (flow lists, active lists)       (class pick, slice loop) ───┘ decisions
 APB4 ─► gk_csr (shadow configuration, commit, counters, interrupts) ─► every unit
```

The ports, registers and every rule a user or a verifier needs are in
[doc/interface.rst](doc/interface.rst). Internal unit notes are in [doc/design.rst](doc/design.rst),
and the review of the architecture with its covering tests is in
[doc/design_review.rst](doc/design_review.rst). Every measured figure with the run that gave it is in
[doc/results.rst](doc/results.rst), which also gives the longer known issues in full. Software uses the register
header [include/gk_tm_regs.h](include/gk_tm_regs.h).

This tree states no release version. Release 1.0 needs every requirement figure met, a finished
layout of every unit, a default-build synthesis figure of every unit and a passing CI run, and
Known issues lists what still misses, with its best figure.

## Repository layout

| Path | Contents |
|---|---|
| doc/ | Interface specification, design notes, design review and results (reStructuredText) |
| rtl/ | One folder per unit with its `.f` list, shared package and RAM wrappers in rtl/common, top level in rtl/top (`tm.f` lists the whole design) |
| dv/unit/ | Unit testbenches, each with its own model |
| dv/tb, dv/model, dv/tests | Class-based top-level environment, reference model and scoreboard, top-level tests |
| dv/tests/cases | pcap corpora written by dv/scripts/gen_corpora.py (scapy) |
| dv/macros | Simulation models of the ASAP7 RAM macros that the RAM wrappers tile |
| dv/cover, dv/coverage | Cover points bound into the benches, coverage exclusions and report |
| dv/mutants | Mutant table (deliberate test bugs), its draw and run scripts, verdicts and waivers |
| dv/gate | Gate-level checks of the layout's netlist |
| formal/ | SymbiYosys proofs, described in formal/README.rst |
| model/ | Murphi models of the reorder protocol and pipeline |
| syn/ | OpenROAD flow configuration, constraints and report scripts for ASAP7 |

## Running

The test command is `.ci/run`. It installs its Debian packages (make, python3-venv and ccache)
and runs `make -j6 TB_JOBS=3 formal test coverage mutants lint elab`.
It needs Verilator 5.052, slang, Yosys with read_slang, SymbiYosys, eqy and Python 3 with venv.
The first top-level test installs scapy from PyPI into `build/venv`.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang at the small, mid and default builds |
| `make elab` | Yosys with read_slang on the whole design at the three builds, failing on a latch, a combinational loop, or an undriven or multiply driven net |
| `make test` | Every unit testbench at the small build and, beside them, the top-level suite (`make tb-test`), which first checks the verdict rule of the known-issues list on crafted logs (`make tb-verdict`) |
| `make tb-<test>` | One top-level test at `BUILD` (for example `make tb-uc1_78`) |
| `make tb-long` | The 100,000-packet use case 1 runs with mixed sizes, and with duplicates and late packets |
| `make formal` | SymbiYosys proofs side by side, and the buffer manager's proof properties in its unit testbench |
| `make formal-long` | The k-induction of the reorder decision order, outside CI (undecided, see formal/README.rst) |
| `make coverage` | Line, branch and cover-point coverage of the unit testbenches and the top-level suite at the small build |
| `make mutants` | Every row of the mutant table against its unit testbench, with the equivalence proof of each proved waiver |
| `make mutant-eqy ID=<id>` | The eqy equivalence proof of one row |
| `make model` | The Murphi models (needs the Debian package rumur), outside CI |
| `make synth` | Logic synthesis and pre-placement timing of the full-size design at the default build, unit by unit (gk_ingress, gk_admit, gk_bufmgr, gk_reorder, gk_rtimer, gk_qmgr, gk_sched, gk_shaper, gk_egress and gk_csr), with the OpenROAD flow on ASAP7. Every unit runs to its end, and the target fails if any unit misses 400 MHz, leaves a net over a slew or capacitance limit or stops in the flow. gk_tm holds nothing but the unit instances and is not synthesized whole, because at the default build it is far beyond what the flow finishes in this machine's memory |
| `make synth UNIT=<unit>` | The same for one unit. gk_qmgr, gk_reorder and gk_ingress map with ABC's area script and gk_reorder and gk_sched keep their hierarchy, unless `SYN_ABC_AREA` or `SYN_HIERARCHICAL` is given |
| `make synth-timing UNIT=<unit>` | The pre-placement timing step alone, on the netlist of the last `make synth` of that unit and build |
| `make pnr` | Layout of every unit in turn at the small build (8 slices, 1,024 flows, 64 contexts, 1,024 cells), each to a routed design timed at WC and BC and judged by `syn/pnr_summary.py`. The target fails if any unit leaves an unrouted net, a router DRC violation or negative setup or hold slack at either corner, or stops in the flow. gk_tm is about 525,000 cells at the small build, 13 times the 40,000 cells past which the requirements allow a layout unit by unit, so it is laid out unit by unit. `make pnr-report` prints every unit's figures again. A whole run takes many hours (see Results, section Layout) |
| `make pnr UNIT=<unit>` | The layout of one unit. `PNR_STEP=grt` stops after global routing, and a later run goes on from there |
| `make pnr-synth UNIT=<unit>` | The synthesis step of `make pnr` alone, writing the `1_2_yosys.v` netlist for the gate-level checks (`SYN_HIERARCHICAL=1` keeps the hierarchy) |
| `make gate` | The gate-level checks of the gk_tm netlist, outside CI: the cell model proof (`make gate-cells`), the `regress` test on a flat copy (`make gate-test`), and a reset from unknown state on the netlist and on its flat copy (`make gate-reset`, `make gate-reset-flat`). `GATE_NETLIST=<file>` names another netlist |

Select a build with `BUILD=small`, `BUILD=mid` or `BUILD=default` (the default).

### CI run time

The last `.ci/run`, on a clean clone of commit 872713e with an empty HOME, passed in 2,231 s
(37 minutes) on the 8-core machine: lint and elab at the three builds, the 5 proofs, every unit
testbench, 121 top-level runs with 114 passed and 7 listed known failures, 29 mutants killed, 1
waived and 3 rows gone, and coverage of 99.2% of lines and 99.3% of branches with 36 of 36 cover
points. The commits after it change doc/results.rst and README.md only.
A run writes about 6 GB under build/, and `.ci/run` stops at the start when less than 10 GB are
free. The schedule and build times of earlier runs are in [Results](doc/results.rst), section CI
run time.

## Measured results

The main figures are given below, at seed 1 and the default build unless the row says
otherwise. Targets are those of the customer's requirements. Every other figure, with the commit
and run that gave it, is in [Results](doc/results.rst), section Top-level tests.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Idle egress beats while credits allow, 78-byte packets at 120% of line rate, 100,000 packets | 0 | 0 | `make tb-uc1_78` |
| Cycles per dequeue while credits allow, same run | 2 | 2.000 | `make tb-uc1_78` |
| Drops matched to the model's admission decision, same run | all | all (9,133 buffer drops, 0 scoreboard errors) | `make tb-uc1_78` |
| Idle egress beats while credits allow, 78 to 1,518-byte packets at 120%, 100,000 packets | 0 | 0 | `make tb-uc1_imix` |
| Idle egress beats while credits allow, same with 60% sequenced packets, 3% duplicates and 2% late numbers | 0 | 0 | `make tb-uc1_dup` |
| Idle egress beats while credits allow, 1,500-byte then 150-byte packets | 0 | 0 | `make tb-long_short` |
| Idle egress beats while credits allow, jumbo then 150-byte packets with a MAC that returns each packet's units when it leaves the wire | 0 | 0 | `make tb-mac_jumbo_short` |
| Scheduler decisions per cycle | 0.5 | 0.500 at each build | `make unit-sched` |
| Least bytes of a 40 Gb/s committed slice with a 2,000-byte depth in a 65,536-cycle window | 809,984 | 813,184 | `make tb-uc2_guarantee` |
| Least bytes of a 30 Gb/s committed slice in a 65,536-cycle window | 605,184 | 652,727 | `make tb-uc2_guarantee` |
| Idle slice's burst of 32 packets on its 64 reserved cells while others flood | 0 dropped | 0 dropped | `make tb-uc2_guarantee` |
| Least bytes of two 50 Gb/s committed slices at the smallest depth against a flood, outside the guarantee's conditions | 1,014,784 | see Known issues | `make tb-guarantee_full_2` |
| Least bytes of two 49.35 Gb/s committed slices at the smallest depth, outside the guarantee's conditions | 1,001,468 | see Known issues | `make tb-guarantee_fit_2` |
| Least bytes of eight 12.5 Gb/s committed slices at the smallest depth against a flood, outside the guarantee's conditions | 246,784 | see Known issues | `make tb-guarantee_full_8` |
| Least bytes of eight 12.34 Gb/s committed slices at the smallest depth, outside the guarantee's conditions | 243,456 | see Known issues | `make tb-guarantee_fit_8` |
| Least window margin over committed bytes less one packet, at the edge of the guarantee's conditions with 2, 8 and 64 committed slices and a deep-bucket slice beside two high-rate ones | 0 or more | +3,725, +8,371, +7,549 and +4,950 bytes (0 short windows) | `make tb-guarantee_edge_2`, `_8`, `_64`, `_deep` |
| Worst lag from fluid GPS in the three phases of uc3_share | 18,432 bytes | 15,452, 9,105 and 14,795 bytes at the small build (seed 1), and passing at the default build | `make tb-uc3_share` |
| Worst lag from fluid GPS with a MAC that returns each packet's units as it leaves the wire: eight mixed slices of which six switch, four slices across six weight commits, and a weight-63 slice of 78-byte packets beside 63 weight-1 slices of 9,216-byte packets | 18,432 bytes | 15,294, 8,665 and 18,285 bytes, and 16,502 and 6,661 bytes at the small build (seed 1) | `make tb-gps_mix8`, `make tb-gps_switch4`, `make tb-gps_light63` |
| Worst lag from fluid GPS on the three inputs of the customer's report (eight slices switching on and off, four slices at half the line rate across six commits, a weight-63 slice beside 63 weight-1 slices) under a MAC pool of 144 to 300 units | 18,432 bytes | 13,500, 12,318, 9,122 and 9,121 bytes (with one 9,216-byte packet per weight-1 slice), and 16,902 and 8,986 bytes at the small build (seed 1). Other seeds are in Known issues | `make tb-gps_onoff8`, `make tb-gps_switch4_half`, `make tb-gps_light63_open`, `make tb-gps_light63_reserved` |
| Worst lag from fluid GPS across 20 weight commits that swap a slice between weights 1 and 4,095 beside slices of random weights | 18,432 bytes | 8,815 bytes, and 9,233 bytes at the small build (seed 1) | `make tb-gps_switch_claim` |
| Idle egress beats while credits allow, a slice of jumbo and 150-byte packets at 120% beside a slice that is pending without a head (one 150-byte packet every 150 cycles, or class 0 packets under a cap) | 0 | 0 at both builds (seed 1) | `make tb-pending_share_idle`, `make tb-capped_pending_idle` |
| Worst lag from fluid GPS when a weight-4,095 slice joins a lone weight-1 slice of 9,216-byte packets | 18,432 bytes | 12,654 bytes, and 15,141 bytes at the small build (at most 18,404 over seeds 1 to 3 at both builds) | `make tb-weight_join` |
| Worst lag from fluid GPS across weight, rate and threshold commits | 18,432 bytes | 5,294 bytes | `make tb-uc5_reconfig` |
| In-order latency gain of a reordering context over one with reordering off | 4 cycles | 0 cycles | `make tb-uc4_reorder` |
| Packets lost, duplicated or reordered within a flow over 17 commits under traffic | 0 | 0 | `make tb-uc5_reconfig` |
| Least bytes of a 23.5 B/cycle committed slice in a 65,536-cycle window with commits every 640, 100 and 40 cycles | 1,530,880 | 1,554,368, 1,539,776 and 1,539,712, with no short window in the 78-byte overload phases | `make tb-uc5_commit_spacing` |
| Longest wait from a COMMIT access to the switch to its set, with commits every 640 to 40 cycles and under 78-byte overload | 2 × NUM_SLICES + 9 = 137 cycles | 134 cycles (70 and 134 under 78-byte overload) | `make tb-uc5_commit_spacing` |
| Decisions against the smaller committed key, two committed slices across commits | all | all (5,434 decisions checked) | `make tb-cost_order` |
| Clock of each unit at the WC corner at the default build, before placement, with port budgets that add up to the cycle at every unit boundary | 400 MHz | met by gk_ingress, gk_admit, gk_bufmgr, gk_reorder, gk_rtimer, gk_qmgr, gk_egress and gk_csr (+69.8 to +398.1 ps, no net over a slew or capacitance limit). gk_sched and gk_shaper have no default-build figure (known issue) | `make synth` |
| Unit layouts finished at the small build, with 50 ps of hold uncertainty and the unit port budgets | every unit | gk_admit (+41.4 ps of setup at WC, +12.5 ps of hold at BC), gk_qmgr (+111.1 ps, +12.0 ps), gk_ingress (+156.2 ps, +10.9 ps), gk_rtimer (+357.2 ps, +15.8 ps), gk_egress (+35.5 ps, +11.2 ps) and gk_shaper (+183.4 ps, +15.4 ps) of ten (known issue) | `make pnr` |
| Line coverage per unit at the small build | 90% | 99.1% overall, lowest unit gk_sched at 97.8% | `make coverage` |
| Branch coverage per unit, same runs | 90% | 99.2% overall, lowest units gk_sched and gk_reorder at 98.5% | `make coverage` |
| Cover points hit, same runs | all | 36 of 36 | `make coverage` |
| Mutants killed or waived | 30, at most 2 waived | 29 killed, 1 waived (rows 8, 9 and 25 left the table with their lines, and rows 31 to 33 were drawn in their place) | `make mutants` |

The proofs of `make formal` pass and are bounded, and the decision-stage induction of
`make formal-long` is undecided (see [Results](doc/results.rst), sections Formal and Formal
proofs are bounded).

## Known issues

These stand open. Each failing top-level test stays in the suite and is listed in
`dv/tests/known_issues.txt` with the figure checks it misses. A listed test is reported as a known
failure only when those named checks are its sole misses, and it fails `make test` on any other
missed check, scoreboard error, watchdog stop or design assertion. Of the review
findings in [doc/design_review.rst](doc/design_review.rst), V1 to V3, S5, Z1 to Z9, AA1, AA3, AA6, AA7, AB1 and AB3 stay open, W2 and W5 are addressed with no proved bound, and X1 to X3 are fixed.
Rows that name a section of Results are given in full there.

| Item | What misses and its best figure | Make target |
|---|---|---|
| Guarantee tests outside the conditions of the committed guarantee | The interface specification now gives the committed guarantee under two conditions derived in the design notes (Committed bound). `tb-guarantee_full_2` and `tb-guarantee_full_8` exceed condition 1 by 26,983 bytes per window, and `tb-guarantee_fit_2`, `tb-guarantee_fit_8` and `tb-guarantee_fit_low` exceed condition 2 by 18,381, 11,388 and 22,936 bytes at the limit of 32 decided cells (and `tb-guarantee_fit_8` condition 1 by 8 bytes per window). `tb-guarantee_fit_2` passes at seeds 1 to 6 and fails at seeds 7 and 8, and `tb-guarantee_fit_8` passes at seeds 1 to 4 and 6 and fails at seeds 5, 7 and 8, one or two windows short at each, so the list names those seeds. `tb-guarantee_y4` (review case Y4) shows the miss outside the conditions, 48 of 3,873 windows short, the fast slice at 1,990,098 bytes against 1,993,434. Each is listed in `dv/tests/known_issues.txt` with its excess. | `make tb-guarantee_full_2`, `make tb-guarantee_fit_2`, `make tb-guarantee_y4` |
| Revised committed rules not yet in the RTL, and open findings of their review | The specification and the reference model now take D itself as the committed key and hold D at now, not at now + one maximum committed cost, before a win adds its cost. The RTL still compares D + committed cost and holds D at now + LEAD, so the guarantee edge tests (`tb-guarantee_edge_2`, `_8`, `_64`, `_deep`) check the design on rules that the derivation does not cover. The review of the revised rules (Z1 to Z9 in doc/design_review.rst) found three serious faults that stay open: the start lag has no MAC credit term (Z1), a commit keeps a lead in D earned at the old rate (Z2), and the conditions were written for 30 decided cells where the design decides up to 32 (Z3). The conditions are now worked at 32 cells, where `guarantee_edge_2` and `guarantee_edge_deep` lie outside condition 2 by 201 and 140 bytes and still pass, and the model tests of the edges still run at 30. The condition is narrower than the one the plan proposed, because that form admits a single committed slice of 9,216-byte packets beside a flood that misses the figure in the model. | `make unit-model`, `make tb-guarantee_edge_2` |
| Timing not closed for every unit | `make synth` fails. gk_sched and gk_shaper have no default-build figure on their present RTL. gk_sched was 1,688,758 cells with 92,982 flip-flops on commit bd95803, its timing step needs about 13 GB, and the only timed netlist (with gk_shaper, commit 6e88411) missed by 573.4 ps from `commit_i`, which is now registered. The plan's budget of 750,000 cells and 85,000 flip-flops for both is not met. See Results, section Timing not closed for every unit. | `make synth UNIT=gk_sched`, `make synth UNIT=gk_shaper` |
| Layouts not finished for every unit | `make pnr` fails. gk_csr routes with no violation and misses hold at BC by 4.5 ps at a counter register file read enable, after 9,416 hold buffers; a second run aiming hold repair 40 ps past zero stopped at the flow's buffer limit. gk_bufmgr met timing after global routing at 70% utilization (+0.05 ps) and its detailed routing did not finish in this release. gk_reorder (100,321 cells at the small build) and gk_sched (345,785 cells before its last change) are far above the about 60,000 cells that route in this machine's memory and were not laid out. See Results, sections Layout and Layouts not finished for every unit. | `make pnr UNIT=gk_csr`, `make pnr UNIT=gk_bufmgr` |
| Flat gate-level copy not proved equivalent | The synthesized gk_tm small netlist of commit 32b4048 passes the `jumbo` and `regress` top-level tests with every unit at gate level, and the Icarus reset check on the netlist and on its flat copy. Verilator runs a flat copy written module by module, which is not proved equivalent to the netlist as one design. See Results, section Flat gate-level copy not proved equivalent. | `make gate-flat`, `make gate-test` |
| Open findings of the scheduler revision | The excess set follows the backlog of the fluid reference (review findings W2 and W5): a slice stays pending while a packet of it that the scheduler knows of has not started on `m_axis`, pending slices and slices whose S is above V count in W_x, and a pending slice keeps its S (no further than one own maximum cost below V). A decision that only rule 3 could make is held for a pending slice without a head only at 31 decided cells, the count that a credit return needs, so the hold no longer leaves idle beats (AA4, `tb-pending_share_idle`). At a weight switch S − V is scaled by the ratio of the inverse weights, so a slice keeps its claim in bytes, and the weighted-share tests pass at seed 1 at every build. At other seeds, `tb-gps_mix8` small seed 2 (19,691 bytes) and `tb-weight_random16` mid seeds 3, 5 and 6 (up to 25,755) are over the bound, and seeds 2 and 6 of these passed with the hold from 8 cells. `tb-weight_join` seed 3 (147,761 bytes, the second joiner served far below its share), `tb-uc3_share` seed 3 (30,704) and `tb-gps_light63` seed 4 (21,419) fail at the default build with the earlier rules too. The two V updates still in flight at a switch move V by costs of the old set after S was scaled (AB1), which in a unit case leaves a slice a claim of about 253 kB. No test in the tree has that input. After a commit that lifts every shaper and swaps weights between 1 and 4,095, `tb-shaper_commit_all` falls up to 42,698 bytes behind fluid GPS at the small and mid builds, and `tb-shaper_peak_commit` 18,553 bytes behind (and 35,909 ahead) at the mid build. These are not traced. The lag sum derived in the interface specification (Decided work) is above 18,432 bytes and has no term for a switch (AB3), so the bound is measured, not proved. AA1, AA3, AA6 and AA7 stay open. See Results, section Excess set and the fluid backlog. | `make tb-gps_mix8 BUILD=small TB_SEED=2`, `make tb-weight_random16 BUILD=mid TB_SEED=6`, `make tb-weight_join TB_SEED=3` |
| Scheduler unit cases at the default build | modular_wrap now passes at the small and mid builds (18,425 bytes against 18,432), and commit_fit_2 was moved to the edge of condition 2 and passes at the small and mid builds (491,617 and 491,589 bytes against 486,102). Neither list change has been run at the default build, where the unit bench did not finish on the loaded machine. See Results, section Scheduler unit cases at the default build. | `make unit-sched BUILD=default` |
| Scheduler flip-flops above the target | 102,976 flip-flops at the default build against a target of about 85,000 (101,549 flip-flop cells after synthesis, before the fixed cost places). The fixed places keep as many flip-flops as the slots did (13,163 flip-flop bits against 13,080 at the small build). See Results, section Scheduler flip-flops above the target. | none, counted by hand with Yosys |
| Formal proofs are bounded | Only the release queue is proved for every depth. Cell conservation holds to 23 steps, release order to 18, classification to 8 and the cell count to 17, and `make -j2 formal` took 1,215 s, above the 15-minute aim. See Results, section Formal proofs are bounded. | `make formal`, `make formal-long` |
| Counter wraps reached from a preloaded count | Drop counter high words and the CREDIT_OVERFLOWS wrap at 2^32 are reached only from a preloaded count. See Results, section Counter wraps reached from a preloaded count. | `make unit-csr` |
| Reference model's hole timeout window | The model judges each timer event by the 8 + 8n cycles of the interface specification (Hole timeout, Timing) from a wheel it keeps. Where it cannot know whether an entry was placed ahead of another (a classification and a timer event for the same tick, or an earlier tick's event that was allowed to wait past the tick start), it counts the entry, so n can be larger than the design's and a late event between the two bounds is accepted. A fill whose descriptor arrives up to 69 cycles before a due edge is still applied ahead of the timeout, although the design may classify it after the timer event, which the specification allows; no test has met that case. | `make unit-model`, `make tb-timer_rearm BUILD=mid` |
| Held-cell cap per context | A context counts held cells for one slice. A packet of another slice on a context that holds packets advances the context and is released. See Results, section Held-cell cap per context. | none |
| Credit returns that the 32-cell count does not cover | The count of decided work covers a returned maximum packet (144 units) while the MAC sends 150-byte packets. After a returned jumbo, 3-beat packets below 141 bytes can leave about 10 idle beats while credits allow (129-byte packets), as can a MAC that returns more than 144 units at once. One-beat packets are limited by the decision rate whatever the count. These come from the derivation in the interface specification (Decided work) and no test runs them. | none |
| Gate-level model of the falling-edge flip-flops | The packet buffer now uses DFFLQx4 falling-edge flip-flops, which the flat Verilator gate-level copy has no model for, so `make gate-test` on a new gk_tm netlist needs that model first. The gate-level checks were not run on the RTL of this tree. | `make gate-test` |

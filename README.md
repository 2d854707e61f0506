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
[doc/design_review.rst](doc/design_review.rst). Software uses the register header
[include/gk_tm_regs.h](include/gk_tm_regs.h).


## Layout

| Path | Contents |
|---|---|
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

The test command is `.ci/run`, which installs its Debian packages and then calls
`make -j6 lint elab test formal`, `make coverage` and `make mutants`. It needs Verilator 5.052,
slang, Yosys with read_slang, SymbiYosys, eqy and Python 3 with venv. The first top-level test
installs scapy from PyPI into `build/venv`.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang at the small, mid and default builds |
| `make elab` | Yosys with read_slang on the whole design at the three builds, failing on a latch, a combinational loop, or an undriven or multiply driven net |
| `make test` | Every unit testbench at the small build, then the top-level suite (`make tb-test`) |
| `make tb-<test>` | One top-level test at `BUILD` (for example `make tb-uc1_78`) |
| `make tb-long` | The 100,000-packet use case 1 runs with mixed sizes, and with duplicates and late packets |
| `make formal` | SymbiYosys proofs side by side, and the buffer manager's proof properties in its unit testbench |
| `make coverage` | Line, branch and cover-point coverage of the unit testbenches and the top-level suite at the small build |
| `make mutants` | Every row of the mutant table against its unit testbench, with the equivalence proof of each proved waiver |
| `make mutant-eqy ID=<id>` | The eqy equivalence proof of one row |
| `make model` | The Murphi models (needs the Debian package rumur), outside CI |
| `make synth UNIT=<unit>` | Logic synthesis and pre-placement timing of one unit with the OpenROAD flow on ASAP7 (`SYN_HIERARCHICAL=1` keeps the hierarchy) |
| `make pnr` | Layout of gk_tm at the small build with the OpenROAD flow on ASAP7, timed at WC and BC, ending with its figures (`make pnr-report` prints them again) |
| `make gate` | The layout's netlist on the `regress` test in Verilator, and a reset from unknown state in Icarus |

Select a build with `BUILD=small`, `BUILD=mid` or `BUILD=default` (the default).

# Bingley-SSU

Release 1.0.

Bingley-SSU is an I/O stash steering unit for a 16-slice last-level cache. It takes 64-byte posted writes from a PCIe root port's AXI4 bridge, classifies one line per cycle through 64 ternary rules, 16 address windows and a double-banked 1,024-entry steering-tag table, and sends each line exactly once to one LLC slice as a stash or to the memory controller. Order is kept per AXI ID and per line across all 17 downstream channels, with 128 writes in flight and per-slice stash credits for 32 partitions. Tables are committed at a cycle boundary while traffic runs.

```
            AXI4 slave (512b, AWUSER = TPH/RID/PASID)             APB4
                 |                                                  |
            +----v------+   +------------+   +-----------+    +-----v------+
 AW/W/B --> | ingress   |-->| classify   |-->| credit    |    | registers  |
 AR/R  <--> | B records |   | TCAM, wins |   | tracker   |    | event log  |
            | read gate |   | tag table  |   | 16 x 32   |    +-----+------+
            +----+------+   +-----+------+   +-----+-----+          |
                 |                |  decision      |          +-----v------+
            +----v----------------v----------------v---+      | reconfig   |
            | write tracker, hazard CAM, channel lists |<---->| banks and  |
            | egress pick, retirement (128 entries)    |      | epochs     |
            +----+---------------+---------------------+      +------------+
                 | data buffer   |
            +----v-----+    +----v------+
            | slice    |    | memory    |
            | ports x16|    | master    |
            +----------+    +-----------+
```

## Features

- AXI4 slave with 512-bit data, INCR, FIXED, WRAP and narrow bursts split into line writes, an AW bypass so the first beat is taken with its AW, and one B per burst in AW order per ID with the worst line response.
- Steering by TPH steering tag, by 64 ternary rules on a 112-bit key, or by 16 address windows, chosen at run time, with malformed sideband logged and sent to memory.
- Tag entries with memory, stash-near-cluster and stash-home actions and a forced slice.
- Stash credits per (slice, partition) pair with fallback to memory or to a donor partition in the decision cycle.
- 16 slice ports with go-back-N NACK handling, where every NACKed stash is written to memory in its original order position.
- Memory master with 64 writes outstanding, and reads held behind pending writes to their lines.
- Double-banked tables with a commit at one cycle boundary. The old bank stays locked until no old-epoch line can still reach a slice or read a table (a stash until its ACK, a memory write until it is picked for the memory port), with shrink, drain and NACK drain redirects to memory.
- APB4 registers with per-partition stash and fallback counters, a 16-entry error log and an interrupt.

What is seen at the ports and registers is specified in the [Bingley-SSU interface specification](doc/interface.rst). Software uses the C register header in `include/`.

## Build and test

```
make lint elab test
```

This is the test command. CI runs it through `.ci/run`, followed by `make coverage`, `make formal` and `make mutants`. Other targets:

| target | what it does |
|---|---|
| `lint` | Verilator `-Wall` and slang, with slang's unused port, variable and net checks, on the shipped RTL and on the simulation set with checkers |
| `elab` | synthesis read-in of the whole design, refusing latches, loops, undriven and multiply driven nets |
| `test` | unit testbenches, then every top-level test in `dv/tests/list.txt`, up to `JOBS` at a time (one per core unless `JOBS` is given) |
| `coverage` | unit testbenches and top-level tests under Verilator, with line and branch coverage of `rtl/bss_*.sv` and the test plan's cover points |
| `formal` | SymbiYosys proofs, described in the [formal verification notes](doc/formal.rst) |
| `mutants` | the deliberate one-line faults of `dv/mutants/mutants.tsv`, each on a copy of the RTL |
| `model` | the Murphi models of the NACK exchange and the tracker pipeline (needs the `rumur` package, outside CI) |
| `synth` | synthesis of the full design at 480 MHz, slow corner |
| `pnr` | `pnr-layout`, `pnr-equiv` and `pnr-gates` below, outside CI |
| `pnr-layout` | every unit through synthesis and the OpenROAD flow scripts on ASAP7 to a routed layout, unit by unit, with one config and one SDC in `syn/layout/` |
| `pnr-equiv` | equivalence of every routed unit netlist with its RTL |
| `pnr-gates` | the smoke test in the C++ testbench on the synthesized netlist of the whole design, and a reset from unknown state in the four-state simulator |

The tools that run each step, with their versions, are listed in the [tools notes](tools/README.rst) in `tools/`.

## Layout

| folder | contents |
|---|---|
| `rtl/` | the design, file lists `bss.f` (shipped) and `bss_sim.f` (with macro models and checkers), bound checkers in `rtl/checkers/` |
| `dv/` | unit testbenches (`dv/unit/`), the C++ top-level testbench (`dv/tb/`), reference model (`dv/model/`), tests (`dv/tests/`), gate-level reset test (`dv/gates/`), Murphi models (`dv/murphi/`), mutants (`dv/mutants/`) |
| `formal/` | SymbiYosys jobs and harnesses |
| `syn/` | timing constraints of the full design, and the layout config, constraints and report script in `syn/layout/` |
| `doc/` | interface specification, microarchitecture, design review, verification plan, model checking and formal notes |
| `include/` | C register header |
| `tools/` | everything specific to the team's simulator, synthesis, router and equivalence tools |

## Measured results

All figures below were measured on the design as committed. Targets are the requirements' figures.

| figure | target | measured | source |
|---|---|---|---|
| AW accepted to slice request, idle block | at most 8 cycles | 8 cycles | `make test` (`perf_latency`) |
| acceptance over 20,000 cycles of the 95% stream (256 IDs) | at least 95% | 99.11% | `make test` (`perf_acceptance`) |
| acceptance of the one-ID stream (one-line bursts, one slice) | at least 95% | 100.00% | `make test` (`perf_acceptance_one_id`) |
| acceptance of the 16-ID stream | none | 54.37% | `make test` (`perf_acceptance_16id`) |
| ingress stall cycles caused by a commit under full traffic | 0 | 0 | `make test` (`perf_commit_stall`) |
| last old-epoch acceptance to old bank release | at most 256 cycles | 122 cycles | `make test` (`perf_release`) |
| the same after a one-ID chain over two slices, 80 lines | at most 256 cycles | 242 cycles | `make test` (`perf_release_chain_80`) |
| the same, 126 lines | at most 256 cycles | 292 cycles (missed, see known issues) | `make test` (`perf_release_chain_126`) |
| line and branch coverage of `rtl/bss_*.sv` | 90% each | 100.0% (1,752 of 1,752) of line points, 99.8% (5,692 of 5,703) of branch points | `make coverage` |
| mutants killed | 30, at most two waived | 28 killed, 2 waived as equivalent | `make mutants` |
| worst setup slack at 480 MHz (2,083 ps), slow corner, after synthesis | 0 ps or more | +34.5 ps | `make synth` |
| units laid out with every net routed, no DRC violation and no negative slack at WC and BC | all | 9 of 10 (the write tracker misses setup at WC by 3.0 ps) | `make pnr-layout` |
| routed unit netlists proved equal to their RTL | all | 10 of 10 | `make pnr-equiv` |
| smoke test on the synthesized netlist, and reset from unknown state | pass | both pass | `make pnr-gates` |

Synthesis of the full design (`make synth`, ASAP7 slow corner, with the tag-table and data-buffer macros):

| unit | cells | area (um2) | worst slack (ps) | failing endpoints |
|---|---|---|---|---|
| write tracker | 207,803 | 27,857.9 | +34.5 | 0 |
| data buffer (macros) | 10 | 2,476.8 | +88.6 | 0 |
| classify path | 199,038 | 32,510.4 | +171.5 | 0 |
| ingress | 27,388 | 4,111.0 | +178.9 | 0 |
| read gate | 11,919 | 1,562.7 | +197.8 | 0 |
| registers | 23,787 | 4,740.7 | +328.7 | 0 |
| slice ports (16) | 149,925 | 23,668.7 | +391.3 | 0 |
| memory master | 10,914 | 1,705.3 | +406.0 | 0 |
| reconfiguration | 747 | 104.5 | +456.0 | 0 |
| event log | 2,854 | 539.4 | +582.1 | 0 |
| top level and reset synchronizer | 46,059 | 4,281.8 | | 0 |
| total | 680,444 | 103,559.3 | +34.5 | 0 |

The worst paths run in the write tracker's egress pick, from the list-head flags through the 17-channel round robin into the pick index (+34.5 to +79.2 ps), and from the pick into the data buffer's read address (+88.6 ps). Runs on designs that differ only in small ways have moved the tracker's worst slack by 25 ps and more.

Layout (`make pnr-layout`, ASAP7, 2,083 ps at the WC and BC corners). The design is about 680,000 cells, so each unit is laid out as its own top from the one config and SDC in `syn/layout/`. Every unit runs at full size. The reconfiguration manager, the data buffer, the classify path and the write tracker each have one flow setting of their own (utilization, pin spacing or port buffering), listed in the Makefile. The slice port is laid out once (`SLICE=0`), because the 16 ports differ only in that constant. Each unit's ports take the full design's budgets (30% of the period outside the unit on inputs and outputs) against a virtual clock that follows the unit's clock tree, and the unit's reset input takes 10%, because it comes straight from the reset synchronizer's flop. Paths between units are timed only by `make synth`.

| unit | size | cells | area (um2) | setup slack WC (ps) | hold slack BC (ps) | DRC violations | unrouted nets | equivalent to RTL |
|---|---|---|---|---|---|---|---|---|
| event log | full | 7,481 | 929.8 | +695.7 | +22.8 | 0 | 0 | yes |
| reconfiguration | full | 2,479 | 210.5 | +524.6 | +26.8 | 0 | 0 | yes |
| memory master | full | 18,180 | 2,220.3 | +609.8 | +23.1 | 0 | 0 | yes |
| slice port | full, `SLICE=0` | 13,753 | 1,829.6 | +947.1 | +20.4 | 0 | 0 | yes |
| read gate | full | 19,271 | 2,199.6 | +617.1 | +28.4 | 0 | 0 | yes |
| registers | full | 46,570 | 6,607.5 | +66.5 | +20.4 | 0 | 0 | yes |
| data buffer (9 macros) | full | 2,870 | 2,727.2 | +1,135.9 | +23.4 | 0 | 0 | yes |
| classify path (TCAM, windows, tag table with 8 macros, slice select, credits) | full | 246,942 | 37,510.2 | +162.1 | +31.5 | 0 | 0 | yes |
| ingress with burst records | full | 35,571 | 4,777.3 | +478.8 | +18.6 | 0 | 0 | yes |
| write tracker | full | 302,975 | 36,828.2 | -3.0 | +11.2 | 0 | 0 | yes |

Equivalence is proved by `make pnr-equiv` with registers matched by function and both designs started from two reset cycles. The memory master, slice port and read gate contain a FIFO whose depth is not a power of two, whose RTL reads past its last entry, so for these units an unknown value in the RTL may take any value (a weaker claim than for the others). The synthesized netlist of the whole design (about 680,000 cells) builds in the C++ testbench with the ASAP7 cell models and passes the smoke test, and in the four-state simulator it leaves reset from unknown state with every valid and ready output, BVALID, RVALID, PREADY, PSLVERR and irq known for the 400 cycles checked (`make pnr-gates`).

## Known issues

- `perf_release_chain_126` misses the 256-cycle old bank release limit at 292 cycles. Its 124 memory lines need two memory round trips with 64 writes outstanding, which alone takes about 251 cycles. By the same sum a one-ID chain of more than about 90 memory lines cannot meet the limit on these interfaces.
- Synthesis closes 480 MHz with +34.5 ps of worst setup slack, about 1.7% of the period, short of the few percent wanted as a layout margin. The write tracker's egress pick took two rounds of restructuring from -64.6 ps and varies by tens of picoseconds between near-identical runs. Paths between units are timed by synthesis only, because the units are laid out one by one.
- The write tracker's unit layout misses setup at WC by 3.0 ps (`make pnr-layout`), with every net routed, no DRC violation and hold met. The path runs from the pick index register through the 128-entry read of the picked entry to the `trk_all_pick_c7` output, which must arrive within the 70% of the period that the unit's output budget leaves. In the whole design that output goes straight into the slice ports' and memory master's registers. Earlier tracker layouts gave -54.5 ps and -8.7 ps on older RTL, and +2.6 ps on the RTL before the unpark of a parked ID successor was added.
- The write tracker's landing bound is proved only bounded, for four entries without NACKs or commits. The simulation bound of 35,072 cycles at full size rests on an argument that ignores picks held back by a port's outstanding limit, and catches a hang but not a slow path. The tracker's other proofs are at four entries, and eight entries did not finish in 20 minutes.
- The burst record's wait bound is checked to 15 cycles, and its other properties are proved by induction at 8 records. The credit tracker is proved for three fixed (slice, partition) pairs, and the arbiter at 128 requests and FIFOs deeper than 8 are not proved.
- The Murphi pipeline model drops a stopped or stale unpark choice and does not skip its last choice, where the design keeps the stopped choice and skips. No model run counts cycles, so the redirect rate and the unpark wait bound rest on the unit testbench and simulation assertions.
- The unpark wait bound is asserted in every simulation, but no test drives a ready entry close to that bound.

# Bingley-SSU

This is release 1.0 of the block with SECDED protection of the steering-tag table, per-partition bandwidth regulators and a second upstream port added. Its known issues are listed at the end of this file.

Bingley-SSU is an I/O stash steering unit for a 16-slice last-level cache. It takes 64-byte posted writes from two PCIe root ports' AXI4 bridges on two identical upstream ports, classifies one line per cycle through 64 ternary rules, 16 address windows and a double-banked 1,024-entry steering-tag table, and sends each line exactly once to one LLC slice as a stash or to the memory controller. Order is kept per AXI ID and per line across all 17 downstream channels, with 128 writes in flight and per-slice stash credits for 32 partitions. Tables are committed at a cycle boundary while traffic runs.

```
   port 0 AXI4 slave     port 1 AXI4 slave (512b, AWUSER = TPH/RID/PASID)   APB4
        |                     |                                               |
   +----v------+         +----v------+                                  +-----v------+
   | ingress 0 |         | ingress 1 |                                  | registers  |
   | B records |         | B records |                                  | event log  |
   | read gate |         | read gate |                                  +-----+------+
   +----+------+         +----+------+                                        |
        |  holding registers  |                                         +-----v------+
   +----v---------------------v----+   +------------+   +-----------+   | reconfig   |
   | ingress arbiter, C0 select    |-->| classify   |-->| credits,  |   | banks and  |
   +----+--------------------------+   | TCAM, wins |   | regulators|   | epochs     |
        |                              | tag table  |   +-----+-----+   +-----^------+
        |                              +-----+------+         |               |
   +----v------------------------------------v----------------v---+           |
   | write tracker, hazard CAM, channel lists, egress pick,       |<----------+
   | retirement (128 entries)                                      |
   +----+---------------+-------------------------------------------+
        | data buffer   |
   +----v-----+    +----v------+
   | slice    |    | memory    |  reads of both ports, R back by RID
   | ports x16|    | master    |
   +----------+    +-----------+
```

## Features

- Two identical AXI4 slave ports with 512-bit data, INCR, FIXED, WRAP and narrow bursts split into line writes, an AW bypass so the first beat is taken with its AW, and one B per burst in AW order per ID with the worst line response, each port with its own 128 burst records.
- An ingress arbiter with a one-line holding register per port: one line per cycle into the shared pipeline, older lines first and round robin between lines accepted in the same cycle, so lines enter in acceptance order across ports and two saturated ports share the pipeline evenly. No ready of one port depends on the other port's inputs, and one port alone keeps the full rate and latency. Order is kept per port and AXI ID, and per line across both ports.
- Steering by TPH steering tag, by 64 ternary rules on a 112-bit key, or by 16 address windows, chosen at run time, with malformed sideband logged and sent to memory.
- Tag entries with memory, stash-near-cluster and stash-home actions and a forced slice.
- SECDED on every tag-table word, a (39,32) Hsiao code checked inside the lookup stages, so the latency and one lookup per cycle stand. A one-bit error is corrected, and a line that finds a two-bit error goes to memory and is logged, unless an earlier uncorrectable error is still flagged. Check bits C0 and C1 are stored inverted, so a RAM macro whose read data is stuck at 0 or at 1 reads as uncorrectable. Correction and error counters, a status register with the bank and index of the latest errors, two interrupt causes, corrected APB reads of the shadow table and an injection mask for planting errors come with it.
- Stash credits per (slice, partition) pair with fallback to memory or to a donor partition in the decision cycle.
- A token-bucket bandwidth regulator per partition, with banked enable, RATE, BURST and refill period. A line of a partition whose bucket is empty goes to memory in the decision cycle, in both fallback modes and without stalling ingress, and a donor stash must pass the donor's own regulator. The regulator follows the decisions across a commit, so every line is decided with its own epoch's settings. Per-partition throttle counters and a live register of empty buckets come with it.
- 16 slice ports with go-back-N NACK handling, where every NACKed stash is written to memory in its original order position.
- Memory master with 64 writes outstanding, and reads of both ports held behind pending writes of either port to their lines, including lines waiting in a holding register. Memory IDs are 9 bits, with the port above the ARID, and read data returns to the port the RID names.
- Double-banked tables with a commit at one cycle boundary. The old bank stays locked until no old-epoch line can still reach a slice or read a table (a stash until its ACK, a memory write until it is picked for the memory port), with shrink, drain and NACK drain redirects to memory.
- APB4 registers with per-partition stash, fallback and throttle counters, a 16-entry error log whose entries name the upstream port, and an interrupt with four causes.

What is seen at the ports and registers is specified in the [Bingley-SSU interface specification](doc/interface.rst). Software uses the C register header in `include/`.

## Build and test

```
make lint elab test
```

This is the test command. CI runs it through `.ci/run`, followed by `make coverage`, `make formal` and `make mutants`. A full `.ci/run` on a clean clone of this design, with all six targets, took 43 minutes on an 8-core machine while unit layouts ran beside it. Other targets:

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
| the same with a corrected one-bit error in every tag word used | at most 8 cycles | 8 cycles | `make test` (`perf_latency_ecc`) |
| acceptance over 20,000 cycles of the 95% stream (256 IDs) | at least 95% | 99.05% | `make test` (`perf_acceptance`) |
| the same with a corrected one-bit error in every tag word used | at least 95% | 98.91% | `make test` (`perf_acceptance_ecc`) |
| acceptance of the one-ID stream (one-line bursts, one slice) | at least 95% | 100.00% | `make test` (`perf_acceptance_one_id`) |
| acceptance of the regulated 95% stream, every regulator on | at least 95% | 98.76% | `make test` (`perf_acceptance_regulated`) |
| AW accepted to slice request, idle block, every regulator on | at most 8 cycles | 8 cycles | `make test` (`perf_latency_regulated`) |
| acceptance of the 16-ID stream | none | 53.73% | `make test` (`perf_acceptance_16id`) |
| ingress stall cycles caused by a commit under full traffic | 0 | 0 | `make test` (`perf_commit_stall`) |
| last old-epoch acceptance to old bank release | at most 256 cycles | 22 cycles | `make test` (`perf_release`) |
| the same after a one-ID chain over two slices, 80 lines | at most 256 cycles | 142 cycles | `make test` (`perf_release_chain_80`) |
| the same, 126 lines | at most 256 cycles | 191 cycles | `make test` (`perf_release_chain_126`) |
| the same, 128 old-epoch memory lines in flight at the commit | at most 256 cycles | 100 cycles | `make test` (`perf_release_full_memory`) |
| the same, 128 old-epoch stashes to one slice with four NACKs | at most 256 cycles | 225 cycles | `make test` (`perf_release_nack`) |
| the same under ready backpressure, each commit of the random commit tests | measured only | worst 323 cycles, means 126 to 241 cycles per test | `make test` (`random_*`) |
| line and branch coverage of `rtl/bss_*.sv` | 90% each | 100.0% (2,048 of 2,048) of line points, 99.9% (6,497 of 6,506) of branch points, every cover point hit | `make coverage` |
| mutants killed | 30, at most two waived | 42 of 44 killed, 2 waived as equivalent | `make mutants` |
| worst setup slack at 480 MHz (2,083 ps), slow corner, after synthesis | at least +100 ps | +48.2 ps, missed (see known issues) | `make synth` |
| units laid out with every net routed, no DRC violation and no negative slack at WC and BC | all | 9 of 10, the write tracker misses setup at WC by 6.0 ps (see known issues) | `make pnr-layout` (see below) |
| routed unit netlists proved equal to their RTL | all | 10 of 10 | `make pnr-equiv` (see below) |
| smoke test on the synthesized netlist, and reset from unknown state | pass | both pass | `make pnr-gates` |

Synthesis of the full design (`make synth`, ASAP7 slow corner, with the tag-table, data-buffer and tracker payload macros):

| unit | cells | area (um2) | worst slack (ps) | failing endpoints |
|---|---|---|---|---|
| read gate | 12,158 | 1,584.1 | +48.2 | 0 |
| classify path (tag table with 16 macros, regulators) | 211,873 | 37,214.0 | +50.3 | 0 |
| ingress | 27,452 | 4,138.2 | +111.5 | 0 |
| write tracker (with its 2 payload macros) | 193,996 | 27,129.8 | +134.9 | 0 |
| registers | 34,288 | 6,537.6 | +147.3 | 0 |
| event log | 4,299 | 640.2 | +480.0 | 0 |
| data buffer (macros) | 9 | 2,476.7 | +493.1 | 0 |
| slice ports (16) | 152,002 | 23,727.1 | +587.7 | 0 |
| memory master | 10,318 | 1,638.0 | +673.0 | 0 |
| reconfiguration | 747 | 105.1 | +700.2 | 0 |
| top level and reset synchronizer | 48,082 | 4,372.8 | | 0 |
| total | 695,224 | 109,563.6 | +48.2 | 0 |

The five worst path groups are AXI ARVALID into the read gate's slot requests (+48.2 ps), APB write data through the tag-table encoder into the macro write data (+50.3 ps), the AXI write address into the ingress beat register (+111.5 ps), the tracker's link table into the egress scheduler's pickable bits (+134.9 ps) and the register block's throttle counters (+147.3 ps). The first three start at block inputs, which take 30% of the period. The write tracker's unpark paths into the egress scheduler's held bits gave +44.6 ps before the unpark choice kept a decoded copy of its channel, selected by the registered group index, and they no longer appear among the worst paths. The regulator's worst path in a synthesis of the classify path alone has +378.3 ps (`make synth TOPS=bss_classify`).

Layout (`make pnr`, ASAP7, 2,083 ps at the WC and BC corners). The design is about 670,000 cells, so each unit is laid out as its own top from the one config and SDC in `syn/layout/`. Every unit runs at full size. The reconfiguration manager, the data buffer, the classify path and the write tracker have flow settings of their own (utilization, pin spacing, port buffering and the tracker's egress pins), listed in the Makefile. The slice port is laid out once (`SLICE=0`), because the 16 ports differ only in that constant. Each unit's ports take the full design's budgets (30% of the period outside the unit on inputs and outputs) against a virtual clock that follows the unit's clock tree, and the unit's reset input takes 10%, because it comes straight from the reset synchronizer's flop. Paths between units are timed only by `make synth`. The units that the regulators and the ECC hardening changed (the classify path and the registers), the write tracker after its unpark restructure, and the reconfiguration manager, whose bank configuration input gained the regulator settings, were laid out again on the design as committed, by calls of `make pnr-layout` and `make pnr-equiv` with `PNR_UNITS` naming them. The event log and the slice port rows come from the tag-table ECC work, and the four other units are unchanged since release 1.0, whose call of `make pnr` gave their rows.

| unit | size | cells | area (um2) | setup slack WC (ps) | hold slack BC (ps) | DRC violations | unrouted nets | equivalent to RTL |
|---|---|---|---|---|---|---|---|---|
| event log | full | 8,799 | 1,089.7 | +661.5 | +20.4 | 0 | 0 | yes |
| reconfiguration | full | 2,481 | 210.7 | +527.6 | +26.9 | 0 | 0 | yes |
| memory master | full | 17,332 | 2,166.9 | +638.2 | +23.6 | 0 | 0 | yes |
| slice port | full, `SLICE=0` | 14,074 | 1,855.1 | +958.3 | +25.7 | 0 | 0 | yes |
| read gate | full | 19,340 | 2,205.4 | +673.6 | +22.5 | 0 | 0 | yes |
| registers (with the throttle counters) | full | 82,310 | 10,532.7 | +203.7 | +19.3 | 0 | 0 | yes |
| data buffer (9 macros) | full | 2,870 | 2,727.2 | +1,135.9 | +23.4 | 0 | 0 | yes |
| classify path (TCAM, windows, tag table with 16 macros and their decoders, slice select, credits, regulators) | full | 275,448 | 43,864.4 | +65.1 | +29.1 | 0 | 0 | yes |
| ingress with burst records | full | 35,571 | 4,777.3 | +478.8 | +18.6 | 0 | 0 | yes |
| write tracker (2 payload macros) | full | 297,955 | 36,411.6 | -6.0 | +30.8 | 0 | 0 | yes |

Equivalence is proved by `make pnr-equiv` with registers matched by function and both designs started from two reset cycles. An unknown value in the RTL must match the netlist for every value it could take, so no unit may leave a read undefined. All ten routed unit netlists were proved equal to their RTL. In this work the classify path, with its 16 tag-table macros compared at their pins, took 498 s, the write tracker 330 s, the registers 33 s and the reconfiguration manager 10 s. The synthesized netlist of the whole design (695,224 cells, from `make synth`) builds in the C++ testbench with the ASAP7 cell models and passes the smoke test, and in the four-state simulator it leaves reset from unknown state with every valid and ready output, BVALID, RVALID, PREADY, PSLVERR and irq known for the 400 cycles checked (`make pnr-gates`).

## Known issues

- Synthesis closes 480 MHz with +48.2 ps of worst setup slack (`make synth`), short of the +100 ps margin target. Two restructures of the write tracker's unpark choice took its paths into the egress scheduler's held bits off the worst list (the tracker's worst path went from +44.6 ps to +134.9 ps in this run). The full design gave +69.3 ps after the first and +81.3 ps after the second, before the regulators joined it, and +48.2 ps on the design as committed. The worst paths now start at block inputs (AXI ARVALID into the read gate, APB write data into the tag-table macros, the AXI write address into the ingress), and the figure moves with small changes anywhere in the design. This miss is listed after the two attempts. Paths between units are timed only by synthesis, because the units are laid out one by one.
- The write tracker's layout after its unpark restructure misses setup at WC by 6.0 ps (`make pnr-layout`), with 0 DRC violations, every net routed and +30.8 ps of hold slack at BC. The failing path runs from `sp_trk_ready` through the egress pick to `trk_dbuf_read_index_c6`, an input-to-output path that the unit's port budgets give only 40% of the period. Its worst internal path, the parked bits into the egress scheduler's held bits, has +13.0 ps. Release 1.0's tracker layout had +75.1 ps before the restructure. One layout was run in this work.
- The regulator proof holds REFILL_PERIOD at 0 or 1 in its induction, because the period counter is not at the unit's pins. Longer periods are checked for 5 cycles from reset with every setting free, and to the cycle over a full 65,535-cycle period by the unit testbench.
- The write tracker's landing bound is proved only bounded, at four entries: 13 cycles for three lines without NACKs or commits, 34 cycles for lines that keep coming, 17 cycles for two lines with NACKs and a commit (`make formal`), and 33 cycles for three lines with NACKs and a commit in a run of 442 s outside `make formal`. The simulation bound of 35,072 cycles at full size rests on an argument that ignores picks held back by a port's outstanding limit, and catches a hang but not a slow path. Eight entries did not finish in 20 minutes.
- The burst record's wait bound is checked to 15 cycles, and its other properties are proved by induction at 8 records. The credit tracker is proved for three fixed (slice, partition) pairs, and the arbiter at 128 requests and FIFOs deeper than 8 are not proved.
- The Murphi pipeline model follows the design's unpark and redirect choices, including the kept stopped choice and the skip of the last choice, and finds no error. It leaves out the unpark of a parked ID successor and counts no cycles, so the redirect rate and the unpark wait bound rest on the unit testbench and simulation assertions. Its two-entry run took 244 s of its 300 s budget on a quieter machine. In this work both of its runs ran past the budget on the same machine with a load average near 38 on eight cores, while the NACK exchange model, brought to the NACK drain, passed in 99 s, so `make model` did not pass as a whole here.
- The unpark wait bound is asserted in every simulation. The tracker unit case that drives it reaches 61 of the 130 choices allowed, and a copy with both round-robin pointers frozen fails it.
- The old bank release under ready backpressure is not bounded by the specification. The random tests measure up to 323 cycles.
- Mutant row M57 drifted onto the APB read's CORRECTED update in classify for one run, because the regulator lines moved the lookup's update further down than the read's. There the same fault (`ecc_status_next.corrected = 1'b0`) survived `random_ecc` seed 1. The row was moved back to the lookup's line, where it is killed, and the fault on the read's line was not run against the directed APB read tests.

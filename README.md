# Bingley-SSU

This is release 1.0 of the block with SECDED protection of the steering-tag table, per-partition bandwidth regulators, a second upstream port, PASID-scoped rule tables and stash hints for read completions added. Its known issues are listed at the end of this file.

Bingley-SSU is an I/O stash steering unit for a 16-slice last-level cache. It takes 64-byte posted writes from two PCIe root ports' AXI4 bridges on two identical upstream ports, classifies one line per cycle through 64 ternary rules, 16 address windows and a double-banked 1,024-entry steering-tag table, and sends each line exactly once to one LLC slice as a stash or to the memory controller. Order is kept per AXI ID and per line across all 17 downstream channels, with 128 writes in flight and per-slice stash credits for 32 partitions. Tables are committed at a cycle boundary while traffic runs. Reads that carry TPH can be classified through the same tables and sent to the memory side with a hint that fills their data into the LLC.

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
   | slice    |    | memory    |  reads of both ports, R back by RID,
   | ports x16|    | master    |  read table (128), hint slots (32)
   +----------+    +-----------+
```

## Features

- Two identical AXI4 slave ports with 512-bit data, INCR, FIXED, WRAP and narrow bursts split into line writes, an AW bypass so the first beat is taken with its AW, and one B per burst in AW order per ID with the worst line response, each port with its own 128 burst records.
- An ingress arbiter with a one-line holding register per port: one line per cycle into the shared pipeline, older lines first and round robin between lines accepted in the same cycle, so lines enter in acceptance order across ports and two saturated ports share the pipeline evenly. No ready of one port depends on the other port's inputs, and one port alone keeps the full rate and latency. Order is kept per port and AXI ID, and per line across both ports.
- Steering by TPH steering tag, by 64 ternary rules on a 112-bit key, or by 16 address windows, chosen at run time, with malformed sideband logged and sent to memory.
- Stash hints for read completions. With MODE.READ_HINT set, every AR is classified once, as the line of its start address, through the shared classify pipeline (reads and writes alternate when both want it), and its hint (slice or home slices, partition, effective way mask) goes out on the memory port's ARUSER. Rules and windows have READ and WRITE enables that reset to writes only. A hinted read of a regulated partition takes one token per line it covers, down to -63. The memory master keeps a 128-entry read table in order per memory ID and 32 hint slots. A write line that falls in the range of a queued or outstanding hinted read goes to memory, so a fill never hides it. A commit that shrinks a partition clears the hints of its queued reads and marks its outstanding ones, and STATUS.HINT_DRAIN shows when those fills are done. Per-partition READ_HINT_COUNT and a HINT_DROPPED counter come with it. With READ_HINT clear, reads pass through as before, and each port's AR queue now holds eight.
- Scopes for virtual functions and PASID tenants: 32 banked scope entries, each matching a requester ID and a PASID under masks, with its own steering mode and a range of tag entries (TAG_BASE and TAG_SIZE). A scoped line in TPH mode uses tag index TAG_BASE + ST modulo 1,024, and an ST outside its scope's range is malformed sideband that goes to memory. Every rule has a scope class (unscoped lines only, every line, or one scope), applied inside the one rule priority order, so a host rule never reaches a tenant's lines unless software marks it for every line. A sticky per-scope bit lets each scope put one entry in the error log per clear for the errors of its own sideband and tag entries (a steering tag outside its range, TPH absent with PH or ST set, a reserved action), and a per-scope counter counts every one. Only an offered error sets the bit, so a clear always re-arms the log. With no valid scope every line is decided as before, and the scope compare adds no stage.
- Tag entries with memory, stash-near-cluster and stash-home actions and a forced slice.
- SECDED on every tag-table word, a (39,32) Hsiao code checked inside the lookup stages, so the latency and one lookup per cycle stand. A one-bit error is corrected, and a line that finds a two-bit error goes to memory and is logged, unless an earlier uncorrectable error is still flagged. Check bits C0 and C1 are stored inverted, so a RAM macro whose read data is stuck at 0 or at 1 reads as uncorrectable. Correction and error counters, a status register with the bank and index of the latest errors, two interrupt causes, corrected APB reads of the shadow table and an injection mask for planting errors come with it.
- Stash credits per (slice, partition) pair with fallback to memory or to a donor partition in the decision cycle.
- A token-bucket bandwidth regulator per partition, with banked enable, RATE, BURST and refill period. A line of a partition whose bucket is empty goes to memory in the decision cycle, in both fallback modes and without stalling ingress, and a donor stash must pass the donor's own regulator. The regulator follows the decisions across a commit, so every line is decided with its own epoch's settings. Per-partition throttle counters and a live register of empty buckets come with it.
- 16 slice ports with go-back-N NACK handling, where every NACKed stash is written to memory in its original order position.
- Memory master with 64 writes outstanding, and reads of both ports held behind pending writes of either port to their lines, including lines waiting in a holding register. Memory IDs are 9 bits, with the port above the ARID, and read data returns to the port the RID names.
- Double-banked tables with a commit at one cycle boundary. The old bank stays locked until no old-epoch line can still reach a slice or read a table (a stash until its ACK, a memory write until it is picked for the memory port), with shrink, drain and NACK drain redirects to memory.
- APB4 registers with per-partition stash, fallback, throttle and read hint counters, a 16-entry error log whose entries name the upstream port, the scope and whether a read raised them, and an interrupt with four causes.

What is seen at the ports and registers is specified in the [Bingley-SSU interface specification](doc/interface.rst). Software uses the C register header in `include/`.

## Build and test

```
make lint elab test
```

This is the test command. CI runs it through `.ci/run`, side by side with `make coverage`, `make formal` and `make mutants`, which use separate build folders. Each step writes its own log to `build/ci/`, which is printed once the step has ended, and CI fails if any step fails. The test step's harness build and the mutant builds share one compiler cache, and coverage starts its top-level build before the unit testbenches. `.ci/run` on a clean clone of commit 19467fd (the RTL with the unit reset stages), with an empty HOME on an 8-core machine, took 45 minutes 16 s, with a full synthesis, the write tracker's layout equivalence and the gate-level tests running beside it for most of that time. Formal ended after 13 minutes, mutants after 19, coverage after 37 and the top-level tests after 45, so the test step bounds the run. `make lint elab test` gave 199 passed, 0 failed, `make mutants` 72 rows with 70 killed and 2 waived, and `make coverage` and `make formal` passed.

Formal runs at a raised priority in CI, because its longest proofs are single solver processes and each proof file must end within 2,400 s. The regulator's induction closes at depth 2 with helper invariants that tie the harness's copies of the next bank and settings to the unit's registers, and the `bss_bw_regulator` file took 157 s (345 CPU seconds) in `make formal FORMAL_PROOFS=bss_bw_regulator FORMAL_JOBS=1`, against 1,107 s at depth 3 before. `make mutants` runs up to `MUTANT_JOBS` rows at a time (one per core unless given). The top-level rows take the testbench objects from a compiler cache, which a build of the unchanged design fills first. With a warm cache, the testbench build of a mutant copy (`make top-results` with an empty list, as `make mutants` runs it) took 23 s at `JOBS=3`, against 58 s without the cache.

Other targets:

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

All figures below were measured on the design as committed. Targets are the requirements' figures. Single-port figures are for port 0 with port 1 idle unless a row names port 1.

| figure | target | measured | source |
|---|---|---|---|
| AW accepted to slice request, idle block | at most 8 cycles | 8 cycles | `make test` (`perf_latency`) |
| the same on port 1, port 0 idle | at most 8 cycles | 8 cycles | `make test` (`perf_latency_port1`) |
| the same with a corrected one-bit error in every tag word used | at most 8 cycles | 8 cycles | `make test` (`perf_latency_ecc`) |
| acceptance over 20,000 cycles of the 95% stream (256 IDs) | at least 95% | 99.15% | `make test` (`perf_acceptance`) |
| the same on port 1, port 0 idle | at least 95% | 99.15% | `make test` (`perf_acceptance_port1`) |
| both ports saturated, each with its own 95% stream, total acceptance | at least 95% | 99.67% | `make test` (`perf_dual_acceptance`) |
| the same run, each port's share of the lines | 48% to 52% | 50.00% and 50.00% (9,967 of 19,934 lines each) | `make test` (`perf_dual_acceptance`) |
| acceptance with a corrected one-bit error in every tag word used | at least 95% | 98.75% | `make test` (`perf_acceptance_ecc`) |
| acceptance of the one-ID stream (one-line bursts, one slice) | at least 95% | 100.00% | `make test` (`perf_acceptance_one_id`) |
| acceptance of the regulated 95% stream, every regulator on | at least 95% | 99.06% | `make test` (`perf_acceptance_regulated`) |
| AW accepted to slice request, idle block, every regulator on | at most 8 cycles | 8 cycles | `make test` (`perf_latency_regulated`) |
| AW accepted to slice request, idle block, every line scoped | at most 8 cycles | 8 cycles on either port | `make test` (`perf_latency_scoped`, also on port 1) |
| acceptance of the 95% stream with every line scoped (ten scopes by RID and PASID, MODE.STEER off) | at least 95% | 99.00% | `make test` (`perf_acceptance_scoped`) |
| both ports saturated with every line scoped (scopes per port and one shared), total acceptance | at least 95% | 99.59%, each port 50.00% | `make test` (`perf_dual_acceptance_scoped`) |
| AW accepted to slice request, idle block, MODE.READ_HINT on, no reads | at most 8 cycles | 8 cycles | `make test` (`perf_latency_read_hint`) |
| acceptance of the 95% stream, MODE.READ_HINT on, no reads | at least 95% | 99.06% | `make test` (`perf_acceptance_read_hint`) |
| mixed stream, one hinted AR per four bursts | none | 90.92% write acceptance, 0.091 ARs per cycle (1,260 hinted reads in 20,000 cycles) | `make test` (`perf_mixed_read_hint`) |
| single-line reads of one port, ARVALID always high | none | 1.000 ARs per cycle with read hints off and on | `make test` (`perf_read_rate`) |
| acceptance of the 16-ID stream | none | 54.10% | `make test` (`perf_acceptance_16id`) |
| ingress stall cycles caused by a commit under full traffic | 0 | 0 | `make test` (`perf_commit_stall`) |
| the same with both ports saturated, against the same run without the commit | 0 | 0 | `make test` (`perf_dual_commit_stall`) |
| the same with every line scoped and each commit moving every scope | 0 | 0 | `make test` (`perf_commit_stall_scoped`) |
| the same with both ports saturated and every line scoped, against the same run without the commit | 0 | 0 | `make test` (`perf_dual_commit_stall_scoped`) |
| the same on one port with MODE.READ_HINT on | 0 | 0 | `make test` (`perf_stall_read_hint`) |
| last old-epoch acceptance to old bank release | at most 256 cycles | 22 cycles | `make test` (`perf_release`) |
| the same with every line scoped and the commit moving the scope's tag range | at most 256 cycles | 22 cycles | `make test` (`perf_release_scoped`) |
| the same with hinted reads in flight | at most 256 cycles | 22 cycles | `make test` (`perf_release_read_hint`) |
| the same with both ports saturated | at most 256 cycles | 110 cycles (worst of four commits) | `make test` (`perf_dual_commit_stall`) |
| the same with both ports saturated and every line scoped | at most 256 cycles | 117 cycles | `make test` (`perf_dual_commit_stall_scoped`) |
| the same when the last old-epoch line waits in a holding register behind a full tracker | at most 256 cycles | 140 cycles (worst round) | `make test` (`dual_release_held`) |
| the same after a one-ID chain over two slices, 80 lines | at most 256 cycles | 142 cycles | `make test` (`perf_release_chain_80`) |
| the same, 126 lines | at most 256 cycles | 191 cycles | `make test` (`perf_release_chain_126`) |
| the same, 128 old-epoch memory lines in flight at the commit | at most 256 cycles | 101 cycles | `make test` (`perf_release_full_memory`) |
| the same, 128 old-epoch stashes to one slice with four NACKs | at most 256 cycles | 225 cycles | `make test` (`perf_release_nack`) |
| the same under ready backpressure, each commit of the random commit tests | measured only | worst 362 cycles, means 116.5 to 245.2 cycles per test | `make test` (`random_*`) |
| one port holds RREADY low for 200 cycles, the other port's first read data | measured only | 216 cycles after the stall began, all its reads done 39 cycles after it ended | `make test` (`dual_rready_stall`) |
| line and branch coverage of `rtl/bss_*.sv` | 90% each | 99.8% (2,551 of 2,556) of line points, 98.9% (8,500 of 8,592) of branch points, every cover point hit | `make coverage` |
| mutants killed | 30, at most two waived | 70 of 72 killed, 2 waived as equivalent | `make mutants` |
| worst setup slack at 480 MHz (2,083 ps), slow corner, after synthesis | at least +100 ps | +94.3 ps, no failing endpoint, margin missed (see known issues) | `make synth` |
| recovery slack of the reset release, from the synchronizer to the 28 unit reset stages, slow corner, after synthesis | not negative | +1,788.2 ps, all 28 stages reached | `make synth` |
| units laid out with every net routed, no DRC violation and no negative setup, hold, recovery or removal slack at WC and BC | all | 12 of 12, with the write tracker at +3.7 ps (WC setup) | `make pnr-layout` (see below) |
| routed unit netlists proved equal to their RTL | all | 12 of 12, without the check for pulses on clock and reset nets (see known issues) | `make pnr-equiv` (see below) |
| smoke test on the synthesized netlist, and reset from unknown state | pass | both pass | `make pnr-gates` |

Every single-port test of `dv/tests/list.txt` runs on port 0 with port 1 idle. Of those, `smoke`, `random_stream`, `perf_latency` and `perf_acceptance` also run on port 1 with port 0 idle, and the two-port tests drive both ports.

Synthesis of the full design (`make synth`, ASAP7 slow corner, with the tag-table, data-buffer and tracker payload macros), on the RTL of commit 0b50d2a, which later commits change only in the reset stage's header comment:

| unit | cells | area (um2) | worst slack (ps) | failing endpoints |
|---|---|---|---|---|
| classify path (TCAM, scope match, tag table with 16 macros, credits, regulators, read decisions) | 251,415 | 41,483.7 | +94.3 | 0 |
| memory master (with the read table and hint slots) | 33,955 | 5,004.0 | +199.5 | 0 |
| write tracker (with its 2 payload macros) | 222,854 | 29,065.9 | +219.2 | 0 |
| registers | 65,894 | 11,768.9 | +289.1 | 0 |
| ingress, port 1 | 25,257 | 3,694.7 | +298.0 | 0 |
| read gate, port 0 | 21,893 | 2,989.3 | +304.2 | 0 |
| read gate, port 1 | 21,778 | 2,988.5 | +310.7 | 0 |
| ingress, port 0 | 25,202 | 3,683.5 | +398.6 | 0 |
| event log | 4,884 | 715.5 | +401.7 | 0 |
| data buffer (macros) | 72 | 2,482.2 | +603.1 | 0 |
| ingress arbiter | 7,807 | 1,214.2 | +710.5 | 0 |
| reconfiguration | 779 | 107.4 | +727.8 | 0 |
| hint guard | 3,035 | 381.3 | +744.4 | 0 |
| slice ports (16) | 156,947 | 24,006.9 | +745.6 | 0 |
| top level and reset synchronizer (top 72,522, reset synchronizer 3) | 72,525 | 6,210.5 | | 0 |
| total | 914,297 | 135,796.3 | +94.3 | 0 |

The design meets 480 MHz in synthesis with 0 failing endpoints, but misses the +100 ps margin (see known issues). The worst path runs from the C1 line register of the ingress arbiter into the address-window compare of classify (+94.3 ps), and the next from the last-take flag of one partition's token bucket in the bandwidth regulator through the bucket's adders (+98.8 ps). The ingress beat address steps only inside its page, and no APB input reaches a tag-table macro pin in the cycle it is sampled. Results move by tens of picoseconds from one RTL change to the next, even in untouched units. The constraints hold every net to 16 loads.

Every unit takes its reset from a stage flop of its own, which the reset synchronizer clears. The release from the synchronizer to the 28 stages crosses the block, so it is timed by `make synth`, which fails if that recovery slack is negative or if it does not reach every stage. Synthesis leaves the net unbuffered, one inverter to 28 reset pins with its wire estimated from the fan-out (+1,788.2 ps). The paths from each stage into its own unit are timed by the layout.

Layout (`make pnr`, ASAP7, 2,083 ps at the WC and BC corners). The design is about 900,000 cells, so each unit is laid out as its own top from the one config and SDC in `syn/layout/`. Every unit runs at full size. The reconfiguration manager, the data buffer, the classify path and the write tracker have flow settings of their own (utilization, pin spacing, port buffering, and the tracker's egress pins and placement density), listed in the Makefile. The ingress and the read gate are laid out once each, because the two ports' instances differ only in the port number, and the slice port once (`SLICE=0`), because the 16 ports differ only in that constant. Each unit's ports take the full design's budgets (30% of the period outside the unit on inputs and outputs) against a virtual clock that follows the unit's clock tree. A unit's reset input reaches only its reset stage flop and takes the same budgets, so recovery and removal are timed at that flop and at every flop of the buffered reset tree behind it. The data buffer has no flop with a reset. Paths between units, the reset release among them, are timed only by `make synth`. All twelve units were laid out, proved equal and run at gate level on the RTL of commit 0b50d2a, by `make pnr-layout` with two units at a time on three cores each (67 minutes for all twelve beside other jobs on eight cores, and 29 minutes for the write tracker alone once its density was set), `make pnr-equiv` calls that together named every unit, and `make pnr-gates` on the netlist of the `make synth` run above. The reconfiguration manager takes both banks' tables as pins, so its utilization is 0.3%.

| unit | size | cells | area (um2) | setup slack WC (ps) | hold slack BC (ps) | recovery slack WC (ps) | recovery slack BC (ps) | removal slack WC (ps) | removal slack BC (ps) | DRC violations | unrouted nets | equivalent to RTL |
|---|---|---|---|---|---|---|---|---|---|---|---|---|
| event log | full | 9,705 | 1,208.4 | +630.1 | +22.0 | +1,370.8 | +1,350.8 | +41.9 | +51.3 | 0 | 0 | yes (6 s) |
| reconfiguration | full | 2,557 | 216.1 | +511.0 | +28.5 | +1,394.7 | +1,384.8 | +45.7 | +40.1 | 0 | 0 | yes (6 s) |
| memory master (read table and hint slots) | full | 54,328 | 6,639.8 | +394.9 | +23.1 | +1,311.3 | +1,294.4 | +64.3 | +75.6 | 0 | 0 | yes (22 s) |
| slice port | full, `SLICE=0` | 13,570 | 1,820.4 | +904.4 | +21.5 | +1,371.0 | +1,350.3 | +38.4 | +64.1 | 0 | 0 | yes (6 s) |
| read gate | full | 30,965 | 3,812.1 | +188.1 | +20.4 | +1,350.9 | +1,336.3 | +52.1 | +74.8 | 0 | 0 | yes (17 s) |
| hint guard | full | 5,495 | 601.4 | +777.5 | +28.8 | +1,441.0 | +1,438.8 | +34.9 | +28.8 | 0 | 0 | yes (3 s) |
| registers (with the counter banks, scope tables and read hint registers) | full | 157,533 | 19,630.7 | +150.4 | +19.1 | +1,177.0 | +1,207.3 | +159.3 | +86.2 | 0 | 0 | yes (65 s) |
| data buffer (9 macros) | full | 2,870 | 2,727.2 | +1,135.9 | +23.4 | none | none | none | none | 0 | 0 | yes (2 s) |
| classify path (TCAM, scope match, windows, tag table with 16 macros and their decoders, slice select, credits, regulators, read decisions) | full | 332,205 | 49,548.6 | +82.5 | +26.8 | +983.3 | +1,157.9 | +136.3 | +78.3 | 0 | 0 | yes (392 s) |
| ingress with burst records | full | 31,034 | 4,225.4 | +460.5 | +22.4 | +1,195.3 | +1,306.2 | +68.5 | +67.4 | 0 | 0 | yes (22 s) |
| ingress arbiter (holding registers, C0 select with ARs, C1 line) | full | 13,050 | 1,567.9 | +529.8 | +22.5 | +1,379.7 | +1,354.4 | +30.1 | +41.5 | 0 | 0 | yes (6 s) |
| write tracker (2 payload macros) | full | 295,433 | 36,600.8 | +3.7 | +26.7 | +569.0 | +1,165.9 | +82.6 | +71.3 | 0 | 0 | yes (257 s) |

The setup and hold columns include recovery and removal, which are also given on their own. The write tracker has the least setup slack of the units (+3.7 ps at WC), on paths from the slice readies to the data buffer read index that pass straight through it. It is placed at a density of 0.55, which leaves room for the hold buffers of those paths. Equivalence is proved by `make pnr-equiv` with registers matched by function and both designs started from two reset cycles, and the times in the table are its own. An unknown value in the RTL must match the netlist for every value it could take, so no unit may leave a read undefined. The synthesized netlist of the whole design (914,297 cells, the same figures as the `make synth` run above) builds in the C++ testbench with the ASAP7 cell models and passes the smoke test, and in the four-state simulator it leaves reset from unknown state with every valid and ready output of both ports, BVALID, RVALID, PREADY, PSLVERR and irq known for the 400 cycles checked (`make pnr-gates` on commit 4359caf, which synthesized the design again, built the netlist testbench in 93 s and ran the two tests in 4 s and 15 s).

## Known issues

- Synthesis meets 480 MHz with no failing endpoint but misses the margin (`make synth`): +94.3 ps of worst setup slack at the slow corner, against the target of at least +100 ps, with two endpoints under +100 ps. The worst path runs from the C1 line register of the ingress arbiter into the address-window compare of classify, which synthesis builds as a chain of AND-OR gates (+94.3 ps). The other runs from the last-take flag of one partition's token bucket through the bucket's ripple adders to its empty flag (+98.8 ps). Release 1.0 met the margin (+126.2 ps). Paths between units are timed only by synthesis, because the units are laid out one by one.
- The equivalence proofs of `make pnr-equiv` do not look for pulses on clock and reset nets that the RTL lacks. That check cannot pair the reset stage flop that drives every reset pin of a unit, and ends with no answer (see the tools notes). The reset pins of every unit are timed for recovery and removal in its layout.
- `dual_first_access` checks that a port's first W is taken after the access cycle of the last STATUS read that showed INIT_DONE = 0. STATUS is sampled in the setup cycle, so a design that meets the specification can take that W in the read's access cycle. The test passes because its reads complete at odd offsets from the first cycle out of reset. A probe with STATUS reads set up in every cycle around the end of the sweep saw the AXI readies rise in the first cycle whose reads show INIT_DONE = 1, as the specification says.
- The memory master and the slice port hold their ready to the neighbouring unit high in reset (`read_ready_q`, `sp_trk_ready`). In the block that neighbour is in reset too, so nothing is offered then. A unit testbench that offers an AR in the cycle before the memory master leaves reset fires the skid buffer's `accept_fills_output` assertion at the release edge.
- The reference model takes a tracker entry to be free again 56 cycles after its line lands, which the specification does not state. The tracker's checker asserts in every simulation that a landed entry waits at most 48 cycles for its retire report. The write tracker's unit testbench, which lands many lines in one cycle, reached 40 cycles. Lines held for a full tracker have an entry cycle that the ports show only within bounds, and the model checks them over that window. Every run prints how many lines it decided with an open window.
- The two-port random test (`random_dual`) gave no old-epoch donor stash of an unshrunk donor while the old bank was locked, so mutant M74 (every donor stash taken as shrunk) survived it. `random_commit` kills that fault, and the row names it.
- A port that holds RREADY low stalls the other port's read data, because R beats pass through unbuffered (see the R backpressure paragraph of the interface specification). Both ports face PCIe bridges, which sink completions without limit. The block has no per-port R buffer.
- The regulator proof holds REFILL_PERIOD at 0 or 1 in its induction, because the period counter is not at the unit's pins. Longer periods are checked for 5 cycles from reset with every setting free, and to the cycle over a full 65,535-cycle period by the unit testbench.
- The write tracker's landing bound is proved only bounded, at four entries: 13 cycles for the first two of three lines without NACKs or commits, 34 cycles for lines that keep coming whose C1 comes by step 8, and 17 cycles for the first of two lines with NACKs and a commit (`make formal`). Runs one step deeper fail on the third line of the first case and the second line of the last, so those lines can take longer than these bounds. 33 cycles for three lines with NACKs and a commit came from a run of 442 s outside `make formal`, made before the units had reset stages and not repeated. The simulation bound of 35,072 cycles at full size rests on an argument that ignores picks held back by a port's outstanding limit, and catches a hang but not a slow path. Eight entries did not finish in 20 minutes.
- The burst record's wait bound is checked to 15 cycles, and its other properties are proved by induction at 8 records. The credit tracker is proved for three fixed (slice, partition) pairs, and the arbiter at 128 requests and FIFOs deeper than 8 are not proved. The read table's order per memory ID is proved in full at 4 entries with 2-bit IDs and checked for 10 cycles at 8 entries. At full size it rests on the same checker in every simulation.
- The Murphi models hold the second port's holding register and C0 select, an AR entering C0 with its epoch and holding the lock until its decision, and a hinted read meeting a shrinking commit (see the model checking notes). `make model MODEL_THREADS=2` passed as a whole in 6 minutes 22 s with a load average of 10.6 to 14.9 on eight cores, with the longest run at 67 s. To stay inside the 300 s budget per run the runs are cut down: the pipeline model's completion property is checked only in three smaller runs (three entries without a commit, two entries on one slice, and both ports with one entry and two writes) and is off in the other three, which check the deadlock invariant, the two-port run has one tracker entry and one AR, and the read run of the message model has one write and two reads and leaves out the read gate's hazard wait, the read table limit, the regulator and the write compare. The pipeline model still leaves out the unpark of a parked ID successor and counts no cycles, so the redirect rate and the unpark wait bound rest on the unit testbench and simulation assertions.
- The unpark wait bound is asserted in every simulation. The tracker unit case that drives it reaches 61 of the 130 choices allowed, and a copy with both round-robin pointers frozen fails it.
- The old bank release under ready backpressure is not bounded by the specification. The random tests measure up to 362 cycles.
- The scope match holds its registered scope in a cycle without a lookup. The specification does not say what it holds then, so the unit testbench does not check it, and only the checkers assert it.
- The read gate's unit testbench draws no AR that crosses its page. The cut of a crossing AR's line range is checked at the top level by `page_cross_write_read`, which the RTL before the page wrap failed on the write first, so the read cut has not been seen to fail against a faulty design.
- Line coverage counts five lines of the ingress's beat-offset function (the FIXED and WRAP returns) as never reached, although the cover points count 1,395 FIXED and 1,238 WRAP bursts and the ingress unit testbench checks their beat addresses. The function is called twice, for the queue head and for the AW port, and the count seems to follow only one of the calls. The lines are not excluded, and the ingress reads 87.5% of lines and 88.7% of branches in `make coverage`.
- The planted faults that the formal notes list for the read table were run on the table before its timing restructure and have not been run again on the new lines.


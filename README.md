# Bingley-SSU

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
- Double-banked tables with a commit at one cycle boundary, a lock until the old epoch drains, and shrink and drain redirects.
- APB4 registers with per-partition stash and fallback counters, a 16-entry error log and an interrupt.

What is seen at the ports and registers is specified in the [Bingley-SSU interface specification](doc/interface.rst). Software uses the C register header in `include/`.

## Build and test

```
make lint elab test
```

This is the test command. CI runs it through `.ci/run`, followed by `make coverage`, `make formal` and `make mutants`. Other targets:

| target | what it does |
|---|---|
| `lint` | Verilator `-Wall` and slang on the shipped RTL and on the simulation set with checkers |
| `elab` | synthesis read-in of the whole design, refusing latches, loops, undriven and multiply driven nets |
| `test` | unit testbenches, then every top-level test in `dv/tests/list.txt` |
| `coverage` | unit testbenches and top-level tests under Verilator, with line and branch coverage of `rtl/bss_*.sv` and the test plan's cover points |
| `formal` | SymbiYosys proofs, described in the [formal verification notes](doc/formal.rst) |
| `mutants` | the deliberate one-line faults of `dv/mutants/mutants.tsv`, each on a copy of the RTL |
| `model` | the Murphi models of the NACK exchange and the tracker pipeline (needs the `rumur` package, outside CI) |
| `synth` | synthesis of the full design at 480 MHz, slow corner |

The tools that run each step, with their versions, are listed in the [tools notes](tools/README.rst) in `tools/`.

## Layout

| folder | contents |
|---|---|
| `rtl/` | the design, file lists `bss.f` (shipped) and `bss_sim.f` (with macro models and checkers), bound checkers in `rtl/checkers/` |
| `dv/` | unit testbenches (`dv/unit/`), the C++ top-level testbench (`dv/tb/`), reference model (`dv/model/`), tests (`dv/tests/`), Murphi models (`dv/murphi/`), mutants (`dv/mutants/`) |
| `formal/` | SymbiYosys jobs and harnesses |
| `syn/` | timing constraints |
| `doc/` | interface specification, microarchitecture, design review, verification plan, model checking and formal notes |
| `include/` | C register header |
| `tools/` | everything specific to the team's simulator, synthesis, router and equivalence tools |

## Measured results

All figures below were measured on the design as committed. Targets are the requirements' figures.

| figure | target | measured | source |
|---|---|---|---|
| AW accepted to slice request, idle block | at most 8 cycles | 8 cycles | `make test` (`perf_latency`) |
| acceptance over 20,000 cycles of the 95% stream (256 IDs) | at least 95% | 99.63% | `make test` (`perf_acceptance`) |
| acceptance of the 16-ID stream | none | 56.0% | `make test` (`perf_acceptance_16id`) |
| ingress stall cycles caused by a commit under full traffic | 0 | 0 | `make test` (`perf_commit_stall`) |
| last old-epoch acceptance to old bank release | at most 256 cycles | 126 cycles | `make test` (`perf_release`) |
| slice requests per cycle to one slice, response latency 29 | none | 0.97 | `make test` (`perf_slice_latency_29`) |
| line and branch coverage of `rtl/bss_*.sv` | 90% each | 100.0% of line points (1,588 of 1,588), 99.8% of branch points (5,115 of 5,127) | `make coverage` |
| mutants killed | 30, at most two waived | 28 killed, 2 waived as equivalent | `make mutants` |
| worst setup slack at 480 MHz (2,083 ps), slow corner, after synthesis | 0 ps or more | -64.6 ps | `make synth` |

Synthesis of the full design (`make synth`, ASAP7 slow corner, with the tag-table and data-buffer macros):

| unit | cells | area (um2) | worst slack (ps) | failing endpoints |
|---|---|---|---|---|
| write tracker | 201,672 | 27,440.8 | -64.6 | 4 |
| ingress | 28,109 | 4,177.6 | -10.0 | 128 |
| classify path | 197,395 | 32,425.8 | +158.3 | 0 |
| registers | 27,179 | 5,135.7 | +47.8 | 0 |
| read gate | 12,085 | 1,569.4 | +292.0 | 0 |
| data buffer (macros) | 10 | 2,476.8 | +357.4 | 0 |
| slice ports (16) | 149,679 | 23,671.9 | +386.6 | 0 |
| memory master | 11,091 | 1,711.1 | +401.9 | 0 |
| event log | 2,844 | 538.6 | +491.0 | 0 |
| reconfiguration | 738 | 104.2 | +843.4 | 0 |
| top level and reset synchronizer | 51,864 | 4,581.3 | | 0 |
| total | 682,666 | 103,833.2 | -64.6 | 132 |

The ten worst paths are in two places. Four run in the write tracker from the entry state through the parked-entry search into the unpark mask register (-64.6 to -15.0 ps). Six run from the AWID pins into the burst records' per-ID predecessor index (-10.0 ps each). Runs on designs that differ only in small ways gave worst slacks between -6 and -112 ps, so the figure is close to the tool's own variation.

## Known issues

- The design does not meet 480 MHz after synthesis. The committed design gives -64.6 ps worst setup slack (about 466 MHz), in the write tracker's unpark search and the burst records' predecessor index, after four rounds of restructuring (the first design missed by 1,110 ps). The ten worst paths are listed above.
- `make pnr`, equivalence of a routed netlist and the gate-level reset test have not been set up. The design has about 680,000 cells, so a layout would have to go unit by unit or at reduced sizes.
- The Murphi message model redirects every parked old-epoch stash at a drain, which is stricter than the design, which redirects only stashes that wait for a predecessor bound for another channel. That narrower rule is covered by the unit testbench of the write tracker and by the top-level random tests, not by a model.
- The formal proofs of the slice port and the burst record are bounded (depth 15), and the credit tracker is proved for three fixed (slice, partition) pairs. The arbiter at 128 requests and FIFOs deeper than 8 are not proved.
- A burst's B response leaves one cycle after its last line retires at the earliest, and bursts of one ID get at most one B every two cycles.

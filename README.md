# Tansy-SCB

Tansy-SCB is a socket coherence bridge for eight-socket servers. One instance joins one address plane of a socket's on-chip mesh to the seven other sockets over three 512-bit CXS ports wired as a 3-cube. Lines are kept coherent between sockets by counting eight tokens per 64-byte line, and persistent requests give starvation freedom. Each socket holds four instances, one per address plane.

## Block diagram

```
                mesh (request, response, snoop, data; both directions)
                                   |
             +---------------------+----------------------+
             |                mesh interface              |
             +------+--------------+--------------+-------+
                    |              |              |
             +------+-----+ +------+------+ +-----+------+   +-----------+
             |  request   | |  incoming   | |   home     |   |persistent |
             |  tracker   | |  request    | |   token    |<->| request   |
             |(home proxy)| |  engine     | |   filter   |   |  table    |
             +------+-----+ +------+------+ +-----+------+   +-----+-----+
                    |  socket token cache |       |                |
                    +-----------+---------+-------+----------------+
                                |
   +----------------------------+-------------------------------------+
   | link agent                 router                                |
   |   +--------------+   +--------------+   +--------------+         |
   |   | packer  rxbuf|   | packer  rxbuf|   | packer  rxbuf|         |
   |   |  CXS port 0  |   |  CXS port 1  |   |  CXS port 2  |         |
   +---+------+-------+---+------+-------+---+------+-------+---------+
              |                  |                  |
        socket s^1          socket s^2         socket s^4
```

## Features

| Feature | Status |
|---|---|
| CXS Issue B port: 512-bit flits, two packets per flit, Explicit_Credit_Return, odd byte parity | RTL and unit tests |
| Flit packer: per-queue staging, class arbitration, class, bank and data credits, piggybacked returns | RTL and unit tests |
| Receive buffer: 16-flit landing buffer, two header banks, line store with SECDED, per-queue credits | RTL and unit tests |
| Router: dimension-order unicast, rotated binomial-tree broadcast, pass-through, one local sink per credit queue | RTL and unit tests |
| Link agent: router and three ports, disabled, faulted and halted ports treated as absent, tested as a plane of eight | RTL and plane test |
| Persistent-request table: 8 sockets by 4 slots plus a recall entry, five lookup ports, periodic re-send of forwarding actions | RTL, unit tests and plane tests |
| Mesh interface: four credited channels each way, snoop fan-out and collection, request checks, request credits withheld while quiesced | RTL and unit tests |
| Socket token cache and home token filter: shared SECDED bank pipeline with bypass, single replay and fencing | RTL and unit tests |
| Request tracker: 176 local-miss entries with per-line chains, 16 home-snoop entries, write-back and evict slots, four capacity eviction slots, home filter recalls, escalation to persistent requests, yields | RTL, unit tests and plane tests |
| Incoming request engine: three-lane intake with the persistent check, 96 entries, reads through the local home, cancel by home snoops, persistent forwarding | RTL, unit tests and plane tests |
| Token arrival: rule 5 delivery with forwarding at the home, writeback sink with 32 write buffers | RTL, unit tests and plane tests |
| Control: APB4 register file, link-up and domain join, error records with five coherence sources, counters, interrupt; C header `include/tsy_scb_regs.h` | RTL and unit tests |
| Top level `tsy_scb` | RTL, smoke test at full array size, plane of eight instances in the testbench |
| Token cache eviction, home filter recall | RTL, unit tests and plane tests |
| Quiesce | RTL, unit tests and error-path test |
| Error paths: every code of the error table, records, interrupt and counters | RTL and error-path tests of three instances |

## Measured results

The figures below come from `make test` on the RTL of this repository. The performance tests of the plane run with the link model's link-layer mode, in which the CXS credit loop closes at each end of the 40-cycle hop (section 1.4 of `doc/test_plan.rst`).

| Figure | Target | Measured | Test |
|---|---|---|---|
| Packet bytes per valid flit, 1:1 stream of 16- and 80-byte packets | at least 56 of 64 | 58.05 to 58.44 | `packer_efficiency` (`make test`) |
| The same, across a plane of eight link agents with 40-cycle hops | at least 56 of 64 | 58.90 to 59.44 | `link_plane_perf` (`make test`) |
| Pass-through latency, receive pins to transmit pins | about 10 cycles (aim) | 11 cycles (16-byte), 12 (80-byte) | `link_plane_perf` (`make test`) |
| Unloaded cycles added per bridge traversal (requester mesh to link, home link to mesh, home mesh to link, requester link to mesh) | at most 24 | 23, 22, 13, 24 | `scb_latency` (`make test`) |
| Local request delivery, three lanes loaded | about 3.2 (budget) | 3.00 a cycle | `router_lanes` (`make test`) |
| Completed remote reads per cycle per instance, one plane, 40-cycle hops, 80-cycle memory | at least 0.45 | 0.261, not met | `scb_throughput` (`make test`) |
| Remote reads per cycle through one tracker, unit testbench | at least 0.45 | 0.532 | `tracker_throughput` (`make test`) |
| Incoming requests taken per cycle by the engine intake, unit testbench | about 3.2 (budget) | 2.54 | `engine_throughput` (`make test`) |
| Longest wait, eight sockets writing four lines, four writers per socket per line | at most 8,000 cycles | 6,766 | `scb_contention` (`make test`) |
| Escalations under uniform random remote traffic | under 1% | 0.56% (3 of 532) | `scb_escalation` (`make test`) |
| Token cache bank rate, every port busy | about 0.53 operations per cycle per bank | about 0.55 | `tcache_throughput` (`make test`) |
| Processor time of the whole mutant table, four jobs | | 220 s (467 s of wall-clock time on a loaded machine) | `make mutants` |
| Lines and branches hit by the unit testbenches, whole RTL | | 97.9% of lines, 97.2% of branches | `make coverage` |

## Synthesis

`make synth` synthesizes each unit alone and then the whole `tsy_scb` at full size (both token arrays at 32K lines) for ASAP7 at 450 MHz (2,222 ps) at the slow corner, from one set of constraints in `syn/`. Arrays over 4,096 bits go to the PDK's SRAM and register-file macros through the synthesis versions of the RAM wrappers in `syn/ram`. The slack is the layout estimate of synthesis, by which timing is judged. Areas include the macros. Section 3.9 of `doc/microarchitecture.rst` gives the budgets.

The results are listed below with the commit of the tree each was measured on.

| Unit | Top module | Slack (ps) | Area (um²) | Cells | Tree |
|---|---|---|---|---|---|
| CXS port | `tsy_cxs_port` | 588 | 764 | 4,588 | 869a10f |
| Flit packer | `tsy_flit_packer` | 17 | 9,360 | 62,348 | 135207c |
| Receive buffer | `tsy_rx_buffer` | 9 | 18,739 | 104,832 | 135207c |
| Router | `tsy_router` | 5 | 4,781 | 33,804 | 869a10f |
| Link agent | `tsy_link_agent` | 9 | 90,493 | 540,793 | 869a10f |
| Mesh interface | `tsy_mesh_if` | 59 | 12,684 | 72,109 | 869a10f |
| Token cache | `tsy_tcache` | 1 | 180,292 | 338,373 | 869a10f |
| Home filter | `tsy_hfilter` | 9 | 104,138 | 115,258 | 869a10f |
| Persistent table | `tsy_ptable` | 7 | 4,030 | 30,611 | 869a10f |
| Request tracker | `tsy_req_tracker` | 3 | 68,692 | 388,090 | 135207c |
| Request engine | `tsy_req_engine` | 15 | 21,278 | 145,717 | 6e8d99c |
| Token arrival | `tsy_token_arrival` | 31 | 11,198 | 55,992 | 869a10f |
| Control | `tsy_ctrl` | 28 | 814 | 4,487 | 869a10f |
| Whole instance | `tsy_scb` | -96 | 485,537 | 1,647,334 | 135207c |

Every unit meets 450 MHz alone. The request tracker picks its entries in groups of 16 with a round-robin over the groups, and no tracker path misses in the whole instance. No source of the request engine changed between 6e8d99c and 135207c. The home path's recalls, the tracker's response injection, the quiesce credit hold and the fenced-set change of token arrival came after these runs and have not been synthesized. The whole top took 2,195 s of wall-clock time with two threads on a loaded machine and at most 3.4 GB.

The whole instance misses on the paths listed below. The first two came with the packer's logic for absent ports. The link agent has since given the packers their link enable and idle threshold from flops (commit c221d31), which has not been synthesized. Only the last path is listed in `syn/known_misses.txt`.

| Top | Path | Slack (ps) |
|---|---|---|
| `tsy_scb` | `u_ctrl/link_ctl_q` to a packer's `link_en_i` (ports 1, 0, 2) | -96, -91, -88 |
| `tsy_scb` | `u_ctrl/link_cfg_q` to a packer's `crd_idle_i` | -77 |
| `tsy_scb` | receive buffer `u_credits.owed_q` to `rtn_owed_o` (met alone, +9) | -24 |

## Use

```
make lint     # Verilator -Wall and slang on each shipped build
make test     # every testbench in both simulators, with a pass/fail summary
make elab     # the synthesis reader's check for latches, loops, undriven and multiply driven nets
make synth    # every unit and the full top at 450 MHz, slow corner (outside CI, about 20 minutes)
make mutants  # the drawn one-line RTL faults, each applied to a copy and run against its test
make coverage # the unit testbenches in Verilator with line and branch coverage per RTL folder (outside CI)
make model    # the Murphi protocol models (outside CI; needs the rumur package)
```

CI runs `.ci/run`, which calls `make lint` beside `make test`, then `make mutants` and `make elab`, with the parallelism taken from the core count. On an eight-core machine with nothing else running, a clean-clone run of `make test` took 29 minutes for 649 seed runs (about 224 minutes of processor time, most of it Verilator builds and plane runs). Since then the first seed of every test runs in both simulators and its further seeds in one, the Verilator builds start longest first, and the mutant equivalence proofs run on a miter of the faulted module, so `make mutants` takes about 4 processor minutes. No clean-clone run after these changes is recorded. Short-running testbenches compile at -O0 and long-running ones at -O1, and the eight-bridge plane is built hierarchically (section 1.6 of `doc/test_plan.rst`). The tools, their versions and their command lines are described in `tools/README.rst`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL by unit, with a `.f` file list per unit and per shipped build (`rtl/scb.f` for the whole bridge) |
| `dv/unit/` | unit testbenches, each with its `tests.list` |
| `dv/link/` | the link-side plane testbench: eight link agents in a 3-cube |
| `dv/plane/model/` | clusters, local homes, the reference token model, and the ideal-bridge self-test |
| `dv/plane/top/` | the plane testbench of eight `tsy_scb` instances |
| `dv/mutants/` | the mutant table, its draw and its runner |
| `dv/formal/` | property files for SymbiYosys (the CXS port's bounded proof) |
| `dv/model/` | Murphi models of the token protocol and of the token-cache bank pipeline |
| `dv/tests/cases/` | directed cases written by the project |
| `include/` | the register header for software |
| `doc/` | specification (`interface.rst`), microarchitecture, design review table and test plan |
| `syn/` | constraints, synthesis RAM wrappers, known timing misses and the timing check |
| `tools/` | tool include, simulation and synthesis runners, and tool notes |

## Known issues

Each line is an open item with its reason. Tests listed in `dv/known_issues.list` fail as expected and do not fail CI.

- `scb_throughput` measures 0.261 completed remote reads per cycle per instance against 0.45, which stays a miss after two rounds of work on it. The link model first held each link at 0.17 flits a cycle, because 15 CXS credits cannot cover a credit loop of two 40-cycle hops, and the performance tests now use its link-layer mode. Inside the bridge, every remote read costs five writing operations in the home filter at the home (intake acquire, engine take and release, arrival acquire and release of the evicted token), each holding a bank's single-port RAM for two cycles, and each tag-array port offers one operation at a time, so the engine's home filter port gets about 0.52 operations a cycle through. The evict slots are nearly all busy, the engine intake would need 1.05 lookups per lane a cycle at the target, and a queue of two operations per bank and port raised the rate to 0.307 in a trial copy. These changes are not made.
- A transient request whose `REQ_TIMEOUT` is shorter than the loaded read latency is broadcast again while its tokens are on their way, and the home serves the read twice. The second token goes home from the requester.
- Token cache eviction and home filter recall are not built. A full set is retried by the tracker, dropped by the engine and answered with a retry by the home-snoop path, so a footprint above the way limit stops completing. A forwarding entry that finds a local line's set full retries at every poll, and nothing starts a recall.
- Verilator builds the eight-bridge plane hierarchically, one parameter-free bridge `plane_scb` compiled once for the eight instances (about 2,000 s of processor time in CI). Every plane test there runs its traffic but then stops on the control unit's assertion `a_apb_setup_then_access`, because the testbench's APB task can start a setup phase in the timestep of a rising edge, which a separately built bridge sees at that edge. The plane tests are therefore listed as failing in Verilator. Starting the setup phase at a falling edge should cure it, but was not run in both simulators before this revision.
- A clean-clone run of `.ci/run` took 29 minutes for `make test` on eight otherwise idle cores (about 224 minutes of processor time: 106 in Verilator builds, 61 in the four-state plane runs, 35 in the Verilator plane runs), plus the mutants, whose equivalence proof of M22 alone takes about 30 minutes, against the aim of about ten. On two cores that is about two hours, at the limit. The largest single costs are the Verilator builds of the plane (33 processor minutes) and of the error-path testbench (17), whose C++ holds every tag bank, link port and tracker and engine entry once per instance.
- The three request sinks deliver at most 3.0 requests a cycle and the engine intake took 2.54 a cycle in its unit test, against about 3.2 in the budget (design review row A-1 stays open).
- A local-line request that can take no tokens holds a request-engine entry for one acquire and release, because the engine does not look local lines up before it allocates. This keeps the home's link-to-mesh traversal at 22 cycles.
- A request to a line of a fenced token cache set is answered with `MRSP_ERROR` by the tracker, where the specification asks for completion with poison (`errors_tc_double` fails). Tokens that reach the home for a line of a fenced home filter set are dropped.
- A port held down by a fatal receive error is treated as absent by its router, but the peer's port, held in STOP after its own link error (0x06 or 0x07), is not, so the peer's packer staging for that port can fill and hold broadcasts on its other ports. Packets of a faulted port's staging queues stay there until the next link-up. A link that software leaves disabled while the others carry traffic holds broadcasts the same way.
- Kicks of token arrival leave when the home filter answers the acquire, not when the release is answered, so an engine acquire can overtake the release and then waits up to 256 cycles for its next poll. A forward that finds nothing to send (an owner token without a responsible copy, a snoop without data) relies on the table's re-send every 128 cycles. Repeated actions merge only into the eight reserved entries, so while those are full an action takes a transient entry.
- The plane reference model allows the bridge's table 100 cycles of lag behind the link pins in its marked-entry and rule 6 checks, and skips its check of the local home's data for reads that reach the home within 100 cycles of the owner token's return. A bridge read without the owner token may pass a dirty write still inside token arrival, whose data the engine drops, but a read sent after the line became write-pending would be hidden in that window too. The lowest-socket-first activation order is followed by the model but not checked from the pins.
- `tsy_trk_miss.sv` holds about 920 lines, over the house limit of about 600 lines of logic per module file.
- The plane tests start from the random register contents that the simulator runner gives every run, not from the two-state random start of the bridge's flops alone.
- The local home model does not keep the data of a snoop data answer for later reads, which the specification allows, so that path is not exercised.
- Finite response and writeback credits are not covered by any protocol model, so the case where the two classes wait on each other through redirected tokens is settled in the specification but not checked.
- The message models cover one line with two active sockets and a bystander, and three contending sockets only in the persistent-table model. Slot limits, recalls and several clusters per socket are not modelled.
- The request tracker misses 450 MHz by 391 ps alone and the whole instance by 568 ps (`make synth`, slow corner). Its 176-entry picks choose from the entries' state in the same cycle, and the free entry is chosen from the incoming mesh request in the same cycle. The APB read and a receive buffer credit output meet alone and miss only in the whole top, where synthesis relaxes the clock around the tracker.
- `make synth` is not part of CI because one run takes about 23 minutes. The macro versions of the RAM wrappers in `syn/ram` have not been checked against the behavioural wrappers, and the macro Liberty files exist at the typical corner only.
- Line and branch coverage, formal proofs in CI and place and route are not set up yet. The CXS port's bounded proof (`dv/formal/cxs/`, depth 36) is run by hand with SymbiYosys and is not part of CI.
- Two mutants (M02, M10) are waived, because each flips a reset value that is never read and their equivalence proofs did not finish in 30 minutes.
- Quiesce and the retry counter are wired at the top level but not tested there. The escalation counter is compared with the `OP_PACT` broadcasts at the end of every plane test, and the recall counter stays at zero until recalls exist.
- `tsy_tcache` and `tsy_hfilter` list the shared bank pipeline in both file lists, so a build that takes both must name those files once.

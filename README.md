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
| Router: dimension-order unicast, rotated binomial-tree broadcast, pass-through | RTL and unit tests |
| Link agent: router and three ports, tested as a plane of eight | RTL and plane test |
| Persistent-request table: 8 sockets by 4 slots plus a recall entry | RTL and unit tests |
| Mesh interface: four credited channels each way, snoop fan-out and collection, request checks | RTL and unit tests |
| Socket token cache and home token filter: shared SECDED bank pipeline with bypass, replay and fencing | RTL and unit tests |
| Control: APB4 register file, link-up and domain join, error records, counters, interrupt; C header `include/tsy_scb_regs.h` | RTL and unit tests |
| Request tracker, incoming request engine, token-arrival logic | not built |
| Top level `tsy_scb` and the plane testbench with clusters and local homes | not built (outside-world models and reference model exist in `dv/plane/`) |

## Measured results

The figures below come from `make test` on the RTL of this repository. The bridge's top level does not exist yet, so the throughput, contention, escalation and per-traversal latency targets are not measured.

| Figure | Target | Measured | Test |
|---|---|---|---|
| Packet bytes per valid flit, 1:1 stream of 16- and 80-byte packets | at least 56 of 64 | 58.05 to 58.44 | `packer_efficiency` (`make test`) |
| The same, across a plane of eight link agents with 40-cycle hops | at least 56 of 64 | 58.90 to 59.44 | `link_plane_perf` (`make test`) |
| Pass-through latency, receive pins to transmit pins | about 10 cycles (aim) | 11 cycles (16-byte), 12 (80-byte) | `link_plane_perf` (`make test`) |
| Unloaded latency per bridge traversal | at most 24 cycles | not measured | needs the top level |
| Completed remote reads per cycle per instance | at least 0.45 | not measured | needs the top level |
| Longest wait, eight sockets writing four lines | at most 8,000 cycles | not measured | needs the top level |
| Escalations under uniform traffic | under 1% | not measured | needs the top level |
| Token cache bank rate, every port busy | about 0.53 operations per cycle per bank | about 0.55 | `tcache_throughput` (`make test`) |

## Use

```
make lint    # Verilator -Wall and slang on each shipped build
make test    # every testbench in both simulators, with a pass/fail summary
make elab    # the synthesis reader's check for latches, loops, undriven and multiply driven nets
make model   # the Murphi protocol models (outside CI; needs the rumur package)
```

CI runs `.ci/run`, which calls `make lint`, `make test` and `make elab`. On an eight-core machine with nothing else running, the whole run took about nine minutes, and `make test` ran 356 seed runs (178 in each simulator), all passing. The tools, their versions and their command lines are described in `tools/README.rst`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL by unit, with a `.f` file list per unit and per shipped build |
| `dv/unit/` | unit testbenches, each with its `tests.list` |
| `dv/link/` | the link-side plane testbench: eight link agents in a 3-cube |
| `dv/plane/` | clusters, local homes and the reference token model of the plane testbench, run today against an ideal bridge |
| `dv/formal/` | property files for SymbiYosys (the CXS port's bounded proof) |
| `include/` | the register header for software |
| `dv/model/` | Murphi models of the token protocol and of the token-cache bank pipeline |
| `dv/tests/cases/` | directed cases written by the project |
| `doc/` | specification (`interface.rst`), microarchitecture and the design review table |
| `tools/` | tool include, simulation runner and tool notes |

## Known issues

Each line is an open item with its reason. Tests listed in `dv/known_issues.list` fail as expected and do not fail CI.

- The request tracker, the incoming request engine, the token-arrival logic and the top level `tsy_scb` are not built, so no remote read or write runs end to end, and the throughput, contention, escalation and per-traversal latency targets are not measured.
- The router has one local sink for incoming requests, which takes one packet a cycle. The budget needs about 3.2 incoming broadcast requests a cycle per instance, so the throughput target cannot be met until requests get one sink per lane (a port change of the router and the link agent).
- Finite response and writeback credits are not covered by any protocol model, so the case where the two classes wait on each other through redirected tokens is settled in the specification but not checked.
- The contention bound of 8,000 cycles rests on the separate recall entry and on the rule that a request skips its transient attempts while its own table holds an entry for the line. It is computed, not measured.
- The message models cover one line with two active sockets and a bystander, and three contending sockets only in the persistent-table model. Slot limits, recalls and several clusters per socket are not modelled.
- Line and branch coverage, formal proofs in CI, mutants, synthesis of the full design and place and route are not set up yet. The CXS port's bounded proof (`dv/formal/cxs/`, depth 36) is run by hand with SymbiYosys and is not part of CI.
- The plane testbench's outside world and reference model run today only against an ideal bridge written in the testbench, which never issues persistent requests, so the reference model's bounded-completion check has not been exercised.
- The specification leaves open whether the local home may keep the data of a home snoop's data answer for later reads, and what the local home's ownership read returns when the home holds no owner token.
- `tsy_tcache` and `tsy_hfilter` list the shared bank pipeline in both file lists, so a build that takes both must name those files once.

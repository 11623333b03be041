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
| Router: dimension-order unicast, rotated binomial-tree broadcast, pass-through, one local sink per credit queue and two per request lane | RTL and unit tests |
| Link agent: router and three ports, disabled, faulted and halted ports treated as absent, tested as a plane of eight | RTL and plane test |
| Persistent-request table: 8 sockets by 4 slots plus a recall entry, eight lookup ports, periodic re-send of forwarding actions | RTL, unit tests and plane tests |
| Mesh interface: four credited channels each way, snoop fan-out and collection, request checks, request credits withheld while quiesced | RTL and unit tests |
| Socket token cache and home token filter: shared SECDED bank pipeline with bypass, single replay and fencing, 16 and 8 banks, a request queue per port and bank, a banked intake port | RTL and unit tests |
| Request tracker: 192 local-miss entries queued per line in arrival order, 16 home-snoop entries, write-back and evict slots, 32 background eviction slots, home filter recalls, escalation to persistent requests, yields | RTL, unit tests and plane tests |
| Incoming request engine: intake of two sinks per lane through a queue per tag-array bank, with the persistent check, 96 entries, reads through the local home, cancel by home snoops, persistent forwarding | RTL, unit tests and plane tests |
| Token arrival: rule 5 delivery with forwarding at the home, clean token returns in one home filter operation, writeback sink with 32 write buffers | RTL, unit tests and plane tests |
| Control: APB4 register file, link-up and domain join, error records with five coherence sources, counters, interrupt; C header `include/tsy_scb_regs.h` | RTL and unit tests |
| Top level `tsy_scb` | RTL, smoke test at full array size, plane of eight instances in the testbench |
| Token cache eviction, home filter recall | RTL, unit tests and plane tests |
| Quiesce | RTL, unit tests and error-path test |
| Error paths: every code of the error table, records, interrupt and counters | RTL and error-path tests of three instances |

## Measured results

The figures below come from `make test` on the RTL of this repository. The performance tests of the plane run with the link model's link-layer mode, in which the CXS credit loop closes at each end of the 40-cycle hop (section 1.4 of `doc/test_plan.rst`).

| Figure | Target | Measured | Test |
|---|---|---|---|
| Packet bytes per valid flit, 1:1 stream of 16- and 80-byte packets | at least 56 of 64 | 58.12 to 58.28 | `packer_efficiency` (`make test`) |
| The same, across a plane of eight link agents with 40-cycle hops and the link-layer mode | at least 56 of 64 | 57.14 to 57.49 | `link_plane_perf` (`make test`) |
| Flits per cycle on one saturated link of that plane | at least 0.78 (budget) | 0.97 to 0.98 | `link_plane_perf` (`make test`) |
| Pass-through latency, receive pins to transmit pins | about 10 cycles (aim) | 11 cycles (16-byte), 12 (80-byte) | `link_plane_perf` (`make test`) |
| Unloaded cycles added per bridge traversal (requester mesh to link, home link to mesh, home mesh to link, requester link to mesh) | at most 24 | 24, 20, 14, 24 | `scb_latency` (`make test`) |
| Local request delivery, three lanes loaded from every arrival port | at least 5 (budget 3.15 on six sinks) | 6.00 a cycle | `router_lanes` (`make test`) |
| Completed remote reads per cycle per instance, one plane, 40-cycle hops, 80-cycle memory, clusters keeping their lines and token caches at the way limit | at least 0.45 | 0.340 (lowest instance 0.194), Verilator, not met | `scb_throughput` (`make test`) |
| The same, each cluster loading and evicting its own lines | at least 0.45 | 0.406 (lowest instance 0.384), Verilator, not met | `scb_throughput_evict` (`make test`) |
| Remote reads per cycle through one tracker, unit testbench | at least 0.45 | 0.561 | `tracker_throughput` (`make test`) |
| Incoming requests taken per cycle by the engine intake, uniform lines on all six sinks, unit testbench | at least 3.5 | 6.00, every sink every cycle (four-state simulator), 5.82 (Verilator, at an earlier tree, now in `make test ALL=1` only) | `engine_throughput` (`make test`) |
| Longest wait, eight sockets writing four lines, four writers per socket per line | at most 8,000 cycles | 5,727 (Verilator), 5,477 (four-state simulator, half the stores, at 74bb5f0 and now in `make test ALL=1` only) | `scb_contention` (`make test`) |
| Escalations under uniform random remote traffic | under 1% | 0.19% (1 of 532, Verilator), 0.63% (2 of 315, four-state simulator, at 74bb5f0 and now in `make test ALL=1` only) | `scb_escalation` (`make test`) |
| Token cache bank rate, every port and intake stream busy, 16 banks | at least 0.281 operations per cycle per bank (4.5 a cycle) | 0.849 | `tcache_throughput` (`make test`) |
| Home filter bank rate, every port and intake stream busy, 8 banks | at least 0.169 operations per cycle per bank (1.35 a cycle) | 0.849 to 0.852 | `hfilter_throughput` (`make test`) |
| Wall-clock time of the whole mutant table, eight jobs, in a CI run | | 96 s | `make mutants` |
| Lines and branches hit by the Verilator runs of the unit testbenches, whole RTL | at least 90% | 98.6% of lines, 97.6% of branches | `make coverage` (in CI) |

## Synthesis

`make synth` synthesizes each unit alone and then the whole `tsy_scb` at full size (both token arrays at 32K lines) for ASAP7 at 450 MHz (2,222 ps) at the slow corner, from one set of constraints in `syn/`. The synthesis versions of the RAM wrappers in `syn/ram` place arrays in the PDK's SRAM and register-file macros (section 3.9 of `doc/microarchitecture.rst`). Timing is judged by the layout estimate of synthesis, taken as the lower of two figures: the worst path by module (`report_estimate`), and the timing of the whole, which also follows paths across the borders of the kept modules that synthesis builds apart. `syn/check_timing.py` fails a top on either figure unless the path is listed in `syn/known_misses.txt`, which lists none. Areas include the macros. Synthesis does not time the reset, because the reset net has no buffers before placement, and the layout times its release (section Place and route).

The results below are from one run of `make synth` on e14f314 for the units and e438136 for the whole top, whose tracker differs from e14f314 in one select that reads an address at a held index (two threads, beside layout runs on the same eight-core machine). The timer column gives the slack of the synthesized netlist with an ideal clock and wires by fan-out, which reads far worse where one gate drives many macro pins and is not used to judge timing.

| Unit | Top module | Slack (ps) | Timer (ps) | Area (um²) | Cells | Macros | Seconds |
|---|---|---|---|---|---|---|---|
| CXS port | `tsy_cxs_port` | 502 | 574 | 769 | 4,631 | 0 | 1 |
| Flit packer | `tsy_flit_packer` | 68 | 30 | 9,466 | 62,866 | 0 | 13 |
| Receive buffer | `tsy_rx_buffer` | 52 | 191 | 19,386 | 106,786 | 15 | 27 |
| Router | `tsy_router` | 1 | -71 | 5,156 | 35,014 | 0 | 13 |
| Link agent | `tsy_link_agent` | 5 | -57 | 92,463 | 550,404 | 45 | 95 |
| Mesh interface | `tsy_mesh_if` | 11 | -76 | 12,763 | 72,768 | 8 | 18 |
| Token cache | `tsy_tcache` | 40 | -254 | 294,255 | 824,552 | 512 | 195 |
| Home filter | `tsy_hfilter` | 5 | -377 | 124,914 | 262,014 | 256 | 57 |
| Persistent table | `tsy_ptable` | 65 | -87 | 5,063 | 38,690 | 0 | 7 |
| Request tracker | `tsy_req_tracker` | 12 | -423 | 74,976 | 485,378 | 40 | 135 |
| Request engine | `tsy_req_engine` | 43 | -415 | 34,973 | 243,318 | 8 | 69 |
| Token arrival | `tsy_token_arrival` | 71 | 26 | 11,303 | 56,755 | 11 | 11 |
| Control | `tsy_ctrl` | 5 | 105 | 830 | 4,554 | 0 | 1 |
| Whole instance | `tsy_scb` | -35 (by module -30) | -362 | 622,019 | 2,349,566 | 1,730 | 476 |

Every unit meets 450 MHz alone. The whole instance misses, on the paths below. The timing of the whole names only its latest path, and the worst paths by module name at most four paths of each kind (from a port or a register, to a port or a register) in each module built apart, so further paths can miss that neither list shows. The whole top peaked at about 4.9 GB, and a run beside layouts that filled the machine's memory ended with "out of memory" under the 6 GiB cap of `tools/run_synth`.

| Start | End | Slack (ps) | Figure |
|---|---|---|---|
| request engine entry state `u_entries.g_entry[9].u_entry.state_q[2]` | the forwarding stage's yield pick `u_forward.u_yield_pick.hold_index_q[0]` | -35 | whole |
| receive buffer head register `u_heads.g_queue[*].valid_q`, `head_q` | `pkt_valid_o`, `pkt_o` to the router | -30 to -27 | by module |
| receive buffer `rtn_owed_o` | flit packer `rtn_owed_i` | -6 | by module |

Both receive buffer paths leave a flop or a port of the receive buffer and end at the border of the next unit, which synthesis builds apart, so the budget of the border decides them. In the receive buffer alone and in the link agent alone they meet.

### Macro timing at each corner

The kit's Liberty files for `fakeram_32x46`, `fakeram7_128x64`, `fakeram7_256x32` and `fakeregfile_128x64` exist at the typical corner only (TT, 0.7 V, 25 C). Synthesis reads them beside the slow-corner cells, and the layout reads the same files at both its corners (`syn/pnr/config.mk`). Every macro arc (218 ps from clock to read data, 50 ps of setup) is therefore timed at its typical value at the slow and at the fast corner, and no derate is applied. The kit's flop `DFFHQNx1_ASAP7_75t_R` takes 1.41 to 1.58 times its typical clock-to-output delay at the slow corner and 0.67 to 0.73 times at the fast corner. By that ratio a path out of a macro can lose up to about 130 ps at the slow corner and a path into one about 30 ps, which none of the slacks below include. At the fast corner the typical figures are pessimistic for setup and optimistic for hold by up to about 70 ps on paths out of a macro. No macro path has been timed under such a derate.

### RAM wrapper check

`make ramcheck` checks the synthesis versions of the RAM wrappers (`syn/ram`) against the behavioural ones (`rtl/common/tsy_ram_*.sv`). One testbench, `syn/ramcheck/tb_ram_wrap.sv`, drives thirteen wrapper shapes, listed in the table below, each filled and then given 4,000 cycles of random reads and writes, with addresses drawn towards the ends of the macro banks. Every read is checked against a model of the testbench, including a read of the word written at the same edge (old word) and read data held between reads. The testbench runs on the behavioural wrappers and on the synthesis wrappers with simulation models of the four macros written for this check (`syn/ramcheck/fakeram_32x46.sv`, `fakeram7_128x64.sv`, `fakeram7_256x32.sv`, `fakeregfile_128x64.sv`), in both simulators, and `syn/ramcheck/check_ramcheck.py` fails unless every run passes and both builds give the same read signature for each shape.

The shapes are chosen to reach each tiling case of the synthesis wrappers.

| Wrapper | Shapes (width x depth) | Tiling in the synthesis version |
|---|---|---|
| `tsy_ram_1rw` | 40 x 64 | flops |
| `tsy_ram_1rw` | 40 x 32, 63 x 32, 85 x 16 | one, two, or two part-filled `fakeram_32x46` columns |
| `tsy_ram_1rw` | 100 x 128, 64 x 96 | one bank of `fakeram7_128x64`, two columns or a part bank |
| `tsy_ram_1rw` | 70 x 600, 32 x 256 | three banks of three `fakeram7_256x32` columns, or one macro |
| `tsy_ram_1r1w` | 20 x 100 | flops |
| `tsy_ram_1r1w` | 130 x 96, 512 x 192, 9 x 1024, 64 x 128 | `fakeregfile_128x64` in one to eight banks and one to eight columns |

The macro models follow the pins of the Liberty files and assume that read data change only on a read and that a read of a word being written at the same edge returns the old word. The Liberty files state neither, and the kit's own Verilog models differ (their read data become unknown after a cycle without a read), so the check rests on that reading of the macros. It passed at 8113d8e with all thirteen shapes, seeds 1 and 2 in both simulators, in 50 s of wall-clock time. A copy of the two-port synthesis wrapper whose bank select was taken from the unregistered read address failed it in both ways (model and signature), and a copy of the `fakeram_32x46` model that dropped one data bit failed it with 3,916 errors.

## Place and route

`make pnr` takes each unit of `PNR_UNITS` in the Makefile, one after another, from synthesis through the stock OpenROAD flow on ASAP7 to a routed layout, and then proves the routed netlist equal to the unit's RTL. The whole instance has about 2.3 million cells at full size, far past the 40,000 cells that one layout run is meant to carry, so it is laid out unit by unit, and every unit of the instance is laid out whole. The token cache and the home filter are cut to 4K lines by their `LINES` parameter (`PNR_PARAMETERS_tsy_tcache` and `PNR_PARAMETERS_tsy_hfilter` in the Makefile, given to synthesis as top parameters). At that size a tag bank way holds 16 (token cache) or 32 (home filter) sets and is placed in two `fakeram_32x46` macros. Every unit uses one set of layout settings (`syn/pnr/config.mk`) and the synthesis constraints (`syn/tsy_scb.sdc`, with separate minimum and maximum delays on every port), at 450 MHz and at the slow (WC) and fast (BC) corners. `syn/pnr/check_pnr.py` prints a table per unit and fails on a missing report or figure, an unrouted net, a wiring fault, a DRC violation of the router, a negative setup, hold, recovery or removal slack at either corner, a set or clear pin reached by `rst_ni` without a recovery and a removal check at each corner, or a proof that did not end in equality. The proof starts both netlists from one clock of reset and keeps every x of the RTL free, so the RTL reads every array at an index held inside it. The tools behind each step are described in `tools/README.rst`.

The constraints cut every path from `rst_ni`, because its net has no buffers in synthesis or before global placement, where the resizer buffers it. `syn/pnr/reset_timing.tcl` takes the cut back before clock tree synthesis, so the later repair steps and the corner report time the release of the reset as recovery and removal against `clk_i`, with the delays of every other input port (667 ps late, 111 ps early). The setup and hold columns take every check, so they include recovery and removal. A unit laid out alone times the reset from its own port, and the net from the instance's `rst_ni` to the units is not timed, because the whole instance is not laid out.

The RAM macros have their signal pins on M4 at one side edge, 24 nm from the ends of their own M4 supply straps, and a via dropped from M5 into such a pin, or just behind it, breaks the spacing, end-of-line and corner rules against those straps. After macro placement `syn/pnr/macro_pin_tracks.tcl` therefore moves each macro sideways by at most half an M5 pitch, so that its edge pins lie midway between two M5 tracks, and blocks the M5 track just behind the pins over the macro's height. Units whose macros or pins need more room have settings of their own in `syn/pnr/config.mk`, listed below. Every other unit is placed at 45% utilization with a macro halo of 2 um.

| Unit | Setting | Reason |
|---|---|---|
| Router | 11% utilization | 31,516 ports set the die |
| Request engine | 6 um macro halo | its eight data macros stood 3 to 6 um apart |
| Receive buffer, link agent | 6 um macro halo | two tie nets of a macro's write mask pins met on the last free M5 track beside its pins |
| Request tracker | 35% utilization, macros in rows along the top and bottom edges with a pin channel each (`syn/pnr/tracker_macros.tcl`), clock tree skew bounded to 40 ps | the line RAM macros congested global routing, and an unbounded tree skewed its 67,000 registers by up to 333 ps |
| Token cache | 30% utilization | its 512 small macros left about 11,000 tracks of global routing overflow at 45% (no run at 30% has reached global routing) |

The units below were laid out on the RTL of this tree with `make pnr PNR_UNITS='...'` and two or three cores (`NUM_CORES`), several runs at once on the eight-core machine, and are listed with the commit of the tree each was run on. Between those commits and this tree no source of the unit changed, except where a note says so. A plain `make pnr` runs every unit one after another and has not been run as one command. Layout cells count the port buffers and repair cells and leave out fillers and taps. Seconds are wall-clock time for synthesis, layout and proof together, and memory is the peak of the layout steps.

| Unit | Top module | Synthesis cells | Layout cells | Area (um²) | Setup WC (ps) | Hold WC (ps) | Recovery WC (ps) | Removal WC (ps) | Setup BC (ps) | Hold BC (ps) | Recovery BC (ps) | Removal BC (ps) | DRC | Routed nets | Proof | Seconds | Memory (GB) | Tree |
|---|---|---|---|---|---|---|---|---|---|---|---|---|---|---|---|---|---|---|
| CXS port | `tsy_cxs_port` | 4,631 | 7,186 | 965 | 610.8 | 45.8 | 1,334.2 | 66.4 | 726.3 | 31.1 | 1,425.0 | 74.1 | 0 | 8,348 of 8,348 | equal | 57 | 0.4 | 62779d1 |
| Control | `tsy_ctrl` | 4,554 | 5,642 | 917 | 268.8 | 16.9 | 1,024.9 | 80.1 | 562.4 | 28.8 | 1,292.2 | 83.3 | 0 | 6,306 of 6,306 | equal | 66 | 0.4 | 62779d1 |
| Persistent table | `tsy_ptable` | 38,690 | 45,475 | 5,570 | 373.3 | 26.7 | 1,305.8 | 26.7 | 682.3 | 35.0 | 1,421.6 | 49.3 | 0 | 46,063 of 46,063 | equal | 154 | 0.9 | 62779d1 |
| Router | `tsy_router` | 35,014 | 77,931 | 8,479 | 86.3 | 61.7 | 973.6 | 95.1 | 461.8 | 25.4 | 1,257.4 | 68.0 | 0 | 91,066 of 91,066 | equal | 1,046 | 1.4 | 62779d1 |
| Flit packer | `tsy_flit_packer` | 62,866 | 78,653 | 10,710 | 81.2 | 43.7 | 1,186.1 | 77.0 | 468.0 | 30.5 | 1,376.4 | 62.9 | 0 | 80,748 of 80,748 | equal | 305 | 1.2 | 2760521 |
| Receive buffer | `tsy_rx_buffer` | 106,786 | 120,774 | 20,614 | 521.3 | 44.2 | 862.0 | 65.9 | 1,023.3 | 9.7 | 1,224.1 | 58.7 | 0 | 122,371 of 122,371 | equal | 534 | 2.1 | 62779d1 |
| Mesh interface | `tsy_mesh_if` | 72,768 | 90,658 | 14,318 | 247.9 | 57.2 | 888.8 | 108.3 | 547.4 | 10.5 | 1,234.2 | 80.6 | 0 | 94,311 of 94,311 | equal | 484 | 1.5 | 2760521 |
| Token arrival | `tsy_token_arrival` | 56,755 | 72,310 | 12,610 | 263.1 | 30.9 | 769.7 | 158.4 | 602.9 | 20.0 | 1,151.5 | 110.1 | 0 | 74,943 of 74,943 | equal | 952 | 1.3 | 62779d1 |
| Home filter, 4K lines | `tsy_hfilter` | 268,519 | 318,893 | 59,407 | 102.8 | 40.1 | 714.1 | 160.8 | 494.4 | 11.2 | 1,151.3 | 97.9 | 0 | 327,742 of 327,742 | equal | 1,550 | 5.1 | 62779d1 |
| Request engine | `tsy_req_engine` | 243,318 | 309,179 | 40,898 | 81.5 | 42.5 | 303.1 | 127.1 | 518.7 | 17.7 | 976.1 | 86.1 | 0 | 314,373 of 314,373 | equal | 2,966 | 4.7 | e14f314 |
| Request tracker | `tsy_req_tracker` | 485,378 | 614,725 | 85,837 | 134.7 | 66.2 | 167.6 | 198.9 | 509.4 | 22.0 | 894.2 | 103.5 | 0 | 620,292 of 620,292 | no answer (exit 2) | 5,142 | 9.2 | 62779d1 (one select changed since) |
| Token cache, 4K lines | `tsy_tcache` | 856,550 | – | – | – | – | – | – | – | – | – | – | – | – | not run | – | 7.6 | 2760521 (stopped in clock tree synthesis) |
| Link agent | `tsy_link_agent` | 550,404 | – | – | – | – | – | – | – | – | – | – | – | – | not run | – | – | not laid out on this tree |

Ten of the thirteen units pass. The request tracker routes and meets timing but its proof gave no answer, the token cache at 4K lines has not been laid out to the end, and the link agent has not been laid out on this tree (known issues). The proofs of the larger units took most of their time: 1,490 s of the request engine's 2,966 s with three cores. The request engine's proof starts from its reset and needs every array read held inside the array, as described in `tools/README.rst`.

`make gate` synthesizes two netlists and runs one test on each in the four-state simulator with the PDK's cell models, every flop starting at X. The CXS port runs `cxs_traffic` (seed 1) in `tb_cxs_link`. The whole `tsy_scb` is synthesized with both token arrays at 4,096 lines (`GATE_LINES` in the Makefile, the size that the layout takes) and runs `scb_smoke` (seed 1) in `tb_scb_smoke`, to which the define `SCB_NETLIST_LINES` gives the same size, because a netlist has no parameters. The RAM macros run on the models of `syn/ramcheck`. A check bound to each top (`syn/pnr/cxs_port_known.sv` and `syn/pnr/scb_known.sv`) fails the run if any control output is unknown on a clock edge after the first one out of reset. Valids, credits, CXS control pins and their check bits, link states, error outputs, the interrupt and the APB ready and error are checked, and flits, CXS data and control words and APB read data are not. A netlist is made again only when the RTL, the synthesis RAM wrappers or the constraints change. At 4,096 lines each tag bank way is placed in two `fakeram_32x46` macros, and the whole top's run is given 14 GiB of synthesis memory.

The runs below were made with `make gate SYNTH_THREADS=2` on the RTL of 6800e2b, on a shared machine, when the tag banks at 4,096 lines still kept their arrays in flops. Both passed. Neither has been made again on this tree. The synthesis of the whole bridge at this size estimated -381 ps on a path from the tracker's home token queue into a request engine entry's state, so its netlist does not meet 450 MHz either, which the gate-level run, having no delays, does not test.

| Run | Cells | Registers | Synthesis (s) | Edges checked | Simulation (s) |
|---|---|---|---|---|---|
| CXS port, `cxs_traffic` | 4,631 | 1,270 | 1 | 6,253 in each of two ports | 1 |
| Whole bridge, `scb_smoke` | 4,489,715 | 1,050,038 | 890 | 133 | 22 |

The smoke test is short at this size (the home snoop is answered 17 cycles after it is sent, against 151 at full size), so it covers reset, the mesh credit return, two APB reads, the refused request and the home snoop, and no link traffic. Tying off the reset pin of every flop of the bridge netlist made the check report unknown outputs and the run fail.

## Use

```
make lint     # Verilator -Wall and slang on each shipped build
make test     # CI's selection of runs in both simulators, with a pass/fail summary
make test ALL=1  # every seed of every test in both simulators
make elab     # the synthesis reader's check for latches, loops, undriven and multiply driven nets
make synth    # every unit and the full top at 450 MHz, slow corner (outside CI, the top alone 8 to 24 minutes)
make ramcheck # the synthesis RAM wrappers on macro models against the behavioural ones (outside CI)
make pnr      # each unit placed, routed at both corners and proved equal to its RTL (outside CI)
make gate     # the CXS port's and the whole bridge's netlists in a test each, started from X (outside CI)
make mutants  # the drawn one-line RTL faults, each applied to a copy and run against its test
make coverage # the unit testbenches in Verilator with line and branch coverage per RTL folder (outside CI)
make model    # the Murphi protocol models (outside CI; needs the rumur package)
make formal   # every proof task of dv/formal, each under a wall-clock limit, with a pass/fail summary
```

CI runs `.ci/run`, which calls `make lint` beside `make test`, then `make coverage`, `make formal`, `make mutants` and `make elab`, with the parallelism taken from the core count, and prints its own wall-clock and processor time at the end. Every Verilator testbench is built once, with line, branch and cover point coverage, and all its seeds run on that build, so `make coverage` only merges and checks what the test runs wrote. The bridge wrapper of the plane tests and the link agent of the link plane are built once as Verilator libraries and linked into their testbenches. Further seeds of a unit test run in the simulator that runs them cheaper. The first seed runs in both simulators where that is Verilator or where the line, branch and cover point figures need its Verilator run, and otherwise in the four-state simulator alone, so seven unit testbenches are not built by Verilator in CI. On the coverage files of the clean-clone CI run of 25baf0f, the Verilator runs so kept hit the same 98.8% of lines, 98.0% of branches and every cover point as all of that run's (`make coverage`). A plane or error-path test runs its first seed alone, in Verilator, and six of them also in the four-state simulator with shorter windows, and the ideal-bridge tests run in the four-state simulator alone. In CI every plane and error-path test but the five that measure a target runs at a shorter length, given by the `ci:` plusargs of its line in `tests.list`. `make test ALL=1` runs every seed of every test in both simulators at full length (section 1.6 of `doc/test_plan.rst`). A clean-clone run of `.ci/run` at 22efb65 on the otherwise idle eight-core machine took 920 s of wall-clock time and 100.6 processor-minutes (known issues). The tools, their versions and their command lines are described in `tools/README.rst`.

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
| `dv/model/` | Murphi models of the token protocol and of the token cache and home filter bank pipelines |
| `dv/tests/cases/` | directed cases written by the project |
| `include/` | the register header for software |
| `doc/` | specification (`interface.rst`), microarchitecture, design review table and test plan |
| `syn/` | constraints, synthesis RAM wrappers, known timing misses, the timing check and the RAM wrapper check (`syn/ramcheck/`) |
| `syn/pnr/` | layout settings, the corner report, the check of routed units and the gate-level check |
| `tools/` | tool include, simulation and synthesis runners, and tool notes |

## Known issues

Each line is an open item with its reason. Tests listed in `dv/known_issues.list` fail as expected and do not fail CI.

- The throughput target is not met. `scb_throughput` runs the condition of the throughput budget (clusters keep the lines they read, and each socket's footprint is twice its token cache at the way limit, so every fill evicts). It measured 0.313 completed remote reads per cycle per instance, lowest instance 0.152, against 0.45 (Verilator, seed 1, 74bb5f0), up from 0.127 (lowest 0.085) at 93d3acf. Between the two trees the tracker's eviction lookups, which went one at a time and always to the lowest slot first, were pipelined and taken round-robin, eviction posts stopped being lost, and forwarding entries began to wait on full home filter sets. Evictions now take 27 to 29 cycles on average per socket from the first `MSNP_CLEAN_INV` to the tokens leaving, where they took from 32 to 882 cycles, and the home filter sets held 7.3 lines with tokens away on average (12.7 before, the budget assumes 8), with 3 of 2,048 sets at all 16 ways (372 before). The miss entries are still the limit. The readers held 188.9 of their 192 reads open, and a read waited 248 cycles on average from the cluster's request to its first broadcast and 431 cycles from its broadcast to its first tokens, against the 427 cycles in all that 192 entries allow at 0.45 reads a cycle. Of the 181 requests sent again in the window (3.6% of 5,087 reads), the report gave 101 to a broadcast that had not yet reached every other socket, 33 to the home's read of the line through the local home that was still open, 28 to tokens of the answer still on their way to the requester, 9 to a full home filter set, 1 to tokens on their way home and 3 to a request that reached every socket and got no answer. Six are unclassified: five had already received their tokens, and their clusters got the data within 20 cycles after the broadcast left again, and one is the retry event without a broadcast of the next item. 15 requests escalated (0.29%). These figures are from the Verilator run at 89fbeca (seed 1), which measured the same throughput, reads and retries as 74bb5f0. Nearly all retries were of sockets 5 and 0, whose reads took about 1,000 cycles from the first broadcast to the data, and the retry trace (`+retry_trace`) shows broadcasts sent again leaving the pins 7 to 497 cycles after their retry event. Counters added to the tracker of a copy of the same tree show where a read waits before its first broadcast. In cycles 8,000 to 9,000 of the window a read spent 1 to 13 cycles waiting for the tag port, 10 to 12 with its acquire in flight and about 1 in the persistent table lookup, and then waited with its broadcast ready in the tracker's output, which the router's request lane refused in 76 to 80% of cycles at sockets 4, 5 and 7 (about 400 cycles a read, and 0.152 to 0.230 reads a cycle), in 63 to 67% at sockets 0, 2 and 3 (65 to 101 cycles) and in under 1% at sockets 1 and 6 (0.440 and 0.494 reads a cycle). The tracker holds one broadcast at a time, so a lane that the router refuses also holds back the other two, and a request's timer starts when its broadcast is picked, so the wait also counts against `REQ_TIMEOUT`. The request lanes of the router and the packer's order of classes between the tracker and the pins are therefore the resource that limits the figure, and they have not been changed. Why copies of the broadcasts of sockets 0 and 5 stay more than `REQ_TIMEOUT` on their way to another socket has not been traced, and is likely the same refusal at the sockets that forward them. This was the second attempt at the figure, and its best value stays 0.313 (lowest instance 0.152). After the miss entries were queued per line in arrival order, the same run measured 0.307 (lowest instance 0.182) with 162 requests sent again. `scb_throughput_evict`, in which each cluster loads and evicts its own lines, measured 0.406 (lowest instance 0.397) on the same tree, with no request sent again. Its clusters held about 165 of their 192 reads open, so that workload is close to its own limit of outstanding reads. On the tree of the latest synthesis and layout runs (1a7aca6) the two tests measured 0.340 (lowest instance 0.194) and 0.406 (lowest instance 0.384) in a CI run. Both tests are listed in `dv/known_issues.list`.
- In the Verilator run of `scb_throughput` at 89fbeca (seed 1), the tracker gives a retry event (`retry_o`, which `CNT_RETRIES` counts) without a broadcast at the pins when the tokens of a read come in as its timer expires. Socket 2 gave two events (cycles 7,553 and 7,557) and one broadcast, and its cluster got line 290008200504, asked for 1,044 cycles before, at cycle 7,561. Socket 7 gave an event at cycle 7,893 that no broadcast followed, and its cluster got line 120008701255 at cycle 7,896. `CNT_RETRIES` counts transient requests broadcast again (section 8.3 of `doc/interface.rst`), so the register counts one too many for each. The lines are inferred from the times at the pins, because the event carries no line. The report pairs events with broadcasts in order, so socket 2's lost broadcast shows as its last event (cycle 9,314), and the test fails that check. The four-state run at 93d3acf that saw a broadcast sent again with no retry event (line 090008600002 at cycle 1,811) has not been analysed. The run on the tree with the line queues gave no retry event without a broadcast, which does not show that the cause is gone.
- The four-state run of `scb_throughput` keeps its footprint in one set of every bank to save processor time, and its readers then hold only about 60 of 192 reads open, because the token caches have too few free lines in that footprint. Its figure is printed as a short run, and the README takes the figure of the Verilator run. With two sets and a footprint three times the cache at the way limit, a trial run held 165 reads open, still under the 170 that the report asks for, at 1,000 more cycles of warm-up, and its reads waited 450 cycles on average before their first broadcast. In that trial every socket reported exactly the same number of reads open, which has not been explained.
- A forwarding entry that meets a full home filter set waits for the home filter's freed-way event of its bank and set, and its acquire keeps the events of its set while its answer is in flight (design review row M-10). When every way of the set is bound (row M-9), the entry acquires again on a release of the set by an engine entry or on any done pulse of the tracker's home path, but a way bound to the token arrival port is not seen, and the entry's backstop, after four polls of 256 cycles without an event, covers it. A forward waiting for a copy's write-back, or behind a port, still waits for the 256-cycle poll, because the engine does not see the copy slot's release. `tsy_scb.u_engine.poll_fire` pulses whenever either backstop fires. The persistent table's re-send every 128 cycles is kept as a backstop (`tsy_scb.u_ptable.resend_fire`), as is the home path's poll (`tsy_scb.u_tracker.u_home.poll_fire`).
- A transient request whose home filter set is full learns it from the acquire that the intake makes for its new engine entry, so it holds that entry for the one operation before it is ignored, rather than holding none. A request of a set on which a forwarding entry waits is ignored at the intake.
- A forwarding entry that is freed because four others already wait on full home filter sets comes back with each re-send of its action by the persistent table (every 128 cycles), and each set-full answer that it meets names one more victim for recall. A waiting entry woken by its backstop that meets the set still full does the same. No test measures how many extra recalls this costs.
- A forwarding entry whose snoop found the responsible copy leaving does not snoop that cluster again while the token cache names it responsible with the owner token. Should the same cluster become responsible again with the owner token before the entry next acquires, the entry would wait until the persistent request changes. By rule 7 the socket cannot regain the owner token for a cluster while another socket's persistent request is active, so the case is not expected, but it has not been checked by a model or a test.
- The reference model accepts a home's recalls in its recall entry and in up to two of its four miss slots (design review row DR-24) and fails a third. It tells a recall in a miss slot from an escalated home snoop by the home's transient broadcasts of the line, which a recall never sends, and takes an `OP_PACT` without them for an escalation only when a home snoop of the line waits and the home's table has held another socket's entry of the line since that snoop arrived, because such an escalation skips its broadcasts (section 1.2 of `doc/test_plan.rst`). The specification does not say how the two differ at the pins, so this is a rule of the testbench, taken from the rules on transient attempts. A recall that starts while another socket's persistent request holds an entry of its line at the home, and a home snoop of the line waits at the bridge, is therefore counted as an escalation, and the checks of `CNT_RECALLS` and `CNT_ESCALATIONS` would then fail by one. No run has shown that case. An earlier form of the rule, which also took every recall with a home snoop of its line open at the pins for an escalation, failed the four-state run of `scb_hf_recall` (seed 1), because a snoop that meets the recall entry is retried after the recall's `OP_PACT` has left.
- A home runs up to six recalls at once, in the recall slot and at most two persistent slots (design review rows DR-24 and DR-25), and binds a victim through its recall entry's acquire, a few cycles after the victim is named. The home filter bank itself binds no victim, so a victim that waits in the home path's recall queue of four lines, because no home entry is free for recalls, can be named again. Such an answer names nothing new. A full-set answer that finds the queue full, or that loses to another port's answer in the same cycle, is not kept either, and its set is named again when the requester tries again. How often this happens in the plane has not been measured.
- The home filter testbench checks the freed-way events at the tag array's output, because Verilator does not resolve the port of the filter by its hierarchical name in the shared environment. The filter passes the events through unchanged, which lint alone checks.
- Some tracker waits still run on 32-cycle timers, because their events do not reach the tracker, or can come before the wait begins: a miss entry or write-back slot whose line is bound to a request-engine entry (the engine's done pulse can come before the busy answer) or to the token arrival port, a fill that finds every way of its set bound or whose post found every eviction slot busy when a release unbinds a way without freeing it (a freed way or a slot end wakes it at once), every wait of a write-back slot, and the persistent table polls of escalating and parked entries (`POLL_WAIT`). Each timer pulses a signal when it runs out (section 3.5.1 of `doc/microarchitecture.rst`). Before the write-back slots' waits had their timers, a cluster evict that met its own line's miss entry as it released waited for ever (`scb_latency` and `scb_local_hit` in the four-state simulator, and every error-path test).
- A victim that the token cache posts is dropped when it meets a post of the miss entries or of another bank in the same cycle, and its set is posted again only at its next operation. Until then the set holds more lines than the way limit. Between a fill's own victim post and the eviction's acquire, another operation of the set can post a second line, so the set may lose one line more than the limit asks. Neither case has been measured.
- The tag bank's line-order checker (`dv/unit/tcache/tb_tag_bank_check.sv`) does not model an eviction slot's acquire, which can bind the set's next victim, and the token cache unit tests issue none. Those acquires are checked only through the tracker unit tests.
- The receive buffer's header reads are not visible at the top, so the throughput report gives packets per link instead. Forwarding entries waiting on full filter sets, the time from an eviction's post to its tokens leaving, and the polls of the request engine and the tracker's home path are printed as not measured, because no signal of this tree gives them.
- `make synth` fails on the whole instance. The whole `tsy_scb` at full size misses 450 MHz by 35 ps on the timing of the whole, from a request engine entry's state into the forwarding stage's yield pick, and by 30 ps by module on the receive buffer's head outputs to the router, which meet in the receive buffer and the link agent alone (e438136, from -425 ps at ed63bef). Every unit meets alone (section Synthesis). `make synth` is not part of CI, because the whole top alone takes 8 to 24 minutes (476 s and 1,436 s in two runs beside other work) and 5 GB with two threads.
- `make pnr` fails. Ten of the thirteen units pass on the RTL of this tree (section Place and route). The request tracker routes with no violation and meets setup, hold, recovery and removal at both corners (setup +134.7 ps at WC), but the proof of its routed netlist ended without an answer when its 1,800 s budget ran out (3,147 registers of the reference without a partner). A read of the broadcast's line address past the 192 entries, x in the reference, was mended after that run, and the tracker has not been laid out again. With that read mended, the tracker's synthesized netlist of this tree (485,031 cells, `PNR_STOP=synth` of `tools/run_pnr`) was proved equal to the RTL in 1,182 s with two threads, so the x read was the likely cause, but no layout and proof of the routed netlist of this tree has been run. The token cache at 4K lines has not been laid out to the end in two attempts: at 45% utilization global routing still had about 11,000 tracks of overflow after 30 extra rounds when the run was stopped by a full disk, and at 30% clock tree synthesis was ended by the machine running out of memory (7.8 GB peak in that step, beside other runs), with -932 ps of setup slack at the slow corner before repair on paths to `rsp_o`. The link agent has not been laid out on this tree. Its synthesized netlist, before the packer took its link enable and `LINK_UP` as next-cycle values, was proved equal to the RTL in 668 s (two threads, 10.4 GB), and its last layout, at ed63bef, routed every net with 3 router DRC violations of the kind that the receive buffer's 6 um halo removed.
- A unit laid out alone times the reset from its own port, so the release of `rst_ni` across the whole instance is not timed. No unit's layout is checked beyond the router's own DRC, and the proof of a routed netlist is made with free registers (`tools/README.rst`). The macro Liberty files exist at the typical corner only and no derate is applied at the slow and fast corners. `make ramcheck` rests on macro models whose read behaviour the Liberty files do not state. `make gate` has not been run since its netlists were made at 6800e2b.
- CI runs at its limit of 100 processor-minutes. A clean-clone `.ci/run` at 22efb65 on the otherwise idle eight-core machine took 920 s of wall-clock time and 6,036 processor-seconds (100.6 processor-minutes), just over the limit, and one at 1a7aca6, the same RTL, took 1,088 s and 92 processor-minutes beside a two-thread proof run for its first ten minutes. One at 2d50112 took 1,145 s and 120 processor-minutes on the idle machine. The cause of the spread has not been measured. Most of the time goes to the Verilator builds (the plane library and the full-size bridge testbench the largest), the plane runs of the target tests and the four-state unit runs. A clean-clone run with half as many runs at once (`JOBS=4`, stopped part way) spent more processor time on the same runs, so CI keeps one run per core. A two-core machine has not been run.
- A remote fill that meets a full home filter set is answered only after its request escalates at the second timeout (2,185 and 2,361 cycles with the default `REQ_TIMEOUT` in the old `scb_hf_recall`), because the retry after the recall does not take the freed way (measured before recalls ran several at once). Before that change a recall that yielded to another socket's persistent request held the home's other recalls back (14 fills waited 2,700 to 4,600 cycles behind one stalled cluster in an earlier form of `scb_hf_recall_persist`). The fill latencies have not been measured with several recalls at once. `scb_hf_recall` runs at the default `REQ_TIMEOUT`, where its 4 fills escalated and waited up to 2,347 cycles (Verilator, seed 1), and the other recall tests at 250 cycles.
- The plane drain ends once the reference model has settled and no pin has been active for 48 cycles. The margin rests on the longest silence seen inside a bridge in six instrumented four-state runs (22 cycles), not on a proof.
- The plane's bridge library is built by Verilator without coverage, so the coverage figures come from the unit testbenches, and the plane runs add only the reference model's cover points.
- Several modules of the tracker exceed the house limit of about 600 lines of logic: `tsy_trk_miss_entry.sv` (about 930 lines with comments and declarations), `tsy_trk_miss.sv` (890), `tsy_trk_home_entry.sv` (850), `tsy_trk_miss_copies.sv` (830) and `tsy_trk_miss_evict.sv` (810). The request engine and the tag bank were split, and `tsy_trk_miss.sv` lost its allocation to a module of its own.
- The link peers of the full-size bridge test (`scb_evict`) send one packet a flit and never two starts in one flit, and the test drives one line at a time, so the full-size arrays see no contention.
- The plane, error-path and link-plane testbenches take their CXS pin arrays and link models from `dv/plane/common/` (`plane_cxs_pins.svh`, `plane_link.svh`), and the two test peers keep their owed credits in `owed_credits` of `link_plane_pkg`. The CXS port connections of the bridges and link agents, the CXS monitor of the plane and link-plane testbenches, and the port lists of the absent peer (`dv/plane/errors/absent_peer.sv`) and the full-size bridge testbench's link peer (`dv/unit/scb/scb_link_peer.sv`) are still written twice, as a duplicate-lines check of the tree shows.
- A transient request whose `REQ_TIMEOUT` is shorter than the loaded read latency is broadcast again while its tokens are on their way, and the home serves the read twice. The second token goes home from the requester.
- A kick of token arrival or the tracker takes the target of the newest of the last eight table actions of its line, so a kick that waited while the request it names was deactivated serves the active request instead (`engine_action_busy` and `engine_late_activation` cover the table actions, and no test sends a stale kick). A kick whose line's last table action is older than the eight kept still names the request that was active when its tokens arrived, and its forwarding entry can then serve a deactivated request.
- A table action that needs a new forwarding entry while four are already parked holds back the table's actions behind it until a forwarding entry is free, which can wait on local snoops. Once the table's queue of eight actions is full, the table takes no persistent message, received or its own, so in that time the bridge does not keep the response bound of section 5.3 (`RSP_LAG`), which counts from a message's arrival at the pins. Section 5.3 states the wait for an own `OP_PACT`. This was found by reading the RTL, and no test fills the four records.
- The counted cycles of section 5.3 do not bound the bridge's own persistent messages when uncounted cycles come between them. When a port's shared header credits come back one at a time, a write-back can take each one in a counted cycle, and a response can take the uncounted cycle between, in which `CQ_PER` lacks a header credit, so the packer's class round-robin never reaches `CQ_PER`. This was found with a model of the packer's class scheduling, not by a test, and the same may hold for `CQ_RSP` and `RSP_LAG`, which was not checked.
- Tokens of a cluster write-back under another socket's persistent request go home and are forwarded from there by rule 5. Only capacity evictions send them straight to the requester.
- The plane reference model allows the bridge's table 100 cycles of lag behind the link pins in its marked-entry, rule 6 and active-request checks, and skips its check of the local home's data for reads that reach the home within 100 cycles of the owner token's return. Its marked-entry check counts from a mark's arrival, or from the own `OP_PDEACT` leaving the pins, in plain cycles, so it would flag two kinds of `OP_PACT` that section 5.3 allows: one checked before a mark arrived that leaves more than 100 cycles after the mark, and one sent while another socket's entry is unmarked in the bridge's table because that socket's `OP_PACT` arrived before the bridge's own `OP_PDEACT` of the line left. No plane run has met either case. The bound of 150 counted cycles on an own persistent message (250 at a `REQ_STARVE` of 1 to 15, none at 0) was worked out from the queue depths in the RTL and an exhaustive search of one port's class scheduling, which gave at most 117 and 195 counted cycles. It has not been measured by a test.
- The two-state random start of the four-state simulator is wired into the runner, but no test line uses it, because `scb_random_init` stopped on an internal fault of the simulator with seed 3. On a heavily loaded machine the four-state simulator also reported internal faults in plane runs, restarted and reached the runner's 900 s limit.
- At their CI lengths the shortened plane tests leave out the final read-back of every line, and some scenarios are met only a few times: `scb_engine_cancel_race` hit its cover point of an engine read under a home snoop once at 16 race pairs against four times at 32 (Verilator, seed 1), and `scb_backpressure` checks that credit returns were held back, but no bridge ran out of credits at either length. `make test ALL=1` runs them at full length.
- The agents of the full-size bridge testbench pass data between always blocks of one clock edge through queues and functions, so the order in which a simulator runs those blocks can change a run. Built out of line in Verilator, those functions hid their reads and writes from Verilator's ordering, and `scb_evict` then ran six cycles apart from the four-state simulator, so they stay inline. The race itself is not removed.
- The local home model does not keep the data of a snoop data answer for later reads, which the specification allows, so that path is not exercised.
- Finite response and writeback credits are not covered by any protocol model, and the message models cover one line with two active sockets and a bystander, and three contending sockets only in the persistent-table model.
- The bank pipeline models found four ways in which a fill or a forwarding entry that waits on a full set is never woken (design review rows M-7 to M-10): a way freed by something other than an eviction slot, a forwarding entry that could name no victim, and a freed slot or way signalled while the full answer is still in the response queue. In the RTL the token cache signals every way that it frees, and a miss entry whose fill waits on its set acquires again on that event or on a slot end, keeps both events while its acquire is in flight, and still has its 32-cycle timer. A forwarding entry keeps the freed ways of its set while its acquire is in flight, and one that named no victim acquires again on a release that it can see (`engine_forward_wake_in_flight`, `engine_forward_no_victim`). Neither was checked against the model's traces. `tracker_fill_wait_freed_way` and `tracker_fill_wake_in_flight` pass, but the second frees the way one cycle after the bank's answer, so the record kept while an answer waits in the token cache's response queue is not exercised by any test.
- The check of `engine_yield` that an engine answer goes to the persistent request active at its hand-over allows 8 cycles between the engine's acceptance of an action and the hand-over (`TABLE_LAG` of `tb_req_engine`), a figure of the testbench and not of the specification. It counts an answer to a persistent requester as a redirected transient answer by its shape and order, so a redirected write, or a read whose only token is the owner token, that arrives before the forward would be counted as the forward's. Forwarding entries' own answers are not checked against the table at hand-over.
- The plane's check of the response bound (section 5.3 of `doc/interface.rst`) leaves out of its count the cycles in which a port is outside RUN or holds no CXS credit, but not those in which a port lacks a class credit, which the testbench does not track, so it is stricter than the bound while a port waits for class credit. The error-path and ideal-bridge testbenches count every cycle.
- The specification does not say which line of a full home filter set is named as the recall victim. `scb_hf_recall_persist` therefore holds a persistent write open on every line of the set, and it does not show which line a set with only some lines under persistent requests gives up. A full turn of the set did not force a line under a persistent request out in an earlier form of the test.
- A stuck CXSACTIVEREQ check bit is counted once per run of mismatches, on its second cycle, while a stuck CRDGNT, ACTIVEACK or CRDRTN check bit is counted every cycle. A flit with a CXSCNTL parity error can still add up to two code 0x03 errors when its untrusted start bits point at chunks with bad byte parity (read of the code, no test). No unit test drives three or four code 0x02 errors, or two of code 0x06 or 0x07, in one cycle through a CXS port, and the proofs of the CXS port and receive buffer do not check the counts.
- The two Murphi bank pipeline models (`dv/model/tsy_pipe.m` and `tsy_hfpipe.m`) repeat much of each other's text, because the model checker reads one file per model.
- Mutants M10 and M13 are waived, because each flips a value that is never read and its equivalence proof does not finish in 600 s. M13's line in `tsy_ptable.sv` loads the write flag of a deactivate or re-send, which nothing has read since `OP_PDEACT` sends `pwrite` zero.
- `tsy_tcache` and `tsy_hfilter` list the shared bank pipeline in both file lists, so a build that takes both must name those files once.
- The plane's cluster model keeps its own dirty flag through an `MST_UC` grant, so its write-back of such a line is still dirty, and no plane test can show a grant that drops a dirty line to clean. `scb_pins_clean_unique` and `engine_snoop_dirty` cover that case at one bridge and at the engine.
- A home entry whose escalated snoop is answered with poison is wound up by the same rule as other answers, but no directed test reaches that case, because `tb_trk_home` has no fenced home filter set.
- The specification does not define the `dirty` field of a cluster's `MDAT_WRITE_DATA` (section 4.2), does not say how a persistent read that holds only the owner token serves a queued `MREQ_READ_UNIQUE` (section 5.3), and gives no bound for the `OP_PDEACT` of a home snoop's persistent request once it has what it needs. The pin-level tests take the dirty flag from the state the cluster was granted and allow 300 cycles for that `OP_PDEACT`.

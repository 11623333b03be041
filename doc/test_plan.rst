..
   ============================================================================
   test_plan.rst : plane testbench, reference model, tests and cover points
   ============================================================================

#####################
Tansy-SCB Test Plan
#####################

The plane testbench and its reference model are written from the interface
specification alone. Section numbers prefixed with "I" refer to that
document, and review IDs (DR, R2, M) to the design review.

============================================================================
1 Design
============================================================================

The plane testbench joins the eight sockets of one address plane. Every
socket has a mesh with 16 cluster models and a local home with memory, and
the mesh meets the bridge at one mesh port with the four credited channels of
section I4. The link side of the eight bridges is seen by link monitors,
which pass every packet header and line to the reference model. The
reference model follows every socket's tokens and every cluster copy and
holds a shadow memory of the whole plane.

Two testbenches share the agents and the reference model. In
``tb_plane_model`` an ideal bridge stands in for the eight instances. It is a
transaction-level model that implements the token protocol between the
sockets with zero or fixed hop latency and reports its packets hop by hop.
In ``tb_plane_top`` the same agents and reference model are wired to eight
``tsy_scb`` instances, which are joined by link models and brought up by
software over APB (section 1.4).

The testbench files are listed below.

==========================================  ==================================
File                                        Contents
==========================================  ==================================
``dv/plane/model/plane_pkg.sv``             Constants, checks, random numbers
                                            and the reference model
                                            ``plane_ref_model``
``dv/plane/model/plane_mesh_if.sv``         One mesh port, four channels each
                                            way
``dv/plane/model/plane_agents.svh``         Mesh fabric ``plane_mesh``,
                                            ``plane_cluster`` and
                                            ``plane_home``
``dv/plane/model/plane_traffic.svh``        Random traffic, directed
                                            scenarios and the final drain
``dv/plane/model/ideal_bridge.svh``         Bridge port model and
                                            ``ideal_bridge`` with its planted
                                            faults
``dv/plane/model/tb_plane_model.sv``        Plane of eight sockets around the
                                            ideal bridge
``dv/plane/top/tb_plane_top.sv``            Plane of eight ``tsy_scb``
                                            instances, link models, packet
                                            taps, APB software and tests
``dv/link/plane/link_model.sv``,            CXS link with latency and faults,
``cxs_monitor.sv``,                         CXS rules, and the flit parser
``link_plane_pkg.sv``                       (shared with the link plane test)
``dv/unit/ctrl/tb_ctrl_pkg.sv``,            Register values taken from the C
``tsy_scb_regs_dpi.c``                      header
``tests.list``                              Registered tests and seeds, one
                                            list in each folder
==========================================  ==================================

1.1 Mesh agents
---------------

The mesh fabric of a socket routes flits by target node (clusters 0 to 15,
home ``0x10``, bridge ``0x20``, the reset values of ``MESH_NODE``). Flits
between clusters and the local home take 3 to 5 cycles (8 to 10 with
backpressure) and are delivered in the order sent. At the bridge port the
fabric holds the credits that the bridge returns on each receive channel and
grants up to 15 credits on each transmit channel, holding each return back
with a programmable probability for backpressure.

A cluster issues loads and stores on a footprint given by the test and keeps
a cache of programmable size with the states of section I4.2. It evicts a
random line when full and at random, always with ``MREQ_EVICT`` or
``MREQ_WRITE_BACK`` and its data, and the fabric holds the data of a
write-back until its request has left on a request credit (section I4.5,
rule 9). It performs one access to a new line before it answers a snoop of
that line, and answers snoops while it waits for its
own requests. A store writes the cluster's own 64-bit word of the line, so
false sharing is real sharing at line size.

The local home keeps memory (80-cycle read latency), a directory of its own
clusters and the global permission that the bridge last granted. It handles
the requests of one line one at a time in arrival order. A cluster request
that needs global permission sends ``MSNP_HOME_SHARED`` or
``MSNP_HOME_UNIQUE`` to the bridge. A retry releases the line, and the
request goes to the back of the line's queue, so every request received
before it, the bridge's included, is handled before the snoop is sent
again. Bridge reads and writes are served without a home snoop, and
``MRSP_WRITE_ACK`` is sent after memory holds the written data.

Each agent checks the side of the rules that the bridge keeps. The checks
are listed below. Every check adds to the test's check count.

.. list-table:: Agent checks
   :header-rows: 1
   :widths: 60 20 20

   * - Check
     - Agent
     - Section
   * - Bridge returns at most 15 credits per channel
     - Mesh fabric
     - I4.1
   * - Bridge sends only with a granted credit
     - Mesh fabric
     - I4.1
   * - No unknown valid on a transmit channel
     - Mesh fabric
     - I4.1
   * - A read is granted ``MST_SC`` or ``MST_SO``
     - Cluster
     - I4.4
   * - A unique request is granted ``MST_UC`` or ``MST_UD``
     - Cluster
     - I4.4
   * - ``MRSP_COMP`` to ``MREQ_CLEAN_UNIQUE`` only while the copy is present
     - Cluster
     - I4.4
   * - No ``MRSP_ERROR`` after the domain join, no poison
     - Cluster
     - I4.4, I9
   * - Eviction completes with ``MRSP_COMP``
     - Cluster
     - I4.4
   * - Snoops carry a cluster snoop opcode from the line's home node
     - Cluster
     - I4.4
   * - Home snoop answers have the states of I5.4, with no dirty data
     - Local home
     - I5.4
   * - Bridge acknowledges its reads
     - Local home
     - I4.4
   * - No request for a remote line at the local home
     - Local home
     - I4.3

1.2 Reference model
-------------------

The reference model ``plane_ref_model`` is called by the link monitors, the
mesh fabrics and the clusters. Its calls are listed below.

.. list-table:: Reference model calls
   :header-rows: 1
   :widths: 55 45

   * - Call
     - Called by
   * - ``observe_packet(socket, port, outbound, pkt)``
     - Link monitor, at each hop in each direction
   * - ``observe_mesh(socket, channel, dir, flit)``
     - Mesh fabric, every flit (``DIR_TO_BRIDGE``, ``DIR_FROM_BRIDGE``,
       ``DIR_LOCAL``)
   * - ``copy_granted(socket, cluster, addr, state, with_data, data)``
     - Cluster, on a grant
   * - ``copy_left(socket, cluster, addr, state)``
     - Cluster, on a snoop answer
   * - ``home_data(socket, addr, data)``
     - Local home, on data to the bridge
   * - ``load_completed(socket, cluster, addr, value)``
     - Cluster, at the load
   * - ``store_performed(socket, cluster, addr, value)``
     - Cluster, at the store
   * - ``order_arrival(socket, req)``,
       ``order_answers(socket, ...)``
     - Pin monitor of ``tb_plane_top`` and ``tb_plane_model``, at each
       rising edge, with the request flit taken and the response and data
       flits sent to the mesh
   * - ``drain_check()``
     - Test, at the end
   * - ``held_by(addr, socket)``
     - Test, for directed checks

Tokens leave a socket when it sends an ``OP_TOKENS`` packet that it created
and arrive when its destination takes it. Pass-through hops change nothing.
A store is ordered when the cluster performs it, and the shadow memory is
updated then. The checks are listed below.

.. list-table:: Reference model checks
   :header-rows: 1
   :widths: 70 30

   * - Check
     - Invariant or rule
   * - Per line, tokens held plus in flight equal eight with exactly one owner
       token, after every packet
     - Token conservation
   * - A socket never sends more tokens than it holds, nor an owner token that
       it does not hold
     - Token conservation
   * - No socket keeps the owner token while it sends its last other token, nor
       sends its last token while one of its clusters holds a copy
     - I5.2 rules 1 and 4
   * - Owner token only with data, dirty only with the owner token, ``CLS_WB``
       only to the home socket
     - I3.5
   * - Data in a packet, a grant or a home read (while the home holds the owner
       token) is the latest store
     - Latest store
   * - A unique grant needs all eight tokens and no other valid copy in the
       plane, ``MST_SO`` needs the owner token, ``MST_SC`` a token, and a
       socket has one responsible copy
     - Single writer
   * - A store needs all eight tokens, ``MST_UC`` or ``MST_UD``, and no other
       copy
     - Single writer
   * - A load needs a copy and a token and returns the shadow value
     - Latest store
   * - When enabled, a cluster request completes within 8,000 cycles, and so
       does an ``OP_PACT`` until its ``OP_PDEACT``
     - Bounded completion
   * - With ``+check_order``, a cluster request of a line is answered only
       after every earlier request of that line at the same bridge
     - I5.3, I6 (two local requests on a line)
   * - A socket holds at most one persistent entry per line and activates no
       slot that is still valid
     - I5.3
   * - ``OP_PDEACT`` names a valid entry of its sender for the line
     - I5.3
   * - No ``OP_PACT`` while the sender's table holds a marked entry for the
       line
     - I5.3
   * - No ``OP_GETS`` or ``OP_GETM`` while the sender's table holds a valid
       entry of any socket for the line
     - I5.2 rule 6
   * - At the end no token is in flight, no persistent request is active, and
       no remote socket holds tokens without a copy
     - Drain

The model keeps a copy of every socket's persistent table (valid, marked,
read or write, and line, per socket and slot). The sender's own table is
changed when its ``OP_PACT`` or ``OP_PDEACT`` leaves the first of its three
ports, and every other table when the broadcast reaches that socket's
receive pins. ``OP_PDEACT`` clears the sender's entry and marks every other
valid entry of the line, and the active entry of a line is the valid entry
of the lowest socket. Because a table inside the bridge lags its pins, the
checks of a marked entry and of a transient request count only entries that
were valid or marked at least 100 cycles before the packet (``+table_lag``).
Every persistent broadcast must leave its sender on all three ports.

Every test checks that tokens answer the active persistent request, by the
bound of section I5.3. Once another socket's request has been the active one
for a line in a socket's table for 100 counted cycles (``RSP_LAG``), every
``OP_TOKENS`` packet of that line that the socket sends on ``CLS_RSP`` must
go to that socket. A packet counts as sent at its last flit, so a response
with data is given one cycle more. ``tb_plane_top`` leaves out of the count
every cycle in which a link port of the socket is outside RUN or holds no
CXS credit, as its CXS monitor sees them. A cycle in which a port lacks a
class credit is counted, because the testbench does not track class
credits, so the check is stricter than the bound while a port waits for
class credit. ``tb_plane_errors`` and ``tb_plane_model`` count every cycle.

The wait of a cluster request is counted from its request flit at the
bridge's receive pins to its grant. A request for a line homed at its own
socket never enters the bridge and is counted from its request to the local
home. In ``tb_plane_top`` the bound of 8,000 cycles (``+bound``) is always
checked, and a request still open past it fails the test at once. The
model counts the ``OP_PACT`` broadcasts and the completed requests of every
socket, and the verdict prints them. At the end of every test,
``CNT_ESCALATIONS`` of each socket must equal the ``OP_PACT`` broadcasts of
its misses and home snoops, and ``CNT_RECALLS`` those of its recalls.

Recalls are checked as follows. A home runs its recalls in the recall
entry (``pslot`` 4) and in at most two of its four miss slots. Every
``OP_PACT`` or ``OP_PDEACT`` in the recall entry must come from the line's
home socket, and its ``OP_PACT`` must be a write. An ``OP_PACT`` in a miss
slot is taken as a recall when the home sends a persistent write for a line
of its own and has broadcast no transient request of the line since its
last granted home snoop. An escalated home snoop follows its own
broadcasts, because a snoop answered with ``MRSP_RETRY`` keeps its tracker
and attempt count, while a recall sends none. The exception is an
escalation that skips its broadcasts because the home's table holds
another socket's entry of the line (rule 6 of section I5.2). An
``OP_PACT`` without broadcasts is therefore taken as an escalation when a
home snoop of the line is open or retried and not yet granted, and the
home's table has held such an entry at any cycle since that snoop arrived.
An open home snoop alone decides nothing, because a snoop that meets the
recall entry can be answered with ``MRSP_RETRY`` after the recall's
``OP_PACT`` has left. A third recall in the miss slots of one socket is an
error. When the home sends the recall's ``OP_PDEACT``, it must hold
all eight tokens, the owner token among them, unless another socket's
persistent request met the recall. Recalls are counted apart from
escalations, so the escalation share of section I5.5 and
``CNT_ESCALATIONS`` count only the persistent requests of misses and home
snoops, and ``CNT_RECALLS`` counts every recall. A token cache eviction is counted when
a socket that is not the home sends tokens on ``CLS_WB`` after its bridge
sent ``MSNP_CLEAN_INV`` for the line and before it received tokens of the
line again.

The arrival order check follows the requests that the bridge serves as
the home of a remote line and acknowledges, which are ``MREQ_READ_SHARED``,
``MREQ_READ_UNIQUE`` and ``MREQ_CLEAN_UNIQUE`` from a cluster. Each joins
the queue of its socket and line in the cycle its flit is taken at the
bridge's request pins. Its answer is the ``MDAT_COMP_DATA`` or
``MRSP_COMP`` that leaves the bridge with its cluster and ``txn``, and at
that cycle no earlier request of the queue may still be open. A failure
names the socket, line, cluster and cycle, the request expected first and
the one answered. ``MRSP_RETRY`` and ``MRSP_ERROR`` refuse a request
without serving it (section I4.4), so they close it unchecked. Write-backs
and evictions are accepted at once and are not queued. The bridge has one
request channel, so two requests never arrive in the same cycle. Two
requests of a line can be answered in one cycle, one on the response and
one on the data channel, and such a pair has no order at the pins. It is
counted and not checked. A run with the check prints the answers checked,
the pairs answered together, the requests refused and those still open,
and fails when it checked no answer.

1.3 Ideal bridge and planted faults
-----------------------------------

The ideal bridge serves one transaction per line at a time, in arrival
order, and answers a home snoop with a retry whenever another transaction
holds the line or a write to the local home is pending. It keeps the rules
of sections I4.4 and I5.2 to I5.4 that are seen at its ports. A read gets
one token with the data and a write gets every token. The responsible copy
is granted with the owner token, write-backs and last copies go home on
``CLS_WB``, and dirty data is written to the local home before the home
snoop is answered. It never needs a persistent request. Its copy for fault
planting carries one of three faults, each selected by ``+fault`` and
applied once. Each fault and the check that reports it are listed below.

=================  =========================================  ================
``+fault``         Fault                                      Reported by
=================  =========================================  ================
``lost_token``     A write-back home carries one token fewer  Conservation,
                   than the socket gives up                   last-token rule
``stale_data``     A shared answer from a remote dirty owner  Data check of the
                   carries the memory value                   packet and load
``seven_tokens``   A write collects one token fewer in the    Unique grant and
                   packet than in the bridge's state          store checks
=================  =========================================  ================

A fault test without ``+expect_fault`` fails. The runner's known-issue list
accepts a failure but does not require one, so the registered fault tests
add ``+expect_fault``, which turns every error into a counted detection and
passes only when the reference model has reported the fault.

1.4 Top-level plane
-------------------

``tb_plane_top`` instantiates ``tsy_scb`` once per socket with
``socket_id_i`` set to the socket and ``plane_id_i`` to 0, through the
parameter-free wrapper ``plane_scb`` that fixes both tag arrays at 4,096
lines, so that Verilator can build one bridge as a hierarchical block for
all eight. Port ``d`` of
socket ``s`` is joined to port ``d`` of socket ``s ^ (1 << d)`` by two link
models, one per direction, each followed by a CXS monitor. A link model
delays every signal of its direction by the hop latency (one cycle by
default, 40 cycles in the performance tests), passes the asynchronous
CXSACTIVEREQ pair with a random skew, and can flip a data, header or control
bit or set ENDERROR on one packet. The monitor checks the CXS rules of
section I3 at the transmitter's pins. With ``+link_layer`` the CXS credit
loop closes at each end of the hop, as a link-layer controller next to each
bridge would close it, and only the flits and the activation pair cross the
hop. The performance tests (``scb_throughput``, ``scb_contention`` and
``scb_escalation``) run in that mode, and every other test in the default
one.

A packet tap parses the flits of every link direction twice, at the sending
pins and at the receiving pins, and passes each finished packet to
``observe_packet`` as outbound at the sender and inbound at the receiver.
Tokens therefore leave a socket when its packet has been sent and arrive when
the last chunk reaches the destination's pins. A packet that ends with
ENDERROR is not passed on. The mesh agents see the bridge through the same
``plane_mesh_if`` as in ``tb_plane_model``.

Software runs on the APB port of every socket. Each socket takes a step of
the sequence before any socket takes the next:

1. Write ``MESH_NODE`` with the node IDs of the mesh agents (the reset
   values) and read it back, then set ``CNT_CTL.ENABLE``.
2. Set ``LINK_EN`` on all three ports.
3. Set ``LINK_REQ`` on all three ports.
4. Poll ``LINK_STATUS`` until ``LINK_ACK`` is 1 and ``LINK_DOWN`` is 0,
   check that both states read RUN, and set ``LINK_UP``.
5. Set ``JOIN_REQ`` and poll ``DOMAIN_STATUS`` until ``JOIN_ACK`` is 1.

Expected register values come from a copy of ``include/tsy_scb_regs.h``
in ``dv/unit/ctrl/tb_ctrl_pkg.sv``, so that the plane testbenches import no
DPI function, except ``CONFIG.TC_LINES_LOG2`` and ``HF_LINES_LOG2``, which
are expected to report the array sizes of the build (12 for the 4,096-line
builds, 15 at full size). ``ctrl_regs`` compares every value of that copy
with the header itself through DPI at the start of each run, so a header
change that is not copied fails it. Every APB access must complete without
a wait state and without ``pslverr_o``. The APB task starts every setup
phase while the clock is low, and waits for the falling edge when it is
called with the clock high, so a caller woken by a rising edge never places
a setup phase in the edge that the bridge samples. While ``rst_ni`` is low, every mesh valid and credit output
and ``irq_o`` must be low, and the CXS monitors check the CXS outputs.

When a test fails, the testbench prints a failure case: the first error with
its cycle, the last twelve packets and mesh request and snoop flits of the
line it names, and the last flits at each bridge's mesh port.

Every test ends with the drain. A Verilator run first reads every line of
the footprint once more (the sweep), each at a random cluster of a random
socket, among the clusters that made traffic in a random test and among
all 16 in a directed one. Every cluster then evicts all it holds (the
flush), and
the testbench waits for the plane to settle before the reference model's
drain check and the counter checks. The plane has settled when all of the
following hold:

* the reference model has settled (no token in flight, no valid persistent
  entry, no remote socket holding tokens without a copy),
* no packet is between the sending and the receiving pins of a link,
* no mesh flit waits for delivery and no local home is serving a request,
* no packet or mesh flit has crossed a bridge pin for 48 cycles.

The links are counted apart from the tokens because a request broadcast
that is still on its way can draw tokens from the home. The 48 quiet cycles
are twice the bridge traversal target of 24 cycles and cover the work a
bridge does between two of its pins. The longest such gap seen, in
four-state runs of six tests with a longer wait, was 22 cycles, between
batches of memory writes of returned dirty lines at a home in
``scb_engine_vs_home``. A plane that has not settled within 5,000 cycles
fails the test with the name of the wait (the drain, a phase or a
scenario's own check), and every wait prints the cycles it took.

A directed scenario is a list of steps, each a load, store or evict by one
cluster, grouped in phases. A step starts at its offset from the start of
its phase, and a phase starts once every step of the earlier phases has
completed and the plane has settled as above. Offsets within a phase set up
races, such as the 0 to 12 cycles between a write-back and a home snoop in
``scb_writeback_crossing``, and the phases order the steps that must follow
one another. The eviction and recall scenarios use the same phases. Where a
scenario needs more than timed steps, a side task runs within a phase and
holds it open until it is done, as the readers of ``scb_hf_recall_race`` do
for the phase of the new lines.

1.5 Running the tests
---------------------

Every test reads ``+seed``, seeds one random stream, runs under a cycle
watchdog and ends with one verdict line and ``$finish``. One test is run with
``make sim TB=plane_model_small BUILD=build/planedv``, all tests of
the ideal bridge with ``make test TESTS=^plane_model`` and all tests of the
RTL plane with ``make test TESTS=^scb_``. The plusargs are listed below.

==================  =========================================================
Plusarg             Meaning
==================  =========================================================
``+test=NAME``      Traffic or scenario, section 4.1
``+seed=N``         Random stream
``+fault=NAME``     Planted fault of the ideal bridge, section 1.3
``+expect_fault``   Pass only when the reference model reports the fault
``+ops=N``          Operations per cluster in random traffic
``+clusters=N``     Clusters per socket that issue traffic (1 to 16)
``+watchdog=N``     Cycle limit (400,000 for ``tb_plane_model``, 15,000 to
                    40,000 for ``tb_plane_top``)
``+trace=ADDR``     Print every event of one line (hexadecimal line address)
``+latency=N``      Link hop latency in cycles (``tb_plane_top``)
``+readers=N``      Loads outstanding per cluster in ``scb_throughput``
``+window=N``       Measured cycles of the throughput tests (default 2,000
                    in ``scb_throughput``, 1,500 in ``scb_throughput_evict``)
``+keep_sets=N``    Sets of every bank in the footprint of ``scb_throughput``
``+sweep=0``        No final read-back of every line in the drain
``+bound=N``        Longest wait of a cluster request (default 8,000)
``+link_layer``     CXS credit loop closed at each end of a hop
``+table_lag=N``    Cycles a persistent table may lag its pins (default 100)
``+check_order``    Check that each line's cluster requests are answered in
                    arrival order at the bridge (off by default)
``+recall_ops=N``   Random operations of each recall cluster after its loads
                    (``errors_recalls``, default 2)
``+memory=N``       Memory read latency of the home models in cycles
                    (``tb_plane_errors``, default 10)
``+new_lines=N``    At most N lines requested once a home filter set is full
                    (recall tests)
``+flag_writes=N``  Stores of the writer in ``scb_flag_spin`` (default 20),
                    with five loads of each reader a store
``+writers=N``      Writers of each line at every socket in the contention
                    tests (default 4)
``+race_pairs=N``   Pairs of ``scb_engine_cancel_race``, in whole groups of 8
                    from the first (default 32)
==================  =========================================================

1.6 Simulators and run time
---------------------------

``make test`` runs CI's selection of runs, and ``make test ALL=1`` runs
every seed of every test in both simulators at full length. The selection
differs from the whole set in five ways, because a plane cycle costs 15 to
20 ms of processor time in either simulator and the whole set took 220
processor-minutes on the CI machine:

- A plane or error-path test runs its first seed alone.
- Every plane and error-path test runs shorter, except the five that
  measure a target of the requirements (``scb_throughput``,
  ``scb_throughput_evict``, ``scb_contention``, ``scb_escalation`` and
  ``scb_latency``). The CI lengths are listed below.
- Of the plane and error-path tests, the six named in
  ``FOURSTATE_PLANE_TESTS`` of ``dv/bin/run_tests`` also run in the
  four-state simulator, and the others in Verilator alone. They are local
  hit, latency, reset under traffic, and three error-path tests (a single
  token cache error, quiesce, and recalls). ``scb_latency`` and
  ``scb_local_hit``, whose four-state runs once found a lost wake-up of the
  tracker, are among them.
- The ideal-bridge tests (``plane_model_*``), which check the reference model
  and contain no RTL, run in the four-state simulator alone.
- A unit test whose further seeds run in the four-state simulator runs its
  first seed there alone as well, unless the coverage figures need its
  Verilator run.

The plane tests taken out of the four-state selection are listed below with
the processor time of their four-state runs and the reason. They still run
in Verilator in CI, and in both simulators with ``ALL=1``.

=============================  ===========  ==================================
Test                           4-state (s)  Reason
=============================  ===========  ==================================
``scb_remote_write``,          63 to 84     Taken out to keep CI within 100
``scb_hf_recall``,                          processor-minutes once the
``scb_tc_evict_ways16``,                    pin-level and miss-path tests
``scb_persist_two_sockets``                 were added
``scb_remote_read``            45           Its one remote read is the
                                            operation that ``scb_latency``
                                            runs four times
``scb_random_init``            152          Every four-state run starts from
                                            random register contents, and its
                                            traffic is that of ``scb_small``
``scb_writeback``,             50 to 107    Taken out to keep CI within 100
``scb_home_snoop``,                         processor-minutes once the
``scb_failed_snoop_owner``,                 unit runs and plane lengths above
``errors_counters``                         were cut, because a four-state
                                            plane run cost two to four times
                                            its Verilator run
=============================  ===========  ==================================

The times of ``scb_remote_read`` and ``scb_random_init`` are user plus
system seconds of the clean-clone CI run of commit 25baf0f, and those of the
last four of the clean-clone CI run of commit da48fbe, where the same tests
took 12 to 29 s in Verilator (``build/test/times.txt`` of ``make test``).

The Verilator runs of the unit tests are the line, branch and cover point
run of section 1.7, and CI keeps only those that the figures need. The
tests named ``both`` in ``ONE_SIMULATOR_TESTS`` run their first seed in
both simulators. The other tests of the arrival, CXS, packer, mesh,
persistent table, register, engine, tracker, tracker home and pin-level
families run in the four-state simulator alone, as do the tests of
``tb_router``, ``tb_rxbuf``, ``tb_ctrl_linkup``, ``tb_fifo``,
``tb_secded``, ``tb_scb_wb_merge`` and ``tb_tcache_full``, whose Verilator
builds are then not made. The token cache, home filter, link plane and
full-size bridge tests keep their Verilator runs, because their further
seeds run in Verilator. A new test of a family that runs in the four-state
simulator adds nothing to the coverage until it is named ``both``.

The kept runs were chosen with the counting of ``dv/bin/coverage_summary``
on the coverage files of the clean-clone CI run of commit 25baf0f. Runs were
taken out, dearest first, while the lines, branches and cover properties
hit stayed those of the whole run and every cover property kept two runs
that hit it, or all of them where fewer did. On the results of the new
selection alone the summary counted 5,972 of 6,046 lines (98.8%) and 2,254
of 2,300 branches (98.0%), the same as for the whole run, with every cover
point hit (``make coverage``). The queue went from 299 Verilator runs on 22
builds to 170 on 15, with the four-state runs at 415
(``make test LIST_ONLY=1``).

The lines, branches and cover points that only one testbench's Verilator
runs hit in that run are listed below, with the whole design's figures that
the summary gave without that testbench and the processor time of its build
and runs. A testbench with no loss is not built in CI.

====================  ===========  =====  ========  ======  ======  ========
Testbench             Build and    Lines  Branches  Cover   Lines   Branches
                      runs (s)     lost   lost      points  left    left
====================  ===========  =====  ========  ======  ======  ========
``tb_scb_smoke``      1,046        11     13        0       98.6%   97.4%
``tb_req_tracker``    645          102    58        1       97.1%   95.5%
``tb_req_engine``     635          51     37        2       97.9%   96.4%
``tb_link_plane``     353          2      2         0       98.7%   97.9%
``tb_tcache``         269          4      2         0       98.7%   97.9%
``tb_arrival``        231          19     12        1       98.5%   97.5%
``tb_tcache_full``    177          0      0         0       98.8%   98.0%
``tb_hfilter``        136          2      1         0       98.7%   98.0%
``tb_trk_home``       135          71     40        1       97.6%   96.3%
``tb_router``         79           0      0         0       98.8%   98.0%
``tb_ptable``         77           0      2         2       98.8%   97.9%
``tb_rxbuf``          43           0      0         0       98.8%   98.0%
``tb_mesh_if``        41           1      1         4       98.8%   98.0%
``tb_flit_packer``    39           0      1         0       98.8%   98.0%
``tb_ctrl_regs``      34           17     12        0       98.5%   97.5%
``tb_cxs_link``       31           3      3         1       98.7%   97.9%
``tb_ctrl_linkup``    25           0      0         0       98.8%   98.0%
``tb_secded``         10           0      0         0       98.8%   98.0%
``tb_scb_wb_merge``   8            0      0         0       98.8%   98.0%
``tb_fifo``           8            0      0         0       98.8%   98.0%
====================  ===========  =====  ========  ======  ======  ========

``tb_link_plane`` includes the build of its agent library. Without
``tb_scb_smoke`` the summary also fails, because no run then places a
coverage point in ``rtl/tsy_scb.sv``, which the plane library counts no
line of. Of the families whose further seeds run in the four-state
simulator, the pin-level tests alone lose 7 lines and 3 branches without
Verilator, and the register tests 22 lines and 15 branches. The other
families lose what their testbench loses above.

Verilator builds each top once, with line, branch and cover point coverage
(``--coverage-line --coverage-user``), and runs every seed of its tests from
that build, so the Verilator runs are also the coverage run that ``make
coverage`` checks (section 1.7). The generated C++ is compiled at ``-O0``
for testbenches whose seeds run for seconds, and at ``-O1`` for
``tb_plane_top``, ``tb_plane_model``, ``tb_link_plane``, ``tb_req_engine``,
``tb_tcache``, ``tb_trk_home`` and ``tb_secded``, whose seeds run longer
(``VERILATOR_LONG_TOPS`` in ``dv/bin/run_tests``). ``-O0`` code ran three
to seven times slower than ``-O1``. Verilator splits the functions it generates
into pieces of 300 statements in a testbench and 3,000 in a block library,
which cut the processor time of the larger builds by a half to two thirds
(``tools/README.rst``).

The plane of eight bridges and the error-path testbench of three build the
bridge once, as ``plane_scb``, a parameter-free wrapper of ``tsy_scb`` at the
array sizes of the plane tests, which the runner compiles as a library that
every instance of both testbenches shares (``tools/README.rst``). The
wrapper has no parameters, because Verilator 5.052 flattens a block that has
parameters without a warning, and the flat build of the plane ran out of
memory in its front end. The library is built without coverage counters,
which doubled the processor time of a plane cycle, so the plane runs add
only the reference model's cover points. The eight link agents of
``tb_link_plane`` are built the same way, as ``link_plane_agent``.
``tb_scb_smoke`` keeps its own build, because it is the one test of the
bridge at its full array sizes.

Verilator evaluates a library block again at every point of a cycle where
any process of the testbench wakes, because its inputs may have changed.
``plane_bridge`` therefore gives the bridge copies of its inputs, taken two
time units before each rising edge, after every driver of the testbench has
acted. The APB inputs are also copied two time units after a rising edge in
a cycle with an access in flight, because the APB task reads ``prdata_o``
and ``pslverr_o`` in the low phase of the same cycle. The bridge still
samples the values that the testbench drove for that edge. With the copies
a bridge was evaluated about 3 times a cycle instead of 8.5, and a plane
cycle took a third less processor time in Verilator. The four-state
simulator ran no faster with them.

Verilator expands every task and function at each of its calls. The test
sequences of the plane, error-path, tracker, request engine, token arrival,
bridge smoke, register, link bring-up, mesh interface and link plane
testbenches are tasks that wait on the clock and call many other tasks, so
expanded in place they made functions too large to compile in reasonable
time. These tasks carry the ``no_inline_task``
metacomment, which the four-state simulator reads as a comment, and are
built as functions of their own. A task that forks a ``join_none`` process
is left inline.

The backdoor of the error tests sits inside ``plane_scb``, behind
test-only ports of the wrapper that ``tb_plane_top`` ties low. A request
port held high flips bits of way 0 of one token cache or home filter set at
the next rising edge, or of the next header or line written into the
receive buffer of one port, at the falling edge after the write, exactly
once until the port is lowered again. The wrapper counts the receive-buffer
flips on an output. The RTL has no test ports.

Within those limits, the first seed of every other test runs in both
simulators.
Its further seeds run in one simulator only, the one that took less processor time for the test.
The choice is made by test name in ``dv/bin/run_tests`` and is listed below.
The plane rows were chosen on the further seeds of the CI run of commit
32de24f, and the pin-level row of the bridge on the first seed of
``scb_pins_stray`` in the clean-clone CI run of commit 63b541f. The unit rows were chosen again on the clean-clone CI run of commit
691e60c, from the first seeds, which both simulators ran. Verilator is
cheaper only for the token cache, the home filter and the link plane, whose
four-state runs take 1 to 10 ms a cycle. The tracker and arrival testbenches
are compiled at ``-O0`` and spend 4 to 8 ms a cycle in Verilator, a third to
a half of it in the tag banks and their wide-word operations.

=================================  ==============  ========================
Tests                              Further seeds   Processor time, Verilator
                                   in              against 4-state (s)
=================================  ==============  ========================
``scb_pins_*``                     4-state         153 against 26
``scb_*``                          Verilator       About 15 ms a cycle
                                                   against 20 ms and a
                                                   30 s build a run
``plane_model_*``                  4-state         84 against 15
``link_plane_*``                   Verilator       30 against 112
``tcache_*``                       Verilator       58 against 96
``hfilter_*``                      Verilator       35 against 44
``engine_*``                       4-state         121 against 66
``tracker_*``                      4-state         159 against 33
``trk_home_*``                     4-state         157 against 82
``router*``                        4-state         20 against 8.2
``arrival_*``                      4-state         21 against 4.2
``ptable_*``                       4-state         13 against 4.4
``mesh_*``, ``rxbuf_*``,           4-state         29 against 11
``packer_*``, ``cxs_*``,
``ctrl_*``, ``fifo``, ``secded``
=================================  ==============  ========================

The unit rows from ``engine_*`` down were Verilator or both simulators
before. The Verilator runs of the first seeds alone hit the same lines and
branches as all the seeds did. With the coverage files of the CI run of
691e60c less those of the further unit seeds now moved, the coverage
summary counted 5,484 of 5,573 lines and 2,088 of 2,144 branches, as with
all of them, and every cover property of section 5 was still hit. The
choice made on commit 32de24f had saved about 280 s of processor time a CI
run.

A plusarg or option of a ``tests.list`` line that is prefixed with a
simulator's name reaches that simulator only (``tools/README.rst``), and
``dv/mutants/run_mutants.py`` honours the same prefix. One prefixed
``ci:`` (``ci:+sweep=0`` or ``ci:verilator:+ops=1``) is given by
``dv/bin/run_tests`` in CI's selection only, ahead of the line's other
plusargs so that it overrides one of the same name, and ``ALL=1`` leaves it
out.

The four-state runs of the plane and error-path tests are shorter than
their Verilator runs. The four-state simulator is run to find unknown
values, which the bring-up, the first operations on every path and the
drain reach as well as later operations do, while the full length of the
test, with every check, runs in Verilator. The shorter form is a plusarg
prefixed ``fourstate:`` on the test's line. A shortened run still brings
the plane up, runs the test's own traffic under every agent and
reference-model check, and ends with the flush and the drain check. Every
four-state plane run leaves out the final read-back of every line
(``+sweep=0``). The Verilator drains, sweep included, take 494 to 4,877
cycles.
While Verilator does not build a top, ``dv/bin/run_tests`` leaves out the
plusargs written for one simulator, so that the four-state run takes the
full length. The windows are listed below.

============================  ===================  ===================
Tests                         Four-state           Verilator
============================  ===================  ===================
``scb_*``                     no final read-back   final read-back of
                                                   every line
``scb_small``                 3 operations,        10 operations,
                              seed 1               seeds 1 and 2
``scb_backpressure``          3 operations         10 operations
``scb_reset``                 2 operations,        6 operations,
                              seed 1               seeds 1 and 2
``scb_random_init``           3 operations (1 in   10 operations,
                              CI), seed 3          seeds 3 and 4
``scb_large``                 3 operations         10 operations
``scb_contention``            1 store a writer     2 stores a writer
``scb_throughput``            footprint in 1 set   footprint in every
                              of every bank,       set, window of
                              window of 200        2,000 cycles
                              cycles
``scb_throughput_evict``      window of 200        window of 1,500
                              cycles               cycles
``errors_*``                  1 operation a        2 operations a
                              phase                phase
``errors_recalls``            1 random operation   2 random operations
                              a recall cluster     a recall cluster
============================  ===================  ===================

``scb_contention`` checks its target in both simulators, and its figure is
that of the Verilator run, which has the full window. The throughput
figures are those of the Verilator runs. ``scb_escalation`` and
``scb_latency`` keep their full window in both simulators. The escalation
share is checked against 1% over every request of the run, so a shorter
run leaves fewer escalations to spare. Every directed test runs the same
scenario in both, except that three recall tests request fewer new lines
in the four-state simulator (section 4.1).

The Verilator runs of CI are shortened as well, except those of the five
tests that measure a target, which keep their full length in both
simulators. Every shortened run leaves out the final read-back, and the
longer tests repeat their scenario fewer times: fewer operations in the
random tests, fewer new lines in the recall tests, and fewer stores,
writers or race pairs in the flag, contention and engine race tests. The
check named in the last column of the table below fails the run when the
test's scenario did not occur. The error-path tests run one operation a
phase in both simulators. A ``ci:`` plusarg precedes the ``fourstate:``
ones, so the four-state run of ``scb_random_init`` in CI takes one
operation a cluster as well. ``scb_reset``, ``scb_random_init``,
``scb_remote_read`` and ``errors_recalls`` passed in the four-state
simulator at their CI lengths (``make test SIMS=fourstate``).

The lengths are listed below with the cycles and processor seconds of the
first seed (seed 3 of ``scb_random_init``). The full lengths are those of
the clean-clone CI run of commit 25baf0f, and the CI lengths were measured
by ``make test SIMS=verilator JOBS=3`` on the shared machine at a load of 5
to 11, so the cycles are the steadier measure. The 56 runs took 1,394 s
against 2,669 s (82,104 cycles against 149,366). Scaled by each test's
processor time a cycle in the CI run, they would take 1,466 s there, and
with the 822 s of the five target runs the plane and error-path runs in
Verilator would take about 2,290 s against 3,492 s. With the coverage
files and logs of these runs in place of those of the same runs of the CI
run, ``dv/bin/coverage_summary`` passed and every cover point of section 5
was still hit. ``cp_engine_read_under_snoop`` was hit once in
``scb_engine_cancel_race``, against 4 times at full length.

.. list-table:: CI lengths in Verilator
   :header-rows: 1
   :widths: 24 24 14 12 26

   * - Test
     - CI plusargs
     - Cycles, full and CI
     - Processor s, full and CI
     - Scenario shown by
   * - ``scb_remote_read``
     - ``+sweep=0``
     - 814, 369
     - 18, 6
     - One token at socket 1 and seven at home
   * - ``scb_link_up``
     - ``+sweep=0``
     - 925, 468
     - 17, 8
     - ``MRSP_ERROR`` and the ``ERR0`` record before the join, ``LINK_STATUS`` after it
   * - ``scb_remote_write``
     - ``+sweep=0``
     - 2,051, 1,613
     - 46, 28
     - Every load the latest store
   * - ``scb_local_hit``
     - ``+sweep=0``
     - 1,213, 823
     - 26, 13
     - One broadcast, eight tokens at socket 2
   * - ``scb_writeback``
     - ``+sweep=0``
     - 1,381, 840
     - 28, 13
     - Every token home after the last copy leaves
   * - ``scb_home_snoop``
     - ``+sweep=0``
     - 1,665, 1,215
     - 34, 20
     - ``cp_home_unique`` and a shared answer
   * - ``scb_engine_vs_home``
     - ``+sweep=0``
     - 1,132, 730
     - 28, 12
     - Latest store on all 16 lines
   * - ``scb_writeback_crossing``
     - ``+sweep=0``
     - 1,685, 1,006
     - 35, 17
     - Latest store in memory on all 16 lines
   * - ``scb_flag_spin``
     - ``+flag_writes=5 +sweep=0``
     - 5,757, 2,586
     - 123, 45
     - An escalation and ``cp_persistent_read``
   * - ``scb_small``
     - ``+ops=1 +sweep=0``
     - 7,237, 1,485
     - 123, 26
     - A request of every socket through its bridge, answers in arrival order
   * - ``scb_backpressure``
     - ``+ops=1 +sweep=0``
     - 7,537, 1,474
     - 128, 26
     - A request of every socket through its bridge, credit returns held back
   * - ``scb_reset``
     - ``+ops=2 +sweep=0``
     - 5,990, 3,342
     - 105, 51
     - Traffic running at the reset, a request of every socket after it
   * - ``scb_random_init``
     - ``+ops=1 +sweep=0``
     - 7,188, 1,500
     - 126, 29
     - A request of every socket through its bridge
   * - ``scb_large``
     - ``+ops=2 +sweep=0``
     - 9,417, 1,689
     - 161, 26
     - A request of every socket through its bridge
   * - ``scb_persist_inflight``
     - ``+sweep=0``
     - 1,646, 1,153
     - 39, 19
     - An escalation, ``cp_tokens_to_persistent``
   * - ``scb_persist_two_sockets``
     - ``+sweep=0``
     - 2,507, 2,100
     - 43, 36
     - Persistent writes of sockets 2 and 3, ``cp_persistent_two_active``
   * - ``scb_persist_late_tokens``
     - ``+sweep=0``
     - 1,656, 1,077
     - 44, 20
     - ``cp_late_response``
   * - ``scb_persist_read_write``
     - ``+sweep=0``
     - 2,054, 1,591
     - 42, 32
     - Persistent read of 5, persistent write of 6
   * - ``scb_persist_deact_queued``
     - ``+sweep=0``
     - 2,014, 1,587
     - 45, 37
     - An escalation, ``cp_queued_at_deact``
   * - ``scb_persist_dr09``
     - ``+sweep=0``
     - 2,134, 1,565
     - 46, 34
     - Persistent writes of 2 and 5, a retried home snoop
   * - ``scb_persist_deferral``
     - ``+sweep=0``
     - 2,017, 1,599
     - 57, 36
     - Persistent writes of 1 and 6, ``cp_split_at_escalation``
   * - ``scb_contention_early``
     - ``+ops=1 +writers=1 +sweep=0``
     - 7,544, 3,370
     - 157, 72
     - Bring-up of 199 cycles, the mesh credit check
   * - ``scb_order``
     - ``+writers=2 +sweep=0``
     - 6,346, 4,158
     - 105, 86
     - Answers checked in arrival order
   * - ``scb_tc_evict_ways1``
     - ``+sweep=0``
     - 2,928, 2,341
     - 60, 53
     - Evictions past the way limit, ``cp_tc_evict_owner``, the fill behind the slow victim
   * - ``scb_tc_evict_ways8``
     - ``+sweep=0``
     - 2,399, 1,824
     - 48, 36
     - Evictions past the way limit, ``cp_tc_evict_owner``
   * - ``scb_tc_evict_ways16``
     - ``+sweep=0``
     - 3,112, 2,663
     - 100, 49
     - Evictions past the way limit, ``cp_tc_evict_owner``
   * - ``scb_tc_evict_persist``
     - ``+sweep=0``
     - 1,637, 1,222
     - 30, 22
     - Persistent write of socket 4, tokens to it on ``CLS_RSP``
   * - ``scb_hf_recall``
     - ``+new_lines=2 +sweep=0``
     - 8,137, 3,408
     - 152, 67
     - A recall for each new line, ``cp_recall_dirty``
   * - ``scb_hf_recall_full``
     - ``+new_lines=8 +sweep=0``
     - 2,565, 1,639
     - 46, 32
     - A recall for each new line
   * - ``scb_hf_recall_persist``
     - ``+sweep=0``
     - 7,044, 4,818
     - 135, 98
     - ``cp_recall_under_persistent``
   * - ``scb_hf_recall_race``
     - ``+new_lines=4 +sweep=0``
     - 3,268, 2,331
     - 70, 47
     - A recall for each new line, ``cp_recall_transient_race``
   * - ``scb_hf_recall_writeback``
     - ``+new_lines=8 +sweep=0``
     - 4,486, 2,842
     - 98, 62
     - ``cp_recall_writeback``
   * - ``scb_wb_sink``
     - ``+sweep=0``
     - 1,275, 834
     - 24, 19
     - All 28 writebacks and both crossing reads during the stall
   * - ``scb_engine_cancel_race``
     - ``+race_pairs=16 +sweep=0``
     - 3,727, 1,464
     - 80, 31
     - ``cp_snoop_after_engine_data``, ``cp_engine_read_under_snoop``
   * - ``scb_failed_snoop_owner``
     - ``+sweep=0``
     - 2,643, 1,876
     - 42, 41
     - A snoop that met a writeback
   * - ``errors_*`` (21)
     - ``+ops=1``, and ``+recall_ops=1`` in ``errors_recalls``
     - 24,235, 17,502
     - 208, 145
     - The error records and counters of each test

The four-state throughput runs keep all 192 readers of each socket and the
500-cycle warm-up of ``scb_throughput_evict``. With its footprint in one set
of every bank, ``scb_throughput`` holds only about 60 reads open per socket,
because the token caches have too few free lines there. A keep-lines run
under 170 reads open per socket is printed as a short run, so the
throughput figures are taken from the Verilator run. A trial with two sets
and three times the footprint held 165 reads open at about 1,000 more
cycles of warm-up, which did not reach 170 within the processor time of
today's run. With the footprint
in one set of every bank the fills of ``scb_throughput`` evict after about
1,500 cycles, against 2,559 with two sets and 13,823 with every set. The
Verilator run keeps the whole footprint, because with two sets its slowest
instance measured 0.138 reads a cycle against 0.085 with every set, so the
smaller footprint hides part of the shortfall. After the window, a reader
that is still looking for a line it holds no token of gives up, because no
line is freed once the readers stop. The slowest read still open then
decides when the run ends, 4,003 cycles after the window in the four-state
run of seed 1.

Several waits of the plane testbench were longer than their checks need,
and were cut. The drain ends once the plane has settled (section 1.4), and
the steps of a directed scenario follow one another in phases.
``scb_hf_recall_writeback`` stops watching for recalls once every new line
is filled and no recall is open, where it waited out 6,000 cycles, and its
slow home writes at the normal pace in the drain, as stalled clusters answer
the drain at once. Seed 1 then ran 9,860 cycles where it ran 12,828.
Every plane run prints its cycles of bring-up, test, drain and final
checks. The bring-up takes 104 cycles (reset, the mesh
credit check and 74 cycles of link-up and join), and the final checks 19,
with the escalation counters of all sockets read at once. The cycles of
each run of the first seed, before and after these changes, are listed
below (``make test TESTS=^scb_``). A run marked "fail" is a listed known
issue and ends at its first error in Verilator.

============================  ======  ======  =============  =============
Test                          Four-state      Verilator
----------------------------  --------------  ----------------------------
\                             Before  After   Before         After
============================  ======  ======  =============  =============
``scb_remote_read``           535     368     974            810
``scb_link_up``               634     467     1,073          922
``scb_remote_write``          2,097   1,609   2,535          2,045
``scb_local_hit``             2,096   861     2,477          1,242
``scb_writeback``             1,671   838     2,146          1,377
``scb_home_snoop``            2,069   1,213   2,506          1,661
``scb_engine_vs_home``        4,513   730     4,960          1,151
``scb_writeback_crossing``    5,107   1,005   5,516          1,681
``scb_flag_spin``             5,568   5,418   5,982          5,820
``scb_small``                 3,160   2,993   7,508          7,373
``scb_backpressure``          4,575   4,408   8,046          7,879
``scb_reset``                 3,545   3,410   6,377          6,229
``scb_random_init``           3,602   3,441   7,583          7,416
``scb_large``                 2,079   1,931   8,125          7,958
``scb_latency``               2,758   1,995   3,573          2,908
``scb_throughput``            17,780  6,792   16,108 (fail)  16,108 (fail)
``scb_persist_inflight``      1,388   1,152   1,879          1,643
``scb_persist_two_sockets``   3,034   2,000   3,461          2,405
``scb_persist_late_tokens``   2,142   1,074   2,683          1,650
``scb_persist_read_write``    3,034   1,895   1,416 (fail)   1,253 (fail)
``scb_persist_deact_queued``  3,500   1,633   3,937          2,057
``scb_persist_dr09``          3,580   1,562   4,108          2,129
``scb_persist_deferral``      3,500   1,595   3,918          2,010
``scb_contention``            6,175   5,939   7,477          7,241
``scb_escalation``            6,739   6,514   10,657         10,402
``scb_throughput_evict``      2,357   1,818   2,284 (fail)   2,284 (fail)
``scb_engine_cancel_race``    2,785   2,695   324 (fail)     324 (fail)
============================  ======  ======  =============  =============

``dv/bin/run_tests`` starts the Verilator builds first, longest first, and
gives the builds of ``tb_plane_top`` and ``tb_plane_errors`` one compile job
per core, because every plane run in Verilator waits for them. The runs
follow, the four-state ones first, each sorted with the plane first. Runs
are admitted in memory slots of 2 GB, because a plane run in the four-state
simulator peaked at 1.8 GB, and a plane build takes two slots. The
Verilator run-time library is compiled once per test folder and copied into
the later builds, which saved 16 s a build.

A ``tests.list`` line can ask the four-state simulator for a two-state
random start of one part, for example the bridge inside ``plane_scb``, with
the options given in ``tools/README.rst``. The runner then leaves out the
random register start that every other run gets.
``scb_link_up`` seed 1 passed that way with 40,481 checks, in 52.6 s of
processor time and 1.4 GB against 54.5 s and 1.8 GB for the four-state
start. No test line uses it yet.

The processor time of ``make test`` in a clean-clone run of ``.ci/run`` at
commit cb0652f on the otherwise idle eight-core machine is listed below. The
whole run took 986 s of wall-clock time and 104 processor-minutes, of which
``make test`` took 96. The runs are those of ``build/test/times``.

==================================  =====  ==============
Part                                Items  Processor s
==================================  =====  ==============
Verilator builds                    26     1,953
Plane runs, four-state              39     1,747
Plane runs, Verilator               48     1,282
Error-path runs, four-state         20     142
Error-path runs, Verilator          20     67
Unit runs, four-state               321    264
Unit runs, Verilator                194    297
==================================  =====  ==============

The largest builds were the bridge library (391 s), ``tb_scb_smoke`` (242 s),
``tb_req_engine`` (182 s), ``tb_req_tracker`` (150 s) and ``tb_plane_top``
(145 s). The plane runs cost their cycles: about 20 ms of processor time a
cycle in the four-state simulator and 8 to 15 ms in Verilator.

1.7 Coverage
------------

Every Verilator build of ``make test`` is made with line coverage and with
the user coverage that counts ``cover property`` matches, and every
Verilator run writes ``BUILD/test/coverage/NAME.sSEED.dat``. The Verilator
runs of the unit and plane tests are therefore the coverage run. ``make
coverage`` runs ``dv/bin/coverage_summary BUILD/test`` after them, which
reads the coverage file of every Verilator run in ``BUILD/test/results`` and
the log of every run of either simulator. Coverage files of runs that are
not in the results, left by an earlier run, are not read.

Lines and branches are counted over the files of ``rtl/scb.f``, which make
up ``tsy_scb``, with one row for each RTL folder and one for the whole
design. A line is a source line that a coverage point spans. A branch is an
if, else, else-if or case arm, or an arm of the conditional operator, and
two arms on one line are told apart by their column. A point that several
testbenches, instances or parameter sets hold is counted once and is hit
when any run hit it. Code of a unit that the testbench of another unit
reaches is counted as well. Verilator places no coverage point in a
continuous assignment or a package function, so a module made only of
continuous assignments is not measured. Such modules are named as
unmeasured in ``dv/coverage_exclusions.list``, and every exclusion of lines
is written there with its reason.

The summary prints the table of folders, the exclusions and the cover
points of section 5, and exits with status 1 in the cases below.

* Lines or branches of the whole design are below 90%.
* The run left no coverage file, or a Verilator run that passed left none.
* A line of a coverage file, a ``COVER`` line of a log, the cover point list
  or the exclusion list cannot be parsed.
* A module of ``rtl/scb.f`` has no coverage point and is not listed as
  unmeasured, a module listed as unmeasured has points, or an exclusion
  matches no point.
* A listed cover point was never hit in the testbenches named for it, a
  cover property of the list is in no coverage file, a testbench of the
  model points has no log with ``COVER`` lines, or a ``COVER`` line names a
  point that is not listed.

The summary reads the files in four processes. On 300 copies of the
coverage file of ``scb_smoke`` (one full-size ``tsy_scb``, 620 kB each) it
took 8 s of wall-clock time and 4 s of processor time on the loaded
machine, where ``verilator_coverage --write-info`` took 70 s for the same
files.

Every unit test of ``dv/unit/*/tests.list`` was run in Verilator on this
revision with coverage on, as the test run will make them, each with every
seed of its line (277 runs). They were run by ``dv/bin/run_tests``, the
runner of ``make test``, in four parts with ``VERILATOR_COVERAGE=1`` and
with ``--coverage-user`` added through ``VERILATOR``, because
``tools/run_sim`` passes ``--coverage-line`` alone. Every run passed. No
plane test was built in Verilator, so the plane runs will add to these
figures. The summary of these runs and of the twelve plane logs of section
5, read as one run, is listed below. It read 277 coverage files and 290
logs in 1.8 to 2.1 s of wall-clock time and 1.9 s of processor time, and
passed. The figures are not those of the earlier summary, which counted the
records of ``verilator_coverage --write-info``. That export gives a case or
else-if arm as a branch only when its line holds another point, repeats an
if arm on every line it spans that holds another point, and counts every
cover property as a line.

===================================  ========================  ========================
RTL folder                           Lines hit                 Branches hit
===================================  ========================  ========================
``coh/arrival``                      339 of 349 (97.1%)        107 of 110 (97.3%)
``coh/common``                       382 of 384 (99.5%)        111 of 114 (97.4%)
``coh/engine``                       522 of 522 (100%)         213 of 213 (100%)
``coh/hfilter``                      No points                 No points
``coh/ptable``                       222 of 222 (100%)         79 of 79 (100%)
``coh/tcache``                       2 of 2 (100%)             2 of 2 (100%)
``coh/tracker``                      1,971 of 2,031 (97.0%)    875 of 913 (95.8%)
``common``                           68 of 68 (100%)           33 of 33 (100%)
``ctrl``                             281 of 281 (100%)         89 of 89 (100%)
``cxs``                              220 of 221 (99.5%)        90 of 91 (98.9%)
``link``                             35 of 37 (94.6%)          10 of 12 (83.3%)
``link/packer``                      350 of 351 (99.7%)        129 of 132 (97.7%)
``link/rxbuf``                       398 of 398 (100%)         111 of 111 (100%)
``mesh``                             276 of 276 (100%)         74 of 74 (100%)
``router``                           99 of 99 (100%)           35 of 35 (100%)
Top (``rtl/tsy_scb.sv``)             25 of 25 (100%)           8 of 8 (100%)
All                                  5,190 of 5,266 (98.6%)    1,966 of 2,016 (97.5%)
===================================  ========================  ========================

1.8 Unit test lengths
---------------------

Every unit test runs for as long as its checks need. A random test was
shortened only where the Verilator runs still hit the same lines and
branches, every cover property of section 5 was still hit and every mutant
of section 6 that the test carries was still killed. The windows of the
performance figures were kept. The lengths before and now are listed below.

================================  ==========================  ==============================
Tests                             Before                      Now
================================  ==========================  ==============================
``trk_home_*``                    20,000 cycles of traffic    4,000 cycles, then on until
                                  (none in ``full_retry``)    the counts that the final
                                                              checks ask for are reached,
                                                              at most 20,000
``trk_home_recall_all``           60,000 cycles               25,000 in Verilator, as above
                                                              in the four-state simulator
                                                              (at most 60,000)
``tcache_*``, ``hfilter_*``       2,000 to 8,000 cycles       A quarter, 500 to 2,000
``tcache_throughput``,            3,000 cycles                3,000 cycles
``hfilter_throughput``
``ptable_random``,                12,000 cycles               3,000 cycles
``ptable_random_stall``
``router``, ``router_stall``      12,000 loaded cycles        4,000 loaded cycles
``packer_random``,                20,000 cycles               5,000 cycles
``packer_banks``,
``packer_ecc``, ``packer_open``
``engine_random``,                3,000 requests              1,000 requests
``engine_persist_random``
``engine_stall``,                 1,500 requests              500 requests
``engine_persist_stall``
``engine_forward``                600 cycles for each held    Past the request timeout and
                                  forward                     two polls, then 100 cycles
``link_plane_random``,            Full random traffic         Half in Verilator, a quarter
``_faults``, ``_reset``,                                      in the four-state simulator
``_peer_fault``, ``_disabled``                                (``+traffic_percent``)
``link_plane_faults``             300 end errors, 16 data     The same in Verilator, 60 and
                                  flips                       4 in the four-state simulator
``link_plane_reserved``           800 cycles for the          Until no request has crossed
                                  request flood to back up    a link for 100 cycles
================================  ==========================  ==============================

The counts that end the traffic of a ``trk_home_*`` test are those of its
own final checks: a granted snoop and a broadcast in every test, a full set
and a recall in ``set_full``, recalls of lines at one and at several sockets
and of dirty data in ``recall``, a bound recall and a yielded one in
``recall_race``, a dirty recall and one that starts during the last one's
home write in ``recall_slow_write``, a recall that meets a sunk writeback in
``recall_sink``, an escalation in ``escalate``, and an escalation, a kick, a
taken yield and a marked check in ``persist``. ``recall_all`` waits for as
many lines recalled as the set has ways. The warm-up of 4,000 cycles is
kept, because ``full_retry`` sent no broadcast on seed 3 after a warm-up of
2,000. Each run prints its cycles of warm-up, traffic, drain and
read-back. In Verilator ``recall_all`` keeps 25,000 cycles, because the arm
of ``tsy_trk_home_entry.sv`` line 601 (an answer other than a granted way,
a busy way or poison to an entry with no snoop waiting) was reached only
between 15,000 and 25,000 cycles of seed 1, and no other unit test reaches
it.

In 2,000 cycles of ``tcache_random`` every answer status that the test gave
before was still seen, at least twice in every seed. Most of the cycles of the
engine's random tests set up their 160 lines through the tag-array ports,
so a third of the requests took off a fifth of the cycles. A held forward in
``engine_forward`` is tried again at each poll of the deferred entries, once
every 256 cycles, and a forwarding entry must never time out, so the watch
covers two polls and the request timeout of 300 cycles, and then the 100
cycles that a woken entry is given to answer elsewhere in the test. The test
ran 49,195 cycles where it ran about 56,600. The directed tracker, arrival,
mesh, receive buffer, CXS port and control tests were left as they were.
Their fixed waits are the windows of checks that nothing happens.

The processor time of the unit runs is listed below, in seconds, as
four-state plus Verilator. The CI column is the clean-clone CI run of commit
691e60c. The other two were measured on this revision by ``tools/run_sim``,
as ``make test`` calls it, with the seeds that ``dv/bin/run_tests`` chooses
before and after this change, one run at a time for each, both at once on
the shared eight-core machine under a load of 6 to 15. The lengths before
were given to the new builds by plusargs, except the hold of
``engine_forward`` and the flood wait of ``link_plane_reserved``, which run
as now in both columns. Processor time on that machine varied by up to three
times for the same run, and the CI figures are 1.3 times those of the
before column in all.

======================  ==============  ==============  ==============
Testbench               CI run          Before          Now
======================  ==============  ==============  ==============
``tb_req_tracker``      33 + 274        19 + 207        31 + 129
``tb_req_engine``       66 + 240        43 + 195        82 + 104
``tb_trk_home``         181 + 157       118 + 135       72 + 42
``tb_link_plane``       112 + 73        61 + 57         62 + 41
``tb_tcache``           85 + 83         51 + 68         26 + 25
``tb_hfilter``          44 + 78         22 + 73         16 + 23
``tb_tcache_full``      10 + 20         8 + 15          6 + 4
``tb_arrival``          9 + 48          7 + 47          9 + 19
``tb_ptable``           14 + 45         11 + 36         4 + 5
``tb_router``           30 + 20         21 + 20         17 + 11
``tb_flit_packer``      7 + 23          6 + 21          4 + 3
``tb_rxbuf``            8 + 26          6 + 22          4 + 7
``tb_mesh_if``          10 + 16         7 + 14          7 + 6
``tb_cxs_link``         5 + 8           4 + 8           4 + 2
Control, FIFO, SECDED   3 + 12          4 + 10          3 + 3
All                     618 + 1,122     387 + 928       349 + 427
======================  ==============  ==============  ==============

Every run of both columns passed. The runs now took 59% of the processor
time before, 775 s against 1,316 s. The budget for the unit runs is 800 s
in a CI run, so at the ratio of the CI figures to the before column the
unit runs will take about 1,000 s there, which is over it. The largest part
left is the Verilator runs of the tracker and arrival testbenches, which are
compiled at ``-O0``. Code at ``-O0`` ran three to four times slower than at
``-O1`` on the builds of section 1.6. These two have not been measured at
``-O1``.

The coverage summary of ``make coverage`` over the Verilator unit runs of
this revision, with those of ``scb_smoke`` and ``scb_wb_merge`` from the CI
run, counted 5,484 of 5,573 lines and 2,088 of 2,144 branches, the lines
and arms hit in the CI run, and every cover property of section 5 was hit.
Rows M04 to M06, M10 to M13, M17 to M19, M23 to M26, M29 and M30 of the
mutant table were run again on this revision with
``dv/mutants/run_mutants.py --only`` and gave the verdicts of section 6.4.
The measured figures of ``engine_throughput`` (6.00 and 5.82 requests a
cycle), ``tcache_throughput`` and ``hfilter_throughput`` (0.849 to 0.852)
and ``link_plane_perf`` (0.94 flits a cycle, 56.47 bytes a flit) are those
of the CI run.

============================================================================
2 Readings of the Specification
============================================================================

The testbench takes the readings below where the specification leaves a
choice. The last four are open points that the specification should settle.

.. list-table:: Readings
   :header-rows: 1
   :widths: 30 70

   * - Point
     - Reading taken
   * - Write-back data
     - A cluster sends ``MDAT_WRITE_DATA`` right after ``MREQ_WRITE_BACK``,
       without waiting for a grant.
   * - Tokens of a socket
     - A socket holds a token from the cycle its destination takes the
       packet until the cycle it sends a packet that it created with that
       token. Data sent with a non-owner token (rule 1) must also be the
       latest store.
   * - Snoop answer of a leaving copy
     - A shared copy answers ``MRSP_SNP_RESP`` with ``MST_I`` both when it
       is invalidated and when its eviction is on the way, and the two are
       treated alike. A responsible copy that answers without data is
       leaving, and its write-back data is taken instead.
   * - Local home permission
     - The home keeps the permission of the last home snoop answer:
       ``MST_UC`` unique, ``MST_SC`` shared. A data answer serves only the
       request that asked. A bridge read shared lowers unique to shared, and
       a bridge read unique clears it. The home snoops the bridge only when
       it lacks the permission.
   * - Local home grants and memory
     - The home grants ``MST_SC`` to every cluster read and ``MST_UC`` to
       unique requests, and writes snooped dirty data to memory, so its data
       to the bridge is never marked dirty.
   * - Shared home snoop with all tokens home
     - May be answered ``MRSP_SNP_RESP`` with ``MST_UC``.
   * - Tokens after a cluster write-back
     - Section I5 does not say what a socket sends when a copy leaves.
       The testbench follows the microarchitecture (section 5.1): the last
       copy sends every token home, with the data when it holds the owner
       token, and a responsible copy that leaves while shared copies stay
       sends the owner token and data home, or everything after
       invalidating the shared copies when the owner token is the socket's
       only token.
   * - Write acknowledge
     - Sent once memory holds the data, four cycles after the data.
   * - Contention bound
     - Measured from a cluster request on the mesh to its completion, and
       from ``OP_PACT`` to ``OP_PDEACT``, against the 8,000-cycle target.
   * - Completion for ``MREQ_CLEAN_UNIQUE`` (open)
     - ``MRSP_COMP`` has no ``MRSP_COMP_ACK``, and the mesh does not order
       one channel against another, so a later snoop of the same cluster
       can overtake it. The cluster would answer from its old shared copy
       and then take unique permission. The testbench delivers flits to one
       node in the order sent, applies a completion that arrived before a
       snoop first, and the ideal bridge snoops a cluster only after its
       ``MRSP_COMP`` has left the port. The specification should either
       require ``MRSP_COMP_ACK`` or order a snoop behind an earlier
       completion to the same node.
   * - Shared data answer to a home snoop (open)
     - Section I5.4 does not say whether the home may serve later reads of
       the line from the copy it received, or how long the token it implies
       stays at the home. The testbench serves only the request that asked.
   * - Home read unique without the owner token (open)
     - Rule 2 makes the home invalidate its copies for ``OP_GETM`` even
       without the owner token, but ``MREQ_READ_UNIQUE`` always returns
       data. The testbench drops that data when the home had no owner
       token, and the reference model checks home data only while the home
       holds the owner token.
   * - Arrival order of local requests (open)
     - Section I6 and section I5.3 order the local requests of a line by
       arrival but do not name them. The order check takes the cluster
       requests that are acknowledged (reads, read uniques and clean
       uniques), measures arrival at the request pins and the answer at the
       transmit pins, and leaves out write-backs, evictions and requests
       refused with ``MRSP_RETRY`` or ``MRSP_ERROR``. Two answers of one
       line that leave in the same cycle on the response and data channels
       are not ordered. The specification should say which requests the
       order covers and whether an answer in the same cycle keeps it.

============================================================================
3 Results Today
============================================================================

The runs below were made on the repository as committed with this plan.
Sections 3.1 and 3.2 predate the top level, and section 3.3 gives the plane
tests on ``tsy_scb``.

3.1 Ideal bridge self-test
--------------------------

The self-test results are listed below, with the cycles and the Verilator
wall-clock seconds of the longest seed on a shared two-core machine. Every
test passed every seed in both simulators, and every planted fault was
reported by the reference model. A further five seeds of the random and
directed tests passed in the four-state simulator. The remote read took 84 cycles from request
to data with zero hop latency and 80-cycle memory, the longest contention
wait was 5,626 cycles, and no request escalated, because the ideal bridge
never fails a request.

.. list-table:: Ideal bridge self-test
   :header-rows: 1
   :widths: 40 10 12 12 13 13

   * - Test
     - Seeds
     - 4-state
     - Verilator
     - Cycles
     - Verilator s
   * - ``plane_model_small``
     - 1-3
     - Pass
     - Pass
     - 14,627
     - 11
   * - ``plane_model_large``
     - 1-2
     - Pass
     - Pass
     - 11,749
     - 9
   * - ``plane_model_false_sharing``
     - 1-3
     - Pass
     - Pass
     - 31,351
     - 17
   * - ``plane_model_hot``
     - 1-2
     - Pass
     - Pass
     - 50,514
     - 16
   * - ``plane_model_backpressure``
     - 1-3
     - Pass
     - Pass
     - 14,932
     - 12
   * - ``plane_model_latency``
     - 1-2
     - Pass
     - Pass
     - 17,245
     - 8
   * - ``plane_model_contention``
     - 1-2
     - Pass
     - Pass
     - 10,835
     - 2
   * - ``plane_model_escalation``
     - 1
     - Pass
     - Pass
     - 6,089
     - 6
   * - ``plane_model_remote_read``
     - 1
     - Pass
     - Pass
     - 504
     - 0
   * - ``plane_model_remote_write``
     - 1
     - Pass
     - Pass
     - 2,007
     - 0
   * - ``plane_model_writeback_crossing``
     - 1-2
     - Pass
     - Pass
     - 2,760
     - 0
   * - ``plane_model_engine_vs_home``
     - 1-2
     - Pass
     - Pass
     - 2,888
     - 1
   * - ``plane_model_two_writers_home``
     - 1
     - Pass
     - Pass
     - 3,365
     - 1
   * - ``plane_model_flag_spin``
     - 1
     - Pass
     - Pass
     - 4,456
     - 1
   * - ``plane_model_fault_lost_token``
     - 1-2
     - Detected
     - Detected
     - 764
     - 1
   * - ``plane_model_fault_stale_data``
     - 1-2
     - Detected
     - Detected
     - 138
     - 0
   * - ``plane_model_fault_seven_tokens``
     - 1-2
     - Detected
     - Detected
     - 124
     - 0

3.2 Link-side tests
-------------------

The link-side unit tests, the link plane test and the unit tests of the
units that have landed run without the plane top. Their state in the
four-state simulator is
listed below (144 runs, all passing). In Verilator only the link plane and
router tests were run for this plan, and their 37 runs passed. An earlier
Verilator run of ``link_plane_random`` had failed on all three seeds (a
delivery dropped or changed before it was taken) on a commit since
superseded.

.. list-table:: Unit and link tests
   :header-rows: 1
   :widths: 36 12 30 11 11

   * - Test
     - Seeds
     - Covers
     - 4-state
     - Verilator
   * - ``fifo``, ``secded``
     - 1-3
     - Common FIFO and SECDED wrappers
     - Pass
     - Not run
   * - ``cxs_traffic``, ``cxs_race``, ``cxs_link_enable``
     - 1-3
     - CXS port credits, activation race (DR-14), no grant with REQ low (DR-13)
     - Pass
     - Not run
   * - ``cxs_timeout``, ``cxs_parity``, ``cxs_reset``
     - 1-3
     - DEACTIVATE timeout and neighbor reset (DR-12), parity (DR-14), two
       control check errors counted in one cycle, an empty flit with the
       control error for each VALIDCHK error without a flit
     - Pass
     - Not run
   * - ``packer_random``, ``packer_banks``, ``packer_ecc``,
       ``packer_efficiency``, ``packer_open``
     - 1-3 or 1-4
     - Flit packing, bank choice (R2-3), packing efficiency
     - Pass
     - Not run
   * - ``packer_credits``, ``packer_link_ids``
     - 1-2
     - Credit returns of a 45-packet burst and of a one-way stream of
       write-backs at ``CRD_IDLE`` 32, 64, 1 and 0, where the credit
       packets after the idle wait follow back to back. ``src`` and ``dst``
       of both link-control packets on every port of every socket
     - Pass
     - Pass
   * - ``rxbuf_dual``, ``rxbuf_stall``
     - 1-3
     - Two starts per flit (DR-02), single starts with stalled outputs (R2-3)
     - Pass
     - Not run
   * - ``rxbuf_parity``, ``rxbuf_enderror``, ``rxbuf_ecc``, ``rxbuf_reset``
     - 1-3
     - Parity (DR-15), ENDERROR, stored-array errors, reset, errors of one
       code counted in one cycle (both headers of a flit, both ends of a
       flit, three corrected reads)
     - Pass
     - Not run
   * - ``router``, ``router_stall``
     - 1-9
     - Unicast, tree broadcast, pass-through
     - Pass
     - Pass
   * - ``router_lanes``, ``router_linkdown``
     - 1-3
     - Two local sinks per request lane (at least 5 requests a cycle), a
       port taken down under traffic
     - Pass
     - Pass
   * - ``link_plane_smoke``, ``link_plane_random``, ``link_plane_faults``,
       ``link_plane_reset``
     - 1-3
     - Eight link agents in a cube, faults (DR-15), reset (DR-12), and in
       smoke and random one header read per received packet (DR-18). Every
       link-control packet names its sender and the neighbor
     - Pass
     - Pass
   * - ``link_plane_valid_fault``
     - 1-2
     - CXSRXVALIDCHK flipped in a cycle without a flit, on a quiet plane and
       on a busy link. The sink records code 0x01 once, both ends drop
       ``LINK_ACK``, ``LINK_DOWN`` is set, and the link comes up again
     - Pass
     - Pass
   * - ``link_plane_perf``, ``link_plane_reserved``
     - 1-2
     - Link throughput in the link-layer mode (DR-20), requests on
       reserved credits (DR-01), one header read per received packet
     - Pass
     - Pass
   * - ``ctrl_regs``, ``ctrl_linkup``
     - 1-3
     - Registers and the link-up sequence, link error counts of one cycle
     - Pass
     - Not run
   * - ``mesh_random``, ``mesh_backpressure``, ``mesh_resets``
     - 3 to 4 each
     - Mesh interface unit
     - Pass
     - Not run
   * - ``mesh_unmatched``
     - 1-2
     - Snoop answers on both channels that match no snoop, to every snoop
       transaction with no snoop in the bridge and from unsnooped clusters
       beside the answers of live snoops. No assertion fires, every credit
       comes back, nothing is delivered, and the completions are unchanged
     - Pass
     - Pass
   * - ``ptable_random``, ``ptable_random_stall``, ``ptable_two_requests``,
       ``ptable_marking_order``, ``ptable_read_write``, ``ptable_recall``,
       ``ptable_full_table``, ``ptable_sink_rate``
     - 1 to 5 each
     - Persistent table, recall entry (DR-04), four slots (R2-6)
     - Pass
     - Not run
   * - ``ptable_broadcast_fields``
     - 1-2
     - Every field of the own ``OP_PACT`` and ``OP_PDEACT`` of reads, writes
       and the recall entry, with ``pwrite`` zero in each deactivate
     - Pass
     - Pass
   * - ``tcache_*``, ``hfilter_*`` (23 tests)
     - 1 to 3 each
     - Token cache and home filter banks, pipeline cases (M-5, M-6), port
       queues per bank, the banked intake port, fills over the way limit,
       every token return answer, two-bit upsets of a way that a stage-5
       write hides
     - Pass
     - Not run

3.3 Plane tests on the RTL
--------------------------

The plane tests of section 4.1 were run in the four-state simulator by ``make test`` on a clean
clone of the repository, eight runs at once on an eight-core machine. Their
results are listed below with the cycles of the longest seed and its
wall-clock seconds. The Verilator runs of the plane are given in section
1.6.

.. list-table:: Plane tests on the RTL
   :header-rows: 1
   :widths: 40 10 22 14 14

   * - Test
     - Seeds
     - 4-state
     - Cycles
     - 4-state s
   * - ``scb_remote_read``
     - 1
     - Pass
     - 1,064
     - 27
   * - ``scb_link_up``
     - 1-2
     - Pass
     - 1,142
     - 29
   * - ``scb_remote_write``
     - 1
     - Pass
     - 2,623
     - 51
   * - ``scb_local_hit``
     - 1
     - Pass
     - 2,512
     - 42
   * - ``scb_writeback``
     - 1
     - Pass
     - 2,207
     - 40
   * - ``scb_home_snoop``
     - 1
     - Pass
     - 2,528
     - 41
   * - ``scb_engine_vs_home``
     - 1
     - Pass
     - 5,107
     - 87
   * - ``scb_writeback_crossing``
     - 1
     - Pass
     - 5,980
     - 96
   * - ``scb_flag_spin``
     - 1
     - Pass
     - 8,277
     - 121
   * - ``scb_large``
     - 1
     - Pass
     - 8,392
     - 90
   * - ``scb_latency``
     - 1
     - Pass
     - 3,791
     - 50
   * - ``scb_throughput``
     - 1
     - Fail (under target)
     - 5,588
     - 81
   * - ``scb_small``
     - 1-2
     - Fail (hang)
     - 40,000
     - 339
   * - ``scb_backpressure``
     - 1
     - Fail (hang)
     - 40,000
     - 322
   * - ``scb_reset``
     - 1-2
     - Fail (hang)
     - 40,000
     - 299
   * - ``scb_random_init``
     - 3-4
     - Fail (hang)
     - 40,000
     - 267

The remote read took 165 cycles from the cluster's request to its data with
one-cycle hops and 80-cycle memory, against 84 on the ideal bridge. Every run
that passed also passed the drain check. ``scb_latency`` measured the four
traversals of an unloaded remote read below, the same on all four reads.

=================================  =======  ======
Traversal                          Cycles   Target
=================================  =======  ======
Requester, mesh to link            23       24
Home, link to mesh                 22       24
Home, mesh to link                 13       24
Requester, link to mesh            24       24
=================================  =======  ======

The failures are listed below. The tests stay registered and are listed in
``dv/known_issues.list``.

.. list-table:: Failures on the RTL
   :header-rows: 1
   :widths: 20 80

   * - Test
     - Failure
   * - ``scb_throughput``
     - 0.075 completed remote reads per cycle per instance (0.066 for the
       lowest socket) against the target of 0.45, with 192 loads outstanding
       per socket. No other check failed.
   * - ``scb_small``
     - Random traffic of 4 clusters a socket on 32 lines stops completing
       before the watchdog at cycle 40,000, with no ``OP_PACT`` sent and no
       reference-model check failed. Traced on seed 2: two sockets each
       hold part of a line's tokens while a tracker of each holds the line,
       and each defers the other's request, which only persistent requests
       resolve.
   * - ``scb_reset``, ``scb_backpressure``, ``scb_random_init``
     - The reset itself passes its checks: outputs low in reset, an APB read
       on every socket in the first cycle after reset without a wait state,
       15 credits on every mesh receive channel, and a second link-up and
       join. The random traffic then stops completing as in ``scb_small``.

The hangs of ``scb_small``, ``scb_reset`` and ``scb_backpressure`` are gone
since persistent requests were built (section 3.4).

3.4 Persistent requests on the RTL
----------------------------------

The persistent-request tests of section 4.1 and the random tests that had
hung before were run in the four-state simulator, one seed at a time, by
the runner that ``make sim TB=<test>`` calls, on a shared and heavily loaded
machine while the persistent-request RTL was being committed. Each row names the commit that the run was built
from. A commit marked ``+`` means that the tree also held RTL changes that
were committed shortly after it. The results are listed below.

.. list-table:: Persistent requests on the RTL
   :header-rows: 1
   :widths: 30 8 14 12 10 26

   * - Test
     - Seed
     - 4-state
     - Cycles
     - OP_PACT
     - Built from
   * - ``scb_persist_inflight``
     - 1
     - Pass
     - 2,364
     - 15
     - 6094fd3
   * - ``scb_persist_two_sockets``
     - 1
     - Pass
     - 3,656
     - 10
     - 7683878
   * - ``scb_persist_late_tokens``
     - 1
     - Pass
     - 2,925
     - 4
     - f480e75
   * - ``scb_persist_read_write``
     - 1
     - Pass
     - 3,665
     - 13
     - 6094fd3
   * - ``scb_persist_deact_queued``
     - 1
     - Pass
     - 4,116
     - 8
     - 6094fd3
   * - ``scb_persist_dr09``
     - 1
     - Pass
     - 4,089
     - 10
     - 6094fd3
   * - ``scb_persist_deferral``
     - 1
     - Pass
     - 4,148
     - 2
     - f480e75
   * - ``scb_contention``
     - 1
     - Pass
     - 8,008
     - 32
     - 14b9fbb
   * - ``scb_escalation``
     - 1
     - Pass
     - 11,498
     - 3
     - 59074b4
   * - ``scb_small``
     - 1, 2
     - Pass
     - 7,009, 7,537
     - 22, 27
     - 28e7011+
   * - ``scb_random_init``
     - 3, 4
     - Pass
     - 7,185, 6,179
     - 21, 24
     - 4baf123+, 3abe687+
   * - ``scb_reset``
     - 1, 2
     - Pass
     - 5,422, 6,092
     - 13, 9
     - 7104262, 96aef63
   * - ``scb_backpressure``
     - 1
     - Pass
     - 6,914
     - 25
     - af2ace4

``scb_contention`` measured a longest wait of 6,766 cycles against the
target of at most 8,000, with eight sockets of four writers on each of four
lines, two stores per writer, 40-cycle hops with ``+link_layer`` and
80-cycle memory (run by ``make test TESTS=^scb_contention$``). Earlier runs
in the default link mode measured 6,194 (1ce0796+) and 6,096 (7e347f7).
``scb_escalation`` measured 3 escalations in 532 completed remote requests,
0.56% against the target of under 1%, at 10 operations a cluster on 224
remote lines with ``+link_layer`` (run by
``make test TESTS=^scb_escalation$``, 155 seconds). The default link mode
gave the same figure at 10faf3e, a first, longer version (12 operations on
448 lines, 1ce0796+) measured 0 in 815, and a run at 7104262 reached the
900-second limit of the simulator on the loaded machine.

At 4baf123 ``scb_backpressure`` failed once at cycle 3,184, when the local
home of socket 6 gave the bridge memory data of line 0x300000000017 that
lacked the dirty data of the owner token, which had come home about 40
cycles before the bridge's read reached the local home. The bridge sent its
tokens without that data, and no packet, grant or load carried stale data.
A read decided before the owner token arrived may return stale memory, so
the model now checks home data only for reads that reach the local home at
least ``+table_lag`` cycles after the owner token, and the test passes.

3.5 Unit tests of eviction, recall and absent ports
---------------------------------------------------

The unit tests below were added with capacity eviction, recalls, absent
link ports and the quiesce credit hold. The tracker testbench drives
``way_limit_i`` from ``+way_limit``, can hold token cache port 5, and fences
a set by flipping two bits of way 0 in its RAM model. The home path
testbench runs the real home filter with a sink model on the arrival port
and a model of the recall entry.

.. list-table:: Eviction, recall and link unit tests
   :header-rows: 1
   :widths: 30 10 60

   * - Test
     - Seeds
     - Checks
   * - ``tracker_evict_copies``
     - 1, 2
     - Way limit 1. A victim with two copies and a dirty owner gets one
       ``MSNP_CLEAN_INV`` to both, the fill is broadcast meanwhile and the
       victim stays in its way bound to the eviction, five tokens go home
       with the owner token, dirty flag and snooped line, the way is freed
       and the fill served.
   * - ``tracker_evict_persist_write``, ``tracker_evict_persist_read``
     - 1, 2
     - Under socket 5's persistent write all eight tokens, the owner token
       and the dirty line go to socket 5 with its ``pslot`` as tag. Under its
       persistent read the owner token and line go to socket 5 and the other
       five tokens home without data.
   * - ``tracker_evict_other_sets``
     - 1, 2
     - The fill and a read of another set are both broadcast and served
       while the victim's snoop is unanswered.
   * - ``tracker_evict_limit_1``, ``_8``, ``_16``
     - 1, 2
     - The set filled to the way limit, exactly one line evicted, the fill
       served.
   * - ``tracker_evict_changed``
     - 1, 2
     - The victim is bound by another agent before the slot acquires it and
       the set has no other line to name. No snoop and no tokens for 200
       cycles while the fill is broadcast. The fill's release posts the
       victim again, the victim is evicted and the fill stays.
   * - ``tracker_evict_owner_kept``
     - 1, 2
     - The responsible copy answers without data because its write-back is
       in flight. The write-back sends the four tokens home with its line,
       the fill completes and the way is freed.
   * - ``tracker_fenced_read``, ``tracker_fenced_writeback``
     - 1, 2
     - A read and a clean unique of a fenced set get a poisoned line of
       zeros in ``MST_SC`` and ``MST_UC`` with no broadcast and no
       ``MRSP_ERROR``. A write-back and an evict get ``MRSP_COMP`` and send
       nothing home.
   * - ``tracker_evict_stress``
     - 1, 2
     - Eight reads of one set at way limit 2, every broadcast, snoop and
       grant answered after a random delay. All eight are granted, two lines
       keep their tokens and six are evicted, each sending its token home.
   * - ``tracker_evict_queue_full``
     - 1, 2
     - Way limit 1 in 33 sets. 32 fills each post a victim whose snoop is
       held, so every eviction slot is taken. A 33rd fill is still broadcast
       and granted and its victim is not snooped. Once the slots drain, the
       fill's release posts that victim again. In the end every victim is
       gone and every fill kept.
   * - ``tracker_evict_victim_read``
     - 1, 2
     - While the victim's snoop waits, a lookup finds it bound to the
       eviction, and a cluster read of the victim is not broadcast until
       the victim's tokens have gone home. The read's refill then evicts
       the first fill's line.
   * - ``tracker_evict_victim_persist``
     - 1, 2
     - Socket 6's persistent write activates for the victim while its snoop
       waits. All three tokens, the owner token and the dirty line go to
       socket 6, nothing goes home.
   * - ``tracker_evict_all_ways``
     - 1, 2
     - All 16 ways hold lines at way limit 4. The fill is not broadcast
       until its victim's token has gone home, and its refill names the
       next victim.
   * - ``tracker_evict_refill_low_way``
     - 1, 2
     - At way limit 1 the victim of a pending fill leaves, and a second fill
       of the set takes the freed way below the limit with no line to name.
       Once both fills are released one of the two lines is evicted, so the
       set holds one line.
   * - ``tracker_evict_wake``
     - 1
     - Design review row DR-22. Way limit 1. 32 fills hold every eviction
       slot on an unanswered snoop while a 33rd set takes all 16 ways, none
       of whose victims finds a slot. A further fill of that set is not
       broadcast for 200 cycles. Once the 32 snoops are answered, the
       waiting fill is broadcast and served, the tracker reports idle, and
       the set holds no more lines than the limit. On the tree before the
       change the fill was served on its retry timer but the set kept 15
       lines.
   * - ``tracker_fill_wait_freed_way``
     - 1
     - Design review row M-7. Way limit 16. The testbench's engine agent
       binds one way of a set and fifteen reads bind the others, so a
       sixteenth read finds every way bound and no victim. Just after one
       of its acquires is answered so, the engine agent releases its way
       with no tokens, which frees it. The fill must be broadcast fewer
       than 32 cycles after the release is answered, and every read is
       then served.
   * - ``tracker_fill_wake_in_flight``
     - 1
     - Design review row M-8. The same set, with the engine agent's way
       freed by a release sent right behind the fill's first acquire, so
       the freed event comes as the answer of every way bound reaches the
       entry. The fill must be broadcast fewer than 32 cycles after the
       release is answered.
   * - ``trk_home_recall``
     - 1-3
     - 20 lines of one set whose remote sockets answer no broadcast: recalls
       of lines held at one socket and at several, with dirty data
   * - ``trk_home_recall_race``
     - 1-3
     - Recalls meet engine entries on the victim, other sockets' persistent
       requests and transient requests.
   * - ``trk_home_recall_sink``
     - 1, 2
     - Writebacks stay 1,000 to 3,000 cycles in the sink, so recalls meet
       write-pending victims.
   * - ``trk_home_recall_all``
     - 1, 2
     - 32 lines of one set, so every way is recalled in turn
   * - ``trk_home_recall_slow_write``
     - 1, 2
     - The recall scenario with home writes of 1,000 to 1,500 cycles. A
       recall must start while the home write of the previous recalled line
       is still outstanding (14 and 12 of 26 and 35 recalls did)
   * - ``trk_home_full_retry``
     - 1-3
     - Tokens of 32 lines go out first. A recall whose holders do not
       forward yet and unique snoops of 15 lines under other sockets'
       persistent requests then take every entry that snoops may take, and
       the snoops are retried while their re-sends are held back. A snoop
       of another line, sent ahead of the re-sends, must be answered with
       ``MRSP_RETRY`` within 100 cycles. The test fails on the tree before
       the change, where that snoop waits at the head of the snoop queue.
   * - ``trk_home_recall_queue``
     - 1, 2
     - Four victims named on the sink's port, whose holders do not forward.
       Three recalls must hold the recall slot and two persistent slots
       while the fourth waits, and a unique snoop that escalates must get a
       slot within 16 cycles of asking (DR-24).
   * - ``trk_home_recall_rename``
     - 1, 2
     - One filter set with ways 1 and 2 unbound and another set of the
       same bank with way 0 unbound, while a recall of another bank holds
       the recall slot. The second allocation in the first set must name
       another victim than the first, whose recall runs (DR-25).
   * - ``trk_home_rebind_read``, ``trk_home_rebind_write``
     - 1, 2
     - A shared snoop is answered from the filter, a token from socket 1
       lands while the entry releases the line, and socket 5's persistent
       read or write takes the owner token before the entry binds the line
       again. The entry must send no broadcast and no ``OP_PACT``, and the
       home path must be idle once socket 5's request ends, after it stored
       in the write case. Both fail on the tree before the change, where
       the entry collects for the answered snoop and its request stays
       active.
   * - ``trk_home_recall_given_up``
     - 1, 2
     - A recall meets a way held by the check port, with a token from
       socket 1 in its entry. Once the way comes free the entry must
       release it within 2,000 cycles, with no broadcast and no
       ``OP_PACT``. The test fails on the tree before the change, where the
       entry holds the way and collects for the given-up recall.
   * - ``link_plane_peer_fault``
     - 1-3
     - A header fault on one direction of a link. The far end records 0x06
       or 0x07 and stays in STOP. Over three rounds of random packets (800
       a round in Verilator, 400 in the four-state simulator) every delivery
       that avoids the link arrives and every socket reports nothing staged.
       The restored link then carries traffic.
   * - ``link_plane_disabled``
     - 1-3
     - One link left with ``LINK_EN`` clear on both ends under the same
       traffic and checks, then brought up and used.
   * - ``link_plane_reset``, ``packer_random``
     - 1-3, 1-4
     - Packets staged when a link enable falls are never sent afterwards.
   * - ``mesh_*``
     - 3 to 4 each
     - In every cycle, no request credit leaves from the cycle after
       ``QUIESCE_REQ`` is set, idle is low while the mesh interface holds a
       request or home snoop or offers a flit, a read on an earlier credit
       gets ``MRSP_RETRY``, and at the end the mesh holds all 15 credits.

Every home path test also checks that a way freed by the home path or the
sink has every token home and memory current, that recall activations,
deactivations and ``recall_o`` pulses agree, and that no recall entry stays
active after the drain. ``arrival_directed`` gained a fenced home filter set.
The CXS port tests check in every cycle that ``halt_o`` rises with a
sequence or time-out error and holds until ``LINK_EN`` is cleared.

The 62 ``tracker_*`` runs passed in both simulators (``make test
TESTS='^tracker_'``) on commit 9da73aa, all 64 passed in the four-state
simulator on commit 2732235, and ``tracker_evict_stress`` passed seeds 1 to
4 there. Every ``trk_home_*``, ``arrival_*`` and ``engine_*`` test passed in
both simulators on the working tree that held the recalls, with seeds 4 to
10 of the recall tests in the four-state simulator as well. The four link
tests above fail on the tree before commit 5559dc0.

With 192 miss entries and the immediate retry of a home snoop that finds no
free entry, all 32 ``trk_home_*`` and 64 ``tracker_*`` runs passed in both
simulators on the tree of commit 6bacc49, where ``tracker_throughput``
measured 0.560 reads a cycle. Of the plane tests in the four-state
simulator, ``scb_home_snoop``, ``scb_persist_dr09``, ``scb_hf_recall``,
``scb_hf_recall_full``, ``scb_hf_recall_persist``, ``scb_hf_recall_race``,
``scb_hf_recall_writeback``, ``scb_wb_sink`` and ``scb_engine_vs_home``
passed on that tree, as did ``scb_small``, ``scb_writeback_crossing``,
``scb_remote_read``, ``scb_remote_write``, ``scb_local_hit``,
``scb_writeback``, ``scb_flag_spin``, ``scb_link_up``, ``scb_backpressure``,
``scb_reset``, ``scb_random_init`` and the four ``scb_tc_evict*`` tests.
``scb_throughput`` measured 0.259
completed remote reads a cycle per instance (lowest socket 0.244) against
0.45. The other plane tests have not been run on this tree.

3.6 One bridge
--------------

``tb_scb_smoke`` builds one bridge with both tag arrays at 32K lines. A link
peer (``dv/unit/scb/scb_link_peer.sv``) stands on each of its three ports
for the rest of the plane. It activates the port, grants CXS credits, sends
``OP_LC_UP`` with the initial credits of section 3.6 of the specification,
keeps the bridge's class credits, sinks every stored packet at once and
returns its credits. It sends one packet a flit, and a packet with a line
ends in chunk 0 of the next flit. The test answers the bridge's packets as
the other sockets would: the home of a remote line answers ``OP_GETS`` with
one token and the line, evicted tokens are taken home, and the holder of a
recalled line sends its tokens to the home. The mesh side is a set of
clusters that answer snoops at once and a local home with memory.
``scb_smoke`` leaves the peers off and checks the bridge out of reset.

.. list-table:: Full-size bridge tests
   :header-rows: 1
   :widths: 22 39 39

   * - Test
     - Stimulus
     - Checks
   * - ``scb_evict``
     - Link-up and domain join over APB. Twelve clusters read, one after
       another, the way limit (8) plus four lines of one token cache set,
       homed two hops away. The neighbor on port 0 then reads 16 local
       lines of one home filter set, one after another, then a 17th, and
       reads the 17th again once a recall has ended.
     - Every read gets the home's line in ``MST_SC``. At least four
       evictions of lines of the set, each one token without data on
       ``CLS_WB`` to the home after a snoop of the line, and at most 8
       lines held. The 16 reads are answered with one token and the line.
       The 17th is ignored and a recall of one of the 16 starts as a
       persistent write of the home and ends with ``OP_PDEACT`` once the
       token is back. The read sent again is answered. ``CNT_RECALLS``
       equals the recalls ended, and the local home served 17 reads.
       The peers report every flit layout fault.

``scb_evict`` passed with seed 1 in both simulators (about 36 s of
processor time in the four-state simulator and 41 s in Verilator, about
2,100 cycles): 4 evictions, 8 lines held, one recall, which ended at cycle
1,848. The set of a line at full size is taken from
the bank and set hash of the tag arrays (low bits of the line address, with
bits 14 to 11 clear), so every line of a test shares one set.

The ``scb_pins_*`` tests run the same testbench at full size with the
bridge at socket 2 (``+socket=2``), and script directed protocol cases at
its pins. The test models the seven other sockets. Each holds a
token count per line, the home of a remote line starts with all eight, and
one view of the persistent tables is kept for all seven, updated when a
modelled socket sends a message and when a message of the bridge reaches
the peers. The modelled sockets answer transient requests by rules 1 and 2
of section I5.2 unless the case ignores them, give tokens to the active
persistent request by rule 7, send tokens that no request of theirs wants
home, and fix the destination of an answer when it is handed over. A home
that receives the owner token takes dirty data into memory and answers from
memory after that. The clusters answer snoops at once from their state,
acknowledge every grant and keep the state granted. The local home serves
the bridge's reads and writes one line at a time, holds them behind its own
home snoop of the line, and sends a retried snoop again after 20 cycles.

Every packet of the bridge is checked for its class, routing and token
fields, every line it sends against the latest store, and every cluster
answer against the order in which the requests of its line arrived. At the
end of a case the tokens of each line must add up to eight. Each case has
a watchdog of 8,000 cycles from its first event, and each step a bound of
2,000 cycles. The cases are listed below.

.. list-table:: Directed cases at the pins of one bridge
   :header-rows: 1
   :widths: 22 39 39

   * - Test
     - Stimulus
     - Checks
   * - ``scb_pins_clean_unique``
     - Cluster 7 reads a remote line unique and stores to it. Socket 5 sends
       ``OP_GETS``, and cluster 7 answers the bridge's snoop with its dirty
       line. Cluster 7 then sends ``MREQ_CLEAN_UNIQUE``, writes the line
       back, and cluster 9 reads it.
     - Socket 5 gets one token without the owner token and the stored line.
       The clean-unique request is answered by ``MRSP_COMP`` in ``MST_UD``.
       The write-back sends all eight tokens home with the owner token,
       ``dirty`` and the stored line, and cluster 9 reads the stored line.
   * - ``scb_pins_snoop_pact``, ``scb_pins_snoop_pact_wr``
     - The bridge is the home. Sockets 0 and 7 read the line. Then the
       local home sends ``MSNP_HOME_SHARED``, socket 0's token comes home a
       cycle later, and socket 5 activates a persistent read (or a write,
       which stores and takes the line home) three cycles after that.
       Socket 7 then activates a persistent write.
     - The snoop gets an answer of section I5.4. An ``OP_PACT`` of the
       bridge for the line after that answer is followed by ``OP_PDEACT``
       within 300 cycles of the owner token reaching the bridge, and no
       entry of the bridge stays valid. Socket 7 collects all eight tokens.
   * - ``scb_pins_queue_wake``
     - Transient requests are ignored and ``REQ_TIMEOUT`` is 8. Cluster 0
       reads a remote line, and socket 0's persistent write reaches the
       other tables just before the bridge's persistent read. Clusters 14
       and 4 then read unique and cluster 3 reads. Socket 0 stores,
       deactivates, and its owner token follows six cycles later.
     - The four requests are answered in arrival order with the line that
       socket 0 stored, and the bridge's last ``OP_PDEACT`` of the line
       follows the last answer, leaving no entry of the bridge valid.
   * - ``scb_pins_queue_done``
     - As ``scb_pins_queue_wake``, with ``+any_order``.
     - As ``scb_pins_queue_wake``, except the order of the answers.
   * - ``scb_pins_pdeact_pwrite``
     - Transient requests are ignored. Cluster 9 reads a remote line
       unique, so the bridge sends a persistent write.
     - ``OP_PACT`` has ``pwrite`` set, ``OP_PDEACT`` carries the slot of
       the ``OP_PACT``, and both have every field they do not use at zero,
       ``pwrite`` of ``OP_PDEACT`` included.
   * - ``scb_pins_link_dst``
     - The neighbor on each port in turn sends a read that the bridge does
       not answer, so the bridge owes credits on that port alone.
     - Every ``OP_LC_UP`` and ``OP_LC_CREDIT`` has ``src`` 2 and ``dst``
       the neighbor on its port. Each port sends one ``OP_LC_UP`` and an
       ``OP_LC_CREDIT`` within 400 cycles.
   * - ``scb_pins_queue_slow``
     - Cluster 5 reads a remote line. With the home's tokens delayed by 150
       cycles, clusters 5, 1, 8, 11, 2 and 14 then send a clean unique, a
       read, a read unique, a read, a clean unique and a read. No other
       socket has a persistent request.
     - The queue checks below. Cluster 5's clean unique is answered by
       ``MRSP_COMP`` and cluster 2's, whose copy is gone, with data.
   * - ``scb_pins_queue_escalate``
     - Transient requests are ignored and ``REQ_TIMEOUT`` is 8. Socket 0
       takes a remote line with a persistent write. Clusters 9, 3, 12, 6 and
       10 send a read unique, three reads and a read unique. Socket 0
       stores and deactivates 300 cycles later.
     - The queue checks, and the bridge's last ``OP_PDEACT`` of the line
       follows the last answer, leaving no entry of the bridge valid.
   * - ``scb_pins_read_behind_unique``
     - Transient requests are ignored, ``REQ_TIMEOUT`` is 8 and tokens
       reach the bridge 60 cycles after they are sent. Cluster 4 reads a
       remote line. Once the bridge's ``OP_PACT`` is out, cluster 7 reads
       unique and cluster 13 reads, both ahead of the owner token.
     - The ``OP_PACT`` is a read. The queue checks, so cluster 13 is not
       answered ahead of cluster 7, and the last ``OP_PDEACT`` follows the
       last answer.
   * - ``scb_pins_read_behind_served``
     - As ``scb_pins_read_behind_unique``, but cluster 7 and cluster 13
       send their requests once cluster 4 is answered, and cluster 4 holds
       its ``MRSP_COMP_ACK`` for 12 cycles after them.
     - As ``scb_pins_read_behind_unique``. The bridge's persistent read is
       still active when both requests have arrived, and neither is
       answered before the acknowledgement.
   * - ``scb_pins_queue_dirty``
     - Cluster 4 reads a remote line unique and stores to it. Clusters 8,
       13, 1, 6 and 12 then send two reads, a read unique, a read and a read
       unique.
     - The queue checks. Cluster 8 gets cluster 4's store, and the bridge
       sends no ``OP_TOKENS`` for the line.
   * - ``scb_pins_two_lines``
     - Socket 0 takes one remote line with a persistent write. Clusters 0
       to 5 send a read, a read unique and a read to each of that line and
       a second one, interleaved. Socket 0 stores and deactivates once the
       second line's queue is answered.
     - The queue checks per line. The second line's queue is answered while
       the first is held, and then the first line's.
   * - ``scb_pins_stale``
     - Cluster 8 reads a remote line (txn 2) and cluster 6 reads a second
       line of the same home (txn 80), each acknowledged. Cluster 6 then
       sends ``MREQ_CLEAN_UNIQUE`` (txn 100) and holds its
       ``MRSP_COMP_ACK`` for 600 cycles after the ``MRSP_COMP``. One to two
       cycles after the ``MRSP_COMP`` cluster 8 sends ``MRSP_COMP_ACK``
       txn 2 again, and socket 5's ``OP_GETM`` of the line reaches the
       bridge about 20 cycles later.
     - No snoop of the line goes to cluster 6 before its own
       ``MRSP_COMP_ACK``, and socket 5 holds no token until then. After it,
       cluster 6 gets ``MSNP_UNIQUE`` and socket 5 all eight tokens with
       the owner token, ``dirty`` and cluster 6's store. The error records,
       ``IRQ_STATUS`` and ``irq_o`` stay clear, and every receive credit
       comes back.
   * - ``scb_pins_stale_own``
     - As ``scb_pins_stale``, but the stale ``MRSP_COMP_ACK`` is cluster
       6's own, with the txn of its finished read (80).
     - As ``scb_pins_stale``.
   * - ``scb_pins_stale_control``
     - As ``scb_pins_stale``, without the stale ``MRSP_COMP_ACK``.
     - As ``scb_pins_stale``.
   * - ``scb_pins_stray``
     - With nothing outstanding, one answer at a time that matches no
       transaction: ``MRSP_WRITE_ACK`` of the local home with txn 0, 95 and
       a random one below 95, and with txn 96, 127 and a random one between,
       ``MDAT_COMP_DATA`` of the local home with txn 0, 95 and a random one,
       ``MRSP_COMP_ACK`` of clusters 15, 0 and a random cluster with a txn
       that the cluster has not used since reset, ``MDAT_WRITE_DATA`` of
       cluster 3 and of a random cluster without a write-back, and
       ``MRSP_SNP_RESP`` with txn 128, 159 and a random slot and
       ``MDAT_SNP_RESP_DATA`` with a random slot while no snoop is open.
       Before the first answer and after each, cluster 3 reads a remote
       line unique, stores and writes it back, and socket 5 takes a local
       line with ``OP_GETM``, stores and sends it home.
     - After each answer every receive credit comes back, the bridge sends
       no flit and no packet, and the error records, ``IRQ_STATUS`` and
       ``irq_o`` stay clear. The remote line's tokens go home with the
       store and ``dirty``, and the local line's store is written through
       the local home.
   * - ``scb_pins_stray_open``
     - Socket 5 reads a local line while the local home holds the bridge's
       read, and ``MDAT_COMP_DATA`` and ``MRSP_WRITE_ACK`` come with three
       other entry numbers and ``MRSP_WRITE_ACK`` with three write-buffer
       numbers. Then socket 5's ``OP_GETM`` of a remote line that cluster 4
       holds dirty makes the bridge snoop cluster 4, which holds its answer,
       and ``MRSP_SNP_RESP`` and ``MDAT_SNP_RESP_DATA`` come with three
       other snoop slots.
     - No ``OP_TOKENS`` of either line leave before the real answer, each
       answer then carries the home's data or cluster 4's store with the
       tokens of rules 1 and 2, and the credit, error and service checks of
       ``scb_pins_stray`` hold.

Socket 2's neighbor on port 1 is socket 0, so a ``dst`` of zero passes
there and is caught on ports 0 and 2.

On the tree before the fixes of these defects all six cases failed with
seed 1 in both simulators, each on the rule it was written for. Verilator
stops at the first failure and the four-state simulator runs on, and each
run takes under 10 s of processor time in either. The first failures are
listed below, with cycles counted from the first event of the case. With
the fixes, and with the line queues of the miss path for
``scb_pins_queue_wake``, every case passes in both simulators.

==========================  =====  ==========================================
Test                        Cycle  First failure
==========================  =====  ==========================================
``scb_pins_clean_unique``   167    ``MREQ_CLEAN_UNIQUE`` granted ``MST_UC``.
                                   The write-back then goes home with
                                   ``dirty`` clear, and cluster 9 reads the
                                   line from before the store.
``scb_pins_snoop_pact``     378    ``OP_PACT`` (read) at cycle 77, after the
                                   snoop's answer at 18, never deactivated.
                                   Socket 7's write stays at one token.
``scb_pins_snoop_pact_wr``  378    As above, and the bridge's read takes the
                                   owner token from socket 5's write.
``scb_pins_queue_wake``     353    Cluster 3 answered before clusters 14
                                   and 4. Cluster 4 is never answered.
``scb_pins_pdeact_pwrite``  119    ``OP_PDEACT`` with ``pwrite`` set.
``scb_pins_link_dst``       0      ``OP_LC_UP`` and ``OP_LC_CREDIT`` with
                                   ``dst`` 0 on ports 0 and 2.
==========================  =====  ==========================================

The six queue cases send their requests with two idle cycles between
them on the request channel, and no other socket's request or persistent
message of a queued line reaches the bridge while its requests are sent.
The mesh has one request channel, so the order of arrival is the order
on that channel. The queue checks are these:

- Every request is answered within the step bound of 2,000 cycles. It is
  counted from the first request of the line, from the bridge's
  ``OP_PACT`` in the two ``scb_pins_read_behind_*`` cases, and from socket
  0's ``OP_PDEACT`` on a line that socket 0 holds.
- The answers of a line come in the order in which its requests reached the
  pins, and no request of a line is answered while an earlier one is open.
- A read gets ``MST_SO`` when the owner token has reached the bridge and no
  cluster holds a copy with write-back responsibility, and ``MST_SC``
  otherwise. A unique grant finds all eight tokens at the bridge and every
  other copy invalid. A clean unique whose copy is still present is answered
  by ``MRSP_COMP`` in ``MST_UD`` over a dirty line and ``MST_UC`` over a
  clean one, and one whose copy is gone with data.
- Every line sent is the latest store. The clusters that take the line
  unique store to it at the grant, so later answers must carry their data.
- At the end the eight tokens and the owner token of each line are at the
  bridge.

The six cases were run with seed 1 in both simulators on the tree before
the miss path queued its entries per line, which gave the same answers at
the same cycles in both. ``scb_pins_queue_slow``,
``scb_pins_read_behind_unique``, ``scb_pins_read_behind_served`` and
``scb_pins_queue_dirty`` passed there. ``scb_pins_queue_escalate`` failed
on the order of its answers (cluster 12's read answered first, at cycle 398
of the case, ahead of the read unique of cluster 9 and the read of cluster
3, and the last ``OP_PDEACT`` sent before cluster 6 was answered), and so
did ``scb_pins_two_lines`` (cluster 4's read of the held line answered at
cycle 325, ahead of cluster 2's read unique). On the present tree all six
pass in Verilator.

3.7 Line queues of the miss path
--------------------------------

The tracker tests below cover local requests queued on a line, most of
them while its own reservation or another socket's persistent request is
active. Every directed test expects the requests of a line to be answered
in the order they arrived, and the random test repeats the traffic of the
plane at the unit's pins.

.. list-table:: Miss-path queue tests
   :header-rows: 1
   :widths: 28 10 62

   * - Test
     - Seeds
     - Checks
   * - ``tracker_rebind_chain``
     - 1, 2
     - A read escalates and yields to another socket. A unique and a read of
       the line queue behind it and must bind nothing and send nothing.
       Once the read has been served under its activate, it must
       deactivate, because the unique cannot be served under a read. The
       unique activates a write, and a second unique queues behind the
       read. The unique, the read and the second unique must then be
       granted in that order under the one write, and the second unique
       must end with every token.
   * - ``tracker_park_owner``
     - 1, 2
     - A read, a unique and a read of one line arrive in that order, and
       the first read escalates. Its reservation ends at the unique, which
       yields to another socket as soon as it binds. The read behind the
       unique must stay unbound and send no activate. The unique must
       activate a write and be granted, and the read must then be granted
       under the same write.
   * - ``tracker_random_queue_1``, ``_2``, ``_3``
     - 1, 2
     - Way limit 1, 2 or 3. Ten clusters send 240 reads, read-uniques,
       write-backs and evicts to four lines of one set. Other sockets
       answer half the broadcasts, activate persistent requests of their
       own for 100 to 600 cycles and yield every entry that holds the line
       meanwhile. While the own request of a line is active they send the
       bound entry every token they hold. Every request must complete
       within 8,000 cycles. Every grant carries the latest version of the
       line, a unique grant finds no other copy, at most one copy answers a
       snoop with data, and tokens that leave carry the latest line. At the
       end the way and the other sockets hold eight tokens of each line with
       one owner token between them, and no reservation is left.
   * - ``tracker_random_order``
     - 1, 2
     - As ``tracker_random_queue_1``, and with ``+check_order`` reads and
       read uniques of a line must also be answered in the order they
       arrived.
   * - ``tracker_queue_order``
     - 1, 2
     - A read escalates and yields to another socket's persistent write.
       While it is unbound, two read uniques and a read of the line arrive
       in that order. Once the other socket ends and sends its tokens to
       the own read, the four clusters must be answered in arrival order.
   * - ``tracker_queue_burst``
     - 1, 2
     - A read, a unique, a read and a unique of one line arrive in four
       consecutive cycles and escalate. They must be answered in arrival
       order.
   * - ``tracker_queue_fenced``
     - 1, 2
     - A read, a unique and a read of a fenced set arrive in consecutive
       cycles. Each must get its poisoned line of zeros in arrival order,
       with nothing broadcast.
   * - ``tracker_queue_retry``
     - 1, 2
     - The line is bound to an engine entry whose end the tracker does not
       see. A read, a unique and a read arrive 20 cycles apart, so their
       retry timers would run out at different times. Nothing may be
       broadcast until the line is released. The first read must then be
       answered first, the unique second and the last read last, from the
       unique's tokens and without a broadcast.

Before the fixes of its two hangs, the random test left two to seven
requests open in eight of its nine runs (seeds 1 and 2 in the four-state
simulator and seed 1 in Verilator, each way limit). On the tree before the
line queues (63d502a, four-state simulator, seed 1), ``tracker_queue_burst``
answered cluster 7 before cluster 5 (cycle 414), ``tracker_queue_retry``
broadcast for a later request first (cycle 243), and
``tracker_rebind_chain``, ``tracker_park_owner`` and
``tracker_write_behind_read`` failed on the order they now expect.
``tracker_queue_fenced`` passed there. Every test of the table passes in
both simulators.

3.8 Arrival order in the plane
------------------------------

The arrival order check of section 1.2 runs in ``scb_order``,
``scb_contention``, ``scb_contention_early``, ``scb_escalation`` and
``scb_small`` (``+check_order`` in their lines of
``dv/plane/top/tests.list``). The runs below were made in Verilator with
seed 1, on the tree before the miss path queued its entries per line and on
the present tree. ``plane_model_contention`` ran the same check around the
ideal bridge in the four-state simulator, where it held for 674 answers. No
run saw two answers of one line in the same cycle or a refused request.

.. list-table:: Arrival order runs
   :header-rows: 1
   :widths: 24 38 38

   * - Test
     - Before the line queues
     - Present tree
   * - ``scb_order``
     - Fails, 56 of 115 answers out of order. The first at cycle 1,008,
       socket 1, line ``2800000004ba``, where cluster 10's read unique
       (arrived at cycle 224) is answered while cluster 9's (arrived at 223)
       is open.
     - Holds, 116 answers
   * - ``scb_contention``
     - Fails, 63 of 134. The first at cycle 1,207, socket 5, line
       ``3800000004be``, where cluster 12's second read unique (arrived at
       828) is answered while cluster 13's (arrived at 227) is open.
     - Holds, 135 answers
   * - ``scb_escalation``
     - Holds, 527 answers
     - Holds, 527 answers
   * - ``scb_small``
     - Holds, 279 answers
     - Holds
   * - ``scb_persist_two_sockets``
     - Holds, 32 answers
     - Not run with the check

3.9 Answers that match no transaction
-------------------------------------

An answer of the mesh acts only on a transaction that is open and waits for
it, and any other is discarded with its credit returned (section 4.1 of the
interface specification). A miss entry takes ``MRSP_COMP_ACK`` only while
it waits for the acknowledge of that cluster and ``txn``, a request engine
entry takes read data only in its read wait and a write acknowledge only in
its acknowledge wait, and a home filter write buffer takes a write
acknowledge only after its request and data have left and before its
acknowledge has come. The unit tests below send such answers, and the
pin-level cases of section 3.6 (``scb_pins_stale``, ``scb_pins_stale_own``,
``scb_pins_stray`` and ``scb_pins_stray_open``) send them to one bridge.

.. list-table:: Stray answer tests
   :header-rows: 1
   :widths: 28 10 62

   * - Test
     - Seeds
     - Case and expected result
   * - ``tracker_stray_ack``
     - 1, 2
     - Straight out of reset, every cluster acknowledges four ``txn`` values
       that no request used. Nothing is sent and the tracker stays idle. A
       read is then granted, and acknowledges of pairs that differ from
       the read's in the cluster or the ``txn`` arrive, the unused ones
       included. For 100 cycles the read must not release its way, and its
       own acknowledge must then release it.
   * - ``tracker_stale_ack``
     - 1, 2
     - Cluster 8's read of one line completes. Cluster 6 then reads a
       second line and makes it unique with ``MREQ_CLEAN_UNIQUE``, in the
       same entry, and a read unique of cluster 9 queues behind it. While
       cluster 6 holds its acknowledge, the acknowledges of cluster 8's and
       cluster 6's finished requests and of two unused pairs arrive. For 200
       cycles nothing may be sent and the entry must not release its way
       (section 4.4 of the interface specification). After cluster 6's
       acknowledge the read unique snoops cluster 6 and is granted
       ``MST_UC``.
   * - ``engine_stray_answers``
     - 1
     - Write acknowledges and read data for idle entries (0, 1, 47 and 95),
       for entries in their read wait, for entries that hold their line for
       the data stage, for a cancelled dirty entry before its write data
       leaves and in its acknowledge wait, and a second acknowledge after
       the real one. Each is taken, no entry changes state, no done pulse,
       acknowledge or write follows, and every response carries the home's
       line.
   * - ``arrival_stray_acks``
     - 1, 2
     - Write acknowledges for idle write buffers, a second acknowledge of a
       sink write and of a home-snoop write, and one before the buffer's
       request has left. Exactly one write-pending clear and one done pulse
       with the right entry follow each write, no error is raised, and the
       home filter ends in the expected state.

Run record: on the tree before these checks (the tests committed alone, at
a3a8562 for the tracker and f7aa94a for the engine and token arrival) every
test of the table and the four pin-level cases failed in both simulators.
``a_ack_expected``, ``a_read_when_waiting``, ``a_write_ack_when_waiting``,
``a_ack_busy`` and ``a_clear_busy`` fired, and in the four-state simulator
a response carried stray data, a sink write was cleared twice, a home write
gave two done pulses and ``tracker_stale_ack`` saw its entry released before
cluster 6's acknowledge (cycle 340). At one bridge cluster 6 was snooped 51
cycles after the stale acknowledge, while its own was still held. All of
them pass in both simulators on the present tree, and
``scb_pins_stale_control`` passes on both trees.

============================================================================
4 Tests
============================================================================

4.1 Plane tests
---------------

The plane tests of the RTL run in ``tb_plane_top`` (section 1.4) and are
registered in ``dv/plane/top/tests.list``. Every one of them brings the plane
up by the software sequence of section 1.4, runs under all agent and
reference-model checks, and ends with the sweep, the flush and the reference
model's drain check. Unless noted, the links have one cycle of latency, the
memory 80 cycles, and the tag arrays 4,096 lines. The tests are listed
below. Their results are in section 3.3.

.. list-table:: Plane tests on the RTL
   :header-rows: 1
   :widths: 22 42 36

   * - Test
     - Stimulus
     - Checks
   * - ``scb_remote_read``
     - One load at socket 1 of a line homed at socket 0
     - Data, one token at socket 1 and seven at home, latency printed
   * - ``scb_link_up``
     - Register reads after reset, a cluster request at every socket before
       the join, link-up and join, one remote read
     - Reset values, ``MRSP_ERROR`` and an ``ERR0`` record with code 0x12
       and the line address, ``irq_o`` low, ``LINK_STATUS`` and
       ``LINK_CTL`` after the join
   * - ``scb_remote_write``
     - Store at socket 2 of a line homed at 5, then loads and stores at the
       home and a third socket
     - Every load the latest store, token checks
   * - ``scb_local_hit``
     - After a store at socket 2, loads and a store by other clusters of
       that socket
     - Socket 2 broadcasts exactly one request and keeps all eight tokens
   * - ``scb_writeback``
     - A dirty write-back, a clean evict, two shared copies leaving one after
       the other, and a responsible copy leaving before a shared one
     - Every token back at the home socket after the last copy leaves
   * - ``scb_home_snoop``
     - Home cluster loads and stores of a line written by socket 3, and of a
       line whose tokens are all at home
     - Shared and unique home snoop answers seen, latest store
   * - ``scb_engine_vs_home``
     - DR-07: a remote store of a dirty home line meets a home cluster load
       at offsets of 0 to 20 cycles, on 16 lines at once, each with
       clusters of its own
     - No hang, latest store everywhere
   * - ``scb_writeback_crossing``
     - DR-08 and R2-1: a remote dirty write-back meets a home cluster load
       and store at offsets of 0 to 12 cycles, on 16 lines, eight at a
       time, each with clusters of its own
     - As above, memory ends with the newer value
   * - ``scb_failed_snoop_owner``
     - Eight clusters of socket 3 each write a line homed at 0, so socket 3
       holds it dirty with every token. Sockets 4 to 6 then read (even
       lines) or write (odd lines) them, and each writer at socket 3 writes
       its line back 0 to 6 cycles after the request reaches socket 3's
       pins (lines 0 to 3) or in the cycle its bridge's snoop of the cluster
       leaves (lines 4 to 7), so the snoop finds the copy leaving and
       returns no data. A third socket then reads each line.
     - A snoop answered without data while its cluster's write-back is
       open, every read and write completed, latest store, token
       conservation and the drain check
   * - ``scb_flag_spin``
     - DR-10: socket 4 writes a flag homed at 6 while six sockets spin on it
     - As above, an escalation and a persistent read
       (``cp_persistent_read``), the longest wait printed
   * - ``scb_small``
     - 4 clusters a socket with 10 operations each, 32 lines, 30% stores,
       caches of 8 lines
     - All reference-model and agent checks, a request of every socket
       completed through its bridge, drain
   * - ``scb_backpressure``
     - As ``scb_small`` with credit returns on every bridge transmit channel
       held back 60% of cycles and a slower mesh
     - As above, mesh credit checks, credit returns held back during the
       traffic
   * - ``scb_reset``
     - Traffic, then a reset of the whole plane at a random cycle; an APB
       read on every socket in the first cycle after reset; a fresh
       reference model and agents, link-up and traffic again
     - Traffic still running at the reset, outputs low in reset, the
       access without a wait state, 15 credits on every mesh receive
       channel, no check failure after the reset
   * - ``scb_random_init``
     - As ``scb_small`` on further seeds, from random register contents
       (every run of the simulator starts so)
     - As ``scb_small``
   * - ``scb_large``
     - 1,024 lines, 8 clusters a socket, caches of 32 lines. The
       full-size arrays are run by the single-instance ``scb_smoke``,
       because a simulator build of eight full-size bridges needs more
       memory and time than a test run allows
     - As ``scb_small``
   * - ``scb_latency``
     - Four remote reads one at a time, 40-cycle hops, run by
       ``make test TESTS=^scb_latency$``
     - Prints the cycles of each of the four bridge traversals of a read,
       pin to pin, against the target of 24
   * - ``scb_throughput``
     - 12 loads outstanding per cluster, each of a remote line that the
       socket holds no token of, kept until the token cache evicts it, so
       every fill evicts once the caches reach the way limit. 40-cycle
       hops, run by ``make test TESTS=^scb_throughput$``
     - Completed remote reads per cycle at the slowest instance against
       0.45, every request sent again given one cause, and the occupancy
       report below

The throughput tests report, over their window, the occupancy of the
resources of the throughput budget and the cause of every request sent
again. The reference model's listener follows each socket's attempt on a
line from its first broadcast until a cluster or the local home is
answered, or the request turns persistent. It keeps every cause flagged
while the attempt is open, and when the broadcast leaves the requester's
pins again it adds what the pins and the model show at that moment. The
retry takes the first cause of the table below that applies, in the order
given. An escalation is given a cause in the same way when its ``OP_PACT``
leaves the requester.

.. list-table:: Causes of a request sent again
   :header-rows: 1
   :widths: 30 70

   * - Cause
     - Condition
   * - Answer on its way
     - Tokens of the line travel to the requester on ``CLS_RSP`` as the
       broadcast leaves again, so the answer came later than
       ``REQ_TIMEOUT``
   * - Full home filter set
     - The home filter's intake answers an acquire of the line with
       ``TRS_SET_FULL`` or ``TRS_SET_BUSY`` while the attempt is open
       (bridge probe)
   * - Persistent request
     - A persistent request of any socket, a recall included, is active
       for the line while the attempt is open
   * - Race with another requester
     - Another socket broadcasts a transient request for the line while
       the attempt is open
   * - Tokens on their way home
     - Tokens of the line travel to the home on ``CLS_WB`` while the
       attempt is open
   * - Busy agent at a holder
     - The request reaches a socket that holds tokens of the line while
       its token cache evicts the line, or, at the home, while the local
       home snoops the bridge, the request engine reads the line or a
       write-back of it is unacknowledged
   * - Read through the home open
     - The home's request engine has a read of the line open at the local
       home, or holds its data and has not sent the tokens
   * - Request not at every socket
     - Fewer copies of the attempt's broadcasts have reached the other
       sockets than seven for each broadcast sent
   * - No holder answered
     - Every other socket received the broadcasts and no tokens reached the
       requester since the last one. A holder ignores a transient request
       when no unreserved request-engine entry is free, and a request can
       also wait in the engine's intake past the timeout.
   * - Unclassified
     - Tokens reached the requester since the last broadcast and the
       request was still sent again, or the retry event had no broadcast
       at the pins

The tracker's retry event (``retry_o``) is probed, and each broadcast sent
again is paired with the oldest unpaired event of its socket. An event
that is still unpaired 600 cycles later is taken to have no broadcast and
is counted as unclassified. Note that a broadcast can take several hundred
cycles from the event to the pins under load, so a late one shifts the
pairing of its socket. The window of each socket runs between the cycles
up to which its two ``CNT_RETRIES`` readings count. The test fails unless
the causes of the events in it add up to the register's difference, and it
also fails on an event without a broadcast or a broadcast sent again
without an event. ``+retry_trace`` prints every attempt, retry event,
broadcast sent again with its causes, and escalation.

The Verilator run of ``scb_throughput`` (seed 1, ``make test
TESTS=^scb_throughput$``) at 89fbeca gave the causes below for the 181
requests that ``CNT_RETRIES`` counted in its window. No request was sent
again in ``scb_throughput_evict``.

===============================  ========  ===========
Cause                            Retries   Escalations
===============================  ========  ===========
Answer on its way                28        8
Full home filter set             9         0
Tokens on their way home         1         0
Read through the home open       33        2
Request not at every socket      101       3
No holder answered               3         0
Unclassified                     6         0
===============================  ========  ===========

Five of the unclassified retries had already received their tokens when
the broadcast left again, and their clusters got the data within 20
cycles after it. One retry event had no broadcast at the pins. The other
causes counted none.

The report also gives the home filter set occupancy from the
model (lines homed at the socket with tokens away, per set), the intake's
set-full answers from a probe, recalls per cycle, the ``pslot`` of the
home's activations for its own lines, and the time from an eviction's first
``MSNP_CLEAN_INV`` to its tokens leaving, per socket, and the persistent
table's re-sends (``resend_fire``, probe). Forwarding entries waiting on
full sets, the time from an eviction's post to its tokens leaving, and the
polls of the request engine and the tracker's home path are printed as not
measured, because no signal of this tree gives them.

The persistent-request tests below make requests escalate from outside the
bridge: a short ``REQ_TIMEOUT`` written over APB at the requesting sockets,
a cluster that holds back its snoop answers, a slow link, or several sockets
writing one line. Each checks that its scenario was reached, by the
escalations it needs and by a cover point of the reference model, and ends
with the drain check. ``scb_contention`` and ``scb_escalation`` measure the
two figures of section I5.5 that the README lists.

.. list-table:: Persistent-request tests on the RTL
   :header-rows: 1
   :widths: 22 42 36

   * - Test
     - Stimulus
     - Checks
   * - ``scb_persist_inflight``
     - Loads and stores at sockets 7, 3, 5 and 6 of lines homed at socket 0,
       40-cycle hops, ``REQ_TIMEOUT`` of 120 at the requesters
     - An escalation, and tokens that reach a socket while its own
       persistent request for the line is valid (``cp_tokens_to_persistent``)
   * - ``scb_persist_two_sockets``
     - Sockets 2 and 3 write a line homed at 6 together, and a second
       writer at socket 3 follows 10 cycles later, ``REQ_TIMEOUT`` of 60
     - A persistent write from both sockets, two valid entries for the line
       in one table, the second writer served
   * - ``scb_persist_late_tokens``
     - Socket 3 reads a line that socket 2 has written, with the link from
       2 to 3 at 60 cycles and ``REQ_TIMEOUT`` of 40 at socket 3
     - Tokens that reach socket 3 with no request open for the line
       (``cp_late_response``), all of them home at the end
   * - ``scb_persist_read_write``
     - Socket 5 reads and socket 6 writes a line that socket 4 holds dirty,
       while socket 4's cluster holds back snoop answers for 400 cycles
     - A persistent read from 5 and a persistent write from 6, latest store
   * - ``scb_persist_deact_queued``
     - Eight writers each at sockets 2 and 3 join one line 25 cycles apart,
       ``REQ_TIMEOUT`` of 60
     - An escalation, a request still queued when its socket deactivates
       (``cp_queued_at_deact``), every writer served once
   * - ``scb_persist_dr09``
     - DR-09: sockets 2 and 5 write a line homed at 5 that socket 3 holds,
       while socket 3's cluster holds back snoop answers for 500 cycles
     - A persistent write from both sockets, a retried home snoop at socket
       5, both stores
   * - ``scb_persist_deferral``
     - Sockets 6 and 1 read a line homed at 3, then both write it,
       ``REQ_TIMEOUT`` of 200
     - Section I6, first row: a persistent write from both sockets, the
       first while tokens are split between them
       (``cp_split_at_escalation``)
   * - ``scb_contention``
     - 16 writers at every socket, four on each of four lines homed at
       sockets 1, 3, 5 and 7, two stores each, 40-cycle hops
     - Prints the longest wait against the target of at most 8,000 cycles
       and fails above it
   * - ``scb_contention_early``
     - As ``scb_contention``, with the link-up and join run beside the mesh
       credit check (``+early_traffic``), so that the traffic starts 19
       cycles sooner after reset
     - As ``scb_contention``, and the mesh credit check
   * - ``scb_order``
     - As ``scb_contention`` with one store a writer, so that four clusters
       of every socket contend for each line
     - As ``scb_contention``, and the arrival order of each line's requests
       at every bridge (``+check_order``)
   * - ``scb_escalation``
     - 4 clusters a socket, 10 operations each on 224 remote lines, 30%
       stores, 40-cycle hops
     - Prints the share of requests that escalate against the target of
       under 1% and fails at or above it

The eviction and recall tests below fill one set of a token cache or home
filter. At the 4,096-line size the token cache bank is line address bits
[2:0] XOR [10:8] and the set bits [7:3], and the home filter bank is bits
[1:0] XOR [9:8] and the set bits [7:2]. The tests keep the low eleven bits
of a line fixed and vary bits 27:12. After the drain, the local home's
memory must hold the latest store of every line of the test.

Each test runs its operations in the phases of section 1.4, and a phase
starts once every operation of the phase before has completed and the
plane has settled. Within a phase the operations start a fixed number of
cycles apart. A fill that meets a full home filter set is ignored and sent
again at its requester's timeout, so every recall test but
``scb_hf_recall`` sets ``REQ_TIMEOUT`` to 250 cycles at every socket.
``scb_hf_recall`` keeps the default of 1,000 cycles, so that the path of
a fill that waits out full timeouts is run. The checks of each test wait
until the plane has settled.

.. list-table:: Eviction and recall tests on the RTL
   :header-rows: 1
   :widths: 22 42 36

   * - Test
     - Stimulus
     - Checks
   * - ``scb_tc_evict_ways1``, ``_ways8``, ``_ways16``
     - ``TC_WAY_LIMIT`` of socket 2 set to 1, 8 or 16 (writes of 0 and 31
       must read back 1 and 16). Socket 2 fills the limit plus 4 lines of
       homes 4 to 7 in one set, one every 40 cycles (120 with one way),
       every other line written. Once the evictions have ended, four
       clusters of socket 6 read them all, and socket 2 then reads the
       first again. With one way, the first line's holder answers snoops
       500 cycles late while another cluster fills the set and a third
       fills a line of the next set, and the other fills wait for that
       eviction to end.
     - Socket 2 ends with tokens of at most the limit of lines of the set,
       and at least 4 evictions are seen, one with the owner token. With one
       way the fill behind the slow victim completes before the victim
       answers and the fill of the other set within 1,000 cycles.
       Every load the latest store.
   * - ``scb_tc_evict_persist``
     - Socket 2 (one way) writes line A, whose holder answers snoops 500
       cycles late, then fills line B of the same set. 50 cycles later
       socket 4 (``REQ_TIMEOUT`` of 60) writes A and escalates.
     - Socket 4 sends a persistent write. Every token packet of A that
       socket 2 sends more than ``table_lag`` cycles after it goes to socket
       4 on ``CLS_RSP``. Socket 4 stores.
   * - ``scb_hf_recall``
     - 16 lines of home 0 in one home filter set held at remote sockets,
       one every 20 cycles, every fourth written, then 4 more lines, then
       home reads of the 16 on eight clusters and writes of 4 of them by
       four clusters of socket 5
     - At least 4 recalls, dirty data returned in a recall
       (``cp_recall_dirty``), ``CNT_RECALLS`` equal to the recalls seen
   * - ``scb_hf_recall_full``
     - 16 lines held, then 16 new lines of the set requested in one cycle,
       while 4 other sockets write 4 of the victims
     - At least 16 recalls, no request waits over the bound
   * - ``scb_hf_recall_persist``
     - Home 7, default ``REQ_TIMEOUT``. Sockets 0 to 6 store the 16 lines
       of one home filter set, which fills it. Their holders then answer
       snoops only after two timeouts and 500 cycles, while a second
       socket writes each line (at most three lines a socket), so all 16
       writes escalate. Each writer holds its ``MRSP_COMP_ACK``, which
       keeps its persistent write active. Socket 3 then reads a 17th line
       of the set. The writers are released 400 cycles after the first
       recall starts.
     - Every line is under its writer's active write at the home when the
       17th read is sent, so every legal victim is. A recall of a line of
       the set starts within 1,500 cycles (``cp_recall_under_persistent``).
       While the writes stay active every writer keeps all eight tokens and
       no recall ends. Every recall ends after its writer's ``OP_PDEACT``
       with all eight tokens and the owner token home. The 17th read and
       all 16 writes complete
   * - ``scb_hf_recall_race``
     - 16 lines held. Readers at other sockets then load and drop every
       one of them, from the end of the parking until 8 new lines,
       requested 200 cycles later, are filled.
     - At least 8 recalls, and a recall meets a transient request of its
       line (``cp_recall_transient_race``)
   * - ``scb_hf_recall_writeback``
     - 16 lines written at remote sockets. 16 new lines are then
       requested, and each holder writes its line back in the cycle the
       line's recall leaves the home. The local home of socket 0 takes 800
       cycles a write.
     - A recall meets an open write of its line or a writeback of it
       (``cp_recall_writeback``)
   * - ``scb_wb_sink``
     - Sockets 1 to 7 each write 4 lines of home 0. Socket 0's mesh then
       returns no request credit and its local home serves nothing, while
       all 28 lines are written back and sockets 2 and 4 read lines of
       homes 1 and 3 whose answers pass through socket 0. The stall ends
       once the writebacks have arrived and both reads are done, and
       after 2,500 cycles at most.
     - All 28 writebacks reach socket 0 and both crossing reads complete
       during the stall, memory holds every store at the end

``scb_reset`` also requires the first APB access after each reset to
complete without a wait state, and sends a ``MSNP_HOME_UNIQUE`` of a local
line at every socket on the first snoop credit after each reset. It must be
answered with ``MRSP_SNP_RESP`` in ``MST_UC`` once the arrays are cleared.
The local home model has a write latency (default 4 cycles from
``MDAT_WRITE_DATA`` to ``MRSP_WRITE_ACK``) and a stall that leaves every
queued request unserved.

The scenarios of ``plane_hot_line`` and ``plane_false_sharing`` of the first
plan run on the ideal bridge under the names of section 3.1.

The tests above were run with seed 1 in the four-state simulator on working
trees of this revision that held the eviction and recall RTL. The results
are listed below.

==============================  ======  ======================================
Test                            Result  Finding
==============================  ======  ======================================
``scb_tc_evict_ways1``          Pass    5 evictions at socket 2, the other
                                        set filled in 191 cycles, the fill
                                        behind the slow victim done at cycle
                                        2,122 (before background evictions)
``scb_tc_evict_ways8``          Pass    5 evictions, 8 lines held
``scb_tc_evict_ways16``         Pass    5 evictions, 16 lines held
``scb_tc_evict_persist``        Pass    3,415 cycles, with the tracker's
                                        ``CLS_RSP`` output
``scb_hf_recall``               Pass    10 recalls by socket 0 for 4 new lines
``scb_hf_recall_full``          Pass    16 recalls for 16 new lines
``scb_hf_recall_persist``       Pass
``scb_hf_recall_race``          Pass    21 recalls, cycle 13,247, longest
                                        wait 2,445
``scb_hf_recall_writeback``     Pass    22 recalls, cycle 12,803, longest
                                        wait 2,973
``scb_wb_sink``                 Pass    28 of 28 writebacks arrive during the
                                        stall, the crossing reads end at
                                        cycles 770 and 795
==============================  ======  ======================================

``scb_hf_recall_race`` first failed on its cover point only, and
``scb_hf_recall_writeback`` first failed on its cover point
``cp_recall_writeback``. In its later form each holder writes its line back
in the cycle the recall's ``OP_PACT`` leaves the home, and seed 1 then failed
at cycle 10,175 because the read of socket 5 waited 8,045 cycles. The home
path held the recall slot until the local home acknowledged the recalled
line's dirty data, 1,500 cycles in this test, so 16 recalls ran one after
another. A recall now hands the slot on once every token is home (commit
5eab9f3), and both tests pass with their cover points hit. In the
first form the writebacks bring every token of their lines home before the
set is full, so those ways free themselves and no recall is needed. A writeback meets a recall only when another socket
still holds tokens of the line as the recall starts. A victim whose dirty
writeback is still in the home sink is not recalled at all, so that case
cannot count the point. Before commit bac0edf, ``scb_tc_evict_persist``
failed because the eviction sent the tokens home on ``CLS_WB`` under
another socket's persistent write, and before commit f26f024 the recall
tests stopped on the engine's assertion ``a_acquire_line``, which did not
accept the victim's line in a ``TRS_SET_FULL`` answer. ``scb_small`` (seeds
1 and 2), ``scb_large``, ``scb_persist_dr09``, ``scb_persist_read_write``
and ``scb_persist_two_sockets`` passed on trees of this revision as well. No
clean-clone run of these tests is recorded.

The tests were later shortened to save processor time in CI. Their groups
used to start at fixed cycles, such as the reads of socket 6 at cycle 8,000
in ``scb_tc_evict_*``, long after the fills had ended. The stalls were cut
as well. The slow victim of the token cache tests now answers after 500
cycles (1,500 before), the stalled cluster of ``scb_hf_recall_persist``
after 1,200 (3,000), and the local home of ``scb_hf_recall_writeback``
takes 800 cycles a write (1,500). At 800 cycles, recalls that waited for
each other's home writes, as before commit 5eab9f3, would still run one
after another and keep the last of the 16 new lines waiting past the bound
of 8,000 cycles. ``scb_wb_sink`` ends its stall once every writeback and both
crossing reads have arrived, and ``scb_hf_recall_race`` stops its readers
once the new lines are filled. Every check and expected cover point is
kept.

``scb_hf_recall_persist`` once reached ``cp_recall_under_persistent`` only
through the timing of a stalled cluster, because a full turn of the set
did not force a line under a persistent request out. The specification
does not say which line of a full home filter set the home names as its
victim. The test now holds a persistent write open on every line of the
set before the set is found full, so every victim that may be named is
under another socket's active request. Each writer holds its completion
acknowledge, which keeps its request active by section 5.3 of the
specification. Home 7 is used, so every writer's entry outranks the recall
entry. With seed 1 in the four-state simulator the 17th read was sent at
cycle 3,390, the recall of the line written by socket 0 started at cycle
3,457 and ended after the release, and the test passed in 4,812 cycles.
The Verilator build of the plane did not finish on the loaded machine, so
this form of the test has not been run in Verilator.

Two recall tests request fewer new lines in the four-state simulator,
because the later recalls of a run repeat the paths of the first ones.
``scb_hf_recall_race`` hits its race point with four new lines as well.
The runs of the two simulators differ as listed below. The final
read-back runs in Verilator only, as in every plane test (section 1.6).

==========================  ======================  ======================
Test                        Four-state              Verilator
==========================  ======================  ======================
``scb_hf_recall_full``      8 new lines             16 new lines
``scb_hf_recall_race``      4 new lines             8 new lines
Other tests of the table    Same operations         Same operations
==========================  ======================  ======================

The test cycles and processor seconds of seed 1 are listed below, before
the change from the clean-clone CI run and after it from ``make test
SIMS=verilator JOBS=2 TESTS='^scb_(tc_evict|hf_recall|wb_sink)'`` and the
same target with ``SIMS=fourstate``, on the tree of this change. The later
runs shared the eight cores with other work at a load of 9 to 20, and
their four-state figures moved by up to three times between runs of the
same test, so the cycles are the steadier measure. Where one cycle count
is given it holds in both simulators. All 20 runs passed.

===========================  ==============  ==============  ==============  ==============
Test                         Test cycles     Test cycles     4-state s       Verilator s
                             before          after           before, after   before, after
                             (4-state, V)    (4-state, V)
===========================  ==============  ==============  ==============  ==============
``scb_tc_evict_ways1``       9,602           1,469           261, 87         147, 38
``scb_tc_evict_ways8``       10,143          1,501           283, 90         189, 33
``scb_tc_evict_ways16``      11,252          2,325           325, 99         195, 45
``scb_tc_evict_persist``     2,299           1,000           96, 47          46, 24
``scb_hf_recall``            5,765           1,960           127, 94         111, 39
``scb_hf_recall_full``       5,315           1,868, 2,674    182, 66         118, 50
``scb_hf_recall_persist``    6,772           2,712, 3,979    202, 75         125, 78
``scb_hf_recall_race``       6,433, 6,397    2,518, 3,523    223, 55         133, 50
``scb_hf_recall_writeback``  5,586           2,713           90, 27          129, 50
``scb_wb_sink``              3,318           583             100, 10         68, 15
All ten                                                      1,889, 649      1,262, 423
===========================  ==============  ==============  ==============  ==============

The Verilator drain of these tests still reads back every line, which
took 650 to 2,257 cycles after the change (233 to 308 in the four-state
simulator, which leaves it out). In the recall tests the read-back meets
the full home filter set again, so many of its reads wait for a recall.

In the four-state simulator every test hit every model cover point that
its run before the change hit. In Verilator a few points that a test hit
only in the final read-back were not hit again by that test:
``cp_persistent_two_active``, ``cp_persistent_marked``, ``cp_tc_evict``
and ``cp_tc_evict_owner`` in ``scb_hf_recall``,
``cp_persistent_two_active`` and ``cp_recall_transient_race`` in
``scb_hf_recall_full``, ``cp_home_retry`` and ``cp_recall_writeback`` in
``scb_hf_recall_persist``, ``cp_home_retry`` and ``cp_late_response`` in
``scb_hf_recall_writeback`` and ``cp_home_shared`` in ``scb_wb_sink``. The
read-back sends each line to a socket and cluster drawn from the random
stream, which the shorter tests leave at another point. The ten tests
together hit the same 34 points in Verilator and 33 in the four-state
simulator as before.

4.2 Design review tests
-----------------------

The tests of the first review are listed below.

.. list-table:: First review
   :header-rows: 1
   :widths: 8 22 50 20

   * - ID
     - Test
     - What it does and checks
     - State
   * - DR-01
     - ``scb_throughput``, ``plane_reserved_stress``
     - Packets per cycle on each link at the throughput target; requests
       on their reserved credits only, no deadlock
     - Not written
   * - DR-02
     - ``rxbuf_dual``
     - Two packet starts per flit for thousands of cycles, no lost credit
     - See 3.2
   * - DR-03
     - ``scb_throughput``
     - Recall rate and slot occupancy with token caches at the way limit
     - Not written
   * - DR-04
     - ``ptable_recall``, ``plane_recall_deadlock``
     - Escalations fill the slots of sockets 4 and 5 for lines homed at the
       other while both filter sets are full; both complete
     - Unit test, see 3.2; plane test not written
   * - DR-05
     - ``scb_contention``
     - Four writers a socket on four lines, longest wait under 8,000
     - Pass, 6,766 cycles
   * - DR-06
     - Full-size synthesis
     - Worst paths at 450 MHz
     - Outside this plan
   * - DR-07
     - ``scb_engine_vs_home``
     - A remote store of a dirty home line meets a home cluster load at
       offsets of 0 to 20 cycles (``plane_model_engine_vs_home``); no hang,
       latest store everywhere
     - Pass in the four-state simulator, see 3.3
   * - DR-08
     - ``scb_writeback_crossing``
     - A remote dirty write-back home meets a home cluster load and store at
       offsets of 0 to 12 cycles (``plane_model_writeback_crossing``);
       checked against the shadow memory
     - Pass in the four-state simulator, see 3.3
   * - DR-09
     - ``plane_two_writers_home``
     - Sockets 2 and 5 store a line homed at 5 in the same cycles, twenty
       times (``plane_model_two_writers_home``); every store completes
     - Written
   * - DR-10
     - ``scb_flag_spin``
     - Socket 4 writes a flag homed at 6 while six sockets spin on it
       (``plane_model_flag_spin``); escalations and load latency counted
     - Fails, see 3.3
   * - DR-11
     - ``errors_tc_double``, ``errors_hf_double``
     - Double-bit errors in a token-cache and a filter set; later requests
       of the set complete with poison
     - See 7.4
   * - DR-12
     - ``cxs_reset``, ``cxs_timeout``, ``link_plane_reset``
     - Neighbor reset in mid-traffic, link brought up again
     - See 3.2
   * - DR-13
     - ``cxs_link_enable`` and the port assertion
     - No credit granted while the synchronized REQ is low
     - See 3.2
   * - DR-14
     - ``cxs_race``, ``cxs_parity``
     - Activation with random synchronizer delay and parity on
     - See 3.2
   * - DR-15
     - ``rxbuf_parity``, ``link_plane_faults``
     - Parity fault takes the link down, link up again, traffic
     - See 3.2

4.3 Second review
-----------------

The cases of the second review are listed below, one line each.

.. list-table:: Second review
   :header-rows: 1
   :widths: 8 27 50 15

   * - ID
     - Test
     - What it does and checks
     - State
   * - R2-1
     - ``scb_writeback_crossing``
     - A pending write meets a newer home store; memory ends with the newer
       value
     - Pass in the four-state simulator, see 3.3
   * - R2-2
     - ``scb_engine_vs_home``
     - A cancelled entry holds dirty data; the data reaches memory before the
       retried snoop completes
     - Pass in the four-state simulator, see 3.3
   * - R2-3
     - ``rxbuf_stall``
     - Single starts with outputs stalled; no lost packet, the landing buffer
       drains
     - See 3.2
   * - R2-4
     - ``plane_owner_clean``
     - A clean owner token is granted ``MST_SO`` and evicted with its data
       (``cp_tokens_owner_clean`` and ``cp_grant_so`` on the ideal bridge)
     - Not written
   * - R2-5
     - ``plane_redirect_credit``
     - Full response and writeback queues across one link with a persistent
       write active; no hang
     - Not written
   * - R2-6
     - ``ptable_full_table``, ``plane_contention``
     - Four contended lines at one socket; waits under 8,000 cycles
     - Unit test, see 3.2

4.4 Protocol-model counterexamples
----------------------------------

Each counterexample in ``dv/tests/cases`` becomes one test, listed below.
The message-model cases need the link monitors to hold chosen packets, which
the plane link models will provide.

.. list-table:: Model counterexamples
   :header-rows: 1
   :widths: 35 50 15

   * - Case
     - Test and check
     - State
   * - ``model_cancel_discards_dirty``
     - ``plane_case_cancel_dirty``: the home load returns V1 after the retried
       snoop
     - Not written
   * - ``model_engine_read_behind_home_snoop``
     - ``plane_case_engine_read``: no deadlock, the socket 0 store completes
       before the socket 1 load
     - Not written
   * - ``model_home_tracker_dirty_data``
     - ``plane_case_tracker_dirty``: the forwarding read waits for the write,
       both loads return V2
     - Not written
   * - ``model_owner_token_without_data``
     - ``plane_case_owner_data``: owner token and line reach the home, no
       protocol error
     - Not written
   * - ``model_pipe_bypass_stale_hit``
     - ``tcache_pipe_cases``, ``hfilter_pipe_cases``
     - See 3.2
   * - ``model_pipe_corrected_writeback``
     - ``tcache_pipe_cases``, ``hfilter_pipe_cases``
     - See 3.2

============================================================================
5 Cover Points
============================================================================

Cover points come from two sources. The reference model counts the points
that are seen at the ports of the plane, samples them into the cover group
``plane_cover``, and prints one line a point at the end of every run of
``tb_plane_model`` and ``tb_plane_top`` (``COVER NAME COUNT TESTBENCH``).
The cover group is built by the four-state simulator only, because with a
covergroup declared Verilator 5.052 no longer finds ``std::mailbox``, which
the agents use. Points inside a unit are ``cover property`` statements,
bound into the RTL by a cover file in the unit's testbench folder
(``dv/unit/*/tsy_*_cover.sv``) or written in the RTL with ``TSY_COVER``.
Verilator counts their matches in the coverage file of each run.

``dv/cover_points.list`` names every point that the coverage summary checks
(section 1.7), with its source and the testbenches whose runs count. The
model's points count only in ``tb_plane_top``, because the ideal bridge of
``tb_plane_model`` is not the RTL. The model points are listed below with
their hits, and the number of runs that hit them, in the twelve plane runs
given at the end of this section.

==============================  ========================================  ======  ====
Cover point                     Covers                                      Hits  Runs
==============================  ========================================  ======  ====
``cp_tokens_owner_dirty``       Owner token with dirty data                   50    12
``cp_tokens_owner_clean``       Owner token with clean data (R2-4)           292    12
``cp_tokens_shared_data``       Non-owner token with data (rule 1)           727    12
``cp_tokens_without_data``      Tokens without data                          683    12
``cp_tokens_writeback``         Tokens on ``CLS_WB``                         756    12
``cp_tokens_last_token``        A socket sends its last token                857    12
``cp_grant_sc``                 Grant ``MST_SC``                             766    12
``cp_grant_so``                 Grant ``MST_SO``                              84     5
``cp_grant_uc``                 Grant ``MST_UC``                              43    12
``cp_grant_ud``                 Grant ``MST_UD``                              18     5
``cp_clean_unique_kept``        ``MRSP_COMP`` to a present copy                1     1
``cp_home_shared``              Home snoop answered ``MST_SC``                 6     2
``cp_home_unique``              Home snoop answered ``MST_UC``                66    12
``cp_home_data``                Home snoop answered with data                  5     4
``cp_home_retry``               Home snoop answered ``MRSP_RETRY``            35     4
``cp_request_gets``             ``OP_GETS`` broadcast                        897    12
``cp_request_getm``             ``OP_GETM`` broadcast                         56    12
``cp_store_remote``             Store to a remote line                        59    12
``cp_store_home``               Store to a local line                          2     1
``cp_persistent_active``        ``OP_PACT`` sent                             245    11
``cp_persistent_two_active``    Two persistent requests on one line           92     7
``cp_persistent_read``          ``OP_PACT`` of a read                        121    10
``cp_persistent_write``         ``OP_PACT`` of a write                       124    10
``cp_persistent_marked``        An entry marked at a deactivation              9     6
``cp_tokens_to_persistent``     Tokens reach an own active request           119    11
``cp_queued_at_deact``          Request queued at a deactivation               1     1
``cp_split_at_escalation``      Escalation with tokens split between two      96     6
                                remote sockets
``cp_pact_over_response``       ``OP_PACT`` sent while a response of the      21     7
                                line is in flight to the sender
``cp_late_response``            Tokens for a line with no tracker             70     7
``cp_tc_evict``                 Token cache eviction                           3     2
``cp_tc_evict_owner``           Eviction with the owner token                  1     1
``cp_recall``                   Home filter recall                           113     4
``cp_recall_dirty``             Dirty owner token home during its recall      24     4
``cp_recall_under_persistent``  Recall while another socket's entry for        1     1
                                the line is valid at the home
``cp_recall_transient_race``    Transient request of the line sent            11     2
                                during its recall, or a recall sent
                                while one is unanswered
``cp_recall_writeback``         Recall meets an open write or a               18     2
                                ``CLS_WB`` of its line
==============================  ========================================  ======  ====

The property points are listed below, with the unit testbench that holds
each, and their hits (cycles in which the property matched, summed over
the four channels for ``cp_credit_empty``) and runs in the Verilator unit
runs of section 1.7.

=============================  ======================================  ==================  ======  ====
Cover point                    Covers                                  Testbench             Hits  Runs
=============================  ======================================  ==================  ======  ====
``cp_deferred_request``        An engine entry deferred on an acquire  ``tb_req_engine``       13     4
                               answer that names a tracker
``cp_engine_cancel``           A home snoop cancels a live engine      ``tb_req_engine``        6     2
                               entry
``cp_write_pending_retry``     A bound home snoop answered with a      ``tb_trk_home``       2747    29
                               retry while the line's dirty data is
                               written to memory
``cp_persistent_marking``      A query finds a marked entry, so the    ``tb_ptable``        49779    19
                               querying slot waits to activate
``cp_ptable_two_on_line``      An activation of a line that another    ``tb_ptable``        17135    21
                               valid entry holds
``cp_tokens_no_tracker``       Remote tokens whose line has no         ``tb_arrival``         694    11
                               tracker entry, sent home
``cp_evict_to_persistent``     Eviction tokens sent to another         ``tb_req_tracker``       6     5
                               socket's persistent request
                               (``c_to_peer`` in the RTL)
``cp_activate_race``           A credit received in ACTIVATE, before   ``tb_cxs_link``        650    13
                               or with ``CXSACTIVEACK``
                               (``c_tx_credit_in_activate`` in the
                               RTL)
``cp_credit_empty_req``,       A transmit channel (request, response,  ``tb_mesh_if``      282645    12
``_rsp``, ``_dat``, ``_snp``   data, snoop) holding a flit with no
                               credit left
=============================  ======================================  ==================  ======  ====

The corner cases of the requirements are covered by the points below.

==============================================  ===============================
Corner case                                     Cover points
==============================================  ===============================
Tokens arriving for a line with no tracker      ``cp_late_response``,
                                                ``cp_tokens_no_tracker``
A persistent request activating while a         ``cp_pact_over_response``,
transient response is in flight                 ``cp_tokens_to_persistent``
Two persistent requests on one line             ``cp_persistent_two_active``,
                                                ``cp_ptable_two_on_line``
An eviction of a line under an active           ``cp_evict_to_persistent``,
persistent request                              ``cp_recall_under_persistent``
Credits racing CXSACTIVEACK during ACTIVATE     ``cp_activate_race``
==============================================  ===============================

The model points were counted on this revision in twelve runs of
``tb_plane_top`` in the four-state simulator, seed 1 each, made by
``tools/run_sim`` one at a time on the loaded machine:
``scb_persist_inflight``, ``scb_persist_late_tokens``,
``scb_persist_two_sockets``, ``scb_persist_deferral``,
``scb_persist_deact_queued``, ``scb_persist_read_write``,
``scb_tc_evict_persist``, ``scb_hf_recall``, ``scb_hf_recall_race``,
``scb_hf_recall_writeback``, ``scb_hf_recall_persist`` and
``scb_home_snoop``. All twelve passed and together hit every model point. A
run of ``scb_writeback`` reached the runner's 900 s limit after the
simulator reported an internal fault and started again, as described in the
README, and the other plane tests were not run for this count. The new point
``cp_pact_over_response`` was hit in seven runs, first in
``scb_persist_inflight``. The property points were counted in the Verilator
unit runs of section 1.7, and every one of them was hit.

============================================================================
6 Mutants
============================================================================

Mutants are deliberate faults placed in a copy of the RTL to show whether
the tests notice them. Each is one changed line. The runner copies ``rtl/``,
``dv/``, ``include/`` and ``tools/`` into a temporary folder, changes the
line there and runs the row's test on the copy, so the committed RTL never
holds a mutant. A mutant that its test does not catch shows a gap in that
test, unless the change cannot be observed at all.

6.1 Table
---------

The rows are kept in ``dv/mutants/mutants.tsv``, one mutant a line, with
the columns below.

================  ==========================================================
Column            Meaning
================  ==========================================================
``ID``            Row name, ``M01`` onward
``UNIT``          Unit of the changed file
``CLASS``         ``control`` (a condition, a reset value or a control
                  signal) or ``data``
``OPERATOR``      Fault operator (6.2)
``FILE``          Changed file
``LINE``          Line number at the draw
``TEST``          Registered test that catches the fault
``SIM``           Simulator of the run
``OLD``           Line before the change, without indentation
``NEW``           Line after the change
``NOTE``          Empty, ``equivalent: MODULE from FILELISTS`` or
                  ``waived: REASON``
================  ==========================================================

The runner finds a row's line by its old text, taking the match nearest the
recorded line number, so an edit elsewhere in the file does not lose it. A
row leaves the table only when its mutant does not build or its line is
gone. The draw then adds a new row in its place, and existing rows are never
drawn again.

6.2 Draw
--------

The table holds 30 rows. ``dv/mutants/draw.py`` counts the logic lines of
each unit, which are the lines of its non-package files that a fault
operator applies to, leaving out ports, declarations, loop headers and
assertions. Every unit gets a share of the 30 in proportion to its logic
lines, and at least one. Lines are drawn with ``shuf``, and half of the
rows are in control logic. The fault of a drawn line is picked with ``shuf``
from the operators below that apply to it. A data line only takes the data
operators, which are the last four and ``inc_dec``.

================  ==========================================================
Operator          Fault
================  ==========================================================
``invert_if``     An ``if`` condition inverted
``and_or``        ``&&`` and ``||`` swapped
``eq_ne``         ``==`` and ``!=`` swapped
``lt_le``         ``<`` and ``<=`` swapped, or ``>`` and ``>=``
``inc_dec``       ``+ 1`` and ``- 1`` swapped on a count
``reset_flip``    A reset value flipped (``'0`` and ``'1``, ``1'b0`` and
                  ``1'b1``)
``stuck_enable``  An enable, push, pop, load or ready stuck at one
``ternary_swap``  The two results of a ``? :`` swapped
``bit_and_or``    Bitwise ``&`` and ``|`` swapped
``xor_or``        ``^`` replaced by ``|``
``drop_not``      A ``!`` or ``~`` removed
================  ==========================================================

A unit's share and its count of control rows are fixed in
``dv/mutants/units.list`` in the draw after its own tests first pass, which
is when its test column names a test. Until then the unit is counted as
large as the mean landed unit. The shares are listed below. Every unit has
landed, so the table is complete.

===========================  ===========  =====  =======  ==========
Unit                         Logic lines  Share  Control  Rows
===========================  ===========  =====  =======  ==========
CXS port                     107          3      2        M01 to M03
Flit packer                  142          3      1        M04 to M06
Receive buffer               124          3      2        M07 to M09
Router                       53           2      1        M10, M11
Persistent table             60           2      1        M12, M13
Mesh interface               101          3      1        M14 to M16
Token cache and home filter  113          3      2        M17 to M19
Control                      67           2      1        M20, M21
Request tracker              425          5      2        M22 to M26
Token arrival                118          2      1        M27, M28
Request engine               128          2      1        M29, M30
===========================  ===========  =====  =======  ==========

6.3 Runs and verdicts
---------------------

``make mutants`` runs every named test once without a fault, then every
row, as many at once as there are cores (``JOBS``). A row runs its test
with the test's first seed in the four-state simulator, the faster one for
every test
named today. One seed of these unit tests took 1 to 11 s there in the first
run of the table, while the Verilator builds of the packer, CXS port and
control testbenches took 64 s or more of processor time each. A run
is limited to ten times the unmutated run (at least 120 s), and the twentieth
error ends it.

The verdicts are listed below. ``make mutants`` passes when every row is
killed, proved equivalent, waived or listed.

================  ==========================================================
Verdict           Meaning
================  ==========================================================
Killed            The testbench reported a failure of any kind, including
                  an assertion and its own cycle watchdog
Equivalent        The test passed, and a proof shows the changed module
                  equal to the committed one at its ports
Waived            The test passed, and the note gives the reason (at most
                  two rows)
Listed            The test passed, and the known-issues list names the row
                  as ``mutant.ID``
Failed            The test passed with none of the above, the copy did not
                  build, the time limit ended the run, the line is gone, or
                  the test fails without the fault
================  ==========================================================

The equivalence proof is run again by every ``make mutants``. Yosys reads
the module with and without the fault, maps memories to logic, makes
asynchronous resets synchronous and builds a miter of the two at the
module's own ports, in which every register starts at zero and the reset is
a free input. ABC proves the miter's output never set by property-directed
reachability (``pdr``), an unbounded proof over every input sequence,
resets included. Only a proved property passes. A failed step, a
counterexample or the limit of 600 s fails the row. On a fault of the same
module that is not equivalent (``answer_q`` of ``tsy_trk_home_entry`` reset
to 1), ``pdr`` gave a counterexample in frame 2 within 0.2 s. The earlier
proof, which compared the two modules in one partition, had not ended on
M22 within 30 minutes.

6.4 Results today
-----------------

The whole table was run with ``make mutants`` and ``JOBS=4`` on the shared
machine under load. All 30 rows passed in 467 s of wall-clock time and 220 s
of processor time, against about 30 minutes before the miter proof, with
M02 still waived. A later run of rows M02, M20 and M22 alone proved all
three equivalent in 136 s of processor time (32 s, about 45 s and 43 s for
the proofs). The verdicts are listed below. Every killed row failed its test with the
first seed.

=====  ================  ================  ===============  =====================
Row    Unit              Operator          Test             Verdict
=====  ================  ================  ===============  =====================
M01    CXS port          ``reset_flip``    cxs_traffic      Killed
M02    CXS port          ``reset_flip``    cxs_traffic      Equivalent
M03    CXS port          ``drop_not``      cxs_traffic      Killed
M04    Flit packer       ``eq_ne``         packer_random    Killed
M05    Flit packer       ``ternary_swap``  packer_random    Killed
M06    Flit packer       ``ternary_swap``  packer_random    Killed
M07    Receive buffer    ``reset_flip``    rxbuf_reset      Killed
M08    Receive buffer    ``eq_ne``         rxbuf_parity     Killed
M09    Receive buffer    ``ternary_swap``  rxbuf_dual       Killed
M10    Router            ``reset_flip``    router           Waived, reset value
                                                            never read
M11    Router            ``xor_or``        router           Killed
M12    Persistent table  ``invert_if``     ptable_random    Killed
M13    Persistent table  ``ternary_swap``  ptable_random    Waived, value never
                                                            read
M14    Mesh interface    ``invert_if``     mesh_random      Killed
M15    Mesh interface    ``drop_not``      mesh_random      Killed
M16    Mesh interface    ``bit_and_or``    mesh_random      Killed
M17    Token cache       ``invert_if``     tcache_random    Killed (assertion)
M18    Token cache       ``eq_ne``         tcache_random    Killed
M19    Token cache       ``ternary_swap``  tcache_random    Killed
M20    Control           ``reset_flip``    ctrl_regs        Equivalent
M21    Control           ``bit_and_or``    ctrl_regs        Killed
M22    Request tracker   ``reset_flip``    trk_home_random  Equivalent
M23    Request tracker   ``invert_if``     tracker_all      Killed
M24    Request tracker   ``bit_and_or``    tracker_all      Killed
M25    Request tracker   ``ternary_swap``  tracker_all      Killed
M26    Request tracker   ``ternary_swap``  trk_home_random  Killed
M27    Token arrival     ``invert_if``     arrival_random   Killed
M28    Token arrival     ``ternary_swap``  arrival_random   Killed
M29    Request engine    ``and_or``        engine_random    Killed
M30    Request engine    ``ternary_swap``  engine_table     Killed
=====  ================  ================  ===============  =====================

M07 and M08 escape the unit's random test and are caught by the reset and
parity tests named in the table, and M30 escapes the engine's random test
and is caught by its table test. M02, M10, M20 and M22 flip the reset value
of a register that is written before it is read, so no test can see them.
M02, M20 and M22 are proved equivalent. The proof of M10 does not end
within 600 s, so it is waived. M13 swaps the write flag that stage 1 loads
for a deactivate or re-send. Since ``OP_PDEACT`` sends ``pwrite`` zero,
nothing reads that flag, so M13 survives every persistent table test. Its
proof from reset did not end within 600 s either, so it is waived, and no
waiver is left.

============================================================================
7 Error Paths
============================================================================

The error paths of section I9 are tested at the top level in
``tb_plane_errors`` (``dv/plane/errors/``). Three ``tsy_scb`` instances
stand for sockets 0, 1 and 3 with 4,096-line token caches and home filters.
Sockets 0 and 1 are joined on port 0 and sockets 1 and 3 on port 1, each link
through two link models of one cycle (``dv/link/plane/link_model.sv``). The
five other ports end in an absent peer (``absent_peer.sv``), which plays a
socket that holds no tokens and never requests. It answers the activation
handshake, grants CXS credits, sends ``OP_LC_UP`` with the initial credits of
section I3.6, takes every packet, and returns its class credits in
``OP_LC_CREDIT``. The mesh agents and the reference model of section 1 are
reused, and the link packets of every port feed the model at the sender's
pins and, on the two real links, at the receiver's pins.

7.1 Traffic and the probe
-------------------------

Clusters 0 to 3 of every socket run random loads and stores on lines of
their own, so no two requesters meet on a line, and flush their caches at
the end. Each runs 2 operations a phase in Verilator and 1 in the
four-state simulator (section 1.6). The home models read memory in 10
cycles, where the plane tests take 80, because every background operation
and probe read waits on that latency and no check of these tests depends on
it. The lines fall into the three groups below. Lines in the token cache or
home filter set of the probe lines are left out.

=============  ========================================================
Group          Lines
=============  ========================================================
Port 0         Socket 0 on lines homed at 1, socket 1 on lines homed at 0
Port 1         Socket 1 on lines homed at 3, socket 3 on lines homed at 1
Local          Each socket on lines of its own home
=============  ========================================================

Cluster 15 is the probe. It has no agent, so the test sends its requests and
reads its answers, including answers that the cluster model would reject.
Every test runs in three phases. A phase ends once the background traffic
has completed, no token is in flight or held without a copy, and no link
has carried a flit for 8 cycles, and a phase that has not settled within
3,000 cycles fails the test. The first phase waits for 40 quiet cycles
instead, longer than the 32 cycles of ``LINK_CFG.CRD_IDLE`` after which a
port returns owed credits in a packet of their own. Otherwise the probe's
first packet can carry those credits, and the link model plants ENDERROR
only on a packet that returns none. Traffic on all groups comes first. The
fault follows while the background runs on the port 1 and local groups
only, so port 0 carries nothing but the probe while
a link fault is armed. The tests without a link fault keep all groups in
this phase, except that only the port 0 and local groups of sockets 0 and 1
run before socket 3 joins in ``errors_not_joined``. All groups run again after the fault, except that a lost link
leaves port 1 and the local groups. The reference model's drain check ends
the test.

7.2 Records and interrupt
-------------------------

Every test enables ``IRQ_ENABLE.ERR0`` on the socket that records the
error, and the interrupt of every other socket must stay low throughout.
After the fault the record's status is read over APB until ``VALID`` is
set, at most 20 times, and the record is then checked as follows:
``VALID``, ``CODE`` and ``FATAL`` of the class in section I9, ``COUNT`` of
one per injected fault with ``OVERFLOW`` set only for a second one,
``ERR0_INFO`` with the port of a link error, the way, set and bank of a tag
array error, or zero, and the line address. Then ``irq_o`` and
``IRQ_STATUS.ERR0`` must be set, a write of one to ``VALID`` and
``OVERFLOW`` must clear both and lower ``irq_o``, and a write of zero to
``ERR0_COUNT`` must read back. At the end no socket may hold a record in
``ERR1`` or a further record in ``ERR0``. The sender of a lost link is
exempt, because its ``DEACTIVATE`` may time out (code 0x07). Where a test
checks that a record stays clear or that a count does not rise, it waits 20
cycles before the read.

Link error records carry no line address, so their ``ERR0_ADDR`` must read
zero. The tag array location of a line follows section 3.1 at the reduced
size: the bank is the low line address bits XOR the low tag bits, and the
set the next five bits in the token cache (32 sets a bank) and six in the
home filter (64 sets a bank).

7.3 Tests
---------

The tests are listed below. Link faults are planted by the link model on the
named direction of port 0, and double-bit errors by flipping two bits of way
0 of the line's set in the RAM wrapper. Inside ``tsy_scb`` its path is
``u_tcache.u_array.g_bank[b].u_bank.g_way[0].u_ram.memory_q``, and the same
under ``u_hfilter`` for the home filter.

.. list-table:: Error path tests
   :header-rows: 1
   :widths: 20 40 40

   * - Test
     - Fault and probe
     - Checks
   * - ``errors_cntl_parity``
     - A CXSCNTL bit flipped in the flit of a probe read from socket 0 to
       socket 1, with socket 0's ``REQ_TIMEOUT`` beyond the test
     - Socket 1 records 0x01 on port 0, ``LINK_ACK`` clear and
       ``LINK_DOWN`` set. Socket 0 records 0x06 on port 0 with its
       interrupt disabled, so ``IRQ_STATUS`` reads zero. Port 1 traffic goes
       on.
   * - ``errors_hdr_parity``
     - A header bit of the same read flipped
     - As above with code 0x03
   * - ``errors_data_parity``
     - A line bit of the answer from socket 1 to socket 0 flipped
     - Socket 0 records 0x04 (deferred) on port 0, and the probe gets
       ``MDAT_COMP_DATA`` with ``poison``. The probe evicts it, reads the
       line again after the fault and must get clean data.
   * - ``errors_end_error``
     - ENDERROR on the probe read from socket 0 to socket 1, with a
       ``REQ_TIMEOUT`` of 300
     - Socket 1 records 0x05 on port 0, the read completes with the
       latest data after its timeout, and ``CNT_RETRIES`` of socket 0 rises.
       Port 0 traffic goes on after the fault.
   * - ``errors_tc_double``
     - Double-bit error in socket 0's token cache set of a line homed at
       socket 1, then probe reads of two lines of that set
     - Record 0x0C with way, set, bank and the first line, a count of one,
       and both reads answered with ``MDAT_COMP_DATA`` and ``poison``
   * - ``errors_hf_double``
     - Double-bit error in socket 1's home filter set of a local line, then
       home snoops of two lines of that set
     - Record 0x0D as above, and both snoops answered with
       ``MDAT_SNP_RESP_DATA`` in ``MST_SC`` with ``poison``
   * - ``errors_bad_request``
     - A probe read of a local line and a line write from a cluster
     - Both answered with ``MRSP_ERROR``. Record 0x11 with the first line,
       ``INFO`` zero, a count of two and ``OVERFLOW``.
   * - ``errors_not_joined``
     - Socket 3 linked but not joined, a probe read and an evict from it,
       then the join
     - As above with code 0x12. Socket 3 then takes part in the traffic
       after the fault.

The further tests below cover the remaining codes, the counters, recalls
and quiesce. Stored-word errors are planted by flipping bits in the receive
buffer RAMs of ``u_link_agent.g_port[d].u_rx_buffer``.

.. list-table:: Further error path tests
   :header-rows: 1
   :widths: 20 40 40

   * - Test
     - Fault and probe
     - Checks
   * - ``errors_ctrl_parity``
     - The CRDGNT check bit of socket 0 port 0 wrong for one cycle, then the
       ACTIVEREQ check bit for one and for two cycles
     - Record 0x02 with ``FATAL``, the port and a count of one, the port
       keeps running, one cycle of ACTIVEREQ disagreement records nothing,
       interrupt
   * - ``errors_sequence``
     - The absent peer of socket 3 port 0 drops CXSACTIVEACK in RUN
     - Record 0x06, ``TX_STATE`` STOP with ``LINK_DOWN``, interrupt,
       recovery by the link-up sequence of section I8.5, traffic after
   * - ``errors_deact_timeout``
     - The absent peer of socket 3 port 0 drops CXSACTIVEREQ and keeps its
       credits, ``DEACT_TIMEOUT`` of 100
     - Nothing recorded 20 cycles before the limit, with ``RX_STATE``
       DEACTIVATE, then record 0x07, ``RX_STATE`` STOP, interrupt, recovery
   * - ``errors_store_single``
     - One bit of a stored request header at socket 1 port 0
     - ``ERR1`` record 0x08 with the port and a count of one, ``ERR0``
       clear, ``ERR1`` interrupt, the read completes
   * - ``errors_hdr_double``
     - Two bits of the same header
     - ``ERR0`` record 0x09 with ``FATAL``, the port keeps running, the read
       completes after its timeout
   * - ``errors_line_double``
     - Two bits of the stored answer line at socket 0 port 0
     - Poisoned data to the cluster, record 0x0A (deferred), the port keeps
       running
   * - ``errors_tc_single``, ``errors_hf_single``
     - One bit of a token cache set of socket 0, or of a home filter set of
       socket 1
     - ``ERR1`` record 0x0B with way, set, bank and line address, correct
       read data, interrupt enable, status and clear of both records
   * - ``errors_hdr_parity_pair``
     - One flit from the absent peer of socket 0 port 1 with two packet
       starts, in chunks 0 and 1, each with a parity error in its header
       chunk
     - Record 0x03 with ``FATAL`` and port 1, a count of two and
       ``OVERFLOW`` (section I8.6), ``LINK_ACK`` clear and ``LINK_DOWN``
       set, interrupt, recovery by the link-up sequence, then a probe read
   * - ``errors_tokens``
     - ``OP_TOKENS`` from the absent peer of socket 0 port 1 for a local line
       that has no home filter way
     - Record 0x10 with the line address, ``INFO`` zero, a count of one,
       interrupt
   * - ``errors_counters``
     - Traffic with one peer that offers one header slot a queue and returns
       credits every 64 cycles, four reads of socket 0 on one request lane
       started in one cycle, so that three of them wait for that peer's
       credit, a read under a ``REQ_TIMEOUT`` of 20, and a window with
       ``CNT_CTL.ENABLE`` clear
     - ``CNT_FLITS`` and ``CNT_BYTES`` of every port equal the testbench's
       count at the pins after 80 quiet cycles and at the end.
       ``CNT_STALLS`` above zero and at most the cycles elapsed behind that
       peer, zero elsewhere. ``CNT_RETRIES`` exact in the window,
       ``CNT_ESCALATIONS`` and ``CNT_RECALLS`` equal to the reference
       model, nothing counted while disabled, a write sets the counter.
   * - ``errors_recalls``
     - Clusters 4 to 7 of socket 0 use 20 lines of one home filter set of
       socket 1, five each, with ``TC_WAY_LIMIT`` 16 and ``REQ_TIMEOUT``
       300 at socket 0. Each loads its lines once, then runs random loads
       and stores on them (10% stores).
     - At least one recall, and ``CNT_RECALLS`` of socket 1 equal to the
       reference model
   * - ``errors_quiesce``
     - Once 40 cycles of the second phase have passed and two cluster
       requests are open, the clusters stop starting operations, and 8
       cycles later all three sockets are quiesced at once, then resumed
     - Every open request completes, ``IDLE`` reads 1 on all three, no
       request credit reaches the mesh from 8 cycles after the
       ``QUIESCE_REQ`` write until the resume, a read on a credit the mesh
       still holds gets ``MRSP_RETRY`` and records nothing, clearing
       ``QUIESCE_REQ`` clears ``IDLE``, the requests held in the mesh are
       taken after it, and the mesh holds its link-up credits again once the
       links are quiet

7.4 Results today
-----------------

All 20 tests passed with seed 1 in both simulators, run by ``make test
TESTS='^errors_' JOBS=2`` with one thread a four-state run, with the
testbench of commit b4b7e29. The same tests at their earlier lengths passed
the same way on the same tree before that change. The earlier lengths were
6 operations a phase in Verilator and 2 in the four-state simulator, an
80-cycle memory, 100 fixed cycles at the end of every phase, a
``DEACT_TIMEOUT`` of 300, and one recall cluster running 80 operations
under the default ``REQ_TIMEOUT``, whose reads waited 1,000 cycles at each
full set.

``errors_hdr_parity_pair`` passed with seed 1 in Verilator, run by ``make
test SIMS=verilator TESTS='^errors_'``. Socket 0 recorded code 0x03 on
port 1 with a count of two and ``OVERFLOW`` set. It has not been run in the
four-state simulator, and it is not in the table below.

The cycles and the processor time (user and system seconds, as
``build/test/times`` records them) of each run are listed below. The times
before are those of the clean-clone CI run of commit 691e60c, which ran the
earlier lengths. The new runs shared the eight-core machine with other
simulations at a load of 7 to 19, which raises processor time, Verilator's
most. The earlier lengths run the same way on that machine took 722 s in
the four-state simulator and 527 s in Verilator, against 716 s and 399 s
in the CI run.

========================  =======  =======  =======  =======  =========  =========  =========  =========
Test                      4-state  4-state  4-state  4-state  Verilator  Verilator  Verilator  Verilator
                          cycles   cycles   s        s        cycles     cycles     s          s
                          before   now      before   now      before     now        before     now
========================  =======  =======  =======  =======  =========  =========  =========  =========
``errors_cntl_parity``    1,582    594      35.1     12.9     3,470      995        19.6       4.7
``errors_ctrl_parity``    1,880    928      23.2     21.4     3,376      1,193      17.6       6.6
``errors_hdr_parity``     1,582    594      22.7     9.2      3,470      995        19.7       6.2
``errors_data_parity``    1,688    685      26.2     10.5     3,227      1,034      18.9       4.7
``errors_end_error``      1,829    1,010    26.8     14.6     3,671      1,233      19.4       6.0
``errors_sequence``       1,337    554      19.4     8.2      2,341      838        9.7        4.0
``errors_deact_timeout``  1,644    661      25.1     10.8     2,648      945        11.2       4.7
``errors_store_single``   1,701    713      24.7     8.1      3,231      1,036      14.4       6.5
``errors_hdr_double``     1,827    1,008    30.2     13.4     3,358      1,229      19.1       7.6
``errors_line_double``    1,688    687      25.2     9.7      3,227      1,034      19.4       5.7
``errors_tc_single``      1,691    697      25.6     9.3      3,430      1,031      13.2       5.0
``errors_hf_single``      1,690    654      26.3     8.6      3,516      1,013      18.6       5.6
``errors_tc_double``      1,677    673      25.1     8.4      3,580      1,018      21.8       5.5
``errors_hf_double``      1,696    675      27.1     8.0      3,449      1,006      19.2       5.6
``errors_tokens``         1,660    711      26.5     9.4      3,592      1,007      15.8       5.1
``errors_bad_request``    1,696    675      27.3     8.6      3,449      1,009      17.0       5.7
``errors_not_joined``     1,690    642      27.5     9.2      3,488      1,032      16.1       6.9
``errors_counters``       2,341    1,381    34.1     17.2     3,367      1,627      15.8       10.4
``errors_recalls``        18,419   1,994    207.3    21.9     13,533     2,330      74.6       12.7
``errors_quiesce``        2,011    898      30.9     13.7     3,339      1,224      17.5       6.4
All 20                                      716      233                            399        126
========================  =======  =======  =======  =======  =========  =========  =========  =========

The 20 tests took 359 s of processor time in both simulators, against 1,115 s
in the CI run and a budget of 350 s. Scaled by the ratio of the two
measurements of the earlier lengths (1.0 for the four-state simulator and
0.76 for Verilator), they would take about 330 s on the CI machine. That
figure is an estimate, and no clean-clone CI run with these lengths is
recorded. The first two four-state runs each include about 4 to 8 s in
which the simulator compiles the testbench into its cache, which the later
runs reuse. The Verilator build of the testbench (about 58 s of processor
time with the bridge library already built) is not counted.

A four-state cycle costs about 10 ms of processor time and a Verilator cycle
about 5 ms, nearly all in the three bridges, whether or not traffic runs.
The testbench's own code took 3% of a profiled Verilator run of
``errors_sequence``. The run time is therefore set by the cycle count, which
is now about 650 cycles in the four-state simulator and 1,000 in Verilator
for most tests. Reset and bring-up take 71 of them, each background phase
takes one or two operations and a flush, and the rest is the test's own
probe and register work.

Every check of the tests is kept. Two scenarios changed their form as well
as their length. ``errors_recalls`` spreads its 20 lines over four clusters
that load each line once before their random operations, so the set
overflows in the first five loads of each cluster, where one cluster needs
about 35 random operations on average to touch 17 of the lines. ``errors_quiesce`` quiesces 40
cycles into the second phase, where it waited 300, because its shorter
phase has finished by then. The reference model checks fewer background
operations, so the check count of a run falls by about two thirds (``errors_cntl_parity`` 68,215 before and 21,658 now in Verilator).
``errors_recalls`` made 5 recalls in Verilator and 4 in the four-state
simulator, and ``errors_counters`` counted ``CNT_STALLS[1]`` of 199 at
socket 0 in Verilator and 72 in the four-state simulator, with one retry in
the window in both.

============================================================================
8 Formal Proofs
============================================================================

``make formal`` runs every task of every ``dv/formal/*/*.sby`` with
SymbiYosys through ``dv/formal/run_formal``, ``JOBS`` tasks at once, each
under a wall-clock limit of ``FORMAL_LIMIT`` seconds (600 by default). A
task passes only when SymbiYosys reports PASS. A failed, undecided or
timed-out task, a folder without a ``.sby`` file and a missing tool all fail
the run, which ends with the line ``formal: N passed, M failed``. Tasks
listed in ``dv/formal/known_issues.list`` may fail without failing the run,
and a listed task that passes is reported. A new folder under ``dv/formal/``
is picked up without any change to the runner.

The proof tool takes immediate assertions and clocked assertions of one
expression, so every proved property is written in one of these forms. A
clocked assertion is sampled at a clock edge and judged in the step after,
so a bounded task of depth N checks it on cycles 0 to N-2, and an immediate
assertion on cycles 0 to N-1. The CXS port's and the receive buffer's
proofs use immediate assertions, the persistent table's clocked ones.
The same properties are written as concurrent SVA in checker modules that
are bound into the unit testbenches, where they run in both simulators:
under ``FORMAL`` a checker gives the proof form, otherwise the simulation
form. Rules of the environment (offers held until taken, legal persistent
messages, credit returns no larger than owed) are assumptions in a proof and
assertions in simulation. Expected values come from shadow models in the
checkers, written from the unit's rules alone.

The files are listed below.

======================================  =====================================
File                                    Contents
======================================  =====================================
``dv/formal/run_formal``                Runner, limits, summary and known
                                        issues
``dv/formal/cxs/``                      CXS port against a legal peer
``dv/formal/ptable/``                   Persistent table harness, sized
                                        small
``dv/formal/rxbuf/``                    Receive buffer fed by a sender within
                                        its credits, RAM proof model
``dv/unit/cxs/tb_cxs_props.sv``         CXS port rules as concurrent SVA
``dv/unit/ptable/tb_ptable_props.sv``   Shadow table and table properties,
                                        both forms
``dv/unit/rxbuf/tb_rxbuf_props.sv``     Slot and credit accounting, both
                                        forms
======================================  =====================================

8.1 CXS port
------------

``fv_cxs_port`` drives one ``tsy_cxs_port`` from a legal peer whose REQ
check bit may lag by one cycle, with free flits and a software model that
holds the link disabled for four cycles at least. It checks the rules of the
CXS handshake, credits and check bits on both directions, that a legal peer
never causes a parity or sequence error, and that the states follow the
handshake wires. ``tb_cxs_props`` states the port-side rules on the pins of
every port of ``tb_cxs_link``. The rules that need a legal peer (no parity
or sequence error, no grant to a falling REQ, no flit into a full landing
buffer) stay in the proof only, because the testbench injects those faults.

Task ``bmc`` is bounded to 24 cycles (cycles 0 to 23 checked) and task
``cover`` reaches every cover point within 30, a flit on each side by cycle
16 and a receiver deactivating at cycle 18. The depth was 36 when the proof
was run by hand. On this revision depth 36 passed with 151 s of processor
time and depth 28 with 88 s, both more than the share of the formal run that
the CXS port can take. ``abc pdr`` proved every rule but the two parity
rules (``a_tx_datachk``, ``a_rx_clean_flit``) without a bound, in ten
minutes on the loaded machine, which is too long for CI, so the proof stays
bounded.

8.2 Persistent table
--------------------

``fv_ptable`` drives ``tsy_ptable`` with two sockets that send (own socket 1
and remote socket 0), two lines (addresses 0 and 1), action and broadcast
queues of two entries and a re-send period of 2. Every message, lookup,
query and ready is free within the rules of the environment: a socket
activates a free slot, a miss slot only on a line that no other miss slot of
the same socket holds, a remote deactivate names the line of its entry, and
offers hold until taken. One lookup port is checked, because the five are
copies of one generate body. ``tb_ptable_props`` keeps a shadow table
updated at every accepted message and checks the properties below.

=============================  ============================================
Property                       Statement
=============================  ============================================
``one_active_per_line``        No two entries of the active set name one
                               line.
``active_lowest``              The active set equals the valid entry of the
                               lowest socket, then lowest slot, of every
                               line in the shadow table, one stage late.
``lookup_lowest``              A lookup answers three cycles later with that
                               entry, seeing every update accepted before
                               it.
``action_lowest``              An update sends an action exactly when the
                               active entry of its line changes, naming the
                               new one. A re-send names another socket's
                               active entry.
``marked_after_deactivate``    The marked bits equal the shadow's, where a
                               deactivate marks every other valid entry of
                               its line. A query answers with them.
``update_order``               The table's valid bits, lines and kinds
                               equal the shadow's one cycle late, so no
                               deactivate overtakes its activate, the bypass
                               of a deactivate right behind its activate
                               included.
``inject_order``               Own broadcasts leave in the order accepted,
                               a deactivate with the line of its entry.
=============================  ============================================

Task ``bmc`` is bounded to 10 cycles, so its properties are checked on
cycles 0 to 8. Task ``cover`` reaches, within 11 cycles, a deactivate right
behind its activate (cycle 4), an active entry moving from one socket to the
other (5), a lookup hit (6), a mark on a valid entry (8), a query that finds
a mark (10) and a re-send (10). A query after a mark and a re-send lie past
the bounded proof, and only the simulation checks them. A table that never
marks, planted in a copy of the RTL, failed ``marked_after_deactivate`` at
depth 10 and passed at depth 9. Each step past 10 roughly
doubles the solver's time. Sockets 2 to 7 send nothing, so their entries
stay free, and no line address differs above bit 0.

8.3 Receive buffer
------------------

``fv_rxbuf`` drives the full-size ``tsy_rx_buffer`` with flits built from
free choices: up to two starts a flit in ascending chunks, 16-byte packets
of every class and 80-byte response and writeback packets that straddle into
the next flit, link-control packets, ENDERROR on any end, and free pops and
credit returns. The sender holds two header credits per queue, three per
bank and two per data queue, and sends only within them. The link stays
enabled and carries no parity error. In ``fv_ram_1r1w.sv`` the RAM returns a
free word every cycle, the same one in every RAM of the buffer, so a stored
header may come back uncorrectable and its packet is dropped.
``tb_rxbuf_props`` follows every header and line slot from allocation to
release, and every header, bank and data credit from the packet end that
consumed it to its return.

=============================  ============================================
Property                       Statement
=============================  ============================================
``slot_taken_free``            A slot is allocated only while free.
``slot_freed_once``            A slot is released only while in use, the
                               release of a packet discarded in the cycle it
                               is stored included.
``slot_lists``                 Each store's free list is full exactly when
                               none of its slots is in use.
``credit_once``                Per credit queue, bank and data queue, the
                               credits owed plus those returned never exceed
                               those consumed, so no credit is returned
                               twice and none to a queue with nothing
                               outstanding.
``slot_none_lost``             After eight cycles with no flit, no head and
                               no open packet, every slot is free.
``credit_none_lost``           At the same point the credits owed plus those
                               returned equal those consumed.
=============================  ============================================

Task ``cover`` reaches, within 7 cycles, two packet ends in one flit and a
packet discarded in the cycle it is stored (cycle 3), a credit owed (4) and
a pop (6). Task ``bmc`` is bounded to 8 cycles, and its properties are
checked on cycles 0 to 7. Within them a packet lands, is stored or discarded
at its end (cycle 3), is read and may be dropped, reaches its head and is
popped (cycle 6 and later), and owes its credits (cycle 7). Two faults
planted in a copy of the RTL were found: a pop that releases its header slot
in bank 0 whatever its bank failed ``slot_freed_once``, and a pop that owes
its bank credit to bank 0 failed ``credit_once`` at cycle 7. With clocked
assertions, which reach cycle 6 only, the second was missed.
``slot_none_lost`` and ``credit_none_lost`` need eight quiet cycles after
the last packet, which lie beyond the bound, so they are not proved. They
are checked in simulation, where the drained state held in 40 cycles of one
``rxbuf_dual`` run (seed 1). The link enable and fatal errors are not
covered by the proof. Reserved credits are the sender's. The receive buffer
returns every credit to the queue, bank and data queue that spent it, which
simulation checks once the buffer has drained (``credit_none_lost``), and
the sender's use of its reserve before the shared pool belongs to the
packer's proof.

8.4 Results today
-----------------

The results of one ``make formal JOBS=2`` on this revision are listed
below. They were taken on a shared machine under a load average of about 27
on eight cores, where processor times run longer than on an idle machine,
and the same task varied by up to a third between runs.

========================  =====  =====  ======  ========  =============
Task                      Mode   Depth  Result  Wall (s)  Processor (s)
========================  =====  =====  ======  ========  =============
``cxs/cxs_port_bmc``      bmc    24     Pass    180       71
``cxs/cxs_port_cover``    cover  30     Pass    50        23
``ptable/ptable_bmc``     bmc    10     Pass    170       73
``ptable/ptable_cover``   cover  11     Pass    30        14
``rxbuf/rxbuf_bmc``       bmc    8      Pass    133       89
``rxbuf/rxbuf_cover``     cover  7      Pass    41        23
========================  =====  =====  ======  ========  =============

The six tasks took 293 s of processor time, about twice the 150 s share that
these three units were given of the five processor-minutes of the whole
formal run. No proof is complete (unbounded), and none found a fault in the
RTL. The simulation forms passed in every ``ptable_*``, ``rxbuf_*`` and
``cxs_*`` test in both simulators (``make test SIMS=fourstate`` and ``make test
SIMS=verilator`` with ``TESTS='^ptable_|^rxbuf_|^cxs_'``), and a fault
planted in a copy of each checker fired in the four-state simulator.

8.5 Flit packer and tag bank
----------------------------

The flit packer and the tag bank pipeline each have a harness in
``dv/formal/packer/`` and ``dv/formal/tagbank/``, run by ``make formal``
with SymbiYosys and the yices solver. Each file has a ``bmc`` task and a
``cover`` task, and a cover point that is not reached fails its task. The
same properties run in the unit testbenches. The packer's are concurrent
assertions in a checker bound into ``tsy_flit_packer`` (``dv/unit/packer/``).
The tag bank has one checker, ``tb_tag_bank_check`` (``dv/unit/tcache/``),
which simulation binds into every ``tsy_tag_bank`` and the proof harness
instantiates beside its bank. In a proof the properties are immediate
assertions on the checker's state, because Yosys takes no implication, and
the tag bank checker uses that form in both.

The packer harness drives a router that holds each offer until it is taken
and gives each queue its own class, and a peer that announces its credits
once per link enable and returns only credits it holds. Every other input is
free, the link enable included. Line contents are cut at the flit builder,
since framing and credits never depend on them. The tag bank harness sets
two sets, two ways, two requesters with two responses each, two-bit tags and
six-bit fields, all by parameters of ``tsy_tag_bank``. It builds the bank in
the token cache form (pending allocations with empty fields, no token
return) or, with ``FV_HOME_FILTER``, in the home filter form (valid
allocations with eight tokens and the owner token, token returns). Every
requester names an agent and sends a defined operation, and the way limit
is chosen freely in the reset cycle and kept. The RAM wrapper is replaced
by a model that may flip one bit of every word it reads, so that
correction, write-back and replay are reached. The checker keeps a copy of
every way of the bank, built from the completed operations alone, and
derives from it the one answer each operation may get: the hit, the lowest
free way below the limit for an acquire and over every way for a fill, the
count of live ways against the limit, and the ways that may be named as a
victim (valid and with no agent, below the limit for an acquire).

The properties are listed below.

=====================  ===========================================================
Property               Statement
=====================  ===========================================================
``p_frame``            Every flit sent marks, in chunk order, exactly the ends
                       due to it: the end of a carried line in the chunk where
                       it started, then the end of each header-only packet in
                       its own chunk. No start comes before a carried end, only
                       the last start holds a line, and the counts of starts
                       and ends are at most two.
``p_no_gap``           While a packet is open, the port is never left without a
                       flit when it is ready.
``p_class_known``      Every packet sent belongs to a credit queue or is a
                       link-control packet, and none of a class is sent before
                       the peer's link-up packet.
``p_credits``          Class credits never go below zero: the packets the peer
                       holds never exceed 128 per header bank, and the headers
                       and lines over each class reserve fit the shared pools.
``p_line_order``       Every operation gets the answer that the earlier
                       completed operations of its set give, with the way,
                       state, agent and fields they wrote: the allocated way,
                       the victim and its line for ``TRS_SET_FULL`` and
                       ``TRS_ALLOC_VICTIM``, ``TRS_ALLOC_OVER`` for a fill
                       over the limit with no victim, and the token sum of a
                       return.
                       This holds across the stage-5 bypass and after a
                       replay. A way is bound to at most one agent, and only
                       the bound agent writes or releases it.
``p_poison_reported``  ``TRS_POISON`` is answered only in a set already fenced
                       or by the operation that reports an uncorrectable error
                       in that set.
``p_fence_kept``       Every operation of a fenced set is answered
                       ``TRS_POISON``.
=====================  ===========================================================

Both proofs are bounded, with the depths and times below. The abc ``pdr``
engine did not close either proof within three minutes, and the next cycle
past each depth took one to three processor-minutes. The depths were chosen
so that each property has been exercised: in the packer the first flit
leaves in cycle 6, two ends share a flit in cycle 7, and a carried line ends
and a shared pool runs dry in cycle 8. In the tag bank the first operation
completes in cycle 9, a bypassed hit and a token return to a bound way in
cycle 10, a set-full answer, a fill that names a victim and the other token
return answers in cycle 11, and a replayed operation on a written line in
cycle 15. Times are processor seconds of SymbiYosys runs of each task from a
build folder, on the shared machine with a load average near 40.

=============================  ================  =====  =====  ===========  ========
File                           Task              Mode   Depth  Result       Time (s)
=============================  ================  =====  =====  ===========  ========
``flit_packer.sby``            ``bmc``           bmc    9      Pass         48
``flit_packer.sby``            ``cover``         cover  9      All reached  19
``tag_bank.sby``               ``bmc``           bmc    16     Pass         59
``tag_bank.sby``               ``cover``         cover  16     All reached  5
``tag_bank.sby``               ``return_bmc``    bmc    16     Pass         150
``tag_bank.sby``               ``return_cover``  cover  16     All reached  7
``tag_bank_double_upset.sby``  ``bmc``           bmc    16     Pass         53
``tag_bank_double_upset.sby``  ``return_bmc``    bmc    16     Pass         55
=============================  ================  =====  =====  ===========  ========

The eight tasks took 396 processor seconds together, against 150 planned
for them. The home filter form doubled the tag bank's share, and
its ``return_bmc`` task took 973 s of wall-clock time on the loaded
machine, past the 600 s limit of ``make formal``. An earlier run of the
token cache tasks measured 76 and 64 seconds, so the times vary by several
times with the load. The proofs depend on these boundaries. The tag bank
harness reads the stage-4 operation (``t4_op_q``) and the stage-5 registers
(``t5_valid_q``, ``t5_rsp_valid_q``, ``t5_rsp_q``, ``t5_set_q``,
``t5_tag_q``), names the RAM instances ``g_way[w].u_ram`` to drive their
upsets, and does not read ``tsy_tag_array``. The packer harness names the builder's ``line`` and
``line_error`` nets for its cut, and otherwise uses the ports of
``tsy_flit_packer``.

``tag_bank_double_upset.sby`` runs the same tag bank harness in both forms
with read upsets of up to two bits, which the bank must answer by fencing
the set. It found two faults of the bank, and the checker's model of a set
stops at its first poison answer. In both, a way is read with an
uncorrectable error while an older operation's stage-5 write of the same way
is bypassed to the reader in stage 4. The bypass rightly clears the way's
error, so the set is not fenced, but stage 3 had already used the unreadable
word. In the first fault the upset turned the way's tag into the reader's
line, so stage 3 selected that way as the hit, and the bypass then dropped
the hit and lost the real one in another way: an acquire was answered
``TRS_SET_BUSY`` where ``TRS_BUSY`` was due (``p_line_order``, cycle 15),
and with a free way in the set the line was allocated a second time. In the
second the upset made the way's state read as fenced, and the reader was
answered ``TRS_POISON`` with no error reported and no fence written
(``p_poison_reported``, cycle 10). Stage 3 now takes neither a hit nor a
fenced state from a way with an uncorrectable error, and both tasks pass.
The first fault needs depth 16, since depth 15 passed with only the second
one mended. The yices engine took 531 processor seconds for the ``bmc`` task
and did not finish the ``return_bmc`` task within 30 minutes of wall-clock
time, so this file uses bitwuzla, which took 53 seconds for ``bmc``.

The unit tests ``tcache_double_upset`` and ``hfilter_double_upset`` repeat
both cases in the full bank. The testbench flips two stored bits of a way
through the RAM model between the reads of two operations on the set, so
that the older one rewrites the way while the younger one is in stage 4.
Both tests failed on the bank before the change.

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

The wait of a cluster request is counted from its request flit at the
bridge's receive pins to its grant. A request for a line homed at its own
socket never enters the bridge and is counted from its request to the local
home. In ``tb_plane_top`` the bound of 8,000 cycles (``+bound``) is always
checked, and a request still open past it fails the test at once. The
model counts the ``OP_PACT`` broadcasts and the completed requests of every
socket, and the verdict prints them. At the end of every test,
``CNT_ESCALATIONS`` of each socket must equal the ``OP_PACT`` broadcasts of
its miss slots, and ``CNT_RECALLS`` those of its recall entry.

Recalls are checked as follows. An ``OP_PACT`` or ``OP_PDEACT`` in the
recall entry (``pslot`` 4) must come from the line's home socket, and its
``OP_PACT`` must be a write. When the home sends the recall's
``OP_PDEACT``, it must hold all eight tokens, the owner token among them.
Recalls are counted apart from escalations, so the escalation share of
section I5.5 counts only miss slots. A token cache eviction is counted when
a socket that is not the home sends tokens on ``CLS_WB`` after its bridge
sent ``MSNP_CLEAN_INV`` for the line and before it received tokens of the
line again.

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

1.5 Running the tests
---------------------

Every test reads ``+seed``, seeds one random stream, runs under a cycle
watchdog and ends with one verdict line and ``$finish``. One test is run with
``make sim TB=plane_model_small BUILD=build/planedv``, all tests of
the ideal bridge with ``make test TESTS=^plane_model`` and all tests of the
RTL plane with ``make test TESTS=^scb_``. The plusargs are listed below.

=================  =========================================================
Plusarg            Meaning
=================  =========================================================
``+test=NAME``     Traffic or scenario, section 4.1
``+seed=N``        Random stream
``+fault=NAME``    Planted fault of the ideal bridge, section 1.3
``+expect_fault``  Pass only when the reference model reports the fault
``+ops=N``         Operations per cluster in random traffic
``+clusters=N``    Clusters per socket that issue traffic (1 to 16)
``+watchdog=N``    Cycle limit (400,000 for ``tb_plane_model``, 15,000 to
                   40,000 for ``tb_plane_top``)
``+trace=ADDR``    Print every event of one line (hexadecimal line address)
``+latency=N``     Link hop latency in cycles (``tb_plane_top``)
``+readers=N``     Loads outstanding per cluster in ``scb_throughput``
``+window=N``      Measured cycles of the throughput tests (default 2,000
                   in ``scb_throughput``, 1,500 in ``scb_throughput_evict``)
``+keep_sets=N``   Sets of every bank in the footprint of ``scb_throughput``
``+sweep=0``       No final read-back of every line in the drain
``+check_lowest``  Check that tokens answer only the active persistent
                   request (persistent, contention and race tests)
``+bound=N``       Longest wait of a cluster request (default 8,000)
``+link_layer``    CXS credit loop closed at each end of a hop
``+table_lag=N``   Cycles a persistent table may lag its pins (default 100)
=================  =========================================================

1.6 Simulators and run time
---------------------------

Every test is built and run by both simulators in ``make test``. Verilator
builds each top once and runs every seed of its tests from that build. The
generated C++ is compiled at ``-O0`` for testbenches whose seeds run for
seconds, and at ``-O1`` for ``tb_plane_top``, ``tb_plane_model``,
``tb_link_plane``, ``tb_req_engine``, ``tb_tcache``, ``tb_trk_home`` and
``tb_secded``, whose seeds run longer. The list is kept in
``dv/bin/run_tests``. The compiler's default ``-Os`` took three to sixteen
times the processor time of ``-O0`` on the same file, and ``-O0`` code ran
three to seven times slower. Verilator splits the functions it generates
into pieces of 300 statements in a testbench and 3,000 in a block library,
which cut the processor time of the larger builds by a half to two thirds
(``tools/README.rst``).

The plane of eight bridges and the error-path testbench of three are built
with ``plane_scb``, a wrapper of ``tsy_scb`` at the array sizes of the plane
tests, as a separately compiled block. ``tb_plane_top.vlt`` and
``tb_plane_errors.vlt`` name it, and the runner builds it once a test
folder as a library that both testbenches and all eleven instances share
(``tools/README.rst``). The wrapper has no parameters, because Verilator
5.052 flattens a block that has parameters without a warning, and the flat
build of the plane ran out of memory in its front end. Before this, the
plane used Verilator's own hierarchical build, whose generated makefile
ran the block's front end twice at once in one folder and compiled the
block's C++ twice. A clean-clone CI run once failed that way, with the
top's build re-entering itself 17 levels deep. The error-path testbench
built the tracker, the request engine and the link agent as blocks and kept
the tag arrays flat for its backdoor, and that build ran over 70 processor
minutes, mostly on one core.

Every Verilator testbench is built with line, branch and cover point
coverage (``--coverage-line --coverage-user``), and all its seeds run on that
build, so the Verilator runs of ``make test`` are also the coverage run that
``make coverage`` checks (section 1.7). The block libraries (``plane_scb``
and ``link_plane_agent``) are built with coverage as well. Their points
count into the library's own model, which the wrapper's final block
deletes, so the testbench writes its coverage file before its final blocks
run (``tools/README.rst``). Before that change the libraries were built
without coverage, because the write at the end of the run read the
counters of deleted models and faulted in the plane runs. The plane tests
also add their model cover points from their logs.

Verilator expands every task and function at each of its calls. The test
sequences of the plane, error-path, tracker, register, link bring-up, mesh
interface and link plane testbenches are tasks
that wait on the clock and call the register and agent tasks many times, so
each main ``initial`` block became one coroutine of 45,000 to 120,000 lines,
and that of the error-path testbench one function of 246 MB whose compile
was stopped unfinished after 2,800 s. These tasks now carry the
``no_inline_task`` metacomment, which the four-state simulator reads as a
comment, and are built as functions of their own. Verilator refuses the
same request in a configuration file for tasks. A task that forks a
``join_none`` process is left inline. The error-path testbench is built by
Verilator again, with the plane's ``plane_scb`` library.

The backdoor of the error tests now sits inside ``plane_scb``, behind
test-only ports of the wrapper that ``tb_plane_top`` ties low. A request
port held high flips bits of way 0 of one token cache or home filter set at
the next rising edge, or of the next header or line written into the
receive buffer of one port, at the falling edge after the write, exactly
once until the port is lowered again. The wrapper counts the receive-buffer
flips on an output. The RTL has no test ports.

With the earlier hierarchical build, in the clean-clone run of ``.ci/run``,
the build took 1,967 s of
processor time. Every Verilator seed of the ``scb_*`` plane tests then ran
its traffic and stopped on the control unit's assertion
``a_apb_setup_then_access``, because the testbench's APB task could start a
setup phase in the timestep of a rising edge, which the separately built
bridge sees at that edge. The task now starts the setup phase while the
clock is low (section 1.4). With that change, on the RTL of commit 6e8d99c,
every registered seed of the ``scb_*`` tests of the first two tables of
section 4.1 passed in Verilator except ``scb_throughput``, which measured
0.259 reads a cycle against its target. That build took 2,050 s of processor
time on the loaded machine. The eviction and recall tests have not been
built in Verilator yet.

The builds below were measured one at a time on the shared eight-core
machine under a load of 25 to 45, so their processor times are high by
roughly a third. The ``-Os`` rows are from the clean-clone CI run.

========================  =====  ============  ===========  =============
Build                     C++    Processor s   Peak memory  One seed s
========================  =====  ============  ===========  =============
``tb_ctrl_regs``          -Os    1,063         .            0.2 to 0.4
``tb_ctrl_regs``          -O0    285           .            1.5
``tb_scb_smoke``          -Os    994           .            1.0
``tb_scb_smoke``          -O0    264           1.0 GB       3.2
``tb_plane_model``        -Os    126           .            17 (``hot``)
``tb_plane_model``        -O0    82            0.4 GB       64 (``hot``)
``tb_plane_model``        -O1    168           .            13 (``hot``)
``tb_plane_top``          -O1    1,457         2.4 GB       9 to 70
========================  =====  ============  ===========  =============

The C++ of ``tb_ctrl_regs`` is large because every call of the testbench's
cycle task, about twenty sites in the main ``initial`` block, is expanded in place with
the register model it calls, so the block became one coroutine of 144,000
lines, which ``-Os`` took 458 s to compile and ``-O0`` 28 s. The header
lookup of ``tb_ctrl_pkg`` expanded its whole register table at each of its
calls as well. The 88 MB of C++ of one ``tsy_scb`` come from code emitted once per
instance: the 16 tag banks of the token cache and home filter, the three link
ports, 176 miss-path entries and 97 engine entries. Parameter-free wrappers
made hierarchical blocks would compile each of them once.

The ``tb_plane_top`` row is the hierarchical build with four compile jobs.
It took 23 minutes of wall-clock time on the loaded machine, and its
processor time counts the bridge's front end twice (about 70 s each), because
Verilator's generated makefile runs that step once for each of its two
targets. Its largest process took 0.96 GB. Its seeds were run from a copy of
commit ``f31cf37`` with the plane testbench switched to ``plane_scb`` and
with all-zero starting values, since with random starting values every test
fails its reset check at cycle 0 until the testbench gives the reset a
falling edge. The results are listed below. The directed tests passed with
the cycle counts of section 3.3, and Verilator took 2.3 times less processor
time than the four-state simulator over those eleven seeds. ``scb_large``,
which passed in the four-state simulator at that commit, stopped completing
and ended at its 40,000-cycle watchdog, which has not been analysed yet.
``scb_small`` and ``scb_throughput`` failed as in the four-state simulator at
that commit.

==============================  =======  ===========  ===========
Test and seed                   Result   Verilator s  4-state s
==============================  =======  ===========  ===========
``scb_remote_read`` 1           Pass     9            32
``scb_link_up`` 1, 2            Pass     9, 10        31, 35
``scb_remote_write`` 1          Pass     24           62
``scb_local_hit`` 1             Pass     21           59
``scb_writeback`` 1             Pass     19           51
``scb_home_snoop`` 1            Pass     22           54
``scb_engine_vs_home`` 1        Pass     44           90
``scb_writeback_crossing`` 1    Pass     52           104
``scb_flag_spin`` 1             Pass     70           119
``scb_latency`` 1               Pass     30           79
``scb_large`` 1                 Fail     336          123
``scb_small`` 1                 Fail     323          328
``scb_throughput`` 1            Fail     30           107
==============================  =======  ===========  ===========

The shared block was measured with coverage on, as CI will build it, by
``tools/run_sim`` with four compile jobs, one build at a time, under a load
of 40 to 70 on the eight-core machine. The figures are listed below.

==============================  =====  ===========  ===========  ===========
Build                           C++    Processor s  Wall-clock   Largest
                                                    s            process
==============================  =====  ===========  ===========  ===========
``plane_scb`` block             -O1    1,188        3,066        1.65 GB
``tb_plane_errors`` testbench   -O0    over 1,950   over 2,700   4.8 GB
==============================  =====  ===========  ===========  ===========

The block's front end took 70 s of processor time and 0.93 GB, and wrote
150 MB of C++ (88 MB without coverage), which Verilator groups into one
compile unit of fast code and one of slow code for each job. The earlier
hierarchical build of the whole plane took 2,050 s without coverage, and
on a two-module design Verilator's generated makefile compiled a block's
C++ twice. The testbench side of ``tb_plane_top`` has not been built
against the library yet. System time was 477 s of the block's total,
because the machine was short of memory. The largest process is the
largest compile seen by sampling, not a measured peak.

The testbench side of ``tb_plane_errors`` is dominated by one function of
246 MB of C++, the main ``initial`` block, into which every test task and
every register access it calls is expanded in place, as for
``tb_ctrl_regs``. That unit compiles on one core, and its compile had
taken 27 minutes of processor time and 4.8 GB when the measurement was
stopped, unfinished. The testbench's front end took about 330 s of
processor time and 3.1 GB. Verilator stops on ``no_inline_task`` for a
task that uses module variables (``IMPURE``) unless that warning is turned
off, which the configuration files now do. Coverage of the testbench files is switched off
in both configurations (``coverage_off``), which took 14 MB off that
function. That build is replaced by the one of the table below.

The builds below were measured after that change by ``tools/run_sim``, as
``make test`` makes them, with coverage, one or two at a time beside other
engineers' work under a load of 30 to 48 on the eight-core machine, whose
memory was full. System time was inflated by that load far more than user
time, so both are given. The peak is that of the largest process. The
figures before are those of the last clean-clone CI run.

========================  =====  ==============  =============  ===========
Build                     C++    Before, user    After, user    Peak
                                 and system s    and system s   memory
========================  =====  ==============  =============  ===========
``tb_plane_top``          -O1    611             266 + 124      0.64 GB
``tb_plane_errors``       -O0    not built       72 + 113       0.33 GB
``tb_ctrl_regs``          -O0    419             28 + 4         0.27 GB
``tb_ctrl_linkup``        -O0    165             23 + 4         0.26 GB
``tb_mesh_if``            -O0    155             26 + 4         0.29 GB
``tb_req_tracker``        -O0    261             326 + 288      1.51 GB
``tb_link_plane``         -O1    737             122 + 100      0.40 GB
``link_plane_agent``      -O1    (in 737)        129 + 269      0.39 GB
``plane_scb``             -O1    628             not recorded   2.01 GB
========================  =====  ==============  =============  ===========

The testbench side of ``tb_plane_top`` wrote 20.6 MB of C++, whose largest
function (45,000 lines) is the directed and eviction scenario of the
included ``.svh`` files, which are still expanded into the test body. The
tracker's front end alone took 76 s of user time with its tasks kept out of
line against 88 s before, on the same load. Its build is dominated by the
119 MB of C++ of the tracker and tag arrays with coverage, and its time in
the table is inflated by the load. ``plane_scb`` with coverage wrote 170 MB
of C++ (the throughput changes added banks since the 150 MB above), and the
record of its time was lost to a test run that cleared the folder during the
build.

The eight link agents of ``tb_link_plane`` are built once, as the
parameter-free wrapper ``link_plane_agent``, a library block like
``plane_scb``. The wrapper brings the header read count of each receive
buffer out on a port, since the testbench cannot reach into the library.
The front end of the testbench side then took 7 s, and its 20 MB of
library C++ replace eight flat copies. ``tb_scb_smoke`` keeps its own
build, because it is the one test of the bridge at its full array sizes,
which ``plane_scb`` does not have. ``tb_ctrl_regs`` and ``tb_ctrl_linkup``
instantiate the control unit alone, so they share no bridge library.

With these builds every Verilator run tried on this revision passed except
one: ``scb_link_up`` seed 1, seed 1 of the eight ``link_plane_*`` tests,
``ctrl_regs`` and ``ctrl_linkup`` seeds 1 to 3, every seed of the
``mesh_*`` tests, and seed 1 of 19 of the 20 error tests, the stored-word
tests through the backdoor of ``plane_scb`` included. ``errors_recalls``
fails with seed 1 in both simulators: socket 1 makes no recall with 20
lines in one home filter set (cycle 6825 in the four-state simulator, 7294
in Verilator). It is listed in ``dv/known_issues.list``
and has not been analysed. The link plane runs took no more processor time
with the library than in the CI run (7.0 s for ``link_plane_perf`` seed 1
against 13.9 s). ``tracker_evict_stress`` fails in both simulators on this revision ("two
lines stay and the others were evicted", cycle 436 in the four-state
simulator, seeds 1 and 2). The plane runs in Verilator took far more
processor time than in the CI run above (67 s for ``scb_link_up`` seed 1
against 9 s, mostly in the bridge model), with the larger RTL of the
throughput changes and the bridge's coverage now counted. That has not
been split between the two.

The first seed of every test runs in both simulators. Its further seeds run
in one simulator only, the one that took less processor time for them in the
CI run of commit 32de24f. The choice is made by test name in
``dv/bin/run_tests`` and is listed below.

=================================  ==============  ========================
Tests                              Further seeds   Processor time of the
                                   in              further seeds
=================================  ==============  ========================
``scb_*``                          Verilator       About 15 ms a cycle
                                                   against 20 ms and a
                                                   30 s build a run
``link_plane_*``                   Verilator       40 s against 123 s
``engine_*``                       Verilator       50 s against 80 s
``tcache_*``, ``hfilter_*``,       Verilator       32 s against 55 s
``tracker_*``
``plane_model_*``                  4-state         15 s against 84 s
``trk_home_*``                     4-state         41 s against 46 s
``router*``                        4-state         27 s against 51 s
=================================  ==============  ========================

This saves about 280 s of processor time a CI run. A plusarg or option of a
``tests.list`` line that is prefixed with a simulator's name reaches that
simulator only (``tools/README.rst``), and ``dv/mutants/run_mutants.py``
honours the same prefix.

The four-state runs of the plane and error-path tests are shorter than
their Verilator runs. The four-state simulator is run to find unknown
values, which the bring-up, the first operations on every path and the
drain reach as well as later operations do, while the full length of the
test, with every check, runs in Verilator. The shorter form is a plusarg
prefixed ``fourstate:`` on the test's line. A shortened run still brings
the plane up, runs the test's own traffic under every agent and
reference-model check, and ends with the flush and the drain check. Every
four-state plane run leaves out the final read-back of every line
(``+sweep=0``), which took a quarter to a half of a directed test's cycles.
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
``scb_random_init``           3 operations,        10 operations,
                              seed 3               seeds 3 and 4
``scb_large``                 3 operations         10 operations
``scb_contention``            1 store a writer     2 stores a writer
``scb_throughput``            footprint in 2 sets  footprint in every
                              of every bank,       set, window of
                              window of 500        2,000 cycles
                              cycles
``scb_throughput_evict``      window of 500        window of 1,500
                              cycles               cycles
``errors_*``                  2 operations a       6 operations a
                              phase                phase
============================  ===================  ===================

``scb_contention`` checks its target in both simulators, and its figure is
that of the Verilator run, which has the full window. The throughput
figures are those of the Verilator runs. ``scb_escalation`` and
``scb_latency`` keep their full window in both simulators. The escalation
share is checked against 1% over every request of the run, so a shorter
run leaves fewer escalations to spare. Every directed test runs the same
scenario in both.

Several waits of the plane testbench were longer than their checks need,
and were cut. A directed test has no random traffic, so its final sweep is
spread over all 16 clusters of each socket, where it queued on four.
``scb_hf_recall_writeback`` stops watching for recalls once every new line
is filled and no recall is open, where it waited out 6,000 cycles, and its
slow home writes at the normal pace in the drain, as stalled clusters answer
the drain at once. Seed 1 then ran 9,860 cycles where it ran 12,828, and
``scb_remote_read`` 974 where it ran 1,194, in the four-state simulator.
Every plane run prints its cycles of bring-up, test, drain and final
checks. The bring-up takes 104 cycles (reset, the mesh
credit check and 74 cycles of link-up and join), which is small beside the
drain of any test.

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

The processor time of the CI run of commit 32de24f is listed below.

==================================  =====  ==============
Part                                Items  Processor time
==================================  =====  ==============
Verilator builds                    23     106 min
Four-state runs                     323    72 min
Verilator runs                      326    46 min
``make mutants`` (M22 proof alone)  1      about 30 min
==================================  =====  ==============

By testbench, ``tb_plane_top`` took 2,080 s to build, 1,634 s of Verilator
runs and 3,207 s of four-state runs, 115 processor minutes in all, which is
more than the 90-minute aim for the whole run. ``tb_plane_errors`` took
1,103, 449 and 421 s and ``tb_link_plane`` 700, 68 and 201 s. Every other
testbench took below 400 s. Every Verilator plane run of that CI run stopped
early on the APB assertion, most at about 1,100 cycles, so these runs will
cost more once they run to the end. The changes of this section and of section 6.3
remove about 35 processor minutes. No clean-clone CI run after them is
recorded. The new plane, error and link plane tests of sections 4.1 and 7.3
add about 30 runs.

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

============================================================================
2 Readings of the Specification
============================================================================

The testbench takes the readings below where the specification leaves a
choice. The last three are open points that the specification should settle.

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
     - DEACTIVATE timeout and neighbor reset (DR-12), parity (DR-14)
     - Pass
     - Not run
   * - ``packer_random``, ``packer_banks``, ``packer_ecc``,
       ``packer_efficiency``, ``packer_open``
     - 1-3 or 1-4
     - Flit packing, bank choice (R2-3), packing efficiency
     - Pass
     - Not run
   * - ``rxbuf_dual``, ``rxbuf_stall``
     - 1-3
     - Two starts per flit (DR-02), single starts with stalled outputs (R2-3)
     - Pass
     - Not run
   * - ``rxbuf_parity``, ``rxbuf_enderror``, ``rxbuf_ecc``, ``rxbuf_reset``
     - 1-3
     - Parity (DR-15), ENDERROR, stored-array errors, reset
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
       smoke and random one header read per received packet (DR-18)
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
     - Registers and the link-up sequence
     - Pass
     - Not run
   * - ``mesh_random``, ``mesh_backpressure``, ``mesh_resets``
     - 3 to 4 each
     - Mesh interface unit
     - Pass
     - Not run
   * - ``ptable_random``, ``ptable_random_stall``, ``ptable_two_requests``,
       ``ptable_marking_order``, ``ptable_read_write``, ``ptable_recall``,
       ``ptable_full_table``, ``ptable_sink_rate``
     - 1 to 5 each
     - Persistent table, recall entry (DR-04), four slots (R2-6)
     - Pass
     - Not run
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
     - The victim is bound by another agent before the slot acquires it. No
       snoop and no tokens for 200 cycles while the fill is broadcast, then
       the fill's own line is evicted after its release and the victim
       stays.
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
       and granted, its victim is not snooped, and after its release its
       own line is evicted. In the end every set holds one line.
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
   * - ``link_plane_peer_fault``
     - 1-3
     - A header fault on one direction of a link. The far end records 0x06
       or 0x07 and stays in STOP. Over three rounds of 1,600 random packets
       every delivery that avoids the link arrives and every socket reports
       nothing staged. The restored link then carries traffic.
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
       at offsets of 0 to 20 cycles, on 16 lines
     - No hang, latest store everywhere
   * - ``scb_writeback_crossing``
     - DR-08 and R2-1: a remote dirty write-back meets a home cluster load
       and store at offsets of 0 to 12 cycles, on 16 lines
     - As above, memory ends with the newer value
   * - ``scb_flag_spin``
     - DR-10: socket 4 writes a flag homed at 6 while six sockets spin on it
     - As above, escalations and the longest wait printed
   * - ``scb_small``
     - 4 clusters a socket with 10 operations each, 32 lines, 30% stores,
       caches of 8 lines
     - All reference-model and agent checks, drain
   * - ``scb_backpressure``
     - As ``scb_small`` with credit returns on every bridge transmit channel
       held back 60% of cycles and a slower mesh
     - As above, mesh credit checks
   * - ``scb_reset``
     - Traffic, then a reset of the whole plane at a random cycle; an APB
       read on every socket in the first cycle after reset; a fresh
       reference model and agents, link-up and traffic again
     - Outputs low in reset, the access without a wait state, 15 credits
       on every mesh receive channel, no check failure after the reset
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
     - 12 loads outstanding per cluster, each of a random remote line and
       followed by its evict, 40-cycle hops, run by
       ``make test TESTS=^scb_throughput$``
     - Prints completed remote reads per cycle per instance (target 0.45)
       and packets per cycle per link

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

.. list-table:: Eviction and recall tests on the RTL
   :header-rows: 1
   :widths: 22 42 36

   * - Test
     - Stimulus
     - Checks
   * - ``scb_tc_evict_ways1``, ``_ways8``, ``_ways16``
     - ``TC_WAY_LIMIT`` of socket 2 set to 1, 8 or 16 (writes of 0 and 31
       must read back 1 and 16). Socket 2 fills the limit plus 4 lines of
       homes 4 to 7 in one set, every other line written. Socket 6 then
       reads them all and socket 2 reads the first again. With one way, the
       first line's holder answers snoops 1,500 cycles late while another
       cluster fills the set and a third fills a line of the next set.
     - Socket 2 ends with tokens of at most the limit of lines of the set,
       and at least 4 evictions are seen, one with the owner token. With one
       way the fill behind the slow victim and the fill of the other set
       each complete within 1,000 cycles, without waiting for the eviction.
       Every load the latest store.
   * - ``scb_tc_evict_persist``
     - Socket 2 (one way) writes line A, whose holder answers snoops 1,500
       cycles late, then fills line B of the same set. 50 cycles later
       socket 4 (``REQ_TIMEOUT`` of 60) writes A and escalates.
     - Socket 4 sends a persistent write. Every token packet of A that
       socket 2 sends more than ``table_lag`` cycles after it goes to socket
       4 on ``CLS_RSP``. Socket 4 stores.
   * - ``scb_hf_recall``
     - 16 lines of home 0 in one home filter set held at remote sockets,
       every fourth written, then 4 more lines, then home reads of the 16
       and remote writes of 4
     - At least 4 recalls, dirty data returned in a recall
       (``cp_recall_dirty``), ``CNT_RECALLS`` equal to the recalls seen
   * - ``scb_hf_recall_full``
     - 16 lines held, then 16 new lines of the set requested in one cycle,
       while 4 other sockets write 4 of the victims
     - At least 16 recalls, no request waits over the bound
   * - ``scb_hf_recall_persist``
     - Home 6. Socket 3 writes line V, whose holder answers snoops 3,000
       cycles late, 15 more lines are held, socket 1 (``REQ_TIMEOUT`` of
       60) writes V and escalates, then 16 new lines of the set. Bound
       20,000 cycles.
     - Socket 1 stores, and a recall of V is sent while socket 1's entry is
       valid (``cp_recall_under_persistent``)
   * - ``scb_hf_recall_race``
     - 16 lines held. From cycle 1,200, for 4,000 cycles, readers at other
       sockets load and drop every one of them while 8 new lines are
       requested.
     - At least 8 recalls, and a recall meets a transient request of its
       line (``cp_recall_transient_race``)
   * - ``scb_hf_recall_writeback``
     - 16 lines written at remote sockets. From cycle 2,000 the holders
       write them back one every 40 cycles while 16 new lines are
       requested, and the local home of socket 0 takes 1,500 cycles a write.
     - A recall meets an open write of its line or a writeback of it
       (``cp_recall_writeback``)
   * - ``scb_wb_sink``
     - Sockets 1 to 7 each write 4 lines of home 0. Socket 0's mesh then
       returns no request credit and its local home serves nothing for
       2,500 cycles, while all 28 lines are written back and sockets 2 and
       4 read lines of homes 1 and 3 whose answers pass through socket 0.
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
M13    Persistent table  ``ternary_swap``  ptable_random    Killed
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
within 600 s, so it is waived, and one waiver is left.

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

Clusters 0 to 3 of every socket run random loads and stores of 6
operations each on lines of their own, so no two requesters meet on a line,
and flush their caches at the end. The lines fall into the three groups
below. Lines in the token cache or home filter set of the probe lines are
left out.

=============  ========================================================
Group          Lines
=============  ========================================================
Port 0         Socket 0 on lines homed at 1, socket 1 on lines homed at 0
Port 1         Socket 1 on lines homed at 3, socket 3 on lines homed at 1
Local          Each socket on lines of its own home
=============  ========================================================

Cluster 15 is the probe. It has no agent, so the test sends its requests and
reads its answers, including answers that the cluster model would reject.
Every test runs in three phases, each waiting until the background traffic
has completed and no token is in flight or held without a copy. Traffic on
all groups comes first. The fault follows while the background runs on the
port 1 and local groups only, so port 0 carries nothing but the probe while
a link fault is armed. The tests without a link fault keep all groups in
this phase, except that only the port 0 and local groups of sockets 0 and 1
run before socket 3 joins in ``errors_not_joined``. All groups run again after the fault, except that a lost link
leaves port 1 and the local groups. The reference model's drain check ends
the test.

7.2 Records and interrupt
-------------------------

Every test enables ``IRQ_ENABLE.ERR0`` on the socket that records the
error, and the interrupt of every other socket must stay low throughout.
The record is read over APB after the fault and checked as follows:
``VALID``, ``CODE`` and ``FATAL`` of the class in section I9, ``COUNT`` of
one per injected fault with ``OVERFLOW`` set only for a second one,
``ERR0_INFO`` with the port of a link error, the way, set and bank of a tag
array error, or zero, and the line address. Then ``irq_o`` and
``IRQ_STATUS.ERR0`` must be set, a write of one to ``VALID`` and
``OVERFLOW`` must clear both and lower ``irq_o``, and a write of zero to
``ERR0_COUNT`` must read back. At the end no socket may hold a record in
``ERR1`` or a further record in ``ERR0``. The sender of a lost link is
exempt, because its ``DEACTIVATE`` may time out (code 0x07).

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
       credits, ``DEACT_TIMEOUT`` of 300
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
   * - ``errors_tokens``
     - ``OP_TOKENS`` from the absent peer of socket 0 port 1 for a local line
       that has no home filter way
     - Record 0x10 with the line address, ``INFO`` zero, a count of one,
       interrupt
   * - ``errors_counters``
     - Traffic with one peer that offers one header slot a queue and returns
       credits every 64 cycles, a read under a ``REQ_TIMEOUT`` of 20, and a
       window with ``CNT_CTL.ENABLE`` clear
     - ``CNT_FLITS`` and ``CNT_BYTES`` of every port equal the testbench's
       count at the pins after 120 quiet cycles and at the end.
       ``CNT_STALLS`` above zero and at most the cycles elapsed behind that
       peer, zero elsewhere. ``CNT_RETRIES`` exact in the window,
       ``CNT_ESCALATIONS`` and ``CNT_RECALLS`` equal to the reference
       model, nothing counted while disabled, a write sets the counter.
   * - ``errors_recalls``
     - One cluster of socket 0 uses 20 lines of one home filter set of
       socket 1, with ``TC_WAY_LIMIT`` 16 at socket 0
     - ``CNT_RECALLS`` of socket 1 equal to the reference model
   * - ``errors_quiesce``
     - The clusters stop starting operations, and 8 cycles later all three
       sockets are quiesced at once with cluster requests open, then resumed
     - Every open request completes, ``IDLE`` reads 1 on all three, no
       request credit reaches the mesh from 8 cycles after the
       ``QUIESCE_REQ`` write until the resume, a read on a credit the mesh
       still holds gets ``MRSP_RETRY`` and records nothing, clearing
       ``QUIESCE_REQ`` clears ``IDLE``, the requests held in the mesh are
       taken after it, and the mesh holds its link-up credits again once the
       links are quiet

7.4 Results today
-----------------

The tests were run with seed 1 in both simulators by ``make test
TESTS='^errors_...'``, on the RTL of commit 6e8d99c with the testbench of
commit d1d55ed. The results are listed below. Later runs of single tests on
newer trees are given after the table.

==========================  =======  =========  ======================================
Test                        4-state  Verilator  Finding
==========================  =======  =========  ======================================
``errors_cntl_parity``      Pass     Pass
``errors_ctrl_parity``      Pass     Pass
``errors_hdr_parity``       Pass     Pass
``errors_data_parity``      Pass     Pass
``errors_end_error``        Pass     Pass
``errors_sequence``         Pass     Pass
``errors_deact_timeout``    Pass     Pass       0x07 recorded 309 cycles after
                                                CXSACTIVEREQ fell
``errors_store_single``     Pass     Fail       No stored word flipped in Verilator
``errors_hdr_double``       Pass     Fail       As above
``errors_line_double``      Pass     Fail       As above
``errors_tc_single``        Pass     Pass
``errors_hf_single``        Pass     Pass
``errors_tc_double``        Fail     Fail       Reads of the fenced set answered
                                                with ``MRSP_ERROR``
``errors_hf_double``        Pass     Pass
``errors_tokens``           Pass     Pass
``errors_bad_request``      Pass     Pass
``errors_not_joined``       Pass     Pass
``errors_counters``         Pass     Pass       ``CNT_STALLS`` 105 behind the lean
                                                peer, one retry in the window
``errors_recalls``          Fail     Fail       The engine's assertion
                                                ``a_acquire_line`` at cycle 5,530,
                                                and a request open since cycle
                                                5,489 never answered
``errors_quiesce``          Fail     Fail       Request credits returned while
                                                quiesced
==========================  =======  =========  ======================================

On commit 911eb67 every test passed in the four-state simulator except
``errors_recalls``, ``errors_tc_double`` and ``errors_quiesce`` included.
``errors_recalls`` still failed there on the engine's assertion
``a_acquire_line`` from cycle 5,723. With commit f26f024, whose engine check
accepts the victim's line of a ``TRS_SET_FULL`` answer, it no longer fails
its assertion, but needs more than the watchdog of 12,000 cycles that it had
then. With ``+watchdog=50000`` it passed at cycle 16,843 with 7 recalls at
socket 1, because the 20 lines of one set share 16 ways and most of the 80
operations wait for a recall. Its watchdog is now 40,000 cycles, and no run
with it is recorded.

In Verilator the three stored-word tests failed with no stored word
flipped, because the link agent was a separately built block that a
hierarchical reference from the testbench cannot enter. The backdoor has
since moved into ``plane_scb`` (section 1.6), which is now the one block of
this testbench, and the testbench asks for a flip through the wrapper's
test-only ports. With that change all 20 tests passed in the four-state
simulator with seed 1 on the tree of commit e01c461, run one or two at a
time by ``make test SIMS=fourstate`` on the loaded machine. Two of them
(``errors_hf_single``, ``errors_tc_double``) first ended at the 900 s
limit after the simulator reported an internal fault and started again,
and passed when run again with fewer threads.

A passing run takes about 55 seconds of processor time in the four-state
simulator, and 37 seconds of wall-clock time on an idle machine. Verilator
builds the testbench with ``plane_scb`` as its block (section 1.6). With the
earlier blocks (tracker, request engine and link agent, with the tag arrays
flat) a passing run took 16 to 19 seconds of processor time. Verilator stops
at the first error, so its failing runs end before the four-state
simulator's, with the same first finding.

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

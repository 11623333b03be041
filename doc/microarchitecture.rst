..
   ============================================================================
   microarchitecture.rst : units, pipelines, credit loops and token tables
   ============================================================================

###################################
Tansy-SCB Microarchitecture
###################################

This document describes how ``tsy_scb`` is built. What is seen at the ports
and registers, including the token protocol, is defined in the interface
specification, and section numbers prefixed with "I" refer to it.

============================================================================
1 Design
============================================================================

The instance is a link agent and a coherence side that meet at the router's
local ports. The link agent holds three CXS ports, each with a flit packer
and a receive buffer, and one router. The coherence side holds the request
tracker (home proxy for remote lines), the incoming request engine (request
proxy for local lines and for remote lines held in the socket), the socket
token cache, the home token filter, the persistent-request table, the mesh
interface and the control block. Every unit runs on ``clk_i`` and is reset by
``rst_ni``.

The units and their top modules are listed below.

=======================  =====================  =============================
Unit                     Top module             Role
=======================  =====================  =============================
CXS port (x3)            ``tsy_cxs_port``       CXS TX and RX, credits,
                                                activation, parity
Flit packer (x3)         ``tsy_flit_packer``    Staging, class credits,
                                                arbitration, CXSCNTL
Receive buffer (x3)      ``tsy_rx_buffer``      Landing, extraction, header
                                                and line stores, credits owed
Router                   ``tsy_router``         Unicast, tree broadcast,
                                                pass-through, local ports
Link agent               ``tsy_link_agent``     The four units above
Request tracker          ``tsy_req_tracker``    192 local misses, home snoops
                                                and recalls
Incoming request engine  ``tsy_req_engine``     96 remote requests, reads
                                                through the local home
Socket token cache       ``tsy_token_cache``    Tokens of remote lines held in
                                                the socket
Home token filter        ``tsy_home_filter``    Tokens of local lines that are
                                                away, writeback sink
Token arrival            ``tsy_token_arrival``  Receiver of ``CLS_RSP`` and
                                                ``CLS_WB`` packets by rule 5
Persistent table         ``tsy_ptable``         8 x 5 entries, activation,
                                                marking, forwarding actions
Mesh interface           ``tsy_mesh_if``        Four channels each way,
                                                credits, node decoding
Control                  ``tsy_ctrl``           APB registers, link and
                                                domain sequencing, errors
=======================  =====================  =============================

A remote read takes this path. The mesh interface passes a cluster's
``MREQ_READ_SHARED`` to the token cache bank of its line, which misses and
allocates a way in a pending state naming a new tracker. The tracker
broadcasts ``OP_GETS`` through the router. At the home socket the router
delivers it to the request engine, which looks it up in the home filter,
takes a token off the home count, reads the line through the local home and
returns ``OP_TOKENS`` with the data. The router of the requesting socket
delivers it to the token-arrival logic, which finds the tracker through the
token cache entry. The tracker completes the fill on the mesh and writes the
final state back through the bank pipeline.

============================================================================
2 Unit Ports
============================================================================

All units have ``clk_i`` and ``rst_ni``. A valid and ready pair transfers
when both are high in one cycle, and a valid never drops, nor does its
payload change, until it is accepted. Every ready, valid and credit output
is low in reset. Types are from ``tsy_pkg``.

2.1 CXS port
------------

``tsy_cxs_port`` carries one CXS TX and one CXS RX interface, whose signals
are those of section I-2.3 for one port. Its other ports are listed below.

==========================  ===  =======================  ===================
Port                        Dir  Type                     Meaning
==========================  ===  =======================  ===================
``link_en_i``               in   logic                    Low forces STOP and
                                                          clears counters
``tx_active_req_i``         in   logic                    Activate TX, low to
                                                          deactivate
``rx_deact_hint_i``         in   logic                    Drives
                                                          CXSRXDEACTHINT
``deact_timeout_i``         in   [15:0]                   DEACTIVATE limit
``tx_state_o``              out  ``tsy_cxs_state_e``      TX state
``rx_state_o``              out  ``tsy_cxs_state_e``      RX state
``tx_deact_hint_o``         out  logic                    CXSTXDEACTHINT seen
``err_o``                   out  ``tsy_link_err_t``       Error pulses
``tx_flit_valid_i``         in   logic                    Flit from packer
``tx_flit_ready_o``         out  logic                    RUN with a credit
``tx_flit_data_i``          in   [511:0]                  Flit data
``tx_flit_cntl_i``          in   ``tsy_cxs_cntl_t``       Flit control
``rx_flit_valid_o``         out  logic                    Flit to the receive
                                                          buffer (no ready)
``rx_flit_data_o``          out  [511:0]                  Flit data
``rx_flit_cntl_o``          out  ``tsy_cxs_cntl_t``       Flit control
``rx_flit_chunk_perr_o``    out  [3:0]                    Byte parity error
                                                          per chunk
``rx_flit_cntl_perr_o``     out  logic                    CXSCNTL or VALID
                                                          parity error
``rx_slot_free_i``          in   logic                    One landing slot
                                                          released
==========================  ===  =======================  ===================

2.2 Flit packer
---------------

``tsy_flit_packer`` stages packets per credit queue, holds the peer's class
credits and builds flits.

==========================  ===  =======================  ===================
Port                        Dir  Type                     Meaning
==========================  ===  =======================  ===================
``socket_id_i``             in   [2:0]                    Own socket
``link_en_i``               in   logic                    Low clears peer
                                                          credits
``lc_up_req_i``             in   logic                    Send one
                                                          ``OP_LC_UP`` per
                                                          rise
``link_up_i``               in   logic                    Class credits
                                                          usable
``crd_idle_i``              in   [7:0]                    Idle cycles before
                                                          ``OP_LC_CREDIT``
``req_starve_i``            in   [7:0]                    Grants before a
                                                          waiting request wins
``pkt_valid_i``             in   [5:0]                    Packet per queue
``pkt_ready_o``             out  [5:0]                    Staging has room
``pkt_i``                   in   ``tsy_pkt_t`` x 6        Packets
``rtn_owed_i``              in   ``tsy_crd_cnt_t``        Credits owed to the
                                                          peer
``rtn_taken_o``             out  ``tsy_crd_cnt_t``        Credits placed in
                                                          packets this cycle
``peer_crd_valid_i``        in   logic                    Credits returned by
                                                          the peer
``peer_crd_i``              in   ``tsy_crd_cnt_t``        Their amounts
``peer_init_valid_i``       in   logic                    Peer's
                                                          ``OP_LC_UP`` seen
``peer_init_i``             in   ``tsy_crd_init_t``       Its initial credits
``tx_flit_valid_o``         out  logic                    Flit to the port
``tx_flit_ready_i``         in   logic                    Port takes it
``tx_flit_data_o``          out  [511:0]                  Flit data
``tx_flit_cntl_o``          out  ``tsy_cxs_cntl_t``       Flit control
``stat_flit_o``             out  logic                    Flit sent
``stat_bytes_o``            out  [6:0]                    Packet bytes in it
``stat_crd_stall_o``        out  logic                    A packet waited for
                                                          class credit
==========================  ===  =======================  ===================

2.3 Receive buffer
------------------

``tsy_rx_buffer`` lands flits, stores packets and owes credits.

==========================  ===  =======================  ===================
Port                        Dir  Type                     Meaning
==========================  ===  =======================  ===================
``link_en_i``               in   logic                    Low clears credits
                                                          owed and peer state
``rx_flit_valid_i``         in   logic                    Flit from the port
``rx_flit_data_i``          in   [511:0]                  Flit data
``rx_flit_cntl_i``          in   ``tsy_cxs_cntl_t``       Flit control
``rx_flit_chunk_perr_i``    in   [3:0]                    Chunk parity errors
``rx_flit_cntl_perr_i``     in   logic                    Control parity error
``rx_slot_free_o``          out  logic                    Landing slot freed
``pkt_valid_o``             out  [5:0]                    Head of each queue
``pkt_o``                   out  ``tsy_pkt_t`` x 6        Head packets, with
                                                          ``crd`` zero
``pkt_pop_i``               in   [5:0]                    Every copy has left
``rtn_owed_o``              out  ``tsy_crd_cnt_t``        Credits owed
``rtn_taken_i``             in   ``tsy_crd_cnt_t``        Credits sent
``peer_crd_valid_o``        out  logic                    Returns received
``peer_crd_o``              out  ``tsy_crd_cnt_t``        Summed per flit
``peer_init_valid_o``       out  logic                    ``OP_LC_UP`` arrived
``peer_init_o``             out  ``tsy_crd_init_t``       Its credits
``peer_up_o``               out  logic                    ``OP_LC_UP`` since
                                                          the link enable
``err_o``                   out  ``tsy_link_err_t``       Error pulses
``link_down_req_o``         out  logic                    Fatal error, take
                                                          the link down
==========================  ===  =======================  ===================

2.4 Router
----------

``tsy_router`` connects three receive buffers, three packers and the local
ports of the four classes, indexed by ``tsy_cls_e``.

==========================  ===  =======================  ===================
Port                        Dir  Type                     Meaning
==========================  ===  =======================  ===================
``socket_id_i``             in   [2:0]                    Own socket
``rx_valid_i``              in   [2:0][5:0]               Heads per port and
                                                          queue
``rx_pkt_i``                in   ``tsy_pkt_t`` [3][6]     Head packets
``rx_pop_o``                out  [2:0][5:0]               Head fully copied
``tx_valid_o``              out  [2:0][5:0]               To packer queues
``tx_pkt_o``                out  ``tsy_pkt_t`` [3][6]     Packets
``tx_ready_i``              in   [2:0][5:0]               Packer queue room
``inj_valid_i``             in   [3:0]                    Local injection
``inj_ready_o``             out  [3:0]                    Taken
``inj_pkt_i``               in   ``tsy_pkt_t`` x 4        Packets
``dlv_valid_o``             out  [3:0]                    Local delivery
``dlv_ready_i``             in   [3:0]                    Sink takes it
``dlv_pkt_o``               out  ``tsy_pkt_t`` x 4        Packets
==========================  ===  =======================  ===================

2.5 Link agent
--------------

``tsy_link_agent`` wraps the four link units. Its CXS ports are the top-level
CXS ports of section I-2.3, and its local ports are those of the router. Its
control and status ports are listed below.

==========================  ===  =======================  ===================
Port                        Dir  Type                     Meaning
==========================  ===  =======================  ===================
``socket_id_i``             in   [2:0]                    Own socket
``link_en_i``               in   [2:0]                    ``LINK_EN``
``link_req_i``              in   [2:0]                    ``LINK_REQ``
``link_up_i``               in   [2:0]                    ``LINK_UP``
``link_deact_hint_i``       in   [2:0]                    ``DEACT_HINT``
``deact_timeout_i``         in   [15:0]                   ``DEACT_TIMEOUT``
``crd_idle_i``              in   [7:0]                    ``CRD_IDLE``
``req_starve_i``            in   [7:0]                    ``REQ_STARVE``
``link_ack_o``              out  [2:0]                    ``LINK_ACK``
``link_down_o``             out  [2:0]                    ``LINK_DOWN``
``tx_state_o``              out  ``tsy_cxs_state_e`` x 3  ``TX_STATE``
``rx_state_o``              out  ``tsy_cxs_state_e`` x 3  ``RX_STATE``
``err_o``                   out  ``tsy_link_err_t`` x 3   Error pulses
``stat_flit_o``             out  [2:0]                    Counter events
``stat_bytes_o``            out  [2:0][6:0]               Counter events
``stat_crd_stall_o``        out  [2:0]                    Counter events
==========================  ===  =======================  ===================

2.6 Coherence units
-------------------

The coherence units talk over valid and ready channels named by what they
carry. Their main interfaces are listed below.

.. list-table:: Coherence unit interfaces
   :header-rows: 1
   :widths: 22 22 56

   * - Unit
     - Connects to
     - Content
   * - Mesh interface
     - Mesh ports, tracker, engine, token cache, home filter
     - Decoded cluster requests and home snoops by line, responses and data
       by ``txn``, outbound flits with credit counters per channel
   * - Token cache
     - Tracker, engine, token arrival, persistent table
     - Lookups and updates of remote lines, with results naming the line's
       agent, the tokens held and the presence vector
   * - Home filter
     - Tracker, engine, token arrival, persistent table
     - Lookups and updates of local lines, writeback sink, write-pending,
       recall requests
   * - Request tracker
     - Token cache, mesh interface, router injection, persistent table
     - Miss allocation, broadcasts, token and data collection, cluster
       snoops and fills, timeouts and escalation
   * - Request engine
     - Router delivery, token cache, home filter, mesh interface,
       persistent table
     - Remote requests and forwarding actions, reads and writes to the local
       home, responses
   * - Token arrival
     - Router delivery of ``CLS_RSP`` and ``CLS_WB``
     - Rule 5 of section I-5.2, using the persistent table's lookup and the
       token cache or home filter entry to find the receiver
   * - Persistent table
     - Router persistent port, tracker miss slots, home filter recall,
       agents
     - Activations and deactivations, active-entry lookup, marked query,
       forwarding actions
   * - Control
     - APB, link agent, every unit's error and counter events
     - Register file, error records, interrupt

============================================================================
3 Pipelines
============================================================================

3.1 Token cache bank
--------------------

The token cache has eight banks of 256 sets by 16 ways. The bank is chosen by
three bits of a hash of the line address, and the set by eight more. Each way
is its own single-port RAM behind ``tsy_ram_1rw``, so one way can be written
without a mask. A way holds the fields below, protected by SECDED per way.

==============  ====  =======================================================
Field           Bits  Meaning
==============  ====  =======================================================
tag             35    Line address bits not implied by bank and set
state           2     Invalid, pending, valid, fenced
tokens          4     Tokens held, 0 to 8
owner           1     Owner token held
dirty           1     Line newer than memory
presence        16    Clusters with a copy
responsible     4     Cluster with write-back responsibility
resp_valid      1     Such a cluster exists
agent_kind      2     None, tracker or request-engine entry
agent           8     Tracker or entry index
==============  ====  =======================================================

Every operation on a remote line's socket state passes through the bank
pipeline of its line, which serializes them. The stages are listed below.

======  ===================================================================
Stage   Work
======  ===================================================================
T0      Arbitration among replay, agent updates, persistent forwarding
        actions, remote requests and cluster requests, in that priority,
        with round-robin between the last two. Nothing issues whose RAM
        read would fall in a cycle in which T5 writes.
T1      RAM read of the 16 ways of the set.
T2      Raw tag compare of every way, in parallel with the SECDED syndrome
        of every way.
T3      Hit way select and state decode. Victim choice among the ways
        below ``TC_WAY_LIMIT``, an invalid one first, else a valid one
        without an agent, taken round-robin per bank. Error summary.
T4      Action by the token tables of section 5. Tracker and engine
        entries are allocated here. On a correctable error the action is
        dropped and the corrected set is written back. The operation and
        every younger operation of the same set in T1 to T3 are dropped and
        re-enter at T0 as replays, in their original order. On an
        uncorrectable error the set is written as fenced.
T5      Write of the changed way, and the result to the requesting unit.
        Entries released by the operation are freed with this write.
======  ===================================================================

A write in T5 is bypassed to every younger operation of the same set in T2
to T4, which replaces its copy of the written way. The written tags are also
compared with the line of each of those operations in the same cycle, and
the result replaces its hit vector, so a line allocated one cycle after a
younger lookup was compared is still found (and never allocated twice). The
written set is registered at T5, which leaves that compare a full cycle.
Operations of one line therefore see every earlier decision without
stalling. Replays enter ahead of everything else, so a line's order is kept
across a corrected error. The write-back of a corrected set carries the set
as bypassed, never the older corrected read, so it cannot undo a newer
write.

A miss that allocates writes the way as pending and names the new tracker.
A remote request that meets a line pending on a tracker or held by one is
deferred behind it, and one that meets a line held by a request-engine
entry, or finds no free entry, is ignored (rule 3 of section I-5.2). A
local miss that meets a line held by a request-engine entry, or finds no
free tracker or victim, replays. When the victim chosen for a fill is held by
a cluster, the bank starts its eviction through a tracker before the fill
completes.

3.2 Home filter bank
--------------------

The home filter has four banks of 512 sets by 16 ways, in the same pipeline
as the token cache (stages H0 to H5 matching T0 to T5). A way holds the tag,
a state (invalid, valid, fenced), the tokens at home (0 to 8, where eight
is held only while write-pending), the owner token at home, write-pending,
and the local agent. A miss means all eight
tokens are at home. An allocation that finds its set full evicts a way without an agent,
taken round-robin, by a recall in the recall entry of the
persistent table. ``OP_TOKENS`` that bring the count to eight free the way,
once any write-pending has been acknowledged.

3.3 Receive buffer
------------------

A received flit passes through these stages, one flit per cycle without
stalling.

=======  ===================================================================
Stage    Work
=======  ===================================================================
Land     The flit and its parity flags are written into the 16-flit landing
         buffer of flops.
Extract  Starts and ends are split by CXSCNTL, header chunks are decoded,
         and the line of a straddling packet is assembled across flits.
Commit   Header slots are taken from the free list of the bank named in
         ``hdr.bank``, line slots from the line free list, and the slot
         indices are pushed on the queue ``cq_of(cls, lane)``. Link-control
         packets and every ``hdr.crd`` are consumed here.
Queue    The head of each queue is read from the header banks (one read per
         bank per cycle) and the line array (one read per cycle).
Head     Decoded head packets with their lines are held in registers for the
         router, and a pop frees the slots and owes the credits.
=======  ===================================================================

3.4 Router and packer
---------------------

The router keeps a copy mask per receive-buffer head, set from the routing
rules of section I-3.8, and pops the head when every copy has been accepted.
Each credit queue has its own path from every input to every packer queue and
local sink, so no queue waits on another. Injection is staged per class. The
router writes ``lane`` of an injected request from ``lane_of(addr)``.

The packer keeps a staging queue per credit queue. Its scheduler picks at
most two starts per flit among queues whose head packet is complete and whose
credits are held, with round-robin among persistent, response and writeback
ahead of the request lanes, and a request lane that has waited
``REQ_STARVE`` grants winning the next start. The build stage places chunks,
fills ``bank`` and ``crd``, and forms CXSCNTL. A header or line found
uncorrectable in staging ends its packet with ENDERROR.

3.5 Latency
-----------

The budget of an unloaded traversal is listed below. Each figure includes the
SECDED stages and the split compare of the pipelines above.

=================================  ===========
Traversal                          Cycles
=================================  ===========
Mesh to link                       14
Link to link (pass-through)        10
Link to mesh                       14
Limit for any traversal            24
=================================  ===========

============================================================================
4 Credit Loops
============================================================================

Each loop is sized so that the credits in flight cover its round trip.

.. list-table:: Credit loops
   :header-rows: 1
   :widths: 22 18 60

   * - Loop
     - Credits
     - Sizing
   * - CXS flits
     - 15 per port
     - The landing buffer holds 16 flits and drains one a cycle, so 15
       credits never overflow it. The port returns a credit the cycle after
       a slot frees.
   * - Class headers
     - 256 per link
     - A link carries about 1.6 packets a cycle at the throughput target,
       and the loop of two 40-cycle hops plus the pipelines is about 100
       cycles, so about 160 headers are in flight. Reserves keep each queue
       moving (section I-3.7).
   * - Header banks
     - 128 per bank
     - Two starts of one flit use different banks, so both banks fill
       evenly and neither can run out while header credits remain.
   * - Class data
     - 64 per link
     - Only responses and writebacks carry lines, about 0.5 a cycle per
       link.
   * - Mesh channels
     - 15 per channel each way
     - Counters of ``MESH_CRD_W`` bits. The mesh interface returns a credit
       when its input queue entry is taken.
   * - Home-snoop reserve
     - 16 tracker entries
     - The snoop channel's 15 credits never exceed ``TRK_SNOOP_RSV``, so a
       home snoop always finds a tracker entry.
   * - Persistent forwarding
     - 8 engine entries
     - ``RQE_PERSIST_RSV`` entries serve only forwarding actions, so a full
       engine never blocks a persistent request.

============================================================================
5 Token Tables
============================================================================

5.1 Remote lines held in a socket
---------------------------------

The table below gives, for a socket that is not the line's home, what it
sends and what it keeps. ``t`` is its token count and ``O`` the owner token.
"Copies invalidated" means ``MSNP_UNIQUE`` or ``MSNP_CLEAN_INV`` to every
present cluster, with the data taken from the responsible copy.

.. list-table:: Token cache holder
   :header-rows: 1
   :widths: 22 16 34 28

   * - Request
     - Holder
     - Sent
     - Holder after
   * - Transient ``OP_GETS``
     - No ``O``
     - Nothing
     - Unchanged
   * - Transient ``OP_GETS``
     - ``O``, ``t`` >= 2
     - One non-owner token and the data (``MSNP_SHARED`` to the responsible
       copy)
     - ``t - 1`` with ``O``, copies unchanged
   * - Transient ``OP_GETS``
     - ``O``, ``t`` = 1
     - ``O`` with data and dirty, copies invalidated
     - No entry
   * - Transient ``OP_GETM``
     - ``t`` >= 1, no ``O``
     - ``t`` tokens, copies invalidated
     - No entry
   * - Transient ``OP_GETM``
     - ``O``
     - ``t`` tokens with ``O``, data and dirty, copies invalidated
     - No entry
   * - Another socket's persistent write
     - ``t`` >= 1
     - As transient ``OP_GETM``, then every token reaching the socket goes
       home
     - No entry
   * - Another socket's persistent read
     - ``O``, ``t`` >= 2
     - ``O`` with data and dirty, the responsible copy invalidated
     - ``t - 1`` without ``O``, other copies kept as ``MST_SC``
   * - Another socket's persistent read
     - ``O``, ``t`` = 1
     - ``O`` with data and dirty, copies invalidated
     - No entry
   * - Another socket's persistent read
     - No ``O``
     - Nothing
     - Unchanged
   * - Token cache eviction
     - ``t`` >= 1
     - All tokens, with data and dirty when ``O``, on ``CLS_WB`` home,
       copies invalidated. Under another socket's persistent request, as
       that request takes them (section I-6).
     - No entry
   * - Last cluster copy leaves
     - ``t`` >= 1
     - All tokens home, with the written data when ``O``
     - No entry
   * - Responsible copy written back, others remain
     - ``O``, ``t`` >= 2
     - ``O`` with the data and dirty on ``CLS_WB`` home
     - ``t - 1`` without ``O``
   * - Responsible copy written back, others remain
     - ``O``, ``t`` = 1
     - ``O`` with data and dirty home, copies invalidated
     - No entry

The token cache is inclusive of the clusters, so an entry left with tokens
and no cluster copy sends its tokens home as in the last-copy row.

5.2 Local lines at the home
---------------------------

The table below gives the same for the line's home socket. ``h`` is the count
of tokens at home from the home filter (eight on a miss). Data is read through
the local home by a request-engine entry, with ``MREQ_READ_UNIQUE`` where
local copies must be invalidated and ``MREQ_READ_SHARED`` otherwise.

.. list-table:: Home filter holder
   :header-rows: 1
   :widths: 22 16 34 28

   * - Request
     - Home holds
     - Sent
     - Home after
   * - Transient ``OP_GETS``
     - ``O``, ``h`` >= 2
     - One non-owner token and the data (read shared)
     - ``h - 1`` with ``O``
   * - Transient ``OP_GETS``
     - ``O``, ``h`` = 1
     - ``O`` with data and dirty (read unique)
     - ``h`` = 0
   * - Transient ``OP_GETS``
     - No ``O``
     - Nothing
     - Unchanged
   * - Transient ``OP_GETM``
     - ``O``
     - ``h`` tokens with ``O``, data and dirty (read unique)
     - ``h`` = 0
   * - Transient ``OP_GETM``
     - ``h`` >= 1, no ``O``
     - ``h`` tokens (read unique, data dropped)
     - ``h`` = 0
   * - Another socket's persistent write
     - ``h`` >= 1
     - As transient ``OP_GETM``, and tokens arriving later are forwarded
     - ``h`` = 0
   * - Another socket's persistent read
     - ``O``
     - ``O`` with data and dirty (read shared when ``h`` >= 2, else read
       unique)
     - ``h - 1`` without ``O``
   * - ``OP_TOKENS`` arrives, no persistent request of another socket
     - Any
     - Nothing. Dirty data is written with ``MREQ_WRITE_LINE`` and the way
       is write-pending until acknowledged, also when a tracker takes the
       tokens.
     - ``h`` plus the tokens, with ``O`` if carried

5.3 Requester
-------------

A tracker completes a read when it holds at least one token and valid data,
and a write when it holds all eight and the data. It grants the cluster its
state by section I-4.4 and writes the token cache entry with the tokens it
collected. A persistent request that completes serves the local requests
queued on its line, then deactivates.

============================================================================
6 Persistent Table
============================================================================

``tsy_ptable`` holds 40 entries (eight sockets by ``PT_ENTRIES``), each with
valid, marked, write and a line address, and compares a line against all of
them in one stage. Updates pass through one pipeline in order, so messages
from the router, the tracker's slots and the filter's recall entry are
applied one at a time. The operations are listed below.

=================  ===========================  =============================
Operation          Table change                 Result
=================  ===========================  =============================
Activate           Set the entry valid with     A forwarding action when the
                   its line and write flag.     line's active entry changes.
                   An own activate is also
                   broadcast.
Deactivate         Clear the entry and mark     A forwarding action naming the
                   every other valid entry of   new active entry, or none.
                   the line. An own deactivate
                   is also broadcast.
Lookup             None                         Active entry of the line:
                                                socket, slot and write flag.
Query              None                         Whether a marked entry of the
                                                line exists, checked before
                                                an own activate.
=================  ===========================  =============================

Lookups and queries answer after a fixed three cycles and cannot be refused.
The active entry of a line is the
valid entry of the lowest socket number. A
forwarding action goes to the agent holding the line's state, found through
the token cache or home filter entry, or to the bank pipeline when no agent
holds it. Actions are queued in order. The table stops accepting updates while the
action queue is full, which holds back only the persistent class, because
it has its own credits.

============================================================================
7 Reset
============================================================================

Reset clears every control register, counter, free list, queue pointer,
credit counter and table entry, and leaves the CXS ports in STOP. RAM
contents are not reset. After reset each token cache and home filter bank
writes every set as invalid with a valid check code, which takes 256 cycles
for the token cache and 512 for the home filter. Lookups wait until the sweep
has finished, while the mesh interface already accepts flits on the credits
it has returned. The receive stores need no sweep, because their free lists
are reset and a slot is written before it is read.

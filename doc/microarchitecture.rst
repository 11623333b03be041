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
Socket token cache       ``tsy_tcache``         Tokens of remote lines held in
                                                the socket
Home token filter        ``tsy_hfilter``        Tokens of local lines that are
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

The top module ``tsy_scb`` connects the units by name. The router's three
request sinks feed the intake lanes of the request engine, its persistent
sink feeds the persistent table, and its response and writeback sinks feed
the token arrival logic. Requests are injected by the tracker and persistent
messages by the table. Responses come from the engine and from the
tracker's capacity evictions, and tokens home on ``CLS_WB`` from the tracker
and the token arrival logic. Each class has a round-robin merge
(``tsy_scb_merge``), which holds its pick until the router takes it. The
token cache and home filter take their line counts from the parameters
``TC_LINES_INST`` and ``HF_LINES_INST``, which the control unit reports in
``CONFIG``.

A remote read takes this path. The mesh interface passes a cluster's
``MREQ_READ_SHARED`` to the tracker, which acquires the line in the token
cache. The bank misses and allocates a way, pending and bound to the
tracker. The tracker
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
``err_o``                   out  ``tsy_link_err_t``       Error counts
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

A CXSVALIDCHK error in a cycle without CXSVALID may be a lost flit. The
receiver passes it on as an empty flit, with CXSCNTL zero and
``rx_flit_cntl_perr_o`` set, so the receive buffer takes the link down as
for the same error in a flit cycle and in order with the flits before it.
The empty flit takes the sixteenth landing slot, above the 15 CXS credits,
and is passed on only while that slot is free. A second one in that time
finds the link already on its way down.

2.2 Flit packer
---------------

``tsy_flit_packer`` stages packets per credit queue, holds the peer's class
credits and builds flits.

==========================  ===  =======================  ===================
Port                        Dir  Type                     Meaning
==========================  ===  =======================  ===================
``socket_id_i``             in   [2:0]                    Own socket
``peer_id_i``               in   [2:0]                    Neighbor on the
                                                          port
``link_en_next_i``          in   logic                    Next cycle's link
                                                          enable, low clears
                                                          peer credits
``lc_up_req_i``             in   logic                    Send one
                                                          ``OP_LC_UP`` per
                                                          rise
``link_up_next_i``          in   logic                    Next cycle's
                                                          ``LINK_UP``, class
                                                          credits usable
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
``tx_packet_open_o``        out  logic                    A sent flit left a
                                                          packet unfinished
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
``err_o``                   out  ``tsy_link_err_t``       Error counts
``link_down_req_o``         out  logic                    Fatal error, take
                                                          the link down (level)
``rx_empty_o``              out  logic                    No stored or partial
                                                          packet, 1 in reset
==========================  ===  =======================  ===================

2.4 Router
----------

``tsy_router`` connects three receive buffers, three packers and the local
ports. Local injection has one port per class, indexed by ``tsy_cls_e``.
Local delivery has one sink per credit queue, indexed by ``tsy_cq_e``, and a
second sink for each request lane, indexed by lane. The parameter
``REQ_SINKS`` (default ``LANE_SINKS``, 2) sets the sinks in use per request
lane, and a value of 1 holds every second sink idle.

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
``inj_idle_o``              out  1                        No injected packet
                                                          staged
``dlv_valid_o``             out  [5:0]                    Local delivery
``dlv_ready_i``             in   [5:0]                    Sink takes it
``dlv_pkt_o``               out  ``tsy_pkt_t`` x 6        Packets
``dlv_req2_valid_o``        out  [2:0]                    Second sink of each
                                                          request lane
``dlv_req2_ready_i``        in   [2:0]                    Sink takes it
``dlv_req2_pkt_o``          out  ``tsy_pkt_t`` x 3        Packets
==========================  ===  =======================  ===================

2.5 Link agent
--------------

``tsy_link_agent`` wraps the four link units. Its CXS ports are the top-level
CXS ports of section I-2.3, and its local ports and ``REQ_SINKS`` are those
of the router. The six request sinks, two for each lane (``CQ_REQ0`` to
``CQ_REQ2`` on ``dlv_*`` and the lanes of ``dlv_req2_*``), carry only the
header and feed slots 0 and 1 of the request engine's intake lanes. ``CQ_PER`` goes to the
persistent table, and ``CQ_RSP`` and ``CQ_WB`` go to the token arrival
logic. Its control and status ports are listed below.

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
``rx_empty_o``              out  [2:0]                    ``RX_EMPTY``
``peer_deact_hint_o``       out  [2:0]                    ``PEER_DEACT_HINT``
``staged_idle_o``           out  1                        No packet staged
``tx_state_o``              out  ``tsy_cxs_state_e`` x 3  ``TX_STATE``
``rx_state_o``              out  ``tsy_cxs_state_e`` x 3  ``RX_STATE``
``err_o``                   out  ``tsy_link_err_t`` x 3   Error counts
``stat_flit_o``             out  [2:0]                    Counter events
``stat_bytes_o``            out  [2:0][6:0]               Counter events
``stat_crd_stall_o``        out  [2:0]                    Counter events
==========================  ===  =======================  ===================

The link agent holds a port's CXS activation request while
``tx_packet_open_o`` is high, so an orderly link-down never cuts a packet.
A ``link_down_req_o`` from a receive buffer sets a fault that keeps the
port's internal link enable low until software clears ``LINK_EN``.
``link_ack_o`` is the internal link enable with both directions in RUN and
``peer_up_o``. ``link_down_o`` is a register that is 1 out of reset, clears
in the cycle after ``link_ack_o`` and is set again when either direction
leaves RUN or the internal link enable falls. A port whose internal link
enable is low or whose CXS port raises ``halt_o`` after a link error is
absent (section 3.4). ``staged_idle_o`` is high while the router's injection
FIFOs are empty, no packer holds a staged packet or a flit on its way to the
CXS port, every present port has all its class credits back, and every
receive buffer is empty. Because link-control credit returns also pass
through the packer, it can fall for a few cycles after the last packet while
owed credits are returned.

2.6 Persistent table
--------------------

``tsy_ptable`` takes updates from three sources in turn, and answers
lookups and queries. Its ports are listed below.

===========================  ===  ===========================  ==============
Port group                   Dir  Peer                         Content
===========================  ===  ===========================  ==============
``persist_*``                in   Router delivery of           Remote
                                  ``CLS_PER``                  ``OP_PACT`` and
                                                               ``OP_PDEACT``
``inject_*``                 out  Router injection of          Own broadcasts,
                                  ``CLS_PER``                  4 deep
``miss_*``                   in   Request tracker              Activate or
                                                               deactivate of
                                                               slots 0 to 3
``recall_*``                 in   Request tracker, home path   Activate or
                                                               deactivate of
                                                               slot 4, always
                                                               a write
``lookup_*``                 in,  Engine request sinks 0 to   Active entry
                             out  5, token arrival, tracker    of a line,
                                                               eight ports
``query_*``                  in,  Request tracker              Marked entry
                             out                               of a line
``action_*``                 out  Request engine, through the  Forwarding
                                  action merge                 actions, 8 deep
``idle_o``                   out  Control                      Table quiet
===========================  ===  ===========================  ==============

An action (``tsy_ptable_action_t``) carries the line, whether it has an
active entry, and that entry's socket, slot and write flag. The table's
actions go straight to the engine's action input. The top merges the kicks
of token arrival and the tracker, round-robin (``tsy_scb_merge``), into the
engine's separate kick input, because the engine treats a kick as a hint and
a table action as the state of the table. Section 6 gives the timing.

2.7 Mesh interface
------------------

``tsy_mesh_if`` decodes the four receive channels into streams for the
coherence units and merges their streams onto the four transmit channels.
Every stream is a valid and ready pair with a payload type from
``tsy_mesh_pkg``. The streams are listed below.

.. list-table:: Mesh interface streams
   :header-rows: 1
   :widths: 28 22 18 32

   * - Stream
     - Payload
     - Peer
     - Content
   * - ``tracker_req``
     - ``tsy_mesh_creq_t``
     - Tracker (in)
     - Cluster requests that passed the checks
   * - ``tracker_home_snoop``
     - ``tsy_mesh_hsnp_t``
     - Tracker (in)
     - Home snoops
   * - ``tracker_ack``
     - ``tsy_mesh_cack_t``
     - Tracker (in)
     - Cluster ``MRSP_COMP_ACK``
   * - ``tracker_write_data``
     - ``tsy_mesh_cwdat_t``
     - Tracker (in)
     - Cluster write-back data
   * - ``engine_read_data``
     - ``tsy_mesh_erdat_t``
     - Engine (in)
     - ``MDAT_COMP_DATA`` of an engine read
   * - ``engine_write_ack``
     - entry index
     - Engine (in)
     - ``MRSP_WRITE_ACK`` of an engine write
   * - ``filter_write_ack``
     - write buffer index
     - Home filter (in)
     - ``MRSP_WRITE_ACK`` of a filter write
   * - ``engine_req``
     - ``tsy_mesh_ereq_t``
     - Engine (out)
     - Reads and writes to the local home
   * - ``filter_req``
     - ``tsy_mesh_freq_t``
     - Home filter (out)
     - ``MREQ_WRITE_LINE`` to the local home
   * - ``tracker_rsp``
     - ``tsy_mesh_crsp_t``
     - Tracker (out)
     - ``MRSP_COMP``, ``MRSP_RETRY``, ``MRSP_ERROR`` to a cluster
   * - ``tracker_home_rsp``
     - ``tsy_mesh_hrsp_t``
     - Tracker (out)
     - Home snoop answers without data
   * - ``engine_ack``
     - entry index
     - Engine (out)
     - ``MRSP_COMP_ACK`` to the local home
   * - ``tracker_data``
     - ``tsy_mesh_cdat_t``
     - Tracker (out)
     - ``MDAT_COMP_DATA`` to a cluster
   * - ``tracker_home_data``
     - ``tsy_mesh_hdat_t``
     - Tracker (out)
     - Home snoop answers with data
   * - ``engine_write_data``
     - ``tsy_mesh_ewdat_t``
     - Engine (out)
     - Write data of an engine write
   * - ``filter_write_data``
     - ``tsy_mesh_fwdat_t``
     - Home filter (out)
     - Write data of a filter write
   * - ``tracker_snoop``, ``engine_snoop``
     - ``tsy_mesh_snp_req_t``
     - Tracker, engine (out)
     - One snoop of every cluster in a presence vector
   * - ``tracker_snoop_done``, ``engine_snoop_done``
     - ``tsy_mesh_snp_done_t``
     - Tracker, engine (in)
     - Merged answers of one snoop request
   * - ``err_o``
     - ``tsy_mesh_err_t``
     - Control (pulse)
     - Refused cluster request, code 0x11 or 0x12

The sinks of ``tracker_ack``, ``tracker_write_data``, ``engine_read_data``,
``engine_write_ack`` and ``filter_write_ack`` may stall but must never stop
for good, because these flits share channel credits with snoop answers. The
tracker must discard write-back data that matches no entry, which follows a
refused write-back.

The snoop fan-out has 32 slots (``SNOOP_SLOTS``), of which the tracker and
the engine may each hold at most 24, so neither blocks the other. Snoops
leave one a cycle, oldest first. A request with an empty presence vector
completes at once. A completion carries the line, the dirty and poison flags
from the data answer, and the state of every cluster, with ``MST_I`` for
clusters that were not snooped.

While ``quiesce_req_i`` is high the request channel returns no credit.
The credits of requests popped meanwhile are owed and leave one a cycle once
it falls. Each request is checked as it enters the queue, so one accepted
just before the quiesce still waits there, and ``idle_o`` stays low while
such a request or a home snoop waits, or while any unit offers a flit to the
mesh. Refusals do not hold ``idle_o`` low.

2.8 Token cache and home filter
-------------------------------

``tsy_tcache`` and ``tsy_hfilter`` share one banked tag array. Each has a set
of requester ports (8 for the token cache, 4 for the home filter), each a
request stream and a response stream, a banked intake port, ``ready_o``,
which is low while the sets are cleared after reset, and ``err_o``. The
token cache also posts victims of sets above the way limit on
``post_valid_o`` and ``post_addr_o`` (section 3.1). A
requester port takes a request into a queue of two per bank, and its ready
depends only on the queue of the bank that the presented request goes to,
so a busy bank holds back only that port's requests to it. Requests of one
port to one bank leave their queue in order, and every request of a line
goes to the line's bank, so each port's requests of one line are served in
order.

The banked intake port has one request stream and one response stream per
bank, each with the request or response fields of a requester port. The
token cache names them ``tc_ik_*`` and the home filter ``hf_ik_*``, and each
is indexed by bank. A request on stream ``b`` must be for a line of bank
``b``, as ``tsy_tag_pkg::tag_bank`` gives it. Each stream has its own
queue of two in its bank, so a bank takes at most one intake request a
cycle. The ports are listed below, with ``B`` the number of banks and ``T``
the token cache (``tc``) or home filter (``hf``).

.. list-table:: Banked intake port
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``T_ik_req_valid_i``
     - in
     - ``[B-1:0]``
     - Request for a line of the bank
   * - ``T_ik_req_ready_o``
     - out
     - ``[B-1:0]``
     - Room in the bank's intake queue
   * - ``T_ik_req_i``
     - in
     - ``tsy_tc_req_t`` or ``tsy_hf_req_t`` ``[B-1:0]``
     - Operation, line, ``id``, agent and fields
   * - ``T_ik_rsp_valid_o``
     - out
     - ``[B-1:0]``
     - Response of the bank
   * - ``T_ik_rsp_ready_i``
     - in
     - ``[B-1:0]``
     - Response taken
   * - ``T_ik_rsp_o``
     - out
     - ``tsy_tc_rsp_t`` or ``tsy_hf_rsp_t`` ``[B-1:0]``
     - Status, line, way, state, agent and fields

The bank of a line is ``tag_bank(addr, BANK_W, SET_W)`` with ``BANK_W`` and
``SET_W`` from ``tag_bank_w(BANKS)`` and ``tag_set_w(LINES, WAYS, BANKS)``
of the same package. A request carries an
operation, the line, an 8-bit ``id`` returned with the response, the agent
(``tsy_agent_t``) and the fields to write. The agent kinds are none, tracker,
request-engine entry, and port. A port agent is a requester port bound for a
short read-modify-write (index 0 to 7), or one of the token cache's 32
eviction slots (index 32 to 63, ``TC_EVICT_AGENT_BASE``). The operations are
listed below.

================  ============================================================
Operation         Effect
================  ============================================================
``TOP_LOOKUP``    Reads the line's way. No change.
``TOP_ACQUIRE``   Binds the agent to the line's way, or allocates a free way
                  below the way limit for it. The token cache allocates a
                  way as pending with empty fields, the home filter as valid
                  with all eight tokens and the owner token home. An
                  eviction slot never allocates, and may be named the set's
                  next victim instead (section 3.1).
``TOP_WRITE``     Writes the fields of a way bound to the same agent.
``TOP_RELEASE``   Writes the fields and unbinds the agent. The way is freed
                  instead when the fields show nothing left (no tokens and no
                  cluster copy in the token cache, all eight tokens home and
                  no write pending in the home filter).
``TOP_FILL``      As ``TOP_ACQUIRE``, but a line without a way may take any
                  free way, above the way limit too. When the set already
                  holds as many lines as the limit allows, the set's victim
                  is named in the response.
``TOP_RETURN``    Home filter only. Adds the request's tokens to the line's
                  unbound way and ORs in its owner token. The way is freed
                  when all eight tokens are then home with no write pending.
                  A way bound to an agent is left as it is and the agent is
                  returned, so that the tokens can be delivered to it.
================  ============================================================

Every response carries a status, the line, the way, and its state, agent
and fields. The statuses are listed below.

====================  ===========================================================
Status                Meaning
====================  ===========================================================
``TRS_OK``            Lookup hit, or write or release done
``TRS_MISS``          Lookup, or an eviction slot's acquire, found no way
``TRS_ACQUIRED``      A valid way is now bound to the agent
``TRS_ALLOCATED``     A new way was allocated and bound
``TRS_BUSY``          The way is bound to another agent, which is returned
``TRS_SET_FULL``      No free way. The victim's line and fields are returned for
                      the requester to evict, and nothing changes. An eviction
                      slot gets it with the set's next victim.
``TRS_SET_BUSY``      No free way and every way below the limit has an agent
``TRS_NOT_BOUND``     Write or release by an agent that does not hold the way
``TRS_FREED``         Release or token return freed the way
``TRS_POISON``        The set is fenced after an uncorrectable error
``TRS_ALLOC_VICTIM``  A fill allocated and bound a new way, and the set holds
                      more lines than the limit. The victim's line, way, state,
                      agent and fields are returned as for ``TRS_SET_FULL``.
``TRS_ALLOC_OVER``    A fill allocated and bound a new way, and the set holds
                      more lines than the limit, none of which can be named.
                      The new way is returned as for ``TRS_ALLOCATED``.
====================  ===========================================================

Both arrays drive ``freed_o`` (``tsy_tag_freed_t [B-1:0]``), one event a
bank a cycle taken from stage 5 of the bank pipeline, with the bank and set
of a way just freed. Every ``TRS_FREED`` answer raises it: a token return
that brings all eight tokens home with no write pending, a release that
frees, and the release that ends a recall or an eviction. ``tsy_scb`` names
the home filter's events ``hf_freed``, for the request engine's entries that
wait on a full set, and the token cache's ``tc_freed``, for the tracker's
fills that wait on a set.

2.9 Request tracker, request engine and token arrival
-----------------------------------------------------

These three units exchange tokens, cancels and done pulses among themselves
and own fixed requester ports of the tag arrays. The token cache ports are
3 for token arrival, 4 and 5 for the tracker's local misses and copies, 6
for engine entries and 7 for persistent forwarding. The home filter ports
are 1 for token arrival, 2 for the tracker's home snoops and 3 for engine
entries. The engine intake owns the banked intake ports of both arrays,
and token cache ports 0 to 2 and home filter port 0 are unused. The
tracker's recall victims come from the set-full answers of every home filter
port, and the intake's acquire answers, one bank a cycle, are watched in
place of home filter port 0. Tracker entries 0 to 191 serve local misses and
192 to 207 home snoops, and a broadcast's requester tag is the tracker entry index. A done
pulse carries one entry a cycle and has no ready.

``tsy_req_tracker`` is the home proxy. Its ports besides the straps
``socket_id_i``, ``home_lsb_i`` and ``req_timeout_i`` are listed below.

.. list-table:: Request tracker ports
   :header-rows: 1
   :widths: 26 8 30 36

   * - Port group
     - Dir
     - Peer
     - Content
   * - ``req_*``, ``home_snoop_*``, ``ack_*``, ``write_data_*``
     - in
     - Mesh interface
     - Cluster requests, home snoops, acks, write-back data
   * - ``rsp_*``, ``home_rsp_*``, ``data_*``, ``home_data_*``
     - out
     - Mesh interface
     - Answers to clusters and the local home
   * - ``snoop_*``, ``snoop_done_*``
     - out, in
     - Mesh interface
     - Cluster snoops and results
   * - ``tc_*`` [1:0]
     - out
     - Token cache ports 5, 4
     - Misses, copies
   * - ``hf_*``
     - out
     - Home filter port 2
     - Home snoops
   * - ``inject_req_*``
     - out
     - Router ``CLS_REQ``
     - Broadcasts
   * - ``inject_wb_*``
     - out
     - Writeback merge
     - Tokens home
   * - ``inject_rsp_*``
     - out
     - Response merge
     - Evicted tokens for a persistent requester
   * - ``tokens_*``
     - in
     - Token arrival
     - ``OP_TOKENS`` for an entry
   * - ``cancel_*``
     - out
     - Request engine
     - Give up an engine entry
   * - ``done_*`` [1:0]
     - out
     - Request engine
     - Entry unbound (miss, home)
   * - ``engine_done_*``
     - in
     - Request engine
     - Entry unbound
   * - ``home_write_*``
     - out, in
     - Token arrival
     - Dirty home lines and their done
   * - ``miss_*``, ``query_*``
     - out
     - Persistent table
     - Slots and marked lines
   * - ``recall_*``
     - out
     - Persistent table
     - Recall entry, activate and deactivate
   * - ``hf_watch_*`` [3:0]
     - in
     - Home filter responses
     - Victims of full sets, from every port
   * - ``retry_o``, ``escalation_o``, ``recall_o``
     - out
     - Control
     - Counter events
   * - ``idle_o``
     - out
     - Control
     - No entry busy

``tsy_req_engine`` is the request proxy. It takes two request sinks of each
of the three lanes (``req_*`` [2:0][1:0], header only) from the router. Its
other ports are listed below.

.. list-table:: Request engine ports
   :header-rows: 1
   :widths: 26 8 30 36

   * - Port group
     - Dir
     - Peer
     - Content
   * - ``tc_ik_*`` [``TC_BANKS``-1:0]
     - out
     - Token cache, one stream per bank
     - Intake lookups
   * - ``hf_ik_*`` [``HF_BANKS``-1:0]
     - out
     - Home filter, one stream per bank
     - Intake acquires
   * - ``tc_*`` [1:0]
     - out
     - Token cache ports 7, 6
     - Entries, forwarding
   * - ``hf_*``
     - out
     - Home filter port 3
     - Entries
   * - ``hf_freed_i`` [``HF_BANKS``-1:0]
     - in
     - Home filter, one event per bank
     - Freed ways, by bank and set
   * - ``mesh_req_*``, ``write_data_*``, ``ack_*``
     - out
     - Mesh interface
     - Reads and writes to the local home
   * - ``read_data_*``, ``write_ack_*``
     - in
     - Mesh interface
     - Read data and write acks
   * - ``snoop_*``, ``snoop_done_*``
     - out, in
     - Mesh interface
     - Cluster snoops and results
   * - ``inject_rsp_*``
     - out
     - Router ``CLS_RSP``
     - ``OP_TOKENS``
   * - ``cancel_*``
     - in
     - Request tracker
     - Give up an entry
   * - ``tracker_done_*``
     - in
     - Request tracker
     - Entry unbound
   * - ``done_*``
     - out
     - Request tracker
     - Entry unbound
   * - ``action_*``
     - in
     - Persistent table
     - Forwarding actions
   * - ``idle_o``
     - out
     - Control
     - No entry busy, no action or kick queued

``tsy_token_arrival`` applies rule 5 of section I-5.2 and is the writeback
sink of the home filter. Its ports are listed below.

.. list-table:: Token arrival ports
   :header-rows: 1
   :widths: 26 8 30 36

   * - Port group
     - Dir
     - Peer
     - Content
   * - ``rsp_*``, ``wb_*``
     - in
     - Router ``CQ_RSP``, ``CQ_WB``
     - Arriving ``OP_TOKENS``
   * - ``tc_*``, ``hf_*``
     - out
     - Token cache port 3, home filter port 1
     - Receiver of the tokens
   * - ``tokens_*``
     - out
     - Request tracker
     - Tokens for an entry
   * - ``inject_wb_*``
     - out
     - Writeback merge
     - Tokens home
   * - ``filter_req_*``, ``filter_write_data_*``
     - out
     - Mesh interface
     - Writes of the 32 write buffers
   * - ``filter_write_ack_*``
     - in
     - Mesh interface
     - Write acks
   * - ``home_write_*``
     - in, out
     - Request tracker
     - Dirty home lines and their done
   * - ``lookup_*``
     - out, in
     - Persistent table
     - Active entry of a line
   * - ``err_o``
     - out
     - Control
     - Code 0x10
   * - ``idle_o``
     - out
     - Control
     - Nothing held

The control unit (``tsy_ctrl``) is built. It takes link errors per port and
five further error sources (``tsy_coh_err_t``), in the order tracker,
token cache, request engine, home filter, mesh interface.

Each field of ``tsy_link_err_t`` counts the errors of one code that a port
reports in a cycle, and its width holds the most of that code given in
section I-8.6 (``LINK_*_MAX`` in ``tsy_pkg``). The CXS port counts each
direction and each checked control signal apart, and the receive buffer
counts each packet start, packet end and array read. The link agent takes
codes 0x02, 0x06 and 0x07 from the port and the others, apart from 0x01,
from the receive buffer. The port, the receive buffer and the control unit
assert that no count exceeds its bound. The control unit adds the counts in
its registered event stage, as it adds the extra bank events of the other
sources.

============================================================================
3 Pipelines
============================================================================

3.1 Token cache bank
--------------------

The token cache has 16 banks (``TC_BANKS``) of 128 sets by 16 ways at its
full size of 32K lines, and the builds cut to 4K lines keep the 16 banks
with 16 sets each. The bank is the low four bits of the line address XORed
with the low four bits of the tag, so strided lines spread over the banks,
and the set is the next seven bits. The function ``tag_bank`` of
``tsy_tag_pkg`` gives the bank of a line for every array size, and the
request engine steers its intake with it.
Each way is its own single-port RAM behind ``tsy_ram_1rw``, so one way can be
written without a mask. A way holds the fields below, protected by SECDED
per way.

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
agent_kind      2     None, tracker, request-engine entry or port
agent           8     Tracker, entry or port index
==============  ====  =======================================================

Every operation on a line passes through the pipeline of its bank, which
serializes them. The stages are listed below.

======  ===================================================================
Stage   Work
======  ===================================================================
T0      Issue. Replays first, then the heads of the port queues of the
        bank, the intake queue among them, in round-robin. An empty queue
        passes its port's request straight to the arbiter, so the queue
        adds no cycle to an unloaded operation. A port issues only while it
        holds a response credit for the bank.
T1      RAM read of the 16 ways of the set. The single RAM port serves the
        T5 write first, and a read that meets it waits in T1, which is the
        only stall.
T2      Raw tag compare of every way, in parallel with the SECDED syndrome
        of every way.
T3      Hit select, the masks of free ways (invalid) and evictable ways
        (valid with no agent), both limited to the ways below
        ``TC_WAY_LIMIT`` and both again over all ways for fills, the count
        of live ways against the limit, and the error summary. A way with a correctable
        error is compared again on its corrected tag and state, because
        its raw compare can be wrong. A way with an uncorrectable error
        never hits, because a T5 write of that way would clear its error
        in T4 and leave a false hit in place of the real one.
T4      The operation of section 2.8. The free way is the lowest one, and
        the victim is taken round-robin per bank. On a correctable error
        the set is written back and the operation, with every younger
        operation of the same set in T1 to T3, re-enters at T0 in order
        (replay queue of four). If the replayed operation finds a
        correctable error again (a bit that the write-back cannot
        repair), it goes on with the corrected set, its own write carries
        the corrected word, and the error is reported. On an
        uncorrectable error the bad ways are written as fenced, the rest
        corrected, and the operation gets ``TRS_POISON``.
T5      Write of the changed way or the whole set, and the response.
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

Each port has a response queue of four (``TC_RSP_DEPTH``) per bank and one
credit per entry, so a response never waits on the pipeline. The responses
of the banks are merged per port in round-robin, so a port sees its
responses in order per bank but not across banks, and matches them by
``id``. An intake stream's responses are those of its bank alone and come
in order. The array reports one error event a cycle, uncorrectable first and
then the lowest bank, with a count of the other banks' events of that
cycle.

The agents apply the token tables of section 5 between an acquire and a
release. A tracker acquires a remote line for a local miss, which allocates
a pending way bound to it. A remote request that finds the way bound to a
tracker is deferred behind it, and one that finds it bound to a
request-engine entry, or finds no free entry, is ignored (rule 3 of section
I-5.2). A local miss that finds the way bound to an engine entry, or gets
``TRS_SET_BUSY``, retries. The tracker's acquires are fills, and on
``TRS_SET_FULL`` it evicts the returned victim before it acquires again
(section 3.5.1).

A fill (``TOP_FILL``) takes the lowest free way of its set, above the way
limit too, so it waits only when all 16 ways are taken. When the set
already holds as many live lines (pending or valid) as ``TC_WAY_LIMIT``
allows, the response is ``TRS_ALLOC_VICTIM`` and names the set's victim,
which the requester posts to an eviction slot. The victim is a valid way
with no agent, taken round-robin over all 16 ways, so a pending line or a
line already bound to an eviction is never named. The eviction's acquire
binds the victim, which keeps its way until the release after its tokens
have left. When no way qualifies, the fill is answered ``TRS_ALLOC_OVER``
with its own way, and the set is brought back by a later post. Note that
the fill's way does not show whether the set was at its limit, because an
eviction can free a way below the limit while lines above it are still
pending. A
fill that finds no free way is answered as an acquire, with
``TRS_SET_FULL`` and a victim from any way, or ``TRS_SET_BUSY``. T3
compares the count of live ways, one less and one more with the limit,
and T4 picks the comparison that matches the way written in T5, so the
count needs no adder after the bypass.

Every operation therefore knows in T4 the occupancy of its set, the way
limit and whether an eviction slot is bound in the set. An operation that
leaves its set above the limit, with no eviction bound other than its own,
names a valid way with no agent other than its own line, from the
round-robin pointer as for a fill's victim, and the bank posts that line in
T5. A post does not move the pointer, so the operations of the set name the
same line until an eviction binds it, unless a victim named for a fill of
the bank moves the pointer meanwhile. The tracker takes a line once. Responses that name a victim themselves
(``TRS_SET_FULL``, ``TRS_ALLOC_VICTIM``) post nothing. The array registers
one post a cycle on ``post_valid_o`` and ``post_addr_o``, round-robin over
the banks. The posts of other banks in that cycle are dropped, because each
of those sets posts again at its next operation.

An acquire by an eviction slot binds its line when the way is valid with no
agent. When the way is bound to another agent or the line has left the set,
and the set is still above its limit with no other eviction bound, the
acquire names the next victim as above with ``TRS_SET_FULL``, and the slot
acquires that line at once. Otherwise it answers ``TRS_BUSY`` or
``TRS_MISS``. The next victim is named and not bound, so that T4 never
writes a way other than the one of its own line.

3.2 Home filter bank
--------------------

The home filter has 8 banks (``HF_BANKS``) of 256 sets by 16 ways at its
full size, and 32 sets a bank in the builds cut to 4K lines, in the same
pipeline as the token cache, with all 16 ways open to allocation. A way holds the
tag, a state (invalid, valid, fenced), the tokens at home (0 to 8, where
eight is held only while write-pending), the owner token at home,
write-pending, and the agent. A miss means all eight tokens are at home, so
an allocated way starts with eight tokens and the owner token. The agent
that gets ``TRS_SET_FULL`` answers as sections 3.5 to 3.7 give, and the
tracker, which watches every home filter response port, recalls the
returned victim (section 3.5.2). The bank itself binds no victim, so a
victim is bound only when its recall's acquire reaches the bank, some cycles
after it was named. A release that leaves eight tokens home and
no write pending frees the way. The home filter has four requester
ports and 32 write buffers for its writes to the local home.

A token return (``TOP_RETURN``) is one writing operation. It carries the
returned tokens and owner token in its fields, and its answers are listed
below. T4 forms the sum of the stored and returned tokens both from the way
as read and from a write of the same line in T5, and selects one of them
with the bypass, so the adder is not behind the bypass select.

=================  ============================================================
Answer             Case
=================  ============================================================
``TRS_OK``         Tokens added to the unbound way, owner token ORed in
``TRS_FREED``      All eight tokens home and no write pending, way freed
``TRS_BUSY``       The way is bound to an agent, which is returned for
                   delivery by rule 5. Nothing changes.
``TRS_MISS``       No way. Every token is already home, so the return is a
                   protocol error of the requester.
``TRS_NOT_BOUND``  The sum would pass eight. Nothing changes.
``TRS_POISON``     The set is fenced
=================  ============================================================

The token cache answers ``TOP_RETURN`` with ``TRS_NOT_BOUND``.

3.3 Receive buffer
------------------

A received flit passes through these stages, one flit per cycle without
stalling. A packet reaches the head of its queue five cycles after its last
flit lands.

=======  ===================================================================
Stage    Work
=======  ===================================================================
Land     The flit and its parity flags are written into the 16-flit landing
         buffer of flops.
Extract  Starts and ends are split by CXSCNTL and header chunks decoded.
         Flits extracted while the link enable is low are dropped.
Commit   A header is written to the bank named in ``hdr.bank`` when its
         chunk arrives. The line is written, and the packet pushed on
         queue ``cq_of(cls, lane)``, at the packet end. Link-control
         packets and every ``hdr.crd`` are consumed here.
Queue    Queues are linked lists over the 256 header slots, kept in flops,
         with two pushes a cycle. Each header bank has one read a cycle,
         shared by the queues in round-robin, and the response and
         writeback queues share the one line read port.
Head     Up to four decoded packets per queue are prefetched for the
         router, the first in a head register and the others in a ring of
         three behind it. A pop frees the slots and owes the credits.
=======  ===================================================================

Each header is read from its bank once, when its queue issues it, and the
decoded packet waits in the head registers until the router has taken every
copy, so a packet costs one header read however many copies leave. The
header reads since reset are counted in ``hdr_read_count_q``, a register
that exists only in simulation, for the testbenches' probes.

The router reads the header from the head register, so its ports start at
flops. The next header is selected from the ring and from the arriving read
for both outcomes of the pop, and the router's pop, which comes late in the
cycle, only chooses between them. The ring has three entries on a two-bit
index, and the unused index reads entry 0. The lines of the response and
writeback queues are kept apart from the headers, in a four-entry ring of
flops in which each entry has its own write enable. A pop only moves the
ring's read pointer and reaches no line flop. The router forwards a line
without decoding it, so the line is read through the ring's select. A line
is written as zeros when its header carries no data.

A fatal parity error, the empty flit of a CXSVALIDCHK error included, drops
the flit's packets and any straddling packet,
and every later flit until the link enable falls, and raises
``link_down_req_o`` until then. The buffer's link enable is low while the
port is absent (section 3.4). It clears the credits owed and holds them at
zero, clears ``peer_up_o``, and drops and frees a packet half received.
Stored packets stay and may be popped.

The credit counter registers the credits that the packer takes
(``rtn_taken_i``) as they come and subtracts them one cycle later.
``rtn_owed_o`` is the count net of that register, so it equals the count of
a counter that subtracted them at once. The packer's start decision then
ends at the register and does not run through the counter's adders. The
link enable is registered beside the taken credits and does not clear them.
In the cycle after a cycle with the enable low, the count is zero and the
output is forced to zero as well. The enable register resets to 1, which
gives the same zero out of reset.

3.4 Router and packer
---------------------

The router stores no packets. Each receive-buffer head gets a copy mask over
the three ports and the local sink, set from the routing rules of section
I-3.8, and the router tracks which copies have been accepted. The head is
popped in the cycle its last copy is accepted. A copy is never routed back
to the port it arrived on. A port that is disabled, held down by a fatal
receive error or halted by a link error (the CXS port's ``halt_o``) is
treated as absent. Its copies are dropped as if accepted, so no head waits
on it, and its packer discards what it had staged. The link agent forms the
presence from ``LINK_EN``, the fault flag and ``halt_o``. The receive buffer
takes it directly as its link enable. The router and the packer see it one
cycle later, so that ``LINK_CTL`` does not reach the packer's credit returns
in the same cycle. The router takes it from a flop in the link agent, and the
packer takes the value ahead of that flop (``link_en_next_i``) and registers
it itself, so that its start decision, credit counts and taken credits start
from local flops. A copy that the packer takes in that cycle is discarded
with the rest of its staging. ``LINK_CFG.CRD_IDLE`` is registered in the link
agent for the same reason, and the packer registers ``LINK_CTL.LINK_UP`` from
``link_up_next_i``. Class traffic waits for ``LINK_UP`` and software clears
it only on a quiesced link, so its extra cycle does not change what a port
sends. Every packer queue takes copies of its credit
queue from the three arrival ports and local injection, and a copy on offer
stays until it is accepted, so no credit queue waits on another. ``bcast``
decides broadcast for every class. Requests follow the tree of their lane
and every other class the order 0, 1, 2.

Injection is staged in a two-entry queue per credit queue, which adds one
cycle. The head of each queue sits in a register of its own, and the copy
mask of an injected packet is formed as it is staged and kept beside it,
so the copy masks, picks and pops behind a staged head start at flops. The
router writes ``lane`` of an injected request from ``lane_of(addr)``, and a
request is taken when the queue of its lane has room. An injected
broadcast goes to the three ports only, and an injected
unicast to the own socket is delivered locally. Requests and persistent
messages carry only their header. Each credit queue has its own local sink,
which takes one packet a cycle from the heads of that queue at the three
arrival ports and from local injection, under a round-robin arbiter that
holds a copy on offer until it is accepted. A stalled sink holds back only
its own queue.

Each request lane has two local sinks, so the three lanes deliver up to six
requests a cycle. The two sinks of a lane are independent valid and ready
streams, because requests need no order, and each holds a copy on offer until
it is accepted. A copy held by either sink is kept out of the round-robin
pick, the first free sink takes the first request in round-robin order and
the other free sink the next request after it, and both picks use the
lane's one round-robin pointer. The pointer then moves past the accepted
source that came last in that order. The picks depend on the head valids,
routes and copy masks and on registered sink state, never on the readies, so
the second sink adds only a second priority pick of four requests to the
arbitration path. Every valid, ready and pop is low in reset and in the
first cycle after it.

The packer keeps, per credit queue, a four-entry header queue and a
two-entry head window, so two starts of one flit may come from one queue.
Response and writeback lines are held in a line store of six entries of
576 bits, each line as eight 72/64 SECDED words. The store is read every
cycle at the head's slot, ahead of the schedule, and a read pointer past the
sixth slot reads slot 0. The packer has two
pipeline stages and a four-flit output queue. The schedule stage picks up
to two starts whose packets are complete and whose credits are held, by the
priority of section I-3.4, and the build stage places the chunks, fills
``bank`` and ``crd`` and forms CXSCNTL. The flag that makes the class credits
usable is registered from the next link enable, the next ``LINK_UP`` and the
next link-up state, so the only late input left in front of the schedule
stage is the peer's ``OP_LC_UP`` of that cycle (``peer_init_valid_i``). That
packet reloads the class credits, so no class packet starts in its cycle.
The schedule stage clears both winners in that cycle and leaves the requests
as they are, which keeps the packet's valid off the credit checks and the
arbiters. With no winner, the arbiters do not move. A link-control packet carries the
own socket in ``src`` and ``peer_id_i`` in ``dst``, which the link agent sets
to ``socket_id_i ^ (1 << p)`` on port ``p``.

The idle count of ``OP_LC_CREDIT`` runs while credits are owed and no class
packet starts, and a credit packet does not end it. Once the count has
reached ``CRD_IDLE``, the owed credits leave back to back, up to three a
field in each packet. The flag that lets a credit packet start is
registered, so the owed sum and the limit compare stay off the start path.
It drops after a credit packet that takes every credit owed, which keeps
empty credit packets off the link. The starvation count counts starts
of the persistent, response and writeback classes while a request head holds
its credits. A low link enable drops the flits in the pipeline and the
output queue and every packet in the staging queues, with their credit
returns, and the packer takes no new packet and clears its class credits
until the enable rises. The packer reports staged idle only once the peer
has freed every packet sent, that is with every class credit back. The
header and data credits that a flit takes are registered and subtracted
from the counts in the next cycle, and the availability and refill read the
counts net of that register, so they equal those of a counter that
subtracted at once. The schedule stage's take then ends at the register and
does not run through the adders of the shared counts.

3.5 Request tracker
-------------------

The tracker holds the miss path (192 entries for cluster requests of remote
lines) and the home path (16 entries for home snoops). A unit top merges
their broadcasts into one registered ``CLS_REQ`` output under a round-robin
arbiter, steers arriving tokens to the home path when the entry index is 192
or above, and sends the done pulses of the two paths on separate lanes. When
both paths resend a request in one cycle, ``retry_o`` pulses in that cycle
and once more in a later one. The unit top also owns the tracker's side of
the persistent table. It grants the lowest free of the four miss slots
(``PT_SLOTS``) when it loads an activate, frees it when it loads the
deactivate, and passes both to the table's ``miss_*`` port through one
register, deactivates first. Marked checks and lookups of the two paths meet
in a round-robin, and a four-deep queue of path indices returns each answer
to the path that asked. Yields from the engine are steered by entry index,
and the kicks of both paths are merged. ``escalation_o`` counts the pulses of
both paths as ``retry_o`` does. Section 3.5.3 describes escalation.

3.5.1 Miss path
~~~~~~~~~~~~~~~

Each entry is a state machine in flops. A cluster request takes the lowest
free entry (``tsy_trk_miss_intake``), and a request is accepted in the cycle
it arrives. Two
candidates are computed one cycle ahead from the entries' state alone, the
lowest free entry and the lowest free entry other than the one on offer,
so the incoming request drives only the choice between them. The line buffers of all entries
are one 192 x 512 RAM, built as eight columns of 64 bits, each a RAM of its
own with its bank select beside its macros. An arriving ``MRSP_COMP_ACK`` is registered and
compared by every entry with the cluster and ``txn`` of its own request. Only
an entry that waits for that acknowledge takes it, and any other acknowledge
is dropped, such as one repeated after its request ended.

Every resource that the entries share picks one entry a cycle
(``tsy_trk_miss_pick``). The 192 entries form twelve groups of 16. Each
group finds its first wanting entry at or above its own pointer, and a
round-robin over the groups that want chooses one group, all in the cycle of
the take. A take moves the group's pointer past the entry and the group
round-robin past the group, so an entry that keeps wanting is taken within
192 takes. The index is registered, and the payload is then read from it
into a registered output, so every resource moves one transfer a cycle.

The grant output reads a wide payload (the grant and the line address), so it
picks with ``tsy_trk_miss_prepick`` instead. Each group registers two
candidates with their payloads, the first wanting entry from its pointer and
the first after the one on offer, which is offered in the cycle after a
take. A candidate is offered only while its entry still wants, and the
round-robin over the groups selects among registers straight into the output
register. The grant of an entry that wants must stay unchanged until it is
taken. A grant leaves two cycles after its entry starts to want, as with the
plain pick. The shared resources are listed below.

========================  ====================================================
Resource                  Use
========================  ====================================================
Token cache port 4        ``TOP_ACQUIRE`` and ``TOP_RELEASE`` of the entries.
                          The tag id is the entry index.
Broadcast output          ``OP_GETS`` and ``OP_GETM`` with the entry index as
                          tag, merged with the home path's broadcasts.
Cluster snoops            Snoops of the entries, merged round-robin with the
                          snoops of the write-back and eviction slots.
Grants                    ``MDAT_COMP_DATA`` with the line read from the
                          buffer, or ``MRSP_COMP``, merged with the
                          completions of the write-back slots.
Line buffer write port    One write a cycle, with tokens first, then snoop
                          data, then data handed over by a write-back slot.
========================  ====================================================

The entries' busy flags are gathered by pick group. Each entry also gives
its flag for the next cycle, and one register a group holds the OR of these,
so the twelve registers equal the entries' flags of the same cycle and
``idle_o`` needs no reduction over all 192 entries. Entry indices are eight
bits wide, and every select over the entries reads zero at an index past the
last entry, as a three-way merge does at its unused fourth index.

Tokens from token arrival, snoop completions and write-backs handed over by
a slot pass through a collect stage. The tokens and the snoop completions
each enter a head register, with a spare register behind it that takes an
arrival while the head waits. Each ready is the spare register's empty flag,
so it does not depend on the head's accept, which selects over all 192
entries. Tokens are registered in the head together with the compare of
their line against the entry's line, and are applied in the next cycle only
if the entry still collects. A snoop completion reaches the entries one
cycle after intake, or later while the tokens stage writes a line. Tokens that
arrive for an entry that no longer collects, or for another line, are sent
home on ``CLS_WB`` with their data through a two-entry queue. A tag-array
response is registered and decoded in its first stage, and the entry and the
line queues are updated in the second.

The answers to an entry's acquire are listed below.

======================================  ======================================
Answer                                  Action
======================================  ======================================
``TRS_ACQUIRED``, ``TRS_ALLOCATED``,    Collect. A read without the owner
``TRS_ALLOC_VICTIM``,                   token, or a unique or clean-unique
``TRS_ALLOC_OVER``
                                        request without all eight tokens, is
                                        broadcast. The victim of
                                        ``TRS_ALLOC_VICTIM`` is posted to an
                                        eviction slot.
``TRS_BUSY``, an engine entry           Acquire again on that entry's done
                                        pulse, or after ``RETRY_WAIT`` (32)
                                        cycles.
``TRS_BUSY``, an eviction slot          Acquire again when an eviction slot
                                        ends or a way of the set is freed,
                                        or at once when that slot has
                                        already ended.
Any other ``TRS_BUSY``                  Acquire again after ``RETRY_WAIT``
                                        cycles.
``TRS_SET_BUSY`` (every way bound)      Acquire again when a way of the set
                                        is freed, or after ``RETRY_WAIT``
                                        cycles.
``TRS_SET_FULL`` (all 16 ways taken)    The victim is posted to an eviction
                                        slot. The entry acquires again on
                                        that slot's wake, or, when the post
                                        was refused, when an eviction slot
                                        ends, when a way of the set is
                                        freed, or after ``RETRY_WAIT``
                                        cycles.
``TRS_POISON``                          ``MDAT_COMP_DATA`` with poison and a
                                        line of zeros, then the acknowledge.
                                        The entry is freed without a
                                        release, and the next entry of its
                                        line is woken.
======================================  ======================================

The entries of one line form a queue in the order their requests arrived,
and only the first entry of the queue acquires the line, escalates or owns a
reservation. The others wait unbound. A request is linked in the cycle after
it takes its entry, in a stage of its own, which keeps the compare of its
line with the lines of all 192 entries out of the intake cycle. Every entry
keeps a flag that marks the last queued entry of its line, so the compare
finds one entry at most. The new entry is linked behind that entry and takes
over the flag, or starts a queue of its own and acquires when no entry
matches. Requests arrive one a cycle on the request channel and are linked
one a cycle in that order, so a request taken in the cycle after one of the
same line finds it (``tracker_queue_burst``).

The first entry leaves the queue when its release is answered, or when its
acquire is answered with ``TRS_POISON`` (``tracker_queue_fenced``). The next
entry is then woken, and it looks its line up again once it binds, because
the lookup made when its request arrived is old by then. An entry that
leaves in the cycle of a link is not matched. An entry that waits on its
timer, yields or parks stays first, and the entries behind it keep waiting
(``tracker_queue_retry``, ``tracker_queue_order``). A ``TRS_BUSY`` answer
therefore never names a miss entry.

An entry collects tokens while it is in the active phase and its grant has
not been decided. A read has what it needs with the owner token, or with one
token and the data. A unique or clean-unique request needs all eight tokens.
Once the tokens are in, the entry sends one snoop. A read that holds the
owner token and has no data yet snoops the live responsible copy with
``MSNP_SHARED``, and a unique request snoops every other present copy with
``MSNP_UNIQUE``. A unique request that is not a clean hit and has no data
yet also snoops the responsible copy when the requester holds it, because a
cluster answers snoops while its own request waits. The grant is decided in a cycle with no token, snoop or
hand-over event for the entry, and it is registered, which keeps later
events from changing it. The states granted are listed below.

=======================================  =====================================
Request and tokens held                  Grant
=======================================  =====================================
Read, owner token, no live responsible   ``MST_SO`` with the dirty flag
copy
Read, any other case                     ``MST_SC``
Unique, or clean unique without the      ``MST_UD`` when dirty, else
requester's copy                         ``MST_UC``
Clean unique, requester's copy present   ``MRSP_COMP`` without data, state as
                                         for unique
=======================================  =====================================

After ``MRSP_COMP_ACK`` the entry releases the way. A read keeps the
collected tokens, adds the requester to the presence vector, and names the
requester responsible when it was granted ``MST_SO``. A unique grant leaves
the requester as the only present and responsible copy.

The timer of an entry starts at every broadcast. If it expires while tokens
are still missing, the request is broadcast again with the collected tokens
kept, ``retry_o`` pulses when that broadcast is picked, and a two-bit
attempt count saturates. The expiry that would send a third broadcast
escalates the request instead (section 3.5.3).

Write-backs and evicts take one of 16 slots, which acquire the line on token
cache port 5 as agent ``{AGK_PORT, 5}``. A write-back waits for its data
before anything else. Write data that matches no slot is held for up to
``WB_DATA_HOLD`` (64) cycles, so that a request still on its way can claim
it, and is then discarded. When the line is bound to a miss entry that still
collects, the slot hands the leaving cluster and any written line to the
entry, which removes the cluster from its presence and takes the data. The
slot acquires again, when the line is bound elsewhere, on the event listed
below.

======================================  ======================================
Line bound to                           Acquire again
======================================  ======================================
A miss entry past its grant decision    On that entry's release, or after
                                        ``RETRY_WAIT`` cycles
An eviction slot                        When that slot ends, or after
                                        ``RETRY_WAIT`` cycles
Another write-back slot                 When any write-back slot ends, or
                                        after ``RETRY_WAIT`` cycles
An engine entry                         On that entry's done pulse, or after
                                        ``RETRY_WAIT`` cycles
Another port                            After ``RETRY_WAIT`` cycles
======================================  ======================================

An event can come before the wait that it ends. A miss entry can release
before it refuses the hand-over, and a slot can end between the bank's busy
answer and its decoding. A miss entry or write-back slot therefore keeps
every slot end that it sees while its acquire is in flight and acquires
again at once when the answer asks it to wait for one, and the timer ends
every wait that the table above lists. Without the timer a cluster evict
that met its own line's release waited for ever in the plane.

A miss entry also watches the token cache's freed-way events
(``tc_freed``). They are registered, and each entry then selects the event
of its own bank and compares the set in a stage of its own, so an entry
sees a way of its set freed three cycles after the bank frees it. An entry
whose fill waits on its set (every way bound, a full set whose post was
refused, or a line under eviction) acquires again on that event, and one
whose acquire is in flight keeps the event for the answer, as it keeps slot
ends. A fill is then broadcast within 32 cycles of the way being freed
(``tracker_fill_wait_freed_way``, ``tracker_fill_wake_in_flight``).

A slot whose line has no
way completes at once. Otherwise the slot applies rule 8 as in section 5.1.
When the owner token is the only token, the other copies are snooped with
``MSNP_CLEAN_INV`` before everything goes home. The cluster gets
``MRSP_COMP`` with ``MST_I`` once the release has been answered or the
hand-over accepted. A write-back or evict whose acquire finds a fenced set,
or no way and no room, completes with ``MRSP_COMP`` and changes nothing,
after a write-back has taken its data. Snoops of the slots carry ids 208 to
223.

Capacity evictions run in the background in 32 eviction slots
(``EVICT_SLOTS``). Every acquire of a miss entry is a fill (``TOP_FILL``),
so a fill waits only when all 16 ways of its set are taken. Victims come
from two sources:

* The second response stage of the miss entries posts the victim of
  ``TRS_ALLOC_VICTIM``, where the fill has its way above the limit and goes
  on at once, and of ``TRS_SET_FULL``, where the entry waits unbound for the
  slot's wake, so entries of other sets go on.
* The token cache posts the victim of a set above its limit with no
  eviction bound, at every operation of that set (section 3.1). This covers
  a fill answered ``TRS_ALLOC_OVER`` and every post that found no slot.

A post is taken when a slot is free and no slot holds the same line. A post
of the miss entries goes first, and a post of the token cache that loses to
it or finds every slot busy is dropped, because its set posts again. A
refused ``TRS_SET_FULL`` post leaves its entry waiting until an eviction
slot ends, so a fill never waits on a set that no operation touches. The
eviction slots are separate from the write-back slots, which a cluster
request takes at the intake and can hold for a long time. The slots share
token cache port 5 with the write-back slots through a round-robin merge
and bind the way as agent ``{AGK_PORT, 32 + slot}``, so the victim stays in
its way, and is found by lookups, until its tokens have left. Their tag ids
are 16 to 47 (``EVICT_TAG_BASE``) and their snoop ids 224 to 255
(``EVICT_SNOOP_BASE``). The outcomes of a slot's acquire are listed below.

======================================  ======================================
Answer                                  Action
======================================  ======================================
``TRS_ACQUIRED``                        Evict
``TRS_SET_FULL``                        The posted line was bound or has
                                        left. Acquire the set's next victim,
                                        which the answer names, at once.
``TRS_BUSY``, ``TRS_MISS``,             Given up
``TRS_POISON``
======================================  ======================================

A slot with a waiting fill ends with a wake of the fill, which acquires
again. To evict,
the slot snoops every present copy with one ``MSNP_CLEAN_INV`` and, once the
snoop is answered, looks the line up in the persistent table. The lookup
follows the snoop because a slow copy can take long enough for another
socket's request to activate meanwhile. Eviction lookups are picked
round-robin over the slots and go ahead of the entries' lookups. The table
keeps up to eight lookups in flight (``TABLE_INFLIGHT``) and answers them
in order, so a queue of slot indices matches each answer to its slot. The
tokens are then sent as listed below, and the release writes empty fields,
which frees the way.

======================================  ======================================
Other socket's request, owner token     Sent
======================================  ======================================
None                                    Every token home on ``CLS_WB``, the
                                        line and dirty flag with the owner
                                        token
Write                                   Every token to the requester on
                                        ``CLS_RSP``, the line with the owner
                                        token
Read, owner token held                  Owner token and line to the
                                        requester on ``CLS_RSP``, the other
                                        tokens home without data
Read, no owner token                    Every token home
======================================  ======================================

Packets to a requester carry its ``pslot`` as tag, and the tracker's
``inject_rsp`` merges with the engine's at the top. The header of a packet
is taken from the slot when the slot is picked for the send stage, so the
packet leaves from registers and the line RAM. The slot's fields do not
change while it waits in the send stage. When the way holds the
owner token but the snoop answer brings no data, the responsible copy's
write-back is on its way. The slot then sends nothing, releases the way with
every token and the responsible copy as the only present copy, and ends at
once. The write-back slot waits on this slot's end and acquires in the
next cycle, ahead of the woken fill, whose new post needs a fill answer
first. Should the fill's next eviction still win the way, it finds the
responsible copy gone, releases again and ends, and the write-back slot
acquires on that end.

Each slot drives two pulses for the throughput probes, ``posted`` when it
takes a post and ``tokens_left`` when its last packet has been taken by the
output, or its release is sent when no token leaves. Both are vectors of 32
in ``tsy_trk_miss_evict``.

Some waits stay on timers, because the event they stand for does not reach
the tracker. They are listed below with the signal of ``tsy_trk_miss`` that
pulses when one runs out.

====================  ====================================  ======================
Timer (32 cycles)     Reason                                Pulse
====================  ====================================  ======================
Entry ``RETRY_WAIT``  An engine entry's done pulse can      ``entry_backstop``
                      come before the busy answer, the
                      token arrival port sends no event,
                      and a release that leaves its way
                      valid but unbound frees no way of
                      a set with every way bound.
Slot ``RETRY_WAIT``   A write-back slot waits as the        ``u_copies.backstop``
                      entries do for a line bound to an
                      engine entry or another port, and
                      an event that came before its wait
                      began is not seen.
Entry ``POLL_WAIT``   The persistent table sends no event   ``entry_backstop``
                      when another socket's entry ends
                      (marked wait, entry parked after a
                      yield), and a reservation can end
                      before a rider of it learns that it
                      rides.
====================  ====================================  ======================

3.5.2 Home path
~~~~~~~~~~~~~~~

The home path serves home snoops with tracker entries 192 to 207. Each entry
is a state machine in flops, and the lines it holds are one 16 x 512 RAM.
Snoops and tokens enter through two-entry queues. A line has at most one
entry, found by comparing the line with the 16 entry address registers.
The ``entry`` field of delivered tokens is not used. A snoop of a line that
has an entry binds to it once that entry has no snoop or answer pending,
and any other snoop takes a free entry while at least two are free. Tokens
of a line without an entry take a free entry in a cycle in which no snoop
takes one. The ports stay closed until the first edge after reset.

A snoop that finds fewer than two free entries is answered with
``MRSP_RETRY`` at once and leaves the snoop queue. Retried snoops and
recalls can hold every entry, and a snoop waiting at the head of the queue
would block the snoops sent again that free them. The last free entry is
left to tokens, because tokens cannot be retried, and tokens waiting at the
head of their queue would block the tokens of every held entry. Entry
answers take the answer queue ahead of such a retry.

Every shared resource is picked round-robin over the 16 entries into a
two-entry queue. The resources are listed below.

==========================  ==================================================
Resource                    Use
==========================  ==================================================
Home filter port 2          Acquire and release with agent ``{AGK_TRACKER,
                            192 + entry}``
Answers without data        ``MRSP_SNP_RESP`` and ``MRSP_RETRY``
Line buffer read            Data answers and home writes. The line lands one
                            cycle after the read, and the read is issued only
                            when its queue has room counting the read in
                            flight.
Broadcasts                  ``OP_GETS`` and ``OP_GETM`` with tag
                            ``192 + entry``
Cancels                     Cancels of request-engine entries
==========================  ==================================================

An entry acquires the line's way in the home filter and decides its answer
from the way and the tokens it holds. The answers are listed below.

==========================================  ==================================
Entry finds                                 Answer
==========================================  ==================================
Write-pending in the filter, or dirty data  ``MRSP_RETRY`` at once
being written
Unique snoop, all eight tokens              ``MRSP_SNP_RESP``, ``MST_UC``
Shared snoop, owner token and all eight     ``MRSP_SNP_RESP``, ``MST_UC``
tokens
Shared snoop, owner token                   ``MRSP_SNP_RESP``, ``MST_SC``
Shared snoop, a line received without the   ``MDAT_SNP_RESP_DATA``, ``MST_SC``
owner token
``TRS_BUSY`` with an engine entry           ``MRSP_RETRY``, and the engine
                                            entry is cancelled
``TRS_BUSY`` with another agent             Snoop kept. Acquire again after
                                            ``HOME_BACKOFF`` (16) cycles.
``TRS_SET_FULL``, ``TRS_SET_BUSY``          ``MRSP_RETRY``. The victim of a
                                            full set is recalled.
``TRS_POISON``                              ``MDAT_SNP_RESP_DATA``,
                                            ``MST_SC``, poison set, line of
                                            zeros
Too few tokens                              Broadcast and collect
==========================================  ==================================

A collecting entry broadcasts ``OP_GETS`` for a shared snoop and ``OP_GETM``
for a unique one. A unique snoop that binds after a shared broadcast sends
``OP_GETM``. The broadcast is sent again, with a ``retry_o`` pulse, each time
``REQ_TIMEOUT`` cycles pass without what the snoop needs.

When dirty data with the owner token reaches an entry, a pending snoop is
answered with ``MRSP_RETRY`` at once. The entry writes the line through
token arrival (``home_write_*``) and keeps the way and its tokens. The snoop
sent again binds to the entry and is retried until ``home_write_done``
arrives, and it is then answered from memory. The entry must not hold the
snoop until the write is acknowledged, because the local home serves one
request of a line at a time and the bridge's ``MREQ_WRITE_LINE`` would wait
behind that snoop.

An entry with no snoop pending releases its tokens to the filter as soon as
it holds what the last snoop asked for and no write is in flight. The snoop
sent again is then answered from the filter at once. An entry that still
lacks tokens keeps collecting, and the snoop sent again binds to it. Only a
retried snoop is remembered this way. Any other answer clears what the snoop
asked for, and the end of a recall clears its need for all eight tokens.
Tokens that bind the entry again after that, such as tokens that land during
the release, are added to the way and released without a broadcast or an
escalation.
Releasing early keeps entries free. The release writes every token
held, the owner token and the write-pending flag found at the acquire.
Tokens that arrive while the release is in flight are kept, and the entry
acquires the way again after the release answer. An entry that cannot bind
the way keeps its tokens and acquires again after ``HOME_BACKOFF`` cycles,
and on ``TRS_POISON`` it drops them, because the fenced set cannot take them
and the filter has already reported the error. An entry taken for tokens
alone acquires the way, adds the tokens, writes dirty data and releases.

An entry pulses ``done`` nine cycles after its release answer. Tokens that
token arrival handed over before the release reached the filter can still
land after the answer, so the pulse is held back ``HOME_DONE_DELAY`` (8)
cycles and dropped when such tokens land on the entry. A waiting engine
entry then never takes the way before the home entry binds it again. The
pulse leaves from a register one cycle after its last check.

The home path watches every home filter response port (``hf_watch_*``).
A ``TRS_SET_FULL`` names a victim, whichever agent met the full set. The
victims of one cycle are registered and one is taken round-robin. A victim
whose line waits in the recall queue or has a home entry names nothing new,
and any other joins the recall queue, which holds ``HOME_VICTIMS`` (4)
lines in naming order. The other victims of the cycle, and a victim that
finds the queue full, are not kept. Their requesters meet the set full
again when they retry, and name a victim then.

The head of the queue starts a recall in a free home entry in a cycle in
which no snoop or token packet takes one. Recalls start while fewer than
``HOME_RECALLS`` (6) entries recall and four entries (``HOME_SPARE``) stay
free for snoops and tokens. A head whose line has an entry that is not a
recall goes to the back of the queue, because that entry holds the way, and
a head whose line is already recalled leaves the queue. The recall entry
acquires the victim's way at once, which binds the way to it, so a full set
met later names another way. The victim is therefore bound when it is named
whenever an entry is free for it, and only a victim that waits in the queue
can be named again. Its outcomes are listed below.

==========================================  ==================================
Acquire answer                              Recall
==========================================  ==================================
``TRS_ACQUIRED`` with write-pending         Released as found and given up
``TRS_ACQUIRED``, fewer than eight tokens   Persistent at once in the recall
home                                        entry, without a broadcast
``TRS_ALLOCATED``, or eight tokens home     Released at once, which frees the
                                            way
``TRS_BUSY``, ``TRS_SET_FULL``,             Given up, and a persistent request
``TRS_SET_BUSY``, ``TRS_POISON``            already held is deactivated
==========================================  ==================================

The persistent request is a write, asked after the marked check. Its slot
is chosen when it is asked, as the table below gives. The recall slot is
held from the load of its activate to the take of its deactivate, and a
recall counts against ``HOME_RECALL_PSLOTS`` (2) from the push of its
activate into the slot queue to the push of its deactivate. A recall that
finds no slot open waits in its persistent phase and asks again.

==========================================  ==================================
State when the recall asks                  Slot
==========================================  ==================================
Recall slot free                            Slot 4, through the ``recall_*``
                                            port
Recall slot held, fewer than two recalls    A slot of 0 to 3 from the
in slots 0 to 3                             ``pact_*`` stream, as an
                                            escalation
Recall slot held, two recalls in slots 0    None, the recall waits
to 3
==========================================  ==================================

Escalations and retried home snoops therefore always find at least two of
the four slots free of recalls. ``escalation_o`` pulses only for
activates that are not recalls. Tokens reach the entry through token
arrival because it holds the way, and dirty data is written through
``home_write``. Once all eight tokens are home, the entry deactivates at
once and gives its slot up. It keeps the way as an ordinary entry until
its dirty data is acknowledged, and then releases the way by its line
address, which frees it. An assertion checks that this release is
answered for the entry's own line. The next recall can start meanwhile,
so recalls overlap slow home writes. The recall slot's activate and
deactivate pass one register towards the table in order, and the
deactivate is granted only when the table takes it, so a later activate of
the line by a new entry cannot overtake it. ``recall_o`` pulses when the
table takes a deactivate of slot 4, or when the deactivate of a recall in
slots 0 to 3 leaves the home path. Two that leave in one cycle give two
pulses. A home snoop that binds to a recall entry is
answered with ``MRSP_RETRY`` at once. Under another socket's active
request a recall entry yields as any escalated home entry does. A recall
holds only its victim's way and waits only on token caches of other
sockets and on the write buffers, which drain on their own, so it cannot
deadlock with the local home.

The entries poll in two places, each every ``HOME_POLL`` (32) cycles: a
yielded entry looks its line up in the table, and a persistent request that
found a marked entry checks again. Both are backstops. The deactivation
that ends either wait sends its forwarding action to the agent bound in the
filter, which a yielded or marked entry no longer is, so no event reaches
the entry. ``tsy_trk_home.poll_fire`` pulses in every cycle in which an
entry starts such a lookup or check.

3.5.3 Persistent requests
~~~~~~~~~~~~~~~~~~~~~~~~~

Every entry of both paths looks its line up in the persistent table when it
is allocated, after every acquire answer that binds the way, at every expiry
of its timer, and every ``POLL_WAIT`` (32) cycles while it waits after a
yield. One lookup per entry is in flight, and a broadcast waits for the
latest answer when the request is new, after a timeout and after any bind
but the first of a request that did not wait in its line's queue. Lookups
and marked checks are picked round-robin over the entries of a path. An
answer with an active entry of any socket makes a transient request escalate
without another broadcast (rule 6 of section I-5.2).

An escalating entry asks the marked check and, while a marked entry of the
line remains, asks again every 32 cycles. It then asks the unit top for a
slot, a write for a unique or clean-unique request or a unique home snoop,
and a read otherwise, and ``escalation_o`` pulses once the activate is
loaded. A request without a slot waits and holds no other entry. The miss
path keeps four reservations, one per line, so a socket never sends two
activates for one line. Only the first entry of a line's queue asks the
marked check, and it owns the reservation that it takes. A reservation whose
last owner has left stays held until its deactivate is sent. An entry that
asks for the same line meanwhile rides on it. A rider behaves as a
persistent request but sends nothing to the table, and goes on as a
transient request once the reservation ends. Because the reservation can end
while the answer that made the entry a rider is on its way, a rider also
asks the marked check again every 32 cycles. A write never rides on a read
reservation, because it could not collect all eight tokens under it. It
waits as for a marked entry until the reservation ends, and then escalates
with its own write. A persistent entry sends no broadcast. Its timer keeps
running only to look the line up again.

When an entry that owns an active reservation decides its grant, the entries
then queued behind it on its line are the requests that the reservation
serves. An entry linked after that cycle is marked late for the reservation
until the reservation ends. At each release answer of the owner the next
entry of the line inherits the reservation unless it is late, and the
deactivate is sent after the release of the last request served. A write
does not inherit a read reservation. The reservation then ends at the write,
and the entries behind the write wait for it (``tracker_rebind_chain``,
``tracker_park_owner``). A home-path entry that has escalated keeps the way
and its tokens across retried snoops until the snoop sent again binds and is
answered, then releases to the filter and deactivates, so a retried home
snoop always finds its persistent request. A snoop that binds after such a
request has served an earlier snoop, and while the request already has its
slot, is served by it as well, so the entry does not deactivate before that
snoop is answered. An escalated home entry with no snoop left to serve
counts as served. A request that has no slot yet is then withdrawn at once,
so no ``OP_PACT`` follows the answer, and a request with a slot is
deactivated after the release.

While another socket's request is active, an entry that holds the way and
still collects gives the line up when the engine sends a yield, and sets a
kick flag when its own lookup shows it. The kick carries the lookup answer
and is offered round-robin into a two-entry queue, so it never stalls an
entry. A yield is applied only while the entry still collects, and otherwise
ignored. The outcomes are listed below.

.. list-table:: Yields
   :header-rows: 1
   :widths: 30 70

   * - Entry holds
     - Action
   * - Miss path, the owner token with data in its line buffer only
     - The owner token goes home on ``CLS_WB`` with the data, dirty and poison
       flags, and the release carries the other tokens without the owner
       token.
   * - Miss path, any other case
     - The way is released with every token, the live presence and the
       responsible copy.
   * - Miss path, the owner token as its last token with a copy present
     - The copies are invalidated with ``MSNP_CLEAN_INV`` first, then the
       token goes home with the data and the release frees the way.
   * - Home path
     - A pending snoop is answered with ``MRSP_RETRY``, a dirty write in flight
       is waited for, and the tokens are released to the filter.

The release answer pulses ``done``, and a yielded entry stays first in its
line's queue. It then looks the line up every 32 cycles, escalates if it
has not, and acquires again once no other socket's entry is active. A
home-path entry answers every snoop that binds to it meanwhile with
``MRSP_RETRY``.

3.6 Request engine
------------------

The engine serves requests from other sockets for lines that this socket
holds. Its intake takes two request sinks of each lane, and its 96 entries
each serve one request from the acquire of the line to the release.

Each of the six sinks accepts one request a cycle while it has one of its 16
slots (``RQE_SLOTS``) free and room in its two-entry input register. The
router's ready therefore depends on registers alone. A slot keeps the
request's write flag, source socket and tag until the request is dropped or
takes an entry. From the input register each request is steered to the
queue of its bank, the token cache bank of a remote line or the home filter
bank of a local line, with the bank function of the tag arrays. Each of the
24 queues (``RQE_BANK_DEPTH`` = 4) takes requests from several sinks in one
cycle. Sinks that meet at one queue enter it in an order that rotates every
cycle, and a sink whose request finds no place left waits in its input
register. A busy bank therefore holds back only requests to that bank.

A token cache queue offers its head as a ``TOP_LOOKUP`` on the bank's
intake stream, one a cycle. The lookup id is the sink and the slot. The
answers of each bank are queued two deep, so the array's ready comes from a
register. A lookup answer takes an entry when the way is bound to a tracker
or a port, or when it holds what the request asks for (tokens for
``OP_GETM``, the owner token for ``OP_GETS``). A way bound to an engine entry
drops the request. Answers that take an entry compete for one allocation a
cycle, round-robin over the banks, and get the lowest free entry below 88.
Answers that drop the request are consumed at once, so no bank waits on
another. The request's header is read from its slot as the answer is
queued and travels with it, so no select over the slots lies on the path to
the entries.

The bank queue of a request is decoded as it enters the input register, so
the steering logic starts from flops. A local line is not looked up, which
keeps the home's link-to-mesh traversal within its budget. The heads of the
home filter queues pass a round-robin over the banks whose two-entry acquire
queue has room, and one of them a cycle takes the highest free entry below
88 at once, in the same cycle as a remote allocation. A local request takes
its header from its slot as it enters its home filter queue. Both
allocations take their request by the arbiter's one-hot grant in an AND-OR
select. The entry's
``TOP_ACQUIRE`` then waits in its bank's acquire queue for the bank's intake
stream. The room comes from the queue count, so the array's ready does not
reach the allocation. The acquire answers of the banks are
merged one a cycle for the entries. When only one entry is free, the remote
answer gets it. A local request that can take nothing costs an entry for
the acquire and the release. With no free entry every request that needs
one is dropped (rule 3 of section I-5.2). Entries 88 to 95
(``RQE_PERSIST_RSV``) serve only forwarding.

Every request is also looked up on its sink's persistent-table port when it
is accepted, and the answer returns three cycles later. A request is ignored
when the line has an active persistent entry of any socket (rule 3). A
remote lookup answer waits at the head of its bank's answer queue for that
check, and a blocked request takes no entry. A local request takes its entry
and sends its acquire before the check returns, so the home's traversal
does not grow. The check reaches the entry before the acquire answer, and a
blocked entry releases the way as found, or frees at once when the way is
busy.

Every stream out of the entries has a round-robin pick over the 96 entries
and a one-entry hold register, so each stream moves one entry a cycle. The
hold keeps the arbiter's one-hot grant beside the index, and the paths back
into the entries and the pick use the one-hot form. The streams are listed
below.

==========================  ==================================================
Stream                      Use
==========================  ==================================================
Token cache port 6          Acquire and release of remote lines
Home filter port 3          Acquire and release of local lines
``mesh_req``                Reads, and ``MREQ_WRITE_LINE`` of a cancelled
                            entry, with ``txn`` = entry
``ack``                     ``MRSP_COMP_ACK`` of each read
``snoop``                   Cluster snoops of remote lines
Data stage                  ``OP_TOKENS`` on ``inject_rsp`` and write data on
                            ``write_data``, one of them a cycle
``done``                    Done pulses to the tracker
==========================  ==================================================

The line buffers are one 96 x 512 RAM. The data stage reads it as it loads
an entry, and the output holds until the next load, which keeps the line
valid while the stream waits. Read data and snoop data share the write port
through a round-robin arbiter. Each may stall a cycle, but neither stops.
The line is written as it arrives, and the entry's read, snoop and write
acknowledge events are registered and applied a cycle later. An entry whose
event is on its way no longer counts as waiting, so a stray answer for it
in that cycle is dropped.

Every read of the entries, the six request sources or the 24 bank queues at
an encoded index keeps an index inside the array and reads element 0
otherwise.

A remote entry issues its own ``TOP_ACQUIRE`` and decides again on the
answer, also after a lookup that showed a tracker. Deferral is decided on
the acquire answer, which narrows the race with the tracker's done pulse.
The decision on an answer of home filter port 3 is registered and applied
to the entry in the next cycle, and the entry keeps waiting until then. A done pulse of
the agent that a deferring answer names, in the cycle the answer is
applied, wakes the entry as it wakes a deferred entry.
With the way bound, the entry applies the tables of section 5. A local
line is read through the local home as soon as the acquire answer has
decided, ``MRSP_COMP_ACK`` is sent, and the tokens are injected. The tokens
stay counted on the way while it is bound, because every other agent that
changes the count acquires the way first and finds it busy, and the release
writes the count that the entry kept. A remote read therefore costs the
home filter the intake's acquire and the entry's release. A remote line's copies are snooped before the tokens
are sent. The entry then releases the way and pulses ``done``. The other
outcomes of an acquire are listed below.

=========================================  ===================================
Answer                                     Action
=========================================  ===================================
``TRS_BUSY``, a tracker                    Deferred. Acquires again on the
                                           tracker's done pulse or at the
                                           next poll.
``TRS_BUSY``, a port                       Deferred. Acquires again at the
                                           next poll.
``TRS_BUSY``, an engine entry              Dropped
``TRS_SET_FULL``, ``TRS_SET_BUSY``,        Dropped without a done pulse. The
``TRS_POISON``                             tracker recalls the victim of a
                                           full home filter set.
``TRS_ALLOCATED`` in a set that a          Released at once, which frees the
forwarding entry waits on                  way, and dropped
``TRS_ALLOCATED`` in the token cache       The new pending way is released,
                                           which frees it, and the request is
                                           dropped.
Local line with write-pending set          Released as found and dropped
Remote line with the owner token and no    Released and dropped without a
responsible copy                           snoop, because no data can be sent
=========================================  ===================================

A poll of all deferred entries occurs every 256 cycles. It is kept as a
backstop for two waits that have no event of their own. A tracker's done
pulse can fall between the acquire and the deferral, and a way held by a
port (a tracker copy slot serving a cluster write-back) is released without
any pulse that the engine sees. A deferred entry is dropped once
``REQ_TIMEOUT`` cycles have passed since it was allocated.

A transient request for a local line whose home filter set is full is
dropped on its acquire answer. Its entry was taken only for that acquire,
so it is free again one cycle after the answer and sends no read.

A snoop that needed data and returns none met a responsible copy that is
being written back. The entry drops the request and releases the way with
the other invalidated copies removed from the presence vector. The leaving
copy stays in the presence vector as the responsible copy, so the write-back,
which waits behind the entry until its done pulse, takes the owner token and
the data home by rule 8 of section I-5.2. The engine must not wait for the
data, because the write-back carries it to the tracker, which cannot take
the line until the entry releases it. A forwarding entry records the leaving
cluster and does not snoop it again while the token cache still names it
responsible (``engine_failed_snoop``).

For a remote line, the dirty flag sent with the owner token is the token
cache's flag or-ed with that of the snoop data. A read that leaves the owner
token in the socket writes that or-ed flag back to the token cache with its
release, because the copy left in ``MST_SO`` has handed its flag over with
the data and may later be written back clean (``engine_snoop_dirty``). For
a local line the flag sent is that of the read data. Poison is sent only
with data. An entry that held the way pulses ``done`` after its release
answer, whether it answered, dropped or was cancelled. An entry that never
bound the way does not pulse.

A transient entry of a local line does not wait for its release answer. It
pulses ``done`` and is free as soon as the home filter port has taken the
release, so a local request that can take nothing holds its entry only for
the acquire and the release. The release carries a flag above the entry
number in its id, and its answer is dropped, because the entry may already
serve another request. This is safe because the only agents that wait on
the done pulse of such an entry are forwarding entries, which acquire on the
same port, and the port keeps one line's requests in order.

A cancel from the home path is registered and applied one cycle later. It
takes effect when the entry serves a local line with that address and is
anywhere from its acquire in flight to the hand-over of its tokens to the
data stage. A cancel that finds the tokens in the data stage, or the entry
releasing, is ignored, because they are being sent. The home snoop's
acquire then finds the way bound and is retried until the release, which
writes the home count that the entry kept. A cancelled entry that has not
yet sent its read still sends it, acknowledges it, writes dirty data with
``MREQ_WRITE_LINE``, waits for ``MRSP_WRITE_ACK``, and releases the way with
the home count and owner token found at the acquire. A cancel that arrives
while the acquire is in flight releases with those fields right after the
acquire's answer, without a read. The write-pending flag is always released
as found.

A forwarding entry takes every later action or kick of its line. While it
has not sent its acquire, or is deferred, it takes the newer socket, slot,
write flag and active flag at once, and a deferred entry acquires again in
the next cycle. Past its acquire the action is kept, and an entry that
would defer after its release acquires again at once with the kept action.
Only a forwarding entry that was freed because four others wait on full
sets depends on the table's periodic re-send, which otherwise stays a
backstop. A forwarding entry whose line has no other
socket's request after such an update releases the way as found and is
freed.

An action whose active entry belongs to another socket takes a forwarding
entry, the lowest free entry of the reserve, or the lowest free transient
entry in a cycle without a remote allocation when the reserve is full. An
action for a line whose reserved forwarding entry has not yet decided on an
acquire answer is merged into it, and the entry takes the newer socket, slot
and write flag. An accepted action also drops every transient entry of its
line that still waits for the way, because its request would now be ignored,
and redirects the answers of the entries past their acquire.

Table actions and kicks each enter a two-entry queue, and each ready
(``action_ready_o``, ``kick_ready_o``) is the room of its queue, so neither
ready depends on the action or kick offered. The action at the head of its
queue is taken whether or not a forwarding entry is free, and is applied to
the entries in the next cycle, two cycles after it was offered to an empty
queue. The response bound of the specification therefore holds while every
entry is busy. An action that needs a new entry while none is free, or
while earlier ones wait, is parked in one of four records
(``RQE_PARKED``), and the parked actions take the next free forwarding
entries ahead of new actions and kicks. A merge of an action or a kick into
a waiting entry waits a cycle while a parked action takes its entry, so the
entries see one request a cycle. A later action of a parked line replaces
the parked one, or drops it when no other socket's request is active.
Otherwise the head action waits only while all four records are taken and
it needs a new entry, and the queue then fills. The persistent table stops
taking messages once its own action queue is full, and the response bound
of the specification is not kept until a forwarding entry is free. A queued
action or kick holds ``idle_o`` low.

The engine keeps the last eight table actions (``RQE_HISTORY``) and counts
them with a four-bit sequence. Each request in the intake keeps the count at
its table lookup, and its entry hands it on at allocation. Two cycles after
the allocation the entry is blocked, as an accepted action blocks a waiting
transient entry, when an activation of its line was taken after its lookup,
or when more than eight actions were taken in between. The request is then
ignored and sent again by its requester.

A kick carries the request that was active when the tokens arrived. The
engine takes the target of the newest table action of the kick's line from
the history in place of the kick's own, and a kick whose line then has no
other socket's request, or whose line is parked, is consumed with nothing
done. A kick is never applied to other entries. It is merged into an
undecided reserved forwarding entry of its line, or takes a new forwarding
entry when one is free and no parked action or table action takes it in that
cycle, and waits otherwise. A kick waits while a table action is queued,
so it always meets the history of that action. A forwarding entry acquires the line on token
cache port 7 or home filter port 3, is never cancelled and never times out.
The outcomes of its acquire are listed below.

.. list-table:: Forwarding entry acquire answers
   :header-rows: 1
   :widths: 40 60

   * - Answer
     - Action
   * - ``TRS_BUSY``, a tracker
     - ``yield`` to that tracker entry, then deferred until its done pulse or
       the next poll
   * - ``TRS_BUSY``, an engine entry
     - Deferred until that entry's done pulse or the next poll
   * - ``TRS_BUSY``, a port
     - Deferred until the next poll
   * - ``TRS_SET_FULL`` and ``TRS_SET_BUSY`` on a local line, another
       socket's request active
     - Waits on the set (``RQE_SET_WAIT``) when it holds one of the four set
       wait slots or one is free, and is freed otherwise
   * - ``TRS_SET_FULL`` and ``TRS_SET_BUSY`` on a local line, no other
       socket's request active
     - Freed, nothing is held
   * - ``TRS_SET_FULL``, ``TRS_SET_BUSY`` on a remote line, ``TRS_POISON``
     - Freed, nothing is held
   * - Bound, local line with write-pending set
     - Released as found, then deferred until the next poll
   * - Bound, no other socket's request active after a merge
     - Released as found
   * - Bound otherwise
     - The persistent rows of tables 5.1 and 5.2
   * - Remote line with the owner token and no responsible copy, or a snoop
       that needed data and returned none
     - Released with nothing sent, then deferred and acquired again on the
       next event of the line or the next poll

A forwarding entry that meets a full home filter set waits on that set. Its
set-full answer reaches the tracker's recall victims like every other
answer of home filter port 3 (``hf_watch`` in ``tsy_scb``), so the victim
named for it is recalled. The set waits are kept in four slots
(``RQE_SET_WAITS``), each holding the entry, the bank and the set, so at
most four of the eight forwarding entries wait at once and a forwarding
entry is always left for token cache lines. An entry that finds all four
slots taken is freed and comes back with the persistent table's next send
of its action. A slot is held from the set-full answer until the entry's
next acquire answer is not set-full. The check for a free slot, and the
claim of one, are made as the registered answer is applied, by comparing
the answer's entry with the entries of the four slots. The room reported
to the answers is what is left past the claim of the answer being applied,
so two answers in a row never claim the last slot twice. Each slot keeps
its entry both as an index and as a one-hot mask, which gathers the entry's
state and spreads the hold and wake bits without a select over the
entries.

The home filter reports every way that it frees on ``hf_freed_i``, one event
for each bank a cycle with the bank and the set. Each slot compares the
event of its own bank with its set, and the lowest slot of that set wakes
its entry, which acquires again. The wake is registered for each entry, so
the entry leaves ``RQE_SET_WAIT`` one cycle after the slot wakes it, and the
slot counts its entry as no longer waiting from the cycle after the wake. The other
entries of the set keep waiting for the ways that their own victims free.
An event that arrives while the entry acquires again is kept in the slot
and wakes it as soon as it waits again.

The answer of a forwarding acquire can wait in the home filter's response
queue while ways of its set are freed. Every forwarding acquire of a local
line that the entry's home filter port takes is therefore recorded in one of
eight flight records (``RQE_SET_FLIGHTS``) with its bank and set, unless the
entry already holds a slot, which records its own events. A record notes the
freed-way events of its set and the releases that may leave a way that can
be named, until the answer is used. A set-full answer that finds a freed way
in its record claims its slot and wakes at once. An acquire that found every
record taken is treated as having seen a freed way, so it acquires again at
once rather than risk a lost wake.

A set whose every way is bound to an agent answers ``TRS_SET_BUSY`` and
names no victim. The slot then marks the wait as busy, and a busy wait also
wakes on a release that may open a way to a victim: a release of the same
set taken on the entries' home filter port, or any done pulse of the
tracker's home path (``tracker_done_valid_i[1]``), whose line the engine does
not see. Both events are registered, and the slots and flight records see
them a cycle late. A flight record started in the cycle in which such an
event is seen ignores it, because its acquire came after the event. The
acquire that follows names the victim that the agents left.
Ways bound to the token arrival port are not seen in this way, and their
release is covered by the backstop below.

A slot that has seen no event for four polls (768 to 1,024 cycles) wakes its
entry all the same, as a backstop. Later actions of the line change only the
target of a waiting entry, and an action with no other socket's request
frees it, because it holds nothing.

While a slot holds a set, the intake ignores every transient request whose
line falls in that set, with a compare of the bank queue heads against the
four slots. An acquire that was already past the intake and is answered
``TRS_ALLOCATED`` in such a set is released at once. The freed way
therefore goes to the persistent request.

``poll_fire`` in ``tsy_req_engine`` pulses in every cycle in which a backstop
timer fires, that is a poll that finds a deferred entry or a set wait slot
that wakes its entry without an event.

A persistent write is served as a transient ``OP_GETM``. A persistent read
of a local line sends one token with the owner token, the data and its dirty
flag, and leaves ``h - 1`` tokens at home. A persistent read of a remote line
snoops only the responsible copy when another copy stays, sends the owner
token with the data and keeps ``t - 1`` tokens. When the responsible copy is
the only copy, or ``t`` is 1, every token is sent and every copy snooped.
``OP_TOKENS`` goes on ``CLS_RSP`` to the action's socket with the slot as
tag, which the receiver does not use. The entry does not check the table
again before it sends, so a forward can be stale, and the receiver then
sends the tokens home.

3.7 Token arrival
-----------------

Token arrival applies rule 5 of section I-5.2 to every ``OP_TOKENS`` that
the router delivers on ``CQ_RSP`` and ``CQ_WB``, and writes dirty lines to
the local home. The two router queues and ``home_write`` from the home path
share one round-robin intake, which takes one item a cycle. Every item takes
one of 32 slots (``ARR_SLOTS``), which hold the packet and its line in a RAM
until it leaves. The intake is held off only while no slot is free or an
issue queue (four entries) is full.

A remote line is looked up on token cache port 3. ``TRS_OK`` with a tracker
agent hands the packet unchanged to that entry, and any other answer sends
it home on ``CLS_WB`` with the own socket as source and the tag, line and
flags kept. A local packet without dirty data returns its tokens in one
operation, ``TOP_RETURN`` on home filter port 1, whose answers are listed
below.

=======================================  =====================================
Answer                                   Action
=======================================  =====================================
``TRS_OK``, ``TRS_FREED``                Tokens added and the owner token
                                         or-ed in, the way freed when all
                                         eight are home with no write pending
``TRS_BUSY``, a tracker                  Packet handed to that entry
``TRS_BUSY``, an engine entry or a port  Tried again no earlier than
                                         ``ARR_RETRY_DELAY`` (16) cycles later
``TRS_NOT_BOUND``                        Tried again as an acquire, because
                                         the home count would pass eight
``TRS_MISS``, ``TRS_POISON``             Reported when the packet has tokens,
                                         because all eight are home already
                                         or the set is fenced
=======================================  =====================================

A local packet with dirty data keeps the writeback sink's path. Its line is
acquired on home filter port 1 as agent ``{AGK_PORT, 1}``, with the answers
listed below.

=======================================  =====================================
Answer                                   Action
=======================================  =====================================
``TRS_ACQUIRED``, ``TRS_ALLOCATED``      Released with the tokens added and
                                         the owner token or-ed in, and
                                         write-pending set when the packet
                                         is dirty with the owner token
``TRS_BUSY``, a tracker                  Packet handed to that entry
``TRS_BUSY``, an engine entry or a port  Tried again no earlier than
                                         ``ARR_RETRY_DELAY`` (16) cycles later
``TRS_SET_FULL``, ``TRS_SET_BUSY``       Reported and dropped, dirty data
                                         included, because all eight tokens
                                         are at home already
``TRS_POISON``                           Reported, and dirty data still
                                         written to the local home. The
                                         write-pending clear that follows
                                         meets the fenced set and ends.
=======================================  =====================================

The home filter port issues releases first, because they unbind ways that
others wait for, then write-pending clears, then retries that are due, and
then new acquires. At most 16 acquires are in flight. A dirty line takes
one of the 32 write buffers (``txn`` 96 to 127) once its way has been
released as write-pending, and the request and the data go out
independently. After ``MRSP_WRITE_ACK`` the way is acquired again and
released with write-pending clear. A line from the home path uses the same
buffers without any filter operation, and ``home_write_done`` pulses one
cycle after its ack. Write data always has ``dirty`` set. Slots are read
round-robin for deliveries to the tracker, packets sent home and write
data, each into a queue of four whose room counts the read in flight.

Errors are reported with code 0x10 and the line address on the tracker's
source. A packet with more than eight tokens is counted as eight. A home
count that would pass eight is set to eight. When a packet over eight and a
report of the home filter port fall in one cycle, the latter is reported
and the former is counted in ``extra``, as the banked units do. Rule
5a is served at the home. Every packet of a local line is looked up in the
persistent table on port 3 as it is taken in. The packet is sunk as above,
and when its tokens were added at home or handed to a tracker while the
lookup showed another socket's active entry, a kick with that entry is
sent to the engine. Tokens count as added when the home filter has answered
the operation that wrote them: the ``TOP_RETURN``, or the release that
follows an acquire. A kick that leaves earlier would let the engine's
acquire overtake the release and find the way still bound to this port. A
kick waits in its slot until the two-entry kick queue takes it, lowest slot
first, and the slot is not reused before its release is answered and its
kick has left, so no kick is dropped. ``idle_o`` is high when
no slot or write buffer is busy, every queue is empty and no tag operation
is in flight. The unit takes one packet a cycle through the token cache
(1.00 measured by ``arrival_throughput``). A local packet without dirty data
takes one home filter operation, and a dirty one takes four (acquire and
release, then again for the write-pending clear).

3.8 Latency
-----------

The budget of an unloaded traversal is listed below with what has been
measured. Each figure includes the SECDED stages and the split compare of
the pipelines above. The link-to-link figure is measured by
``link_plane_perf`` from the receive pins to the transmit pins of the next
hop, and the router itself adds no cycle. The mesh and link figures are
measured by ``scb_latency`` from the mesh port to the link pins and back,
at the requester and at the home.

=================================  ======  ================================
Traversal                          Budget  Measured
=================================  ======  ================================
Mesh to link                       14      24 (requester), 14 (home)
Link to link (pass-through)        10      11 (16-byte), 12 (80-byte)
Link to mesh                       14      24 (requester), 20 (home)
Limit for any traversal            24
=================================  ======  ================================

The requester's traversals and the home's link to mesh exceed their
budgets of 14 and the pass-through exceeds its budget by one cycle. All are
within the limit of 24, which applies to a whole bridge traversal. The
requester's mesh to link includes the cycle in which the tracker links a
request into its line's queue (section 3.5.1).

3.9 Timing
----------

The instance is synthesized for ASAP7 at 450 MHz (a period of 2,222 ps)
on the slow-corner cells of regular threshold voltage (SS, 0.63 V, 100 C).
``make synth`` builds every unit alone and then the whole ``tsy_scb`` at
full size, with both token arrays at 32K lines and the units kept as
modules. All runs take the same constraints, ``syn/tsy_scb.sdc``, whose
budgets are listed below.

=====================================  ========================================
Item                                   Value
=====================================  ========================================
Clock period                           2,222 ps
Setup uncertainty                      50 ps
Clock transition                       20 ps
Maximum input and output delay         667 ps (30% of the period)
Minimum input and output delay         111 ps (5% of the period)
Input drive                            ``BUFx2_ASAP7_75t_R``
Output load                            4 fF
=====================================  ========================================

Every port of the top and of a unit built alone gets these delays, so
logic between a port and a flop has 70% of the cycle and a path from an
input to an output 40%. Two groups of inputs are never timed.
``cxs_rx_activereq_i`` and ``cxs_rx_activereqchk_i`` enter a two-stage
synchronizer. The straps ``socket_id_i`` and ``plane_id_i`` are stable
while the instance is out of reset.

``rst_ni`` has no synchronizer inside the instance, so its release must
meet recovery and removal at every set and clear pin that it reaches, or
one flop leaves reset a cycle after its neighbours. The layout times both
checks against ``clk_i`` with the port delays above. The reset net has no
buffers in synthesis or before global placement, so the constraints cut
paths from ``rst_ni`` until then, and the layout takes the cut back before
clock tree synthesis (``syn/pnr/reset_timing.tcl``). Synthesis does not
time the reset. ``make pnr`` fails a unit on a negative recovery or
removal slack at either corner, and on any set or clear pin reached by
``rst_ni`` that has no such check.

Arrays are placed in PDK macros by the synthesis versions of the two RAM
wrappers in ``syn/ram``. A single-port array of up to 32 words and over
1,024 bits (a tag bank way at 4K lines) is tiled from ``fakeram_32x46``,
one of up to 128 words and over 4,096 bits (a token cache way at full size)
from ``fakeram7_128x64``, a deeper one over 4,096 bits from
``fakeram7_256x32``, and a two-port array over 4,096 bits from
``fakeregfile_128x64``, in columns of the macro width and banks of the macro
depth, with a registered bank select on the read data. Smaller arrays and
every ``tsy_fifo`` stay in flops. The landing buffer (16 by 535 bits) and
the mesh data queue (7,602 bits) are flop FIFOs by design. The macro Liberty
files exist at the typical corner only, and synthesis and both layout
corners take those figures without a derate. ``make ramcheck`` runs the
macro versions of the wrappers on macro models of the project's own against
the behavioural ones.

Timing is judged by the layout estimate of synthesis. It counts the clock
tree, the port buffers, placed wires and the buffering of wide nets.
Synthesis trades spare time for area, so a met slack is small by design.
The timer slack of the netlist, which takes an ideal clock and wires by
fan-out, reads far worse where one gate drives many macro pins and is not
used to judge timing.

The results of ``make synth`` and ``make pnr``, with the paths that still
miss, are listed in the README.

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
them in one stage. Updates pass through one pipeline in order, one a cycle.
Stage 0 picks the router, the tracker slots or the recall entry in
round-robin order, and a periodic re-send enters only in a cycle that no
source takes.
Stage 1 compares the line and writes the table, and stage 2 finds the active
entry before and after the update and forms the action. The operations are
listed below.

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

The table has eight lookup ports (``PT_LOOKUPS``), one for each request sink
of the request engine, one for token arrival and one for the tracker, and one
query port for the tracker. Each port has its own compare and pick. Lookups
and queries answer after a fixed three cycles, cannot be refused, and see
every update accepted before them. The active entry of a line is the valid
entry of the lowest socket number, and among one socket's entries the lowest
slot, although a socket holds at most one entry per line. A deactivate takes
its line from the table entry, not from the message.

An action is sent when the line's active socket or slot changes, or the line
gains or loses its active entry. Actions are queued in order and go to the
request engine, which finds the agent that holds the line (section 3.6). The
table stops accepting updates while the action or broadcast queue lacks room
for every update in its pipeline, which holds back only the persistent class,
because it has its own credits. Its ports stay closed until the first edge
after reset.

Token arrival and the tracker send kicks, which are actions of their own for
a line whose tokens they have just placed while another socket's request is
active. Kicks may be dropped when their queue is full, so the table also
re-sends actions. After ``RESEND_PERIOD`` (128) cycles with an empty action
queue, the next entry in socket and slot order that is the active entry of
its line and belongs to another socket passes the update pipeline as a
message that changes nothing, and stage 2 sends its line's action. Two
re-sends leave at least ``RESEND_PERIOD`` cycles apart. The re-send is kept
as a backstop because a dropped kick leaves no event behind it.
``tsy_ptable.resend_fire`` pulses in every cycle in which a re-send enters
the pipeline. ``idle_o`` is high
when no message is in the pipeline, no re-send waits and both queues are
empty.

============================================================================
7 Reset
============================================================================

Reset clears every control register, counter, free list, queue pointer,
credit counter and table entry, and leaves the CXS ports in STOP. RAM
contents are not reset. After reset each token cache and home filter bank
writes every set as invalid with a valid check code, which takes 256 cycles
for the token cache and 512 for the home filter, with ``ready_o`` low.
Operations wait until the sweep has finished, while the mesh interface already accepts flits on the credits
it has returned. The receive stores need no sweep, because their free lists
are reset and a slot is written before it is read.

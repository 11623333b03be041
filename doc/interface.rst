..
   ============================================================================
   interface.rst : ports, link, mesh, protocol and registers
   ============================================================================

###################################
Tansy-SCB Interface Specification
###################################

The identifiers in this document (types, constants, enum values and struct
fields) are those of the shared package ``tsy_pkg``. Where a width or an
encoding is given here, it is the package value.

============================================================================
1 Design
============================================================================

``tsy_scb`` is a socket coherence bridge for eight-socket servers. It joins
one address plane of a socket's on-chip mesh to the same plane of the other
seven sockets. A socket holds four instances, one per plane, and a line
belongs to plane ``plane_of(addr)``, an XOR fold of the line address in
two-bit groups that every socket and the mesh compute alike. The eight
instances of one plane form a 3-cube, in which CXS port ``d`` (0, 1, 2) of
socket ``s`` is wired to port ``d`` of socket ``s ^ (1 << d)``.

Coherence between sockets counts tokens. A 64-byte line has eight tokens,
one of which is the owner token. A socket may read a line while it holds at
least one token and valid data, and may write it only while it holds all
eight. The owner token travels with the data and carries the dirty flag.
Requests are broadcast on the links, every holder answers the requester
directly, and a request that has failed twice becomes persistent.

Inside its socket the bridge is the home, for the clusters, of every line of
its plane that is homed at another socket (home proxy). For lines homed at
its own socket it answers remote requests by reading through the local home
node, and it grants the local home global permission when the local home
snoops it (request proxy). A link agent packs all of this into packets on the
three CXS ports.

The sizes below are seen from outside and are used throughout this document.

============================  ==========  ===================================
Constant                      Value       Meaning
============================  ==========  ===================================
``NUM_SOCKETS``               8           Sockets in the domain
``NUM_CLUSTERS``              16          Caching clusters per socket
``NUM_TOKENS``                8           Tokens per line, one owner token
``TRK_ENTRIES``               208         Tracker entries, 192 local misses
``RQE_ENTRIES``               96          Remote requests served at once
``TC_LINES``, ``TC_WAYS``     32,768, 16  Token cache lines and ways
``HF_LINES``, ``HF_WAYS``     32,768, 16  Home filter lines and ways
``PT_SLOTS``                  4           Persistent slots for misses
``PT_ENTRIES``                5           Slots plus the recall entry
``TIMEOUT_RST``               1,000       Default request timeout (cycles)
``ATTEMPTS_PERSIST``          2           Failed attempts before persistent
============================  ==========  ===================================

============================================================================
2 Ports
============================================================================

All ports are synchronous to ``clk_i`` except ``cxs_rx_activereq_i`` and
``cxs_rx_activereqchk_i``, which are asynchronous and pass together through
one synchronizer of two stages. Port arrays are indexed by CXS port (link)
number ``d``.

2.1 Clock, reset, straps and interrupt
--------------------------------------

The straps must be stable while ``rst_ni`` is high.

=================  ===  =====  ==============================================
Port               Dir  Width  Description
=================  ===  =====  ==============================================
``clk_i``          in   1      Clock for the whole instance (450 MHz)
``rst_ni``         in   1      Active-low asynchronous reset, released
                               synchronously to ``clk_i``
``socket_id_i``    in   3      Socket number of this instance
``plane_id_i``     in   2      Address plane served by this instance
``irq_o``          out  1      Level interrupt, see section 8.6
=================  ===  =====  ==============================================

2.2 Mesh channels
-----------------

Each of the four mesh channels (request, response, snoop, data) has a
receive side (``mesh_rx_*``, mesh to bridge) and a transmit side
(``mesh_tx_*``, bridge to mesh). Every side has a valid, a flit and a
credit-return signal. The flow control is given in section 4.1.

========================  ===  ====  =========================================
Port                      Dir  Bits  Description
========================  ===  ====  =========================================
``mesh_rx_req_valid_i``   in   1     Request flit valid
``mesh_rx_req_flit_i``    in   72    ``tsy_mreq_t``
``mesh_rx_req_crd_o``     out  1     Request credit returned to the mesh
``mesh_rx_rsp_valid_i``   in   1     Response flit valid
``mesh_rx_rsp_flit_i``    in   30    ``tsy_mrsp_t``
``mesh_rx_rsp_crd_o``     out  1     Response credit returned to the mesh
``mesh_rx_snp_valid_i``   in   1     Snoop flit valid (home snoops only)
``mesh_rx_snp_flit_i``    in   72    ``tsy_msnp_t``
``mesh_rx_snp_crd_o``     out  1     Snoop credit returned to the mesh
``mesh_rx_dat_valid_i``   in   1     Data flit valid
``mesh_rx_dat_flit_i``    in   543   ``tsy_mdat_t``
``mesh_rx_dat_crd_o``     out  1     Data credit returned to the mesh
``mesh_tx_req_valid_o``   out  1     Request flit valid
``mesh_tx_req_flit_o``    out  72    ``tsy_mreq_t``
``mesh_tx_req_crd_i``     in   1     Request credit from the mesh
``mesh_tx_rsp_valid_o``   out  1     Response flit valid
``mesh_tx_rsp_flit_o``    out  30    ``tsy_mrsp_t``
``mesh_tx_rsp_crd_i``     in   1     Response credit from the mesh
``mesh_tx_snp_valid_o``   out  1     Snoop flit valid
``mesh_tx_snp_flit_o``    out  72    ``tsy_msnp_t``
``mesh_tx_snp_crd_i``     in   1     Snoop credit from the mesh
``mesh_tx_dat_valid_o``   out  1     Data flit valid
``mesh_tx_dat_flit_o``    out  543   ``tsy_mdat_t``
``mesh_tx_dat_crd_i``     in   1     Data credit from the mesh
========================  ===  ====  =========================================

2.3 CXS ports
-------------

Each of the three ports has one transmit and one receive CXS interface. The
names follow the AMBA CXS Protocol Specification, Issue B, section 2.1, with
the side (TX or RX) after the prefix. Widths are per port.

===========================  ===  ====  =====================================
Port                         Dir  Bits  CXS signal
===========================  ===  ====  =====================================
``cxs_tx_valid_o``           out  1     CXSTXVALID
``cxs_tx_validchk_o``        out  1     CXSTXVALIDCHK
``cxs_tx_data_o``            out  512   CXSTXDATA
``cxs_tx_datachk_o``         out  64    CXSTXDATACHK
``cxs_tx_cntl_o``            out  18    CXSTXCNTL
``cxs_tx_cntlchk_o``         out  3     CXSTXCNTLCHK
``cxs_tx_crdgnt_i``          in   1     CXSTXCRDGNT
``cxs_tx_crdgntchk_i``       in   1     CXSTXCRDGNTCHK
``cxs_tx_crdrtn_o``          out  1     CXSTXCRDRTN
``cxs_tx_crdrtnchk_o``       out  1     CXSTXCRDRTNCHK
``cxs_tx_activereq_o``       out  1     CXSTXACTIVEREQ
``cxs_tx_activereqchk_o``    out  1     CXSTXACTIVEREQCHK
``cxs_tx_activeack_i``       in   1     CXSTXACTIVEACK
``cxs_tx_activeackchk_i``    in   1     CXSTXACTIVEACKCHK
``cxs_tx_deacthint_i``       in   1     CXSTXDEACTHINT
``cxs_rx_valid_i``           in   1     CXSRXVALID
``cxs_rx_validchk_i``        in   1     CXSRXVALIDCHK
``cxs_rx_data_i``            in   512   CXSRXDATA
``cxs_rx_datachk_i``         in   64    CXSRXDATACHK
``cxs_rx_cntl_i``            in   18    CXSRXCNTL
``cxs_rx_cntlchk_i``         in   3     CXSRXCNTLCHK
``cxs_rx_crdgnt_o``          out  1     CXSRXCRDGNT
``cxs_rx_crdgntchk_o``       out  1     CXSRXCRDGNTCHK
``cxs_rx_crdrtn_i``          in   1     CXSRXCRDRTN
``cxs_rx_crdrtnchk_i``       in   1     CXSRXCRDRTNCHK
``cxs_rx_activereq_i``       in   1     CXSRXACTIVEREQ (asynchronous)
``cxs_rx_activereqchk_i``    in   1     CXSRXACTIVEREQCHK (asynchronous)
``cxs_rx_activeack_o``       out  1     CXSRXACTIVEACK
``cxs_rx_activeackchk_o``    out  1     CXSRXACTIVEACKCHK
``cxs_rx_deacthint_o``       out  1     CXSRXDEACTHINT
===========================  ===  ====  =====================================

Every CXS output is driven from a flop, and received flits are registered
once before use.

2.4 APB completer
-----------------

The register file is an APB4 completer with 32-bit data and a 4 KB window.

===============  ===  =====  ================================================
Port             Dir  Width  Description
===============  ===  =====  ================================================
``psel_i``       in   1      Select
``penable_i``    in   1      Access phase
``pwrite_i``     in   1      Write
``paddr_i``      in   12     Byte address, bits [1:0] ignored
``pwdata_i``     in   32     Write data
``pstrb_i``      in   4      Write byte strobes
``pprot_i``      in   3      Ignored
``pready_o``     out  1      Access complete, see section 8.1
``prdata_o``     out  32     Read data
``pslverr_o``    out  1      Error, see section 8.1
===============  ===  =====  ================================================

============================================================================
3 CXS Link
============================================================================

3.1 Properties
--------------

The ports implement the following subset of the AMBA CXS Protocol
Specification, Issue B. Both ends of a link are instances of this block, so
the compatibility rules of that specification (section 2.2) hold by
construction.

========================  =========================  ========================
Property                  Value                      Notes
========================  =========================  ========================
CXSDATAFLITWIDTH          512                        ``FLIT_W``
CXSMAXPKTPERFLIT          2                          ``MAX_PKT_PER_FLIT``
CXSCNTL width             18                         ``tsy_cxs_cntl_t``
CXSLINKCONTROL            Explicit_Credit_Return
CXSCHECKTYPE              Odd_Byte_Parity
CXS_MAX_CREDIT            15                         ``CXS_MAX_CREDIT``
CXSCONTINUOUSDATA         True
CXSERRORFULLPKT           True
CXS_PROTOCOL_TYPE         Not present
CXS_LAST                  Not present
========================  =========================  ========================

Each port connects to a CXS link layer beside the instance, and the peer
instance connects to the link layer at the other end of the hop. The CXS
credit loop therefore ends at the link layer at each end of the hop, and the
hop latency lies between the two link layers, outside the loop. At the
throughput target a link carries 0.78 flits a cycle, so with 15 credits the
link layer must return each credit within about 19 cycles of its flit and
buffer the flits in flight on the hop.

CXSCNTL uses the layout of the AMBA CXS Protocol Specification, Issue B,
section 4.2.1, for two packets per flit.

=========  ===============  ===============================================
Bits       Field            Use
=========  ===============  ===============================================
[1:0]      START[1:0]       Packet starts in this flit, filled from bit 0
[3:2]      START0PTR        Chunk (16-byte unit) of the first start
[5:4]      START1PTR        Chunk of the second start
[7:6]      END[1:0]         Packet ends in this flit, filled from bit 0
[9:8]      ENDERROR[1:0]    Packet ``n`` ends with an error (needs END[n])
[13:10]    END0PTR          Last 4-byte word of the first end
[17:14]    END1PTR          Last 4-byte word of the second end
=========  ===============  ===============================================

3.2 Activation and deactivation
-------------------------------

Each direction of a link moves through the four states of the AMBA CXS
Protocol Specification, Issue B, section 5.2, set by CXSACTIVEREQ and
CXSACTIVEACK. The transmitter starts both activation and deactivation. The
behavior of this block in each state is given below. ``LINK_EN`` and
``LINK_REQ`` are fields of the link control register (section 8.3).

.. list-table:: CXS states
   :header-rows: 1
   :widths: 14 43 43

   * - State
     - Transmitter
     - Receiver
   * - STOP
     - REQ low. No VALID and no CRDRTN. Leaves for ACTIVATE when
       ``LINK_EN`` and ``LINK_REQ`` are set.
     - ACK low. No credit granted. REQ is ignored while ``LINK_EN`` is low.
       Leaves for ACTIVATE when the synchronized REQ is high.
   * - ACTIVATE
     - REQ high. Counts every CRDGNT, up to 15. Never drives VALID.
     - Raises ACK once the landing buffer is empty. May grant from the
       cycle in which ACK rises.
   * - RUN
     - Drives VALID only while it holds a credit. A credit received in
       cycle ``t`` is usable from ``t + 1``. Leaves when ``LINK_REQ`` is
       cleared, after the packet in progress has ended.
     - Grants a credit in any cycle in which the flits held in the
       landing buffer plus the credits outstanding are fewer than 15.
       Accepts a flit in every VALID cycle.
   * - DEACTIVATE
     - REQ low. No VALID. Returns every credit it holds on CRDRTN, one a
       cycle and never in a VALID cycle, including credits that arrive
       late. Enters STOP when ACK falls.
     - Grants no credit, because the synchronized REQ is low. Lowers ACK
       once every granted credit has come back as a flit or on CRDRTN.

CXSRXDEACTHINT follows ``LINK_CTL.DEACT_HINT`` while ``LINK_EN`` is set and
no error holds the port down (below), and is low otherwise.

Credits can arrive before ACK because CXSCRDGNT and CXSACTIVEACK may be
delayed by different amounts (section 5.4 of the CXS specification). The
transmitter counts them in ACTIVATE and uses them in RUN, so the order in
which a first credit and ACK arrive is free.

A peer that breaks the sequence takes the link down. The block records an
``out_of_sequence`` error and forces both directions of the port to STOP
with every credit counter cleared when any of the following is seen:

- ACK falls while the transmitter is in RUN.
- ACK falls in DEACTIVATE while the transmitter still holds a credit or
  receives one.
- CRDGNT while the transmitter is in STOP, or while it holds 15 credits.
- VALID or CRDRTN while the receiver has no credit outstanding.
- VALID and CRDRTN in the same cycle. The flit is discarded.
- The synchronized REQ falls in ACTIVATE, before ACK has risen, or rises in
  DEACTIVATE, before ACK has fallen.

The transmitter leaves STOP only while ACK is low.

A DEACTIVATE that lasts longer than ``DEACT_TIMEOUT`` cycles (section 8.2)
records ``deact_timeout`` and forces STOP the same way. A ``DEACT_TIMEOUT``
of zero ends DEACTIVATE in its first cycle with the error, and no value
disables the time-out. A port forced to STOP stays there with REQ and ACK
low until software clears ``LINK_EN``.

A header or control parity error in a received flit, or a CXSRXVALIDCHK
error in any cycle out of reset (codes 0x01 and 0x03), takes the port down
as well. The port then behaves as if ``LINK_EN`` were
clear, so ``LINK_ACK`` falls at once and ``LINK_DOWN`` is set, until
software clears ``LINK_EN``. Every flit received after the error is
discarded.

Clearing ``LINK_EN`` at any time forces both directions to STOP at once and
clears the CXS credit counters, the class credits and the credits owed. On
the transmit side, every packet staged for the port and every flit not yet
sent is discarded, together with the credit returns they carry. The peer
gets its credits back through ``OP_LC_UP`` at the next link-up. On the
receive side, the flits still in the landing buffer drain and count against
new grants until they have left, but their packets are discarded, as is a
packet half received. Packets already stored are still delivered and owe no
credit when they leave. Because packets are lost, ``LINK_EN`` is cleared
under traffic only after a quiesce (section 8.4) or a fatal link error.

A port is absent to the router while ``LINK_EN`` is clear, while a fatal
receive error (0x01, 0x03) holds it down, and while a link error (0x06,
0x07) holds it in STOP. An absent port behaves as a cleared ``LINK_EN`` in
both directions. A copy that the router would send on it is discarded at
once, as if it had been taken, so the packet's other copies are not held.
A port that is being brought up, or that was taken down through
``LINK_REQ`` with ``LINK_EN`` still set, is present, and its packets stay
staged until it runs. A control parity error (0x02) leaves the port
present. The port is present again once software has cleared ``LINK_EN``
and set it again. No error is recorded for a discarded copy. A broadcast
that cannot cross an absent port never reaches the sockets behind it, so a
plane with a link down completes only the requests whose tokens are all on
its side.

``LINK_EN`` must then stay low for at least four cycles and for longer than
the link's latency plus the two synchronizer stages, so that both ends see
the link stopped before either enables it again. It must also stay low until
``LINK_STATUS.RX_EMPTY`` reads 1 on both sockets of the link, because the
peer restarts with the full initial credits while stored packets still hold
some of them.

3.3 Parity
----------

Every output that has a check signal carries odd parity per byte (one bit
for a one-bit signal, three bits for CXSCNTL, where the third covers bits
[17:16]), in every cycle, reset included. Every input with a check signal
is checked. CXSDATACHK and CXSCNTLCHK are checked only in VALID cycles, and
the check bits of CXSVALID, CXSCRDGNT, CXSCRDRTN and CXSACTIVEACK in every
cycle out of reset. CXSACTIVEREQ and its check bit are compared after the
synchronizer, and a disagreement is an error only when it lasts two cycles in
a row. A longer disagreement is one error. CXSDEACTHINT has no check bit.

Errors on CXSCNTLCHK and CXSVALIDCHK are reported as code 0x01, and errors
on the check bits of CXSCRDGNT, CXSCRDRTN, CXSACTIVEACK and CXSACTIVEREQ as
code 0x02. Data parity errors in idle chunks are ignored. The action on each
error is in section 9.

3.4 Packets in flits
--------------------

A flit is four 16-byte chunks, chunk ``i`` being ``CXSDATA[i*128 +: 128]``.
A packet is one header chunk (``tsy_hdr_t``, struct bit 0 on chunk bit 0),
followed when ``has_data`` is set by four line chunks carrying line bits
[127:0], [255:128], [383:256] and [511:384] in that order. A packet is
therefore 16 or 80 bytes and may straddle two flits.

The transmitter keeps these rules, and the receiver relies on them:

- A packet starts on a chunk boundary, and END\ *n*\ PTR of its end names
  the last word of its last chunk (``chunk * 4 + 3``).
- At most two packets start and two end in one flit, and pointers rise
  with ``n``.
- Once started, a packet is sent in consecutive chunks of consecutive
  flits, with no idle chunk inside it (CXSCONTINUOUSDATA).
- Chunks that carry no part of a packet, before the first start or after
  the last end of a flit, are idle and carry zero.
- A packet is started only when the whole packet is ready and every credit
  it needs (section 3.7) is held.

The transmitter of this block also keeps these limits, which a receiver
must not rely on:

- A second packet starts in a flit only after a first start of 16 bytes.
- At most one 80-byte packet starts in a flit.
- In a flit where a packet from the previous flit ends, a second start is
  an 80-byte packet, so the flit holds no more than two ends.

The transmitter starts packets in this priority: ``OP_LC_UP``, then the
persistent, response and writeback classes in round-robin, then the request
lanes, then ``OP_LC_CREDIT``. A request lane whose head packet holds its
credits wins the next start once ``REQ_STARVE`` starts of the other classes
have gone ahead of it, and a ``REQ_STARVE`` of zero puts requests first.

A packet whose staged line is found uncorrectable in the transmitter is sent
with ENDERROR. Correctable errors in staged lines are corrected and not
recorded.

On one link carrying a 1:1 stream of 16- and 80-byte packets, with credits
never limiting, a valid flit carries at least 56 packet bytes on average.

3.5 Packet header
-----------------

Every packet begins with a 128-bit ``tsy_hdr_t``. Fields that an opcode does
not use are zero.

=========  ===============  ===============================================
Bits       Field            Meaning
=========  ===============  ===============================================
[2:0]      ``cls``          ``tsy_cls_e``: ``CLS_REQ`` (0), ``CLS_PER``
                            (1), ``CLS_RSP`` (2), ``CLS_WB`` (3) or
                            ``CLS_LINK`` (4)
[4:3]      ``lane``         Request lane, ``lane_of(addr)``, requests only.
                            ``lane_of(addr)`` is (``addr[16:11]`` XOR
                            ``addr[22:17]``) modulo 3.
[8:5]      ``opcode``       ``tsy_op_e``
[11:9]     ``src``          Socket that created the packet
[14:12]    ``dst``          Destination socket of a unicast
[15]       ``bcast``        Broadcast to every other socket
[16]       ``bank``         Receive header bank on the next hop
[17]       ``has_data``     Four line chunks follow
[25:18]    ``tag``          Requester tag, echoed in responses
[71:26]    ``addr``         Line address (``LINE_ADDR_W`` = 46)
[75:72]    ``tokens``       Tokens carried, 1 to 8
[76]       ``owner``        The owner token is among them
[77]       ``dirty``        Line is newer than memory (with ``owner``)
[78]       ``poison``       Line data is poisoned
[81:79]    ``pslot``        Persistent entry, 0 to 4 (4 is the recall)
[82]       ``pwrite``       Persistent request is a write
[84:83]    ``crd.data[0]``  Data credits returned for ``DQ_RSP``
[86:85]    ``crd.data[1]``  Data credits returned for ``DQ_WB``
[88:87]    ``crd.bank[0]``  Bank credits returned for bank 0
[90:89]    ``crd.bank[1]``  Bank credits returned for bank 1
[102:91]   ``crd.hdr[q]``   Header credits returned for queue ``q``
                            (``tsy_cq_e``), bits ``[92+2q:91+2q]``
[127:103]  ``rsvd``         Zero
=========  ===============  ===============================================

The opcodes (``tsy_op_e``), their classes and the fields they use are
listed below.

=================  =====  ============  ========  ===================================
Opcode             Value  Class         Routing   Fields used
=================  =====  ============  ========  ===================================
``OP_GETS``        0      ``CLS_REQ``   bcast     ``lane``, ``tag``, ``addr``
``OP_GETM``        1      ``CLS_REQ``   bcast     ``lane``, ``tag``, ``addr``
``OP_PACT``        2      ``CLS_PER``   bcast     ``addr``, ``pslot``, ``pwrite``
``OP_PDEACT``      3      ``CLS_PER``   bcast     ``addr``, ``pslot``
``OP_TOKENS``      4      ``CLS_RSP``,  unicast   ``tag``, ``addr``, ``tokens``,
                          ``CLS_WB``              ``owner``, ``dirty``, ``poison``,
                                                  ``has_data``
``OP_LC_CREDIT``   8      ``CLS_LINK``  one hop   ``crd``
``OP_LC_UP``       9      ``CLS_LINK``  one hop   ``addr``, ``tag``, ``crd``
=================  =====  ============  ========  ===================================

Every packet carries ``src``, ``dst`` (zero for a broadcast), ``bcast``,
``bank`` and ``crd``. An ``OP_TOKENS`` packet has ``owner`` set only with
``has_data``, and ``dirty`` only with ``owner``. ``OP_TOKENS`` goes on
``CLS_RSP`` to a requester and on ``CLS_WB`` to the home socket of the
line. The tag of a response is a hint, and the line address decides which
agent receives it.

3.6 Link-control packets
------------------------

Link-control packets (``CLS_LINK``) travel one hop. The receiving front end
consumes them, never stores them, and owes no credit for them. They use no
class, bank or data credit, but they take their place in a flit and need a
CXS credit like any other chunk. ``src`` is the sender and ``dst`` its
neighbor on that port.

``OP_LC_UP`` is sent once each time both directions of the port reach RUN
with ``LINK_REQ`` set. It is not sent if ``LINK_REQ`` or ``LINK_EN`` falls,
or a direction leaves RUN, before it is scheduled. Its ``addr`` carries the
sender's initial receive credits as ``tsy_crd_init_t``, and ``tag`` carries
the header slots per bank minus one (127).

=========  ===================  ========================================
Bits       Field                Value sent
=========  ===================  ========================================
[23:0]     ``hdr_rsv[q]``       Reserved header slots of queue ``q``,
                                bits ``[4q+3:4q]``
[31:24]    ``hdr_shared``       ``RXB_HDR_SHARED`` (194)
[35:32]    ``data_rsv[0]``      ``RXB_DATA_RSV_RSP`` (8)
[39:36]    ``data_rsv[1]``      ``RXB_DATA_RSV_WB`` (8)
[45:40]    ``data_shared``      ``RXB_DATA_SHARED`` (48)
=========  ===================  ========================================

The reserved header slots are ``RXB_HDR_RSV_REQ`` (8) for each request lane,
``RXB_HDR_RSV_PER`` (8), ``RXB_HDR_RSV_RSP`` (15) and ``RXB_HDR_RSV_WB``
(15). No reserve may exceed 15, the largest value of its field.

The receiver takes the initial credits from ``addr[45:0]`` and does not
check ``tag``. Of two ``OP_LC_UP`` in one flit the second is used, and an
``OP_LC_UP`` that ends with ENDERROR is ignored.

``OP_LC_CREDIT`` carries only credit returns in ``crd``. It is sent once
credits have been owed for ``CRD_IDLE`` cycles (section 8.2), and at least
one, in which no packet other than an ``OP_LC_CREDIT`` was scheduled to
start on that port. A ``CRD_IDLE`` of 0 therefore acts as 1. An
``OP_LC_CREDIT`` does not end the idle count, so once owed credits have
waited ``CRD_IDLE`` idle cycles, further ``OP_LC_CREDIT`` packets follow
without a new wait while credits are still owed, each with up to
``CRD_RTN_MAX`` credits a field. The count starts again once no credit is
owed. The cycles are counted
where flits are scheduled, so cycles in which built flits wait for a CXS
credit count as idle.

3.7 Class credits
-----------------

Every packet that the next hop stores needs three kinds of credit, all held
by the sender and returned by the receiver of the same link.

=============  =====================  =========================================
Credit         Held per               Used by
=============  =====================  =========================================
Header         Credit queue           Every stored packet, for the queue
               (``tsy_cq_e``)         ``cq_of(cls, lane)``
Bank           Header bank (2)        Every stored packet, for the bank named
                                      in ``hdr.bank``
Data           Data queue             Every stored packet with ``has_data``
               (``tsy_dq_e``)         (response and writeback only)
=============  =====================  =========================================

The credit queues and data queues are encoded as below.

===========  =====  ==========================================
Queue        Value  Packets
===========  =====  ==========================================
``CQ_REQ0``  0      ``CLS_REQ`` of lane 0
``CQ_REQ1``  1      ``CLS_REQ`` of lane 1
``CQ_REQ2``  2      ``CLS_REQ`` of lane 2
``CQ_PER``   3      ``CLS_PER``
``CQ_RSP``   4      ``CLS_RSP``
``CQ_WB``    5      ``CLS_WB``
``DQ_RSP``   0      ``CLS_RSP`` with ``has_data``
``DQ_WB``    1      ``CLS_WB`` with ``has_data``
===========  =====  ==========================================

Header and data credits are held as a reserved count per queue and one
shared pool. A sender uses the reserved count of a queue first and then the
shared pool. A returned credit refills the queue's reserved count up to its
initial value, and the rest goes to the shared pool. Bank credits are a plain
count per bank, ``RXB_HDR_PER_BANK`` (128) at link-up. The sender chooses a
bank for which it holds a credit and writes it in ``hdr.bank``, and two
stored packets that start in one flit name different banks. This block gives
the first stored start of a flit the bank with more credits and the second
start the other bank.

A sender may use class credits only while ``LINK_UP`` is set and after the
peer's ``OP_LC_UP`` has arrived. Every ``OP_LC_UP`` that arrives while
``LINK_EN`` is set loads all class credit counts afresh, and credit returns
that arrive before the first one are ignored.

A receiver owes credits for a packet when every copy of it has left the
receive buffer, or at once when the packet is discarded for ENDERROR or an
uncorrectable stored header. Packets discarded for a header or control
parity error owe nothing, and their ``hdr.crd`` is not taken, because the
link goes down and credits are set again at the next link-up. The
``hdr.crd`` of a packet that ends with ENDERROR is still taken. A receiver
owes one header credit for the packet's queue, one bank credit for the bank it used, and one data credit
when the packet had a line. Owed credits are returned in ``hdr.crd`` of any
packet going the other way on the same link, up to ``CRD_RTN_MAX`` (3) per
field and packet, or in ``OP_LC_CREDIT``. The receiver takes ``hdr.crd``
from every arriving packet, link-control packets included.

The reserved shares keep every credit queue moving on its own. Each request
lane and the persistent, response and writeback classes can always make
progress on their reserved credits, and the response and writeback classes
are always sunk at their destination (section 5.2, rule 5), so no class
waits on another.

3.8 Routing
-----------

A unicast for socket ``t`` at socket ``s`` is delivered locally when
``s == t`` and otherwise leaves on port ``d``, the lowest set bit of
``s ^ t``. A broadcast of request lane ``r`` uses the dimension order
``r, r+1, r+2`` (mod 3), and persistent broadcasts use 0, 1, 2. A broadcast
injected locally leaves on all three ports. One that arrived on port ``d``
is delivered locally and forwarded on every port that comes after ``d`` in
its order, so every other socket receives exactly one copy. A forwarded
packet keeps its credit queue and its fields, except ``bank`` and ``crd``,
which belong to each hop. Packets of one credit queue from one input to one
output keep their order, so persistent messages between two sockets are
delivered in the order sent. Packets passing through never reach the mesh.

============================================================================
4 Mesh Channels
============================================================================

4.1 Flow control
----------------

Every channel is credited. A sender drives ``valid`` with a flit only while
it holds a credit, and each valid cycle uses one. The receiver returns one
credit per cycle in which it drives ``crd`` high. After reset the bridge
returns 15 credits on each receive channel, one a cycle starting in the
first cycle after reset, and the mesh may grant the bridge at most 15
outstanding credits on each transmit channel. The bridge never holds a
credit that the mesh has not granted. The mesh side's credit counts of the
bridge's eight channels must be reset together with ``rst_ni``.

Snoop credits are the reserve for home snoops. The snoop receive channel
carries only home snoops, and its 15 credits never exceed the
``TRK_SNOOP_RSV`` (16) tracker entries reserved for them, so every home snoop
is accepted and answered.

The bridge accepts every response and data flit without waiting on any
transmit channel. The clusters and the local home must do the same
(section 4.5). A response or data flit that matches no transaction of the
bridge is discarded and its credit returned, and no error is recorded.

4.2 Flit fields
---------------

The fields of each flit type are listed from bit 0 upwards. ``src`` and
``tgt`` are mesh node IDs (``NODE_ID_W`` = 7). ``txn`` is chosen by the
node that starts a transaction and echoed in every flit that answers it.

=================  ========  ==========  ==========  ==========  ===========
Field              mreq      mrsp        msnp        mdat        Meaning
=================  ========  ==========  ==========  ==========  ===========
``src``            [6:0]     [6:0]       [6:0]       [6:0]       Sender node
``tgt``            [13:7]    [13:7]      [13:7]      [13:7]      Target node
``txn``            [21:14]   [21:14]     [21:14]     [21:14]     Transaction
``opcode``         [25:22]   [25:22]     [25:22]     [25:22]     Opcode
``addr``           [71:26]               [71:26]                 Line address
``state``                    [28:26]                 [28:26]     Cache state
``dirty``                    [29]                    [29]        Dirty data
``poison``                                           [30]        Poisoned
``data``                                             [542:31]    Line
=================  ========  ==========  ==========  ==========  ===========

The opcodes of the four channels (``tsy_mreq_op_e``, ``tsy_mrsp_op_e``,
``tsy_msnp_op_e`` and ``tsy_mdat_op_e``) are encoded as below.

=====  =====================  ==================  ====================  ========================
Value  mreq                   mrsp                msnp                  mdat
=====  =====================  ==================  ====================  ========================
0      ``MREQ_READ_SHARED``   ``MRSP_COMP``       ``MSNP_SHARED``       ``MDAT_COMP_DATA``
1      ``MREQ_READ_UNIQUE``   ``MRSP_COMP_ACK``   ``MSNP_UNIQUE``       ``MDAT_SNP_RESP_DATA``
2      ``MREQ_CLEAN_UNIQUE``  ``MRSP_SNP_RESP``   ``MSNP_CLEAN_INV``    ``MDAT_WRITE_DATA``
3      ``MREQ_WRITE_BACK``    ``MRSP_RETRY``
4      ``MREQ_EVICT``         ``MRSP_WRITE_ACK``
5      ``MREQ_WRITE_LINE``    ``MRSP_ERROR``
8                                                 ``MSNP_HOME_SHARED``
9                                                 ``MSNP_HOME_UNIQUE``
=====  =====================  ==================  ====================  ========================

The bridge numbers the transactions that it starts as listed below.
Answers to transactions that a cluster or the local home starts keep that
``txn``.

=========  ===============================================================
``txn``    Transactions started by the bridge
=========  ===============================================================
0-95       Reads and writes of request-engine entry ``txn`` to the local
           home, and their ``MRSP_COMP_ACK``
96-127     Home filter writes to the local home, one per write buffer (32)
128-159    Cluster snoops, one per snoop slot (32)
160-255    Not used
=========  ===============================================================

The cache states (``tsy_mstate_e``) that the bridge grants and that clusters
report are defined below. A copy with write-back responsibility must return
the line when it leaves the cluster.

==========  =====  ==========================================================
State       Value  Meaning
==========  =====  ==========================================================
``MST_I``   0      No copy
``MST_SC``  1      Shared copy without write-back responsibility
``MST_SO``  2      Shared copy with write-back responsibility, clean or dirty
``MST_UC``  3      Unique copy, clean, with write-back responsibility
``MST_UD``  4      Unique copy, dirty, with write-back responsibility
==========  =====  ==========================================================

4.3 Node IDs and addresses
--------------------------

Cluster ``c`` (0 to 15) has node ID ``c``, and its bit in the token cache
presence vector is bit ``c``. The node IDs of the local home and of the
bridge itself are programmed in the ``MESH_NODE`` register before the
domain join. The block does not lock the register, and software must not
change it while joined. The home socket of a line is
``PA[HOME_LSB + 2 : HOME_LSB]`` of its physical address, with ``HOME_LSB``
from the same register, where bits below bit 6 or above bit 51 read as zero.
A line homed at this socket is a local line, and any other line is remote.

4.4 Transactions
----------------

Clusters send requests for remote lines of this plane to the bridge. The
bridge answers them as its home, snoops clusters for the tokens and data
that remote sockets ask for, and reads and writes local lines through the
local home. The local home snoops the bridge for global permission on local
lines. The transactions are listed below.

==========================  ============  ==================================
Request                     From, to      Answers
==========================  ============  ==================================
``MREQ_READ_SHARED``        cluster,      ``MDAT_COMP_DATA`` with ``MST_SC``
                            bridge        or ``MST_SO``, then ``MRSP_COMP_ACK``
                                          from the cluster
``MREQ_READ_UNIQUE``        cluster,      ``MDAT_COMP_DATA`` with ``MST_UC``
                            bridge        or ``MST_UD``, then
                                          ``MRSP_COMP_ACK``
``MREQ_CLEAN_UNIQUE``       cluster,      ``MRSP_COMP`` with ``MST_UC``, or
                            bridge        ``MST_UD`` when the line is dirty,
                                          while the cluster's copy is still
                                          present, else as
                                          ``MREQ_READ_UNIQUE``. Either way
                                          ``MRSP_COMP_ACK`` follows, and the
                                          bridge sends no snoop of the line
                                          to that cluster before it
``MREQ_WRITE_BACK``         cluster,      ``MDAT_WRITE_DATA`` from the
                            bridge        cluster with the same ``txn``, then
                                          ``MRSP_COMP``
``MREQ_EVICT``              cluster,      ``MRSP_COMP``
                            bridge
``MREQ_READ_SHARED``        bridge,       ``MDAT_COMP_DATA``, then
                            home          ``MRSP_COMP_ACK`` from the bridge
``MREQ_READ_UNIQUE``        bridge,       ``MDAT_COMP_DATA`` (``dirty`` set
                            home          when memory is stale), then
                                          ``MRSP_COMP_ACK``
``MREQ_WRITE_LINE``         bridge,       ``MDAT_WRITE_DATA`` from the bridge
                            home          with the same ``txn``, then
                                          ``MRSP_WRITE_ACK``
``MSNP_SHARED``             bridge,       ``MDAT_SNP_RESP_DATA`` from a copy
                            cluster       with write-back responsibility, which
                                          becomes ``MST_SO``, else
                                          ``MRSP_SNP_RESP``
``MSNP_UNIQUE``,            bridge,       Copy invalidated. ``MDAT_SNP_RESP_DATA``
``MSNP_CLEAN_INV``          cluster       from a copy with write-back
                                          responsibility, else
                                          ``MRSP_SNP_RESP``
``MSNP_HOME_SHARED``,       home,         Section 5.4
``MSNP_HOME_UNIQUE``        bridge
==========================  ============  ==================================

The bridge uses ``MSNP_CLEAN_INV`` when a line leaves the socket (eviction,
recall, a last token sent away) and ``MSNP_UNIQUE`` when another requester
takes it. Clusters treat the two alike. Snoop answers carry the state left
in the cluster in ``state`` and, with data, the dirty flag in ``dirty``. A
copy left in ``MST_SO`` after an answer with ``dirty`` set may treat the
line as clean, because the bridge keeps the line dirty while the socket
holds the owner token.

A read of a remote line is granted ``MST_SO`` or ``MST_UC``/``MST_UD`` when
the socket holds the owner token and no cluster holds a copy with
write-back responsibility, whether the line is clean or dirty. Otherwise it
is granted ``MST_SC``. A unique grant always holds all eight tokens, so it
always carries the responsibility. The copy with responsibility is the
socket's only copy of the data, because the token cache stores none.

Every request on the request channel is checked in the order below, and
the first check that applies decides the answer.

1. Before ``JOIN_ACK`` every request, write-backs and evicts included, is
   answered with ``MRSP_ERROR`` and recorded with code 0x12.
2. A request for a line of another plane or for a local line, with
   ``MREQ_WRITE_LINE`` or an opcode above 5, or from a node that is not a
   cluster, is answered with ``MRSP_ERROR`` and recorded with code 0x11.
3. While ``QUIESCE_REQ`` is set, ``MREQ_READ_SHARED``, ``MREQ_READ_UNIQUE``
   and ``MREQ_CLEAN_UNIQUE`` are answered with ``MRSP_RETRY``, and the
   cluster sends the request again later. No error is recorded.

While ``QUIESCE_REQ`` is set the bridge also returns no credit on the
request channel. The credits of requests it takes in that time are owed and
are returned, one a cycle, once ``QUIESCE_REQ`` is cleared. New cluster
requests therefore wait in the mesh and are never dropped. Request credits
may still be returned in the first cycle after the access phase that sets
``QUIESCE_REQ``, and none after it. Only requests sent on the (at most 15)
credits that the mesh holds by then reach check 3.

``MREQ_WRITE_BACK`` and ``MREQ_EVICT`` that pass the first two checks are
always accepted. A cluster whose ``MREQ_WRITE_BACK`` was refused may still
send its ``MDAT_WRITE_DATA``, which the bridge discards. Write data that
matches no accepted write-back is held for up to 64 cycles, so that a
write-back still on its way can claim it, and is then discarded.

4.5 Rules for the clusters and the local home
---------------------------------------------

The bridge is correct only when the mesh agents keep these rules, and the
testbench models check them.

1. A cluster never drops a copy silently. An ``MST_SC`` copy leaves with
   ``MREQ_EVICT``, and a copy in ``MST_SO``, ``MST_UC`` or ``MST_UD`` leaves
   with ``MREQ_WRITE_BACK`` and its data.
2. A cluster that receives a line performs at least one access to it before
   it answers a snoop of that line.
3. A cluster that has sent ``MREQ_WRITE_BACK`` or ``MREQ_EVICT`` answers a
   snoop of that line, until its ``MRSP_COMP`` arrives, with
   ``MRSP_SNP_RESP`` and ``MST_I``. The bridge takes the data from the
   write.
4. Clusters and the local home answer snoops, and accept responses and
   data, without waiting for any request of their own.
5. The local home handles the requests of one line one at a time, in
   arrival order.
6. The local home serves the bridge's own reads and writes without snooping
   the bridge.
7. A home snoop answered with ``MRSP_RETRY`` releases the line. The local
   home then handles every request of that line that it has received, the
   bridge's included, before it sends the same snoop again. It sends it
   again until it gets another answer.
8. ``MRSP_WRITE_ACK`` is sent only once every later request of the line at
   the local home sees the written data.
9. A cluster sends the ``MDAT_WRITE_DATA`` of a write-back only after the
   ``MREQ_WRITE_BACK`` itself has been sent. The data channel keeps its
   credits during a quiesce, and data whose request still waits for a
   request credit would be discarded after 64 cycles (section 4.4).

============================================================================
5 Token Protocol
============================================================================

5.1 Holders
-----------

Every line of the plane has exactly eight tokens, one of them the owner
token, held by sockets or carried in ``OP_TOKENS`` packets. A remote line's
tokens in a socket are held in its token cache entry and its agents, and a
local line's tokens at home are counted by the home filter, where a miss
means that all eight are at home. Tokens are never created or dropped.

The invariants below hold at every cycle, and the reference model checks
them from the packets that the link monitors see.

- Per line, the tokens held plus the tokens in flight equal eight, with
  exactly one owner token.
- A socket that writes a line holds all eight tokens.
- Every load returns the value of the latest store to the line.
- A persistent request completes within a bounded time (section 5.5).

5.2 Rules
---------

The rules below govern every socket. "Local copies" are the clusters'
copies of a remote line, or the local home's copies of a local line.

1. A socket that holds the owner token answers a transient ``OP_GETS`` with
   the data and one token. It sends a non-owner token (``owner`` and
   ``dirty`` clear) when it holds two or more. When the owner token is its
   only token, it sends the owner token with the data and the dirty flag
   after invalidating its local copies. A socket without the owner token
   sends nothing.
2. A socket that holds tokens answers a transient ``OP_GETM`` with all of
   them, with the data when the owner token is among them, after
   invalidating its local copies.
3. A transient request that finds a tracker of the socket active on its
   line waits behind that tracker and is answered by rules 1 and 2 when the
   tracker finishes. It is dropped when it has waited longer than
   ``REQ_TIMEOUT``, because its requester has sent it again by then. A
   transient request is ignored when a request-engine entry holds the line,
   when a persistent request of any socket is active for the line, when no
   unreserved request-engine entry is free, or, at the home, when its home
   filter set is full or another socket's persistent request waits on that
   set.
4. A socket sends its last token of a line away only after all its local
   copies are invalid.
5. Tokens that arrive in ``OP_TOKENS`` go to the first of these that
   applies:

   a. at the line's home socket only, another socket's active persistent
      request for the line, through the home filter (rule 7);
   b. the socket's own active tracker for the line, which is a tracker of
      the socket that holds the line. One that has given the line up by
      rule 7 and not yet bound it again does not, so tokens that arrive
      meanwhile go home by (c);
   c. the home, by the home filter when this socket is the home, and
      otherwise on ``CLS_WB`` to the home socket.

   A socket that is not the home therefore sends every token that it cannot
   use home, never to another requester, and the home sinks every
   writeback.
6. A transient request that gets no answer within ``REQ_TIMEOUT`` cycles is
   sent again. After ``ATTEMPTS_PERSIST`` (2) failed attempts it becomes
   persistent. It skips the transient attempts, or stops them at once, while
   the socket's own table holds a valid entry of any socket for the line,
   because every transient request is ignored then (rule 3).
7. While another socket's persistent write is active for a line, a socket
   sends all the tokens it holds for that line, with the data when the
   owner token is among them, to that requester. While another socket's
   persistent read is active, the holder of the owner token sends it with
   the data, and other holders keep their tokens. Tokens that arrive later
   follow rule 5, so the home forwards those that reach it. A tracker that
   still collects for the line gives its tokens back to its token cache or
   home filter entry, from which they are forwarded, and an owner token whose
   data only the tracker holds goes home on ``CLS_WB`` with the data. Which
   request is active is read from the socket's own table when the tokens
   are handed over for sending, and not when the answer was decided
   (section 5.3).
8. When the last local copy of a remote line leaves a socket, the socket
   sends every token it holds home on ``CLS_WB``, with the data when the
   owner token is among them. When the copy with write-back responsibility
   leaves while other copies stay, the socket sends the owner token and the
   data home and keeps its other tokens, unless the owner token is its only
   token. Then it invalidates the other copies first and sends everything
   home.
9. A socket evicts a remote line from a full token cache set by snooping
   every local copy with ``MSNP_CLEAN_INV`` and then looking the line up in
   its persistent table. Under another socket's active persistent write it
   sends every token to that requester, with the data when the owner token
   is among them. Under another socket's active persistent read it sends
   the owner token with the data to the requester, and the other tokens
   home without data. In every other case it sends every token home on
   ``CLS_WB`` with the data and the dirty flag when the owner token is among
   them. When the owner token is held but the snoop returns no data, the
   responsible copy's write-back is on its way, and that write-back sends
   the tokens home by rule 8. A set that holds more lines than
   ``TC_WAY_LIMIT`` is evicted down to the limit, also when every eviction
   slot was busy as it went over.

5.3 Persistent requests
-----------------------

Every socket has ``PT_SLOTS`` (4) persistent slots for misses and one recall
entry (``PT_RECALL_SLOT``, ``pslot`` 4) used only by home filter recalls.
Every instance keeps a table of eight sockets by ``PT_ENTRIES`` (5)
entries, each holding valid, line address, read or write, and marked. A
socket holds at most one entry per line.

- ``OP_PACT`` sets the sender's entry ``pslot`` in every table. The sender
  sets its own at once.
- For each line the active entry is the valid entry of the lowest socket
  number.
- ``OP_PDEACT`` clears the sender's entry and marks every other valid entry
  for that line. The sender clears and marks in its own table at once. An
  own ``OP_PACT`` or ``OP_PDEACT`` leaves at most 150 counted cycles after
  the table makes it, counted as below with the credits of ``CQ_PER``, at a
  ``REQ_STARVE`` of 16 or more (250 at 1 to 15, and no bound at zero). An
  own ``OP_PDEACT`` marks the entries that the table holds when it is made,
  so an ``OP_PACT`` that arrives before it leaves may stay unmarked until
  the next ``OP_PDEACT`` of the line.
- A socket does not send ``OP_PACT`` for a line while its own table holds a
  marked entry for that line. The rule applies when the request is checked,
  before it waits for a free slot and for the table to make its
  ``OP_PACT``. The table makes a message only while it can pass changes
  of the active requests on to the request engine, and the engine can hold
  them back until local snoops end, so neither wait has a bound in counted
  cycles. An ``OP_PACT`` checked before a mark of its line arrived may
  therefore leave at any time after the mark, within the bound above of the
  table making it.
- A persistent request that has what it needs serves every local request
  queued on its line at that moment, in order, and sends ``OP_PDEACT`` once
  the last of them has been acknowledged. Local requests that join a line
  whose own persistent request is pending or active skip the transient
  attempts.
- A recall takes a line that has no local agent, evicting it from the home
  filter with a persistent write. It depends only on token caches, never
  on another home filter.

A home socket recalls the victim of a full home filter set that one of its
agents has met. A home entry takes the victim as soon as it is named, and
its acquire binds the victim's way to the recall, so a later allocation in
the set names another way. A victim that finds no home entry free for
recalls waits in the recall queue of the home, which holds
``HOME_VICTIMS`` (4) lines in the order they were named. A full-set answer
whose victim is already queued or recalled names nothing new. One that
finds the queue full is not kept, and the set is named again when its
requester tries again. At most ``HOME_RECALLS`` (6) home entries recall at
once, and recalls start only while four home entries stay free for snoops
and tokens.

A recall sends ``OP_PACT`` as a write at once, without a transient attempt.
The first recall takes the recall entry. While the recall entry is held,
up to ``HOME_RECALL_PSLOTS`` (2) more recalls take persistent slots 0 to 3
as an escalation does, so that two slots are always left to escalations and
retried home snoops. Further recalls wait for one of these three. Other
sockets answer by rule 7, and dirty data that reaches the home is written
to the local home. Once all eight tokens are home, the recall sends
``OP_PDEACT`` for its entry, and once the write is acknowledged it releases
the way by its line address, which frees it. A recall is given up without
any message when the victim's line has meanwhile been bound by another
agent, when it is write-pending, or when the set has been fenced. A home
snoop of a line being recalled is answered with ``MRSP_RETRY``, and
requests of other lines of the set retry until the freed way is taken.
While another socket's persistent request is active on the victim, the
recall yields as any home entry does and continues once that request has
been deactivated.

An answer can wait a long time between its decision and its tokens leaving,
because a local snoop or a read through the local home may take any time,
and the active request of the line may change meanwhile. A holder therefore
fixes the destination of an ``OP_TOKENS`` response when the agent hands the
packet over for sending, after every snoop and read of the answer. The
packet goes to the socket whose persistent request is active for the line
in the holder's own table in that cycle, when that is another socket, and
otherwise to the requester that the agent answers. The tokens and data are
the ones decided on. As a result:

- Once a holder's table shows that a request has been deactivated, no
  response is handed over to it while another socket's request is active
  for the line. With no other request active, a response already decided
  may still go to it, and that socket passes the tokens on by rule 5.
- A transient answer decided before an activation goes to the activated
  socket, or to its own requester when the activated request is the
  holder's own.
- Tokens that the holder kept are collected by the active request under
  rule 7.

A response may still leave the holder's pins after its table has changed,
but only within a bound. Once the persistent request of socket A has been
the active one for a line in the table of socket S for ``RSP_LAG`` (100)
counted cycles, every ``OP_TOKENS`` packet for that line that S sends on
``CLS_RSP`` goes to A, when A is not S. The bound covers the table's
update, the agent's hand-over and the way out through the router and the
packer. For the bound, S's table changes when an ``OP_PACT`` or
``OP_PDEACT`` arrives at S's receive pins, and for S's own messages when
they leave the first of its ports, and a packet is sent when its first flit
leaves S's pins. A cycle is
not counted when any link port of S is outside RUN, holds no CXS credit, or
lacks a header, bank or data credit that a response with data needs
(section 3.7). All three ports count because S's responses share one
injection queue, in which a packet for a stalled port holds back those
behind it.

5.4 The local home and the bridge
---------------------------------

The bridge answers a home snoop with one of these responses.

========================  ==========  =====================================
Answer                    ``state``   Meaning for the local home
========================  ==========  =====================================
``MRSP_SNP_RESP``         ``MST_SC``  Shared permission, memory is current
``MRSP_SNP_RESP``         ``MST_UC``  All eight tokens home, memory is
                                      current
``MDAT_SNP_RESP_DATA``    ``MST_SC``  Shared permission with a copy of the
                                      line, which the home may give for
                                      reading and must not write
``MRSP_RETRY``            ``MST_I``   Release the line and send again
                                      (section 4.5, rule 7)
========================  ==========  =====================================

``MSNP_HOME_SHARED`` is answered with ``MRSP_SNP_RESP`` when the owner
token is home, and with ``MDAT_SNP_RESP_DATA`` when only a copy of the line
has reached the home.

Dirty data never reaches the local home in a snoop answer. It is always
written first (rule 5 below), so memory is current whenever the bridge
grants all eight tokens.

The local home may keep the line of a ``MDAT_SNP_RESP_DATA`` answer and give
it for reads, never writing it to memory, until it next serves a
``MREQ_READ_UNIQUE`` of the bridge for that line. The copy stays valid that
long because the bridge sends the home socket's last token away only after
such a read has invalidated the local copies (rule 4 of section 5.2).

A remote ``OP_GETM`` that finds tokens at home but not the owner token is
served with ``MREQ_READ_UNIQUE``, so that the local copies are invalidated.
The data returned is dropped, and the tokens leave without data.

A home snoop is answered at once when the home filter shows what it needs
(``MSNP_HOME_SHARED`` needs the owner token home, ``MSNP_HOME_UNIQUE`` all
eight). Otherwise a tracker from the snoop reserve collects the tokens by
the rules of section 5.2 and answers. The following rules keep the local home
and the request engine from waiting on each other.

1. A request-engine entry takes its tokens off the home count when it is
   allocated, before it sends its read to the local home.
2. A home snoop that meets an entry serving a transient request cancels it
   (the transient request fails) and takes its tokens back. The cancelled
   entry is kept until its read returns, and until then that snoop and
   every later home snoop of the line are answered with ``MRSP_RETRY``.
   Dirty data returned by the read is written to the local home by rule 5,
   and clean data is discarded.
3. A home snoop is answered with ``MRSP_RETRY`` when it meets an entry
   serving another socket's persistent request, and when its tracker still
   lacks tokens while another socket's persistent request becomes active
   or while a request-engine entry of the line waits for the local home.
4. The tracker of a retried home snoop keeps its attempt count, tokens and
   persistent slot, and the snoop sent again binds to it. A tracker whose
   snoop gets any other answer keeps nothing for it. Tokens that reach it
   later go to the home filter with no broadcast and no ``OP_PACT``, and a
   persistent request that it still holds is deactivated.
5. Dirty data that reaches the home socket with the owner token is always
   written to the local home with ``MREQ_WRITE_LINE``, whichever agent
   takes the tokens, and the line is write-pending until
   ``MRSP_WRITE_ACK``. A home snoop that finds write-pending, whether or
   not a tracker holds it, is answered with ``MRSP_RETRY``. A tracker that
   receives such data answers its snoop with ``MRSP_RETRY`` at once,
   because the local home serves the write only after that snoop, and it
   keeps the line and its tokens. The snoop sent again binds to the tracker
   and is retried until write-pending is clear, then answered from memory.
   The request engine sends no read of the line while the flag is set.
6. Tokens that the home forwards to a persistent requester leave with the
   data read through the local home by a request-engine entry from the
   persistent reserve (``RQE_PERSIST_RSV``, 8 entries).

5.5 Contention bound
--------------------

Under contention a line passes between sockets in turns. A turn costs a
handoff of about 300 cycles (a deactivation, a local snoop and up to three
hops) and about 40 cycles for each further local request served. With
``S`` = 8 sockets and ``n`` writers per socket, a turn takes about
``300 + 40n`` cycles, 460 at ``n = 4``.

A socket's new persistent request first waits until no marked entry for the
line remains, which takes at most the ``S - 1`` turns of the sockets marked
at the last deactivation. It then waits at most ``S`` turns, its own
included. A local request that arrives just after its socket's turn has
started waits for the rest of that turn as well. The longest wait is
therefore about ``2S(300 + 40n)``, which is 7,360 cycles at ``n = 4``,
within the 8,000-cycle target. The transient attempts add nothing under
contention because rule 6 of section 5.2 skips them. Without that rule the
bound would be ``2T + (2S - 1)(300 + 40n)``, 8,900 cycles at the default
``T``, over the target.

The count of turns holds from the moment an activation is known in every
table. It becomes a bound in cycles because the persistent class has
reserved credits and one fixed tree, so every persistent message is
delivered within a bounded time.

============================================================================
6 Where Requests Meet
============================================================================

The outcome of each meeting on one line or one resource is given below.
Where the order is free, every order gives the stated outcome.

.. list-table:: Meetings and outcomes
   :header-rows: 1
   :widths: 30 70

   * - Meeting
     - Outcome
   * - Two sockets request a line
     - Order free. Holders answer each request by rules 1 and 2. Either
       request may collect what it needs, or both may fail, time out and
       escalate, after which the lower socket number is served first and
       both complete. When both sockets already have a tracker active on
       the line, each defers the other's request (rule 3), so both escalate.
   * - A remote request and a busy tracker
     - The request waits behind the tracker (rule 3), or is dropped after
       ``REQ_TIMEOUT``.
   * - A remote request and a request-engine entry
     - The request is ignored (rule 3), and its requester sends it again.
   * - A local request and a request-engine entry on a remote line
     - The local request waits until the entry has finished.
   * - A home snoop and a request-engine entry
     - Rules 1 to 3 of section 5.4. Against a transient request the snoop
       wins and the transient request fails. Against another socket's
       persistent request the snoop is retried.
   * - The home's snoop and the bridge's own read of the line
     - The local home queues the bridge's read behind the snoop (rule 5 of
       section 4.5). The entry is cancelled or the snoop retried by section
       5.4, so the line is released and neither waits on the other.
   * - A dirty writeback and a home snoop
     - Order free. The data is written to the local home and the snoop is
       retried until ``MRSP_WRITE_ACK``, whether the writeback was sunk in
       the filter or taken by the snoop's own tracker. The snoop sent again
       is answered from memory.
   * - A cancelled request-engine entry and a home snoop
     - The snoop and any later home snoop of the line are retried until the
       entry's read has returned and any dirty data has been written.
   * - The home's own persistent request and a request-engine read
     - The home snoop bound to that request is retried while the entry
       waits for the local home, so the local home can serve the read.
   * - Two persistent requests on a line
     - The lower socket number is active. The other waits, is marked at the
       first deactivation, and is served before the first socket can
       activate again.
   * - A change of the active persistent request and an answer that waits
       for a local snoop or read
     - The answer goes to the request that is active in the holder's table
       when it is handed over, within the bound of section 5.3.
   * - A persistent request and a transient response in flight
     - The response follows rule 5. At a socket that is not the home it goes
       to the socket's active tracker, which gives it up by rule 7 while
       another socket's request is active, or home on ``CLS_WB``. At the home
       it is sunk and forwarded from the filter.
   * - An eviction under another socket's persistent request
     - Under a persistent write the evicted tokens and data go to the
       requester. Under a persistent read the owner token and data go to
       the requester and the other tokens go home (rule 9). Tokens of a
       cluster's own eviction go home and are forwarded from there.
   * - A recall and a home snoop or remote request of its line
     - The home snoop is retried until the recall has ended. A remote
       transient request is ignored once the recall's home entry holds the
       line (rule 3).
   * - Two allocations that find one home filter set full
     - Each names a different victim, because the first victim's way is
       bound to its recall. A victim that still waits in the recall queue
       can be named again, and that answer names nothing new.
   * - A remote transient request and a full home filter set
     - The request is ignored at once (rule 3) and holds nothing, and its
       requester sends it again. The home recalls a victim of the set.
   * - Another socket's persistent request and a full home filter set
     - The request waits at the home, which recalls a victim of the set for
       it, until a way of the set is freed. Until then every transient
       request for a line of the set is ignored, so the freed way goes to the
       persistent request. At most four such requests wait at a home at
       once. A further one is tried again when the persistent table sends
       its action again.
   * - A recall and a writeback of its line
     - Order free. The data is written to the local home, and the way is
       freed only after ``MRSP_WRITE_ACK``.
   * - A cluster eviction and a bridge snoop
     - Order free. The cluster answers the snoop with ``MST_I`` (rule 3 of
       section 4.5). A tracker uses the written data. A request-engine entry
       whose snoop needed the data drops the remote request, which its
       requester sends again, and the write-back then follows rule 8.
   * - Two local requests on a line
     - The second waits behind the first in arrival order and is served
       from its result where the tokens allow.
   * - A late response with no tracker
     - Sent home on ``CLS_WB``, or sunk when this socket is the home.
   * - Credits and CXSACTIVEACK during ACTIVATE
     - Order free. Credits are counted and used only from RUN.
   * - Two starts in one flit
     - They name different receive header banks.
   * - A clean owner token in the socket
     - The first copy granted carries write-back responsibility, so the
       data can always follow the owner token.
   * - Responses and writebacks redirected
     - Only towards the home on ``CLS_WB``, so the two classes never wait on
       each other.
   * - Four contended lines at one socket
     - Each takes one of the four slots while no recall holds one. Recalls
       use the recall entry and at most two of the slots, so at least two
       are left, and an escalation that finds none free waits for one.

============================================================================
7 Reset
============================================================================

``rst_ni`` resets the whole instance, which is one clock domain. While it is
low every valid, credit and ready output is low, including all mesh
``valid`` and ``crd`` outputs, CXSVALID, CXSCRDGNT, CXSCRDRTN,
CXSACTIVEREQ, CXSACTIVEACK, CXSDEACTHINT and ``pready_o``, so no port
accepts or offers a transfer. Check outputs carry the odd parity of their
signals. Reset clears all control state, leaves every CXS port in STOP and
every register at its reset value, and empties the token cache, home filter
and persistent table.

The first cycle after reset accepts an APB access and starts the mesh credit
returns. The token cache and home filter clear their arrays in the first 256
cycles after reset (one cycle per set of a bank at full size), and requests and home snoops accepted in that time are
served after it. The links stay in STOP until software brings them up
(section 8.5).

A reset of one instance while its plane runs loses the tokens that the
instance held and that were in flight through it. The plane's coherence is
not restored until every instance of the plane has been reset, because token
recreation is outside this block. The links recover without a reset of the
peers. Each peer sees ACK fall in RUN, records ``out_of_sequence`` and
forces the port to STOP. Its receiver sees REQ fall, waits in DEACTIVATE
for credits that the reset instance no longer holds, and forces STOP after
``DEACT_TIMEOUT`` with ``deact_timeout`` recorded. The reset instance ignores
the peer's REQ because its ``LINK_EN`` is clear. Software then clears and
sets ``LINK_EN`` on both sides and runs the link-up sequence again.

============================================================================
8 Registers
============================================================================

8.1 Access
----------

Every access completes with ``pready_o`` high in its access phase, except
that an access whose setup phase falls in reset gets one wait state. Writes
honor ``pstrb_i`` per byte. An access to an offset not listed below reads
zero, ignores a write and asserts ``pslverr_o``. Reserved fields read zero.
RO fields ignore writes, and W1C fields clear where a one is written.

8.2 Map
-------

The register map is listed below. The link registers and link counters
repeat per port ``d`` at a stride of 0x10.

=============  ===================  ======  ===========  =================================
Offset         Register             Access  Reset        Content
=============  ===================  ======  ===========  =================================
0x000          ``ID``               RO      0x5343_0100  Block and version
0x004          ``CONFIG``           RO      straps       Socket, plane and sizes
0x008          ``MESH_NODE``        RW      0x0031_2010  Node IDs and home map
0x010          ``DOMAIN_CTL``       RW      0x0000_0000  Join and quiesce requests
0x014          ``DOMAIN_STATUS``    RO      0x0000_0000  Join acknowledge and idle
0x018          ``REQ_TIMEOUT``      RW      0x0000_03E8  Transient request timeout
0x01C          ``TC_WAY_LIMIT``     RW      0x0000_0008  Token cache ways in use
0x020          ``LINK_CFG``         RW      0x0000_1020  Credit idle, request starvation
0x024          ``DEACT_TIMEOUT``    RW      0x0000_1000  DEACTIVATE limit in cycles
0x100 + 0x10d  ``LINK_CTL[d]``      RW      0x0000_0000  Link control
0x104 + 0x10d  ``LINK_STATUS[d]``   RO      0x0000_0202  Link status
0x200          ``ERR0_STATUS``      mixed   0x0000_0000  Uncorrected error record
0x204          ``ERR0_INFO``        RO      0x0000_0000  Location of the first error
0x208          ``ERR0_ADDR_LO``     RO      0x0000_0000  Line address [31:0]
0x20C          ``ERR0_ADDR_HI``     RO      0x0000_0000  Line address [45:32]
0x210          ``ERR0_COUNT``       RW      0x0000_0000  Errors since cleared
0x220          ``ERR1_STATUS``      mixed   0x0000_0000  Corrected error record
0x224          ``ERR1_INFO``        RO      0x0000_0000  As ERR0_INFO
0x228          ``ERR1_ADDR_LO``     RO      0x0000_0000  As ERR0_ADDR_LO
0x22C          ``ERR1_ADDR_HI``     RO      0x0000_0000  As ERR0_ADDR_HI
0x230          ``ERR1_COUNT``       RW      0x0000_0000  As ERR0_COUNT
0x240          ``IRQ_ENABLE``       RW      0x0000_0000  Interrupt enables
0x244          ``IRQ_STATUS``       RO      0x0000_0000  Interrupt sources
0x300 + 0x10d  ``CNT_FLITS[d]``     RW      0x0000_0000  Flits sent on port d
0x304 + 0x10d  ``CNT_BYTES[d]``     RW      0x0000_0000  Packet bytes in those flits
0x308 + 0x10d  ``CNT_STALLS[d]``    RW      0x0000_0000  Cycles a packet waited for credit
0x340          ``CNT_RETRIES``      RW      0x0000_0000  Transient requests sent again
0x344          ``CNT_ESCALATIONS``  RW      0x0000_0000  Requests made persistent
0x348          ``CNT_RECALLS``      RW      0x0000_0000  Home filter recalls
0x34C          ``CNT_CTL``          RW      0x0000_0000  Counter enable
=============  ===================  ======  ===========  =================================

Offsets 0x028 to 0x0FC, 0x130 to 0x1FC, 0x250 to 0x2FC and 0x350 to 0x3FC
are reserved for further controls, error records and counters.

8.3 Fields
----------

The fields of each register are listed below. Counters are 32 bits, wrap,
and count only while ``CNT_CTL.ENABLE`` is set. A value written to a counter
replaces the events of the same cycle.

===============================  =======  ======  ===============
Field                            Bits     Access  Reset
===============================  =======  ======  ===============
``ID.MINOR``                     [7:0]    RO      0x00
``ID.MAJOR``                     [15:8]   RO      0x01
``ID.PART``                      [31:16]  RO      0x5343
``CONFIG.SOCKET``                [2:0]    RO      ``socket_id_i``
``CONFIG.PLANE``                 [5:4]    RO      ``plane_id_i``
``CONFIG.TC_LINES_LOG2``         [20:16]  RO      15
``CONFIG.HF_LINES_LOG2``         [28:24]  RO      15
``MESH_NODE.HOME_NODE``          [6:0]    RW      0x10
``MESH_NODE.BRIDGE_NODE``        [14:8]   RW      0x20
``MESH_NODE.HOME_LSB``           [21:16]  RW      49
``DOMAIN_CTL.JOIN_REQ``          [0]      RW      0
``DOMAIN_CTL.QUIESCE_REQ``       [1]      RW      0
``DOMAIN_STATUS.JOIN_ACK``       [0]      RO      0
``DOMAIN_STATUS.IDLE``           [1]      RO      0
``REQ_TIMEOUT.CYCLES``           [15:0]   RW      1,000
``TC_WAY_LIMIT.WAYS``            [4:0]    RW      8 (1 to 16)
``LINK_CFG.CRD_IDLE``            [7:0]    RW      32
``LINK_CFG.REQ_STARVE``          [15:8]   RW      16
``DEACT_TIMEOUT.CYCLES``         [15:0]   RW      4,096
``LINK_CTL.LINK_EN``             [0]      RW      0
``LINK_CTL.LINK_REQ``            [1]      RW      0
``LINK_CTL.LINK_UP``             [2]      RW      0
``LINK_CTL.DEACT_HINT``          [3]      RW      0
``LINK_STATUS.LINK_ACK``         [0]      RO      0
``LINK_STATUS.LINK_DOWN``        [1]      RO      1
``LINK_STATUS.TX_STATE``         [5:4]    RO      0 (STOP)
``LINK_STATUS.RX_STATE``         [7:6]    RO      0 (STOP)
``LINK_STATUS.PEER_DEACT_HINT``  [8]      RO      0
``LINK_STATUS.RX_EMPTY``         [9]      RO      1
``ERRn_STATUS.VALID``            [0]      W1C     0
``ERRn_STATUS.OVERFLOW``         [1]      W1C     0
``ERRn_STATUS.FATAL``            [2]      RO      0
``ERRn_STATUS.CODE``             [12:8]   RO      0
``ERRn_INFO.PORT``               [1:0]    RO      0
``ERRn_INFO.WAY``                [7:4]    RO      0
``ERRn_INFO.SET``                [18:8]   RO      0
``ERRn_INFO.BANK``               [23:20]  RO      0
``ERRn_ADDR_LO.ADDR``            [31:0]   RO      0
``ERRn_ADDR_HI.ADDR``            [13:0]   RO      0
``ERRn_COUNT.COUNT``             [15:0]   RW      0 (saturates)
``IRQ_ENABLE.ERR0``              [0]      RW      0
``IRQ_ENABLE.ERR1``              [1]      RW      0
``IRQ_STATUS.ERR0``              [0]      RO      0
``IRQ_STATUS.ERR1``              [1]      RO      0
``CNT_CTL.ENABLE``               [0]      RW      0
===============================  =======  ======  ===============

``LINK_STATUS.TX_STATE`` and ``RX_STATE`` use ``tsy_cxs_state_e``: STOP 0,
ACTIVATE 1, RUN 2 and DEACTIVATE 3.
``LINK_ACK`` is set while ``LINK_EN`` is set, no fatal receive error holds
the port down (section 3.2), both directions are in RUN and the peer's
``OP_LC_UP`` has arrived since ``LINK_EN`` was set. ``LINK_DOWN`` is set out
of reset, clears one cycle after ``LINK_ACK`` is set, and is set again when
either direction leaves RUN or the port is disabled by ``LINK_EN`` or a
fatal receive error.
``DEACT_HINT`` drives CXSRXDEACTHINT as given in section 3.2, and
``PEER_DEACT_HINT`` shows CXSTXDEACTHINT as received. ``RX_EMPTY`` is set
while the receive buffer of the port holds no stored packet and no part of
one, counting flits still in its landing buffer.

``JOIN_ACK`` is set when ``JOIN_REQ`` is set and all three links have
``LINK_ACK`` and ``LINK_UP``. It stays set until reset, because leaving the
domain is not supported. A ``TC_WAY_LIMIT.WAYS`` value below 1 or above 16
is clamped to that range.

``IDLE`` is set while all of the following hold:

1. ``QUIESCE_REQ`` is set.
2. No request-tracker entry is busy, which covers local misses, home snoops,
   recalls, write-backs, evicts and capacity evictions.
3. No request-engine entry is busy, its intake holds no request, and no
   table action or kick waits in the engine.
4. Token arrival holds no packet and no write buffer is busy.
5. The persistent table has no message in its update pipeline or waiting to
   enter it, and no queued action or broadcast.
6. The mesh interface holds no accepted cluster request and no home snoop,
   and no unit offers a flit to the mesh. Refused requests are not counted.
7. No packet or credit return is staged for a link. Credits owed but not
   yet placed in a packet do not count, because the sender's ``IDLE``
   (item 8) waits for them.
8. Every packet sent on a present link has left the peer's receive buffer
   (all class credits are back), and every receive buffer of the instance
   is empty.

Because owed credits are returned after ``LINK_CFG.CRD_IDLE`` idle cycles,
``IDLE`` can rise up to ``CRD_IDLE`` cycles plus one link round trip after
the last packet has left. A receiver returns no credit for a packet that it
discards on a header or control parity error, so the sender on that link
reports ``IDLE`` only once its own port is absent (section 3.2).

The counters count the events listed below.

=====================  ======================================================
Counter                Event
=====================  ======================================================
``CNT_FLITS[d]``       A valid flit on CXS port ``d``, link-control flits
                       included
``CNT_BYTES[d]``       16 bytes for every chunk of such a flit that belongs
                       to a packet. Idle chunks add nothing.
``CNT_STALLS[d]``      A cycle in which a packet staged for port ``d`` waits
                       for class credit, at most one a cycle
``CNT_RETRIES``        A transient request broadcast again after
                       ``REQ_TIMEOUT``, once per broadcast
``CNT_ESCALATIONS``    An ``OP_PACT`` of a miss or home snoop (``pslot`` 0
                       to 3)
``CNT_RECALLS``        A finished recall, counted when the persistent table
                       takes its ``OP_PDEACT`` (``pslot`` 4), or when the
                       slot logic takes it (``pslot`` 0 to 3)
=====================  ======================================================

Between ``CNT_ESCALATIONS`` and ``CNT_RECALLS``, only their sum follows
from the pins when a recall takes slots 0 to 3. ``CNT_RETRIES`` and
``CNT_ESCALATIONS`` take one event a cycle from each of two sources, so an
event can be counted one cycle late but is never lost.

``CONFIG.TC_LINES_LOG2`` and ``HF_LINES_LOG2`` read log2 of the token cache
and home filter lines as built (parameters ``TC_LINES_INST`` and
``HF_LINES_INST`` of ``tsy_scb``). The reset value of 15 is that of the
full-size build.

Status and records follow the events inside the block with the delays below.

=================================  ==========================================
Field                              Delay
=================================  ==========================================
Error record                       Captured at the third clock edge after
                                   the unit reports the error
Counter                            Updated at the second clock edge after
                                   the event
``LINK_STATUS``                    One cycle after the link agent
``DOMAIN_STATUS.IDLE``             One cycle after the idle condition
``DOMAIN_STATUS.JOIN_ACK``         Two cycles after the link agent
                                   acknowledges the last link
=================================  ==========================================

8.4 Domain join and quiesce
---------------------------

Cluster requests are refused before ``JOIN_ACK`` and served after it
(section 4.4). Home snoops are served out of reset, because an empty home
filter means all tokens are home.

Setting ``QUIESCE_REQ`` withholds the request-channel credits and retries
reads as described in section 4.4, while write-backs, evicts, snoop answers,
acknowledges and the local home's channels keep flowing, so every request
already taken completes. ``IDLE`` then follows section 8.3. Clearing
``QUIESCE_REQ`` clears ``IDLE`` and resumes service at once, and the owed
request credits leave one a cycle. ``JOIN_ACK`` stays set through a quiesce,
and credits are withheld whether or not the domain has been joined.

A link may be taken down only while every instance of the plane reports
``IDLE``. Its ports are then absent (section 3.2), so software must keep
``QUIESCE_REQ`` set on every instance until the link is up again with
``LINK_UP`` set on both ends. A link that is down does not hold ``IDLE``
low.

8.5 Link-up sequence
--------------------

The link registers follow the protocol link-up and link-down sequences of the
Arm Neoverse CMN-700 Coherent Mesh Network Technical Reference Manual,
sections 4.4.7.5 to 4.4.7.7, with the bit positions of its link control and
status registers. Software brings up port ``d`` on both sockets of a link as
follows.

1. Set ``LINK_EN``. The receiver now answers the peer's CXSACTIVEREQ.
2. Set ``LINK_REQ``. The transmitter activates and sends ``OP_LC_UP`` in
   RUN.
3. Wait until ``LINK_ACK`` is 1 and ``LINK_DOWN`` is 0, in either order.
4. Set ``LINK_UP``. Class credits may now be used.

Once all three links are up, software sets ``JOIN_REQ`` and waits for
``JOIN_ACK``. To take a quiesced link down, software clears ``LINK_UP`` and
``LINK_REQ`` on both sockets, waits until ``TX_STATE`` and ``RX_STATE`` read
STOP, and clears ``LINK_EN``. ``LINK_DOWN`` is set as soon as a direction
leaves RUN, so it does not show that the deactivation has finished, and
clearing ``LINK_EN`` before STOP cuts the credit returns and records an
error at the peer. The same steps from step 1 bring the link up again once
the conditions of section 3.2 are met.

8.6 Error records and interrupt
-------------------------------

Record 0 holds uncorrected errors (fatal, deferred and protocol errors) and
record 1 corrected errors. A record captures the code, location and line
address of the first error while ``VALID`` is clear. ``FATAL`` is set when
the class of the captured code in section 9 is Fatal. Codes 0x10 to 0x12
have no location, and ``ERRn_INFO`` reads zero for them. A later error sets
``OVERFLOW``, and every error adds one to ``COUNT``. ``irq_o`` is high while
``IRQ_STATUS`` is nonzero, where ``IRQ_STATUS.ERRn`` is
``ERRn_STATUS.VALID`` and ``IRQ_ENABLE.ERRn``. Writing one to ``VALID``
lowers the interrupt.

Errors of one cycle are captured in this order: link errors by port, the
lowest port first and within a port the lowest code first, then errors of
the coherence units in the order request tracker, token cache, request
engine, home filter, and last the mesh interface. The others of that cycle
set ``OVERFLOW`` and are counted. A unit that finds errors in several banks
in one cycle reports the first of them with the number of the others, and
each of those is counted too. A write that clears ``VALID`` takes effect
before an error of the same cycle, which is then captured as a new first
error. A write to ``COUNT`` takes precedence over the errors of the same
cycle.

A port can find several link errors of one code in one cycle, and each of
them adds one to ``COUNT``. For example, a flit whose two packet starts both
have a header parity error adds two, and corrected errors in both header
banks and the line array of a receive buffer add three. The record captures
the code and port once as its first error, and the others of that cycle set
``OVERFLOW`` as above. The most errors of each code that one port can report
in a cycle are listed below.

====  =====  ==============================================================
Code  Most   Reason
====  =====  ==============================================================
0x01  1      One flit a cycle, with CXSCNTL and CXSVALID errors counted
             once
0x02  4      CRDGNT and ACTIVEACK checked on TX, CRDRTN and ACTIVEREQ on RX
0x03  2      Two packet starts per flit
0x04  1      Only a packet that straddled into the flit ends with line
             chunks
0x05  2      Two packet ends per flit
0x06  2      TX and RX checked apart
0x07  2      TX and RX timed apart
0x08  3      Two header banks and the line array read in one cycle
0x09  2      Two header banks read in one cycle
0x0A  1      One line read a cycle
====  =====  ==============================================================

============================================================================
9 Errors
============================================================================

Every error below is recorded with its code. Lost tokens cannot be
recovered, so any error that may lose tokens is fatal.

====  ================================  =====  ==============================
Code  Condition                         Class  Action
====  ================================  =====  ==============================
0x01  Parity error on CXSCNTL or        Fatal  Packets of the flit and the
      CXSVALID                                 rest of a straddling packet
                                               discarded. Link taken down.
0x02  Parity error on CRDGNT, CRDRTN,   Fatal  Recorded only. The port keeps
      ACTIVEACK, or on ACTIVEREQ for           running.
      two cycles
0x03  Parity error in a header chunk    Fatal  As code 0x01
0x04  Parity error in line chunks only  Defer  Packet delivered with
                                               ``poison`` set
0x05  Packet ends with ENDERROR         Fatal  Packet discarded, credits
                                               owed at once
0x06  Link out of sequence              Fatal  Port forced to STOP and
                                               absent to the router until
                                               software clears ``LINK_EN``
0x07  DEACTIVATE timeout                Fatal  As code 0x06
0x08  Single-bit error in a stored      Corr.  Corrected and counted
      header or line
0x09  Double-bit error in a stored      Fatal  Packet discarded, credits
      header                                   owed at once
0x0A  Double-bit error in a stored      Defer  Line delivered with poison
      line
0x0B  Single-bit error in the token     Corr.  Set written back, lookup
      cache or home filter                     replayed once
0x0C  Double-bit error in the token     Fatal  Set fenced. Every later
      cache                                    request to a line of that set
                                               completes with poison.
0x0D  Double-bit error in the home      Fatal  As code 0x0C
      filter
0x10  ``OP_TOKENS`` with more than      Prot.  Counted as eight and handled
      eight tokens, tokens that would          by rule 5. Tokens for a line
      take the home count above eight,         without a filter way are
      or tokens for a local line that          dropped with their data.
      has no home filter way
0x11  Cluster request refused by check  Prot.  ``MRSP_ERROR`` to the
      2 of section 4.4                         requester
0x12  Cluster request before            Prot.  ``MRSP_ERROR`` to the
      ``JOIN_ACK``                             requester
====  ================================  =====  ==============================

A cluster read or clean-unique request for a line of a fenced token cache
set completes with ``MDAT_COMP_DATA`` carrying ``poison`` and a line of
zeros, in ``MST_SC`` for ``MREQ_READ_SHARED`` and in ``MST_UC`` with
``dirty`` clear otherwise, and the cluster acknowledges it as usual. A
write-back or evict of such a line completes with ``MRSP_COMP`` in
``MST_I`` and changes nothing, after the write-back's data has been taken. A
home snoop of a line of a fenced home filter set is answered with
``MDAT_SNP_RESP_DATA`` in ``MST_SC`` with ``poison`` set. Tokens that reach
the home for such a line are reported under code 0x10, and their dirty data
is still written to the local home. A remote request that meets a fenced set
is ignored, and a recall of a line in a fenced set is given up.

Poison that arrives in a packet or a mesh data flit is carried with the line
and is not an error of this block.

While a fatal receive error (0x01, 0x03) or a link error (0x06, 0x07) keeps
a port absent, packets that would leave on that port are discarded at once
(section 3.2), and the other ports carry traffic as before. The port returns
when software clears its ``LINK_EN`` and brings it up again. A control or
valid parity error is recorded once per flit. Tokens in the discarded
packets are lost, which is why these codes are fatal.

..
   ============================================================================
   design_review.rst : review findings, fixes and their coverage
   ============================================================================

#######################
Tansy-SCB Design Review
#######################

The plan was reviewed before design work by reviewers who had no part in it.
They worked concrete cases through it and reported only faults that they
could show. A second review of the amended plan added six cases, and the
protocol models added their own findings. Each row below gives the failing
case, its severity, the fix (or the reason for none) and the test or run that
covers it. Section numbers refer to the interface specification unless the
microarchitecture is named.

The link-side unit tests and the link-side plane test are being written, and
no test or run has yet been made for this table. The request tracker,
request engine, token cache, home filter and mesh interface, the plane
testbench with clusters and a local home, and the full-size synthesis run do
not exist yet. Every row is therefore "not yet run".

============================================================================
1 First Review
============================================================================

The findings of the first review are listed below.

.. list-table:: First review
   :header-rows: 1
   :widths: 7 33 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-01
     - With one broadcast tree, dimension 2 carries four of the seven copies
       of every request. At 0.45 reads per cycle that link needs 2.3 packet
       starts per flit, over the limit of two, which caps the plane at
       about 0.39 reads per cycle.
     - Critical
     - Requests use three lanes that rotate the tree order by a hash of the
       line address, each lane with its own reserved credits. Persistent
       messages keep the fixed order (section 3.8).
     - Plane throughput test, packets per cycle per link. Link plane test
       ``reserved`` runs requests on reserved credits only. Not yet run.
   * - DR-02
     - Each link writes and reads about 1.6 headers a cycle. Two single-port
       header banks allow two accesses a cycle, and a single-port landing
       buffer drains half a flit a cycle.
     - Critical
     - Landing buffer in flops. Headers in two 1R1W banks with a free list
       each, lines in a 1R1W array.
     - Receive-buffer unit test ``rxbuf_dual`` (two starts per flit,
       sustained). Not yet run.
   * - DR-03
     - Home filters cover exactly the lines in other sockets' token caches.
       With every token cache full, a filter set is full for about 17.5% of
       reads, and recalls would need about 18 persistent slots.
     - Critical
     - ``TC_WAY_LIMIT`` holds token-cache use to 8 of 16 ways by default,
       so recalls need about half a slot on average.
     - Plane throughput test reports the recall rate and slot occupancy.
       Not yet run.
   * - DR-04
     - Sockets 4 and 5 fill every slot with escalations for lines homed at
       the other, both filter sets are full, and no slot is left for the
       recall that either needs.
     - Critical
     - Recalls have their own entry (see R2-6) and wait only on token
       caches.
     - Directed plane test with full slots and full filter sets at two
       homes. Persistent-table unit test ``ptable_recall``. Not yet run.
   * - DR-05
     - Two writers in one socket each need their own persistent turn, which
       doubles the wait to about 10,200 cycles.
     - Critical
     - A persistent request serves every local request queued on its line
       before it deactivates, and joining requests skip the transient
       attempts. The bound is recomputed in R2-6.
     - Plane contention test, eight sockets by four writers on four lines,
       longest wait reported. Not yet run.
   * - DR-06
     - Syndrome, correction, compare and way select in one stage take about
       3.1 ns, and a 192-entry address CAM about 2.9 ns, against 2.2 ns.
     - Major
     - Raw tag compare in parallel with the syndrome, with replay on a
       corrected error. Token-cache and filter entries name the line's
       agent in place of a CAM (microarchitecture, section 3).
     - Full-size synthesis at 450 MHz, worst paths reported. Not yet run.
   * - DR-07
     - The local home locks a line for a local ReadUnique and snoops the
       bridge, while a request-engine entry for the same line waits for its
       read, which the home queues behind the snoop.
     - Critical
     - The entry takes its tokens when allocated. A home snoop cancels an
       entry serving a transient request and retries against one serving a
       persistent request (section 5.4, rules 1 to 3, as amended by R2-2).
     - Directed plane test of the sequence. Message model. Not yet run.
   * - DR-08
     - A dirty writeback is sunk and its filter entry freed while its write
       waits behind a home snoop, which then misses and lets a local read
       return the old value.
     - Critical
     - The filter entry stays write-pending until the write is
       acknowledged. The plan answered such a snoop with the written data,
       which R2-1 replaced by a retry.
     - Directed plane test checked against the shadow memory. Message
       model. Not yet run.
   * - DR-09
     - A home snoop answered with a retry retires its tracker, and the home
       socket's persistent entry later becomes active with no agent to
       complete or deactivate it.
     - Critical
     - The tracker of a retried snoop keeps its attempt count, tokens and
       slot, and the snoop sent again binds to it.
     - Directed two-writer plane test with one writer at the home. Not yet
       run.
   * - DR-10
     - Readers spinning on a flag that another socket writes are all ignored
       while the writer is busy, escalate together, and invalidate each
       other with persistent reads.
     - Major
     - A transient request meeting a busy agent waits behind it. A
       persistent read takes only the owner token and data.
     - Plane flag-spin test, escalations and load latency counted. Not yet
       run.
   * - DR-11
     - A double-bit error drops a home filter entry, so a local write
       proceeds as if all eight tokens were home while a remote copy
       exists.
     - Critical
     - Uncorrectable errors in token-cache and filter sets are fatal, and
       the set is fenced so later requests complete with poison.
     - Plane error-injection test on both arrays. Not yet run.
   * - DR-12
     - After a neighbor's reset, one side waits in DEACTIVATE for ever with
       ACK high, and the other grants credits to a dead transmitter on a
       stale REQ.
     - Critical
     - REQ is ignored until the link is enabled, clearing the enable forces
       STOP and clears counters, and a DEACTIVATE timeout forces STOP
       (section 7).
     - CXS unit tests ``cxs_reset`` and ``cxs_timeout``. Link plane test
       ``reset``. Not yet run.
   * - DR-13
     - During deactivation the receiver grants again every credit returned
       on CRDRTN, so its count never reaches zero.
     - Critical
     - No credit is granted while the synchronized REQ is low, checked by an
       assertion in the port.
     - CXS unit test ``cxs_link_enable`` and the assertion. Not yet run.
   * - DR-14
     - REQ passes the synchronizer while its check bit does not, so every
       activation shows a parity error.
     - Major
     - REQ and its check bit pass through one synchronizer, and an error
       needs two cycles of disagreement.
     - CXS unit tests ``cxs_race`` and ``cxs_parity`` with random delay.
       Not yet run.
   * - DR-15
     - After a CXSCNTL parity error the receiver cannot tell which classes
       the discarded packets used, so their credits never return.
     - Minor
     - Such errors take the link down, and credits are set again at the
       next link-up.
     - Receive-buffer unit test ``rxbuf_parity``. Link plane test
       ``faults``. Not yet run.

============================================================================
2 Second Review
============================================================================

The cases of the second review are listed below.

.. list-table:: Second review
   :header-rows: 1
   :widths: 7 33 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R2-1
     - A home snoop that finds write-pending is answered with the sunk data.
       A local cluster stores, evicts, and its write reaches the local home
       before the pending write, which then overwrites it with no error.
     - Critical
     - Such a snoop is answered with a retry. The local home releases the
       line, the pending write completes, and the snoop is sent again
       (section 5.4, rule 5).
     - Directed plane test of the sequence against the shadow memory.
       Message model. Not yet run.
   * - R2-2
     - A cancelled request-engine entry discards the data of its ownership
       read, which is then the only current copy, and memory keeps an old
       value.
     - Critical
     - The entry is kept until its ownership read returns and writes the
       data to the local home. Home snoops of the line are retried until
       the write is acknowledged (section 5.4, rule 2).
     - Directed plane test of both orders at the local home. Message model.
       Not yet run.
   * - R2-3
     - With one packet start per flit, every header goes to bank 0, which
       fills while the sender still holds credits. The landing buffer then
       stops or a packet is lost.
     - Critical
     - The sender holds credits per bank, names the bank in ``hdr.bank``,
       and puts two starts of one flit in different banks (section 3.7).
     - Receive-buffer unit test ``rxbuf_stall`` (single starts preferring
       bank 0, outputs stalled). Not yet run.
   * - R2-4
     - A clean owner token reaches a socket whose only cluster copy is
       evicted without data, so the socket holds the owner token with no
       data to send.
     - Critical
     - The first copy granted while the socket holds the owner token
       carries write-back responsibility, clean or dirty (``MST_SO``,
       ``MST_UC``, ``MST_UD``), and returns the line on eviction (section
       4.4).
     - Directed plane test, persistent read then eviction then a second
       persistent read. Message model. Not yet run.
   * - R2-5
     - Responses redirected to a persistent requester and writebacks
       redirected home wait on each other's full queues across one link.
     - Critical
     - A socket that is not the home redirects only to the home on
       ``CLS_WB``. The home sinks every writeback and forwards to a
       persistent requester from its filter (section 5.2, rule 5).
     - Link plane test ``reserved`` with response and writeback queues
       full. Plane contention test. Not yet run.
   * - R2-6
     - With one slot kept for recalls, a socket contending on four lines
       waits for a slot and then for its turn, 9,360 cycles.
     - Critical
     - Four slots for misses and a separate recall entry
       (``PT_ENTRIES`` = 5). The recomputed bound, with the wait for
       marked entries, is about 7,360 cycles only because requests skip
       the transient attempts while the table holds a valid entry for the
       line (section 5.5).
     - Persistent-table unit tests ``ptable_full_table`` and
       ``ptable_marking_order``. Plane contention test. Not yet run.

============================================================================
3 Protocol Models
============================================================================

The message model checks the token protocol at three sockets and two lines,
and the pipeline model checks the token-cache bank pipeline with the tracker
and request engine cycle by cycle. Both check ownership, data, order and
deadlock. Their findings will be entered here with their counterexamples,
each of which becomes a directed test. The model run has not finished, so
the rows above that name a model await it, and the protocol sections of the
interface specification follow the plan and the fixes above until then.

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

The unit tests named below run in ``make test``. A test that passes has
passed on its first seed in both simulators and on its further seeds in the
four-state simulator (Verilator too for the token cache, home filter and
link plane tests), unless its row says otherwise. The
link plane test runs eight link agents as a 3-cube. The ``plane_model_*``
scenarios run on the testbench's ideal bridge and cover no RTL. The
``scb_*`` plane tests run eight ``tsy_scb`` instances, with their first seed
in both simulators and further seeds in Verilator (section 1.6 of the test
plan). The protocol models run in ``make model``, outside CI, and their
results are in section 3.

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
     - ``link_plane_reserved`` (requests held at their sinks) passes in
       one simulator, with Verilator runs still being fixed, after the
       response and writeback reserves were cut to 15 to fit the link-up
       packet. Plane throughput test not yet run.
   * - DR-02
     - Each link writes and reads about 1.6 headers a cycle. Two single-port
       header banks allow two accesses a cycle, and a single-port landing
       buffer drains half a flit a cycle.
     - Critical
     - Landing buffer in flops. Headers in two 1R1W banks with a free list
       each, lines in a 1R1W array.
     - ``rxbuf_dual`` passes: two starts per flit for 4,000 cycles at 1.7
       packets a cycle, every credit returned.
   * - DR-03
     - Home filters cover exactly the lines in other sockets' token caches.
       With every token cache full, a filter set is full for about 17.5% of
       reads, and recalls would need about 18 persistent slots.
     - Critical
     - ``TC_WAY_LIMIT`` holds token-cache use to 8 of 16 ways by default,
       so recalls need about half a slot on average.
     - Recalls are built. ``trk_home_recall`` and ``trk_home_recall_all``
       recall lines of full sets in the unit testbench, and the plane tests
       ``scb_hf_recall_*`` fill a home filter set. No recall rate or slot
       occupancy under throughput traffic is recorded.
   * - DR-04
     - Sockets 4 and 5 fill every slot with escalations for lines homed at
       the other, both filter sets are full, and no slot is left for the
       recall that either needs.
     - Critical
     - Recalls have their own entry (see R2-6) and wait only on token
       caches.
     - ``ptable_recall`` passes. ``trk_home_recall_race`` and
       ``scb_hf_recall_persist`` run recalls beside other sockets'
       persistent requests. A directed plane test with full slots and full
       filter sets at two homes is not written. Open.
   * - DR-05
     - Two writers in one socket each need their own persistent turn, which
       doubles the wait to about 10,200 cycles.
     - Critical
     - A persistent request serves every local request queued on its line
       before it deactivates, and joining requests skip the transient
       attempts. The bound is recomputed in R2-6.
     - ``scb_contention``, eight sockets by four writers on four lines, gives
       a longest wait of 6,766 cycles against 8,000.
   * - DR-06
     - Syndrome, correction, compare and way select in one stage take about
       3.1 ns, and a 192-entry address CAM about 2.9 ns, against 2.2 ns.
     - Major
     - Raw tag compare in parallel with the syndrome, with replay on a
       corrected error. Token-cache and filter entries name the line's
       agent in place of a CAM (microarchitecture, section 3).
     - ``make synth`` at full size and 450 MHz: every unit meets alone, the
       token cache with 40 ps of estimated slack, the home filter with 5 ps
       and the request tracker with 12 ps since its picks work in groups of
       16. The whole instance misses by 35 ps on a request engine path, and
       no tag array or tracker path misses there (README). Open.
   * - DR-07
     - The local home locks a line for a local ReadUnique and snoops the
       bridge, while a request-engine entry for the same line waits for its
       read, which the home queues behind the snoop.
     - Critical
     - The entry takes its tokens when allocated. A home snoop cancels an
       entry serving a transient request and retries against one serving a
       persistent request (section 5.4, rules 1 to 3, as amended by R2-2
       and M-4).
     - ``scb_engine_vs_home`` passes in the plane testbench. The persistent
       message model holds with the fix and deadlocks without it (M-4).
   * - DR-08
     - A dirty writeback is sunk and its filter entry freed while its write
       waits behind a home snoop, which then misses and lets a local read
       return the old value.
     - Critical
     - The filter entry stays write-pending until the write is
       acknowledged. The plan answered such a snoop with the written data,
       which R2-1 replaced by a retry, and M-3 extends the write to dirty
       data taken by a tracker.
     - ``scb_writeback_crossing`` passes in the plane testbench. The
       transient message model holds, and returns a stale load when a
       write-pending snoop is not retried.
   * - DR-09
     - A home snoop answered with a retry retires its tracker, and the home
       socket's persistent entry later becomes active with no agent to
       complete or deactivate it.
     - Critical
     - The tracker of a retried snoop keeps its attempt count, tokens and
       slot, and the snoop sent again binds to it.
     - ``scb_persist_dr09``, two writers with one at the home, passes in the
       plane testbench.
   * - DR-10
     - Readers spinning on a flag that another socket writes are all ignored
       while the writer is busy, escalate together, and invalidate each
       other with persistent reads.
     - Major
     - A transient request meeting a busy agent waits behind it. A
       persistent read takes only the owner token and data.
     - ``scb_flag_spin`` passes in the plane testbench, with escalations and
       load latency counted.
   * - DR-11
     - A double-bit error drops a home filter entry, so a local write
       proceeds as if all eight tokens were home while a remote copy
       exists.
     - Critical
     - Uncorrectable errors in token-cache and filter sets are fatal, and
       the set is fenced so later requests complete with poison.
     - ``tcache_ecc_double`` and ``hfilter_ecc_double`` pass, and so does
       ``errors_hf_double`` at the top level. ``tracker_fenced_read`` and
       ``tracker_fenced_writeback`` pass, and ``errors_tc_double`` passed
       on commit 9da73aa, which answers a read of a fenced set with a
       poisoned line.
   * - DR-12
     - After a neighbor's reset, one side waits in DEACTIVATE for ever with
       ACK high, and the other grants credits to a dead transmitter on a
       stale REQ.
     - Critical
     - REQ is ignored until the link is enabled, clearing the enable forces
       STOP and clears counters, and a DEACTIVATE timeout forces STOP
       (section 7).
     - ``cxs_reset`` and ``cxs_timeout`` pass. ``link_plane_reset`` passes
       in one simulator, with Verilator runs still being fixed.
   * - DR-13
     - During deactivation the receiver grants again every credit returned
       on CRDRTN, so its count never reaches zero.
     - Critical
     - No credit is granted while the synchronized REQ is low, checked by an
       assertion in the port.
     - ``cxs_link_enable`` passes with the assertion on. The bounded proof
       of the port (depth 36, outside CI) passes.
   * - DR-14
     - REQ passes the synchronizer while its check bit does not, so every
       activation shows a parity error.
     - Major
     - REQ and its check bit pass through one synchronizer, and an error
       needs two cycles of disagreement.
     - ``cxs_race`` and ``cxs_parity`` pass. ``errors_ctrl_parity`` checks
       at the top level that one cycle of disagreement records nothing and
       two record code 0x02.
   * - DR-15
     - After a CXSCNTL parity error the receiver cannot tell which classes
       the discarded packets used, so their credits never return.
     - Minor
     - Such errors take the link down, and credits are set again at the
       next link-up.
     - ``rxbuf_parity`` passes. ``link_plane_faults`` passes in one
       simulator, with Verilator runs still being fixed.
       ``link_plane_peer_fault`` leaves a faulted link down under traffic
       (row A-7).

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
     - Confirmed by the transient message model, which returns a stale
       load with the old rule and holds with the new one. Directed plane
       test not yet run.
   * - R2-2
     - A cancelled request-engine entry discards the data of its ownership
       read, which is then the only current copy, and memory keeps an old
       value.
     - Critical
     - The entry is kept until its read returns, and home snoops of the
       line are retried meanwhile. Dirty data is written to the local home
       under write-pending, and clean data discarded (section 5.4, rule 2).
       The model settled the detail.
     - Confirmed by the message model (M-2). The transient model holds
       with the fix. Directed plane test not yet run.
   * - R2-3
     - With one packet start per flit, every header goes to bank 0, which
       fills while the sender still holds credits. The landing buffer then
       stops or a packet is lost.
     - Critical
     - The sender holds credits per bank, names the bank in ``hdr.bank``,
       and puts two starts of one flit in different banks (section 3.7).
     - ``rxbuf_stall`` (single starts preferring bank 0, outputs stalled)
       and ``packer_banks`` pass.
   * - R2-4
     - A clean owner token reaches a socket whose only cluster copy is
       evicted without data, so the socket holds the owner token with no
       data to send.
     - Critical
     - The first copy granted while the socket holds the owner token
       carries write-back responsibility, clean or dirty (``MST_SO``,
       ``MST_UC``, ``MST_UD``), and returns the line on eviction (section
       4.4).
     - Confirmed by the message model (M-1). The persistent model holds
       with the fix. Directed plane test not yet run.
   * - R2-5
     - Responses redirected to a persistent requester and writebacks
       redirected home wait on each other's full queues across one link.
     - Critical
     - A socket that is not the home redirects only to the home on
       ``CLS_WB``. The home sinks every writeback and forwards to a
       persistent requester from its filter (section 5.2, rule 5).
     - Not modelled, because no message model has finite response and
       writeback credits. The persistent model holds with the amended rule
       for ownership, data and deadlock. The plane tests of persistent
       requests pass with finite credits, which shows no deadlock in those
       runs but proves none absent. Open.
   * - R2-6
     - With one slot kept for recalls, a socket contending on four lines
       waits for a slot and then for its turn, 9,360 cycles.
     - Critical
     - Four slots for misses and a separate recall entry
       (``PT_ENTRIES`` = 5). The recomputed bound, with the wait for
       marked entries, is about 7,360 cycles only because requests skip
       the transient attempts while the table holds a valid entry for the
       line (section 5.5).
     - ``ptable_full_table`` and ``ptable_marking_order`` pass. The marking
       model bounds a request at two others served. ``scb_contention``
       measures a longest wait of 6,766 cycles against 8,000.

============================================================================
3 Protocol Models
============================================================================

The protocol was model-checked before the coherence RTL. The message model
was first one model and is now split into three, each with three sockets and
one line homed at socket 0. The transient model covers transient requests,
deferral, evictions, home snoops with cancel and retry, and write-pending.
The persistent model covers escalation, activation, forwarding, eviction
under a persistent request and the home-snoop retry rules. Both check token
conservation with one owner, a single writer, that every copy and load holds
the latest store, that a remote copy holds a token, and deadlock freedom,
and the transient model also checks that the local home can always finish.
The marking model has the persistent tables of three contending sockets and
no tokens, and checks that at most two other requests are served after an
activation has reached every table, and that every request can complete.
Two pipeline models follow one bank cycle by cycle through tag read,
compare, way select, state update and set write. The set write is bypassed
to the operations in compare to state update, and a read that meets it in
the same cycle stalls. Each model has one set of two ways and three lines, so
that a third line can meet a full set. Answers reach the agents after any
delay that the response queues allow, while freed slots and ways are
signalled at the set write.

The token cache model has a way limit of one, two trackers, one
request-engine entry, one eviction slot that other sets can also hold, and
single-bit errors with replay. A fill takes any free way and is answered
full when both ways are taken. Every operation on a set above its limit with
no eviction bound in it posts a victim, an eviction slot whose victim was
bound meanwhile takes the set's next victim, and waiting fills are woken.

The home filter model has two forwarding entries, one engine entry for
transient requests, token returns and two recall entries. A transient
request that finds its set full is ignored at once. A forwarding entry that
finds its set full names a victim, which is bound to a recall at once, and
waits until a way of the set is freed by a token return, an engine release
or the end of a recall. While it waits, transient requests cannot allocate
in that set.

Both pipeline models check every operation against a shadow set, that every
bound way names a live agent, that a line is held in one way, that an
eviction or a recall binds only a way that no agent holds, and deadlock. For
the deadlock check, outside events (new requests, token returns, errors and
other sets' evictions) are limited to four between two points at which the
bank is idle. An agent that nothing will wake then shows as a state that no
rule can change.

Each finding below was first a counterexample with the plan as written. The
rule was changed in the model and the model run again, and each
counterexample is kept as a directed case in ``dv/tests/cases``.

.. list-table:: Model findings
   :header-rows: 1
   :widths: 7 33 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - M-1
     - A persistent read brings a clean owner token, the only cluster copy
       is evicted without data, and the socket holds the owner token with
       no line.
     - Critical
     - As R2-4.
     - ``model_owner_token_without_data``. The persistent model holds
       with the fix (full run).
   * - M-2
     - A dirty home line is read for ownership by an engine entry. A home
       snoop cancels the entry and proceeds, the local home reads memory,
       and a load returns a stale value.
     - Critical
     - As R2-2, with snoops retried while the cancelled entry's read is
       outstanding.
     - ``model_cancel_discards_dirty``. The transient model holds with the
       fix and returns a stale load without it (full runs).
   * - M-3
     - A dirty writeback reaches the home while its tracker is active and
       goes to the tracker, so no write is sent. A persistent write then
       becomes active, the home forwards by reading memory, and the next
       load returns an old value.
     - Critical
     - Dirty data reaching the home is always written under write-pending,
       whichever agent takes the tokens, and a tracker answers its snoop
       only when write-pending is clear (section 5.4, rule 5).
     - ``model_home_tracker_dirty_data``. The persistent model holds with
       the fix and returns a stale load without it (full runs).
   * - M-4
     - An engine entry serving a persistent read queues its read behind the
       home snoop of the home's own persistent request, which wins the
       priority, so no retry is sent and all three wait.
     - Critical
     - A bound home snoop that lacks tokens is also retried while an engine
       entry of the line waits for the local home (section 5.4, rule 3).
     - ``model_engine_read_behind_home_snoop``. The persistent model holds
       with the fix and deadlocks without it (full runs). The transient
       model does not catch its removal, because its escalation retry
       stands in for the rule.
   * - M-5
     - A lookup compared one cycle before an older miss allocates the line
       gets the new set by bypass but keeps its old miss, so it ignores a
       pending line or allocates a second way.
     - Major
     - The bypassed tags are compared again with each younger lookup
       (microarchitecture, section 3.1).
     - ``model_pipe_bypass_stale_hit``. Holds with the fix (full run).
       ``tcache_pipe_cases`` and ``hfilter_pipe_cases`` pass.
   * - M-6
     - The write-back of a corrected set carries the read data, older than
       a set write that was bypassed to the same lookup, and loses a
       pending way.
     - Major
     - The write-back carries the set as bypassed (microarchitecture,
       section 3.1).
     - ``model_pipe_corrected_writeback``. Holds with the fix (full run).
       ``tcache_pipe_cases`` and ``hfilter_pipe_cases`` pass.
   * - M-7
     - A fill finds both ways bound (a pending fill and an engine entry) and
       can name no victim, so nothing is posted. The engine entry then
       gives its line away, which frees a way, and the other fill releases
       at the limit. No eviction slot is busy, so the waiting fill is never
       woken although its set has a free way.
     - Critical
     - Every way that the token cache frees (an engine entry that gives
       its line away, a release that frees, the end of an eviction)
       signals the freed-way event of the bank, and the event wakes the
       fills that wait on that set, as a freed eviction slot does.
     - ``model_pipe_fill_wait_freed_way``. Holds with the fix (run below).
       ``tracker_fill_wait_freed_way`` frees the way of the testbench's
       engine agent while a fill waits on its set with every way bound,
       and passes with the token cache's freed-way events wired to the
       miss entries. On the tree before, whose fill waited for its 32-cycle
       timer, the fill was broadcast 49 cycles after the way was freed,
       against the test's limit of 32.
   * - M-8
     - A fill is answered full while the eviction slot is held by another
       set, so its post is refused. The slot frees while the full answer is
       still in the response queue, the wake finds no waiting fill, and no
       further operation reaches the set.
     - Critical
     - A fill whose acquire is in flight records every freed slot or way of
       its set, and a full answer that finds the record acquires again at
       once.
     - ``model_pipe_fill_wake_in_flight``. Holds with the fix (run below).
       ``tracker_fill_wake_in_flight`` frees the way right behind the
       fill's acquire, and passes with the fix. On the tree before it the
       fill was broadcast 55 cycles after the way was freed, against 32.
       In this test the freed event reaches the entry in the cycle after
       the answer, so it checks the wake of a wait just begun and not the
       record kept while the answer is in flight, which only a response
       held in the token cache's response queue exercises.
   * - M-9
     - A forwarding entry finds its home filter set full with every way
       bound to an agent, so it names no victim. The agents release with
       their tokens still away, no recall runs, and no way is ever freed
       for the waiting entry.
     - Critical
     - Every operation on a set that has a waiting forwarding entry and no
       recall bound in it names a victim and binds it to a recall, in the
       same way as the eviction post of the token cache.
     - ``model_hf_forward_no_victim``. Holds with the fix (run below).
       In the RTL a forwarding entry whose answer named no victim acquires
       again on a release of its set or a done pulse of the tracker's home
       path, and the acquire names the victim. Unit test
       ``engine_forward_no_victim`` passes, and failed before the change.
   * - M-10
     - A forwarding entry's full answer waits in the response queue while
       a token return and the end of a recall free both ways of the set.
       Neither freed-way event finds a waiting entry, and the entry then
       waits on an empty set.
     - Critical
     - A forwarding entry whose acquire is in flight records every
       freed-way event of its set, and a full answer that finds the record
       acquires again at once.
     - ``model_hf_forward_wake_in_flight``. Holds with the fix (run below).
       Built in the RTL as the engine's flight records. Unit test
       ``engine_forward_wake_in_flight`` passes, and failed before the
       change.

The model writer settled these points where the plan was silent, and the
specification follows them.

- A set write blocks the RAM read of the same cycle, which is the only stall
  of the bank pipeline.
- Replays enter ahead of new work in order, together with the younger
  lookups that read the same erroneous set.
- Tracker and engine entries are allocated at the state update and freed
  with the set write.
- A remote request that meets a line held by a request-engine entry is
  ignored, and a local miss that meets one replays.

The home filter model settled two further points, which the specification
does not yet state.

- The home filter bank keeps the forwarding entries that wait on a set. An
  entry is entered when state update answers it full and removed when its
  acquire succeeds, so no transient allocation can take a freed way between
  the full answer and the wait, nor between the wake and the acquire.
- A transient request that finds a free way held back for a waiting
  forwarding entry names no victim. One that finds every way taken names a
  victim as any allocation does.

Three counterexamples came from the models'
own limits and were not faults of the design: a persistent queue of fixed
depth that the class credits rule out, a message store smaller than the
token count, and a local home that took its own cluster's writeback after
later requests of the line.

All three message models have socket 2 issuing no requests and one request
at a time per socket. In the two token models socket 2 holds no tokens, so
they are two active sockets and a bystander, and three contending sockets are
checked only in the marking model. The transient model has three tokens,
three message slots and no persistent requests. The persistent model has two
tokens, two message slots and one transient attempt, and ignores a transient
request that finds a busy agent instead of deferring it. The marking model
has no tokens, data or home side. None of the message models has finite response
and writeback credits, slot limits, home filter recalls, several clusters per
socket, engine or tracker capacity, timing, link errors or poison. The
pipeline models leave out more sets, banks and ways, token counts and
presence vectors, double-bit errors and fencing, and the tag compare on
corrected bits. The token cache model has no deferral of a remote request
behind a tracker. A remote request that finds its line bound changes
nothing, and a tracker that finds the line bound acquires again without
joining a chain. The home filter model has no single-bit errors,
write-pending, home snoops or recall slot limit, and one set, so the limit of
four waiting forwarding entries and the cases of DR-21 across two homes are
not reached. Neither pipeline model checks starvation, since no rule is
fair, so DR-23 rests on the waiting table above and on the plane test.
Bounded completion is counted in turns from the moment an activation is
known everywhere, which section 5.5 of the interface specification turns
into cycles.

Planted faults were run against scratch copies of the models. Each model
caught the faults in its own checks, with the exceptions noted in the rows
above and these: a remote holder that never forwards all its tokens to a
persistent write is not caught, because a voluntary cluster eviction always
moves the tokens, and receiving tables that do not mark on a deactivate are
not caught, because the bound holds with the deactivating socket's own
marking. The specification keeps both markings. The deadlock checks are weak
where an eviction offers a way out, and a completion check that does not rely
on voluntary evictions has not been written.

In the token cache pipeline model, a bypass that does not compare the written
tags again fails the check of a stale way (M-5), a set that posts its victim
only on fills deadlocks (a fill waits on a set whose other ways are released
without a post), and a copy without the record of wakes in flight deadlocks
(M-8). In the home filter model, a copy without that record deadlocks
(M-10), and a copy that may name a way under recall fails the check of one
recall per line (DR-25). A read that is not stalled by the set write of the
same cycle is not caught, because the model reads the set as written. An
eviction slot that frees when its victim has been bound meanwhile, instead
of taking the set's next victim, is not caught either (no error in 3,000,136
states), because the freed slot wakes the waiting fills, which post again.
The rule saves a round trip, and progress does not rest on it. Nor is a home
filter copy in which transient requests ignore the waiting table,
because starvation is not checked. Its run was stopped after 450,000 states
without an error.

The transient model also shows that two sockets whose trackers are both
active on a line defer each other's requests, so both must escalate. This is
how the protocol works, and every such collision costs two timeouts.

The runs of the committed models by ``make model`` are listed below. Every
model finishes within five minutes. The times were taken while other builds
shared the machine, so each verifier had fewer free cores than threads.

====================  ===========  ============  ==========  ========
Model                 Result       States        Rules       Time
====================  ===========  ============  ==========  ========
Token cache pipeline  No error     2,905,086     7,328,998   108 s
Home filter pipeline  No error     951,207       2,787,626   39 s
Marking               No error     20,534        79,885      0 s
Persistent            No error     2,730,183     15,222,158  99 s
Transient             No error     1,269,194     8,059,826   170 s
====================  ===========  ============  ==========  ========

============================================================================
4 Findings During Design
============================================================================

The findings made while the units were designed are listed below.

.. list-table:: Design findings
   :header-rows: 1
   :widths: 7 33 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - A-1
     - Under uniform remote reads at 0.45 per cycle, each instance receives
       about 3.2 broadcast requests a cycle from the other seven sockets.
       The router delivers all of them through one local request sink that
       takes one packet a cycle, so requests back up into the receive
       buffers and the throughput target cannot be met.
     - Critical
     - The router has one local sink per credit queue and a second sink for
       each request lane, so the three lanes deliver up to six requests a
       cycle and a stalled lane holds back no other (microarchitecture
       section 3.4). The engine intake takes both sinks of every lane
       through a queue per tag-array bank.
     - ``router_lanes`` (6.00 requests a cycle with every lane loaded from
       every arrival port, 3.00 on the router with one sink a lane, which
       fails the test's floor of 5), and ``engine_throughput`` (6.00
       requests a cycle for uniform lines, every sink every cycle, 5.82 in
       Verilator, against at least 3.5). Closed for the request path.
   * - A-2
     - A cluster request refused by the mesh interface (code 0x11 or 0x12)
       is answered with ``MRSP_ERROR``, but the control unit has no error
       input for the mesh interface, so the error is never recorded and
       raises no interrupt.
     - Major
     - The control unit takes a fifth error source, the mesh interface,
       captured after the four coherence units with its line address
       (section 8.6).
     - ``ctrl_regs`` passes. It records each code alone and checks code,
       address, count and interrupt, and its random traffic drives the
       fifth source.
   * - A-3
     - Corrected errors in three token-cache banks in one cycle are
       reported as one event with a count of two further banks, but the
       error record adds only one to ``COUNT``.
     - Minor
     - ``tsy_coh_err_t`` carries the further events of its source in
       ``extra``, and the record adds one for every event of the cycle,
       saturating.
     - ``ctrl_regs`` passes. It checks the count of one source alone, of
       two sources beside a link error, and its saturation.
   * - A-4
     - A single-bit error that writing the set back cannot repair (a stuck
       bit) is found again by the replayed operation, which replays again,
       so the bank replays that operation for ever and the requester never
       gets a response.
     - Critical
     - An operation replays once. If the replay finds a correctable error
       again, it goes on with the corrected set, its own write carries the
       corrected word, and the event is recorded as code 0x0B. Its hit is
       taken from the corrected tag and state of that way
       (microarchitecture section 3.1).
     - ``tcache_ecc_stuck`` and ``hfilter_ecc_stuck`` pass, with a bit
       stuck in the tag, the state or anywhere in a way holding live lines,
       under traffic to its set.
   * - A-5
     - Dirty data with the owner token reaches the tracker of a home snoop,
       which holds the snoop until ``MRSP_WRITE_ACK``. The local home serves
       one request of a line at a time and queues the bridge's
       ``MREQ_WRITE_LINE`` behind that snoop, so neither completes.
     - Critical
     - The tracker answers ``MRSP_RETRY`` at once, writes the line and
       keeps the way and its tokens. The snoop sent again binds to it and
       is retried until the write is acknowledged, then answered from
       memory (section 5.4, rule 5).
     - ``trk_home_random`` passes, with a local home that holds the
       bridge's writes while its snoop is open. ``scb_writeback_crossing``
       has not yet passed on the RTL.
   * - A-6
     - A request-engine entry snoops the responsible copy of a remote line
       while the cluster writes it back. The cluster answers ``MST_I``
       without data and the write-back carries the data to the tracker,
       whose write-back slot retries behind the engine entry, so the entry
       waits for data that never arrives.
     - Critical
     - An entry whose snoop returns no needed data releases the way with
       the snooped copies removed from presence and drops the request,
       which its requester sends again. The write-back goes on after the
       entry's done pulse (microarchitecture section 3.6).
     - ``engine_table`` and ``engine_random``, which snoop copies that are
       being written back, pass in one simulator. No tracker test holds a
       write-back behind an engine entry.
   * - A-7
     - A port held in STOP by a link error (0x06, 0x07) at the far end of a
       faulted link, or a link left disabled, was not absent to its router.
       Broadcasts staged for it filled its packer and held the copies for
       the other ports, and the staged packets were sent after the next
       link-up.
     - Critical
     - A port that is disabled, held down by a fatal receive error or
       halted by a link error is absent. Its copies are dropped as if
       accepted, and its packer and receive buffer discard what they hold
       (section 3.2).
     - ``link_plane_peer_fault``, ``link_plane_disabled``,
       ``link_plane_reset`` and ``packer_random`` fail on the tree before
       the fix. Results on the committed RTL are not recorded.
   * - A-8
     - Quiesce answered new reads with ``MRSP_RETRY`` but kept returning
       request credits, and ``IDLE`` could be reported while a request
       accepted just before the quiesce still waited in the mesh interface.
     - Major
     - While ``QUIESCE_REQ`` is set no request credit is returned, and
       ``IDLE`` waits for the mesh interface's accepted requests and home
       snoops and for every link to be drained (sections 4.4 and 8.3). A
       cluster sends write-back data only after its request (section 4.5,
       rule 9).
     - ``mesh_*`` check the credit hold and idle in every cycle.
       ``errors_quiesce`` failed on commit 6e8d99c with credits returned
       while quiesced, and passed on a tree holding the fix.

============================================================================
5 Review of the Throughput Changes
============================================================================

The request path, tag banks, home filter operations, background evictions
and miss entries were changed so that one plane can reach 0.45 reads a cycle
per instance. One reviewer worked cases through the changed plan and
recomputed its budget. The cases are listed below.

.. list-table:: Throughput review
   :header-rows: 1
   :widths: 7 33 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-16
     - Entry E has handed the data and all eight tokens of a local line to
       the data stage and not yet released, when a home snoop finds E bound
       and cancels it, taking the eight tokens back for a local writer.
     - Checked, no change
     - A cancel that finds the entry's tokens in the data stage, or the
       entry releasing, is ignored (microarchitecture section 3.6). The
       snoop's acquire finds the way bound and is retried until E
       releases, and the release writes the home count that E kept.
     - ``engine_handover`` passes in both simulators (cancel while the
       response waits in the data stage, and after it has left), and fails
       when the engine applies such a cancel. ``scb_engine_cancel_race``
       races 32 line pairs a run in the plane, with home snoops both while
       the entry reads and after it has handed its data on, under the
       reference model's token count.
   * - DR-18
     - At the target each instance delivers 3.15 local request copies,
       forwards 1.8 broadcast copies and takes 1.54 unicast arrivals a
       cycle. If every copy read its header, that would be 6.5 reads a
       cycle against the two read ports of each link.
     - Target miss
     - Each queue head is read once into a register that serves every copy
       (microarchitecture section 3.3). The receive buffer already worked
       this way, so no RTL changed. It now counts its header reads in
       ``hdr_read_count_q`` for the testbenches' probes.
     - ``link_plane_smoke``, ``link_plane_random``, ``link_plane_perf``
       and ``link_plane_reserved`` pass, each checking that every receive
       buffer's header reads equal the packets that crossed its link.
       ``scb_throughput`` does not yet report the reads.
   * - DR-20
     - If the CXS credits crossed the 40-cycle hop both ways, 15 credits
       would carry 0.18 flits a cycle against the 0.78 needed at the
       target.
     - Target miss
     - Each port faces a link layer at each end of the hop, which ends the
       credit loop and returns a credit within about 19 cycles (section
       3.1). The link model's link-layer mode (``+link_layer``) works this
       way, and the performance tests run in it.
     - ``link_plane_perf`` passes with ``+link_layer``, measuring 0.93 to
       0.95 flits a cycle on a saturated link (0.18 without the mode).
       ``scb_throughput``, ``scb_contention`` and ``scb_escalation`` run in
       that mode.
   * - DR-17
     - Retried home snoops and a recall hold every home entry. A new home
       snoop waits at the head of the snoop queue for an entry, and the
       snoops sent again, which would free the entries, wait behind it.
     - Critical
     - A snoop that finds fewer than two free entries is answered with
       ``MRSP_RETRY`` at once. The last entry is left to tokens, which
       cannot be retried.
     - ``trk_home_full_retry`` fails on the tree before the fix and passes
       with it.
   * - DR-19
     - About 0.8% of allocations at the target find their home filter set
       full, so more recalls are wanted at once than the one reserved
       persistent slot carries.
     - Target miss
     - Superseded by DR-24. A recall was to take any free persistent slot
       of the home when the reserved one was busy, which lets recalls hold
       every slot. A recall now takes the recall slot and at most two of
       the four persistent slots.
     - See DR-24. The reference model accepts a recall in any slot of the
       home (``plane_model_recall_slots``, with four planted faults).

============================================================================
6 Review of the Recall and Eviction Changes
============================================================================

Recalls were made concurrent, eviction posts that find every slot busy are
made again, and requests that wait on a resource that frees by itself are
woken by the event that frees it. One reviewer worked cases through the
changed plan and recomputed the recall budget. The first version let
transient requests wait in engine entries on a full home filter set. DR-21
and DR-23 replaced that with the present rule, under which a transient
request that finds its set full is ignored at once and only forwarding
entries wait. The cases are listed below.

.. list-table:: Recall and eviction review
   :header-rows: 1
   :widths: 7 33 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-21
     - Strided reads keep home filter set S of home H full, every transient
       entry of H waits on S, and escalated requests take the forwarding
       entries. Socket C reaches the same state on its own set. The recall
       of S needs a forwarding entry at C to evict its victim from C's
       token cache, and the recall of C's set needs one at H, so neither
       recall ends.
     - Deadlock
     - A transient request that finds its set full is ignored at once and
       holds no entry. Only forwarding entries wait on full sets, at most
       four of the eight at once, so an entry is always free to forward a
       token-cache line, on which every recall depends.
     - ``engine_set_wait`` checks that a transient request at a full set
       is ignored at once and holds nothing, and ``engine_set_wait_limit``
       that at most four forwarding entries wait. Both pass in both
       simulators in ``make test``.
       The plane test with reads from every socket on one filter set at two
       homes and a persistent request on each set is not yet written. The
       home filter pipeline model holds with transient requests ignored and
       forwarding entries waiting (one set, one home).
   * - DR-22
     - A burst holds all 32 eviction slots while set S reaches 16 taken
       ways, so every post for S is refused. The next miss to S waits. The
       burst ends, no operation touches S, and the fill waits for ever, so
       quiesce never reports idle.
     - Deadlock
     - Every eviction slot that frees wakes the waiting fills, which post
       their sets' victims again. The pipeline model adds M-7 and M-8: a
       way freed by other means must wake the fills too, and a wake that
       comes while a fill's full answer is in flight must not be lost.
     - ``tracker_evict_wake`` holds all 32 eviction slots while a 33rd set
       takes its 16 ways, and checks that the waiting fill is served once
       the slots free. It passes in both simulators in ``make test``. The
       token cache pipeline model holds with the fix and the fixes of M-7
       and M-8. The RTL covers M-7 and M-8 with the fill's 32-cycle timer
       and with the slot ends that a miss entry keeps while its acquire is
       in flight.
   * - DR-23
     - Socket 5's persistent write for line V of full set S at home 2
       waits in a forwarding entry. Every way that S frees is taken by a
       newer transient allocation, which names another victim, while other
       sockets keep reading lines of S.
     - Starvation
     - While a forwarding entry waits on a set, that set answers every
       transient allocation as full, so the freed way goes to the
       persistent request.
     - ``engine_set_wait`` checks in the engine's testbench that a freed
       way goes to the waiting forward and not to a newer read, and passes
       in both simulators in ``make test``. The plane test that keeps a filter set full from several
       sockets while a persistent write to a line of it is active is not
       yet written. The home filter model keeps the waiting entries in the
       bank, which closes the window between the full answer and the wait.
       It checks no starvation.
   * - DR-24
     - With four full sets queued for recall, a recall starts whenever a
       persistent slot frees, so escalations and retried home snoops never
       get one and the contention target fails. The budget row used 1.5% of
       reads where the home filter text gave 0.8%, and counted five slots
       where a socket has four and a recall slot.
     - Starvation, target miss
     - A recall takes the recall slot and at most two of the four
       persistent slots. From the binomial sum of seven sockets' lines in
       one set, 0.4% of allocations find their set full at full size (0.8
       slots busy) and about 1% at the 4K-line arrays of the plane test.
       Built in the home path, which holds up to six recalls and lets at
       most two of them hold persistent slots beside the recall slot.
     - ``trk_home_recall_queue`` names four victims, checks that three
       recalls hold the recall slot and two persistent slots while the
       fourth waits, and then checks that an escalation gets a slot within
       16 cycles. It passes in both simulators (seeds 1 and 2) and fails on
       the tree before the change, where one recall runs. The throughput
       report gives the use of each persistent slot by a home's
       activations for its own lines.
   * - DR-25
     - Entry W1 finds set S full and names V, whose recall starts. W2 finds
       S still full and the replacement names V again. The second recall
       runs after the first, when W1's line X holds V's old way. A recall
       that frees by way index then frees X while its tokens are away, and
       the home hands out tokens that it does not hold.
     - Starvation, data corruption
     - A victim is bound to its recall's home entry when it is named, so it
       is never named again, and a recall frees its way by line address.
       Built in the home path: a named victim takes a home entry at once
       when one is free for recalls, and that entry's acquire binds the way
       a few cycles after the naming. A victim that waits in the recall
       queue is not bound yet and can be named again, which names nothing
       new. The bank's own binding at naming is not built.
     - ``trk_home_recall_rename`` runs the home path with the home filter.
       It finds one set full twice while the first victim's recall runs,
       with the bank's victim pointer brought back to the first victim by
       another set, and checks that the second answer names another way. It
       passes in both simulators (seeds 1 and 2) and fails on the tree
       before the change, where the second answer names the first victim
       again. The home path asserts that the release of an entry taken for
       a recall is answered for its own line (``a_recall_release_own_line``).
       The home filter model binds the victim at naming and checks that a
       recall ends on its own way. A copy that may name a way under recall
       fails its check of one recall per line.


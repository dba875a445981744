================================
Tanager-WCOJ Design Review
================================

1 Findings
==========

The architecture was reviewed before design work by working concrete cases
through it step by step: operations that meet on the same state, full queues,
errors and resets in mid-operation, and every budget recomputed. Each finding
below was shown with a failing case and fixed in the specification. The last
column names the test or run that covers the case, or says that none does
yet and what is needed.

.. list-table::
   :header-rows: 1
   :widths: 4 28 11 30 27

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - In a triangle query with a < b < c, a = 0 opens the list of 0 for depth
       2. For b = 1 that iterator gallops to key 40, and for b = 2 it cannot
       go back, so (0, 2, 5) is missed. Every list inherited from two depths
       up in a 4-clique fails the same way.
     - High, wrong results
     - Each frame keeps the begin of every list. Each entry to a depth
       restarts its atoms at their begin, and the list checker's last key
       restarts with them.
     - The lane_reuse tests (top_lane1_lane_reuse, top_lane2_lane_reuse,
       top_default_lane_reuse, top_block4_lane_reuse), triangle and 4-clique
       queries against the reference model, and the triangle and cycle4
       tests against sparse matrix counts.
   * - 2
     - With one candidate block per context, descending to depth 2
       overwrites the block of depth 1, so the next b is bound from c keys.
     - High, wrong results
     - Every frame holds its own block, driver position and survivor mask.
     - The lane_reuse tests, in tuple form with several survivors per
       depth-1 block, and the triangle tests with tuple output, each checked
       as a multiset against the reference model.
   * - 3
     - A 4-clique is split at depth 2 while positions 3 to 6 lie in one line.
       The donor keeps 3 and 4 and gives away 5 and 6, but its own iterator
       on E(0, c) already stands at 6, so (0, 1, 5, d) is lost.
     - High, lost tuples
     - A split hands over the upper half of the positions beyond the current
       block, or all of them when they span less, or the resolved survivors
       of the current block as keys and mask. A block still being resolved is
       never handed over.
     - top_lane2_split_clique_line and top_ctx4_split_clique_line list the
       4-cliques of an 8-clique, whose lists each lie in one line, over root
       key 0, and the split_storm tests on lane1, lane2, default and ctx4 run
       the exactly-once check under constant splitting.
   * - 4
     - An ordered query runs on one lane of four contexts. Chunks that are
       not at the head fill the query's window share and hold every credit,
       so the head chunk's next block gets none and the query hangs.
     - High, hang
     - Head credits are kept apart from window credits for each query and
       lane. A window credit is granted only against reserved window space,
       tg_out broadcasts the head chunk, and non-head traffic never queues
       in front of the head's.
     - top_ctx4_ordered and top_ctx4_ordered_credit run ordered tuples and
       groups on the ctx4 build, on two-line rings with slow hosts, under a
       watchdog. The reserve of one idle context per free slot leaves an
       ordered query a single context there, so the case itself forms on
       lane1, where top_lane1_ordered_credit gives one query 29 contexts of
       one lane. top_ctx4_ordered_ring_full and the ordered_hold tests hold an
       ordered query on its full ring beside later queries. All pass.
   * - 5
     - A donor finishes before tg_out has registered its split chunk. tg_out
       retires the donor's chunk and moves the head on, so the split's tuples
       come out late, group counts are reported twice, and the live-chunk
       count can reach zero early.
     - High, wrong order, early completion
     - tg_disp allocates the chunk and group slot and counts the chunk live
       when it sends the split request, and releases them on a refusal. The
       donor's result channel carries the registration ahead of its later
       results. Every sharer reports when it leaves the key, even with a zero
       count.
     - Partly. top_default_grouped_unordered_hub shares the hub key of
       rmat_hub between split work in grouped form and passes.
       top_default_grouped_hub adds the ordered grouped case and
       top_default_forms4 runs ordered and grouped queries beside others,
       and both pass. A donor that finishes right after a split is not
       forced. The split protocol
       model (``make model``) holds the rule, and with the registration
       carried apart from the donor's later results it finds the case.
       top_lane2_split_register, top_ctx4_split_register and
       top_default_split_register run that shape, and the ordered split_storm
       and split_last_key tests split ordered tuples and groups on lane2,
       ctx4 and default, and all of them pass.
   * - 6
     - Query 0's ring is full and its contexts stall at their first result.
       tg_disp keeps handing it chunks until it holds all 256 contexts, and
       query 1 stops.
     - High, hang across queries
     - No new chunk or split goes to a back-pressured query, and new work
       goes to the active query that holds the fewest contexts.
     - top_lane1_ring_full, top_default_ring_full and top_ctx4_ring_full,
       the ordered_ring_full and ordered_hold tests on lane1, default and
       ctx4, and the back-pressure check of the dispatcher tests (disp_seed1
       and the other disp tests). The ring_full tests first failed because a
       lane reported a context that had just taken an item as idle for one
       cycle too long, so the dispatcher handed out the reserve of case B.
       The lane now counts that context as busy from the next cycle.
   * - 7
     - In a path query R(x, y), S(y, z) where S has fewer source vertices
       than R, opening S at a y at or above its N was a bounds error, so a
       valid query failed. An empty relation failed on every binding.
     - High, wrong status
     - A key at or above N selects an empty list without a read. Only
       decreasing offsets, an offset above E or set upper offset bits are
       bounds errors.
     - The corner tests (top_lane1_corner, top_lane2_corner,
       top_block4_corner): a path query over relations of different N, and
       empty relations with N = 0 and with E = 0.
   * - 8
     - A host abort arrives while a split work item is queued. The item is
       dropped, its reserved context never hears back, and the live-chunk
       count never reaches zero. An item in transit at the kill can also
       start under the slot's next query.
     - High, hang and stale data
     - A dropped item or reply is answered to its lane as no work, which
       frees the reserved context, and counts as finished. A pending split
       request is refused. Slots carry an epoch, and arrivals with an old
       epoch are dropped.
     - top_lane1_abort and top_ctx4_abort abort running queries and start a
       new query in the freed slot, top_ctx4_split_abort aborts a query while
       its contexts split and then runs a listing in the freed slot,
       top_*_split_block abort a query in the middle of its candidate
       blocks, where splits inside a block fall, and the
       dispatcher tests withdraw items at a kill and reuse slots. The
       dispatcher tests (disp_seed1 and the other disp tests) also kill a
       query in a split storm, check that every reserved context, chunk
       identifier and request is released, and start a new query in the
       same slot. The split protocol model kills a query at every point of a
       split.
   * - 9
     - In the seek-bound budget, 16 MSHRs per bank under binomial load leave
       about 25 contexts on retry, so one miss per context gives about 1.31
       line reads per cycle at a 160-cycle mean, and less with backpressure.
     - High, target at risk
     - Paired exponential probes raise the demand above the MSHR count. The
       loop overhead beyond memory latency is at most 16 cycles. The test
       states its latency and backpressure. It counts every R beat at the
       read ports, because the ports cannot tell which read data was used.
     - top_default_seek_rate measures the read rate over the sustained
       phase of the query and fails below the target. It passes at 1.238
       line reads per cycle over that phase, and 1.173 over the whole run.
       It counts every line read, including descriptor, plan, offset and
       repeated reads.
   * - 10
     - In tuple form the streaming target cannot be met, because each match
       makes an 8-byte tuple and a packer of four tuples per cycle limits the
       streams. A count update per line compare would swamp one accumulator,
       and a one-port stream buffer gives half a line per cycle.
     - High, target at risk
     - The streaming target is measured in count form. Counts accumulate in
       the stream engine and are sent at the end of the stream, 64-bit adds
       are split into two registered halves, and each stream buffer takes
       one read and one write per cycle.
     - top_default_target_stream measures the target in count form with
       four lanes streaming two 16,384-ID lists each and meets it (88.2%
       on this release).
       The read port tests (mem_seed1 to mem_seed3) run both stream buffers
       of a lane at one line per cycle.
   * - 11
     - Binding x writes frames at depths 1 and 2 in one operation, which one
       frame RAM per lane cannot do, and frame storage was undercounted.
     - Medium, cannot be built as described
     - Each depth has its own frame RAM in each lane, and the storage is
       restated at about 26 KiB per lane.
     - The lane's synthesis and layout, which hold 21 frame register-file
       macros for each of the six depths (Microarchitecture, section 14.1).
       The frames take about 31 KiB per lane, above the 26 KiB estimate,
       as the lane datasheet explains.
   * - 12
     - Counting a lane as busy while any context holds work also counts a
       lane that is stalled on output.
     - Medium, measurement
     - Kept, because the target is about load balance and a lane with no
       work still counts idle. The run is measured from doorbell to
       completion record, the test also reports issue rate and output-stall
       fraction, and the packer runs at one line per cycle to keep output
       stalls small.
     - Partly. top_default_balance prints each lane's busy fraction (99.1%
       for the least busy lane on this release), but not the issue rate or
       output-stall fraction.
   * - 13
     - The seek bound 2*ceil(log2(g/16))+2 is zero or negative for gaps of 8
       IDs or fewer, while any seek that leaves its line costs at least one
       read.
     - Medium, cannot be measured as written
     - The specification reads the bound as 2*max(0, ceil(log2(g/16)))+2
       and says so.
     - The seek tests (seek_block16_seed1 to seek_block4_seed6) sweep gaps
       from 1 to 2^20 IDs at every start slot against the bound, and
       top_lane1_target_seek_cost counts the reads at the top level for
       gaps of 16 to 20,000 IDs.

2 Split, dispatch and abort cases
=================================

A second pass over the split, dispatch and abort rules found the cases
below. Each is closed by the rule in the second column, which the
specification adopts. Where the rule belongs to a feature that is not built,
the case stands in the test plan for that feature.

.. list-table::
   :header-rows: 1
   :widths: 4 32 38 26

   * - No.
     - Failing case
     - Rule adopted
     - Covered by
   * - A
     - A split's recipient reaches tg_out before the split is registered
       there, so counts are lost or tuples come out of order.
     - The work item is released to the recipient only after tg_out has
       acknowledged the split's registration. A registration needs no result
       credit.
     - The split protocol model holds the rule, and with the hand-over sent
       before reg_ack it finds the case. top_lane2_split_register and
       top_ctx4_split_register run the shape with an ordered listing of one
       root key, and both pass.
   * - B
     - A query that already holds every context fills its ring and blocks
       every other query from starting.
     - tg_disp keeps one idle context in the block for each query slot that
       holds none, so a later query can always start.
     - The reserve phase of the dispatcher tests, where a stalled query
       holds every context it may and three later queries must complete, and
       the top-level ring_full tests on lane1, default and ctx4, which also
       caught the lane's late idle count named under finding 6.
   * - C
     - A duplicate or a disorder that falls exactly on a split boundary is
       missed, because neither side of the split sees both keys.
     - Each iterator keeps its last key in its frame. A recipient that starts
       beyond a list's begin first reads the ID just before its start and
       checks the order across the boundary.
     - top_default_split_boundary_dup: lists with a duplicate on both sides
       of the line boundary that a split of the first block hands over at,
       ending with LIST_ORDER while a tuple query keeps streaming. The
       boundary is hit only when a donor splits from its first block.
       top_*_split_block_error put a duplicate or a disorder at every
       position pair of a candidate block that a split inside the block can
       cut. The carry of the last key from one
       line of an intersected list to the next is covered by top_block4_line_carry,
       which also kills mutant M32.
   * - D
     - An abort of a query whose output ring is full never completes,
       because its contexts and packer wait for ring space that the host will
       not free.
     - Kill also ends contexts and streams that wait for credits. After an
       abort or error, output without ring space is dropped, and the
       completion record reports the number of tuples completely written.
     - top_lane1_abort and top_ctx4_abort abort a tuple query whose ring
       the host never consumes, the ordered_ring_full tests abort an ordered
       query held on its full ring, the ordered_hold tests abort an ordered
       listing and ordered groups held with later chunks in the window,
       limit_abort aborts a query that reached its limit with the ring full,
       and the output unit tests (out_seed1 and the other out tests) kill a
       query with a full ring.

3 Splitting inside a block and within a lane
=============================================

The rows below come from a review of the changed splitting plan, which cuts
inside the block being resolved and hands a split within the donor's lane
over from frame to frame.

.. list-table::
   :header-rows: 1
   :widths: 4 28 11 30 27

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 14
     - A context on its last driver block, with candidates 20, 30, 40 and 50
       open against atom 1, has its ISECT of the next line picked at I0. In
       the next cycle the half is in I1 and still shows as waiting to be
       issued, so the context is taken as donor and a BLOCK cut hands over
       40 and 50. The ISECT then matches 40 and moves atom 1 past it, so the
       recipient cannot find 40 and its tuples are lost.
     - High, lost tuples
     - A donor must be between operations by a per-context bit of tg_ctx
       that is low from the I0 or local pick until the operation's
       write-back, the cycle in I1 included. SPLIT is asserted to be picked
       only for a context with no half in I1, REQ, issued or returned and
       nothing in the pipeline.
     - The assertion a_split_donor_between in every lane of the lane_split
       tests and the top-level split tests, which pass. No directed case
       lines the donor pick up with I1.
   * - 15
     - A root item is written into a lane's item register while the lane has
       one free context. In the next cycle a split request of another query
       names that lane as the donor's lane, because the register was not
       counted. The root item takes the context, and at ``reg_ack`` no idle
       context is left, so the split either stalls its donor or is refused
       after tg_out registered the chunk, which then never finishes.
     - High, hang
     - A root item waiting in the donor lane's item register counts against
       its free contexts for a target in that lane. Only one item or request
       is handed out per cycle, so the register is seen as held from the
       next cycle. The lane asserts an idle context at every such
       ``reg_ack``.
     - The split protocol model, whose split request rule and invariant
       "reserved contexts stay idle" count the root item in the register,
       ran with no error and catches the planted order NO_ITEM_COUNT. The
       assertion a_split_copy_idle checks an idle context at every
       ``reg_ack`` within a lane in every lane and top-level run.
   * - 16
     - ``reg_ack`` of a split within lane 3, a split item from lane 5 and a
       root item meet in one cycle while contexts 17 and 20 are idle. If
       each source took the lowest idle context on its own, two would take
       context 17 and one chunk would never run.
     - High, wrong results under one reading
     - One allocator takes at most one idle context per cycle, the lowest,
       serving ``reg_ack`` first, then a split item, then a root item. The
       losing source waits. An assertion checks that no context is taken
       twice.
     - The assertion a_ctx_take_once in every lane and top-level run, and
       the split model's planted order TAKE_PICKED. No directed test places
       the three sources in one cycle.
   * - 17
     - A query is killed between two COPYs of its split within a lane. The
       filling recipient has nothing in flight, so it stops and turns idle,
       another query's waiting split item takes it, and the remaining COPYs
       overwrite that query's frames and its next operation.
     - High, wrong results in another query
     - The recipient stays filling from ``reg_ack`` to the write-back of the
       donor's CUT, and in that time it is neither idle nor stopped by the
       kill. It stops at the kill after that.
     - The assertion a_split_fill_kill in every run, and
       top_lane1_hand_kill_s8 and top_ctx4_hand_kill_s8, which kill a query
       before ``reg_ack``, between it and the CUT's write-back, and after
       it. Whether another item waits for the lane at that moment is not
       controlled by either test.
   * - 18
     - The head beat of a BLOCK hand-over carries no label check flag, no
       block position and no driver-done flag, so the recipient takes them
       from a stale frame. It can run LABEL for a variable without a bitmap,
       walk a long list in merge mode, or load a driver block that the donor
       had finished.
     - Medium, wrong results under one reading and lost throughput
     - The head beat carries the label check flag, the driver-done flag and
       the block position. It then uses 198 of its 249 body bits.
     - The lane_split tests (triangles and 4-cliques in tuple, count and
       grouped form against a brute-force reference) and the top-level
       split tests, which pass with BLOCK hand-overs among their splits. No
       directed case puts a BLOCK split on a variable without a label
       bitmap with stale label bits.
   * - 19
     - The phases of a hand-over between lanes add up to 168 cycles against
       a stated mean of 159, and the period of a split within a lane left out
       the reply, the release stage and the next request.
     - Low, budget
     - The phase means are sums over every hand-over that ended the phase,
       divided by those that reached a first read, and the datasheet says
       so. The period is restated as about 49 cycles with 20 splittable
       contexts in a lane (one split every 6.1 cycles over eight lanes) and
       about 77 with five.
     - The split monitor of the seek-bound test (``+SPLIT_MONITOR``) prints
       the hand-over phases and the split rate of each window.
   * - 20
     - A donor at depth 3 with work at depth 1 and survivors at depth 2 is
       split at depth 1 within its lane. The CUT writes depth 1 and clears
       the work bits of depths 2 and 3, so those survivors are not offered
       until the donor writes depth 2 again.
     - Low, missed splits
     - The CUT, like the head beat, leaves the work bits of deeper depths in
       place.
     - No test or assertion checks the work bits of deeper depths after a
       CUT.

4 Lane timing rules
===================

The rows below come from a review of the lane's timing rules (the boundary
registers, the registered picks and charges and the kill from the
registered vector) against the requirements and the changed sections of the
lane datasheet, before the RTL was read.

.. list-table::
   :header-rows: 1
   :widths: 4 28 11 30 27

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 21
     - Query q is killed in cycle 0 and the lane takes an item of q in
       cycle 1. The dispatcher is quiet for q in cycle 2, and a ``quiet``
       register loaded only from the contexts and the intake register still
       reads 1 in cycle 2, so the control unit can leave the drain while the
       item waits in the intake register.
     - Medium, early drain
     - ``quiet[q]`` is loaded from the item handshake of its own cycle as
       well as from the intake register, the allocation and the expected
       beats, so it is low from the cycle after the handshake. The lane
       datasheet states it in section 11.
     - The assertions a_quiet_item and a_quiet_intake in both lane
       testbenches and every top-level test.
   * - 22
     - An ordered query has one window credit and one free queue entry. A
       non-head FINISH passes its check at L1 in the cycle in which the merge
       engine pushes a block of another non-head chunk against the same
       credit, and both are charged, so the count wraps and the queue holds
       one entry more than reserved.
     - High, credit overdrawn
     - L1 passes no result, and SPLIT does not enter the slot, in a cycle in
       which the engine holds a block that has its credit, and the engine's
       check counts the pending charge. The datasheet states it in section
       10.1.
     - The assertions a_window_range, a_credit_range, a_window_positive and
       a_queue_range in the lane testbenches, whose ordered plans run merge
       leaves with window credits withheld, and in the top-level ordered and
       merge tests.
   * - 23
     - Picks of two contexts enter I1 in consecutive cycles while
       ``req_ready`` falls, with one request already buffered. The draft
       left open whether the second line has a place to go or whether the
       pick counts picks in flight, which would halve the request rate.
     - Medium, lost request or rate
     - The request buffer is a two-entry skid buffer with a registered
       ready, and I1 is loaded, and the pick taken, only while I1 is empty
       or the buffer is ready. The datasheet states it in section 6.
     - a_request_hold and a_request_known at the port in every lane and
       top-level test. top_default_seek_rate, measured over the sustained
       phase of the query, passes at 1.238 line reads per cycle.
   * - 24
     - The last plan record of a query arrives in the cycle after the lane
       takes the query's first item. Its query copies are loaded three
       cycles after the record and the first context reads them three
       cycles after the handshake, so it reads the earlier query's record.
     - Medium, wrong record
     - The lane needs the last record no later than the cycle of the first
       item's handshake. The control unit writes every record before the
       slot turns active, which leaves two cycles, and the datasheet states
       the rule in section 6.
     - The assertion a_plan_quiet in the lane testbenches and every
       top-level test.
   * - 25
     - A kill reaches the split unit a cycle before the donor sees it. The
       draft did not say whether the unit still puts SPLIT into the slot
       once it has seen the kill.
     - Low, unstated
     - SPLIT enters the slot only while the unit's registered kill of the
       query is clear, and a request refused this way is answered. A SPLIT
       that entered before is dropped at its write-back. The datasheet
       states both in section 12.
     - top_ctx4_split_abort, top_lane1_split_storm_s6,
       top_ctx4_split_storm_s6 and top_default_split_storm_s8, which pass,
       and lane_split_kill_pick, which places the kill by construction in
       the cycle of the donor pick and in the cycle before it. All 24 of its
       runs placed it there, 12 of each kind, and the test fails when fewer
       than 10 runs of either kind do.
   * - 26
     - The intake register stays full until the item's START enters the
       local slot, so the lane takes at most one item every third cycle.
     - Low, rate
     - Accepted. Root chunks are large and splits take no local slot at
       intake.
     - top_default_balance passes with 99.1% for the least busy lane, and
       top_default_seek_rate with 1.238 over the sustained phase (row 23).

5 Ordered window credits
========================

The horizon, the window request channel and the 512-entry window were
reviewed before design work by working concrete cases through the
specification cycle by cycle, with the budgets recomputed. The rows below
are the faults found. Where the fix column names a change, the
specification carries it. PROGRESS_BOUND (29,716 and 2,860 cycles), the
window and table sizes and the parameter table of the Microarchitecture,
section 10.4, were recomputed and hold.

.. list-table::
   :header-rows: 1
   :widths: 4 28 11 30 27

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 27
     - A query starts, and its first root chunk is appended and becomes the
       head. No horizon operation admits it or sets the last admitted node,
       so the first advance reads the pointer of whatever node the register
       held, possibly one of the slot's earlier query, and admits a node
       outside the list. The same happens when the head finishes before
       the next root chunk is appended, where the removal moves the last
       node to a head that does not exist.
     - High, credit outside the order
     - An append row in the horizon table of the Dispatcher and Output
       datasheet, section 2.7. A root chunk appended while the query has no head becomes the
       head and is admitted, with the count at zero. A removal without a
       successor leaves the query with no head and the count at zero. The
       Microarchitecture, section 10.3, states the append.
     - dv/out horizon, extended with the first root chunk and a list that
       runs empty, and the new property a_horizon_head.
   * - 28
     - An ordered query holds WIN_SHARE - 2 words for chunks 2 to 9. The
       request of a context of chunk 1 is held for room, and chunk 1
       becomes the head. The chunk is admitted and there is no room, so the
       Held rule matches as well as the refusal. If the request stays held,
       the context stays in WAIT until its answer, chunk 1 never finishes
       and the window never drains. With room, the Grant rule also matched
       the head.
     - High, deadlock
     - Grant and Held apply only to a chunk that is not the head, and the
       refusal is checked first. Both tables state it (Microarchitecture,
       section 10.4, and the Dispatcher and Output datasheet, section 2.7).
     - The new test dv/out head_request and the new property
       a_head_refused.
   * - 29
     - Query 1 is killed while its drain presents word 40. The drain is a
       source of the arbiter like an intake queue, so the drop rule for a
       killed query pops it in cycle K + 1 and the word goes to the free
       FIFO in K + 2. The walk reads word 40 in K + 1, still in use by a
       releasing query, and sends it as well. Two later stores take word
       40, and one entry overwrites the other's.
     - High, wrong results
     - The drain of a killed query stops at the registered kill, and its
       current and next words return through the walk. The walk starts two
       cycles after the kill, when a word popped before it is already
       clear and a word stored in the kill cycle is already tagged. The
       Dispatcher and Output datasheet, section 2.7, states it.
     - dv/out window_kill, extended with a kill while the drain presents a
       word, and a_free_unique.
   * - 30
     - A context of chunk 7 waits with its request picked in cycle p, and
       SPLIT takes it out of WAIT in the same cycle. Chunk 7 becomes the
       head in p + 1, after the grant was decided from the pick. The
       context sends its FINISH as the head in p + 3, and the grant reaches
       it in p + 4, is set and is cleared when the context takes its next
       chunk. tg_out counts the grant as unused until the query ends, so
       every such case takes one word from the share, and the count per
       lane can pass CTX_PER_LANE.
     - Medium, window words lost
     - A waiting context with a request outstanding is not splittable,
       which the Lane datasheet, section 10.2, now states. The rule that a
       head context leaves WAIT only with its answer then holds for every
       context with a request out.
     - The new test lane_split request_out and the new property
       a_grants_spent.
   * - 31
     - Query 0's drain pops every cycle, each pop reading the next word's
       entry and link. Query 1's finish leaves the intake, and five cycles
       later its new head's first word must be read on the same two read
       ports. The outcome was not stated. If the pops win, query 1's head
       waits for up to WIN_SHARE pops of query 0.
     - Medium, unstated, head progress
     - The head load is known a cycle ahead, and the arbiter grants no
       window drain in the cycle of the load, so the load never waits and a
       drain loses at most one cycle. The first read of a list started
       again by a store follows the same rule. The Dispatcher and Output
       datasheet, section 2.7, states it.
     - dv/out drain_rate, extended with another query's head load in the
       middle of the drain.
   * - 32
     - For back-to-back pops of one query, the link read in the pop cycle
       is the read address of the next cycle. That cycle holds the link RAM
       access, the compare with the store's link write for the bypass, the
       arbiter's grant choosing among four drains, and the address setup of
       both RAMs. The store path has the same shape from the chunk last
       table to the link RAM write address. This is more than the one
       compare per stage of the Microarchitecture, section 13, and the
       intake avoids it by reading a cycle after the grant.
     - Medium, timing at 1739 ps
     - Left to the design. Either each query keeps a two-entry prefetch of
       entries and links, filled from registered addresses and popped by
       the arbiter from registers, or the link RAM holds the word two
       places on so that each half of a chain is read every second cycle.
       Whichever is chosen replaces the drain paragraph of the Dispatcher
       and Output datasheet, section 2.7.
     - Synthesis of tg_out_window in the default build with no violating
       path, and dv/out drain_rate for the rate.
   * - 33
     - In the sizing of the 2x goal, each head change leaves the drain
       idle for five cycles (the head registers, three cycles of
       ``head_valid`` low and the first word's read). With E = 50,000 and
       e = 4 entries per chunk, 12,500 head changes add 62,500 cycles to
       50,000 pops, past the 100,000 allowed. The sizing also let e reach
       about 9, while WIN_ADMIT stops the horizon at 2 x 288 / 80, about 7.
     - Medium, design goal
     - The sizing in the Microarchitecture, section 13, now gives the
       ordered time as at least E x (1 + 5 / e) and the range of e from 5
       to about 7 near the upper end of E. Loading the successor's first
       word while the head drains, which the next node pointer allows, is
       left to the design.
     - top_default_ordered_dense, which reports both cycle counts and
       their ratio, not the entries per chunk.
   * - 34
     - The pick of a request reads chunk 12's admitted flag in cycle p, in
       which an advance writes it, and sees it clear. The refusal leaves
       tg_out in p + 2 and the admission in p + 1. At the lane both pass the
       boundary registers, and the registered compare with ``horizon_chunk``
       is ready in p + 3, the cycle in which the refusal is applied. A lane
       that records the compare a cycle later sets ``refused``, and no
       further broadcast names chunk 12, so the context waits until chunk
       12 becomes the head and is no split donor meanwhile.
     - Medium, lost admission
     - The compare of the cycle in which the refusal is applied counts. The
       Lane datasheet, section 10.2, and the rule table of the
       Microarchitecture, section 10.4, state it.
     - lane_smoke refusal, extended with the admission one cycle ahead of
       the refusal at the output unit's outputs.
   * - 35
     - Chunk 5 holds no words. The head's finish leaves the intake in cycle
       t, and chunk 5's node is known and its tables read in t + 4. A
       window entry of chunk 5, granted earlier, is stored in t + 3, so
       its first and last word are written in t + 4, the cycle of the
       load's read, which returns the old values. Depending on the stored
       flag, the drain starts from a stale first word and pops a word of
       another chunk, or finds the list empty while a word is stored, and
       the query's intake queues then wait behind a list that never drains.
     - High, wrong results or deadlock
     - The head load compares its node with the table write of its own
       cycle and takes the first word, last word and stored flag from it,
       as a store in the next cycle does, and a store in the cycle of the
       load or later sees the node as the head. The Dispatcher and Output
       datasheet, section 2.7, states it.
     - The new test dv/out head_load, and the ordered commit proof
       out_order:commit with stores allowed in every cycle of a head load.

6 Ordered hand-out near the head
================================

The hand-out bound of the Microarchitecture, section 9.4, was reviewed
before its RTL by working concrete cases through the specification: the
head's chunk finishing while roots are held back, a split inserted just
behind the horizon, every admitted chunk refusing, four ordered queries at
once, a kill while roots are held back and a count query with the ordered
flag. PROGRESS_BOUND (29,716 and 2,860 cycles) and the ROOT_AHEAD values
were recomputed and hold. Rows 36 and 37 were found in the plan, and rows
38 to 47 in the specification. Each is fixed in the specification.

.. list-table::
   :header-rows: 1
   :widths: 4 28 11 30 27

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 36
     - A count query with the ordered flag, which the Interface Datasheet
       ignores, gets no head from tg_out, so a bound counted from the head
       never moves and the query hangs. On LANES = 1, four contexts and
       ROOT_AHEAD = 1, root chunk 0 and its splits commit, the order list
       empties, the last head seen is chunk 0, and chunk 1 is never handed
       out.
     - High, hang
     - Only a query whose record is ordered is held back, and tg_cmd clears
       that bit in count form, so tg_out and tg_disp read the same bit. The
       bound counts from ``root_base``, the root chunks committed, which
       equals the cursor's next chunk when nothing of the query is out, and
       ROOT_AHEAD is at least one.
     - dv/disp bound tests with an ordered query whose commits the
       testbench models, and the top-level count query with the ordered
       flag on the default and ctx4 builds and the ordered tests on ctx4
       (ROOT_AHEAD = 1), each under the cycle watchdog.
   * - 37
     - An ordered query is held back and every admitted chunk refuses a
       split. It holds the fewest contexts, so it wins the query choice
       every time, each refusal frees the target context again, and the
       idle contexts that other queries could use stay idle.
     - Medium, other queries slowed
     - A held-back query that no donor can serve is not eligible, and a
       refused split of an ordered query sets a pass flag that keeps the
       query out of the split side of the choice while another query is
       eligible, until an item or request goes to another query.
     - dv/disp pass tests, and the top-level run of one ordered query held
       back on a dense result beside three unordered queries, whose
       unordered queries must finish within 1.25 times the cycles they take
       beside a fourth unordered query.
   * - 38
     - pnr build, ROOT_AHEAD = 1, R4 the head with three registrations
       queued. R4's finish leaves the intake in cycle f and its removal
       waits behind the inserts until about f+13. ``root_base`` rises at
       f+2, R5 is handed out at f+5 and appended at f+6. Read as written,
       the Append rule made R5 the head at once, so the later removal
       either loaded a split of R4 after R5 had started to commit or loaded
       R5 a second time and let R6 pass the bound.
     - High, wrong order or a chunk beyond the bound
     - An append becomes the head only while the query waits for a root
       chunk (at its start or after a removal found no successor). An
       append during a pending removal changes nothing, and the removal
       finds it through the old head's pointer. The Microarchitecture,
       section 10.3, and the Dispatcher and Output datasheet, section 2.7,
       state it.
     - The top-level ordered tests on the pnr-sized and ctx4 builds
       (ROOT_AHEAD = 1) under the output checker's commit order and
       admitted-run assertions. The split model does not hold this shape
       (Microarchitecture, section 9.3).
   * - 39
     - Default build, lane 2 holds the head R0 (near, in a 20-cycle loop)
       and R7 beyond the horizon, waiting with no request out, so both are
       splittable. The lane advertises near for R0, but R7 is between
       operations first and becomes the donor, so the split lands outside
       the horizon.
     - Medium, design goal, and the planted fault would be legal
     - The donor lane takes its donor only among the contexts of the class
       it advertised, and holds only those out of the pickers. a_donor_near
       checks the donor's class against the advertised one. Lane datasheet,
       sections 10.2 and 12.
     - a_donor_near in every lane test and top-level ordered test, and the
       planted fault W5 of the window fault table.
   * - 40
     - The pass flag set at a refused release in cycle r, and the block
       formed from the flag a cycle later, let the held-back query win a
       split in r+1 while another query was eligible, against the rule and
       the checker.
     - Medium, the rule broken for a cycle
     - The block is written at the same edge as the flag, from the flag's
       next value. Dispatcher and Output datasheet, section 1.8.
     - a_pass_split in tg_disp_chk, and the dv/disp pass phase.
   * - 41
     - A slot that committed 64 root chunks starts a new query. For one or
       two cycles ``root_base`` still reads 64 against no chunk handed out,
       and the checker rule "never above the root chunks handed out"
       fires.
     - Low, false assertion
     - The rule is checked only while the cursor runs, from five cycles
       after the start. Dispatcher and Output datasheet, section 3.
     - a_base_handed in every dv/disp test, which reuses slots.
   * - 42
     - The split model was said to leave out only the bound and the pass
       flag, while it also leaves out splits while the query's own root
       chunks remain, a root item of the same query waiting during its
       split and root chunks appended behind splits or during a removal.
     - Medium, unverified protocol shape
     - The Microarchitecture, section 9.3, lists what the model leaves out
       and why the model was not extended with the bound: with it the run
       passed five minutes, and cut down to fit it no longer caught two of
       its planted orders.
     - None in the model. dv/disp bound phases and the top-level ordered
       tests cover the shapes.
   * - 43
     - pnr, ROOT_AHEAD = 1, head R5 with splits S1 to S4 admitted. S4
       points at R6, which is held back, so every free sequencer cycle
       takes a three-cycle advance that changes nothing, and a removal
       waits up to two cycles behind it.
     - Low, head change delayed
     - An advance that ends without a change sets an idle flag of the
       query, cleared by an append, an insert or a removal of the query,
       and no advance is taken while it is set. Dispatcher and Output
       datasheet, section 2.7.
     - dv/out ordered tests and the top-level ordered tests, under the
       output checker's admitted-run assertion.
   * - 44
     - The ROOT_AHEAD rationale said every root chunk inside the bound lies
       within HORIZON_CHUNKS of the head. With 20 splits behind R0 on
       lane1, R1 is 21 chunks behind the head.
     - Low, documentation
     - The clause is removed from the Microarchitecture, section 3.
     - None needed.
   * - 45
     - The head (log 3) and an admitted chunk (log 10) in one lane ranked
       alike, so the admitted chunk became the donor although the text
       says the head comes first.
     - Low, missed rank
     - ``donor_class`` is a two-bit class (2 head, 1 admitted, 0 other) in the
       lanes' rank and in the dispatcher's donor choice. Lane datasheet,
       section 10.2, and Dispatcher and Output datasheet, section 1.4.
     - a_donor_near in tg_disp_chk and tg_lane_window_chk.
   * - 46
     - On ctx4 with every slot active and holding work, free contexts
       after the ordered query's donor are 4 - 1 - 3 = 0, so a split needs
       another slot drained but still active. A test of four equal dense
       queries can count zero splits.
     - Low, test recipe
     - The Dispatcher and Output datasheet, section 1.3, states when a
       ctx4 split is possible.
     - The ctx4 ordered split count test, written with short unordered
       queries that drain while the ordered one is held back.
   * - 47
     - The output unit's test table listed an ordered count form, a record
       that tg_cmd no longer produces.
     - Low, documentation
     - The table says that the case is kept as a unit case of a record
       that tg_cmd no longer produces.
     - dv/out, unchanged.

7 Packed neighbor lists
=======================

Packed lists and their decode in the lane's seek path were reviewed before
design work by working concrete cases through the plan, with the seek bound
recomputed. The rows below are the faults found, and the specification
carries each fix (Interface Datasheet, sections 4.9 to 4.12,
Microarchitecture, sections 7.5 and 9.5, and Lane datasheet, section 17).
The change is built, and the tests named below that the tests lists do
not hold yet are still to be written.

.. list-table::
   :header-rows: 1
   :widths: 4 28 11 30 27

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 48
     - A packed line L holds 0, 2, ..., 126 in four blocks of 16. After a
       match at 30 the next target is 32, a gap of one ID, for which the
       plain bound allows two reads. With probes that see only first keys,
       lines L + 1 and L + 2 show 128 and 256, and L must be read again to
       pick block 1, three reads. Stored plain, the pair finds 32 in two.
     - High, seek bound missed
     - The decode pipeline forms the last key of every block of every
       packed line read. A probe tests the line's last key as a plain probe
       does, the landing line's block is chosen by the target in the same
       pass, and each iterator keeps the last key of the line that holds
       its position, so a target at or below it costs one read of that line
       and no probe. The packed bound and its proof against the plain one
       are in the Interface Datasheet, section 4.12.
     - Packed cases of the seek testbench (seek_packed_block16,
       seek_packed_block4) at every gap from 1 to 2^20 IDs and every start
       position against the packed bound, a_seek_cost extended to packed
       searches in every lane and top-level run, and
       top_default_packed_seek_cost for the seek cost at the top level.
   * - 49
     - A packed line holds block 0 = {10, 20, 30} and block 1 = {30, 40}. A
       seek to 30 that picks its block by first keys decodes block 1 only,
       so the duplicate 30 is never compared with block 0 and the query
       completes. Probed lines are not checked inside at all.
     - High, a duplicated list completes
     - Every packed line read, probes and PRIOR reads included, is checked
       from the block last keys that the decode pipeline forms: each
       block's first key above the last key of the block before it, every
       last key at most 0xFFFFFFFF, and the line's first key above the
       iterator's last key when the line lies wholly at or after the
       position. Blocks are chosen by last keys, so the seek to 30 lands in
       block 0, and the line's check ends the query with LIST_ORDER.
     - top_lane1_packed_dup_seek and top_lane1_packed_dup_step, a duplicate
       across two blocks of one line reached by a seek and by a step, each
       ending its own query with LIST_ORDER while another query streams,
       and the bad_order cases of the tg_unpack testbench.
   * - 50
     - The list {5, 0xFFFFFFFF} has a step whose delta, 0xFFFFFFF9, needs 32
       bits. With widths up to 31, and short blocks allowed only at a list's
       end or in a full line, it cannot be encoded.
     - Medium, cannot be built as described
     - Widths run from 0 to 32 in a six-bit field, so any step between two
       32-bit keys fits. The Interface Datasheet, section 4.10, gives this
       list as its first example, one block ending at bit 107.
     - top_lane1_packed_corner, top_ctx4_packed_corner,
       top_block4_packed_corner and top_default_packed_corner
       (0xFFFFFFFF next to a small key with w = 32, runs of consecutive IDs
       with w = 0, lines of four 16-ID blocks, an empty packed list and an
       empty packed relation), and the width sweep from 0 to 32 of the
       tg_unpack testbench.

The written specification was then reviewed by working concrete cases
through it: the three cases above, a seek landing in a later block of the
current line, splits on a packed driver at a block and at a line boundary, a
split request reaching a context on its last key, a kill while a packed line
is in the decode pipeline, and the cut of a decoded block in the block4
build. The rows below are the faults found, each fixed in the
specification.

.. list-table::
   :header-rows: 1
   :widths: 4 28 11 30 27

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 51
     - An ordered tuple query has a packed driver at depth d whose range
       ends with line X of four blocks, {10..25}, {30..45}, {50..65} and
       {70..85}. The donor has loaded block 1 and resolves 31 to 45 with 31
       sought. The scan rounds its position up to the end of the range, so
       HALF and REST find nothing, and BLOCK hands over 39 to 45. The donor
       then loads blocks 2 and 3 and emits 50 to 85, which commit before the
       recipient's 39 to 45. A packed driver on its last line at depth d - 1
       likewise lets a split go to depth d.
     - High, wrong order in ordered mode
     - The blocks left in a packed driver's current line are work at that
       depth that no form hands over. With no line beyond them, that depth
       is the split depth and the split is refused, so neither SURV, BLOCK
       nor a deeper depth is taken, and the summary advertises no work for
       such a context (Microarchitecture, section 9.5).
     - top_lane2_packed_split_last_line and
       top_ctx4_packed_split_last_line, ordered tuple queries whose packed
       driver is split on its last line with blocks 2 and 3 left to load,
       with ISECT pending at that depth and with a HALF possible one depth
       below, checked in exact order, and a two-lane testbench case that
       counts the refusals.
   * - 52
     - The block offsets were summed in 10 bits, while o(B) reaches 2,091
       with widths of up to 32. A header with B = 3, 16 IDs at w = 27, one
       ID, and 16 IDs at w = 32 has o(3) = 1,024, which wraps to 0 and
       passes the fit check. Block 2 is then read from bit 0, and the line
       decodes into invented keys with no fault.
     - High, a malformed line completes with wrong keys
     - The offsets are formed in 12 bits (up to 3,951 before the width
       check), the fit check compares the whole value, and the shifted
       fields are used only for a line that passes (Lane datasheet, section
       17.3).
     - Overrunning headers with o(B) from 1,024 to 3,951 in the tg_unpack
       testbench, this line among them, each expected to raise bad_header.
   * - 53
     - The fault table listed FORMAT (16) as a check of this release, and
       the register header exports its code, while this release ignores the
       format byte. A test written from the table expects DESC_FAULT for a
       format byte of 2 and gets a running query, and a packed plan is read
       as plain IDs with no status.
     - Medium, the specification contradicts the block
     - tg_cmd checks the format byte of every relation record and refuses
       any value above 1 with FORMAT. Until the lanes decoded packed lists it
       refused format 1 as well, so a packed plan never ran as plain IDs.
       Format 1 is now accepted with E below 2^34.
     - cmd_* (every format value from 0 to 255, E of 2^34 - 1 and 2^34) and
       top_lane1_packed_format (format bytes 2 and 255 and a packed E of
       2^34).
   * - 54
     - D7 compared each block's first key with the last key of the block
       before it without a limit on the block. Blocks beyond B are zero, so
       in the line {5, 0xFFFFFFFF} (B = 1) block 1's first key 0 is not above
       0xFFFFFFFF, and every line with fewer than four blocks raised
       bad_order.
     - Low, unstated
     - The checks and the block choice of D7 run over the blocks below B
       only, and the bad_key and bad_order fields say so (Lane datasheet,
       section 17.3 and 17.6).
     - Lines with every block count from 1 to 4 in the tg_unpack testbench,
       which must raise no fault when well formed.

8 Packed lists in the lane
==========================

The first RTL of the packed lists in the lane changed the specification in
six places: the wait of a local operation at P0 (Lane datasheet, section
17.1), the line last key at a SEEK that finds a key (section 17.8), the
merge engine limit (section 16), the gallop at a list's last line
(Microarchitecture, section 7.5), the work that the summary counts for a
packed driver (section 9.5) and the lifted FORMAT refusal (Interface
Datasheet, sections 4.2 and 6.2). These changes and the RTL that builds them
were reviewed together by working the cases of section 7 again through both,
with the cases that the RTL adds. The RTL was read, and the rows that give
counts come from top-level runs with an operation counter bound to the
testbench, which is not part of the suite. Rows 55 to 66 are faults and rows
67 to 77 are cases found sound.

.. list-table::
   :header-rows: 1
   :widths: 4 28 11 30 27

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 55
     - A mixed query compares a plain remainder of 32 IDs (positions 8 to
       40) with a packed driver. The length in lines should be 2, but
       ``(LEN_LO_W + 2)'(~start)`` in tg_step widens start before it inverts
       it, so the low sum reads 0x00002F with carry bits 00 and the length
       about 2^36 lines. A plain atom is then never the driver beside a
       packed one, always gallops after a packed driver, and a packed atom
       never gallops after a plain driver.
     - Medium, the choices of Microarchitecture section 7.5 are wrong
       while results stay right
     - Invert start in its own width and widen it after.
     - None sees the choice. Needed: a lane checker property that a plain
       length in lines equals ceil(n/16). The fault also keeps the plain
       probes of top_block4_packed_corner from driving, so its seeks into
       packed lists do not run (no gallop found a key there), and it hides
       row 57. With the fix on a copy, top_lane1_mixed_clique4_s6,
       top_lane1_mixed_cycle4_s6, top_lane1_mixed_limit_ordered and
       top_ctx4_packed_split_storm_ordered_s6 passed.
   * - 56
     - top_lane1_packed_seek_cost searches a packed list of g + 65 IDs
       with the plain list {1, 1 + g}. Because of row 55 the packed list
       drives, so no packed seek runs (0 found, 811 HALF and 164 REST
       hand-overs of the packed driver instead), and the printed cost, the
       memory reads with the seek less those without, is 0 up to g = 20,000.
       The test passes.
     - Medium, the packed seek bound is unchecked at the top level
     - The test must fail when the packed atom is not the one searched, and
       count the lane's line reads of the packed list rather than memory
       beats, which cache hits hide.
     - With row 55 fixed the same test ran 4 gallops that found a key, all
       mid-line, and 4 finds in the check phase, within the bound (0 to 16
       reads against 2 to 34). The packed cases of the seek testbench are
       still needed for every gap and start position.
   * - 57
     - A packed atom in seek mode compares block 0 of line L = {32..39},
       {40..47} and leaves 200 open. The gallop from mid-line keeps the
       position in L with the last key 39 and reads L + 1, which starts at
       47 again. The list checker compares 47 with 39 and passes, so the
       duplicate across the line boundary, whose first key the lane has
       read for this iterator, is never reported (Interface Datasheet,
       section 4.11).
     - High, a duplicated list completes
     - In the gallop branch with blocks left in the line, move the position
       to the first position of line L + 1 and take the line's last key as
       the last key, as the merge-mode branch does. The blocks skipped hold
       only keys below every open candidate. Checking the line after the
       position's line against the kept line last key would do the same and
       give the fields of row 63 a reader.
     - None in the suite. A packed_dup case of this shape, run on lane1 and
       block4 with row 55 fixed, ended the query OK with tuples (0, 35) and
       (0, 200) where the reference model gives LIST_ORDER. It needs a line
       of its own in the top-level list.
   * - 58
     - The Interface Datasheet, section 4.11, also promises LIST_ORDER for a
       line whose first key repeats the last key of the line before when a
       seek reads both as probes. With lines 1 = {16..31} and 2 = {31..46},
       a gallop from line 0 to the target 35 reads both as its first pair,
       the list checker compares line 2 only with the iterator's last key
       15, and the query ends OK. The reference model checks every line
       boundary of a list that it enters and gives LIST_ORDER. Plain lists
       have the same gap between two probed lines.
     - Medium, the specification promises a check that no unit makes
     - The checker of the second line of a pair also compares its first
       key with the last key of the first line, over plain and packed
       lists, and reports the fault at the second line (lane datasheet,
       sections 11 and 17.7, and Interface Datasheet, section 4.11). The keys are
       registered before the compare, which runs beside the compare with
       the iterator's last key.
     - The lane checker's a_pair_order in every lane and top-level run,
       and the pair case of lane_smoke over a plain list on the 16-ID and
       4-ID builds, and the top-level pair_dup and pair_dup_packed lines
       on the lane1, block4, pnr and default builds, which read a plain and
       a packed pair with a duplicate across its lines at the read ports
       and expect LIST_ORDER at the second line.
   * - 59
     - Every list of rmat_s6 has at most 40 IDs, so every packed list is
       one line. The lengths in lines tie, and the driver is atom 0 at
       every ENTER of every query of top_block4_packed_grouped_s6 (6,569 of
       6,569 in its cycle4 query, against 5,283 atom 0 and 3,857 atom 1 over
       plain lists). Seek mode never applies between lists of one line.
     - Medium, design goal at risk, since the lists of the goal's R-MAT
       graph average 32 IDs and mostly fit one line
     - Open. The offset array holds no ID count. Microarchitecture section
       7.5 and the goal row of section 13 must at least state it.
     - top_block4_packed_grouped_s6 (listed known) reaches it.
       top_default_packed_goal, which was not run, gives the figure at risk.
   * - 60
     - The refusal of row 51 applies in every mode. A packed driver on its
       last line with blocks left blocks SURV and BLOCK at its depth and
       every deeper split, so a context whose lists are all one line splits
       only at the root. In top_block4_packed_grouped_s6 the ordered cycle4
       query ran 685 SPLIT operations, 307 CUTs and no PRIOR and finished 34
       of 64 root chunks in 1.5 million cycles. Over plain lists it ran 3,174
       SPLITs, 2,707 CUTs and 1,495 PRIORs and ended in 247,875 cycles. Its
       unordered clique4 query took 117,372 cycles against 44,034.
     - Medium, balance and design goal
     - For an unordered query leave the rest of the line out of the depth
       choice and the refusal, so that the donor picks BLOCK, SURV or a
       deeper depth as a plain donor does, which keeps exactly once. For
       ordered queries, Microarchitecture section 9.5 must say that lists of
       one line split only at the root.
     - top_block4_packed_grouped_s6 (listed known), which ends on the
       watchdog. Needed: a balance figure over packed relations.
   * - 61
     - A packed line blocks the local slot when it enters the decoder, a
       cycle in which P0 is free, and again when it leaves. With SEEK reads
       and their local compares one to one, the lane can fall to two
       operations in three cycles, while Microarchitecture section 7.5
       counts 27 contexts as enough for one operation per cycle.
     - Low, throughput
     - Drain the slot unless the response at stage B bypasses the decoder
       (one bit of packed_read selected by the tag), or restate the figure
       in section 7.5.
     - None checks it. In top_lane1_packed_triangle_s6 a local operation
       waited in 7,600 cycles of 39,109, in 2,456 of them with P0 free.
       Correctness holds, since the FIFO bound does not depend on it.
   * - 62
     - After a compare that leaves candidates open at or below the line's
       last key, a packed atom reads the line again with a check-phase SEEK
       and then compares the found block as a local operation. In the cycle4
       query of row 60 this gave 17,609 SEEKs over packed lists against 370
       over plain ones.
     - Low, cost not counted
     - An ISECT of the line whose decode request picks the block by the
       lowest open candidate, with the next block as lower limit, compares
       the same block in one operation, because every key skipped lies
       below every open candidate.
     - None.
   * - 63
     - The frame's line last key and its valid bit are written at LOAD,
       ISECT, SEEK, OPEN and ENTER and carried in the ITER beat, but no
       logic reads them. The row 1 choice of the table in Microarchitecture
       section 7.5 uses the last key of the line just decoded. The 33 bits
       per iterator cost two macro columns of every frame RAM (section 14).
     - Low, area
     - Use the kept key where it saves a read (the first compare of an
       atom for a new driver block with every candidate above it), or
       remove the fields from the frame, the beat and the specification.
     - None.
   * - 64
     - Lane datasheet section 17.9 lists a_seek_cost extended to packed
       searches and a_packed_last_line. a_seek_cost excludes packed
       searches and a_packed_last_line does not exist. Rows 48 and 51 name
       tests that do not exist (seek_packed_block16, seek_packed_block4,
       top_lane2_packed_split_last_line, top_ctx4_packed_split_last_line).
     - Medium, the specified checks do not run
     - Write the two properties, or change section 17.9 and rows 48 and 51
       to the checks that run.
     - None.
   * - 65
     - Section 7 above still says that the lane does not use the decode
       pipeline. Microarchitecture section 7.5 says that every write-back
       that decodes the line sets the line last key, against the SEEK of
       Lane datasheet section 17.8. Section 7.5 says that the README lists
       the merge engine limit, and the README still says that packed lists
       are not built. The coverage list says that it holds every lane1
       top-level test, and dv/coverage.known waives the packed cover points
       because the packed lines are known failures, while the lane1 packed
       lines now pass and are not in the list.
     - Low, documentation and coverage
     - Update the three texts, add the lane1 packed lines to the coverage
       list and drop the eight waivers that they reach.
     - None needed.
   * - 66
     - Synthesis of tg_lane alone (make synth SYNTH_TOPS=tg_lane) stops
       because the join's FIFO, nine responses of 520 bits, is inferred as
       a memory of 4,680 bits, over the flow's limit of 4,096. The join had
       not been inside tg_lane before this change.
     - High, the lane cannot be built
     - Put the FIFO behind the RAM wrapper, or write it as registers that
       the flow does not take for a memory, with 16 entries or a read that
       cannot leave the range. Written as one register per
       entry on a copy, tg_lane synthesized with 378,673 cells, 85,912
       registers and 152 macros (271,739, 63,624 and 134 before the
       change), an estimated slack of +5.0 ps on the final add of D9, and a
       netlist slack of -239.5 ps on the existing path from P5 to the
       write-back register.
     - make synth SYNTH_TOPS=tg_lane, which fails today. make elab fails on
       the same FIFO too: its read ``ring[head]`` can pass the ninth entry
       for the tool, which the elaboration check refuses. make lint passes
       on the six builds.
   * - 67
     - A seek landing mid-line and in a later block of the current line.
       The decode request of a check-phase SEEK has the next block as lower
       limit, the decoder picks the first block at or after it that reaches
       the target, tg_seek masks the slots below the position only in the
       position's own block, and the prior key at slot 0 of a later block is
       the last key of the block before.
     - Sound
     - None needed.
     - top_lane1_packed_abort (82 check-phase finds in a later block of the
       line), top_block4_packed_triangle_s6 (148) and the ordered run of row
       68 (2,050). A gallop that finds a key, mid-line, runs in the merge
       test over packed relations of row 72 (6 found, 2 mid-line) and in
       top_lane1_packed_seek_cost with row 55 fixed.
   * - 68
     - Splits on a packed driver at a block and at a line boundary. The scan
       rounds the position up to a line boundary inside a line or with a
       load pending, HALF needs two lines and cuts at a line boundary, REST
       marks the donor done only outside a line with no load pending, the
       recipient's PRIOR takes the last key of the line before the start,
       and COPY and CUT carry the same fields as the beats. Every position
       has one owner.
     - Sound
     - None needed.
     - top_block4_packed_corner (16 HALF and 15 REST at a block, 1 REST at a
       line boundary) and top_lane1_packed_seek_cost (811 HALF and 164 REST,
       only through row 55). The merge test over packed relations of row 72
       (27 HALF, 13 REST, unordered). top_lane1_packed_abort (1 REST at a
       block) and a run of top_lane2_split_storm_ordered_s8 with packed
       relations (12 REST at a block, 548 BLOCK, exact order, passed). The
       same storm on lane2 over rmat_s10 with packed relations and row 55
       fixed split packed drivers by HALF 35 times (one at a line boundary)
       and by REST 96 times (15 at a line boundary), read 131 packed PRIORs
       and passed in exact order in 4.2 million cycles. No line of the suite
       does so. Needed: that run, or a shorter ordered tuple test on lane2
       and ctx4 with packed drivers of four lines or more, as a line.
   * - 69
     - A split request reaching a context on its last key, and one reaching
       a packed driver on its last line with blocks left or a load pending.
       The first is refused as for plain lists, the second by the scan's
       stuck depth, and the summary advertises neither by the position.
     - Sound for order (see row 60 for the cost)
     - None needed.
     - Refusals at a stuck depth numbered 74 in top_lane1_packed_abort, 24
       in top_lane1_packed_split_storm_s6 and 1,347 in the run of row 68.
   * - 70
     - A kill while a packed line is in the decoder. The half stays issued
       until P0, so the context is neither quiescent nor a donor, the
       operation runs to its write-back and is dropped there, and the slot's
       quiet flag waits for the context.
     - Sound
     - None needed.
     - top_lane1_packed_abort (56 cycles with a killed context's line in
       the decoder) and top_lane1_packed_split_storm_s6 (17), with
       a_unpack_request and a_unpack_join_p0.
   * - 71
     - The block4 build. The decoder picks the compare block of the
       position, or by target the first compare block at or after the lower
       limit that reaches the target, the step moves through the compare
       blocks of the decoded block, and tg_seek and tg_isect cut the block by
       ``dec.sub``.
     - Sound (see rows 59 and 60 for the cost)
     - None needed.
     - top_block4_packed_triangle_s6 and top_block4_packed_corner passed
       at the reviewed RTL (listed known). The case of row 57 fails on block4
       too.
   * - 72
     - A leaf with a packed atom offered to the merge stream engine.
     - Sound
     - The offer needs both atoms plain.
     - In a run of top_lane1_merge with packed relations no leaf was
       offered, the tuples and counts matched the model, and the test's own
       check that a stream burst was read failed as it must. A merge test over
       packed relations needs that check turned into its opposite.
   * - 73
     - The decode request changing while a line of its context is in the
       decoder or waits for its pair. Only the context's own write-back
       writes it. SPLIT, SEND, CUT and the partial beats keep it, and the
       last FILL or COPY writes it only for the recipient, which has no line
       out.
     - Sound
     - None needed.
     - a_unpack_request in every lane and top-level run.
   * - 74
     - Microarchitecture section 7.5, a compared line that is the list's
       last. The gallop reads the line again and ends the list.
     - Sound, one read more at a list's end
     - None needed.
     - top_block4_packed_triangle_s6 (164 such gallops) and the merge run of
       row 72 (8).
   * - 75
     - Lane datasheet section 17.8, a SEEK that finds a key clears the line
       last key, and the compare of the found block sets it from the pair
       buffer's fields.
     - Sound
     - None needed.
     - No reader exists (row 63).
   * - 76
     - Microarchitecture section 9.5, the summary counts a packed driver
       from its position rounded up to a line, so a context whose only work
       at that depth is a pending load is advertised and then refused by the
       scan. The refusal clears its hint until the depth's next frame write,
       so requests do not loop.
     - Sound
     - None needed.
     - The refusals at a stuck depth of row 69. No count separates those
       of a pending load.
   * - 77
     - Interface Datasheet, sections 4.2 and 6.2, format 1 accepted with E
       below 2^34.
     - Sound
     - None needed.
     - cmd_1, cmd_2, cmd_err_3 and cmd_lane1_4 (every format value, passed
       at the reviewed RTL) and top_lane1_packed_format.

9 Packed lists in the lane, second revision
===========================================

After the review of section 8 the specification and the RTL changed in six
places. The stuck-depth refusal of Microarchitecture section 9.5 now applies
to ordered queries only. A target inside the current line takes one ISECT
of that line, with its block chosen by the lowest open candidate (section
7.5 and Lane datasheet, section 17.2). A gallop from inside a line starts
from the next line's first position, and open candidates above a list's
last line end the entry (section 7.5). A SEEK that finds a key clears the
kept line last key (section 17.8). The summary of section 9.5 rounds the
driver position up to a line and does not see a pending load. A local
operation takes P0 whenever the join passes nothing (section 17.1). One
concrete case per change was worked through the specification and the RTL.
The counts come from top-level runs with an operation counter bound to the
testbench, which is not part of the suite, and a test named below reached
its case in such a run. Rows 78 and 87 are faults and rows 79 to 86 are
cases found sound.

.. list-table::
   :header-rows: 1
   :widths: 4 28 11 30 27

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 78
     - Unordered triangle (a, b, c). At depth 1 the packed driver N(a) sits
       inside its last line with blocks left, so section 9.5 passes the
       depth over and the scan splits depth 2 with HALF or REST. Its driver
       is N(a), which OPEN wrote into the depth 2 frame at the binding of a,
       and the cut sets that iterator's end to the handed start. The donor
       then loads the rest of its depth 1 line, and ENTER at depth 2 for
       each later b resets the position but keeps the cut end, so every c
       of N(a) at or above the handed start is lost for every later b of
       that a. Results are short with status OK and no checker firing,
       which is the loss on the default build. A plain split never goes
       below a depth with work (section 9.2), which is what made a lasting
       cut safe.
     - High, results lost
     - Below a depth that is passed over, take no HALF or REST, in the scan
       and in the summary. SURV and BLOCK there and at the passed-over depth
       only clear mask bits and stay allowed. Section 9.5 must say so, since
       its sentence that the deeper depths split as usual is the fault.
     - The default packed triangle line over rmat_s10 (seed 987), which the
       tests list does not hold yet. Its counts were right in the run
       without tuples. With tuples the unordered listing wrote 60,308 of
       61,074 tuples, none twice. With the fix applied to the scan, the same
       line with tuples wrote all 61,074. The counter took HALF or REST
       below a mid-line packed depth 18, 110 and 115 times in these runs,
       but its condition also takes depths whose driver is done, which are
       harmless, so it overstates the case.
   * - 79
     - Unordered SURV and BLOCK below and at a passed-over packed depth.
       The donor's cut clears only the handed mask bits, so it keeps
       loading the rest of its line and no position is handed twice or
       kept from later bindings.
     - Sound
     - None needed.
     - top_lane1_packed_split_storm_s6, 108 SURV or BLOCK hand-overs below
       a mid-line packed depth (the counter of row 78), passed.
   * - 80
     - A target in a later block of the current line, 16-ID blocks. Line
       {10..25}, {30..45}, {50..65}, {70..85}, candidates {12, 55, 72}. The
       ISECT of block 0 matches 12 and leaves 55 and 72 at or below 85, so
       the position moves to block 1 and the next operation reads the same
       line with the decoder choosing by target 55 with block 1 as the
       lower limit. Block 1 ends at 45, so block 2 is compared, and the
       position moves from the decoded block, not the requested one. The
       skipped block holds only keys below every open candidate, and the
       decoder's order checks cover every block of the line whatever it
       picks. Then 72 takes block 3 the same way. This closes row 62.
     - Sound, one line read per block that holds a target
     - None needed. The row 1 condition in section 7.5 names the kept line
       last key while the RTL compares the last key of the line just
       decoded. They agree because that line is the position's line, and
       the kept key still has no reader (row 63).
     - top_lane1_packed_seek_cost (2 of 4 such ISECTs in a later block)
       and the default packed triangle line over rmat_s10 (3,213 of
       24,749), both passed.
   * - 81
     - The same case in the block4 build. Block 0 = {10..25} in compare
       blocks of four, candidates {11, 20, 55}. After compare block 0 the
       lower limit is block 0, compare block 1. Target 20 passes compare
       block 1 (slot 3 key 17) and takes compare block 2, and target 55
       takes block 2, compare block 1, because the compare block lower
       limit applies only inside the lower block.
     - Sound
     - None needed.
     - top_block4_packed_corner, 23 such ISECTs in a later block and 23 in
       a later compare block of the same block, passed.
   * - 82
     - A gallop from inside a line, with a disorder at the next boundary.
       Line 2 = {32..39}, {40..47}, line 3 starts at 47, and a context
       holds candidates from {32..39} with 200. After block 0 the position
       moves to line 3's first position with last key 47, so the gallop's
       first probe reads line 3 as a line after the position and the
       checker raises LIST_ORDER. This closes row 57.
     - Sound
     - None needed. The shape of row 57 with the driver {35, 200} no
       longer reaches the case on lane1, because a split hands 200 to a
       context that gallops from line 0 and never reads line 3. The model
       still expects LIST_ORDER there (row 58). A test line must keep a
       key of line 2 beside 200 in every context, as the driver {32..39,
       200} does.
     - The driver {32..39, 200} on lane1 in a review copy of the testbench
       ended with LIST_ORDER as the model does, after one gallop from
       inside the line. top_lane1_packed_seek_cost took 4 gallops from
       inside a line and passed.
   * - 83
     - Open candidates above the last key of a list whose last line is
       compared in a block before its last. The open candidates are dropped
       and the entry ends, as at the end of a seek, which is exact because
       every later driver key is above them. The line is not read again,
       which closes the extra read of row 74.
     - Sound
     - None needed.
     - The default packed triangle line over rmat_s10, 295 such compares,
       passed.
   * - 84
     - A SEEK that finds a key in line M, then its stored compare, then a
       split that hands the iterator. The SEEK clears the kept line last
       key and the stored ISECT sets it from the pair buffer's fields. A
       BLOCK hand-over between the two sends the found position with the
       key invalid, and the recipient's ISECT reads line M by position,
       picks the block that holds it and sets the key again. An invalid
       key is always safe, since it only means that the line is not known.
     - Sound
     - None needed. Section 7.5 now states the SEEK exception of section
       17.8, which closes that part of row 65.
     - One split while a stored compare was pending, in the default
       packed triangle line with tuples, which fails for row 78. It was not
       a BLOCK of the searched atom, so the recipient side of this case was
       not reached.
   * - 85
     - A HALF split whose line rounding meets a pending load. The driver
       range is lines L to L + 3 and the LOAD of line L is pending at its
       first position. The scan counts from line L + 1, halves at line L +
       2 and hands lines L + 2 and L + 3, while the summary counts four
       lines from line L, one too many. With one line left, an ordered
       query's request is refused by the scan as row 76 says, and an
       unordered one passes the depth over (row 78).
     - Sound, apart from row 78
     - None needed.
     - top_block4_packed_corner, 3 HALF hand-overs with a load pending,
       passed.
   * - 86
     - A local operation waiting while a decoded line leaves the decoder,
       and one waiting while a packed line enters it. The wait signal
       equals the join's output valid (a decoded line, a held response or
       a response passed through), so the local operation waits in the
       first cycle and takes P0 in the second. This closes row 61.
     - Sound
     - None needed. The wait now depends on the response status and the
       packed flag of its context, which the timing of row 66 must cover.
     - top_block4_packed_corner (124 and 179 cycles),
       top_lane1_packed_split_storm_s6 (4,411 and 2,544), both passed.
   * - 87
     - Lane datasheet, section 17.7, says that tg_step forms the flag of a
       line lying wholly at or after the position at P1. Since the change of
       row 80 it is formed at P2 in tg_step_frames, from the registered
       position and the seek scratch.
     - Low, stale text
     - Say P2 in section 17.7.
     - Read only.

10 Faults shown at the ports
============================

The five faults of rows 88 to 92 were shown at the ports of tg_top by
directed tests, each against a rule of the Interface Datasheet, the
Microarchitecture or a unit datasheet. Each mend changed the specification
first and was then reviewed by working the fault's case and its neighbours
through the changed specification and RTL. Rows 93 to 96 are the review's
results. The review read the RTL and ran five top-level simulations of the
stall case on the pnr build, and no synthesis, so its timing notes are
argued from the worst paths of each unit.

.. list-table::
   :header-rows: 1
   :widths: 4 28 11 30 27

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 88
     - On the pnr build, a grouped unordered listing with a ring of 4
       lines that the host never drains, and an ordered listing started
       after its third line. The output unit raised ``stalled`` for tuple
       form only, so the dispatcher kept handing the grouped query work.
       The ordered query, held at its hand-out bound, freed its contexts
       while its chunks still counted as live, so no context was reserved
       for it, and the grouped query held every context. The ordered
       query wrote one line in over 1,000,000 cycles.
     - High, hang
     - A full ring stalls a query in tuple and grouped form, and count
       form is never stalled by its ring (output unit datasheet, section
       2.4). The reserve of the held-back query, first kept by a flag
       while its last chunks ended, now follows the contexts that each
       slot holds (row 97).
     - top_pnr_ring_starve, top_pnr_ring_starve_grouped,
       top_lane1_ring_starve and top_lane1_ring_starve_grouped, which hung
       before the mend. The checker properties a_ring_stall,
       a_ring_stall_count and a_reserve_kept.
   * - 89
     - A tuple listing whose last line, written at the flush, is answered
       SLVERR ended WRITE_ERROR with err_addr 0, because the flush answer
       reached the command unit a cycle before the error code. With a
       LIMIT below the result and SLVERR on a line holding the L tuples,
       the latched LIMIT won and the query ended LIMIT.
     - Medium, wrong status and address
     - The output unit keeps the address of a query's first failing line
       and returns it in the flush answer, the query stays busy until it
       is kept, and a write error in the flush answer gives WRITE_ERROR
       over a latched LIMIT unless an abort came first (control units
       datasheet, section 3.5, output unit datasheet, sections 2.5 and
       2.6).
     - top_*_write_error_flush and top_*_write_error_limit on the pnr,
       lane1 and default builds, out_seed1's write error phases and cmd_1,
       with the checker properties a_done_write_err and a_write_err_kept.
   * - 90
     - A count query whose leaf the merge stream engine takes, with a read
       error on one list and the lines of the other list answered 600
       cycles late. The completion record was written while 6 to 28 read
       bursts of the query were outstanding, because quiet did not cover
       the bursts of a stream closed at the kill.
     - Medium, record before the query's reads end
     - Each read port counts the counted bursts of each query from request
       to last beat, and tg_mem's registered quiet joins the quiet of the
       other units. The record engine takes a slot only while its quiet is
       high (control units datasheet, sections 3.6 and 6, read port
       datasheet, section 3.4).
     - top_pnr_record_late_reads and top_default_record_late_reads, which
       failed before the mend (the lane1 line passes on either RTL), the
       read port checker's a_quiet_reads and the read port proof.
   * - 91
     - Relation L with line 1 ending in 31 and line 2 beginning with 31,
       and a seek to 37 that reads lines 1 and 2 as one pair. The second
       line was compared with the iterator's last key only, so the query
       ended OK.
     - Medium, a duplicate not reported
     - Row 58. The checker of the pair's second line compares its first
       key with the first line's last key, plain and packed.
     - top_*_pair_dup and top_*_pair_dup_packed on the lane1, block4, pnr
       and default builds, lane_smoke's pair cases, and a_pair_order.
   * - 92
     - One cycle of rst_n low after a completed query, or with four
       queries running. In the first cycle after it, tg_cmd_chk's
       a_prod_step and a_state_step, tg_out_chk's a_grants_spent and, on
       the default build, hold properties of the cache, output unit and
       lane fired, because properties over history compared with values
       from before the reset.
     - Low, false checker failures
     - Every checker property that looks back is disabled while its
       history reaches into reset, by a register that is low in the first
       cycles after reset (Top-Level Verification Plan, section 2.1).
     - top_*_reset_one_idle, top_*_reset_one_busy and
       top_*_reset_one_ordered on the lane1, block4, pnr and default
       builds, and the 19 checker bugs, all still caught.
   * - 93
     - The reserve of row 88 still lapses while the held-back query's own
       output is stalled, while it has live chunks but holds no context
       and is not held back, and for the one or two cycles between its
       last context freeing and the lanes' advertisement falling. A query
       that takes the freed context and then stalls on a ring that is
       never drained could keep it.
     - High, hang, shown as row 97
     - Closed by row 97, where the reserve follows the contexts that each
       slot holds.
     - The tests of rows 97 and 98.
   * - 94
     - The non-adjacent pair of row 91, and a fault in the first line of a
       4-ID pair beyond block probe_a. The lane reports the pair's second
       line, while the reference model reports the line of the first key
       out of order, which may lie in a line that no probe read.
     - Low, two addresses
     - None in the design. The Interface Datasheet, sections 4.6 and
       4.11, gives the line that showed the fault, and the later line of
       a pair whose compare fails, adjacent or not, and the lane datasheet,
       section 11, checks only block probe_a as line A's own check. The
       lane's address is therefore the specified one. The reference model
       now walks a depth that holds a fault in the lane's read order and
       gives the line at which that walk sees it (Top-Level Verification
       Plan, section 1.3).
     - top_*_pair_far, top_*_pair_far_packed and top_*_pair_first on the
       lane1, block4, pnr and default builds, and model_packed's pair
       cases. top_lane1_pair_far and top_block4_pair_first failed
       against the model's former rule.
   * - 95
     - Write error and abort in one cycle on a query past its LIMIT, a
       read error and a write error together, two failing responses of one
       query in consecutive cycles, and a new query in the slot after a
       write error.
     - Sound
     - None needed. The error wins over an abort in the same cycle, the
       first event reaching the error unit wins between a read and a
       write error, one event is raised per query and the kept address is
       cleared at the query's start.
     - Read only.
   * - 96
     - A stream burst placed in the cycle after its close, a slot reused
       while old beats arrive, cache misses and plan reads in flight at a
       kill, and the width of the in-flight counts.
     - Sound
     - None needed. tg_mem's quiet is low from the second cycle after the
       close, the slot frees only on the whole block's quiet, cache misses
       and plan reads are counted or waited for, and nine bits hold 260
       bursts.
     - Read only.

11 Reserve held by context
==========================

Row 97 is a hang shown at the ports of tg_top against the Interface
Datasheet, section 7, which the reserve of row 88 left open (row 93). The
specification was changed first (dispatcher datasheet, section 1.3, lane
datasheet, section 11, Microarchitecture, sections 9.1 and 11) and then
reviewed before the RTL by working the case and its neighbours through it.
The review read the RTL, ran top-level probes of the case and of row 98 on
the pnr and ctx4 builds against the old RTL and against two throwaway
prototypes of the rule, and synthesized one prototype of tg_disp. Rows 98
to 103 are its results, and the rule was changed again after row 98. Row
104 is a failure that the CI run of ``d8131ba`` then showed on the built
RTL.

.. list-table::
   :header-rows: 1
   :widths: 4 28 11 30 27

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 97
     - On the pnr build, an ordered triangle listing B, grouped or tuple,
       with a ring of 4 lines that the host leaves full, and then an
       unordered tuple listing A whose ring is never drained. B held no
       context and one live chunk waiting to be committed, so it kept no
       reserve while its output was stalled, and A took every context but
       the two of the free slots. When B's ring was drained, B needed a
       third free context that never came and wrote nothing for 100,000
       cycles.
     - High, hang
     - The dispatcher keeps one idle context for each slot that holds no
       context, whatever its live chunks and its back-pressure. Each lane
       reports per query a ``holding`` flag in step with its idle count,
       and the dispatcher registers their OR with its item registers.
     - top_pnr_reserve_drain_grouped and top_pnr_reserve_drain_tuple,
       which hung before the mend, and the checker properties a_holding,
       a_reserve_exact and a_reserve_covered, and the dispatcher
       testbench's stalled reserve case.
   * - 98
     - The rule as first written kept the reserve only for a slot with
       root work. Three slots hold queries whose last line waits for ring
       space and hold no context, so a dense listing H takes every context
       and stalls on a ring that is never drained. One held slot is
       drained or aborted, turns free and raises the reserve by one with
       no free context behind it, and a query C started there gets none.
     - High, hang
     - Every slot that holds no context is counted, whatever its state, so
       only a change of ``holding`` or of the item registers moves the
       reserve. A query alone on ctx4 then holds one context and is never
       split, and the ctx4 lines of the split tests that relied on held
       slots needing no reserve now check that no split happens.
     - top_pnr_reserve_free_slot, top_ctx4_reserve_free_slot and
       top_pnr_reserve_free_slot_abort, which hung before the mend.
   * - 99
     - Cycle offsets between a context turning idle, the lane's ``idle``
       and ``holding`` registers, the dispatcher's base and free registers
       and its holding register, and an item dropped at the lane's W1
       check.
     - Sound
     - None needed once ``holding`` is defined by the idle count's own
       terms. A context idle in cycle t raises ``idle`` and lowers
       ``holding`` at t+1, the dispatcher's holding register falls at t+2
       and the free count rises at t+3.
     - a_holding and a_reserve_covered.
   * - 100
     - A slot counted in the reserve while a context is already set aside
       for it: the cycle after a root hand-out, and a split target still
       reserved after the donor has finished.
     - Sound
     - None needed. Each keeps one context more than needed for a bounded
       time, and the dispatcher datasheet, section 1.3, says so.
     - a_reserve_covered allows both. The second decides the check only
       for a split asked on an advertisement still high after the slot's
       last context ended, which takes the context kept for the slot itself
       as its target until the refusal is released. A split asked while the
       slot held a context needs no allowance, because the donor's context
       turns free as the slot enters the reserve. The disp_stale_split
       tests make the stale case in every round and fail on
       a_reserve_covered with the allowance taken out, where the other
       dispatcher tests pass. Its cover point is c_reserve_target, which no
       top-level test is known to reach.
   * - 101
     - Splits, a refused split, a kill during a hand-over, slot reuse with
       a new epoch, the pass flag and a query whose cursor is used up but
       whose chunks are live.
     - Sound
     - None needed. A query with no context has no donor, so a stale
       advertisement brings at worst a refused split, which releases its
       reservation.
     - Read only.
   * - 102
     - The checker's reserve properties compared hand-outs with the
       design's own count, so they could not catch a slot left out of it.
     - Low, weak check
     - An invariant that the free contexts cover the slots holding no
       context, less the allowances of row 100, compared with the free
       count before its register.
     - a_reserve_covered, which fails on copies that leave a free or a
       killed slot out of the reserve.
   * - 103
     - The rule and its timing were stated in four documents, section 11
       of the Microarchitecture spoke of the fewest contexts where section
       9.1 spoke of live chunks, and a held-back query was said never to
       keep an idle context from another.
     - Low, wording
     - The rule is given once, in the dispatcher datasheet, section 1.3,
       and cited elsewhere. Section 11 speaks of live chunks and says that
       a held-back query never takes the hand-out from another.
     - Read only.
   * - 104
     - top_default_ordered_fair, three unordered queries beside an ordered
       dense listing held back by its bound, on the RTL with the reserve of
       row 98, measured 1.19, 1.43 and 1.79 times the cycles beside an
       unordered listing, over the limit of 1.25 of row 37. Probes of the
       dispatcher and the contexts showed the cause. In its first 2,000
       cycles, alone in the block, the listing was split into nearly every
       idle context, its window share filled, and the recipients went to
       WAIT. While the other three ran it held 193 of the 256 contexts on
       average, 191 of them in WAIT and one or two running, and the three
       shared 47, against 59 beside the unordered listing, whose contexts
       turn over. It held a context in every cycle in which they ran, so
       its slot never took a place in the reserve. The RTL before the
       reserve change (``6975ed8``) parked 185 contexts in the same way and
       passed with 0.95, 1.23 and 1.19, but failed on seeds 858 and 859
       (1.54 and 1.77 at worst). The present RTL failed on seeds 858 and
       860 (1.56 and 1.59 at worst) and passed on 859. On all seven runs
       the listing parked 183 to 193 contexts, and the limit was met or
       missed by a few of them.
     - Medium, other queries slowed
     - An ordered query is not eligible for a split request while one of
       its contexts waits for a window credit. Each lane reports a
       per-query ``waiting`` flag, and the dispatcher registers their OR
       and then finds no donor for the query (dispatcher datasheet, section
       1.4, and lane datasheet, section 10.2). Root chunks and the reserve
       rule are unchanged. A throwaway prototype of the rule held the
       listing to 36 to 40 contexts and gave the other three 75 to 95. On
       seeds 857 to 861 it measured at most 0.94 for the 4-walk count and
       0.70 for the 4-clique listing. The sorted triangle listing measured
       0.76 to 0.86 but 1.37 on seed 858, where its last 2,800 cycles ran
       on one or two contexts with no donor while 50 to 68 contexts stood
       idle, so that measure of a 5,600-cycle query also moves with the
       tail of one context. The listing wrote about as many tuples before
       its abort as without the rule (13,046 to 13,321 against 12,640 to
       13,658). Alone, the dense listing took 457,713 cycles against
       441,068 (top_default_ordered_dense, 8.77 against 8.46 times). The
       built RTL measures 0.88, 0.79 and 0.57 on the test's seed, and
       the same figures as the prototype on seeds 858 to 861 (1.37 for
       the sorted triangle listing on seed 858) and for the dense listing
       alone (457,713 cycles).
     - top_default_ordered_fair, which passes on its seed, and its runs on
       seeds 858 to 861. The lane property a_waiting, and a_waiting_donor
       and a_waiting_split of the dispatcher checker (dispatcher
       datasheet, section 3, and row 111). The reserve_drain lines of
       pnr, lane1 and default, the reserve_free_slot lines of pnr and ctx4,
       top_default_ordered_splits, top_default_ordered_held_kill,
       top_default_ordered_credit and top_lane1_ordered_fair passed with
       the prototype and with the built RTL.

12 Split gate on waiting contexts
=================================

Row 104 specified a mend before its RTL was written, under which an ordered
query takes no split request while one of its contexts waits in WAIT for a
window credit (dispatcher datasheet, section 1.4). Before the RTL was written,
the rule, its timing and its neighbours were worked through the specification
and the RTL of the dispatcher, the contexts, the split interface and the
output unit's window grants as they then stood. The review ran the throwaway
prototype of row 104 and three variants of it on top_default_ordered_dense
(seed 840), with a probe that counts the contexts of the ordered query and why
they wait, one variant on top_default_ordered_fair (seed 858), and six
top-level lines of the lane1, ctx4 and block4 builds on the prototype, one of
them also without the rule. It ran no synthesis and no formal proof, and the
pnr and lane2 builds were not run. Rows 105 to 112 are its results. The
specification was changed for rows 107, 108 and 111, and the README for row
110.

.. list-table::
   :header-rows: 1
   :widths: 4 28 11 30 27

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 105
     - The reserve rule beside the gate: a slot that holds no context, a
       kill or abort while contexts wait, a ring that fills while they
       wait, and slot reuse.
     - Sound
     - None needed. A context in WAIT is not idle, and ``waiting`` is
       loaded from the same state register in the same cycle as
       ``holding``, so a query with a waiting context always holds one and
       is never one that the reserve serves. The gate only takes split
       requests away, and every split that still leaves takes a free
       context under the reserve rule. A killed context in WAIT stops once
       quiescent and leaves ``waiting`` with ``holding``, and a kill stops
       the query's split requests by itself. A full ring holds the head,
       so the contexts behind it keep waiting and the query gains no
       contexts by splits, which helps the case of row 97. A slot is
       reused only once the lanes are quiet for it, so no ``waiting`` bit
       outlives its query.
     - Read only. The prototype passed the reserve_drain and
       reserve_free_slot lines listed in row 104.
   * - 106
     - Ordered progress with the gate shut: the head chunk in a context
       that does not wait while others do, a query whose cursor is used up
       and whose remaining work lies in waiting contexts, and a head that
       cannot be split. In the prototype's run of the dense listing alone,
       near its end, one context ran while seven waited and 248 stood idle
       for thousands of cycles.
     - Sound
     - None needed. The head never enters WAIT, because ``window_need`` is
       clear for it, and a context whose chunk becomes the head leaves
       WAIT with the answer to its request within LANES x QUERIES + 4
       cycles. The first root chunk not committed is out or is the
       cursor's next chunk, which the bound admits, so every chunk reaches
       the head and commits. A head that cannot be split runs on one
       context, which costs rate and never progress. A recipient split
       from the head is inserted behind it and, unless the window has
       room, waits like the others.
     - Read only, and top_default_ordered_dense, which completed on the
       prototype.
   * - 107
     - The cycles between WAIT and the gate. The text bounded the split
       requests that still leave by the cycles t to t+2 only. A request
       sent before t is not withdrawn, and its donor lane may wait for a
       donor between operations for a miss's round trip, about 169
       cycles, before it accepts.
     - Low, wording
     - The dispatcher datasheet, section 1.4, now says that at most two
       requests leave in those cycles, that earlier requests are answered
       as usual, and that a query can gain up to LANES + 2 recipients
       after its first context waits, each under the reserve rule.
     - Read only.
   * - 108
     - The text said that a waiting context shows that the window share
       or the horizon holds the query back, and that the query grows only
       until its share is taken. A context that is not the head holds at
       most one window credit, asks only once it waits, and its lane keeps
       one request out per query, so it passes through WAIT for every
       result. In the dense listing alone, without the rule, some context
       of the query waited in 98.8% of its cycles and 151 waited on
       average, of which 7.0 had a request out, 7.9 were refused and the
       rest were queued in their lane. With the prototype it was 97.5% and
       17.5.
     - Low, wording
     - The dispatcher datasheet, sections 1.4 and 1.8, and the
       Microarchitecture, section 9.4, now say that the bit is high in
       nearly every cycle in which contexts send results outside the head,
       whether or not the share is taken, and that the query is split only
       in cycles in which none of its contexts waits.
     - The probe of this review (top_default_ordered_dense, seed 840).
   * - 109
     - The cost, and whether a variant gives the same benefit for less.
       On the dense listing alone (seed 840) the prototype took 457,713
       cycles (8.77 times the unordered run) and held 20.4 contexts on
       average, against 441,068 (8.46) and 155.8 without the rule. A gate
       on the output unit's registered admission flag (reservation at
       WIN_ADMIT) gave 456,393 (8.75) with 27.2 contexts. A gate on
       waiting contexts whose request was refused gave 463,162 (8.88) and
       kept 111.2, so it loses the benefit. The rule with a donor of class
       2 let through gave 683,040 (13.09), and 1.59 for the sorted triangle
       listing of top_default_ordered_fair on seed 858. On lane1 with
       ROOT_AHEAD = 1 (top_lane1_ahead1_ordered_splits, seed 861) the
       4-cycle listing took 610,669 cycles with the prototype against
       581,659 without, and held 7.3 contexts against 16.3.
     - Sound
     - None needed. The cost follows the contexts that the query keeps
       working ahead of its head, not the coarseness of the bit, and no
       variant tried was cheaper with the same benefit. A gate from the
       output unit would need only QUERIES wires but cost the same, and
       letting the head be split costs far more. The README's known
       issues give the ordered dense figure of the built RTL, which is
       that of the prototype.
     - The probes of this review, not committed.
   * - 110
     - top_default_ordered_fair with the prototype met the limit of 1.25
       on seeds 857, 859, 860 and 861 and missed it on seed 858 (1.37 for
       the sorted triangle listing), whose last 2,800 cycles ran on one or
       two contexts with no donor (row 104). That tail belongs to the
       unordered listing's own splits, which the rule does not touch, so
       the listed seed passing does not show that the goal is held.
     - Medium, goal not held with margin
     - README, known issues, item 3, gives the results per seed. The line
       left the known failures on its seed once the RTL was built, with the
       seed 858 miss written down there as a weakness.
     - top_default_ordered_fair, and its runs on seeds 857 to 861 with
       the prototype and with the built RTL.
   * - 111
     - The checks named in row 104. a_waiting did not say whether the
       one cycle in which a context taken as a split donor reads WAIT with
       its SPLIT in flight counts, nor whether a merge block waiting for
       its owner's credit does. The dispatcher's check compared the gate
       with the design's own ``waiting`` register, so a lane left out of
       the OR or a missing entry register could not be caught (row 102),
       and row 104 said that no split leaves while that register is set,
       which is one cycle off, because a split can leave in its first
       cycle. The dispatcher testbench's lane models drive no ``waiting``
       bit.
     - Low, weak check
     - The lane datasheet, section 10.2 and a_waiting, now defines the bit
       by the state register, that cycle included and the merge engine
       excluded. tg_disp_chk also checks at the inputs that no split
       request of a query is handed out two cycles after a cycle in which
       any lane's ``waiting`` bit of it was high (dispatcher datasheet,
       section 3), and row 104 cites it. The lane models of the dispatcher
       testbench now drive ``waiting`` at random for ordered queries, with
       a cover of a split handed out in the cycles between WAIT and the
       gate.
     - a_waiting (tg_lane_chk), a_waiting_donor and a_waiting_split
       (tg_disp_chk), the dispatcher testbench's ordered gate phase and
       its cover c_split_before_gate (Top-Level Verification Plan,
       section 19).
   * - 112
     - The builds. lane1 keeps split work in its lane, ctx4 never splits a
       query alone, and every build but default derives ROOT_AHEAD = 1
       from its window of 64 or 128 words, where a held-back query gains
       contexts by splits alone. The lane1 ahead1 lines therefore run the
       same bound as the plain lane1 lines, on other seeds.
     - Sound
     - None needed. A query starts with its head and no waiting context,
       so its first splits leave as before, and one lane or one context
       changes neither the OR nor the gate. On the prototype
       top_lane1_ordered_splits, top_lane1_ahead1_ordered_splits,
       top_lane1_ahead1_ordered, top_lane1_ahead1_window_kill,
       top_ctx4_ordered_splits (no split, as required) and
       top_block4_grouped_s6 passed.
     - The lines named, and the prototype runs listed in row 104.

13 Cost of the split gate
=========================

Row 109 measured the cost of the split gate of section 12 on one dense
listing. It was measured again on a second listing, the 4-cycles of
distinct vertices of rmat_s6d, at 2 to 8 cycles of read latency on a ring
that never fills, against the RTL before the gate (``b9330f5``) with the
same testbench. Throwaway variants of the rule were then run on both
listings and on top_default_ordered_fair, with testbench probes that count
the contexts of the ordered query and the root chunks it commits. The
variants ran on the default build, and the free-context rule at
3 x CTX_TOTAL / 4 also ran the reserve_drain and reserve_free_slot lines of
the pnr build, which passed. The dispatcher checker's two gate assertions
were switched off for the run without the gate and for the free-context
rules, which break them by design, and kept, qualified by each rule, for
the others. No synthesis or proof was run on any variant. Rows 113 to 115
are the results. The Microarchitecture, section 9.4, and the README were
changed for rows 113 and 115.

.. list-table::
   :header-rows: 1
   :widths: 4 28 11 30 27

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 113
     - The Microarchitecture, section 9.4, gave the gate's cost to the
       ordered query's own rate as a few percent, from rmat_s6 alone
       (457,713 cycles against 441,068, 3.8%). On rmat_s6d the ordered
       run took 676,922 cycles with the gate against 574,033 before it
       (17.9%), 10.76 times the unordered run against 9.12. On seed 840 of
       rmat_s6, a probe in 10,000-cycle windows of the run without the gate
       and of the first variant of row 114 (457,723 cycles, the gate's
       behaviour while root chunks are held back) saw root chunks handed
       out within one window of each other up to root chunk 38, at about
       390,000 cycles, because a large head chunk runs alone either way.
       The difference arose in the last 26 root chunks, which are small, so
       that the head moved every 1,000 to 3,000 cycles, while the query
       held 7 to 20 contexts with the gate against 25 to 180 without it.
       Seeds 841 and 842 and rmat_s6d were not probed, and on seed 842 the
       runs are 121,451 cycles apart, more than the tail of seed 840
       lasts.
     - Medium, figure wrong
     - The Microarchitecture, section 9.4, gives the range of the loss
       measured, says that it moves with the timing of the host and the
       memory, and gives the probe's reading as that of one run. The
       README, section 2 and known issue 3, gives the cost measured on
       both listings over three seeds each.
     - top_default_ordered_dense_s6d, a known failure against the goal of
       twice the unordered cycles, and its runs with the gate and at
       ``b9330f5`` (Top-Level Verification Plan, section 20).
   * - 114
     - Whether a rule gives the ordered query alone its rate without the
       gate and still leaves contexts to a query started later. Gate only
       while the cursor has root chunks left: 457,723 cycles on rmat_s6,
       no gain. Gate while another slot is active or no root chunk was
       committed in the last 4,095 cycles: 381,946 on rmat_s6, but
       top_default_ordered_fair failed on seeds 857 and 858 (1.62 and 1.35
       at worst), because the listing holds about 160 contexts before the
       other queries start. The same with a second commit within 4,095
       cycles: 459,560. Gate while another slot is active or the query
       has CTX_TOTAL / 2 live chunks: 16% of the loss recovered on the
       closed 4-walks of rmat_s6d.
       A waiting query still split while the block keeps IDLE_KEEP free
       contexts: at CTX_TOTAL / 2, 394,473 on rmat_s6 and 528,440 on
       rmat_s6d, and ordered_fair failed on seed 857 (1.67 for the sorted
       triangle listing); at CTX_TOTAL / 4 it failed there with 2.48; at
       3 x CTX_TOTAL / 4, 448,499 and 596,326, and ordered_fair passed on
       seeds 857 to 861 with at most 0.98.
     - Low, rate
     - None adopted. The rate without the gate comes from contexts parked
       ahead of a head that moves fast, which is what the gate prevents,
       and a context is never taken back. The rules that park while the
       query is alone fail the fairness test, and those that bound the
       parking keep part of the loss. No requirement sets a rate for
       ordered mode. The free-context rule at 3 x CTX_TOTAL / 4 kept 45%
       and 22% of the loss on the two listings and held the fairness
       limit on every seed tried. The README, known issue 3, lists it as
       the nearest rule, not built. It would need runs over several seeds
       of both listings and changes to the dispatcher checker and
       datasheet.
     - The probes of this review, not committed.
   * - 115
     - Single seeds. With the RTL and the seed unchanged, a testbench
       change that only shifted the random draws moved the ordered dense
       run from 441,068 to 448,843 cycles (rmat_s6, no gate), from
       574,033 to 582,822 (rmat_s6d, no gate) and from 528,440 to 600,532
       (rmat_s6d, the free-context rule at CTX_TOTAL / 2), and turned
       ordered_fair on seed 857 with that rule from a failure into a pass.
       ordered_fair also starts the three other queries at one time, 2,000
       cycles after the ordered listing, so a rule that parks contexts
       only later while the query is alone would pass it. The variants of
       row 109, 456,393 to 463,162 cycles, differ by less than the gated
       run's spread of 2.6% over seeds, and the choice of ROOT_AHEAD in
       the Microarchitecture, section 3, rests on one seed too.
     - Low, weak check
     - The README, known issue 3, gives the gate's cost over three seeds
       of both listings, and lists the single start time of ordered_fair
       and the single-seed comparisons of row 109 and of ROOT_AHEAD as
       weaknesses.
     - The seed runs of the Top-Level Verification Plan, section 20.

============================================
Tanager-WCOJ dispatcher and output datasheet
============================================

1 Dispatcher design
===================

tg_disp keeps one root cursor per query slot and hands out root chunks to the
lanes, one work item per cycle at most. Once a query's root range is used up,
the same hand-out step sends split requests instead, each asking a busy lane
to give part of a context's work to an idle context of another lane, and the
dispatcher routes the donor's hand-over beats to that lane. Each lane has one
item register, and an item stays in it until the lane takes it with
``item_ready``. Inputs from other units (the slot controls, the lanes' idle
counts, holding flags, split advertisements and waiting flags, split replies,
``out_stalled``, ``root_base``, finish notices and group slot returns) are
registered on entry, so a slot start, end or kill acts one cycle after it is
raised.

The dispatcher is built from the modules listed below.

================= ============================================================
Module            Contents
================= ============================================================
tg_disp           Live counts, query choice, split requests and targets,
                  item registers, drain and quiet
tg_disp_cursor    Root cursor of one query slot
tg_disp_free      Reserved and free contexts, reserve rule, lane choice and
                  donor rank
tg_disp_split     Split request records, releases and donor choice
tg_disp_pool      Split chunk identifiers and group slots of one query
tg_disp_handover  Split item and hand-over beats into one target lane
================= ============================================================

1.1 Root cursor and chunk size
------------------------------

When a slot turns active, or its epoch changes while active, the cursor loads
the clipped root range ``[root_lo, root_hi)`` of the plan (33-bit bounds). A
range with ``root_hi <= root_lo`` is empty. The chunk size is a power of two
found with a leading-one detect, so no divide is used. With ``m`` the index of
the leading one of the range size and ``S = clog2(4 * CTX_TOTAL)``, the chunk
holds ``2^(m-S)`` keys when ``m > S`` and one key otherwise. A range therefore
gives between ``2^S`` and ``2^(S+1)`` chunks, which is four to eight per
context of the whole block, unless it is smaller than that. The last chunk is
cut at ``root_hi``.

Setting up a cursor takes five cycles (the range size in two halves, leading
one, step and mask, chunk count), after which chunks leave in root-key order.
The range size is formed in halves split at bit 17, because a ripple over 33
bits does not fit in the cycle. The chunk end adds the power-of-two step by
flipping the bits of the key from the step up to the first zero above it,
each carry a prefix AND over the key and the mask, so no ripple chain is
built. Chunk identifiers count from zero per query in the same order. Each root chunk is announced on
``finish.append`` (query, chunk) in the cycle in which it enters an item
register. The values of S per build are listed below.

======= ========= ===
Build   CTX_TOTAL S
======= ========= ===
default 256       10
pnr     16        6
lane1   32        7
lane2   64        8
ctx4    4         4
block4  32        7
======= ========= ===

1.2 Hand-out
------------

In each cycle the dispatcher picks one query and one lane. A query is
eligible for a root chunk when it is active, its cursor is set up and not used
up, it has not been killed, its registered ``out_stalled`` bit is low, the
reserve rule of section 1.3 allows it, and, for an ordered query, its next
chunk lies inside the hand-out bound of section 1.8. A query whose cursor is
used up, or an ordered query held back by that bound, is eligible for a split
request under the further conditions of section 1.4. Of
the eligible queries, the one with the fewest live chunks wins, whichever kind
of work it asks for, and the lower slot wins a tie. The live counts are
compared pairwise in registers, so the order used in a cycle is one cycle old.

A lane is eligible when its item register is empty, it is not taking a
hand-over, it has at least one free context, which is an idle context that is
not reserved for a split, and in the last cycle it neither took an item nor
became the target of a split request. Of the eligible lanes, the one with the
most free contexts wins, by a tree of compares, and the lower lane wins a tie.
A root chunk is written into that lane's item register. A split request names
the donor's lane as its target when that lane has a free context beyond the
one that a root item waiting in its item register will take, in the last
cycle it neither took an item nor became the target of a split request, and
no open lane has every context free (a registered flag, a cycle behind the
counts). An empty lane therefore takes the work of a single hub key before
splits start to stay within one lane, so one key is never held to one lane's
step pipeline while other lanes idle. A split within a lane uses neither the register nor the hand-over path, but
the root item in the register takes one of the lane's idle contexts, and a
split item there already holds a reservation. Only one item or request is
handed out per cycle, so a root item written into the register in one cycle
is seen there in the next. Otherwise the request names the lane that the
tree picked. The donor lane therefore finds an idle context at ``reg_ack``,
and the lane asserts that it does. A split request in the donor's lane needs
no lane from the tree, so it can be handed out in a cycle in which no lane
is eligible for a root chunk.

A lane must count the context that takes an item as busy from the cycle after
the handshake. The dispatcher keeps each lane's free contexts as a registered
base (idle count less reserved contexts, with releases added back) and
applies the events of the last cycle after the register. The reserve rule
uses the corrected count. The lane choice skips a lane with such an event
for one cycle instead, so that it compares registered values only. A lane
that reports later only receives an item that waits in its register for a
context.

The back-pressure rule follows from the registered input: ``out_stalled``
high in cycle t stops any new item or split request of that query from
appearing from cycle t+2 on.

1.3 Reserve rule
----------------

The dispatcher keeps one idle context in the block for each query slot that
holds no context, whatever the slot's state: free, active, killed, with or
without root work, live chunks or back-pressure. A query may take a context,
for a root chunk or as a split target, only if the free contexts left
afterwards still cover every such slot other than itself. Free contexts are
the sum of the lanes' idle counts less the contexts reserved for splits, less
the root items waiting in item registers and less the items taken in the last
cycle.

A slot holds a context while a lane's ``holding`` bit for it is high or an
item of it waits in an item register. The dispatcher registers the OR of
these per query, and the reserve is the number of slots whose register is
low. A lane loads ``holding`` in the same cycle and from the same state as
``idle`` (Lane datasheet, section 11). The free count follows ``idle``
through two registers, so a slot whose last context turns idle is counted in
the reserve one cycle before that context counts as free. Only a change of ``holding``
or of the item registers moves the reserve, never a slot's start, kill or
end, so the free contexts always cover it.

For a short time a slot can be counted in the reserve while a context is
already set aside for it: in the cycle after a root hand-out, while the item
is counted and the register is still low, and while a slot whose donor has
finished still has its split target reserved, until the target takes the
split item or the refusal is released. Both keep one context more than the
rule needs and never one less. In the second case the free contexts alone
fall one short of the reserve only when the split was asked on an
advertisement still high after the slot's last context ended (lane
datasheet, section 12), because the split then took the context kept for
the slot itself as its target.

A query alone in the block therefore holds at most CTX_TOTAL - 3 contexts,
and a query whose ring is never drained can never hold the last context, so
a query started later, or one that gave up its last context while its
chunks still count as live (an ordered query held back by the bound of
section 1.8, or a query whose ring was full), always gets one and
completes. In the ctx4 build a query alone holds a single context and is
never split.

1.4 Split requests
------------------

Every lane advertises per query a registered ``splittable`` bit,
``work_left``, the log2 of the work its best donor context could give, and
``donor_class``, that context's two-bit class: 2 when it holds the head chunk, 1
when it holds a chunk that the lane knows to be admitted, 0 otherwise (Lane
datasheet, section 10.2). For each query the dispatcher picks, in a
registered stage, the lane with the largest pair of ``donor_class`` and
``work_left``, ``donor_class`` first, among those that advertise the
query, hold no request of the dispatcher and show ``work_left`` of at least
1, and the lower lane wins a tie. A lane that can take the split within
itself (section 1.2) is ranked with its ``work_left`` raised by 2,
saturated, because its hand-over needs no beats. The rank is a register
stage of its own in front of the choice. ``donor_class`` is zero for an unordered
query, so the choice among its lanes is as before.

Every lane also advertises per query a registered ``waiting`` bit, which is
high while a context of the query waits in WAIT for a window credit (Lane
datasheet, section 10.2). The dispatcher registers the OR of these bits per
query on entry, and the donor choice finds no donor for a query whose
register is set. A context of an ordered query that is not the head waits
in WAIT for each of its results, because it holds at most one window credit
and asks for the next only when it needs it, and the lane keeps one request
outstanding per query. The bit is therefore high in nearly every cycle in
which more than a few contexts of the query send results outside the head,
whether or not the query's window share is taken, and the query is split
only in cycles in which none of its contexts waits. A recipient split from
the query while its contexts wait could send no result before them, and it
would hold its context until the head moves, which may take tens of
thousands of cycles. Contexts are never taken back, so a query that
collected them while it was alone would keep them from every query started
later. Only an ordered query can have a waiting context, so the choice for
an unordered or count query is as before.

A query is eligible for a split request when its cursor is used up or it is
held back (section 1.8), it has at least one live chunk, it has no pass
flag set while another query is eligible, it has a donor that is still free
of requests, the query's spare chunk identifier is ready, a group slot is
free in grouped form, and the rules for root chunks (active, not killed,
not stalled, reserve rule) also hold. No split request is sent in the cycle
after another, so the root chunks of other queries keep at least every
second cycle.

The ``waiting`` bits stop split requests only. They never stop a root chunk
and take no part in the reserve rule of section 1.3. A query that holds no
context has no waiting context, so they never hold back a query that the
reserve serves. Nor does a waiting query need a split to progress. Its head
chunk runs on head credits, or it is the cursor's next root chunk, which
the bound always admits (section 1.8), and each commit of the head frees
window space for the contexts that wait. A context that enters WAIT in
cycle t raises the lane's bit at t+1 and the dispatcher's register at t+2,
and the query shows no donor from t+3, so split requests of the query can
still leave up to t+2, at most two of them because no split request follows
another. Requests sent earlier are not withdrawn. A donor lane may still be
waiting for a donor between operations, and it accepts or refuses as usual,
so after its first context waits a query can still gain up to LANES + 2
recipients. Each of those takes a free context under the reserve rule as
any split does, which keeps the reserve whole. The gate acts on the
donor choice's register rather than on the query choice, so the query
choice gains no term.

When the request is sent, in the cycle of the hand-out decision, the target
lane's reserved count rises by one, the spare identifier becomes the new
chunk, the chunk counts as live, and in grouped form the lowest free group
slot of the query is taken. Each lane has one request record, which holds
the request (query, epoch, new chunk, group valid and group, target) from the
decision until the reply and any release have been dealt with, so a lane
never holds two requests of the dispatcher. The record drives ``req_valid``
until ``req_ready``. A request whose query is killed before the lane takes it
is withdrawn and released as a refusal.

The donor answers with one reply on ``rep``. The outcomes and what each
releases are listed below.

=============================== ================================================
Reply                           Released by the dispatcher
=============================== ================================================
Refused (``accepted`` = 0)      Reserved context, live chunk, chunk identifier
                                and group slot
Accepted, ``group_used`` = 0    Group slot, in grouped form
Accepted, ``group_used`` = 1    Nothing. The slot returns on ``finish.group_free``
Accepted, target is the donor   The reserved context as well, which the lane
                                has taken for the recipient. It is returned
                                one cycle after the reply is registered, not
                                through the release stage
Withdrawn at a kill             As a refusal
=============================== ================================================

Records that must release something are served one per cycle, round robin,
through a register stage. A release whose epoch is no longer the slot's
current one returns only the reserved context.

1.5 Chunk identifiers and group slots
-------------------------------------

Split chunks take identifiers with bit 15 set, from a pool of CTX_TOTAL per
query, so they never equal a root chunk's identifier, which stays below
``2^(S+1)``. The pool is a bitmap of identifiers in use. A spare identifier
is found ahead of need in three registered steps (a row of 16 with a free
bit, that row's free bits, the lowest of them) and is marked in use when it
becomes the spare. An identifier returns to the pool with the finish notice
of its chunk or with the release of a refused request. A query therefore
never has two live chunks with one identifier, and an identifier is reused
only after its chunk's finish notice. When the pool is empty, the query
waits for a finish before it asks for another split.

Each query has GROUP_SLOTS = 8 group slots, taken lowest first in grouped
form and returned by the release stage or by ``finish.group_free``. A slot
start clears both the identifier pool and the group slots of the query.

1.6 Hand-over
-------------

A donor that has accepted sends its hand-over as beats on ``split.beat``, and
each beat names its target lane. Each target lane takes one hand-over at a
time, choosing round robin among the donors whose beats name it. The
hand-over then claims the target's item register, so no root item is written
there until the hand-over ends, and a root item already in the register goes
first. The split item (``split`` = 1, query, epoch, new chunk, group valid and
group, with a zero range) is written into the register next. Once the lane
has taken it, the beats are passed from the donor to the lane's
``beat_valid``, ``beat_last`` and ``beat_data`` through a two-entry skid
buffer, one beat per cycle, and the hand-over ends with the lane's handshake
of the last beat. The target's reserved count falls by one when the lane
takes the split item. A split whose target is the donor's own lane sends no
beats and no split item, and its target's reserved count falls by one with
the accepted reply.

1.7 Live chunks, drain and kill
-------------------------------

The live count of a query rises by one at each root chunk and split request
and falls by one for each finish notice (one per cycle at most), for each
item dropped from an item register or discarded before it is written, and for
each released refusal. A finish that finds the count at zero is ignored and
flagged by the checker. ``drained[q]`` is high while the slot is active, its
cursor is used up, its live count is zero and no request record, release or
hand-over of the query is open, so an empty range drains within eight cycles
of the slot turning active. Items dropped at a kill leave the count one cycle
after the drop.

``ctl.kill[q]`` stops the query's hand-out and split requests from the next
cycle and empties its cursor. An item of the query that waits in an item
register and is not taken in the cycle after the kill is withdrawn and
counted as finished. This holds for split items too. The target's reserved
context is then returned, and the donor's beats for it are taken and
dropped. A hand-over whose query is killed before its split item is written
drops the item and its beats in the same way. A hand-over whose item the lane
has already taken is completed, and the lane drops it. ``quiet[q]`` is high
while no item register holds work of the query and no request record,
release or hand-over of it is open. Each item and request carries the slot's
epoch at hand-out.

1.8 Ordered hand-out bound
--------------------------

The bound of the Microarchitecture, section 9.4, applies to a query whose
plan record has ``ordered`` set. tg_cmd clears that bit in count form, so a
count query with the ordered flag is never held back, as tg_out never runs
it ordered. The inputs of the bound are listed below.

=============== ========================= =========================================
Input           Width                     Meaning
=============== ========================= =========================================
``root_base``   QUERIES x CHUNK_W, tg_out Root chunks of the query whose finish has
                                          been committed, which is the identifier
                                          of the first root chunk not committed
``donor_class`` QUERIES x 2 per lane, on  Class of the lane's best donor context
                ``tg_split_if``           of the query: 2 head chunk, 1 a chunk
                                          known to be admitted, 0 other
=============== ========================= =========================================

``root_base`` is registered on entry. Per query the dispatcher then keeps the
limit, ``root_base`` + ROOT_AHEAD while the cursor runs and ROOT_AHEAD before
it does, in a register, and from the limit and the cursor's next chunk two
registered flags, room for one more root chunk and room for two. In the
cycle after a root chunk of the query is handed out the flag for two is
used, and otherwise the flag for one, so the decision reads a register
through one select and a hand-out never passes the bound by reading a limit
that is a cycle old. The limit follows ``root_base`` by two cycles, and
``root_base`` rises by at most one per commit, so a late limit only holds
the query back longer. Before the cursor runs, the limit ignores
``root_base``, so the count of a slot's previous query is never used.

A query is held back while it is ordered, its cursor runs with root chunks
left, and the flag in use shows no room. The query then takes split
requests as a used-up query does (section 1.4), and the hand-out picks the
split side for it. A split is therefore requested only while none of the
query's contexts waits for a window credit, and the query gains contexts
by splits only in cycles in which none of them waits. Its pass flag is set when
the release stage returns a refused split request of the query, and is
cleared when an item or a split request goes to another query and at the
slot's start. A second register
per query, the block, is written at the same edge from the flag's next
value and from whether another query without a pass flag is eligible in
that cycle, and it keeps the query out of the split side of the choice. The
block is therefore set in the first cycle in which the flag is, and the
query choice gains one AND term and no new compare.

The donor choice of section 1.4 compares the pair of ``donor_class`` and the rank
in its tree. The choice stays one registered stage, with the near bit of
the winner kept beside it. The rules that verification needs are listed
below.

================================= ==============================================
Case                              Rule
================================= ==============================================
Root hand-out of an ordered query Only while the chunk identifier is below the
                                  registered ``root_base`` + ROOT_AHEAD
Nothing of the query out          The cursor's next chunk is inside the bound
                                  from the fifth cycle after the last commit
                                  leaves tg_out's intake
Held back, donor lanes            The split request goes to a lane of the
                                  highest ``donor_class`` among the lanes that
                                  advertise the query with work
Held back, no donor               Not eligible, and the choice goes to the
                                  other queries by the fewest-live-chunks rule
A context of the query in WAIT    No donor, so no split request of the
                                  query, held back or used up, from the
                                  second cycle after one in which any lane's
                                  ``waiting`` bit of it is high until the
                                  second cycle after the last such cycle.
                                  Root chunks inside the bound still leave
Refused split of an ordered query No split of that query from the cycle after
                                  the release while another query without a
                                  pass flag was eligible in the cycle before,
                                  until an item or request goes to another
                                  query
Kill while held back              The cursor is emptied, so no root chunk and
                                  no split request follows, as for any kill
Unordered or count form           Never held back, and every lane advertises
                                  ``donor_class`` clear for the query
================================= ==============================================

2 Output unit design
====================

tg_out takes result entries from every lane, packs tuples and group records
into 64-byte lines, writes them to the query's output ring through the write
master, keeps the count of count-form queries, registers split chunks, keeps
the chunk order of ordered queries and holds their out-of-order entries in a
reorder window, sums shared group counts, cuts a limited query at its limit,
forwards chunk finishes to the dispatcher, and writes completion records for
tg_cmd. Its modules are listed below.

============== ==============================================================
Module         Contents
============== ==============================================================
tg_out         Plan copy, slot controls, packer slots, unit wiring
tg_out_pack    Packer choice, packer steps and the move of their words
tg_out_intake  Lane acceptance, intake RAM, credits, arbiter, rank, compaction
tg_out_order   Chunk order list, head chunk, horizon, root run bound
tg_out_window  Reorder window words, chunk lists, drain, kill walk
tg_out_grant   Window requests, answers and reservations
tg_out_group   Split registration, group slots, LIMIT cut
tg_out_room    Ring room and tuple phase per query
tg_out_words   Word moves of a packer step and the partial lines
tg_out_status  Finish notices, counts, flush answers, quiet and status
tg_out_count   Count-form totals in 16-bit limbs
tg_out_tally   Line and tuple counters in 16-bit limbs
tg_out_write   Line register, write queue, AXI write channels, responses
tg_out_pkg     Packer entry type, node and window sizes, the word table
============== ==============================================================

Its datapath is listed below in order.

================ ===========================================================
Stage            Job
================ ===========================================================
Acceptance       One lane a cycle, chosen by a one-hot ready register
Intake           RESULT_CREDITS words of one RAM per lane and query, and
                 window entries into the reorder window
Arbiter          Round robin over every intake head and every query's
                 window drain, one entry per cycle
Intake read      The granted head, read and popped a cycle after its grant
Rank             Position of each set mask bit, tuple and word counts
Compact          Keys of set mask bits moved to the front, in key order
Group and LIMIT  Group slot sums, group records, the cut at the limit
Packer slots     One FIFO of five compacted entries per query
Packer choice    Round robin over queries that can make progress
Packer           One step of one query: a line, a finish, a drop or a flush
Packer words     The words of that step, into the partial line or a line
Write queue      Four lines or records, then AW and W together
Responses        Per-query response count, OUT_PROD, tuples written, errors
================ ===========================================================

2.1 Intake and credits
----------------------

Every lane and query owns RESULT_CREDITS words of one intake RAM
(``tg_ram_1r1w``, LANES x QUERIES x RESULT_CREDITS words of one result
entry). The RAM takes one entry per cycle, which is the rate at which the
arbiter takes them out, so ``ready`` is a one-hot register over the lanes,
and the accepted entry is registered once before it is written.
It moves to a lane that holds a valid entry and is not being accepted, and
it stays where it is while no other lane waits, so a lone lane sends every
cycle. An entry always finds its word free because of the lane's credits,
and an entry sent without a credit is lost and flagged by the checker. Only
the kind and epoch of every word stay in flops, for the drop decision. The
arbiter grants one head per cycle, and the granted head is popped and its
word read in the next cycle, so the entry leaves the RAM two cycles after
its grant. A word is never read in the cycle in which it is written. A FIFO is not granted in
the cycle in which it is popped, so one lane and query gives at most one
entry every second cycle, while the arbiter as a whole still takes one entry
per cycle. A query's window drain is exempt, because it presents its entry
from a register (section 2.7). Heads of a killed or inactive query, heads with an old epoch,
count entries, blocks outside tuple form and group reports outside grouped
form are dropped there. The drop flag of every queue head is registered,
worked out from the head that the queue will show next and from the query
state of the cycle before, so a kill can reach the arbiter one cycle late.
Such an entry takes a packer slot and is dropped by the packer. The grant is
one-hot, and the granted drop flag is an AND-OR of the flags. The arbiter takes a head to the packer only while its
query holds fewer than five packer slots, counting the entries still in the
rank, compact and group stages. Every entry that leaves the intake returns
one credit to its lane in the cycle after its pop, whether it is packed,
counted or dropped. The credit channel carries head credits only.
Window credits are answers to window requests (section 2.7). A query whose packer stalls therefore holds at most its
own intake words, and the other queries keep moving.

A RES_SPLIT entry is accepted like any other but takes no credit and no
word. tg_out_group checks it against its query as it is taken and pulses
``reg_ack`` to the lane two cycles later, whatever the state of its query,
so the lane sees its acknowledges in the order of its registrations.

2.2 Group slots and LIMIT
-------------------------

Each query has GROUP_SLOTS group slots, each with a busy flag, a sharer
count and a 64-bit sum. A registration with ``group_valid`` of a running
query of the current epoch adds one sharer to the slot it names, or two if
the slot was idle (donor and recipient). Several lanes can register into one
slot in the same cycle. A RES_GROUP entry with ``group_valid`` removes one
sharer and adds its count. The entry that leaves no sharer becomes the key's
record if the sum is non-zero, idles the slot and pulses
``finish.group_free`` (query, group). A RES_GROUP entry without
``group_valid`` becomes a record if its count is non-zero. Any other group
entry goes on as a count entry, which the packer drops, so the packer slot
taken at the arbiter is returned in the usual way. A record is a one-tuple
block of four words (key, zero, count low, count high), and the packer
treats a grouped-form query as having four variables.

The stage takes four cycles. The first counts sharers and makes every
decision. A shared report's count is added to its slot in 16-bit limbs, one
limb a cycle from the lowest with the carry of the limb below, and the
fourth cycle reads a finished slot's sum into the record and clears the
slot, after which ``group_free`` is pulsed. Registrations are counted per
slot in a register stage of their own, and every slot works out its sharer
count and its limbs in parallel, so the report's slot select comes after the
arithmetic. The four stages lengthen the loop from an arbiter grant to the
packer's pop, so a query has five packer slots rather than four, which keeps
its packer fed at the same rate.

A kill returns the query's group slots at once, because the sharers that
have not reported will never do so. From the cycle after ``ctl.kill[q]`` the
stage pulses ``finish.group_free`` for every busy slot of the query, one a
cycle in the cycles that carry no ordinary return, and idles each slot as it
goes. A report that reaches the stage after the kill is not counted. A
registration is counted a cycle after its ``reg_ack``, when the donor lane
has read the kill it answers by, and not at all once its query is killed,
because that donor refuses and the dispatcher returns the slot. So every slot
the dispatcher gave out is returned exactly once. A slot start still clears
every slot of the query.

In tuple form with a non-zero limit, the stage holds the number of tuples
still allowed and a flag that fewer than the first power of two above twice
BLOCK_IDS are left (64 in the default build). The flag is taken from the
count a cycle late, which is safe because the count falls by at most one
block a cycle. The block in which the allowed number runs out is cut to it,
the query's ``limit_hit`` flag is set and a LIMIT event is queued. Later
blocks go on as count entries. The event leaves on the error port in a cycle
without a write error event. After the kill that follows, the packer still
writes every block up to the cut, so the packer treats the query as stopped
only for its finish entries, until a host abort or a write error of the query
stops it as any kill does. The flush answer carries ``limit_hit``.

2.3 Packer
----------

A query's tuples form one stream of 32-bit words, nvars words a tuple, and
tuple i of a block is ``(prefix[0..nvars-2], keys[i])`` for the i-th set mask
bit in key order. The packer keeps, per query, the partial line (up to 15
words) and its fill. A step fills the rest of the line from the block at the
head of the query's packer slot, so one line leaves per cycle once a block
covers it. A block that ends before the line is full leaves its words in the
partial line, and the next block of the query continues it. A block longer
than a line takes several steps and keeps its place (tuple, word within the
tuple, words left) between them. Word positions inside a tuple come from a
constant table indexed by tuple size and offset. A step decides the source of
every word, and the words are moved in the next cycle, which writes the
partial line in time for the next step of the same query.

A step of a block is taken only while the ring has room and the write queue
has a free slot, and the packer choice skips a query that cannot step, so a
full ring stops only that query. A finish entry is forwarded on the finish
channel when it reaches the packer, which is after every earlier entry of
that lane and query. In count form its count is added to the query's total in
two registered 32-bit halves.

2.4 Ring space
--------------

Line j of a query is written at ``out_base + 64*(j mod 2^out_log2)`` only
while ``j - OUT_CONS < 2^out_log2``. The room is computed from the lines
packed and the registered OUT_CONS through four registered stages, each a
16-bit half of one of the two subtracts, saturated at seven lines, and the
lines packed in the last four cycles are taken off again. A stale OUT_CONS
can only hide room. At a query start the lines packed restart at zero, the
room reads zero for four cycles, and the ring is treated as full until
OUT_CONS reads zero.

Line j ends inside a tuple when 16(j+1) is not a multiple of nvars, which a
per-query phase register tracks (16 mod nvars words carry over per line).
Such a line is sent only while the ring has room for line j+1 as well, so
the line that completes the cut tuple always finds room, even after a kill.
A ring of one line cannot hold both, and there the line is sent with room
for itself alone. ``stalled[q]`` is high while a query in tuple or grouped
form has no room for its next line, and while an ordered query's run of root
chunks has reached its bound (section 2.7). A grouped line holds four whole
records, so it never needs room for a second line. A count-form query writes
no line and is never stalled by its ring. ``stalled[q]`` follows the room one
cycle later, so it rises at most six cycles after the ring fills.

2.5 Write port
--------------

Lines and completion records share a four-entry write queue. A slot is
reserved when the packer emits a line, two cycles before the line enters the
queue, and a record is accepted only in a cycle in which no line enters the
queue and two slots are free. The head of the
queue drives AW and W together, and it leaves once both have been accepted.
Every burst is one beat. The AXI IDs and strobes are listed below.

=============== ===== ===========================================================
Write           AWID  WSTRB
=============== ===== ===========================================================
Output line     slot  All ones
Last line       slot  The bytes of complete tuples (4 x fill)
Record          4     All ones
=============== ===== ===========================================================

AWVALID, WVALID and BREADY are gated with ``rst_n``, so they are low from
the first cycle of reset, before any flop has taken its reset value. BREADY
is high outside reset. Responses of one ID return in order, so the
n-th response of a query belongs to its n-th line. Each OKAY response before
the query's first error advances OUT_PROD and adds the tuples that end in the
line, found from the tuple size and the word phase carried from the last line.
OUT_PROD shows the response four cycles after its handshake.

The line address is added in two registered halves. The low 24 bits of
``out_base`` and of the ring offset are added into the line register, and
the upper 24 bits take that carry as the entry is written into the write
queue, so no stage holds more than a 25-bit add. The address of a write
error event is added the same way over its first two stages.

The lines packed, the response line, the lines written and the 64-bit tuples
written of each query are counted in 16-bit limbs (tg_out_tally). The low
limb adds the step, and every upper limb adds a carry formed from registered
flags (the limb below is all ones, and for the low limb the bits above the
step width are all ones) and the carry out of the step's own bits, so all
limbs change in the same cycle. Each count therefore holds exactly the value
that a single adder would give in every cycle, and the ring room, OUT_PROD,
COUNT, the done answer and the completion record never see a count whose
upper limbs lag its lower ones.

The first error response of a query sets its write error flag and raises an
error event with ST_WRITE_ERROR and the line's address, four cycles after the
handshake. Later error responses of the query raise no event. The address is
also kept per query from the cycle after the event, and the query does not
count as idle while its event is in the three stages or on the port, so the
done answer always carries that address. A record's response is returned on
``rec_done_valid`` with ``rec_done_err`` set for SLVERR or DECERR.

2.6 Flush, kill and status
--------------------------

A flush request is taken at once. The flush step runs when nothing of the
query is left in the intake, the packer slots or the compaction and group
stages. It writes the partial line, if any, with the strobes of section 2.5,
and the done answer follows once every write of the query has its response. The
answer carries the tuples written (tuple form), the records written (grouped
form) or the total (count form), the write error flag with the address of the
first failing line, ``limit_hit`` and ``aborted``.

After ``ctl.kill[q]`` the arbiter drops the query's intake entries, with
their credits, and the packer drops its slot entries, except those of a query
that has reached its limit (section 2.2). A block in the middle
of its steps whose last line ended inside a tuple first moves the rest of
that tuple into the partial line, and only the remainder is dropped. A flush
of a killed query writes its partial line only if the ring has room and
drops it otherwise, so it never waits for the host. A partial line that
completes a cut tuple always has room by the rule of section 2.4, so the
lines written hold whole tuples only, and the last one carries strobes up to
a tuple boundary. The done count is the number of tuples that lie wholly in
lines written without error.

In a ring of one line, with nvars of 3, 5 or 6, a kill that meets a full ring
can leave the last line ending inside a tuple. That tuple is not counted,
but its first words are in the ring under full strobes. The interface
datasheet's rule for aborts with a full ring cannot be met there without
waiting for the host.

``quiet[q]`` is high while nothing of the query is in the intake, the packer
slots, the compaction and group stages, the write queue or awaiting a
response, and no count add is in flight. The partial line is not counted, because the flush
that follows writes it. COUNT and OUT_PROD are registered and restart at zero
when the slot starts a query.

A host abort of a query that has reached its limit stops its output as any
kill does, from the cycle after the abort. Its flush answer then carries
``aborted``, and tg_cmd reports ABORTED instead of LIMIT. A write error of
such a query stops its output in the same way, and the answer then carries
the write error flag, so tg_cmd reports WRITE_ERROR. When both occur,
``aborted`` is set only if the abort reached tg_out in an earlier cycle than
the error response set the write error flag, and an abort and an error seen
in the same cycle leave it clear. The register unit
passes an abort only while the slot runs or drains, so an abort from FLUSH on
has no effect. A query that leaves DRAIN has every line but its partial last
one answered, and that line had ring room when its first words went in
(section 2.3), so its flush never waits for the host. A query that goes to
FLUSH straight from RUN, because the dispatcher reported it drained before
the kill, can still wait there for ring room.

2.7 Ordered mode
----------------

The order list and the window keep to the rules of Microarchitecture,
section 10.3. An ordinary entry of an ordered query always belongs to the
head chunk and goes to the intake queues. An entry with ``window`` set goes
from the acceptance register to the window, and a registration goes to the
order list, in the cycle in which an ordinary entry is written to the intake
RAM.

The order list (tg_out_order) keeps one next pointer per chunk node in one
``tg_ram_1r1w`` of QUERIES x 2 x ROOT_NODES words, with the node index of
section 10.3 of the microarchitecture. A root node that no split follows
points implicitly at the next root node, which one linked flag per root node
in flops tells, so an append only counts. Each query keeps its head chunk and
node, the count of root chunks appended and the next root chunk to become
head, all in flops. Appends are registered on entry. A sequencer applies one
operation at a time and takes it into registers before the node table is read.
An insert then takes four cycles (take, read the donor's pointer, write it
into the new node, point the donor at the new node) and a head removal three
(take, read the head's pointer, load the new head). A removal waits for the
inserts that were queued when the head's finish left the intake, so every
registration taken before that finish is in the list when the head moves on,
and it then goes ahead of later inserts, which a stream of splits therefore
cannot hold back. A later insert never names the removed head as donor, so the
two orders give the same list. Registrations of live ordered queries wait in
an eight-entry queue, and acceptance stops while four or more of them wait. An
operation of a query whose epoch has changed is skipped.

The horizon (tg_out_order) is one admitted flag per chunk node in flops,
cleared for a query at its start, and per query the count of admitted
chunks behind the head and the last admitted node. The sequencer takes a
third operation, the advance, after removals and inserts. An advance of
query q is taken while q is a live ordered query with a head, its count is
below HORIZON_CHUNKS, its window reservation is below WIN_ADMIT, and the
last admitted node may have a successor (a split node or a linked root
node, whose pointer must be read, or a root node whose next root chunk is
already appended). It takes three cycles (take, read the last admitted
node's pointer, set the successor's flag), and moves the last admitted node
and the count on by one. An advance whose pointer names a root chunk not yet
appended ends without a change and sets the query's idle flag, which keeps
further advances of the query from being taken until an append, an insert
or a removal of the query clears it. Under the hand-out bound the next root
chunk is often not handed out yet, and the sequencer would otherwise spend
itself on that read while a removal waits. Queries take turns at the
advance, round robin. The other operations keep the horizon as listed below.

=============== ================================================================
Operation       Horizon change
=============== ================================================================
Advance         Successor admitted, count plus one, last node moves to it
Insert          When the donor is admitted or is the head, the new node is
                admitted and the count rises by one. When the donor was the
                last admitted node, the last node moves to the new one
Append          A root chunk appended while the query waits for a root chunk
                (from its start, or after a removal found no successor)
                becomes the head and is admitted. The count is zero and the
                last node is set to it. An append while a removal of the
                query is pending changes nothing, and the removal finds the
                chunk through the old head's pointer
Removal         The old head's flag is cleared. When the old head has a
                successor, the successor becomes the head and is admitted,
                and the count falls by one, or the last node moves to it when
                the count was zero. Without a successor the query has no head
                until the next append, and the count stays zero
Start           Every flag of the query is cleared and the count is zero
=============== ================================================================

tg_out_order also drives ``root_base`` to the dispatcher from a register per
query: the number of root chunks that have become the head, less one while
the head register holds a root chunk. It falls to zero at the slot's start,
never falls otherwise, and stays zero for a query that tg_out does not run
ordered, because such a query appends nothing. It rises by one two cycles
after a root head's finish leaves the intake, from the cleared head
register, and the later head load does not change it.

A root chunk that becomes the head at its append does so in the cycle after
the registered append, one query a cycle, and never in a cycle in which the
sequencer ends an operation, so at most one chunk is admitted per cycle.
Each admission is sent on ``horizon_valid``, ``horizon_query`` and
``horizon_chunk`` to every lane in the cycle after its flag is written. An
insert and a removal never admit in one cycle, because the sequencer
applies one operation at a time. An advance waits while a removal of its
query is queued, so the count never counts the removed head.

The window (tg_out_window) holds the entries in a ``tg_ram_1r1w`` of
WINDOW_WORDS words. The words of one chunk form two lists, the even and the
odd places of their arrival order, so that the drain reads each list every
second cycle and the link read of one cycle is registered before it is used
as a read address. The link RAM holds the next word of the same list, which
is the word two places on in the chunk. Each chunk node has a first record
and a tail record in tables indexed by node, listed below. The tail table
is kept in two copies, written together, one read by the store path and one
at a head load, so the two reads never meet on one port and no write needs
a mask.

============ ============================ ==========================================
Table        Word                         Contents
============ ============================ ==========================================
First        2 x WIN_W bits               First word of the even list and of the
                                          odd list
Tail         2 x WIN_W + 2 bits, 2 copies Last word of each list, the list of the
                                          next store, and a flag set once the odd
                                          list holds a word
Stored       One flop per node            The node holds words that the drain has
                                          not loaded
============ ============================ ==========================================

A stored flag per node in flops tells whether the node holds words. Each
word's query and in-use flag are in flops for the kill walk. A store takes a
free word from the fresh counter while it has words left, and from the free
FIFO otherwise, both prepared a cycle ahead. In the cycle of the store the
entry is written, and the node's tail record and stored flag are read. In
the next cycle the first record is written for the first and second word of
the node, the link of the last word of the list is written for every later
word, and the tail record is written. A store to the same node in the next
cycle takes its tail record from that write instead of the table. A store to
the head chunk does not use the tables. It appends to the drain's own lists
of its query, described below.

When a chunk becomes the head, its first and tail records are read in the
cycle of ``head_load`` and loaded into the drain registers of its query in
the next cycle, and its stored flag is cleared. A window entry of that chunk
can be stored while the load is under way, and its table write can fall in
the cycle of the read. The load therefore compares its node with the table
write of its own cycle and takes the first record, tail record and stored
flag from it. A store in the cycle of the load or later sees the node as the
head, and a store whose second stage falls in the cycle in which the
registers are loaded is applied on top of the loaded records.

The drain keeps, per query and list, the next word to read and the last
word, with the list state empty, ready or waiting for its link. One word is
read per cycle from the entry and link RAMs, round robin over the queries
whose next list is ready and whose prefetch buffer has room counting the
word in flight. The entry goes into a two-entry prefetch buffer of its query
and the link into the list's next word register, from which it is read two
cycles later at the earliest. A list read at its last word is empty until a
store to the head appends to it. Such a store names the new word directly
when the list is empty after the read of its cycle, and otherwise writes the
link of the list's last word, which the drain reads only after the write.
The buffers of all queries hold eight entries in flops. The arbiter pops
the buffer's first entry from a register, so a query's drain can be granted
in every cycle, and the popped entry leaves the window
from a register in the cycle after the pop. A popped word goes to the free
FIFO in the next cycle. The intake queues of the query wait while the drain
holds a word in a list, in the buffer or in flight, and from the cycle of
``head_load``. The head load reads only the node tables, so it never takes
the entry or link RAM from another query's drain. The drain returns no lane
credit.

The first stored entry of the next head leaves the intake nine cycles after
the finish of the head before it: four cycles until the head registers
change, two for the head load, and three for the first read, its grant and
its pop. The successor's first word is not loaded while the head drains,
so a head change leaves the drain idle for eight cycles, three more than the
sizing of the ordered goal in the Microarchitecture, section 13, assumes.
The unit testbench reports the least and mean gap over its head load case.

At a kill the query's unused grants leave the counts, and window entries of
the query that arrive later are dropped without taking a word. Its stored
words return through the kill walk, a counter over the word indices that
reads one word's tags per cycle and sends a word in use by a releasing query
to the free FIFO, giving way to a pop, which may free a word in the same
cycle. A query stays releasing, and its slot not quiet, until the walk has
passed every word since its kill. A query that holds no word when its walk
would start needs no walk and is quiet two cycles after its kill. The total
reservation counts its words until they are back.

The drain of a killed query stops at the kill. The arbiter grants it no
pop from the cycle of the registered kill, and the words in its lists, its
buffer and its read in flight return through the walk like the others. A pop
clears its word's in-use flag in the cycle after the pop, so the walk starts
for a query two cycles after its kill. A word popped before the kill is then
already clear and is not sent to the free FIFO twice, and a word stored in
the cycle of the kill is already tagged.

Window requests are answered by tg_out_grant, as listed below.

=============== ================================================================
Item            Rule
=============== ================================================================
Request         One held per lane and query, registered on entry, with its
                chunk node and context
Decision        One a cycle, round robin over the lane and query pairs whose
                request is held and not being decided. The admitted flag,
                the head compare, the query state and the room are read in
                the pick cycle and the answer decided in the next
Answer          Registered, on the lane's own answer channel, one cycle after
                the decision, with the context of the request
Grant           Admitted node other than the head of a live ordered query,
                with the reservation below WIN_SHARE - 2 and the total below
                WINDOW_WORDS - 2, because a grant enters the counts a cycle
                after its decision
Refusal         Node not admitted, node now the head, or query killed, ended
                or not ordered, so every held request of a gone query or a
                new head is refused when next picked
Held            Admitted, not the head and without room. The request is
                picked again later
Per lane        Unused grants per lane and query counted, at most CTX_PER_LANE
Per query       Unused grants and stored entries at most WIN_SHARE
All queries     At most WINDOW_WORDS reserved, counting words of a kill walk
Dropped         Unused grants while the query is killed and at its end
Quiet           The slot is not quiet while a request of it is registered,
                held or answered, while it holds a word, or while it releases
=============== ================================================================

The reservation of each query is the sum of its unused grants and its words
in use, and it reads zero while the query is killed. The total is the sum
over all queries of unused grants and words in use. tg_out_order advances a
query's horizon only while its reservation is below WIN_ADMIT, from a flag
registered by tg_out_grant.

The node table of each build and the run of root chunks at which
``stalled`` rises are listed below.

======= ========= ========== ============== ============
Build   CTX_TOTAL ROOT_NODES Order list     Stall at run
======= ========= ========== ============== ============
default 256       256        2,048 x 9 bits 248 roots
pnr     16        16         128 x 5 bits   8 roots
lane1   32        32         256 x 6 bits   24 roots
lane2   64        64         512 x 7 bits   56 roots
ctx4    4         16         128 x 5 bits   8 roots
block4  32        32         256 x 6 bits   24 roots
======= ========= ========== ============== ============

The window sizes of each build are those of section 10.4 of the
microarchitecture. The progress bound of section 10.3 of the
microarchitecture is asserted by the checker, counted per lane and query
over the cycles in which the query's ring room for its next line and a free
write queue slot are both present.

3 Checks and tests
==================

The checker modules are bound from the testbench file lists. The assertions
they hold are listed below.

============== ============================================================
Checker        Assertions
============== ============================================================
tg_disp_chk    Work items and split requests held and stable until taken
               unless killed, known controls, non-empty root ranges, current
               epoch, one hand-out a cycle, no hand-out to a stalled, killed
               or free query, no finish without a live chunk, no release
               beyond the live count, no live count wrap, one open request
               per lane, split chunks with bit 15 set, every reply matching
               an open request, a used group slot only where one was given,
               donor beats only to the reserved lane, target beats only after
               a split item and held until ready, no item between a split
               item and its last beat, a split item only into a lane with a
               reserved context, reserved contexts never above the lane's
               idle count, a split only with a live chunk and a free group
               slot, a group slot returned only while in use, no drained
               or quiet query with a request or hand-over open. For ordered
               queries: no root chunk handed out at or beyond the registered
               ``root_base`` + ROOT_AHEAD, ``root_base`` never above the root
               chunks handed out and never falling while the cursor runs,
               the donor choice of the highest ``donor_class`` among the
               candidate lanes, ``donor_class`` clear for a query that is not
               ordered, no split of a query while its pass block is set,
               no donor for a query whose registered ``waiting`` flag was set
               in the cycle before, and no split request of a query handed
               out two cycles after a cycle in which any lane's ``waiting``
               bit of it was high at the dispatcher's inputs.
               Reserve rule: a slot is counted in the reserve exactly when
               it held no context in the last cycle, by the lanes'
               ``holding`` bits and the item registers, every hand-out
               leaves at least one free context for each other slot counted
               there, and the free contexts cover the reserve less the
               slots with a root item handed out in the last cycle or a
               reserved split target, whose count per query adds up to the
               lanes' reserved counts. Root cursor: while it runs, its step
               is one-hot and its mask holds exactly the bits below it
tg_out_chk     AW and W held and stable until ready, single aligned beats
               with a slot or record ID, WLAST, quiet from the first cycle
               of reset, no response
               without an open write, entries per lane and query never above
               the credits (registrations excluded), no credit beyond the
               entries taken, every registration acknowledged exactly two
               cycles after it is taken, a shared group report only to a
               busy slot, no more tuples packed than the limit and exactly
               the limit when it is reached, one line a cycle, no line into
               a full ring, ``stalled`` high once the ring of a tuple or
               grouped query has been full for seven cycles, no ring stall
               in count form, the write error flag and address of every
               done answer those of the query's first failing response. In
               ordered mode: no window entry without an
               unused grant of its lane and query, a grant only for an
               admitted node of a held request, one answer per request,
               the admitted nodes of a query a run of the order list from
               the head, every ordinary
               entry of a live ordered query of the head chunk, every entry
               leaving the intake of the head chunk, the head chunk stable
               while valid, each query's window reservation at most WIN_SHARE and all together at most the window, no overflow of
               the registration queue, and bounded progress of the head (an
               entry of a head chunk leaves its intake queue within
               PROGRESS_BOUND cycles with ring and write queue room)
============== ============================================================

The unit tests are listed below. Expected values come from the testbench's
own model of the interface datasheet: the chunk size from the range, the tuple
stream as a multiset of the tuples sent, the count as the sum sent, and in
ordered mode the tuples and records in the order of the testbench's own chunk
list, whose keys rise with each chunk's place in it.

============== ============================================================
Test           What it covers
============== ============================================================
dv/disp        Chunks cover each range exactly once in order (including the
               top of the key space, an empty range and one-key chunks),
               lane choice against the idle counts, query fairness, the
               back-pressure rule, the reserve rule with a query holding
               every context it may, drain, kill with item withdrawal, slot
               reuse and reset under traffic. Lane models then advertise
               work, show a waiting bit at random for an ordered query
               that they run, and answer split requests (accept with one
               to four beats, or with none and an idle context taken at
               once when the target is the donor's lane, refuse, answer up
               to 300 cycles late, with random request and beat
               back-pressure) in tuple, count and grouped form. The
               testbench checks that every request comes after the root
               range, from a live query that no lane showed waiting two
               cycles before its hand-out, with a split identifier
               unique among the live chunks and a free group slot, that
               every split item and beat reaches the reserved lane in order
               with its data, that the units of work given out all run
               before the query drains, fairness and back-pressure with
               splits, a kill in a split storm followed by a new query in
               the same slot, a reset in a split storm, and an ordered
               query held back by its bound whose every lane shows it
               waiting, which must take no split request and still take the
               root chunks that its commits admit, and that every
               reservation and request record is released afterwards. Seven
               tests in five builds. Three more, on the default, pnr and
               ctx4 parameters, run a query holding every context it may
               beside a one-chunk query whose lane advertises it one or two
               cycles after its holding flag falls, so that each round asks
               one split of a slot without a context, which the donor
               refuses, and the first query never grows
dv/out         Packer alignment for one to six variables with random masks
               and ring wrap down to a one-line ring, a full ring of one
               query while another streams, the strobes of the last line,
               count form with carries and a dropped block, kill with a full
               ring, kills inside 3, 5 and 6-word tuples with the ring full
               or draining, a write error, completion records, reset under
               traffic and the write port quiet from its first cycle,
               random AW, W and B back-pressure, registrations with and
               without credits held (live, killed and stale), grouped
               counts with own and shared keys (chained sharers, zero
               totals, carries into the high word, slot reuse), a grouped
               query killed with six slots held, which must return each
               at the kill, followed at once by a grouped query in the same
               slot that uses all eight, LIMIT at
               1, inside a line, at BLOCK_IDS, one below, exactly at and
               one above the total, and above 2^32, with a slow host and
               with another query streaming, in four builds. A write error
               after the limit on the last line, written at the flush, and
               on a middle and the first line. Ordered mode
               with lane models that keep the head test, window credits on
               request and window entries: random chunk orders with splits
               registered after their donors, ordered tuples for one to six
               variables beside an unordered query, ordered groups with keys
               shared through group slots, all checked exactly and in order,
               a count record with the ordered bit (which tg_cmd no longer
               produces, kept as a unit case),
               ordered LIMIT at 1, at a tuple across a line end, at exactly
               the total and above it, a run of root chunks that holds the
               dispatcher off, a full ring while the window holds entries,
               an abort in that state (tuples and groups) completing without
               ring space, an abort after LIMIT with a full ring (ordered and
               unordered), the window share of two ordered queries, and
               reset under ordered traffic
============== ============================================================

4 Known limits
==============

The output unit of the default build was synthesized alone on the ASAP7
slow-corner cells at 1739 ps with ``make synth SYNTH_TOPS=tg_out``, against
the block's SDC, which gives each unit port 870 ps, half the period. The
dispatcher with the ordered hand-out bound was synthesized alone in the
default build in the same way (``make synth SYNTH_TOPS=tg_disp``), and
earlier in the pnr build (``make pnr-synth-tg_disp``).
The layout estimate includes the buffering that placement adds, while the
netlist path report is taken before any buffering. The results are below, in
ps.

======= ======= ========= ======== ======== ======================================
Unit    Cells   Registers Estimate Netlist  Worst path in the netlist report
======= ======= ========= ======== ======== ======================================
tg_out  233,907 50,645    +38.0    -2,156.5 The intake's window pop into the
                                            write address of the window's link
                                            RAMs, through unbuffered nets to
                                            their macros
tg_disp 43,212  8,484     +9.0     -25.9    A query cursor's chunk end, from its
                                            ``next`` register through the split
                                            33-bit step add back into ``next``
tg_disp \-      \-        +16      \-       Pnr build, estimate only
======= ======= ========= ======== ======== ======================================

The tg_out row is of the output unit with its line and tuple
counts in limbs (section 2.5). It holds 137 register file macros. The
estimate's latest path runs from the order list's count of appended root
chunks into its sequencer. The netlist figure comes from the fan-out of RAM
address and data nets to the macros of the 512-entry reorder window and its
chunk tables, which placement buffers, so the estimate meets the clock. The
same target on the RTL before the counts were split gave 234,514 cells,
+32.0 ps by the estimate and -2,489.6 ps in the netlist. Its worst paths
from an input port ran from ``rst_n`` through the tuple count's 33-bit add
and missed by up to 87.8 ps. No path of the counts is among the worst
endpoints of the run above.

An earlier run of the dispatcher alone in the default build, on RTL before
this release, gave 41,911 cells (8,267 registers) and met the clock by 4 ps
by the estimate and by 14.8 ps in the netlist, whose worst path ran from the
item registers through the query and donor choice into the request records.
Most of its registers are the eight hand-over skid buffers (two entries of
257 bits each) and the four identifier bitmaps of 256 bits. Its layout in
the pnr build meets the clock at both corners (README, section 2.2). The
run with the hand-out bound adds 1,301 cells and 217 registers. Its five
worst netlist endpoints are the cursors' ``next`` registers (-25.9 to
-10.5 ps), a path that the bound does not touch and that met the clock in
the earlier run, so it is one of the adds whose netlist build changes from
run to run (below). The cursors' ``size`` registers miss by up to 4.6 ps
from ``rst_n`` in the same report. None of the bound's logic is among the
30 worst endpoints, which all lie in the cursors. The cursor's chunk end has
since been built from a prefix carry (section 1.1), and the later figures
of both units, in which tg_disp meets the clock in its netlist, are given in
the README, section 2.1.

The netlist report is taken before buffering, and synthesis sizes its adders
for the layout estimate. In the runs made while the unit was retimed, adds
of 24 to 64 bits on paths that the estimate met were built as ripple-carry
chains and missed in the netlist report by up to 300 ps, and which adds did
so changed from run to run. The group slot sums and the count totals are
therefore added in 16-bit limbs, and the LIMIT count in two 32-bit halves
with a registered borrow. The line and tuple counts of the packer and the
write unit are kept in 16-bit limbs (section 2.5), and the ring address adds
are split at bit 24.

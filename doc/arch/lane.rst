===========================
Tanager-WCOJ lane datasheet
===========================

1 Design
========

A lane runs CTX_PER_LANE depth-first leapfrog searches, one per context, and
interleaves them on one pipeline. Every step of a search is an operation: a
line read through the adjacency cache followed by one pass through the galloping
seek unit (tg_seek) or the block compare unit (tg_isect), or a local step that
reads no memory. A context has at most one operation in flight. The per-context
summary lives in flops, and the search stack lives in frame RAMs with one RAM
per depth, addressed by context.

Keys are unsigned 32-bit vertex IDs. Bounds that can exceed 0xFFFFFFFF are
carried with 33 bits. Positions are 40-bit element indices into a relation's
neighbor array. A block is an aligned group of BLOCK_IDS positions, so block
``P`` holds positions ``P*BLOCK_IDS`` to ``P*BLOCK_IDS + BLOCK_IDS - 1``. With
BLOCK_IDS = 16 a block is a whole 64-byte line. With BLOCK_IDS = 4 block ``P``
sits in line ``P / 4`` at slots ``4*(P mod 4)`` to ``4*(P mod 4) + 3``.
A packed list (section 17) numbers its IDs by the position
``line x 64 + block x 16 + slot`` instead.

2 Common rules for tg_seek and tg_isect
=======================================

Both units are fixed-latency pipelines of three stages with no backpressure and
no state carried from one operation to the next. An operation presented with
``in_valid`` high at a rising edge leaves with ``out_valid`` high exactly three
cycles later, and a new operation can be presented at every edge. The output
fields are defined only in the cycle in which ``out_valid`` is high. Reset is
synchronous and active low, and ``out_valid`` is low during reset and in the
first three cycles after it.

The types are declared in the package ``tg_lane_pkg`` (file
``rtl/lane/tg_lane_pkg.sv``), which imports ``tg_pkg``. The derived widths are
listed below.

============ ============================ =================================
Name         Value                        Meaning
============ ============================ =================================
SLOT_W       log2(BLOCK_IDS)              Slot index inside a block
BLK_W        POS_W - SLOT_W               Block index
BLOCKS_LINE  16 / BLOCK_IDS               Blocks per 64-byte line
STEP_W       5                            Gallop step counter
============ ============================ =================================

Within a line, 32-bit ID ``s`` (slot ``s`` of the line, 0 to 15) is bits
``32*s+31 : 32*s`` of the 512-bit line, which is the little-endian image of
the 64 bytes. Every key compare is unsigned.

The valid positions of a block are the positions of the block that lie in the
range ``[lower, end_pos)``. The lower limit is ``from_pos`` where this section
says so and the block's first position otherwise. Keys at invalid positions
never take part in any output.

3 tg_seek
=========

3.1 Function
------------

tg_seek performs one step of a galloping search for the first position of a
list whose key is at or above a 33-bit target. The list is the positions
``[from_pos, end_pos)`` of one neighbor array, and its last block is
``L = (end_pos - 1) >> SLOT_W``. A step compares one block, or two blocks in a
paired probe, and answers with the position found, the end of the list, or the
blocks that the next step must read. The caller keeps the returned state and
presents it again with the lines that it read.

3.2 Ports
---------

The ports are listed below.

============= ====== ================ ============================================
Port          Dir    Type             Description
============= ====== ================ ============================================
clk           in     logic            Clock
rst_n         in     logic            Synchronous reset, active low
in_valid      in     logic            Operation present
in            in     seek_in_t        Search state, target and list range
line_a        in     logic [511:0]    Line holding block ``in.state.probe_a``
line_b        in     logic [511:0]    Line holding block ``in.state.probe_b``, used only when ``in.state.pair`` is set
out_valid     out    logic            Result present, three cycles after ``in_valid``
out           out    seek_out_t       Result
============= ====== ================ ============================================

The input structure ``seek_in_t`` holds the fields below.

================= ======== =====================================================
Field             Width    Description
================= ======== =====================================================
state.phase       2        SEEK_CHECK, SEEK_GALLOP or SEEK_BINARY
state.step        STEP_W   Gallop step j (SEEK_GALLOP)
state.origin      BLK_W    Origin block B0 of the gallop (SEEK_GALLOP)
state.lo          BLK_W    Highest block known to lie below the target (SEEK_BINARY)
state.span        BLK_W    Distance from lo to the lowest block known to reach the target (SEEK_BINARY)
state.probe_a     BLK_W    Block in line_a
state.probe_b     BLK_W    Block in line_b
state.pair        1        Two blocks are probed
target            33       Target key
from_pos          POS_W    Iterator position, the first position of the list that counts
end_pos           POS_W    End of the list, exclusive
================= ======== =====================================================

The output structure ``seek_out_t`` holds the fields below.

================= ============== ==============================================
Field             Width          Description
================= ============== ==============================================
result            2              SEEK_FOUND, SEEK_END or SEEK_NEXT
pos               POS_W          SEEK_FOUND: first position at or above the target. SEEK_END: end_pos
prior_valid       1              prior_key holds the key at ``pos - 1``
prior_key         32             Key at ``pos - 1`` when prior_valid is set
next              seek_state_t   SEEK_NEXT: state of the next step, with its probes
keys_a            16 x 32        The BLOCK_IDS keys of block probe_a
valid_a           BLOCK_IDS      Valid positions of block probe_a
ge_a              BLOCK_IDS      Valid positions of block probe_a whose key is at or above the target
================= ============== ==============================================

prior_valid is set only for SEEK_FOUND when the found position is not the
first valid position of its block. keys_a, valid_a and ge_a are given for every
phase, and the lane uses them to load a driver block. In SEEK_CHECK the lower
limit of block probe_a is from_pos. Every other probed block is counted from its
first position.

3.3 Preconditions
-----------------

The caller guarantees ``from_pos < end_pos`` and the state rules below. The
unit asserts that a found position is never below from_pos, so an iterator
never moves backward.

============= =================================================================
Phase         Rule
============= =================================================================
SEEK_CHECK    probe_a is the block of from_pos, pair is clear
SEEK_GALLOP   origin < L, probe_a = min(origin + 4^j, L), probe_b = min(origin + 2*4^j, L), pair = (origin + 4^j < L), and every key of the list up to the end of block ``origin + 4^j / 2`` (block origin for j = 0) lies below the target
SEEK_BINARY   span >= 2, lo + span <= L, probe_a = lo + floor(span/2), pair clear, every key up to the end of block lo lies below the target, and the first key of block lo + span is at or above it
============= =================================================================

3.4 Search sequence
-------------------

A seek normally starts in SEEK_CHECK on the iterator's own block, or directly in
SEEK_GALLOP with j = 0 when the caller has already compared the iterator's block
and found every key below the target. Each step resolves as below. The first
matching row applies.

============= ====================================================== =====================================================
Phase         Condition                                              Result
============= ====================================================== =====================================================
SEEK_CHECK    a valid key of probe_a reaches the target               FOUND at the first such position
SEEK_CHECK    probe_a = L                                             END
SEEK_CHECK    otherwise                                               NEXT: GALLOP j = 0 from origin probe_a
SEEK_GALLOP   a valid key of probe_a reaches the target               decide on X = probe_a, W = origin + 4^j / 2 (origin for j = 0)
SEEK_GALLOP   pair and a valid key of probe_b reaches the target      decide on X = probe_b, W = probe_a
SEEK_GALLOP   the last probe (probe_b if pair, else probe_a) is L     END
SEEK_GALLOP   otherwise                                               NEXT: GALLOP j + 1, same origin, probes per section 3.3
SEEK_BINARY   no valid key of probe_a reaches the target              narrow to lo' = probe_a, span' = span - floor(span/2)
SEEK_BINARY   the first key of probe_a reaches the target             narrow to lo' = lo, span' = floor(span/2)
SEEK_BINARY   otherwise                                               FOUND at the first position of probe_a at or above the target
============= ====================================================== =====================================================

Deciding on block X above the known-low block W works as follows. When the
first valid key of X is below the target, the result is FOUND inside X. When
``X - W = 1``, the result is FOUND at the first position of X. Otherwise the
result is NEXT in SEEK_BINARY with lo = W, span = X - W and probe_a =
W + floor(span/2).

Narrowing works as follows. When span' = 1, the result is FOUND at the first
position of block lo' + 1. Otherwise the result is NEXT in SEEK_BINARY with
lo', span' and probe_a = lo' + floor(span'/2).

A gallop therefore probes blocks 1 and 2 beyond the origin together, then 4
and 8, then 16 and 32, and so on, each clipped to the last block, and then
searches one block at a time. With BLOCK_IDS = 16, a search that starts in
SEEK_GALLOP at an iterator position q and ends with FOUND at position p reads
at most ``2*max(0, ceil(log2(g/16))) + 2`` lines for the gap ``g = p - q``.
The max(0, ...) form applies because the plain formula is negative for gaps
under 8 IDs. A search that starts in SEEK_CHECK reads one line more. A paired
step counts as two reads.

The block found is always one that the search has read: probe_a or probe_b
of the last step, or in the binary phase the lowest block known to reach the
target (block ``lo + span``), which an earlier step read. The lane keeps
these lines (section 9), so it never reads the found block again.

3.5 Stages
----------

The work of a step is spread over the three stages as listed below. Every
add and subtract on block indices starts in stage 1 with its operands straight
from the input registers. Stage 1 adds the lower 18 bits with their carry out
and the upper 18 bits without a carry in, and stage 2 adds that carry to the
upper half, so no 36-bit carry chain lies in one stage. Stage 3 holds only
compares, masks and selects.

======= ==========================================================================
Stage   Work
======= ==========================================================================
1       Blocks taken from the lines, key compares against the target, the last block, and the lower halves of the next gallop probes, their room to the last block, the binary probes and spans of both decide candidates and the probes of both binary outcomes
2       Last-block compares, valid and at-or-above masks, the first such position of each block, the upper halves of the stage 1 sums, and the next gallop probes clipped to the last block
3       The row of section 3.4 that applies, with its position, prior key and next state
======= ==========================================================================

The probe above a decided block X from the known-low block W is formed as
``(W + X) / 2``, which equals ``W + floor((X - W) / 2)`` because X lies above
W. The two binary outcomes probe ``lo + floor(span/4)`` and
``probe_a + floor((span + 1)/4)``, which are the probes of section 3.4 for
``span' = floor(span/2)`` and ``span' = span - floor(span/2)``. A next gallop
probe ``origin + 2^k`` is clipped to L unless the room ``L - origin``
exceeds ``2^k``. Stage 1 forms the room with the borrow of ``end_pos - 1`` as
its carry in, and stage 2 completes its upper half and tests it with an OR of
the room's bits masked by k instead of a compare.

4 tg_isect
==========

4.1 Function
------------

tg_isect compares a block of BLOCK_IDS candidate keys with one block of a list,
all pairs at once. It reports which candidates appear in the list block, which
candidates are now settled against this list, and the smallest candidate that
is still open, which is the target of the next seek.

4.2 Ports
---------

The ports are listed below.

============= ====== ================ ============================================
Port          Dir    Type             Description
============= ====== ================ ============================================
clk           in     logic            Clock
rst_n         in     logic            Synchronous reset, active low
in_valid      in     logic            Operation present
in            in     isect_in_t       Candidates and list block
line          in     logic [511:0]    Line holding list block ``in.block``
out_valid     out    logic            Result present, three cycles after ``in_valid``
out           out    isect_out_t      Result
============= ====== ================ ============================================

The input structure ``isect_in_t`` holds the fields below.

============= ================ ==================================================
Field         Width            Description
============= ================ ==================================================
cand          BLOCK_IDS x 32   Candidate keys, slot 0 first
unres         BLOCK_IDS        Candidates still to be compared with this list
block         BLK_W            List block in ``line``
from_pos      POS_W            Lower limit of the valid list positions
end_pos       POS_W            End of the list, exclusive
============= ================ ==================================================

The output structure ``isect_out_t`` holds the fields below.

============= ====== ==========================================================
Field         Width  Description
============= ====== ==========================================================
match         B      ``unres[i]`` and cand[i] equals the key at a valid position
resolved      B      ``unres[i]`` and (list_end or cand[i] <= last_key)
next_valid    1      Some candidate is in unres and not resolved
next_key      32     cand[i] for the lowest such slot i
list_end      1      The block holds position ``end_pos - 1``
last_key      32     Key at the last valid position of the block
============= ====== ==========================================================

The valid positions are those of the block in ``[from_pos, end_pos)``. The
caller guarantees that there is at least one. The unit requires nothing of the
order of the candidates, but the lane always presents them in increasing key
order, so next_key is the smallest open candidate. A candidate outside unres
is reported as neither matched nor resolved.

5 Lane structure
================

tg_lane holds the boundary registers (tg_lane_port), its own copy of the
plans (tg_plan_table) with a registered copy of the query records for tg_ctx
and one for the split unit, the context control unit tg_ctx, the step datapath tg_step, the merge stream engine tg_merge and
the checker bindings. tg_ctx keeps the context summaries, the response intake
and the write-back apply, and holds two parts of its own: tg_ctx_sched (the
round-robin pickers, the work intake with the local slot, and the line issue)
and tg_ctx_res (the counts, the head and window credits, the head flags, the
group state and the result queue). tg_step holds the frame RAMs, tg_seek, tg_isect, two
list checkers (tg_err_lane), one for each line of a paired read, and the
write-back logic (tg_step_wb). tg_merge drives the lane's stream port
(section 15).

The lane ports are listed below.

======== ================== ==================================================
Port     Type               Use
======== ================== ==================================================
plan     tg_plan_if.unit    Plan records, copied into the lane's plan table
ctl      tg_ctl_if.unit     Slot active, epoch and kill per query
work     tg_work_if.lane    Work items in, idle context count, busy flag and per-query holding flags out
line     tg_line_if.lane    Line reads to the cache and their responses
stream   tg_stream_if.lane  Stream opens, closes and lines of the merge engine
result   tg_result_if.lane  Result messages, head credits, head chunk, window answers and horizon in, window requests out
err      tg_err_if.src      List order, bounds and memory error events
quiet    QUERIES bits       No context holds work of the query and no message of it is queued
======== ================== ==================================================

The line request tag is ``{context, half}``. Half 0 is the only line of a
single read and the lower probe of a paired read. Half 1 is the second line of
a paired read.

6 Pipeline
==========

A context is advanced by operations. An operation that reads memory is issued
as one line request, or two for a paired read, and it enters the step pipeline
when its last line returns. A local operation reads no memory and enters the
step pipeline from a one-entry local slot in a cycle without a line response.
Every input from another unit is registered at the lane boundary (stage B)
before any context, picker or counter sees it. The stages are listed below.

====== ======================== ===============================================
Stage  Unit                     Work
====== ======================== ===============================================
B      tg_lane_port             Slot active, epoch and kill vector, plan record, head and window credits, head chunk, ``reg_ack``, line response, hand-over beat and stream lines registered
W0     tg_ctx                   Work item taken into the intake register
W1     tg_ctx                   Slot, kill and epoch check of the item against the registered controls, and the pick of the lowest idle context, both into the allocation register
W2     tg_ctx                   The picked context takes the item. START enters the local slot in this cycle or, while the slot is busy, a later one
I0     tg_ctx                   Round-robin pick of a context with a line to read, into the I1 register
I1     tg_ctx                   Line address of the picked half from the context's registered line addresses, into the request buffer. The half leaves need and enters issued
REQ    tg_ctx                   Request buffer output, held while ``req_ready`` is low
L0     tg_ctx                   Round-robin pick of a context with a local operation, into the local candidate register
L1     tg_ctx                   The candidate is checked again and enters the local slot. A credit or queue entry that it needs is charged in the next cycle
P0     tg_ctx                   Response (from B) or local operation registered. Pair bookkeeping
PR     tg_step                  Step record registered, with a read enable and read address register for each RAM. Frame, scratch and pair buffer reads
P1     tg_step                  Operand select from the frames of every depth
P2     tg_step                  Operands registered. tg_seek, tg_isect and the list checkers start. Local stage 1
P3     tg_step                  Unit stage 2. Local stage 2
P4     tg_step                  Unit stage 3. Local stage 3
P5     tg_step                  Write-back: frame and scratch write data, next operation, result message, error event, count
P6     tg_ctx, tg_step          Write-back record registered: summary update, result queue push, count add, error event. Frame and scratch writes, with a write enable and address register for each RAM
====== ======================== ===============================================

The local stages compute what tg_seek and tg_isect do not. They hold the upper
bound compares and the not-equal compares of a loaded block, the root block,
the list lengths and bound trees of a depth entry, the merge or seek choice
(seek when the list's remainder exceeds SEEK_RATIO times the driver's
remainder, counted from the first position of the driver's current block),
the first probes of a gallop, the relation size compares of a binding, the
offset checks and the label bit selects. Each stage holds at most
one 32-bit add or compare in series, apart from the 40-bit position adds.
The relation size and end of every list that a binding opens are looked up
at P1 and registered, so that the query and depth selects, which fan out over
the whole plan, end two stages before their compares at P3. A plan does not
change while the lane holds work of its query (a_plan_quiet), so the early
lookup reads the same records as one at P3 would.

Because every frame RAM is read at PR and written at P6, and a context has one
operation in flight, a read never meets a write of the same context. The
summary is updated at P6, so the next operation of the context is picked at
least one cycle after its frame write. Counts are added after P6 in two
registered 32-bit halves. A context whose line read was picked in cycle 0 can
be picked again in cycle 12 plus the cache latency, counted from the accepted
request to its response at the port. A context is held out of the line pick
in the cycle after it was picked, so the two halves of a paired read are
picked at least two cycles apart. A local operation whose context turned
ready at P6 in cycle 0 enters the local slot in cycle 2 at the earliest, and
one context can take the slot only every second cycle.

The request buffer is a two-entry skid buffer whose ready toward I1 is a
register. I1 is loaded, and the I0 pick taken, only in a cycle in which I1 is
empty or the buffer is ready, so a picked half is always in I1, in the buffer
or issued, and one request per cycle leaves while ``req_ready`` is high.

The lane's latencies at its ports are listed below. Each counts the cycle in
which the input is first high at the port as cycle 0 and gives the first
cycle in which the lane acts on it.

=================================== ==========================================
Input                               Cycle
=================================== ==========================================
``ctl.kill``                        1 for the work intake and the split unit,
                                    2 for a context, its write-back and the
                                    merge engine
``ctl.active``, ``ctl.epoch``       1
Plan record                         2 in the plan table, 3 in the query copies
``credit_valid``                    2, when the count holds the credit
``head_valid``, ``head_chunk``      2 for a context, 3 for the merge engine
``reg_ack``                         1
Line response                       2, at P0
Work item                           1, at W1
Hand-over beat, stream line         1, at the boundary buffer's output
=================================== ==========================================

A query's plan records must reach the lane no later than the cycle of the
handshake of its first work item, because the first context of the query
reads the query copies three cycles after that handshake. The control unit
writes every record before the slot turns active, and the dispatcher hands
out the first item a cycle after it registers the active bit, which leaves a
margin of two cycles. The lane checker asserts that no plan record of a
query arrives while the lane holds work of it (a_plan_quiet).

6.1 Timing rules
----------------

The lane meets the clock by construction rather than path by path. Every
module under tg_lane follows the rules below, and a change that breaks one
is not taken to synthesis.

=========== ==================================================================
Rule        Statement
=========== ==================================================================
Inputs      An input from another unit loads a register of tg_lane_port, the intake register or the split unit's request register before it reaches anything else. A ready input loads only the output register that it answers and that port's own handshake state. The item handshake also counts into the ``idle``, ``holding`` and ``quiet`` output registers.
Outputs     Every output is driven from a register: the request buffer, the result queue's output register, the window request, ``idle``, ``busy``, ``holding``, ``waiting``, ``item_ready``, ``beat_ready``, ``quiet``, the error event, the split unit's reply and beat and the merge engine's stream controls.
Kill        Every reaction to a kill reads the registered kill vector of tg_lane_port, never ``ctl.kill``. No pick, charge or allocation depends on a kill of its own cycle. An operation picked for a query whose kill the context has not yet seen runs to its write-back and is dropped there, as one in flight is.
Picks       A 32-way pick (line pick, local pick, donor pick, idle context) loads only registers: its result, its round-robin pointer and a one-hot copy. The picked context is checked again against registered state in the cycle after, before it acts.
Charges     No counter, credit or reservation is updated from a pick of its own cycle. The pick is registered and charged in the next cycle, and the pending charge counts as taken in every check until then.
Arithmetic  No 40-bit add or compare is placed behind another add or compare in one cycle. No frame RAM read data feeds both a compare and a register load in one cycle on a path that leaves tg_step.
Fan-out     A register with more than about 64 loads is replicated, and the copies carry the ``keep`` attribute so that synthesis does not join them. The kill vector has one copy for the contexts and the work intake, one for the split unit and one for the merge engine. The query records have a copy each for tg_ctx, tg_step and the split unit, and the line and local picks have a one-hot copy.
=========== ==================================================================

A boundary buffer with a ready (the hand-over beats, the stream lines and the
line request) is a two-entry skid buffer (tg_skid), so it keeps one transfer
per cycle while both its ready outputs and its data outputs come from
registers. The close of a stream clears its line buffer, and the buffer takes
no line while its stream is closed or in the cycle of its close, so no line of
an old stream reaches the next merge.

7 Operations
============

The operation set is listed below. A memory operation reads one line, or two
for a paired read (marked 1-2).

========== ====== ===================================================================
Operation  Lines  Work at write-back
========== ====== ===================================================================
START      0      Root frame from the work item (range and upper bound)
ROOT       0      Next BLOCK_IDS root keys below the bound become the candidate block
ENTER      0      Every atom restarts at its begin, the driver is the shortest list, bounds from the masks
LOAD       1      Driver block from its position, clipped to the bounds and the not-equal mask. Starts a gallop to the lower bound when the block lies below it
SEEK       1-2    One gallop step of the atom in the scratch record
ISECT      1      Candidate block against one list block of the resolving atom
LABEL      1      Label bits of the survivors that fall in one bitmap line
BIND       0      Next survivor bound. A key at or above a relation's N rejects it with no read
OPEN       1-2    Two offsets of one opened list written into the later frame as its begin, end and position. An empty list rejects the binding
EMIT       0      Result block of a leaf, against a credit
FINISH     0      RES_FINISH of the chunk, against a credit. The context turns idle
GROUP      0      RES_GROUP of the root key being left, in grouped form, against a credit
SPLIT      0      Donor: reads the frames of every depth and chooses the hand-over, no frame write
SEND       0      Donor: one hand-over beat from one frame. The head beat also cuts the donor's frame
FILL       0      Recipient: one hand-over beat written into one frame
COPY       0      Split within the lane: one frame of the donor written into the recipient's frame of the same depth, with the hand-over applied at the split depth
CUT        0      Split within the lane: the donor's cut written into its own frame of the split depth
PRIOR      1      Recipient: the key just before a handed position becomes that atom's last key
MERGE      0      The context waits while tg_merge runs its leaf entry
MRET       0      Positions from tg_merge written into the leaf frame
========== ====== ===================================================================

8 Search sequence
=================

A work item starts a context at the root with START and ROOT. At every depth
the candidate block comes from ROOT at depth 0 and from LOAD below it. The
candidates are then resolved against each other atom in turn with ISECT and
SEEK. Once every atom is done, LABEL checks the survivors if the variable has a
label bitmap. At the last depth the survivors leave with EMIT, or their number
is added to the count in count form. At any other depth BIND takes the next
survivor, OPEN reads the lists that it selects for later atoms, and ENTER starts
the next depth. When the driver of a depth is exhausted, BIND continues at the
depth above, and at the root FINISH ends the chunk.

The next operation is chosen at write-back as below. The first matching row of
each operation applies.

========== ============================================= ==========================
Operation  Condition                                     Next
========== ============================================= ==========================
START      always                                        ROOT
ROOT       always                                        resolution done
ENTER      merge hand-off (section 15)                   MERGE
ENTER      otherwise                                     LOAD
MRET       always                                        advance
LOAD       a valid key reaches the lower bound           first atom, or resolution done
LOAD       gallop needed                                 SEEK of the driver
LOAD       list ends below the lower bound               advance
SEEK       NEXT                                          SEEK
SEEK       FOUND for the driver                          LOAD from the pair buffer
SEEK       FOUND for another atom                        ISECT of that atom from the pair buffer
SEEK       END for the driver                            advance
SEEK       END for another atom                          its open candidates fail, the depth ends after this block, next atom
ISECT      no open candidate left                        next atom
ISECT      open candidates, seek mode                    SEEK, gallop from the current block
ISECT      open candidates, merge mode                   ISECT of the next block
LABEL      unchecked survivors left                      LABEL
LABEL      otherwise                                     block done
BIND       no survivor                                   advance
BIND       a key at or above N                           BIND
BIND       no list to open                               ENTER of the next depth
BIND       otherwise                                     OPEN of the first list
OPEN       list empty                                    BIND
OPEN       more lists                                    OPEN of the next list
OPEN       last list                                     ENTER of the next depth
EMIT       always                                        advance
GROUP      always                                        BIND at the root
FILL       head beat, a handed position needs its key    PRIOR of the lowest such atom
FILL       head beat, survivors handed over              BIND
FILL       head beat, root range handed over             ROOT
FILL       head beat, driver positions handed over       LOAD
FILL       head beat, open candidates, label check       LABEL
FILL       head beat, open candidates                    ISECT of the resolving atom at its position
PRIOR      another handed position needs its key         PRIOR of the next such atom
PRIOR      otherwise                                     as FILL of the head beat
========== ============================================= ==========================

"Next atom" moves to the next atom other than the driver and issues ISECT, or
is resolution done when there is none or no candidate survives. "Resolution
done" issues LABEL when the variable has a label bitmap and a candidate
survives, and is otherwise "block done". "Block done" is advance when nothing
survives, BIND above the last depth, a count update and advance in count form,
and EMIT in tuple form. "Advance" is ROOT or LOAD while the driver has keys
left, FINISH at the root, and BIND at the depth above otherwise. In grouped
form the step from depth 1 to the root goes through GROUP first. SPLIT, SEND,
COPY, CUT and the FILL beats before the head leave the pending operation of
the context unchanged, except that the COPY of the split depth chooses the
recipient's next operation as the FILL of a head beat does.

9 Frame, scratch and summary
============================

Each depth has one frame RAM of CTX_PER_LANE words. The frame fields are listed
below. With BLOCK_IDS = 16 a frame is 1315 bits wide, so the frames of one lane
take 6 x 32 x 1315 bits, about 31 KiB.

============ ================ =================================================
Field        Width            Description
============ ================ =================================================
key          32               Key bound at this depth
cand         BLOCK_IDS x 32   Candidate block
mask         BLOCK_IDS        Surviving candidates
unres        BLOCK_IDS        Candidates still open against the resolving atom
lpend        BLOCK_IDS        Survivors whose label bit is not yet checked
block_pos    40               Driver position of the block's first slot
driver       2                Driver atom of this entry
ratom        2                Atom being resolved
drv_done     1                The driver has no block left
lb, ub       33 each          Lower bound (inclusive) and upper bound (exclusive) of the keys
iter[4]      153 each         Per atom: begin, end and position (40 bits each), last key and its valid bit
============ ================ =================================================

The root frame keeps its key cursor in the position of atom 0 and its range
end in the end of atom 0. A binding writes the begin and end of every list it
opens into the frame of the later depth, with the position at the begin and
the last key cleared. Each entry to that depth copies the begins into the
positions and clears the last keys.

The frame RAMs are not reset, so every field is written before it can be read
after a context takes its work. START writes the whole root frame. ENTER
writes every field of its depth: the key, the candidates, the block position
and the resolving atom are cleared, and so are the iterators of the atoms
beyond the variable's own. A hand-over writes the recipient's frames from its
beats (section 12). A frame of a depth whose entry is still pending holds
fields that were never written or are left from an earlier key, so the split
scan takes nothing from it.

A scratch RAM with one word per context holds the gallop in progress: the seek
state of tg_seek, the target, the atom, whether it is the driver, and the
pair buffer word that holds block ``lo + span`` of the binary phase (hold). A
pair buffer RAM with two lines per context holds the first line of a paired
read until the second returns. It also keeps every line that a SEEK reads, so
that the block a seek finds is used without a second read. The lines are
placed as below.

================= ============================================================
Step              Pair buffer word written
================= ============================================================
Paired read       Each half in its own word (half 0 in word 0)
SEEK, gallop      Word 0 for a single probe, words 0 and 1 for a pair
SEEK, binary      The word that does not hold block ``lo + span``
================= ============================================================

When a SEEK ends with FOUND, its write-back names the word that holds the
found block: the probe's word, or hold when the binary phase found block
``lo + span``. The following ISECT (another atom) or LOAD (the driver) is then
a local operation whose line is read from that word at PR, and it reads no
memory. The list checker still checks that line.

The per-context summary in flops is listed below.

================ ===============================================================
Field            Description
================ ===============================================================
state            IDLE, RUN, or WAIT for a window credit (section 10.2)
op, depth, sub   Pending operation, its depth, and the open index of OPEN
query, epoch     Query slot and epoch of the work
chunk            Chunk identifier, copied into every message
line_a, line_b   Line addresses of the two halves of the pending read, added from the base and offsets at write-back
pair             The pending read is a paired read
need, issued     Per half: still to be issued, and issued but not returned
got              Per half: returned and kept in the pair buffer
word, stored     Pair buffer word of the next step's line, and whether the next local operation reads its line from there
memerr           A returned half carried a memory error
window           The chunk is not the head of an ordered query, so a result needs a window credit, and whether the result in flight took one
local_rdy        A local operation waits for the scheduler
in_pipe          An operation is in the local slot or the step pipeline
count            64-bit count of the chunk, in two 32-bit halves. In grouped form, the count under the current root key
held             The context is a donor between its SPLIT and the end of its hand-over
filling          The context is a recipient still taking hand-over beats or copies
group            A shared root key: valid, group slot, and whether this context held it first
more, log        Per depth: work beyond the current key by the split forms of section 12, and the bit length of its size
================ ===============================================================

The per-depth work bits and logs are updated three cycles after every frame
write from the written frame. The size is the number of driver positions
after the block that the driver's position lies in, else the survivors after
the bound key of a resolved block, else the open candidates after the key
being sought in a block being resolved. A context on one driver block
therefore advertises its open candidates and no driver positions. A block
being resolved counts as work when two or more of its candidates are open,
with a log of 1. A write at depth d clears the bits of the
deeper depths, except for the head beat and the CUT of a donor, which cut a
shallower frame and leave the deeper work in place. The summary is a hint for the donor choice. The SPLIT operation decides
from the frames themselves.

A refused SPLIT clears every work bit of its donor, and the donor's next
frame write sets the bits of that depth again. When the summary update of a
frame write of the donor falls in the cycle of the clear, the written depth
takes its new bits and every other depth is cleared. A donor has no
operation in flight from its pick to its decision, so the lane does not
bring the two together today. A hint can be stale: the CUT
of a split at the donor's leaf depth leaves the results still to be emitted
in the mask, which the summary counts as survivors and the scan does not
count with EMIT pending. A donor that then waits for a window credit writes
no frame, so without the clear it would keep the largest log of its lane and
draw every split request of its query, each refused.

A context is quiescent when nothing is in the pipeline and no half is
outstanding at the cache. Only a quiescent context can be stopped or reused,
so a late response never meets a new owner.

10 Results and credits
======================

10.1 Head credits
-----------------

Every EMIT, FINISH and GROUP takes one credit of its query. An unordered
query, and the head chunk of an ordered one, use the head credits. The lane
starts each query with RESULT_CREDITS head credits, resets them while the
registered slot active bit is low, and adds one for each ``credit_valid``
pulse, in the cycle after the pulse leaves the boundary register. An operation that sends a result needs its credit and a
free entry of the result queue (RES_QUEUE = 4 entries). Both are taken in
three steps, so that no count is loaded through a pick:

1. L0 picks the context from a registered per-context credit flag, which can
   be a cycle stale.
2. L1 checks the candidate's query against the credit count and the queue
   against its reservation count, each less the charge still pending from
   the cycle before, and puts the operation into the local slot.
3. The cycle after L1 charges the credit and the queue entry from the
   registered pick (the pending charge).

Write-back therefore never waits. A candidate that fails the check at L1 is
not charged and is picked again later. In a cycle in which the merge engine
holds a block that has its credit, L1 passes no result and SPLIT does not
enter the slot, while the engine's own check counts the pending charge, so
the engine and L1 never take the last credit or queue entry of a query in
one cycle (section 15.4). A context that lacks a head credit
stays in RUN and is passed over by the local pick. A credit that returns in
the cycle of a charge is added in the same count update as the charge is
subtracted, and the check of that cycle does not see it yet, which errs on the
safe side.

RES_SPLIT takes no credit. Its queue entry is reserved when SPLIT enters the
local slot, charged a cycle later like a result pick, and given back by a
refused split. A queue entry counts as free again in the cycle after the
output register hands it to the output unit. A GROUP with a zero count for a
key that is not shared sends nothing and returns its credit, of the kind it
took, at once. An operation of a killed query gives its queue entry back at
write-back and keeps its credit, because the slot's credits are reset when
the killed query ends.

10.2 Ordered mode
-----------------

A context of an ordered query (``qrec.ordered``) is the head when
``head_valid[q]`` is set and ``head_chunk[q]`` equals its chunk. tg_ctx_res
compares every context with the head of its query, as the boundary registered
it, and registers the result, so the lane acts on a new head two cycles after
it arrives. A running context never loses the head, because the head moves on
only when its finish is committed. The lag can therefore only send the first
results of a new head against window credits, which the output unit accepts.
The kind of credit is fixed at L1 from the context's registered head flag and
kept with the pending charge and in the context's summary (``window``), so a
head change between the pick and its charge alters neither the count that is
charged nor the flag of the message. At most one result per context is
between L1 and the result queue, so the lag adds at most one window entry of
the new head per context beyond those already queued.

A result of a context that is not the head takes a window credit of its
own and leaves with ``window`` set. Each context holds at most one window
credit. A context that holds a credit sends its next result against it,
also when its chunk has become the head meanwhile, so a credit is never
left unused by a live chunk. The kind of credit is fixed at L1 as before,
and the credit is cleared by the registered charge a cycle later. The
window flags of each context (tg_ctx_window) are listed below.

============= ================================================ ================================================
Flag          Set by                                           Cleared by
============= ================================================ ================================================
``granted``   A grant for the context while it still holds     The charge of the result that spends it, a new
              the chunk it asked for                           chunk, the context going idle or the slot not
                                                               active
``refused``   A refusal that no admission raced and that       An admission of its chunk, its chunk becoming
              reaches a context whose chunk is not the head    the head, a new chunk, the context going idle or
                                                               the slot not active
``requested`` The request register loading a request of the    The answer to that request
              context
============= ================================================ ================================================

A request stays out across a kill or a new chunk of its context, so its
answer is matched to it and dropped, and the context's next request waits
for that answer. A grant is taken only while the context still holds the
request (``asked``), which a new chunk, idling and the answer clear.

A RUN context whose pending operation sends a result, whose chunk is not the
head and which holds no window credit moves to WAIT. A charge still pending
from a pick in the cycle before counts as taken. In WAIT the context holds
no queue entry and is not seen by the local pick, so it blocks neither the
head's results nor those of another query. It returns to RUN in the cycle
after its credit arrives or its chunk becomes the head, and is then picked
as usual. A context whose chunk becomes the head while its request is
outstanding stays in WAIT until the answer, which tg_out gives within
LANES x QUERIES + 4 cycles, with the boundary registers, because it refuses
a request for the head. The context therefore never ends its chunk with a
grant still on the way.

The lane reports per query on tg_split_if a ``waiting`` bit, which is
registered and high when, in the cycle before, the state register of a
context of the query read WAIT. That includes the one cycle in which a
context taken as a split donor as it enters WAIT still reads WAIT with its
SPLIT in flight, which the window request pick passes over. A merge block
that waits in the merge engine for its owner's window credit does not set
the bit, because its owner is not in WAIT. From two cycles after the bit
rises, the dispatcher sends no split request for the query (dispatcher
datasheet, section 1.4), because a recipient would wait behind the contexts
already waiting while it holds a context. Only a context of an ordered
query enters WAIT, so the bit is always low for any other query.

The window request register keeps one request outstanding per query. A
request is sent for a waiting context that holds no credit, is not refused,
has no request out and belongs to a query with no request outstanding. The
contexts and the merge engine are picked round robin (tg_lane_pick over
CTX_PER_LANE + 1 bits) into a candidate register. In the next cycle the
candidate is checked again against the flags and its query's outstanding
bit, and it then loads the request register, which names the query, chunk
and context (for the merge engine, its owner). No pick is made while a
candidate is held, so a lane sends at most one request every second cycle.
The outstanding bit is cleared in the cycle in which the answer leaves the
boundary register, and the next request of that query is picked in the
cycle after. ``quiet[q]`` stays low while a request of q is outstanding.
The answer is applied as listed below.

=============================================== ================================================
Event                                           Action
=============================================== ================================================
Grant for a context that still holds the chunk  ``granted`` set for that context
it asked for
Grant for a killed context                      Dropped. tg_out drops the grant at the kill
Refusal                                         ``refused`` set, unless ``horizon_chunk`` named
                                                the chunk while the request was outstanding or
                                                the chunk is now the head. The registered
                                                compare of the cycle in which the refusal is
                                                applied counts, because an admission can reach
                                                it in that cycle
``horizon_valid`` naming a context's chunk      ``refused`` cleared for that context
The context's chunk becomes the head            ``refused`` cleared
=============================================== ================================================

Every context compares its chunk with ``horizon_chunk`` as it does with
``head_chunk``, and the compare is registered. A waiting context whose
``refused`` flag is set is not splittable, so a split takes work from the
head and the admitted chunks rather than from chunks that cannot send.

Each context also keeps an ``in_horizon`` flag, which tells that its chunk is
known to be admitted. It is set by a registered compare with
``horizon_chunk`` that names the context's chunk and by a grant applied to
the context, and it is cleared with the credit flags when the context goes
idle, takes new work or its query ends. A chunk never leaves the horizon
before it has finished, so the flag is never stale while the context holds
the chunk. A recipient whose chunk was admitted at its insertion, before
the recipient took it, has missed the broadcast and learns it at its first
grant. A context's class (``donor_class``) is 2 when it is the head (``is_head``),
1 when ``in_horizon`` is set, and 0 otherwise. The split unit ranks donors
by class first and remaining work second (section 12), so a split of an
ordered query is taken from the head, then from an admitted chunk, and from
another chunk only when neither has work. The class is always 0 for an
unordered query.

A kill stops a waiting context as it stops any quiescent context, and its
credit and flags are cleared. A waiting context can be a split donor while
no window request of it is outstanding. One with a request out, or held in
the candidate register, is not splittable, because SPLIT would let it run
on, send as the head and end its chunk before a grant arrives, and tg_out
would count that grant as unused until the query ends. SPLIT takes the
donor out of WAIT, its registration leaves ahead of the result it holds,
and the result follows the hand-over. The recipient's chunk is inserted
right after the donor's, and it is admitted when the donor's chunk is, so
its first result can be granted at once.

The merge stream engine follows the same rule for its blocks. A block of a
non-head chunk is pushed only against the window credit of the engine's
owner and leaves with ``window`` set. The head, credit and request flags of
the engine's owner are registered once more, so a merge block acts on a new
head three cycles after it arrives and sees a grant a cycle late. The copy
of the credit is cleared in the cycle in which a block spends it, and the
copy of the request flag is set while the engine is the request candidate,
so a block never takes a head credit while a request of its owner is out.
Without a credit, the engine keeps the block in its own output queue, stops
comparing once that queue is full, and takes part in the request pick for
its owner. The block never enters the shared result queue
before it has its credit, and it holds back the local picks only while it
has a credit of its kind, so the head and the other queries go on. The
engine still takes leaves of non-head chunks, because the head never depends
on it: a leaf entered while the engine is busy runs as step operations.

10.3 Result forms
-----------------

In tuple form a leaf block leaves as one RES_BLOCK with ``depth`` = nvars-1,
``prefix[i]`` the key of variable i, the candidate keys and the survivor mask.
In count form no block leaves, and the count of the chunk travels in its
RES_FINISH. Every chunk ends with exactly one RES_FINISH after all its other
messages, because a context sends its messages in order through one queue.
In grouped form the leaves count as in count form, and a context sends
RES_GROUP with ``prefix[0]`` = root key and the count under it when it leaves
that root key. The message is sent when the count is non-zero or the key is
shared, with ``group_valid``, ``group`` and ``group_first`` from the context's
summary. The count is then cleared. In a grouped query with one variable the
root is the leaf. Each surviving root key is then bound with BIND, which adds
one to the count, and GROUP reports it as a group of count 1.

10.4 Verification
-----------------

Both lane testbenches hold a model of the output unit in ordered mode. It
keeps the chunk order (root chunks as they are handed out, split chunks as
their registration arrives) and broadcasts the head. Its horizon is one
admitted flag per chunk, set for the head, for a split chunk behind an
admitted donor and by an advance of one chunk at a time, and the model
checks every cycle that the admitted chunks are the head and the chunks
that follow it. Each admission is broadcast on ``horizon_chunk``. A window
request is refused when the query is gone, its chunk is the head or its
chunk is not admitted, and is otherwise granted or held for a random time.
It is always held while the query's reservation has reached its share,
which the model picks per query as 4 words or WIN_SHARE - 2. The model
checks the flag of every entry against the head it holds, spends an unused
grant of the same lane and chunk for every window entry, and commits the
entries in order, checking that tuples rise and group keys never fall. A
window entry of the head chunk is accepted only before the first head entry
of that chunk. At the end of each query no grant may be left unused. The
cases are listed below.

=============================================== ================================
Case                                            Checks
=============================================== ================================
lane_smoke: labelled triangles, merge tuples,   Tuple multiset, commit order,
merge handed back to seek, random plans         every chunk committed
(ordered at random)
lane_smoke: one-variable groups, unordered and  One group of count 1 for each
ordered                                         root key that passes its label
lane_smoke: kill while waiting                  Window requests held unanswered,
                                                then a kill, after which the
                                                model grants them. No message
                                                after it, lane quiet, every
                                                request answered, no context
                                                holding a credit
lane_smoke: refusal, ordered triangles in       Tuple multiset and commit order.
chunks of two. A chunk is admitted only as a    ``refused`` of the context clear
request for it is refused, with the admission   from three cycles after the
broadcast two, one or no cycles ahead of the    refusal left the model when the
refusal at the model's outputs, or one cycle    admission led it, and five
after it                                        cycles after in every case. A
                                                refusal one cycle behind its
                                                admission is seen, and the
                                                context asks again
lane_split: triangles and 4-cliques in tuple    Tuple multiset or group counts,
and grouped form, one-variable groups, ordered  commit order across splits
lane_split: request_out, ordered 4-clique       Tuple multiset and commit order.
tuples with window requests held for up to 300  No donor with a request out, a
cycles                                          donor pick while a request of
                                                its lane is out, no unused grant
=============================================== ================================

11 Kill, epochs and errors
==========================

A work item is taken into the intake register (W0) in a cycle in which
``item_ready`` is high. ``item_ready`` is a register, set for the next cycle
when a context is idle that no item holds, the intake register is free, no
hand-over beats are expected and reset is not asserted. The intake register
stays full until the item's START enters the local slot or its split item
takes a context, so the lane takes at most one item every third cycle. The
item is checked at W1 against the registered slot controls and kill vector,
and dropped without taking a context when its slot is not active, its query
is killed or its epoch is not current. An accepted item counts as a busy
context in ``idle`` from the cycle after the handshake, and its context takes
it at W2. ``quiet[q]`` is likewise low from the cycle after the handshake of
an item of q until a context holds it or it is dropped.

``holding[q]`` is loaded in the same cycle as ``idle`` and from the same
state. It is high when a context that is not idle has q as its query, or an
item of q is counted as a busy context in ``idle``, which runs from the cycle
after its handshake until its context takes it or it is dropped at W1. A
context or item of q that enters ``idle`` therefore leaves ``holding`` in
the same cycle. A recipient filled within the lane counts as idle until its
donor is released but counts in ``holding``, which is harmless because the
dispatcher keeps it reserved until then.

A hand-over beat in
the boundary buffer belongs to a split item that has passed W1, and the lane
counts it against ``quiet`` until the last beat leaves the buffer.

The kill vector is registered at the lane boundary and once more for every
context, so a context acts on a kill two cycles after ``ctl.kill[q]`` is first
high. While its registered kill is set, a quiescent context stops, whether it
runs or waits, and a context with an operation in flight stops at its
write-back with no message, no event and no count. No pick, charge or
allocation reads the kill of its own cycle. An operation picked in the two
cycles before the context saw the kill therefore runs to its write-back, is
dropped there like any operation in flight, and gives back its queue entry.
In those two cycles a write-back can still queue its message, raise its event
or add its count, exactly as if the kill had risen two cycles later. A
message of a killed query that is already queued is still sent. The work
intake and the split unit read the boundary's kill vector, one cycle after
``ctl.kill``, and the merge engine registers it once more (section 15.3).

The lane raises the events below, each for the query of the context, which then
stops. The address is that of the line that showed the fault.

============= =====================================================================
Code          Cause
============= =====================================================================
ST_MEM_ERROR  A line response with RSP_MEMERR. The other half of a pair is waited for first
ST_LIST_ORDER A list block whose valid keys do not rise strictly, or whose first valid key is not above the iterator's last key, or the second line of a paired probe whose first key is not above the last key of the first
ST_BOUNDS     An offset with upper bits set, a decreasing pair of offsets, or an end offset above E
============= =====================================================================

Every block read for LOAD, ISECT and SEEK is checked, both lines of a paired
probe included. The last key of an iterator is the key just below its
position, as far as the lane has read it, so a gallop that skips lines checks
each probed line against the last key below the origin. A key at or above a
relation's N is not an error. A RSP_RETRY response sets the half to be issued
again, and nothing else changes.

The two lines of a paired probe are also checked against each other. Both
reach P2 together in their fixed places (half 0, the lower probe, as line A)
whichever half returned last, and the checker of line B compares the first
key of line B with the last key of line A. The probes lie above the origin,
probe_a below L and probe_b at most at L, so the last position of line A and
the first of line B are positions of the list ahead of the iterator. The
check therefore holds whatever the target selects, also when no key of line
A is used. A fault raises ST_LIST_ORDER with the address of line B, unless
line A fails its own check, whose address is then given. With BLOCK_IDS = 4
both probes can lie in one line, and the first key of block probe_b is then
compared with the key just before it in that line.

The checker has three stages, as tg_seek does. Stage 1 selects the block's
keys and compares neighbors, stage 2 compares the first valid key with the
iterator's last key, and stage 3 registers the verdict. The pair check takes
its keys from the line registers at P2 into stage 1 registers without a
compare and compares them in stage 2, beside the compare with the last key,
so it adds no stage and no 32-bit compare in series with another.

The lane testbench checks the pair with the cases below, in lane_smoke and
lane_smoke_block4. Under one root key, the driver's list is {0, target} and
the other list holds key r at list position r, except one duplicate
position that repeats the key before it. Each case expects ST_LIST_ORDER at
the line that holds the duplicate. The first case runs at least four times
and until both orders of arrival of the two halves have ended in the error.

=============================================== ======== ========= ======
Case                                            IDs      Duplicate Target
=============================================== ======== ========= ======
pair duplicate, lines 1 and 2                   128      32        37
pair duplicate, target in the first line        128      32        20
pair duplicate at the list's end                44       32        37
pair duplicate, list starting inside a line     128      24        37
pair duplicate inside one line                  128      8         10
=============================================== ======== ========= ======

The list of the fourth case begins at position 8 of its relation. In the
last case both probes of the 4-ID build lie in line 0, and in the 16-ID build
the compare of line 0 finds the duplicate first.

12 Range splitting
==================

The split unit (tg_lane_split) takes one request at a time on the lane's
tg_split_if. It advertises per query ``splittable``, ``work_left`` and
``donor_class`` from the context summaries in two registered stages (a per-context
select of the shallowest depth with work, then a 32-way pick of the context
with the largest pair of class and log, class first). ``donor_class`` is the class
of that context (section 10.2). The ``waiting`` bits on the same interface
are loaded in tg_ctx, in the same cycle as ``holding`` (sections 10.2 and
11). A request is refused at once when the query has no splittable context,
is killed or inactive, or its epoch is not current, each as the lane boundary
registered it a cycle before. SPLIT enters the local slot only in a cycle in
which the unit's registered kill of the query is clear, and a request refused
by a kill while the unit waits for a donor is answered like any refusal. Otherwise the unit waits
for a splittable context of the query that is between operations and whose
class is at least the class that the lane advertises for the query, and
takes as donor the one with the largest pair of class and log among those
that are, the lower context on a tie. A context of a lower class is never
the donor while one of the advertised class is splittable, even when it is
between operations first. The request is refused when the query has no splittable
context left.

tg_ctx exports one ``between`` bit per context. It is set when the context
runs, is not killed, has nothing in the local slot or the step pipeline and
no half issued or returned, and neither picker took it in the current cycle
nor I0 in the cycle before. The last term is needed because a half picked at
I0 leaves need only at the end of I1, so for one cycle the summary still
shows it waiting to be issued. The donor pick is registered, and it holds the
chosen context out of both pickers in the next cycle, when the unit puts
SPLIT into the local slot. A context that either picker took in the cycle of
the donor pick is passed over, and the unit picks again. From SPLIT on the
donor is held out of both pickers with its pending operation kept aside.

While the unit waits for a donor, every splittable context of the query of
the advertised class that has nothing issued or returned is held out of the
line pick (``split_hold``,
registered from the summaries), and the same contexts are held out of the
local pick. Without it an idle line picker takes a context in
the first cycle that its read is due, which is also the first cycle in which
it is between operations, and the donor pick loses every time. A context whose
work is local operations only (the root of a one-variable query) is likewise
never between operations while the local pick serves it. A held context is between operations as soon as its operation in
flight has written back, so the wait is the time to the first such write-back
among the splittable contexts. A context with one half of a paired read
issued is not held, so that its second half can still leave.

A donor is taken between operations so that its frames hold no write in
flight. At the end of a seek-bound query nearly every context waits on a
miss, and a fixed donor would hold the split for the rest of its round trip
(about 169 cycles at the read ports). With round trips of that length, a lane
with 20 splittable contexts has one of them between operations about every 8
cycles.

12.1 Split decision
-------------------

SPLIT reads every frame at once. Its scan (tg_split_scan) finds per depth the
first driver position beyond the current block and the span up to the end of
the driver's range. The block increment takes one stage. The span and the sum
of start and end are then formed in 20-bit halves over two stages, and the
halving point is half that sum, which equals the start plus half the span. The
span's tests (none left, 32 or more) are taken from the halves, so no 40-bit
carry chain lies in one stage. At the root the positions are keys and the end is the upper
bound. When the pending operation loads the next driver block (LOAD, ROOT or
PRIOR of the driver), that block counts as the current one and stays with the
donor. In the same stages the scan ranks the open candidates of the current
depth's block, the candidates set in both the mask and the unresolved mask
(the label-pending mask while LABEL is pending). With ENTER or START pending
the current depth has no open candidates and no resolving atom. Rank 0 is the
key being sought, and with n candidates after it the cut falls after rank
floor(n/2). The split depth is the shallowest depth, at or above the current
one, with work by the forms below, which are tried in this order.

====== ============================================================ ================================================
Form   Condition at the split depth                                  Handed over
====== ============================================================ ================================================
HALF   driver positions beyond the current block span 32 or more     upper half, from a line boundary
REST   driver positions left, spanning less                          every driver position beyond the current block
SURV   no driver positions left, survivors left, the depth above     the survivors, as candidate keys and mask
       the current one, or BIND or GROUP pending
BLOCK  no driver positions left, the current depth, ISECT, SEEK of   the open candidates above the cut, as
       another atom or LABEL pending, one open candidate or more     candidate keys, mask, unresolved and
       after the key being sought                                    label-pending masks, and the resolving atom
====== ============================================================ ================================================

BLOCK is not chosen while the resolving atom's handed position lies at its
list's end, because none of the open candidates can then match. GROUP writes
no frame and leaves the mask to the BIND after it, so survivors count with
GROUP pending as with BIND. A context of an ordered grouped query that waits
for a window credit with GROUP pending therefore gives the survivors that its
summary advertises, and is not refused for a stale hint.

The split is refused when no depth has work, and when the split depth is the
current one while its driver gallops (SEEK of the driver), because the gallop holds probes of the old range. It is also refused
when the split depth is the current one and MRET is pending. The merge engine
has then returned, but the frame still holds the positions from before the
merge, and the merge may already have passed the point where the range would
be cut. A split below the root in grouped form shares the donor's root key,
with the donor's group slot if it has one, else the reserved one
(``group_used``). With neither, the split is refused.

A depth whose packed driver still holds blocks of its line, with no line
beyond it, follows the Microarchitecture, section 9.5. In an ordered query
the split is refused there. In any other query that depth and every deeper
one are searched for SURV and BLOCK only, and their driver positions stay
with the donor, because a HALF or REST cut below it would end a list that
the donor's next binding at that depth enters again. The split summary of
section 12.5 marks such a depth stuck unless it has survivors or an open
block.

The hand-over record (``hand``) keeps from the decision the form, the depth,
the handed range or mask and, for BLOCK, the handed mask (open candidates
above the cut), the resolving atom and whether LABEL is pending. Every later
operation of the split takes the cut from this record, so nothing that the
frames hold after the decision changes what is handed over. An accepted
SPLIT pushes RES_SPLIT (new chunk and group fields) behind the donor's
earlier messages.

12.2 Hand-over between lanes
----------------------------

A request whose target is another lane is handed over as beats. After
``reg_ack`` the unit puts one SEND per beat into the local slot. SEND reads
frames only, so the sends can follow each other in consecutive cycles, and
every send in flight holds an entry of the four-entry beat queue. The head
beat is the last, and its SEND also writes the cut into the donor's frame at
the split depth, as listed below. The reply (accepted) and the release of the
donor follow the last beat. When the query is killed or its epoch changes
before the split unit sees ``reg_ack`` (a cycle after the port), the reply
is refused and no beat is sent. A refused reply never reports the group
slot as used, even when the SPLIT had taken the reserved one. A SPLIT that entered the slot before the unit
saw a kill reaches its write-back after the donor saw it, so RES_SPLIT is
dropped there, its queue entry is given back and the request is refused. A
held donor is not stopped by a kill until it is released.

====== ======================================================================
Form   Cut written into the donor's frame of the split depth
====== ======================================================================
HALF   The driver's end (the upper bound at the root) becomes the handed start
REST   As HALF, and the driver is marked done unless a load of its next block is pending
SURV   The mask is cleared
BLOCK  The handed mask is cleared from the mask, the unresolved mask and the label-pending mask
====== ======================================================================

A split item (``split`` = 1) takes an idle context without the local slot.
Its beats go through the slot as FILL operations, one in flight, because a
fill rewrites part of a frame. The head beat writes every field of the split
depth that the beats before it leave open, the block position, the
driver-done flag and the label check flag included, and sets the next
operation (section 8). No work item is taken while beats are expected. Beats
of a dropped item, and beats that arrive after the recipient was killed, are
taken and dropped.

The lane takes at most one idle context per cycle, the lowest, through one
allocator. The sources are served in the order below, and a source that
loses waits, with ``item_ready`` low for a work item.

======== ============================================ =========================
Priority Source                                       Context taken
======== ============================================ =========================
1        Take after ``reg_ack`` of a split within     Recipient, marked filling
         the lane
2        Split item                                   Recipient, marked filling
3        Root work item, with the local slot free     Starts with START
======== ============================================ =========================

12.3 Hand-over within the lane
------------------------------

A request whose target is the donor's own lane (``req.target`` equal to the
lane's LANE_ID) never leaves the lane. At ``reg_ack`` the unit raises a
registered take, and in the next cycle the allocator takes the lowest idle
context that no work item is taking, ahead of any work item, and marks it
filling. No work item is accepted in those two cycles. An idle context is
always there, because the dispatcher reserved it and counts a root item
waiting in the lane's item register against the lane's free contexts
(dispatcher datasheet, section 1.2). tg_lane_chk asserts it. The recipient
takes the request's query, epoch and chunk, zero counts, and the group slot
of the decision.

From the cycle after the take the unit puts COPY operations into the local
slot, one per depth of the query in depth order with the split depth left
out, then the COPY of the split depth, then one CUT. They can follow each
other in consecutive cycles, because every COPY writes a whole frame and
none reads a frame that another COPY writes. COPY reads the donor's frame of
its depth at PR and writes the recipient's frame of the same depth at P6.
The frames are written as listed below.

============== ===============================================================
Depth          Recipient's frame
============== ===============================================================
Above split    The bound key only, marked done
Split depth    The donor's frame with the handed iterators of section 12.4,
               and the fields of the head beat of section 12.6
Below split    The donor's frame. Only the begins and ends of the lists opened
               above the split depth count, because the recipient's own
               bindings write the others before it enters those depths
============== ===============================================================

The COPY of the split depth chooses the recipient's next operation as the
FILL of a head beat does. CUT then writes the cut of the table in section
12.2 into the donor's frame. The reply (accepted) and the release of the
donor are registered from the CUT's write-back and leave together in the
next cycle.

The recipient stays filling from its take to the release of the donor. In
that time it is neither idle nor stopped by a kill, its write-backs apply as
if its query were not killed, and it is held out of both pickers. A kill
after ``reg_ack`` therefore lets the copies and the cut complete, and the
recipient then stops at the kill like any other quiescent context. When the
query is killed or its epoch changes before ``reg_ack``, the reply is
refused and no context is taken.

While it is filling, the recipient still counts as idle in ``idle``. The
dispatcher keeps its reservation until the accepted reply, so the context is
counted once, as reserved, until then. The lane drops it from ``idle`` in
the second cycle after the reply, and the dispatcher applies the release one
cycle after it registers the reply, so the context is never seen free.

12.4 Handed iterators and last keys
-----------------------------------

Every iterator of the split depth is handed on with its position and the key
just below it. The donor's frame holds that key in every case but two. After
an ISECT or a SEEK of the resolving atom that leaves candidates open, and
until the gallop that follows it finds them, the frame holds the last key of
the compared list block while the position still lies at or before that
block. The hand-over then gives the first position after the compared block,
clipped to the list's end, with that block's last key. Every candidate the
compare left open lies above that key, so the position is a valid lower
bound for every handed candidate.

A handed position needs its key when it lies beyond its list's begin, has no
valid last key, and the recipient compares it again: a handed driver range
of HALF or REST, and with BLOCK the resolving atom and the atoms after it,
where the position was written by a merge return. Only leaves of two atoms
are merged, so with BLOCK only the resolving atom can need it. For each such
atom, in atom order, the recipient runs PRIOR, which reads the ID just before the
position and makes it the atom's last key, so that the first compare checks
the order across the boundary. A position at its list's begin needs no key.

The second case is the atom other than the driver after a merge return. The
merge return writes both leaf positions without a last key, and a HALF or
REST hand-over at that depth passes the other atom on as it is, with no
PRIOR. Every key of that list before its returned position lies below every
driver key from the driver's returned position on, and the handed driver
range starts beyond the donor's current block, so the recipient compares it
without the order check across the boundary, as the donor would.

12.5 Refill rate
----------------

The tail of the seek-bound query holds about 5,080 line reads at about 5.3
reads per candidate, some 960 candidates for 256 contexts, and meeting the
target leaves it about 4,950 cycles. Balancing it takes several hundred
splits, one every 6 to 20 cycles. With a fixed donor that waits on a miss
and the beats between lanes, a lane completes a split in about 220 cycles
and eight lanes one every 28 cycles, which is too slow. The refill path
therefore changes in three ways:

* BLOCK work is advertised and handed over, so a context on its last driver
  block is a donor.
* A split whose target is the donor's lane is copied within the lane (section
  12.3). The dispatcher targets the donor's lane whenever it has an idle
  context that is not reserved and no lane is empty, which is the usual case
  at the end of a query.
* The donor is the first splittable context between operations, not a fixed
  one (section 12).

A lane holds one open request, so the period of its splits runs from one
request to the next. The parts of a split within the lane are listed below,
with the wait for a donor taken from the rule of section 12 (20 splittable
contexts).

================================================ ==========
Part                                             Cycles
================================================ ==========
Wait for a donor between operations              8
Registered donor pick                            1
SPLIT from the local slot to P6                  8
Registration, to ``reg_ack`` at the boundary     14
Six COPYs and a CUT, to the CUT's write-back     15
Reply to tg_disp, release stage, next request    4
Period of one lane                               50
================================================ ==========

Eight lanes then complete one split every 6.3 cycles, at the fast end of
the one every 6 to 20 cycles that the tail needs and without margin. With
five splittable contexts left in a lane the wait grows to about 36 cycles,
the period to about 78 cycles and the rate to one split every 10 cycles.
The registration includes the cycle in which the lane boundary registers
``reg_ack``. SPLIT, COPY and CUT enter the local slot from the split unit,
not through the registered local pick, so they gain no cycle there.
The request rules stay as they are: one open request per lane, and no
request in the cycle after another (one every 2 cycles). A request refused because the
summary hint was a cycle or two stale costs the dispatcher only the request.

The split monitor (``+SPLIT_MONITOR``) measured the refill path in
top_default_seek_rate (``make test``), with the results below. The phases
run from the request to the recipient's first line read, each from the end
of the one before. Copy covers the COPYs and the CUT, or the beats of a
hand-over between lanes, up to the reply, and fill runs from the reply to the
end of filling. The monitor adds the cycles of a phase for every hand-over
that ends it and divides by the hand-overs that reached a first read, so the
phases need not add up to the whole.

============================================= ============================
Measure                                       top_default_seek_rate
============================================= ============================
Line reads per cycle                          1.175 (target 1.2)
Split requests taken, accepted                257, 240
Accepted within the donor's lane              218
Hand-over, request to first read              65 cycles on average, 226 at most
Hold on the donor's operation                 22
Registration                                  14
Copy                                          21
Fill                                          4
First read                                    5
Last window (2,229 cycles)                    0.336 reads per cycle
Cycles of that window with no donor           2,094 of 2,146 in the split phase
============================================= ============================

Until the root range is used up at about cycle 30,000, all but about 3 of
the 256 contexts are busy and the run reads about 1.28 lines per cycle. The
rate is then held by the lack of donors and not by the refill path. In the
last window about 51 contexts are still seeking, each on a single open
candidate, which no split form can divide, so the tail is the time of their
last gallops.

The beat sequencer counts depths only up to the query's last variable, and
the plan records that it reads are padded with empty records to the eight
depths that its depth field can name, so synthesis reads no record beyond
the six levels.

12.6 Hand-over beats
--------------------

A beat is 256 bits. The top 2 bits are the kind, then 3 bits of depth and 2
bits of atom, and the remaining 249 bits are the body, packed from bit 0. The
beats of one hand-over are sent in the order of the table below.

====== =========================== =====================================================================
Kind   Sent for                    Body
====== =========================== =====================================================================
KEY    each depth above the split  Bound key. The recipient's frame holds only the key and is done
ITER   the split depth, every atom Iterator (begin, end, position, last key and its valid bit), as section 12.4 gives it. The driver of HALF and REST carries the handed range
ITER   deeper depths               Iterator of each atom whose list comes from a depth above the split. Only begin and end are used
CAND   SURV and BLOCK, per 7 slots Slot base (SLOT_W+1 bits) and 7 candidate keys
HEAD   always, last                Form, driver, lower and upper bound, key of the split depth, resolving atom, handed masks, group valid and group
====== =========================== =====================================================================

An iterator body from bit 0 up is: last key (32), last key valid (1),
position (40), end (40), begin (40). The head layout from bit 0 up is: group
(3), group valid (1), mask (BLOCK_IDS), label-pending mask (BLOCK_IDS),
unresolved mask (BLOCK_IDS), resolving atom (2), key (32), upper bound (33),
lower bound (33), driver (2), form (2), label check pending (1), driver done
(1), block position (40), prior position (40), PRIOR needed (1). With
BLOCK_IDS = 16 it uses 240 of the 249 bits. HALF and REST send driver done
as 0 and the handed start as the block position, which the recipient's LOAD
rewrites. SURV and BLOCK send driver done as 1, because no driver position
beyond the block is handed over, and the donor's own block position, so the
recipient's merge or seek choice counts from the same block as the donor's
would. The prior position is the handed position less one, of the driver for
HALF and REST and of the resolving atom for BLOCK, and PRIOR reads its line. The form is coded HALF = 0, REST = 1, SURV = 2 and BLOCK = 3.

13 Assertions
=============

tg_lane_chk, tg_lane_window_chk, tg_split_cut_chk and tg_seek_chk are bound
from ``rtl/lane/lane_chk.f``. Their properties are listed below.

====================== ========================================================
Property               Meaning
====================== ========================================================
a_local_alone          A local operation is picked only for a context with nothing in flight
a_memory_alone         No line is issued for a context whose operation is in the pipeline
a_credit_range         No query holds more than RESULT_CREDITS credits
a_credit_positive      A message is started only with a head credit
a_window_positive      A window entry is charged only to a context that holds a window credit
a_window_one           A grant never reaches a context that already holds a window credit
a_window_range         No context holds a window credit and a refusal at once
a_window_request       One window request outstanding per lane and query, only for a context without a credit or refusal
a_window_answer        Every answer names a context whose request is outstanding
a_request_ordered      Window requests are sent only for ordered queries
a_request_no_head      A context with a request outstanding takes no head credit
a_donor_request        No context with a request outstanding is taken as a split donor
a_donor_near           The donor's class is at least the class advertised for its query at the pick
a_near_ordered         A context of a query that is not ordered has class 0
a_advertise_ordered    A non-zero ``donor_class`` is advertised only for ordered queries
a_quiet_answered       ``quiet[q]`` is low while a request of q is outstanding
a_idle_no_credit       A context idle for two cycles holds no window credit
a_window_nonhead       A window credit is taken only for a chunk of an ordered query
a_head_credit_head     A head credit of an ordered query is taken only for the chunk that was its head in the cycle before
a_merge_window_nonhead The same rule as a_window_nonhead for a merge block
a_merge_window_held    A merge block leaves as a window entry only while the engine's owner holds a window credit
a_merge_head_credit    The same rule as a_head_credit_head for a merge block, against the head two cycles before
a_result_hold          A result is held stable until it is taken
a_request_hold         A line request is held stable until it is taken
a_request_known        A valid line request has a known line, query and tag
a_hand_beat_known      Every hand-over beat that a donor sends is known in every bit
a_list_position        LOAD and ISECT read inside ``[begin, end)`` of their list
a_probe_inside         Seek probes lie inside the list and ahead of the iterator
a_offsets_inside       Offsets are read only for a key below N
a_key_rises            Bound keys rise within one entry of a depth
a_never_backward       A seek never returns a position below the iterator
a_next_pair            A paired probe is ordered
a_pair_order           A paired probe whose second line's first key is not above the last key of the first (section 11) ends its step with ST_LIST_ORDER, or ST_MEM_ERROR for a half that failed
a_binary_span          A binary search step has a span of two or more
a_split_one            At most one donor context of the lane is held
a_split_answer         A split reply follows a request
a_split_one_request    No request is taken before the last one is answered
a_split_idle_answered  The split unit returns to idle only with the reply
a_split_register       RES_SPLIT is pushed only at the split decision
a_split_send_after_ack No send operation before ``reg_ack``
a_split_beat_after_ack No hand-over beat is offered outside the hand-over
a_split_beat_hold      A hand-over beat is held until it is taken
a_split_merge_returned No split is accepted at the current depth while MRET is pending
a_split_block_keeps    A BLOCK cut leaves the key being sought in the donor's mask
a_split_block_disjoint A BLOCK cut hands over at least one candidate, and only open ones, which the donor's cut then clears
a_split_cut_entry      A context never enters a depth again after a HALF or REST cut its range there, until it starts afresh
a_split_copy_after_ack No COPY or CUT before ``reg_ack``
a_split_copy_idle      One context other than the root item's is idle at every take of a split within the lane
a_split_copy_next      A split within the lane takes a context only in the cycle after its take, and only an idle one
a_split_donor_between  SPLIT is picked only for a context with no half in I1, REQ, issued or returned and nothing in the pipeline
a_split_donor_held     The split unit's donor candidate is held out of the line pick (``split_hold``)
a_ctx_take_once        At most one context leaves idle in a cycle, and never one that is filling
a_split_fill_kill      A recipient filled within the lane is not stopped before its donor is released
a_hand_last_key        At a recipient's start, every handed position that it compares again (section 12.4) lies at its list's begin, carries its last key, or is the atom of the PRIOR that the start issues, and every other atom of a HALF or REST that has no last key sits at a two-atom leaf at the position of its donor's last merge return
a_hand_returned        Every iterator beat of a HALF or REST sent to another lane without its last key is of the other atom of a two-atom leaf, at the position of the donor's last merge return
a_fill_beats           A work beat is taken only after a split item
a_fill_onehot          While a split item is filling, the scheduler's one-hot copy of the recipient names the same context as ``fill_ctx``
a_open_bound           At P3 of a BIND, the open flag and relation size of every list that the binding opens equal those of the plan
a_open_end             At P3 of an OPEN, the end registered for the opened list equals its relation's end in the plan
a_seek_cost            With BLOCK_IDS = 16, the SEEK steps of one search read at most ``2*max(0, ceil(log2(g/16))) + 2`` lines
a_found_kept           The operation after a FOUND reads its line from the pair buffer
a_quiet_item           ``quiet[q]`` is low in the cycle after the lane took an item of q
a_quiet_intake         ``quiet[q]`` is low in the cycle after an item of q waited in the intake register
a_plan_quiet           No plan record of a query arrives while the lane holds work of it
a_holding              ``holding[q]`` is high exactly when, in the cycle before, a context that is not idle had q as its query or an item of q was counted busy in ``idle``
a_waiting              ``waiting[q]`` is high exactly when, in the cycle before, the state register of a context of q read WAIT, whatever its operation in flight
a_queue_range          The result queue is never reserved past RES_QUEUE entries
====================== ========================================================

a_seek_cost counts the lines of every SEEK step of a search, a pair as two,
from the step after the compare that started it to the FOUND. g runs from the
iterator position to the position found. A driver search to its lower bound
starts with a LOAD, which reads the iterator's own block and is not counted,
as section 3.4 allows one line more for a search that starts in SEEK_CHECK.
The directed cases ``long lists`` of the lane testbench search lists of 2,000
to 20,000 IDs with 4 to 60 driver keys, so that gaps of up to about 2^14 IDs
are seen in both forms and with the driver's gallop to its lower bound.

14 Timing
=========

The lane is built to the rules of section 6.1 and synthesized alone with
``make synth SYNTH_TOPS=tg_lane`` from the default build list, with the split
unit, the merge engine and ordered mode in it, against the ASAP7 RVT
slow-corner cells at 1739 ps. The estimate is the synthesis tool's estimate
of the layout, buffers included. The netlist figure times the written netlist
before any buffering, so a net with many loads counts there at its full
unbuffered delay. The run of the RTL of ``5b58dc1``, before the holding
flags and the split gate, gives the figures below. The figures of later runs
are given in the README, section 2.1.

============ ======= ========= ======= =============== ===============
Top          Cells   Registers Macros  Estimate        Netlist
============ ======= ========= ======= =============== ===============
tg_lane      378,856 86,508    152     56 ps           -133 ps
============ ======= ========= ======= =============== ===============

The frame, scratch and pair buffer RAMs map to 152 register file macros of 64
words by 64 bits: 23 for each of the six frame RAMs, 4 for the scratch RAM
and 10 for the pair buffer. Every RAM has its own read enable and read address
register at PR and its own write enable and write address register at P6, so
no register drives the pins of more than 23 macros.

The estimate's latest path runs through the sum stage of the packed list
decoder (tg_unpack_sum), with 56 ps to spare. The two worst register paths of
the netlist report are listed below. Neither passes a pick, a charge or the
kill.

=============================================== ======== =====================================
Path                                            Netlist  Unit
=============================================== ======== =====================================
Depth of the P2 record into the bound trees of  -133 ps  tg_step
a depth entry at P3
Query of a context into the best donor of each  -130 ps  tg_lane_split
query
=============================================== ======== =====================================

The run before the relation sizes and ends were looked up at P1 gave 24 ps
by the estimate and -304 ps in the netlist. Its worst path ran from the query
select of the P3 record, through 243 loads, into the relation size compare of
a binding, and its next one from the hand-over recipient's index in the
context scheduler, through the decoders of every context, into the local
slot (-146 ps). The scheduler now reads the recipient's state through a
one-hot copy of that index.

Synthesis builds a sum only as fast as its estimate needs, so a 36-bit or
40-bit sum left whole in one stage becomes a ripple of full adders close to
the period, which the longer wires of a larger block can push over it. The
wide sums of tg_seek (section 3.5), of the split scan (section 12.1) and the
positions left of the iterator and the driver in tg_step are therefore formed
in registered halves of 18 or 20 bits. No path of tg_seek, of the split scan
or of the write-back is among the 30 worst endpoints of the netlist, the last
of which has -129 ps. The netlist figures of the step datapath move by 100 ps
and more from run to run. In the netlist the worst input path misses by
23 ps: the hand-over beat valid into the data register of the boundary skid
buffer, whose load enable drives every bit of the beat through one
unbuffered net of 259 loads. It had at least 96 ps to spare in the two runs
before, with the same RTL of tg_lane_port and tg_skid. The worst output path
(the result queue to ``result.result``) has 225 ps.

The equivalence reference that synthesis writes for tg_lane from the default
and the pnr build lists holds no x. Every case and select has a defined value
for every input, the fields of the split depth are selected in the loop that
finds it, and a register whose hold follows a choice among exclusive states
is written from a next value or from separate conditions, because synthesis
otherwise leaves that hold undefined.

15 Merge stream engine
======================

15.1 Function
-------------

tg_merge walks the two lists of a leaf entry as sorted streams and compares a
whole line of each list in every cycle. A depth entry is handed to it at the
write-back of ENTER when all of the conditions below hold. Any other entry
runs as step operations.

* The depth is the last one, and its variable has no label bitmap.
* The variable has exactly two atoms, and both lists hold at least
  MERGE_MIN_IDS = 128 IDs (8 lines).
* Neither list is more than SEEK_RATIO times longer than the other, which
  puts both in merge mode.
* The engine is idle. A lane has one engine.

The context then waits in MERGE, counted as busy and not quiescent, until the
engine returns it. Neither in MERGE nor with its MRET pending is it offered
as a split donor, because its leaf frame does not hold the engine's
positions until MRET has written them. List 0 is the driver's list and list 1 the other atom's.
The engine opens stream 0 on list 0 and stream 1 on list 1, from the list's
begin to its end, and takes their lines in order.

15.2 Merge
----------

The engine holds the current line of each list (cur) and a two-line queue of
lines behind it. In every cycle in which both current lines are present, the
line after every advancing list is queued, and the output has room, one step
is taken. The pair of current lines enters the compare, and the list whose
last valid key is lower moves to its next line. Both move when the last keys
are equal. The decision is the single 32-bit compare of the two last keys.

The compare has three stages. The first compares every key of line 0 with
every valid key of line 1 and checks each key of line 0 against the bounds
of the depth (lb inclusive, ub exclusive) and against the keys of the depths
above whose not-equal bit is set. The second reduces this to a mask of the
valid keys of line 0 that match and pass. The third registers the mask and
its count. In tuple form a non-empty mask leaves as a RES_BLOCK with the
prefix of the depth and the 16 keys of line 0. In count form the count is
added to the context's count through the lane's count adders. Every key of
list 0 is compared with every key of list 1 that can equal it exactly once,
so no result is sent twice.

15.3 End of a merge
-------------------

The merge ends in one of the ways below. In every case the engine waits
until nothing of the merge is left in its pipe, its output queue or its
count, closes both streams, and returns the context.

================= ============================================================
End               Return
================= ============================================================
A list ends       RESUME with the entry finished, so the context continues
                  with BIND at the depth above
Lists diverge     RESUME with the positions of the next lines, so the context
                  continues with LOAD and SEEK from there
Bad line          ERROR: the context stops and the lane raises the event
Kill              KILLED: the context stops silently
================= ============================================================

The lists diverge when, at a step that moves list 0, the lines left in
list 1 exceed SEEK_RATIO times the lines left in list 0. The step is taken,
but neither list moves. List 0 restarts at its next line, and list 1 at its
current line, or at its next line when it would have moved too. Everything
before those positions has been compared, so the step operations find no
result again. A RESUME is taken by an MRET operation, which writes both
positions into the leaf frame with their last keys cleared. The engine keeps
the positions until that MRET reaches write-back, or until the context is
idle.

A line is bad when it carries ``data_err`` (ST_MEM_ERROR) or when its valid
keys do not rise strictly, or its first valid key is not above the last key
of the line before it (ST_LIST_ORDER). The event carries the address of that
line. Lines are read only inside ``[begin, end)`` of their list, and the end
was checked against E when the list was opened. A kill of the query, seen two
cycles after ``ctl.kill``, drops the pipe, the output queue and the count.

15.4 Results, counts and credits
--------------------------------

The engine's result blocks enter the lane's result queue directly, with the
query, epoch and chunk of the owning context. A block is pushed in a cycle in
which its query has a credit of the kind that the block needs (a window
credit for a non-head chunk of an ordered query, section 10.2), the queue has
room and no write-back pushes a message. The block takes its credit and its
queue entry as it is pushed. While the engine holds a block that has its
credit, no EMIT, FINISH or GROUP is picked, so the last credit of a query is
never taken twice in a cycle.
The count of a merge is added to the context's count in cycles in which no
write-back adds one. The engine stops comparing when its output queue
(MERGE_OUT = 4 blocks, less the blocks in the compare) or its count is full,
so a merge that is held on output loses nothing.

The engine has its own compare array, so a merge held on output keeps no
resource of the step operations.

15.5 Ports of tg_merge
----------------------

The ports are listed below.

============== ====== ================= =========================================
Port           Dir    Type              Description
============== ====== ================= =========================================
kill           in     QUERIES bits      Kill per query
busy           out    logic             A merge is staged, running or held
offer_valid    in     logic             Hand-off from the write-back of ENTER
offer          in     merge_start_t     Context, query, depth, form, lists, bounds, not-equal keys
go_valid, go   in     logic             The hand-off reached P6, and the context was not killed
stream         -      tg_stream_if.lane Opens, closes and lines of both lists
res_valid      out    logic             A result block waits
res            out    result_t          Result block, without query, epoch and chunk
res_take       in     logic             The block was pushed into the result queue
cnt_valid      out    logic             A count waits
cnt_inc        out    32 bits           Count to add to the owner's count
cnt_take       in     logic             The count was taken
owner          out    CTX_W bits        Context of the merge
owner_query    out    QID_W bits        Query of the merge
ret_valid      out    logic             The context is returned
ret            out    merge_ret_t       Context, RESUME, ERROR or KILLED, event code and address
ret_take       in     logic             The return was taken
ret_pos        out    2 x POS_W         Positions of list 0 and list 1 for MRET
ret_done       out    logic             The entry is finished
mret_used      in     logic             MRET reached write-back
owner_idle     in     logic             The owning context is idle
============== ====== ================= =========================================

15.6 Assertions
---------------

tg_merge_chk is bound to every lane from ``rtl/lane/lane_chk.f``, which the
lane and top-level testbenches both read. Its properties are listed below.

===================== ========================================================
Property              Meaning
===================== ========================================================
a_offer_idle          A hand-off is offered only to an idle engine
a_go_staged           A confirmation comes only for a staged hand-off
a_owner_parked        A merge step runs only for a context waiting in MERGE
a_no_split_donor      No split is taken from a context in MERGE or with MRET pending
a_open_hold           A stream open is held stable until it is taken
a_read_inside         No stream line is taken beyond the lines opened
a_close_quiet         No line is taken in the cycle of a close
a_advance             Every step moves at least one list
a_result_bounds       Every key of a result block lies inside the bounds
===================== ========================================================

15.7 Verification
-----------------

The lane testbench serves the stream port from its memory image, with a
random delay after each open, random gaps, a random ``open_ready`` and
``data_err`` on the line of a set memory error. Its merge cases run root keys
whose two lists hold 300 to 4,000 IDs against a brute-force reference, as
listed below. The testbench counts the engine's returns inside the lane, and
a case fails when the engine opened no stream, when a sparse case was never
handed back to the seek path, or when a fault never reached the engine.

=============================================== ==================================
Case                                            Checks
=============================================== ==================================
merge, count and tuples                         Count, tuple multiset
merge above the root key, not equal, tuples     Bound and not-equal masks
merge handed back to seek, count and tuples     Hand-back in mid-list
merge ending in 0xFFFFFFFF, count               The top key in both lists
merge cut by a kill                             No message after the kill, lane quiet
merge cut by a memory error                     ST_MEM_ERROR at the line, lane quiet
merge cut by a list order error                 ST_LIST_ORDER at the line, lane quiet
=============================================== ==================================

The cases without the lower bound also give one root key an empty second
list, whose binding is rejected before any hand-off. The top-level test ``merge`` (lane1 and
default builds) joins two lists of 1,000 to 4,000 IDs under every root key in
count and tuple form against the reference model, and fails when no burst of
more than one line was read. Section 14 gives the synthesis figures of the
lane with the engine.

16 Limits of this release
=========================

Splitting, the grouped form and ordered mode are also tested with a two-lane
testbench (``lane_split`` in dv/lane/tests.list), which plays the dispatcher
and the output unit.

The two-lane testbench counts the BLOCK hand-overs of one candidate, with a
gallop pending and with LABEL pending. Its directed split cases
(Top-Level Verification Plan, section 3.1) reach all three kinds and fail
without them. The testbench serves merge streams to both lanes, and
lane_split_merge_return and lane_split_merge_return_within split a donor
right after its merge return, between lanes and within the lane, so the
handed positions of section 12.4's second case are reached in every run. No
lane test reaches a BLOCK hand-over whose recipient needs PRIOR.

The hand-over within the lane of section 12.3 is checked by the assertions
a_split_copy_after_ack, a_split_copy_idle, a_split_copy_next,
a_ctx_take_once and a_split_fill_kill in every lane and top-level run. The directed case
lane_split_take_pick places the recipient's take in a cycle in which a work
item waits in the intake register for its W1 pick (the split model's
TAKE_PICKED case), and lane_split_kill_pick places a kill at the port in the
cycle of a donor pick.

a_hand_last_key and a_hand_returned check the handed positions of both
cases of section 12.4.

The rule of section 9 that a frame write keeps its new bits against the
clear of a refused donor is reached by no test, because the lane does not
bring the two together. The two-lane testbench counts such meetings.

The merge stream engine is built only where a block is a whole line
(BLOCK_IDS = 16). In the four-key build it is instantiated but never offered a
leaf. Leaves with a label bitmap, or with other than two atoms, run as step
operations.

A driver search to its lower bound reads its own block with LOAD before it
gallops, so it costs one line more than the bound of section 3.4 in the worst
case. Every other search starts in the gallop phase from a block that the
context has already compared.

The merge stream engine takes only leaves whose two lists are plain, and a
leaf with a packed atom runs as step operations.

17 Packed list decode
=====================

17.1 Placement
--------------

The decode pipeline (tg_unpack) turns one packed line per cycle into the
form that tg_seek and tg_isect take today: one block of up to 16 IDs laid
out as a line, with ID s in bits ``32*s+31 : 32*s``, its valid mask and the
line's last key, with a few more fields that the step datapath needs. The
line layout is that of the Interface Datasheet, section 4.10, and the rules
that the lane follows for packed atoms are those of the Microarchitecture,
sections 7.5 and 9.5.

tg_unpack sits between the line response's boundary register (stage B) and
P0, in modules of its own. A response passes it when the pending read of
its context is of a packed list and the response is RSP_OK. Every packed
line that the lane reads passes it, for LOAD, ISECT, PRIOR and every SEEK
step, both lines of a paired probe included. RSP_RETRY and RSP_MEMERR
responses carry no line and bypass it, and so does every response of a
plain read. A query set without packed relations therefore reaches P0 in
the same cycles as before, and the plain targets keep their figures. A half
counts as issued until it reaches P0, so a context whose line is in the
decode pipeline or in the join's FIFO is neither quiescent nor between
operations. Lines are kept in the pair buffer in
decoded form, so the ISECT or LOAD that reads a kept line after a FOUND
decodes nothing.

A decoded line and a bypassing response can reach P0 in the same cycle. The
join (tg_unpack_join) then passes the decoded line, which entered the lane
nine cycles earlier, and holds the bypassing response in a FIFO of nine
entries. At most one response enters the lane per cycle, so no window of W
cycles brings more than W + 9 responses to the join, and nine entries never
overflow. A local operation enters P0 only in a cycle in which neither
source has a response. In a query set without packed relations the FIFO
stays empty, and in a mixed one a plain response waits at most nine cycles.

A packed line therefore reaches P0 nine cycles later than a plain one, in
cycle 11 after the response is first high at the port, and a context whose
packed read was picked in cycle 0 can be picked again in cycle 21 plus the
cache latency.

17.2 Decode request
-------------------

Each context holds a decode request in flops, written at P6 with its next
operation, and tg_unpack takes the request of the response's context with
the line at its entry. A context has one operation in flight, and only its
own write-back writes its request, so the request stays the same while a
line of the context is in the pipeline or waits for the second half of a
pair. The request fields (``unpack_req_t``) are listed below.

============== ======== ======================================================
Field          Width    Description
============== ======== ======================================================
packed         1        The pending read is of a packed list
by_target      1        The block handed on is chosen by the target, else by
                        the lower limit
target         33       Target key
lower_valid    1        The lower limit applies (the read is of the line that
                        holds the iterator's position)
lower_block    2        Block of the iterator's position
lower_sub      2        Compare block of the position (slot bits 3:2), used
                        where BLOCK_IDS = 4
============== ======== ======================================================

The request of each operation is listed below.

============================ ========= ========================== ===================
Operation                    Choice    Target                     Lower limit
============================ ========= ========================== ===================
LOAD                         target    Lower bound of the depth   Driver's position
SEEK, check phase            target    Target of the search       Iterator's position
SEEK, gallop or binary step  target    Target of the search       None
ISECT of the same line       target    Lowest open candidate      Iterator's position
ISECT, any other             position  None                       Iterator's position
PRIOR                        position  None                       None
============================ ========= ========================== ===================

17.3 Stages
-----------

The pipeline has UNPACK_STAGES = 9 stages and takes one line per cycle. A
line enters D1 from stage B, and its result leaves the D9 register nine
cycles later towards the join. The stages are listed below, with n(j) the
IDs and w(j) the delta width of block j.

====== ===========================================================================
Stage  Work
====== ===========================================================================
D1     Header fields B, n(j) - 1 and w(j). Header check (B of 0 or above 4, a named block
       with w(j) above 32). Delta field lengths (n(j) - 1) x w(j), a 4-by-6-bit product
D2     Block offsets o(1) to o(4), each 43 + 32j plus the lengths before it, as a carry-save
       sum and one 12-bit add, since o(4) reaches 3951 with widths of up to 63
D3     Fit check of the whole 12-bit o(B) against 512. Each block's bits moved down to bit 0
       by a 512-bit shift by the low nine bits of o(j), whose result is used only when the
       line passes the checks
D4     Field extraction: each block's first key and its 15 delta fields at
       32 + (i - 1) x w(j), each by a select over the 33 widths (six mux levels), with the
       deltas beyond n(j) - 1 and the blocks beyond B forced to zero
D5     Per block, the first key, the 15 deltas and n(j) - 1 reduced to two words by a tree
       of 3:2 compressors (17 operands, six levels). With BLOCK_IDS = 4, the same for the
       keys of slots 3, 7 and 11
D6     Last key of every block by one 37-bit add, the final add of the block's adder tree.
       With BLOCK_IDS = 4, the keys of slots 3, 7 and 11 by three more adds per block
D7     Checks over the blocks below B only: a last key above 0xFFFFFFFF, and a first key
       of block j not above the last key of block j - 1, for j from 1 to B - 1. Block
       choice among the blocks below B: by target, the first block at or after the lower
       limit whose last key reaches the target, or block B - 1 when none does; by
       position, the block of the lower limit. Line first key, line last key, and the last
       key of the block before the chosen one
D8     The chosen block's first key and deltas selected, and each of its 16 keys (first
       key plus deltas 1 to i plus i) reduced to two words by a tree of 3:2 compressors
D9     The 16 keys by one 37-bit add each, cut to 32 bits, the valid mask (slots below
       n of the chosen block), and the output register
====== ===========================================================================

Blocks beyond B and deltas beyond a block's count are zero from D4 on, so
every block's tree and the prefix sums of D8 need no count-dependent
operand select. Only the last key of D6 is needed for the checks and the
choice, and only the chosen block's keys are formed, so D8 and D9 hold one
prefix sum network and not four.

17.4 Timing
-----------

The clock period is 1739 ps at the ASAP7 slow corner, and a 32-bit
carry-propagate add takes about 1.1 ns there with its register. No stage of
tg_unpack holds more than one carry-propagate add or magnitude compare, and
the widest is 37 bits (D6, D7 and D9, where the compares of D7 run side by
side ahead of a four-way priority pick). The other stages hold logic that is
shallower than such an add: the 4-by-6-bit product of D1, the 12-bit sums of
D2, the nine mux levels of the shift of D3 and the six of the 33-way select
of D4. A 3:2 compressor level costs one full-adder delay, which the
library's FAx1 sum output gives as about 120 to 130 ps at the slow corner,
so the six levels of D5 take about 750 ps, and those of D8 behind a four-way
select come to about one 32-bit add. Both fit the period. These figures are
estimates from the cell tables, and the synthesis of tg_lane alone at 1739
ps is the check.

Joining D5 to D6, or D8 to D9, would put six compressor levels in series
with a 37-bit add, which the 1.1 ns figure leaves no room for, and forming
the block sums and the prefix sums by pairwise adds would take four stages
each. Nine stages are therefore the fewest that keep one add per stage. The
Microarchitecture, section 7.5, counts their nine cycles in the loop of a
packed operation.

A count of the logic before synthesis gives about 18,000 two-input mux
equivalents for the shifts of D3, about 63,000 for the selects of D4, about
6,600 full adders for the compressor trees, 20 adds of 37 bits and about
14,000 flops. The selects of D4 dominate, and they are the first place to
look if the lane grows past its budget.

17.5 Block4 build
-----------------

With BLOCK_IDS = 4 the decoded block is cut into compare blocks as a plain
line is. The image that tg_unpack hands on holds the chosen block's 16 keys,
and ``sub`` names the compare block of four slots that tg_seek and tg_isect
take from it, as the low bits of a block index select a compare block of a
plain line. By position, ``sub`` is the compare block of the position (slot
bits 3:2). By target, D6 also forms the keys of slots 3, 7 and 11 of every
block, and D7 chooses the first compare block at or after the lower limit
whose last valid key (slot 4c + 3, or the block's last key) reaches the
target, passing over compare blocks that hold no ID of the block, so a probe still reaches the target exactly when its line's last
key does. A packed position keeps its form (line x 64 + block x 16 + slot),
and an iterator steps through the compare blocks of the decoded block before
it moves to the next block. Seeks over packed lists gallop over lines in
this build too.

17.6 Ports
----------

The ports of tg_unpack are listed below.

=========== ====== ================ ===============================================
Port        Dir    Type             Description
=========== ====== ================ ===============================================
clk         in     logic            Clock
rst_n       in     logic            Synchronous reset, active low
in_valid    in     logic            A packed RSP_OK response from stage B
in_ctx      in     CTX_W bits       Context of the response
in_half     in     logic            Half of the response
in_line     in     logic [511:0]    Line data
in_req      in     unpack_req_t     Decode request of in_ctx
out_valid   out    logic            Result present, nine cycles after ``in_valid``
out_ctx     out    CTX_W bits       Context
out_half    out    logic            Half
out_line    out    logic [511:0]    Image of the block handed on, ID s in bits 32s+31:32s, zero beyond its count
out_dec     out    unpack_t         Fields of the line and the block handed on
=========== ====== ================ ===============================================

The pipeline has no backpressure and keeps no state between lines, and
``out_valid`` is low during reset and in the nine cycles after it. The
fields of ``unpack_t`` are listed below. They travel with the step record
from P0 to P2 and are kept with the line in the pair buffer, whose word
grows from 512 to 640 bits.

============= ====== ============================================================
Field         Width  Description
============= ====== ============================================================
valid         16     Slots below the chosen block's count
line_first    32     First key of the line (block 0, slot 0)
line_last     32     Last key of the line (block B - 1)
prev_last     32     Last key of the block before the chosen one, for a prior key
block         2      Chosen block
sub           2      Chosen compare block, zero where BLOCK_IDS = 16
count         5      IDs of the chosen block, 1 to 16
blocks        3      B, the blocks of the line
last_block    1      The chosen block is block B - 1
bad_header    1      Header check of D1 or fit check of D3 failed
bad_key       1      The last key of a block below B lies above 0xFFFFFFFF
bad_order     1      For a block j from 1 to B - 1, its first key is not above the last key of block j - 1
============= ====== ============================================================

When bad_header is set, the other fields are undefined and only the error
is used.

17.7 Packed lines in tg_seek, tg_isect and the list checker
-----------------------------------------------------------

tg_seek and tg_isect each get a ``packed`` input from the step record and
the ``unpack_t`` of each line (``dec_a`` and ``dec_b`` for tg_seek, ``dec``
for tg_isect). For a plain operation they work as in sections 3 and 4. For
a packed one the rules below replace the position arithmetic, and the key
compares, priority encoders and stage count stay as they are.

============================= =====================================================================
Item                          Packed operation
============================= =====================================================================
Block index of the state      Line index (position bits 39:6). The last line is L = (end_pos - 1) >> 6
Keys of a probed line         Cut from the image by ``dec.sub``, not by the probe's low bits
Valid positions               ``dec.valid``, less the slots below the slot of from_pos when the
                              line, block and compare block are those of from_pos
First key reaches the target  ge of slot 0 with ``dec.block`` and ``dec.sub`` zero, since the block
                              handed on is block 0 exactly when the line's first key reaches the target
FOUND position                line x 64 + ``dec.block`` x 16 + slot in the block
Prior key                     The key before the found slot in the image, or ``dec.prev_last`` at
                              slot 0 of a block other than 0, so prior_valid is clear only at the
                              first position of a line
list_end (tg_isect)           ``dec.last_block``, the line is L, and the compare block holds the
                              block's last ID
============================= =====================================================================

The list checker (tg_err_lane) takes the same inputs and, for a packed
line, flags it when bad_header, bad_key or bad_order is set, or when the
line lies wholly at or after the iterator's position, the iterator's last
key is valid, and ``dec.line_first`` is not above it. The in-block order
compare is not used, because the keys of a block rise by construction and
an overflow is caught as bad_key. The line lies wholly at or after the
position when its index is above the position's line, or equal to it with
the position at the line's first slot, which tg_step_frames forms at P2 from the
position and the line of the read. The second line of a paired probe is
also flagged when its ``dec.line_first`` is not above the ``dec.line_last``
of the first line (section 11). The probes of a packed search are lines, so
the two lines of a pair are always distinct.

17.8 Frame, scratch and beats
-----------------------------

Each iterator of the frame (section 9) gains the last key of the line that
holds its position (32 bits) and its valid bit, so an iterator is 186 bits
and a frame 1447 bits with BLOCK_IDS = 16. The write-back of LOAD and ISECT
of a packed atom sets them from ``dec.line_last`` when the new position lies
in the decoded line, and clears the valid bit when it moves into another
line. A SEEK that finds a key clears the valid bit, because the found line
may be one read in an earlier step, and the compare of the found block,
which reads that line with its fields from the pair buffer, sets it again.
ENTER and OPEN clear it. The ITER beat of a
hand-over (section 12.6) carries the two fields above the begin, at bits
185:153, and COPY copies them with the frame. For a HALF or REST hand-over
of a packed driver the prior position of the head beat is the first
position of the line before the handed start, and PRIOR takes that line's
``dec.line_last``. The seek scratch keeps its fields, with line indices in
its block fields for a packed search.

17.9 Modules and checks
-----------------------

The modules of the decode pipeline are listed below.

================= ==============================================================
Module            Contents
================= ==============================================================
tg_unpack         Pipeline wrapper, valid and tag registers, D1 to D9
tg_unpack_head    D1 and D2: header fields and checks, lengths, block offsets
tg_unpack_fields  D3 and D4: fit check, block shifts, field extraction
tg_unpack_sum     D5 and D6: one compressor tree and final add per block
tg_unpack_pick    D7: key checks, block choice, line keys
tg_unpack_keys    D8 and D9: prefix sum of the chosen block, valid mask, output
tg_unpack_join    Join of decoded and bypassing responses at P0, with its FIFO
================= ==============================================================

The lane checker gains the properties below.

====================== =========================================================
Property               Meaning
====================== =========================================================
a_unpack_join          The join FIFO never holds more than nine responses, and
                       a decoded line is never held
a_unpack_request       A context's decode request does not change while a line
                       of the context is in the pipeline or kept for its pair
a_packed_inside        Every packed line read lies in ``[begin, end)`` of its
                       list, counted in lines
a_packed_last_line     A valid line last key belongs to the line that holds the
                       iterator's position
a_seek_cost            Extended to packed searches: at most one line read when
                       the target lies at or below the kept line last key, and
                       otherwise at most ``2*ceil(log2(d)) + 2`` reads for a key
                       found d lines past the line of the iterator's last key
====================== =========================================================

These properties are in tg_lane_packed_chk, bound to tg_lane from
``rtl/lane/lane_chk.f``. The packed seek cost is named a_seek_cost_packed
there, and a_unpack_join_p0 also checks that a decoded line reaches P0 in
the cycle after it leaves the decoder, with its context and half.
a_packed_inside compares the line address of each read, kept from its
request, with the list's neighbor base and its begin and end lines, so it
does not rely on the probe that formed the address. a_packed_last_line is
checked at every write-back of LOAD, ISECT, SEEK, ENTER and OPEN that changes
an iterator's position line or line last key. Hand-overs are left out.

The tests that the change adds are a testbench of tg_unpack alone, with
random lines of every block count and every width from 0 to 32, malformed
headers and keys above 0xFFFFFFFF, against a decoder written in the
testbench from the Interface Datasheet, and packed cases of the seek
testbench at every gap from 1 to 2^20 IDs and every start position, against
the packed bound of the Interface Datasheet, section 4.12.

=====================================
Tanager-WCOJ Microarchitecture
=====================================

1 Design
========

Tanager-WCOJ runs leapfrog triejoin for up to four graph-pattern queries at
once over CSR adjacency lists in HBM. The host places a 64-byte descriptor in
a ring and writes the ring's producer index. The block fetches the descriptor
and its plan, copies the plan into every unit, and cuts the root variable's
key range into chunks. Each chunk runs as a depth-first search in one iterator
context. A context advances by issuing one operation at a time into its lane's
pipeline, which reads a line through the shared adjacency cache and then runs
a galloping seek step or a block compare on it. Results leave as packed tuples
or an exact count through one AXI4 write port, and a completion record ends
every query.

The block diagram below shows the units and the paths between them. Every
unit also receives the plan broadcast and the per-query active, epoch and kill
signals. These, the read counts from tg_mem to tg_regs and the error events
from tg_out are left out of the drawing.

::

       AXI4-Lite slave                                   irq
             |                                            ^
     +-------v--------------------------------------------+-----+
     | tg_regs   registers, doorbells, counters, interrupt      |
     +---+-------------------+----------------------------------+
         | settings          | abort
     +---v-----+  kill,   +--v------+  error events
     | tg_cmd  |<---------| tg_err  |<--------------+
     +-+--+--+-+  status  +---------+               |
       |  |  ^                                      |
       |  |  | drained  +---------+  work items  +-+-------------+
       |  |  +----------| tg_disp |------------->| tg_lane       |
       |  |             |         |<-------------|  x LANES      |
       |  |             +----^----+  idle, busy  | tg_ctx        |
       |  |                  |                   | tg_seek       |
       |  |                  | chunk finish      | tg_isect      |
       |  |                  |                   | list checker  |
       |  |                  |                   +--+----+----+--+
       |  |                  |         line reads   |    |    |
       |  |                  |         +------------v-+  |    |
       |  |                  |         | tg_cache     |  |    |
       |  |                  |         +------+-------+  |    |
       |  |                  |  misses, fills |  streams |    |
       |  | plan reads       |         +------v----------v-+  |
       |  +--------------------------->| tg_mem            |  |
       |                     |         +---------+---------+  |
       | flush, records      |                   |            | results
       |                +----+-----+             |            |
       +--------------->| tg_out   |<-------------------------+
                        +----+-----+             |
                             |                   |
                     AXI4 write master   4 x AXI4 read masters

1.1 Feature state
-----------------

The specification covers the full feature set of the requirements. The
table below gives the state of each feature.

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - Feature
     - State
     - Notes
   * - Descriptor fetch, validation, plan load, completion records
     - Built
     - Section 6
   * - Root chunking across lanes and queries
     - Built
     - Section 9.1
   * - Contexts, galloping seek, block intersection, inequality filters
     - Built
     - Section 7
   * - Adjacency cache and read ports
     - Built
     - Section 8
   * - Tuple and count forms, unordered
     - Built
     - Section 10.1
   * - Query errors, host abort and kill
     - Built
     - Section 12
   * - Range splitting of busy contexts
     - Built
     - Section 9.2, with the forms HALF, REST, SURV and BLOCK
   * - Split within the donor's lane
     - Built
     - Section 9.2, by COPY and CUT from frame to frame
   * - Leaf merge stream engine
     - Built
     - Section 7.4. Built where a block is a line (BLOCK_IDS = 16)
   * - Ordered mode
     - Built
     - Section 10.3
   * - Grouped counts
     - Built
     - Section 10.2, in both modes
   * - LIMIT
     - Built
     - Section 10.1, in tuple form
   * - Label bitmap
     - Built
     - Section 7.2
   * - Packed neighbor lists, decoded in the lane's seek path
     - Built
     - Sections 7.5 and 9.5, and the Lane datasheet, section 17. A leaf
       with a packed atom runs as step operations, not on the merge stream
       engine

2 Clock and reset
=================

The block has one clock, ``clk``, at 575 MHz (1.74 ns) at the ASAP7 slow
corner, and one synchronous active-low reset, ``rst_n``, shared with the AXI
peers. Reset clears every control state, abandons every query and every
transaction in flight, and leaves every VALID and READY output low while it is
asserted. Because the AXI peers are reset with the block, no response to an
earlier transaction is expected after reset. A register access in the first
cycle after reset completes normally. Plan tables, frame RAMs and data paths
carry no reset, and every read of them is qualified by a reset control bit
(a slot's active bit, a context's state, a line's valid bit), so nothing
relies on initial values.

3 Build parameters
==================

The build is set by five defines that the package ``tg_pkg`` reads. One file
list per build under ``rtl/`` sets them and includes ``rtl/tg_sources.f``.
The default build is the shipped one, and the pnr build is the one that the
layout flow takes. The builds are listed below.

=============== ======= ===== ===== ==== ====== === =======================
Define          Default lane1 lane2 ctx4 block4 pnr Meaning
=============== ======= ===== ===== ==== ====== === =======================
TG_LANES        8       1     2     1    1      2   Lanes
TG_CTX_PER_LANE 32      32    32    4    32     8   Contexts per lane
TG_BLOCK_IDS    16      16    16    16   4      16  IDs per compare block
TG_CACHE_KIB    512     64    64    64   64     64  Cache data in KiB
TG_STREAM_LINES 128     128   128   128  128    64  Lines per stream buffer
=============== ======= ===== ===== ==== ====== === =======================

The file lists are ``rtl/tg_default.f``, ``rtl/tg_lane1.f``,
``rtl/tg_lane2.f``, ``rtl/tg_ctx4.f``, ``rtl/tg_block4.f`` and
``rtl/tg_pnr.f``. The parameters below are fixed in every build.

============== ===== ====================================================
Parameter      Value Meaning
============== ===== ====================================================
LEVELS         6     Join variables, and stack depths per context
QUERIES        4     Query slots
RELATIONS      8     Relations per query
ATOMS          4     Atoms per variable
MAX_OPENS      4     Atoms that one variable may select
CACHE_BANKS    16    Cache banks
CACHE_WAYS     8     Ways per set
CACHE_MSHRS    16    Miss holding registers per bank
MSHR_WAITERS   4     Requests waiting on one MSHR
READ_PORTS     4     AXI4 read masters
PORT_TAGS      64    Outstanding bursts per read port
BURST_MAX      8     Longest read burst, in lines
STREAMS        2     Stream buffers per lane
RESULT_CREDITS 2     Result credits per query and lane
SEEK_RATIO     16    List length ratio above which an atom gallops
CMD_READS      8     Outstanding descriptor and plan reads
============== ===== ====================================================

The cache holds CACHE_KIB x 16 lines in CACHE_LINES / 128 sets per bank,
which is 64 sets in the default build and 8 in a 64 KiB build. A line is 64
bytes, or LINE_IDS = 16 vertex IDs, in every build. Keys are 32 bits, and a
key bound that can exceed 0xFFFFFFFF (for example x+1) is carried with 33
bits. List positions are 40 bits, and counts are 64 bits.

ROOT_AHEAD bounds how far the root chunks of an ordered query run ahead of
its first root chunk not yet committed (section 9.4). It is derived in
``tg_pkg`` from the window share and the build's contexts as WIN_SHARE / 96,
at least 1 and at most CTX_TOTAL / 2. The root chunks handed out ahead of
the head store their results in the window until they become the head, and
the division leaves each of them room for 96 entries of the share before
the share fills. The upper limit keeps half the contexts for split pieces.
The divisor was set by measurement on the default build. In runs of
top_default_ordered_dense (section 13) on the testbench before its ordered
hand-out tests were added, the ordered listing took 5.23 times the unordered
cycles at ROOT_AHEAD = 1 and 6.11 at 4, while the first ordered query of
top_default_ordered took twice as long at 1 as at 4, so 4 was kept. The
present testbench draws other random streams for the host and the memory,
and gives 8.77 times at 4 with the split gate of section 9.4 (README,
section 2). A testbench can set the define ``TG_ROOT_AHEAD`` to replace the
derived value. No build file list sets it. The values per build are listed
below.

======= ========= ========= ==========
Build   CTX_TOTAL WIN_SHARE ROOT_AHEAD
======= ========= ========= ==========
default 256       384       4
pnr     16        48        1
lane1   32        96        1
lane2   64        96        1
ctx4    4         48        1
block4  32        96        1
======= ========= ========= ==========

4 Units
=======

Every unit is a module tree with the ``tg_`` prefix. Units connect through
SystemVerilog interfaces with modports, and ``tg_top`` has flat ports only.
The units are listed below.

.. list-table::
   :header-rows: 1
   :widths: 14 10 76

   * - Unit
     - Count
     - Job
   * - tg_regs
     - 1
     - AXI4-Lite registers, ring indices, doorbell, abort, interrupt, per-query
       cycle, read and count registers, per-lane busy counters
   * - tg_cmd
     - 1
     - Descriptor fetch and validation, plan fetch and broadcast, query slot
       allocation and epochs, query end and completion records
   * - tg_err
     - 1
     - Per-query error status (first error wins), host abort, kill fan-out
   * - tg_disp
     - 1
     - Root cursors, chunk hand-out across queries and lanes, live-chunk
       counts, drain detection
   * - tg_lane
     - LANES
     - One lane: tg_ctx and tg_step, with its own plan table
   * - tg_ctx
     - per lane
     - Context states and summaries in flops, work intake, scheduler, line
       requests, result credits and result queue, error events
   * - tg_step
     - per lane
     - Frame, seek scratch and paired-line RAMs, the step datapath with
       tg_seek, tg_isect and two list checkers, and write-back decisions
   * - tg_seek
     - per lane
     - One galloping step per operation: compares across a line and a priority
       encoder, in three stages
   * - tg_isect
     - per lane
     - All-pairs compare of a candidate block and a list line, in three stages
   * - tg_err_lane
     - two per lane
     - List checker: strict order of every list line, against the
       iterator's last key and between the two lines of a paired probe, and
       offset bounds
   * - tg_cache
     - 1
     - 16-bank, 8-way, non-blocking, read-only cache with a lane crossbar and
       16 MSHRs per bank
   * - tg_mem
     - 1
     - Four read ports, 64 tags per port, 4 KiB burst split, fill and command
       read routing, stream prefetch, read counts
   * - tg_out
     - 1
     - Result intake and credits, tuple packer, counts, output ring writes,
       flush, completion record writes, chunk finish notices

Each unit that needs the plan keeps its own copy in a ``tg_plan_table``, which
the plan broadcast writes before the slot turns active.

5 Internal interfaces
=====================

Every interface file is in ``rtl/common``, and every interface carries a
``mon`` modport where a checker watches its handshakes. A transfer on a
valid and ready pair happens in a cycle where both are high. Channels with
valid only (plan, error events, finish notices, read counts, fills to the
lane) are accepted in the cycle they are valid. The interfaces are listed
below.

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Interface
     - Modports
     - What travels on it
   * - tg_csr_if
     - regs, cmd, out, err, cache
     - Settings from tg_regs (enable, ring bases and sizes, producer and
       consumer indices, abort, invalidate, and each slot's cycle and read
       counters for the completion record), and status back (descriptor
       consumer and completion producer indices, slot states, statuses and
       tags, completion event, fatal flag, output producer indices, counts,
       invalidate busy, lane busy)
   * - tg_plan_if
     - cmd, unit
     - Plan records (query, relation or variable) broadcast by tg_cmd, one per
       cycle
   * - tg_ctl_if
     - cmd, err, unit
     - Per slot, active and epoch from tg_cmd, and kill with the first error's
       status and address from tg_err
   * - tg_cmd_rd_if
     - cmd, mem, mon
     - Descriptor and plan line reads under CMD_READS tags, with a flag that
       says whether the line counts toward a query's reads, and their data
       with an error flag
   * - tg_work_if
     - disp, lane, mon
     - Work items to one lane (query, epoch, chunk, root key range
       [lo, hi), or a split item with its group slot), the hand-over beats
       that follow a split item, and the lane's idle context count, busy
       flag and per-query holding flags
   * - tg_split_if
     - disp, lane, mon
     - Split requests to one lane (query, epoch, new chunk, group slot,
       target lane) and their replies, the lane's hand-over beats, and its
       per-query splittable flags, remaining work, donor classes and
       waiting flags
   * - tg_line_if
     - lane, cache, mon
     - One line read per lane per cycle (line, query, tag), and one response
       per lane per cycle (tag, OK, RETRY or MEMERR, data)
   * - tg_fill_if
     - cache, mem, mon
     - Four miss channels from the cache (line, query, bank, MSHR) and four
       fill channels back (bank, MSHR, error flag, data)
   * - tg_stream_if
     - lane, mem, mon
     - Stream open (stream, query, first line, length), close, and per-stream
       line data with an error flag, for the merge stream engine
   * - tg_result_if
     - lane, out, mon
     - Result entries from one lane (block, count or finish, with query,
       epoch, chunk, depth, bound prefix, keys, mask and count), and credits
       returned per query
   * - tg_finish_if
     - out, disp
     - Chunk finish notices, sent by tg_out once it holds every result of
       the chunk, group slot returns, and root chunk appends from tg_disp
   * - tg_flush_if
     - cmd, out
     - Flush of one query (last partial line, wait for write responses) and
       its answer (tuples counted, LIMIT reached, write error), and
       completion record writes with their write response
   * - tg_err_if
     - src, err
     - Error events (query, status code, address) from each lane and from
       tg_out
   * - tg_read_count_if
     - mem, regs
     - Per read port, the query and the number of lines of each burst
       issued, for the read counters

A few per-query signals are flat wires in ``tg_top``, listed below.

=========== ========== ======= ========================================================
Signal      From       To      Meaning
=========== ========== ======= ========================================================
drained     tg_disp    tg_cmd  The query's cursor is used up and no chunk is live
out_stalled tg_out     tg_disp The query's output is back-pressured
root_base   tg_out     tg_disp Root chunks of the ordered query committed, CHUNK_W bits per query
quiet       every unit tg_cmd  AND of the quiet flags of tg_disp, tg_out, tg_mem and every lane
lane_busy   tg_lane    tg_regs Any context of the lane holds work
=========== ========== ======= ========================================================

6 Query life cycle
==================

tg_cmd fetches descriptor DESC_CONS while the block is enabled, the ring is
not empty, a query slot is free and no fatal error has occurred. The
descriptor's own fields are checked first. A descriptor that passes takes the
lowest free slot, whose epoch then changes, and all of its plan lines are
read at once. The plan's atoms, masks and base addresses are checked next,
one record per cycle. A fault in either step is answered by a completion
record with slot 0xFF, and a slot taken for the plan returns to free without
starting a query. A plan that passes is broadcast to every plan table, one
record per cycle, with the root range already clipped to N of every relation
that the root variable selects. The slot then turns active, and tg_disp
starts handing out its root range.

The slot states below are seen in Q_STATE.

========= ===== ==========================================================
State     Value Meaning
========= ===== ==========================================================
QS_FREE   0     No query
QS_LOAD   1     Plan being read, validated and broadcast
QS_RUN    2     Search running
QS_DRAIN  3     Killed by an error or abort, waiting for every unit to go quiet
QS_FLUSH  4     tg_out writing the last line and collecting write responses
QS_RECORD 5     Completion record being written
========= ===== ==========================================================

A query ends normally when tg_disp reports it drained. A killed query ends
when every unit reports it quiet. In both cases tg_cmd latches the slot's
error status and asks tg_out to flush the query. It then waits until the slot
is quiet, writes the completion record through tg_out's write port, and frees
the slot once the record's write response has returned and the slot is still
quiet. tg_mem reports a query quiet only when no counted read burst of it is
outstanding, so the record follows the last beat of every read of the query. Because the status is latched
when the flush starts, an abort or error that arrives later does not change
it. Records are written one at a time, in the order in which slots reach
QS_RECORD. An error response on a completion record write sets the fatal
status and its interrupt, and then no further descriptor is fetched and no
further record is written until reset.

7 Lane operation
================

7.1 Contexts and frames
-----------------------

A context holds one search. Its stack has one frame per depth, and each
depth's frames sit in a RAM of their own per lane, so one operation can read
or write the frames of several depths in a cycle. A frame holds the bound key,
the candidate block (BLOCK_IDS keys and their driver position), the survivor,
unresolved and label-pending masks, the driver atom, the two bounds from the
inequality masks, and for each atom its list's begin, end, current position
and last key. A binding that opens a list for a later depth writes the list's
begin and end into that depth's frame. Every entry to a depth restarts each of
its atoms at its list's begin, because a list opened two or more depths up is
reused by every sibling binding in between. Positions and keys never decrease
within one entry of a depth. A summary per context in flops (state, query,
epoch, chunk, depth, next operation, its line addresses, the lines still to
issue and to receive, and the count) feeds the scheduler, so nothing searches
a RAM. For range splitting the summary also holds the shallowest splittable
depth and the log2 of the remaining work.

7.2 Search step
---------------

At each depth the driver is the atom with the shortest list when the depth is
entered, and it stays fixed for that entry. The bounds that the greater-than
and less-than masks give clip the driver's range. One step loads the driver's
next block of candidates into the frame. Each other atom in turn resolves the
unresolved candidates against its list. An atom whose list is more than
SEEK_RATIO = 16 times longer than the driver's remainder gallops to the first
unresolved candidate (seek mode), and any other atom advances one line (merge
mode). One compare resolves every candidate up to the last key of the list
line. Candidates that survive every atom and the not-equal mask are bound in
key order.

A binding opens every list that it selects. A key at or above a relation's N
selects an empty list with no read, and any other key reads its two offsets.
A binding is rejected when one of its lists is empty. At the last depth the
survivors leave as one result block (bound prefix, keys and mask), or add to
the context's count, and otherwise the context descends. When the variable
has a label bitmap, the surviving candidates are also checked against it,
one bitmap line per operation, and a key at or above the bitmap's length
fails.

7.3 Galloping seek
------------------

A seek starts from the iterator's current block. When that block holds no
key at or above the target, the exponential phase probes blocks 1 and 2
ahead as a pair, then 4 and 8, then 16 and 32, and so on, each clipped to the
list's last block, until a probed block reaches the target. A binary search
between the last two probes follows, one block at a time. A pair costs two
reads, and at most one probe per seek is wasted. The lines that a seek reads
stay in the lane's paired-line RAM, so the block found is compared without a
second read. With BLOCK_IDS = 16 a block
is a whole line, and with BLOCK_IDS = 4 a line holds four blocks. tg_seek
compares a block against the target in parallel and priority-encodes the
first position at or above it, in three stages, and tg_isect compares a
candidate block with a list block all pairs at once, also in three stages.
Every add on block indices and positions of a seek step, those that form
the next step's probes included, is taken in its first stage, so the later
two hold only compares, masks and selects. Neither keeps state between operations, so the context carries the
search state from one step to the next.

7.4 Pipeline
------------

The scheduler picks contexts round robin and issues one operation per cycle. A
context whose next operation needs memory sends its line reads to the cache,
one per cycle, and one that does not (a bind, an entry to a depth, an emitted
block or a finish) goes straight to the step datapath. A line response, in any
order, carries the operation into the step datapath, which reads the frames,
runs tg_seek or tg_isect and the list checkers, and decides the context's next
operation at write-back. The line tag names the context and, for a paired
probe, which of the two lines it is. The first line of a pair waits in the
lane's paired-line RAM until the second arrives. Each context has one
operation in flight, so 32 contexts cover the hit loop and keep many misses
outstanding. A response of RETRY makes the context re-issue the same operation
later. A miss costs the context the memory latency plus at most 16 cycles.
Every line that reaches the lane passes the list checker before it is used.

A leaf depth with exactly two atoms, both lists at least 8 lines long and in
merge mode and no label bitmap, goes to the lane's merge stream engine when
the engine is free. tg_mem then streams both lists in order into the lane's
two stream buffers with bursts of up to 8 lines, and the engine advances one
line per cycle. Each stream buffer sustains one write and one read per
cycle. The advance decision is a single 32-bit compare of the two lines' last
keys, and the 16-by-16 compare runs behind it in three stages. The engine
applies the bounds and the not-equal mask, and sends result blocks through
the lane's result queue or adds to the context's count. When the remainder
of the other list grows past SEEK_RATIO times the driver's, the engine hands
the context back to the step operations at the next line of each list, where
the other list is searched in seek mode. A memory error or a list order error
in a streamed line ends the query, and the engine closes both streams on
every end. A stream is never split. The engine has its own compare array, so
a merge held on output keeps nothing that the step operations need. Leaves
with a label bitmap are not merged.

7.5 Packed lists
----------------

A packed relation (Tanager-WCOJ Interface Datasheet, sections 4.9 to 4.12)
is searched by the same contexts and operations as a plain one. Its lines
pass the lane's decode pipeline on their way from the cache to the step
datapath, and the rules below change for its atoms. The format is taken per
atom from the plan table, because a query can mix plain and packed
relations, also among the atoms of one variable. A query whose relations are
all plain runs exactly as in release 1.0, with its plain lines bypassing the
decode pipeline.

An iterator over a packed list keeps its begin, end and position as packed
positions (line x 64 + block x 16 + slot). OPEN sets the begin and end to 64
times the two offsets, and the line address of a position is the neighbor
base plus the position shifted down by six instead of four. Each iterator
also keeps the last key of the line that holds its position, with a valid
bit, so that a later target at or below it is known to lie in that line
without a probe. Every write-back that decodes that line for the iterator
sets it, and a move of the position into another line clears it. A SEEK
that finds a key clears it too, and the compare of the found block, which
reads that line from the pair buffer, sets it again (Lane datasheet,
section 17.8).

The last key of a packed iterator is the key just before its position, or
at the first position of a line possibly an earlier key of the list. A
compare that leaves candidates open therefore moves the position past the
compared block at once, to the next block of the line or to the first
position of the next line, and sets the last key to the block's last key. A
plain iterator instead keeps its position at the compared block until its
gallop ends (section 9.2).

LOAD and ISECT step one block at a time, and the decode pipeline reports
with each block whether it is the last of its line. With BLOCK_IDS = 4 a
step first moves through the compare blocks of four slots inside the decoded
block. After an ISECT that leaves candidates open, the next operation of a
packed atom depends on the lowest open candidate, as listed below.

=============================================== ================================================
Lowest open candidate                           Next operation
=============================================== ================================================
At or below the kept last key of the line       ISECT of that line, whose block the decode
                                                pipeline picks by the lowest open candidate
Above it, seek mode                             SEEK, gallop from the compared line, with the
                                                position moved to the first position of the
                                                next line and the line's last key as the
                                                iterator's last key
Above it, merge mode                            ISECT of the first block of the next line,
                                                with the position moved there and the line's
                                                last key as the iterator's last key
=============================================== ================================================

The ISECT of the first row passes over the blocks whose last key lies below
the lowest open candidate, and those hold no key that an open candidate can
match.

The compared line may be the list's last. A lowest open candidate above its
last key then lies beyond the list, so the open candidates are dropped and
the entry of the depth ends, as when a seek reaches the end of the list.
Because the position moves to the next line in the last two rows, that
line's first key is checked against the compared line's last key.

A seek over a packed list runs in lines. The block indices of the seek
state are line indices, each probe reads one line, and a pair reads two. For
every line that a seek reads, the decode pipeline hands on the first block
at or after the iterator's position whose last key reaches the target, or
the line's last block when none does. A probed line therefore reaches the
target exactly when its last key does, which tg_seek sees as a valid key of
the block at or above the target. The block of the landing line is the one
that holds the key found, and it is kept in the pair buffer like a plain
line, so the ISECT or LOAD after a FOUND reads no memory. The driver's LOAD
is a check-phase step with the lower bound as its target, so it takes the
block that holds the first key at or above the bound, and gallops from its
line when the line's last key lies below the bound. The seek cost is given
in the Interface Datasheet, section 4.12.

The driver choice at ENTER and the merge or seek choice compare lengths in
lines whenever one of the lists compared is packed. A packed list's length
is its end line less its begin line, and its remainder runs from the line
of its position (for the driver, of the first position of its current
block) to its end line. A plain length or remainder of n IDs counts as
ceil(n/16) lines. Lists that are all plain are compared in IDs as before,
so the choices of a plain query do not change.

The merge stream engine takes only leaves whose two lists are plain. A leaf
with a packed atom runs as step operations, and the README lists this as a
limit.

The list checker checks every packed line that the lane reads, probes and
PRIOR reads included, from what the decode pipeline forms. It checks the
header, every block's last key against 0xFFFFFFFF, and each block's first
key against the last key of the block before it in the line. When the whole
line lies at or after the iterator's position (a line beyond the position's
line, or the position's own line with the position at its first slot), it
also checks the line's first key against the iterator's last key. A line
read at a position inside it needs no such check, because the key before the
position lies in that line and the block checks cover it. The second line of
a paired probe is also checked against the first, its first key against the
first line's last key, as over a plain list. Each fault raises
ST_LIST_ORDER with the line's address. The offsets of a packed list are
checked at OPEN as plain ones are, against E in lines, and a fault raises
ST_BOUNDS before any line of the list is read.

A packed line spends nine cycles in the decode pipeline (Lane datasheet,
section 17) and joins the step pipeline at P0. The hit loop of a packed
operation is therefore 27 cycles, against 18 for a plain one (12 cycles and
the six-cycle cache hit). 32 contexts cover it, since 27 contexts with a
packed operation each keep the lane issuing one operation per cycle. A miss
costs the memory latency plus at most 25 cycles instead of 16. The four
contexts of the ctx4 build cover neither loop. They issue at most 4
operations in 18 cycles over plain lines and 4 in 27 over packed ones, so a
packed query there can take up to 1.5 times the cycles of the same query
over plain lists, and the cycle limits of the ctx4 tests must allow it.

A kill finds a context whose packed line is in the decode pipeline as it
finds one whose line is at the cache. The half stays issued, so the context
is neither quiescent nor idle and cannot be a split donor. The pipeline
keeps no per-query state, delivers the line to P0 as usual, and the
operation runs to its write-back, where it is dropped with no message, event
or count. The context then stops. Its decode request cannot change
meanwhile, because only its own write-back writes it, and the slot's quiet
flag stays low until the line has left the pipeline, so no line of a killed
query reaches a later query in the slot.

8 Memory system
===============

8.1 Adjacency cache
-------------------

tg_cache serves line reads from the lanes. It has 16 banks selected by the XOR
of every four-bit group of the line address, so that lists laid out on a
power-of-two stride spread over the banks. Each bank has 8 ways with tree
pseudo-LRU, one-port tag and data RAMs, so it starts one lookup or one fill
per cycle, and 16 MSHRs of up to MSHR_WAITERS = 4 waiters each. A crossbar,
registered on both sides, takes one request per lane per cycle and returns
one response per lane per cycle. A hit returns its line six cycles after the
request handshake.

A lookup that misses allocates an MSHR or joins the pending MSHR of the same
line. A bank with no free MSHR, or a line whose MSHR has no free waiter
slot, answers RETRY at once, so a full bank never blocks a lane. Each new
MSHR sends one miss, on whichever of the four miss channels is free, and the
fill returns on the channel of the read port that carried it. Fills win over
every other operation of the bank. A fill installs its line and closes its
MSHR, and the waiters are then replayed through the bank pipeline as
lookups, one per cycle, so every response leaves from the same stage. A fill
with a read error installs nothing, and every waiter is answered MEMERR.
Each lookup holds a response credit, so a bank's four-entry response queue
never fills while the crossbar serves another bank.

The bank pipeline's hazards, where a lookup meets a fill or an eviction of
the same set in flight, are closed by ordering rules that the cache's
pipeline model fixed and its datasheet lists. Two lookups of one line that
meet in a bank are answered in any order, and a line is never held in two
ways or in two pending MSHRs.

INVALIDATE stops lane requests, waits until every bank is empty and every
miss has returned, and then clears every valid bit in one cycle. The cache is
read-only, and the host must not change graph memory that a running query
may read.

8.2 Read ports
--------------

tg_mem owns the four read ports. Its requesters are the cache's four miss
channels, which issue single-line bursts so that seek reads stay at one line,
tg_cmd's descriptor and plan reads, and the stream prefetch of the lanes'
merge engines in bursts of up to 8 lines. A burst never crosses a 4 KiB
boundary. Each
port has 64 tags, and every outstanding burst holds one of them as its AXI
ID. Requests are placed on the ports with the most free tags, up to four per
cycle and one per port, and a miss can reach ARVALID three cycles after it
is presented. Beats of different IDs may interleave and return in any order.
Each beat is looked up in its port's tag table and routed to the fill channel
of that port, a command landing slot or a stream buffer partition.

Space for every beat is reserved before its AR is issued: a place in the
port's four-entry fill landing buffer, a command landing slot, or room in
the stream's buffer partition for the whole burst. RREADY therefore stays
high unless the cache holds off a fill channel, which happens only when two
fills meet on one bank. An RRESP error marks the line, and the error reaches
the requester with the data. Every AR of a query is reported to tg_regs for
the read counters, except the descriptor reads.

Each stream has STREAM_LINES lines of buffer in four partitions, one per
read port, so beats of one stream that arrive on several ports in one cycle
never compete for a write port. An order FIFO of the issued bursts lets the
reader return lines in list order, one per cycle per stream. A close drops
the stream's lines in flight by advancing its generation. tg_mem counts the
outstanding bursts of each query, those of a closed stream included, and
holds the query's quiet flag low until the count is zero.

9 Work distribution
===================

9.1 Root chunks
---------------

tg_disp holds a root cursor per query and one item register per lane, and it
hands out at most one root chunk per cycle, in root-key order within each
query. A chunk covers a power-of-two number of keys, the range size's highest
power of two divided by 4 x CTX_TOTAL, and at least one key. A range of
4 x CTX_TOTAL keys or more therefore gives four to eight chunks per context,
and a smaller one gives one chunk per key. Each chunk goes to the lane with
the most idle contexts, which the lane reports on its work interface, and the
lower lane wins a tie. New work goes to the active query with the fewest live
chunks, and never to a query whose output is back-pressured, so a stalled
query cannot take over the contexts.
Because the dispatcher's inputs are registered, a query whose out_stalled
bit rises in cycle t gets no new item from cycle t+2 on. A root chunk of an
ordered query is further held to the bound of section 9.4.

The dispatcher keeps one idle context in the block for each query slot that
holds no context, whatever the slot's state, so a later query can always
start and a query that gave up its last context can always go on, even when
another query holds every other context on a ring that is never drained.
Each lane reports per query a ``holding`` flag for this (dispatcher
datasheet, section 1.3). A query alone in the block therefore holds at most
CTX_TOTAL - 3 contexts, which in the ctx4 build is a single context.

tg_disp counts the live chunks of each query. A chunk is live from its
hand-out until tg_out forwards its finish entry, which happens when the entry
reaches the packer, after every earlier entry of the same lane and query. An
item of a killed query that waits in an item register is withdrawn and
counted as finished. A query
is drained when its cursor is used up and no chunk is live. Every slot
carries an epoch that changes when the slot is reused, and every unit drops
an arrival whose epoch is not current.

9.2 Range splitting
-------------------

Once a query's root range is used up, or while an ordered query is held
back by the bound of section 9.4, an idle lane's request for work is
answered with a split of a busy context. tg_disp reserves the target context,
allocates the new chunk identifier and a group slot and counts the chunk live
when it sends the split request, and releases them on a refusal. It asks the
lane that advertises the most remaining work, and that lane's tg_ctx picks the
donor from its summaries. The target is the donor's own lane when that lane
has an idle context that is neither reserved nor claimed by a root item
waiting in its item register, and otherwise the lane with the most idle
contexts. A split within one lane is copied from frame to frame there
and never passes through the dispatcher.

The donor splits at its shallowest depth that still has work beyond the key
it is on, and never deeper while a shallower depth has work left, because
ordered mode depends on it. At that depth it hands over one of the four forms
below. The first that applies is taken.

===== ======================================== ==================================================
Form  Condition at the split depth             Handed over
===== ======================================== ==================================================
HALF  Driver positions beyond the current      The upper half of them, from a line boundary
      block span 32 or more
REST  Driver positions beyond the current      All of them
      block span less
SURV  None beyond the block, and the block is  The survivors after the bound key, as keys and
      resolved                                 mask, which the recipient binds without comparing
BLOCK None beyond the block, and the block is  The upper half of the open candidates after the
      still being resolved                     key being sought, rounded up
===== ======================================== ==================================================

A block is being resolved from the load of its candidates until the last atom
and the label check are done with it. The key being sought is the lowest
candidate still open against the resolving atom, and during the label check
the lowest survivor whose label bit is not yet checked. When n candidates lie
after it, the recipient gets the upper ceil(n/2) of them, so one left after
the key being sought is handed over whole. The candidates below the cut stay
with the donor, with the key being sought among them. Every atom's current
position goes with the hand-over as a lower bound, and the recipient resumes
at the resolving atom, or at the label check, with the handed candidates as
its open set. SURV applies only above the donor's current depth or when a
binding is pending there, and BLOCK only at the current depth, so the two
never meet at one depth.

What the donor keeps is cut in its own frame of the split depth. HALF and
REST end its driver range at the first handed position, and REST also marks
the driver done unless the donor is about to load its next block, which it
keeps. SURV clears the handed survivors from the mask. BLOCK clears the
handed candidates from the mask and from the unresolved and label-pending
masks, and leaves the driver as it is, because it has nothing beyond the
block.

A donor refuses when no depth has work, when the split depth is the current
one and its driver gallops (the gallop holds probes of the old range), and
when the split depth is the current one and a merge return is pending,
because its frame does not show how far the merge went. At the root,
positions are keys. The split is atomic with respect to the donor's own
operations, and every driver position, survivor and candidate belongs to
exactly one context, so every tuple is found once. The split item carries the
query and epoch, the new chunk and the group slot, and the hand-over that
follows carries the split depth, the bound prefix, every list opened for that
depth and below (begin, end, position and last key), the range, survivors or
candidates handed over, and for BLOCK the resolving atom and its masks, in
the lane's own format.

Every iterator of the split depth is handed on with the key just below its
position, in every form. An atom that has been compared and whose gallop is
still pending keeps in its frame the last key of the compared list block,
which lies above its position. The donor then hands on the first position
after that block, clipped to the list's end, with that key as its last key.
This is a valid lower bound, because every candidate that the compare left
open lies above that key. A driver range handed over by HALF or REST starts
with no known key below it. A recipient reads the ID just before every
handed position that lies beyond its list's begin and has no last key (a
driver range, or a position written by a merge return), and checks the order
across it at its first compare. A duplicate or a disorder at a split boundary
is therefore caught as it would be without the split.

Ordered mode stays exact for every form. The split depth is the shallowest
with work, so the donor's tuples and the recipient's share the bound prefix
above it, and every key handed over at that depth lies above every key the
donor keeps there. BLOCK is taken only when the driver has nothing beyond the
block, so its candidates are the highest of the donor's remaining work. The
recipient's chunk, inserted right after the donor's, therefore holds the
tuples that follow the donor's and precede those of the next chunk.

The donor's result channel carries the split's registration (insert the new
chunk after the donor's chunk, add a sharer to the group slot) ahead of any
later result or finish of the donor. The work item is released to the
recipient only after tg_out has acknowledged the registration, and a
registration needs no result credit.

tg_out applies a registration as the entry arrives from the lane, before head
and window entries are separated, so it is in place before any later entry of
that lane is buffered or committed. The donor chooses the group slot of a
shared key (its own slot for the key when it has one, else the reserved one).
tg_disp cannot know that choice when it forms the work item, so the hand-over
carries group_valid and group, and the recipient takes them from there. A
context that waits for a credit may be a donor. Its registration then goes
ahead of the result that it holds, which is harmless because the order list
changes only after the donor's chunk.

In tg_disp a split is a second source of work next to the root cursor, and
it shares the query choice, the reserve rule and the live counts with it. A
query asks for splits once its root range is used up and it still has live
chunks. Each lane holds at most one split request of the dispatcher, no split
request follows another in consecutive cycles, and a split chunk takes an
identifier with bit 15 set from a pool of CTX_TOTAL per query. The
dispatcher passes each hand-over between two lanes to its target lane as the
split item followed by the beats, one hand-over at a time per target lane and
no root item in between. A split within one lane sends no item and no beats.
The donor lane takes an idle context for the recipient when ``reg_ack``
arrives, before it sends the reply, and the dispatcher releases the
reservation when the accepted reply arrives, as it does when a split item is
taken. The dispatcher datasheet gives the details.

A split request pending at a killed query's donor is answered as refused, and
one that the donor has not taken yet is withdrawn. A donor whose registration
is on its way when the query is killed still waits for reg_ack, which tg_out
returns for a killed query too, and then answers refused without sending
beats, so tg_disp releases the chunk, the target context and the group slot. A
split item of a killed query that waits in tg_disp is withdrawn or never
written, its beats are taken from the donor and dropped, its reserved context
is freed, and it counts as finished. A split item that the target lane has
already taken is completed and dropped by the lane. A split within one lane
whose query is killed before ``reg_ack`` is refused in the same way and takes
no context. One killed after it is completed, and its recipient is held
against the kill until the donor's cut is written, so that no other work can
take the context while copies to it are on their way, and then stops like
any other context. A donor that has sent the first beat of a
hand-over sends every beat through the last, also after a kill, because the
target lane is held for that hand-over until its last beat.

9.3 Split protocol model
------------------------

model/split.m models splitting, registration and ordered commit at the level
of messages, one transfer per rule, and ``make model`` runs it. The size it
runs at is given below.

===================== =========================================================
Item                  Size
===================== =========================================================
Lanes                 2, with three contexts in lane 0 and one in lane 1
Query slots           1, reused after every query, with two epochs
Other query slots     One root item of another query in the whole run, which
                      holds a context of its lane for a while
Root range            2 keys, each with 2 positions at depth 1, and one
                      position (key 1, last position) without a tuple
Root chunk            2 keys, so the range is one chunk
Chunk identifiers     3
Group slots           2
Copies per split      1, the COPY of the split depth
Credits per lane      1 ordinary and 1 window credit, the window share being 1
===================== =========================================================

tg_disp hands out root chunks and appends them, and once the range is used up
it sends split requests to any lane that runs a context of the query, which
covers a stale splittable flag. The target is the donor's own lane whenever
that lane has an idle context beyond its reservations and a root item waiting
in its item register, and otherwise the other lane. tg_disp reserves the
target context, the chunk and, in grouped form, a group slot. The donor lane
takes any context, splits it at the shallowest depth with work beyond its
current position at any cut, registers the split and holds the donor until
its release. A work item enters the lane's intake register and is checked
and given the lowest idle context in one rule (W0 and W1), and the context
takes it in the next (W2). The lane's idle count treats a picked context as
busy.

At ``reg_ack`` a hand-over to another lane goes through that lane's item
register, after which the donor's cut is written, the donor is released and
the reply is sent. For a split within the donor's lane, a kill before
``reg_ack`` refuses the split and takes no context. Otherwise the allocator
picks the lowest idle context that no pending pick holds, the context is
taken in a later rule and marked filling, the COPY of the split depth hands
the range to it, and the CUT then writes the donor's cut, releases the donor,
clears filling and sends the reply, at which tg_disp releases the
reservation. A kill after ``reg_ack`` stops neither the filling recipient nor
the held donor, so the copy and the cut finish first. A filling recipient
may search, but its blocks, group reports and finish wait behind the CUT.

Contexts search one position per rule and send blocks, group reports and
finishes against ordinary or window credits. tg_out registers splits, keeps
the order list, grants window credits to a lane that has a non-head result
waiting, stores non-head entries in the window, commits the head's entries and
sums the group slots. Tuple or grouped form, both ordered, is chosen when a
query starts. One kill may fall anywhere in the run, and every query after
it is explored without one.

The model checks that every position of the root range is owned by exactly
one of the root cursor, an item or intake register, a split in progress, the
held donor (less the part it hands over) or a context until it is searched,
and is searched once. Every tuple must be written once and in order, and
every group record once, in key order, with the full count. A query that
drains must have written every tuple or record and left no chunk in the order
list and no group slot open. Every live chunk must hold a context, a
reservation or an item, or have its finish on the way to tg_out, and a
running chunk must be in the order list. The idle contexts of a lane, with
a recipient that is taken while its reservation is still held, must cover
the lane's reservations and a root item waiting in its item register, so
tg_disp never counts a taken context as free. A recipient must be filling
from its take to its CUT, and no filling recipient or held donor may turn
idle. Every pick must find an idle context, at ``reg_ack`` and for a work
item, and the context must still be idle when it is taken. Every ordinary
credit must return before the slot is reused, and no queue, window or list
may overflow. As a liveness property, every query can end from every state,
so nothing deadlocks.

The run explores 1,100,349 states in 130 seconds (``make model``, eight
threads on a loaded machine) and finds no error, and every cover point is
reached: a root split, a split at depth 1, a hand-over between lanes and one
within the donor's lane, a within-lane split killed before ``reg_ack`` and
one killed while it copies, a recipient that searches before its CUT, a root
item that waits at W2 while a within-lane recipient is picked, a kill while
a split waits for ``reg_ack``, a non-head entry in the window and a head
entry waiting behind it.

Chunk and group identifiers and epochs are symmetric in the model, which keeps
its size down. The third context in lane 0 is what lets a root item wait for
a context while a within-lane split takes another, and it costs the positions
that the model had before. With three positions per key the run did not end
within seven minutes, so a key has two positions, and a key is split at
depth 1 at most once. The model therefore leaves out a key shared by three
contexts and a cut inside a block after a position that the donor has
searched (the donor is held from its decision, so every cut lies after the
positions it has searched). In the model a split is requested only once
the root range is used up, so a root item waits in an item register during
a split only for another query. The model gives that query one root item,
after the range is used up, and nothing else. It holds one root chunk and
three chunk identifiers, which hold back a split while three chunks are
live, and a root chunk appended behind split chunks is not modelled.

The model leaves out the ordered hand-out bound of section 9.4, because its
range is one root chunk, which is always inside the bound. It therefore
does not hold a query back, and it leaves out with the bound: splits while
the query's own root chunks remain, a root item of the same query waiting
in an item register during its split, a root chunk appended behind split
chunks or while a removal of the head is pending, ``root_base``, the
lanes' donor classes and the pass flag. These shapes are covered by the
dispatcher's unit tests of the bound and by the top-level ordered tests on
the builds with ROOT_AHEAD = 1, under the output unit's checks of the order
list. A model with the bound (three keys in root chunks of two and one
keys, ROOT_AHEAD = 1 and a count of committed root chunks) ran past five
minutes, at about 2.9 million states, with the other query's root item.
Without that item it passed in 50 s with every cover hit, but the planted
orders NO_ITEM_COUNT and RELEASE_AT_ACK were no longer caught, so the model
is kept at the size above.

The model leaves out the other query slots beyond that item, and with them
the fair share, the out_stalled rule and the per-slot reserve, the output
unit's bound on the run of root chunks and the window limit over all
queries. It also leaves out unordered mode, count form and LIMIT (which ends
a query through the same kill), the beats of a hand-over between lanes (one
message), the COPYs of the depths other than the split depth (which write
nothing the model holds), the SURV and BLOCK forms (treated as positions),
the donor's operation in flight and the choice of a donor between
operations, the last keys and PRIOR at a split boundary (an error ends the
query like any kill), the registered idle counts of tg_disp and all cycle
timing. W0 and W1 of the work intake are one rule, since only the pick and
the take need to be apart. A kill is seen by every unit in the same rule,
whereas the lane sees it one or two cycles after tg_disp and tg_out. The
model assumes that the split unit and the allocator read the same registered
kill, so that ``reg_ack`` either refuses or takes. A recipient taken before
the contexts see the kill is filling and is not stopped by it. The slot is reused only once every
unit is quiet, so no arrival of an old epoch occurs, and an epoch change
during a split is a kill followed by a new query.

Constants plant rejected orders. Each was set by hand in a one-thread run of
the model, which failed as listed below.

================== ======================================= ================================
Constant           Planted order                           Caught after
================== ======================================= ================================
EARLY_HANDOVER     Hand-over without waiting for           373 states, a running chunk not
                   ``reg_ack``                             in the order list
TAKE_PICKED        The recipient pick and a work item's    1,375 states, the recipient's
                   pick ignore each other's pending pick   context already taken
NO_ITEM_COUNT      The donor's lane is the target without  2,042 states, a taken context
                   counting a root item waiting in its     counted free
                   item register
RELEASE_AT_ACK     Reply at ``reg_ack``, before the        937 states, a taken context
                   recipient is picked                     counted free
EARLY_RELEASE      Donor released at the COPY, before the  607 states, a position with two
                   CUT                                     owners
LOCAL_AHEAD_OF_CUT A filling recipient's blocks, group     35,344 states, a filling
                   reports and finish pass the CUT         recipient turned idle
================== ======================================= ================================

With TAKE_PICKED a root item of the other query is picked at W1 for the
lowest idle context of the donor's lane, and ``reg_ack`` of a within-lane
split picks the same context before the item takes it at W2, so the
recipient finds its context taken. The lane must exclude every pending pick
from the next one. With LOCAL_AHEAD_OF_CUT a recipient handed only the last
position of key 1, which yields nothing, sends its finish and turns idle
while it is still filling.

A planted order in which the registration travels apart from the donor's
later results is no longer caught. Its failure needed the donor to send a
group report between its split decision and ``reg_ack``, which the hold of
the donor rules out, so it was dropped from the model. The split_register
tests still run that shape at the top level, a grouped and an ordered query
over one hub key.

9.4 Ordered hand-out
--------------------

An ordered query keeps its root chunks near the head of its order. A root
chunk of a query whose record has the ordered bit set is handed out only
while its identifier is less than ROOT_BASE + ROOT_AHEAD, where ROOT_BASE is
the identifier of the query's first root chunk whose finish tg_out has not
committed. Root chunks take identifiers from zero in root-key order and pass
the head in that order, so ROOT_BASE is also the number of root chunks
committed. tg_out gives it per query on ``root_base``: the number of root
chunks that have become the head, less one while the head is a root chunk.
When nothing of the query is outstanding, every root chunk handed out has
been appended and committed, so ``root_base`` equals the cursor's next
chunk, and that chunk is inside the bound because ROOT_AHEAD is at least
one. The hand-out therefore never waits for a head that will not come. The
count is zero for an unordered query and is cleared at a slot's start.

``root_base`` is registered at tg_out's output and again on entry to tg_disp,
so the dispatcher sees each commit about three cycles late. A late value is
lower than the true one and only holds the hand-out back longer. The cursor
of a new query needs five cycles before its first chunk, by which time the
dispatcher sees the cleared count.

A query is held back while its record is ordered, its cursor still has root
chunks and the bound stops the next one. A lane's idle context is then
served with a split of that query instead of a root chunk, under the conditions of
section 9.2 for a used-up range (a live chunk, a donor, a spare identifier,
a group slot in grouped form, no back-pressure, the reserve rule and no
split request in the cycle before). The split is taken as near the head as
the lanes can tell. Each context of an ordered query has a class: 2 when it
holds the head chunk, 1 when it holds a chunk that the lane knows to be
admitted (from the horizon broadcast or a window grant), and 0 otherwise.
Each lane advertises per query the class and the remaining work of its best
donor context, ranked by class first and work second, and the dispatcher
ranks the lanes the same way. The donor lane then takes its donor only among
the contexts of the class it advertised, so a context of a lower class that
happens to be between operations never takes the split. A split of the head
or of an admitted chunk is inserted inside the horizon, and its results can
take window credits at once. A lane cannot tell that a split recipient is
admitted before the recipient's first grant or the next broadcast naming it,
so such a context has class 0 until then.

A held-back query that no lane can serve is not eligible for a split, and
the hand-out goes to the next query by the fewest-live-chunks rule of
section 9.1. A refused split of an ordered query sets the query's pass
flag. While the flag is set, the query takes no split while another query
is eligible, and the flag clears when an item or a split request goes to
another query. Every refusal therefore lets the other queries take work
before the held-back query asks again, and an idle context of the block is
never kept from another query by a query that only collects refusals.

An ordered query is also not eligible for a split while one of its contexts
waits for a window credit, which each lane reports per query with a
``waiting`` flag (dispatcher datasheet, section 1.4). The window share and
the horizon bound how many of the query's chunks can send, and a context
beyond that bound waits in WAIT while it holds its context. Without the
rule, a held-back query alone in the block is split into nearly every idle
context, most of the recipients wait until the head moves, and a query
started later gets only the contexts that are left, since a context is
never taken back. With it, the query is split only in cycles in which
none of its contexts waits. A context that is not the head waits for every
window credit, also while the window has room, so such cycles are few once
the query sends results outside its head, and the query holds far fewer
contexts. The query's own rate falls. On the two dense listings measured
the rule adds 2.6% to 34.9% to the ordered cycles, over three seeds of each
(README, section 2, and Design Review, section 13). The figure moves with
the timing of the host and the memory, because the ordered run without the
rule varies by up to 27% from seed to seed and the run with it by at most
4.3%. In a probe of one run of the closed 4-walks of rmat_s6, the head was
a large root chunk running alone through most of the listing, with or
without the rule, and the difference arose in the last small root chunks,
where the head moved every few thousand cycles. Without the rule, many
waiting contexts had worked ahead on the chunks that follow the head there.
Root chunks are not held back by the rule, so the completion argument below
is unchanged.

Unordered queries, and count queries with the ordered flag, are never held
back. The head's path is unchanged: the head chunk takes head credits, its
entries meet PROGRESS_BOUND of section 10.3, and the first root chunk not
yet committed is always inside the bound. That chunk is either out, in
which case it reaches the head and commits once every chunk before it has
committed, or it is the cursor's next chunk and is handed out under the
rules of section 9.1 alone. Each commit raises ``root_base`` by one, so the
query completes. A kill empties the cursor, so a held-back query
hands out nothing more and its split requests stop as in section 9.2.

9.5 Splits on packed positions
------------------------------

A packed driver range is split in whole lines. For a packed driver the
scan's first position beyond the current block is the driver's position
rounded up to a line boundary, or the next line boundary above the position
when a load of the next block is pending. The blocks of the donor's current
line after its position, and the block still to be loaded, therefore always
stay with the donor. HALF applies when the range from there to the driver's
end spans two lines or more, and hands over the upper half from a line
boundary, formed as for a plain range with 64 positions to a line in place
of 16. REST hands over the one line that is left otherwise. Every key
handed over thus lies above every key that the donor keeps at that depth. SURV, BLOCK,
COPY and CUT are unchanged. The cut ends the donor's driver at the handed
start, so every position belongs to exactly one context. The donor's driver
is marked done only when its position has reached the handed start and no
load is pending, because the blocks of its current line after its position
are still to be loaded. The summary counts a packed driver's work as 16
positions for each line from its position rounded up to a line boundary to
the driver's end, because it does not see a pending load.

The rest of the donor's current line is driver work at that depth that no
form hands over. When the driver's range holds no line beyond that first
position, but its position lies inside a line or a load is pending, the
depth holds work and no form applies. In an ordered query that depth is
then the split depth, and the split is refused. Neither SURV nor BLOCK at
that depth nor any form at a deeper depth is taken, because the donor's
later blocks at that depth would then follow the handed keys in the commit
order. The summary advertises no work for a context of an ordered query
whose shallowest depth with work is such a depth by its position. A depth
that only a pending load makes one is found by the scan, which refuses the
split. A pending load counts as work of this kind even when its block is
the line's last, because the frame does not tell. In a query that is not
ordered the depth is passed over like a plain depth whose driver has no
range left, and SURV and BLOCK split as usual there and at the deeper
depths, because the donor's later blocks hold keys above every handed one
and only their order of commit would differ. No deeper depth hands over a
HALF or REST range, however. Its cut ends a driver range of the donor's
frame, and an entry to a depth restarts a list opened further up at its
begin but keeps its end, so the cut would drop the keys beyond it from the
donor's later bindings at the passed-over depth. The driver positions of a
deeper depth therefore stay with the donor, and its split falls to SURV,
to BLOCK or to a refusal.

The iterators handed over, by beats or by COPY, carry the line last key and
its valid bit. The recipient of a HALF or REST range reads, with PRIOR, the
line before the handed start and takes that line's last key as the driver's
last key, so its first read is checked across the boundary as the donor's
would be. The last key of a packed iterator is always the key before its
position, so a BLOCK hand-over gives the resolving atom's position and last
key as the frame holds them, without the step past the compared block that
a plain atom needs (section 9.2).

A split request that reaches a packed donor of an ordered query on the last
line of its driver range, with blocks of that line still to load, is
therefore refused, and one
that reaches a donor on its last key at every depth is refused as before. A
donor whose packed driver has loaded the line's last block, so that its
position has reached the driver's end, has no driver work at that depth,
and SURV and BLOCK apply to it as to a plain donor.

10 Results and ordering
=======================

10.1 Tuples and counts
----------------------

A result block or a finish entry goes from a lane to tg_out only against a
credit of its query. Each lane holds RESULT_CREDITS = 2 credits per query,
and tg_out keeps RESULT_CREDITS words of its intake RAM for every lane and
query, so an entry always finds room. A context sends its finish entry on
the same channel after its chunk's last result. In count form each context
accumulates its count and sends it with the finish entry.

The stages of tg_out are listed below.

================ ===========================================================
Stage            Job
================ ===========================================================
Acceptance       One lane a cycle into the intake RAM
Intake           RESULT_CREDITS RAM words per lane and query
Arbiter          Round robin over the intake heads, one entry per cycle, and
                 drop of entries of killed, inactive or old-epoch queries
Rank, compact    Keys of the set mask bits moved to the front, in key order
Group and LIMIT  Group slot sums and records, the cut at the limit
Packer slots     Five compacted entries per query
Packer           One step of one query per cycle: a line, a finish, a drop
                 or a flush
Write queue      Four lines or completion records, AW and W together
Responses        OUT_PROD, tuples written and write errors per query
================ ===========================================================

A RES_SPLIT entry registers a split chunk. It takes no credit and no intake
word, because the lane keeps a result queue entry free for it. tg_out counts
it into its group slot and pulses ``reg_ack`` to the lane two cycles after
taking it, one pulse per registration and in the lane's order. A
registration of a killed query, or one with an old epoch, is acknowledged
with nothing registered.

Every entry that leaves an intake FIFO returns its credit in the next cycle,
whether it is packed, counted or dropped. In tuple form the packer writes
nvars x 4 bytes per tuple densely, so tuples may straddle lines, and it
fills one line per cycle whatever the tuple size. A step is taken only while
the query's ring has room and the write queue has a free slot, and the
packer skips a query that cannot step, so a full ring stops only its own
query. The last partial line is written at the flush with byte strobes
covering only complete tuples. Each OKAY write response advances OUT_PROD
and adds the tuples that end in its line, so the count is the number of
tuples completely written. A finish entry is forwarded to tg_disp when it
reaches the packer, and in count form its count is added to the query's
total in two registered 32-bit halves.

LIMIT applies to tuple form only. Between the compaction and the packer
slots, tg_out keeps the number of tuples still allowed for each limited
query. The block in which that number runs out is cut to it, so the packer
sees exactly LIMIT tuples and the cut falls on a tuple boundary. Later blocks
of the query are turned into entries that the packer drops. tg_out then
raises an error event with ST_LIMIT, and the query ends through the same
kill and drain as an abort. After that kill the packer still writes the
query's entries up to the cut, waiting for ring space if it must, and only
finish entries are dropped. A host abort of the query in that state stops
its output as any kill does, so it completes without ring space, and the
flush answer tells tg_cmd to report ABORTED instead of LIMIT. A write error
of one of the query's lines stops its output in the same way, and the query
ends with WRITE_ERROR and the address of the first failing line unless the
abort came first. The flush answer carries ``limit_hit``, and the
completion count is the number of tuples written.

10.2 Grouped counts
-------------------

In grouped form a context reports (root key, count) when it leaves a root
key, with a non-zero count or as a sharer of a split key. A root key shared
by a split has one of the query's GROUP_SLOTS = 8 group slots, where its
partial counts meet in tg_out. A slot counts its sharers. Its first
registration counts two (donor and recipient), every later one counts one
more, and every shared report counts one less and adds its count to the
slot's sum. The report that brings the sharers to zero emits the key's
record if the sum is non-zero, frees the slot and pulses
``finish.group_free``. A report of a key that no split shared is emitted
directly when its count is non-zero.

A group record is packed as a tuple of four words (key, zero, count low,
count high), so it uses the packer, the ring space rule and the last-line
strobes of tuple form unchanged, and the tuples written are the records
written. A kill does not free the query's busy slots, which tg_disp
releases when the next query starts in the slot.

10.3 Ordered mode
-----------------

Ordered mode, for tuples or groups, commits chunks in lexicographic order.
tg_cmd clears the ordered bit of the query record in count form, so a count
query with the ordered flag runs unordered in every unit, the dispatcher
included. On the default build the 4-cycle listing of rmat_s6 runs ordered
in at most twice the cycles of the same query unordered. Section 13 gives
the sizing behind that figure, and section 9.4 the hand-out rules that it
rests on.

tg_out keeps the chunks of each query in a linked list. Root chunks are
appended, and a split's chunk is inserted right after its donor's chunk when
the registration arrives. The shallowest-first split rule makes this order
exact. Every arriving entry names a chunk that is already in the order list,
because root chunks are appended when they are handed out and a split's chunk
is registered before its hand-over.

tg_out broadcasts each query's head chunk on ``head_valid`` and
``head_chunk``, from a register that changes only when the head's finish
entry is committed. A context of an ordered query is the head when
``head_valid`` is set and ``head_chunk`` equals its chunk. Behind the head,
tg_out keeps a horizon, the set of chunks that may hold space in the reorder
window. It starts at the head and walks the order list one chunk at a time,
so the admitted chunks are the head and the chunks that follow it in order,
with no gap. Window space therefore goes to the chunks nearest the head, and
a chunk beyond the horizon holds none.

Results travel against two kinds of credit, listed below.

=============== ============================== ===================================
Credit          Given by                       Taken by
=============== ============================== ===================================
Head            Returned on the credit channel A BLOCK, COUNT, FINISH or GROUP
                as an entry leaves the intake. entry of the head chunk, or of an
                RESULT_CREDITS per lane and    unordered query, ``window`` clear
                query at reset and at a
                query's start
Window          Answer to a window request of  The next BLOCK, FINISH or GROUP
                one context, granted only for  entry of that context, which
                an admitted chunk, against     leaves with ``window`` set
                space reserved in the window.
                At most one per context
=============== ============================== ===================================

A context whose result is not the head's and that holds no window credit
waits in its own state, off the lane's shared result path. Each lane sends
window requests for its waiting contexts, at most one outstanding per query,
naming the query, chunk and context, and tg_out answers every request exactly once. It grants
the request when the chunk is admitted and the query's share and the whole
window have room, refuses it when the chunk lies beyond the horizon or the
query is not live, and otherwise holds it until room appears. A grant
reaches only the context that asked. A refused context asks again only
after tg_out broadcasts its chunk as admitted on ``horizon_chunk``, or its
chunk becomes the head, so a lane spends its requests on chunks that can be
granted.

The horizon of each query advances while fewer than HORIZON_CHUNKS chunks
follow the head in it and the query's reservation is below WIN_ADMIT, three
quarters of its share. A split's chunk whose donor is admitted is admitted
at its insertion, because it lies inside the horizon, and it becomes the
horizon's last chunk when the donor was. Only these insertions take the
count of chunks behind the head over HORIZON_CHUNKS. The query's excess,
zero at its start, rises by one at each such insertion made while
HORIZON_CHUNKS or more chunks follow the head, and it falls by one, while
it is above zero, each time the head's finish is committed. The count
behind the head never exceeds HORIZON_CHUNKS plus the excess. While splits
arrive as fast as the head moves, the count can stay over HORIZON_CHUNKS
for the whole query. A chunk that ends inside the horizon keeps its place
until its finish is committed as the head's. When the head's finish is
committed, the next chunk becomes the head and is admitted if it was not. A
root chunk that is appended while the query waits for a root chunk, at its
start or after a removal has found no successor, becomes the head and its
only admitted chunk. A root chunk appended while a removal of the query is
still pending does not become the head at its append. The removal finds it
through the old head's pointer, which names it directly or through the
split chunks inserted before it. Under the hand-out bound this is the usual
timing, because the next root chunk can leave about five cycles after a
commit, while a removal can wait behind queued inserts. A new query in the
slot starts with an empty horizon.

The intake keeps head and window traffic apart, so a non-head result never
sits in front of the head's. A window entry is stored under its chunk as it
arrives. Because a lane decides the kind of credit when it picks an entry,
and sees a new head two cycles after it is broadcast, a window entry can
arrive after its chunk has become the head, but never after a head entry of
that chunk. tg_out then drains it like any stored entry of the head. When
the head finishes, the next chunk's stored entries drain in order before its
live ones flow, and a head entry that arrives while its chunk still has
entries in the window waits at the intake until they have drained.
Registrations need no credit in either mode and are applied as they arrive.

Grouped records come out in root key order because the group stage sees the
entries in commit order, and LIMIT counts tuples in commit order, so the
first LIMIT tuples in order are the ones written.

The order list is a table of next pointers, one per chunk node, indexed by
the chunk identifier without a search. A root chunk's node is its identifier
modulo ROOT_NODES, the power of two at or above CTX_TOTAL and at least 16. A
split chunk's node is the low bits of its identifier with a split flag on
top. Root chunks are committed in identifier order, so the root nodes in use
are a contiguous run from the head's root chunk to the last one appended.
tg_out raises ``out_stalled`` for a query whose run reaches ROOT_NODES - 8,
and the dispatcher then hands that query nothing new until its head has
passed enough root chunks. Under the hand-out bound of section 9.4 the run
stays at or below ROOT_AHEAD, which is at most ROOT_NODES / 2, so this rule
no longer rises and is kept as a guard. A registration waits in a short queue and is in
the list before any later finish of its donor moves the head, which is the
order the split protocol needs. The horizon is one admitted flag per chunk
node, with the count of chunks admitted behind the head and the last
admitted node per query, so the answer to a request is a table read.

The reorder window is WINDOW_WORDS result entries in one SRAM, with the
link from each word to the next word of its chunk in a second RAM and the
first and last word of each chunk in tables indexed by chunk node. Free
words come from a FIFO of word indices, and from a counter of words not yet
used since reset. A query's reservation (window credits granted and not
used, and entries stored) never passes WIN_SHARE, three quarters of the
window, and the reservations of all queries together never pass
WINDOW_WORDS, so an ordered query always leaves a quarter of the window to
the others and never blocks their heads. A killed query's reservation is
dropped at the kill. Its stored words return to the free list by a walk over
the word tags, one word a cycle, and its slot reports quiet only once the
walk has passed every word.

Commit order is the order in which entries leave tg_out's intake, after the
arbiter. The head registers change in the cycle after the head's finish
leaves the intake. ``head_valid`` then reads zero for at least three cycles,
until the next node is read from the list, and stays at zero while the next
root chunk has not been appended. The window drain of each query is a source
of the intake arbiter like an intake queue. It presents its next entry from
a register and can be granted in consecutive cycles, so it gives up to one
entry per cycle. Window requests are decided one per cycle, round robin over
the lane and query pairs whose request is held. A grant enters the counts a cycle after its
decision.

The chunk at the head of the order always progresses. Its entries use head
credits only, its intake queue waits only behind the window entries of the
same chunk, and the window reservation of other chunks and queries never
touches its path. An entry of a head chunk at the head of its intake queue
leaves the queue within PROGRESS_BOUND cycles in which its query's ring and
the write queue have room, with the bound below.

::

    PROGRESS_BOUND = (WIN_SHARE + 5 + RESULT_CREDITS)
                     x (LANES x QUERIES + 7 x QUERIES + 16)

It is 29,716 cycles in the default build and 2,860 in the pnr build. The
bound covers a full window share of the head chunk and the five packer
slots ahead of the entry, each granted within one round of the arbiter and
packed within six lines of every query. The output checker asserts it.

The hand-out bound of section 9.4 leaves the bound as it is. It changes
which chunks follow the head and how many root chunks are out, never the
head's credits, its intake queue or the window reservation of other chunks.
Every root chunk of an ordered query that is out lies within ROOT_AHEAD of
the first one not committed, and a split of a held-back query is inserted
behind its donor, so the chunks ahead of any entry in the order are the
same kind as before and the bound counts the same slots.

10.4 Window request interface
-----------------------------

The window request channel replaces ``window_wait`` and the window kind of
the credit channel on ``tg_result_if``. The credit channel carries head
credits only. The signals are listed below, with their direction as seen by
the lane. Every lane output is driven from a register, and tg_out registers
every input on entry and drives every output from a register.

========================= ============ ========= ==================================================
Signal                    Width        Direction Meaning
========================= ============ ========= ==================================================
``window_request``        1            Out       Pulse. A window request for one context
``window_query``          QID_W        Out       Query of the request, valid with ``window_request``
``window_chunk``          CHUNK_W      Out       Chunk of the requesting context
``window_context``        CTX_W        Out       Requesting context, returned with the answer
``window_answer``         1            In        Pulse. The answer to one of the lane's requests
``window_granted``        1            In        Set for a grant, clear for a refusal
``window_answer_context`` CTX_W        In        Context of the answered request
``horizon_valid``         1            In        Pulse. A chunk has entered the horizon
``horizon_query``         QID_W        In        Query of the admitted chunk
``horizon_chunk``         CHUNK_W      In        The admitted chunk, the same to every lane
``credit_window``         1            In        Removed
``window_wait``           QUERIES      Out       Removed
========================= ============ ========= ==================================================

The per-cycle rules are listed below.

=================== ===========================================================================
Item                Rule
=================== ===========================================================================
Requests per lane   One per cycle at most, and one held per lane and query, so a request
                    held for room never delays another query's. A lane sends the next
                    request of a query at the earliest in the cycle after the answer to the
                    previous one reaches its boundary register
Decision            tg_out picks one held request per cycle, round robin over lane and query
                    pairs, reads the chunk node's admitted flag and the query state in that
                    cycle, and decides in the next. A request is not picked again while its decision is open
Grant               Admitted chunk, not the head, of a live ordered query, query
                    reservation below WIN_SHARE - 2 and total below WINDOW_WORDS - 2
Refusal             Chunk not admitted, chunk now the head, or query killed, ended or not
                    ordered
Held                Admitted, not the head and no room. The request stays held and is
                    picked again. The refusal is checked first, so a request whose chunk
                    has become the head is refused even when the window is full
Answer              Sent in the cycle after the decision, on the lane's own answer channel,
                    so answers to different lanes can go out in one cycle
End of query        A held request of a query that ends or is killed is refused when it is
                    next picked, within LANES x QUERIES + 2 cycles. The slot is not quiet
                    while a request of it is held or its answer is in flight. Unused grants
                    are dropped at the kill and again at the end, which catches a grant
                    decided in the cycle of the kill
Broadcast           At most one admitted chunk per cycle, sent in the cycle after its flag is
                    written, the same to every lane
Lane, refusal race  A refusal is ignored if ``horizon_chunk`` named the requested chunk while
                    the request was outstanding, up to and including the cycle in which the
                    refusal is applied, and the context asks again
Lane, head change   A context whose chunk becomes the head while its request is outstanding
                    leaves WAIT only with the answer, so it never ends its chunk with a grant
                    on the way. A grant is kept and used by its next result, and a refusal
                    sets no flag for a head context
Lane, killed        A grant for a killed context is dropped, as tg_out drops it at the kill
=================== ===========================================================================

The request carries the query and chunk and not the epoch. A request is
refused once its query is killed or ends, and a slot starts again only after
tg_out is quiet for it, so no answer reaches a context of a later query.

The parameters are listed below per build. WINDOW_WORDS and HORIZON_CHUNKS
are in ``tg_pkg`` and derived from CTX_TOTAL, so no build sets them.
WINDOW_CREDITS is removed. WIN_SHARE and WIN_ADMIT are in ``tg_out_pkg``.

======= ========= ============ ========= ========= ============== ============
Build   CTX_TOTAL WINDOW_WORDS WIN_SHARE WIN_ADMIT HORIZON_CHUNKS Entry RAM
======= ========= ============ ========= ========= ============== ============
default 256       512          384       288       128            50.1 KiB
pnr     16        64           48        36        8              6.3 KiB
lane1   32        128          96        72        16             12.5 KiB
lane2   64        128          96        72        32             12.5 KiB
ctx4    4         64           48        36        4              6.3 KiB
block4  32        128          96        72        16             6.3 KiB
======= ========= ============ ========= ========= ============== ============

WINDOW_WORDS is 512 when CTX_TOTAL is 256 or more, 128 when it is 32 or
more, and 64 otherwise. WIN_SHARE is WINDOW_WORDS x 3 / 4, WIN_ADMIT is
WIN_SHARE x 3 / 4, and HORIZON_CHUNKS is CTX_TOTAL / 2 and at least 4. A
default window word is one result entry of 802 bits, so 512 words take
50.1 KiB and 653 would be the most that fits in 64 KiB.

The storage of the window and the horizon is listed below, with NODES =
QUERIES x 2 x ROOT_NODES (2,048 in the default build) and WIN_W =
log2(WINDOW_WORDS).

================= ============================== ===================================== ===================
Storage           Form                           Contents                              Default build
================= ============================== ===================================== ===================
Entry RAM         ``tg_ram_1r1w``                One result entry per word             512 x 802 bits
Link RAM          ``tg_ram_1r1w``                Word two places on in the same chunk  512 x 9 bits
Free FIFO         ``tg_fifo`` on ``tg_ram_1r1w`` Returned word indices                 512 x 9 bits
Fresh counter     Flops                          Words not used since reset            10 bits
Word tags         Flops                          Query and in-use flag per word        512 x 3 bits
Chunk first       ``tg_ram_1r1w``                First word of the chunk's even and    2,048 x 18 bits
                                                 odd lists, read at a head load
Chunk last        Two ``tg_ram_1r1w`` copies     Last word of each list, the list of   2 x 2,048 x 20 bits
                                                 the next store and an odd-list flag,
                                                 one copy read at a head load and one
                                                 by the store path
Chunk stored      Flops                          One flag per chunk node, words held   2,048 bits
Admitted          Flops                          One flag per chunk node               2,048 bits
Horizon registers Flops, per query               Count behind the head, last node      4 x 19 bits
Request registers Flops, per lane and query      Chunk node, context, flags            32 x 16 bits
Grant counts      Flops                          Unused grants per lane and query,     32 x 6 bits,
                                                 reservation per query, total          4 x 10, 10 bits
================= ============================== ===================================== ===================

11 Flow-control rules
=====================

The rules below keep the block free of deadlock and keep one query from
blocking another. The last column gives the state of each rule.

.. list-table::
   :header-rows: 1
   :widths: 45 43 12

   * - Rule
     - Reason
     - State
   * - Space for every read beat is reserved before its AR is issued, and
       fills win bank arbitration
     - Read data never waits for a lane, so the R channels drain
     - Built
   * - A bank without a free MSHR or waiter slot answers RETRY
     - A cold bank never stalls a lane or the crossbar
     - Built
   * - Results move on per-query, per-lane credits
     - A full output ring stalls only its own query's contexts, and the
       lane's result path stays free for the others
     - Built
   * - No new chunk goes to a back-pressured query, and new work goes to the
       active query with the fewest live chunks
     - A stalled query cannot take over the contexts
     - Built
   * - A root chunk of an ordered query is handed out only within ROOT_AHEAD
       of its first root chunk not yet committed, which is the cursor's next
       chunk when nothing of the query is out
     - Root chunks far down the order cannot take the contexts and fill the
       window share, and the hand-out never waits for a head that will not
       come
     - Built
   * - A held-back query that no donor can serve, or whose split is refused,
       leaves the hand-out to the other queries
     - A held-back query never takes the hand-out from another query
     - Built
   * - An ordered query takes no split request while one of its contexts
       waits for a window credit
     - An ordered query cannot park the idle contexts of the block in WAIT
       and keep them from queries started later
     - Built
   * - One idle context is kept for each query slot that holds no
       context, whatever the slot's state
     - A query that holds contexts, or stalls on its ring while holding
       them, cannot keep a later query, a held-back ordered query or a
       query whose own ring has been drained from getting a context
     - Built
   * - A chunk's finish entry follows its last result on the same channel,
       and tg_out forwards the finish to tg_disp
     - A query is never reported drained while a result is still in flight
     - Built
   * - A slot is reused only after every unit is quiet for it, and arrivals
       with an old epoch are dropped
     - A new query never sees an old query's responses
     - Built
   * - Kill also ends contexts that wait for credits, and output without
       ring space is dropped after an abort or error, also after the limit
     - Aborting a query whose ring is full completes without the host
       freeing space
     - Built
   * - Every entry that leaves tg_out's intake returns its credit, also
       when it is dropped
     - A killed query or a stale epoch never keeps a lane's credits
     - Built
   * - A split's target context is reserved before the split is requested,
       and every dropped item or reply frees it
     - A split never loses work or a context
     - Built
   * - The split's registration travels ahead of the donor's later results,
       and the work item is released only after tg_out acknowledges it,
       with no credit needed for a registration
     - The order list and group slots are complete before either side of
       the split sends a result
     - Built
   * - Head credits are kept apart from window credits, and each query may
       use at most three quarters of the reorder window
     - Non-head chunks cannot starve the head, and every query's head moves
       once the host frees ring space
     - Built
   * - Window credits go only to chunks inside the query's horizon, which
       holds the head and the chunks that follow it in order, and each
       grant reaches only the context that asked for it
     - A chunk far down the order cannot hold window space that the head's
       successors need
     - Built
   * - Every window request is answered once, and a request of a query that
       ends or is killed is refused
     - A lane never waits on a request of a query that is gone, and no
       answer reaches a later query in the slot
     - Built
   * - A stream that stalls keeps only its own buffer
     - The other contexts of the lane keep running
     - Built

12 Errors and aborts
====================

A query error stops that query with a status, and the other queries keep
running. tg_err keeps the first error of each query, which decides its status
and error address. The errors are listed below.

.. list-table::
   :header-rows: 1
   :widths: 32 16 52

   * - Error
     - Detected by
     - Effect
   * - Bad descriptor or plan field, or a read error on either
     - tg_cmd
     - Completion record with status DESC_FAULT and a fault code, no slot
       used
   * - RRESP SLVERR or DECERR on a list, offset or bitmap read
     - tg_mem, reported by the lane
     - The line is not installed, and every waiter's query ends with
       MEM_ERROR
   * - BRESP error on an output line
     - tg_out
     - The query ends with WRITE_ERROR
   * - BRESP error on a completion record
     - tg_out, reported to tg_cmd
     - Fatal status and interrupt
   * - A list line not strictly increasing, in itself, against the
       iterator's last key or against the other line of its paired probe,
       or a packed line that is malformed (section 7.5)
     - List checker
     - The query ends with LIST_ORDER
   * - Offsets decreasing, an offset above E (in lines for a packed
       relation), or upper offset bits set
     - List checker
     - The query ends with BOUNDS, and no read is issued outside the
       relation
   * - Host abort through Q_ABORT
     - tg_regs, tg_err
     - The query ends with ABORTED

A key at or above a relation's N is not an error and selects an empty list.

Ending a query raises kill for its slot, which every unit sees. A context of
that query issues nothing more and stops once its operation in flight has
returned, including a context that waits for a result credit. Items waiting
in the dispatcher's item registers are withdrawn, and reads in flight
complete and are discarded. tg_out drops the query's intake entries, still
returning their credits, and its packer slot entries, including a block in
the middle of its steps. The flush of a killed query writes the partial line
only if the ring has room and drops it otherwise, so it never waits for the
host, and the completion record reports the number of tuples that lie wholly
in lines written without error. The bursts of a stream that the merge engine
closes at the kill stay outstanding, and tg_mem drops their beats by
generation, but it keeps the query from being quiet until the last beat of
each has been accepted. When every unit reports the query quiet, tg_cmd asks
tg_out to flush, tg_out waits for the query's write responses, and tg_cmd
writes the completion record.

13 Budgets
==========

The budgets below were recomputed for the default build. The requirement
targets are measured by the testbench under the stated conditions, and this
section gives the reasoning only. The table lists each target with its
budget.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Target
     - Budget
   * - Four lanes, each streaming two 16,384-ID lists from memory at
       160-cycle latency without backpressure, use at least 70% of the four
       read ports' bandwidth
     - The test runs in count form, so the write port plays no part. The
       eight lists are 8,192 lines, which the four ports move in 2,048
       cycles at one line per port per cycle. The target allows 2,926 cycles
       from the first list read request to the last read beat. Each lane's
       stream engine consumes about one line per cycle, so four lanes can
       ask for all four ports. Two stream buffers of 128 lines per lane
       cover a 170-cycle loop at 1.5 lines per cycle. With the pipeline fill
       of about 170 cycles the expected use is about 92%. The read port
       testbench, which takes one line per cycle per lane from two such
       streams on four lanes at 160 cycles, reports 84% to 89% for the
       default build. The top-level test of the target is not written yet.
   * - A seek-bound query on a cold cache, latency uniform from 120 to 200
       cycles with the memory model's default backpressure, sustains at
       least 1.2 line reads per cycle at the read ports
     - The loop is the mean latency of 160 cycles plus at most 16, or 176
       cycles. With one miss per context, 256 contexts spread binomially over
       16 banks of 16 MSHRs leave an expected 24.6 contexts on RETRY, so about
       231 misses are outstanding, or 1.31 reads per cycle. Paired exponential
       probes raise the demand above 256, so the banks stay nearly full, and
       about 250 outstanding misses give 1.42 reads per cycle. Every line read
       at the ports counts, the one wasted probe per seek included, because
       the ports cannot tell which data was used. The read ports are not the
       limit: with a miss on every channel in every cycle at 120 to 200
       cycles, the read port testbench reports 1.53 fills per cycle, which is
       256 tags in flight over the mean round trip. Measured at the top level
       (top_default_seek_rate with ``+CACHE_MONITOR``), the cache sustains
       1.24 misses per cycle with about 209 misses outstanding over a
       169-cycle round trip while every context has work, but the whole run
       gives 1.049, because its last quarter, when root keys run out, runs at
       about 0.54. The cache datasheet gives the breakdown.
   * - A seek across a gap of g IDs costs at most
       2*max(0, ceil(log2(g/16)))+2 line reads
     - The bound is read with max(0, ...) because the plain formula
       2*ceil(log2(g/16))+2 gives zero for gaps of 5 to 8 IDs and a
       negative count for gaps of 4 IDs or fewer, while a seek that leaves
       its line costs at least one read. A target d lines ahead, with
       d <= ceil(g/16), costs ceil(log2(d)) probes to pass it and
       ceil(log2(d))-1 binary steps back, and the paired probes waste at
       most one more. The lane starts every seek of a non-driver atom in
       the gallop phase from the block that it has just compared, and it
       keeps every line that a seek reads, so the compare or load that uses
       the found block reads no memory. The only seek that reads its own
       block first is the driver's gallop to its lower bound, whose first
       read is the LOAD of the block, and which may take one read more than
       the bound. The seek testbench checks both start cases over gaps of 1
       to 2^20 IDs at every start slot, and the lane checker bounds every
       seek of the lane testbench (a_seek_cost).
   * - Triangle listing on the R-MAT graph of 4,096 vertices and 65,536 edges
       with one hub joined to a quarter of the vertices keeps all eight lanes
       busy at least 85% of the run
     - The root range of 4,096 keys gives about four chunks per context, or
       chunks of 4 keys. A lane is busy in a cycle while any of its contexts
       holds work, and the run is measured from the doorbell to the
       completion record. The test also reports each lane's issue rate and
       the fraction of cycles stalled on output. The budget rests on range
       splitting, which spreads the hub's depth-1 range over all lanes once
       the root range is used up, so no lane waits for the hub's chunk at
       the end of the run.
   * - Design goal, not a requirement target: the 4-cycle listing of
       rmat_s6 (55,996 tuples in 13,999 lines) runs ordered in at most
       twice the cycles of the same query unordered
     - Unordered, the query takes about 50,000 cycles, so ordered it may take
       100,000. Its root range of 64 keys gives 64 root chunks of one key,
       and splits cut them further. The arbiter takes at most one entry per
       cycle, so the query sends at most 50,000 entries (E), and at least
       3,500 because a block holds at most 16 tuples. Nearly every entry of
       an ordered query passes through the window, so the drain must keep
       up with E entries in 100,000 cycles, which one entry every second
       cycle matches only with no margin when E is near its upper end. The
       drain therefore rises to one entry per cycle. The window is sized by
       the time an entry waits in it. With H chunks admitted of e entries
       each, committed in order at the rate R of the run, an entry waits on
       average for about H / 2 chunks, or H x e / (2 R) cycles, so the
       query holds about H x e / 2 words. The data set fits in the cache
       (64 vertices, 256 edges), so a context's loop is the lane pipeline
       and the six-cycle cache hit, about 20 cycles, and about ten running
       contexts keep a lane half busy. Eight lanes at half speed therefore
       need H of about 80 running chunks. The horizon stops advancing at
       WIN_ADMIT, so it holds them while e stays below about 7 entries per
       admitted chunk (2 x 288 / 80). Each head change also leaves the drain
       idle for five cycles (the head registers, three cycles of
       ``head_valid`` low and the read of the new head's first word), so the
       ordered run takes at least E x (1 + 5 / e) cycles, and near the upper
       end of E the goal needs e of at least 5. A root chunk
       averages E / 64, 55 to 780 entries, so the admitted chunks must be
       split pieces. The hand-out bound of section 9.4 keeps at most
       ROOT_AHEAD = 4 root chunks out, so the other contexts take split
       pieces, and the donor rank of the Lane datasheet, section 10.2,
       takes them from the head and the admitted chunks first, so they are
       inserted inside the horizon. Without the bound all 64 root chunks
       are handed out before the first split, their results fill the share
       while they wait for the head, and the head's context then runs
       almost alone, which gave 19.03 times the unordered cycles in
       top_default_ordered_dense. With the bound the run is limited by
       the rate of splits instead. In the ordered run at ROOT_AHEAD = 1
       with ``+SPLIT_MONITOR``, 90 to 250 of the 256 contexts were idle
       through most of the run, and 14,677 splits were accepted in about
       273,000 cycles, 0.054 per cycle, with hand-overs of 61 cycles on
       average and a third of the requests refused for lack of work. The
       sizing above needs about 80 running pieces of a few entries each,
       which at a few hundred cycles per piece takes several times that
       split rate. A lane holds one split request of the dispatcher at a
       time, so the rate is bounded by LANES per hand-over time, and the
       bound cannot raise it. The window share of 384 entries, about 430
       tuples of this listing, also lets the run compute only about half
       a root key ahead of the head. The goal is not met (README,
       section 5). HORIZON_CHUNKS = 128
       lets the horizon reach that count, and WIN_ADMIT stops it early when
       the chunks are larger. The ratio test reports, for each of its two
       runs, the tuple count, the cycles from doorbell to completion record
       and the CYCLES counter, and then their ratio. It reports neither E,
       the chunk count, the entries per chunk nor the window occupancy.
   * - Design goal of the packed lists (section 7.5): on the
       seek-bound query's graph and on the triangle listing of the R-MAT
       graph with a hub, the packed run reads fewer lines than the plain
       run and takes at most 1.25 times its cycles, on the default build
     - Met on the default build (top_default_packed_goal_seek and
       top_default_packed_goal_hub of the targets list): 0.39 and 0.02 of
       the plain run's line reads, in 0.56 and 0.83 times its cycles. A
       packed list starts on a line
       of its own and a line holds up to 64 IDs, so a list of more than 16
       IDs with steps of a few bits takes fewer lines than its plain form,
       which also shares its first and last lines with other lists. A
       packed seek never reads more lines than the plain bound for the same
       gap when lines hold 16 IDs or more (Interface Datasheet, section
       4.12). The cycles grow by the nine cycles of the decode pipeline on
       every packed line, which adds about 5% to the 176-cycle miss loop of
       the seek-bound budget above, and is hidden in the hit loop of 27
       cycles by 32 contexts. A target in a later block of the current line
       takes one more compare of that line, with its block chosen by the
       target. The
       packed run also loses the merge stream engine on every leaf with a
       packed atom, which the plain run of the triangle listing uses where
       both lists are long enough, so that run is the one most at risk of
       the 1.25 limit.

Every pipeline stage holds at most about one 32-bit add or compare, which
takes about 1.1 ns at the slow corner. tg_seek and tg_isect have three stages
each, and the crossbars are registered on both sides. The decode pipeline of
the packed lists keeps the rule for carry-propagate adds and
compares, and places up to six levels of carry-save compressors in a stage
without one (Lane datasheet, section 17.4). The default build meets the
clock by the layout estimate and misses it in the unbuffered netlist. The
synthesis results per unit and the failing paths are given in Tanager-WCOJ
Synthesis and in each unit's section, and the misses are listed among the
known issues of the README, section 5.

``make synth SYNTH_TOPS=tg_top`` on the whole default build of commit
``df91d5e`` gave the figures below.

=============================== ==============================================
Item                            Figure
=============================== ==============================================
Cells, macros included          3,175,671
Registers                       720,012
Macros                          1,897
Worst setup slack, estimate     +31.0 ps
Worst setup slack, netlist      -2,320.4 ps
=============================== ==============================================

The estimate's latest path runs in a lane's merge stream engine, from its
state into its first line register. The seek, the split scan and the step
form their sums of 36 bits or more in registered halves (Lane datasheet,
sections 3.5 and 14), and none of them is the latest path. The netlist's
worst path runs in the output unit's reorder window, from its load query
register into the write address of the link RAMs, through nets that are not
buffered, and the worst netlist endpoints lie in that window. The two figures
differ because the estimate includes the buffers that placement inserts and
sizes the adders for the layout, while the netlist report is taken before
any buffering, so a wide fan-out or an add built as a ripple chain passes
the first and fails the second. The unit runs explain their own gaps the
same way in their sections.

14 On-chip storage
==================

RAMs are built through ``tg_ram_1p`` and ``tg_ram_1r1w``, which map arrays
over 4,096 bits to SRAM or register-file macros and smaller ones to flops.
The storage of the default build is listed below, with sizes taken from the
RTL's records.

.. list-table::
   :header-rows: 1
   :widths: 26 50 24

   * - Storage
     - Size
     - Default build
   * - Cache data
     - One one-port RAM per bank, 512 lines of 512 bits
     - 512 KiB
   * - Cache tags
     - One tag word RAM per bank, 64 words of eight 32-bit tags, in one
       fakeram7_64x256 macro, and valid and pseudo-LRU bits in flops
     - 32 KiB of tags
   * - Cache queues
     - Per bank a four-entry response queue and two output slots of 523
       bits, per fill channel a head and a spare register of
       521 bits, per miss channel a two-entry skid buffer, and two request
       entries per lane, all in flops
     - about 6.9 KiB
   * - MSHRs
     - 16 per bank in flops, each a line, a query, an error flag and four
       waiters
     - about 3 KiB
   * - Frames
     - One 1R1W RAM per depth and lane, 32 words of 1,315 bits (key,
       candidate block, three masks, driver position and atom, two bounds,
       and four iterators of begin, end, position and last key)
     - 246.6 KiB
   * - Seek scratch
     - One 1R1W RAM per lane, 32 words of 224 bits
     - 7 KiB
   * - Paired probe lines
     - One 1R1W RAM per lane, 64 lines of 512 bits, holding the first line
       of a pair until the second arrives
     - 32 KiB
   * - Stream buffers
     - Two streams per lane, each 128 lines of 513 bits in four port
       partitions
     - 128 KiB
   * - Read port tag tables
     - 4 ports x 64 tags x 24 bits
     - 0.75 KiB
   * - Result intake
     - LANES x QUERIES x RESULT_CREDITS entries of 779 bits in flops
     - 6.1 KiB
   * - Plan tables
     - About 9,300 bits per copy in flops, one copy in each unit that reads
       the plan, of which synthesis keeps only the fields that unit uses
     - about 1.1 KiB per copy
   * - Reorder window
     - One 1R1W RAM of WINDOW_WORDS = 512 result entries, a link RAM and a
       free word FIFO of 512 x 9 bits each, word tags in flops, and the
       chunk tables of section 10.4
     - 50.1 KiB, with 7.9 KiB of links, free words and chunk tables
   * - Horizon
     - One admitted flag per chunk node and two registers per query, in
       flops
     - 0.3 KiB
   * - Order list
     - One 1R1W RAM of QUERIES x 2 x ROOT_NODES next pointers of 9 bits,
       and one linked flag per root node in flops
     - 2.4 KiB
   * - Packed lists (section 7.5)
     - Per iterator 33 more frame bits (the line last key and its valid
       bit), so a frame word of 1,447 bits in 23 macro columns instead of
       21. Per pair buffer word 128 more bits for the decoded block's
       fields, 10 columns instead of 8. Per lane a decode request of 40
       bits per context in flops, a join FIFO of nine responses in flops,
       and the decode pipeline's registers, about 14,000 flops by count
     - 271.3 KiB of frames instead of 246.6 KiB, 40 KiB of pair buffers
       instead of 32 KiB, and 14 more macros per lane

The frames are larger than an estimate from the
block and the iterators' positions alone (about 26 KiB per lane), because each
frame also holds the pending masks, the two bounds and the last key of every
iterator.

14.1 Layout of the pnr build
----------------------------

The pnr build synthesizes to 1,392,140 cells, 354,449 of them registers,
with 470 macros (``make pnr-synth-tg_top``), far more than the router takes
in reasonable time, so each unit is laid out alone from the same flow
configuration and constraint file. A unit gets a square die whose core holds its cells and macros at 40%
utilization, inside a 2 um margin, and the cells are spread to a placement
density of 0.60. The pins are placed by the flow on M4 and M5 around the
edge. The reset is left out of the floorplan's timing repair, because it is
buffered only during placement.

The port delays of a unit count from the clock's arrival at one of its
registers, whose clock pin the layout picks when it reads the netlist,
because the register across a port hangs on a clock tree of the same depth.
The budgets are those of section 3 of Tanager-WCOJ Synthesis. Hold is repaired
after the clock tree with 20 ps in hand and no limit on the number of
buffers, because a macro's 50 ps hold time on its write data otherwise
comes out a fraction of a picosecond short after extraction.

The SRAM and register-file macros that the RAM wrappers instantiate (the
platform's fakeram7 and fakeregfile macros, listed with their Liberty and
LEF files in the flow configuration) are placed by the flow's macro placer
after the floorplan and before the standard cells, with a 2 um halo on every
side that is kept free of cells. The power grid is the platform's own, with
M1 and M2 rails along the rows and M5 and M6 straps at a 5.4 um pitch, and
each macro is joined from its M4 pins to the M5 straps inside its halo.

In tg_out the placer put the 26 fakeregfile_64x64 macros (13 columns of the
result intake RAM and 13 of the reorder window RAM) in the left and lower
parts of the 271 um die, with columns of the two RAMs side by side. Eighteen stand in
short rows in the left third of the die, from about 58 to 232 um above its
lower edge, four in a row about 30 um above the lower edge, and four in a
row right of the center, 58 um above it. The standard cells fill the right
and upper parts of the core. The output unit before its window picker had
its macros in two rows along the lower edge instead.

In tg_lane the 134 fakeregfile_64x64 macros are 21 columns of the frame RAM
of each of the six depths and 8 of the paired probe lines. On the 416 um die
the placer put 51 of them in the left quarter, from about 107 to 354 um
above the lower edge, and most of the rest in a band across the die between
about 100 and 160 um up and in the lower right below it, with a few along
the right edge. The standard cells fill the upper middle and right, the top
and the lower left corner. Earlier layouts of the lane had the macros in the
lower quarter and in a column right of the center, or in rows along the
lower and upper edges.

In tg_mem the 144 fakeregfile_64x64 macros are the stream buffers, 9 columns
for each of the four port partitions of each of the two streams of both
lanes. The placer spread them over the 379 um die rather than to its edges:
81 stand in the interior in short rows and clusters, 31 on the lower edge
and 32 on the left and right edges, and the upper edge is left to the
standard cells.

In tg_cache the 32 fakeram7_64x256 macros are the data RAMs of the 16 banks,
two per bank for the two 256-bit halves of a line. The placer put the lower
half of every bank in the right half of the 580 um die, between about 180
and 490 um above its lower edge, and the upper half in the lower part of the
die, within 230 um of its lower edge and 140 to 475 um from its left edge.
The two macros of a bank stand 230 to 638 um apart (median 466 um, measured
along the axes), so a line read from a bank is joined from two places of the
die. The layout still meets the clock with that spread (README, section
2.2). The cache before its invalidate and reset were registered per bank
had the lower halves in the lower left quarter and the upper halves along
the upper edge, 307 to 735 um apart.

15 Unit design
==============

The unit datasheets follow, each authoritative on the details of its own
units: the control units, the dispatcher and output unit, the lane, the
adjacency cache and the read ports.

.. include:: arch/control.rst

.. include:: arch/disp_out.rst

.. include:: arch/lane.rst

.. include:: arch/cache.rst

.. include:: arch/mem.rst

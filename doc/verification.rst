==========================================
Tanager-WCOJ Top-Level Verification Plan
==========================================

1 Testbench
===========

The top-level testbench drives ``tg_top`` through its flat ports only. It is
written from the Interface Datasheet, and the expected results come from a C
reference model over DPI-C and from sparse matrix products, never from the
design. The same sources build in the simulator and in Verilator
(``--binary --timing --assert``).

The testbench holds the parts below.

================= ========================= ==========================================================
Part              File                      Job
================= ========================= ==========================================================
Top               dv/top/tb.sv              Clock, reset, host model, write monitor, scoreboard calls
Tests             dv/top/tg_tb_tests.svh    Test sequences, selected by ``+TEST``
Memory model      dv/top/tg_tb_axi_mem.sv   512-bit AXI4 slave on four read ports and the write port
Register master   dv/top/tg_tb_axil_host.sv AXI4-Lite master with random channel order and stalls
Protocol checker  dv/top/tg_tb_axi_chk.sv   Concurrent assertions and cover points on every port
Hand-over monitor dv/top/tg_tb_hand_mon.sv  One record per split request, with its events and kills
Memory image      dv/model/tg_image.c       Sparse byte-addressed image, CSR builder, case file reader
Reference model   dv/model/tg_ref.c         Descriptor validation, leapfrog join, tuple and group scoreboard
Case generator    dv/scripts/rmat.py        R-MAT graphs with fixed seeds into dv/tests/cases
Count reference   dv/scripts/ref_counts.py  Pattern counts by sparse matrix products
================= ========================= ==========================================================

1.1 Memory model
----------------

Every read and write goes to one sparse image with 48-bit byte addresses,
which the host model and the reference model read as well. Lines never written
read as zero. Each read burst is due 120 to 200 cycles after its address
handshake (uniform, or fixed by ``+LATENCY=N``, or bounded by ``+LAT_MIN`` and
``+LAT_MAX``). Each beat is taken from a random due burst, so beats of
different IDs interleave and bursts complete out of order. ARREADY, RVALID,
AWREADY, WREADY and BVALID are each withheld at random (30% of cycles) unless
``+NO_BACKPRESSURE`` is given. Write responses follow 2 to 30 cycles after the
data. Address ranges can be set to answer SLVERR or DECERR on reads or on
writes. A write that answers an error leaves the image unchanged. Address
ranges can also be set to answer late: a read burst that touches one is due
no earlier than the range's set number of cycles after its address handshake.

The model checks at each address handshake that ARLEN is at most 7, ARSIZE is
6, ARBURST is INCR, the address is line aligned, the burst stays within its
4 KiB page, the port has fewer than 64 bursts outstanding and the ARID is not
in use by an outstanding burst. On the write port it checks AWLEN = 0,
AWSIZE = 6, INCR, WLAST = 1, an aligned address and AWID at most 4.

1.2 Host model
--------------

The host model allocates relations, plans, descriptors and rings in the image
at random line offsets above 0x7A50_0000_0000, so that lists cross 4 KiB pages
at varied places and every address uses the upper bits. It programs the ring
registers, copies each descriptor into the descriptor ring, runs the reference
model on that copy and rings the doorbell. It keeps at most four descriptors
between the doorbell and their completion record.

The register master is one clocked process that drives the AXI4-Lite
channels, in random order and with random READY stalls on the response
channels. For the access in the first cycle after reset, the request is loaded
during the last reset cycle and its VALID rises together with ``rst_n``. One
host process follows every query, and tests hand it queries and wait for them.

The host finds a query's slot by its tag in Q_STATE and consumes the output
ring by OUT_PROD and OUT_CONS, normally, slowly (one line every 50 to 200
cycles), with a write of OUT_CONS at every poll even when no line is new, or
not at all, as the test sets per query. It reads completion records
from CMPL_PROD, advances CMPL_CONS and clears IRQ_STATUS. It checks that irq
was raised for each record and that it falls once the status bit is cleared.

1.3 Reference model
-------------------

The model reads the descriptor and plan from the image and applies the
validation checks of the datasheet's descriptor fault table in code order. A
valid query is run as a depth-first leapfrog join. At each depth the shortest
list drives and every other list is searched by galloping. Binding a key opens
every list it selects, reading both offsets unless the key is at or above N,
and rejects the key if any opened list is empty. The model returns the tuples
in lexicographic order, the count and the status. It reports BOUNDS for
decreasing offsets, an offset above E or upper offset bits set, and
LIST_ORDER when a list it enters is not strictly increasing.

In grouped form the model keeps, for each root key in increasing order, the
number of tuples found under it, and omits keys with none. Because every
depth binds its keys in increasing order, the tuples come out in
lexicographic order, which is the order of ordered mode. For a non-zero limit
in tuple form the model still finds the whole result and reports LIMIT when
the result holds at least that many tuples. The scoreboard then takes the
written tuples as a sub-multiset of the result, exactly LIMIT of them, and in
ordered mode as its first LIMIT tuples.

The model checks every list of a depth for order when the depth is entered.
The design may gallop past a bad entry and never read it, so a test that
expects LIST_ORDER uses a list whose fault lies in a line that the search
reads, or a list that must be read in full (a single-atom variable).

The error address of LIST_ORDER is the line that showed the fault (Interface
Datasheet, sections 4.6 and 4.11), which depends on the lines that the lane
reads. A depth that holds a fault is therefore walked again in the lane's
read order (lane datasheet, sections 3.4, 8 and 11, and Microarchitecture,
sections 7.2 and 7.5), and the first fault that this walk sees gives the
line. The testbench passes BLOCK_IDS to the model for the walk. Its rules
are listed below.

================== =========================================================
Step               Walk
================== =========================================================
Unit               A block of BLOCK_IDS IDs of a plain list, or one packed
                   line
Driver             The shortest list, in lines when a packed list is
                   compared, loads its units one after another. Keys outside
                   the bounds of the masks are no candidates, and a key at
                   or above the upper bound ends the driver after its unit
Other atoms        In atom order, each resolves the open candidates of the
                   unit in key order. It compares its current unit, then
                   gallops from it in seek mode (remainder above SEEK_RATIO
                   times the driver's) or compares the next unit in merge
                   mode. An atom that reaches its end ends the depth after
                   the unit
Gallop             Probes, pairs and binary phase of the lane datasheet,
                   section 3.4
Own check          Keys of a unit rising from the position read, a packed
                   line decoded without fault, and the first key above the
                   iterator's last key. The fault is given at the unit's
                   line
Pair check         The first key of the second line against the last key of
                   the first, or of the second block against the key before
                   it when both 4-ID blocks lie in one line. The fault is
                   given at the second line, unless the first unit fails its
                   own check
Last key           The last key of the compared unit during a gallop, and
                   the key before a found position when its unit holds it
================== =========================================================

The walk leaves out the merge stream engine, which reads both lists line by
line, splits, the driver's gallop to its lower bound, and the order in time
between depths and lanes. When the walk sees no fault, the model gives the
line that holds the first key out of order, although the lane may never read
it.

The model takes the format byte of each relation record and checks it as
FORMAT, the last check of the fault table. A packed list is decoded from the
lines in the image when its depth is entered, by a decoder written from the
Interface Datasheet, sections 4.9 to 4.11, that shares nothing with the
encoder. Each line's header and fit, every block's last key against
0xFFFFFFFF, each block's first key against the block before it and each
line's first key against the line before it are checked there, and a fault
gives LIST_ORDER at the line's address. The join then runs over the decoded
keys as over a plain list. A decoded list is kept by its first line for the
rest of the query, so a list opened again is not decoded again.

1.4 Case files and sparse matrix counts
---------------------------------------

The R-MAT generator draws edges with quadrant weights 0.57, 0.19, 0.19 and
0.05 until the requested number of distinct edges without self loops is
reached, then joins vertex 0 to a random set of vertices when a hub is asked
for. It counts undirected edges, or directed pairs with ``--directed``, and
keeps each edge once in either case. The testbench stores each case as a symmetric adjacency with sorted
lists. The case files below are committed with the generator, which is named in
their first line.

============ ======== ====== ==== ===== =============================================
Case         Vertices Edges  Seed Hub   Use
============ ======== ====== ==== ===== =============================================
rmat_s6      64       256    1    0     Tuple output and every build
rmat_s6d     64       311    5    0     Dense ordered listing, 384 directed pairs drawn
rmat_s8      256      1,024  2    0     Counts and long-running queries on small builds
rmat_s10     1,024    4,096  3    0     Spare case for longer runs
rmat_hub     4,096    65,536 4    1,024 Lane balance measurement
============ ======== ====== ==== ===== =============================================

``ref_counts.py`` builds the adjacency matrix A of each case with SciPy and
writes trace(A^3) (ordered triangles), trace(A^3)/6 (triangles with a < b < c),
trace(A^4) (closed 4-walks) and the 4-cliques with a < b < c < d into
``dv/tests/cases/ref_counts.txt``. The 4-cliques are counted as the sorted
triangles among the higher neighbors of each vertex a, with one product of
the upper-triangular adjacency restricted to those neighbors per vertex. The
testbench compares the block's count and the reference model's count with
that file. ``ref_counts.py --check`` recomputes the counts and fails when the
committed file differs. The triangle test on the lane1 build runs that check
through ``+RECHECK_COUNTS``, so every ``make test`` run repeats it.

The testbench's image builder writes every case in either form from the
same staged edges, so ``rmat.py`` and the case files stay as they are and
the sparse matrix counts hold for both forms. The encoder follows the rule
of the Interface Datasheet, section 4.10, with the offsets in line indices
and E in lines. The plusarg ``+PACKED`` chooses the form of every relation
that a test builds from staged edges: ``none`` (the default, which leaves
every image byte-identical to that of the plain testbench), ``all``, or
``mixed``, which stores each relation in both forms and has atom i of
variable v take the packed copy when v + i is odd, so that the atoms of one
variable mix both forms. The ``packed_`` tests choose the form of each relation
themselves.

2 Checks
========

The table below lists where each property is checked.

======================================================== =========================================
Property                                                 Checked by
======================================================== =========================================
Tuples of a query, as a multiset                         tg_sb_check against the model
Tuple order in ordered mode, and the first LIMIT tuples  tg_sb_check against the model
Group records: key and count, each key once, reserved 0  tg_sb_check_groups against the model
Group record order in ordered mode                       tg_sb_check_groups against the model
Ordered output cut short is a prefix of the order        tg_sb_check and tg_sb_check_groups
Count equals the tuples or records written               Completion record check
Count, status, fault code, slot, desc_index              Completion record check
Reserved record bytes zero, err_addr set on errors       Completion record check
Lines written equal out_lines and ceil(4 nvars count/64) Completion record check and write monitor
Tail strobe covers exactly the complete tuples           Write monitor
Ring line j written at out_base + 64 (j mod size)        Write monitor
No ring line written past OUT_CONS + size                Write monitor, following OUT_CONS writes
Ring writes carry the slot as AWID, records AWID 4       Write monitor
No write outside a live ring                             Write monitor
Slot registers agree with the record                     Completion record check
irq raised per record, dropped after clearing            Host model
AXI burst rules, ID reuse, 64 outstanding, 4 KiB         Memory model
VALID payload stable until READY, all channels           Protocol checker assertions
VALID and READY outputs low from the second reset cycle  Protocol checker assertion
VALID and READY outputs low in the first reset cycle     Protocol checker, with ``+STRICT_RESET``
Register reset values, RO, W1C, SLVERR, byte strobes     ``regs`` test
Counts against sparse matrix products                    check_scipy in the tests
No test runs past its cycle limit                        Watchdog, ``+WATCHDOG=N``
Each tuple of a query written once, across lanes         Scoreboard, over the ring lines taken
Count equal to the complete tuples written               Scoreboard, from the write monitor
No read outside the plans of the running queries         ``a_read_planned`` at every AR handshake
No key decreases within a level                          ``a_key_rises`` of the lane checker
Handshakes and FIFOs of every unit                       Unit checkers, section 2.1
Donor refused for no work again only after a frame write Split hint check of the step probe
======================================================== =========================================

The exactly-once check keeps every tuple word that the host takes from a
ring. When the record arrives, the first ``count`` tuples must be distinct,
and ``count`` must equal the complete tuples in the lines that the write
monitor saw (64 bytes for each line but the last, whose strobe gives its
bytes). A query that ends on a write error is exempt from the second rule,
because lines may be lost. The read check takes the descriptor copy in the
ring and the plan it names, and allows the descriptor ring, the plan lines,
and the offset, neighbor and label arrays of the plan's relations. Every beat
of a burst must fall in one of them for a query that has been submitted and
whose record has not been read.

A refused SPLIT clears its donor's work hint until the donor's next frame
write (Lane Datasheet, section 9). The split hint check in the step probe of
every lane (``tg_tb_split_step_probe``) follows the refusals for no work and
the frame writes that the split unit's summary takes. It fails when one
context is refused for no work twice with no such write between, because the
split unit then chose the donor from a stale hint. A write in the cycle of
the first refusal counts as between, because it reaches the summary after
the clear. The check is on in every top-level test, with or without
``+SPLIT_MONITOR``. It has no row among the deliberate checker bugs of
section 2.2, whose script takes a catch only from a ``*_chk.sv`` file.
It was run instead on a copy of the tree with the clear taken out, where
top_default_ordered_split_hint failed with the check's error (section 10).

The hand-over monitor (``tg_tb_hand_mon``) keeps one record for every split
request that a lane takes, in the order of the takes. A record collects the
events of its chunk (``reg_ack`` of the donor's split unit, the split item,
the recipient's write-back at the end of filling and the finish notice), and
the reply to the open request of its lane. The dispatcher returns a chunk
identifier to its pool at the finish notice or at a refusal, so one
identifier names several records in turn. The next take of an identifier
starts a new record and leaves the earlier one as it was. A record therefore
collects events from its take until the finish notice of its chunk, and a
refused record until its identifier is taken again, so that a recipient
filled in error is still seen. A kill meets every record of its query whose
chunk has not finished and whose request is still unanswered, or whose
recipient left filling at most 64 cycles before the kill. hand_kill counts
the phase of every record that a kill met, and the hand-over tests print the
requests recorded beside the chunk identifiers that they used.

2.1 Unit checkers
-----------------

Every unit checker is bound by module type from the checker lists that
``dv/top/tb.f`` reads, so its assertions run in every top-level test on every
build. The unit testbenches read the same lists. The checkers are listed
below.

================= ======================= ====================================================
Checker           Bound to                Properties
================= ======================= ====================================================
tg_handshake_chk  FIFO and skid outputs   Valid held and data stable until ready, quiet in reset
tg_fifo_chk       tg_fifo, tg_skid        Occupancy steps, no overflow or underflow, drain,
                                          words leave in order against a shadow ring,
                                          empty with room after a clear
tg_ram_chk        tg_ram_1p, tg_ram_1r1w  Address known and in range while enabled
tg_regs_chk       tg_regs                 AXI4-Lite responses, abort and invalidate pulses
tg_cmd_chk        tg_cmd                  Read tags, plan broadcast, slot states, flush and
                                          record handshakes, completion producer, a write
                                          error of the flush answer kept over LIMIT with its
                                          address
tg_err_chk        tg_err                  Kill and status of each slot, first error kept
tg_lane_chk       tg_lane                 One operation per context, credits, result and line
                                          request handshakes, reads inside lists, keys rise,
                                          the holding and waiting flags
tg_seek_chk       tg_seek                 No seek moves back, probe and span shapes
tg_merge_chk      tg_lane (merge engine)  Offers and steps, stream opens held, no read past
                                          the opened lines, result keys inside their bounds
tg_cache_chk      tg_cache                Lane tags, invalidate, miss and fill channels
tg_cache_bank_chk tg_cache_bank           One way per line, tag words kept, response queue
                                          room, MSHR table bounds, a lane tag waits once and
                                          is answered once
tg_mem_chk        tg_mem                  AXI read shape, page, IDs, open bursts, R handshake,
                                          misses and fills
tg_mem_stream_chk tg_mem_stream           Stream delivery, idle state, occupancy
tg_disp_chk       tg_disp                 Work item handshakes, epochs, hand-out rules, live
                                          counts, splits, one holder per split identifier,
                                          requests only to free records, the reserve rule,
                                          root cursor step and mask, no donor and no split
                                          while a context of the query waits
tg_out_chk        tg_out                  AXI write shape and responses, flush and record
                                          handshakes, one flush step per request, result
                                          credits, ring space, LIMIT, window credits, ordered
                                          commit, head progress
tg_tb_axi_chk     tb, at the block ports  VALID payload held, reset quiet, known controls
================= ======================= ====================================================

The Interface Datasheet (section 2) sets no least reset length, so one cycle
of reset is a complete reset, and a property that looks back holds only over
history that lies after reset. This covers ``$past``, ``$stable``, ``$rose`` and ``$fell``, a sequence over
more than one cycle, and a delay register of the checker's own. Each checker
with such properties keeps a register ``past_valid`` that is low in the first
cycle after reset, and the disable condition of each of these properties
takes its sampled value, because ``disable iff`` reads current values and
the register changes at the clock edge. A property that looks n cycles back
is disabled by a bit of ``past_valid`` that stays low for the first n cycles.
The first cycle after reset is therefore not the start of such a property.
The properties of the reset cycles themselves have no disable condition. The
handshake checker, the FIFO clear rule and the read port and stream holds
keep reset as a term of their antecedent instead, which is false at the edge
where a short reset ends.

The checkers of tg_cmd, tg_err, tg_lane, tg_cache and tg_mem have ports bound
to members of the unit's interfaces (``rd.req_valid``, ``fill.miss``,
``csr.invalidate``). An earlier simulator release read such a port as high
impedance, so that a property on it passed unchecked. With the simulator now
in use this was not seen again: every interface member named in these binds
was probed from a bound module in top_lane1_triangle_s6, and in the unit
testbenches of the cache, the read ports and the output unit, and each read
its signal's value and toggles, with no unknown cycle after reset. The binds
were left as they are. The output unit and the dispatcher keep their internal
copies. Verilator was not probed this way.

2.2 Deliberate checker bugs
---------------------------

Each checker has one deliberate test bug in ``dv/mutants/checker_bugs.tsv``,
which shows that the checker can fire at the top level, and tg_lane_chk has
three more for its checks of handed last keys. A bug is applied to a
copy of the tree like a mutant and never to the product. It counts as caught
only when the first error of its test comes from a checker and the named
checker is among those that fire, so a scoreboard or host model mismatch is
no catch. The runs stop at the 50th error and under a 200,000-cycle watchdog.
``make checker-bugs`` runs them two at a time outside CI. The bugs are listed
below with the property of that checker that fires.

=== ================= ======================================================== ==================
ID  Checker           Planted bug                                              Property
=== ================= ======================================================== ==================
C01 tg_handshake_chk  tg_skid output valid set in reset                        a_valid_reset
C02 tg_fifo_chk       tg_fifo input ready set in reset                         a_in_ready_reset
C03 tg_ram_chk        Cache tag RAM one word short of its sets                 a_addr_range
C04 tg_cmd_chk        Completion producer steps by two                         a_prod_step
C05 tg_err_chk        A list or memory error sets its status but no kill       a_kill_code
C06 tg_regs_chk       Abort pulse given to a slot that is not running          a_abort_running
C07 tg_lane_chk       Result message started without a credit                  a_credit_positive
C08 tg_seek_chk       A seek found in its first block returns the block start  a_never_backward
C09 tg_cache_chk      Lane request ready in reset and while invalidating       a_ready_reset
C10 tg_cache_bank_chk MSHR waiter count kept when the entry is freed           a_waiter_bounds
C11 tg_mem_chk        RREADY held low with room in the landing buffer          a_rready
C12 tg_mem_stream_chk Stream line presence set in reset                        a_idle_quiet
C13 tg_disp_chk       Root work items carry the next epoch                     a_item_epoch
C14 tg_out_chk        Result credits returned in reset                         a_credit_return
C15 tg_tb_axi_chk     Write queue popped before its address is taken           a_aw_hold
C16 tg_merge_chk      Merge stream ready after its last opened line            a_read_inside
C17 tg_lane_chk       A recipient's PRIOR of a handed range names another atom a_hand_last_key
C18 tg_lane_chk       HALF and REST clear the last key of every handed atom    a_hand_returned
C19 tg_lane_chk       HALF and REST hand every atom the driver's range         a_hand_last_key
=== ================= ======================================================== ==================

C15 also trips ``a_aw_held`` of the output unit checker in the same cycle,
because both check the AW channel. The other bugs are first reported by the
checker they are written for. C17 and C18 run in the lane testbench
(lane_split), which makes hand-overs of a driver range below the root, and C19
in lane_split_merge_return_within, whose hand-overs within lane 0 follow a
merge return. C18 also trips a_hand_last_key at the recipient, and C19 trips
a_hand_returned in lane_split. With the earlier checker, which looked only at
the driver under HALF and REST, lane_split passed under C18 with no error,
because a handed position without its key is still a valid lower bound.

``make checker-bugs`` ran as a whole on a clone of commit ``7b6bc62``, the
RTL of this tree with the ordered hand-out bound, two rows at a time while
other simulations shared the machine, and ended with exit status 0 after
3 min 45 s. All 19 rows ran and every one was caught by its named checker,
with the property of the table as the first error of its log, except C15,
whose first error is ``a_aw_held`` in the same cycle as ``a_aw_hold``. The
lines of C08 and C13 had moved (to lines 375 and 652) and were found by
their text. No checker missed its bug, so no checker was changed. Earlier
runs of the same command on ``ff9ce78`` and on ``ad4c812`` caught the same
19 rows with the same first errors.

On ``69b484b``, with packed lists built, the lines of C08 and C17 had been
rewritten (the seek's FOUND position now goes through its packed position
form, and the hand-over's PRIOR through the packed line address). Their
rows now name the new lines, with the same faults on plain positions, and
``make checker-bugs`` caught all 19 rows on that tree, 17 in one run and
C08 and C17 in a second run after the rows were moved. The checkers added
with packed lists, tg_lane_packed_chk and tg_split_cut_chk, have no rows of
their own.

3 Tests
=======

Each test runs from a random start state of the block, with assertions on and
on a fixed seed, and ends with ``TEST PASSED`` or fails with ``$error``. The
from_x tests alone start the block from X in four states (DUT column ``-``
in the test list), and stop at their 50th error. The tests are listed below.

================== ============================================================================
Test               Sequence
================== ============================================================================
regs               Access in the first cycle after reset, reset values, ID and build words,
                   read-only writes, byte strobes, SLVERR on unmapped addresses, abort of a
                   free slot, INVALIDATE, a small triangle count
triangle           Ordered and a < b < c triangle counts against the model and SciPy, and with
                   ``+TUPLES`` both listings against the model through a wrapping ring
cycle4             Closed 4-walk count against the model and SciPy, listing with ``+TUPLES``
lane_reuse         A vertex list spanning many lines reused by sibling bindings two depths
                   down, several survivors per depth-1 block, sorted and unsorted triangles
                   and 4-cliques in tuple and count form
corner             Empty lists, relations with N = 0 and with E = 0, the path R(x,y), S(y,z)
                   with N_S < N_R, a relation over N = 2^32 with root keys up to 0xFFFFFFFF,
                   and 0xFFFFFFFF as the last key of adjacent lists, in both forms. Then two
                   lists intersected where one ends in 0xFFFFFFFF and the other is exhausted
                   below it, empty or also holds it, with both atom orders
desc_fault         One descriptor for each fault code 1 to 15, two with several faults,
                   form 3, and a valid query behind them
abort              Abort of a running count query, abort of a query stalled on its full ring,
                   abort of a free slot, then a new query
list_order         An unsorted list, a duplicate within a line and across a line boundary,
                   decreasing offsets, an offset above E and upper offset bits, each ending
                   its own query while a slowly consumed tuple query keeps streaming
pair_dup           A plain list of 128 IDs whose line 2 begins with the last key of line
                   1, searched in seek mode from a driver list of two keys, in tuple, count
                   and grouped form on lists of their own, beside a slowly consumed
                   triangle listing. The driver {0, 37} makes the seek gallop over lines 1
                   and 2 as one pair. On 4-ID blocks the driver {24, 34} reads them in the
                   pair of blocks 4 and 8, and then pairs blocks 7 and 8 across the line
                   boundary. Each query must end with LIST_ORDER and err_addr at line 2,
                   which the model must give, and the test fails unless both lines were
                   requested on the read ports within 8 cycles of each other
pair_dup_packed    The same over a packed list of 64 lines of 64 IDs whose line 2 begins
                   with the last key of line 1, with the driver {0, 150}
pair_far           As pair_dup over a plain list of 0 to 95 and then 36 to 195, with the
                   driver {0, 100}. Lines 4 and 8 are read as one pair (blocks 4 and 8, or
                   16 and 32 on 4-ID blocks), and line 8 begins below the end of line 4.
                   The first key out of order lies in line 6, which no probe reads, and
                   err_addr must be line 8
pair_far_packed    The same over the packed list of pair_dup_packed with line l running
                   from 64l - 200 from line 6 on, and the driver {0, 600}
pair_first         As pair_dup over a plain list of 0 to 127 with 23 again at position 24
                   and 1000 at position 31, with the driver {0, 37}, so lines 1 and 2 are
                   read as one pair. On 16-ID blocks line 1 fails its own check and
                   err_addr must be line 1. On 4-ID blocks only block 4 of line 1 is
                   checked, the pair check fails, and err_addr must be line 2
line_carry         A list intersected line by line whose second line starts below the
                   end of its first, reached because a driver key lies above the first
                   line, in count and tuple form and at two line offsets, then the same
                   lists in order, which must pass
mem_error          SLVERR on neighbor lines, DECERR on offset lines, SLVERR on one output ring
                   line, beside a healthy query
ring_full          A tuple query whose ring is never consumed beside a count query, which must
                   complete, then the stalled query resumes, then a two-line ring consumed slowly
ring_carry         Three queries at once whose rings are placed so that the line address
                   carries from bit 0 into bit 38 or into bit 41. The descriptor ring of
                   four entries lies one line below line 5 * 2^38 and the completion ring
                   of four records two lines below line 7 * 2^38, so both cross it. A
                   triangle listing on an eight-line output ring lies three lines below
                   line 2^38 and crosses it again at every wrap, an ordered sorted triangle
                   listing on a 128-line ring lies 1 to 80 lines below line 3 * 2^38, and
                   grouped sorted triangles lie two lines below line 2^41 (byte address
                   0x8000_0000_0000). The write monitor checks every line address, and the
                   test fails unless each output ring was written past its boundary
multi              Two or four mixed queries at once with a two-record completion ring
reset              Reset in mid-traffic twice (after a random 1,500 to 6,000 cycles, or
                   once either of its two queries is done), a read or a write in the first
                   cycle after it, reset values, then a new query
reset_one_idle     One count query completed, then rst_n low for exactly one rising edge,
                   the reset value of every register, and a triangle listing against the
                   model. Every bound checker must stay silent across the reset
reset_one_busy     Four triangle queries (two counts, two listings) running, the same reset
                   with a register read in the first cycle after it, then as reset_one_idle
reset_one_ordered  An ordered triangle listing held on its full two-line ring for 20,000
                   cycles beside a slowly drained ordered grouped 4-cycle query, then as
                   reset_one_busy, with an ordered listing after the reset
clique4            4-clique count (a < b < c < d) against the model and SciPy, and with
                   ``+TUPLES`` the listing against both
labels             Label bitmaps at the root, at depth 1 and at depth 2 of a triangle with
                   gt, lt and ne masks, bitmaps that end below N and run past it with set
                   bits beyond label_n, a 4-clique labelled at depths 1 and 3, a labelled
                   path over a root range, an all-zero bitmap, and bitmaps over the whole
                   key space that pass 0xFFFFFFFF, in both forms
limit              LIMIT at 1, at a tuple that straddles two lines (6), at exactly the total,
                   one above it and far above it, ordered and unordered, and LIMIT 100 on a
                   two-line ring with a slow host. Far above the total, the unordered run
                   lists the 4-cycles and the ordered run the unsorted triangles, because
                   ordered_splits lists the ordered 4-cycles in full on the same builds
split_hint         The ordered 4-cycle listing alone, with no limit, aborted 150,000 cycles
                   after it takes its slot, so that its donors are cut at their leaf depth
                   and wait for window credits while split requests come in. It must end
                   ABORTED with a prefix of the order (or OK against the model), and the
                   split hint check (section 2) must stay silent
ordered            Ordered sorted and unsorted triangles (one on a four-line ring with a slow
                   host), ordered 4-cliques and ordered grouped triangles on a two-line ring
                   with a slow host, all four at once
ordered_ring_full  An ordered query whose two-line ring is not consumed, beside a count and an
                   ordered listing started later, which must finish. The stalled query then
                   resumes. An ordered query aborted on its full ring must leave a prefix of
                   the order and free its slot for a new ordered query
grouped            Grouped triangles (sorted and unsorted), 4-cliques and ordered 4-cycles,
                   a root range, a range with no group, a grouped query with a limit (fault
                   LIMIT), several at once with slow hosts on small rings
grouped_hub        Grouped sorted triangles over root keys 0 and 1 of rmat_hub, ordered and
                   unordered, so that the hub key's count is shared by split work
forms4             Tuples, a count, grouped counts and ordered tuples in four slots at once
balance            Measurement of the lane busy fraction, see section 6 (targets list)
seek_rate          Measurement of line reads per cycle, see section 6
merge              Two lists of 1,000 to 4,000 IDs under every root key, in count and tuple
                   form, which the lanes' merge engines stream. Fails when no burst of more
                   than one line is read
split_storm        Sorted triangles and 4-cliques over root key 0, triangles over keys 0 to 3
                   and over the whole range, in tuple and count form, so that idle contexts
                   split the busy ones throughout. The tuple queries pass the exactly-once
                   check and the whole-range counts are also checked against SciPy. With
                   ``+ORDERED`` the listings are ordered and ordered grouped triangles and
                   4-cliques over the same ranges follow
split_abort        A 4-clique count over keys 0 and 1 aborted while its contexts split, then
                   a triangle listing in the freed slot
split_last_key     One root key whose 39 triangles form a chain, in both forms (with
                   ``+ORDERED`` the listings ordered and an ordered group added), so that split
                   requests meet the busy context on its last key at each depth
split_clique_line  4-cliques of an 8-clique, whose lists each lie in one line, over root key 0
                   in both forms and over the whole range
split_boundary_dup Lists of 32 IDs with a duplicate at positions 15 and 16, the boundary that
                   a split of a donor in the first block hands over at, over 64 root keys
                   and over one, each ending with LIST_ORDER while a slowly consumed tuple
                   query keeps streaming
split_hub          Two sorted triangle counts over root keys 0 and 1 of rmat_hub at once, where
                   nearly all work is split below the root and donors are met between a
                   merge's return and its MRET
split_register     A hub joined to 300 vertices, over root key 0: grouped triangles, ordered
                   and unordered, an ordered listing, and ordered grouped 4-cliques over keys
                   0 and 1, so that donors leave a shared key right after their splits
ordered_credit     Ordered unsorted triangles and ordered grouped 4-walks, each alone so that
                   it holds every context it may, then both beside an unordered 4-clique
                   listing, all on two-line rings with a slow host and under the watchdog
ordered_hold       An ordered listing left on its full two-line ring while a slow listing, a
                   triangle count and an ordered listing complete beside it, with no line written
                   meanwhile. The host then drains it and it must finish in order. Then an
                   ordered listing and ordered grouped 4-walks held the same way are aborted
                   with the host still away, and must complete with ABORTED, a prefix of the
                   order and the count of tuples or records written, while a 4-clique listing
                   keeps streaming. A new ordered query then runs in a freed slot
limit_abort        A limit of 24 over lists of 16 IDs on a two-line ring that the host leaves,
                   so the limit is reached with the ring full, then aborted. It must complete
                   with ABORTED and the 16 tuples written without OUT_CONS moving, while a
                   slow listing streams. A new limited query then runs (``+ORDERED``: both
                   ordered)
grouped_single     Grouped queries of one variable over root ranges with a label bitmap at
                   the root, and over the top keys with and without a bitmap, unordered and
                   ordered (``+UNORDERED`` leaves out the ordered ones), so every key that
                   binds is a group with count 1, then the same keys in tuple and count form
split_block        One root key whose variable 1 joins a block of eight candidates with two
                   long lists (about 7,000 and 10,500 IDs), so its only work is one block and
                   each candidate costs two long seeks. Tuples and counts over one and four
                   root keys with two and three variables, blocks of two candidates whose
                   last one is far, and a count aborted while its blocks are split, followed
                   by a listing in the freed slot. The cache is cleared before each case.
                   With ``+ORDERED`` the listings are ordered and ordered groups are added
split_block_error  The split_block shape with a duplicate or a disorder at each of the seven
                   neighbouring position pairs of the candidate block, one query each, every
                   one ending with LIST_ORDER while a slowly consumed triangle listing keeps
                   streaming and ends with OK
slot_ends          Two rounds of four tuple queries, each with a LIMIT of 40 on a two-line
                   ring read by a slow host, so that every slot ends on LIMIT at once
from_x             The triangle counts, with the block started from X in four states. The
                   run fails unless the control outputs are unknown before the first clock
                   edge, and ``tg_tb_known_chk`` asserts from the first cycle after reset
                   that every VALID, READY and irq output is known, and the AXI control
                   fields of every valid channel
hand_storm         Sorted 4-cliques over root key 0 and triangles over keys 0 to 3 and over the
                   whole range, each query alone, in tuple and count form (with ``+ORDERED``
                   the listings ordered and ordered groups added). The first two shapes must
                   be split within the lane, and on a build of one lane no split may reach
                   the lane as beats. The lane must take a context for every split within
                   the lane that it accepts and for every split item, and for nothing else,
                   and LANE_BUSY must stop once the queries are done. On ctx4 the other three
                   slots hold queries whose last line waits for ring space. Such a slot holds
                   no context and keeps its idle context as a free slot does, so the query
                   under test runs on one context, and no lane may take a split request of
                   it
hand_mixed         Sorted triangles over root key 0 of rmat_hub as a count, a listing with a
                   limit of 6,000 and a group (with ``+ORDERED`` the listing and the group
                   ordered), each of which must be handed over both within the donor's lane
                   and between lanes. The key's work fills the donor's lane, and only then
                   goes to the other lanes
hand_kill          Rounds of a 4-clique storm over root keys 0 and 1, each aborted a chosen
                   time after a lane takes a split request for its own contexts. Every
                   split request that the kill met is counted, also one under a reused
                   chunk identifier (section 2), in its phase: before ``reg_ack`` (the
                   reply must be refused and no context taken), between ``reg_ack`` and
                   the CUT's write-back (the reply must be accepted and the recipient
                   released at its CUT) or after the write-back. The aim follows the
                   offsets that earlier rounds measured, the run fails if any phase is
                   never met, and a listing then runs in the freed slot. On ctx4, where the slots are held as in hand_storm, six rounds
                   abort the storm 500 to 4,000 cycles after it takes its slot, and no query
                   may be split
stream_ports       Rounds of two-atom merges over lists of 500 to 3,000 IDs at random line
                   offsets, until read port 0, or the port of ``+STREAM_PORT``, has taken a
                   stream burst of two to seven lines (cover point cg_read x_port_len). For
                   another port than 0 the memory holds ARREADY low on the other three ports
                   for 2,000 of every 3,000 cycles, so that their AR skid buffers fill and
                   the port choice passes them over
merge_error        Root key 0 alone joins every second ID (1,024) with every third (700), so
                   that its one context hands the leaf to the merge stream engine, beside a
                   slowly consumed triangle listing. Four cases, one query each: two keys
                   swapped in line 6 of one list, a key repeated across the boundary of
                   lines 2 and 3 of the other (both LIST_ORDER), SLVERR on line 10 of one
                   list and DECERR on line 5 of the other (both MEM_ERROR). err_addr must lie
                   in the bad line, a stream must have opened, a read error must reach the
                   lane on a stream, and the listing must still be running when the bad
                   query ends and then end with OK against the model
read_hold          The seek_rate lists (8 keys against 1,024 under each root key) as a count
                   and a listing, with the memory answering without backpressure and
                   starting R beats only in every second run of 256 cycles (``+R_BATCH``
                   sets another length), so that the misses of each quiet run return back to
                   back on all four ports. Fills that meet on one cache bank hold off a fill
                   channel until the landing buffer is full. The test fails unless some port
                   holds RVALID high with RREADY low, and both queries must equal the model
merge_return       Root key 0 joins 480 IDs, 400 of them dense below 2,000, with 2,048 IDs
                   of which 48 fall in that range, in eight tuple queries one after another.
                   The merge hands the leaf back with both positions beyond their begins and
                   without their last keys, and the idle contexts split it at once. The test
                   fails unless some recipient starts with a position left by a merge
                   return (the lane checker's c_hand_returned), and every query must equal
                   the model
iface_fields       The ordered flag in count form, and label_base and label_n of variables
                   without a bitmap (unaligned, and label_n past the key space) in every
                   form, each ending OK against the model
iface_count_base   Count-form queries with an unaligned out_base and out_log2 of 0, 31 and
                   25, which must run to the model's count
iface_regs         READS of an empty root range (the six plan lines) and of a query run
                   alone after INVALIDATE (the lines that crossed the ports, less the
                   descriptor), CYCLES equal to the record's cycles, the slot registers after
                   a plan fault (tag, status, OUT_PROD and COUNT of the query before, READS of
                   the plan, OUT_CONS zero), and an OUT_CONS write to a free slot that reads
                   back and is not seen by the next query on a two-line ring
iface_order        A tuple, a grouped, an ordered tuple and an ordered grouped query at once
                   on small rings, whose ring writes must interleave while the write monitor
                   checks each query's line order
iface_write_error  A write error on line 0, 3, 4 or 5 of tuple, 4-clique and grouped queries,
                   three of them ordered. out_lines, the count and err_addr must be as the
                   datasheet gives them, and ordered output before the error a prefix of the
                   order. Ordered groups cut by a read error must be a prefix as well
iface_desc_read    Two descriptors whose read answers SLVERR and DECERR, collected by the test:
                   tag 0, slot 0xFF, DESC_FAULT with fault READ, then the next descriptor runs
iface_fault_order  Plan read errors beside plan faults and beside faults RING and LIMIT, an
                   unaligned plan address beside a plan fault, and a plan read error beside a
                   MASK fault, each against the code the datasheet gives
iface_limit_abort  A limit of 20 pairs on a two-line ring that the host leaves, aborted while
                   it waits for room in state 2 or 3 (ABORTED, 16 pairs in two lines), a
                   limit of 24 pairs, which ends on a line boundary, aborted right after the
                   AW of its last line (24 pairs in three lines, ABORTED in at least one of
                   eight rounds), and a limit of 20 aborted once Q_STATE reads 4 or 5 (LIMIT)
group_kill         Three slots held, then four grouped triangle queries over root keys 0 and
                   1, ordered and unordered, each aborted once its splits share group slots.
                   The next grouped query is written before the kill, so it starts in the
                   freed slot, and it must be split and equal the model
ordered_dense      The closed 4-walks of rmat_s6 (55,996 tuples) alone, unordered and then
                   ordered, each after INVALIDATE on a ring of 64 lines with the same host,
                   and each checked against the model, the ordered one exactly in order.
                   Both runs are timed from the doorbell to the completion record, and the
                   test fails when the ordered run takes more than twice the cycles.
                   ``+DISTINCT`` adds k2 != k0 and k3 != k1, so that the four keys differ,
                   and ``+OUT_LOG2=N`` gives both runs a ring of 2^N lines.
window_hold        Ordered unsorted triangles, ordered grouped sorted triangles and an
                   ordered 4-clique listing, one at a time, each left on a two-line ring
                   until the ring is full and for 20,000 cycles more, with no line written
                   meanwhile, then drained (one slowly) and checked exactly in order. A line
                   whose last triangle runs into the next line may wait for that line's
                   room, so the triangle listing counts as full after one line. On ctx4 the
                   other slots are held as in hand_storm, and no query may be split
window_kill        The ordered 4-cycle listing aborted while Q_STATE reads 2 and no line is
                   written, after 200 lines with the host taking every line, and while lines
                   flow again after 30,000 cycles on a full four-line ring. Then a limit of
                   12 held behind a two-line ring and aborted (ABORTED, 8 tuples in two
                   lines), and a limit of 20 aborted once Q_STATE reads 4 or 5 (LIMIT, 20
                   tuples). Each must leave a prefix of the order with its count, and an
                   ordered listing then runs in the freed slot. On ctx4 the other slots are
                   held as in hand_storm, and no query may be split
ordered_splits     The ordered 4-cycle listing and the ordered unsorted triangle listing of
                   rmat_s6 over the whole root range, each alone with the other slots held
                   in their flush, checked exactly in order. Each fails when the query is
                   never split, and, where it has more root chunks than ROOT_AHEAD, when
                   no split is accepted before its last root chunk is handed out. On ctx4,
                   where a query alone holds one context, each fails when it is split
ordered_count      The closed 4-walk, sorted triangle and 4-clique counts, each with and
                   without the ordered flag, alone and then with three slots held, a
                   4-clique count with the flag over one root key, and counts with the
                   flag beside an ordered listing and an ordered group, each against the
                   model, the whole-range ones also against SciPy, under the watchdog. On
                   ctx4 no count that runs alone or beside the held slots may be split
ordered_fair       The dense 4-cycle listing, unordered in a first run and ordered in a
                   second, each on a cold cache, joined after 2,000 cycles by three
                   unordered queries (closed 4-walk count, sorted triangle listing,
                   4-clique listing). It fails when one of the three takes more than 1.25
                   times its cycles of the first run, doorbell to record. The ordered
                   listing is aborted when it runs past three times the unordered one
ordered_held_kill  The ordered 4-cycle listing aborted while the dispatcher still holds
                   some of its root chunks, in three rounds: once it has a split and 100
                   lines, within 20 cycles of a root chunk handed out after its first
                   split, and while one of its split requests is open. A round fails when
                   that moment does not come before its last root chunk is handed out. Each
                   leaves a prefix of the order with its count, and an ordered listing then
                   runs in the freed slot. On ctx4 the query holds one context and must
                   never be split, and the rounds come once it has 100 lines, within 20
                   cycles of a root chunk handed out after its first, and while it holds no
                   context more than 50 cycles after its last root chunk, its next one held
                   back
ring_starve        The sorted triangle listing of a random 50-vertex graph of 280 edges in
                   grouped form, unordered, on a ring of 4 lines that the host never drains.
                   After its third line the same listing is rung ordered in tuple form
                   (ring_starve_grouped: grouped form) on a drained ring of 256 lines, and
                   must equal the model within CTX_TOTAL times its run alone, doorbell to
                   record. The grouped query is then aborted and must end ABORTED, and the
                   next descriptor must take its slot
reserve_drain      Rounds of two queries on a fresh random 50-vertex graph of 280 edges, whose
                   listing below must take 8 lines or more, and a fresh relation of 3,000
                   sources and 30,000 random edges, each round with a memory latency range
                   drawn within 120 to 200 cycles, the slots reused. The ordered sorted
                   triangle listing of the graph (reserve_drain_grouped: grouped form,
                   reserve_drain_tuple: tuple form) fills its ring of 4 lines and waits there
                   4,000 cycles. The pairs of the relation are then listed unordered in tuple
                   form on a ring of 4 lines that the host never drains, and 6,000 cycles after
                   their third line the host drains the first ring, writing its OUT_CONS with
                   its OUT_PROD at every poll. The ordered listing must equal the model, in
                   order, within 150,000 cycles of the drain, or the round fails with its
                   slot's Q_STATE, its lines and the cycles since its last line. The pair
                   listing is then aborted and must end ABORTED with the count of the tuples it
                   wrote completely, each a result of the model. The test runs twelve rounds,
                   or the number that ``+ROUNDS`` gives
reserve_free_slot  Three slots hold queries whose last line waits for ring space, as in
                   hand_storm, and a listing of 4,096 pairs (64 keys, each joined to all
                   64) runs in the fourth on a four-line ring that the host never drains.
                   20,000 cycles later it must have written exactly four lines and have
                   taken CTX_TOTAL - 3 contexts. One held slot is then drained and
                   completes with its 17 pairs (with ``+ABORT_HELD`` it is aborted and
                   ends ABORTED with 16), and the sorted triangle listing of the case is
                   rung. It must start in the freed slot and complete against the model
                   and SciPy within the query budget (400,000 cycles), while the dense
                   listing is still running with no line written. No slot may hold more
                   than CTX_TOTAL - 3 contexts in the whole run. The dense listing and the
                   held slots are then drained and checked against the model
write_error_flush  The sorted triangle listing of a random 30-vertex graph in tuple form, of
                   five to eight lines ending on a partial one, with SLVERR on the last line,
                   written at the flush, and on line 2. Each must end WRITE_ERROR with
                   err_addr on the failing line j, out_lines j and a count of 64j/12 tuples
write_error_limit  The same on a denser 30-vertex graph with limits of 12 to 60, below the
                   result, and SLVERR on one of the lines that hold the limit's tuples, the
                   last of them among others. Each must end as write_error_flush gives, not
                   with LIMIT
record_late_reads  Two plain relations of two keys, each list 1,500 random IDs below 4,000,
                   in a count query whose variable 1 has both as atoms. The memory answers
                   SLVERR on the line of the first relation's key 0 list that holds position
                   200, and every line of the second's key 0 list from position 100 on comes
                   600 cycles after its AR. The query must end MEM_ERROR with the AW of its
                   record after the last R beat of every read burst on its plan and
                   relations. A tuple query of the same shape on two other relations runs
                   beside it and another takes its slot after the record, both against the
                   model. The test fails unless some burst touched the late lines
target_*           The measured targets of section 6, failing when a figure is missed
================== ============================================================================

The tests run on the builds below, small graphs on the large builds. The
``tests.list`` of the top level holds the exact lines.

========= ==================================================================================
Build     Tests
========= ==================================================================================
lane1     Every test above balance except grouped_hub and forms4, regs with
          ``+STRICT_RESET``, split_storm (also ordered), target_seek_cost,
          ordered_credit, ordered_hold, limit_abort (also ordered), grouped_single,
          split_block (also ordered), split_block_error, slot_ends, merge on three
          seeds, from_x, hand_storm (also ordered), hand_kill, stream_ports (also
          on port 3), merge_error, read_hold, every iface test, group_kill,
          window_hold, window_kill, split_last_key (ordered), split_register,
          ordered_splits, ordered_count, ordered_fair, ordered_held_kill,
          ordered_splits, ordered_count, ordered and window_kill with ROOT_AHEAD
          set to 1, ring_carry, merge_return, ring_starve (also grouped),
          reserve_drain (grouped and tuple), write_error_flush, write_error_limit,
          record_late_reads, pair_dup and pair_far (both also packed), pair_first
          and the reset_one tests
lane2     regs, triangle, cycle4, lane_reuse, corner, multi, reset (also with
          ``+STRICT_RESET``), clique4, labels, grouped, split_storm (also ordered),
          split_last_key (also ordered), split_clique_line, split_register,
          merge_return
default   regs, triangle, lane_reuse, multi, list_order, ring_full, seek_rate, clique4,
          labels, corner, limit, split_hint, ordered, ordered_ring_full, grouped,
          grouped_hub, forms4, merge, split_storm (also ordered), split_last_key (also
          ordered), split_boundary_dup, split_hub, split_register, ordered_hold, limit_abort
          (also ordered), grouped_single (unordered), split_block (also ordered),
          split_block_error, target_stream, from_x, hand_mixed (also ordered), merge_error,
          read_hold, iface_fields,
          iface_regs, iface_order, iface_write_error, iface_limit_abort, group_kill, reset
          with ``+STRICT_RESET``, window_hold, window_kill, ring_carry, ordered_dense
          (a known failure), ordered_credit, grouped_single (also ordered),
          ordered_splits, ordered_count, ordered_fair, ordered_held_kill,
          write_error_flush, write_error_limit, record_late_reads, reserve_drain
          (grouped and tuple), pair_dup and pair_far (both also packed),
          pair_first, the reset_one tests, and
          target_balance in the
          targets list
ctx4      triangle, ordered, abort, multi, ring_full, clique4, labels, corner,
          ordered_ring_full, grouped, limit, split_storm (also ordered), split_abort,
          split_clique_line, split_register, split_last_key (ordered), ordered_credit,
          ordered_hold, limit_abort (ordered), split_block, split_block_error,
          hand_storm (also ordered), hand_kill, reset with ``+STRICT_RESET``,
          window_hold, window_kill, split_block (ordered), grouped_single,
          ordered_splits, ordered_count, ordered_held_kill and reserve_free_slot
          (also with ``+ABORT_HELD``)
block4    triangle, cycle4, lane_reuse, corner, clique4, labels, grouped, line_carry,
          reset with ``+STRICT_RESET``, pair_dup and pair_far (both also packed),
          pair_first and the reset_one tests
pnr       from_x, ring_starve (also grouped), reserve_drain (grouped and tuple),
          write_error_flush, write_error_limit, record_late_reads,
          reserve_free_slot (also with ``+ABORT_HELD``), pair_dup and pair_far
          (both also packed), pair_first and the reset_one tests, the build of the
          layout run in RTL
========= ==================================================================================

The lines of the hand-over, stream port, read port, datasheet, reorder
window, ring carry, merge return, completion status, gallop pair and
one-edge reset tests are given below with the list that holds them. The
reset lines with ``+STRICT_RESET`` check
that every VALID and READY output is low from the first cycle of reset, which
the datasheet now promises on every build.

================= ================= ==============================================================
Test              List              Lines
================= ================= ==============================================================
hand_storm        dv/top/tests.list top_lane1_hand_storm_s6, top_lane1_hand_storm_ordered_s6,
                                    top_ctx4_hand_storm_s6, top_ctx4_hand_storm_ordered_s6
hand_mixed        dv/top/tests.list top_default_hand_mixed_hub, top_default_hand_mixed_ordered_hub
hand_kill         dv/top/tests.list top_lane1_hand_kill_s8, top_ctx4_hand_kill_s8
stream_ports      dv/top/tests.list top_lane1_stream_ports, top_lane1_stream_port3
merge_error       dv/top/tests.list top_lane1_merge_error, top_default_merge_error
read_hold         dv/top/tests.list top_lane1_read_hold, top_default_read_hold
iface_fields      dv/top/tests.list top_lane1_iface_fields, top_default_iface_fields
iface_count_base  dv/top/tests.list top_lane1_iface_count_base
iface_regs        dv/top/tests.list top_lane1_iface_regs, top_default_iface_regs
iface_order       dv/top/tests.list top_lane1_iface_order, top_default_iface_order
iface_write_error dv/top/tests.list top_lane1_iface_write_error, top_default_iface_write_error
iface_desc_read   dv/top/tests.list top_lane1_iface_desc_read
iface_fault_order dv/top/tests.list top_lane1_iface_fault_order
iface_limit_abort dv/top/tests.list top_lane1_iface_limit_abort, top_default_iface_limit_abort
group_kill        dv/top/tests.list top_lane1_group_kill_s8, top_default_group_kill_s8
reset             dv/top/tests.list top_lane2_reset_strict, top_default_reset_strict,
                                    top_ctx4_reset_strict, top_block4_reset_strict
ordered_dense     dv/top/tests.list top_default_ordered_dense, top_default_ordered_dense_s6d,
                                    both known failures
window_hold       dv/top/tests.list top_lane1_window_hold, top_ctx4_window_hold,
                                    top_default_window_hold
window_kill       dv/top/tests.list top_lane1_window_kill, top_ctx4_window_kill,
                                    top_default_window_kill, top_lane1_ahead1_window_kill
ordered_splits    dv/top/tests.list top_lane1_ordered_splits, top_ctx4_ordered_splits,
                                    top_default_ordered_splits, top_lane1_ahead1_ordered_splits
ordered_count     dv/top/tests.list top_lane1_ordered_count, top_ctx4_ordered_count,
                                    top_default_ordered_count, top_lane1_ahead1_ordered_count
ordered_fair      dv/top/tests.list top_lane1_ordered_fair, top_default_ordered_fair
ordered_held_kill dv/top/tests.list top_lane1_ordered_held_kill, top_ctx4_ordered_held_kill,
                                    top_default_ordered_held_kill
ring_carry        dv/top/tests.list top_lane1_ring_carry, top_default_ring_carry
merge_return      dv/top/tests.list top_lane1_merge_return, top_lane2_merge_return
ring_starve       dv/top/tests.list top_pnr_ring_starve, top_pnr_ring_starve_grouped,
                                    top_lane1_ring_starve, top_lane1_ring_starve_grouped
reserve_drain     dv/top/tests.list top_pnr_reserve_drain_grouped, top_pnr_reserve_drain_tuple,
                                    top_lane1_reserve_drain_grouped,
                                    top_lane1_reserve_drain_tuple,
                                    top_default_reserve_drain_grouped,
                                    top_default_reserve_drain_tuple
reserve_free_slot dv/top/tests.list top_pnr_reserve_free_slot, top_ctx4_reserve_free_slot,
                                    top_pnr_reserve_free_slot_abort,
                                    top_ctx4_reserve_free_slot_abort
write_error_flush dv/top/tests.list top_pnr_write_error_flush, top_lane1_write_error_flush,
                                    top_default_write_error_flush
write_error_limit dv/top/tests.list top_pnr_write_error_limit, top_lane1_write_error_limit,
                                    top_default_write_error_limit
record_late_reads dv/top/tests.list top_pnr_record_late_reads, top_lane1_record_late_reads,
                                    top_default_record_late_reads
pair_dup          dv/top/tests.list top_lane1_pair_dup, top_block4_pair_dup,
                                    top_default_pair_dup, top_pnr_pair_dup
pair_dup_packed   dv/top/tests.list top_lane1_pair_dup_packed, top_block4_pair_dup_packed,
                                    top_default_pair_dup_packed, top_pnr_pair_dup_packed
pair_far          dv/top/tests.list top_lane1_pair_far, top_block4_pair_far,
                                    top_default_pair_far, top_pnr_pair_far
pair_far_packed   dv/top/tests.list top_lane1_pair_far_packed, top_block4_pair_far_packed,
                                    top_default_pair_far_packed, top_pnr_pair_far_packed
pair_first        dv/top/tests.list top_lane1_pair_first, top_block4_pair_first,
                                    top_default_pair_first, top_pnr_pair_first
reset_one_idle    dv/top/tests.list top_lane1_reset_one_idle, top_block4_reset_one_idle,
                                    top_default_reset_one_idle, top_pnr_reset_one_idle
reset_one_busy    dv/top/tests.list top_lane1_reset_one_busy, top_block4_reset_one_busy,
                                    top_default_reset_one_busy, top_pnr_reset_one_busy
reset_one_ordered dv/top/tests.list top_lane1_reset_one_ordered, top_block4_reset_one_ordered,
                                    top_default_reset_one_ordered, top_pnr_reset_one_ordered
================= ================= ==============================================================

3.1 Lane testbench
------------------

The two-lane testbench (``tb_lane_split``) plays the dispatcher and the output
unit for two lanes. Besides its random splits of clique queries, it holds
directed split cases over one root key whose variable 1 joins one block of 16
candidates, 500 IDs apart, with a list of 4,000 even IDs. The only work of the
context is then that block, and every candidate after the first is found by a
gallop of the long list. Each case runs the query many times. The first split
request from lane 0 comes one cycle later in every run than in the run before,
and a further request follows every reply, up to eight. The tuples or the
error events of every run are checked against the C reference model, and a
case fails when its cover count stays at zero. The cases are listed below.

======================= ======================= ================================== ===============================================
Test                    Runs                    Checked against the model          Cover
======================= ======================= ================================== ===============================================
lane_split_block_cover  60, first request at    Tuples of every run                A BLOCK hand-over of one candidate, and one
                        cycles 0 to 59                                             with the resolving atom's gallop pending
lane_split_block_dup    160, first request at   Every event is LIST_ORDER on the   A BLOCK hand-over whose resolving atom starts
                        cycles 0 to 159, with   line of position 16, and at        at position 16, the first position after the
                        ID 30 at positions 15   least one is raised. After a       block that the donor compared
                        and 16 of the long list hand-over there, the first comes
                                                from the recipient's lane
lane_split_line_up      60, first request at    Tuples of every run                An accepted split whose donor had a line read
                        cycles 0 to 59                                             in stage I1 while the split unit sought a donor
lane_split_block_label  40, first request 0 to  Tuples of every run                A BLOCK hand-over with LABEL pending
                        39 cycles after the
                        first LABEL is pending
lane_split_take_pick    72, within lane 0, a    Tuples of every run, and a finish  A take of a split within the lane in a cycle in
                        second root item sent   for both items                     which a work item waits in the intake register
                        0 to 23 cycles after
                        the split reaches its
                        registration
lane_split_kill_pick    24, the kill raised     Every split refused, no            At least 10 runs each with the kill at the port
                        from the donor pick     registration, no message after the in the cycle in which SPLIT enters the local
                                                lanes are quiet, every context     slot, and one cycle earlier, as the split unit
                                                idle, then a 4-clique count with   registers its pick
                                                splits
lane_split_merge_return 8, the split asked for  Tuples of every run                A HALF or REST hand-over at the leaf that passes
                        as lane 0 offers the                                       on a position left by a merge return without
                        returned context                                           its last key
======================= ======================= ================================== ===============================================

In lane_split_block_label variable 1 has a label bitmap that passes three
of every four candidates, with the bit of each survivor in a line of its
own, so that LABEL takes several steps. lane_split_take_pick sends its second
item, one root key that no relation holds, while the first split of the run
waits for its acknowledgement. lane_split_kill_pick runs the 4-clique count of
the random graph and asks one split from lane 0 to lane 1 in each run, 300
to 691 cycles after the root item. The kill is placed by probes of lane 0,
not by a delay. In even runs it is raised after the falling edge of the
cycle in which SPLIT enters the local slot, and in odd runs of the cycle in
which the split unit's pick finds a candidate between operations, which it
registers at the next edge. Separate counters check at every edge that the
split unit saw the kill rise with SPLIT in the slot the cycle before, or with
its registered pick in hand, and that SPLIT never enters the slot while the
split unit's registered kill is set. The closing 4-clique count with random
splits shows that the killed splits left every queue entry and credit of the
lane to the next query. On this release all 24 runs placed the kill where
they aimed, 12 of each kind. The testbench also counts refused splits whose clear of the donor's hint meets a
summary update of the same donor (Lane Datasheet, section 9).

The first three cases run on the default parameters. lane_split_block_cover and
lane_split_block_dup also run with 4-ID blocks (one block of four
candidates, 2,000 IDs apart, and ID 6 at positions 3 and 4), and
lane_split_line_up with four contexts per lane (the ``_block4`` and
``_ctx4`` lines of ``dv/lane/tests.list``). The ``_within`` lines run all
three with ``+WITHIN``, which keeps every split in lane 0. A split is then
asked for only after the root item has been taken, and the duplicate case
leaves out the late line and the check of the first event's lane, because
the donor and the recipient share the lane.

The testbench serves the merge streams of both lanes from its memory image,
with a random delay after each open. lane_split_merge_return joins root key
0 over a list of 480 IDs, 400 of them dense below 2,000, against one of 2,048
IDs, 48 of them in that range. The merge runs through the dense part while
the longer list moves a few lines, so the lists diverge and the merge hands
the leaf back with both positions beyond their begins and without their
last keys. The split is asked for once lane 0 shows the query splittable
after that hand-back, 0 to 3 cycles later, so the hand-over at the leaf is a
HALF or REST that passes the returned position of the second list on. Its
``_within`` line keeps the split in lane 0. The case fails when no recipient
starts with such a position, and in this release every run of both lines
had one (8 sent as beats between the lanes, and 8 copied within lane 0). No
recipient of a BLOCK hand-over runs PRIOR in these cases.
It compares its first block with the last key handed over (Lane Datasheet,
section 12.4).
The donor's own gallop reads the line of the duplicate too. The testbench
answers that line on lane 0 400 cycles late to avoid a race between the two
checks, so the recipient reads it first, and a run with a hand-over at the
duplicate fails unless the recipient's lane raises the first event.

3.2 Ordered mode
----------------

An ordered query must write its results exactly in the order of the
reference model, with the count, LIMIT and status that the Interface
Datasheet gives, and must never hang, whatever its chunks hold in the
reorder window. The window cannot be seen at the ports, so each case sets up
the condition under which it holds results of later chunks: a full ring that
stops the head while the other contexts run on, or a dense result. Every case
runs on lane1, ctx4 and default, in the lines below.

============================ ===================================================================
Case                         Lines
============================ ===================================================================
Four ordered queries at once top_lane1_ordered, top_ctx4_ordered, top_default_ordered
Ring full, later chunks held top_*_ordered_ring_full, top_*_ordered_hold and top_*_window_hold on
                             lane1, ctx4 and default
LIMIT                        top_lane1_limit_ordered, top_ctx4_limit_ordered,
                             top_default_limit_ordered
Kill in each phase           top_lane1_window_kill, top_ctx4_window_kill and
                             top_default_window_kill (before the first line, in mid-run and
                             while the head drains), top_default_ordered_split_hint (in
                             mid-run), and top_*_ordered_held_kill on lane1, ctx4 and default
                             (while root chunks are held back)
Kill after LIMIT             top_*_limit_abort_ordered on lane1, ctx4 and default (limit
                             reached with the ring full), and top_*_window_kill (limit held
                             behind a full ring, and an abort from state 4 on)
Split storms                 top_lane1_split_storm_ordered_s6, top_ctx4_split_storm_ordered_s6,
                             top_default_split_storm_ordered_s8,
                             top_lane2_split_storm_ordered_s8, and hand_storm ordered on lane1
                             and ctx4 (on ctx4 with no split)
Splits of an ordered query   top_*_ordered_splits on lane1 and default, and on ctx4 that a
                             query alone is never split
Grouped ordered              top_*_grouped_s6 and top_*_grouped_single on lane1, ctx4 and
                             default
Count with the ordered flag  top_*_ordered_count on lane1, ctx4 and default
============================ ===================================================================

On ctx4 a query alone gets a single context, because one idle context is kept
for each slot that holds none, whatever the slot's state, and then only the
head chunk has results (design review, finding 4). ordered_hold and
ordered_ring_full start their held query alone, so on that build they may put
nothing in the window. window_hold, window_kill, ordered_splits and
ordered_held_kill first hold the other three slots in their flush, as
hand_storm does, and ordered_count does so in its second pass. Such a slot
holds no context and keeps its idle context, so on ctx4 the query under test
still runs on one context, and these tests check there that it is never
split. The later chunks that the window holds on lane1 and default do not
form on ctx4.

An ordered query must take at most twice the cycles of the same query
unordered (Microarchitecture, section 10.3). top_default_ordered_dense
checks this on the densest result of the cases, the 4-cycle listing of
rmat_s6. Its budget of 1,500,000 cycles per query lets the present ordered
run finish, so that it fails on the ratio and not on the budget, and it is a
listed known failure while the ratio is missed. The figures below are
those of release 1.0. The README, section 2, gives those of the present
RTL.

============================== ==============================================
Figure                         Measured
============================== ==============================================
Unordered, doorbell to record  52,068 cycles
Ordered, doorbell to record    994,791 cycles
Ratio                          19.03, goal at most 2.0
============================== ==============================================

An earlier run, on RTL before this release, gave 52,408 cycles unordered
and 1,075,079 ordered (20.51 times) in 1,029 s of wall time, build
included. Both of its runs matched the model, with 55,996 tuples in 13,999
lines each and 47 lines read (READS) from a cold cache. The other lines that
this section added passed on that RTL, with the wall times below, at most
three simulations at a time beside the other work of the machine.

================================ ====== ===================================
Line                             Result Wall time
================================ ====== ===================================
top_lane1_window_hold            Pass   79 s
top_ctx4_window_hold             Pass   76 s
top_default_window_hold          Pass   389 s
top_lane1_window_kill            Pass   74 s
top_ctx4_window_kill             Pass   71 s
top_default_window_kill          Pass   246 s
top_lane1_limit_abort_ordered    Pass   50 s
top_lane1_split_storm_ordered_s6 Pass   51 s
================================ ====== ===================================

In a first version of window_hold the ordered triangle listing (12-byte
tuples) wrote one line of its two-line ring in 30,000 cycles on lane1 and
ctx4. The second line of that ring ends inside the eleventh triangle. The
datasheet bounds the lines written and does not promise a line as soon as it
has room, so the test takes one line as full for that listing.

top_default_ordered_dense_s6d runs the same test on rmat_s6d with
``+DISTINCT`` (65,640 tuples, each cycle of four distinct vertices listed
eight times), on a ring of 2^16 lines that never fills and at 2 to 8 cycles
of read latency without backpressure, so that neither the host nor the
memory paces the runs. It is compared with the goal and is a listed known
failure while the goal is missed. Its budget of 2,000,000 cycles per query
lets the ordered run finish. It takes about 230,000 cycles more than
top_default_ordered_dense, and both took up to 830 s of wall time beside
other simulations, so a plain ``make test`` on a loaded machine needs
``TEST_TIMEOUT=1200`` for them, or it reports them as known failures on
the time limit with no figure. Its figures are given in section 20.

3.3 Packed relations
--------------------

The tests of packed relations run at four levels: the reference model
alone, the decode pipeline alone, the seek unit alone, and the top level.
The model check and the decode testbench are listed below.

=================== =================== ============================================================
Test                List                Sequence
=================== =================== ============================================================
model_packed        dv/model/tests.list No RTL. Over every case file, the counts and tuples of the
                                        triangle (both forms), 4-cycle and 4-clique queries over the
                                        packed and the mixed image equal those over the plain image,
                                        and the packed counts equal the sparse matrix counts. Tuples
                                        are compared where the count times the variables is at most
                                        4,000,000. Above 5,000,000 the query runs over root keys 1
                                        and 2 only (the rmat_hub triangle, 4-cycle and 4-clique).
                                        The three worked example lines of the line layout encode to
                                        exactly the given bits, 200 rounds of random lists with
                                        steps of up to 2^32 - 1 list the same in both forms, and
                                        raw lines give the model's faults. The lists of the
                                        pair_dup, pair_far and pair_first tests, searched from their
                                        drivers, give LIST_ORDER at the lines those tests expect,
                                        with 16-ID and with 4-ID blocks
unpack_block16      dv/pack/tests.list  tg_unpack against a decoder of the testbench: the example
                                        lines, every block count 1 to 4 at every width 0 to 32,
                                        headers of 0 and 5 to 7 blocks, widths 33 to 63 inside and
                                        beyond B, blocks ending at every bit from 505 to 1,100 and
                                        on to 3,951 (1,024 and the review's line among them), keys
                                        above 0xFFFFFFFF in every block, block order faults at
                                        every boundary, a reset with lines in flight and 3,000
                                        random lines, each by position and by target, with the
                                        latency of nine cycles checked for every line
unpack_block4       dv/pack/tests.list  The same with BLOCK_IDS = 4, checking the compare block
=================== =================== ============================================================

A second seed of unpack_block16 is listed too. The decode lines are known
failures on a tree without tg_unpack, where the testbench does not build.

The seek testbench runs packed lists with ``+PACKED``. It encodes five
lists of 1,179,648 IDs by the rule of the Interface Datasheet, section 4.10,
one for each key step profile below. Before any search it checks that the
three worked example lines of that section encode to exactly their bits and
that every line of the five lists decodes back to its keys.

======= ============================================ ==========================================
Profile Key steps                                    Lines
======= ============================================ ==========================================
DENSE   1 or 2                                       Four blocks of 16 IDs, w of 0 or 1
NARROW  Up to 2^7 in runs of 16 to 2,048 IDs         Four blocks, or short blocks from w = 6 on
WIDE    Up to 2^12, and short runs of larger steps   One to four blocks, about 20 to 64 IDs
HUGE    As NARROW, with three steps above 2^29       Fewer than 16 IDs near a large step
TOP     As NARROW, ending in 0xFFFFFFFF              As NARROW
======= ============================================ ==========================================

A packed search takes whole lines of one of these lists as its list, so that
its end position is a line boundary, and places them at a random line of the
neighbor array, or just below line 2^34 for TOP_PCT percent of the searches.
For every line that a step reads, a decoder of the testbench forms what the
decode pipeline hands on for the step's decode request (Lane Datasheet,
sections 17.2, 17.3 and 17.6). The request chooses by the target, with the
iterator's position as the lower limit only for the check phase's read of
the iterator's own line. The decoder gives the image of the chosen block,
zero beyond its count, and the fields of ``unpack_t``. The reference model
applies the rules of the Lane Datasheet, section 17.7, to the image and the
fields, and every step's result is compared with the unit's as for a plain
step. A packed search and a plain one can be in the pipeline together, and a
plain step gets random ``dec_a`` and ``dec_b``.

The gap g of a search counts the IDs after the iterator's last key up to and
including the key found, and its target lies above the key before the key
found and at or below that key. The packed sweep covers every gap from 1 to
1,024 IDs, 2^k - 1, 2^k and 2^k + 1 for k up to 20, and OCTAVE random gaps
in each octave above 1,024. At each gap one search starts at each of the 64
positions of a line of four 16-ID blocks, and 16 more at random positions of
random lines. Each of them starts in the check phase and, where the key
found lies beyond the iterator's line, also in the gallop phase from that
line. For a random line this is known only once the line is drawn, and a
gallop start without it runs in the check phase. Half of the gallop starts
at a line's first ID take the line before as their origin, as the lane does
after it compares the last block of that line, and the key found can then
lie in the iterator's own line. The gap lines run one search at every gap of
their range from a random start instead. Random searches of random length,
target and starting phase (a later gallop step and the binary phase
included) make up PACKED_PCT percent of the random searches.

Every packed search is checked as listed below.

========================== =====================================================================
Check                      Rule
========================== =====================================================================
Result                     FOUND or END, as a search of the list from the iterator gives it
Position                   line x 64 + block x 16 + slot of the first key at or above the target
Line reads, packed bound   1 when the key found lies in the iterator's line, else
                           ``2*ceil(log2(d)) + 2`` for a key found d lines past the gallop's
                           origin, and one read more for a search that starts in the check phase
Line reads, plain bound    Where every line between the iterator's line and the line found holds
                           at least 16 IDs, ``2*max(0, ceil(log2(g/16))) + 2`` for the gap, and
                           one read more for a check start
Step rules                 Every row of the Lane Datasheet, section 3.4, taken at least once by a
                           packed step
========================== =====================================================================

A paired step counts two reads. For a check start the testbench counts d
from the line of the iterator's position, and the gallop's origin is that
line. The iterator's last key lies in that line or in the line before it,
so the bound is never looser than that of the Interface Datasheet, section
4.12. The reads are counted along the reference
model's steps, and every one of those steps is compared with the unit, so a
read above a bound points to the rules or to the block choice, and a unit
that leaves them fails at the step. Searches that end at the list's end are
not held to a bound, as the Interface Datasheet, section 4.12, gives none.
The report lists the worst reads and the least slack against both bounds
for each octave of d.

PACKED_PCT percent of the block compares of a packed line are packed too.
Each compares the block that holds a random position of a list of one to
four lines, chosen by the position as the lane's compare chooses it, against
candidates near its keys. The expected outputs follow the rules of the Lane
Datasheet, section 17.7. The list ends in the compare block when the decoder
marks the line's last block, the line is the list's last, and the compare
block holds that block's last ID. The test fails when no packed compare
matches or none reaches the list end. The packed lines are listed below.

========================== ============================================================================
Test                       Sequence
========================== ============================================================================
seek_packed_block16        The packed sweep at BLOCK_IDS = 16, beside the plain sweep, 3,000 random
                           searches and the block compares, half of each packed
seek_packed_block16_seed12 The same on another seed, with 24 random gaps per octave and a random start
                           state of tg_isect
seek_packed_block4         The packed sweep at BLOCK_IDS = 4, where the decoder also chooses the
                           compare block and the unit takes it from the image
seek_packed_block4_seed14  The same on another seed, with 24 random gaps per octave
seek_packed_top_block16    The packed sweep with 10% of the lists just below line 2^34, at both block
seek_packed_top_block4     sizes
seek_packed_gaps_block16_a One packed search at every gap from 1 to 524,288 IDs and from 524,289 to
seek_packed_gaps_block16_b 1,048,577 IDs, at BLOCK_IDS = 16. Each line takes about 100 to 160 s
seek_packed_gaps_block4_a  The same at BLOCK_IDS = 4
seek_packed_gaps_block4_b
========================== ============================================================================

The top-level tests are listed below.

================= ==============================================================================
Test              Sequence
================= ==============================================================================
packed_corner     A packed relation holding an empty list, {5, 0xFFFFFFFF} at w = 32, 200
                  consecutive IDs (w = 0, lines of four 16-ID blocks), the even IDs 0 to 126 in
                  one line of four blocks and a list of several lines, listed alone and
                  intersected with plain and packed probe lists whose keys land mid-line, in a
                  later block of the current line and in later lines, unordered and ordered.
                  A packed relation with E = 0 and one with N = 0, in count and tuple form
packed_dup        The line {100, 110, 120} {120, 130}, a duplicate across two blocks, in line 2
                  of a three-line list, reached by a seek from the one-ID plain list {120}, or
                  with ``+STEP`` by steps of the list alone, in tuple and count form, each
                  ending with LIST_ORDER beside a streaming triangle listing
packed_errors     A header of zero blocks, of five blocks and with a width of 33, blocks ending
                  at bit 1,024, a key above 0xFFFFFFFF, a block order fault, a line whose first
                  key repeats the last key of the line before, and offsets five lines above E,
                  decreasing, or with bit 40 set, each in its own query beside a streaming
                  triangle listing, with LIST_ORDER or BOUNDS. With ``+PACKED=all`` the
                  streaming listing is packed too
packed_format     Format bytes 2 and 255 and a packed E of 2^34, each refused with FORMAT
packed_seek_cost  As target_seek_cost with the searched list packed, at gaps from 1 to 2^20
                  IDs, each cost held to the plain bound of its gap
packed_split      Vertex 0 joined to 1 to 768 (12 lines of four 16-ID blocks) and every v to
                  v + 1 to v + 16, over root key 0 alone: sorted triangles counted, listed,
                  listed ordered, 4-cliques counted, and ordered groups of root keys 0 and 1.
                  The idle contexts split the depth-1 driver wherever its position lies.
                  The relation follows ``+PACKED`` and is packed without it. On more than one
                  lane the test fails when root key 0 keeps only one lane busy
packed_kill       32 rounds. Round d lists eight fresh packed lists of four lines and aborts
                  the query d cycles after the first R beat of their lines, with the host held
                  so that the abort write starts at once, then lists eight fresh packed lists in
                  tuple form against the model, normally in the slot of the killed query. It
                  fails when fewer than half of the aborts could be timed from such a beat
================= ==============================================================================

A LIST_ORDER record of packed_dup and packed_errors must carry the address
of the faulting line, which the model gives (Interface Datasheet, section
4.11). The BOUNDS records are only checked for a non-zero address, as in the
other error tests.

The lines below run existing tests with ``+PACKED`` and the tests above.

========= ==================================================================================
Build     Lines
========= ==================================================================================
lane1     triangle, cycle4, clique4 (tuples), labels, grouped, ordered, limit, abort (a kill that
          may find a packed line in the decode pipeline) and split_storm packed, triangle,
          cycle4 and clique4 mixed, ordered limit mixed, packed_corner, packed_dup (by
          seek and by step), packed_errors, packed_format, packed_seek_cost,
          packed_split, packed_kill
lane2     packed_split, split_last_key packed, triangle packed on rmat_s10 (counts, and tuples)
ctx4      triangle, clique4, labels, grouped, ordered, limit, abort and split_storm
          packed, triangle mixed, the ordered split_storm mixed, packed_corner,
          packed_split, packed_kill
block4    triangle, cycle4, clique4, labels, grouped packed, cycle4 mixed, packed_corner
default   triangle, cycle4, clique4, labels, grouped, ordered, limit, ordered limit,
          split_storm and split_last_key packed, triangle, cycle4, clique4, labels, grouped,
          ordered, limit and ordered limit mixed, the ordered split_storm mixed,
          packed_corner, packed_dup (by seek and by step), packed_errors (also with the
          streaming listing packed), packed_seek_cost, packed_split (packed and mixed),
          packed_kill, triangle packed on rmat_s10 (tuples)
========= ==================================================================================

One of the lines above is a known failure on this tree. In
top_block4_packed_grouped_s6 the ordered grouped 4-cycle query takes about
1,980,000 cycles, past its budget of 1,600,000, where the same query over
plain relations (top_block4_grouped_s6) completes in about 250,000. A packed
driver whose line still holds blocks refuses splits in an ordered query
(Microarchitecture, section 9.5), and every list of rmat_s6 fits in one
line, so this query splits almost only at the root. It passes with
``+BUDGET=2000000``. top_default_packed_triangle_s10 lost results on eight
lanes while deep HALF and REST splits could cut a list below a packed
driver held inside its line. It passes since the split scan takes no HALF
or REST below such a depth, and the lane checker's a_split_cut_entry, which
fired 38 times in that test on a copy of the earlier scan, watches for the
cut in every run. In top_ctx4_packed_split the 4-clique count over root key
0 takes about 3,350,000 cycles, so that line raises its budget.

The goal of packed lists is measured by packed_goal in the targets list,
on the default build, as below.

========================== ===================================================================
Line                       Measurement
========================== ===================================================================
packed_goal ``+GOAL=seek`` The graph of seek_rate (up to 1,024 root keys, each joining 8 IDs
                           with 1,024), staged once and stored plain and packed
packed_goal ``+GOAL=hub``  Sorted triangles of rmat_hub in count form, so that the ring does
                           not pace the runs, staged once and stored plain and packed
========================== ===================================================================

Each line runs its query plain and then packed, with the cache invalidated
before each run. The line reads are the R beats at the four read ports
(descriptor, plan and offset lines included) and the cycles run from the
doorbell write to the completion record's write, both seen at the ports.
The test prints both runs and their ratios, and fails when the packed run
reads as many lines as the plain one or takes more than 1.25 times its
cycles. It runs as ``TEST_TIMEOUT=14400 make test
TEST_LISTS=dv/top/targets.list``, which gave the figures below.

==================================== ========= ========= ========= ========= ===== ======
Line                                 Plain     Plain     Packed    Packed    Cycle Goal
                                     lines     cycles    lines     cycles    ratio
==================================== ========= ========= ========= ========= ===== ======
top_default_packed_goal_seek         43,711    37,118    17,160    20,698    0.558 Met
top_default_packed_goal_hub          259,956   266,315   5,792     221,465   0.832 Met
==================================== ========= ========= ========= ========= ===== ======

The figures are of ``69b484b``. Both packed runs give the model's results
(8,192 and 900,720). On earlier states of the lane the packed rmat_hub run
took 1.378 times the plain cycles, before a compare inside the current line
became one ISECT of that line, and miscounted while deep splits could cut
a list below a packed driver held inside its line, as given above. The
plain run sends the two-atom leaves to the merge stream engines, which read
lists as bursts, while packed leaves run as step operations
(Microarchitecture, section 7.5), so the packed run reads far fewer lines
but is not faster by as much.

The tests cannot see where a split or a kill lands. packed_split reaches a
split of a packed driver inside a line, at a line boundary and on its last
line only at random, and no test is directed at one of these cases. Which
forms were taken can be seen only with ``+SPLIT_MONITOR``, which counts
requests and refusals but not the position of the donor. packed_kill times
its aborts from the port events, and whether a line was in the decode
pipeline at the kill is not observed. The cover points of packed lines
(section 5) are reached by top_lane1_packed_corner and
top_lane1_packed_triangle_s6, the two packed tests of ``dv/coverage.list``,
which passed in Verilator and together hit all eight.

4 Design review coverage
========================

The table below names the top-level test that covers each finding of the
design review, and the split cases C and D of its second table. Findings without a row here are covered by unit testbenches or
by synthesis.

======= ================================================================================
Finding Top-level test
======= ================================================================================
1       lane_reuse on every build, the sorted triangle and 4-clique cases, against the
        model, and triangle against SciPy
2       lane_reuse and triangle ``+TUPLES``, exact multiset check, BLOCK_IDS 16 and 4
3       split_clique_line on lane2 and ctx4, split_storm on lane1, lane2, default
        and ctx4 with the exactly-once check, and split_block on lane1, ctx4 and
        default, where the only work left is the rest of one candidate block
4       top_ctx4_ordered and top_ctx4_ordered_credit: ordered tuples and groups on
        ctx4 with two-line rings, slow hosts and a watchdog, and
        top_lane1_ordered_credit. On ctx4 the reserve of one idle context per slot
        that holds none leaves an ordered query a single context, so no non-head
        chunk forms there, and the lane1 run, where a query alone holds 29 contexts
        of one lane, carries the case. All pass
5       Partly. split_register on lane2, ctx4 and default makes donors leave a
        shared key right after their splits, top_default_grouped_hub shares the hub
        key's group between split work, top_default_forms4 runs ordered and grouped
        queries beside others, and the ordered split_storm and split_last_key runs
        split ordered tuples and groups. None can force the order of a registration
        and a report at the ports
6       ring_full on lane1, default and ctx4, and ordered_ring_full, ordered_hold
        and window_hold on lane1, default and ctx4 (section 3.2)
7       corner: the path query with N_S < N_R and both kinds of empty relation
8       abort and split_abort on ctx4 (LANES 1, CTX_PER_LANE 4), each followed by a
        new query in the freed slot, and split_block on lane1, ctx4 and default, which
        aborts a query while its blocks are split
9       seek_rate on default, against the target
10      target_stream on default, count form, against the target
12      target_balance on default, measured from doorbell to completion record
13      target_seek_cost on lane1, against the bound of section 6
C       split_boundary_dup on default, and split_block_error on lane1, ctx4 and
        default with the defect at every position pair of the candidate block
D       abort and ordered_ring_full, ordered_hold, window_hold and window_kill on
        lane1, ctx4 and default (an ordered listing and ordered groups held with
        chunks in the window, and kills in each phase of an ordered query), and
        limit_abort unordered on lane1 and default and ordered on lane1, ctx4 and
        default (a limit reached with the ring full)
36      ordered_count on lane1, ctx4 and default, and ordered_splits, ordered_count,
        ordered and window_kill on lane1 with ROOT_AHEAD set to 1. The ctx4 build
        derives ROOT_AHEAD = 1, so its ordered lines run the case of the finding.
        Every line runs under the cycle watchdog
37      ordered_fair on lane1 and default (section 14)
======= ================================================================================

5 Cover points
==============

The cover points of the plan are written as covergroups with plain crosses
and as cover properties, so that Verilator counts them in the same database
as lines and branches. ``make coverage`` fails when any bin or property below
is never hit (section 9). The covergroups sit in ``dv/top/tg_tb_cov.sv``,
which is bound into the testbench. They sample the block's ports, the
completion records that the memory model takes, and four unit interfaces
inside the block (work items, split replies, line responses and lane
results). The covergroups are listed below with their bins.

========== ====================== ==================================================== ====
Group      Sampled at             Coverpoints and crosses                              Bins
========== ====================== ==================================================== ====
cg_record  Completion record      cp_status: the eight status codes. cp_fault: fault   42
           written with OKAY      codes 1 to 15 of DESC_FAULT records. cp_slot: slots
                                  0 to 3. cp_end: OK, stopped (LIMIT or ABORTED),
                                  error (MEM_ERROR to BOUNDS). x_slot_end: cp_slot x
                                  cp_end
cg_read    AR handshake           cp_port: ports 0 to 3. cp_len: 1, 2 to 7 and 8       20
                                  lines. cp_page_end: a burst that ends on a 4 KiB
                                  boundary. x_port_len: cp_port x cp_len
cg_rdata   R handshake            cp_port: ports 0 to 3. cp_resp: OKAY, SLVERR, DECERR 7
cg_rheld   RVALID high, RREADY    cp_port: ports 0 to 3, read data held back by the    4
           low                    port's full landing buffer
cg_write   Write paired with data cp_ring: ring writes of slots 0 to 3. cp_strobe:     14
                                  full or partial strobe of a ring line.
                                  x_ring_strobe: cp_ring x cp_strobe
cg_axil    AXI4-Lite B and R      cp_dir: read, write. cp_resp: OKAY, SLVERR.          8
                                  x_dir_resp: cp_dir x cp_resp
cg_item    Work item taken by a   cp_item: root item or split item. cp_group: split    4
           lane                   item without and with a group
cg_split   Split reply            cp_reply: refused, accepted                          2
cg_line    Line response to a     cp_status: OK, RETRY, MEMERR                         3
           lane
cg_result  Lane result taken by   cp_kind: BLOCK, FINISH, SPLIT, GROUP                 4
           the output unit
========== ====================== ==================================================== ====

Only split items can carry a group, because the dispatcher gives none to a
root item, so cg_item does not cross the two. RES_COUNT is used inside the
output unit only and is not a bin of cg_result.

The cover properties are listed below. The first three are in the protocol
checker, c_reserve_target in the dispatcher checker, c_split_before_gate in
the dispatcher testbench, and the others in ``dv/top/tg_tb_cov.sv``.

==================== ===================================================================
Cover property       Event
==================== ===================================================================
c_r_interleave       Read data of a second ID between two beats of one burst on port 0
c_aw_wait            AWVALID held while AWREADY is low
c_partial_strobe     An output line written with a partial strobe
c_four_active        All four query slots active in one cycle
c_kill               A kill asserted for some query slot (error or abort)
c_stream_open        A merge stream opened on some lane
c_irq_rise           irq rises
c_reset_in_traffic   Reset asserted while read beats are still owed to the block
c_access_after_reset An AXI4-Lite request in the first cycle after reset
c_packed_blocks_1    A packed line of one block enters a lane's decoder (likewise
                     c_packed_blocks_2, c_packed_blocks_3 and c_packed_blocks_4)
c_packed_width_0     A packed line with a delta width of 0 in one of its blocks
c_packed_width_32    A packed line with a delta width of 32 in one of its blocks
c_packed_by_position A decoded line hands on a block other than block 0, chosen by
                     the position
c_packed_by_target   A decoded line hands on a block other than block 0, chosen by
                     the target
c_reserve_target     The free contexts cover the reserve of a_reserve_covered only
                     through its allowance for a reserved split target (section 17)
c_split_before_gate  A split request of a query handed out in a cycle in which a
                     lane's ``waiting`` bit of it is high or in the cycle after,
                     before the gate closes (section 19)
==================== ===================================================================

6 Measured targets
==================

The targets are the requirements' figures. Each target test prints its
measurement with the prefix ``measure:`` and fails when the figure is missed,
and while it is missed it is listed as a known failure. balance, the older
count-form measurement of the targets list, does not fail the suite. The
measurements are given below.

================================ ============================================================
Target                           Measurement
================================ ============================================================
All eight lanes busy at least    target_balance on the default build: a < b < c triangle
85% of the run                   listing on rmat_hub in tuple form, against the model and
                                 SciPy. Each lane's LANE_BUSY increase over the cycles from
                                 the doorbell write to the completion record's write
At least 1.2 line reads per      seek_rate on the default build: up to 1,024 root
cycle, seek-bound, cold cache    keys, each joining an 8-key list with a 1,024-key list,
                                 latency 120 to 200 cycles and default backpressure. R beats
                                 over the cycles of the sustained phase defined below
A seek across g IDs costs at     target_seek_cost on lane1: one root key joins A = {1, 1+g}
most 2*max(0, ceil(log2(g/16)))  with B = {0, ..., g+16} for g from 16 to 20,000, each on
+2 line reads                    lines never read before. The cost is the number of R beats
                                 at the read ports that carry a line of B, less the same
                                 number for the query with A = {1}
At least 70% of the four ports'  target_stream on the default build, with the lists and the
read bandwidth when streaming    window defined below (every second ID against pairs of IDs)
================================ ============================================================

The requirement asks what a seek-bound query sustains, so the target is
measured over the phase in which every context the query may hold is at
work and root work is still left to hand out, so the fill of the contexts
at the start and their drain at the end are left out. Both ends are events that the test fixes before the run, observed at the
ports and on the unit interfaces inside the block, and both end cycles are
counted. They are defined below.

=============== ===============================================================
Quantity        Definition
=============== ===============================================================
C               CTX_TOTAL - 3, the contexts that a query alone in the block
                may hold, because the dispatcher keeps one idle context for
                each of the three free slots (Microarchitecture, section 9.1)
Start           The cycle of the first line request, on a lane's line read
                interface, of the C-th distinct context (lane and the context
                field of the request tag) to request a line after the
                doorbell. This is the first line read of the last context to
                take work
End             The cycle in which a lane takes, on its work interface, the
                root item (split flag low) whose range ends at the root range's
                end (1,024 keys on the default build), which is the query's
                last root chunk
P               End minus start plus one, in cycles
Rate            The R beats at the four read ports within P, divided by P,
                which must be at least 1.2
Share           P divided by the cycles from the first AR to the last R beat
=============== ===============================================================

The test fails when either event is missing or the end comes before the
start. It also prints the whole run's rate, every R beat from the first AR
(the descriptor fetch) to the last R beat, and the share of the run that
the phase takes. Both counts take every line read, including descriptor,
plan and offset lines, and cannot tell which read data was used.

The streaming target is measured by a count query on the default build with
``+LATENCY=160`` and ``+NO_BACKPRESSURE``. It has four root keys, and root key
k opens two lists of 16,384 IDs over the same key range, every even ID and
the IDs 4i and 4i+1, so that the leaf depth is a two-atom merge on four lanes
that must read both lists to their ends. The count is 32,768. The window is defined below.

=============== ===============================================================
Quantity        Definition
=============== ===============================================================
Start           The cycle of the first AR handshake, on any read port, whose
                burst holds a line of one of the eight lists
End             The cycle of the last R beat that carries a line of one of the
                eight lists
W               End minus start plus one, in cycles
L               8,192, the lines of the eight lists, each counted once however
                often it is read
Use             L / (4 W), which must be at least 0.70 (W at most 2,926)
=============== ===============================================================

Every other read inside the window (descriptor, plan, offset and repeated list
reads) takes port time but adds nothing to L. The test also fails when the
count differs from the model or when fewer than four lanes report LANE_BUSY
during the window.

7 Datasheet gaps
================

The Interface Datasheet decides every point on which the testbench once had to
take a reading of its own. One point remains open, because the ports cannot
show it. A second, in the Lane Datasheet, concerns the seek testbench alone.

* Whether a split happens inside a block, or at all, cannot be seen at the
  ports, and the datasheet promises none. split_block on the default build
  takes it as shown when the second busiest lane's LANE_BUSY rises by an
  eighth of the cycles of a query whose only work is one block of eight
  candidates. A bare rise is not enough: without splits inside a block, a
  second lane counted 90 of 26,678 cycles in that query, so LANE_BUSY also
  counts a context that only briefly held work (split_storm's check of root
  key 0 is of that weaker kind). The lane1 and ctx4 runs have one lane and
  check only results.
* With BLOCK_IDS = 4, the Lane Datasheet, section 17.5, does not say which
  compare block the decode pipeline hands on when no compare block of a
  line reaches the target. The seek testbench hands on the one that holds
  the last ID of block B - 1, so that keys_a shows the line's last key. A
  unit that cuts its keys by ``dec.sub`` passes with any choice.

8 Running
=========

The whole top-level list runs with
``make test TEST_LISTS=dv/top/tests.list``. The lane balance measurement runs
for hours of simulated traffic on the default build, so it is kept in
``dv/top/targets.list`` and run with
``TEST_TIMEOUT=14400 make test TEST_LISTS=dv/top/targets.list``. The count
file is checked with ``python3 dv/scripts/ref_counts.py --check`` from the
repository root. A case is regenerated with ``python3 dv/scripts/rmat.py NAME
--scale S --edges E --seed N --hub H`` (with ``--directed`` for rmat_s6d), followed by
``python3 dv/scripts/ref_counts.py``.

Every run of a test writes into a folder of its own,
``build/test/NAME/RUN``, where RUN is ``TEST_RUN`` when it is set and
otherwise the start time and process number of the runner, so runs at once
never share a folder. ``build/test/NAME/last`` points to the latest.

8.1 Verilator
-------------

``make test-verilator`` runs the same ``tests.list`` files in Verilator 5.052
with ``--timing``, ``--assert``, ``--coverage-line`` and ``--coverage-user``,
and without the gate pass (``-fno-gate``). That pass took 1,393 of the
1,472 s of the lane1 conversion, inlined 788 signals, and left the 3,221
line and branch points that the conversion declares for the shipped RTL
unchanged. The default build's conversion declares the same 3,230 points
with the pass and without it. top_lane1_triangle_s6 and top_lane1_ordered
passed on both lane1 models, with the same count at every point of their
coverage data outside ``dv/top/tg_tb_tests.svh``, whose lines had moved
between the two builds, and ran within 6% of each other's processor time.
``dv/scripts/verilator_test.sh`` stands in for the simulator command. It
passes every file list, ``+define+``, ``+incdir+`` and ``-G`` argument to the
build and every other plusarg to the run, so one test line serves both
simulators. Tests with the same build and options share one model under
``build/verilator``. The first test of a build converts and compiles it under
a lock within its own time limit, which the target raises to 3,600 s, and the
model is built again when any file named in its dependency list or any C
source of the reference model changes. The model is compiled with
``--x-initial unique`` and run with ``+verilator+rand+reset+2`` and
``+verilator+seed+SEED``, so every register starts from random values on the
test's seed, testbench registers included. Every run writes its counts to
``coverage.dat`` in its own folder, so ``make test-verilator`` and ``make
coverage`` use the same models.

The C++ is split into small files and compiled at -O1, except for files over
4 MB, which are compiled at -O0 without the precompiled header. The only such
file holds the top-level testbench's test process, into which every test task
is inlined as one coroutine of about 190,000 lines. At -O1 that one file had
not compiled after 30 minutes, and at -O0 it takes under three. The
dispatcher testbench is converted without Verilator's wide-word expansion
(``-fno-expand``), because with one lane the conversion grew past 3.3 GB in
35 s and was still growing, where the two-lane build converts in 3 s and
53 MB.
A model whose sources change while it is built is left without its stamp, so
the next test builds it again. On the shared machine the default build's
model is built under the synthesis lock before its tests run, with
``VERILATOR_BUILD_ONLY=1`` and four compile jobs (``VERILATOR_JOBS=4``).

Two forms that the simulator runs as written went wrong in Verilator, so
the testbenches avoid them. A variable declared with an initial value in an
``initial`` or ``always`` block is static there, and Verilator gives it that
value once at time zero, not each time the block passes the declaration.
Such a variable is declared bare and assigned as a statement, or the block
is an automatic task or function. In the decode testbench a line was lost
where the driver assigned its idle values and the next line's values to the
same inputs in one time step, so the driver assigns idle values only before
a gap.

Verilator checks the concurrent assertions of the checkers, the testbench
and the protocol checker. It stops a test at its first ``$error``, where the
simulator goes on to the end, so a failing test shows one message there. The
tests in ``dv/verilator.skip`` are left out and printed with their reasons.
They are listed below, and the results of the last run of each list are
given in section 10.

========================= ==============================================================
Test                      Reason
========================= ==============================================================
top_lane1_from_x          Verilator holds two states only, so a start from X cannot be
                          simulated
top_default_from_x        The same
top_pnr_from_x            The same
top_default_limit_ordered It runs about 1,090,000 cycles, which the default model
                          simulates at about 360 cycles per second of processor time,
                          past the limit of 3,600 s
========================= ==============================================================

8.2 Continuous integration
--------------------------

``.ci/run`` runs the steps below, with N the number of cores that ``nproc``
reports, so that one script serves a machine of two cores and one of eight.
The table gives what runs beside each step and how many jobs it starts.

========== ============================ =============================================
Step       Beside                       Jobs
========== ============================ =============================================
lint       none                         N builds
test       formal and elab              N tests (``TEST_JOBS``)
formal     test, then coverage          2 proofs (``FORMAL_JOBS``), then elab
coverage   mutants, formal and elab     N runs (``COVERAGE_JOBS``), 2 compile jobs a
                                        model
mutants    coverage                     N/2 rows, rounded up (``MUTANT_JOBS``)
========== ============================ =============================================

The script waits for the proofs, the elaboration and the mutants only once
coverage ends, so that no core waits between the tests and coverage while a
proof is still running. The tests, the mutants and coverage run at a nice
value of 10, so that the two proofs keep their cores. At equal priority,
beside eight simulations, the ordered commit proof ran past its limit of
3,600 s, where it takes 868 s alone. With the simulations at the lower
priority it passed in 611 s in the CI run of ``7de1bdc``, which took 68 min
30 s on 8 cores, and in 1,207 s in that of ``7161b8f``, which took 144 min
6 s on 8 cores that a Verilator run shared for its first hour. The proofs
start with the longest
(out_order:commit, out_order:commit_cover, out:intake and mem:port), and the
short ones fill in beside them. Coverage compiles one model per build, and the
other runs of that build wait on the model's lock meanwhile, so the mutant
runs beside it keep the cores busy. Every mutant, window fault, test bug and
checker bug copy must first parse and elaborate in the simulator (section 11),
which takes about 0.5 s of processor time a row, where the Verilator lint used
before took about 14 s.

The processor time of each step is given below, in minutes, for the tree
before these changes (``7b6bc62``) and after them. No test, target
measurement, mutant, proof or coverage run was dropped. One query of the
ordered LIMIT runs was shortened (section 3), and every other test, proof
and coverage run does the same work as before.

========== ====== ====== ==========================================================
Step       Before After  Basis
========== ====== ====== ==========================================================
lint       2      2      52 s on two cores in the CI run of ``7b6bc62``
test       118    114    69 min on two cores in that run, less the proofs beside
                         them. The ordered LIMIT runs list 3,030 tuples instead of
                         55,996 where the limit is far above the total (section 3),
                         which saves about 515,000 cycles on lane1, 1,050,000 on
                         ctx4 and 340,000 on the default build
formal     20     20     The proofs and the elaboration, 26.6 min of two jobs
                         beside two tests in that run
coverage   73     43     On the shared eight-core machine, the lane1 model took
                         13.5 min of processor time and 5.9 without the gate pass
                         (section 8.1), and the default-build conversion 2.0
                         without it. With it, that conversion ran about 25 min on
                         two cores in the CI run of ``7b6bc62``, for about 14 min
                         of processor time, and declared the same 3,230 points. The
                         lane2 model shares the lane1 testbench and is taken as
                         equal. The unit models and their runs took 15
                         min on two cores in release 1.0, and the gate pass made
                         no difference to the cache model (2.6 and 2.5 min). The
                         runs take about 17 min (section 9.2), less about 3 for
                         top_lane1_limit_ordered
mutants    19     10     ``make mutants`` of this tree took 9.6 min on the same
                         machine, and the Verilator lint took 13.7 s on each of its
                         43 rows
total      232    189
========== ====== ====== ==========================================================

On two cores the CI command takes about half its processor time, plus the
tail in which one step runs alone, which the steps beside each other keep
to a few minutes. That gives about 119 minutes before these changes and
about 97 after them. The CI command on ``7b6bc62`` took 69 minutes on two
cores to the end of its tests. The coverage runs of the lane1 tests that
were not yet among them then (the ordered splits, counts, fairness and held
kills, and the ROOT_AHEAD=1 runs, whose define needs a model of its own)
add about 17 minutes of processor time for the runs and 6 for that model,
so about 12 minutes on two cores, which brings the estimate near 109
minutes against the two hours of CI. These figures are estimates from the
processor times above, made before packed lists were built. With packed
lists, ``3a26deb`` ran its tests alone in 98 min 54 s on two cores, so the
CI command does not fit in two hours there (README, section 5, item 24).

9 Coverage
==========

``make coverage`` measures the line and branch coverage of the shipped RTL
and the cover points of section 5 in Verilator. It runs the tests named in
``dv/coverage.list`` through ``dv/scripts/verilator_test.sh`` (section 8.1),
``COVERAGE_JOBS`` at a time (the number of cores unless set), each build's
model shared by its tests, and merges their ``coverage.dat`` files with
``verilator_coverage`` into ``build/coverage/merged.dat``. An annotated copy
of every source goes to ``build/coverage/annotated``.
``dv/scripts/coverage.py`` then sums the points of the shipped RTL, applies
the exclusions of ``dv/coverage.exclude`` and writes the figures, the
missed points of each file and every error to ``build/coverage/summary.txt``.

The shipped RTL is every file that ``rtl/tg_sources.f`` names, less the
checkers and their binds (``*_chk.sv``, ``*_bind.sv``). The macro models,
the testbench and the reference model are left out. A line is one of
Verilator's line points, which stands for a block of statements that run
together (a case item is one too), and a branch is either side of an ``if``
or of a conditional operator. A point is counted once however many instances
or parameter sets hold it, and counts as hit when any run hits it.

The target fails when any of the following holds:

* a run fails, times out, or leaves no ``coverage.dat``,
* merging or annotating the data fails, or a line of it cannot be parsed,
* an exclusion names a file, line or point that does not match the source,
* lines or branches of the shipped RTL are below 90%,
* a bin or cover property of section 5 is not hit,
* a line or branch point of the default build is in no run.

9.1 Builds and tests
--------------------

The default build is not run for coverage. Its model was built once with
``dv/scripts/verilator_test.sh`` under the synthesis lock, with four compile
jobs, on the shared machine at a load average of about 35 on 8 cores. The
conversion took 1,152 s (315 s of processor time, 1.6 GB), and the whole
build 55 minutes (1,582 s of processor time), with a peak of 2.3 GB in one
process and 2.9 GB across the build. lane1 converts in about 100 s and its
model runs at about 3,000 cycles per second, so the default build would take
most of the time CI gives coverage before a test ran. The figures are
collected on the builds below instead. The lane2 model was built with two
compile jobs beside the lane1 model, at a load average of 30 to 50 on 8
cores, in 1,143 s (about 19 minutes, conversion about 12 of them), and the
lane1 model in about 17.5 minutes. Nearly all of that conversion was the
gate pass. Without it (section 8.1) the lane1 model took 356 s of
processor time against 810 s, both at a load average of 20 to 35 on 8
cores, and the default build's conversion 118 s against 315 s.

============ ========================================================================
Build        Tests
============ ========================================================================
lane1        Every lane1 top-level test, 75 lines in all, but top_lane1_from_x,
             which Verilator cannot start from X, the packed and mixed lines
             but top_lane1_packed_format, top_lane1_packed_corner and
             top_lane1_packed_triangle_s6, which were left out while they
             failed in Verilator and pass there now (section 10), and the 13
             plain lines of ring_starve, write_error, record_late_reads,
             reserve_drain, pair_dup, pair_far, pair_first and reset_one,
             which have not run in full in Verilator. The four ahead1 lines
             build lane1 with a ROOT_AHEAD of 1, a model of their own. The 40
             added since release 1.0 passed in Verilator before they were
             added (section 10), the longest, top_lane1_limit_ordered, in 1,167 s against the coverage
             run's limit of 1,800 s.
             top_lane1_merge_return reaches the lane checker's c_hand_returned
lane2        top_lane2_split_register, whose grouped and tuple queries over one hub
             key are split from one lane to the other, so that split work items,
             with and without a group slot, reach a lane (cover group cg_item), and
             top_lane2_merge_return, which hands a position left by a merge return
             from one lane to the other (c_hand_returned)
Units        cache_lane8_1, out_seed1, mem_seed1, disp_seed1, disp_stale_split,
             regs_map_1, cmd_1, lane_smoke, seek_block16_seed1 and
             seek_packed_block16, which run their units at the parameters of
             the default build (8 lanes, 32 contexts, 16-ID blocks, a 512 KiB
             cache). disp_stale_split reaches the dispatcher checker's
             c_reserve_target (section 17). seek_packed_block16
             reaches the packed rules of tg_seek at those parameters
============ ========================================================================

To show that every module and generate branch of the default build is
reached by some build, the target converts the default build to C++ without
compiling it, beside the test runs. The script reads every line and branch
point that the conversion declares for the shipped RTL and fails when one of
them is missing from the merged data. Files of instances and continuous
assigns only (tg_lane, the packages and the interfaces) declare no points of
their own, and their logic is counted in the modules they hold.

9.2 Figures
-----------

The figures below are those of a run of ``make coverage`` on an earlier
state of this tree, before the lanes decoded packed lists, with the 79
tests then in ``dv/coverage.list``. It passed. The figures of the last CI
run are given in the README, section 5.

============================== ============== ==========================================
Figure                         Required       Measured
============================== ============== ==========================================
Lines of the shipped RTL       at least 90%   97.9% (1,427 of 1,457)
Branches of the shipped RTL    at least 90%   99.0% (1,758 of 1,776)
Cover points                   every one hit  119 of 120, the one-lane testbench's
                                              c_hand_returned listed as a known miss
Default-build points in a run  every one      3,228 of 3,230, the other two excluded
Wall time                      about 10 min   1,843 s, see below
============================== ============== ==========================================

The run used ``COVERAGE_JOBS=2``, pinned to six of the eight cores of the
shared machine at a load average of 9 to 30, where a run got a quarter to
a half of a core. Every model had been built before by ``make
test-verilator``, so only the default build's conversion was made within
it. The 79 runs took 1,915 s of processor time in all. The longest were
top_lane1_ordered_fair (764 s, 189 s of processor time),
top_lane1_ordered_splits (586 s, 168 s), top_lane1_cycle4_s8 (535 s),
top_lane1_ordered_count (260 s, 128 s) and top_lane1_limit_ordered (222 s).
The lane1 ordered and grouped runs that had stopped on the dispatcher
checker's a_donor_near in an earlier run all passed.

Seven runs were added to ``dv/coverage.list`` for this run, each after it
had passed in ``make test-verilator`` (section 10). Their processor times
in the run are given below, 506 s in all, about a quarter of the whole.

================================= ================
Run                               Processor time
================================= ================
top_lane1_ordered_fair            189 s
top_lane1_ordered_splits          168 s
top_lane1_ordered_count           128 s
top_lane1_ordered_held_kill       12 s
top_lane1_split_register          7 s
top_lane1_split_last_key_ordered  1 s
top_lane1_packed_format           0.5 s
================================= ================

The four ahead1 lines were added after that run, once they had passed in
``make test-verilator``, so the figures above do not hold them. Their
ROOT_AHEAD of 1 is a build option, so they add a lane1 model of their own, which took 3,042 s to build on the
shared machine (the lane1 model took 539 s of processor time in an earlier
build). Their runs took 357 s of processor time in ``make test-verilator``:
top_lane1_ahead1_ordered_splits 167 s, top_lane1_ahead1_ordered_count 131
s, top_lane1_ahead1_window_kill 31 s and top_lane1_ahead1_ordered 28 s. With
the seven runs above, the added runs and model grow the coverage step by
about 23 minutes of processor time. The packed and mixed lines failed at
the FORMAT fault then, because the lanes did not yet decode packed lists,
so they were left out, and no run held the decode pipeline (tg_unpack and
its stages), whose files therefore have no points in the figures above.

The run before, on an earlier state of this tree with 72 runs, gave 97.9%
of lines (1,398 of 1,428) and 99.0% of branches (1,731 of 1,748) with 119
of 120 cover points in 1,394 s with ``COVERAGE_JOBS=3``. Of its runs
top_lane1_limit_ordered took 1,075 s, top_lane1_cycle4_s8 715 s and
lane_smoke 644 s with its build. The two top-level instances of the lane
checker's c_hand_returned, listed as known misses before, were hit by
top_lane1_merge_return (16 times) and top_lane2_merge_return (31 times).
The run that CI makes, compiling every model on an otherwise idle machine,
has not been timed, so the aim of about ten minutes is not shown.

An earlier run, before the runs of section 9.1 were complete, gave 96.6% of
lines (1,082 of 1,120) and 98.2% of branches (1,288 of 1,312) with 113 of
113 cover points. It compiled every model with ``COVERAGE_JOBS=2`` in 2,161 s
and failed on the two default-build points of section 9.3, which no run can
count and which were then excluded. A second run with every model built
passed in 706 s.

The figures of each unit in the last run are given below.

========= ================ ================ =========================================
Unit      Lines            Branches         Missed points
========= ================ ================ =========================================
cache     149 of 149       181 of 182       1 branch
cmd       103 of 104       160 of 160       1 line
common    51 of 76         62 of 66         Constant functions of the RAM wrappers
disp      160 of 161       147 of 150       Hand-over and split corner cases
err       7 of 7           8 of 8
lane      476 of 478       593 of 600       Merge engine and split hand-over corners
mem       105 of 105       156 of 156
out       296 of 296       396 of 398       2 branches
regs      78 of 79         55 of 56         1 line, 1 branch
top       2 of 2           none
========= ================ ================ =========================================

The RAM wrappers choose their macro tiling with constant functions, which
run at elaboration only, so their lines (tg_ram_1p lines 28 to 66 and
tg_ram_1r1w lines 31 to 56) are never counted at run time. They are left in
the figures as missed rather than excluded. The missed points of every file
are listed in ``build/coverage/summary.txt``, and the annotated sources mark
each one.

On this release ``make coverage`` gave 96.8% of lines (1,305 of 1,348) and
98.2% of branches (1,552 of 1,580), with two points excluded, and hit 109 of
the 113 cover points in 1,624 s, as part of the CI command. The four points
missed were the three of cg_item, because a split work item reaches a lane
only from another lane and the lane1 build never carries one, and cg_read
x_port_len port[3] x short. Four runs were then added to
``dv/coverage.list``: top_lane2_split_register, top_lane1_stream_port3,
top_lane1_merge_error and top_lane1_read_hold. Only these four were run in
Verilator, and their ``coverage.dat`` files were read for the cover points.
top_lane2_split_register hits every bin of cg_item (34 split items, 15
without and 19 with a group slot), top_lane1_stream_port3 and
top_lane1_merge_error hit port[3] x short (2 and 4 bursts), and
top_lane1_read_hold hits the four bins of cg_rheld (109, 140, 78 and 144
cycles). The whole ``make coverage`` of the CI run of this release
included them. Its only misses were the three instances of the lane
checker's c_hand_returned in the top-level runs and the one-lane testbench,
which ``dv/coverage.known`` then listed. The merge_return tests now reach
both top-level instances, and the one-lane testbench's instance is the only
known miss left, because that testbench splits no work.

9.3 Exclusions
--------------

The excluded points are listed below with their reasons.
``dv/coverage.exclude`` holds the same list, and each entry must still match
the text of its source line.

======================= ==== ===== ====================================================
File                    Line Point Reason
======================= ==== ===== ====================================================
rtl/lane/tg_lane_pkg.sv 37   line  Package function. Verilator declares the point in
                                   the package's own copy of the function, which no
                                   build constructs at run time, because every call is
                                   inlined into its caller, so the point is never
                                   counted
rtl/out/tg_out_pkg.sv   38   if    Package function that builds a constant table.
                                   Verilator folds every call at elaboration and never
                                   constructs the package's own copy, which holds the
                                   point, so the point is never counted
======================= ==== ===== ====================================================

Both points are declared by the default build and by every run build alike,
and are missing from every run's data, so they would otherwise fail the
default-build check. No point below the floor was excluded, and no line or
branch of a module's own logic is excluded.

10 Status
=========

On release 1.0 the CI command ran in full on a clean clone and passed in 46
min 41 s: lint of the six builds, 264 tests with the one known failure
(top_default_ordered_dense), 17 of 17 proofs, elaboration of the default
and pnr builds, coverage of 97.7% of lines and 98.9% of branches with 117
of 120 cover points hit and the other three listed as known misses, and
every mutant row killed, waived or proved equal, with the eight test bugs
killed. The rest of this section records earlier runs.

An earlier CI command was run once in full on a clean clone of the design before the
fixes named below. It passed lint and elab. ``make test`` ran 198 tests, and every one passed but
the two listed known failures (top_default_seek_rate and
lane_split_block_cover) and top_lane1_split_block, whose abort came after its
query had ended; its abort now comes within 800 to 3,000 cycles, and the five
split_block tests passed alone after that change. ``make coverage`` took
524 s and gave 96.9% of lines and 98.3% of branches, with 112 of 113 cover
points hit. It failed on an exclusion whose line had moved and on the cover
point cg_read x_port_len port[0] x short. The exclusion was moved to its
line, the point was listed in ``dv/coverage.known`` as a known miss, and the
coverage script then passed on that run's data. ``make formal`` passed 15 of
16 proofs and failed the read port proof, whose harness still followed a tag
from its take where the registered placement now allocates it at issue. The
harness was changed and mem:port and mem:port_cover then passed alone.
``make mutants`` killed every row that ran except the two waived and the two
proved equal, and reported M13, M21 and M38 as gone lines. M13 and M21 had
moved (M21's block was aligned again) and are killed by their tests when run
alone, M38's line no longer exists, and M39 was drawn in its place. The full
CI command was not run again on the final tree. The full run took about 32
minutes on the eight-core machine, against the half hour aimed at.

After that run, ``make formal`` passed all 17 proofs (section 12), and
``make mutants-equiv`` proved M10, M37 and M39 equal to the design in 5
minutes (section 11). The full ``make mutants`` was run again on this
release (section 11). The order list checker's new assertion
``a_gone_released`` ran in the simulator in out_seed1, out_seed2, out_lane1, out_block4, top_lane1_ordered,
top_lane1_limit_ordered, top_lane1_split_block_ordered and
top_lane1_ordered_hold, which all passed.

The tests that had not run in Verilator were then run on the current tree,
release 1.0 with the ordered hand-out bound, the sign-off changes and the
decode pipeline, with ``make test-verilator`` and a ``TEST_SELECT`` file of
their names. At most two simulations ran at a time, pinned to six of the
eight cores of the shared machine at a load average of 20 to 32, where a
run got about a quarter of a core. Each model was built by its first test,
or ahead of its tests with ``VERILATOR_BUILD_ONLY=1``, the default build's
under the synthesis lock with three compile jobs. The results are given
below, with the wall time of each run. A time marked with an asterisk
includes the build of the model.

================================== ============= ============ =========
Test                               Build         Result       Time
================================== ============= ============ =========
cache_lane8_64k_2                  cache         Pass         142 s *
cache_lane1_3                      cache         Pass         96 s *
cache_lane2_4                      cache         Pass         165 s *
cache_pnr_5                        cache         Pass         156 s *
lane_split_block4                  lane          Pass         656 s *
lane_split_ctx4                    lane          Pass         344 s *
lane_split_block_cover             lane          Pass         363 s *
lane_split_block_dup               lane          Pass         77 s
lane_split_line_up                 lane          Pass         40 s
lane_split_block_cover_block4      lane          Pass         21 s
lane_split_block_dup_block4        lane          Pass         32 s
lane_split_line_up_ctx4            lane          Pass         15 s
lane_split_within                  lane          Pass         247 s
lane_split_within_ctx4             lane          Pass         137 s
lane_split_block_cover_within      lane          Pass         40 s
lane_split_block_dup_within        lane          Pass         21 s
lane_split_line_up_within          lane          Pass         46 s
lane_split_block_label             lane          Pass         50 s
lane_split_block_label_within      lane          Pass         49 s
lane_split_kill_pick               lane          Pass         25 s
lane_split_take_pick               lane          Pass         44 s
unpack_block16                     pack          Pass         252 s *
unpack_block16_seed2               pack          Pass         251 s
unpack_block4                      pack          Pass         288 s *
model_packed                       model         Pass         319 s *
top_lane1_split_register           lane1         Pass         40 s
top_lane1_split_last_key_ordered   lane1         Pass         8 s
top_lane1_ordered_held_kill        lane1         Pass         67 s
top_lane1_ordered_fair             lane1         Pass         756 s
top_lane1_packed_format            lane1         Pass         4 s
top_lane1_ordered_count            lane1         Pass         524 s
top_lane1_ordered_splits           lane1         Pass         566 s
top_lane1_packed_triangle_s6       lane1         Fail, known  1 s
top_lane1_mixed_triangle_s6        lane1         Fail, known  0 s
top_ctx4_packed_corner             ctx4          Fail, known  1 s
top_lane1_ahead1_window_kill       lane1 ahead1  Pass         33 s
top_lane1_ahead1_ordered           lane1 ahead1  Pass         36 s
top_lane1_ahead1_ordered_count     lane1 ahead1  Pass         156 s
top_lane1_ahead1_ordered_splits    lane1 ahead1  Pass         167 s
top_ctx4_triangle_s6               ctx4          Pass         57 s
top_ctx4_abort                     ctx4          Pass         55 s
top_ctx4_multi2                    ctx4          Pass         20 s
top_ctx4_ring_full                 ctx4          Pass         73 s
top_ctx4_clique4_s6                ctx4          Pass         85 s
top_ctx4_labels                    ctx4          Pass         19 s
top_ctx4_corner                    ctx4          Pass         3 s
top_ctx4_limit                     ctx4          Pass         171 s
top_ctx4_grouped_single            ctx4          Pass         3 s
top_ctx4_split_last_key_ordered    ctx4          Pass         2 s
top_ctx4_split_block_ordered       ctx4          Pass         75 s
top_ctx4_split_register            ctx4          Pass         20 s
top_ctx4_ordered_held_kill         ctx4          Pass         26 s
top_ctx4_reset_strict              ctx4          Pass         14 s
top_ctx4_split_block               ctx4          Pass         67 s
top_ctx4_split_block_error         ctx4          Pass         23 s
top_ctx4_split_abort               ctx4          Pass         15 s
top_ctx4_split_clique_line         ctx4          Pass         2 s
top_ctx4_window_kill               ctx4          Pass         39 s
top_ctx4_window_hold               ctx4          Pass         46 s
top_ctx4_hand_kill_s8              ctx4          Pass         21 s
top_ctx4_ordered                   ctx4          Pass         33 s
top_ctx4_ordered_ring_full         ctx4          Pass         66 s
top_ctx4_grouped_s6                ctx4          Pass         260 s
top_ctx4_grouped_unordered_s6      ctx4          Pass         220 s
top_ctx4_split_storm_s6            ctx4          Pass         24 s
top_ctx4_hand_storm_s6             ctx4          Pass         16 s
top_ctx4_limit_abort_ordered       ctx4          Pass         21 s
top_ctx4_ordered_hold              ctx4          Pass         67 s
top_default_ring_carry             default       Pass         25 s
top_default_regs                   default       Pass         3 s
top_default_grouped_single         default       Pass         24 s
top_default_corner                 default       Pass         14 s
top_default_ordered_held_kill      default       Pass         44 s
top_default_split_register         default       Pass         19 s
top_default_split_last_key_ordered default       Pass         9 s
top_default_labels                 default       Pass         13 s
top_default_lane_reuse             default       Pass         21 s
top_default_ordered_fair           default       Fail         206 s
top_default_ordered_splits         default       Pass         533 s
top_default_ordered_count          default       Pass         212 s
top_default_reset_strict           default       Pass         14 s
top_default_multi4                 default       Pass         24 s
top_default_triangle_s6            default       Pass         9 s
top_default_iface_fields           default       Pass         13 s
top_default_iface_regs             default       Pass         35 s
top_default_iface_order            default       Pass         94 s
top_default_iface_write_error      default       Pass         10 s
top_default_iface_limit_abort      default       Pass         20 s
top_default_list_order             default       Pass         13 s
top_default_ring_full              default       Pass         26 s
top_default_limit                  default       Pass         62 s
top_default_clique4_s6             default       Pass         14 s
top_default_split_last_key         default       Pass         5 s
top_default_split_block            default       Pass         28 s
top_default_split_block_error      default       Pass         107 s
top_default_split_block_ordered    default       Pass         29 s
top_default_group_kill_s8          default       Pass         32 s
top_default_merge_error            default       Pass         42 s
top_default_read_hold              default       Pass         92 s
top_default_window_kill            default       Pass         75 s
top_default_window_hold            default       Pass         88 s
top_default_ordered                default       Pass         77 s
top_default_ordered_ring_full      default       Pass         87 s
top_default_limit_abort            default       Pass         65 s
top_default_limit_abort_ordered    default       Pass         97 s
================================== ============= ============ =========

The three decode testbench runs first failed in Verilator and passed in the
simulator. The scoreboard took the line it compared from a variable declared
with an initial value in an ``always`` block, which Verilator set once at
time zero (section 8.1), and after that was mended the first line was seen
late, because the driver lost every line whose values it assigned in the
time step of the idle values before. model_packed failed on its case folder
for the same kind of declaration in its search loop. After the changes of
section 8.1 all four passed in Verilator, as the table gives, and in the
simulator (``make test``, 2 to 3 s each for the decode runs, 237 s for
model_packed).

top_default_ordered_fair failed in Verilator. Its 4-clique listing took
1.44 times its cycles beside the ordered dense listing, against the goal of
at most 1.25, where the 4-walk count gave 1.10 and the sorted triangle
listing 1.01. The simulator passes the line with 0.95, 1.23 and 1.19
(section 14.6). The ratio follows the random streams of the host and memory
models, which differ between the two simulators, so the default build does
not hold the goal with margin. The testbench was not changed for it, and it
was not run on other seeds. The three packed and mixed lines that were run
fail in both simulators at the same place, on their first query with status
7 and fault code 16 (FORMAT), the refusal of a plan that names a packed
relation (section 3.3).

The other top-level tests of the lane2, block4, ctx4 and default builds were
then run in Verilator on the same tree and models, one simulation at a time,
pinned to six of the eight cores at a load average of 10 to 35. Each run was
given a ``TEST_SELECT`` file of its one name, and no model was built again.
All 52 passed, in the wall times below.

==================================== ======= ====== ========
Test                                 Build   Result Time
==================================== ======= ====== ========
top_lane2_regs                       lane2   Pass   1 s
top_lane2_corner                     lane2   Pass   2 s
top_lane2_split_last_key             lane2   Pass   3 s
top_lane2_split_last_key_ordered     lane2   Pass   2 s
top_lane2_split_clique_line          lane2   Pass   2 s
top_lane2_labels                     lane2   Pass   4 s
top_lane2_multi4                     lane2   Pass   14 s
top_lane2_triangle_s6                lane2   Pass   7 s
top_lane2_lane_reuse                 lane2   Pass   10 s
top_lane2_reset                      lane2   Pass   7 s
top_lane2_reset_strict               lane2   Pass   5 s
top_lane2_cycle4_s6                  lane2   Pass   41 s
top_lane2_clique4_s6                 lane2   Pass   7 s
top_lane2_split_storm_s8             lane2   Pass   19 s
top_lane2_split_storm_ordered_s8     lane2   Pass   76 s
top_lane2_grouped_s6                 lane2   Pass   52 s
top_lane2_grouped_unordered_s6       lane2   Pass   16 s
top_block4_corner                    block4  Pass   2 s
top_block4_line_carry                block4  Pass   2 s
top_block4_labels                    block4  Pass   6 s
top_block4_reset_strict              block4  Pass   4 s
top_block4_lane_reuse                block4  Pass   15 s
top_block4_triangle_s6               block4  Pass   9 s
top_block4_cycle4_s6                 block4  Pass   92 s
top_block4_clique4_s6                block4  Pass   9 s
top_block4_grouped_unordered_s6      block4  Pass   38 s
top_block4_grouped_s6                block4  Pass   61 s
top_ctx4_split_storm_ordered_s6      ctx4    Pass   35 s
top_ctx4_hand_storm_ordered_s6       ctx4    Pass   21 s
top_ctx4_ordered_credit              ctx4    Pass   448 s
top_ctx4_ordered_count               ctx4    Pass   814 s
top_ctx4_ordered_splits              ctx4    Pass   239 s
top_ctx4_limit_ordered               ctx4    Pass   297 s
top_default_grouped_single_unordered default Pass   5 s
top_default_split_boundary_dup       default Pass   12 s
top_default_merge                    default Pass   8 s
top_default_target_stream            default Pass   4 s
top_default_split_storm_s8           default Pass   33 s
top_default_grouped_s6               default Pass   79 s
top_default_grouped_unordered_s6     default Pass   35 s
top_default_ordered_hold             default Pass   110 s
top_default_split_storm_ordered_s8   default Pass   106 s
top_default_seek_rate                default Pass   53 s
top_default_forms4                   default Pass   222 s
top_default_hand_mixed_hub           default Pass   75 s
top_default_hand_mixed_ordered_hub   default Pass   198 s
top_default_split_hub                default Pass   66 s
top_default_grouped_hub              default Pass   118 s
top_default_grouped_unordered_hub    default Pass   56 s
top_default_ordered_split_hint       default Pass   159 s
top_default_ordered_credit           default Pass   303 s
top_default_balance                  default Pass   290 s
==================================== ======= ====== ========

top_default_target_stream read 8,192 lines in 2,338 cycles, 0.876 of the four
ports against the target of at least 0.70. top_default_seek_rate gave 1.164
line reads per cycle over its whole run, as the simulator did on an earlier
state (below). top_default_balance gave a lowest lane busy fraction of 0.990
over 281,612 cycles, against the target of at least 0.85. The split hint
check of top_default_ordered_split_hint saw 638 refusals for no work, none of
them repeated without a frame write. The default model simulated 700 to
1,200 cycles per second of processor time in these runs, about three times
the 360 per second given in ``dv/verilator.skip`` for
top_default_limit_ordered and top_default_ordered_dense. At that speed their
runs of about 1,100,000 cycles could end within the limit of 3,600 s, but
neither was run again, so both stay in the skip list.

The models were built in the times below, on the machine as above.

========= ======== =================================================
Build     Time     Note
========= ======== =================================================
default   4,051 s  Three compile jobs, under the synthesis lock
lane2     3,356 s  Two compile jobs
ctx4      3,137 s  Two compile jobs
lane1     2,546 s  Two compile jobs
ahead1    3,042 s  lane1 with ROOT_AHEAD of 1, two compile jobs
block4    3,017 s  Two compile jobs
========= ======== =================================================

The packed and mixed lines were then run in Verilator on ``20c0c57``, where
the lanes decode packed lists, with ``make test-verilator`` and a
``TEST_SELECT`` file for each build or list. One simulation ran at a time
while a layout held the shared machine, and two at a time after it ended,
at a load average of 3 to 43 on 8 cores. Every model was built first with
``VERILATOR_BUILD_ONLY=1``, so no time below includes a build. The table
below gives every packed and mixed line of the lane1, ctx4 and block4
top-level lists that had not run in Verilator on packed lanes, the packed
seek lines but seek_packed_block16, the lane list but lane_smoke, and the
default-build lines that the time allowed. It gives the wall time of each
run and the processor time that Verilator reported for it.

======================================== ======= =========== ======= =========
Test                                     Build   Result      Wall    Processor
======================================== ======= =========== ======= =========
top_lane1_packed_cycle4_s6               lane1   Pass        68 s    67 s
top_lane1_packed_clique4_s6              lane1   Pass        9 s     9 s
top_lane1_packed_labels                  lane1   Pass        7 s     7 s
top_lane1_packed_grouped_s6              lane1   Pass        189 s   187 s
top_lane1_packed_ordered                 lane1   Pass        33 s    33 s
top_lane1_packed_limit                   lane1   Pass        45 s    45 s
top_lane1_packed_abort                   lane1   Pass        18 s    17 s
top_lane1_mixed_triangle_s6              lane1   Pass        9 s     9 s
top_lane1_mixed_cycle4_s6                lane1   Pass        67 s    67 s
top_lane1_mixed_clique4_s6               lane1   Pass        11 s    10 s
top_lane1_mixed_limit_ordered            lane1   Pass        31 s    30 s
top_lane1_packed_split_storm_s6          lane1   Pass        24 s    24 s
top_lane1_packed_dup_seek                lane1   Pass        5 s     5 s
top_lane1_packed_dup_step                lane1   Pass        5 s     4 s
top_lane1_packed_errors                  lane1   Pass        4 s     5 s
top_lane1_packed_seek_cost               lane1   Pass        19 s    18 s
top_lane1_packed_split                   lane1   Pass        100 s   100 s
top_lane1_packed_kill                    lane1   Pass        26 s    25 s
top_lane1_pair_dup_packed                lane1   Pass        6 s     5 s
top_ctx4_packed_triangle_s6              ctx4    Pass        73 s    71 s
top_ctx4_packed_clique4_s6               ctx4    Pass        89 s    84 s
top_ctx4_packed_labels                   ctx4    Pass        28 s    27 s
top_ctx4_packed_grouped_s6               ctx4    Pass        292 s   285 s
top_ctx4_packed_ordered                  ctx4    Pass        41 s    40 s
top_ctx4_packed_limit                    ctx4    Pass        354 s   349 s
top_ctx4_packed_abort                    ctx4    Pass        68 s    67 s
top_ctx4_mixed_triangle_s6               ctx4    Pass        64 s    62 s
top_ctx4_packed_split_storm_s6           ctx4    Pass        37 s    37 s
top_ctx4_packed_split_storm_ordered_s6   ctx4    Pass        55 s    54 s
top_ctx4_packed_corner                   ctx4    Pass        2 s     2 s
top_ctx4_packed_split                    ctx4    Pass        1,521 s 1,473 s
top_ctx4_packed_kill                     ctx4    Pass        49 s    48 s
top_block4_packed_triangle_s6            block4  Pass        17 s    17 s
top_block4_packed_cycle4_s6              block4  Pass        121 s   120 s
top_block4_packed_clique4_s6             block4  Pass        17 s    17 s
top_block4_packed_labels                 block4  Pass        12 s    12 s
top_block4_packed_grouped_s6             block4  Fail, known 509 s   not given
top_block4_mixed_cycle4_s6               block4  Pass        148 s   125 s
top_block4_packed_corner                 block4  Pass        2 s     2 s
top_block4_pair_dup_packed               block4  Pass        5 s     4 s
seek_packed_block16_seed12               seek    Pass        125 s   125 s
seek_packed_block4                       seek    Pass        70 s    70 s
seek_packed_block4_seed14                seek    Pass        95 s    95 s
seek_packed_top_block16                  seek    Pass        86 s    86 s
seek_packed_top_block4                   seek    Pass        72 s    71 s
seek_packed_gaps_block16_a               seek    Pass        836 s   834 s
seek_packed_gaps_block16_b               seek    Pass        1,009 s 983 s
seek_packed_gaps_block4_a                seek    Pass        637 s   630 s
seek_packed_gaps_block4_b                seek    Pass        690 s   688 s
lane_smoke_seed2                         lane    Pass        86 s    85 s
lane_smoke_block4                        lane    Pass        296 s   296 s
lane_smoke_ctx4                          lane    Pass        23 s    22 s
lane_smoke_large                         lane    Pass        274 s   274 s
lane_smoke_seed6                         lane    Pass        84 s    83 s
lane_smoke_seed7                         lane    Pass        270 s   269 s
lane_smoke_seed8                         lane    Pass        22 s    22 s
lane_split                               lane    Pass        46 s    46 s
lane_split_block4                        lane    Pass        147 s   146 s
lane_split_ctx4                          lane    Pass        54 s    54 s
lane_split_block_cover                   lane    Pass        17 s    17 s
lane_split_block_dup                     lane    Pass        16 s    15 s
lane_split_line_up                       lane    Pass        18 s    18 s
lane_split_block_cover_block4            lane    Pass        10 s    10 s
lane_split_block_dup_block4              lane    Pass        19 s    18 s
lane_split_line_up_ctx4                  lane    Pass        12 s    12 s
lane_split_within                        lane    Pass        75 s    75 s
lane_split_within_ctx4                   lane    Pass        61 s    60 s
lane_split_block_cover_within            lane    Pass        14 s    13 s
lane_split_block_dup_within              lane    Pass        7 s     8 s
lane_split_line_up_within                lane    Pass        14 s    13 s
lane_split_block_label                   lane    Pass        19 s    19 s
lane_split_block_label_within            lane    Pass        17 s    17 s
lane_split_kill_pick                     lane    Pass        8 s     7 s
lane_split_take_pick                     lane    Pass        15 s    15 s
lane_split_merge_return                  lane    Pass        4 s     3 s
lane_split_merge_return_within           lane    Pass        4 s     4 s
top_default_packed_corner                default Pass        7 s     6 s
top_default_packed_errors                default Pass        21 s    20 s
top_default_packed_errors_all            default Pass        15 s    14 s
top_default_packed_dup_seek              default Pass        16 s    16 s
top_default_packed_dup_step              default Pass        15 s    14 s
top_default_packed_labels                default Pass        10 s    10 s
top_default_mixed_labels                 default Pass        11 s    10 s
top_default_packed_triangle_s6           default Pass        15 s    14 s
top_default_mixed_triangle_s6            default Pass        30 s    29 s
top_default_packed_clique4_s6            default Pass        16 s    15 s
top_default_mixed_clique4_s6             default Pass        15 s    14 s
top_default_packed_split_last_key        default Pass        11 s    11 s
top_default_pair_dup_packed              default Pass        16 s    16 s
top_default_packed_seek_cost             default Pass        50 s    49 s
top_default_packed_ordered               default Pass        89 s    89 s
top_default_mixed_ordered                default Pass        81 s    81 s
top_default_packed_split_storm_s8        default Pass        571 s   568 s
top_default_mixed_split_storm_ordered_s8 default Pass        784 s   780 s
top_default_packed_kill                  default Pass        63 s    62 s
top_default_packed_limit                 default Pass        64 s    62 s
top_default_mixed_limit                  default Pass        72 s    70 s
top_default_packed_cycle4_s6             default Pass        66 s    65 s
top_default_mixed_cycle4_s6              default Pass        77 s    76 s
======================================== ======= =========== ======= =========

Every run passed but one. top_block4_packed_grouped_s6, a listed known
failure, fails in Verilator as it does in the simulator. Its ordered grouped
4-cycle query was still running at the budget of 1,600,000 cycles, after six
of its queries had completed, and Verilator stopped at that first ``$error``,
so the run gave no processor time. No run showed a testbench form that
Verilator runs differently or a difference between the two simulators, so no
testbench file was changed and no line was added to ``dv/verilator.skip``. The
longest runs were top_ctx4_packed_split at 1,521 s, whose 4-clique count over
root key 0 takes about 3,350,000 cycles on four contexts, and the four gap
lines of the seek list at 637 to 1,009 s each. Two default runs were stopped
when the order of the lists was changed, and each was then run again in full,
as the table gives.

The models were built in the wall times below, with three compile jobs for
the top-level builds and two for the unit testbenches.

======= ======= =============================================================
Model   Time    Note
======= ======= =============================================================
lane1   177 s
ctx4    267 s
block4  196 s
default 477 s   Under the synthesis lock
seek    59 s    Two models, at BLOCK_IDS of 16 and of 4
lane    689 s   Seven models, smoke and split at the default, block4 and ctx4
                parameters and smoke at NV of 200
======= ======= =============================================================

The default-build lines below were not run in Verilator on ``20c0c57``, for
lack of time, and neither were top_default_packed_goal_seek and _hub of the
targets list, the four lane2 packed lines and top_pnr_pair_dup_packed. The
seven default-build lines ran later, on the RTL with the split gate (end of
this section).

======= =======================================================
Build   Tests not run
======= =======================================================
default packed_grouped_s6, mixed_grouped_s6, packed_split,
        mixed_split, packed_limit_ordered, mixed_limit_ordered,
        packed_triangle_s10 (7)
======= =======================================================

The unit lists of common, regs, cmd, mem, out and disp, the plain seek
lines, cache_lane8_1 and the lane2 tests ran on the earlier state given
below and were not run again on packed lanes, except for the unit and lane2
runs of ``make coverage`` (section 9.2). The lane list and the packed seek
lines ran on ``20c0c57`` (above), and disp_seed1 and disp_stale_split ran
later (sections 17.3 and 19.3).

Before that, ``make test-verilator`` was run on this release's RTL list by list, the unit
lists first, with ``TEST_JOBS`` of 1 or 2, at most three simulations at once
and up to two model builds beside them, on the shared machine at a load
average of 25 to 45 on 8 cores. The top-level models were built ahead of their tests
with ``VERILATOR_BUILD_ONLY=1`` and two compile jobs each (one for lane2), side
by side and without the synthesis lock. The results are given below. A test
named under "not run" was left out for the time the run had, not for a fault.

========================== ====== ====== ====== ======= ==================================
List                       Run    Passed Failed Skipped Not run
========================== ====== ====== ====== ======= ==================================
dv/common/tests.list       22     22     0      0
dv/regs/tests.list         5      5      0      0
dv/cmd/tests.list          4      4      0      0
dv/seek/tests.list         8      8      0      0
dv/mem/tests.list          6      6      0      0
dv/out/tests.list          8      8      0      0
dv/disp/tests.list         7      7      0      0
dv/cache/tests.list        1      1      0      0       cache_lane8_64k_2, cache_lane1_3,
                                                        cache_lane2_4, cache_pnr_5
dv/lane/tests.list         11     10     1      0       17 of the 20 lane_split tests
dv/top/tests.list, lane1   29     29     0      1       none, see below for the other 33
dv/top/tests.list, lane2   18     18     0      0       none, top_lane2_split_register
                                                        runs in ``make coverage``
dv/top/tests.list, default 1      0      1      3       the other 49
dv/top/tests.list, ctx4,   0      0      0      1       the other 40
block4 and pnr
========================== ====== ====== ====== ======= ==================================

The 29 lane1 tests are the 27 that ``dv/coverage.list`` left out before and
the two new ones, ring_carry and merge_return. The longest was
top_lane1_limit_ordered at 1,167 s, then ordered_credit at 347 s and
ordered_hold at 240 s, and the other 26 took 3 to 173 s each. The other 33
lane1 tests and top_lane2_split_register are run by ``make coverage``
through the same script, models and seeds (section 9). The skipped tests are
the three from_x tests, top_default_limit_ordered and
top_default_ordered_dense, as ``dv/verilator.skip`` gives. The 18 lane2 tests
took 1 to 94 s each, the longest top_lane2_split_storm_ordered_s8.

Five of the eight lane_smoke tests first failed in Verilator on a lane event
seen before reset. The testbench took the lane's error channel without
looking at rst_n, so a random start showed an event with a random address,
which killed the query and ended in a hang to the watchdog or an unexpected
LIST_ORDER event. Both lane testbenches now take lane events only out of
reset.
lane_smoke_seed2, _block4, _ctx4 and _seed7 then passed, and lane_smoke_seed2
and lane_split_merge_return still pass in the simulator. lane_smoke,
lane_smoke_large and lane_smoke_seed6 had passed before the change. After it,
lane_split, lane_split_merge_return and lane_split_merge_return_within passed
in Verilator.

The model builds took 24 min 40 s for lane1 (539 s of processor time),
38 min for lane2 (554 s) and 48 min for the default build (993 s), with at
most 3.2 GB in one process each.

top_default_ring_carry failed in Verilator on its seed 851, before cycle 20
and inside the reset pulse, on the lane checker's a_split_copy_idle in lane
5 ("split within the lane found no idle context at its take"). The model
starts every flop and checker variable from random values, and the
assertion fires on that state while reset is still low. The same
model binary, run by hand, passed the test with seed 7 and with seed 851 from
all-zero values (``+verilator+rand+reset+0``), and the simulator passes it on
seed 851. lane_smoke_seed8 (one lane of four contexts) stops on the same
assertion at the same time. The assertion joined two implications with
``and`` under one ``disable iff``. It is now two assertions, a_split_copy_idle
and a_split_copy_next, each with reset in its antecedent, and
lane_smoke_seed8 then passed in Verilator and in the simulator.
top_default_ring_carry did not run in Verilator again on that state, and
passed there on the current tree (above).

Before this run, every lane1 and lane2 top-level test had passed in
Verilator on an earlier state of this release, before ordered mode was
merged.
Of the ctx4 top-level tests the nine without ordered queries that ran passed,
and split_storm, split_abort, split_clique_line and split_register were not
run. Of the unit lists, every test of common, regs, cmd, seek, mem and out
passed, and so did every test of the dispatcher list that was run
(disp_seed1 to 3, disp_lane1, disp_lane2, disp_ctx4 and disp_pnr). Of the
cache and lane lists only cache_lane8_1 and lane_smoke have been run, and
they passed.

disp_lane1 and disp_ctx4 had failed because Verilator was killed (signal 9)
while converting the dispatcher testbench. Both run one lane. Converted
alone, the one-lane testbench grew past 3.3 GB in 35 s and was still
growing, where the two-lane testbench converts in 3 s and 53 MB. Its tree
dumps end before Verilator's wide-word expansion pass, and turning that pass
off, alone of the passes tried, lets the one-lane conversion finish in 2 s
and 45 MB.
The dispatcher testbench is now built without it (section 8.1), and
disp_lane1, disp_ctx4, disp_seed1 and disp_lane2 then passed.

The default and block4 models were built and their triangle, ordered and
split tests run in Verilator, with the results below. The default model was
built first under the synthesis lock (section 9.1: 55 minutes, 2.9 GB at
most), and the block4 model by its first test, which took 2,428 s with the
build. The default model was converted before ``a_gone_released`` was added
to the order list checker, so its runs do not check that property.

=================================== ======= ======= ============================
Test                                Build   Result  Time
=================================== ======= ======= ============================
top_default_triangle_s6             default Pass    85 s
top_default_ordered                 default Pass    656 s
top_default_split_block_ordered     default Pass    201 s
top_default_split_storm_ordered_s8  default Pass    663 s
top_default_limit_ordered           default Stopped 830 s, see below
top_block4_triangle_s6              block4  Pass    2,428 s with the build
top_block4_grouped_s6               block4  Pass    461 s
top_block4_grouped_unordered_s6     block4  Pass    70 s
top_block4_line_carry               block4  Pass    3 s
=================================== ======= ======= ============================

The default model ran at about 140 cycles per second of wall time on the
shared machine (360 per second of processor time). top_default_limit_ordered
runs about 1,090,000 cycles in the simulator, most of them in one query of
56,000 tuples, so it cannot finish within the target's limit of 3,600 s. It
was stopped after 830 s and is listed in ``dv/verilator.skip``. balance, at
about 264,000 cycles, would have taken about 31 minutes at the same rate, and
it was not tried on that state. The other default and block4 tests were not
run there, and their runs on the current tree are given above.

The table below gives the measured targets of this release, the figures of
the README, section 2, all in the simulator.

============================== ============== =============================================
Target                         Requirement    Measured
============================== ============== =============================================
Line reads per cycle, seek     at least 1.2   1.238 over the sustained phase, 83.1% of
                                              the run, and 1.173 over the whole run
                                              (top_default_seek_rate)
Lane busy fraction, triangles  at least 0.85  0.991 lowest in count form over 280,331
                                              cycles (top_default_balance). The tuple
                                              form (target_balance, targets list) was not
                                              run on this release, and gave 0.998 lowest
                                              on an earlier state
Line reads of a seek across g  at most the    Met, 20 at g = 20,000 against 24
IDs, top level                 bound          (top_lane1_target_seek_cost)
Read bandwidth, streaming      at least 0.70  0.882, 8,192 lines in 2,321 cycles
                                              (top_default_target_stream)
============================== ============== =============================================

The CI run above, on an earlier state, gave 0.997 for balance over 267,344
cycles and 0.879 for the streaming target in 2,330 cycles. The tuple-form
balance run takes longer than the time that the regular suite gives a
test, so it stays in the targets list, outside CI.

The top-level tests found the faults below in this release. Each was fixed,
and the test named beside it passes.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Fault
     - Test and checker
   * - A context's registered kill followed the query it held before. A
       split recipient that took its item while that query's kill was high
       was stopped at once, so its chunk never finished and the query ran
       until the watchdog.
     - top_lane1_line_carry, top_*_list_order, top_default_limit,
       a_killed_own_query
   * - A split was taken from a context whose leaf was with the merge
       engine, or whose merge had returned but whose positions were not yet
       written back. The split was cut from the positions of before the
       merge, so work was handed over twice and the donor later read past
       its list, ending with a false LIST_ORDER.
     - top_default_target_stream, top_default_split_hub,
       top_default_merge, a_no_split_donor, a_split_merge_returned
   * - The seek or merge choice counted the driver's remainder from a block
       it had passed, so the remainder wrapped and every atom merged, and a
       seek cost about g/16 line reads.
     - top_lane1_target_seek_cost, a_seek_cost
   * - The first version of the streaming test paired every even ID with
       every fourth ID, whose upper half lies above the first list, so no
       join could read 8,192 lines. Both lists of a key now span one range.
     - top_default_target_stream
   * - A donor cut at its leaf depth kept the results still to be emitted
       in its mask, which the split unit's summary counted as work and the
       SPLIT scan did not. While it waited for a window credit in ordered
       mode it wrote no frame, so its stale hint drew the split requests of
       its query, each refused for no work. A refused SPLIT now clears its
       donor's hint. On a copy without that clear, the split hint check
       found 37,200 of 37,223 such refusals repeated with no frame write in
       the 150,000 cycles of top_default_ordered_split_hint, the first about
       500 cycles after the query started. With the clear it saw 29 and
       none repeated.
     - top_default_ordered_split_hint, split hint check of
       tg_tb_split_step_probe
   * - A split refused after its SPLIT had pushed RES_SPLIT, because the
       query was killed before ``reg_ack``, replied with ``group_used`` set
       when the SPLIT had taken the reserved group slot. The dispatcher
       releases everything on a refusal, so nothing leaked, but the reply
       broke the reply rule of the Lane Datasheet. The split hint clear
       changed the timing of splits so that the write error test met it.
     - top_default_iface_write_error, a_rep_group
   * - The reset test reset the block after a random wait of 1,500 to 6,000
       cycles, by which both of its queries could already be done on a small
       build, so its check that traffic is running failed
       (top_lane2_reset_strict). The reset now comes once either query is
       done if that is sooner.
     - top_*_reset, top_*_reset_strict

The ordered tests (ordered, ordered_ring_full, limit_ordered, grouped,
grouped_hub, forms4, split_register, ordered_credit, ordered_hold, the
ordered limit_abort, split_storm, split_last_key and split_block) pass
against the reference model, with ordered tuples and groups checked exactly
and in order and every ordered query cut short checked as a prefix of the
order. The three from_x tests start the block from X in four states, and
they found frame fields that were read before they were written in the step
write-back and the split scan, which were mended.

The split hint check and top_default_ordered_split_hint (section 2) were
added after the runs above. The test passed in the simulator on this
release's RTL and failed with the check's error on a copy with the clear of
a refused donor's hint taken out. With the check on, every other top-level
test whose name holds split or ordered (54 tests, the grouped unordered ones
included) was run once in the simulator and passed, top_default_limit_ordered
among them over its whole run of about 1,090,000 cycles. The new test passed
in Verilator on the current tree, with the check on (above).

The seek rate is now measured over the sustained phase of section 6, and
neither of its lines is a known failure. The tests of merge stream errors,
held read data and stream bursts on port 3 were added after the runs above.
Each was run once in the simulator, on the seed of its line, on RTL before
this release, and the results are given below. The seek rates of this
release are those of the targets table above.

=============================== ====== ======================================================
Test                            Result Measured
=============================== ====== ======================================================
top_default_seek_rate           Pass   Phase cycles 942 to 32,006: 38,796 line reads in
                                       31,065 cycles, 1.249 per cycle, 82.7% of the run.
                                       Whole run 43,693 in 37,546 cycles, 1.164 per cycle
top_default_seek_rate_fixed     Pass   Phase 1.249 per cycle over 31,292 cycles, 84.3% of
                                       the run. Whole run 1.173 (targets list)
top_lane1_merge_error           Pass   Every case ends with its status and err_addr on the
                                       bad line, about 12,000 cycles before the listing
top_default_merge_error         Pass   As on lane1
top_lane1_read_hold             Pass   RVALID high with RREADY low for 157, 93, 99 and 103
                                       cycles on ports 0 to 3
top_default_read_hold           Pass   4,326, 4,218, 4,229 and 4,343 cycles on ports 0 to 3
top_lane1_stream_port3          Pass   One burst of two to seven lines on port 3 in the first
                                       round
=============================== ====== ======================================================

The reserve_drain tests of section 3 were first run on the RTL before the
reserve followed the contexts held (``6975ed8``), whose dispatcher kept an
idle context for each active slot that held no context only while it had no
live chunk and root work left. Each line was run once in the simulator on
its own seed, and all failed. In every round that failed, the ordered
listing wrote no line or a few lines after the drain and then none for
150,000 cycles, with Q_STATE at 2. Once the pair listing was aborted it
completed OK with the model's results. The pair listing ended ABORTED with
32 tuples in four lines in every round. The results are given below, with
cycles counted from the drain.

================================== ======== =============================================
Test                               Rounds   Measured
                                   missed
================================== ======== =============================================
top_pnr_reserve_drain_grouped      12 of 12 No line after the drain. Completed 9,747 to
                                            11,962 cycles after the abort (290 s)
top_pnr_reserve_drain_tuple        5 of 12  2 to 7 lines after the drain (rounds 2, 4,
                                            8, 10 and 11). The other rounds completed
                                            22,587 to 35,788 cycles after the drain
                                            (217 s)
top_lane1_reserve_drain_grouped    11 of 12 No line after the drain. Round 3 completed
                                            16,656 cycles after the drain (221 s)
top_lane1_reserve_drain_tuple      10 of 12 0 to 6 lines after the drain. Rounds 1 and
                                            11 completed 37,222 and 36,944 cycles after
                                            the drain (204 s)
top_default_reserve_drain_grouped  4 of 4   One line after the drain. Completed 4,863
                                            to 5,866 cycles after the abort. Stopped
                                            by the wall-clock limit of 600 s in round 4
top_default_reserve_drain_tuple    4 of 4   7 to 10 lines after the drain. Completed
                                            9,171 to 10,578 cycles after the abort.
                                            Stopped by the wall-clock limit of 600 s
                                            in round 4
================================== ======== =============================================

The two default lines ran on that RTL with the testbench of ``73f78f2``, and
each missed every round it reached before the runner's wall-clock limit
stopped it. The two pnr lines also built and ran in Verilator with ``make
test-verilator``, and each stopped at the error of its first round. If a
round of top_pnr_reserve_drain_tuple fails as often as in this run, the line
passes with the fault present in fewer than one run in a hundred. On the RTL
of ``7f797fa``, with the reserve held by context, all six lines passed in
the simulator: top_pnr_reserve_drain_grouped in 90 s,
top_pnr_reserve_drain_tuple in 96 s, top_lane1_reserve_drain_grouped in
73 s, top_lane1_reserve_drain_tuple in 81 s,
top_default_reserve_drain_grouped in 218 s and
top_default_reserve_drain_tuple in 201 s.

The lines below were then run in Verilator on ``d1c9f29``, whose RTL and
testbench are those of the CI run of ``7de1bdc``, with the split gate on
waiting contexts (section 19). Before these runs, the split gate had run
in Verilator only in the ``make coverage`` runs of that CI run and in
disp_seed1 (section 19.3). They were run with ``make test-verilator`` and a
``TEST_SELECT`` file of one name a run, at most two simulations at a time,
on the shared machine at a load average of 1 to 3 on 8 cores. The lane1
model was built first in 181 s and the default model in 395 s under the
synthesis lock, each with three compile jobs and ``VERILATOR_BUILD_ONLY=1``,
so no time below includes a build. Every run was allowed to run up to its
end, and each took within 2 s of its wall time in processor time. All 15
passed, with the wall times and figures below.

================================= ======= ====== ===== ==========================================
Test                              Build   Result Wall  Seen
================================= ======= ====== ===== ==========================================
top_default_ordered_fair          default Pass   196 s Ratios 0.76, 0.98 and 0.59
top_lane1_ordered_fair            lane1   Pass   193 s Ratios 0.53, 0.58 and 0.65
top_lane1_ordered_splits          lane1   Pass   191 s 1,670 splits of the 4-cycle listing,
                                                       1,652 before its last root item, and
                                                       at most 2 root items past the finish
                                                       notices at a ROOT_AHEAD of 1
top_lane1_ordered_held_kill       lane1   Pass   13 s  2 root items out and 27 splits
                                                       accepted at the kill after a split
top_lane1_reserve_drain_grouped   lane1   Pass   153 s 12 of 12 rounds, each completed 15,085
                                                       to 19,033 cycles after the drain
top_lane1_reserve_drain_tuple     lane1   Pass   172 s 12 of 12 rounds, 33,886 to 38,146
                                                       cycles after the drain
top_default_reserve_drain_grouped default Pass   350 s 12 of 12 rounds, 12,581 to 15,622
                                                       cycles after the drain
top_default_reserve_drain_tuple   default Pass   463 s 12 of 12 rounds, 28,451 to 31,912
                                                       cycles after the drain
top_default_packed_grouped_s6     default Pass   257 s
top_default_mixed_grouped_s6      default Pass   223 s
top_default_packed_split          default Pass   127 s Root key 0 kept 8 of 8 lanes busy
top_default_mixed_split           default Pass   137 s Root key 0 kept 8 of 8 lanes busy
top_default_packed_limit_ordered  default Pass   54 s
top_default_mixed_limit_ordered   default Pass   56 s
top_default_packed_triangle_s10   default Pass   103 s
================================= ======= ====== ===== ==========================================

The ratios of ordered_fair are those of the 4-walk count, the sorted
triangle listing and the 4-clique listing, each in cycles beside the
held-back ordered dense listing over its cycles beside the unordered one,
against the limit of 1.25. On the same seeds the simulator gives 0.88,
0.79 and 0.57 on the default build and 0.52, 0.53 and 0.64 on lane1
(section 19.3). The two simulators draw other random streams for the host
and memory models and another random start state, which move these
ratios, and the default build's sorted triangle listing came within 0.27
of the limit. On the RTL
before the split gate the default line failed in Verilator with its
4-clique listing at 1.44 (above). The split counts of ordered_splits
follow the split gate, so they are not comparable with those of section
14.6, which were measured before it. No run showed a testbench form that
Verilator runs differently or a difference in results between the two
simulators, so no testbench file was changed and no line was added to
``dv/verilator.skip``.

11 Mutants
==========

The rows of ``dv/mutants/mutants.tsv`` are deliberate test bugs, one RTL line
each, and none of them is ever applied to the product. ``dv/mutants/run.sh``
applies a row to its own copy of the tree and runs the row's one test there.
``make mutants`` runs every row, several at a time, and starts no further
row once a row is neither killed, waived nor proved equal. It then runs the
five planted window faults of sections 13.3 and 14.4 from their own table in
the same way. CI runs the same target, and ``make mutants-ci`` is another
name for it. Each run stops at its 50th error, and a wall-clock time-out is no kill and
fails the target. Before its test runs, each copy's lane1 build must parse
and elaborate in the simulator, or the row is reported as not building,
because a test that fails to compile would otherwise count as a kill. The checker bugs of section 2.2 use the same script, and so
do the deliberate test bugs of directed lane and top-level cases in
``dv/mutants/test_bugs.tsv`` (``MUTANT_TABLE=dv/mutants/test_bugs.tsv
dv/mutants/run.sh``), which are not counted among the drawn rows. ``make
mutants`` runs every test bug after the drawn rows through ``make test-bugs``,
and a test bug that is not killed fails the target, because none of them can
be waived. When ``MUTANTS`` names rows, only the test bugs named by
``TEST_BUGS`` run. The test bugs are listed below with the case that must
fail on each.

=== ============================================================== ======================
ID  Planted bug                                                    Test
=== ============================================================== ======================
T01 The head of a BLOCK hand-over with LABEL pending hands over no lane_split_block_label
    label-pending candidate
T02 A work item's intake pick is not held back by a take of a      lane_split_take_pick
    split within the lane
T03 A SPLIT of a killed donor counts as accepted although its      lane_split_kill_pick
    RES_SPLIT is dropped
T04 The merge stream engine drops the error flag of a streamed     top_lane1_merge_error
    line
T05 The merge stream engine does not check that the keys within a  top_lane1_merge_error
    streamed line strictly increase
T06 RREADY of every read port is held high, so a full landing      top_lane1_read_hold
    buffer loses fills
T07 The stream burst placement never chooses read port 3           top_lane1_stream_port3
T08 A killed SPLIT drops its RES_SPLIT but keeps its result queue  lane_split_kill_pick
    entry
=== ============================================================== ======================

T04 to T07 were each run alone with ``dv/mutants/run.sh`` on this release's
RTL, and all four were killed. Under T04 the SLVERR and DECERR cases of
merge_error end with status OK and no error address. Under T05 the swapped
keys within line 6 of the first list are merged on, so that case ends with
status OK and 343 tuple mismatches against the reference model. T06 is first
caught by ``a_miss_answered`` of the memory unit checker, because a fill beat
pushed into a full landing buffer is lost and its miss is never answered.
Under T07 the stream_ports test places no burst of two to seven lines on port
3 in eight rounds (burst counts 4, 11, 4 and 0 on ports 0 to 3).

T08 was run alone with ``make test-bugs TEST_BUGS=T08`` and was killed. Each
killed SPLIT in the slot then keeps one of the four queue entries, so the
lane stops sending results, the closing 4-clique count of
lane_split_kill_pick ends at the watchdog and the placed kinds fall short
of 10. The release's earlier form of the case, which swept the kill over 60
delays, passed under T08, because it met the pick in one run and never
checked the lane afterwards.

The mutant table holds 21 rows in control logic and 21 in other logic. They
were drawn by ``dv/mutants/draw.sh`` with seeds 1 to 8. The draw of seed 4 (2
rows) added M37 and M38, and M38 left when the read port's stream placement
was rebuilt and its line was gone, so the draw of seed 5 (1 row) added M39.
M25 left when the lane's local pick moved into its own module and its line was
gone, and the draw of seed 6 (1 row) added M40. A row leaves the table only
when it does not build or its line is gone.

The draw of seed 8 (12 rows) added M42 to M53, 6 in control logic and 6 in
other logic, on the lines of packed lists. ``MUTANT_FILES`` kept the decode
pipeline (``tg_unpack*.sv``), the join, the decode requests per context, the
lane error unit, ``tg_seek`` and ``tg_isect``, and ``MUTANT_BASE=a8d410a`` kept
the lines added or changed since the tree before packed lists. The step
files, ``tg_ctx``, ``tg_lane_split`` and ``tg_split_scan`` were left out of the
draw because their lines were still being changed. The command line is given
in the table's header.

Because other branches move lines, a row whose line number no longer holds
its old text is searched for within 150 lines of that number
(``MUTANT_WINDOW``). It is applied only where the old text is found exactly
once in that window, and otherwise it is reported as a gone line, which fails
the run. A row is never applied at another copy of its text elsewhere in the
file.

The rows and their state are listed below, with each line as it stands in
this release. On this release ``make mutants`` ran the whole table and the
two window faults, 32 rows in all, before M42 to M53 were drawn. M04 and M34
were waived, M10, M37 and M39 were proved equal by ``make mutants-equiv``, and
every other row was killed. The test bugs T01 to T07 were killed in the same
run, and T08, added after it, was killed alone. M42 to M53 were then run on
their own with ``make mutants MUTANTS=...`` two at a time. M48 survived its
test and was proved equal, and the other eleven were killed. The full ``make
mutants`` and the CI command have not run with them. M40
survives the lane testbench's split tests, whose memory model serves any
address, and is caught at the top level, where the line that the recipient
of a SURV hand-over then reads lies outside every laid-out region.

=== ======= ================================ ============================ ==========================
ID  Kind    Line                             Test                         State
=== ======= ================================ ============================ ==========================
M01 control rtl/cmd/tg_cmd.sv:442            cmd_1                        Killed
M03 control rtl/regs/tg_regs.sv:129          regs_map_1                   Killed
M04 control rtl/mem/tg_mem.sv:199            mem_seed1                    Waived
M05 control rtl/regs/tg_regs.sv:338          regs_map_1                   Killed
M06 control rtl/out/tg_out_pack.sv:256       out_seed1                    Killed (a_flush_once)
M07 control rtl/cmd/tg_cmd_plan.sv:374       cmd_1                        Killed
M09 control rtl/mem/tg_mem.sv:183            mem_seed1                    Killed
M10 control rtl/cache/tg_cache_mshr.sv:148   cache_lane8_1                Proved equal
M11 control rtl/mem/tg_mem.sv:155            mem_seed1                    Killed
M12 control rtl/out/tg_out_write.sv:243      out_seed1                    Killed
M13 control rtl/lane/tg_step_wb.sv:692       top_lane1_mem_error          Killed
M14 control rtl/mem/tg_mem.sv:187            mem_seed1                    Killed
M15 control rtl/out/tg_out_status.sv:53      out_seed1                    Killed
M17 data    rtl/common/tg_ram_1r1w.sv:122    common_ram_1r1w_128x64       Killed
M18 data    rtl/regs/tg_regs.sv:165          regs_map_1                   Killed
M19 data    rtl/lane/tg_step_wb.sv:557       top_lane1_triangle_s6        Killed
M21 data    rtl/lane/tg_step_wb.sv:246       top_lane1_triangle_s6        Killed
M23 data    rtl/out/tg_out_write.sv:114      out_seed1                    Killed
M26 data    rtl/lane/tg_step_wb.sv:157       top_lane1_triangle_s6        Killed
M27 data    rtl/mem/tg_mem_alloc.sv:164      mem_seed1                    Killed
M28 data    rtl/lane/tg_ctx_res.sv:237       top_lane1_triangle_s6        Killed
M29 data    rtl/mem/tg_mem_alloc.sv:74       mem_seed1                    Killed
M30 data    rtl/regs/tg_regs.sv:281          regs_map_1                   Killed
M31 data    rtl/cache/tg_cache.sv:487        cache_lane8_1                Killed
M32 control rtl/lane/tg_step_wb.sv:348       top_block4_line_carry        Killed
M34 data    rtl/common/tg_ram_1r1w.sv:121    common_ram_1r1w_128x64       Waived
M37 control rtl/cache/tg_cache_mshr.sv:408   cache_lane8_1                Proved equal
M39 data    rtl/mem/tg_mem.sv:409            mem_seed1                    Proved equal
M40 data    rtl/lane/tg_step_hand.sv:387     top_lane1_split_storm_s6     Killed (read region check)
M41 data    rtl/lane/tg_step_hand.sv:231     lane_split                   Killed
M42 control rtl/lane/tg_unpack_pick.sv:129   unpack_block16               Killed
M43 control rtl/lane/tg_seek.sv:223          seek_packed_block16          Killed
M44 control rtl/lane/tg_seek.sv:97           seek_packed_block4           Killed
M45 control rtl/lane/tg_ctx_decode.sv:93     top_lane1_packed_corner      Killed (a_key_rises)
M46 control rtl/lane/tg_err_lane.sv:121      top_lane1_packed_triangle_s6 Killed
M47 control rtl/lane/tg_unpack_join.sv:46    top_lane1_packed_corner      Killed (cycle watchdog)
M48 data    rtl/lane/tg_unpack_head.sv:55    unpack_block16               Proved equal
M49 data    rtl/lane/tg_seek.sv:67           seek_packed_top_block16      Killed
M50 data    rtl/lane/tg_err_lane.sv:120      top_lane1_packed_errors      Killed
M51 data    rtl/lane/tg_err_lane.sv:144      top_lane1_mixed_triangle_s6  Killed
M52 data    rtl/lane/tg_unpack_sum.sv:113    unpack_block16               Killed
M53 data    rtl/lane/tg_unpack_keys.sv:57    unpack_block16               Killed
=== ======= ================================ ============================ ==========================

M35 left when the command unit's plan fetch was rewritten as next-state
logic and its line was gone, and the draw of seed 7 (1 row) added M41.
Checker bug C04 follows the completion producer step into the record
sequence's next-state logic, where it still adds two (line 148), and
``tg_cmd_chk`` still catches it.

M32 needs a list that an intersection reads across a line whose next line
starts lower than the last key of the line before. Only the carried last key
sees that disorder, and the line_carry test builds it (section 3). The row
names the block4 build's test, because on the lane1 build the merge stream
engine takes two-atom leaves and does not carry the flag.

M06 leaves the flush flag of the finished query set and clears those of the
other queries. A query whose flush step has run but whose done answer still
waits for write responses then runs its flush step a second time. Its packer
is empty by then, so no result differs, and its record only comes later. The
output unit checker now allows one flush step per flush request
(``a_flush_once``), and the output unit testbench flushes all four queries at
once under slow write responses. out_seed1 kills the row.

Of the packed rows, the decode pipeline testbench kills M42, M52 and M53 on
its fixed example lines, before its random lines. M45 is first caught by the
lane checker's assertion that a bound key rises (``a_key_rises``). Under M47
the queries of the corner test are still running at its cycle watchdog of
800,000 cycles. M46 and M51 end the triangle queries of their tests with
status LIST_ORDER, and under M50 the query of packed_errors that must end with
LIST_ORDER ends with OK and 34 tuples.

M49 lies in the three-operand adder of the seek step's first stage, which
plain and packed searches share. It drops the top bit of the first operand's
upper half, which only positions in the upper half of the 40-bit position
space set. seek_packed_block16 passes under it, and the plain searches at the
top of the position space in seek_packed_top_block16 kill it
(seek_top_block16 kills it too).

The two waivers are M04 and M34, the most that the sign-off allows. M04
sets the stream candidate flag in reset.
The flag is rewritten in the first cycle after reset, while every read port
still refuses requests, so no burst is placed from it, but the port arbiter
flips its stream-first turn once on it. Later bursts can therefore take
another port or tag than in the design, so the row is not equivalent cycle by
cycle, and the interface datasheet fixes no port or tag for a read, so no test
can tell. M34 adds a generate column past the word, whose bits no output
reads. It was argued equivalent and not proved.

Four rows are proved equal to the design by ``make mutants-equiv`` and carry
``proved:`` in their last column, so that ``make mutants`` reports them as
proved and not as waived. ``make mutants`` runs these proofs after the full
table, so CI repeats them.

* M10 sets the MSHR bypass flag in reset. The flag is rewritten in the
  first cycle after reset, while the bank's S2 stage is still empty, so no
  miss can use it. The equivalence checker proved the row equal after reset
  on an earlier state of the bank. Rerun on the retimed bank (tg_cache_bank
  of the default build, in its reset mode from one reset cycle, with the
  macros as black boxes) it ended without an answer, because its search for
  a relation between the registers ran out of its budget, so that proof no
  longer stands. The row is now proved in the MSHR proof harness, in the
  same way as M37 below. Registers with a reset may differ between the
  copies in the first cycle after reset, and all state must agree from the
  second cycle on.
* M37 turns the OR of the replay and miss register flags in the MSHR busy
  output into an AND. Both flags imply an entry in use, which busy already
  includes, but only when fills arrive for requested entries, which the bank's
  ports do not guarantee on their own. The row is therefore proved in the
  MSHR proof harness of section 11, which holds the bank's S2 stage and the
  memory side. ``formal/mutant_copy.sh`` writes the row as a renamed copy of
  the module, the harness runs both from one state on the same inputs, and
  ``formal/mshr_mutant.sby`` proves every output equal by k-induction at
  depth 2. On a copy whose freed entries keep their waiter count, tried once
  as a check of the method, the same proof did not pass and ended
  undecided.
* M39 sets the stream open's cancel flag in reset. The flag is read only
  while a held open is valid, and the held open is clear after every reset
  cycle. An earlier run of the equivalence checker on the whole unit did not
  conclude, so ``formal/mem_mutant.ys`` proves the row with the equivalence
  induction of Yosys. The unit and the renamed mutant copy each sit in the
  same flat-port wrapper (``formal/tg_mem_mutant_formal.sv``, one lane), and
  the read ports, the allocator, the command reads, the streams and the skid
  buffers are kept as black boxes that both copies share, because they are
  the same modules on inputs that the proof shows equal. Every register and
  net of the unit's own logic is matched by name, except the mutated flag,
  and all 19,839 matched bits are proved equal by induction over three
  cycles. The induction starts from any three cycles in which the copies
  agree, and they agree from the first cycle because they start from the
  same state, the flag drives nothing but the held open's next state, and
  the held open is clear in the cycle after a reset cycle. In ``make
  mutants-equiv`` the proof took 121 s, after 81 s for M10 and 96 s for
  M37. The same script run against M11, a row of the same file that its
  test kills, left exactly the three names of the mutated ready signal
  unproven and failed.
* M48 runs the loop of the decode pipeline's header stage one pass past the
  last block. That pass writes an index past the end of the block length
  register, which the language ignores, so unpack_block16 passes under it.
  The equivalence checker gave no answer on the stage alone, because the
  stage has no reset input and the checker's mutant script compares from a
  reset cycle. ``formal/unpack_head_mutant.ys`` therefore reads the stage and
  the renamed mutant copy with the default build's defines, matches every
  register and output by name and proves all 1,292 matched bits equal, in
  under a second. On a copy whose two block loops stop one block early, tried
  once as a check of the method, the same script left 55 signals of the block
  ends unproven and failed.

The planted window faults W1 and W2 are kept in
``dv/mutants/window_bugs.tsv``, apart from the drawn table, because they were
chosen by hand to show that a credit outside the horizon is caught. They do
not count among the drawn rows and carry no waiver. ``make mutants
MUTANTS=W1`` runs one of them alone. Their state is listed below.

=== ================================ ========= ===================================
ID  Line                             Test      State
=== ================================ ========= ===================================
W1  rtl/out/tg_out_grant.sv:188      out_seed1 Killed in simulation
                                               (``a_grant_admitted``) and by
                                               out_order:commit at step 7
W2  rtl/out/tg_out_order.sv:499      out_seed1 Killed in simulation
                                               (``a_horizon_count``,
                                               ``a_horizon_insert``) and by
                                               out_order:commit at step 8
=== ================================ ========= ===================================

Both rows were run through ``dv/mutants/run.sh`` on a copy of the output
unit's tree with the lane side of the window request channel added, because
the runner first checks that the whole lane1 build still builds. The copy was
made for that run and is not kept.

No row of the drawn table lies in the order list, the window, the grant
logic or the intake of the output unit. M28 is the only row in the lane's
context files (``rtl/lane/tg_ctx_res.sv``). Its line moved to line 235 with
the lane's window requests and kept its text, and on the same copy it was
found there and killed by top_lane1_triangle_s6. No row was drawn for the
window credits.

12 Formal proofs
=================

``make formal`` runs the SymbiYosys proofs of ``formal/``, several at a time,
and each proof must end PASS. A proof that fails, ends undecided, errors or
runs past its time-out fails the target. The time-outs are set in the sby
files: 1,200 s for the FIFO, skid and dispatcher proofs, 1,500 s for the
MSHR proofs and the MSHR mutant harness, 1,800 s for the read port, page and
output intake proofs, and 3,600 s for the ordered commit proof and its cover. Every proof
starts from arbitrary register values, holds reset low in its first cycle and
lets reset rise and fall freely after that. Each harness fixes what the unit's
neighbours guarantee (the environment) with assumptions, and small build
parameters keep the state small. Yosys takes only immediate assertions here,
so the proof copies are immediate assertions in the harnesses, and the same
properties run as concurrent assertions in the unit checkers in every test.

The standard data-independence arguments are used. One tracked word, entry,
waiter, tag, identifier or lane is picked freely by the solver at the start
of the run (a register without reset that holds its value), and every other
one is left free. A property of the tracked one therefore holds for all.
The MSHR lines are drawn from 32 values, more than the table and its stages
hold at once, because the table only compares lines for equality.

The proofs are listed below. Depth is the induction depth of a k-induction,
or the number of cycles of a bounded check or a cover search. PDR
(property-directed reachability) proofs are unbounded and have no depth. A
cover task passes when its event is reached, which shows that the
assumptions of its harness leave the tracked traffic possible.

====================== ================================================= ============= ======= ============================
Proof                  Properties                                        Kind          Depth   Checker in simulation
====================== ================================================= ============= ======= ============================
fifo:flops_d4,         tg_fifo on flops (4, 5 and 1 words of 8 bits):    PDR           \-      tg_fifo_chk a_in_order,
fifo:flops_d5,         a tracked word leaves after exactly the words                           a_no_overflow,
fifo:flops_d1          ahead of it, with its data, so none is lost,                            a_no_underflow,
                       repeated or passed; no overflow or underflow;                           a_count_steps, a_drains,
                       count exact; output within 3 cycles; output held                        a_clear_empties,
                       until taken; quiet in reset; empty with room                            tg_handshake_chk
                       after a clear                                                           a_valid_held, a_data_stable
fifo:ram_d64           The same on the RAM form (64 words of 65 bits on  k-induction   4       as above
                       two register file macro models)
fifo:skid              The same on tg_skid (8 bits, two words)           PDR           \-      as above, bound to tg_skid
mshr:table             MSHR table of one bank (16 entries, 4 waiters,    k-induction   2       tg_cache_bank_chk
                       2 lanes, 4 contexts): at most one pending entry                         a_one_pending_per_line,
                       per line; a fill always finds its entry pending,                        a_fill_pending
                       so none is lost; waiter counts in bounds; a
                       registered replay pick names one FILLED entry
                       while no replay runs
mshr:waiters           A tracked lane tag is answered by exactly one     k-induction   2       a_wait_once,
                       replay, only while it waits, with its line; a                           a_answer_once
                       miss is never both taken and retried (the table
                       properties assumed as proved)
mshr:waiters_cover     The tracked waiter is answered behind another     cover         12      \-
                       waiter of its entry
mem:port               One read port (64 tags, 8-beat bursts): a tag is  k-induction   3       tg_mem_chk a_id_unique,
                       allocated once at a time; an ARID is never                              a_r_last, a_fill_once,
                       outstanding twice; every beat of a burst leaves                         a_miss_answered
                       once, in order, with its own destination, beat
                       index and last flag; the last beat ends a counted
                       burst of its own query; the landing buffer never
                       overflows; the free tag count is exact
mem:port_cover         The last beat of a tracked burst of two or more   cover         10      \-
                       beats leaves the port
mem:page               Every stream burst offered ends in the 4 KiB      k-induction   2       tg_mem_chk a_ar_page
                       page of its first line
disp:pool              Split identifier pool (32 identifiers, 2 rows):   PDR           \-      tg_disp_chk
                       an identifier is in the pool, the spare or out,                         a_id_one_owner,
                       never two of these; the refill takes only a free                        a_id_freed_once,
                       one; a group slot is handed out once                                    a_id_released_once,
                                                                                               a_group_free_used
disp:split             Split request records (2 lanes): one open request k-induction   4       a_req_single,
                       per lane; the request sent is the one issued;                           a_issue_idle,
                       every request ends handed over or with exactly                          a_waiting_donor
                       one release, which carries its own fields; no
                       donor for a query whose ``waiting`` input was
                       high in the cycle before
out:intake             Output intake (2 lanes, 4-ID blocks): the entries bounded       13      tg_out_chk a_credit_bound,
                       of a lane and query reach the packer in order,                          a_credit_return
                       each once, with their fields; reserved slots in
                       bounds
out:intake_cover       The tracked entry reaches the packer behind       cover         13      \-
                       another of its queue
out_order:commit       Order list, horizon, window requests and reorder  bounded       16      tg_out_order_chk
                       window (1 lane, 4 contexts, 64-word window), one                        a_head_progress,
                       tracked query, entry and word index, with kills,                        a_horizon_head,
                       query ends and restarts: a new head is the next                         a_horizon_empty,
                       chunk of a reference list built from the                                a_horizon_start,
                       registrations; the admitted nodes are the head                          a_horizon_count,
                       and the nodes after it in the list as applied,                          a_horizon_insert,
                       with no gap, counted exactly and bounded; a node                        a_horizon_bound,
                       inserted behind an admitted donor is admitted;                          a_horizon_run,
                       a start clears the horizon; a grant goes only to                        a_grant_admitted,
                       a held request of an admitted node that was not                         a_head_refused,
                       the head when picked; every answer belongs to a                         a_words_counted,
                       held request, and a request of a gone query is                          a_free_unique,
                       answered within LANES x QUERIES + 4 cycles; the                         a_pop_head,
                       share and total reservations hold; a word index                         a_pop_order,
                       is in use, prepared, fresh or free, exactly one                         a_walk_done,
                       of these; held words equal their tags; an entry                         a_insert_room,
                       leaves only from its query's head chunk, never                          a_root_run;
                       ahead of an older entry of its chunk and never                          tg_out_chk a_share,
                       twice; a killed query is released only once it                          a_share_total,
                       holds no word                                                           a_request_answered
out_order:commit_cover A window credit is granted, an insert is admitted cover         20      \-
                       behind a nonempty horizon, an entry of the
                       tracked query leaves the drain, the query is
                       killed after that, and it restarts and loads a
                       head after a removal
tally:lines            Output line counter in 16-bit limbs (32 bits,     k-induction   1       a_value, a_low_top
                       step of one): equal to a plain counter in every
                       cycle, with clears and reset, and its carry
                       flags true to the limbs
tally:tuples           The same at 64 bits with steps of 0 to 31         k-induction   1       as above
====================== ================================================= ============= ======= ============================

The environment of each harness is given below. Where it is a promise of a
neighbouring unit, that promise is checked in simulation by the property
named.

* FIFO and skid: none. Clear, reset and both handshake sides are free.
* MSHR table: the harness repeats the bank's S1 to S2 stage, its compare
  vector and its same-line bypass, and a fill enters S1 only for an entry
  whose miss was sent and not yet filled, with that entry's line
  (``a_fill_pending`` of the bank checker). A lane tag enters S1 only while it
  waits nowhere (``a_wait_once``).
* Read port: read data comes only for an outstanding burst, with RLAST on its
  last beat (the testbench memory model and ``a_r_last``). The port takes a
  request only while ready.
* Pool: the dispatcher takes the spare only while it is valid, and only the
  holder of an identifier returns it (``a_id_freed_once``,
  ``a_id_released_once``).
* Split records: a request is issued only for a query whose donor is ready,
  to that donor, as the dispatcher's hand-out does (``a_issue_idle``), and a
  lane replies only to a request it holds (``a_rep_expected``).
* Order list and window: the slots behave as the slot controls present
  them. A kill takes effect a cycle after it is raised and holds until the
  next start, and a slot that becomes active again starts its next query
  with the next epoch. A slot ends only while it is quiet for the window (no
  word held, no kill walk and no request open), as the command unit's drain
  and flush steps ensure. Roots of a live query are appended in identifier
  order and not while the root run is stalled. A registration of a live
  query comes with a fresh split chunk and a donor in the list, and a finish
  only for the head after its window entries have drained. A lane holds one
  request per query, from a context with no other request out, for a chunk
  in the list (``a_request_single``). A window store of the current epoch
  comes only against an unused grant of its lane and query and for a chunk
  in the list. Window stores of an earlier epoch are free. The drain is
  popped in the cycle after its grant, as by the intake arbiter.
* Intake: every query runs in tuple form with a fixed epoch, so no entry is
  dropped, a lane holds an entry until it is taken and keeps within its
  result credits (``a_credit_bound``), and the packer frees only charged
  slots. Only the tracked lane, picked freely, sends entries of the tracked
  query, and the other lane sends those of the other queries.

Six of the proofs were also run once against a copy of their unit with a
planted fault, and none of those runs passed. The faults were a flop FIFO
read pointer that does not wrap at five words, a RAM-form FIFO that reads
past its buffer room, a pool refill while the spare is held, a split record
that leaves its release state without a grant, a port tag allocated without
clearing its free bit, and the MSHR same-line bypass replaced by the plain
compare. The RAM-form run ended undecided, and the others with a
counterexample. The copies were made by hand for that check and are not
kept. The skid, waiter, page and intake proofs were not checked this way. The tuples
proof of the limb counter was run against a copy whose low limb carried out
without its registered flag, and it ended with a counterexample.

The ordered commit proof found a fault in the order list once kills and
restarts were added. A removal still pending when the next query started in
its slot was taken by the sequencer in the start cycle with the new epoch, so
it was live and made a split node left in the node table by the old query the
new query's first head (at step 11, failing the commit order). An ordered
query in that state would have waited for a chunk that never finishes. No
test had reached it, because a slot's end and reload take hundreds of cycles
and a removal is taken within a few dozen. The sequencer now never picks a
removal of a slot in its start cycle, and the start clears it. The proof runs
without any assumption on removals at a start and passed at depth 13 in 135 s
(``formal/prove.sh out_order:commit``); without the mend it fails at step 11.

``make formal FORMAL_JOBS=4`` passed all 17 proofs in 8 minutes on the
shared machine, whose load average stood between 25 and 30 on its 8 cores,
before the window credits were built. The longest were mem:port (301 s),
the earlier out_order:commit (300 s) and out:intake (284 s). The
out:intake, out_order:commit and out_order:commit_cover tasks were run again
on the window credit RTL, at most three at a time, and out:intake_cover and
the other 13 proofs were not. The bounded proofs and their covers are
given below.

====================== ======= ======= ==================================
Proof                  Depth   Time    Reached
====================== ======= ======= ==================================
out:intake             13      78 s    \-
out:intake_cover       13      24 s    step 9 (earlier run)
out_order:commit       16      914 s   \-
out_order:commit_cover 20      367 s   insert at step 8, grant at step
                                       10, restart and head at step 12,
                                       drained entry and a kill after
                                       it at step 16
====================== ======= ======= ==================================

The bound of ``a_horizon_bound`` was then changed so that the excess over
HORIZON_CHUNKS falls at each head move (Microarchitecture, section 10.3),
and out_order:commit passed again at depth 16 in 617 s. The cover task was
not run again then. On this release ``make formal`` passed all 17 proofs,
with out_order:commit bounded at depth 16 in 571 to 617 s.

The following were not proved. The intake proof is bounded at 13 cycles with
two lanes and no drops, because its induction needs invariants of the RAM
places that were not written, and with two lanes each solver step past the
eleventh takes over a minute here (the one-lane proof reached 16). The read
port beats are proved per port and the routing of beats between ports and
units in tg_mem is not. The dispatcher proofs cover the pool and the split
records and not the hand-out logic of tg_disp around them. No liveness
beyond the FIFO drain bound is proved, so a waiter that waits forever on a
replay engine that is never given a turn is not caught. The ordered commit
proof is bounded at 16 cycles. A k-induction of it at depth 4 was tried in
three rounds. The first failed its step on the held word counts, the second,
with the word index conservation, the free FIFO and prefetch words and the
grant counts written as invariants, on an answer with no held request, and
the third, with each held request placed in one stage of the grant logic,
on a drained entry of the wrong query. That last step needs the contents of
the entry RAM, the link RAM and the chunk tables for every word in use,
which the word tags do not hold, so the proof stays bounded. The window is
64 words, because the package derives WINDOW_WORDS from CTX_TOTAL and has no
override for a proof, so the kill walk of 64 steps lies beyond the depth. The
end of a kill walk is therefore reached only for a query that held no word
at its kill, and ``a_walk_done`` is checked only up to the depth. The first entry taken from
the drain needs a grant, a store and a head change, and comes at step 15
(its cover task), so the drain properties see only the first entries. The
48-cycle bound on the head's return (``a_head_progress``) and the end of a
query with its grants spent (``a_grants_spent``, a lane promise) run in
simulation only. The answer bound of a gone query's request is counted
from the later of the kill and the request's arrival, so it adds the two
registers that a request passes on entry to the LANES x QUERIES + 2 cycles
of the Microarchitecture, section 10.4. The intake side of head progress
(an entry of the head chunk taken within the output datasheet's bound) is
checked by ``tg_out_chk`` in simulation and is not in this harness.

The planted window faults W1 and W2 (section 13.3) each make the proof fail,
W1 at step 7 on ``a_grant_admitted`` and W2 at step 8 on
``a_horizon_insert`` and ``a_horizon_bound``. Of three planted faults in the
order list and window, tried on an earlier harness without kills, two made
that proof fail, at steps 8 and 12.

13 Window credits in chunk order
================================

The horizon, the window request channel and the larger window of
Microarchitecture, sections 10.3 and 10.4, are covered by the tests,
properties and planted faults below. The test of the goal is
top_default_ordered_dense (section 3.2), and the unit cases run inside every
``out_*`` test.

13.1 Tests
----------

The tests are listed below. Expected values come from the reference model,
and the horizon that the unit testbench checks comes from its own chunk list.

====================== ========================================================================
Test                   Sequence and checks
====================== ========================================================================
top_default\_      The 4-cycle listing of rmat_s6 alone, first unordered and then
ordered_dense          ordered, on the default build, each on a cold cache. Tuples checked
                       exactly in the ordered run. It fails when the ordered run takes more
                       than twice the cycles of the unordered one. For each run it reports
                       the tuple count, the cycles from doorbell to completion record and
                       the CYCLES counter, and then their ratio. E, the chunk count, the
                       entries per chunk and the window occupancy are not reported
dv/out horizon         Lane models that send window requests for random chunks of a random
                       order with splits inside and beyond the horizon. Every grant names an
                       admitted chunk of the model's list, every refusal a chunk outside it
                       or of a query that is gone, every request is answered once,
                       a refused chunk is granted after its admission, and a query's
                       reservation stays within WIN_SHARE while another ordered query streams.
                       The first root chunk of a query, and a root chunk appended after the
                       list has run empty, must be admitted as the head
dv/out window_kill     A query killed with its share full, followed at once by a new ordered
                       query in the slot. The slot stays busy until the kill walk has passed
                       every word, the new query sees no admitted node of the old one, and
                       the other query's window entries keep draining. The kill lands while
                       the query's drain presents a word, and no word index may enter the
                       free FIFO twice
dv/out drain_rate      An ordered query whose next head holds WIN_SHARE stored entries. The
                       drain must give one entry per cycle while the packer has room, and
                       lose at most one cycle when another query's head load falls in the
                       middle of it
dv/out head_load       Window entries of the next head stored in every cycle from the finish
                       of its predecessor to four cycles after its load, with the node empty
                       and with words held. Every entry drains once, in order, before the
                       chunk's live entries
dv/out head_request    A request held for room whose chunk becomes the head while the window
                       is full. It must be refused within LANES x QUERIES + 2 cycles, and the
                       head must finish
lane_smoke refusal     The lane testbench's output model refuses a request and broadcasts the
                       chunk's admission while the refusal is in flight, one cycle ahead of
                       the refusal at its outputs in one case, then admits it after. The
                       context must ask again and send, and no grant may reach another
                       context
lane_split request_out Donor picks while one waiting context of each query has a request
                       held, with heads moving under them. No context with a request out is
                       a donor, and the output model counts no unused grant at the end of
                       each query
====================== ========================================================================

13.2 Properties
---------------

The ordered commit proof (``out_order:commit``) takes the horizon and the
window request channel. It was meant to run with WINDOW_WORDS set to 8, so
that a kill walk ends inside the depth, but the package derives the size
from CTX_TOTAL with no override, so the proof runs the 64 words of the
four-context build (section 12). The new properties are listed below. Each
is also an assertion of ``tg_out_order_chk`` or ``tg_out_chk`` in
simulation, and every one but ``a_grants_spent`` is in the proof.
``a_share`` replaces ``a_half_window``, and ``a_walk_done`` replaces
``a_gone_released``, because a killed query's words now return over the
walk rather than at once.

====================== ========================================================================
Property               Meaning
====================== ========================================================================
a_grant_admitted       A grant is answered only to a held request whose chunk node is admitted
                       in the cycle of the decision
a_horizon_run          The admitted nodes of a query are the head and the nodes that follow it
                       in the reference list, without a gap
a_horizon_insert       A node inserted behind an admitted donor, or behind the head, is
                       admitted from the cycle after its insert
a_horizon_bound        The count behind the head is at most HORIZON_CHUNKS plus the excess of
                       Microarchitecture, section 10.3, and it equals the admitted nodes
                       other than the head
a_horizon_start        A query holds no admitted node in the cycle after its start
a_horizon_head         The head of a query is admitted while ``head_valid`` is set, and a query
                       without a head has a count of zero
a_head_refused         A request whose chunk is the head in its pick cycle is refused
a_grants_spent         At the normal end of a query, no unused grant of it is counted
a_request_answered     Every held request is answered exactly once, and a request of a killed or
                       ended query within LANES x QUERIES + 2 cycles of the kill or end
a_share                Each query's reservation is at most WIN_SHARE and the total at most
                       WINDOW_WORDS, counting words of a kill walk
a_walk_done            A releasing query holds no word once the walk has passed every word
                       since its kill, and its slot is not quiet before
a_free_unique          A word index is never both in the free FIFO or fresh range and in use
====================== ========================================================================

13.3 Planted faults
-------------------

Two faults are planted in copies of the output unit, as in section 12, to
show that the properties and the unit test catch a credit outside the
allowed set. They are not rows of the drawn mutant table. They are listed
below with the property and the test that must fail.

=== ============================================================ ================== =================
ID  Fault                                                        Property           Test
=== ============================================================ ================== =================
W1  The grant decision ignores the admitted flag, so a window    a_grant_admitted   dv/out horizon
    credit is granted to a chunk outside the horizon
W2  An insert behind an admitted donor leaves the new node       a_horizon_insert   dv/out horizon
    unadmitted, so the split's chunk is left out of its place
=== ============================================================ ================== =================

14 Ordered hand-out near the head
=================================

The hand-out bound of Microarchitecture, section 9.4, keeps the root chunks
of an ordered tuple or grouped query within ROOT_AHEAD of its first root
chunk not yet committed, answers the requests of a held-back query with
splits of it, and passes a request that the query cannot serve to the next
query. A count query with the ordered flag is never held back. The tests
below cover it at the top level. Expected tuples and counts come from the
reference model, and every ordered listing is checked exactly in order.

The hand-out bound, the donor classes and the pass flag of the
Microarchitecture, section 9.4, are covered by the dispatcher's unit tests,
the lane and dispatcher checkers, the top-level ordered tests and the
planted faults below. The test of the goal is top_default_ordered_dense
(section 13.1).

14.1 Checks
-----------

The testbench takes the root items and the split replies of each slot at
the dispatcher's work and split interfaces. A root item carries its key
range, so a query's last root item is the one whose range ends at the root
bound. A split counts when its reply is accepted.

The bound itself is not checked by the testbench. tg_out raises the count of
committed root chunks when a root head's finish leaves the window intake,
and its finish notice reaches the dispatcher some cycles later, or much later
behind a full ring, so no count taken at the ports or the finish channel is
exact. The dispatcher's checker asserts the bound against that count in
every run (Dispatcher and Output Datasheet, section 3). The testbench
prints, for each query of the ordered_splits test, how many root chunks ran
ahead of the finish notices, beside ROOT_AHEAD as the Microarchitecture,
section 3, derives it or as the test line's ``TG_ROOT_AHEAD`` sets it.

14.2 Lines
----------

The lines of the change are listed below. The ctx4 build derives
ROOT_AHEAD = 1, so its ordered lines are the runs at the smallest bound. The
``_ahead1`` lines of lane1 set ``TG_ROOT_AHEAD`` to 1 with 32 contexts,
whatever the derivation gives.

================= ====================================================================
Test              Lines
================= ====================================================================
ordered_splits    top_lane1_ordered_splits, top_ctx4_ordered_splits,
                  top_default_ordered_splits, top_lane1_ahead1_ordered_splits
ordered_count     top_lane1_ordered_count, top_ctx4_ordered_count,
                  top_default_ordered_count, top_lane1_ahead1_ordered_count
ordered_fair      top_lane1_ordered_fair, top_default_ordered_fair
ordered_held_kill top_lane1_ordered_held_kill, top_ctx4_ordered_held_kill,
                  top_default_ordered_held_kill
Existing tests    top_lane1_ahead1_ordered, top_lane1_ahead1_window_kill,
                  top_default_ordered_credit, top_lane1_split_last_key_ordered,
                  top_ctx4_split_block_ordered, top_lane1_split_register,
                  top_ctx4_grouped_single, top_default_grouped_single
================= ====================================================================

14.3 Unit tests and checkers
----------------------------

The dispatcher testbench models the output unit's ``root_base`` itself: a
root chunk of an ordered query commits once it and every lower root chunk
have sent their finish notices, which is never later than the output unit
commits it. Its lane models advertise a random class for the ordered
query, and each lane that runs a context of it shows a waiting bit at
random. The phases are listed below. They run in the seven dv/disp tests of
the whole sequence, every line but the disp_stale_split lines (section 17).

======================== ======================================================================
Phase                    Sequence and checks
======================== ======================================================================
ordered bound            An ordered query of 2 x CTX_TOTAL one-key chunks beside an unordered
                         query, with splits, refusals and late replies, and a waiting bit in 20%
                         of the cycles of each lane that runs it. Every root item lies
                         below the committed count plus ROOT_AHEAD, every split request of the
                         ordered query before its range is used up finds the query at the bound
                         a few cycles before, the range is covered once, and on builds of more
                         than eight contexts the query splits while held back
ordered gate             An ordered query held back by the bound, whose every lane that runs
                         it shows it waiting for 3,000 cycles (section 19)
ordered without donors   An ordered query whose lanes advertise no work and run each chunk for
                         one to six cycles. The bound must follow the commits alone, so the
                         query drains within the cycle limit
ordered pass             An ordered query held back whose every split is refused, beside an
                         unordered query of short chunks, with waiting bits as in the ordered
                         bound phase. The unordered query must take at
                         least CTX_TOTAL / 2 root items in 3,000 cycles
======================== ======================================================================

The checker assertions of the bound (``a_root_bound``, ``a_base_handed``,
``a_base_rises``, ``a_donor_near``, ``a_near_ordered``, ``a_pass_split`` in
tg_disp_chk, and ``a_donor_near``, ``a_near_ordered``,
``a_advertise_ordered`` in tg_lane_window_chk) are active in every dv/disp,
lane and top-level test.

14.4 Planted faults
-------------------

Three faults are planted in copies of the tree, as in section 13.3, to show
that the checks catch a hand-out beyond the bound and a split taken outside
the horizon while a chunk inside has work. They are rows W3 to W5 of
``dv/mutants/window_bugs.tsv`` and not rows of the drawn table.

=== ============================================================ ================== =================
ID  Fault                                                        Property           Test
=== ============================================================ ================== =================
W3  The hand-out ignores the bound, so root chunks of an ordered a_root_bound       disp_seed1
    query run ahead of the commits
W4  The dispatcher's donor choice drops the class, so the split  a_donor_near       disp_seed1
    goes to a lane whose best donor is further from the head     (tg_disp_chk)
W5  The lane's donor pick drops the class, so a context outside  a_donor_near       top_lane1_ordered
    the horizon is the donor while the head or an admitted       (tg_lane_window
    chunk has work                                               _chk)
=== ============================================================ ================== =================

The three rows were run with ``make mutants MUTANTS="W3 W4 W5"`` and each
was killed in simulation. W3 failed ``a_root_bound`` and the testbench's own
bound check, W4 failed ``a_donor_near`` of tg_disp_chk, and W5 failed first
the lane checker's rule that every split candidate is held out of the line
pick and then ``a_donor_near`` of tg_lane_window_chk.
14.5 Results on release 1.0
---------------------------

The lines were run with ``make test`` on the RTL of release 1.0, which has
no hand-out bound, to show that the tests compile and that the new checks
catch its behaviour. The results are listed below with their wall times, at
most two simulations at a time. top_default_ordered_dense was not run again
on that RTL.

================================ ====== ====== =============================================
Line                             Result Time   Seen
================================ ====== ====== =============================================
top_lane1_ordered_splits         Fail   93 s   64 root chunks, 221 splits of the 4-cycle
                                               listing, none before its last root chunk
top_ctx4_ordered_splits          Fail   96 s   16 root chunks, 27 splits, none before the
                                               last root chunk
top_default_ordered_splits       Fail   192 s  64 root chunks, 922 splits, none before the
                                               last root chunk
top_lane1_ahead1_ordered_splits  Fail   117 s  No split while root chunks were held
top_lane1_ordered_count          Pass   97 s
top_ctx4_ordered_count           Pass   153 s
top_default_ordered_count        Pass   181 s
top_lane1_ahead1_ordered_count   Pass   77 s
top_lane1_ordered_fair           Pass   72 s   Ratios 1.19, 0.97 and 1.19
top_default_ordered_fair         Fail   152 s  Ratios 5.35, 6.60 and 5.63
top_lane1_ordered_held_kill      Fail   37 s   No round finds a split or a split request
                                               while root chunks remain
top_ctx4_ordered_held_kill       Fail   112 s  Two of three rounds, before the root item
                                               round waited for a split
top_default_ordered_held_kill    Fail   26 s   Every root chunk out at once, two rounds
                                               fail, run as the ctx4 line
top_lane1_ahead1_ordered         Pass   31 s
top_lane1_ahead1_window_kill     Pass   18 s
top_default_ordered_credit       Pass   178 s
top_lane1_split_last_key_ordered Pass   11 s
top_ctx4_split_block_ordered     Pass   44 s
top_lane1_split_register         Pass   18 s
top_ctx4_grouped_single          Pass   15 s
top_default_grouped_single       Pass   24 s
================================ ====== ====== =============================================

The lines that fail on that RTL carry the ``known`` prefix in the tests
list, with top_lane1_ordered_splits, top_ctx4_ordered_splits,
top_default_ordered_splits, top_lane1_ahead1_ordered_splits,
top_default_ordered_fair and the three ordered_held_kill lines among them.
The ctx4 build derives ROOT_AHEAD = 1, so no build file list of its own is
needed for the runs at the smallest bound. top_lane1_ordered_count also
passed in Verilator (``make test-verilator``), in 521 s with the build of
the model, on the final testbench.

14.6 Results with the hand-out bound
------------------------------------

The same lines, the ordered lines of ctx4 and lane1 and the dense ratio test
were run with ``make test`` on the RTL of the hand-out bound. The results of
the new tests are listed below. The split counts are those of the 4-cycle
listing, and of all its splits those accepted before its last root chunk was
handed out.

================================ ====== ====== =============================================
Line                             Result Time   Seen
================================ ====== ====== =============================================
top_lane1_ordered_splits         Pass   112 s  4,838 splits, 4,823 before the last root chunk
top_ctx4_ordered_splits          Pass   140 s  209 splits, 194 before the last root chunk
top_default_ordered_splits       Pass   88 s   8,098 splits, 8,067 before the last root chunk
top_lane1_ahead1_ordered_splits  Pass   155 s  4,428 splits, 4,413 before the last root chunk
top_lane1_ahead1_ordered_count   Pass   82 s
top_ctx4_ordered_count           Pass   347 s
top_default_ordered_count        Pass   221 s
top_lane1_ordered_fair           Pass   28 s   Ratios 0.60, 0.55 and 0.65
top_default_ordered_fair         Pass   66 s   Ratios 0.95, 1.23 and 1.19, and 1.17, 1.17
                                               and 1.04 before the last testbench change
top_default_ordered_dense        Fail   385 s  51,353 cycles unordered, 448,843 ordered,
                                               8.74 times, goal at most 2.0. On the
                                               merged tree 52,163 and 441,068, 8.46
                                               times
================================ ====== ====== =============================================

A change of the testbench moves the random streams of the host and the
memory, so the ratios of ordered_fair move with it. The sorted triangle
listing of the default run came within 0.02 of the goal.

The three ordered_held_kill lines passed (lane1 24 s, ctx4 25 s, default 30
s). In the round after a split the default run had 5 root chunks out and 286
splits accepted at the kill, lane1 2 and 63, ctx4 2 and 4. The ordered lines
of lane1 and ctx4 that were run all passed: on lane1 ordered, ordered_ring_full,
ordered_hold, window_hold, window_kill, limit_ordered, limit_abort_ordered,
split_storm_ordered_s6 and the ``_ahead1`` lines, and on ctx4 ordered,
ordered_ring_full, ordered_hold, ordered_credit, window_hold, window_kill,
limit_ordered, limit_abort_ordered, split_storm_ordered_s6 and grouped_s6.
So did ordered_credit, grouped_s6, hand_storm_ordered_s6,
split_last_key_ordered and split_register on lane1, hand_storm_ordered_s6,
split_last_key_ordered, split_block_ordered and grouped_single on ctx4, and
ordered, ordered_ring_full, ordered_credit, window_kill, limit_ordered,
limit_abort_ordered and grouped_s6 on default.

15 Reserve of every slot without a context
==========================================

The dispatcher keeps one idle context for each query slot that holds no
context, whatever the slot's state (Dispatcher and Output Datasheet, section
1.3). Under the rule before it, a slot that was active, held no context and
had no root work left kept no idle context. Such a slot is one whose search
has ended while its last line waits for ring space. A query stalled on its
ring could then take every context, and a query rung into such a slot after
it was freed never got one. A query alone in the block now holds at most
CTX_TOTAL - 3 contexts, which on ctx4 is one, so there it is never split.

15.1 Tests
----------

reserve_free_slot (section 3) runs the case on pnr and ctx4, with the held
slot drained and, in the ``_abort`` lines, aborted. The tests that held
three slots in their flush on ctx4 so that the query under test could take
all four contexts keep those slots, which now keep their reserve, and check
there that the query is never split. The checks that changed on ctx4 are
listed below. The split checks of these tests run unchanged on their lane1
and default lines.

================= ============================================ ==========================================
Test              Check on ctx4 before                         Check on ctx4 now
================= ============================================ ==========================================
hand_storm        The first two shapes split within the lane   No split request of any query and no
                                                               split item
hand_kill         Two splits within the lane before each       Six rounds, each aborted 500 to 4,000
                  kill, and every kill phase met               cycles after the storm takes its slot,
                                                               with no split
window_hold       None on splits                               No split
window_kill       None on splits                               No split
ordered_splits    A split of each query, and one before its    No split
                  last root chunk
ordered_count     None on splits                               No split of a count run alone or beside
                                                               the held slots
ordered_held_kill Kills after a split, after a root chunk      Kills after 100 lines, within 20 cycles
                  that followed a split, and with a split      of a root chunk after the first, and
                  request open                                 with no context held more than 50 cycles
                                                               after the last root chunk, with no split
================= ============================================ ==========================================

A split counts from the take of its request at a lane's split interface
(``tg_split_if``), so a refused split and one still open at a kill count as
well.

15.2 Results before the new reserve
-----------------------------------

The new and changed lines were run with ``make test`` on the RTL before the
change (``f326958``), whose dispatcher left such a slot without an idle
context, at most two simulations at a time. Every one failed, as listed
below. Every query beside the held slots on ctx4 was split, which takes more
than one context.

================================ ====== ====== ==========================================
Line                             Result Time   Seen
================================ ====== ====== ==========================================
top_pnr_reserve_free_slot        Fail   42 s   The dense listing took 16 of 16 contexts,
                                               and the triangle listing did not complete
                                               in 400,000 cycles
top_ctx4_reserve_free_slot       Fail   38 s   The same with 4 of 4 contexts
top_pnr_reserve_free_slot_abort  Fail   41 s   As top_pnr_reserve_free_slot
top_ctx4_reserve_free_slot_abort Fail   36 s   As top_ctx4_reserve_free_slot
top_ctx4_hand_storm_s6           Fail   19 s   Every query split (11 to 70 requests)
top_ctx4_hand_storm_ordered_s6   Fail   23 s   Every query split (11 to 103 requests)
top_ctx4_hand_kill_s8            Fail   14 s   Every round and the listing after them
                                               split
top_ctx4_window_hold             Fail   30 s   Every query split
top_ctx4_window_kill             Fail   24 s   Every query beside the held slots split
top_ctx4_ordered_splits          Fail   80 s   Both queries split
top_ctx4_ordered_held_kill       Fail   53 s   Every round split, and the round with
                                               no context found no moment before the
                                               last root chunk
top_ctx4_ordered_count           Fail   219 s  The counts beside the held slots split
================================ ====== ====== ==========================================

15.3 Results with the new reserve
---------------------------------

The same lines were run with ``make test`` on a merge of the tests with the
lane and dispatcher change of the rule (``3031059`` to ``0ddfed6``), at most
two simulations at a time, and all passed, as listed below. The triangle
listing in the freed slot took 41,422 to 43,899 cycles, so its budget of
400,000 cycles is about nine times its run.

================================ ====== ====== ==========================================
Line                             Result Time   Seen
================================ ====== ====== ==========================================
top_pnr_reserve_free_slot        Pass   46 s   The dense listing took 13 of 16 contexts,
                                               and the triangle listing completed in
                                               43,671 cycles
top_ctx4_reserve_free_slot       Pass   44 s   1 of 4 contexts, 41,422 cycles
top_pnr_reserve_free_slot_abort  Pass   46 s   13 of 16 contexts, 43,899 cycles, the
                                               held query ABORTED with 16 pairs
top_ctx4_reserve_free_slot_abort Pass   46 s   1 of 4 contexts, 41,860 cycles
top_ctx4_hand_storm_s6           Pass   43 s   No split
top_ctx4_hand_storm_ordered_s6   Pass   51 s   No split
top_ctx4_hand_kill_s8            Pass   29 s   No split
top_ctx4_window_hold             Pass   59 s   No split
top_ctx4_window_kill             Pass   39 s   No split
top_ctx4_ordered_splits          Pass   124 s  No split
top_ctx4_ordered_held_kill       Pass   63 s   Every round found its moment, the one
                                               with no context after the first root
                                               chunk
top_ctx4_ordered_count           Pass   509 s  The closed 4-walk count took about
                                               1,000,000 cycles of its budget of
                                               1,600,000, alone and beside the held
                                               slots
================================ ====== ====== ==========================================

The lane1 and default lines of the changed tests passed on the same merge:
top_lane1_hand_storm_s6 (21 s), top_lane1_hand_storm_ordered_s6 (33 s),
top_lane1_hand_kill_s8 (19 s), top_lane1_window_hold (37 s),
top_default_window_hold (91 s), top_lane1_window_kill (19 s),
top_default_window_kill (75 s), top_lane1_ordered_splits (82 s),
top_default_ordered_splits (235 s), top_lane1_ordered_count (62 s),
top_lane1_ordered_held_kill (22 s), top_default_ordered_held_kill (53 s) and
top_lane1_group_kill_s8 (27 s), whose held slots now keep their reserve. The
ordered 4-cycle listing was split 4,568 times on lane1 (4,553 before its last
root chunk) and 8,098 times on default (8,067). The other lines of these
tests (top_default_ordered_count, top_default_group_kill_s8 and the
``_ahead1`` lines) were not run.
The new lines were not run in Verilator. The testbench with them passed
Verilator's lint (``--lint-only``) on the ctx4 build.

16 Hand-over records under reused chunk identifiers
===================================================

The dispatcher takes split chunk identifiers lowest first from a pool of
CTX_TOTAL per query, and an identifier returns to the pool at its chunk's
finish notice or at a refusal (dispatcher datasheet, section 1.5), so one
identifier serves many splits of a query. The hand-over monitor kept its
records keyed by query slot and identifier, and a take of an identifier
already in use overwrote the earlier record. It now keeps one record for
every request taken (section 2), and a kill no longer meets a record whose
finish notice has arrived.

16.1 Results
------------

The hand-over lines were run with ``make test`` on the tree before the
change (``20c0c57``) and with it, at most two simulations at a time, and
every line passed both times. The reply counts of every line and the kill
lines of top_lane1_hand_kill_s8 (aims, delays, the times of every split met
and its phase) are the same in both runs, so the two runs took the same
course. The table below gives for each line the split requests taken, which
the monitor now keeps, and the records that the keying by identifier held,
one for each identifier used.

================================== ======== ======= ======================
Line                               Requests Records Kill phases, before
                                   taken    before  and now
================================== ======== ======= ======================
top_lane1_hand_kill_s8             31       25      4, 2, 10 and 4, 2, 10
top_lane1_hand_storm_s6            535      95
top_lane1_hand_storm_ordered_s6    1,671    199
top_default_hand_mixed_hub         9,830    717
top_default_hand_mixed_ordered_hub 6,323    730
top_ctx4_hand_storm_s6             0        0
top_ctx4_hand_storm_ordered_s6     0        0
top_ctx4_hand_kill_s8              0        0
================================== ======== ======= ======================

The kill phases are counted before ``reg_ack``, between ``reg_ack`` and the
CUT's write-back, and after it. The keying by identifier lost most records
of the storms but no phase count of hand_kill. The six records that it lost
there, one a round, were refused requests whose identifier a later request
took, and no kill met them. A request still unanswered at a kill holds its
identifier, so the keying by identifier could lose a met record only through
the 64 cycles allowed after the CUT, for a chunk that had finished before
the kill and whose identifier a later request took. The monitor no longer
counts such a chunk as met. No split chunk of hand_kill finished before its
kill, and no finish notice of a killed query's open chunks was seen after
it, so every identifier reused there had returned at a refusal. The
undercount of kill phases described for the earlier monitor therefore did
not occur in any run seen.

A copy of hand_kill that printed every record (not committed) was also run
on lane1 with seeds 805 and 1811 on rmat_s8 and 1812 on rmat_s6, and on
lane2 with seed 1813 on rmat_s8. It found 6, 6, 7 and 17 records under a
reused identifier, all refused and none met by a kill, and the same phase
counts under both keyings (4, 2, 10, then 4, 2, 10, then 4, 2, 8, then 8, 4,
15). In the same copy, every accepted split of top_lane1_hand_storm_s6 and
top_default_hand_mixed_hub took exactly one finish notice, except in the
limited listing of hand_mixed, where 287 of 537 did before the query ended
on its LIMIT. The rule that a kill does not meet a finished chunk is reached
by no run.

Every line on lane1, ctx4 and default that reads the monitor's records or
counts (the hand-over lines and group_kill, window_hold, window_kill,
ordered_splits, ordered_count, ordered_held_kill and reserve_free_slot) was
then run with ``make test`` on ``5a06c0c``, at most two simulations at a
time. All passed, as listed below.

================================== ====== ======
Line                               Result Time
================================== ====== ======
top_lane1_hand_kill_s8             Pass   31 s
top_lane1_hand_storm_s6            Pass   32 s
top_lane1_hand_storm_ordered_s6    Pass   39 s
top_ctx4_hand_storm_s6             Pass   43 s
top_ctx4_hand_storm_ordered_s6     Pass   68 s
top_ctx4_hand_kill_s8              Pass   36 s
top_default_hand_mixed_hub         Pass   160 s
top_default_hand_mixed_ordered_hub Pass   432 s
top_lane1_group_kill_s8            Pass   30 s
top_default_group_kill_s8          Pass   71 s
top_lane1_window_hold              Pass   47 s
top_ctx4_window_hold               Pass   99 s
top_default_window_hold            Pass   125 s
top_lane1_window_kill              Pass   40 s
top_ctx4_window_kill               Pass   32 s
top_default_window_kill            Pass   122 s
top_lane1_ahead1_window_kill       Pass   52 s
top_lane1_ordered_held_kill        Pass   21 s
top_ctx4_ordered_held_kill         Pass   64 s
top_default_ordered_held_kill      Pass   39 s
top_ctx4_reserve_free_slot         Pass   23 s
top_ctx4_reserve_free_slot_abort   Pass   33 s
top_lane1_ordered_splits           Pass   125 s
top_ctx4_ordered_splits            Pass   159 s
top_default_ordered_splits         Pass   339 s
top_lane1_ahead1_ordered_splits    Pass   86 s
top_lane1_ordered_count            Pass   77 s
top_ctx4_ordered_count             Pass   360 s
top_default_ordered_count          Pass   195 s
top_lane1_ahead1_ordered_count     Pass   56 s
================================== ====== ======

The pnr lines of reserve_free_slot were not run, and no line was run in
Verilator. Verilator read the changed package alone with ``--lint-only``
without an error, and a lint of the whole testbench on lane1 was stopped
unfinished after 20 minutes.

17 Reserve allowance and root cursor
====================================

The dispatcher checker's a_reserve_covered lets the free contexts fall
short of the reserve by a slot whose root item was handed out in the last
cycle or whose split target is still reserved while it holds no context
(Dispatcher and Output Datasheet, section 1.3, Design Review, row 100). The
second allowance decides the check only for a split asked on an
advertisement that is still high after the slot's last context ended,
because that split takes the context kept for the slot itself as its
target. A split asked while the slot still held a context needs no
allowance, because the donor's context turns free in the cycle in which the
slot enters the reserve. The root cursor forms each chunk end by flipping
the bits of the key from its step up, which adds the step only while its
mask holds exactly the bits below a one-hot step (Dispatcher and Output
Datasheet, section 1.1).

17.1 Tests
----------

The lane model of the dispatcher testbench can send its advertisement
(``splittable``, ``work_left`` and ``donor_class``) a set number of cycles
late, as the lane datasheet, section 12, allows for a stale hint. The model
leaves a context out of the advertisement once it has one unit of work
left, so a lag of two or three cycles keeps the advertisement high one or
two cycles after the lane's ``holding`` flag falls. With a lag of zero or
one no split is asked for a slot without a context. The directed case runs
alone under ``+STALE_SPLIT`` on the parameters listed below.

===================== ========================== ====
Test                  Parameters                 Seed
===================== ========================== ====
disp_stale_split      8 lanes of 32 contexts     8
disp_stale_split_pnr  2 lanes of 8 contexts      9
disp_stale_split_ctx4 1 lane of 4 contexts       10
===================== ========================== ====

Query 0, whose contexts never end, first takes every context it may,
CTX_TOTAL - 3. Eight rounds then each start query 1 on one key with its
finish notice held back, at a lag of two and three cycles in turn. Each
round must see a split request of query 1 appear while it holds no context,
every split of it refused by the donor, query 1 drained with its range
covered once its finish notice is let through, and query 0 never above
CTX_TOTAL - 3 contexts. Every reservation and request record must be
released at the end. The split stays in the donor's lane in these runs,
because the context that has just ended there is a free one, and its
refusal returns the reservation through the release stage, as the refusal
of a split to another lane does.

17.2 Properties
---------------

The property and the cover point below are in tg_disp_chk, bound in every
dispatcher and top-level test.

================ ======================================================================
Name             Meaning
================ ======================================================================
a_cursor_mask    While a root cursor runs, its step is one-hot and its mask holds
                 exactly the bits below it. The cursor writes both only in its log
                 cycle, before its first chunk end, so the values checked are those
                 that every chunk end used
c_reserve_target The free contexts cover the reserve of a_reserve_covered only through
                 its allowance for a reserved split target
================ ======================================================================

a_cursor_mask has no cover point, because its antecedent holds whenever a
cursor hands out root chunks, as for the other invariants of the checker.
The unit instance of c_reserve_target is hit by disp_stale_split, which
``dv/coverage.list`` now holds. Its top-level instance is listed in
``dv/coverage.known`` as a known miss, because no top-level test is known to
reach it.

17.3 Runs
---------

The runs below were made with ``make test`` and, where named,
``make test-verilator``, at most two simulations at a time, on the checker
and testbench of ``e4f431a``, and on scratch copies of them for the planted
faults and the probes, none of which is part of the product. The runs of
the row "Top level with the new checks" and the Verilator runs of the
dispatcher tests were made before the checker's comments were last
reworded.

=================================== ====================================================
Run                                 Seen
=================================== ====================================================
dv/disp/tests.list, all 10 lines    Pass. Each round of the three new lines asked one
                                    split with no context, which was refused, in 2,214
                                    cycles (default), 1,242 (pnr) and 1,298 (ctx4).
                                    disp_seed1 took 83,131 cycles, as before the change
Allowance taken out                 The three new lines fail on a_reserve_covered (2
                                    free contexts for 3 slots in the reserve) in 128,
                                    150 and 144 cycles, the seven other lines pass
Allowance probe, dispatcher tests   The allowance is taken in 697 to 1,629 cycles of
                                    each of the seven other lines but disp_ctx4, where
                                    it is never taken, and decides the check in none.
                                    In the three new lines it decides it in every cycle
                                    that it is taken
Lag of zero and one cycle           No split asked for a slot without a context, so
                                    the default and ctx4 lines fail on their own check
Verilator, two dispatcher lines     Pass on disp_stale_split and disp_seed1.
                                    c_reserve_target hit in 74 cycles of
                                    disp_stale_split and none of disp_seed1
Cursor mask one bit too wide        With the mask one bit wider than the bits below
                                    its step, a_cursor_mask is the first error of
                                    disp_seed1, disp_ctx4 and top_lane1_triangle_s8.
                                    The top-level scoreboard passed, and a_item_range
                                    failed too, on root items with an empty range
Top level with the new checks       Pass: top_lane1_triangle_s8 (14 s),
                                    top_lane1_multi4 (19 s), top_lane1_cycle4_s8
                                    (71 s), top_default_forms4 (188 s) and
                                    top_default_balance (224 s)
c_reserve_target probe, top level   Not hit in top_lane1_ring_starve,
                                    top_pnr_ring_starve, top_lane1_hand_storm_s6,
                                    top_lane1_hand_kill_s8, top_lane2_split_register,
                                    top_ctx4_reserve_free_slot,
                                    top_pnr_reserve_free_slot and
                                    top_pnr_reserve_drain_tuple, all passing. In
                                    top_pnr_ring_starve and top_lane1_hand_storm_s6 the
                                    allowance was never taken
Allowance probe, top-level errors   Taken in 8 cycles of top_lane1_list_order and 6 of
                                    top_default_list_order, where the slots had lost
                                    their contexts with a split target still
                                    reserved, and never in top_lane1_mem_error or
                                    top_lane1_split_block_error. No split was asked
                                    for a slot in the reserve, and the allowance
                                    decided none
Verilator, top_lane1_regs           Pass. The top-level instance is named
                                    tb.dut.u_disp.u_chk.c_reserve_target, as
                                    ``dv/coverage.known`` gives it, and was not hit
=================================== ====================================================

The planted cursor fault has no row in ``dv/mutants/checker_bugs.tsv``, which
keeps one bug for each checker (section 2.2), C13 for tg_disp_chk, and ``make
checker-bugs`` was not run. ``make coverage`` was not run with the new cover
point or the added run, so the figures of section 9.2 do not hold them.
tg_lane takes a context's run state into its advertisement through two
registers and into ``holding`` through one. A context stopped by a list,
bounds or memory error at write-back is still running in the cycle before, so
its query can stay advertised for a cycle after its flag falls, as in these
tests, but no run has shown a top-level test reach the allowance on that path.

18 Gallop pair addresses
========================

A LIST_ORDER record gives the line that showed the fault, and a gallop pair
whose compare fails gives its later line, adjacent or not (Interface
Datasheet, sections 4.6 and 4.11). Line A's own check is that of block
probe_a (lane datasheet, section 11), which is the whole line with 16-ID
blocks and a quarter of it with 4-ID blocks. The reference model gives
these lines by the walk of section 1.3. Before that walk it gave the line
of the first key out of order, which for pair_far lies in line 6 and for
pair_first on 4-ID blocks in line 1.

The pair lines below were run with ``make test`` on the tree with the new
model and tests, at most two simulations at a time, and all passed. Every
query ended LIST_ORDER with err_addr equal to the model's line, and both
lines of its pair were requested within 8 cycles of each other.

=========================== ====== ====== ====================================
Line                        Result Time   err_addr
=========================== ====== ====== ====================================
model_packed                Pass   58 s   Every pair case at both block sizes
top_lane1_pair_far          Pass   6 s    Line 8
top_lane1_pair_far_packed   Pass   4 s    Line 8
top_lane1_pair_first        Pass   5 s    Line 1
top_block4_pair_far         Pass   5 s    Line 8
top_block4_pair_far_packed  Pass   5 s    Line 8
top_block4_pair_first       Pass   5 s    Line 2
top_default_pair_far        Pass   31 s   Line 8
top_default_pair_far_packed Pass   33 s   Line 8
top_default_pair_first      Pass   22 s   Line 1
top_pnr_pair_far            Pass   13 s   Line 8
top_pnr_pair_far_packed     Pass   16 s   Line 8
top_pnr_pair_first          Pass   15 s   Line 1
=========================== ====== ====== ====================================

The pair_dup and pair_dup_packed lines of the four builds, which now take
their check through the same task, passed in the same run, in 4 to 28 s. The
other tests whose queries end with LIST_ORDER passed with the new model:
top_lane1_list_order, top_default_list_order, top_lane1_line_carry,
top_block4_line_carry, top_lane1_merge_error, top_default_merge_error,
top_default_split_boundary_dup, and the packed_dup_seek, packed_dup_step
and packed_errors lines of lane1 and default, with
top_default_packed_errors_all.
With the walk turned off, so that the model gave its former line,
top_lane1_pair_far and top_block4_pair_first failed on every query, with
the record at lines 8 and 2 and the model at lines 6 and 1.
top_lane1_pair_far and top_block4_pair_first also passed in Verilator
(``make test-verilator``, 384 s and 382 s with their models built). The
other new lines have not run in Verilator, and no new line is in the
coverage list.

19 Split gate on waiting contexts
=================================

An ordered query takes no split request while one of its contexts waits in
WAIT for a window credit (Dispatcher and Output Datasheet, section 1.4).
Each lane loads a per-query ``waiting`` bit from its contexts' state
registers in the cycle in which it loads ``holding`` (lane datasheet,
section 10.2). The dispatcher registers the OR of the lanes' bits on entry,
and its donor choice register then shows no donor for the query. A context
that enters WAIT in cycle t stops the query's split requests from cycle
t+3, and root chunks are never held back by the rule.

19.1 Tests
----------

The lane models of the dispatcher testbench drive ``waiting`` for every
query. The bit is low for a query that is not ordered and in a lane that
runs no context of the query. For an ordered query it is high in 20% of the
cycles of each lane that runs the query, in the ordered bound and ordered
pass phases, and in every such cycle while the ordered gate phase holds it
(section 14.3). The testbench keeps the OR of the lanes' bits at the unit's
inputs for the last four cycles. A split request handed out two cycles
after a cycle in which a bit of its query was high fails the run. One
handed out in the cycle of such a bit or in the cycle after it, before the
gate closes, is counted and covered by c_split_before_gate.

The ordered gate phase runs an ordered query of 256 keys whose chunks take
100 to 400 units of work and whose lanes advertise it in 90% of the cycles,
alone. After 1,000 cycles without waiting bits it must have split while
held back, on builds of more than eight contexts. Every lane that runs it
then shows it waiting for 3,000 cycles. From the fourth of those cycles the
query must take no split request and at least one root chunk, and every
root chunk must lie inside the bound. Once the bits fall, it must split
again on those builds, drain and cover its range exactly once.

Processes added to the testbench move the random streams of its other
processes. In disp_ctx4 the first chunk of the stalled reserve phase then
ended and sent its finish notice before the phase held the notices back,
and the phase failed on its own precondition that query 1 still has live
chunks. The phase now holds query 1's finish notices from its start.

19.2 Properties
---------------

The properties and the cover point below are bound in every lane,
dispatcher and top-level test, except c_split_before_gate, which is in the
dispatcher testbench.

=================== ============ ==================================================
Name                Module       Meaning
=================== ============ ==================================================
a_waiting           tg_lane_chk  ``waiting[q]`` is high exactly when, in the cycle
                                 before, the state register of a context of q read
                                 WAIT, whatever its operation in flight
a_waiting_donor     tg_disp_chk  No donor is shown for a query whose registered
                                 ``waiting`` flag was set in the cycle before
a_waiting_split     tg_disp_chk  No split request of a query is handed out two
                                 cycles after a cycle in which any lane's
                                 ``waiting`` bit of it was high at the inputs
c_split_before_gate tb_disp      A split request of a query handed out in a cycle
                                 in which a lane's ``waiting`` bit of it is high
                                 or in the cycle after
=================== ============ ==================================================

a_waiting reads the state register alone, so a context taken as a split
donor as it enters WAIT counts in its one cycle there, and a merge block
that waits for its owner's credit does not. a_waiting_split is taken at the
inputs, so that a lane left out of the OR or a missing entry register fails
it, which a_waiting_donor, taken against the unit's own register, would not
catch (Design Review, row 111). The proof harness of the split records
(``disp:split``, section 12) also asserts that no donor is ready for a query
whose ``waiting`` input was high in the cycle before.

19.3 Runs
---------

The runs below were made with ``make test`` on the RTL, checkers and
testbench of this change, at most two simulations at a time, and the
planted faults on scratch edits of the RTL that were not kept. The wall
times include each test's build. The lane loaded ``waiting`` from the same
compares in another form of the same logic in the first runs of the
top-level lines (``c5d32b6``). The lane lines, both ordered_fair lines,
top_default_ordered_splits, top_default_ordered_held_kill,
top_pnr_reserve_drain_tuple and top_default_window_kill were run again on
the final form and passed with the same figures. ``make lint`` passed on
the six builds.

=================================== ====================================================
Run                                 Seen
=================================== ====================================================
dv/disp/tests.list, all 10 lines    Pass, 0 to 3 s each. With its lanes waiting, the
                                    ordered query took 37 root items and no split in
                                    3,000 cycles on disp_seed1, 10 to 44 on the other
                                    lines. disp_seed1 took 90,090 cycles. In the
                                    ordered bound phase of disp_seed1, 2,430 of the
                                    2,725 split requests left in the two cycles before
                                    the gate closed
One lane left out of the OR         disp_seed1 fails a_waiting_split and the
                                    testbench's check, and passes a_waiting_donor
Gate one cycle late                 disp_seed1 fails a_waiting_donor,
                                    a_waiting_split and the testbench's check
Gate removed                        The disp:split proof fails its new assertion.
                                    With the gate it passes by induction at depth 4
                                    in 1 s
Verilator, disp_seed1               Pass in 46 s with the model's build.
                                    c_split_before_gate hit 5,323 times
Lane lines                          Pass, each with ordered queries and splits:
                                    lane_smoke (39 s), lane_smoke_block4 (55 s),
                                    lane_smoke_ctx4 (22 s), lane_split (47 s),
                                    lane_split_block4 (52 s), lane_split_ctx4 (25 s),
                                    lane_split_within (35 s), lane_split_within_ctx4
                                    (32 s)
ordered_fair                        top_default_ordered_fair passes (94 s) with
                                    ratios 0.88, 0.79 and 0.57, and
                                    top_lane1_ordered_fair (67 s) with 0.52, 0.53 and
                                    0.64. On seeds 859 to 861 the default line passes
                                    (99 to 148 s) with at most 0.94, and on seed 858
                                    it fails (107 s), the sorted triangle listing at
                                    1.37
top_default_ordered_dense           Fail, as listed (167 s): 457,713 cycles ordered
                                    against 52,163 unordered, 8.77 times
Reserve lines                       Pass: reserve_drain grouped and tuple on pnr (41 s,
                                    49 s), lane1 (31 s, 43 s) and default (83 s,
                                    98 s), reserve_free_slot and its abort line on pnr
                                    (11 s, 10 s) and ctx4 (11 s, 9 s)
Ordered lines                       Pass: ordered on lane1, ctx4 and default (12, 15
                                    and 26 s), ordered_ring_full (13, 19 and 53 s),
                                    window_hold (19, 19 and 33 s), window_kill (16, 12
                                    and 29 s), ordered_splits (37, 45 and 91 s),
                                    ordered_count (44, 213 and 82 s),
                                    ordered_held_kill (7, 22 and 19 s), and
                                    ordered_credit on lane1, ctx4 and default (38, 86
                                    and 88 s). The pnr build has none of these lines
ahead1 lines                        Pass: ordered_splits (40 s), ordered_count (42 s),
                                    ordered (11 s) and window_kill (16 s)
=================================== ====================================================

``make coverage``, ``make formal`` in full, ``make mutants`` and ``make
checker-bugs`` were not run, and no top-level line ran in Verilator, so
the figures of section 9.2 do not hold the new cover point. Both
ordered_fair lines and the lane1 ordered and reserve lines ran in
Verilator later (section 10). The lane2 and
block4 builds ran no top-level line of this change.


20 Cost of the split gate
=========================

top_default_ordered_dense_s6d (section 3.2) measures the dense ordered
listing where neither the host nor the memory paces it. The cost of the
split gate (Microarchitecture, section 9.4) to the ordered run of both dense
lines was measured against the RTL before the gate (``b9330f5``), run with
the testbench, case file and reference counts of the present tree copied in,
so that both trees draw the same random streams. The files copied into a
checkout of ``b9330f5`` were ``dv/top/tb.sv``,
``dv/top/tg_tb_window_tests.svh``, ``dv/top/tests.list``,
``dv/tests/cases/rmat_s6d.txt`` and ``dv/tests/cases/ref_counts.txt``.
Seeds 841, 842, 837 and 838 ran as copies of the two lines with only the
seed changed, in a list file outside ``dv/top/tests.list``, with
``TEST_TIMEOUT=3600 make test TEST_LISTS=LIST`` on each tree, four
simulations at a time. Seed 837 with the gate ran twice and gave the same
cycles both times. Every run completed with OK and matched the model, with
55,996 tuples on rmat_s6 and 65,640 on rmat_s6d (8,205 cycles of four
distinct vertices, each listed eight times, which a separate count over the
case file also gives), and failed only on the goal of twice the unordered
cycles. The unordered runs took the same cycles on both trees. The cycles
from doorbell to completion record are given below, ordered with the ratio
to the unordered run, and the cost is the rise of the ordered cycles.

==== ======== ========= =============== =============== ======
Seed Case     Unordered Before the gate With the gate   Cost
==== ======== ========= =============== =============== ======
840  rmat_s6  52,163    441,068 (8.46)  457,713 (8.77)  +3.8%
841  rmat_s6  51,460    431,453 (8.38)  462,115 (8.98)  +7.1%
842  rmat_s6  52,343    348,381 (6.66)  469,832 (8.98)  +34.9%
836  rmat_s6d 62,934    574,033 (9.12)  676,922 (10.76) +17.9%
837  rmat_s6d 62,593    579,819 (9.26)  688,188 (10.99) +18.7%
838  rmat_s6d 62,838    643,349 (10.24) 659,925 (10.50) +2.6%
==== ======== ========= =============== =============== ======

With the gate the ordered runs stay within 2.6% of each other on rmat_s6
and 4.3% on rmat_s6d. Before it they spread by 27% and 12%, and the cost
moves with them. The runs of seeds 841, 842, 837 and 838 took 483 s to
664 s of wall time each, build included, with the load average near 13.

Both lines then ran in Verilator on ``7161b8f``, two at a time on an
otherwise idle machine, with the test runner and the skip list less
top_default_ordered_dense, which had been skipped for a run of about
1,120,000 cycles and now runs about 510,000. Each completed both listings,
matched the model and stopped on the goal alone, as listed. Verilator draws
other random streams, so the cycles differ from the simulator's.

============================= ========= ======= ===== =========
Line                          Unordered Ordered Ratio Wall time
============================= ========= ======= ===== =========
top_default_ordered_dense     51,064    442,192 8.66  1,090 s
top_default_ordered_dense_s6d 63,593    680,211 10.70 1,624 s
============================= ========= ======= ===== =========

An earlier Verilator run of top_default_ordered_dense_s6d, beside the CI
run of ``7161b8f``, reached its limit of 3,600 s before it ended.
top_default_ordered_dense is no longer in ``dv/verilator.skip``.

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

================ ========================= ==========================================================
Part             File                      Job
================ ========================= ==========================================================
Top              dv/top/tb.sv              Clock, reset, host model, write monitor, scoreboard calls
Tests            dv/top/tg_tb_tests.svh    Test sequences, selected by ``+TEST``
Memory model     dv/top/tg_tb_axi_mem.sv   512-bit AXI4 slave on four read ports and the write port
Register master  dv/top/tg_tb_axil_host.sv AXI4-Lite master with random channel order and stalls
Protocol checker dv/top/tg_tb_axi_chk.sv   Concurrent assertions and cover points on every port
Memory image     dv/model/tg_image.c       Sparse byte-addressed image, CSR builder, case file reader
Reference model  dv/model/tg_ref.c         Descriptor validation, leapfrog join, tuple and group scoreboard
Case generator   dv/scripts/rmat.py        R-MAT graphs with fixed seeds into dv/tests/cases
Count reference  dv/scripts/ref_counts.py  Pattern counts by sparse matrix products
================ ========================= ==========================================================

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
writes. A write that answers an error leaves the image unchanged.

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
cycles) or not at all, as the test sets per query. It reads completion records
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

The model checks a whole list for order when the list is entered. The design
may gallop past a bad entry and never read it, so a test that expects
LIST_ORDER uses a list that must be read in full (a single-atom variable).

1.4 Case files and sparse matrix counts
---------------------------------------

The R-MAT generator draws undirected edges with quadrant weights 0.57, 0.19,
0.19 and 0.05 until the requested number of distinct edges without self loops
is reached, then joins vertex 0 to a random set of vertices when a hub is
asked for. The testbench stores each case as a symmetric adjacency with sorted
lists. The case files below are committed with the generator, which is named in
their first line.

============ ======== ====== ==== ===== =============================================
Case         Vertices Edges  Seed Hub   Use
============ ======== ====== ==== ===== =============================================
rmat_s6      64       256    1    0     Tuple output and every build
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
Ordered output of an aborted query is a prefix           check_prefix in the ordered_ring_full test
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

2.1 Unit checkers
-----------------

Every unit checker is bound by module type from the checker lists that
``dv/top/tb.f`` reads, so its assertions run in every top-level test on every
build. The unit testbenches read the same lists. The checkers are listed
below.

================= ======================= ====================================================
Checker           Bound to                Properties
================= ======================= ====================================================
tg_handshake_chk  tg_skid, FIFO outputs   Valid held and data stable until ready, quiet in reset
tg_fifo_chk       tg_fifo                 Occupancy steps, no overflow or underflow, drain
tg_ram_chk        tg_ram_1p, tg_ram_1r1w  Address known and in range while enabled
tg_regs_chk       tg_regs                 AXI4-Lite responses, abort and invalidate pulses
tg_cmd_chk        tg_cmd                  Read tags, plan broadcast, slot states, flush and
                                          record handshakes, completion producer
tg_err_chk        tg_err                  Kill and status of each slot, first error kept
tg_lane_chk       tg_lane                 One operation per context, credits, result and line
                                          request handshakes, reads inside lists, keys rise
tg_seek_chk       tg_seek                 No seek moves back, probe and span shapes
tg_merge_chk      tg_lane (merge engine)  Offers and steps, stream opens held, no read past
                                          the opened lines, result keys inside their bounds
tg_cache_chk      tg_cache                Lane tags, invalidate, miss and fill channels
tg_cache_bank_chk tg_cache_bank           One way per line, tag words kept, response queue
                                          room, MSHR table bounds
tg_mem_chk        tg_mem                  AXI read shape, page, IDs, open bursts, R handshake,
                                          misses and fills
tg_mem_stream_chk tg_mem_stream           Stream delivery, idle state, occupancy
tg_disp_chk       tg_disp                 Work item handshakes, epochs, hand-out rules, live
                                          counts, splits
tg_out_chk        tg_out                  AXI write shape and responses, flush and record
                                          handshakes, result credits, ring space, LIMIT,
                                          window credits, ordered commit, head progress
tg_tb_axi_chk     tb, at the block ports  VALID payload held, reset quiet, known controls
================= ======================= ====================================================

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
which shows that the checker can fire at the top level. A bug is applied to a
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
=== ================= ======================================================== ==================

C15 also trips ``a_aw_held`` of the output unit checker in the same cycle,
because both check the AW channel. The other bugs are first reported by the
checker they are written for.

3 Tests
=======

Each test runs from a random start state of the block, with assertions on and
on a fixed seed, and ends with ``TEST PASSED`` or fails with ``$error``. The
tests are listed below.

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
line_carry         A list intersected line by line whose second line starts below the
                   end of its first, reached because a driver key lies above the first
                   line, in count and tuple form and at two line offsets, then the same
                   lists in order, which must pass
mem_error          SLVERR on neighbor lines, DECERR on offset lines, SLVERR on one output ring
                   line, beside a healthy query
ring_full          A tuple query whose ring is never consumed beside a count query, which must
                   complete, then the stalled query resumes, then a two-line ring consumed slowly
multi              Two or four mixed queries at once with a two-record completion ring
reset              Reset in mid-traffic twice, a read or a write in the first cycle after it,
                   reset values, then a new query
clique4            4-clique count (a < b < c < d) against the model and SciPy, and with
                   ``+TUPLES`` the listing against both
labels             Label bitmaps at the root, at depth 1 and at depth 2 of a triangle with
                   gt, lt and ne masks, bitmaps that end below N and run past it with set
                   bits beyond label_n, a 4-clique labelled at depths 1 and 3, a labelled
                   path over a root range, an all-zero bitmap, and bitmaps over the whole
                   key space that pass 0xFFFFFFFF, in both forms
limit              LIMIT at 1, at a tuple that straddles two lines (6), at exactly the total,
                   one above it and far above it, ordered and unordered, and LIMIT 100 on a
                   two-line ring with a slow host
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
                   check and the whole-range counts are also checked against SciPy
split_abort        A 4-clique count over keys 0 and 1 aborted while its contexts split, then
                   a triangle listing in the freed slot
split_last_key     One root key whose 39 triangles form a chain, in both forms, so that split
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
target_*           The measured targets of section 6, failing when a figure is missed
================== ============================================================================

The tests run on the builds below, small graphs on the large builds. The
``tests.list`` of the top level holds the exact lines.

========= ==================================================================================
Build     Tests
========= ==================================================================================
lane1     Every test above balance except grouped_hub and forms4, regs with
          ``+STRICT_RESET``, split_storm and target_seek_cost
lane2     regs, triangle, cycle4, lane_reuse, corner, multi, reset, clique4, labels,
          grouped, split_storm, split_last_key, split_clique_line, split_register
default   regs, triangle, lane_reuse, multi, list_order, ring_full, seek_rate, clique4,
          labels, corner, limit, ordered, ordered_ring_full, grouped, grouped_hub, forms4,
          merge, split_storm, split_last_key, split_boundary_dup, split_hub,
          target_stream, and
          target_balance in the targets list
ctx4      triangle, ordered, abort, multi, ring_full, clique4, labels, corner,
          ordered_ring_full, grouped, limit, split_storm, split_abort, split_clique_line,
          split_register
block4    triangle, cycle4, lane_reuse, corner, clique4, labels, grouped, line_carry
========= ==================================================================================

4 Design review coverage
========================

The table below names the top-level test that covers each finding of the
design review. Findings without a row here are covered by unit testbenches or
by synthesis.

======= ================================================================================
Finding Top-level test
======= ================================================================================
1       lane_reuse on every build, the sorted triangle and 4-clique cases, against the
        model, and triangle against SciPy
2       lane_reuse and triangle ``+TUPLES``, exact multiset check, BLOCK_IDS 16 and 4
3       split_clique_line on lane2 and ctx4, and split_storm on lane1, lane2, default
        and ctx4 with the exactly-once check
4       top_ctx4_ordered: ordered tuples and groups on ctx4 with small rings, slow
        hosts and a 4,000,000-cycle watchdog, and top_ctx4_ordered_ring_full. Both
        are known failures until ordered mode is on main
5       Partly. split_register on lane2 and ctx4 (known failures until grouped and
        ordered forms are on main) makes donors leave a shared key right after their
        splits, top_default_grouped_hub shares the hub key's group between split work,
        and top_default_forms4 runs ordered and grouped queries beside others. None
        can force the order of a registration and a report at the ports
6       ring_full on lane1, default and ctx4, and ordered_ring_full (known failure
        until ordered mode is on main)
7       corner: the path query with N_S < N_R and both kinds of empty relation
8       abort and split_abort on ctx4 (LANES 1, CTX_PER_LANE 4), each followed by a
        new query in the freed slot
9       seek_rate on default, against the target
10      target_stream on default, count form, against the target
12      target_balance on default, measured from doorbell to completion record
13      target_seek_cost on lane1, against the bound of section 6
======= ================================================================================

5 Cover points
==============

The protocol checker carries the cover points below. The scoreboard and the
write monitor print the events that the remaining points stand for.

==================== ===================================================================
Cover point          Event
==================== ===================================================================
c_r_interleave       Read data of a second ID between two beats of one burst on port 0
c_r_backpressure     RVALID high with RREADY low on port 0
c_aw_wait            AWVALID held while AWREADY is low
c_partial_strobe     An output line written with a partial strobe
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
                                 over the cycles from the first AR to the last R beat
A seek across g IDs costs at     target_seek_cost on lane1: one root key joins A = {1, 1+g}
most 2*max(0, ceil(log2(g/16)))  with B = {0, ..., g+16} for g from 16 to 20,000, each on
+2 line reads                    lines never read before. The cost is the number of R beats
                                 at the read ports that carry a line of B, less the same
                                 number for the query with A = {1}
At least 70% of the four ports'  target_stream on the default build, with the lists and the
read bandwidth when streaming    window defined below (every second ID against pairs of IDs)
================================ ============================================================

The seek-rate measurement counts every line read, including descriptor, plan
and offset lines, and cannot tell which read data was used.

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

The Interface Datasheet is silent on the points below. The testbench takes
the reading given, and the affected checks are noted.

* Whether ALIGN also checks out_base in count form and label_base of a
  variable without a label bitmap is not given. The tests keep both aligned.
* The order in which the ring lines of one query are issued is not stated. The
  write monitor expects line j to be the j-th line write of its query.
* Whether descriptor and plan reads count in READS is not given. Only the
  register and the record are compared.
* Whether CYCLES keeps counting through the flush and the record write is not
  given. The register may exceed the record's cycles, never fall below them.
* Read literally, "while rst_n is low" includes the first cycle of reset, in
  which registered outputs still hold their old values. That reading is checked
  only with ``+STRICT_RESET``, in a test of its own.
* OUT_CONS carries no tag. A host that writes it just after its query has
  ended can move the consumer index of the next query in that slot.
* After a write error, whether out_lines counts the lines written after the
  failing one is not given. The record may count fewer lines than were
  written, never more.
* The check order for a plan that failed to read (READ, code 13) against the
  plan-based checks 6 to 8 is not given. The READ test uses an otherwise
  valid plan.
* Form 3 and above are read as failing check FORM once grouped form is
  accepted. The ordered flag in count form is not given, and no test sets it.
* The datasheet does not say which tuples or records an aborted ordered query
  has written. Because they are written in order, the testbench requires them
  to be the first ones of the order.
* The size of the reorder window is not given and cannot be set. The ordered
  tests use each build's own window, so the ctx4 test relies on its small
  rings and slow host to fill the window.

8 Running
=========

The whole top-level list runs with
``make test TEST_LISTS=dv/top/tests.list``. The lane balance measurement runs
for hours of simulated traffic on the default build, so it is kept in
``dv/top/targets.list`` and run with
``TEST_TIMEOUT=14400 make test TEST_LISTS=dv/top/targets.list``. The count
file is checked with ``python3 dv/scripts/ref_counts.py --check`` from the
repository root. A case is regenerated with ``python3 dv/scripts/rmat.py NAME
--scale S --edges E --seed N --hub H``, followed by
``python3 dv/scripts/ref_counts.py``.

Every run of a test writes into a folder of its own,
``build/test/NAME/RUN``, where RUN is ``TEST_RUN`` when it is set and
otherwise the start time and process number of the runner, so runs at once
never share a folder. ``build/test/NAME/last`` points to the latest.

8.1 Verilator
-------------

``make test-verilator`` runs the same ``tests.list`` files in Verilator 5.052
with ``--timing`` and ``--assert``. ``dv/scripts/verilator_test.sh`` stands
in for the simulator command. It passes every file list, ``+define+``,
``+incdir+`` and ``-G`` argument to the build and every other plusarg to the
run, so one test line serves both simulators. Tests with the same build share
one model under ``build/verilator``, keyed by the options and the contents of
``rtl/`` and ``dv/``. The first test of a build compiles it under a lock
within its own time limit, which the target raises to 3,600 s. The model is
compiled with ``--x-initial unique`` and run with ``+verilator+rand+reset+2``
and ``+verilator+seed+SEED``, so every register starts from random values on
the test's seed, testbench registers included. Large models are split into
small C++ files and compiled at -O1, because the default -Os build of the
lane1 block had not finished after 25 minutes.

Verilator checks the concurrent assertions of the checkers, the testbench
and the protocol checker. The tests in ``dv/verilator.skip`` are left out
and printed with their reasons. No test has needed an entry so far, so the
file holds none. Verilator stops a test at its first ``$error``, where the
simulator goes on to the end, so a failing test shows one message there.

9 Status
========

The suite was run in the simulator on the design of this release with
``make test``, 165 tests of which 19 are listed known failures. Every test listed as a known failure in a
``tests.list`` fails for the reason given beside it, and the README's
known-issues list names each. In Verilator (``make test-verilator``) every
test of the lane1 and lane2 builds and the cache and command unit lists
passed on an earlier state of this release. The default, ctx4 and block4
builds and the other unit lists have not been run there. Coverage has not
been collected. The table below gives the measured targets.

============================== ============== =============================================
Target                         Requirement    Measured
============================== ============== =============================================
Line reads per cycle, seek     at least 1.2   1.049 (seek_rate, default build, seed 308)
Lane busy fraction, triangles  at least 0.85  0.998 lowest in tuple form (target_balance,
                                              targets list), 0.998 lowest in count form
                                              (balance)
Line reads of a seek across g  at most the    Met, 6 at g = 256 against 10 and 20 at
IDs, top level                 bound          g = 20,000 against 24 (target_seek_cost, lane1)
Read bandwidth, streaming      at least 0.70  0.837, 8,192 lines in 2,448 cycles (target_stream,
                                              default build, seed 615)
============================== ============== =============================================

The count-form balance run took 426,050 cycles from doorbell to completion
record and the tuple-form run 692,219, and both found 900,720 triangles,
equal to the sparse matrix reference. Before range splitting was built the
count-form run took 4,886,436 cycles, with lane 0 busy throughout and the
other lanes for 9% to 31% of it. The tuple-form run takes about 17 minutes in
the simulator, so it stays in the targets list, outside CI.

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

The ordered, ordered_ring_full, limit_ordered, grouped, grouped_hub, forms4
and split_register tests fail only because the command unit refuses the
ordered flag. Their ordered expected values and the prefix checks of the
scoreboard have not met the block. The unordered grouped queries run as
top_*_grouped_unordered_* and pass.

10 Mutants
==========

The rows of ``dv/mutants/mutants.tsv`` are deliberate test bugs, one RTL line
each, which ``dv/mutants/run.sh`` applies to copies of the tree. ``make
mutants`` runs every row, and ``make mutants-ci`` the rows that a test kills
or that are waived. At most two rows may be waived. Each run stops at its 50th error. The
checker bugs of section 2.2 use the same script. The rows that outlived their first tests are listed below.

=== ============================================================ ================================
ID  Change                                                       State
=== ============================================================ ================================
M04 The read port candidate flag is set by reset                 Survives, run by hand
M06 The flush flag of the finished query stays set, and those    Survives, run by hand
    of the other queries are cleared
M10 The MSHR bypass flag is set by reset                         Waived, equal after reset
M32 An iterator's last-key flag is cleared after an intersection Killed by top_block4_line_carry
M34 A generate column beyond the word                            Waived, equivalent
=== ============================================================ ================================

M32 needs a list that an intersection reads across a line whose next line
starts lower than the last key of the line before. Only the carried last key
sees that disorder, and the line_carry test builds it (section 3). The row
names the block4 build's test, because on the lane1 build the merge stream
engine takes two-atom leaves and does not carry the flag.

M06 can only delay another query's completion, as read from tg_out. A
cleared flush flag lets that query's flush step run again, but its packer is
empty by then and a flush writes a line only from a non-zero fill, so its
record comes a few cycles later with the same contents. No test
observes that, and the change is not equivalent cycle by cycle, so it is
neither killed nor waived.

``make mutants-equiv`` proves M10 equal to the design. The row is applied to
a copy of ``rtl/``, and the unit named with it is synthesized from the copy
(tg_cache_bank of the default build, with the macros as black boxes). The
unchanged build is written as the reference, and the equivalence checker
compares the two in its reset mode with registers free, from one reset cycle
on. Only its exit 0 counts. The flag is rewritten in the first cycle after
reset, before the bank's pipeline can bring a miss to the MSHR table. The
same check on tg_cache_mshr alone fails, because its ports can take a miss
in that first cycle, so the proof is made on the bank.

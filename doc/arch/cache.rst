======================================
Tanager-WCOJ adjacency cache datasheet
======================================

1 Design
========

tg_cache is a read-only, non-blocking cache of adjacency lines between the
lanes and tg_mem. It has CACHE_BANKS = 16 banks chosen by line address bits
[3:0] (byte address bits [9:6]). Each bank holds CACHE_SETS sets of
CACHE_WAYS = 8 ways with tree pseudo-LRU replacement, CACHE_MSHRS = 16 miss
status registers with up to MSHR_WAITERS = 4 waiters each, and its own
one-port tag and data RAMs, so each bank starts one lookup per cycle or one
fill per two cycles. A crossbar registered on both sides takes one request per lane per
cycle and returns one response per lane per cycle.

A lookup that hits returns the line six cycles after its request handshake.
A lookup that misses allocates an MSHR, or joins the pending MSHR of the same
line as a waiter, and returns nothing yet. When the bank has no free MSHR, or
the line's MSHR has no free waiter slot, the lookup is answered RETRY at once
and the lane issues it again later. A full bank therefore never holds a lane.
Each new MSHR sends one miss to tg_mem. When the line comes back, the fill
installs it and closes the MSHR. The waiters are then replayed through the
bank pipeline as lookups, one per cycle, so every response to a lane, hit or
waiter, comes out of the same pipeline stage with data read from the data
RAM. A fill with a memory error installs nothing, and every waiter is
answered MEMERR.

The unit is split into the modules below.

================== ============================================================
Module             Contents
================== ============================================================
tg_cache           Lane input registers, lane and fill arbitration, miss
                   channel allocator, response crossbar, invalidate walk
tg_cache_bank      Fill register, pipeline S0 to S3, tag and data RAMs, valid
                   bits, replacement state, response queue
tg_cache_mshr      MSHR table, miss decision, replay engine, miss register
tg_cache_chk       Bound checker of the unit ports, testbench only
tg_cache_bank_chk  Bound checker of the bank tables, testbench only
================== ============================================================

2 Ports and sizes
=================

The unit connects through the interfaces below.

=============== ========= =====================================================
Port            Modport   Use
=============== ========= =====================================================
clk, rst_n      -         Clock and synchronous reset, active low
line [LANES]    cache     One line request in and one response out per lane
fill            cache     READ_PORTS miss channels out, READ_PORTS fill
                          channels in
csr             cache     invalidate pulse in, invalidate_busy out
=============== ========= =====================================================

A response carries the request's tag, a status and the line. Its data is the
line for RSP_OK and zero otherwise. The lane must not reuse a tag before its
response. A response is valid for one cycle and is always taken.

=========== ==================================================================
Status      Meaning
=========== ==================================================================
RSP_OK      The line, from the cache or from its fill
RSP_RETRY   No free MSHR in the bank, or no free waiter slot in the line's
            MSHR. Nothing was kept, and the lane must issue the read again.
RSP_MEMERR  The fill that the request waited for came back with an error
=========== ==================================================================

The sizes below are derived from the package. The figures in parentheses are
for the default build and for a 64 KiB build.

============== ============================== =================================
Name           Value                          Meaning
============== ============================== =================================
SETS           CACHE_SETS (64, 8)             Sets per bank
SET_W          log2(SETS) (6, 3)              Set bits, line address above the
                                              bank bits
TAG_W          LINE_ADDR_W - 4 - SET_W        Tag bits (32, 35)
RSP_DEPTH      4                              Response queue entries per bank
Tag RAM        1 per bank, SETS x 8*TAG_W     One word holds every way of a
                                              set
Data RAM       1 per bank, SETS*8 x 512       Address {set, way}
============== ============================== =================================

The valid bits and the pseudo-LRU trees (7 bits per set) are flops, so a fill
can choose its victim and the invalidate walk can clear a bank in one cycle.
The MSHR table is flops as well. The RAM wrapper places the tag RAM in one
fakeram7_64x256 macro per bank in the default build (64 x 256 bits) and in
flops in the 64 KiB builds (8 x 280 bits, under the wrapper's 4,096-bit
threshold). The RAMs have no write mask, so a fill rewrites the whole tag word
of its set (section 3.4).

3 Bank pipeline
===============

3.1 Stage map
-------------

Every operation takes one slot in S0 and moves one stage per cycle. The table
lists each stage with the cycle of a lane lookup, counted from its request
handshake.

========= ===== ===============================================================
Stage     Cycle Contents
========= ===== ===============================================================
IR        0     Request handshake into the lane's input register
S0        1     Bank choice among lanes (round robin), priority fill, replay,
                lookup, response credit check. Tag word read of the set, or a
                fill's tag word read or write. Valid bit snapshot. Victim
                choice, valid bit and pseudo-LRU update of a fill
S1        2     Eight tag compares against the snapshot, sixteen MSHR line
                compares, line compare with the operation in S2
S2        3     Data RAM read of the hit way, or data RAM write of a fill.
                MSHR join, allocation or retry of a miss, or close of a fill.
                Pseudo-LRU touch of a hit
S3        4     Data RAM output, response into the bank's response queue
Crossbar  5     Per lane, round robin over the bank queue heads, into the lane
                output register
Lane      6     ``rsp_valid`` and the response at the lane port
========= ===== ===============================================================

The hit latency is therefore six cycles. A fill arrives in the fill register
(FR) in the cycle it is taken, together with its MSHR's line. It reads its
set's tag word in S0 in the next cycle and writes the word back in S0 in the
cycle after, from where it moves down the pipeline like any operation. A fill
with a memory error writes no tag, so it skips the read and issues in the
cycle after it arrives. An MSHR allocated in S2 loads the bank's miss register in
the next cycle and a miss channel register in the cycle after, so the miss is
on ``miss_valid`` three cycles after S2 at the earliest.

3.2 Issue rules
---------------

S0 takes a fill if one is in FR, in its read or its write cycle, otherwise
the next waiter of the replay engine, otherwise a lane lookup. A bank takes a
new fill while FR is empty or in its write cycle (``fill_ready`` of the bank,
from flops), so a fill is held for at most one cycle by its own bank and a
bank installs at most one line every two cycles. Fill channels that target
one bank in the same cycle are taken one per cycle in round-robin order.

A lookup or a replay takes a response credit in S0, and gives it back when
its response leaves the response queue. It issues only while the operations
of that kind in S1, S2 and S3 plus the queue entries number fewer than
RSP_DEPTH. The response queue therefore never fills, even when the crossbar
holds a bank's responses back for another bank. With RSP_DEPTH = 4 a bank
whose responses leave at once issues one lookup per cycle. A fill needs no
credit, because a fill produces no response of its own.

3.3 Ordering rules
------------------

The pipeline model fixed the rules below. Each closes a case in which a
simpler design lost or duplicated data, as listed in section 6.

==== ============================================= ==========================================
Rule Case                                          Outcome
==== ============================================= ==========================================
1    A lookup hits a way, and a fill in a later    Every operation reads or writes the tag
     slot evicts that way before the lookup        RAM in S0 and the data RAM in S2, so RAM
     reads its data                                accesses happen in slot order. The lookup
                                                   reads the old line. A lookup in a later
                                                   slot sees the new tag.
2    A lookup of line L is one slot ahead of L's   The fill closes its MSHR in S2, where
     fill                                          lookups join. The lookup misses in the
                                                   tags, finds the MSHR still pending and
                                                   joins it. A lookup behind the fill hits.
3    Two lookups of one missing line in            The second one's S1 compare ran before
     consecutive slots                             the first allocated. S2 therefore matches
                                                   the entry allocated in the last cycle by
                                                   the S1 line compare of the two operations,
                                                   and the second lookup joins.
4    An MSHR is freed and allocated again for      The S1 compare against the entry's old
     another line while a lookup of its old line   line is ignored for the entry allocated in
     is one stage behind                           the last cycle (rule 3), so the lookup
                                                   allocates its own MSHR.
5    A fill and a hit touch one set's pseudo-LRU   Both updates apply, the fill's last. The
     in the same cycle                             fill's victim is chosen from the state
                                                   before the hit's touch, which can evict
                                                   the line just hit. That costs a miss, not
                                                   correctness.
6    A waiter is replayed after the line was       The replay is an ordinary lookup. It
     evicted again                                 misses and joins, allocates or retries
                                                   like a new request.
7    Two fills of one set arrive in consecutive    A fill holds S0 from its tag word read
     cycles, or a lookup or an invalidate meets a  to its write, so no other operation
     fill between its tag word read and write      reaches the tag RAM in between. The
                                                   second fill reads the word that the
                                                   first wrote. An invalidate clears only
                                                   a drained bank, with FR empty.
==== ============================================= ==========================================

Two lookups of one line that meet in a bank are answered in any order. A
line is never held in two ways of a set and never has two pending MSHRs.

3.4 Tag word update
-------------------

A fill builds its new tag word from the RAM's read data of the cycle before,
with the victim way's tag replaced by the fill's tag, and writes it in one
cycle. The victim is chosen in the write cycle from the valid bits and the
pseudo-LRU tree, so it sees a hit's touch of that cycle exactly as before the
tag word was introduced (rule 5). The valid bit of the victim is set in the
same cycle as the tag word is written. The read data is used only in the
cycle right after the read, and the RAM output is never relied on to hold
past it.

The valid bits stay in flops. They are read by every lookup together with the
tag word, cleared in one cycle by the invalidate, and set by the fill's write,
so the tag RAM never needs a write for an invalidate or a reset. A way whose
valid bit is low may hold any tag.

Two other orders were rejected. A fill that took its set's word when it
arrived and wrote it in one S0 slot would keep one fill per cycle, but the
next fill of the same set would read the word before the first write landed
and drop that fill's tag (the planted fault of section 6). Freeing S0 between
the read and the write would let a second fill read the set in between with
the same result, and would need a second fill register. Holding S0 costs one
slot per fill, which the bank would otherwise give to a lookup or a replay.

4 MSHRs and waiters
===================

Each MSHR holds the line, the query of its first request (sent with the miss
for the read counters), an error flag and up to MSHR_WAITERS waiters, each a
lane and a tag. The allocating lookup is waiter 0. The states are listed
below.

========== ====================================================================
State      Meaning
========== ====================================================================
FREE       Unused
PENDING    Miss sent or waiting for the miss register. Lookups of the line join
FILLED     Fill closed it in S2. The waiter list is final
REPLAY     Its waiters are being issued into S0
========== ====================================================================

In S2 a lookup that missed joins the matching PENDING entry if it has a free
waiter slot and is answered RETRY if it has none. With no matching entry it
takes the lowest FREE entry, or is answered RETRY if there is none. A FILLED
or REPLAY entry never takes a waiter, so a lookup after a memory error fetches
the line again.

The replay engine takes FILLED entries in round-robin order. It copies the
entry, issues its waiters one per S0 slot after any fill, and frees the entry
when the last waiter issues. Replays of an error fill skip the tag RAM and are
answered MEMERR in S3.

The sixteen line compares sit in S1 with nothing else on their path. A 38-bit
equality is an XOR and a 38-input AND, about four gate levels, which is well
inside the one 32-bit compare that a stage may hold. The S2 decision that
follows is an AND-OR over sixteen registered match bits, a three-bit compare
of the waiter count and a sixteen-bit priority encode.

5 Crossbars, channels and invalidate
====================================

The arbiters of the unit are listed below. Each pointer moves past the last
winner.

================== ============================ ==================================
Arbiter            Requesters                   Rule
================== ============================ ==================================
Lane to bank       Lane input registers, one    Round robin per bank, only while
                   bank each                    the bank's lookup slot is free
Bank to lane       Bank response queue heads    Round robin per lane into the lane
                                                output register
Fill to bank       Fill channels of one bank    Round robin per bank, one a cycle
Bank to channel    Bank miss registers of one   Channel c serves the banks b with
                   group                        b mod 4 = (c + r) mod 4, where r
                                                counts cycles. Round robin within
                                                the group, one miss a cycle per
                                                channel
================== ============================ ==================================

The group that each channel serves moves on every cycle, so a channel that
tg_mem holds off delays its banks by at most three cycles, and every bank
reaches every channel. Up to four misses leave per cycle when they come from
four groups, and one per cycle when they all come from one group. Because the
banks interleave on line address bits [3:0], the groups see equal traffic
on average.

A lane's ``req_ready`` is high while its input register is empty or is taken
by its bank in the same cycle, so a lane can issue one request per cycle. It
drops only for bank arbitration, during an invalidate, in reset and in the
first cycle after reset.

A pulse on ``csr.invalidate`` stops lane requests from that cycle on and
raises ``invalidate_busy`` in the next one. The banks then drain: every
pipeline stage, response queue and MSHR must be empty, so every outstanding
miss has returned and no fill can land after the clear. Then every valid bit
and pseudo-LRU tree is cleared in one cycle, ``invalidate_busy`` falls, and
requests are taken again. A request that waited meanwhile misses and reads
the new memory contents. A pulse while ``invalidate_busy`` is high is ignored.

Reset clears every valid bit, MSHR, queue, pointer and pipeline stage and
abandons every miss in flight. The tag and data RAMs keep their contents, but
no valid bit refers to them. Every ready and valid output is low in reset and
in the first cycle after it. A fill for a miss sent before the reset must not
arrive afterwards, which holds because tg_mem is reset with the cache.

6 Pipeline model
================

model/cache_bank.m models one bank's pipeline cycle by cycle: the lane input
registers and bank arbitration, FR with its tag word read and write cycles,
S1 to S3, the tag RAM with its read data, the data RAM, valid bits,
replacement, the invalidate, the MSHR table with the last-allocation bypass, the replay
engine, the miss register and the response queue with its credits. The
memory returns any sent miss at any later cycle, with or without an error.
The crossbar may hold the queue head in any cycle. The lanes issue at any
time and reissue after a retry. ``make model`` runs it. Its size is given
below.

================== =====
Item               Size
================== =====
Lanes              2 (one tag each)
Lines, all in one  2
set
Ways               2
MSHRs              2
Waiter slots       1
Response queue     2
================== =====

Two ways and two MSHRs are the smallest size at which two fills of one set
can be in flight together, which is where a lost tag word update would show.
One tag per lane and one waiter slot keep the liveness proof short, and a
second request of a pending line still meets a full waiter list.

It checks that every response is for an outstanding request and carries the
requested line's data, that MEMERR answers only a request that an error fill
could reach, that no line is installed while a valid way holds it, that every
valid way holds the tag that its own fill installed, that no line has two
pending MSHRs, that every busy MSHR has a waiter, that a fill
finds its MSHR pending and sent, that the response queue never overflows, and
(as a liveness property) that from every state all outstanding requests can
be answered, so the bank cannot deadlock. It explores 204,522 states and runs
in about 40 seconds on eight threads, most of it in the liveness proof. No
error is found.

The model leaves out reset, the query field, fairness among more than two
lanes, the miss channel allocator and the other banks (their contention
appears only as the held queue head). The read data of the tag RAM is
undefined except in the cycle after a read, which is stricter than the
macro. With two lines in two ways no line is ever evicted, so replacement
under a full set is covered only by the earlier runs below.

The constant EARLY_READ plants the rejected order of section 3.4, in which a
fill takes the tag word when it arrives and writes it in one slot. The model
then fails within 390 states: two fills of the set arrive in consecutive
cycles, the second writes the word that it read before the first write, and
the first fill's way is left valid without its tag.

The runs below were made on the model before the tag word was introduced,
when each way had its own tag RAM, and were not repeated. The first was the
``make model`` run at that time. It explored 326,391 states with two tags on
one lane, one way and two waiter slots, and found no error. Two further runs
were made with changed constants, outside ``make model``.
With three lines, two ways and one tag per lane (LINES = 3, WAYS = 2,
TAGS = 1), the model explores 186,082 states in 36 seconds and finds no
error, which covers replacement and two fills meeting in one set but not a
full waiter list. With three lines, two ways and the tags above, every safety
property holds over about 4.0 million states (about ten minutes on eight
threads), but the liveness proof did not finish within fifteen minutes, so
that run decides nothing about deadlock.

On that earlier model the design was also checked by removing each rule in
turn. Each removal gave a
counterexample, and each became a directed phase of the testbench.

==================================== ============================================ ==========================
Rule removed                         Counterexample                               Directed phase
==================================== ============================================ ==========================
Last-allocation bypass (rule 3)      Two lanes miss one line in the same cycle,   Same slot
                                     two MSHRs pend for it
MSHR closed in S2 (rule 2), closed   A lookup one slot ahead of its line's fill   Lookup meets fill
at fill issue instead                allocates a second MSHR, and the line is
                                     installed twice
Data RAM in S2 for fills (rule 1),   A hit in flight reads the line of the fill   Hit meets eviction
written with the tag instead         that evicted its way
Stale match ignored (rule 4)         After an error fill frees an MSHR and it is  Error then reuse
                                     allocated again, the stale match lets a
                                     lookup join the wrong entry, and two MSHRs
                                     end up pending for one line
Response credits (section 3.2)       The queue overflows while the crossbar       Response burst
                                     holds it
==================================== ============================================ ==========================

7 Verification
==============

dv/cache/tb_cache.sv drives LANES lane agents and a memory agent. A lane
agent issues requests on free tags with random gaps, holds each until it is
taken, and reissues a retried line after a random delay. The memory agent
takes misses with random ready, answers each after 120 to 200 cycles in any
order, with random gaps on the fill channels and injected errors. Line data
is a function of the line address and of an image number that changes at the
invalidate. Every response is checked against the line's data, every MEMERR
against an error fill that the request could have met, and every request must
get exactly one response before the test ends.

The test runs the phases below, then random traffic with a reset in
mid-traffic and a request presented in the first cycle after that reset. It
starts from a random state and runs with the checkers bound.

====================== ==========================================================
Phase                  Expected result
====================== ==========================================================
First after reset      A request held from the first cycle after reset is answered
Hit latency            Six cycles from the handshake to ``rsp_valid``
Merge                  Four requests of one line send one miss. A fifth while it
                       is pending gets exactly one RETRY
MSHR full              Seventeen lines missing in one bank give exactly one RETRY
Eviction               Miss counts over 41 accesses to nine lines of one set
                       match a reference tree pseudo-LRU
Same slot              Two requests of a missing line in one cycle send one miss
Lookup meets fill      A second request swept over 14 cycles around the fill
                       sends no second miss
Hit meets eviction     Hits on every way swept around an evicting fill return
                       their own data
Response burst         Up to 64 waiters on 16 banks answered toward one lane
Error then reuse       MEMERR for the failed line, then one new miss for it
Invalidate             Requests wait while busy, every line misses afterwards and
                       returns the new data
Random                 Data, exactly one response, drain, with reset
====================== ==========================================================

The bound checkers hold the properties below.

========================== =====================================================
Property                   Rule
========================== =====================================================
a_tag_free                 A lane does not reuse a tag before its response
a_response_known           Every response is for an outstanding tag, so a
                           request gets at most one response
a_invalidate_holds         No request is taken during an invalidate
a_fill_taken, a_fill_one   A fill without a bank conflict is taken at once by a
                           bank whose FR is free, and such a bank with fills takes
                           exactly one
a_fill_register_frees      A bank refuses fills for one cycle at most
a_fill_when_ready,         A bank is offered a fill only while FR is free, and a
a_fill_read_write          fill's tag word read is followed by its write
a_tag_word_kept            A fill's tag word keeps the tag of every other valid
                           way, against shadow tags of the installs
a_fill_expected,           A fill answers an open miss, and no MSHR has two misses
a_miss_new                 open
a_ready_reset,             Readies and valids are low in reset
a_fill_ready_reset
a_one_way_per_line         No fill installs a line that a valid way of the set holds
a_one_pending_per_line     No two pending MSHRs hold one line
a_waiter_bounds            A busy MSHR has 1 to MSHR_WAITERS waiters, a free one none
a_queue_room               The response queue is never pushed when full
a_fill_pending             A fill finds its MSHR pending
========================== =====================================================

The tests in dv/cache/tests.list run the default build with 8 lanes, a 64 KiB
build with 8 lanes, LANES = 1 and 2, and the pnr build. The testbench also
builds and passes in Verilator with assertions on.

8 Notes and limits
==================

The synthesis tool's estimate at the slow corner (RVT cells, the layout
estimated, ports given a fifth of the period) was run at 1739 ps on one bank
of the default build, on the whole unit of the pnr build, and on the whole
unit with eight lanes and 64 KiB. All three meet the clock. The whole unit of
the default build was not synthesized. The latest path of the unit runs from ``fill_valid`` to
``fill_ready``, because a fill channel's ready depends on the banks that the
other channels target in the same cycle. A first version of the miss channel
allocator, which ranked all sixteen banks in one cycle, missed the clock by
about 0.9 ns and was replaced by the rotating groups of section 5.

The table below gives the synthesis figures at 1739 ps before and after the
tags moved from one RAM per way into one tag word RAM per bank. Slack is the
netlist's timing at the slow corner.

=========================== ========= ========= ====== ==========
Block                       Cells     Registers Macros Slack (ps)
=========================== ========= ========= ====== ==========
One bank, default, before   84,465    22,908    4      -145.5
One bank, default, after    26,072    6,270     5      -147.3
Unit, pnr build, before     485,725   123,769   32     -845.1
Unit, pnr build, after      486,972   123,785   32     -840.2
=========================== ========= ========= ====== ==========

In the default build each bank loses 16,384 tag flops and their read
registers to one fakeram7_64x256, so the whole unit holds about 266,000 fewer
registers. The 64 KiB builds keep their 2,240 tag bits per bank in flops, so
the pnr build's figures barely move. Neither bank's worst path is in the tag
logic. Before the change it ran from ``lookup_line`` into the tag RAM flops,
and after it runs from ``invalidate`` into the pseudo-LRU flops and through
the replay engine's MSHR pointer, both of which fail the clock by about
0.15 ns and are still to be fixed. The estimate quoted above for the pnr
build no longer holds for the unit as it stands. Its netlist misses the clock
by about 0.84 ns both before and after this change, on the fill channel paths
into ``fill_ready`` and into the fill register's line.

A waiter's response costs one more pass through the pipeline after its fill,
so a waiter is answered about eleven cycles after its fill is taken, and the
waiters of one MSHR leave one per cycle.

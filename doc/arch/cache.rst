======================================
Tanager-WCOJ adjacency cache datasheet
======================================

1 Design
========

tg_cache is a read-only, non-blocking cache of adjacency lines between the
lanes and tg_mem. It has CACHE_BANKS = 16 banks. The bank of a line is the
XOR of every four-bit group of its line address, bits [3:0] with [7:4], [11:8]
and so on. Each bank holds CACHE_SETS sets of
CACHE_WAYS = 8 ways with tree pseudo-LRU replacement, CACHE_MSHRS = 16 miss
status registers with up to MSHR_WAITERS = 4 waiters each, and its own
one-port tag and data RAMs, so each bank starts one lookup per cycle or one
fill per two cycles. A crossbar registered on both sides takes one request per
lane per cycle and returns one response per lane per cycle. Every ready that
the unit drives toward a lane or tg_mem comes from flops.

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
tg_cache           Lane input buffers, fill channel queues, lane and fill
                   arbitration, miss channel allocator, response crossbar,
                   invalidate walk
tg_cache_bank      Fill register, pipeline S0 to S3, tag and data RAMs, valid
                   bits, replacement state, response queue and output
                   register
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

Lists that start on a power-of-two stride, as the neighbor lists of equal
degree do, would place the lines at one offset of every list in one bank if
the bank were bits [3:0] alone, and seeks that start together would then
meet in a few banks. The fold spreads them. A bank keeps the line address
above bits [3:0] as its local line, and the set is the low SET_W bits of it,
so the line's low bits are rebuilt for a miss from the bank number and the
local line.

The sizes below are derived from the package. The figures in parentheses are
for the default build and for a 64 KiB build.

============== ============================== =================================
Name           Value                          Meaning
============== ============================== =================================
SETS           CACHE_SETS (64, 8)             Sets per bank
SET_W          log2(SETS) (6, 3)              Set bits, line address above the
                                              bank bits
TAG_W          LINE_ADDR_W - 4 - SET_W        Tag bits (32, 35)
RSP_DEPTH      4                              Response queue entries per bank,
                                              besides the two output slots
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
IB        0     Request handshake into a free entry of the lane's input
                buffer
S0        1     Bank choice among buffer entries (round robin), priority fill,
                replay,
                lookup, response credit check. Tag word read of the set, or a
                fill's tag word read or write. Victim choice of a fill (read
                cycle), its valid bit and pseudo-LRU update (write cycle)
S1        2     Valid bits of the set, eight tag compares, sixteen MSHR line
                compares, line compare with the operation in S2
S2        3     Data RAM read of the hit way, or data RAM write of a fill.
                MSHR join, allocation or retry of a miss, or close of a fill.
                Pseudo-LRU touch of a hit
S3        4     Data RAM output, response into the bank's two output slots,
                or into its queue when the queue holds older responses or
                both slots are full
Crossbar  5     Per lane, round robin over the banks' head slots, into the
                lane output register
Lane      6     ``rsp_valid`` and the response at the lane port
========= ===== ===============================================================

The hit latency is therefore six cycles. A fill taken from tg_mem lands in its
channel's head register, or in the channel's spare register while the head
waits for its bank. The bank takes it from the head into the fill register
(FR) together with its MSHR's line, reads the set's tag word in S0 in the next
cycle and writes the word back in S0 in the cycle after, from where it moves
down the pipeline like any operation. A fill with a memory error writes no
tag, so it skips the read and issues in the cycle after it reaches FR. An MSHR allocated in S2 loads the bank's miss register in
the next cycle and a miss channel's skid buffer in the cycle after, so the
miss is on ``miss_valid`` three cycles after S2 at the earliest.

3.2 Issue rules
---------------

S0 takes a fill if one is in FR, in its read or its write cycle, otherwise
the next waiter of the replay engine, otherwise a lane lookup. A bank takes a
new fill while FR is empty or in its write cycle (``fill_ready`` of the bank,
from flops), so a fill is held for at most one cycle by its own bank and a
bank installs at most one line every two cycles. Channel heads that target
one bank in the same cycle are taken one per cycle in round-robin order.

A lookup or a replay takes a response credit in S0, and gives it back when
its response leaves the output slots. It issues only while the operations of
that kind in S1, S2 and S3, the queue entries and the full output slots
number fewer than RSP_DEPTH + 1. The count register adds a take one cycle
late, from a register of the take, and the check counts that register too, so
the crossbar's grant reaches no adder. The queue and the two slots hold one
response more than that, so the queue never fills, even when the crossbar
holds a bank's responses back for another bank. A response goes from S3
straight into a slot when the queue is empty and a slot is free, so with
RSP_DEPTH = 4 a bank whose responses leave at once issues one lookup per
cycle. The slots are read in turn, and the head's valid flag and lane are
kept in registers of their own. The crossbar's grant therefore starts from
flops, and its ``rsp_ready`` only moves the slot pointers and those two
registers. It reaches no wide load, the queue or the choice between the
queue head and S3. A fill needs no credit, because a fill produces no
response of its own.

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
     in the same cycle                             fill's victim is chosen in its read cycle
                                                   from the state before the hit's touch,
                                                   which can evict the line just hit. That
                                                   costs a miss, not correctness.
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
cycle. The victim is chosen in the read cycle from the valid bits and the
pseudo-LRU tree and held in registers, so the 64-way set select and the tree
walk stay apart from the update of every set in the write cycle. It is held
once for each use: as a way number for S1, one-hot for the tag word select,
and as the path and new values of its pseudo-LRU touch. No register of the
victim therefore drives more than one of these wide selects. The path and
touch values are further held once per quarter of the sets, and a copy loads
only for a fill of its own quarter, so synthesis keeps the four copies apart
and none drives more than about 25 loads. The hit way of S2 is held the same
way for the pseudo-LRU touch, once per group of four sets, beside the S2 way
that addresses the data RAM. The fill sets the
valid bit of the lowest invalid way of its set, v | (v + 1), from the set's
own bits. That is the victim's bit whenever the set has an invalid way, and a
full set keeps every bit, so the valid bit update reads no victim register.
The bank checker asserts both equalities on every install. The set's
valid bits cannot change between the two cycles, because only the fill in FR
sets them and the invalidate waits for an empty FR. A hit's touch in either
cycle is not seen by the victim choice (rule 5). The valid bit of the victim
is set in the same cycle as the tag word is written. The read data is used only in the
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

The replay engine takes FILLED entries in round-robin order. The pick is made
from registered state while the engine is idle and is itself registered. In
the next cycle the engine marks the entry REPLAY, copies it and moves the
round-robin mask past it. The entry stays FILLED in the cycle between, and no
other pick is made then, so an entry is never picked twice. The engine then
issues the waiters one per S0 slot after any fill, and frees the entry when
the last waiter issues. Replays of an error fill skip the tag RAM and are
answered MEMERR in S3.

The cycles of a replay are listed below, counted from the close of the fill
in S2 at cycle 0.

===== =================================================================
Cycle Replay step
===== =================================================================
0     Fill closes its MSHR in S2
1     Entry FILLED, pick among FILLED entries when no replay runs
2     Charge of the pick: entry REPLAY, copy, mask
3     ``replay_valid`` high, first waiter in S0 at the earliest
===== =================================================================

The first waiter therefore reaches S3 at cycle 6 at the earliest, one cycle
later than a pick charged in its own cycle would give. The next entry is
picked in the cycle after the last waiter of the one before issues, so its
first waiter can issue three cycles after that last waiter.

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
Lane to bank       Lane input buffer entries,   Round robin per bank, only while
                   two per lane, one bank each  the bank's lookup slot is free
Bank to lane       Bank head slots              Round robin per lane into the lane
                                                output register
Fill to bank       Fill channel heads of one    Round robin per bank, one a cycle
                   bank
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
bank folds every bit of the line address, the groups see equal traffic on
average. Each channel leaves through a two-entry skid buffer. A channel takes
a miss while its buffer has room, which a register tells, so ``miss_ready``
reaches only the buffer and never the group pick or the banks. A channel that
tg_mem holds off therefore keeps up to two misses, and both leave in the
first two cycles after ``miss_ready`` rises again.

A lane's input buffer has two entries, and its bank may take either of them,
so a request that waits for a busy bank does not hold the lane's next request
to another bank. The lane's ``req_ready`` is high while an entry is free, so a
lane can issue one request per cycle while its banks keep up. It is low while
both entries are full, while ``invalidate_busy`` is high, in reset and in the
first cycle after reset. Two requests of one lane can therefore reach their
banks out of order, and their responses can return in any order anyway.

A fill channel's ``fill_ready`` is high while its spare register is empty. A
fill whose bank is busy waits in the head, and the next fill of the channel
waits in the spare, so one bank conflict does not stop the channel.

The response and fill crossbars each carry about 520 bits per requester. Every
grant, select and load enable of these words is copied once per slice of 64
bits (SLICE_W), and each copy is built with gates of its own from the kept
request flags, so that no net drives more than one slice. The grant that moves
a bank's head drives only the bank's ``rsp_ready``, and inside the bank the
head slot's read pointer is held once per slice. The lane output register
loads in every cycle, because the response is read only with ``rsp_valid``.
A fill register takes the line whenever it can take a fill, whether one comes
or not, so ``fill_valid`` drives no wide enable.

A pulse on ``csr.invalidate`` raises ``invalidate_busy`` in the next cycle,
which stops lane requests and the lookups of the input buffers. A lookup that
its bank takes in the pulse cycle is answered before the clear, from the old
contents. The banks then drain: every
pipeline stage, response queue and MSHR must be empty, so every outstanding
miss has returned and no fill can land after the clear. Then every valid bit
and pseudo-LRU tree is cleared in one cycle, ``invalidate_busy`` falls, and
requests are taken again. Each bank registers the clear once per group of four
sets, so it is told in the last cycle of the drain. A request that waited meanwhile misses and reads
the new memory contents. A pulse while ``invalidate_busy`` is high is ignored.

Reset clears every valid bit, MSHR, queue, pointer and pipeline stage and
abandons every miss in flight. The valid bits and pseudo-LRU trees are
cleared through the same registers, in reset and once more in the first cycle
after it, which no operation reaches because every ready is low then. The tag
and data RAMs keep their contents, but
no valid bit refers to them. Every ready and valid output is low in reset and
in the first cycle after it. A fill for a miss sent before the reset must not
arrive afterwards, which holds because tg_mem is reset with the cache.

6 Pipeline model
================

model/cache_bank.m models one bank's pipeline cycle by cycle: one input
register per lane and the bank arbitration, FR with its tag word read and
write cycles and the victim chosen in the read cycle, S1 to S3, the tag RAM
with its read data, the data RAM, valid bits, replacement, the invalidate,
the MSHR table with the last-allocation bypass, the replay engine, the miss
register and the response queue with its credits. The model's queue stands
for the bank's queue and output slots together, because a response that
goes from S3 to a slot can leave in the next cycle, exactly as
from the head of the model's queue. The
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
be answered, so the bank cannot deadlock. ``make model`` was run on the
retimed bank. It explores 204,522 states and finds no error, in 66 seconds on
eight shared threads, most of it in the liveness proof.

The model leaves out reset, the query field, fairness among more than two
lanes, the second entry of each lane's input buffer, the fill channel head
and spare registers (a fill enters FR straight from memory), the miss channel
allocator and the other banks (their contention appears only as the held
queue head). The order in which a lane's two buffer entries reach the bank
is therefore not explored, which is harmless because the bank sees two
entries of one lane as two lanes with one tag each. The read data of the tag RAM is
undefined except in the cycle after a read, which is stricter than the
macro. With two lines in two ways no line is ever evicted, so replacement
under a full set is covered only by the earlier runs below.

The model picks and charges a replay in one cycle. The registered pick of
section 4 was not modelled. It adds a cycle in which the picked entry stays
FILLED and no pick is made, which the MSHR proofs of the verification plan
cover at the table's full size.

The constant EARLY_READ plants the rejected order of section 3.4, in which a
fill takes the tag word when it arrives and writes it in one slot. With the
retimed model it fails after 668 states: two fills of the set arrive in
consecutive cycles, the second writes the word that it read before the first
write, and the first fill's way is left valid without its tag. That
counterexample is the Fill pair phase of the testbench (section 7).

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
Tag word read at arrival (EARLY_READ Two fills of one set in consecutive cycles,  Fill pair
planted)                             and the first fill's tag is lost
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
Fill pair              Six ways of a set valid, then two fills of the set taken
                       from two channels in one cycle, and again in consecutive
                       cycles. All eight lines hit afterwards
Miss rate              Misses held back, then released at once: 128 spread over
                       every bank, and 32 from the four banks of one channel
                       group. The group sends at most one miss per cycle, and no
                       bank of it sends twice in a row while three or more of
                       its banks wait. Pairs that start in the first two cycles,
                       while the held channel buffers drain, are not compared
Fill rate              128 fills due together over every bank, while every lane
                       keeps reading lines that hit in the same banks
Random                 Data, exactly one response, drain, with reset
====================== ==========================================================

The bound checkers hold the properties below.

========================== =====================================================
Property                   Rule
========================== =====================================================
a_tag_free                 A lane does not reuse a tag before its response
a_response_known           Every response is for an outstanding tag, so a
                           request gets at most one response
a_invalidate_holds         No request is taken while ``invalidate_busy`` is high
a_fill_taken, a_fill_one   A channel head without a bank conflict is taken at
                           once by a bank whose FR is free, and such a bank with
                           heads takes exactly one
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
a_victim_way,              The one-hot victim matches the victim's way number, and
a_victim_valid             the lowest invalid way of the set is the victim whenever
                           the set has one
a_reset_clear_quiet        No operation reaches S0 in the first cycle after reset,
                           while the valid bits are still being cleared
a_one_pending_per_line     No two pending MSHRs hold one line
a_waiter_bounds            A busy MSHR has 1 to MSHR_WAITERS waiters, a free one none
a_queue_room               The response queue is never pushed when full
a_credit_count             The credit register equals the lookups and replays in
                           S1 to S3, the queue and the output slots
a_rsp_hold                 A bank's head response holds until the crossbar takes it
a_fill_pending             A fill finds its MSHR pending
========================== =====================================================

The tests in dv/cache/tests.list run the default build with 8 lanes, a 64 KiB
build with 8 lanes, LANES = 1 and 2, and the pnr build. The testbench also
builds and passes in Verilator with assertions on.

8 Timing and rates
==================

8.1 Synthesis
-------------

The table below gives the results of ``make synth SYNTH_TOPS=tg_cache`` on the
default build at the slow corner, each on the commit named: before the
retiming, after it, and after each step of the later timing changes. The
unit's ports carry the half-period budget of the synthesis notes. Every run
has 80 macros. Slacks are in ps.

======= ========= ========= ======== ========= ================================
Commit  Cells     Registers Estimate Netlist   Worst netlist path
======= ========= ========= ======== ========= ================================
726794d 512,939   105,217   -837.0   -1,114.5  ``fill_valid`` of one channel to
                                               ``fill_ready`` of another
519ad78 524,110   119,061   63.0     -170.3    Registered victim into the tag
                                               word's write data
9026010 520,390   119,597   44.0     -299.6    Crossbar grant through a bank's
                                               ready into its output register
14221fc 545,524   127,997   19.0     -186.2    Crossbar grant through a bank's
                                               ready into its output skid buffer
d00d746 542,245   128,093   2.0      -290.3    Crossbar grant through a bank's
                                               pop into its head lane register
7be555a 567,950   130,557   11.0     -828.7    Reset port and the invalidate
                                               into 256 clear registers
74c5a3d 568,106   130,573   20.0     -326.0    MSHR states through the replay
                                               pick into the replay mask
======= ========= ========= ======== ========= ================================

The macros are 64 fakeram7_256x256 for the data and 16 fakeram7_64x256 for
the tag words. The changes of the retiming, and the paths that each removed,
are listed below.

================================== =============================================
Change                             Path removed
================================== =============================================
Fill channel head and spare        ``fill_valid`` of one channel through the bank
registers                          arbitration to ``fill_ready`` of another
                                   (-1,114.5)
Bank output register, one-hot      One bank's queue head through a lane's round
round robin per lane               robin into another bank's queue (-832.0)
Two-entry lane input buffers       The bank round robin to ``req_ready``
                                   (-632.2)
Victim chosen in the read cycle    The fill's set through the 64-set select and
                                   the tree walk into every set's valid bits
                                   and tree (-448.8)
Replay pick by mask, one-hot copy  The replay pointer through a rotating
                                   16-entry search into the replay registers
                                   (-362.2)
Credit count in a register         The credit sum into the issue choice and the
                                   valid bit snapshot
Invalidate taken from the          ``csr.invalidate`` into the valid bit
registered state only              snapshot (the estimate's latest path)
Fill ready from its own register   The spare register's select fan-out into
                                   ``fill_ready`` (the estimate's latest path)
Miss channels pick per group,      The rotation through the group select and
gated by the serving channel       the bank round robin into the banks' miss
                                   registers (-324.8)
================================== =============================================

The later timing changes, and the paths that each removed, are listed below.

================================== =============================================
Change                             Path removed
================================== =============================================
Victim held once per use, and the  The registered victim into the tag word's
fill's valid bit set from the      write data over six nets of 47 to 96 loads
set's own bits                     each (-170.3)
Miss channel skid buffers          ``miss_ready`` through the group pick into
                                   the channel registers and the banks (-102.8
                                   from the port)
Valid bits and trees cleared from  The reset port through a shared enable of
a register of the reset            every set's valid bits (-115.6 from the port)
Two output slots read in turn,     The crossbar grant through a bank's ready
head lane and valid in registers   into its output register and queue (-299.6),
                                   and, with a skid buffer in its place, into
                                   the buffer's 1,046 data loads (-186.2). The
                                   grant still reaches the pop, as below
Crossbar selects and enables       The grant's 463 loads behind the banks' pop
copied per 64-bit slice, head      and the pop's 396 loads into the head lane
slot pointer kept per slice,       register (-290.3), and the fill channel head
lane output register without an    into the fill register (-149.8)
enable
Valid bits read in S1 from a set   A lane buffer entry through the bank round
copy per way                       robin and the set select into the valid
                                   bit snapshot (-158.1)
Valid bit clear registered per     The reset and invalidate registers' loads
group of four sets, with a         of every set's valid bits and tree. The
register per bank in front         first form, with the reset port and the
                                   drained flag straight into the group
                                   registers, missed by 828.7 ps on 256 loads
================================== =============================================

The unit meets the clock by the estimate in every run since the retiming and
misses it in the netlist figure in every run. The final run (commit 74c5a3d)
meets the estimate by 20 ps and misses the netlist figure by 326.0 ps. The
crossbar grant, whose 463 loads set the figure of commit d00d746, now drives
only the banks' ``rsp_ready``, and the response and fill paths meet the clock
in the netlist with at least 116 ps to spare. The worst paths are now the MSHR table's replay pick, from the
entry states through the round robin into the replay mask and the copied
entry (-326.0 to -129.6), whose grant drives the entry select of 73 and 77
loads, and a lane buffer entry through the bank round robin into a bank's
credit count (-149.7). The replay pick could take the same slice copies as
the crossbars. It was not changed, so it stands as the unit's remaining path.

In the netlist of commit 74c5a3d no register of the unit drives more than 96
loads. The registers above about 64 loads are the registered victim path of
a fill (up to 96 loads, read by the tree update of every set) and the way of
the operation in S2 (up to 84, read by the pseudo-LRU touch of every set).
Neither is among the 3,000 worst endpoints of the netlist, and both were
left as they are.

8.2 Rates
---------

The table below gives the rates that cache_lane8_1 measures in the default
build (``make test TEST_LISTS=dv/cache/tests.list``), with the phase of
section 7 that measures each. The misses and fills of the rate phases are held
back and released at once. The first cycle's burst of fills is not counted,
nor are the misses of the first two cycles, which the channel skid buffers
held.

=============================================== ===================== ==========
Figure                                          Measured              Phase
=============================================== ===================== ==========
Misses per cycle, from every bank               4.00                  Miss rate
Misses per cycle, from one channel group        1.00                  Miss rate
Fills per cycle, to every bank                  2.95                  Fill rate
Hit latency, idle bank                          6 cycles              Hit latency
Hit latency under fills                         9.1 mean, 26 at most  Fill rate
=============================================== ===================== ==========

The miss channels carry four misses per cycle when the misses come from all
four groups and one per cycle when they come from one group, as section 5
gives. The fills reach 2.95 per cycle rather than four because the memory
agent picks due fills at random, so two channels often hold fills for one
bank, and a bank installs one line every two cycles. A hit waits behind each
fill of its bank, which holds S0 for two cycles.

A waiter's response costs one more pass through the pipeline after its fill,
so a waiter is answered about eleven cycles after its fill is taken, and the
waiters of one MSHR leave one per cycle.

8.3 Seek-bound rate
-------------------

``top_default_seek_rate`` with ``+CACHE_MONITOR`` prints the cache's misses,
RETRY responses and outstanding misses in windows of 2,500 cycles from the
first miss. The table below compares the run before the bank fold of section
1 with the run on the retimed cache with the fold, after the merge of the
other units at commit 1b70cab. Outstanding misses are counted at the read
ports.

============================ ========== ========= ============ ===========
Cycles from the first miss   Misses per RETRY per Outstanding  Line reads
                             cycle      cycle                  per cycle
============================ ========== ========= ============ ===========
Without fold, 0 to 5,000     0.67       1.47      110
Without fold, 5,000 to       1.20       1.44      202
40,000
Without fold, whole run      0.99       1.13      167          0.986
With fold, 0 to 2,500        1.05       2.28      170
With fold, 2,500 to 37,500   1.24       1.49      209
With fold, 37,500 to 49,819  0.54       0.09      93
With fold, whole run         1.06       1.19      178          1.049
============================ ========== ========= ============ ===========

The bottleneck was found in this order. While every context has work, about
200 of the 256 MSHRs wait on a read port round trip of about 169 cycles, and
an MSHR monitor run by hand (not part of the testbench) showed 3.6 of the 16
banks with all MSHRs busy on average, which is the RETRY rate of the table.
Without the fold the first 5,000 cycles ran at 0.67. The neighbor lists of
the test all have 1,024 entries, so they start 64 lines apart, and with the
bank taken from bits [3:0] the first gallop probes of every context met in
the same few banks. A monitor of the RETRY causes showed that, after the
first 750 cycles in which waiter lists overflowed on the shared offset
lines, every RETRY came from a bank with all MSHRs busy while fewer than 100
misses were outstanding in the whole cache. The fold removed that start,
and it also raised the rate while every context has work from 1.20 to 1.24,
because fewer banks fill.

The rate of the whole run is now held down by its last 12,300 cycles, a
quarter of the run, in which the root keys run out and fewer contexts have a
seek in flight. A root key takes about 9,000 cycles here, by the count of
eight seeks of about six round trips each. A probe of the work item
handshakes, run by hand on the run without the fold, showed the 1,024 keys
handed out one per item, the last at about cycle 40,400. The costs of section 8.2 do not limit the rate. Over the
whole run the miss channels carry about one miss per cycle against four,
fills hold S0 in 2 of every 16 bank cycles, and the two-entry lane buffers,
which let a lane's request pass one held by a busy bank, raised the figure
from 0.977 to 0.986 and no further. The target of 1.2 is therefore missed
while the last keys run alone, and meeting it needs more misses in flight
per context at the end of a query or a shorter round trip, not a faster
cache.

With ``+SPLIT_MONITOR`` the same test also prints, per window of 2,500 cycles
from the first read request, the line reads, the idle contexts, the
dispatcher's split hand-out and every split request with its outcome. On the
current design the run reads 43,615 lines in 39,317 cycles, 1.109 per cycle.
The root range is used up at cycle 31,389, and the windows from there on are
listed below (the first row covers only the last 1,111 cycles of its window).

================ =========== ============== ========== ========== ===========
Cycles           Line reads  Idle contexts  No donor   Requests   Accepted
                 per cycle   of 256         (cycles)
================ =========== ============== ========== ========== ===========
31,389 to 32,500 1.286       7.1            1,028      15         0
32,500 to 35,000 1.082       66.6           2,500      0          0
35,000 to 37,500 0.347       196.5          2,500      0          0
37,500 to 39,449 0.041       248.8          1,877      0          0
================ =========== ============== ========== ========== ===========

A lane advertised a donor in only 83 cycles of the first window, and the 15
requests sent then were all refused by the donor for want of work. Six of
those donors were resolving a block that held two or more open candidates.
No lane advertised a splittable context in 7,905 of the 7,988 cycles in
which the query asked for splits, nor in any cycle after 32,500, so the idle
contexts rose to 249 with no request sent. The last row runs to the end of
the simulation, past the last read at 39,317. Each
context on its last root key holds one driver block of 8 candidates, which
the split rules of the architecture (section 9.2) do not hand over. The
per-lane request limit, the spacing of requests and the fill operations did
not come into play, because no split got that far.

Up to the range's end the run reads about 38,540 lines in 31,389 cycles
(about 1.23 per cycle), and the remaining 5,080 or so take 7,928 cycles (0.64
per cycle). The split at cycle 31,389 falls inside a window, so its reads are
apportioned by the window's mean. The target of 1.2 over the whole run allows the tail 4,957 cycles,
or 1.03 reads per cycle. Splitting inside the block being resolved (the BLOCK form
of the lane datasheet, section 12) was then built, with the donor chosen
among the contexts between operations. The same run then reads 43,628 lines
in 37,065 cycles, 1.177 per cycle. From cycle 32,500 to 35,000 it reads
1.177 per cycle with 132 splits accepted, and in its last 2,200 cycles 0.32,
with 195 contexts idle and no donor advertised in 2,075 of them. The
hand-overs then take 151 cycles on average (hold 29, register 14, send 81,
fill 29, first read 4). The hand-over within the donor's lane was not built
then.

The hand-over time of accepted splits was taken from
``top_default_split_storm_s8`` with ``+SPLIT_MONITOR``, where the lines
mostly hit. The phases are listed below, each counted from the end of the
one before, and the whole runs from the donor lane's request to the
recipient's first line read.

========================== ====================================================
Phase                      Mean cycles over 1,753 hand-overs
========================== ====================================================
Hold (donor's operation)   22
Register (to ``reg_ack``)  13
Send (beats to the reply)  94
Fill (reply to last fill)  28
First read                 11
Whole hand-over            159, at most 415
========================== ====================================================

Of 2,885 requests in that run 1,132 were refused: 991 for want of work (371
of them while the donor resolved a block with two or more open candidates),
133 for a driver gallop and 8 because the lane's summary no longer showed a
donor.

================================
Tanager-WCOJ read port datasheet
================================

1 Design
========

tg_mem owns the four AXI4 read ports to graph memory. It takes line reads from
three kinds of requester, gives each read a tag on one of the ports, and routes
every returning beat by its tag. Cache misses are single-line bursts whose line
returns on a fill channel. The command unit reads descriptor and plan lines one
at a time. Each lane can open two prefetch streams, which tg_mem reads in bursts
of up to BURST_MAX lines into the lane's stream buffers and hands back in list
order.

Each port has PORT_TAGS tags, and every outstanding burst holds one tag, which
is its ARID. A request goes to the port with the most free tags. Space for
every beat is claimed before the AR is issued: a stream buffer slot, a command
landing slot, or a place in the port's fill landing buffer. The R channels
therefore drain at one beat per cycle per port, except when the cache holds
off a fill channel long enough to fill its landing buffer.

The unit is split into the modules below.

================= =============================================================
Module            Contents
================= =============================================================
tg_mem            Input FIFOs, stream candidate choice, beat routing, open
                  registers, bursts in flight per query
tg_mem_alloc      Port ranking and the assignment of requests to ports
tg_mem_port       Held request, tags, AR skid buffer, tag table, read data
                  pipeline, landing
tg_mem_stream     One stream: burst sizing, partitions, order FIFO, reader
tg_mem_cmd        Command landing slots and responses
tg_mem_pkg        Derived sizes and internal records
tg_mem_chk        Bound checker of the unit ports, testbench only
tg_mem_stream_chk Bound checker of each stream, testbench only
================= =============================================================

2 Ports and sizes
=================

The unit connects through the interfaces below, through the flat read
master ports of tg_top, each an array over READ_PORTS ports, and through a flat
quiet flag per query.

==================== ========= ==============================================
Port                 Modport   Use
==================== ========= ==============================================
fill                 mem       READ_PORTS miss channels in, READ_PORTS fill
                               channels out
cmd_rd               mem       Command line reads and their responses
stream [LANES]       mem       Stream open and close, two data channels per
                               lane
read_count           mem       One read count per port and cycle
quiet [QUERIES]      -         No counted burst of the query in flight
                               (section 3.4)
m_axi_ar*, m_axi_r*  -         Four AXI4 read masters, 512-bit data
==================== ========= ==============================================

The sizes below are derived from the package.

============== ======================= =======================================
Name           Value                   Meaning
============== ======================= =======================================
PART_LINES     STREAM_LINES / 4        Lines of one stream buffer partition
ORDER_DEPTH    STREAM_LINES / 4        Bursts recorded per stream
LAND_DEPTH     4                       Fill landing buffer, beats per port
GEN_W          2                       Stream generation bits
CMD_READS      8                       Command landing slots
============== ======================= =======================================

3 Request path
==============

3.1 Requesters
--------------

Each miss channel and the command unit enter through a two-entry FIFO, and the
streams through a registered candidate, so the port choice sees only flops. A
take moves only the FIFO's read pointer, so the assignment drives no wide
load. The table lists what each requester asks for.

=============== ============================== ========================= ======
Requester       Burst                          Space claimed             Counted
=============== ============================== ========================= ======
Miss channel p  One line                       Landing buffer of the     Always
                                               port (drained by the
                                               cache)
Command unit    One line                       One of CMD_READS slots    When
                                                                         counted
Stream          1 to BURST_MAX lines, never    PART_LINES partition of   Always
                across a 4 KiB page            the chosen port
=============== ============================== ========================= ======

A stream burst is sized as the smallest of BURST_MAX, the lines left to
request, and the lines left in the current 4 KiB page. One stream candidate is
offered per cycle, chosen round robin among the streams with a request. A
stream whose request is held as the candidate takes no part in the next
choice, so each request is computed from settled state. A candidate is held
for one cycle, whether or not it is placed, so a stream whose partitions have
room only on busy ports never holds back the other streams. A placed burst
reaches its stream's counts a cycle after the placement, together with the
generation it was placed under, and the stream stays out of the choice until
then. A burst whose stream was closed in between only counts as in flight for
its old generation. One stream therefore places at most one burst every four
cycles.

The round robin keeps a mask of the streams above the last winner instead of
a pointer, so the choice is a one-hot grant built from prefix ORs, and the
candidate is copied through an AND-OR select of that grant. The order is the
same as that of a pointer to the stream after the winner.

The line and the count that follow a placed burst are formed a cycle ahead,
because the stream's state holds still from its request until the burst
reaches it. Only the low LEN_W + 1 bits are added to the burst length. The
high bits take the carry or borrow through a select between the high part as
it stands and its increment (for the line) or decrement (for the count),
both registered a cycle earlier still, so no path holds a 42-bit carry chain.

3.2 Port choice
---------------

A port is usable when it has a free tag and no request of the port waits on a
full AR skid buffer. The free tag count of a port leaves out the tag of a
request that was placed but has not yet entered the skid buffer.

The port choice takes two cycles. In the first, the ports are ranked, usable
ports ahead of the others, then by free tag count, and equal counts are
ordered by a pointer that rotates every cycle. The port at each rank and
whether it was usable are registered. In the second, the requests are placed
on the registered ranks, and a rank is open only while its port is still
usable in that cycle. A port whose count or readiness changed in the last
cycle may therefore rank one place off, which changes only the balance
between ports, and a port that has just become usable is placed on a cycle
later.

In one cycle up to four requests are placed, one per port. The miss channels
and the command unit are taken in a rotating order and placed on the ranks in
order. A request whose rank is not open waits for the next cycle, and the
requests behind it keep their ranks. The stream candidate is placed first on
alternate cycles and last otherwise, so busy miss channels cannot starve
prefetch. A stream burst may only go to an open rank whose port's partition
has room for the whole burst, and it takes the best such rank that is left.

The requester's handshake completes in the cycle of the placement, and the
port only notes that it was chosen. The head of every requester and the
assignment are registered in every cycle, so the port builds its request in
the next cycle from flops. Then, or as soon as the AR skid buffer has room,
the lowest free tag of the port becomes the ARID, the tag table entry
(destination, and for a stream its partition slot and generation) is
written, and the AR enters the skid buffer, which drives it with ARSIZE = 6
and ARBURST = INCR. A request that finds the skid buffer full waits in the
port's held register, so a port holds up to three ARs while ARREADY is low.
A miss presented at cycle t can be on ARVALID at t+3.

3.3 Read counts
---------------

In the cycle an AR is accepted, ``read_count.valid[p]`` is high and
``read_count.count[p]`` holds the query and the number of lines of the burst.
A command read with ``counted`` low is not reported.

3.4 Reads in flight
-------------------

``quiet[q]`` is low while a counted burst of query q is in flight, and tg_top
ANDs it into the quiet flag that tg_cmd waits for before it writes the
query's completion record. The bursts of a closed stream count until their
last beat, although the beats are dropped by generation. A command read with
``counted`` low belongs to no query and does not count.

A count per query holds the bursts between their arrival at a port and their
last beat. A port reports the query of a counted request in the cycle the
request arrives from the assignment, and the query of a counted burst when its
last beat leaves the first stage of the read data pipeline. The tag table
holds the query and the counted flag beside the destination for this. The
sums over the ports are registered before they reach the counts, and
``quiet`` is a register formed from the counts, the registered sums, the
requests arriving in that cycle and the stream candidate. The timing of
``quiet[q]`` is listed below.

======================================== ==========================================
Event                                    quiet[q]
======================================== ==========================================
Stream candidate of q held (cycle t)     Low at t+1
Counted request of q arrives at its port Low from t+1
(cycle t)
Last beat of q's last burst accepted     High at t+4 if nothing else of q is in
(cycle t)                                flight
======================================== ==========================================

A stream burst can be placed in the cycle after its stream's close (section
5.3), while its candidate is held. ``quiet`` of its query is then low from
the second cycle after the close, when the lane's own quiet flag, which
follows the return of the merge context, is still low.

4 Read data path
================

Each port has a two-stage pipeline. The accepted beat is registered together
with a read of the tag table. In the next stage the beat counter of its tag
gives the beat's place in the burst, and the tag is freed on RLAST. The
routed beat then goes to its destination.

================= ============================================================
Destination       Action on the beat
================= ============================================================
Miss              Pushed into the port's landing buffer, which drives fill
                  channel p with the miss's bank and mshr
Command           Written into its landing slot
Stream            Registered once more, then written into the partition slot
                  if the stream's generation matches and the stream is active,
                  otherwise dropped
================= ============================================================

A fill leaves on the fill channel of the port that returned it, four cycles
after its beat was accepted. The landing buffer drains through a two-entry
skid buffer, so the fill channel is driven from flops and the cache's
``fill_ready`` only gates a registered valid. The landing buffer holds
LAND_DEPTH fills, and the two pipeline stages count against it because a beat
is known to be a fill only after its tag lookup. RREADY of a port is low exactly when the landing buffer
count plus the beats in the pipeline reach LAND_DEPTH. With every fill channel
ready RREADY never drops. It drops only when the cache holds off a fill
channel, which it does when two fills meet on one bank.

A stream beat takes one more register stage before its partition. Its line is
held once per port, and its slot, generation and last flag are held by every
stream for each port, so that no flop drives the present bits and write ports
of all the streams.

RRESP SLVERR or DECERR sets the error flag of the line, which reaches the
requester as ``fill.err``, ``rsp.err`` or ``data_err``. Nothing else changes:
the tag is freed, the line is counted, and for a stream the next lines follow.

5 Stream prefetch
=================

5.1 Buffers
-----------

Each stream has STREAM_LINES lines of buffer, split into four partitions of
PART_LINES lines, one per read port, each a 1R1W RAM through
``tg_ram_1r1w``. A beat is always written into the partition of the port that
returned it, so beats of one stream arriving on several ports in the same
cycle never compete for a write port. Each partition is a ring that is filled
and emptied in list order. An order FIFO of ORDER_DEPTH entries records the
port and length of every issued burst, and the reader walks it to read the
lines back in list order. A present bit per slot tells the reader that the
line has landed.

5.2 Delivery
------------

The reader reads at most one line per cycle per stream into a three-entry
output FIFO. A partition reads its RAM at a copy of its read pointer in every
cycle in which the order FIFO's head names it, whether or not the line is
taken, so neither the pointer that the reader looks up nor the read decision
drives the macro pins. The output FIFO drives ``data_valid``, ``data`` and
``data_err``. A read needs room for its own line and for the line of the read before it, counted
without the delivery of the same cycle, so ``data_ready`` reaches only the
FIFO and never the reader. A line is
delivered when ``data_valid`` and ``data_ready`` are both high, and the lines
of a stream are delivered in list order. When the lines have landed, a stream
delivers one line per cycle with ``data_ready`` held high, independently of the
other stream of its lane. A read clears its present bit and frees its
partition space one cycle after the read, so the read decision drives neither
directly. A stream ends when its last line is delivered.

5.3 Open and close
------------------

Each lane has one open register. ``open_ready`` is high exactly when that
register is empty, so it comes from a flop and not from the stream that the
open names. An accepted open waits in the register until its stream is idle,
no lines of a close remain in its FIFOs, and no burst of its current
generation is still in flight. It then takes effect, and the register is free
again in the next cycle, so a lane can place one open every two cycles. A
close of the named stream while its open waits cancels the open. An open with
zero lines is accepted and leaves the stream idle. Asserting ``close[s]`` for
one cycle abandons stream s. The close is registered before it reaches the
stream and the port choice, so that no unit port drives the stream's counters
or the tag tables. The registered close is held three times, once for the stream's
control, once for the pointers and once for the counts and line flags that
it clears. The open register loads each quarter of itself under its own
inverted copy of its flag, so none of these flags drives the whole register. In the cycle after the close ``data_valid[s]`` is low, the
generation advances and the lines in flight are received and dropped. A line
offered in the cycle of the close itself must not be taken. A burst placed in
the cycle after the close still belongs to the old generation, so its lines
are dropped as well. The order and output FIFOs are drained within
ORDER_DEPTH cycles, during which ``data_valid`` is low. A close on an idle
stream only advances the generation. A close of the stream named by a waiting
open cancels the open a cycle later, and an open that takes effect in the
cycle of the close is undone by the close.

Four generations are used. A closed stream can come back to the generation of
bursts still in flight after four closes. Beats are therefore taken only while
the stream is active, and a reopen waits until no burst of the new generation
is outstanding.

6 Command reads
===============

A command read is placed only when one of the CMD_READS landing slots is free.
The slot records the command tag. A landed line is answered on ``rsp_valid``
one cycle after it lands, one response per cycle in round-robin slot order,
and the slot is freed when answered. The command unit must accept every
response.

7 Reset
=======

Reset is synchronous. It abandons every burst, tag, stream and slot, because
the AXI peers are reset with the block. While ``rst_n`` is low every VALID and
READY output of the unit is low. In the first cycle after reset the input
FIFOs are not yet ready, so a request presented then is accepted one cycle
later, and no port is ranked usable before the second cycle after reset.

8 Storage
=========

The storage of the unit is listed below for the default build.

================================ ============================= ==============
Storage                          Size                          Built from
================================ ============================= ==============
Stream partitions                16 streams x 4 x 32 x 513 bit tg_ram_1r1w
Tag tables                       4 x 64 x 27 bit               tg_ram_1r1w
Input FIFOs                      5 x 2 requests                Flops
Requester head copies            4 misses, a command read and  Flops
                                 a stream burst, about 350 bit
Port ranks                       4 x 3 bit                     Flops
Held requests                    4 x 72 bit                    Flops
Landing buffers                  4 x 4 fills                   tg_fifo
Fill skid buffers                4 x 2 fills                   tg_skid
Stream beat registers            4 x 513 bit, and 16 streams   Flops
                                 x 4 x 8 bit
Open registers                   8 opens                       Flops
Order FIFOs                      16 x 32 x 5 bit               tg_fifo
Output FIFOs                     16 x 3 x 513 bit              tg_fifo
Command landing slots            8 x 513 bit                   Flops, four
                                                               write ports
Bursts in flight                 4 queries x 9 bit, with       Flops
                                 4 x 2 x 3 bit of sums
================================ ============================= ==============

9 Verification
==============

The checker ``tg_mem_chk`` is bound from the testbench file list. Its
properties are listed below.

===================== =========================================================
Property              Rule
===================== =========================================================
a_ar_stable           AR payload holds while ARVALID waits for ARREADY
a_r_stable            R payload holds while RVALID waits for RREADY
a_ar_shape            ARSIZE 6, INCR, aligned address, at most BURST_MAX beats
a_ar_page             No burst crosses a 4 KiB page
a_id_unique           No ARID is reused while its burst is outstanding
a_tag_limit           At most PORT_TAGS bursts outstanding per port
a_r_known, a_r_last   Every beat belongs to an outstanding burst, RLAST on the
                      last beat
a_rready              RREADY low only when the landing buffer is full
a_miss_new            A miss is never issued for an MSHR that is waiting
a_fill_once,          Every fill answers a waiting miss, never two in a cycle
a_fill_apart
a_miss_answered       Every miss is answered within 4,096 cycles
a_reset_quiet         Every VALID and READY output is low in reset
a_quiet_reads         quiet[q] is low while a counted burst of q is outstanding
                      on the AXI ports, counted from the cycle after its AR is
                      accepted until its RLAST is accepted
a_r_fields_known,     Accepted beats, misses and fills carry known IDs, banks,
a_miss_known,         MSHRs and flags
a_fill_known
===================== =========================================================

The FIFO and skid buffer checkers of the shared wrappers are bound in the
unit test as well, so the landing buffers' handshakes are checked there.

The stream checker ``tg_mem_stream_chk`` holds a waiting line stable unless the
stream is closed, requires an idle stream to hold no present bit, starts an
open only when its stream can take it, and bounds the partition, order and
in-flight counts.

The testbench ``tb_mem`` drives the four ports from an AXI4 read slave model
with a latency of 120 to 200 cycles, random AR and R backpressure, and R beats
picked at random among the due bursts, so bursts of different IDs interleave
and complete out of order. Lines in one address region answer SLVERR or
DECERR. The data of a line is a hash of its address, so every fill, command
response and stream line is checked against the image. Agents for the miss
channels, the command unit and the streams issue random traffic, hold off fill
channels and stream data at random, and close streams in mid-flight. The test
checks the read counts of every accepted AR, that every miss is answered
exactly once, a reset under traffic, and a request in the first cycle after
each reset. A directed run closes stream 0 of lane 0 four times within its
first latency, so the fifth open lands on the generation of bursts still in
flight, and requires that the open waits in the open register and that none
of their lines appear.
Another directed run fills both streams of lane 0 and then requires one line
per cycle per stream. A third presents a miss on every channel in every cycle
at 120 to 200 cycles of latency. It measured 1.53 fills per cycle, which is
256 misses in flight over the mean round trip. The four ports hold 256 tags,
and the cache has as many MSHRs.

A directed run holds ARREADY low on ports 1 to 3 and opens a stream that is
never read on lane 0, and on lane 1 where the build has one, so that their
bursts fill the request registers and AR skid buffers of those ports and
only port 0 stays usable. A probe stream of 64 lines on each lane must then be
read in full through port 0 within 4,000 cycles. A stream burst placed on any
rank but the best (mutant M27) or a candidate that waits for a busy port stalls
every probe.

The bandwidth run opens two streams of 1,024 lines on each of four lanes at a
fixed latency of 160 cycles with no backpressure. Each lane takes one line per
cycle from its streams in turn, as the merge engine would. Use is counted from
the first AR to the last R beat and printed against the requirement's target
of 70%. It does not fail the test, and the top-level streaming test is the
measure of the target. In the default build the three seeds of the test list
gave 79.6% to 84.1%. The figure moves by several points with the order in
which the memory model returns due bursts, so eight more seeds were run on
the two-cycle port choice alone, giving 84.3% to 89.6%, against 81.6% to
89.9% for the same seeds before it. Every port must carry at least one sixth of the beats of
this run. The pnr build (64 stream lines) and the one and two lane builds run
the same test with fewer lanes, where the figure is reported but the target
does not apply.

The test also builds in Verilator, where one seed of an earlier state of the
unit reached every line of its RTL. Line coverage has not been collected
since. mem_seed1 and mem_pnr passed in Verilator (``make test-verilator``)
before the two-cycle port choice and were not run in Verilator since.

10 Synthesis
============

The unit is synthesized alone at the slow corner with the block's SDC, which
gives 870 ps to the ports that face other units and 435 ps to the AXI ports
and the reset. The table below lists the runs of ``make synth
SYNTH_TOPS=tg_mem`` on the default build, each on the commit named, with the
worst path of its netlist figure. Slacks are in ps.

======= ======= ========= ======== ========= ====================================
Commit  Cells   Registers Estimate Netlist   Worst netlist path
======= ======= ========= ======== ========= ====================================
4a44ed7 246,640 59,627    3.0      -377.6    Free tag counts through the port
                                             ranking into the tag table
c18d762 248,225 59,928    0.0      -191.3    Open register through the open's
                                             fire into the stream counts
9189c8c 247,993 60,273    -17.0    -214.8    Order FIFO head through the present
                                             bits into the FIFO flags
9f5b9d8 247,213 60,276    -26.0    -264.0    Offered burst through a 42-bit
                                             ripple add into the next line
7e8ff58 250,210 61,588    3.0      -195.6    Port's request flag through the
                                             assignment into the free tag
                                             counters
3a710b7 281,272 69,828    3.0      -265.2    Port's request flag through the
                                             assignment into the free tag
                                             counters
cdcc321 284,911 70,166    5.0      -118.8    Stream's next line through a 42-bit
                                             add into the line after the burst
ad4c812 281,379 71,409    4.0      -133.7    The allocator's source pointer
                                             through the assignment into a
                                             port's free tag count
ff9ce78 281,645 71,417    6.0      -79.6     Stream's next line through the
                                             increment of its high bits
======= ======= ========= ======== ========= ====================================

The changes and the paths that each one removed are listed below.

=================================== ==========================================
Change                              Path removed
=================================== ==========================================
Port order registered a cycle ahead The free tag counts through the ranking
as a matrix                         compares (-377.6)
Requester heads and the assignment  The assignment through the request select,
registered, the port builds its     whose selects drive 79 to 252 loads, into
request a cycle later               the tag table and the AR skid buffer
                                    (-184.0)
Idle stream loads the waiting open  The open's fire into every count of the
                                    stream (-191.3), and the reset into the
                                    count of lines left (-145.6)
Placed burst reaches its stream a   The assignment into the stream's write
cycle later                         pointers (-172.3)
Partition next slot looked up from  The order FIFO head through the present
flops, FIFO flags chosen by push    bits and the FIFO count adder (-214.8)
and pop
Next line and count after the       The 42-bit and 40-bit ripple adds behind
burst summed a stage ahead, read    the offered burst (-264.0), and data_ready
room compared on flops              through the read room adder into the read
                                    pointers (-142.8 from the port, -127.8
                                    once compared on flops)
Free tag counts summed before the   data_ready into the read pointers (-127.8
take, three-line output FIFO        from the port). The assignment into the
                                    free tag counters remains (-195.6, then
                                    -265.2)
Port ranks and their usable flags   The assignment's 33 cells from a port's
registered a cycle ahead, the       request flag through the ranking, the
present ready only closes a rank    stream placement and the slot compare
                                    (-265.2). A run of this change alone gave
                                    -213.1, with the assignment into the miss
                                    skid buffers' data enables of 52 and 54
                                    loads at -176.0
Two-entry input FIFOs in place of   The assignment into the input buffers'
the miss and command skid buffers   data enables (-176.0)
Partition macros read from a copy   A stream's read pointer through the
of the read pointer, enabled by     present bits and the read decision, whose
the order FIFO's head alone         nets of 62 and 52 fF include the macros'
                                    pins, into the read pointer (-213.1)
=================================== ==========================================

Every run misses on the netlist figure. The runs of commits 9189c8c and
9f5b9d8 also miss the estimate, by 17 and 26 ps, on a path from the reset
port through the gating of a unit output (``cmd_rd.rsp_valid``,
``fill.fill_valid``), which keeps the outputs low in the first cycle of
reset. That path is one gate between the two port budgets, and the
estimate's buffering of the reset's wide fan-out sets its figure. The runs
of commits 7e8ff58 and 3a710b7 meet the estimate by 3 ps, on the stream output
FIFO's read select into the lane's data port.

Commit 3a710b7 missed the netlist figure by 265.2 ps on the assignment
itself, a path from a port's request flags through its ready, the count of
usable ports, the requester positions, the stream placement and the slot
compare into the take of another port, about 33 cells of small fan-out. The
port choice now takes two cycles (section 3.2), and the assignment's last
path, from a port's request flag through its present ready, the open ranks,
the requester positions and the take into another port's free tag count, is
at -112.7 ps. Synthesis merges the take into the free tag adder there, so the
count's two sums no longer end before the take.

The final state (commit cdcc321) meets the estimate by 5 ps and misses the
netlist figure by 118.8 ps. Its worst path is the stream's line after the
burst, a 42-bit sum that synthesis builds as a ripple chain because the
estimate finds time for it. The next paths are the close register through the
stream candidate choice into the candidate register (-113.7) and the
assignment into the free tag counters (-112.7). These three were left as
they are after the two rounds of change above. In the netlist of commit
cdcc321 the flag of each lane's open register drives 87 to 89 loads and one
stream's close register 67, above the limit of about 64 that the cache holds
to. The pnr build of the unit has not been synthesized.

Two later changes to the read port shorten the assignment's heads. The
request is selected and loaded by a copy of the port's take register, so the
take register drives only the port's control, where on ``ad4c812`` it drove
82 to 89 loads and its paths into the free tag counts missed by up to 129.9
ps. Whether a free tag is left is a register beside the count, set from the
two sums that the take chooses between, so the port's ready no longer starts
with a compare of the count. On commit ``ff9ce78`` the unit meets the estimate
by 6 ps and misses the netlist figure by 79.6 ps, on the increment of a
stream's next line above its low bits, which synthesis builds as a ripple
chain. The stream candidate's round robin from the close register follows at
-67.0 ps, and the assignment from a take register into another port's free
tag count is at -1.1 ps.

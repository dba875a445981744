====================================
Tanager-WCOJ control units datasheet
====================================

1 Design
========

Three units control the queries. tg_regs is the AXI4-Lite register slave. It
holds the host's settings, the doorbells and the counters, and it raises the
interrupt. tg_cmd fetches descriptors, checks them and their plans, allocates
query slots, broadcasts the plans, and runs the end of every query up to its
completion record. tg_err keeps the status of each running query, turns the
first error or host abort into a kill for that slot, and holds the kill until
the slot is freed.

A query moves through the three units as follows. The host writes DESC_PROD,
and tg_regs passes it to tg_cmd. tg_cmd reads the descriptor and the plan
through tg_mem, checks every field, takes the lowest free slot, broadcasts the
plan records and raises the slot's active bit. When tg_disp reports the slot
drained, or when tg_err has killed it and every unit reports it quiet, tg_cmd
asks tg_out to flush the query. Once every unit reports the slot quiet, it
writes the completion record through tg_out's write port, advances CMPL_PROD
and frees the slot. tg_regs counts the slot's
cycles and line reads for the whole time and raises IRQ_STATUS.COMPLETION.

Every stage holds at most one 32-bit add or compare. Wider adds (the 64-bit
counters and the 42-bit ring line addresses) are split into registered halves.
The plan line address counts in its low four bits only. A plan carries out of
them at most once, and then the upper bits take the plan base's upper bits
plus one, which were formed while the descriptor was checked.
No state machine here limits a specified throughput: descriptors are fetched
one at a time, but the plan lines of a descriptor are all in flight together.

2 tg_regs
=========

2.1 Ports
---------

The ports are listed below. The register map is the interface datasheet's,
section 5.

=========== ===================== ======= =====================================================
Port        Type                  Dir     Description
=========== ===================== ======= =====================================================
clk         logic                 in      Clock
rst_n       logic                 in      Synchronous reset, active low
s_axil_*    flat AXI4-Lite        slave   Register port, 12-bit address, 32-bit data
csr         tg_csr_if.regs        modport Settings out, unit status in, slot counters out
read_count  tg_read_count_if.regs modport Up to READ_PORTS line read reports per cycle
irq         logic                 out     Registered OR of the enabled IRQ_STATUS bits
=========== ===================== ======= =====================================================

2.2 Register slave
------------------

AWREADY, WREADY and ARREADY are the AND of ``rst_n`` and an empty holding
register, so they are low throughout reset and high in the first cycle after
it. BVALID and RVALID are also gated by ``rst_n``. The address and the data of
a write are held separately and may arrive in either order. The write takes
effect in the cycle after both are held and no response is waiting, and BVALID
rises at the same edge. A read address is decoded in the cycle after it is
accepted, and RVALID rises at the next edge, so a read takes two cycles when
RREADY is high. One write and one read are in progress at a time. A new read
address is accepted only after the previous read data has been taken. The
address and data of the next write can be accepted while the previous write
response waits, and that write takes effect once the response is taken.

Address bits 1:0 are ignored. An address that the map does not name answers
SLVERR on both channels, and the write does nothing. A lane counter address for
a lane at or above LANES is unmapped, as are slot offsets 0x28 to 0x3C. Q_ABORT
reads as zero. Byte strobes select the bytes written in every RW and W1C
register. A write to a read-only register answers OKAY and changes nothing.

2.3 Counters
------------

Each counter is 64 bits wide, kept as two 32-bit halves. The low half adds
the increment, and its carry is registered and added to the high half one
cycle later. The value read and passed on is ``{high, low}`` with the low half
delayed by the same cycle, so the pair is always consistent and shows the
count as of the previous cycle.

The counters are listed below.

============== ========================= ============================================== =================================
Counter        Counted per cycle         Cleared                                        Latency from the event
============== ========================= ============================================== =================================
Lane busy      csr.lane_busy[l]          Reset only                                     3 cycles
CYCLES of q    Q_STATE of q is LOAD to   Start of a query in q (loaded with 1)          3 cycles
               FLUSH
READS of q     Lines of every read_count Start of a query in q                          4 cycles
               report for q, summed
               over the ports
============== ========================= ============================================== =================================

The slot states from tg_cmd pass through an entry register, and every use of
them in tg_regs (counters, STATUS, abort and OUT_CONS) sees them one cycle
late. Q_STATE itself is read without that register. A query starts in slot q
in the first cycle in which the registered state is not FREE after a cycle in
which it was. CYCLES stops when the query enters RECORD, so
the register and the completion record's cycles field hold the same value
once the record is written. OUT_CONS is zero while the slot loads its plan,
and a host write to it in that state is ignored. A late OUT_CONS write meant
for the slot's previous query therefore cannot reach the new one. COUNT and
OUT_PROD are read from csr.q_count and csr.out_prod, which tg_out clears when
the slot turns active.

A read of a low word copies that counter's high word into a latch of its own,
and a read of the high word returns the latch. Every counter (each lane's busy
counter and each slot's CYCLES, READS and COUNT) has its own latch, so reads
of different counters may interleave. A high word read with no low word read
before it returns the latch's last value, which is zero after reset.

The slot counters CYCLES and READS are also passed to tg_cmd on csr.q_cycles
and csr.q_reads for the completion record.

2.4 Abort and invalidate
------------------------

A write of one to bit 0 of Q_ABORT raises csr.abort[q] for one cycle if the
slot is running or draining (state 2 or 3). A write while the slot is loading
its plan (state 1) is held and sent in the first cycle the slot runs. A write
in any other state is ignored. Together with tg_err, which acts only on an
active slot, and tg_cmd, which takes no status after the flush has started,
this makes an abort after the end of the search have no effect.

A write of one to CTRL.INVALIDATE raises csr.invalidate for one cycle only
when STATUS.BUSY is clear, that is when every slot is free and DESC_PROD equals
DESC_CONS. Otherwise the write is ignored. Because tg_cmd advances DESC_CONS
only once a descriptor has been checked, a descriptor being fetched counts as
busy. From the pulse until csr.invalidate_busy falls, and for at least four
cycles, STATUS.INVALIDATING is set and csr.enable is held low, so tg_cmd
fetches no descriptor while the cache is cleared, even before the cache
raises invalidate_busy. CTRL.ENABLE itself keeps the host's value.

2.5 Interrupt
-------------

tg_cmd raises csr.cmpl_event in the cycle in which the new CMPL_PROD is first
seen. IRQ_STATUS.COMPLETION is stored at the end of that cycle, and a read in
that cycle already returns it set, so the bit and the new CMPL_PROD appear
together. IRQ_STATUS.FATAL is handled the same way in the cycle in which
csr.fatal rises. A bit that is set in the same cycle as a write of one to it
stays set. ``irq`` follows the stored enabled bits one cycle later.

STATUS is composed as below.

====== ============ ===================================================
Bit    Name         Source
====== ============ ===================================================
0      BUSY         A slot not free, or DESC_PROD different from DESC_CONS
1      FATAL        csr.fatal
2      INVALIDATING Invalidate pulse, hold time or csr.invalidate_busy
7:4    slot busy    csr.q_state[q] is not FREE, one bit per slot
====== ============ ===================================================

3 tg_cmd
========

3.1 Ports
---------

tg_cmd holds the fetch engine, the checks of step 1, the slot sequence and
the flush requests. The plan checks and broadcast are in tg_cmd_plan, the
completion record engine is in tg_cmd_record, and each ring position is kept
by a tg_cmd_ring. The ports of tg_cmd are listed below.

=========== ================= ======= ==================================================
Port        Type              Dir     Description
=========== ================= ======= ==================================================
clk         logic             in      Clock
rst_n       logic             in      Synchronous reset, active low
csr         tg_csr_if.cmd     modport Ring settings in, indices, slot states and events out
rd          tg_cmd_rd_if.cmd  modport Descriptor and plan line reads
plan        tg_plan_if.cmd    modport Plan record broadcast
ctl         tg_ctl_if.cmd     modport Active and epoch out, kill and first error in
flush       tg_flush_if.cmd   modport Flush requests, flush answers, completion records
drained     logic [QUERIES]   in      Root range used up and no live chunk, per slot
quiet       logic [QUERIES]   in      No unit holds anything of the slot's query, reads included
=========== ================= ======= ==================================================

3.2 Descriptor fetch
--------------------

A descriptor is fetched while csr.enable is set, csr.invalidate_busy is clear,
DESC_PROD differs from DESC_CONS, a slot is free, FATAL is clear and the fetch
engine is idle. The
line address ``desc_base/64 + (DESC_CONS mod 2^DESC_SIZE)`` is computed over
registered stages. The base, size and the other unit's index are registered on
entry, the slot offset is masked to 16 bits, the low 16 bits of the line are
added, and the high bits take the carry. Fullness compares the low 17 bits of
the producer-consumer distance with the ring size, which is exact because the
distance never exceeds 2^16. The
fetch engine rests four cycles after each descriptor, so the address and the
ring occupancy always reflect the new DESC_CONS. The descriptor read has tag
0 and ``counted`` clear.

3.3 Checks
----------

Read responses are registered on entry. The descriptor is checked in the
cycle after it is registered, and the lowest failing code of the checks below
is kept. A descriptor whose read answered an
error is given fault READ, and its record carries tag 0, because none of its
fields can be trusted.

The checks are made in two steps, listed below.

====== ========================================= ========================================================
Step   Checks                                    Made when
====== ========================================= ========================================================
1      OPCODE, FORM, NVARS, NREL, PLAN, RING,    Always, on the descriptor
       LIMIT, ALIGN of plan_addr and out_base,
       RANGE
2      ATOM_REL, ATOM_SRC, ATOM_COUNT, ALIGN of  Checks 1 to 5 of step 1 pass, plan_addr is aligned and
       relation and label bases, MASK, OPENS     every plan line was read without an error
====== ========================================= ========================================================

When step 1 passes checks 1 to 5 and plan_addr is aligned, the plan_lines
lines of the plan are read, all issued back to back with tags 0 to
plan_lines-1. If any of them answers an error, the plan's fault is READ and
step 2 is skipped. The fault reported is the lowest code among the checks that
were made. A plan is never read from an unaligned address, so a fault that
only the plan would show is not reported when plan_addr is unaligned.

Step 2 visits one variable record per cycle and then one relation record per
cycle. Atoms i < min(natoms, 4) are checked. A relation's alignment is checked
only for r < nrel, and a label base only when the variable's label flag is
set. Mask bits name variables 0 to 7, and any bit at or above the variable's
own index fails MASK. OPENS counts, for every source variable, the checked
atoms of every variable that name it.

N and label_n at or above 2^32 are passed to the plan tables as 2^32, and only
the low 40 bits of E and the low 48 bits of an address are kept. These values
are not checked, because the fault table has no code for them.

3.4 Slot allocation and plan broadcast
--------------------------------------

A descriptor that passes every check of step 1 takes the lowest free slot in
the cycle its step 1 result is known. The slot enters state LOAD, its epoch is
incremented, and DESC_CONS advances. Its plan reads then have ``counted`` set and ``query`` equal to the
slot. A descriptor with a step 1 fault takes no slot, and its plan lines, if
they are read for step 2, are not counted. DESC_CONS advances for it in the
same cycle.

If step 2 then finds a fault, the slot returns to FREE with no query, and the
completion record carries slot 0xFF. The slot's CYCLES, READS and OUT_CONS were
already cleared when it entered LOAD. Its Q_STATE tag and status, OUT_PROD and
COUNT keep the values of its previous query.

A descriptor that passes both steps is broadcast on ``plan``, one record per
cycle, in this order: one PLAN_QUERY record, nrel PLAN_REL records with index
0 to nrel-1, and nvars PLAN_VAR records with index 0 to nvars-1. Fields that a
record kind does not use are zero. The query record carries the root range
``[lo, hi)``, where lo is root_lo (or 0 without flag bit 1) and hi is root_hi
(or 2^32), clipped to N of every relation that an atom with source variable 0
names. If the clip leaves hi below lo, hi is set to lo, so an empty range has
``lo = hi``. The ordered flag is cleared in count form, where the result is
a single count, so the other units never treat a count-form query as
ordered. ctl.active of the slot rises, and the slot enters RUN, in the
cycle after the last plan record. Q_STATE takes the descriptor's tag with
status OK at the same edge, which is when tg_out clears OUT_PROD and COUNT, so
a host that finds its tag in Q_STATE never reads the previous query's output
index.

3.5 Query end
-------------

The slot's end sequence is listed below. Each step is taken at a clock edge
on the signals seen in the cycle before it.

====== ================================================ =======================================
State  Leaves when                                      To
====== ================================================ =======================================
RUN    drained[q] is high                               FLUSH, status latched
RUN    ctl.kill[q] is high and drained[q] is low         DRAIN
DRAIN  quiet[q] is high                                 FLUSH, status latched
FLUSH  flush answer for q has arrived                   RECORD
RECORD the record's write response is OKAY and          FREE, ctl.active[q] low
       quiet[q] is high
====== ================================================ =======================================

ctl.err_code[q] and ctl.err_addr[q] are latched when the slot enters FLUSH.
tg_cmd reads no kill or status of the slot after that, which is how an abort
or error that arrives after the end of the search is ignored. tg_err may still
raise kill for such an abort. The units have nothing of the query left to drop
by then, but tg_out must not cancel a flush in progress because of it.

One flush request is presented at a time, for the lowest slot in FLUSH that has
not yet sent one, and is held until flush_ready. Flush answers may return in
any order and are matched by done_query. The final status is decided as below.

=================================================== ============= ====================================
Condition, first that holds                         Status        err_addr
=================================================== ============= ====================================
Latched err_code is LIMIT and done.aborted          ABORTED       0
Latched err_code is neither OK nor LIMIT            Latched code  Latched address
done.write_err                                      WRITE_ERROR   done.err_addr
Latched err_code is LIMIT, or done.limit_hit        LIMIT         0
Otherwise                                           OK            0
=================================================== ============= ====================================

A latched LIMIT is not an error, so a write error of one of the lines that
hold the L tuples still ends the query with WRITE_ERROR, whether its
response came before or after the limit was reached. Only a host abort seen
by tg_out before that response (done.aborted) decides ABORTED instead. The
address of a write error always comes from the flush answer, which tg_out
sends only after the address of the query's first failing line is held, so
it never depends on when the error event reached tg_err.

The status is written to Q_STATE when the slot enters RECORD.

3.6 Completion records
----------------------

One record is written at a time. When the record engine is idle it takes the
lowest slot in RECORD whose record is not yet written and whose quiet is high,
or else the pending descriptor fault. A query's record therefore follows the
last beat of every read burst of the query, after a normal end as after a
kill, because a stream closed at the end of a merge can still have bursts in
flight when the query drains. It waits five cycles, so that CYCLES has stopped and READS
has settled in tg_regs, builds the record in one cycle, waits while the ring is
full (``CMPL_PROD - CMPL_CONS = 2^CMPL_SIZE``, seen two cycles late, which is
safe because CMPL_CONS only grows), presents it on flush.rec until rec_ready,
and waits for rec_done_valid. On OKAY, CMPL_PROD advances and csr.cmpl_event
is raised for one cycle at the same edge. The engine then rests four cycles so
that the ring address and fullness reflect the new CMPL_PROD.

The record fields are filled as below.

=========== ================================= ==================================
Field       Query record                      Descriptor fault record
=========== ================================= ==================================
tag         Q_STATE tag                       Descriptor tag, 0 after a read error
slot        Slot                              0xFF
status      Section 3.5                       DESC_FAULT
fault       0                                 Fault code
count       done.count                        0
cycles      csr.q_cycles when built           0
reads       csr.q_reads when built            0
err_addr    Section 3.5                       0
desc_index  DESC_CONS of the descriptor       DESC_CONS of the descriptor
out_lines   csr.out_prod when built           0
=========== ================================= ==================================

The fetch engine waits for a descriptor fault record to be written before it
fetches the next descriptor. Running queries are not held by a full ring
until they reach RECORD.

A record whose write response is an error sets csr.fatal, which stays set
until reset. The record engine stops, so that record is not counted in
CMPL_PROD and no later record is written. The fetch engine fetches no further
descriptor. Slots that reach RECORD stay there.

4 tg_err
========

4.1 Ports
---------

The ports are listed below.

=========== ================= ======= ==========================================
Port        Type              Dir     Description
=========== ================= ======= ==========================================
clk         logic             in      Clock
rst_n       logic             in      Synchronous reset, active low
csr         tg_csr_if.err     modport Abort pulses from tg_regs
ctl         tg_ctl_if.err     modport Kill, first error code and address out, active in
lane_err    tg_err_if.err     array   One error event per lane per cycle
out_err     tg_err_if.err     modport One error event from tg_out per cycle
=========== ================= ======= ==========================================

4.2 Operation
-------------

Error events and abort pulses are registered on entry, so an abort and an
error of the same cycle are seen together. In the next cycle each slot takes
the first event of the cycle, counting lanes from 0 and tg_out last, if the
slot is active and its kill is clear. An abort is taken only when no error of
the slot arrives in the same cycle, and it gives status ABORTED with address 0.
The slot's kill, status and address change at the same edge, so
``ctl.kill[q]`` is high exactly when ``ctl.err_code[q]`` is not OK. A source
must never send code OK, and the checker asserts this rule. Events of a
slot whose active bit is low, and events that arrive while its kill is set,
change nothing. When ctl.active[q] is low, kill is low and the status is OK
with address 0, so a new query in the slot starts clean.

5 Synthesis
===========

On this release's RTL the three units were synthesized in the pnr build
only (``make pnr-synth-UNIT``) at the ASAP7 slow corner with the block's SDC,
which gives every unit port half of the 1.74 ns period. The layout estimate
meets the clock by 36 ps in tg_regs, 23 ps in tg_cmd and 429 ps in tg_err,
and their layouts meet it at both corners (README, section 2.2).

Each unit was also synthesized alone from the default build with ``make
synth SYNTH_TOPS=UNIT``, on RTL before this release. Those runs gave the
results below. The slack is the lower of the layout estimate and the
netlist's own path report.

======= ====== ========= ==========
Unit    Cells  Registers Slack (ps)
======= ====== ========= ==========
tg_regs 10,646 2,678     4
tg_cmd  17,219 5,769     19
tg_err  2,149  711       263
======= ====== ========= ==========

Most of the registers of tg_cmd are the descriptor and plan line buffers
(8 x 512 bits). The tightest paths of those runs are the CYCLES counter's
low half in tg_regs and the root range clip in tg_cmd.

6 Assumptions on other units
============================

The control units rely on the rules below from the units around them.

=============================== ================================================================
Signal                          Rule
=============================== ================================================================
drained[q]                      Low while ctl.active[q] is low and in the first cycle it is high
quiet[q]                        Low while any unit holds work, results or transactions of the
                                query, and while a counted read burst of the query is
                                outstanding on a read port (read port datasheet, section 3.4)
csr.invalidate_busy             High no later than the second cycle after csr.invalidate
csr.q_count, csr.out_prod       Cleared by tg_out when the slot's query starts
flush.done_valid                Only for a slot whose flush request was taken
flush.rec_done_valid            Once for every record taken, in order
cmd_rd responses                Always accepted, at most one per cycle, tags as issued
=============================== ================================================================

7 Verification
==============

Three testbenches cover the units. Expected values are computed in the
testbenches from the interface datasheet.

============================ ====================================================================
Testbench                    Covers
============================ ====================================================================
dv/regs/tb_regs.sv           Reset values of every register, access types, byte strobes, SLVERR
                             on named and random unmapped addresses, W1C and set-over-clear,
                             the high word latch, abort and invalidate pulses in every slot
                             state, STATUS bits, slot and lane counters against a reference,
                             AW before W, W before AW and both together, backpressure on B and
                             R, an access in the first cycle after reset, and reset in the middle
                             of a write and a read
dv/regs/tb_regs_counter.sv   The split counter with 32-bit increments, across many carries,
                             with clears and a reset
dv/cmd/tb_cmd.sv             tg_cmd and tg_err with a memory agent answering out of order with
                             errors, every fault code alone and in pairs, random combinations,
                             the plan broadcast against records built from the image, the end
                             sequence through a flush stand-in, errors, aborts, error and abort in
                             one cycle, two errors in a row, late aborts, write errors after
                             LIMIT with and without an abort, events of free slots,
                             a completion ring full stall, four slots running at once, reset in
                             traffic, a cache clear holding off the fetch, and a fatal
                             record error
============================ ====================================================================

The carry of the 64-bit counters is exercised only by tb_regs_counter, because
the register testbench cannot run 2^32 cycles. The random ring bases of these
testbenches do not reach the carry of the 42-bit ring line address into bit
38. The top-level test ring_carry places the descriptor, completion and output
rings across it (Top-Level Verification Plan, section 3).

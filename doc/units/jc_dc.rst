L1 data cache (jc_dc)
=====================

jc_dc is the 32 KiB, 8-way, write-back L1 data cache that both harts share. It serves two
loads a cycle from the memory issue ports P4 and P5, drains committed stores from jc_lsu,
performs the reads and writes of LR, SC and AMOs with the line locked, and reads PTEs for the
walkers of jc_mmu. I/O accesses go from jc_lsu to jc_biu directly. It holds 16 MSHRs, an 8-entry write-back buffer
and the state of up to four back-invalidates. jc_dc has the parameter ``NUM_HARTS`` (2 for
smt2, 1 for st1). Every size in this section is the same in both variants.

Arrays
------

The data are eight banks of 512 rows by 72 bits, each a ``jc_ram_sp``. Bank *b* holds the
8-byte word at byte offset 8\ *b* of every line, and row {set, way} holds that word of the
line in that way, so the bank is physical address bits 5:3 and the set is bits 11:6. A word
is stored as 64 data bits in bits 63:0 and 8 check bits of an extended Hamming code in bits
71:64. The check bits are the exclusive or of the data bits whose codeword position has the
bit set, data bit *j* taking the *j*-th position that is not a power of two, and bit 71 is
the parity of the other 71 bits.

The tags are 28 bits (physical address bits 39:12) with 7 check bits of the same code, in
one flop array per way. Each array has three read ports, one for each load pipe and one for
the main pipe, and one write port. Valid bits, dirty bits and a 7-bit tree pseudo-LRU state
per set are flops outside the tag arrays. A fill picks an invalid way first, then the
pseudo-LRU way, and never a way that a locked access holds or that an LR reserved less than
64 cycles ago.

The MSHR line buffers are four flop arrays, one per 16-byte beat position, of 16 entries
each, with a store byte mask per MSHR. The write-back buffer holds eight lines in flops.

Load pipes
----------

A load of P4 or P5 enters jc_dc in TG, the cycle after its EX, with its physical address.
Let E be the load's EX cycle. The table gives what each stage does and when you see its
outcome.

.. list-table:: Load timing
   :header-rows: 1
   :widths: 12 12 76

   * - Cycle
     - Stage
     - Work and outputs
   * - E+1
     - TG
     - Tag compare of all eight ways, way select, check of every valid tag, bank
       arbitration. jc_lsu searches the store queue in the same cycle.
   * - E+2
     - DA
     - Read of the hit way's word in its bank. jc_lsu presents its forwarding result. A
       miss is looked up in the MSHRs and joins one or allocates one.
   * - E+3
     - LW
     - Check of the word, merge of the forwarded bytes, alignment and extension.
       ``ld_lw_ok_o`` shows, from flops, that the load will end HIT or INV.
   * - E+4
     - result
     - ``ld_res_*`` holds the outcome and the value from flops. This is the EX cycle of a
       dependent that was selected four cycles after the load.

``ld_lw_ok_o`` is high in E+3 when the load will end HIT or INV in E+4: its tag hit and it
kept its bank, or the forwarding covered it, or a runahead load missed. jc_lsu cancels the
dependents woken speculatively in E+3 when it is low. ``ld_lw_hit_o`` is high in E+3 for the
first two cases only, and jc_lsu cancels the dependents of a runahead load when it is low.
Only a data error found in LW turns such a load into REPLAY, POISON or, in runahead, INV in
E+4. A load that misses in runahead in LW after a normal DA ends INV with ``ld_lw_ok_o``
low.

.. list-table:: Load outcomes in ``ld_res_status_o``
   :header-rows: 1
   :widths: 14 10 76

   * - Status
     - Code
     - Meaning
   * - HIT
     - 0
     - ``ld_res_data_o`` holds the value, aligned and sign- or zero-extended.
   * - MISS
     - 1
     - The load waits on MSHR ``ld_res_mshr_o`` and completes later through the fill
       response port.
   * - REPLAY
     - 2
     - Issue the load again (see the causes below).
   * - INV
     - 3
     - The load belongs to a hart in runahead and completes INV. It missed (a prefetch may
       have been allocated) or read an uncorrectable word.
   * - POISON
     - 4
     - The word has an uncorrectable error in a dirty line. Take cause 24
       (``CAUSE_LOAD_ECC``) when the load commits.
   * - ERR
     - 5
     - The hart's error mark holds the line (see Error marks). Take cause 5
       (``CAUSE_LOAD_ACCESS``) when the load commits.

A load ends REPLAY for one of these causes. jc_lsu sees only the status and issues the load
again.

.. list-table:: Causes of REPLAY
   :header-rows: 1
   :widths: 24 76

   * - Cause
     - When
   * - Bank
     - The bank was taken by the main pipe or by the P4 load, the main pipe changed the tags
       of the load's set in TG, or the set holds a locked line.
   * - MSHR
     - No MSHR was free, the MSHR of the line has received its last beat, or a load with
       a partial forward missed. A partial forward allocates the MSHR without waiting on
       it.
   * - ECC
     - A tag of the set or the data word had an error. jc_dc repairs it before the load
       comes back.
   * - Forwarding stall
     - ``ld_fwd_stall_i`` was set in DA.

jc_lsu gives in DA the bytes that its store queue forwards (``ld_fwd_mask_i`` and
``ld_fwd_data_i``, in the lanes of the load's 8-byte word). When they cover every byte of
the load, the load is a hit with the forwarded bytes, whatever the cache holds and even
when the line misses. A partial cover with a hit merges the forwarded bytes over the bank
word. ``ld_fwd_stall_i`` drops the load with no side effect.

Two loads in one bank in one cycle are both served when they read the same line. Otherwise
the P5 load replays. A load in TG loses its bank to the main pipe when
the main pipe reads or writes that bank in the next cycle, and it replays when the main pipe
writes the tags or clears the valid bit of its set in the same cycle (an install, a
back-invalidate or a repair).

Bank priority
-------------

In each cycle a bank serves one access. The main pipe writes a fill into all eight banks or
reads a victim from all eight banks, writes or reads a drain's word, reads the word of a
locked access or of a walk, and writes the word of an AMO, an SC or a repair. The main pipe
comes first, then the load on P4, then the load on P5. A walk takes its bank only when
neither load of the next cycle uses it, unless it has lost eight times in a row, in which
case it goes ahead of the loads.

Main pipe
---------

Every access other than a load goes through one three-stage main pipe, one access a cycle.
MP0 reads and checks the tags of the set on the third tag port, decides the access and
writes tags, valid and dirty bits. MP1 reads the banks. MP2 corrects the words read,
merges, encodes and writes one word or a whole line, and reports the outcome to the
requester. An access that cannot finish reports RETRY and its requester asks again.

The arbiter grants, in this order of priority, an install of a filled MSHR, a repair, a
back-invalidate, a locked read or write, a FENCE.I clean step, a store drain and a walk. It
holds back an access whose MP1 banks meet the MP2 write of the access ahead, an install,
back-invalidate, clean or invalidation of a set while a drain or locked write into that set
is in MP0 or MP1 (so that it sees the final dirty bits), an access that may need a
write-back entry while none is free, an install, back-invalidate or clean of a set that
holds a write-back not yet taken by jc_biu, and an install whose line a back-invalidate
names in the same cycle. Drains and walks wait while an access of higher priority waits for
a bank or a set.

When MP0 finds an error in a valid tag of the set, it repairs the first such tag instead of
performing the access. It rewrites a single-bit error corrected. For a double-bit error it
invalidates the line, and a dirty line is lost and reported. The access then retries.

Store drain
-----------

jc_lsu hands over one committed store a cycle (``dr_valid_i`` and ``dr_ready_o``) with its
hart, SQ entry, word address, byte mask and data in the lanes of the 8-byte word, oldest
first per hart. ``dr_ready_o`` has one bit per hart, and a store is taken when the bit of
its hart is high.
Each hart has a 4-entry queue that holds its stores in order, and one store a cycle is
issued to the main pipe. When both queues hold a store not yet issued, the hart not granted
last goes first. A drain
that hits reads its word in MP1 and, in MP2, corrects it, merges the bytes, encodes it and
writes it back, so it holds its bank for two cycles and two drains into one bank follow
each other with one cycle between them. A drain that misses merges its bytes into the MSHR
of the line in MP1, allocating one if none holds the line. The line is later installed
dirty with the bytes merged into the fill.

The stores of a hart complete in order, and the stores of the two harts in any order. A
drain that must retry sends every younger drain of its hart in the pipe back with it, and
the other hart's drains go on. A drain that misses in MP1 waits a cycle when the drain of
its hart ahead of it in MP2 may still retry, so that its bytes never show to loads before
that older store. ``dr_done_valid_o`` pulses once per store with its SQ entry, in the order
of acceptance within the hart, in the cycle after the drain's MP2 cycle. That is the cycle
after the write of a hit and two cycles after the merge of a miss. The main pipe reports at
most one drain a cycle, so at most one store completes in a cycle. A load that enters TG in that cycle or
later sees the store in the cache or in the MSHR, so jc_lsu must keep forwarding a store
until ``dr_done_valid_o`` reports it.

A store merged into an MSHR is performed for loads, but the L2 has not yet given the line to
the core. ``dr_fill_wait_o`` of a hart is high while an MSHR that holds bytes of a store of
that hart waits for its fill, from the allocation or merge until the cycle after the last
beat. An MSHR whose fill ends with a bus error drops its store bytes and ends the wait, and
one that a back-invalidate sends to read its line again keeps it. The flag is registered. It
rises in the cycle of the store's ``dr_done_valid_o`` pulse at the latest, so jc_lsu sees
it before the store leaves the SQ. jc_lsu holds the hart's ``drain_done_o`` low while it is
high.

A fill, eviction or back-invalidate of a set is not granted while a drain into that set is
between its tag lookup and its write, so a fill never evicts a line between the read and the
write of a drain into it. When both request in one cycle the fill goes first and the drain
waits a cycle.

Misses
------

A load, drain, locked access or walk that misses looks the line up in all MSHRs in the same
cycle (DA for loads, MP1 for the main pipe). A load joins the MSHR of its line up to the
cycle of its last beat and is served from the line buffer. After that cycle the MSHR answers
BUSY to loads, which replay, so the waiters that it serves before its install are the ones
present at the last beat. A drain merges its bytes, and a locked access or walk waits for the
end of the miss, only while the MSHR waits for its fill or its install. An MSHR whose miss
ends in this cycle (last fill beat, install under way or a back-invalidate that marks it)
answers BUSY to them, and they retry. A drain or locked access also retries on an MSHR that
a back-invalidate marked not to install, and in the cycle in which a back-invalidate of its
line reaches jc_dc. While a drain or a locked access waits for a marked MSHR in this way, no
load or walk allocates an MSHR of its line (they replay or retry), until that drain or locked
read is performed (it writes, merges, allocates or joins), so the waiting access allocates the next
MSHR of the line itself, or joins one that a drain or locked access of either hart
allocated, which a back-invalidate does not mark. Such an MSHR requests its install only
once the waiting access has joined it, so a back-invalidate after the install cannot send
that access to read the line a third time.
When no MSHR holds the line, a free one is allocated. Up to three
allocations happen in one cycle, the main pipe first, then P4, then P5, and requests for one
line in one cycle share one MSHR. At most one MSHR reads a line at a time.

MSHR share
----------

In smt2 an MSHR counts as held by the hart whose request allocated it until it is freed.
A request of a hart (load, prefetch, drain, walk or locked read) may allocate a free MSHR
only if the free MSHRs left after it still cover the other hart's share. The three requests
of a cycle are taken in order, each against the counts that the earlier ones leave.
jc_dc registers ``sleep_i``, so the share follows it one cycle later. A hart therefore counts
as asleep exactly while jc_rob's ``sleep_o`` is high, from the cycle after its WFI flush
until the cycle after its wake condition.
Joining an MSHR of the line is never limited. A request refused in this way gets FULL as
when no MSHR is free: a load replays, a runahead load completes INV and counts in
PF_DROPPED, and a drain, walk or locked read retries.

.. list-table:: Share of the other hart
   :header-rows: 1
   :widths: 50 50

   * - Other hart
     - Free MSHRs left for it
   * - Awake (``sleep_i`` low in the cycle before)
     - Two less the number it holds, at least zero
   * - Asleep, with a drain or locked read that waits (see below) or a walk in the walkers
     - One, whatever it holds
   * - Asleep otherwise
     - None

While both harts are awake, the free MSHRs therefore cover what each hart needs to reach
two, so a hart that holds fewer than two always finds one, unless a drain or locked read of
that hart waits as described below, which then takes it. One hart alone holds at most 14
while the other holds none, and both harts together can still fill all 16. While the other
hart sleeps with nothing waiting, one hart can hold all 16. A drain that the sleeping hart
committed before its WFI and that finds no MSHR waits as described below, and a walk that
started before the WFI runs to its end in the walkers. While either is there, one MSHR is
kept for the sleeping hart, so the drain or the walk's read takes the first MSHR that ends.
When the sleeping hart wakes, its share is two again from the cycle after its wake
condition, and each of its next allocations up to two takes the next MSHR that ends, since
the other hart takes a freed MSHR only while two less what the woken hart holds stay free.

When a drain or a locked read of a hart gets FULL, jc_dc notes it, and until that drain or
locked read is performed, no load, prefetch or walk of the same hart allocates an MSHR.
Every report of the locked read other than RETRY ends its wait, the WAIT of its allocation
included, and nothing else does. The hart's MSHRs then only end, and once it holds fewer
than two the waiting access takes the next one. It waits for the other hart's reads only
while its hart sleeps or has just woken, as described above. Meanwhile the hart's drain queue issues nothing until an MSHR of the store's line is
in use or the share lets the hart take a free MSHR, and a drain that waits for a marked
MSHR issues nothing until that MSHR's miss has ended, so that retries do not take the main
pipe from the other hart's drains and from walks. ``mshr_kept_o`` tells jc_ra,
per hart, that some MSHR is free but none that a prefetch of the hart may take.

An MSHR requests its line from jc_biu only when the write-back buffer holds no write-back of
the line, sent or not. The read of a line whose write-back waits for its B response is
issued after that response.

A fill beat is written into the line buffer except the bytes that stores have merged. After
the last beat the MSHR serves its waiting loads from the buffer, one a cycle, on the fill
response port, and only then requests its install. The install writes all eight banks in
one cycle. Since the L2 returns the beats in address order starting at byte 0, jc_dc does not
serve the requested word first. It serves waiters after the last beat, which costs at most
three cycles and keeps one path for every waiter.

A fill response carries ``fl_noinst_o`` when the line was not installed (a back-invalidate
marked the MSHR). jc_lsu marks such a load unless it is at its hart's ROB head, and a marked
load replays at the head. A fill that ended with an error response serves its waiters with
``fl_err_o`` (load access fault, cause 5).

A runahead load (``ld_ra_i``, or a hart with ``ra_active_i`` or ``ra_enter_i`` set) never
waits on an MSHR. On a miss it allocates a prefetch MSHR when fewer than ``pf_cap_i``
prefetch MSHRs are in use and none holds the line, and completes INV in every case. A
demand request that joins a prefetch MSHR turns it into a demand MSHR. ``ra_enter_i`` drops
every waiting load of the hart in that cycle. jc_dc sends them no fill response, and jc_lsu
completes them INV. A failed fill that they waited on leaves an error mark (see Error
marks), as does a failed fill that served its error to a waiter. ``ld_res_mshr_o`` names
the MSHR of a MISS result (``ld_res_miss_o`` flags it), and
``fill_valid_o`` with ``fill_mshr_o`` pulses in the cycle after the last beat
of every fill, installed or not, so that jc_ra can watch the blocking line. ``mshr_alloc_o``
has one bit per MSHR that was allocated in the cycle before, ``mshr_alloc_pf_o`` tells
which of them a runahead load of each hart allocated as a prefetch, and ``pf_busy_o``
counts the prefetch MSHRs. Each read of a line gets one allocation bit before it and one fill pulse
after it. A MISS result can name
an MSHR whose fill pulse has already come when the load joined an MSHR whose line had
arrived. The load is then served from the MSHR's buffer within a few cycles, and jc_ra does
not count it as waiting.

A load counts as a runahead load for its MSHR request in its DA cycle, where a miss looks
up the MSHRs: ``ld_ra_i`` of the load, or ``ra_active_i`` or ``ra_enter_i`` of its hart in
that cycle. An MSHR is a prefetch MSHR when a runahead load allocated it and no demand
request joined it in the same cycle or later. The flag never changes in any other way. The
following cases settle it on one MSHR:

.. list-table:: Prefetch flag of an MSHR
   :header-rows: 1
   :widths: 55 45

   * - Requests
     - Flag
   * - A demand and a runahead request of one line in the same cycle
     - Demand, whichever comes first. A runahead request after a demand one in that cycle
       is dropped uncounted.
   * - A demand request joins a prefetch MSHR before its read is loaded into the request
       register
     - The read goes out as demand.
   * - A demand request joins a prefetch MSHR whose read waits in the request register for
       ``dc_rd_req_ready_i``
     - The MSHR turns demand, but ``dc_rd_req_pf_o`` keeps the value that was loaded with
       the read, so that read goes out as a prefetch.
   * - ``ra_enter_i`` detaches every demand waiter of an MSHR before its read is requested
     - The MSHR stays demand, and so does its read and its error report.

.. list-table:: Outcome of a fill
   :header-rows: 1
   :widths: 34 66

   * - Fill
     - Outcome
   * - Without error
     - Waiters are served, then the line is installed, dirty when stores were merged. This
       includes an MSHR that a back-invalidate met while it held stores or a locked
       access.
   * - Not to install
     - Loads are served marked, a waiting walk takes its PTE word from the line buffer,
       and the line is not installed. Such an MSHR never holds stores or a locked access.
   * - Error response
     - Waiters get an access fault, merged stores are discarded. The MSHR reports BUS_ST_FILL
       when it held stores, else BUS_FAULT when it had a demand request, else BUS_PF (and
       counts the prefetch in ``evt_pf_dropped_o``).

Error marks
-----------

A failed demand fill leaves its error for the later loads of every hart that had a load
waiting on it at the last beat or later, and of every hart whose waiting load ``ra_enter_i``
detached, including an error response in the response register that the entry withdraws.
A detached load would have taken the error with runahead off, and a load that took it may
be passed over in a period and run again after the exit. Each MSHR records these harts: the
detached ones at the entry, and the harts of its waiters and of its error response in the
response register from the last beat of a failed fill on. An MSHR whose error response
waits in that register stays allocated until the response leaves, so that an entry can
still name the line. A failed fill with any recorded hart keeps its MSHR allocated after
its waiters are served until the mark table takes its line and harts, one MSHR a cycle,
lowest index first. From the cycle after the last beat, the MSHR and then the table answer
the DA lookups.

The table holds four lines, each with a bit per hart. A line already in the table gains
the harts, a new line takes a free entry, and with none free it replaces the entries in
turn. A hart flush while the hart is not in runahead (``flush_valid_i`` while
``ra_active_i`` of the hart is low) clears the hart's bits in the table and in every MSHR.
In the cycle in which the table takes a line, such a flush clears the flushing hart's bit
of the new entry, and the other hart keeps its own.

In DA, a load that is not a runahead load and whose hart's bit is set for its line ends
ERR, hit or miss, unless the forwarded bytes cover it or ``ld_fwd_stall_i`` is set. It does
not touch the LRU or request an MSHR, and ``ld_lw_ok_o`` is low for it. The mark stays after
the lookup, so a load that a later period detaches again takes the fault once more when it
runs after that exit. A load killed before the last beat is no waiter then and records
nothing.

Write-back buffer
-----------------

An install with a dirty victim, a back-invalidate of a dirty line and a clean step allocate
an entry in MP0 and fill it in MP2 with the line read through the correctors. Entry *n*
always uses AWID *n*. An entry whose line has an older entry still in the buffer waits until
that entry's B response, so two write-backs of one line never wait for B together and leave
in order. The arbiter does not evict, clean or write back a line of a set that holds a
write-back not yet taken by jc_biu, so the buffer holds at most one unsent write-back per
line. An entry is freed by its completion on ``dc_wb_done``.

Back-invalidates
----------------

jc_biu pulses ``bi_inv_valid_i`` with a slot and a line, and names in ``bi_inv_fly_i`` the
MSHRs whose reads of the line had passed AR at the acceptance. In that cycle jc_dc takes each
MSHR of the line whose read is on the bus: one named in ``bi_inv_fly_i``, or one that has
received its last beat and has not finished its install. Such an MSHR that holds no committed
store and no locked access is marked not to install. One that holds either is excepted and
installs its fill as usual. jc_biu holds the read of any other MSHR of the line until the
response handshake, so that MSHR is left as it is and installs its fill. A drain or locked
access that looks up the MSHRs for the line in that cycle retries. An install that retries
after its MSHR was marked ends as a fill that is not installed.

The back-invalidate waits in its slot until every MSHR that it excepted has installed its
line or ended with an error response. It then waits while its line is protected, for at most
64 cycles from the later of its arrival and the last of those installs. A line is protected
by the reservation of a hart for 64 cycles after the LR, if no back-invalidate of the line was
pending at the LR, and from the install of an excepted MSHR that holds an LR or AMO. Either
protection ends with the SC, the AMO's write, the loss of the reservation, a flush of the
hart or its runahead, or after 64 cycles. The 64 cycles of a protection, and the
back-invalidate's budget while it waits for one, do not count while the locked path serves
the other hart, because the hart's SC cannot be accepted before that access ends.

The back-invalidate then takes one pass of the main pipe: it invalidates the line, clears
the reservations of the line and copies a dirty line into the write-back buffer, or finds
the line absent. It retries while a locked access holds
the line. When it marked an MSHR that had received its last beat, it sends a line event of
the line in this pass even when the line is absent, because the line buffer may have served
loads. jc_dc pulses ``bi_dc_done_valid_o`` with the slot once the line is invalid and jc_biu
has taken every write-back of the line. jc_biu waits for the reads that were on the bus at
the acceptance and for the B responses.

FENCE.I clean
-------------

``clean_req_i`` starts a clean for the FENCE.I of hart ``clean_hart_i``. jc_rob raises it
only after the hart's stores have drained. jc_dc first waits until every MSHR that held
merged stores at the start has installed its line, if the stores include one of the fencing
hart or the MSHR has received its line's last beat since it was allocated. It then visits
every set with a dirty line, copies each dirty line into the write-back buffer and marks it
clean, and finally waits until jc_biu has taken every write-back in the buffer.
``clean_done_o`` then pulses. Because jc_biu holds every read of a line whose write-back it has taken until
the B response, an L1I miss after ``clean_done_o`` reads the new data.

FENCE.I makes visible to the hart's fetches every store that its loads can see, the other
hart's included. A load reads a store of the other hart only from the L1D data or from an
MSHR that has its line, so the clean waits for those MSHRs: their installs never wait for
memory. A back-invalidate that sends such an MSHR to read its line again keeps it in the
wait. The clean does not wait for an MSHR whose read of the line is still on the bus and
that holds only stores of the other hart: no load can have seen those stores yet. Such a
line is written back by this clean only if it is installed before the walk passes its set.

Locked accesses
---------------

LR, SC and AMOs arrive at the ROB head on ``lk_req_*`` and are accepted one at a time.
``lk_req_ready_o`` is low while the hart of the request is in runahead, so the locked path
never accepts one. jc_lsu holds the hart's interrupts off before it sends the request. Kills
do not apply to an accepted access, which always responds once on ``lk_rsp_*``.

The access reads its word in the main pipe and locks the line in MP0. While the line is
locked, no fill evicts it, drains into it retry and a back-invalidate of it waits. The
response carries the old word. An LR unlocks the line with its response. For an SC or AMO,
jc_lsu computes the new value and sends it on ``lk_wr_*`` in the cycle after the response,
and jc_dc merges the masked bytes into the word, writes it and unlocks the line. A zero mask
(a failed SC, an error, a poisoned AMO or a killed access) writes back the word as it was
read, so that a single-bit error corrected by the read leaves the array and a poisoned word
stays poisoned. An access that holds no lock (an SC that failed before its read, or a
failed fill) ends without a write. A load of the locked line's set replays in TG until the line is unlocked, because
jc_lsu may already have completed the access and let younger loads of the hart issue.

Each hart has one reservation: the LR's address, its line and the way it occupies. An LR
sets it and protects the line for 64 cycles, unless a back-invalidate of the line is in
jc_dc: no fill evicts the line and a back-invalidate waits for it (see Back-invalidates). Any
flush of the hart, runahead included, ends the protection. The reservation is cleared by an
SC of the hart, a hart flush while the hart is not in runahead (every trap is one), the
eviction or invalidation of the line (a back-invalidate's included, at its lookup), and a
store, SC or AMO write of the other hart to the line. ``lk_rsp_resv_o`` of an SC is high
when the hart holds a reservation for the SC's own address at the SC's read. The line is
locked from that read to the write, so nothing can clear the reservation in between. A miss
of an LR or AMO allocates or joins an MSHR and the access looks the line up again when the
miss ends. The MSHR then holds a locked access, so a back-invalidate that meets its read
lets the fill install and protects the line from the install until the AMO or SC has
written, and the access runs on the line after one read. An LR or AMO never joins an MSHR
that a back-invalidate marked; it retries until that MSHR is freed and then allocates a new
one. An LR that sets a reservation therefore always reserves a line that is in the cache.
An access whose fill fails responds with
``lk_rsp_err_o``. A poisoned word sets ``lk_rsp_poison_o``. jc_lsu then writes nothing for
an AMO and takes cause 24 for an LR or AMO. A write of fewer than eight bytes into a
poisoned word keeps it poisoned, and a write of all eight removes the poison.

Walks
-----

The walkers of jc_mmu read one 8-byte PTE a request on ``ptw_req_*``, one request per walker.
A walk that hits returns the word. A walk that misses allocates or joins an MSHR and reads
again when the miss ends. When a back-invalidate marked that MSHR, the walk takes its word
from the MSHR's line buffer instead, one walk a cycle, and the MSHR is freed only after
that. A read with ``ptw_req_nomiss_i`` that misses answers with
``ptw_rsp_miss_o`` and allocates nothing. A failed fill, and a poisoned word in a dirty
line, answer with ``ptw_rsp_err_o``, so the walk ends with an access fault and never
consumes the poisoned PTE. A read with ``ptw_req_ra_i`` counts as a prefetch of its hart for
errors: when no demand request joined its MSHR, a failed fill is reported as BUS_PF and in
``evt_pf_dropped_o``. Walks are not killed.

Errors
------

.. list-table:: Error handling
   :header-rows: 1
   :widths: 30 70

   * - Error
     - Handling and event
   * - Data single-bit, load or walk
     - The access replays. A repair reads the word, corrects it and writes it back
       (CORRECTED).
   * - Data single-bit, drain, SC or AMO
     - The corrected word is merged and written by the access itself (CORRECTED). A zero
       mask writes the corrected word unchanged.
   * - Data double-bit, clean line
     - The access replays or retries and a repair invalidates the line, which is then
       fetched again (REFETCHED).
   * - Data double-bit, dirty line
     - A load returns POISON, a runahead load INV, a walk an error. A partial store merges
       into the word and keeps it poisoned by writing a fresh codeword with check bits 1:0
       inverted. A full store writes a clean word.
   * - Data double-bit in a write-back
     - The line is written back as read (WB_POISON, which raises ``err_irq``).
   * - Tag single-bit
     - The tag is rewritten corrected and a dirty line stays dirty (CORRECTED).
   * - Tag double-bit
     - The line is invalidated. A clean line is fetched again (REFETCHED), a dirty line's
       data is lost (TAG_LOSS, which raises ``err_irq``). No line event is sent because the
       address is unknown.

Error events leave on ``err_evt_*`` (source 0 of jc_biu), one a cycle, with the line address
of the access. For a tag error that is the line that the load, store, walk, LR, SC, AMO or
install looked up, not the line that the bad tag names, and a load's error is logged by the
repair that it starts. A back-invalidate or a clean step is no access of the core, so the
tag errors that it finds name the line of the stored tag, corrected for a single-bit error
and as read for a double-bit error. Each of the three sources (tag and invalidation events
of MP0, data events of MP2, failed fills) has one holding register. The hart field is zero
for events that the main pipe finds.

The injection hook sits beside the arrays. While ``inj_arm_i`` is set with target 2, the next
install writes its tag word with bit ``inj_bit0_i`` (and ``inj_bit1_i`` with
``inj_double_i``) inverted, positions 0 to 27 being the tag and 28 to 34 the check bits.
With target 3 the next bank write is flipped, and for a fill that is the word at byte offset
0. ``inj_done_o`` pulses in the cycle of that write.

Kills and runahead
------------------

Both kills apply in TG, DA and LW, to the waiting loads and to the fill response register in
the cycle they arrive, and the branch masks of everything held are updated when a branch
resolves. A result, fill response or line event shows the state of the cycle before its
output cycle, so jc_lsu applies the kill of the output cycle itself. A fill response may be
withdrawn by a kill or by ``ra_enter_i`` of its hart while it waits for ``fl_ready_i``. A
MISS result in the cycle of ``ra_enter_i`` of its hart belongs to a detached load.

Line events
-----------

Slot 0 of ``lev_valid_o`` reports a line that left the cache (kind 0: eviction,
back-invalidate or invalidation by a repair) in the cycle after MP0 changed its tag or valid
bit. A back-invalidate that marked an MSHR of its line after the last beat reports the line
in the same way after its MP0 cycle, even when the line is absent, because the MSHR's line
buffer may have served loads. Slot 1 reports a line that took a store, SC or AMO write of
hart ``lev_hart_o`` (kind 1) in the cycle after the write. Every load that read the line's
old data passed TG before that cycle, so jc_lsu meets rule 3 of memory ordering by marking
every load of the line that has passed TG and is not committed, except the load at its
hart's ROB head for kind 0, as its unit section describes.

Counters
--------

``mshr_busy_o`` gives the number of MSHRs in use, for MSHR_OCC and MSHR_FULL.
``evt_pf_issued_o`` counts the prefetch MSHRs allocated in the cycle per hart, and
``evt_pf_dropped_o`` the runahead loads that found the cap reached or no MSHR free for the
hart plus the
prefetch fills and runahead PTE reads that failed. jc_ra passes both to jc_biu.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests
     - Outcome
   * - Two loads in one bank
     - Both served for the same line, else the P5 load replays.
   * - A load and the main pipe in one bank
     - The load replays.
   * - A load and a tag write of its set in TG
     - The load replays.
   * - A load and the fill of its line
     - The load joins the MSHR up to the cycle of the last beat and is served by the fill.
       After that it replays until the line is installed, and then hits it. The data are
       the same.
   * - A drain and a fill, eviction or back-invalidate of its set
     - The other access goes first when both ask together. Otherwise it waits until the
       drain has written.
   * - Two drains into one word
     - The second reads after the first has written.
   * - A drain and a locked line
     - The drain retries until the line is unlocked.
   * - A load and a locked line
     - A load of the locked line's set replays until the line is unlocked.
   * - A back-invalidate and an MSHR of the line
     - A read on the bus is not installed, unless the MSHR holds stores or a locked
       access: then it installs, and the lookup waits for the install and the locked
       access. A held read installs after the response.
   * - A back-invalidate and a store or locked access that looks up the MSHRs
     - In the cycle in which the back-invalidate arrives, and while the MSHR is marked,
       the store or locked access retries.
   * - A back-invalidate and a locked line
     - The back-invalidate waits for the locked write. The line leaves with the result.
   * - A back-invalidate and an unsent write-back of the line
     - The completion waits until jc_biu takes the write-back.
   * - An SC and a store of the other hart to the line
     - The SC fails when the store reached the line after the LR.
   * - An LR and a reserved line's replacement or back-invalidate
     - A fill does not pick the line, and a back-invalidate waits, for 64 cycles after the
       LR, unless a back-invalidate of the line was in jc_dc at the LR.

Rules of the protocol models
----------------------------

The section "Rules for the specification" of the memory protocol models lists rules B1 to B11
and P1 to P13, and its part "Changes after the models" gives the rules that differ from what
the models check. jc_dc meets them as the table says. Rules B3, B8 and B9 concern jc_biu and
the L2.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Rule
     - How jc_dc meets it
   * - B1
     - An MSHR read waits for every write-back of its line in the buffer, sent or not.
       jc_biu holds L1I reads against the write-backs that it has taken.
   * - B2
     - A later write-back of a line waits for the B of the earlier one, and no line of a set
       with an unsent write-back is evicted, cleaned or written back.
   * - B4
     - MSHRs of the line on the bus, known from ``bi_inv_fly_i`` and the MSHR state, are
       marked or excepted when the request arrives. Others are not touched, and jc_biu
       holds their reads. Drains and locked accesses of the line retry in that cycle.
   * - B5
     - Loads and walks are served by a fill that is not installed. Drains and locked
       accesses retry on a marked MSHR.
   * - B6
     - The lookup and the invalidation take one MP0 cycle, a dirty copy goes into the buffer
       first, and a lookup that cannot get an entry is not granted.
   * - B7
     - The slot waits for the excepted installs and, within its 64-cycle budget, for the
       line's protection. The completion follows the invalidation and the handover of every
       write-back of the line to jc_biu, which adds the wait for the reads on the bus and
       the B responses. It waits for no other MSHR.
   * - B10
     - FENCE.I waits until every dirty line is in the buffer and jc_biu has taken all of
       them.
   * - B11
     - See the outcome of a fill. A PTE read made only for a hart in runahead counts as a
       prefetch.
   * - P1
     - Lookup and invalidation are one MP0 cycle, so no fill writes the set between them. A
       fill has priority over a back-invalidate.
   * - P2
     - Loads lose their bank to every main pipe access of the next cycle.
   * - P3
     - A load in TG replays when MP0 writes a tag or clears a valid bit of its set.
   * - P4
     - A fill, eviction, clean or back-invalidate of the set is not granted while a drain or
       locked write into the set is in MP0 or MP1.
   * - P5
     - A read is not granted when its MP1 read would meet the MP2 write of the access ahead
       in its bank.
   * - P6
     - An MSHR whose miss ends in the cycle answers BUSY to drains, locked accesses and
       walks. A load joins up to the cycle of the last beat, and the MSHR is freed only
       when no load waits on it and no walk still reads its buffer.
   * - P7
     - Line events leave one cycle after the change, also for a back-invalidate that marked
       a filled MSHR, and jc_lsu marks every uncommitted load of the line that has passed
       TG, except the ROB head load for a line that left.
   * - P8, P9
     - Fill responses carry ``fl_noinst_o`` and jc_lsu applies the ROB head test. Kills
       remove loads from every stage and wait.
   * - P10, P11
     - An SC fails at acceptance without a reservation, or at its read when the reservation
       is gone. The line is locked from the read to the write. A back-invalidate clears
       the reservation at its lookup.
   * - P12, P13
     - See the replacement rule, the protection under Back-invalidates, and the arbiter.

Ports
-----

Per-hart vectors hold hart *h* in bits ``[W*h+W-1:W*h]``. Per-pipe vectors hold P4 in slice
0 and P5 in slice 1. Every input is sampled at the rising edge of ``clk_i``. The table names
the neighbour port that each port connects to. A handshake transfers in a cycle in which
valid and ready are both high, and a valid is held with its payload until then.

.. list-table:: Clock, reset, kills and hart state
   :header-rows: 1
   :widths: 26 6 10 58

   * - Port
     - Dir
     - Width
     - Meaning and timing
   * - clk_i
     - in
     - 1
     - Core clock.
   * - rst_ni
     - in
     - 1
     - Synchronized active-low reset. Control state resets, arrays do not.
   * - brk_valid_i, brk_mispredict_i, brk_tag_i
     - in
     - 1, 1, 4
     - Branch resolution of the kill bus.
   * - flush_valid_i, flush_hart_i
     - in
     - 1, 1
     - Hart flush of the kill bus. A flush of a hart that is not in runahead also clears
       the hart's reservation, which covers every trap.
   * - ra_active_i
     - in
     - NUM_HARTS
     - jc_ra: the hart is in runahead, from its entry cycle until its exit flush.
   * - ra_enter_i
     - in
     - NUM_HARTS
     - jc_ra: one-cycle pulse at runahead entry. Detaches the hart's waiting loads in that
       cycle.
   * - sleep_i
     - in
     - NUM_HARTS
     - jc_rob ``sleep_next_o``: the hart is asleep in WFI in the next cycle. jc_dc registers
       it, and the register, which equals jc_rob ``sleep_o``, sets the hart's MSHR share
       (see MSHR share). No path leads from this port to an output or to the allocation
       within one cycle.
   * - pf_cap_i
     - in
     - 5
     - jc_biu ``smt_pf_cap_o``: most prefetch MSHRs in use (SMT_CTRL.PF_CAP).

.. list-table:: Loads, to and from jc_lsu
   :header-rows: 1
   :widths: 26 6 10 58

   * - Port
     - Dir
     - Width
     - Meaning and timing
   * - ld_valid_i
     - in
     - 2
     - ``dc_tg_valid_o``: a load in TG. No handshake, jc_dc takes every load.
   * - ld_hart_i, ld_br_mask_i, ld_lq_idx_i
     - in
     - 1, 16, 5 per pipe
     - ``dc_tg_*``: hart, branch mask and LQ entry of the load.
   * - ld_paddr_i, ld_size_i, ld_unsigned_i
     - in
     - 40, 2, 1 per pipe
     - ``dc_tg_*``: physical address, naturally aligned and cacheable, log2 of the size,
       zero extension.
   * - ld_ra_i
     - in
     - 2
     - ``dc_tg_ra_o``: the load belongs to a hart in runahead.
   * - ld_fwd_mask_i, ld_fwd_data_i
     - in
     - 8, 64 per pipe
     - ``dc_da_fwd_*``: in DA, the bytes that the store queue forwards, in the lanes of the
       load's 8-byte word.
   * - ld_fwd_stall_i
     - in
     - 2
     - ``dc_da_fwd_stall_o``: in DA, the load must not use the cache. It ends REPLAY with
       no MSHR request.
   * - ld_lw_ok_o
     - out
     - 2
     - ``dc_lw_ok_i``: in E+3, from flops, the load in LW will end HIT or INV unless LW finds
       a data error.
   * - ld_lw_hit_o
     - out
     - 2
     - ``dc_lw_hit_i``: in E+3, from flops, the load in LW will end HIT unless LW finds a
       data error. jc_lsu keeps the wakeup of a runahead load only with this bit.
   * - ld_res_valid_o, ld_res_status_o
     - out
     - 2, 3 per pipe
     - ``dc_res_valid_i``, ``dc_res_status_i``: outcome of the load that was in TG three
       cycles before (E+4), from flops. A load killed on the way gives no result.
   * - ld_res_data_o
     - out
     - 64 per pipe
     - ``dc_res_data_i``: value of a HIT, aligned and sign- or zero-extended. Zero
       otherwise.
   * - fl_valid_o, fl_ready_i
     - out, in
     - 1, 1
     - Fill response of a waiting load. Held until ready, unless a kill or ``ra_enter_i``
       of its hart removes it, in which case valid falls without a transfer.
   * - fl_lq_idx_o, fl_data_o
     - out
     - 5, 64
     - LQ entry and value, aligned and extended.
   * - fl_err_o
     - out
     - 1
     - The fill ended with SLVERR or DECERR. The load takes a load access fault.
   * - fl_poison_o
     - out
     - 1
     - Always low. A fill response is served from the MSHR's line buffer, which holds no
       check bits.
   * - fl_noinst_o
     - out
     - 1
     - The fill was not installed. jc_lsu marks the load unless it is at its hart's ROB
       head.
   * - lev_valid_o, lev_kind_o, lev_hart_o, lev_line_o
     - out
     - 2, 2, 2, 2 x 34
     - Line events, from flops. Slot 0 carries kind 0: a line left the cache (eviction,
       back-invalidate, or invalidation by a repair), one cycle after MP0 changed its tag or
       valid bit, or a back-invalidate marked a filled MSHR of the line. Slot 1 carries kind 1: a store, SC or AMO of hart ``lev_hart_o`` wrote the
       line, one cycle after the write. Both slots can be valid in one cycle.

.. list-table:: Committed stores, to and from jc_lsu
   :header-rows: 1
   :widths: 26 6 10 58

   * - Port
     - Dir
     - Width
     - Meaning and timing
   * - dr_valid_i, dr_ready_o
     - in, out
     - 1, H
     - Committed store. Ready has one bit per hart, high while the hart's 4-entry drain
       queue has room, from flops, and does not depend on valid.
   * - dr_hart_i, dr_sq_idx_i
     - in
     - 1, 5
     - Hart and SQ entry of the store.
   * - dr_paddr_i, dr_mask_i, dr_data_i
     - in
     - 37, 8, 64
     - Word address (physical address bits 39:3), byte mask and data in the lanes of the
       word.
   * - dr_done_valid_o, dr_done_sq_idx_o
     - out
     - 1, 5
     - The store is performed: written to its line or merged into its MSHR. One pulse per
       store, in the order of acceptance within its hart, the cycle after the drain's MP2
       cycle.
   * - dr_fill_wait_o
     - out
     - H
     - A merged store of the hart waits in an MSHR for its fill. Registered.

.. list-table:: LR, SC and AMOs, to and from jc_lsu
   :header-rows: 1
   :widths: 26 6 10 58

   * - Port
     - Dir
     - Width
     - Meaning and timing
   * - lk_req_valid_i, lk_req_ready_o
     - in, out
     - 1, 1
     - Locked access at the ROB head. Ready is high while no locked access is in jc_dc and
       the request's hart is not in runahead, so it depends on ``lk_req_hart_i``.
   * - lk_req_hart_i, lk_req_kind_i
     - in
     - 1, 2
     - Hart, and kind LR (0), SC (1) or AMO (2).
   * - lk_req_paddr_i
     - in
     - 40
     - Address, naturally aligned. The reservation matches the whole address.
   * - lk_rsp_valid_o, lk_rsp_data_o
     - out
     - 1, 64
     - One-cycle response with the 8-byte word that holds the address, in its lanes, as it
       stood before the access. Zero when the access did not read the word: an SC that fails
       without a reservation, or an access whose fill failed.
   * - lk_rsp_err_o, lk_rsp_poison_o, lk_rsp_resv_o
     - out
     - 1, 1, 1
     - The line's fill failed, the word is poisoned (uncorrectable in a dirty line), and
       for an SC the hart holds a reservation for this address.
   * - lk_wr_valid_i, lk_wr_data_i, lk_wr_mask_i
     - in
     - 1, 64, 8
     - The write of an SC or AMO, exactly one cycle after its response, in the lanes of the
       word. A zero mask writes back the word that was read. The line stays locked from the
       read to this write, and no write follows an LR.

.. list-table:: Page-table reads, to and from jc_mmu
   :header-rows: 1
   :widths: 26 6 10 58

   * - Port
     - Dir
     - Width
     - Meaning and timing
   * - ptw_req_valid_i, ptw_req_ready_o
     - in, out
     - 1, 1
     - Read of one 8-byte PTE. Ready is high while the walker named by ``ptw_req_id_i`` has
       no read in jc_dc.
   * - ptw_req_id_i, ptw_req_hart_i, ptw_req_paddr_i
     - in
     - 1, 1, 37
     - Walker, hart, and the PTE's address (physical address bits 39:3).
   * - ptw_req_nomiss_i, ptw_req_ra_i
     - in
     - 1, 1
     - On a miss, answer with ``ptw_rsp_miss_o`` and allocate nothing. The read is made only
       for a hart in runahead, so a failed fill of its line counts as a runahead drop.
   * - ptw_rsp_valid_o, ptw_rsp_id_o
     - out
     - 1, 1
     - One-cycle response, in any order between the walkers.
   * - ptw_rsp_data_o, ptw_rsp_err_o, ptw_rsp_miss_o
     - out
     - 64, 1, 1
     - The PTE. Error when the fill failed or the word is poisoned, miss for a no-miss read
       that missed.

.. list-table:: FENCE.I, to and from jc_rob
   :header-rows: 1
   :widths: 26 6 10 58

   * - Port
     - Dir
     - Width
     - Meaning and timing
   * - clean_req_i
     - in
     - 1
     - ``dc_clean_req_o``: write back every dirty line. Level, held until the done pulse and
       dropped after it.
   * - clean_hart_i
     - in
     - H
     - ``dc_clean_hart_o``: the hart of the FENCE.I, steady while ``clean_req_i`` is high.
   * - clean_done_o
     - out
     - 1
     - ``dc_clean_done_i``: one-cycle pulse when the clean has finished. A request still
       high in the cycle of the pulse does not start another clean.

.. list-table:: Runahead counters, to jc_ra
   :header-rows: 1
   :widths: 26 6 10 58

   * - Port
     - Dir
     - Width
     - Meaning and timing
   * - ld_res_miss_o
     - out
     - 2
     - The result is a MISS and the load waits on ``ld_res_mshr_o``.
   * - ld_res_hart_o, ld_res_lq_idx_o, ld_res_mshr_o
     - out
     - 1, 5, 4 per pipe
     - Hart, LQ entry and MSHR of the result.
   * - fill_valid_o, fill_mshr_o
     - out
     - 1, 4
     - Pulse in the cycle after the last beat of the MSHR's fill, installed or not.
   * - mshr_alloc_o
     - out
     - 16
     - MSHRs allocated in the cycle before.
   * - mshr_alloc_pf_o
     - out
     - 16 per hart
     - Of ``mshr_alloc_o``, the MSHRs that a runahead load of the hart allocated as a
       prefetch, exactly the allocations that ``evt_pf_issued_o`` counts.
   * - mshr_busy_o
     - out
     - 5
     - MSHRs in use, 0 to 16. jc_biu takes it too, for MSHR_OCC and MSHR_FULL.
   * - mshr_kept_o
     - out
     - H
     - Some MSHR is free, but a prefetch of the hart may take none of them (the other
       hart's share, or a drain or locked read of the hart that waits for an MSHR). From
       flops. Always low in st1.
   * - pf_busy_o
     - out
     - 5
     - MSHRs held by runahead prefetches, 0 to 16.
   * - evt_pf_issued_o, evt_pf_dropped_o
     - out
     - 2 per hart
     - Prefetch MSHRs allocated in the cycle, and runahead loads that found the cap reached
       or no MSHR free plus prefetch fills and runahead PTE reads that failed.

.. list-table:: Line reads, write-backs and back-invalidates, to and from jc_biu
   :header-rows: 1
   :widths: 26 6 10 58

   * - Port
     - Dir
     - Width
     - Meaning and timing
   * - dc_rd_req_valid_o, dc_rd_req_ready_i
     - out, in
     - 1, 1
     - Line read of an MSHR, from flops.
   * - dc_rd_req_mshr_o, dc_rd_req_line_o, dc_rd_req_pf_o
     - out
     - 4, 34, 1
     - MSHR, line address, runahead prefetch.
   * - dc_fill_valid_i, dc_fill_ready_o
     - in, out
     - 1, 1
     - Fill beat. Ready is high in every cycle out of reset.
   * - dc_fill_mshr_i, dc_fill_beat_i, dc_fill_last_i
     - in
     - 4, 2, 1
     - MSHR, beat number (bytes 16k to 16k+15 of the line), last beat.
   * - dc_fill_data_i, dc_fill_err_i
     - in
     - 128, 1
     - Data, and SLVERR or DECERR on this beat.
   * - dc_wb_req_valid_o, dc_wb_req_ready_i
     - out, in
     - 1, 1
     - Write-back of a buffer entry, from flops.
   * - dc_wb_req_idx_o, dc_wb_req_line_o, dc_wb_req_data_o
     - out
     - 3, 34, 512
     - Entry (its AWID), line address and line data.
   * - dc_wb_done_valid_i, dc_wb_done_ready_o, dc_wb_done_idx_i
     - in, out
     - 1, 1, 3
     - B response of an entry, which frees it. Ready is high in every cycle out of reset.
       jc_biu logs a write-back error itself.
   * - bi_inv_valid_i, bi_inv_slot_i, bi_inv_line_i
     - in
     - 1, 2, 34
     - One-cycle pulse of an accepted back-invalidate, with its slot.
   * - bi_inv_fly_i
     - in
     - 16
     - With the pulse, the MSHRs whose reads of the line had passed AR at the acceptance.
   * - bi_dc_done_valid_o, bi_dc_done_slot_o
     - out
     - 1, 2
     - One pulse per slot when jc_dc's part of the back-invalidate is complete (see
       Back-invalidates).

.. list-table:: Errors and injection, to and from jc_biu
   :header-rows: 1
   :widths: 26 6 10 58

   * - Port
     - Dir
     - Width
     - Meaning and timing
   * - err_evt_valid_o, err_evt_code_o, err_evt_array_o
     - out
     - 1, 4, 3
     - Error event (source 0 of jc_biu), from flops, one a cycle, with the ERR_STATUS event
       code and the array.
   * - err_evt_hart_o, err_evt_addr_o
     - out
     - 1, 40
     - Hart where known (zero for main pipe events) and the line address.
   * - inj_arm_i, inj_double_i, inj_target_i, inj_bit0_i, inj_bit1_i
     - in
     - 1, 1, 3, 8, 8
     - ERR_INJ fields. jc_dc acts on targets 2 (L1D tag) and 3 (L1D data).
   * - inj_done_o
     - out
     - 1
     - The armed flip was applied in this cycle.

I/O loads and stores do not pass through jc_dc. jc_lsu drives jc_biu's ``dc_io_*`` ports
itself and keeps the order of rule 8 of memory ordering.

Synthesis
---------

``make synth UNITS=jc_dc HARTED_UNITS=jc_dc`` maps jc_dc with two harts to 187,124 cells, 37,910
of them flops, and the eight data banks to SRAM macros. It meets the 2,780 ps clock at the slow
corner with 34 ps to spare, by the synthesis estimate of the layout. No place-and-route run has
timed it.

Verification
------------

``make test-jc_dc`` runs the unit testbench, which is written from this section and the
interface specification. The verification plan, section on jc_dc, lists its cases and
checkers. The jc_dc checker in the SVA folder holds the assertions on the ports above.

Known issues
------------

* The memory protocol models check the form of the rules that their section "Results"
  gives, which may be earlier than the form of section "Rules for the specification".
* A load of a set that holds a locked line replays for the few cycles of the lock, which
  costs time for loads of other lines of that set.

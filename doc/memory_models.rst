Memory protocol models
======================

Two Murphi models check the protocol between the L1 caches and the private L2
and the L1D pipeline that reads and writes the cache state. The L1D RTL must
follow the rules that they settled (see `Rules for the specification`_). The message model is
``dv/model/l1_l2_msgs.m`` and the pipeline model is ``dv/model/l1d_pipe.m``.
Both are checked exhaustively by rumur at the smallest size at which requests
collide.

Running the models
------------------

You run both models with::

   make model

The target needs the Debian package ``rumur``. It generates the checker of
each model with ``rumur --threads 1 --pack-state off``, compiles it with
``cc -O2 -mcx16``, runs it on one thread and keeps its log in
``build/murphi/<model>.log``. While a model runs you see its state count every
200,000 states. At the end of each model you see every cover with its hit
count, the state count and the verdict. The target fails when rumur is
missing, when a model reports a failed assertion or invariant, a deadlock or a
violated liveness property, or when a cover is never hit. The target is not
part of CI.

Message model
-------------

The message model holds the messages between the L1D, the L1I and the L2 on
the AXI4 read and write channels and on the back-invalidate channels. Every
message that a state does not expect is an assertion. The model has these
parts.

.. list-table::
   :header-rows: 1

   * - Part
     - Size in the model
     - State
   * - Lines
     - 2 (symmetric)
     - L1D state (invalid, clean, dirty) and data age, L1I valid bit
   * - MSHRs
     - 2
     - line, demand waiter or prefetch only, committed store or locked access,
       not-to-install flag, answer
   * - L1I misses
     - 1 in flight at a time, in the slot of either hart
     - line, the fetch that started it (until a FENCE.I detaches it),
       not-to-install flag, answer and its data age
   * - Store or locked access
     - 1 waiting at a time
     - line, whether it has joined an MSHR, reads of its line that it met
   * - ARIDs
     - 2
     - ARID *s* carries MSHR *s* and the L1I miss of hart *s*, with their order
   * - Write-back buffer
     - 2 entries (symmetric)
     - line, data age, held or sent
   * - Back-invalidate
     - 1 outstanding per line
     - lookup or waiting in the core, response in flight to the L2
   * - L2
     - per line
     - owned, given to the core, back-invalidate out, read answered while out

A store hits a valid line and makes it dirty. A load or a runahead prefetch
that misses allocates an MSHR, and a demand load can join a prefetch MSHR. A
committed store, LR or AMO that misses (a store or locked access below; the
model treats the three alike) joins the MSHR of its line, or allocates one
when there is none. When the MSHR of its line is marked not to install, it
waits until that MSHR is freed, and then allocates the next MSHR of the line
itself: until it does, no load or prefetch allocates one for the line. The
MSHR that holds it installs its fill and performs it on the line in the same
step (the line becomes dirty), or ends it with an error response. A
clean (the FENCE.I write-back) copies a dirty line into the write-back buffer
and keeps it valid and clean, and it may happen to any dirty line at any time.
FENCE.I completes when no line is dirty. Evictions happen at any time. The L2
acquires and gives up lines, and while it does not own a line another agent
may write it. It answers a read only while it owns the line. It may return
SLVERR or DECERR on a read of a line that it could not get, which keeps error
responses from hiding a deadlock, and on the read of an MSHR that a
back-invalidate excepted, so that the error ends the lookup's wait.

When the core accepts a back-invalidate, it marks not to install the MSHRs and
the L1I miss of the line whose reads are on the bus, except an MSHR that holds
a store or locked access. A read that has not gone out on AR (held behind a
write-back, or requested during the back-invalidate) is never marked. A read
requested during the back-invalidate is held until the response handshake and
goes out in the step of the handshake, before the L2 can send another
back-invalidate of the line. The lookup waits until every MSHR that it
excepted has installed or ended with an error. A marked MSHR serves its
waiting loads and is dropped. A marked L1I fill serves the fetch that started
the miss, once, if no FENCE.I has detached it, and is dropped.

The L2 may send a back-invalidate of a line in any step in which it owns the
line and has none out for it. The model therefore includes the L2 that takes
a line back after each read it accepts or answers.

Data is kept as an age per copy instead of a counter. Every copy of a line
(L1D, write-back buffer entry, fill answer, L2 or memory) is the newest
value, an older value, or older than the value at the last FENCE.I. A store or
a write by another agent makes its own copy the newest and ages every other
copy. This is exact for the checks below and lets stores repeat without a
bound.

The model checks these properties.

.. list-table::
   :header-rows: 1

   * - Kind
     - Property
   * - Ownership
     - The L1D and the L1I hold only lines that the L2 owns and has given to
       the core. A store writes only such a line. A write-back arrives only
       for such a line. At the back-invalidate response the line is invalid in
       both L1s.
   * - Data
     - A valid L1D copy is the newest value. A demand load served by a fill
       reads the newest value, so no load reads a value older than one that
       was seen before. After the last B of a line the L2 holds the newest
       value, and a line with no dirty copy and no write-back is newest in the
       L2 or memory. A fetch issued after FENCE.I reads no value older than the
       one current at FENCE.I, and so does a fetch served by an L1I fill that
       is not installed.
   * - Order
     - Reads that share an ARID return in AR order. A fill lands in an invalid
       line. The L2 has one back-invalidate out per line and receives a
       response only for one that is out.
   * - Progress
     - A store or locked access meets at most two reads of its line: the
       marked MSHR that it waited for and the MSHR that serves it. A marked
       MSHR never holds a store or locked access. From every state the core
       can reach a state with no miss, write-back, back-invalidate or waiting
       store in flight (liveness), and rumur finds no deadlock.

Pipeline model
--------------

The pipeline model steps the L1D and the load and store queues one clock
cycle at a time. A cycle is one rule that takes the loads issued, the drain
started and the fill taken in that cycle, reads every table as it stood at the
start of the cycle and writes the new state at its end. The write-back
acknowledge from the L2, the arrival and the response of a back-invalidate and
the end of the reservation's protection happen between cycles.

.. list-table::
   :header-rows: 1

   * - Part
     - Size in the model
     - State
   * - Set
     - 1 set of 2 ways
     - tag (invalid, the tracked line, another line), dirty, data
   * - MSHR
     - 1, for the tracked line
     - held behind a write-back or a back-invalidate, sent, not-to-install
       flag, bits of the stores merged into it
   * - Write-back buffer
     - 1 entry
     - busy, data
   * - Back-invalidate
     - 1
     - pending, tag cycle, invalidate cycle, waiting for the response, the
       protection windows that its lookup waits for
   * - Load pipes
     - 2 loads issued a cycle
     - TG, DA and LW held in the load queue entry
   * - Load queue
     - 2 entries per hart
     - stage, way, value, executed and marked bits
   * - Drain
     - 1 operation started a cycle
     - read cycle, then merge and write of one word (stores, LR and SC)
   * - Reservation
     - 1 per hart
     - valid, protected
   * - Harts
     - 2
     - program, ROB head, reads of the line that its waiting store or LR met

Each hart runs one of three programs, chosen at reset: two loads of the
tracked line, one store to it, or an LR and SC that repeats until the SC
succeeds. Data is a set of bits, one for each hart's store, one for a write by
another agent (allowed once, at a back-invalidate response) and one that
marks another line's data. A drain merges its bit into the word it read.

A store that misses merges its bit into the MSHR of the line and is done, and
it marks the other hart's loads as its write would; the MSHR then installs the
line dirty. An LR that misses joins the MSHR and is
served by its install. Neither joins a marked MSHR: it retries until the MSHR
is freed and then allocates the next one itself, and until then a load that
misses on the line replays instead of allocating. A back-invalidate marks the
MSHR only when its read is on the bus and it holds no store and no LR. A read
requested during a back-invalidate is held and goes out in the step of the
response. The lookup starts only when no excepted MSHR is left to install and
no reservation is protected. A reservation is protected from the LR that sets it
while no back-invalidate is pending, and from the install of an MSHR that
serves an LR, until the SC or the end of the 64-cycle window. An LR made while
a back-invalidate is pending starts no protection. The lookup clears the
reservations when it invalidates the line. A back-invalidate may arrive in
any cycle in which none is pending, so the model includes the L2 that takes
the line back after each read.

The model checks these properties.

.. list-table::
   :header-rows: 1

   * - Kind
     - Property
   * - Order
     - Two loads of one hart to the line never commit new then old. A load
       never returns another line's data.
   * - Data
     - The newest copy of the line (the cache, the write-back buffer or the
       L2) always holds every store that has completed, so no store is lost.
       A drain writes only its own line.
   * - Atomicity
     - An SC succeeds only when no other write reached the line since its LR.
       An SC that holds a reservation finds its line in the cache.
   * - Ownership
     - A back-invalidate removes only its own line, and the line is invalid
       at the response. The line is in one way at most, and only the tracked
       line is dirty.
   * - Progress
     - A store or LR meets at most two reads of its line: the marked MSHR that
       it waited for and the MSHR that serves it (a store's count runs until
       its bits are installed). A back-invalidate's lookup waits for at most
       one protection window. A marked MSHR holds no store, no LR waits on a
       fill that is not installed, and an excepted MSHR installs before the
       lookup. From every state every hart can finish its program
       (liveness), and rumur finds no deadlock.

What the models leave out
-------------------------

The message model leaves out I/O reads and writes, R and W beats, channel
backpressure and reset. A write-back is one message, and the L2 writes it and
returns its B in one step. A held write-back or read is sent in the step of
the B that frees it. The L2 grants every read exclusively, including L1I
reads. A back-invalidate is accepted in the step in which it is sent. An error
response reaches the core in the step in which the L2 gives it, and only for
a line that the L2 does not own or for the read of an excepted MSHR.
Write-backs never fail, so the error interrupt is not modelled. A store or
locked access that misses is performed in the step in which its MSHR
installs, so it is visible from its install in this model, not from its merge,
and the protection window does not arise (the pipeline model checks it). Loads
and walks are alike to the model, and so are stores, LRs and AMOs. The last
beat, the serving of the waiters and the install are one step, so a waiter
cannot join after the last beat. Flushes other than FENCE.I, which only detach
a fetch from its miss, are left out. FENCE.I has no hart in the model and
detaches the fetches of both harts, which is stricter than the rule: the other
hart's fetch, which may be served a value older than the FENCE.I because the
ISA allows it without a FENCE.I of its own, is not checked.

The model was cut down to finish in five minutes. The first version kept a
data counter of three values per line and did not finish (more than 19
million states when it was stopped); the data ages above replaced it. With the
forward-progress rules, a waiting store or locked access per line and two L1I
misses in flight, a draft of the present model reached 12,162,357 states in
550 s. One waiting store or locked access in all still gave 6,500,466 states
and 263 s before the liveness proof, on a machine with a load average near 25.
One L1I miss in flight at a time brought it to the figure in `Results`_. Two
L1I misses in flight at once, and two stores or locked accesses waiting at
once, are therefore not checked.

The pipeline model tracks one line and treats every other line as one clean
line that is never accessed. Loads and stores of one hart never meet, so
store-to-load forwarding and the ordering checks between a hart's own stores
and loads are left out. I/O, AMOs, traps, ECC and runahead are left out.
Traps therefore never clear a reservation. The write-back buffer has one
entry and only the tracked line is dirty, so a back-invalidate never waits for
the buffer. Bank conflicts between two reads are not modelled. The 64-cycle
protection of a reserved line ends at any cycle, so the model counts the
windows that a lookup waits for, not cycles, and the 64-cycle bound of the
wait is not checked. A fill arrives in any cycle after its read was sent.
The last beat, the serving of the waiters and the install are one cycle: a
load that misses in that cycle joins and is served in the next, and a load
that misses after it replays. A back-invalidate therefore never meets an MSHR
whose last beat has come and whose fill has served loads, and the line event
for that case is not checked. A line that leaves marks every load that has
read it, the load at the ROB head included. A back-invalidate arrives between cycles, so a
drain or LR always sees the mark of a back-invalidate that arrived before its
cycle, and the busy answer in the cycle of the arrival is not modelled. The
reads of an LR are counted per LR, because the SC may come after the window
in the model: an LR and SC pair whose SC fails starts again with a new count.
Walks, the L1I, flushes and bus errors are left out too.

Results
-------

``make model`` measured these figures on one thread of a machine that was
shared with other jobs (load average between 13 and 17 on eight cores), after
rules B4, B5, B7, P6, P11 and P12 were changed in both models so that a
committed store, locked access, walk or fetch completes while the L2 takes its
line back after every read.

.. list-table::
   :header-rows: 1

   * - Model
     - States
     - Rules fired
     - Check time
     - Result
   * - ``l1_l2_msgs.m``
     - 984,224
     - 6,148,299
     - 70 s
     - no error, every cover hit, liveness proved
   * - ``l1d_pipe.m``
     - 285,954
     - 1,342,207
     - 30 s
     - no error, every cover hit, liveness proved

The covers show that the collisions are reached.

.. list-table::
   :header-rows: 1

   * - Message model cover
     - Hits
   * - store dirties a line whose write-back waits for B
     - 111,408
   * - second write-back of a line waits for the first B
     - 21,054
   * - miss allocated during a back-invalidate
     - 325,612
   * - read waits for a write-back B
     - 274,528
   * - store or locked access allocates during a back-invalidate
     - 112,654
   * - store or locked access allocates after its marked MSHR was freed
     - 31,994
   * - fetch read waits for a write-back B
     - 67,104
   * - back-invalidate lookup finds its dirty line gone
     - 536,626
   * - back-invalidate meets an MSHR in flight
     - 279,802
   * - back-invalidate meets an L1I miss in flight
     - 154,374
   * - back-invalidate excepts an MSHR with a store or locked access
     - 79,448
   * - read answered while the back-invalidate was out
     - 39,272
   * - read held by a back-invalidate is issued after the response
     - 98,526
   * - FENCE.I drops an L1I fill in flight
     - 458,311
   * - L2 answers a fill while a back-invalidate is out
     - 165,220
   * - error on a demand fill faults the load
     - 43,720
   * - error on a prefetch fill is dropped
     - 7,456
   * - error on an excepted fill ends the lookup wait
     - 58,120
   * - error on a fetch fill faults
     - 10,103
   * - ARID shared by an L1I and an L1D read
     - 51,774
   * - uninstalled fill serves a demand load
     - 39,148
   * - excepted fill installs during a back-invalidate
     - 58,052
   * - marked fill is dropped while a store or locked access waits
     - 25,736
   * - uninstalled L1I fill serves the fetch that missed
     - 122,438
   * - back-invalidate response waits for a write-back B
     - 216,206
   * - two write-backs of one line in the buffer
     - 241,649

.. list-table::
   :header-rows: 1

   * - Pipeline model cover
     - Hits
   * - marked load replays at the ROB head
     - 287,902
   * - SC succeeds
     - 11,264
   * - load in DA loses its bank to a write
     - 80,896
   * - load in TG replays after a set change
     - 295,936
   * - load misses in the cycle its fill lands
     - 21,824
   * - load replays while a store or LR waits to allocate
     - 1,560
   * - store of the other hart marks loads
     - 4,248
   * - drain read retried after a set change
     - 58,908
   * - SC fails without a reservation
     - 10,178
   * - LR during a back-invalidate sets no protection
     - 952
   * - drain misses in the cycle its fill lands
     - 3,408
   * - store or LR waits for a marked MSHR
     - 1,128
   * - store or LR allocates after its marked MSHR was freed
     - 2,048
   * - uninstalled fill serves a younger load
     - 10,064
   * - excepted MSHR with an LR installs during a back-invalidate
     - 2,672
   * - excepted MSHR with a store installs during a back-invalidate
     - 1,584
   * - load joined in the fill cycle is served after it
     - 88,224
   * - eviction of the tracked line
     - 107,608
   * - back-invalidate meets the MSHR
     - 13,716
   * - back-invalidate excepts an MSHR with a store or LR
     - 1,504
   * - back-invalidate meets a drain in flight
     - 1,304
   * - read held by a back-invalidate is issued after the response
     - 11,896

Rules for the specification
---------------------------

The models hold these rules. Each one must appear in the specification, and
the RTL must implement it as written. Rules B1 to B11 concern the bus and the
L2, and rules P1 to P13 the L1D pipeline. Rules B1, B4, B5, B7, B10, P4, P5,
P6, P7, P10, P11 and P12 differ from the form that the models first checked.
`Changes after the models`_ gives each change, its reason and the test that covers it.

B1. No L1D read of a line is issued while the write-back buffer holds a
write-back of that line, sent or not. No L1I read of a line is issued while a
write-back of that line that jc_biu has taken waits for its B response. The
read is issued when the B of the last such write-back arrives.

B2. A write-back of a line whose earlier write-back waits for its B stays in
the buffer and is sent when that B arrives. A dirty line is not evicted,
cleaned or written back for a back-invalidate while the buffer holds an
unsent write-back of the same line, so the buffer holds at most one unsent
write-back per line.

B3. The core matches every R burst to its requester through a FIFO per ARID
in AR order. An L1D fill and an L1I fill may share an ARID.

B4. When the core accepts a back-invalidate, it marks not to install its fill
every MSHR and L1I miss of the line whose read is on the bus (its AR handshake
has happened and its fill is neither installed nor dropped) and that holds no
committed store and no locked access (LR or AMO). An MSHR of the line whose
read is on the bus and that holds either is excepted: it is not marked and
installs its fill. A read that is requested but not issued, which includes
every read of the line requested from the capture of the request to its
response handshake, is held in jc_biu until that handshake and is never
marked. jc_biu issues the reads that it held for a back-invalidate before it
captures the next back-invalidate of the same line. A drain, LR or AMO that
looks the MSHRs up in the cycle in which the back-invalidate reaches jc_dc
retries.

B5. A fill that is marked not to install serves, once, the requests that wait
on it at its last beat and is then dropped: loads, a walk, which takes its
PTE from the fill's line buffer, and the fetch that started an L1I miss if its
hart has had no flush since. A committed store, LR or AMO never joins a marked
MSHR. It retries until that MSHR is freed, and meanwhile no other request
allocates an MSHR of the line, so it allocates the next one itself. That
MSHR's read is held under B4 if the back-invalidate is still pending, and it
installs. So a committed store, LR/SC pair or AMO needs at most two reads of
its line.

B6. The back-invalidate lookup invalidates the line in both L1s. A dirty L1D
copy is copied into the write-back buffer first, and the lookup waits while
no buffer entry is free or the buffer holds an unsent write-back of the line.
A lookup that waits reads the line again when it retries, because an eviction
or a clean may have taken the dirty data meanwhile. It then invalidates the
clean copy or finds the line gone.

B7. The core sends the back-invalidate response when its lookup has finished,
every read of the line that was on the bus when the request was accepted has
received its last beat, and every write-back of the line has received its B.
This includes a write-back that an eviction or a clean started before the
request arrived. jc_dc starts the lookup once every MSHR that B4 excepted has
installed its line or ended with an error response, and while the line is
protected (P12) it waits at most 64 cycles from the later of the
back-invalidate's arrival in jc_dc and the last of those installs, not
counting the cycles in which the locked path serves the other hart. jc_dc
reports its lookup done once jc_biu has taken every write-back of the line,
and jc_biu waits for the reads and the B responses. MSHRs and L1I misses of
the line whose reads are held under B4 do not delay the response.

B8. The L2 answers reads and write-backs without waiting for a back-invalidate
response.

B9. When the L2 answers a read of a line while its back-invalidate of that
line is outstanding, it must still count the line as held by the core after
the response arrives, because the core may have sent the response before it
issued that read. Only a later back-invalidate releases the line. Under B4
the core issues no read of the line in that window, so it never relies on
this, but the rule stays a requirement on the L2.

B10. FENCE.I completes once every dirty L1D line has been copied into the
write-back buffer, jc_biu has taken every write-back in the buffer, the L1I
has been invalidated and its fills in flight have been marked not to install.
It need not wait for the B responses, because an L1I miss to a line waits for
the write-back of that line under B1.

B11. SLVERR or DECERR on a fill frees the MSHR or L1I miss without installing
the line. Every waiting demand load or LR takes an access fault, and an MSHR
with no demand waiter (a runahead prefetch) drops the error.

P1. The fill and back-invalidate tag port serves one request a cycle. A
back-invalidate holds it for its tag cycle and its invalidate cycle, so no
fill writes the set between the two. A fill that arrives in those cycles
waits, and a back-invalidate that is ready to start yields to a fill that
arrives in the same cycle.

P2. A fill that is installed writes all banks in its cycle, and a drain
write takes the bank of its word. A load in DA in a cycle with such a fill or
a drain write is replayed.

P3. A load in TG is replayed when a fill, an eviction or a back-invalidate
writes the tags of its set in the same cycle.

P4. A fill, eviction, clean or back-invalidate of a set is not started while
a drain or locked write into that set is between its tag lookup and its word
write. When both ask in one cycle, the fill, eviction or back-invalidate goes
first and the drain waits. The tags of the set therefore never change between
a drain's read and its write.

P5. A drain, LR, SC or AMO read is not started when it would read its bank in
the cycle in which the access ahead writes that bank. It reads the array after
that write, so it sees the written word without a bypass.

P6. A load that misses in the cycle in which the MSHR of its line receives its
last beat joins that MSHR and is served from its line buffer. After that cycle
the MSHR takes no new load, and a load that misses on its line replays. An
MSHR is freed only in a cycle in which no load waits on it, and a load that
joins in one cycle is counted as waiting from the next, before the MSHR can be
freed. A drain, locked access or walk that misses in a cycle in which the miss
ends (its last beat, its install, or a back-invalidate that marks it after the
last beat) does not join and retries.

P7. When a line leaves the L1D (eviction or back-invalidate) or the other
hart's store or SC writes it, every uncommitted load of the line that has read
its data is marked, except that a line leaving does not mark the load at its
hart's ROB head. This includes loads in LW and loads whose DA read is in that
same cycle, not only executed loads. A back-invalidate that marks an MSHR of
the line after its last beat sends the event of a line leaving at its lookup,
although the line is not in the L1D, because the fill may have served loads.

P8. A load served by a fill that is not installed is marked unless it is at
the ROB head. A marked load replays through a hart flush when it reaches the
ROB head.

P9. A hart flush removes the hart's loads from TG, DA and LW and from their
MSHR waits in the cycle of the flush.

P10. LR and SC use the drain's read and write cycles. LR reads the word under
P5 and sets the reservation in its read cycle. An SC without a reservation
fails at once. An SC with one decides in its read cycle and locks the line
from that read to its write, so nothing can clear the reservation between
them. An SC whose reservation was cleared before its read fails.

P11. The reservation is cleared by the SC, by the eviction of the line, by the
invalidation of the line in a back-invalidate's lookup (not by its arrival)
and by a store or SC write of the other hart to the line in its write cycle.
An LR served by a fill that is not installed sets no reservation, and under B5
no LR waits on such a fill.

P12. A line is protected from the LR that reserves it, if no back-invalidate
of the line is pending then, and from the install of an MSHR that B4 excepted
for an LR or AMO, until the first of: the AMO's or SC's write or the SC's
failure, the clearing of the reservation by another event, a flush of the hart
or its runahead, and 64 cycles, which do not count the cycles in which the
locked path serves the other hart, because the hart's SC cannot start then.
While a line is protected, no fill picks it as
its victim and a back-invalidate's lookup of it waits as B7 bounds. An LR made
while a back-invalidate of the line is pending starts no protection and
extends none.

P13. A fill whose victim is dirty waits for a free write-back buffer entry.

Changes after the models
~~~~~~~~~~~~~~~~~~~~~~~~

The rules below differ from the form that the models first checked. `Results`_
says which form each model checks. Each change keeps the property that the
earlier form protected, and each names the test that covers it. Three
deliberate test bugs, applied to copies of the changed models, show that the
checks see the difference: with the earlier B7 (the response waits for every
MSHR) the message model deadlocks in 8 steps, with the earlier B10 (FENCE.I
does not wait until jc_biu has taken every write-back) it fails "fetch after
FENCE.I reads no older value", and a load that joins an MSHR in the fill cycle
without being served afterwards violates "every hart finishes its program" in
the pipeline model.

.. list-table::
   :header-rows: 1
   :widths: 8 46 46

   * - Rule
     - Earlier form and reason for the change
     - Test
   * - B4, B7
     - The response waited for every MSHR and L1I miss of the line, misses allocated
       during the back-invalidate sent their reads at once, and every MSHR of the line
       was marked. The jc_core interface forbids a read of the line between the
       acceptance and the response handshake, so jc_biu holds such reads, and the
       response waits only for the reads on the bus at the acceptance. A held read is
       not marked, and an MSHR on the bus that holds a committed store or a locked
       access is excepted, because an L2 that takes the line back after every read kept
       such an MSHR reading its line for as long as it did so. The lookup waits for the
       excepted install and, within 64 cycles, for the line's protection, and jc_biu
       issues held reads before the next back-invalidate of the line, which then meets
       them on the bus.
     - ``bi_read_held_until_response`` in ``make test-jc_biu``, and
       ``bi_meets_miss_during_bi``, ``store_meets_bi_each_read``,
       ``store_after_marked_load_and_response`` and ``bi_meets_failed_excepted_fill``
       in ``make test-jc_dc``
   * - B5
     - A marked fill served only the loads. An LR, committed store, AMO or walk that
       waited on it read the line again after the response, for as long as the L2 took
       the line back after each read. A walk now takes its PTE from the fill, the fetch
       that started an L1I miss takes its block, and stores and locked accesses install
       their fill under B4 or wait for a new MSHR that installs.
     - ``lr_meets_back_invalidate``, ``amo_meets_bi_each_read``,
       ``lrsc_meets_bi_each_read``, ``walk_meets_bi_each_read`` and
       ``store_after_marked_load`` in ``make test-jc_dc``
   * - B1, B10
     - B1 held every read, by either L1, against every write-back in the buffer, and
       FENCE.I did not wait for jc_biu. jc_biu holds L1I reads only against the
       write-backs that it has taken, so FENCE.I waits until jc_biu has taken every
       write-back. An L1I read outside FENCE.I may read a line whose write-back has not
       reached jc_biu, which the ISA allows without FENCE.I.
     - ``fence_i_waits_wb_handover`` in ``make test-jc_dc``
   * - P4
     - The drain's write was dropped and retried after a set change. The main pipe
       instead keeps the set from changing during a drain, which needs no compare in the
       write cycle.
     - ``drain_meets_eviction`` in ``make test-jc_dc``
   * - P5
     - The second drain took the first drain's word by a bypass. The bypass would sit
       between the bank output and the corrector, on the longest path of the main pipe,
       so the second read waits one cycle instead.
     - ``back_to_back_drain_same_word`` in ``make test-jc_dc``
   * - P6
     - The load was replayed. The jc_core interface allows either outcome, and joining
       avoids a replay. The counterexample (a load left waiting on a freed MSHR) cannot
       happen, because the MSHR is not freed while the load waits. A load also joined
       after the last beat, until the install, so loads that kept joining could delay
       an install that a back-invalidate waits for without bound. It now joins only
       until the last beat.
     - ``load_miss_in_fill_cycle`` and ``store_after_marked_load`` in
       ``make test-jc_dc``
   * - P7
     - A line leaving marked the load at the ROB head too, and a back-invalidate that
       met a fill after its last beat sent no event. The loads that the fill had served
       kept old data unmarked, and marking the head load at every round could hold the
       hart.
     - ``bi_meets_filled_line`` and ``bi_meets_retried_install`` in
       ``make test-jc_dc``
   * - P10, P11
     - The SC decided in its write cycle and its write cleared the reservation. jc_lsu computes the SC's outcome from the
       response of its read, so the line is locked from the read instead, which keeps
       the reservation as it was at the read.
     - ``sc_meets_store_write`` in ``make test-jc_dc``
   * - P11, P12
     - A back-invalidate cleared the reservation on its arrival, and the 64 cycles
       after an LR kept the line only from replacement. An SC after an LR that a
       back-invalidate met failed, so an LR/SC loop failed for as long as the L2 took
       the line back. The lookup now clears the reservation and waits for the line's
       protection, which a pending back-invalidate keeps a new LR from starting.
     - ``lr_meets_back_invalidate`` and ``lrsc_meets_bi_each_read`` in
       ``make test-jc_dc``

Counterexamples and directed tests
----------------------------------

Eight counterexamples came up while the models were written. Each one changed
a rule above and becomes a directed test. The traces below are the model's
steps, shortened. The same traces can be produced again from the planted
faults M16, M17 and P1 to P6 (see `Planted faults`_). Two more traces came
from mistakes in the model itself (a response that passed an older read of
its ARID in the model's queue, and flushed loads that stayed in the model's
pipe) and were fixed in the model. They give no test.

``bi_response_races_read`` (rule B9, fault M16)::

   L2 sends a back-invalidate for line 1; the core holds nothing and responds
   hart load of line 1 misses and its read is sent
   L2 answers the read before it takes the response
   L2 takes the response and counts line 1 as taken back
   fill installs line 1 in a line that the L2 no longer counts as given

The L2 model sends a back-invalidate of line A, which the core does not hold,
and keeps ``bi_rsp_ready_i`` low. Hart 0 loads A, and the L2 model answers the
read before it takes the response. Hart 0 then stores to A, and the L2 model
back-invalidates A again. You expect the load to return the memory value, the
second response to follow a write-back that carries the store, and the L2
model's ownership check to pass throughout.

``bi_meets_dirty_eviction`` (rule B6, fault M17)::

   a store makes line 1 dirty
   L2 sends a back-invalidate of line 1, whose lookup must copy the dirty line
   the eviction of line 1 takes a write-back buffer entry first
   the lookup handles only a dirty line and never finishes
   no response, the L2 and the core wait forever

Fill the write-back buffer with dirty evictions whose B responses the L2
model holds back, so that one entry is left or freed at a chosen cycle. Make
line A dirty, back-invalidate A, and evict A (or run FENCE.I) so that the
eviction and the lookup compete for that entry. You expect one write-back of
A, the response after its B, A invalid, and no cycle watchdog timeout.

``drain_meets_eviction`` (rule P4, fault P1)::

   cycle 1  hart 0 load misses, hart 1 store commits
   cycle 2  fill installs line A in way 0
   cycle 3  hart 1 drain reads line A in way 0
   cycle 4  another line's fill evicts way 0 while the drain writes way 0
   the store is lost

Hart 1 stores to resident line A while the L2 model returns fills of other
lines of A's set with delays swept over a window of cycles, so that A is the
victim between the drain's read and write. You expect every store in memory at
the end and a later load of A to return it.

``sc_meets_store_write`` (rule P10, fault P2)::

   cycle 1  hart 1 LR misses, hart 0 store commits
   cycle 2  fill installs line A and serves the LR, which reserves A
   cycle 3  hart 0 drain reads A
   cycle 4  hart 1 SC reads A and sees the reservation while hart 0 writes A
   cycle 5  hart 1 SC writes although another write came after its LR

Hart 1 runs an LR and SC increment loop on A, and hart 0 stores to A with its
timing swept so that its drain write lands in the cycle of the SC read. You
expect the SC to fail whenever the store came after the LR, and the final value
to hold every successful increment and the store.

``load_meets_replacing_fill`` (rule P3, fault P3)::

   cycle 1  hart 1 load misses
   cycle 2  fill installs line A in way 0
   cycle 3  hart 1 load hits way 0 in TG while another line's fill replaces way 0
   cycle 4  DA reads the other line's data, which the load later returns

Hart 1 loads A repeatedly while fills of other lines of A's set arrive with
swept delays and pick A as the victim. You expect every load to return A's
data.

``back_to_back_drain_same_word`` (rule P5, fault P4)::

   cycle 3  fill installs line A
   cycle 4  hart 0 drain reads the word
   cycle 5  hart 1 drain reads the old word while hart 0 writes it
   cycle 6  hart 1 writes its merge of the old word and hart 0's store is lost

Both harts store to different bytes of one 8-byte word so that the drains run
in consecutive cycles, with the offset between them swept. You expect both
bytes in memory.

``bi_meets_load_in_da`` (rule P7, fault P5)::

   hart 1 misses, the fill installs line A, a back-invalidate arrives
   hart 0 younger load hits in TG while the back-invalidate reads the tags
   the back-invalidate removes A while that load reads it in DA
   the load executes unmarked, and another agent writes A at the response
   hart 0 older load misses and reads the new value
   the pair commits new then old

Hart 0 runs two loads of A, the older one delayed behind a divide, while the
L2 model back-invalidates A and changes memory, timed so that the invalidation
lands in the DA cycle of the younger load. You expect the younger load to
replay and the pair never to commit new then old.

``load_miss_in_fill_cycle`` (rule P6, fault P6)::

   a back-invalidate is pending, so the MSHR of line A will not install
   the fill arrives in the cycle in which hart 1 load misses in TG
   the load joins the MSHR, which is freed at the end of that cycle
   the load waits forever and hart 1 never finishes

Hart 1 loads A while a back-invalidate of A is pending, with the fill timed
into the cycle of the load's tag compare. You expect the load to complete and
no cycle watchdog timeout.

Planted faults
--------------

The faults below are deliberate test bugs. Each one was applied to a copy of a
model under ``build/murphi/faults/``, never to ``dv/model/``, and the copy was
checked with its covers turned into trivial assertions, so that a cover that
the fault makes unreachable does not stop the liveness proof. Steps is the
length of the counterexample trace, the start state included. Faults M8, M18
to M22, P13 and P19 to P23 were checked against the present models, with the
forward-progress rules for back-invalidates; the other rows were checked
against the models before those rules and have not been checked again. M9 is
no longer a fault: under B4 a miss allocated during a back-invalidate is held
and installs its fill. P11 can no longer be planted as written, because no LR
waits on a fill that is not installed; P20 shows the assertion that now
guards that path.

.. list-table::
   :header-rows: 1

   * - Fault
     - Deliberate test bug
     - Found
     - Check that failed
     - Steps
   * - M1
     - second write-back of a line sent while the first waits for its B
     - yes
     - L2 holds the newest store after the last B
     - 11
   * - M2
     - fill read sent while a write-back of the line waits for its B
     - yes
     - load reads the newest value
     - 10
   * - M3
     - fetch read sent while a write-back of the line waits for its B
     - yes
     - fetch after FENCE.I reads no older value
     - 10
   * - M4
     - response sent before the write-back B
     - yes
     - write-back of a line the L2 gave
     - 11
   * - M5
     - response sent before the MSHR fill
     - yes
     - load reads the newest value
     - 10
   * - M6
     - response sent before the L1I fill
     - no
     - none (see below)
     - 0
   * - M7
     - lookup leaves the L1I line valid
     - yes
     - line invalid in both L1s at the response
     - 7
   * - M8
     - MSHR in flight installs its fill after a back-invalidate
     - yes
     - line invalid in both L1s at the response
     - 7
   * - M9
     - miss allocated during a back-invalidate installs its fill
     - yes
     - line invalid in both L1s at the response
     - 7
   * - M10
     - L2 answers a fill for a line it does not own
     - yes
     - L1D holds only lines the L2 gave it
     - 4
   * - M11
     - L2 gives up a given line without a back-invalidate
     - yes
     - L1D holds only lines the L2 gave it
     - 6
   * - M12
     - L2 holds fills back until the back-invalidate response
     - yes
     - deadlock
     - 9
   * - M13
     - L2 sends a second back-invalidate for a line
     - yes
     - one back-invalidate per line
     - 4
   * - M14
     - L2 answers same-ID reads out of order
     - yes
     - same-ID reads return in order
     - 6
   * - M15
     - error response installs the line
     - yes
     - L1D holds only lines the L2 gave it
     - 3
   * - M16
     - L2 forgets a read answered while its back-invalidate was out
     - yes
     - L1D holds only lines the L2 gave it
     - 8
   * - M17
     - lookup never retries after the dirty line left
     - yes
     - liveness (the core can always go quiet)
     - 23
   * - M18
     - a load may allocate the next MSHR of the line while a store or locked
       access waits for a marked MSHR (the rules without the allocation hold
       of B5)
     - yes
     - a committed store or locked access needs at most two reads of its line
     - 14
   * - M19
     - old marking: every MSHR and L1I miss of the line is marked at the
       acceptance and at allocation during a back-invalidate, except an MSHR
       on the bus that holds a store or locked access
     - yes
     - a marked MSHR holds no store or locked access
     - 8
   * - M20
     - M19, and a marked MSHR that holds a store or locked access reads its
       line again instead of being caught by that assertion
     - yes
     - a committed store or locked access needs at most two reads of its line
     - 12
   * - M21
     - FENCE.I does not detach the fetch from its L1I miss, so a marked fill
       serves a flushed fetch
     - yes
     - fetch served by an uninstalled fill reads no value older than FENCE.I
     - 11
   * - M22
     - the lookup does not wait for the install of an MSHR that the
       back-invalidate excepted
     - yes
     - line invalid in both L1s at the response
     - 8
   * - P1
     - drain write kept after a set change
     - yes
     - no store is lost
     - 5
   * - P2
     - SC decides success in its read cycle
     - yes
     - SC succeeds only when no other write intervened
     - 6
   * - P3
     - load in TG kept after a set change
     - yes
     - load returns its own line
     - 7
   * - P4
     - no bypass from the drain write to the drain read
     - yes
     - no store is lost
     - 7
   * - P5
     - marking covers executed loads only
     - yes
     - no load pair sees new then old
     - 12
   * - P6
     - load joins the MSHR in its fill cycle
     - yes
     - liveness (every hart finishes its program)
     - 16
   * - P7
     - store of the other hart marks no loads
     - yes
     - no load pair sees new then old
     - 9
   * - P8
     - eviction marks no loads
     - yes
     - no load pair sees new then old
     - 13
   * - P9
     - back-invalidate marks no loads
     - yes
     - no load pair sees new then old
     - 12
   * - P10
     - fill that is not installed marks no younger load
     - yes
     - no load pair sees new then old
     - 11
   * - P11
     - LR served by a fill that is not installed reserves the line
     - yes
     - SC with a reservation finds its line
     - 6
   * - P12
     - eviction keeps the reservation
     - yes
     - SC with a reservation finds its line
     - 6
   * - P13
     - back-invalidate keeps the reservation
     - yes
     - SC with a reservation finds its line
     - 8
   * - P14
     - store of the other hart keeps the reservation
     - yes
     - SC succeeds only when no other write intervened
     - 6
   * - P15
     - replacement ignores the reservation's protection
     - no
     - none (see below)
     - 0
   * - P16
     - dirty eviction is not written back
     - yes
     - no store is lost
     - 6
   * - P17
     - fill lands between the back-invalidate's tag and invalidate cycles
     - yes
     - back-invalidate removes its own line
     - 7
   * - P18
     - MSHR read sent while the write-back of the line waits
     - yes
     - no store is lost
     - 8
   * - P19
     - a load may allocate the next MSHR of the line while a store or LR
       waits for a marked MSHR (the rules without the allocation hold of B5)
     - yes
     - a committed store or LR needs at most two reads of its line
     - 11
   * - P20
     - old marking: a held read and a miss allocated during a
       back-invalidate are marked, and so is an MSHR with a store or LR that
       is not on the bus
     - yes
     - no LR waits on a fill that is not installed
     - 7
   * - P21
     - P20, and a marked MSHR with a store reads its line again and an LR that
       waited on it looks the line up again, instead of being caught by the
       assertions
     - yes
     - a committed store or LR needs at most two reads of its line
     - 9
   * - P22
     - an LR made while a back-invalidate is pending starts a protection
     - yes
     - a back-invalidate waits for at most one protection window
     - 5
   * - P23
     - the lookup does not wait for the install of an MSHR that the
       back-invalidate excepted
     - yes
     - an excepted MSHR installs before the lookup
     - 7

Two faults were not found. M6 leaves no failure because a fill that is marked
not to install leaves no copy, and the model checks L1I data only against
FENCE.I, so the part of rule B7 that waits for the L1I fill is not needed for
ownership or data in this model. The rule stays in the contract. P15 is not
found because a liveness property in rumur asks only that the goal can be
reached, and an LR and SC loop can still succeed on some path when
replacements ignore the reservation. The protection of rule P12 is there for
forward progress under repeated replacement, which this kind of check cannot
show.

Bus interface unit (jc_biu)
===========================

jc_biu connects the caches to the core's AXI4 master port and back-invalidate port, and
holds the APB3 register block. It takes line reads from the 16 MSHRs of jc_dc and from the
L1I miss of each hart in jc_fe, one I/O read, write-backs from the eight write-back buffer
entries and I/O writes. It forwards back-invalidates to jc_dc and jc_fe and answers the L2
once both caches and the bus are done with the line. Its AXI, back-invalidate and APB ports
carry the names of the jc_core ports, so jc_core connects them straight through. Every one
of these outputs is driven from a flop or is a constant. jc_biu has the parameter
``NUM_HARTS`` (2 for smt2, 1 for st1).

jc_biu holds no operation with a branch mask. A bus transaction always completes, and its
response is delivered with its tag even when the requester was killed or flushed in the
meantime. The requester drops a response that it no longer wants. jc_biu therefore takes
none of the kill bus ports.

Read path
---------

Each read source has one slot in a request table: MSHR *m* is source *m*, the L1I miss of
hart *h* is source 16+\ *h* and the I/O read is source 18. A slot is pending from its
request handshake until it is selected, and in flight from the cycle its read is loaded into
the AR register until its last beat has been taken on the fill or response channel.

Issue is a two-stage pipeline. The select stage picks one pending source round-robin,
demand sources first: the L1I misses, the I/O read and MSHR reads without the prefetch
flag go ahead of runahead prefetches. The check stage compares the selected line with
every write-back between its acceptance and its B response, with the write-back request
presented in that cycle, with every back-invalidate between its capture and its response
handshake, and with the request being captured. On a match the source returns to pending
and is selected again later, so a held read never blocks the others. Otherwise the read
is loaded into the AR register, which drives ARVALID in the next cycle. A read can reach
ARVALID two clock edges after its request handshake.

The ARID comes from 16 order queues of two sources each. A read takes the lowest ID with
no read outstanding, or else the lowest ID with one read. At most 19 reads can be
outstanding, so while no ID is idle at most three IDs hold two reads and an ID with one
read always exists. Reads that share an ID return in order on AXI, so the head of the ID's
queue names the source of every R beat. R beats of different IDs may interleave. They pass
a two-entry skid buffer, whose free space drives RREADY from a flop, and are routed to the
buffer of their requester: four beats (one line) for jc_dc and for jc_fe, one response for
I/O reads. A beat can be on the fill channel from the clock edge after its R handshake.

A requester that holds its fill ready low stops only its own data until its buffer is full.
The next beat for it then waits at the head of the skid buffer, RREADY falls, and the data
of every other requester waits too. A requester must therefore never make its fill ready
wait for the data of another read. Under that rule no cycle of waits can form, and every
read completes once the held ready returns. jc_dc and jc_fe drive their fill ready high in
every cycle after reset, so in the core a held ready never occurs.

The error flag of a beat is set when this beat or an earlier beat of the same read ended
with SLVERR or DECERR, so the flag of the last beat gives the outcome of the read. A line
read returns four beats in address order, beat *k* holding bytes 16\ *k* to 16\ *k*\ +15.
An I/O read returns the aligned 8 bytes that contain its address, byte *i* of that word in
bits 8\ *i*\ +7:8\ *i*.

Write path
----------

A round-robin arbiter picks between the write-back request and the I/O write request.
The winner is taken when the AW register and the W shift register are both free or
emptying in that cycle. Its AW request and its first W beat become valid together in the
next cycle. W beats never appear before their write's AWVALID, and the beats of one write
follow the beats of the write before it, in the order of the AW requests. The L2 may take
W beats before it takes the AW request, as AXI4 allows. A write-back carries AWID equal
to its entry index, four beats with every strobe set. An I/O write carries AWID 8, one
beat, and the byte lanes of its 8-byte word in the upper or lower half of the bus as
address bit 3 selects. At most eight I/O writes are outstanding.

A write-back is not taken while its entry or another write-back of its line waits for its
B response, or while the AR register holds a read of its line, which was ordered first. jc_dc is expected to hold such an entry itself, and the check in jc_biu keeps
the AXI rule even if it does not. B responses pass a two-entry skid buffer and are routed
by AWID into a completion buffer of eight entries for write-backs and one of eight for I/O
writes, as many as can be outstanding. A write-back is released from the hold tables, and
may be read again, when its B response moves into the completion buffer.

Back-invalidates
----------------

jc_biu holds up to four back-invalidates in four slots. It first captures a request from
the port, and from then on holds back reads of that line. It does not capture a request
while it still holds a read of that line that it held back for the previous back-invalidate
of the line, so those reads are presented on AR first and the next back-invalidate meets
them on the bus. It drives ``bi_req_ready_o`` in a
later cycle when a slot is free and the AR register does not hold an unaccepted read of the
same line, so no read of the line is issued between the acceptance and the response. A
request is accepted at the end of its third cycle at the earliest. The L2 must
therefore accept a read on AR without waiting for a back-invalidate handshake of that
line.

At acceptance the slot records the line reads of that line that are in flight on the bus.
The following cycle ``bi_inv_valid_o`` sends the slot and line to jc_dc and jc_fe, with the
MSHRs among those reads in ``bi_inv_fly_o``. Each of
them answers once with its completion for the slot. When jc_dc answers, the slot records
the write-backs of the line that jc_biu has taken and whose B response has not arrived,
including one taken in that cycle. The response is sent when both caches have answered,
every recorded read has delivered its last beat, and every recorded write-back has its B
response. Slots that are ready leave through one response register, lowest slot first,
so responses may leave in another order than the requests. A slot is freed at the
response handshake.

A request for a line with no read or write-back in flight is answered as soon as both
caches answer. I/O lines are treated like any other line.

Registers
---------

The block answers an APB transfer one cycle after it sees ``apb_psel_i``: a transfer that
starts normally completes in its first access cycle, with no wait state. A transfer that
sees PREADY high at the first edge in reset completes there (see `Reset`_). Any other
transfer that is open through reset completes in the first cycle after reset against the
reset values. Read data and PSLVERR are captured from the register values
of the cycle in which the transfer is seen, and a write takes effect at the edge that
completes the transfer. An address that matches no register exactly, misaligned addresses
and the block of hart 1 in st1 included, ends with PSLVERR and returns zero.

The counters count the increment inputs two clock edges after the event. A read of a low
word copies the high word of the same counter into the read snapshot, a read of any high
word returns the snapshot, a write of a high word loads the staging register, and a write
of a low word loads the counter from the staging register and clears it, exactly as the
interface specification describes.

ERR_STATUS records an event at the edge at which its ``err_evt_valid_i`` bit is high, and a
clearing write at the same edge keeps the bit. Events with a code outside 1 to 10 are
ignored. When several events arrive at one edge while ERR_LOG.VALID is clear, the one from
the lowest source is captured and OVERFLOW is set for the others. Sources 0 to 3 are the
``err_evt_*`` inputs in index order, then jc_biu's own read events, then its own write
events. jc_biu raises BUS_FAULT for L1I and I/O reads that fail, BUS_WB for write-backs and
BUS_IO_ST for I/O writes. jc_dc reports the outcome of a failed MSHR fill (BUS_FAULT,
BUS_PF or BUS_ST_FILL) on its event input, because only jc_dc knows what the fill served.
BUS_ERR counts every failed transaction of any kind once.

The control outputs carry the values that the units use. A cap of zero or one above its
structure is driven as the structure size, RA_YIELD 0 is driven as 1 and PF_CAP above 16 as
16. Every control output changes at the edge at which the write completes.

Reset
-----

``rst_ni`` is the core's synchronized reset, which falls as soon as the core's reset input
falls. Every flop of jc_biu resets, and every output listed below holds zero in reset except
the control fields, which hold the reset values of their registers. In reset no request,
back-invalidate or APB transfer is accepted and no response is given: the request readies,
``bi_req_ready_o``, ``apb_pready_o``, ``axi_rready_o`` and ``axi_bready_o`` are low. A reset
ends every transfer in flight, and jc_biu expects its requesters and the L2 to be reset with
it.

The flops behind ``apb_pready_o``, ``apb_pslverr_o``, ``apb_prdata_o`` (in jc_biu_apb) and
``err_irq_o`` (in jc_biu_err) take ``rst_ni`` at the rising edge of ``clk_i``, as a
synchronous reset, and every other flop takes it asynchronously. After ``rst_ni`` falls these
four outputs keep their values until the next rising edge and are zero from that edge on, so
an APB master that stays out of reset never sees them change between its edges. If
``apb_pready_o`` was high, the master completes its transfer at that edge. A read returns
the value captured before the reset, and a write is lost, because the registers are already
in reset at that edge. Because ``rst_ni`` falls asynchronously, it can fall inside the setup
window of these flops at that edge. Each flop then settles within the following cycle,
either to zero or to the value it would have taken without the reset, and in the second
case it takes zero one edge later. The master samples only the settled value.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Same line or same cycle
     - Outcome
   * - A read and a write-back of one line waiting for its B response
     - The read is issued after the B response.
   * - A read and a back-invalidate of its line
     - A read issued before the acceptance is waited for by the response. A read not yet
       issued is issued after the response handshake.
   * - A back-invalidate and a read of its line held in the AR register
     - The back-invalidate is accepted after the AR handshake and waits for that read.
   * - Two write-backs of one line
     - The second is taken after the B response of the first.
   * - A write-back and a read of its line in the AR register
     - The write-back is taken after the AR handshake. The L2 must not make ARREADY wait for a
       write.
   * - A write-back request and an I/O write request
     - Round-robin. The AW and W order follows the order in which they were taken.
   * - An R beat and a full line buffer of its requester
     - The beat waits in the skid buffer and RREADY falls. Every read waits.
   * - A B response and a completion buffer whose ready is held low
     - Never stalls. The buffer holds every write of its requester that can be outstanding.
   * - An APB write and an increment of the same counter
     - The written value wins and that increment is lost.
   * - An event and a clearing write of its ERR_STATUS bit or of ERR_LOG.VALID
     - The bit stays set, or the new event is captured.
   * - An ERR_INJ write and ``inj_done_i``
     - The write wins, so an injection armed by that write stays armed.

Interfaces to jc_dc and jc_fe
-----------------------------

Every request and response channel transfers in a cycle in which its valid and ready are
both high. A requester holds valid and the payload stable until ready. The requests of
jc_dc and jc_fe follow these rules, which the unit checker asserts:

* MSHR *m* requests a new read only after the last beat of its previous fill has been
  taken, and no two MSHRs read one line at a time.
* Each hart has at most one L1I read outstanding, from the request until its last beat.
* jc_dc sends an I/O read only after the previous I/O read's response, and only after every
  older I/O store of the hart has its response. jc_biu commits to an I/O read at the request
  handshake, so the hart's interrupt hold-off must start there.
* Write-back entry *n* is requested again only after its completion has been taken.
* jc_dc answers a back-invalidate once the line is invalid in the L1D, every write-back of
  the line that it holds has been taken on ``dc_wb_req``, and a locked AMO on the line has
  written its result. It waits for the install of an MSHR whose read was on the bus at the
  acceptance and that holds a committed store or a locked access, but for no other MSHR
  and for no fill. jc_biu waits for the reads that were on the bus at the acceptance, and
  holds every other read of the line until the response handshake, so a completion that
  waited for such an MSHR would never come.
* jc_fe answers once the line is invalid in the L1I and any L1I miss of the line will not
  install its fill.
* ``bi_inv_valid_o``, the completions, and the event inputs have no ready. The receivers take
  one every cycle.

A requester that holds its fill ready low stalls the read data of the others only once its
line buffer is full, so with one line of L1D data waiting, L1I fills still complete. More
L1D data than that stalls all read data. Holding a write completion ready low never stalls
the other requester's B responses, because each completion buffer holds every write that
can be outstanding. In the core no such stall arises, and no cycle of waits can form:
jc_dc, jc_fe and jc_lsu hold their fill, completion and response readies high from the
first cycle after reset, and none of them waits for jc_biu to take anything before it
takes a fill or a response. ``dc_wb_req_ready_o`` and
``dc_io_wr_req_ready_o`` depend on the request in the same cycle. A requester must not
make its valid depend on them.

Ports
-----

Inputs are sampled at the rising edge of ``clk_i``. Per-hart vectors hold hart *h* in bits
``[W*h+W-1:W*h]``, and per-source vectors hold source *s* likewise.

.. list-table:: Clock, reset, AXI, back-invalidate and APB ports
   :header-rows: 1
   :widths: 26 6 12 56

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
     - Synchronized active-low reset of the core, asserted asynchronously.
   * - axi_aw*_o, axi_w*_o, axi_b*_i, axi_bready_o, axi_ar*_o, axi_r*_i, axi_rready_o
     - 
     - as jc_core
     - The AXI4 master port of the interface specification. Every output is a flop or a
       constant (AWLOCK, AWPROT and ARLOCK are 0).
   * - bi_req_valid_i, bi_req_addr_i, bi_req_ready_o
     - 
     - 1, 34, 1
     - Back-invalidate request of the L2. Ready is a flop and is high for one cycle at a
       time.
   * - bi_rsp_valid_o, bi_rsp_addr_o, bi_rsp_ready_i
     - 
     - 1, 34, 1
     - Back-invalidate response with its line address, held until ready.
   * - apb_psel_i, apb_penable_i, apb_pwrite_i, apb_paddr_i, apb_pwdata_i
     - in
     - 1, 1, 1, 12, 32
     - APB3 slave inputs.
   * - apb_prdata_o, apb_pready_o, apb_pslverr_o
     - out
     - 32, 1, 1
     - APB3 slave outputs, flops. PRDATA and PSLVERR are zero outside the completing cycle.
   * - err_irq_o
     - out
     - 1
     - OR of ERR_STATUS bits 8 to 4, a flop that changes with the status bits.

.. list-table:: Ports toward jc_dc
   :header-rows: 1
   :widths: 26 6 12 56

   * - Port
     - Dir
     - Width
     - Meaning and timing
   * - dc_rd_req_valid_i
     - in
     - 1
     - An MSHR requests its line.
   * - dc_rd_req_ready_o
     - out
     - 1
     - Flop, high from the first edge after reset.
   * - dc_rd_req_mshr_i
     - in
     - 4
     - MSHR index.
   * - dc_rd_req_line_i
     - in
     - 34
     - Line address, physical address bits 39:6.
   * - dc_rd_req_pf_i
     - in
     - 1
     - The read is a runahead prefetch. Prefetches are issued after the demand reads.
   * - dc_fill_valid_o
     - out
     - 1
     - A fill beat for an MSHR.
   * - dc_fill_ready_i
     - in
     - 1
     - jc_dc takes the beat.
   * - dc_fill_mshr_o
     - out
     - 4
     - MSHR of the beat.
   * - dc_fill_beat_o
     - out
     - 2
     - Beat index, 0 to 3 in address order.
   * - dc_fill_last_o
     - out
     - 1
     - Last beat of the fill.
   * - dc_fill_data_o
     - out
     - 128
     - Bytes 16k to 16k+15 of the line for beat k.
   * - dc_fill_err_o
     - out
     - 1
     - This or an earlier beat of the read had SLVERR or DECERR.
   * - dc_wb_req_valid_i
     - in
     - 1
     - A write-back buffer entry requests its write.
   * - dc_wb_req_ready_o
     - out
     - 1
     - Combinational. High when the write path is free, the arbiter picks the write-back
       and neither its entry nor its line has a write-back waiting for B.
   * - dc_wb_req_idx_i
     - in
     - 3
     - Entry index, used as AWID.
   * - dc_wb_req_line_i
     - in
     - 34
     - Line address.
   * - dc_wb_req_data_i
     - in
     - 512
     - Line data, byte i in bits 8i+7:8i.
   * - dc_wb_done_valid_o
     - out
     - 1
     - The B response of a write-back, valid from the clock edge after its B handshake at
       the earliest.
   * - dc_wb_done_ready_i
     - in
     - 1
     - jc_dc takes the completion.
   * - dc_wb_done_idx_o
     - out
     - 3
     - Entry index.
   * - dc_wb_done_err_o
     - out
     - 1
     - The write ended with SLVERR or DECERR.
   * - dc_io_rd_req_valid_i
     - in
     - 1
     - I/O read request.
   * - dc_io_rd_req_ready_o
     - out
     - 1
     - Flop, high while no I/O read is in jc_biu.
   * - dc_io_rd_req_hart_i
     - in
     - 1
     - Hart of the load.
   * - dc_io_rd_req_addr_i
     - in
     - 40
     - Physical address, naturally aligned for its size.
   * - dc_io_rd_req_size_i
     - in
     - 2
     - log2 of the access size in bytes.
   * - dc_io_rd_rsp_valid_o
     - out
     - 1
     - I/O read response.
   * - dc_io_rd_rsp_ready_i
     - in
     - 1
     - jc_dc takes the response.
   * - dc_io_rd_rsp_hart_o
     - out
     - 1
     - Hart of the load.
   * - dc_io_rd_rsp_data_o
     - out
     - 64
     - The aligned 8 bytes that contain the address.
   * - dc_io_rd_rsp_err_o
     - out
     - 1
     - The read ended with SLVERR or DECERR.
   * - dc_io_wr_req_valid_i
     - in
     - 1
     - I/O write request, in program order.
   * - dc_io_wr_req_ready_o
     - out
     - 1
     - Combinational. High when the write path is free, the arbiter picks the I/O write and
       fewer than eight I/O writes are outstanding.
   * - dc_io_wr_req_hart_i
     - in
     - 1
     - Hart of the store, returned with its response.
   * - dc_io_wr_req_addr_i
     - in
     - 40
     - Physical address.
   * - dc_io_wr_req_size_i
     - in
     - 2
     - log2 of the access size in bytes.
   * - dc_io_wr_req_data_i
     - in
     - 64
     - Store data in its lanes of the aligned 8-byte word.
   * - dc_io_wr_req_strb_i
     - in
     - 8
     - Byte mask in the aligned 8-byte word, exactly the bytes of the access.
   * - dc_io_wr_rsp_valid_o
     - out
     - 1
     - I/O write response, in the order of the requests.
   * - dc_io_wr_rsp_ready_i
     - in
     - 1
     - jc_dc takes the response.
   * - dc_io_wr_rsp_hart_o
     - out
     - 1
     - Hart of the store.
   * - dc_io_wr_rsp_err_o
     - out
     - 1
     - The write ended with SLVERR or DECERR.
   * - bi_dc_done_valid_i
     - in
     - 1
     - jc_dc has finished a back-invalidate.
   * - bi_dc_done_slot_i
     - in
     - 2
     - Its slot.
   * - mshr_busy_i
     - in
     - 5
     - Number of MSHRs in use this cycle, 0 to 16. MSHR_OCC adds it and MSHR_FULL counts
       the cycles in which it is 16.

.. list-table:: Ports toward jc_fe
   :header-rows: 1
   :widths: 26 6 12 56

   * - Port
     - Dir
     - Width
     - Meaning and timing
   * - fe_rd_req_valid_i
     - in
     - 1
     - An L1I miss requests its line.
   * - fe_rd_req_ready_o
     - out
     - 1
     - Flop, high from the first edge after reset.
   * - fe_rd_req_hart_i
     - in
     - 1
     - Hart of the miss, zero in st1.
   * - fe_rd_req_line_i
     - in
     - 34
     - Line address.
   * - fe_fill_valid_o, fe_fill_ready_i
     - 
     - 1, 1
     - Fill beat handshake.
   * - fe_fill_hart_o
     - out
     - 1
     - Hart of the beat.
   * - fe_fill_beat_o, fe_fill_last_o, fe_fill_data_o, fe_fill_err_o
     - out
     - 2, 1, 128, 1
     - As for ``dc_fill``.
   * - bi_fe_done_valid_i
     - in
     - 1
     - jc_fe has finished a back-invalidate.
   * - bi_fe_done_slot_i
     - in
     - 2
     - Its slot.

.. list-table:: Back-invalidate requests, errors, controls and counters
   :header-rows: 1
   :widths: 26 6 12 56

   * - Port
     - Dir
     - Width
     - Meaning and timing
   * - bi_inv_valid_o
     - out
     - 1
     - One-cycle pulse, to jc_dc and jc_fe, the cycle after a back-invalidate is accepted.
   * - bi_inv_slot_o
     - out
     - 2
     - Slot that the completions name.
   * - bi_inv_line_o
     - out
     - 34
     - Line address.
   * - bi_inv_fly_o
     - out
     - 16
     - The MSHRs whose reads of the line had passed AR at the acceptance, with the pulse.
   * - err_evt_valid_i
     - in
     - 4
     - One error event per source and cycle: 0 jc_dc, 1 jc_fe, 2 jc_mmu, 3 jc_rob.
   * - err_evt_code_i
     - in
     - 4 per source
     - ERR_STATUS bit number of the event, 1 to 10.
   * - err_evt_array_i
     - in
     - 3 per source
     - Array code as in ERR_INJ.TARGET, 7 for a bus event.
   * - err_evt_hart_i
     - in
     - 1 per source
     - Hart whose access found the error, zero for write-backs, I/O stores and store fills.
   * - err_evt_addr_i
     - in
     - 40 per source
     - Address for ERR_ADDR, stored as given.
   * - inj_done_i
     - in
     - 1
     - The armed injection was applied at this edge. ERR_INJ.ARM clears.
   * - inj_arm_o, inj_double_o, inj_target_o, inj_bit0_o, inj_bit1_o
     - out
     - 1, 1, 3, 8, 8
     - ERR_INJ fields. ARM is never set with TARGET 7.
   * - smt_ra_yield_o
     - out
     - 4
     - RA_YIELD, 1 to 15.
   * - smt_pf_cap_o
     - out
     - 5
     - PF_CAP, 0 to 16.
   * - ra_en_o, ra_short_en_o, ra_overlap_en_o, ra_useless_en_o
     - out
     - 1 per hart
     - RA_CTRL enables.
   * - ra_threshold_o, ra_short_limit_o
     - out
     - 16 per hart
     - RA_ENTRY.THRESHOLD and RA_SHORT.LIMIT.
   * - cap_rob_o, cap_lq_o
     - out
     - 6 per hart
     - ROB row and LQ caps, 1 to 32.
   * - cap_sq_o, cap_snap_o
     - out
     - 5 per hart
     - SQ cap, 1 to 24, and snapshot cap, 1 to 16.
   * - cap_iq_a_o, cap_iq_b_o, cap_iq_mem_o, cap_iq_fp_o
     - out
     - 5 per hart
     - Issue queue caps, 1 to 20 (1 to 24 for the memory queue).
   * - cap_commit_o
     - out
     - 3 per hart
     - Commit cap, 1 to 4.
   * - ra_active_i
     - in
     - 1 per hart
     - The hart is in runahead. RA_CTRL.ACTIVE reads it and RA_CYCLES counts it.
   * - evt_instret_i
     - in
     - 3 per hart
     - Instructions committed this cycle, 0 to 4.
   * - evt_ra_entered_i, evt_ra_flt_short_i, evt_ra_flt_overlap_i, evt_ra_flt_useless_i
     - in
     - 1 per hart
     - One entry decision of the hart this cycle, entered or blocked by that filter.
   * - evt_pf_issued_i
     - in
     - 2 per hart
     - MSHRs allocated this cycle by runahead loads of the hart, 0 to 2.
   * - evt_pf_dropped_i
     - in
     - 2 per hart
     - Runahead loads dropped this cycle plus prefetch fills that failed, 0 to 3.

Synthesis
---------

``make synth UNITS=jc_biu HARTED_UNITS=jc_biu`` maps jc_biu with two harts to 25,968 cells and meets
the 2,780 ps clock at the slow corner with 103 ps to spare, by the synthesis estimate of the layout.
No place-and-route run has timed it.

Verification
------------

``make test-jc_biu`` builds one testbench that runs an smt2 and an st1 instance side by
side, each behind the reset synchronizer as in the core, on Verilator and on the simulator
with fixed seeds. Seeded requester models drive the MSHR, L1I, I/O, write-back and
back-invalidate interfaces with random readiness, and an AXI slave model in the testbench
returns reads with random latency, out of order between IDs, in order within an ID, with
interleaved beats, random backpressure and error regions for reads and writes. The AXI,
APB and back-invalidate port checkers of ``dv/sva`` are bound on the raw reset, and
``jc_biu_checker`` is bound inside the unit.

The scoreboards check every fill beat, its data, beat index, error flag and requester,
every write-back and I/O write on AXI against its request, I/O write order, every
completion, the hold rules of the read and write paths, the conditions of every
back-invalidate response, reads in flight, ERR_STATUS, ERR_LOG and BUS_ERR against the
failures seen on the port, every register's reset value, read-write and write-one-to-clear
behaviour, the injection register, counter snapshot, staging and increments, PSLVERR on
unmapped addresses, and resets in mid-traffic with an APB transfer open through reset and
a back-invalidate and an APB transfer in the first cycle after reset. At each reset, PREADY,
PSLVERR, PRDATA and ``err_irq_o`` must keep their values until the next edge and be zero
from it on, and the run must reach a reset asserted while PREADY is high and one while
``err_irq_o`` is high.

Four directed cases end the run.

.. list-table:: Directed cases of make test-jc_biu
   :header-rows: 1
   :widths: 30 70

   * - Case
     - What you expect
   * - ``fill_ready_held``
     - One L1D line waits with the L1D fill ready low for 400 cycles. At least four L1I
       fills complete meanwhile, the L1D fill is not taken, and it completes after the
       release.
   * - ``fill_ready_held_lines``
     - Four L1D lines wait with the L1D fill ready low for 400 cycles, so the read data of
       the L1I stops too. No L1D fill is taken meanwhile, and all four L1D fills and the
       L1I fills complete after the release.
   * - ``done_ready_held``
     - Eight write-backs wait with the completion ready low for 400 cycles. At least four
       I/O writes complete meanwhile, no completion is taken, and all complete after the
       release.
   * - ``bi_read_held_until_response``
     - An L1D read of a line is requested while the line's back-invalidate waits with the
       response ready low. The response becomes valid without that read, no AR of the line
       appears before the handshake, and the read completes after it.

.. list-table:: Results of make test-jc_biu
   :header-rows: 1
   :widths: 50 25 25

   * - Measure
     - Verilator
     - Simulator
   * - Reads in flight at most, smt2 (target 16 + 2 + 1)
     - 19
     - 19
   * - Reads in flight at most, st1 (target 16 + 1 + 1)
     - 18
     - 18
   * - Checks passed, both instances together
     - 321,072
     - 309,624
   * - Checks failed and assertion failures
     - 0
     - 0

Known issues
------------

* A requester that holds its fill ready low with more than one line of its data arriving
  stalls the read data of the others until it releases the ready (see `Read path`_).
  jc_dc and jc_fe never hold it low.

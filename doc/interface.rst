=================
jc_core interface
=================

jc_core is a two-hart out-of-order RV64GC core with runahead threads. It reaches its
private L2 through one AXI4 master port and one back-invalidate port, takes interrupts
and a timer from the platform, exposes control, error and counter registers on an APB3
slave port, and reports every committed instruction on a four-slot commit trace. This
document gives everything that can be seen at those ports, so that you can build a
testbench and a reference model for the core without reading its RTL.

Parameters
==========

.. list-table::
   :header-rows: 1
   :widths: 20 12 68

   * - Parameter
     - Default
     - Meaning
   * - NUM_HARTS
     - 2
     - Number of harts. 2 builds the smt2 variant and 1 builds st1. No other value is
       supported.

A per-hart vector has NUM_HARTS bits, with hart h in bit h. In st1 every per-hart
vector is one bit wide, trc_hart_o is always zero and the APB block of hart 1 is
unmapped. The commit trace has four slots in both variants.

Ports
=====

Every port is synchronous to the rising edge of clk_i. Every output is driven from a
flop, and no combinational path runs from an input to an output. The Reset column gives
the value that an output holds while the core is in reset. A multi-bit trace field holds
slot s in bits [W*s+W-1:W*s], where W is the width of one slot.

Clock, reset, configuration and interrupts
------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 22 7 16 8 47

   * - Port
     - Dir
     - Width
     - Reset
     - Description
   * - clk_i
     - in
     - 1
     -
     - Core clock, 360 MHz.
   * - rst_ni
     - in
     - 1
     -
     - Active-low reset, asserted asynchronously and released through a two-stage
       synchronizer (see `Reset`_).
   * - boot_addr_i
     - in
     - 40*NUM_HARTS
     -
     - Reset PC of hart h in bits [40h+39:40h]. It is a physical address, used in M mode
       with bare translation. Bit 0 must be zero. Hold it stable while the core runs.
   * - hart_id_base_i
     - in
     - 64
     -
     - The mhartid CSR of hart h reads hart_id_base_i + h. Hold it stable.
   * - irq_mtip_i
     - in
     - NUM_HARTS
     -
     - Machine timer interrupt of each hart, level sensitive.
   * - irq_msip_i
     - in
     - NUM_HARTS
     -
     - Machine software interrupt of each hart, level sensitive.
   * - irq_meip_i
     - in
     - NUM_HARTS
     -
     - Machine external interrupt of each hart, level sensitive.
   * - irq_seip_i
     - in
     - NUM_HARTS
     -
     - Supervisor external interrupt of each hart, level sensitive.
   * - mtime_i
     - in
     - 64
     -
     - Platform timer. The time CSR returns it.
   * - err_irq_o
     - out
     - 1
     - 0
     - Error interrupt, level. It is high while any interrupting bit of ERR_STATUS is set.

AXI4 master ports
-----------------

.. list-table::
   :header-rows: 1
   :widths: 22 7 16 8 47

   * - Port
     - Dir
     - Width
     - Reset
     - Description
   * - axi_awid_o
     - out
     - 4
     - 0
     - Write ID (see `IDs and outstanding requests`_).
   * - axi_awaddr_o
     - out
     - 40
     - 0
     - Write address.
   * - axi_awlen_o
     - out
     - 8
     - 0
     - Burst length minus one.
   * - axi_awsize_o
     - out
     - 3
     - 0
     - Bytes per beat, log2.
   * - axi_awburst_o
     - out
     - 2
     - 0
     - Always INCR (1) while valid.
   * - axi_awlock_o
     - out
     - 1
     - 0
     - Always 0. The core makes no exclusive accesses.
   * - axi_awcache_o
     - out
     - 4
     - 0
     - Memory type (see `Transactions`_).
   * - axi_awprot_o
     - out
     - 3
     - 0
     - Protection type, always 0 for writes.
   * - axi_awvalid_o
     - out
     - 1
     - 0
     - Write address valid.
   * - axi_awready_i
     - in
     - 1
     -
     - Write address ready.
   * - axi_wdata_o
     - out
     - 128
     - 0
     - Write data.
   * - axi_wstrb_o
     - out
     - 16
     - 0
     - Byte strobes.
   * - axi_wlast_o
     - out
     - 1
     - 0
     - Last beat of a write.
   * - axi_wvalid_o
     - out
     - 1
     - 0
     - Write data valid.
   * - axi_wready_i
     - in
     - 1
     -
     - Write data ready.
   * - axi_bid_i
     - in
     - 4
     -
     - Write response ID.
   * - axi_bresp_i
     - in
     - 2
     -
     - Write response (OKAY, SLVERR or DECERR).
   * - axi_bvalid_i
     - in
     - 1
     -
     - Write response valid.
   * - axi_bready_o
     - out
     - 1
     - 0
     - Write response ready.
   * - axi_arid_o
     - out
     - 4
     - 0
     - Read ID.
   * - axi_araddr_o
     - out
     - 40
     - 0
     - Read address.
   * - axi_arlen_o
     - out
     - 8
     - 0
     - Burst length minus one.
   * - axi_arsize_o
     - out
     - 3
     - 0
     - Bytes per beat, log2.
   * - axi_arburst_o
     - out
     - 2
     - 0
     - Always INCR (1) while valid.
   * - axi_arlock_o
     - out
     - 1
     - 0
     - Always 0.
   * - axi_arcache_o
     - out
     - 4
     - 0
     - Memory type.
   * - axi_arprot_o
     - out
     - 3
     - 0
     - Bit 2 is 1 for an L1I read and 0 for every data read. Bits 1 and 0 are 0.
   * - axi_arvalid_o
     - out
     - 1
     - 0
     - Read address valid.
   * - axi_arready_i
     - in
     - 1
     -
     - Read address ready.
   * - axi_rid_i
     - in
     - 4
     -
     - Read data ID.
   * - axi_rdata_i
     - in
     - 128
     -
     - Read data.
   * - axi_rresp_i
     - in
     - 2
     -
     - Read response of the beat.
   * - axi_rlast_i
     - in
     - 1
     -
     - Last beat of a read.
   * - axi_rvalid_i
     - in
     - 1
     -
     - Read data valid.
   * - axi_rready_o
     - out
     - 1
     - 0
     - Read data ready.

Back-invalidate ports
---------------------

.. list-table::
   :header-rows: 1
   :widths: 22 7 16 8 47

   * - Port
     - Dir
     - Width
     - Reset
     - Description
   * - bi_req_valid_i
     - in
     - 1
     -
     - Back-invalidate request valid.
   * - bi_req_addr_i
     - in
     - 34
     -
     - Line address of the request, physical address bits 39:6.
   * - bi_req_ready_o
     - out
     - 1
     - 0
     - The core accepts the request in a cycle with valid and ready high.
   * - bi_rsp_valid_o
     - out
     - 1
     - 0
     - Back-invalidate response valid.
   * - bi_rsp_addr_o
     - out
     - 34
     - 0
     - Line address that the response completes.
   * - bi_rsp_ready_i
     - in
     - 1
     -
     - The L2 takes the response in a cycle with valid and ready high.

APB3 slave ports
----------------

.. list-table::
   :header-rows: 1
   :widths: 22 7 16 8 47

   * - Port
     - Dir
     - Width
     - Reset
     - Description
   * - apb_psel_i
     - in
     - 1
     -
     - Select.
   * - apb_penable_i
     - in
     - 1
     -
     - Enable, high in the access phase.
   * - apb_pwrite_i
     - in
     - 1
     -
     - 1 for a write.
   * - apb_paddr_i
     - in
     - 12
     -
     - Byte address of the register.
   * - apb_pwdata_i
     - in
     - 32
     -
     - Write data.
   * - apb_prdata_o
     - out
     - 32
     - 0
     - Read data, valid in the cycle that completes a read.
   * - apb_pready_o
     - out
     - 1
     - 0
     - Ends the access phase.
   * - apb_pslverr_o
     - out
     - 1
     - 0
     - Error response, valid in the cycle that completes a transfer.

Commit trace ports
------------------

.. list-table::
   :header-rows: 1
   :widths: 22 7 16 8 47

   * - Port
     - Dir
     - Width
     - Reset
     - Description
   * - trc_valid_o
     - out
     - 4
     - 0
     - Slot s holds a commit or a trap.
   * - trc_hart_o
     - out
     - 4
     - 0
     - Hart of each slot.
   * - trc_pc_o
     - out
     - 4*64
     - 0
     - Virtual PC, sign-extended from bit 38 under Sv39 and zero-extended from bit 39
       in bare mode.
   * - trc_insn_o
     - out
     - 4*32
     - 0
     - Instruction bits as fetched. A 16-bit instruction is zero-extended.
   * - trc_trap_o
     - out
     - 4
     - 0
     - The slot reports a trap taken at this PC instead of a commit.
   * - trc_intr_o
     - out
     - 4
     - 0
     - The trap is an interrupt.
   * - trc_cause_o
     - out
     - 4*6
     - 0
     - Exception or interrupt code, as written to the cause field of mcause or scause.
   * - trc_tval_o
     - out
     - 4*64
     - 0
     - Value written to mtval or stval.
   * - trc_rd_we_o
     - out
     - 4
     - 0
     - The slot writes a destination register. Never set for x0.
   * - trc_rd_fp_o
     - out
     - 4
     - 0
     - The destination is an FP register.
   * - trc_rd_o
     - out
     - 4*5
     - 0
     - Destination register number.
   * - trc_rd_data_o
     - out
     - 4*64
     - 0
     - Destination value. Single-precision FP results are NaN-boxed.
   * - trc_st_valid_o
     - out
     - 4
     - 0
     - The slot performs a store (a store, a successful SC or an AMO).
   * - trc_st_addr_o
     - out
     - 4*64
     - 0
     - Virtual address of the store.
   * - trc_st_mask_o
     - out
     - 4*8
     - 0
     - Byte mask within the aligned 8 bytes that contain the address.
   * - trc_st_data_o
     - out
     - 4*64
     - 0
     - Store data aligned to the 8-byte word, byte i in bits 8i+7:8i. Bytes outside
       trc_st_mask_o carry no meaning.
   * - trc_fflags_o
     - out
     - 4*5
     - 0
     - Accrued exception flags (fflags) of the slot's hart after the instruction, with
       NV, DZ, OF, UF and NX in bits 4 to 0. Valid in a commit slot of an F or D
       instruction and zero in every other slot.

Reset
=====

The core has one clock and one reset domain, so a reset of its clock domain is a reset of
the whole core. rst_ni is asserted asynchronously. As soon as it goes low every flop of
the core takes its reset value and every output shows the value in the Reset column,
except apb_pready_o, apb_pslverr_o, apb_prdata_o and err_irq_o. These four come from flops
whose reset takes effect at a clock edge. After rst_ni falls they keep their values until
the next rising edge of clk_i and take their reset values at that edge, so a master that
stays out of reset never sees them change between its clock edges. clk_i must keep running
while rst_ni is low. Hold rst_ni low for at least one full cycle of clk_i.

The release passes a two-stage synchronizer. Count the rising edges of clk_i that sample
rst_ni high, starting at one. The core's flops can first change at the third such edge,
and the cycle that begins at that edge is the first cycle after reset. Until that edge
every output keeps its reset value.

While the core is in reset:

* it issues no AXI request (AWVALID, WVALID and ARVALID are low) and takes no response
  (BREADY and RREADY are low),
* bi_req_ready_o and bi_rsp_valid_o are low, so no back-invalidate is accepted or
  answered,
* apb_pready_o is low from the first rising edge of clk_i in reset, so no APB transfer
  completes after that edge,
* trc_valid_o is low, and err_irq_o is low from the first rising edge of clk_i in reset,
* every control register, every APB register included, takes its reset value.

No port accepts a transfer while the logic behind it is in reset. A reset ends everything
in flight: instructions, misses, write-backs waiting for their B response,
back-invalidates in progress, runahead periods, LR reservations, a pending error
injection and any APB transfer that has not completed. Dirty data in the L1D is lost.
Cache, TLB and predictor arrays are not cleared, but their valid bits are, so nothing in
them is used before it is written again. Predictor contents are the one exception, and
they only steer speculation.

The L2 side of the AXI and back-invalidate ports must be reset by the same rst_ni. No
response to a request issued before a reset may arrive after it, and no back-invalidate
request stays pending across it.

An APB master may stay out of reset and keep a transfer open through reset. If
apb_pready_o is high when rst_ni falls, the transfer completes at the next rising edge of
clk_i with the apb_prdata_o and apb_pslverr_o shown. A read then returns the value that
its register held before the reset. A write has no effect, because its register is
already in reset at that edge. Any other open transfer completes after reset against the
reset values.

In the first cycle after reset the core may already drive bi_req_ready_o, apb_pready_o,
axi_rready_o and axi_bready_o high, so a back-invalidate request or an APB transfer can
complete at the edge that ends that cycle. The L2 and the APB master must be ready for a
handshake from that cycle on. Each hart starts fetching at its boot address in the first
cycle after reset, and its first AXI read follows a few cycles later.

After reset every hart is in M mode at its boot address with bare translation, as the
RISC-V privileged specification, section "Reset", describes. mstatus.MIE and
mstatus.MPRV are zero, mstatus.FS is Off (so F and D instructions and fcsr accesses raise an
illegal instruction exception until software sets FS), every PMP entry is off, mcause is
zero and misa reports RV64 with the extensions I, M, A, F, D, C, S and U.

Programmer's model
==================

Each hart implements RV64IMAFDC with Zicsr, Zifencei and Zicntr, the privilege modes M,
S and U, Sv39 with the Svade extension and 16 PMP entries. Under Svade the core never
writes a PTE. A leaf PTE with A clear, or a store through a PTE with D clear, raises a
page fault. Misaligned loads, stores and AMOs raise an address-misaligned exception.
mvendorid, marchid and mimpid read as zero. mhpmcounter3 to mhpmcounter31 and
mhpmevent3 to mhpmevent31 read as zero. The time CSR returns mtime_i, registered once.
cycle and instret count per hart.

mstatus.MPP holds M, S or U and resets to U. A write of the reserved value 2 leaves it
unchanged. satp holds the mode Bare or Sv39, a 16-bit ASID and a 44-bit PPN, and a write that
names another mode changes no field. medeleg can delegate causes 1 to 9, 12, 13 and 15, and
mideleg the supervisor interrupts. mcounteren and scounteren keep bits 0 to 2, and
mcountinhibit keeps bits 0 and 2. A write to mcountinhibit takes effect from the next
instruction, so the writing instruction is counted under the old value. menvcfg, senvcfg
and mconfigptr read as zero, and writes to them are ignored. hpmcounter3 to hpmcounter31
and the odd pmpcfg registers are not implemented. pmpaddr0 to pmpaddr15 keep bits 37:0
(physical address bits 39:2), and their higher bits read as zero. pmpcfg4 to pmpcfg14 and
pmpaddr16 to pmpaddr63 read as zero. WFI raises an illegal instruction exception in U
mode, and in S mode while mstatus.TW is set.

Memory map
----------

Physical addresses are 40 bits wide.

.. list-table::
   :header-rows: 1
   :widths: 32 14 54

   * - Physical address
     - Region
     - Attributes
   * - 0x00_0000_0000 to 0x00_7FFF_FFFF
     - I/O
     - Uncached, strongly ordered, not executable. No LR, SC, AMO or page table.
   * - 0x00_8000_0000 to 0xFF_FFFF_FFFF
     - Memory
     - Cacheable, write-back, executable, atomics allowed.
   * - 2^40 and above
     - None
     - Every access raises an access fault.

A physical address above bit 39 can come from a PTE, whose PPN is wider than 28 bits, or
from an address used in bare mode. Either raises an access fault of the access type
(cause 1 for a fetch, 5 for a load, 7 for a store or AMO). So does a page-table walk that
would read a PTE in the I/O region or above bit 39, as the RISC-V privileged
specification, section "Virtual Address Translation Process" of Sv32, which Sv39 follows, requires for a PTE
access that fails a physical-memory check.

An I/O access is one AXI transfer of the access's size. A fetch from the I/O region never
reaches the bus and raises an instruction access fault at once. LR to the I/O region
raises cause 5, and SC or an AMO raises cause 7. An I/O load executes only when it is the
oldest instruction of its hart, never takes data forwarded from a store, and is sent only
after every older I/O store of its hart has received its B response. I/O stores are
performed after they commit, in program order.

Exception and interrupt codes
-----------------------------

.. list-table::
   :header-rows: 1
   :widths: 8 32 60

   * - Code
     - Exception
     - Raised by
   * - 1
     - Instruction access fault
     - Bus error on an L1I fill, fetch from I/O, PMP, address above bit 39, PTE read
       failure during a fetch walk.
   * - 2
     - Illegal instruction
     - Undefined encodings, CSR access rules.
   * - 3
     - Breakpoint
     - EBREAK.
   * - 4
     - Load address misaligned
     - Misaligned load or LR.
   * - 5
     - Load access fault
     - Bus error on a demand fill, an LR's fill or an I/O load, PMP, address above bit
       39, LR to I/O, PTE read failure during a load walk.
   * - 6
     - Store/AMO address misaligned
     - Misaligned store, SC or AMO.
   * - 7
     - Store/AMO access fault
     - Bus error on an AMO's or SC's fill, PMP, address above bit 39, SC or AMO to I/O,
       PTE read failure during a store walk.
   * - 8, 9, 11
     - Environment call from U, S, M
     - ECALL.
   * - 12, 13, 15
     - Instruction, load, store/AMO page fault
     - Sv39 checks, Svade A and D checks.
   * - 24
     - Uncorrectable data error (custom)
     - A load, LR or AMO that consumes an L1D word with an uncorrectable error in a dirty
       line, and a load, store, AMO or fetch whose page-table walk reads such a word as a
       PTE. tval holds the virtual address of the access, as for an access fault of its
       type.

Interrupt codes are 1 (supervisor software), 3 (machine software), 5 (supervisor timer),
7 (machine timer), 9 (supervisor external) and 11 (machine external). The code values and
the exceptions' tval values follow the RISC-V privileged specification, sections
"Machine Cause Register" and "Machine Trap Value Register". Code 24 lies in the
range that section reserves for custom use.

Interrupts
----------

The interrupt inputs are level sensitive and registered once. mip.MTIP, mip.MSIP and
mip.MEIP follow their inputs. mip.SEIP reads as the OR of irq_seip_i and the bit that
software writes, as the RISC-V privileged specification, section "Machine Interrupt
Registers", allows. SSIP and STIP are written by software. A pending and enabled
interrupt is taken at an instruction boundary within 100 cycles, counted from the first
cycle in which mip (the inputs registered once) and the enable bits make it pending and
enabled to its trap slot on the commit trace, except while it is held off as described
below, and a hart in WFI resumes when an interrupt becomes pending and enabled in mie,
whatever the global enable bits are. From the trace slot of its WFI until
it resumes, a hart starts no fetch and holds no ROB row, issue queue or LQ entry, and its SQ
holds only committed stores that still drain. An L1I miss of the hart that began before the
WFI's flush still completes, and the hart fetches again only after the last beat of that
fill. Its next trace slot is that of the instruction after the WFI (a commit or an
exception trap slot) or the trap slot of the interrupt.

An interrupt is taken only if it is pending and enabled at the boundary where it is taken.
The core decides that boundary in one cycle, from mip (the inputs registered once) and the
enable bits of that cycle, and the interrupt's trap slot appears on the commit trace three
cycles later. An input that falls during those three cycles does not withdraw it.

Interrupts are held off for a hart once it has started an operation that must happen
exactly once. From the cycle in which the core first drives ARVALID for an I/O load, or
in which the L1D accepts an LR, SC or AMO of the hart for its locked read-modify-write,
the hart takes no interrupt until that instruction commits or takes its own exception.
If the interrupt is still pending and enabled then, it is taken before the next
instruction. An interrupt that is taken
earlier flushes the instruction before it reaches the bus or the cache, and the
instruction runs again after the handler returns. So every I/O load, LR, SC and AMO is
performed once. I/O stores are performed after commit and are never affected.

A hart also takes no interrupt while its FENCE.I writes back the L1D and invalidates the
L1I, or while its SFENCE.VMA or satp write fences the TLBs, because those steps cannot stop
part way. The write-back lasts as long as the dirty lines of the L1D take to reach the L2,
which no fixed number of cycles bounds, so the 100 cycles count from the end of the step.

Commit trace
============

The trace shows the architectural execution of each hart. Up to four slots are valid in a
cycle. Valid slots need not be contiguous. Within one hart, a lower-numbered slot holds
an older instruction, and slots of the two harts may be interleaved in any order. A
commit slot reports one instruction. A trap slot (trc_trap_o high) reports a trap taken
instead of a commit and is the last slot of its hart in its cycle. The trace has no
backpressure.

For a commit slot, trc_pc_o and trc_insn_o identify the instruction. trc_rd_we_o,
trc_rd_fp_o, trc_rd_o and trc_rd_data_o give its register result. An integer write to x0
is not reported, and an FP write to f0 is. trc_st_valid_o, trc_st_addr_o, trc_st_mask_o
and trc_st_data_o give its store. An AMO reports both its loaded value as rd and the value
it stores. A failed SC reports rd and no store. A store is reported at commit, which for a
cacheable store comes before it is written to the L1D, and for an I/O store before it is
sent on AXI.

A commit slot of an F or D instruction (FP loads, stores, moves, conversions, compares and
classifications included) gives the hart's fflags after that instruction in trc_fflags_o.
That is the value a read of fflags placed right after the instruction would return, so it
includes the flags that the instruction itself raised and those of every older
instruction of the hart, in the same cycle or before. Every other slot shows zero,
including every trap slot and a CSR instruction that reads or writes fflags or fcsr.

For a trap slot, trc_pc_o is the PC written to mepc or sepc, trc_cause_o and trc_intr_o
give the cause, and trc_tval_o gives the value written to mtval or stval. trc_insn_o holds
the instruction bits when the instruction was fetched and zero otherwise (interrupts and
fetch faults). A trap slot writes no register and performs no store. The hart's next slot
is the first instruction of the handler.

CSR writes are not shown. A CSR read shows its value in trc_rd_data_o. Runahead
pseudo-retirement never appears on the trace, and the trace of one hart is identical
whether runahead is enabled or not, apart from the values of reads of cycle, time, mcycle
and mip and the points at which asynchronous interrupts are taken.

AXI4 master
===========

The port follows the AMBA AXI protocol specification (AXI4). The core never asserts
AxLOCK and never expects EXOKAY.

Transactions
------------

.. list-table::
   :header-rows: 1
   :widths: 24 8 8 8 10 10 32

   * - Transaction
     - AxLEN
     - AxSIZE
     - AxBURST
     - AxCACHE
     - AxPROT
     - Address and data
   * - L1D line read (demand load, prefetch, PTE read, fill for a store, LR, SC or AMO)
     - 3
     - 4
     - INCR
     - 0b1111
     - 0b000
     - Line aligned. Beat k carries bytes 16k to 16k+15 of the line.
   * - L1I line read
     - 3
     - 4
     - INCR
     - 0b1111
     - 0b100
     - As for the L1D.
   * - I/O read
     - 0
     - 0 to 3
     - INCR
     - 0b0000
     - 0b000
     - The access's own address, naturally aligned. Data on the byte lanes of that
       address.
   * - Write-back
     - 3
     - 4
     - INCR
     - 0b1111
     - 0b000
     - Line aligned, beats in address order, every strobe set.
   * - I/O write
     - 0
     - 0 to 3
     - INCR
     - 0b0000
     - 0b000
     - The access's own address. WSTRB marks exactly the access's bytes on their lanes.

The L2 must return exactly four beats for a line read and one for an I/O read, with RLAST
on the last. The core presents the W beats of writes in the order of their AW requests,
and never before the cycle in which the write's AWVALID goes high. The core may hold
RREADY and BREADY low for any number of cycles.

IDs and outstanding requests
----------------------------

At most 19 reads are outstanding: 16 L1D line reads (one per MSHR), one L1I line read per
hart and one I/O read. In smt2 one hart holds at most 14 of the 16 L1D line reads while the
other hart is awake and holds none, and all 16 while the other hart sleeps in WFI with no
store or page walk waiting for an MSHR. The core picks each ARID from all 16 values and
several outstanding reads may share one. It relies on the AXI rule that reads with the same
ID return in the order in which they were issued. R beats of different IDs may interleave.
Do not rely on any particular ARID assignment.

A write-back carries the AWID of its write-back buffer entry (0 to 7). Every I/O write
carries AWID 8, so I/O writes complete in order. At most eight write-backs and eight I/O
writes are outstanding. B responses of different AWIDs may return in any order.

Ordering kept by the core
-------------------------

* At most one L1D read of a line is outstanding. The L1I may read a line that the L1D is
  also reading, and the L1I misses of the two harts may read the same line.
* No read of a line, by either L1, is issued while a write-back of that line waits for
  its B response.
* No write-back of a line is issued while an earlier write-back of the same line waits
  for its B response. Two write-backs of one line carry different AWIDs, and the L2 could
  otherwise perform them in either order and keep the older data.
* No read of a line is issued between the acceptance of a back-invalidate of that line
  and the handshake of its response.
* At most one I/O read is outstanding. An I/O load is sent only after every older I/O
  store of its hart has its B response.
* A FENCE that orders writes before later accesses, FENCE.TSO, FENCE.I, SFENCE.VMA, a satp
  write and every LR, SC and AMO complete only after every L1D read whose line holds a
  committed store of their hart has received its last R beat (or an error response). So no
  I/O write or read that follows them reaches the bus while the L2 has not yet given the
  core a line that the hart has written, except a line whose read failed. The store into
  such a line is dropped and reported by err_irq_o (BUS_ST_FILL). Only the hart's own stores
  count, so a read whose line holds only stores of the other hart does not hold these
  instructions back, unless they access that line themselves. In smt2 a hart takes an L1D
  MSHR only while the free ones left cover the other hart's share. That share is two less
  what the other hart holds while it is awake, and while it sleeps in WFI one if a committed
  store or page walk of it waits for an MSHR, else none. So the hart's store drain, the
  fences and satp writes above and its LR, SC and AMO never wait for a read of the other
  hart, except one of a line that the hart stores to itself, one whose ARID the hart's own
  read shares (see IDs and outstanding requests), and the reads in flight when its share
  comes back, with this bound. A hart that wakes from WFI while it holds k MSHRs (k below
  two) and finds none free waits at most until the (2 - k)-th of the other hart's MSHRs then
  in flight ends. A store or walk of a hart asleep in WFI that finds no MSHR free waits at
  most until the first MSHR then in flight ends. An MSHR ends with its last R beat, the
  serving of its waiting loads one a cycle and its install, which can wait for a free
  write-back buffer entry. An LR, SC or AMO can also wait for one LR, SC or AMO of the other
  hart, which may wait for an MSHR that either hart frees.
* After a FENCE.I, the hart's fetches see every store that its loads could see before it,
  the other hart's included.

Requirements on the L2
----------------------

* The L2 is inclusive of both L1s. Before it evicts a line that an L1 may hold, or gives
  the line to another agent, it back-invalidates the line and waits for the response.
* The L2 must hold a line exclusively before it answers an L1D read of it, and must keep
  that ownership until a back-invalidate of the line has completed. A plain AXI4 read
  does not say whether the core will write the line, and the L1D writes a line that it
  holds without asking again. An L1I read needs only a readable copy.
* The L2 answers reads and write-backs without waiting for any back-invalidate response.
* The L2 has at most one back-invalidate outstanding per line.
* When the L2 answers a read of a line while its back-invalidate of that line is
  outstanding, it must still count the line as held by the core after the response
  arrives, because the core may have sent the response before it issued that read. Only a
  later back-invalidate releases the line.
* The L2 never makes ARREADY wait for a back-invalidate handshake, because the core does
  not accept a back-invalidate while the AR channel holds an unaccepted read of the same
  line.
* The L2 never makes ARREADY wait for a write of the same line, because the core holds a
  write-back whose line has a read waiting in its AR register until that read is
  accepted.
* A write-back carries the newest data of its line.
* The L2 is reset with the core.

Back-invalidate
===============

The L2 sends a request with the line address in bi_req_addr_i and holds valid and address
stable until the core accepts it. The core accepts up to four requests at once and holds
bi_req_ready_o low when it cannot take another. For each accepted request the core
responds once, with the request's line address in bi_rsp_addr_o, and holds the response
until bi_rsp_ready_i is high. Responses may return in any order.

The core responds when all of these hold:

* the line is invalid in the L1I and in the L1D,
* if the line was dirty in the L1D, its write-back has been issued and its B response has
  been received,
* every write-back of the line that was already waiting for its B response has received
  it,
* every MSHR or L1I miss for the line whose read was on the bus when the request was
  accepted has received its whole fill,
* every such MSHR that holds a committed store, an LR or an AMO has installed its line or
  ended with an error response, and a protection of the line, described below, has ended
  or has lasted 64 cycles.

The fill of a read that was on the bus at the acceptance is not installed, unless its MSHR
holds a committed store, an LR or an AMO. Such a fill serves, once, the requests that wait
on it at its last beat: loads, a page walk, which takes its PTE from the fill, and in the
L1I the fetch that started the miss, provided that its hart has not been flushed since. A
load served by it is marked and replays at its hart's ROB head unless it was already at the
head, so it can read newer data. A committed store, LR or AMO never waits on such a fill. It
waits until the fill is dropped and then reads the line again, and that read is issued after
the response and installs. An L1D read that the core has requested but not issued on AR at
the acceptance is issued after the response handshake, before the core takes another
back-invalidate of the line, and its fill is installed. An L1I miss outstanding at the
acceptance serves its fetch and is not installed, whether its read was issued or not.

An MSHR that holds a committed store, an LR or an AMO installs its fill although the
back-invalidate met it. The store is merged into the line, the LR or AMO runs on the line,
and the line then leaves as a line in the cache does. A line installed for an LR or AMO is
protected until the AMO or the SC after the LR has written or failed, the hart's
reservation is cleared by another event, the hart is flushed, or 64 cycles have passed, and
the core invalidates it only then. The 64 cycles do not count the cycles in which the other
hart's LR, SC or AMO is in progress, because the SC cannot start before it ends. An SC that
comes within that time succeeds.

So a committed store, an LR, an AMO, a page walk or an instruction fetch completes after at
most two reads of its line, whatever the L2 does with the line afterwards, as long as the L2
answers each read. An LR/SC pair completes with those two reads when its SC comes within
the 64 cycles above. A later SC may fail, and the pair then starts again. A request for a line that neither L1 holds and that no miss or
write-back involves, I/O lines included, is answered without AXI traffic.

After the last beat of the last read of the line that was on the bus at the acceptance, the
response waits at most for the serving of the requests that wait on those fills, one a
cycle, one install, which may wait for a free write-back buffer entry and for a committed
store or an LR or AMO that waits on the line to join that read's MSHR, a protection of the
line for at most 64 cycles from the later of the acceptance and that install, plus the
duration of one LR, SC or AMO of the other hart (including its own miss), and the
write-back of the line with its B response, behind the write-backs issued before it.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - The back-invalidate meets
     - Outcome
   * - A clean line
     - The line is invalidated and the response follows.
   * - A dirty line
     - The line is written back and invalidated. The response follows its B response.
   * - A write-back of the line waiting for its B response
     - The response waits for that B response.
   * - An MSHR or L1I miss for the line
     - Loads, a page walk and the fetch that started an L1I miss are served by the fill.
       The fill of an L1I miss is not installed, nor is that of an MSHR whose read was on
       the bus at the acceptance. An MSHR whose read had not reached AR issues it after the
       response and installs its fill. An MSHR that holds a committed store, an LR or an AMO
       installs its fill, the access is performed on the line, and the line then leaves
       as a clean or dirty line does. See above.
   * - A line reserved by LR
     - The invalidation waits until the SC, another event that clears the reservation, a
       flush of the hart, or the end of the 64 cycles after the LR (not counting the cycles
       of the other hart's LR, SC or AMO), and then clears the reservation. An SC within that time succeeds. An LR made while a back-invalidate of
       the line is pending gives no such wait.
   * - A line held by a locked AMO
     - The invalidation waits until the AMO has written its result to the line. The line
       then leaves with that result in its write-back. The AMO is performed once and
       atomically.
   * - A committed store about to drain into the line
     - Either order. If the store writes first, its data leaves in the write-back. If the
       line is invalidated first, the store fetches the line again after the response.
       The store is never lost.
   * - A line prefetched by a hart in runahead
     - As for any other line. A prefetch still in flight has its fill dropped. The period
       goes on. If the line is the blocking line of the period, its fill still ends the
       period and the load misses again after the exit.

Errors
======

Bus errors
----------

An SLVERR or DECERR on any beat of a read makes the whole read fail, and a line that
failed is never installed. Every failed transaction adds one to BUS_ERR and is logged
(see ERR_STATUS and ERR_LOG under `Core registers`_). Access faults are precise and are
taken only if the instruction reaches commit. tval holds the virtual address of the
access, or for a fetch the address of the part of the instruction that faulted.

.. list-table::
   :header-rows: 1
   :widths: 36 48 16

   * - Failing transaction
     - Outcome
     - Event
   * - L1I fill
     - Instructions fetched from it take an instruction access fault (cause 1).
     - BUS_FAULT
   * - Fetch from the I/O region
     - Never sent. Cause 1 at once.
     - none
   * - Demand data fill
     - The loads waiting on it take a load access fault (cause 5), and the line is
       marked for their harts (see below).
     - BUS_FAULT
   * - Fill for an LR, SC or AMO
     - LR takes cause 5, SC and AMOs take cause 7.
     - BUS_FAULT
   * - PTE read
     - The walk ends with an access fault of the access type (cause 1, 5 or 7).
     - BUS_FAULT
   * - I/O load
     - Load access fault (cause 5).
     - BUS_FAULT
   * - Runahead prefetch, or a PTE read made only for a hart in runahead
     - Dropped and counted in PF_DROPPED. The runahead load is already INV.
     - BUS_PF
   * - Write-back
     - The line's data is lost. err_irq_o rises.
     - BUS_WB
   * - I/O store
     - The store has committed. err_irq_o rises.
     - BUS_IO_ST
   * - Fill for a committed store
     - The store's bytes are discarded. err_irq_o rises.
     - BUS_ST_FILL

A load waits on a data fill from its L1D miss until the fill's last beat, unless it is
killed first. When a demand data fill ends with an error response, the L1D marks the line
from the cycle after the last beat for every hart that had a load waiting on the fill at
the last beat or later, and for every hart that lost a waiting load of the fill at a
runahead entry (see `Runahead seen from outside`_). Every load of a marked hart outside
runahead that looks the line up while it is marked takes the load access fault (cause 5,
tval its address) without a read, whether the line is in the L1D or not, unless older
stores supply all its bytes. The rule is the same with RA_CTRL.EN set or clear, so an
older load of the hart whose address comes late and that looks the line up after the last
beat takes cause 5 too. Runahead loads and the other hart's loads ignore the mark.

The mark ends with the hart's next flush outside runahead, and every trap is one. A flush
of the hart outside runahead in the cycle in which its mark is set clears it for that
hart. The L1D holds four marked lines. A fifth line marked while all four are in use
replaces one of them, and the loads of the replaced line read it again.

A load that a flush or a mispredict kills before the last beat no longer waits and marks
nothing. If the load, fetched again, looks the line up while the killed load's failed read
is still outstanding, it joins that read and takes cause 5. Otherwise it reads the line
again. A FENCE flushes its hart when it commits, and the loads that follow it may issue
before that, so the first read of a line by a load behind a FENCE can belong to a killed
load. With an error on that read alone, the load that commits takes cause 5 or gets the
data of the second read, by when it looks the line up.

Array errors
------------

The L1D data words (64 data bits and 8 check bits) and the L1D tags (28 tag bits and 7
check bits) carry SECDED codes. The L1I tags, the L1I data (one parity bit per 32 bits)
and the entries of the ITLB, DTLB and L2 TLB carry parity. Errors are found when an
entry is read: an L1D word by a load, a store drain, an LR or AMO and a dirty victim read,
an L1D tag by every lookup, an L1I entry and a TLB entry by every lookup. A clean line
that leaves the L1D is not checked.

.. list-table::
   :header-rows: 1
   :widths: 22 39 39

   * - Array
     - Single-bit error
     - Double-bit error
   * - L1D data
     - Corrected, the word rewritten, the access replays (CORRECTED).
     - A clean line is invalidated and fetched again, and the access replays
       (REFETCHED). In a dirty line the word stays poisoned. A load, LR or AMO that
       consumes it takes cause 24 at commit (POISON_TRAP), and a write-back of the line
       raises err_irq_o (WB_POISON).
   * - L1D tag
     - Corrected, the tag rewritten, a dirty line stays dirty, the access replays
       (CORRECTED).
     - A clean line is invalidated and fetched again (REFETCHED). A dirty line is
       invalidated and its data is lost, and err_irq_o rises (TAG_LOSS).
   * - L1I tag, L1I data
     - The line is invalidated and fetched again (REFETCHED).
     - Detected only if the two bits fall under different parity bits of L1I data.
       Otherwise outside the protection, with no defined outcome.
   * - ITLB, DTLB, L2 TLB
     - The entry is invalidated and the access walks again (REFETCHED).
     - Outside the protection, with no defined outcome.

A poisoned word keeps its poison when a store writes part of it, and loses it when a
store writes all eight bytes. A write-back of a poisoned line sends the data as read. An
AMO that takes cause 24 writes nothing. A load of a hart in runahead that meets a
poisoned word returns INV and raises nothing. The event names are those of ERR_STATUS.

A committed store that misses installs its line already dirty, with its bytes merged
into the fill. An L1D tag error injected into that install therefore lands on a dirty
line.

APB registers
=============

Transfers
---------

The port follows the AMBA APB protocol specification (APB3). Registers are 32 bits wide
at word-aligned byte addresses. The core may insert wait states and completes every
transfer within 8 cycles of the start of its access phase. A transfer to an unmapped
address, to an address with bits 1:0 not zero, or to the block of hart 1 in st1 completes
with PSLVERR high, as in the section "Error response" of that specification. Such a read
returns zero and such a write changes nothing. A write to a read-only register or
read-only bit is ignored without an error. Reserved bits read as zero.

A write takes effect at the clock edge that completes the transfer, the edge at which
PSEL, PENABLE and PREADY are all high, and the core uses the new value from the next
cycle. A read returns the value that the register held in one cycle between the start of
the setup phase and the completing cycle.

Register map
------------

The core registers sit at the bottom of the map. Each hart has a block of 0x100 bytes at
0x100 + 0x100*h. In the tables, RW is read and write, RO is read only, W1C bits are
cleared by writing 1, and writing 0 to them has no effect.

.. list-table::
   :header-rows: 1
   :widths: 12 22 8 20 38

   * - Offset
     - Register
     - Access
     - Reset
     - Content
   * - 0x000
     - ID
     - RO
     - 0x4A43_0100
     - Identification and version.
   * - 0x004
     - HWCFG
     - RO
     - 0x0000_1002 (smt2), 0x0000_1001 (st1)
     - Number of harts and MSHRs.
   * - 0x010
     - SMT_CTRL
     - RW
     - 0x0000_0C0F
     - Runahead fetch yield and prefetch cap.
   * - 0x020
     - ERR_STATUS
     - W1C
     - 0
     - Sticky error events.
   * - 0x024
     - ERR_LOG
     - RO, W1C
     - 0
     - First logged error event.
   * - 0x028
     - ERR_ADDR_LO
     - RO
     - 0
     - Address of the logged event, bits 31:0.
   * - 0x02C
     - ERR_ADDR_HI
     - RO
     - 0
     - Address of the logged event, bits 39:32 in bits 7:0.
   * - 0x030
     - ERR_INJ
     - RW
     - 0
     - Error injection.
   * - 0x080, 0x084
     - MSHR_OCC
     - RW
     - 0
     - Sum over cycles of the MSHRs in use (low word, high word).
   * - 0x088, 0x08C
     - MSHR_FULL
     - RW
     - 0
     - Cycles with all 16 MSHRs in use.
   * - 0x090, 0x094
     - BUS_ERR
     - RW
     - 0
     - AXI transactions that ended with SLVERR or DECERR.
   * - H+0x000
     - RA_CTRL
     - RW, RO
     - 0x0000_000F
     - Runahead enable and filter enables, runahead status.
   * - H+0x004
     - RA_ENTRY
     - RW
     - 0x0000_0020
     - Entry threshold in cycles.
   * - H+0x008
     - RA_SHORT
     - RW
     - 0x0000_00C8
     - Short-period limit in cycles.
   * - H+0x010
     - CAP_A
     - RW
     - 0x0C12_1818 (smt2), 0x1018_2020 (st1)
     - Caps on ROB rows, LQ, SQ and branch snapshots.
   * - H+0x014
     - CAP_B
     - RW
     - 0x0F12_0F0F (smt2), 0x1418_1414 (st1)
     - Caps on the four issue queues.
   * - H+0x018
     - CAP_C
     - RW
     - 0x0000_0003 (smt2), 0x0000_0004 (st1)
     - Commit cap.
   * - H+0x040, H+0x044
     - CYCLE
     - RW
     - 0
     - Cycles since reset.
   * - H+0x048, H+0x04C
     - INSTRET
     - RW
     - 0
     - Instructions committed.
   * - H+0x050, H+0x054
     - RA_ENTERED
     - RW
     - 0
     - Runahead periods entered.
   * - H+0x058, H+0x05C
     - RA_FLT_SHORT
     - RW
     - 0
     - Entries blocked by the short filter.
   * - H+0x060, H+0x064
     - RA_FLT_OVERLAP
     - RW
     - 0
     - Entries blocked by the overlap filter.
   * - H+0x068, H+0x06C
     - RA_FLT_USELESS
     - RW
     - 0
     - Entries blocked by the useless filter.
   * - H+0x070, H+0x074
     - RA_CYCLES
     - RW
     - 0
     - Cycles spent in runahead.
   * - H+0x078, H+0x07C
     - PF_ISSUED
     - RW
     - 0
     - Runahead prefetches issued.
   * - H+0x080, H+0x084
     - PF_DROPPED
     - RW
     - 0
     - Runahead prefetches dropped.

H is the base of the hart's block, 0x100 for hart 0 and 0x200 for hart 1. Every other
address is unmapped.

Core registers
--------------

.. list-table:: ID (0x000)
   :header-rows: 1
   :widths: 14 16 10 12 48

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 31:16
     - VALUE
     - RO
     - 0x4A43
     - Identifies the core.
   * - 15:8
     - MAJOR
     - RO
     - 0x01
     - Major version of this interface.
   * - 7:0
     - MINOR
     - RO
     - 0x00
     - Minor version.

.. list-table:: HWCFG (0x004)
   :header-rows: 1
   :widths: 14 16 10 12 48

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 3:0
     - HARTS
     - RO
     - NUM_HARTS
     - Number of harts.
   * - 15:8
     - MSHRS
     - RO
     - 16
     - Number of L1D MSHRs.

.. list-table:: SMT_CTRL (0x010)
   :header-rows: 1
   :widths: 14 16 10 12 48

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 3:0
     - RA_YIELD
     - RW
     - 15
     - N. A hart in runahead yields fetch and rename to a hart that is not in runahead
       in all but one of every N cycles. 0 acts as 1, which never yields. A fetch cycle
       that the other hart gives away because its own fetch would be squashed (the
       architecture document, section SMT policy) goes to the runahead hart whatever
       the window.
   * - 12:8
     - PF_CAP
     - RW
     - 12
     - Most MSHRs that runahead prefetches of both harts may hold together. Values above
       16 act as 16. 0 stops runahead prefetches.

.. list-table:: ERR_STATUS (0x020)
   :header-rows: 1
   :widths: 14 16 10 12 48

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 1
     - CORRECTED
     - W1C
     - 0
     - A single-bit L1D data or tag error was corrected.
   * - 2
     - REFETCHED
     - W1C
     - 0
     - An error in a clean line or in a parity-protected entry was removed by refetching.
   * - 3
     - POISON_TRAP
     - W1C
     - 0
     - An instruction took cause 24.
   * - 4
     - WB_POISON
     - W1C
     - 0
     - A line with an uncorrectable word was written back. Raises err_irq_o.
   * - 5
     - TAG_LOSS
     - W1C
     - 0
     - A dirty line was lost to an uncorrectable tag error. Raises err_irq_o.
   * - 6
     - BUS_WB
     - W1C
     - 0
     - A write-back ended with an error response. Raises err_irq_o.
   * - 7
     - BUS_IO_ST
     - W1C
     - 0
     - An I/O store ended with an error response. Raises err_irq_o.
   * - 8
     - BUS_ST_FILL
     - W1C
     - 0
     - A fill for a committed store ended with an error response. Raises err_irq_o.
   * - 9
     - BUS_FAULT
     - W1C
     - 0
     - A fetch, data, PTE or I/O read ended with an error response.
   * - 10
     - BUS_PF
     - W1C
     - 0
     - A read made only for a hart in runahead ended with an error response.

Bit n is set by the event with code n. err_irq_o is the OR of bits 8:4 and stays high
until software clears every one of them. If an event and a write that clears its bit meet
at one edge, the bit stays set.

.. list-table:: ERR_LOG (0x024)
   :header-rows: 1
   :widths: 14 16 10 12 48

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 0
     - VALID
     - W1C
     - 0
     - The fields below hold a captured event.
   * - 1
     - OVERFLOW
     - W1C
     - 0
     - Another event happened while VALID was set and was not captured.
   * - 7:4
     - EVENT
     - RO
     - 0
     - Code of the captured event (the ERR_STATUS bit number).
   * - 10:8
     - ARRAY
     - RO
     - 0
     - Array of the event, coded as in ERR_INJ.TARGET, or 7 for a bus event.
   * - 12
     - HART
     - RO
     - 0
     - Hart whose access found the error. Zero for write-backs, I/O stores and store
       fills.

The log captures an event while VALID is clear, and then holds it. ERR_ADDR_LO and
ERR_ADDR_HI hold the event's address: the physical line address of the access that found a
cache error or of a write-back, the AXI address of a failed transaction, and the virtual
page address (bits 38:12) of the access that found a TLB error. An L1D tag error that a
back-invalidate or a FENCE.I clean finds names the line of the stored tag, as read for an
uncorrectable error. POISON_TRAP names the physical line of the poisoned word that the
load, LR or AMO consumed, or of the poisoned PTE that the walk read, and not the virtual
address in mtval. If a capture and a write that clears VALID meet at one edge, the new
event is captured. The captured fields stay readable after VALID is cleared until the next
capture.

.. list-table:: ERR_INJ (0x030)
   :header-rows: 1
   :widths: 14 16 10 12 48

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 0
     - ARM
     - RW
     - 0
     - Set to arm the injection. The core clears it when the flip has been applied.
   * - 1
     - DOUBLE
     - RW
     - 0
     - 0 flips bit BIT0 alone. 1 flips BIT0 and BIT1.
   * - 6:4
     - TARGET
     - RW
     - 0
     - 0 L1I tag, 1 L1I data, 2 L1D tag, 3 L1D data, 4 ITLB, 5 DTLB, 6 L2 TLB. 7 arms
       nothing and ARM reads back as 0.
   * - 15:8
     - BIT0
     - RW
     - 0
     - Position of the first bit to flip.
   * - 23:16
     - BIT1
     - RW
     - 0
     - Position of the second bit to flip.

While ARM is set, the next write to the target array after the edge that armed it stores
its entry with the chosen bits inverted, and ARM clears at the same edge. The word that
receives the flip and its width are:

.. list-table::
   :header-rows: 1
   :widths: 16 56 28

   * - Target
     - Word that receives the flip
     - Positions
   * - L1I tag
     - Tag of the next line installed in the L1I
     - 0 to 26 tag, 27 parity
   * - L1I data
     - First 128-bit row written by the next L1I fill
     - 0 to 127 data, 128 to 131 parity (bit 128+k covers data bits 32k+31:32k)
   * - L1D tag
     - Tag of the next line installed in the L1D
     - 0 to 27 tag, 28 to 34 check
   * - L1D data
     - The next 72-bit word written, which for a fill is the word at byte offset 0 of
       the line
     - 0 to 63 data, 64 to 71 check
   * - ITLB, DTLB, L2 TLB
     - The next entry written
     - 0 to 63 always lie in the entry

A position beyond the word flips nothing. With DOUBLE set and BIT1 equal to BIT0 one bit
flips. A write to ERR_INJ while ARM is set replaces every field, so writing ARM as 0
disarms.

Hart registers
--------------

.. list-table:: RA_CTRL (H+0x000)
   :header-rows: 1
   :widths: 14 16 10 12 48

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 0
     - EN
     - RW
     - 1
     - Runahead enabled for the hart.
   * - 1
     - SHORT_EN
     - RW
     - 1
     - Short-period filter enabled.
   * - 2
     - OVERLAP_EN
     - RW
     - 1
     - Overlap filter enabled.
   * - 3
     - USELESS_EN
     - RW
     - 1
     - Useless-period filter enabled.
   * - 8
     - ACTIVE
     - RO
     - 0
     - The hart is in runahead.

.. list-table:: RA_ENTRY (H+0x004) and RA_SHORT (H+0x008)
   :header-rows: 1
   :widths: 14 16 10 12 48

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 15:0
     - THRESHOLD
     - RW
     - 32
     - RA_ENTRY. Cycles that the load at the ROB head must wait on an L1D miss before
       the entry decision.
   * - 15:0
     - LIMIT
     - RW
     - 200
     - RA_SHORT. The short filter blocks entry when the blocking miss has been
       outstanding for more cycles than this.

.. list-table:: CAP_A (H+0x010)
   :header-rows: 1
   :widths: 14 16 10 12 48

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 5:0
     - ROB
     - RW
     - 24 (smt2), 32 (st1)
     - ROB rows the hart may hold, of 32.
   * - 13:8
     - LQ
     - RW
     - 24 (smt2), 32 (st1)
     - LQ entries, of 32.
   * - 20:16
     - SQ
     - RW
     - 18 (smt2), 24 (st1)
     - SQ entries, of 24.
   * - 28:24
     - SNAP
     - RW
     - 12 (smt2), 16 (st1)
     - Branch snapshots, of 16.

.. list-table:: CAP_B (H+0x014)
   :header-rows: 1
   :widths: 14 16 10 12 48

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 4:0
     - IQ_A
     - RW
     - 15 (smt2), 20 (st1)
     - Integer queue A entries, of 20.
   * - 12:8
     - IQ_B
     - RW
     - 15 (smt2), 20 (st1)
     - Integer queue B entries, of 20.
   * - 20:16
     - IQ_MEM
     - RW
     - 18 (smt2), 24 (st1)
     - Memory queue entries, of 24.
   * - 28:24
     - IQ_FP
     - RW
     - 15 (smt2), 20 (st1)
     - FP queue entries, of 20.

.. list-table:: CAP_C (H+0x018)
   :header-rows: 1
   :widths: 14 16 10 12 48

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 2:0
     - COMMIT
     - RW
     - 3 (smt2), 4 (st1)
     - Most instructions of the hart committed in one cycle, of 4.

In smt2 every cap resets to three quarters of its structure, and in st1 to the whole
structure. A cap of zero, or one larger than its structure, acts as the whole structure.
A cap limits allocation only. When it is lowered below what the hart holds, nothing is
flushed, and the hart allocates no more until it holds less than the cap.

Counters
--------

Each counter is 64 bits wide, reads and writes as a low word and a high word, resets to
zero and wraps. One read snapshot and one write staging register serve all counters:

* A read of a low word returns bits 31:0 and copies bits 63:32 of the same counter, as
  they stood at the same moment, into the read snapshot. A read of any high word returns
  the read snapshot. To read a counter atomically, read its low word and then its high
  word, with no other counter read in between.
* A write of a high word is held in the staging register and changes no counter. A write
  of a low word loads the counter with the staged high word and the written low word at
  one edge, and then clears the staging register. To clear a counter, write zero to its
  low word. To load a value, write the high word and then the low word.

A counter counts an event up to 8 cycles after it happens. If a write and an increment
meet at one edge, the written value wins and that increment is lost. Increments that
arrive later are added to the written value.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Counter
     - Counts
   * - MSHR_OCC
     - The number of L1D MSHRs in use, added every cycle.
   * - MSHR_FULL
     - Cycles in which all 16 MSHRs are in use.
   * - BUS_ERR
     - AXI reads and writes of any kind that ended with SLVERR or DECERR, once each.
   * - CYCLE
     - Every cycle after reset.
   * - INSTRET
     - Instructions committed by the hart, the commit slots of the hart on the trace.
   * - RA_ENTERED
     - Runahead periods entered.
   * - RA_FLT_SHORT
     - Entry decisions blocked by the short filter.
   * - RA_FLT_OVERLAP
     - Entry decisions blocked by the overlap filter.
   * - RA_FLT_USELESS
     - Entry decisions blocked by the useless filter.
   * - RA_CYCLES
     - Cycles in which the hart is in runahead.
   * - PF_ISSUED
     - MSHRs allocated by runahead loads of the hart.
   * - PF_DROPPED
     - Runahead loads of the hart that missed and issued no prefetch because the prefetch
       cap was reached or no MSHR was free for the hart (a miss on a line that an MSHR already holds is
       not counted), and prefetch fills of the hart that ended with an error response.

Changes while the core runs
---------------------------

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Write
     - Effect
   * - RA_CTRL.EN cleared while the hart is in runahead
     - The hart exits runahead within 16 cycles, exactly as when the blocking fill
       arrives. No new period starts while EN is clear.
   * - RA_CTRL filter enables, RA_ENTRY, RA_SHORT
     - Used from the next entry decision.
   * - SMT_CTRL.PF_CAP lowered below the prefetches in flight
     - Nothing is cancelled. No new prefetch is issued until fewer than PF_CAP remain.
   * - SMT_CTRL.RA_YIELD
     - Used from the next yield window.
   * - CAP_A, CAP_B, CAP_C
     - Limit the next allocations (see `Hart registers`_).
   * - A counter
     - The written value wins over an increment at the same edge.
   * - ERR_INJ
     - Replaces the armed injection. An array write at the edge of the APB write is not
       injected.
   * - ERR_STATUS, ERR_LOG
     - An event at the clearing edge is kept.

Runahead seen from outside
==========================

A hart may run ahead while its oldest instruction, a cacheable load, waits for an L1D
miss. LR, SC, AMOs and I/O loads never start a period. The entry decision is taken once
per blocking load, in the first cycle in which the load has waited at the ROB head for
RA_ENTRY.THRESHOLD cycles or more, and only if RA_CTRL.EN is set. The enabled filters
are checked in the order short, overlap, useless, and the first that blocks is counted.
An entry that passes is counted in RA_ENTERED. If the blocking fill is installed in the
decision cycle, the hart does not enter and nothing is counted.

While a hart is in runahead:

* no instruction of the hart appears on the trace, and no interrupt or exception is
  taken by it,
* it writes no memory and no CSR. Its stores go to a private runahead cache. It sends no
  I/O access and no write of its own on AXI, and the L1D accepts no LR, SC or AMO from
  it,
* its loads that miss the L1D become prefetches. They are L1D line reads, identical on
  AXI to demand misses, and the filled lines are installed. Evictions that they cause can
  write back dirty lines of committed data,
* it keeps fetching, so its L1I misses appear as usual, and its page walks read PTEs
  through the L1D and fill the TLBs,
* its LR reservation is kept. A back-invalidate, an eviction or a store of the other hart
  clears it as at any other time.

The hart leaves runahead when the blocking line's fill arrives (installed or not, with
or without an error response), when an enabled interrupt is pending for it, or when
RA_CTRL.EN is cleared. It then restarts from the blocking load with its architectural
state as it was at entry. Unless a trap is taken first, the restarted load is the same
blocking load and gets no second entry decision.

The entry detaches every load of the hart that waits on a data fill, the blocking load
and the younger ones. A failed fill marks its line for the hart as if they still waited
(see `Bus errors`_), in the period or after the exit. A load that took a fill's error
before the entry and is then passed over in the period leaves the mark as well. So the
loads that the hart runs again after the exit take cause 5 where they would have with
runahead off, and the fault of the first of them ends the mark.

On an interrupt, the trap is taken with the blocking load's PC
in mepc or sepc, and the load runs again after the handler. The other hart is not
disturbed. Runahead changes only timing. For a program whose harts share no written data,
that takes no asynchronous interrupt and whose L2 answers every read of a line with the same
response, OKAY or error, the commit trace and the final memory contents
are the same with RA_CTRL.EN set or clear, apart from the values read from cycle, mcycle,
time and mip.

Where requests meet
===================

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Case
     - Outcome
   * - Two loads in one L1D bank in one cycle
     - If they read the same row, both are served. Otherwise the load on issue port P4
       is served and the load on P5 replays. Only timing changes.
   * - A committed store drain and a fill on one set
     - The fill has the banks first and the drain retries in the next cycle. A fill never
       evicts a line between the read and the write of a drain into that line. Either
       way the store is written once.
   * - A load and the fill of its line in one cycle
     - Either the load merges into the miss and is served by the fill, or it hits the
       installed line. It returns the same data either way.
   * - A back-invalidate and an MSHR on one line
     - See `Back-invalidate`_.
   * - Two harts, load and store on one line
     - A hart never reads the other hart's store before that store is written to the
       L1D. When a store of one hart is written to a line, the executed and uncommitted
       loads of the other hart to that line replay at their ROB head.
   * - Two harts, stores on one line
     - Stores reach the L1D one at a time. The order between the harts is free, and the
       line ends with the data of the store written last.
   * - Two harts, LR/SC
     - Each hart has one reservation on a 64-byte line. A store, SC or AMO of the other
       hart to the line clears it. An SC succeeds only with a valid reservation and the
       LR's own address. A reserved line is kept from replacement and from a
       back-invalidate for 64 cycles after the LR, unless a back-invalidate of the line
       was pending at the LR, and any flush of the hart ends that time. A back-invalidate
       clears the reservation when it invalidates the line. A trap of the hart clears its
       reservation, and runahead entry and exit do not.
   * - Two harts, AMOs on one line
     - Each AMO is a locked read-modify-write in the L1D and they are performed one after
       the other in either order. An AMO clears the other hart's reservation on the line.
   * - Two write-backs of one line
     - The second is issued only after the B response of the first.
   * - An APB write and a running counter
     - See `Counters`_.
   * - An interrupt and an I/O load, LR, SC or AMO in flight
     - See `Interrupts`_.
   * - Two back-invalidates
     - Of different lines, answered in any order. Of one line, never outstanding together
       (an L2 requirement).

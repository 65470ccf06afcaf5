# Drains of both harts beside store misses: the read bound, progress, runahead and st1

DS_BUILD = $(BUILD)/drain_share
DS_SRC := dv/tests/cases

# Cover points of drains beside store misses and the runahead fetch stop at the prefetch cap,
# and the checker of the MSHR share of a hart in WFI, bound in every top-level build
TB_EXTRA += dv/sva/jc_drain_cover_checker.sv dv/sva/jc_drain_cover_bind.sv \
  dv/sva/jc_ra_stop_checker.sv dv/sva/jc_ra_stop_bind.sv \
  dv/sva/jc_wake_share_checker.sv dv/sva/jc_wake_share_bind.sv

# Checker of the page walks of a hart in WFI beside the other hart's misses, bound in every
# top-level build
TB_EXTRA += dv/sva/jc_sleep_walk_checker.sv dv/sva/jc_sleep_walk_bind.sv

# Cover point of one hart's misses on every MSHR beside a hart asleep in WFI, bound in every
# top-level build
TB_EXTRA += dv/sva/jc_mlp_cover_checker.sv dv/sva/jc_mlp_cover_bind.sv

# Checker of short sleeps and wakes beside the other hart's misses, bound in every top-level build
TB_EXTRA += dv/sva/jc_wake_edge_checker.sv dv/sva/jc_wake_edge_bind.sv

# Store programs (drain_flood.S): lines 4,160 bytes apart in a region whose reads take
# DS_FILL cycles, hart 1's lines 0x80000 above hart 0's unless shared
DS_BASE := 8a000000
DS_STRIDE := 4160
DS_FILL := 1500
DS_SLOW := +axi_lat_lo=$(DS_BASE),+axi_lat_hi=8a400000,+axi_lat=$(DS_FILL)
DS_FLOODS := flood64:-DFLOOD_LINES=64 shared64:-DFLOOD_LINES=64,-DFLOOD_SHARED \
  batch8:-DFLOOD_LINES=96,-DFLOOD_BATCH=8,-DFLOOD_NO_READBACK long:-DFLOOD_LINES=96,-DFLOOD_NO_READBACK \
  lrsc64:-DFLOOD_LINES=64,-DFLOOD_LRSC batch4:-DFLOOD_LINES=24,-DFLOOD_BATCH=4,-DFLOOD_LRSC \
  sleep24:-DFLOOD_LINES=24,-DFLOOD_SLEEP=2 wake2:-DFLOOD_LINES=2,-DFLOOD_SLEEP=1
ds_flood = $(DS_BUILD)/hart$(2)/drain_flood_$(1).elf
ds_link = $(RISCV_PREFIX)gcc $(CD_CFLAGS) -UJC_HART -DJC_HART=$(1) -Wl,--defsym=jc_boot_address=$(CASES_BOOT_hart$(1))

$(foreach v,$(DS_FLOODS),$(foreach h,0 1,$(eval \
$(call ds_flood,$(word 1,$(subst :, ,$(v))),$(h)): $(DS_SRC)/drain_flood.S $$$$(CD_DEPS) ; \
	@mkdir -p $$(@D) && $$(call ds_link,$(h)) $(subst $(comma), ,$(word 2,$(subst :, ,$(v)))) -o $$@ $$(CD_START) $$<)))

# The mark check of each hart's flood: at its I/O mark after FENCE IORW,IORW the L2 must
# count the hart's last line as held by the core, or memory must hold its store
ds_hex = $(shell printf '%x' $$(($(1))))
ds_last = $(call ds_hex,0x$(DS_BASE) + $(if $(3),0,0x80000 * $(2)) + ($(1) - 1) * $(DS_STRIDE) + $(if $(3),8 * $(2),0))
ds_value = $(call ds_hex,0x5a00000000000000 + 0x0100000000000000 * $(2) + $(1) - 1)
ds_mark = +fence_check$(2)=$(call ds_last,$(1),$(2),$(3)):$(call ds_value,$(1),$(2)):$(call \
  ds_hex,0x0200f000 + 8 * $(2)):$(call ds_hex,0x0200f008 + 8 * $(2))
ds_region = +drain_cover$(1)=$(call ds_hex,0x$(DS_BASE) + 0x80000 * $(1)):$(call ds_hex,0x$(DS_BASE) + 0x80000 * $(1) + 0x80000)

# The bound of two reads of a line for a store, AMO or LR/SC of one hart (bi_progress.S) that
# starts at cycle DS_ACCESS_AT, while the other hart's 64 store misses hold the MSHRs: hart 1's
# access beside hart 0's stores, and hart 0's beside hart 1's (_h0). The L2 takes the line
# back in the cycle after each of its first 40 reads.
DS_ACCESS_AT := 2500
DS_BIP_KINDS := store:1 amo:2 lrsc:3
ds_bip = $(DS_BUILD)/hart$(2)/bi_progress_$(1)_late.elf
$(foreach k,$(DS_BIP_KINDS),$(foreach h,0 1,$(eval \
$(call ds_bip,$(word 1,$(subst :, ,$(k))),$(h)): $(BIP_SRC)/bi_progress.S $$$$(CD_DEPS) ; \
	@mkdir -p $$(@D) && $$(call bip_link,$(h)) -DACCESS=$(word 2,$(subst :, ,$(k))) -DACCESS_AT=$(DS_ACCESS_AT) \
	  -o $$@ $$(CD_START) $$<)))
DS_BIP_ARGS := +memlat=100,+bi_rate=0,+bi_read_count=40,+bi_read_bound=$(BIP_BOUND),$(DS_SLOW)
ds_bip_cover = $(if $(filter store,$(1)),+bi_read_at_wb$(comma)@cover=cp_drain_other_most,@cover=cp_drain_other_most_locked)
ds_bip_case = bip_$(1)_beside,$(call ds_flood,flood64,0),$(2),+elf1=$(call ds_bip,$(1),1),$(DS_BIP_ARGS),$(call \
  bip_read_hart,$(1),1),$(call ds_mark,64,0),$(call ds_region,0),$(call ds_bip_cover,$(1))
ds_bip_case_h0 = bip_$(1)_beside_h0,$(call ds_bip,$(1),0),$(2),+elf1=$(call ds_flood,flood64,1),$(DS_BIP_ARGS),$(call \
  bip_read_hart,$(1),0),$(call ds_mark,64,1),$(call ds_region,1),$(call ds_bip_cover,$(1))
DS_BIP_CASES = $(call ds_bip_case,store,1) $(call ds_bip_case,amo,2) $(call ds_bip_case,lrsc,3) \
  $(call ds_bip_case_h0,store,11) $(call ds_bip_case_h0,amo,12) $(call ds_bip_case_h0,lrsc,13)

# Both harts store to 64 cold lines each at once, in regions of their own or to two words of
# the same lines. 128 fills, 16 at a time, take about 12,000 cycles.
DS_BOTH_CYCLES := 40000
DS_BOTH_ARGS := +memlat=100,+bi_rate=0,$(DS_SLOW),+max_cycles=$(DS_BOTH_CYCLES)
DS_BOTH_CASES = drain_both,$(call ds_flood,flood64,0),4,+elf1=$(call ds_flood,flood64,1),$(DS_BOTH_ARGS),$(call \
    ds_mark,64,0),$(call ds_mark,64,1),$(call ds_region,0),$(call ds_region,1),@cover=cp_drain_both_most \
  drain_both_shared,$(call ds_flood,shared64,0),5,+elf1=$(call ds_flood,shared64,1),$(DS_BOTH_ARGS),$(call \
    ds_mark,64,0,s),$(call ds_mark,64,1,s),$(call ds_region,0),+drain_cover1=$(DS_BASE):$(call \
    ds_hex,0x$(DS_BASE) + 0x80000),@cover=cp_drain_merge_harts

# Hart 1 in WFI beside hart 0's 64 store misses. In share_sleep hart 1 stores to 24 cold lines
# and sleeps, so its last stores drain while it sleeps, set its guard beside hart 0's misses and
# get its share back, and the timer wakes it after hart 0's stores (DS_WAKE_LATE). In share_wake
# hart 1 sleeps first and the timer wakes it while hart 0's misses hold the MSHRs
# (DS_WAKE_EARLY), then it stores to two cold lines, which it drains beside 16 reads of
# hart 0, and fences.
DS_WAKE_LATE := 4e20
DS_WAKE_EARLY := bb8
DS_SLEEP_CASES = share_sleep,$(call ds_flood,flood64,0),14,+elf1=$(call ds_flood,sleep24,1),$(DS_BOTH_ARGS),+mtimecmp1=$(DS_WAKE_LATE),$(call \
    ds_mark,64,0),$(call ds_mark,24,1),$(call ds_region,0),$(call ds_region,1),@cover=cp_share_sleep_guard \
  share_wake,$(call ds_flood,flood64,0),15,+elf1=$(call ds_flood,wake2,1),$(DS_BOTH_ARGS),+mtimecmp1=$(DS_WAKE_EARLY),$(call \
    ds_mark,64,0),$(call ds_mark,2,1),$(call ds_region,0),$(call ds_region,1),@cover=cp_share_sleep_all,@cover=cp_share_wake_full,@cover=cp_drain_other_full

# Runahead of hart 1 beside hart 0's 96 store misses, at a 300-cycle miss, with 40 steps of
# ra_chase, whose periods issue no prefetch, or of ra_mlp. Beside 8 store misses at most
# (batch8) MSHRs are free for hart 1 in every period, hart 0 being above its share, so the useless filter lets the first decision and
# every eighth enter. At PF_CAP 0 beside the unbatched stores (long) no period may prefetch,
# so none counts as useless. ra_mlp prefetches up to PF_CAP 4 beside 8 store misses.
RA_SRC_ra_chase_mini := ra_chase
RA_CFLAGS_ra_chase_mini := -DRA_STEPS=40
RA_SRC_ra_mlp_mini := ra_mlp
RA_CFLAGS_ra_mlp_mini := -DRA_STEPS=40
# Each hart's program image (16 MiB from its boot address) and its store lines, which the
# runahead stop checker uses to give each data read at the ports its hart
ds_stop_regions = +ra_stop_regions$(1)=$(call ds_hex,0x80000000 + 0x1000000 * $(1)):$(call \
  ds_hex,0x81000000 + 0x1000000 * $(1))/$(call ds_hex,0x$(DS_BASE) + 0x80000 * $(1)):$(call ds_hex,0x$(DS_BASE) + 0x80000 * $(1) + 0x80000)
DS_RA_ARGS := +memlat=300,+axi_l2_lat=14,+bi_rate=0,$(DS_SLOW),$(call ds_region,0),$(call ds_stop_regions,0),$(call ds_stop_regions,1)
DS_RA_CASES = ra_useless_beside_st,$(call ds_flood,batch8,0),6,+elf1=$(call ra_h1,ra_chase_mini),$(DS_RA_ARGS),+ra_ctrl=9,@useless=1,@cover=cp_drain_ra_beside_stores,@cover=cp_ra_flt_useless \
  ra_nouseless_beside_st,$(call ds_flood,long,0),7,+elf1=$(call ra_h1,ra_chase_mini),$(DS_RA_ARGS),+ra_ctrl=9,$(RA_SMT_CAP0),@nouseless=1,@cover=cp_drain_ra_beside_stores \
  ra_cap_beside_st,$(call ds_flood,batch8,0),8,+elf1=$(call ra_h1,ra_mlp_mini),$(DS_RA_ARGS),+apbw0=010:040f,@enter=1,@cover=cp_drain_ra_beside_stores,@cover=cp_pf_cap_reached,@cover=cp_ra_drop_at_cap,@cover=cp_ra_fetch_stop

# st1: 64 store misses, or 24 with a FENCE after every 4, then FENCE IORW,IORW and the mark,
# LR/SC and an AMO
DS_ST1_CASES = st1_flood_lrsc,$(call ds_flood,lrsc64,0),9,+memlat=100,+bi_rate=0,$(DS_SLOW),$(call ds_mark,64,0) \
  st1_flood_batch4,$(call ds_flood,batch4,0),10,+memlat=100,+bi_rate=0,$(DS_SLOW),$(call ds_mark,24,0)

# One hart's 40 loads or 40 stores (mshr_wfi.S) to cold lines of a 1 MiB region whose reads
# take 1,500 cycles, every other read 10, with RA_CTRL of both harts cleared for the loads. On
# smt2 hart 1 sleeps in WFI from the start and hart 0 waits for its flag. The most L1D reads of
# the region open at once must be exactly 16, all MSHRs.
MW_BASE := 8a000000
MW_PROGRAMS := ld: ld_wait:-DPARTNER_FLAG sd:-DMISS_STORES sd_wait:-DMISS_STORES,-DPARTNER_FLAG
mw_elf = $(DS_BUILD)/hart$(2)/mshr_wfi_$(1).elf
$(foreach v,$(MW_PROGRAMS),$(eval \
$(call mw_elf,$(word 1,$(subst :, ,$(v))),0): $(DS_SRC)/mshr_wfi.S $$$$(CD_DEPS) ; \
	@mkdir -p $$(@D) && $$(call ds_link,0) -Wl,--section-start=.slow=0x$(MW_BASE) $(subst $(comma), ,$(word \
	  2,$(subst :, ,$(v)))) -o $$@ $$(CD_START) $$<))
$(call mw_elf,sleep,1): $(DS_SRC)/mshr_wfi.S $$(CD_DEPS)
	@mkdir -p $(@D) && $(call ds_link,1) -o $@ $(CD_START) $<

MW_ARGS := +memlat=10,+axi_l2_lat=10,+axi_io_lat=10,+bi_rate=0,+axi_lat_lo=$(MW_BASE),+axi_lat_hi=8a100000,+axi_lat=1500,+axi_lat_peak=16
MW_SMT2_CASES = mshr_wfi_ld,$(call mw_elf,ld_wait,0),14,+elf1=$(call mw_elf,sleep,1),$(MW_ARGS),+ra_ctrl=0,@cover=cp_mshr_all_beside_wfi \
  mshr_wfi_sd,$(call mw_elf,sd_wait,0),15,+elf1=$(call mw_elf,sleep,1),$(MW_ARGS),@cover=cp_mshr_all_beside_wfi
MW_ST1_CASES = st1_mshr_wfi_ld,$(call mw_elf,ld,0),16,$(MW_ARGS),+ra_ctrl=0 \
  st1_mshr_wfi_sd,$(call mw_elf,sd,0),17,$(MW_ARGS)

DS_ST1_CASES += $(MW_ST1_CASES)

# The MSHR share of a hart in WFI (wake_share.S). Hart 1 sleeps while hart 0 stores to or
# loads from 96 slow lines, 16 at a time once hart 1 is idle. Hart 0's read of its first line
# raises hart 1's MEIP WS_WAKE_DELAY cycles later, and hart 1 wakes with interrupts off in
# mstatus. After the wake its store miss and FENCE RW,RW, or its load miss and a use, must
# commit within WS_MARGIN cycles of the first end of a read open at the wake. In sleep_drain
# hart 1 commits 16 store misses and WFI while hart 0 holds all but its share, and wakes at
# hart 0's 49th line, and each store's line read must follow within WS_MARGIN cycles of the
# first end of a read open when the store became its hart's oldest. Other reads take 10 cycles.
# In wake_st_amo and wake_st_lrsc hart 1's body is an AMO, or an LR/SC retried until the SC
# succeeds, to a cold line, and each locked access is bound by the first end as the store. In
# wake_st_amo2 it is two AMOs to two cold lines, and the second may wait for the second end
# (+wake_end_nth) or the first AMO's commit.
WS_MARGIN := 100
WS_WAKE_DELAY := 400
WS_SLEEPERS := fence:-DMODE=1 load:-DMODE=2 drain:-DMODE=3 amo:-DMODE=4 lrsc:-DMODE=5 amo2:-DMODE=6
WS_FLOODS := st: ld:-DFLOOD_LOADS
ws_elf = $(DS_BUILD)/hart$(2)/wake_share_$(1).elf
$(foreach v,$(WS_SLEEPERS),$(eval \
$(call ws_elf,$(word 1,$(subst :, ,$(v))),1): $(DS_SRC)/wake_share.S $$$$(CD_DEPS) ; \
	@mkdir -p $$(@D) && $$(call ds_link,1) $(word 2,$(subst :, ,$(v))) -o $$@ $$(CD_START) $$<))
$(foreach v,$(WS_FLOODS),$(eval \
$(call ws_elf,$(word 1,$(subst :, ,$(v))),0): $(DS_SRC)/wake_share.S $$$$(CD_DEPS) ; \
	@mkdir -p $$(@D) && $$(call ds_link,0) $(word 2,$(subst :, ,$(v))) -o $$@ $$(CD_START) $$<))

ws_line = $(call ds_hex,0x$(DS_BASE) + $(1) * $(DS_STRIDE))
WS_ARGS := +memlat=10,+axi_l2_lat=10,+axi_io_lat=10,+bi_rate=0,$(DS_SLOW),+axi_lat_count=0200c040,+wake_hart=1 \
  +wake_flood_lo=$(DS_BASE),+wake_flood_hi=8a400000,+wake_lo=addr1:ws_lines,+wake_hi=addr1:ws_lines_end \
  +wake_margin=$(WS_MARGIN),+irq_rd_hart=1,+irq_rd_min=$(WS_WAKE_DELAY),+irq_rd_max=$(WS_WAKE_DELAY)
ws_wake_at = +irq_rd_lo=$(call ws_line,$(1)),+irq_rd_hi=$(call ds_hex,0x$(call ws_line,$(1)) + 64)
WS_WAKE_COVER := @cover=cp_wake_other_full,@cover=cp_wake_first_miss_waited
WS_LOCKED = $(call ws_wake_at,0)$(comma)+wake_end_pc=addr1:wake_done$(comma)+wake_expect_ends=1$(comma)$(WS_WAKE_COVER)$(comma)@cover=cp_wake_locked_waited
ws_case = $(1),$(call ws_elf,$(2),0),$(3),+elf1=$(call ws_elf,$(4),1),$(subst $(space),$(comma),$(WS_ARGS)),$(5)
WS_CASES = $(call ws_case,wake_st_fence,st,21,fence,$(call ws_wake_at,0)$(comma)+wake_end_pc=addr1:wake_done$(comma)+wake_expect_ends=1$(comma)+wake_expect_stores=2$(comma)$(WS_WAKE_COVER)) \
  $(call ws_case,wake_ld_fence,ld,22,fence,$(call ws_wake_at,0)$(comma)+wake_end_pc=addr1:wake_done$(comma)+wake_expect_ends=1$(comma)+wake_expect_stores=2$(comma)$(WS_WAKE_COVER)) \
  $(call ws_case,wake_st_load,st,23,load,$(call ws_wake_at,0)$(comma)+wake_end_pc=addr1:wake_done$(comma)+wake_expect_ends=1$(comma)$(WS_WAKE_COVER)) \
  $(call ws_case,wake_st_amo,st,26,amo,$(WS_LOCKED)$(comma)+wake_expect_locked=1) \
  $(call ws_case,wake_st_lrsc,st,27,lrsc,$(WS_LOCKED)$(comma)+wake_expect_locked=2) \
  $(call ws_case,wake_st_amo2,st,28,amo2,$(WS_LOCKED)$(comma)+wake_expect_locked=2$(comma)+wake_end_nth=2) \
  $(call ws_case,sleep_drain,st,24,drain,$(call ws_wake_at,48)$(comma)+wake_expect_stores=16$(comma)@cover=cp_sleep_drain_other_most$(comma)@cover=cp_sleep_read_other_most) \
  $(call ws_case,sleep_drain_ld,ld,25,drain,$(call ws_wake_at,48)$(comma)+wake_expect_stores=16$(comma)@cover=cp_sleep_drain_other_most$(comma)@cover=cp_sleep_read_other_most)

# Short sleeps of hart 1 (wake_edge.S) beside hart 0's stores to or loads from WE_LINES slow
# lines of WE_FILL cycles. Hart 1 waits until hart 0 holds 14 MSHRs, then in each of WE_SLEEPS
# passes stores to a cold line, sleeps, and after the wake stores and fences, loads and uses,
# or runs an AMO on another cold line. Each commit of we_mark, just before the WFI, raises
# MEIP of hart 1 0 to WE_SLEEPS - 1 cycles later, one more in every pass, for 8 cycles. In
# wake_edge_pending hart 1 waits for MEIP in mip before its WFI, so every WFI commits with it
# pending. In the irq runs hart 1 takes MEIP with mstatus.MIE set, so the wake's trace slot is
# the trap slot, and the pulses are timed from the commit of the WFI itself (we_wfi) because a
# pulse before it would be taken before the WFI. Both checkers judge each wake (+wake_end_nth=2 and the edge checker's 2 - k), every
# store of hart 1, and hart 0's reads open at each of their AR handshakes while hart 1 is awake.
WE_FILL := 400
WE_LINES := 320
WE_SLEEPS := 16
WE_SHORT := 24
WE_BODIES := fence:-DMODE=1 load:-DMODE=2,-DNO_SLEEP_STORE amo:-DMODE=3,-DNO_SLEEP_STORE pending:-DMODE=1,-DPOLL_PENDING \
  irq:-DMODE=2,-DNO_SLEEP_STORE,-DTAKE_IRQ
WE_FLOODS := st:-DSLOW_LINES=$(WE_LINES) ld:-DSLOW_LINES=$(WE_LINES),-DFLOOD_LOADS
we_elf = $(DS_BUILD)/hart$(2)/wake_edge_$(1).elf
we_flood = $(DS_BUILD)/hart0/wake_share_$(1)$(WE_LINES).elf
$(foreach v,$(WE_BODIES),$(eval \
$(call we_elf,$(word 1,$(subst :, ,$(v))),1): $(DS_SRC)/wake_edge.S $$$$(CD_DEPS) ; \
	@mkdir -p $$(@D) && $$(call ds_link,1) -DSLEEPS=$(WE_SLEEPS) $(subst $(comma), ,$(word 2,$(subst :, ,$(v)))) \
	  -o $$@ $$(CD_START) $$<))
$(foreach v,$(WE_FLOODS),$(eval \
$(call we_flood,$(word 1,$(subst :, ,$(v)))): $(DS_SRC)/wake_share.S $$$$(CD_DEPS) ; \
	@mkdir -p $$(@D) && $$(call ds_link,0) $(subst $(comma), ,$(word 2,$(subst :, ,$(v)))) -o $$@ $$(CD_START) $$<))

WE_ARGS := +memlat=10,+axi_l2_lat=10,+axi_io_lat=10,+bi_rate=0,+axi_lat_lo=$(DS_BASE),+axi_lat_hi=8a400000 \
  +axi_lat=$(WE_FILL),+axi_lat_count=0200c040,+wake_hart=1,+wake_flood_lo=$(DS_BASE),+wake_flood_hi=8a400000 \
  +wake_lo=addr1:we_sleep_lines,+wake_hi=addr1:we_lines_end,+wake_margin=$(WS_MARGIN),+wake_end_pc=addr1:we_done \
  +wake_end_nth=2,+wake_expect_ends=$(WE_SLEEPS),+wake_edge \
  +wake_edge_lo=addr1:we_sleep_lines,+wake_edge_hi=addr1:we_lines_end,+wake_edge_pc=addr1:we_done \
  +wake_edge_short=$(WE_SHORT),+wake_edge_expect_wakes=$(WE_SLEEPS),+irq_pc_hart=1 \
  +irq_pc_min=0,+irq_pc_max=$(shell echo $$(($(WE_SLEEPS) - 1)))
we_case = $(1),$(call we_flood,$(2)),$(3),+elf1=$(call we_elf,$(4),1),$(subst $(space),$(comma),$(WE_ARGS)),+irq_pc=addr1:$(if \
  $(filter irq,$(4)),we_wfi,we_mark),+wake_expect_stores=$(5),@cover=cp_wake_edge_short$(if $(6),$(comma)$(6))
WE_CASES = $(call we_case,wake_edge_st_fence,st,31,fence,$(shell echo $$((2 * $(WE_SLEEPS)))),@cover=cp_wake_edge_grab) \
  $(call we_case,wake_edge_ld_fence,ld,32,fence,$(shell echo $$((2 * $(WE_SLEEPS)))),@cover=cp_wake_edge_grab) \
  $(call we_case,wake_edge_ld_load,ld,33,load,0) \
  $(call we_case,wake_edge_ld_amo,ld,34,amo,$(WE_SLEEPS)) \
  $(call we_case,wake_edge_ld_irq,ld,36,irq,0) \
  $(call we_case,wake_edge_st_irq,st,37,irq,0) \
  $(call we_case,wake_edge_pending,ld,35,pending,$(shell echo $$((2 * $(WE_SLEEPS)))),+irq_pc_width=60$(comma)+wake_edge_expect_pending=$(WE_SLEEPS)$(comma)@cover=cp_wake_edge_pending)


# Page walks of a hart asleep in WFI (sleep_walk.S). Hart 1 runs in S mode under Sv39 and
# releases hart 0, which loads from 16 cold lines of the slow region at a time until hart 1 is
# done. Once hart 0 holds 14 reads, hart 1 holds its WFI behind four divides, so that two loads
# past it (one in sleep_walk1) miss the DTLB and start walks whose shared root line is read
# before the WFI commits. Every PTE line is cold and takes 1,500 cycles, so the level-1 and
# level-0 reads need MSHRs while hart 1 sleeps. MEIP wakes hart 1 SW_WAKE_DELAY cycles after
# the AR handshake of a level-0 read. Each PTE read that jc_dc takes while hart 1 sleeps must
# reach the bus within SW_MARGIN cycles of the first end of a read open when jc_dc took it.
SW_MARGIN := 100
SW_WAKE_DELAY := 3000
SW_PTE := +walk_pte_lo=8a800000,+walk_pte_hi=8a805000
SW_SLEEPERS := walk2:-DWALKS=2 walk1:-DWALKS=1
sw_elf = $(DS_BUILD)/hart$(2)/sleep_walk_$(1).elf
$(foreach v,$(SW_SLEEPERS),$(eval \
$(call sw_elf,$(word 1,$(subst :, ,$(v))),1): $(DS_SRC)/sleep_walk.S $$$$(CD_DEPS) ; \
	@mkdir -p $$(@D) && $$(call ds_link,1) -Wl,--section-start=.walk=0x8a800000 $(word 2,$(subst :, ,$(v))) \
	  -o $$@ $$(CD_START) $$<))
$(call sw_elf,flood,0): $(DS_SRC)/sleep_walk.S $$(CD_DEPS)
	@mkdir -p $(@D) && $(call ds_link,0) -o $@ $(CD_START) $<

SW_ARGS := +memlat=10,+axi_l2_lat=10,+axi_io_lat=10,+bi_rate=0,+ra_ctrl=0,+axi_lat_lo=8a000000,+axi_lat_hi=8a805000,+axi_lat=1500 \
  +axi_lat_count=0200c040,+walk_hart=1,+walk_flood_lo=8a000000,+walk_flood_hi=8a410000,$(SW_PTE),+walk_margin=$(SW_MARGIN) \
  +walk_expect_flood=14,+irq_rd_hart=1,+irq_rd_lo=8a803000,+irq_rd_hi=8a804040,+irq_rd_min=$(SW_WAKE_DELAY),+irq_rd_max=$(SW_WAKE_DELAY)
sw_case = $(1),$(call sw_elf,flood,0),$(2),+elf1=$(call sw_elf,$(3),1),$(subst $(space),$(comma),$(SW_ARGS)),$(4)
SW_CASES = $(call sw_case,sleep_walk2,29,walk2,+walk_expect=4$(comma)@cover=cp_sleep_walk_waited) \
  $(call sw_case,sleep_walk1,30,walk1,+walk_expect=2$(comma)@cover=cp_sleep_walk_waited)

DS_SMT2_CASES = $(DS_BIP_CASES) $(DS_BOTH_CASES) $(DS_SLEEP_CASES) $(DS_RA_CASES) $(MW_SMT2_CASES) $(WS_CASES) $(WE_CASES) $(SW_CASES)

# Runs that fail on a fault of the core, named in the known issues
DS_KNOWN ?=
DS_SMT2_KNOWN ?= wake_edge_ld_irq wake_edge_st_irq

TESTS += test-drain-share
COVERAGE_RUNS += drain-share-runs drain-share-smt2-runs
COVERAGE_DATA += $(DS_BUILD)/st1 $(DS_BUILD)/smt2

.PHONY: test-drain-share drain-share-runs drain-share-smt2-runs drain-share-programs
drain-share-programs: $$(call ra_elfs,$$(DS_SMT2_CASES) $$(DS_ST1_CASES))

ds_run = $(PYTHON) dv/scripts/ra_test.py --name test-drain-share-$(1) --bin $(2) --work $(DS_BUILD)/$(1) \
  --jobs $(CORE_JOBS) --timeout $(CORE_TIMEOUT) --nm $(RISCV_PREFIX)nm --plusarg=+max_cycles=400000 \
  --plusarg=+stall_cycles=40000 $(addprefix --known=,$(3)) $(4)

drain-share-runs: core-model $$(call ra_elfs,$$(DS_ST1_CASES))
	@rm -rf $(DS_BUILD)/st1
	@$(call ds_run,st1,$(CORE_BIN),$(DS_KNOWN),$(DS_ST1_CASES)); echo $$? > $(DS_BUILD)/status.st1

drain-share-smt2-runs: core-model-smt2 $$(call ra_elfs,$$(DS_SMT2_CASES))
	@rm -rf $(DS_BUILD)/smt2
	@$(call ds_run,smt2,$(SMT2_BIN),$(DS_SMT2_KNOWN),$(DS_SMT2_CASES)); echo $$? > $(DS_BUILD)/status.smt2

test-drain-share: drain-share-runs drain-share-smt2-runs
	@test "$$(cat $(DS_BUILD)/status.st1)" = 0 && test "$$(cat $(DS_BUILD)/status.smt2)" = 0

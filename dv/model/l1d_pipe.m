-- L1D and load/store queue pipeline model

const
  NUM_HARTS: 2;
  NUM_WAYS: 2;
  NUM_LOADS: 2;
  BIT_REMOTE: 4;
  BIT_JUNK: 8;

type
  hart_t: 0..NUM_HARTS-1;
  way_t: 0..NUM_WAYS-1;
  lq_t: 0..NUM_LOADS-1;
  head_t: 0..2;
  -- Store bits of hart 0, hart 1 and a remote agent, and another line's data
  val_t: 0..15;

  tag_t: enum { T_INV, T_A, T_X };
  prog_t: enum { P_LOADS, P_STORE, P_LRSC };
  load_st_t: enum { L_IDLE, L_READY, L_DA, L_LW, L_WAIT, L_DONE };
  op_t: enum { O_NONE, O_ST, O_LR, O_SC };
  op_st_t: enum { S_IDLE, S_WAIT, S_D2, S_MISS, S_DONE };
  -- M_SERVE: the fill has landed and a load that joined in its cycle still waits
  mshr_st_t: enum { M_FREE, M_HOLD, M_SENT, M_SERVE };
  bi_st_t: enum { B_NONE, B_PEND, B_TAG, B_INV, B_WAIT };

  way_r: record
    tag: tag_t;
    dirty: boolean;
    data: val_t;
  end;

  load_r: record
    st: load_st_t;
    way: way_t;
    val: val_t;
    marked: boolean;
  end;

  dop_r: record
    kind: op_t;
    st: op_st_t;
    way: way_t;
    word: val_t;
    ok: boolean;
  end;

  mshr_r: record
    st: mshr_st_t;
    no_install: boolean;
    -- Bits of the committed stores merged into it
    st_bits: val_t;
    data: val_t;
  end;

  wbb_r: record
    busy: boolean;
    data: val_t;
  end;

  resv_r: record
    valid: boolean;
    protect: boolean;
  end;

  bi_r: record
    st: bi_st_t;
    found: boolean;
    way: way_t;
    -- Protection windows that the lookup waits for
    pw: 0..2;
  end;

var
  way: array[way_t] of way_r;
  mshr: mshr_r;
  wbb: wbb_r;
  bi: bi_r;
  prog: array[hart_t] of prog_t;
  head: array[hart_t] of head_t;
  lq: array[hart_t] of array[lq_t] of load_r;
  dop: array[hart_t] of dop_r;
  resv: array[hart_t] of resv_r;
  l2_data: val_t;
  remote_done: boolean;
  performed: val_t;
  last_seen: array[hart_t] of val_t;
  lr_val: array[hart_t] of val_t;
  -- Reads of its line that a waiting store or LR has waited on or joined
  rd: array[hart_t] of 0..3;

-- Value bits

function has(a: val_t; b: val_t): boolean;
begin
  return ((a / b) % 2) = 1;
end;

function join(a: val_t; b: val_t): val_t;
begin
  if has(a, b) then
    return a;
  end;
  return a + b;
end;

function merge_bits(a: val_t; b: val_t): val_t;
var r: val_t;
begin
  r := a;
  for k: 0..3 do
    if has(b, 1 << k) then
      r := join(r, 1 << k);
    end;
  end;
  return r;
end;

function covers(a: val_t; b: val_t): boolean;
begin
  return forall k: 0..3 do has(b, 1 << k) -> has(a, 1 << k) end;
end;

function bit_of(h: hart_t): val_t;
begin
  return 1 << h;
end;

-- Program progress

function prog_len(p: prog_t): head_t;
begin
  if p = P_STORE then
    return 1;
  end;
  return 2;
end;

function done(h: hart_t): boolean;
begin
  return head[h] = prog_len(prog[h]) & (dop[h].kind = O_NONE | dop[h].st = S_DONE);
end;

-- Newest copy of the tracked line

function line_present(): boolean;
begin
  return exists w: way_t do way[w].tag = T_A end;
end;

function authority(): val_t;
begin
  for w: way_t do
    if way[w].tag = T_A then
      return way[w].data;
    end;
  end;
  if mshr.st = M_HOLD | mshr.st = M_SENT then
    if wbb.busy then
      return merge_bits(wbb.data, mshr.st_bits);
    end;
    return merge_bits(l2_data, mshr.st_bits);
  end;
  if wbb.busy then
    return wbb.data;
  end;
  return l2_data;
end;

-- An LR waits on the MSHR
function mshr_locked(): boolean;
begin
  return exists h: hart_t do dop[h].kind = O_LR & dop[h].st = S_MISS end;
end;

procedure clear_load(h: hart_t; i: lq_t; st: load_st_t);
begin
  lq[h][i].st := st;
  undefine lq[h][i].way;
  undefine lq[h][i].val;
  lq[h][i].marked := false;
end;

procedure set_op(h: hart_t; k: op_t; st: op_st_t);
begin
  dop[h].kind := k;
  dop[h].st := st;
  undefine dop[h].way;
  undefine dop[h].word;
  undefine dop[h].ok;
end;

procedure clear_resv(h: hart_t);
begin
  resv[h].valid := false;
  resv[h].protect := false;
  undefine lr_val[h];
end;

-- Mark loads that have read the line, this cycle included
procedure mark_loads(h: hart_t);
begin
  for i: lq_t do
    if lq[h][i].st = L_LW | lq[h][i].st = L_DONE then
      lq[h][i].marked := true;
    end;
  end;
end;

procedure line_leaves();
begin
  for h: hart_t do
    mark_loads(h);
    clear_resv(h);
  end;
end;

-- Allocate or join the MSHR of the line, holding the read during a back-invalidate
procedure miss();
begin
  if mshr.st = M_FREE then
    mshr.no_install := false;
    mshr.st_bits := 0;
    if wbb.busy | bi.st != B_NONE then
      mshr.st := M_HOLD;
    else
      mshr.st := M_SENT;
    end;
  end;
end;

procedure count_read(h: hart_t);
begin
  if rd[h] < 3 then
    rd[h] := rd[h] + 1;
  end;
end;

procedure done_waiting(h: hart_t);
begin
  assert "a committed store or LR needs at most two reads of its line" rd[h] <= 2;
  undefine rd[h];
end;

-- A store merges its bits and is done, and its reads count until the install; an LR waits
procedure join_mshr(h: hart_t);
begin
  count_read(h);
  if dop[h].kind = O_ST then
    mshr.st_bits := join(mshr.st_bits, bit_of(h));
    performed := join(performed, bit_of(h));
    mark_loads(1 - h);
    set_op(h, O_ST, S_DONE);
  else
    set_op(h, O_LR, S_MISS);
  end;
end;

-- A store or LR waits for its line and has not joined an MSHR
function op_waits(h: hart_t): boolean;
begin
  return !isundefined(rd[h]) & dop[h].st = S_WAIT;
end;

-- Count the read of a freed marked MSHR for each store or LR that waited on it
procedure count_marked();
begin
  for h: hart_t do
    if op_waits(h) then
      count_read(h);
    end;
  end;
end;

-- Count a window that starts before a pending lookup
procedure start_protect(h: hart_t);
begin
  resv[h].protect := true;
  if bi.st = B_PEND & bi.pw < 2 then
    bi.pw := bi.pw + 1;
  end;
end;

ruleset p0: prog_t; p1: prog_t do
  startstate "reset"
  begin
    prog[0] := p0;
    prog[1] := p1;
    for w: way_t do
      way[w].tag := T_INV;
      way[w].dirty := false;
      undefine way[w].data;
    end;
    mshr.st := M_FREE;
    undefine mshr.no_install;
    undefine mshr.st_bits;
    undefine mshr.data;
    wbb.busy := false;
    undefine wbb.data;
    bi.st := B_NONE;
    undefine bi.found;
    undefine bi.way;
    undefine bi.pw;
    for h: hart_t do
      head[h] := 0;
      undefine rd[h];
      for i: lq_t do
        if prog[h] = P_LOADS then
          clear_load(h, i, L_READY);
        else
          clear_load(h, i, L_IDLE);
        end;
      end;
      if prog[h] = P_STORE then
        set_op(h, O_ST, S_IDLE);
      elsif prog[h] = P_LRSC then
        set_op(h, O_LR, S_WAIT);
      else
        set_op(h, O_NONE, S_IDLE);
      end;
      clear_resv(h);
      last_seen[h] := 0;
    end;
    l2_data := 0;
    remote_done := false;
    performed := 0;
  end;
end;

-- One clock cycle, with the loads issued, the drain started and the fill taken

ruleset i00: boolean; i01: boolean; i10: boolean; i11: boolean; ds: 0..2; fe: 0..4 do

  rule "clock"
    (!i00 | lq[0][0].st = L_READY)
    & (!i01 | lq[0][1].st = L_READY)
    & (!i10 | lq[1][0].st = L_READY)
    & (!i11 | lq[1][1].st = L_READY)
    & ((i00 ? 1 : 0) + (i01 ? 1 : 0) + (i10 ? 1 : 0) + (i11 ? 1 : 0) <= 2)
    & (ds = 0 | dop[ds - 1].st = S_WAIT)
    -- A read does not start in the write cycle of the drain ahead, nor during a back-invalidate
    & (ds = 0 | !(dop[0].st = S_D2 | dop[1].st = S_D2 | bi.st = B_TAG | bi.st = B_INV))
    -- A fill does not change the set while a drain is between its read and its write
    & (fe = 0 | !(dop[0].st = S_D2 | dop[1].st = S_D2))
    -- The back-invalidate holds the fill tag port for its two cycles
    & (fe = 0 | !(bi.st = B_TAG | bi.st = B_INV))
    & (fe = 0
       | (fe <= 2 & mshr.st = M_SENT & way[fe - 1].tag != T_A)
       | (fe >= 3 & !(way[fe - 3].tag = T_A
                      & (resv[0].protect | resv[1].protect | (way[fe - 3].dirty & wbb.busy)))))
  ==>
  var
    cur_way: array[way_t] of way_r;
    cur_lq: array[hart_t] of array[lq_t] of load_r;
    cur_dop: array[hart_t] of dop_r;
    cur_resv: array[hart_t] of resv_r;
    cur_mshr: mshr_r;
    cur_bi: bi_r;
    cur_wbb_busy: boolean;
    issued: array[hart_t] of array[lq_t] of boolean;
    killed: array[hart_t] of boolean;
    fill_a: boolean;
    fill_x: boolean;
    fw: way_t;
    fill_data: val_t;
    bank_write: boolean;
    set_write: boolean;
    bi_inv: boolean;
    d2_write: boolean;
    d2_word: val_t;
    hit: boolean;
    hw: way_t;
    g: hart_t;
    late_join: boolean;
  begin
    late_join := false;
    cur_way := way;
    cur_lq := lq;
    cur_dop := dop;
    cur_resv := resv;
    cur_mshr := mshr;
    cur_bi := bi;
    cur_wbb_busy := wbb.busy;
    issued[0][0] := i00;
    issued[0][1] := i01;
    issued[1][0] := i10;
    issued[1][1] := i11;
    fill_a := fe = 1 | fe = 2;
    fill_x := fe = 3 | fe = 4;
    if fill_a then
      fw := fe - 1;
    elsif fill_x then
      fw := fe - 3;
    end;

    -- Tag and bank writes of this cycle
    bi_inv := cur_bi.st = B_INV & cur_bi.found
              & !(cur_way[cur_bi.way].dirty & cur_wbb_busy);
    set_write := fill_x | (fill_a & !cur_mshr.no_install) | bi_inv;
    d2_write := false;
    for h: hart_t do
      if cur_dop[h].st = S_D2 & !set_write & (cur_dop[h].kind != O_SC | cur_resv[h].valid) then
        d2_write := true;
        d2_word := cur_dop[h].word;
      end;
    end;
    bank_write := set_write & !bi_inv | d2_write;
    hit := exists w: way_t do cur_way[w].tag = T_A end;
    for w: way_t do
      if cur_way[w].tag = T_A then
        hw := w;
      end;
    end;

    -- Commit at each ROB head
    for h: hart_t do
      killed[h] := false;
      if head[h] < prog_len(prog[h]) then
        if prog[h] = P_LOADS then
          if cur_lq[h][head[h]].st = L_DONE then
            if cur_lq[h][head[h]].marked then
              -- Replay the marked load through a hart flush
              cover "marked load replays at the ROB head" true;
              killed[h] := true;
              for i: lq_t do
                if i >= head[h] then
                  clear_load(h, i, L_READY);
                end;
              end;
            else
              assert "load returns its own line" !has(cur_lq[h][head[h]].val, BIT_JUNK);
              assert "no load pair sees new then old" covers(cur_lq[h][head[h]].val, last_seen[h]);
              last_seen[h] := cur_lq[h][head[h]].val;
              clear_load(h, head[h], L_IDLE);
              head[h] := head[h] + 1;
            end;
          end;
        elsif prog[h] = P_STORE then
          set_op(h, O_ST, S_WAIT);
          head[h] := 1;
        elsif cur_dop[h].st = S_DONE then
          if cur_dop[h].kind = O_LR then
            set_op(h, O_SC, S_WAIT);
            head[h] := 1;
          elsif cur_dop[h].ok then
            cover "SC succeeds" true;
            head[h] := 2;
          else
            -- Retry the LR and SC after a failed SC
            set_op(h, O_LR, S_WAIT);
            head[h] := 0;
          end;
        end;
      end;
    end;

    -- Load pipes
    for h: hart_t do
      for i: lq_t do
        if killed[h] then
          -- Flushed loads leave the pipe
        elsif cur_lq[h][i].st = L_LW then
          lq[h][i].st := L_DONE;
        elsif cur_lq[h][i].st = L_DA then
          if bank_write then
            cover "load in DA loses its bank to a write" true;
            clear_load(h, i, L_READY);
          else
            lq[h][i].val := cur_way[cur_lq[h][i].way].data;
            lq[h][i].st := L_LW;
          end;
        elsif issued[h][i] then
          if set_write then
            cover "load in TG replays after a set change" true;
            clear_load(h, i, L_READY);
          elsif hit then
            lq[h][i].way := hw;
            lq[h][i].st := L_DA;
          elsif fill_a then
            cover "load misses in the cycle its fill lands" true;
            late_join := true;
            lq[h][i].st := L_WAIT;
          elsif cur_mshr.st = M_SERVE then
            clear_load(h, i, L_READY);
          elsif mshr.st = M_FREE & (op_waits(0) | op_waits(1)) then
            -- No other request allocates the line while a store or LR waits to
            cover "load replays while a store or LR waits to allocate" true;
            clear_load(h, i, L_READY);
          else
            miss();
            lq[h][i].st := L_WAIT;
          end;
        end;
      end;
    end;

    -- Drain write stage
    for h: hart_t do
      if cur_dop[h].st = S_D2 then
        assert "no set change between a drain's read and its write" !set_write;
        if true then
          g := 1 - h;
          assert "drain writes its own line" cur_way[cur_dop[h].way].tag = T_A;
          if cur_dop[h].kind = O_SC then
            assert "SC succeeds only when no other write intervened"
              !isundefined(lr_val[h]) & cur_way[cur_dop[h].way].data = lr_val[h];
            undefine lr_val[h];
          end;
          if lq[g][0].st = L_DONE | lq[g][1].st = L_DONE | lq[g][0].st = L_LW | lq[g][1].st = L_LW then
            cover "store of the other hart marks loads" true;
          end;
          way[cur_dop[h].way].data := cur_dop[h].word;
          way[cur_dop[h].way].dirty := true;
          performed := join(performed, bit_of(h));
          dop[h].st := S_DONE;
          mark_loads(g);
          clear_resv(g);
        end;
      end;
    end;

    -- Drain read stage
    if ds != 0 then
      g := ds - 1;
      if set_write then
        cover "drain read retried after a set change" true;
      elsif cur_dop[g].kind = O_SC & !cur_resv[g].valid then
        cover "SC fails without a reservation" true;
        dop[g].st := S_DONE;
        dop[g].ok := false;
      elsif hit then
        assert "a read never meets a write of the drain ahead" !d2_write;
        if !isundefined(rd[g]) then
          done_waiting(g);
        end;
        dop[g].word := cur_way[hw].data;
        if cur_dop[g].kind = O_LR then
          resv[g].valid := true;
          -- An LR during a back-invalidate starts no protection
          if cur_bi.st = B_NONE then
            start_protect(g);
          else
            cover "LR during a back-invalidate sets no protection" true;
          end;
          lr_val[g] := dop[g].word;
          set_op(g, O_LR, S_DONE);
        else
          -- An SC decides at its read and clears its reservation; the line stays locked
          if cur_dop[g].kind = O_SC then
            dop[g].ok := true;
            resv[g].valid := false;
            resv[g].protect := false;
          end;
          dop[g].word := join(dop[g].word, bit_of(g));
          dop[g].way := hw;
          dop[g].st := S_D2;
        end;
      elsif fill_a | cur_mshr.st = M_SERVE then
        cover "drain misses in the cycle its fill lands" true;
        if cur_dop[g].kind != O_SC & isundefined(rd[g]) then
          rd[g] := 0;
        end;
      else
        assert "SC with a reservation finds its line" cur_dop[g].kind != O_SC;
        if isundefined(rd[g]) then
          rd[g] := 0;
        end;
        -- Never join a marked MSHR: retry until it is freed
        if mshr.st = M_SENT & mshr.no_install then
          cover "store or LR waits for a marked MSHR" true;
        else
          if mshr.st = M_FREE & rd[g] != 0 then
            cover "store or LR allocates after its marked MSHR was freed" true;
          end;
          miss();
          join_mshr(g);
        end;
      end;
    end;

    -- Fill of the tracked line
    if fill_a then
      assert "a marked MSHR holds no store" !(cur_mshr.no_install & cur_mshr.st_bits != 0);
      fill_data := merge_bits(l2_data, cur_mshr.st_bits);
      for h: hart_t do
        for i: lq_t do
          if cur_lq[h][i].st = L_WAIT & lq[h][i].st = L_WAIT then
            lq[h][i].val := fill_data;
            lq[h][i].st := L_DONE;
            if cur_mshr.no_install & head[h] != i then
              cover "uninstalled fill serves a younger load" true;
              lq[h][i].marked := true;
            end;
          end;
        end;
        if cur_dop[h].st = S_MISS then
          assert "no LR waits on a fill that is not installed" !cur_mshr.no_install;
          -- The install of an MSHR with an LR starts a protection, during a back-invalidate too
          if cur_bi.st != B_NONE then
            assert "an excepted MSHR installs before the lookup" cur_bi.st = B_PEND;
            cover "excepted MSHR with an LR installs during a back-invalidate" true;
          end;
          set_op(h, O_LR, S_DONE);
          done_waiting(h);
          resv[h].valid := true;
          resv[h].protect := true;
          lr_val[h] := fill_data;
        end;
      end;
      -- One window for the LRs that the install serves
      if cur_bi.st = B_PEND & exists h: hart_t do cur_dop[h].st = S_MISS end then
        if bi.pw < 2 then
          bi.pw := bi.pw + 1;
        end;
      end;
      if !cur_mshr.no_install then
        if cur_mshr.st_bits != 0 & cur_bi.st != B_NONE then
          cover "excepted MSHR with a store installs during a back-invalidate" true;
        end;
        way[fw].tag := T_A;
        way[fw].dirty := cur_mshr.st_bits != 0;
        way[fw].data := fill_data;
        for h: hart_t do
          if has(cur_mshr.st_bits, bit_of(h)) then
            done_waiting(h);
          end;
        end;
      end;
      undefine mshr.st_bits;
      if late_join then
        mshr.st := M_SERVE;
        mshr.data := fill_data;
      else
        mshr.st := M_FREE;
        undefine mshr.no_install;
        if cur_mshr.no_install then
          count_marked();
        end;
      end;
    end;

    -- Serve the loads that joined in the fill cycle from the MSHR, marked
    if cur_mshr.st = M_SERVE then
      for h: hart_t do
        for i: lq_t do
          if cur_lq[h][i].st = L_WAIT & lq[h][i].st = L_WAIT then
            cover "load joined in the fill cycle is served after it" true;
            lq[h][i].val := cur_mshr.data;
            lq[h][i].st := L_DONE;
            if head[h] != i then
              lq[h][i].marked := true;
            end;
          end;
        end;
      end;
      mshr.st := M_FREE;
      undefine mshr.no_install;
      undefine mshr.data;
      if cur_mshr.no_install then
        count_marked();
      end;
    end;

    -- Fill of another line, evicting the tracked one
    if fill_x then
      if cur_way[fw].tag = T_A then
        cover "eviction of the tracked line" true;
        if cur_way[fw].dirty then
          wbb.busy := true;
          wbb.data := cur_way[fw].data;
        end;
        line_leaves();
      end;
      way[fw].tag := T_X;
      way[fw].dirty := false;
      way[fw].data := BIT_JUNK;
    end;

    -- Back-invalidate lookup and invalidation
    -- The lookup waits for the excepted MSHR's install and for the protection
    if cur_bi.st = B_PEND & !(fill_a | fill_x)
       & !(cur_mshr.st = M_SENT & !cur_mshr.no_install)
       & !(cur_resv[0].protect | cur_resv[1].protect) then
      bi.st := B_TAG;
    elsif cur_bi.st = B_TAG then
      bi.found := hit;
      if hit then
        bi.way := hw;
      end;
      bi.st := B_INV;
    elsif cur_bi.st = B_INV then
      if bi_inv then
        assert "back-invalidate removes its own line" cur_way[cur_bi.way].tag = T_A;
        if cur_way[cur_bi.way].dirty then
          wbb.busy := true;
          wbb.data := cur_way[cur_bi.way].data;
        end;
        way[cur_bi.way].tag := T_INV;
        way[cur_bi.way].dirty := false;
        undefine way[cur_bi.way].data;
        line_leaves();
        bi.st := B_WAIT;
        undefine bi.found;
        undefine bi.way;
      elsif !cur_bi.found then
        bi.st := B_WAIT;
        undefine bi.found;
      end;
    end;

    -- Read issue after the write-back
    if cur_mshr.st = M_HOLD & !cur_wbb_busy & cur_bi.st = B_NONE then
      mshr.st := M_SENT;
    end;
  end;

end;

-- Events outside the clock

rule "L2 takes write-back"
  wbb.busy
==>
begin
  l2_data := wbb.data;
  wbb.busy := false;
  undefine wbb.data;
end;

rule "back-invalidate arrives"
  bi.st = B_NONE
==>
begin
  bi.st := B_PEND;
  bi.pw := (resv[0].protect | resv[1].protect) ? 1 : 0;
  if mshr.st != M_FREE then
    cover "back-invalidate meets the MSHR" true;
  end;
  -- Mark the read on the bus unless it holds a store or an LR
  if mshr.st = M_SENT then
    if mshr.st_bits = 0 & !mshr_locked() then
      mshr.no_install := true;
    else
      cover "back-invalidate excepts an MSHR with a store or LR" true;
    end;
  end;
  if exists h: hart_t do dop[h].st = S_D2 end then
    cover "back-invalidate meets a drain in flight" true;
  end;
end;

ruleset remote: boolean do
  rule "back-invalidate response"
    bi.st = B_WAIT & mshr.st != M_SENT & !wbb.busy & (!remote | !remote_done)
  ==>
  begin
    assert "line invalid at the response" !line_present();
    bi.st := B_NONE;
    undefine bi.pw;
    -- Present the held read before another back-invalidate of the line
    if mshr.st = M_HOLD then
      cover "read held by a back-invalidate is issued after the response" true;
      mshr.st := M_SENT;
    end;
    if remote then
      l2_data := join(l2_data, BIT_REMOTE);
      performed := join(performed, BIT_REMOTE);
      remote_done := true;
    end;
  end;
end;

rule "reservation protection expires"
  exists h: hart_t do resv[h].protect end
==>
begin
  for h: hart_t do
    resv[h].protect := false;
  end;
end;

-- Ownership and data

invariant "no store is lost"
  authority() = performed;

invariant "a committed store or LR needs at most two reads of its line"
  forall h: hart_t do !isundefined(rd[h]) -> rd[h] <= 2 end;

invariant "a back-invalidate waits for at most one protection window"
  bi.st != B_NONE -> bi.pw <= 1;

invariant "line in at most one way"
  !(way[0].tag = T_A & way[1].tag = T_A);

invariant "only the tracked line is dirty"
  forall w: way_t do way[w].dirty -> way[w].tag = T_A end;

liveness "every hart finishes its program"
  forall h: hart_t do done(h) end;

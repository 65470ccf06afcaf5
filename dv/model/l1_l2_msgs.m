-- L1 and L2 message model

const
  NUM_LINES: 2;
  NUM_SLOTS: 2;
  NUM_WBB: 2;

type
  line_t: scalarset(NUM_LINES);
  -- MSHR s, the L1I miss of hart s and ARID s share one slot
  slot_t: scalarset(NUM_SLOTS);
  wbb_t: scalarset(NUM_WBB);

  -- Age of a copy against the newest write and the last FENCE.I
  data_t: enum { OLD_FENCED, OLD, NEWEST };

  dline_t: enum { D_INV, D_CLEAN, D_DIRTY };
  miss_t: enum { M_FREE, M_HOLD, M_REQ, M_ANS };
  -- Held behind an older write-back of the line in jc_dc, ready in jc_dc, or taken by jc_biu
  wb_t: enum { W_FREE, W_HELD, W_READY, W_SENT };
  bi_t: enum { B_NONE, B_LOOKUP, B_WAIT };

  l1d_line_r: record
    st: dline_t;
    data: data_t;
  end;

  mshr_r: record
    st: miss_t;
    line: line_t;
    demand: boolean;
    -- Holds a committed store or a locked access
    wr: boolean;
    no_install: boolean;
    bih: boolean;
    data: data_t;
  end;

  imiss_r: record
    st: miss_t;
    line: line_t;
    -- The fetch that started the miss, not flushed since
    fetch: boolean;
    no_install: boolean;
    bih: boolean;
    data: data_t;
  end;

  -- A committed store or locked access that missed, and the reads of its line that it met
  wr_r: record
    pend: boolean;
    line: line_t;
    reads: 0..3;
  end;

  wbb_r: record
    st: wb_t;
    line: line_t;
    data: data_t;
  end;

  l2_line_r: record
    owned: boolean;
    given: boolean;
    bi_out: boolean;
    regrant: boolean;
    -- L2 copy while owned, memory copy otherwise
    data: data_t;
  end;

var
  l1d: array[line_t] of l1d_line_r;
  l1i_valid: array[line_t] of boolean;
  mshr: array[slot_t] of mshr_r;
  imiss: array[slot_t] of imiss_r;
  -- Order of the two reads of one ARID, defined while both are out
  fetch_first: array[slot_t] of boolean;
  wbb: array[wbb_t] of wbb_r;
  bi_state: array[line_t] of bi_t;
  bi_rsp: array[line_t] of boolean;
  l2: array[line_t] of l2_line_r;
  wr: wr_r;

-- Buffer and miss lookups

function wb_busy(l: line_t): boolean;
begin
  return exists w: wbb_t do wbb[w].st != W_FREE & wbb[w].line = l end;
end;

function wb_held(l: line_t): boolean;
begin
  return exists w: wbb_t do (wbb[w].st = W_HELD | wbb[w].st = W_READY) & wbb[w].line = l end;
end;

function wb_unsent_any(): boolean;
begin
  return exists w: wbb_t do wbb[w].st = W_HELD | wbb[w].st = W_READY end;
end;

function wb_in_flight(l: line_t): boolean;
begin
  return exists w: wbb_t do wbb[w].st = W_SENT & wbb[w].line = l end;
end;

function mshr_for(l: line_t): boolean;
begin
  return exists s: slot_t do mshr[s].st != M_FREE & mshr[s].line = l end;
end;

function imiss_for(l: line_t): boolean;
begin
  return exists s: slot_t do imiss[s].st != M_FREE & imiss[s].line = l end;
end;

function out(st: miss_t): boolean;
begin
  return st = M_REQ | st = M_ANS;
end;

function m_issued(s: slot_t): boolean;
begin
  return out(mshr[s].st) & !mshr[s].bih;
end;

function i_issued(s: slot_t): boolean;
begin
  return out(imiss[s].st) & !imiss[s].bih;
end;

function bi_pending(l: line_t): boolean;
begin
  return bi_state[l] != B_NONE | bi_rsp[l];
end;

function mshr_on_bus(l: line_t): boolean;
begin
  return exists s: slot_t do m_issued(s) & mshr[s].line = l end;
end;

function imiss_on_bus(l: line_t): boolean;
begin
  return exists s: slot_t do i_issued(s) & imiss[s].line = l end;
end;

function wr_for(l: line_t): boolean;
begin
  return wr.pend & wr.line = l;
end;

-- The waiting store or locked access of the line has joined an MSHR
function wr_joined(l: line_t): boolean;
begin
  return exists s: slot_t do mshr[s].st != M_FREE & mshr[s].line = l & mshr[s].wr end;
end;

function marked_mshr(l: line_t): boolean;
begin
  return exists s: slot_t do mshr[s].st != M_FREE & mshr[s].line = l & mshr[s].no_install end;
end;

-- A store or locked access that misses, or retries after its marked MSHR was freed
function wr_looks(l: line_t): boolean;
begin
  return l1d[l].st = D_INV & (!wr.pend | (wr.line = l & !marked_mshr(l) & !wr_joined(l)));
end;

-- No other request allocates an MSHR of the line meanwhile
function wr_waits(l: line_t): boolean;
begin
  return wr_for(l) & !wr_joined(l);
end;

-- An MSHR on the bus that a back-invalidate left unmarked because it holds a store or locked access
function excepted(l: line_t): boolean;
begin
  return exists s: slot_t do m_issued(s) & mshr[s].line = l & mshr[s].wr end;
end;

-- Age every copy of a line behind a new write

function aged(d: data_t): data_t;
begin
  if d = NEWEST then
    return OLD;
  end;
  return d;
end;

procedure new_write(l: line_t);
begin
  if l1d[l].st != D_INV then
    l1d[l].data := aged(l1d[l].data);
  end;
  for w: wbb_t do
    if wbb[w].st != W_FREE then
      if wbb[w].line = l then
        wbb[w].data := aged(wbb[w].data);
      end;
    end;
  end;
  for s: slot_t do
    if mshr[s].st = M_ANS then
      if mshr[s].line = l then
        mshr[s].data := aged(mshr[s].data);
      end;
    end;
    if imiss[s].st = M_ANS & imiss[s].fetch then
      if imiss[s].line = l then
        imiss[s].data := aged(imiss[s].data);
      end;
    end;
  end;
  l2[l].data := aged(l2[l].data);
end;

-- Store into a line the L2 gave, making every other copy older
procedure store_write(l: line_t);
begin
  assert "store to a line the L2 gave" l2[l].owned & l2[l].given;
  new_write(l);
  l1d[l].st := D_DIRTY;
  l1d[l].data := NEWEST;
end;

procedure wr_done();
begin
  wr.pend := false;
  undefine wr.line;
  undefine wr.reads;
end;

-- Count a read that the store or locked access waited on or joined
procedure count_read();
begin
  if wr.reads < 3 then
    wr.reads := wr.reads + 1;
  end;
end;

procedure wr_start(l: line_t);
begin
  wr.pend := true;
  wr.line := l;
  wr.reads := 0;
end;

-- Record read order when a read joins its ARID

procedure order_read(s: slot_t; ifetch: boolean);
begin
  if ifetch then
    if m_issued(s) then
      fetch_first[s] := false;
    end;
  else
    if i_issued(s) then
      fetch_first[s] := true;
    end;
  end;
end;

-- Issue a read, or hold it while a back-invalidate of its line is pending
procedure issue_m(s: slot_t);
begin
  mshr[s].st := M_REQ;
  mshr[s].bih := bi_pending(mshr[s].line);
  if !mshr[s].bih then
    order_read(s, false);
  end;
end;

procedure issue_i(s: slot_t);
begin
  imiss[s].st := M_REQ;
  imiss[s].bih := bi_pending(imiss[s].line);
  if !imiss[s].bih then
    order_read(s, true);
  end;
end;

procedure free_mshr(s: slot_t);
begin
  mshr[s].st := M_FREE;
  undefine mshr[s].line;
  undefine mshr[s].demand;
  undefine mshr[s].wr;
  undefine mshr[s].no_install;
  undefine mshr[s].bih;
  undefine mshr[s].data;
  undefine fetch_first[s];
end;

procedure free_imiss(s: slot_t);
begin
  imiss[s].st := M_FREE;
  undefine imiss[s].line;
  undefine imiss[s].fetch;
  undefine imiss[s].no_install;
  undefine imiss[s].bih;
  undefine imiss[s].data;
  undefine fetch_first[s];
end;

-- Take a slot for the store or locked access, holding its read behind a write-back of the line
procedure wr_alloc(s: slot_t; l: line_t);
begin
  count_read();
  mshr[s].line := l;
  mshr[s].demand := false;
  mshr[s].wr := true;
  mshr[s].no_install := false;
  if wb_busy(l) then
    mshr[s].st := M_HOLD;
  else
    issue_m(s);
  end;
end;

-- Free a marked MSHR, counting its read for the store or locked access that waits on it
procedure free_marked(s: slot_t);
var l: line_t;
begin
  l := mshr[s].line;
  free_mshr(s);
  if wr_waits(l) then
    count_read();
  end;
end;

-- Ready at once unless an earlier write-back of the line is still in the buffer
procedure fill_wbb(w: wbb_t; l: line_t);
begin
  if wb_busy(l) then
    wbb[w].st := W_HELD;
  else
    wbb[w].st := W_READY;
  end;
  wbb[w].line := l;
  wbb[w].data := l1d[l].data;
end;

procedure free_wbb(w: wbb_t);
begin
  wbb[w].st := W_FREE;
  undefine wbb[w].line;
  undefine wbb[w].data;
end;

procedure drop_l1d(l: line_t);
begin
  l1d[l].st := D_INV;
  undefine l1d[l].data;
end;

procedure bi_invalidate(l: line_t);
begin
  drop_l1d(l);
  l1i_valid[l] := false;
  bi_state[l] := B_WAIT;
end;

startstate "reset"
begin
  for l: line_t do
    drop_l1d(l);
    l1i_valid[l] := false;
    bi_state[l] := B_NONE;
    bi_rsp[l] := false;
    l2[l].owned := false;
    l2[l].given := false;
    l2[l].bi_out := false;
    l2[l].regrant := false;
    l2[l].data := NEWEST;
  end;
  wr_done();
  for s: slot_t do
    free_mshr(s);
    free_imiss(s);
  end;
  for w: wbb_t do
    free_wbb(w);
  end;
end;

ruleset l: line_t do

-- L1D stores and evictions

  rule "store hit"
    l1d[l].st != D_INV
  ==>
  begin
    if wb_in_flight(l) then
      cover "store dirties a line whose write-back waits for B" true;
    end;
    store_write(l);
  end;

  -- A committed store, LR or AMO that misses and meets a marked MSHR retries until it is freed
  rule "store or locked access meets a marked MSHR"
    !wr.pend & l1d[l].st = D_INV & marked_mshr(l)
  ==>
  begin
    wr_start(l);
  end;

  rule "clean eviction"
    l1d[l].st = D_CLEAN
  ==>
  begin
    drop_l1d(l);
  end;

  ruleset w: wbb_t do

    rule "dirty eviction"
      l1d[l].st = D_DIRTY & wbb[w].st = W_FREE & !wb_held(l)
    ==>
    begin
      if wb_in_flight(l) then
        cover "second write-back of a line waits for the first B" true;
      end;
      fill_wbb(w, l);
      drop_l1d(l);
    end;

    rule "fence.i clean"
      l1d[l].st = D_DIRTY & wbb[w].st = W_FREE & !wb_held(l)
    ==>
    begin
      fill_wbb(w, l);
      l1d[l].st := D_CLEAN;
    end;

    rule "bi lookup dirty"
      bi_state[l] = B_LOOKUP & l1d[l].st = D_DIRTY & wbb[w].st = W_FREE & !wb_held(l) & !excepted(l)
    ==>
    begin
      fill_wbb(w, l);
      bi_invalidate(l);
    end;

  end;

-- L1D and L1I misses

  ruleset s: slot_t do

    ruleset prefetch: boolean do

      rule "load miss"
        l1d[l].st = D_INV & !mshr_for(l) & mshr[s].st = M_FREE & !wr_waits(l)
      ==>
      begin
        mshr[s].line := l;
        mshr[s].demand := !prefetch;
        mshr[s].wr := false;
        mshr[s].no_install := false;
        if bi_state[l] != B_NONE then
          cover "miss allocated during a back-invalidate" true;
        end;
        if wb_busy(l) then
          cover "read waits for a write-back B" true;
          mshr[s].st := M_HOLD;
        else
          issue_m(s);
        end;
      end;

    end;

    rule "load merges into a prefetch"
      mshr[s].st != M_FREE & mshr[s].line = l & !mshr[s].demand
    ==>
    begin
      mshr[s].demand := true;
    end;

    -- Never joins a marked MSHR, which it waits to see freed
    rule "store or locked access joins an MSHR"
      wr_looks(l) & mshr[s].st != M_FREE & mshr[s].line = l & !mshr[s].no_install
    ==>
    begin
      if !wr.pend then
        wr_start(l);
      end;
      count_read();
      mshr[s].wr := true;
    end;

    rule "store or locked access allocates an MSHR"
      wr_looks(l) & !mshr_for(l) & mshr[s].st = M_FREE
    ==>
    begin
      if bi_pending(l) then
        cover "store or locked access allocates during a back-invalidate" true;
      end;
      if wr.pend then
        cover "store or locked access allocates after its marked MSHR was freed" true;
      else
        wr_start(l);
      end;
      wr_alloc(s, l);
    end;

    -- One L1I miss in flight at a time, to keep the state count down
    rule "fetch miss"
      !l1i_valid[l] & (forall t: slot_t do imiss[t].st = M_FREE end)
    ==>
    begin
      imiss[s].line := l;
      imiss[s].fetch := true;
      imiss[s].no_install := false;
      if wb_in_flight(l) then
        cover "fetch read waits for a write-back B" true;
        imiss[s].st := M_HOLD;
      else
        issue_i(s);
      end;
    end;

  end;

-- Back-invalidate in the core

  -- Retry the lookup because an eviction or clean may have taken the dirty line
  rule "bi lookup"
    bi_state[l] = B_LOOKUP & l1d[l].st != D_DIRTY & !excepted(l)
  ==>
  begin
    cover "back-invalidate lookup finds its dirty line gone" true;
    bi_invalidate(l);
  end;

  rule "bi respond"
    bi_state[l] = B_WAIT & !mshr_on_bus(l) & !imiss_on_bus(l) & !wb_busy(l)
  ==>
  begin
    assert "line invalid in both L1s at the response" l1d[l].st = D_INV & !l1i_valid[l];
    assert "one response per line" !bi_rsp[l];
    bi_state[l] := B_NONE;
    bi_rsp[l] := true;
  end;

-- L2 and the system behind it

  -- Send and accept a back-invalidate in one step
  rule "L2 sends back-invalidate"
    l2[l].owned & !l2[l].bi_out
  ==>
  begin
    assert "one back-invalidate per line" bi_state[l] = B_NONE;
    if mshr_for(l) then
      cover "back-invalidate meets an MSHR in flight" true;
    end;
    if imiss_for(l) then
      cover "back-invalidate meets an L1I miss in flight" true;
    end;
    l2[l].bi_out := true;
    bi_state[l] := B_LOOKUP;
    -- Mark the reads on the bus, except those with a store or locked access
    for s: slot_t do
      if m_issued(s) then
        if mshr[s].line = l & !mshr[s].wr then
          mshr[s].no_install := true;
        end;
      end;
      if i_issued(s) then
        if imiss[s].line = l then
          imiss[s].no_install := true;
        end;
      end;
    end;
    if excepted(l) then
      cover "back-invalidate excepts an MSHR with a store or locked access" true;
    elsif l1d[l].st != D_DIRTY then
      bi_invalidate(l);
    end;
  end;

  rule "L2 takes bi response"
    bi_rsp[l]
  ==>
  begin
    assert "response to an outstanding back-invalidate" l2[l].bi_out;
    -- Keep the line given when a read was answered while the request was out
    if l2[l].regrant then
      cover "read answered while the back-invalidate was out" true;
    end;
    l2[l].bi_out := false;
    l2[l].given := l2[l].regrant;
    l2[l].regrant := false;
    bi_rsp[l] := false;
    for s: slot_t do
      if mshr[s].st = M_REQ then
        if mshr[s].line = l & mshr[s].bih then
          cover "read held by a back-invalidate is issued after the response" true;
          mshr[s].bih := false;
          order_read(s, false);
        end;
      end;
      if imiss[s].st = M_REQ then
        if imiss[s].line = l & imiss[s].bih then
          imiss[s].bih := false;
          order_read(s, true);
        end;
      end;
    end;
  end;

  rule "L2 releases line"
    l2[l].owned & !l2[l].given & !l2[l].bi_out
  ==>
  begin
    l2[l].owned := false;
  end;

  rule "L2 acquires line"
    !l2[l].owned
  ==>
  begin
    l2[l].owned := true;
    l2[l].given := false;
  end;

  rule "remote write"
    !l2[l].owned
  ==>
  begin
    new_write(l);
    l2[l].data := NEWEST;
  end;

end;

-- FENCE.I completes once no line is dirty

rule "fence.i finish"
  (forall l: line_t do l1d[l].st != D_DIRTY end) & !wb_unsent_any()
==>
begin
  for s: slot_t do
    if imiss[s].st != M_FREE then
      cover "FENCE.I drops an L1I fill in flight" true;
      imiss[s].no_install := true;
      -- Detach the flushed fetch, whose fill is then dropped
      imiss[s].fetch := false;
      undefine imiss[s].data;
    end;
  end;
  for l: line_t do
    l1i_valid[l] := false;
    if l1d[l].st != D_INV then
      if l1d[l].data = OLD then
        l1d[l].data := OLD_FENCED;
      end;
    end;
    if l2[l].data = OLD then
      l2[l].data := OLD_FENCED;
    end;
  end;
  for w: wbb_t do
    if wbb[w].st != W_FREE then
      if wbb[w].data = OLD then
        wbb[w].data := OLD_FENCED;
      end;
    end;
  end;
  for s: slot_t do
    if mshr[s].st = M_ANS then
      if mshr[s].data = OLD then
        mshr[s].data := OLD_FENCED;
      end;
    end;
    if imiss[s].st = M_ANS & imiss[s].fetch then
      if imiss[s].data = OLD then
        imiss[s].data := OLD_FENCED;
      end;
    end;
  end;
end;

-- L2 answers and read responses

ruleset s: slot_t do

  rule "L2 answers fill read"
    mshr[s].st = M_REQ & !mshr[s].bih
    & !(imiss[s].st = M_REQ & !imiss[s].bih & fetch_first[s])
    & l2[mshr[s].line].owned
  ==>
  var l: line_t;
  begin
    l := mshr[s].line;
    if l2[l].bi_out then
      cover "L2 answers a fill while a back-invalidate is out" true;
      l2[l].regrant := true;
    end;
    mshr[s].st := M_ANS;
    mshr[s].data := l2[l].data;
    l2[l].given := true;
  end;

  rule "L2 answers fetch read"
    imiss[s].st = M_REQ & !imiss[s].bih
    & !(mshr[s].st = M_REQ & !mshr[s].bih & !fetch_first[s])
    & l2[imiss[s].line].owned
  ==>
  var l: line_t;
  begin
    l := imiss[s].line;
    if l2[l].bi_out then
      l2[l].regrant := true;
    end;
    -- Check the fetch here, a later FENCE.I drops this fill
    if !imiss[s].no_install then
      assert "fetch after FENCE.I reads no older value" l2[l].data != OLD_FENCED;
    end;
    imiss[s].st := M_ANS;
    if imiss[s].fetch then
      imiss[s].data := l2[l].data;
    end;
    l2[l].given := true;
  end;

  -- Fail a read of a line the L2 could not get, or an excepted read, and take the response at once
  rule "fill error"
    mshr[s].st = M_REQ & !mshr[s].bih & !(i_issued(s) & fetch_first[s])
    & (!l2[mshr[s].line].owned | (mshr[s].wr & bi_state[mshr[s].line] != B_NONE))
  ==>
  begin
    if mshr[s].demand then
      cover "error on a demand fill faults the load" true;
    elsif !mshr[s].wr then
      cover "error on a prefetch fill is dropped" true;
    end;
    -- The store or locked access ends with a bus error
    if mshr[s].wr then
      if bi_state[mshr[s].line] != B_NONE then
        cover "error on an excepted fill ends the lookup wait" true;
      end;
      wr_done();
      free_mshr(s);
    elsif mshr[s].no_install then
      free_marked(s);
    else
      free_mshr(s);
    end;
  end;

  rule "fetch error"
    imiss[s].st = M_REQ & !imiss[s].bih & !(m_issued(s) & !fetch_first[s]) & !l2[imiss[s].line].owned
  ==>
  begin
    cover "error on a fetch fill faults" true;
    free_imiss(s);
  end;

  rule "fill response"
    mshr[s].st = M_ANS & !(imiss[s].st = M_ANS & fetch_first[s])
  ==>
  var l: line_t;
  begin
    if i_issued(s) then
      cover "ARID shared by an L1I and an L1D read" true;
      assert "same-ID reads return in order" !fetch_first[s];
    end;
    l := mshr[s].line;
    if mshr[s].demand then
      assert "load reads the newest value" mshr[s].data = NEWEST;
      if mshr[s].no_install then
        cover "uninstalled fill serves a demand load" true;
      end;
    end;
    assert "a marked MSHR holds no store or locked access" !(mshr[s].no_install & mshr[s].wr);
    if !mshr[s].no_install then
      assert "fill into an invalid line" l1d[l].st = D_INV;
      l1d[l].st := D_CLEAN;
      l1d[l].data := mshr[s].data;
      -- Perform the store or locked access on the installed line
      if mshr[s].wr then
        if bi_state[l] != B_NONE then
          cover "excepted fill installs during a back-invalidate" true;
        end;
        store_write(l);
        wr_done();
      end;
    end;
    if mshr[s].no_install then
      if wr_for(l) then
        cover "marked fill is dropped while a store or locked access waits" true;
      end;
      free_marked(s);
    else
      free_mshr(s);
    end;
  end;

  rule "fetch response"
    imiss[s].st = M_ANS & !(mshr[s].st = M_ANS & !fetch_first[s])
  ==>
  var l: line_t;
  begin
    if m_issued(s) then
      assert "same-ID reads return in order" fetch_first[s];
    end;
    l := imiss[s].line;
    if !imiss[s].no_install then
      l1i_valid[l] := true;
    elsif imiss[s].fetch then
      -- Serve the unflushed fetch that started the miss, once
      cover "uninstalled L1I fill serves the fetch that missed" true;
      assert "fetch served by an uninstalled fill reads no value older than FENCE.I"
        imiss[s].data != OLD_FENCED;
    end;
    free_imiss(s);
  end;

end;

-- Write-back buffer and B responses

ruleset w: wbb_t do

  rule "jc_biu takes write-back"
    wbb[w].st = W_READY & !wb_in_flight(wbb[w].line)
  ==>
  begin
    wbb[w].st := W_SENT;
  end;

  rule "L2 takes write-back and answers B"
    wbb[w].st = W_SENT
  ==>
  var l: line_t;
  begin
    l := wbb[w].line;
    assert "write-back of a line the L2 gave" l2[l].owned & l2[l].given;
    if bi_state[l] = B_WAIT then
      cover "back-invalidate response waits for a write-back B" true;
    end;
    l2[l].data := wbb[w].data;
    free_wbb(w);
    if l1d[l].st != D_DIRTY & !wb_busy(l) then
      assert "L2 holds the newest store after the last B" l2[l].data = NEWEST;
    end;

    -- Send the held write-back or the held reads of the line
    for v: wbb_t do
      if wbb[v].st = W_HELD then
        if wbb[v].line = l then
          wbb[v].st := W_READY;
        end;
      end;
    end;
    for s: slot_t do
      if !wb_busy(l) & mshr[s].st = M_HOLD then
        if mshr[s].line = l then
          issue_m(s);
        end;
      end;
      if !wb_in_flight(l) & imiss[s].st = M_HOLD then
        if imiss[s].line = l then
          issue_i(s);
        end;
      end;
    end;
  end;

end;

-- Ownership and data

invariant "no read of a line is on the bus from the acceptance of its back-invalidate unless it was before"
  forall s: slot_t do (mshr[s].st = M_REQ & mshr[s].bih) -> bi_pending(mshr[s].line) end;

invariant "L1D holds only lines the L2 gave it"
  forall l: line_t do l1d[l].st != D_INV -> (l2[l].owned & l2[l].given) end;

invariant "L1I holds only lines the L2 gave it"
  forall l: line_t do l1i_valid[l] -> (l2[l].owned & l2[l].given) end;

invariant "L1D copy is the newest value"
  forall l: line_t do l1d[l].st != D_INV -> l1d[l].data = NEWEST end;

invariant "quiet line is newest in the L2 or memory"
  forall l: line_t do (l1d[l].st != D_DIRTY & !wb_busy(l)) -> l2[l].data = NEWEST end;

invariant "a committed store or locked access needs at most two reads of its line"
  wr.pend -> wr.reads <= 2;

cover "two write-backs of one line in the buffer"
  exists w: wbb_t do exists v: wbb_t do
    w != v & wbb[w].st != W_FREE & wbb[v].st != W_FREE & wbb[w].line = wbb[v].line
  end end;

liveness "the core can always go quiet"
  (forall s: slot_t do mshr[s].st = M_FREE & imiss[s].st = M_FREE end)
  & (forall w: wbb_t do wbb[w].st = W_FREE end)
  & (forall l: line_t do bi_state[l] = B_NONE & !bi_rsp[l] end)
  & !wr.pend;
